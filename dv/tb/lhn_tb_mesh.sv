// models keep behavioural state updated in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
module lhn_tb_mesh
  import lhn_pkg::*;
  import lhn_tb_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    output logic             mesh_hn_req_valid,
    output req_flit_t        mesh_hn_req_flit,
    input  logic       [1:0] hn_mesh_req_credit,
    input  logic             hn_mesh_snp_valid,
    input  snp_flit_t        hn_mesh_snp_flit,
    output logic             mesh_hn_snp_credit,
    output logic             mesh_hn_rsp_valid,
    output rspi_flit_t       mesh_hn_rsp_flit,
    input  logic             hn_mesh_rsp_credit,
    input  logic             hn_mesh_rsp_valid,
    input  rspo_flit_t       hn_mesh_rsp_flit,
    output logic             mesh_hn_rsp_credit,
    output logic             mesh_hn_dat_valid,
    output dat_flit_t        mesh_hn_dat_flit,
    input  logic             hn_mesh_dat_credit,
    input  logic             hn_mesh_dat_valid,
    input  dat_flit_t        hn_mesh_dat_flit,
    output logic             mesh_hn_dat_credit
);

  // edges after rst_n rises before the slice leaves its synchronized reset
  localparam int ResetSyncEdges = 2;

  // credits held toward the home
  int          core_credits;
  int          evict_credits;
  int          rsp_credits;
  int          dat_credits;

  // credits still to be given to the home for outbound channels
  int          snp_initial;
  int          rsp_initial;
  int          dat_initial;
  int          snp_in_mesh;
  int          rsp_in_mesh;
  int          dat_in_mesh;
  int          out_granted;
  int          edges_out_of_reset;

  // Snoop credit returns withheld by a test, initial ones included. With snp_hold set, none
  // is returned once snp_hold_after have been returned since reset. With snp_window_max set,
  // returns stop for windows of snp_window_min to snp_window_max cycles, each after
  // snp_gap_min to snp_gap_max cycles of normal returns. Windows draw from the mesh's own
  // source only while they are enabled.
  bit          snp_hold = 1'b0;
  int unsigned snp_hold_after = 0;
  int unsigned snp_window_min = 0;
  int unsigned snp_window_max = 0;
  int unsigned snp_gap_min = 0;
  int unsigned snp_gap_max = 0;
  int unsigned snp_returned;
  longint      snp_window_end;
  longint      snp_window_next;
  int unsigned snp_windows;
  longint      snp_withheld_cycles;

  // data-out line order: lines with one beat sent, and the line whose other beat must come next
  typedef logic [CoreW+TxnW+HtagW-1:0] dat_line_key_t;
  dat_flit_t   dat_lines_open [dat_line_key_t];
  longint      dat_lines_cycle[dat_line_key_t];
  bit          dat_line_next;
  dat_line_key_t dat_line_next_key;
  int unsigned dat_line_breaks;

  bit          trace;
  longint      first_credit_cycle;
  longint      reset_end_cycle;
  int unsigned req_sent;
  int unsigned dat_out_beats;

  // the earliest sent flit whose class has a credit and whose due time has come
  function automatic int pick(ref msg_t q[$], input chan_e chan);
    int first;
    first = -1;
    for (int i = 0; i < q.size(); i++) begin
      if (q[i].due > cyc) continue;
      if (held(chan, msg_op(q[i]), q[i].core, msg_line(q[i]))) continue;
      if (chan == CH_REQ) begin
        if ((q[i].req.op == REQ_EVICT || q[i].req.op == REQ_WRITEBACK) ? evict_credits == 0 :
            core_credits == 0)
          continue;
      end
      if (first < 0 || sent_before(q[i], q[first])) first = i;
    end
    return first;
  endfunction

  function automatic bit snoop_withheld();
    if (snp_hold && snp_returned >= snp_hold_after) return 1'b1;
    if (snp_window_max == 0) return 1'b0;
    if (cyc >= snp_window_next) begin
      snp_window_end  = cyc + longint'(rand_range(snp_window_max, snp_window_min));
      snp_window_next = snp_window_end + longint'(rand_range(snp_gap_max, snp_gap_min));
      snp_windows++;
    end
    return cyc < snp_window_end;
  endfunction

  // The two beats of a line leave on data-out with no other flit between them, though cycles
  // without a data credit may separate them.
  function automatic string dat_flit_name(dat_flit_t flit);
    return $sformatf("%s to core %0d txn %0d htag %0d beat %0d", flit.op.name(), flit.dst,
                     flit.txn, flit.htag, flit.beat);
  endfunction

  function automatic void dat_line_check(dat_flit_t flit);
    dat_line_key_t key;
    bit closes;
    key = {flit.dst, flit.txn, flit.htag};
    closes = flit.op == DAT_READ && dat_lines_open.exists(key) &&
        dat_lines_open[key].beat != flit.beat;
    if (dat_line_next && !(closes && key == dat_line_next_key)) begin
      dat_line_breaks++;
      tb_error($sformatf("data out: %s sent between %s (cycle %0d) and its other beat",
                         dat_flit_name(flit), dat_flit_name(dat_lines_open[dat_line_next_key]),
                         dat_lines_cycle[dat_line_next_key]));
    end
    dat_line_next = 1'b0;
    if (closes) begin
      dat_lines_open.delete(key);
      dat_lines_cycle.delete(key);
    end else if (flit.op == DAT_READ) begin
      if (dat_lines_open.exists(key))
        tb_error($sformatf("data out: %s sent twice", dat_flit_name(flit)));
      dat_lines_open[key] = flit;
      dat_lines_cycle[key] = cyc;
      dat_line_next = 1'b1;
      dat_line_next_key = key;
    end
  endfunction

  function automatic bit credit_now();
    return mesh_cfg.credit_bp_pct == 0 || rand_range(99) >= mesh_cfg.credit_bp_pct;
  endfunction

  // a credit owed for a copy taken in an earlier cycle, so that a core clocked in the same
  // time step as the mesh never changes what the mesh sees
  function automatic bit owed(ref longint taken[$]);
    return taken.size() > 0 && taken[0] < cyc;
  endfunction

  // fan a snoop out to every destination bit
  function automatic void snoop_out(snp_flit_t flit);
    msg_t m;
    int   copies;
    m.chan = CH_SNP;
    m.snp  = flit;
    copies = $countones(flit.dest);
    if (copies == 0) begin
      tb_error("snoop with no destination");
      return;
    end
    case (flit.form)
      DEST_UNICAST: if (copies != 1) tb_error("unicast snoop with several destinations");
      DEST_MULTICAST: if (copies < 2 || copies > 4) tb_error("multicast snoop destination count");
      DEST_BROADCAST: begin
        if (flit.op != SNP_BCAST_COUNTED && flit.op != SNP_BCAST_FULL)
          tb_error($sformatf("%s in the broadcast form", flit.op.name()));
        if (bslot_busy[flit.bslot])
          tb_error($sformatf("broadcast slot %0d reused before its delivery report", flit.bslot));
        bslot_busy[flit.bslot] = 1'b1;
        bcast_log.push_back('{flit: flit, sent: cyc, done: -1});
      end
      default: tb_error("snoop with unknown destination form");
    endcase
    if (flit.form != DEST_BROADCAST && (flit.op == SNP_BCAST_COUNTED || flit.op == SNP_BCAST_FULL))
      tb_error($sformatf("%s in a named form", flit.op.name()));
    if (!(flit.req_kind inside {SREQ_CORE, SREQ_IO, SREQ_HOME}))
      tb_error($sformatf("snoop with undefined req_kind %0d", flit.req_kind));
    m.bcast = bcast_next;
    m.line  = flit.line;
    bcast_left[bcast_next] = copies;
    bcast_next++;
    for (int c = 0; c < NumCores; c++) if (flit.dest[c]) deliver(m, c);
  endfunction

  // requester fields as req_kind defines them
  function automatic string requester(snp_flit_t flit);
    case (flit.req_kind)
      SREQ_CORE: return $sformatf("core %0d/%0d", flit.req_core, flit.req_txn);
      SREQ_IO: return $sformatf("io %0d", flit.req_core);
      SREQ_HOME: return "home";
      default: return $sformatf("kind %0d", flit.req_kind);
    endcase
  endfunction

  // credits and broadcast slots not back at their reset value, empty when none
  function automatic string leftovers();
    string text;
    text = "";
    if (core_credits != int'(CoreQueueDepth))
      text = {text, $sformatf(" CORE credits %0d of %0d", core_credits, CoreQueueDepth)};
    if (evict_credits != int'(EvictQueueDepth))
      text = {text, $sformatf(" EVICT credits %0d of %0d", evict_credits, EvictQueueDepth)};
    if (rsp_credits != int'(RspInCredits))
      text = {text, $sformatf(" response-in credits %0d of %0d", rsp_credits, RspInCredits)};
    if (dat_credits != int'(DatInCredits))
      text = {text, $sformatf(" data-in credits %0d of %0d", dat_credits, DatInCredits)};
    if (snp_initial != 0 || rsp_initial != 0 || dat_initial != 0)
      text = {text, $sformatf(" initial credits not given: snoop %0d, response %0d, data %0d",
                              snp_initial, rsp_initial, dat_initial)};
    if (snp_in_mesh != 0 || rsp_in_mesh != 0 || dat_in_mesh != 0)
      text = {text, $sformatf(" outbound credits held by the mesh: snoop %0d, response %0d, data %0d",
                              snp_in_mesh, rsp_in_mesh, dat_in_mesh)};
    foreach (bslot_busy[i])
    if (bslot_busy[i]) text = {text, $sformatf(" broadcast slot %0d without a delivery report", i)};
    foreach (dat_lines_open[key])
    text = {text, $sformatf(" data-out line without its other beat after %s",
                            dat_flit_name(dat_lines_open[key]))};
    return text;
  endfunction

  // with the slice idle every request credit is back with the mesh
  function automatic void check_credits_idle();
    if (core_credits != int'(CoreQueueDepth) || evict_credits != int'(EvictQueueDepth))
      tb_error($sformatf(
               "idle slice holds request credits: CORE %0d of %0d, EVICT %0d of %0d returned",
               core_credits,
               CoreQueueDepth,
               evict_credits,
               EvictQueueDepth
               ));
  endfunction

  initial trace = $test$plusargs("trace");

  // flit trace at the slice boundary, with +trace
  always @(posedge clk)
    if (trace && rst_n) begin
      if (mesh_hn_req_valid)
        $display(
            "[%0d] req  in  %s src %0d txn %0d granted %0d line %h",
            cyc,
            mesh_hn_req_flit.op.name(),
            mesh_hn_req_flit.src,
            mesh_hn_req_flit.txn,
            mesh_hn_req_flit.granted,
            line_of(
                mesh_hn_req_flit.addr
            )
        );
      if (mesh_hn_rsp_valid)
        $display(
            "[%0d] rsp  in  %s src %0d htag %0d held %0d ep %0d df %0d bslot %0d",
            cyc,
            mesh_hn_rsp_flit.op.name(),
            mesh_hn_rsp_flit.src,
            mesh_hn_rsp_flit.htag,
            mesh_hn_rsp_flit.held,
            mesh_hn_rsp_flit.evict_pending,
            mesh_hn_rsp_flit.data_follows,
            mesh_hn_rsp_flit.bslot
        );
      if (mesh_hn_dat_valid)
        $display(
            "[%0d] dat  in  %s src %0d htag %0d slot %0d beat %0d",
            cyc,
            mesh_hn_dat_flit.op.name(),
            mesh_hn_dat_flit.src,
            mesh_hn_dat_flit.htag,
            mesh_hn_dat_flit.slot,
            mesh_hn_dat_flit.beat
        );
      if (hn_mesh_snp_valid)
        $display(
            "[%0d] snp  out %s %s dest %h line %h htag %0d req %s cf %0d slot %0d bslot %0d",
            cyc,
            hn_mesh_snp_flit.op.name(),
            hn_mesh_snp_flit.form.name(),
            hn_mesh_snp_flit.dest,
            hn_mesh_snp_flit.line,
            hn_mesh_snp_flit.htag,
            requester(hn_mesh_snp_flit),
            hn_mesh_snp_flit.comp_follows,
            hn_mesh_snp_flit.slot,
            hn_mesh_snp_flit.bslot
        );
      if (hn_mesh_rsp_valid)
        $display(
            "[%0d] rsp  out %s dst %0d txn %0d htag %0d state %s slot %0d line %h",
            cyc,
            hn_mesh_rsp_flit.op.name(),
            hn_mesh_rsp_flit.dst,
            hn_mesh_rsp_flit.txn,
            hn_mesh_rsp_flit.htag,
            hn_mesh_rsp_flit.state.name(),
            hn_mesh_rsp_flit.slot,
            hn_mesh_rsp_flit.line
        );
      if (hn_mesh_req_credit != 0 || hn_mesh_rsp_credit || hn_mesh_dat_credit)
        $display(
            "[%0d] credit out req %b rsp %0d dat %0d",
            cyc,
            hn_mesh_req_credit,
            hn_mesh_rsp_credit,
            hn_mesh_dat_credit
        );
      if (hn_mesh_dat_valid)
        $display(
            "[%0d] dat  out %s dst %0d txn %0d htag %0d state %s cf %0d beat %0d",
            cyc,
            hn_mesh_dat_flit.op.name(),
            hn_mesh_dat_flit.dst,
            hn_mesh_dat_flit.txn,
            hn_mesh_dat_flit.htag,
            hn_mesh_dat_flit.state.name(),
            hn_mesh_dat_flit.comp_follows,
            hn_mesh_dat_flit.beat
        );
    end

  always @(posedge clk or negedge rst_n) begin
    int   i;
    msg_t m;
    random_now = random_mesh;
    if (!rst_n) begin
      network_reset();
      mesh_hn_req_valid  <= 1'b0;
      mesh_hn_req_flit   <= '0;
      mesh_hn_rsp_valid  <= 1'b0;
      mesh_hn_rsp_flit   <= '0;
      mesh_hn_dat_valid  <= 1'b0;
      mesh_hn_dat_flit   <= '0;
      mesh_hn_snp_credit <= 1'b0;
      mesh_hn_rsp_credit <= 1'b0;
      mesh_hn_dat_credit <= 1'b0;
      core_credits = 0;
      evict_credits = 0;
      rsp_credits = 0;
      dat_credits = 0;
      out_granted = int'(mesh_cfg.out_credits);
      snp_initial = int'(mesh_cfg.out_credits);
      rsp_initial = int'(mesh_cfg.out_credits);
      dat_initial = int'(mesh_cfg.out_credits);
      snp_in_mesh = 0;
      rsp_in_mesh = 0;
      dat_in_mesh = 0;
      snp_returned = 0;
      snp_window_end = 0;
      snp_window_next = 0;
      dat_lines_open.delete();
      dat_lines_cycle.delete();
      dat_line_next = 1'b0;
      first_credit_cycle = -1;
      reset_end_cycle = -1;
      edges_out_of_reset = 0;
    end else begin
      if (reset_end_cycle < 0) reset_end_cycle = cyc;
      if (edges_out_of_reset < ResetSyncEdges) edges_out_of_reset++;
      lhn_tb_chk_pkg::ref_mesh_held = hold_rules.size() != 0 || snp_hold;

      // credits from the home
      if (hn_mesh_req_credit != 0 && first_credit_cycle < 0) first_credit_cycle = cyc;
      if (hn_mesh_req_credit[0]) core_credits++;
      if (hn_mesh_req_credit[1]) evict_credits++;
      if (hn_mesh_rsp_credit) rsp_credits++;
      if (hn_mesh_dat_credit) dat_credits++;
      if (core_credits > int'(CoreQueueDepth) || evict_credits > int'(EvictQueueDepth) ||
          rsp_credits > int'(RspInCredits) || dat_credits > int'(DatInCredits))
        tb_error("home returned more credits than its initial count");

      // flits from the home
      if (hn_mesh_snp_valid) begin
        snp_in_mesh++;
        count_flit(CH_SNP, int'(hn_mesh_snp_flit.op));
        if (snp_in_mesh > int'(mesh_cfg.out_credits)) tb_error("snoop flit without a credit");
        snoop_out(hn_mesh_snp_flit);
      end
      if (hn_mesh_rsp_valid) begin
        rsp_in_mesh++;
        count_flit(CH_RSPO, int'(hn_mesh_rsp_flit.op));
        if (rsp_in_mesh > int'(mesh_cfg.out_credits)) tb_error("response flit without a credit");
        m.chan  = CH_RSPO;
        m.rspo  = hn_mesh_rsp_flit;
        m.bcast = -1;
        m.line  = hn_mesh_rsp_flit.line;
        deliver(m, int'(hn_mesh_rsp_flit.dst));
      end
      if (hn_mesh_dat_valid) begin
        dat_in_mesh++;
        count_flit(CH_DATO, int'(hn_mesh_dat_flit.op));
        dat_out_beats++;
        if (dat_in_mesh > int'(mesh_cfg.out_credits)) tb_error("data flit without a credit");
        dat_line_check(hn_mesh_dat_flit);
        m.chan  = CH_DATO;
        m.dat   = hn_mesh_dat_flit;
        m.bcast = -1;
        m.line  = '1;
        deliver(m, int'(hn_mesh_dat_flit.dst));
      end

      // Credit returns, initial ones first. A pulse sampled while the slice is still held by its
      // reset synchronizer would be lost, so none is driven before the slice's first free edge.
      mesh_hn_snp_credit <= 1'b0;
      mesh_hn_rsp_credit <= 1'b0;
      mesh_hn_dat_credit <= 1'b0;
      if (edges_out_of_reset == ResetSyncEdges) begin
        if (snoop_withheld()) begin
          snp_withheld_cycles++;
        end else if (snp_initial > 0) begin
          snp_initial--;
          snp_returned++;
          mesh_hn_snp_credit <= 1'b1;
        end else if (owed(snp_credit_owed) && credit_now()) begin
          void'(snp_credit_owed.pop_front());
          snp_in_mesh--;
          snp_returned++;
          mesh_hn_snp_credit <= 1'b1;
        end
        if (rsp_initial > 0) begin
          rsp_initial--;
          mesh_hn_rsp_credit <= 1'b1;
        end else if (owed(rsp_credit_owed) && credit_now()) begin
          void'(rsp_credit_owed.pop_front());
          rsp_in_mesh--;
          mesh_hn_rsp_credit <= 1'b1;
        end
        if (dat_initial > 0) begin
          dat_initial--;
          mesh_hn_dat_credit <= 1'b1;
        end else if (owed(dat_credit_owed) && credit_now()) begin
          void'(dat_credit_owed.pop_front());
          dat_in_mesh--;
          mesh_hn_dat_credit <= 1'b1;
        end
      end

      // flits to the home
      mesh_hn_req_valid <= 1'b0;
      mesh_hn_rsp_valid <= 1'b0;
      mesh_hn_dat_valid <= 1'b0;
      i = pick(home_req_q, CH_REQ);
      if (i >= 0) begin
        if (home_req_q[i].req.op == REQ_EVICT || home_req_q[i].req.op == REQ_WRITEBACK)
          evict_credits--;
        else core_credits--;
        mesh_hn_req_valid <= 1'b1;
        mesh_hn_req_flit  <= home_req_q[i].req;
        req_sent++;
        home_req_q.delete(i);
      end
      if (rsp_credits > 0) begin
        i = pick(home_rsp_q, CH_RSPI);
        if (i >= 0) begin
          rsp_credits--;
          if (home_rsp_q[i].rspi.op == RSPI_BCAST_DONE) bslot_busy[home_rsp_q[i].rspi.bslot] = 1'b0;
          mesh_hn_rsp_valid <= 1'b1;
          mesh_hn_rsp_flit  <= home_rsp_q[i].rspi;
          home_rsp_q.delete(i);
        end
      end
      if (dat_credits > 0) begin
        i = pick(home_dat_q, CH_DATI);
        if (i >= 0) begin
          dat_credits--;
          mesh_hn_dat_valid <= 1'b1;
          mesh_hn_dat_flit  <= home_dat_q[i].dat;
          home_dat_q.delete(i);
        end
      end
    end
    random_now = random_test;
  end

endmodule
