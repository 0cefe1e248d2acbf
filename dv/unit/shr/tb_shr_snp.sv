module tb_shr_snp;
  import lhn_pkg::*;

  localparam int unsigned Cycles = 30000;
  // issue is sampled at the edge that ends d0, so five more edges reach d6
  localparam int unsigned IssueToD6 = 5;
  // dispatch queue of the unit, which a run of issues from empty fills exactly
  localparam int unsigned DispQueueEntries = 16;
  localparam int unsigned FloodCycles = 200;
  localparam int unsigned FloodDrainCycles = 400;
  localparam int unsigned BiLimit = 16;
  localparam int unsigned AckBusy = 80;
  localparam int unsigned EventBusy = 400;
  localparam int unsigned TrkSpare = 8;

  typedef enum int {
    EV_ACK,
    EV_BDONE
  } event_kind_e;

  // a response the cores or the mesh will send
  typedef struct {
    event_kind_e      kind;
    int unsigned      core;
    logic [HtagW-1:0] htag;
    bit               named;
    int unsigned      slot;
    int unsigned      due;
  } rsp_event_t;

  // a flit a dispatch must produce; a broadcast's mask and slot are checked when it is sent
  typedef struct {
    snp_flit_t           flit;
    bit                  bcast;
    logic [NumCores-1:0] excl;
  } exp_flit_t;

  typedef struct {
    logic [HtagW-1:0] htag;
    logic [AckW-1:0]  acks;
    int unsigned      cycle;
  } exp_report_t;

  logic                     clk;
  logic                     rst_n;
  logic                     dir_snp_valid_d6;
  snp_disp_t                dir_snp_disp_d6;
  logic                     snp_trk_ready;
  logic                     dir_bi_valid_d6;
  snp_disp_t                dir_bi_snp_d6;
  logic                     bi_snp_valid;
  snp_disp_t                bi_snp_disp;
  logic                     snp_bi_ready;
  logic      [NumCores-1:0] ctrl_snp_domain_mask;
  logic                     ctrl_snp_bcast_hold;
  logic                     snp_ctrl_bcast_idle;
  logic      [NumCores-1:0] snp_ctrl_bcast_pending;
  logic      [NumCores-1:0] snp_ctrl_named_pending;
  logic                     rsp_snp_ack_valid;
  logic      [   CoreW-1:0] rsp_snp_ack_src;
  logic      [   HtagW-1:0] rsp_snp_ack_htag;
  logic                     rsp_snp_bdone_valid;
  logic      [  BslotW-1:0] rsp_snp_bdone_slot;
  logic                     snp_trk_bcast_valid;
  logic      [   HtagW-1:0] snp_trk_bcast_htag;
  logic      [    AckW-1:0] snp_trk_bcast_acks;
  logic                     snp_trk_bdone_valid;
  logic      [   HtagW-1:0] snp_trk_bdone_htag;
  logic                     hn_mesh_snp_valid;
  snp_flit_t                hn_mesh_snp_flit;
  logic                     mesh_hn_snp_credit;

  lhn_bi_engine u_bi_engine (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_bi_valid_d6      (dir_bi_valid_d6),
      .dir_bi_snp_d6        (dir_bi_snp_d6),
      .bi_snp_valid         (bi_snp_valid),
      .bi_snp_disp          (bi_snp_disp),
      .snp_bi_ready         (snp_bi_ready),
      // no walk runs here
      .ctrl_bi_walk_valid   (1'b0),
      .ctrl_bi_walk         ('0),
      .bi_ctrl_walk_ready   (),
      .bi_ctrl_walk_done    (),
      .bi_trk_walk_valid    (),
      .bi_trk_walk          (),
      .trk_bi_walk_ready    (1'b0),
      .dir_bi_walk_valid_d5 (1'b0),
      .dir_bi_walk_replay_d5(1'b0),
      .dir_bi_walk_set_d5   ('0),
      .dir_bi_walk_left_d5  ('0),
      .trk_bi_walk_room     (1'b0),
      .trk_bi_walk_held     ('0),
      .trk_bi_walk_busy     (1'b0),
      .mesh_hn_rsp_valid    (1'b0)
  );

  lhn_snoop_issue u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dir_snp_valid_d6      (dir_snp_valid_d6),
      .dir_snp_disp_d6       (dir_snp_disp_d6),
      .snp_trk_ready         (snp_trk_ready),
      .bi_snp_valid          (bi_snp_valid),
      .bi_snp_disp           (bi_snp_disp),
      .snp_bi_ready          (snp_bi_ready),
      .ctrl_snp_domain_mask  (ctrl_snp_domain_mask),
      .ctrl_snp_bcast_hold   (ctrl_snp_bcast_hold),
      .snp_ctrl_bcast_idle   (snp_ctrl_bcast_idle),
      .snp_ctrl_bcast_pending(snp_ctrl_bcast_pending),
      .snp_ctrl_named_pending(snp_ctrl_named_pending),
      .rsp_snp_ack_valid     (rsp_snp_ack_valid),
      .rsp_snp_ack_src       (rsp_snp_ack_src),
      .rsp_snp_ack_htag      (rsp_snp_ack_htag),
      .rsp_snp_bdone_valid   (rsp_snp_bdone_valid),
      .rsp_snp_bdone_slot    (rsp_snp_bdone_slot),
      .snp_trk_bcast_valid   (snp_trk_bcast_valid),
      .snp_trk_bcast_htag    (snp_trk_bcast_htag),
      .snp_trk_bcast_acks    (snp_trk_bcast_acks),
      .snp_trk_bdone_valid   (snp_trk_bdone_valid),
      .snp_trk_bdone_htag    (snp_trk_bdone_htag),
      .hn_mesh_snp_valid     (hn_mesh_snp_valid),
      .hn_mesh_snp_flit      (hn_mesh_snp_flit),
      .mesh_hn_snp_credit    (mesh_hn_snp_credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned                seed;
  int unsigned                cycle;
  bit                         traffic_on;

  // directed dispatches, one per source and cycle
  bit                         directed_on;
  bit                         directed_send;
  snp_disp_t                  directed_disp;
  bit                         directed_bi_send;
  snp_disp_t                  directed_bi_disp;

  // expected flits per source, in source order
  exp_flit_t                  dir_expected           [            $];
  exp_flit_t                  bi_expected            [            $];
  int unsigned                flits_seen;
  int unsigned                bcast_flits_seen;
  int unsigned                dir_dispatches;
  int unsigned                bi_dispatches;
  int unsigned                bcast_counted_seen;
  int unsigned                bcast_full_seen;
  int unsigned                bcast_excl_seen;
  snp_flit_t                  last_bcast_flit;
  int unsigned                last_flit_cycle;

  // trackers: one dispatch each, freed when its flits and acks are done
  bit                         trk_busy               [       NumTrk];
  bit                         trk_gen                [       NumTrk];
  int unsigned                trk_flits              [       NumTrk];
  int unsigned                trk_acks               [       NumTrk];
  int unsigned                trk_free_count;

  // tracker issue to d6 delay line, holding the tracker taken at issue
  int                         issue_pipe             [    IssueToD6];
  int unsigned                issue_pct;
  int unsigned                disp_pct;
  int unsigned                bcast_pct;

  // mesh receive buffer and credit return
  int unsigned                mesh_buffers;
  int unsigned                mesh_credits_out;
  int unsigned                mesh_credits_to_return;
  int unsigned                mesh_hold              [            $];
  int unsigned                credit_pct;
  bit                         credit_held;

  // issue in every cycle that ready allows, each dispatch a named forward
  bit                         flood_issue;
  bit                         flood_form;
  int unsigned                flood_issued;
  int unsigned                flits_before_flood;

  // responses from the cores and the mesh, one a cycle
  rsp_event_t                 events                 [            $];
  int unsigned                ack_min;
  int unsigned                ack_max;
  int unsigned                bdone_min;
  int unsigned                bdone_max;
  int unsigned                counted_ack_pct;
  bit                         bdone_hold;
  int                         bdone_release;

  // named snoops per core, broadcast slots and reports, modelled from the spec
  int unsigned                outstanding_model      [     NumCores];
  bit                         slot_busy_model        [NumBcastSlots];
  logic        [NumCores-1:0] slot_mask_model        [NumBcastSlots];
  logic        [   HtagW-1:0] slot_htag_model        [NumBcastSlots];
  int unsigned                slots_in_use;
  int unsigned                slots_full_cycles;
  int unsigned                bi_split_cycles;
  int unsigned                dir_split_cycles;
  exp_report_t                bcast_reports          [            $];
  exp_report_t                bdone_reports          [            $];

  // domain mask as the unit saw it in the previous cycle
  logic        [NumCores-1:0] mask_prev;
  int unsigned                mask_mode;
  logic        [NumCores-1:0] mask_force;
  bit                         mask_forced;

  // broadcast hold as the unit saw it in the previous cycle, and the idle flag it gave
  bit                         hold_prev;
  int unsigned                hold_pct;
  bit                         hold_forced;
  bit                         idle_prev;
  bit                         slots_busy_prev;
  int unsigned                hold_cycles;
  int unsigned                held_named_flits;
  int unsigned                idle_cycles;

  // whether each ack in flight to the unit answers a named snoop
  bit                         outstanding_ack_named  [            $];

  // cycle a directed dispatch was seen in d5, and its first and last flits
  int unsigned                directed_d5_cycle;
  int unsigned                directed_first_cycle;

  int unsigned                bi_in_flight;
  bit                         acks_busy;
  int unsigned                ready_low;

  task automatic finish_fail(input string why);
    $display("RESULT shr_snp FAIL %s (cycle %0d)", why, cycle);
    $fatal(1);
  endtask

  function automatic logic [NumCores-1:0] onehot(input int unsigned core);
    logic [NumCores-1:0] m;
    m = '0;
    m[core] = 1'b1;
    return m;
  endfunction

  function automatic logic [NumCores-1:0] random_mask();
    logic        [NumCores-1:0] m;
    int unsigned                kind;
    kind = $urandom_range(9);
    if (kind < 3) begin
      m = '1;
    end else if (kind < 7) begin
      m = {$urandom, $urandom} | {$urandom, $urandom};
    end else if (kind < 9) begin
      m = '0;
      for (int i = 0; i < $urandom_range(8, 1); i++) m[$urandom_range(63)] = 1'b1;
    end else begin
      m = '0;
    end
    return m;
  endfunction

  // trackers
  function automatic int alloc_trk();
    int start;
    if (trk_free_count == 0) return -1;
    start = $urandom_range(NumTrk - 1);
    for (int i = 0; i < NumTrk; i++) begin
      int t;
      t = (start + i) % NumTrk;
      if (!trk_busy[t]) begin
        trk_busy[t]  = 1;
        trk_gen[t]   = !trk_gen[t];
        trk_flits[t] = 0;
        trk_acks[t]  = 0;
        trk_free_count--;
        return t;
      end
    end
    return -1;
  endfunction

  function automatic void release_trk(input int unsigned t);
    if (trk_busy[t] && trk_flits[t] == 0 && trk_acks[t] == 0) begin
      trk_busy[t] = 0;
      trk_free_count++;
    end
  endfunction

  function automatic logic [HtagW-1:0] trk_htag(input int unsigned t);
    return {trk_gen[t], TrkW'(t)};
  endfunction

  // requester fields as the encoder forms them: a back-invalidation names no requester, an
  // i/o operation gives the bridge's operation number and no transaction
  function automatic void set_requester(ref snp_disp_t d, input bit back_inv);
    int unsigned kind;
    kind = back_inv ? 2 : $urandom_range(2);
    d.req_core = '0;
    d.req_txn = '0;
    if (kind == 0) begin
      d.req_kind = SREQ_CORE;
      d.req_core = CoreW'($urandom);
      d.req_txn  = TxnW'($urandom);
    end else if (kind == 1) begin
      d.req_kind = SREQ_IO;
      d.req_core = CoreW'($urandom_range(NumIoOps - 1));
    end else begin
      d.req_kind = SREQ_HOME;
    end
  endfunction

  // a dispatch in one of the forms the encoder produces
  function automatic snp_disp_t random_disp(input bit back_inv, input int unsigned trk);
    snp_disp_t   d;
    int unsigned form;
    d = '0;
    d.htag = trk_htag(trk);
    d.line = LaW'({$urandom, $urandom});
    set_requester(d, back_inv);
    d.comp_follows = 1'($urandom);
    d.slot = WdbW'($urandom);
    d.fwd_op = back_inv ?
        SNP_TO_HOME : (($urandom_range(1) != 0) ? SNP_FWD_SHARED : SNP_FWD_UNIQUE);
    if ($urandom_range(99) < bcast_pct) begin
      form = $urandom_range(3);
      d.bcast = (form == 3) ? BC_FULL : BC_COUNTED;
      if (form == 0) begin
        // owner named and left out of the broadcast
        d.fwd_valid = 1'b1;
        d.fwd_core = CoreW'($urandom);
        d.fwd_op = back_inv ? SNP_TO_HOME : SNP_FWD_UNIQUE;
        d.bcast_excl_valid = 1'b1;
        d.bcast_excl = d.fwd_core;
      end else if (form == 1) begin
        // requester owns the line and is left out
        d.bcast_excl_valid = !back_inv;
        d.bcast_excl = CoreW'($urandom);
      end
      // a broadcast replaces the multicast, so any mask left in the dispatch is not sent
      if ($urandom_range(1) != 0) d.inv_mask = {$urandom, $urandom};
      return d;
    end
    d.fwd_valid = 1'($urandom);
    d.fwd_core = CoreW'($urandom);
    form = $urandom_range(29);
    if (form < 9) begin
      d.inv_mask = '0;
    end else if (form < 29) begin
      for (int i = 0; i < $urandom_range(4, 1); i++) d.inv_mask[$urandom_range(63)] = 1;
    end else begin
      d.inv_mask = {$urandom, $urandom};
    end
    if (!d.fwd_valid && d.inv_mask == '0) d.inv_mask[$urandom_range(63)] = 1;
    return d;
  endfunction

  // flits a dispatch must produce, built from the snoop channel rules
  task automatic expect_flits(input snp_disp_t d, ref exp_flit_t q[$]);
    exp_flit_t e;
    int        n;
    int        t;
    t = int'(d.htag[TrkW-1:0]);
    e.flit = '0;
    e.bcast = 0;
    e.excl = '0;
    e.flit.line = d.line;
    e.flit.htag = d.htag;
    e.flit.req_kind = d.req_kind;
    e.flit.req_core = d.req_core;
    e.flit.req_txn = d.req_txn;
    e.flit.comp_follows = d.comp_follows;
    e.flit.slot = d.slot;
    if (d.fwd_valid) begin
      e.flit.op   = d.fwd_op;
      e.flit.form = DEST_UNICAST;
      e.flit.dest = onehot(d.fwd_core);
      q.push_back(e);
      trk_flits[t]++;
    end
    if (d.bcast != BC_NONE) begin
      e.flit.op = (d.bcast == BC_FULL) ? SNP_BCAST_FULL : SNP_BCAST_COUNTED;
      e.flit.form = DEST_BROADCAST;
      e.flit.dest = '0;
      e.bcast = 1;
      e.excl = d.bcast_excl_valid ? onehot(d.bcast_excl) : '0;
      q.push_back(e);
      trk_flits[t]++;
      return;
    end
    n = $countones(d.inv_mask);
    if (n != 0) begin
      e.flit.op   = SNP_INV;
      e.flit.form = (n == 1) ? DEST_UNICAST : (n <= 4) ? DEST_MULTICAST : DEST_BROADCAST;
      e.flit.dest = d.inv_mask;
      q.push_back(e);
      trk_flits[t]++;
    end
  endtask

  function automatic bit flit_matches(input exp_flit_t e, input snp_flit_t f);
    snp_flit_t g;
    g = f;
    if (e.bcast) begin
      g.dest  = '0;
      g.bslot = '0;
    end
    return g == e.flit;
  endfunction

  function automatic void add_event(input event_kind_e kind, input int unsigned core,
                                    input logic [HtagW-1:0] htag, input bit named,
                                    input int unsigned slot, input int unsigned delay);
    rsp_event_t ev;
    ev.kind  = kind;
    ev.core  = core;
    ev.htag  = htag;
    ev.named = named;
    ev.slot  = slot;
    ev.due   = cycle + delay;
    events.push_back(ev);
  endfunction

  // a flit at the port: its place in its source's order, then what the cores and mesh will do
  task automatic port_flit(input snp_flit_t f);
    exp_flit_t                  e;
    logic        [NumCores-1:0] dest;
    int unsigned                t;
    if (mesh_credits_out == 0) finish_fail("flit without a credit");
    mesh_credits_out--;
    mesh_hold.push_back(cycle + $urandom_range(12));
    flits_seen++;
    last_flit_cycle = cycle;
    if (directed_first_cycle == 0) directed_first_cycle = cycle;
    if (dir_expected.size() != 0 && flit_matches(dir_expected[0], f)) begin
      e = dir_expected.pop_front();
    end else if (bi_expected.size() != 0 && flit_matches(bi_expected[0], f)) begin
      e = bi_expected.pop_front();
    end else begin
      $display("flit %p", f);
      if (dir_expected.size() != 0) $display("dir head %p", dir_expected[0]);
      if (bi_expected.size() != 0) $display("bi head %p", bi_expected[0]);
      finish_fail("unexpected flit");
    end
    t = f.htag[TrkW-1:0];
    trk_flits[t]--;

    if (e.bcast) begin
      dest = mask_prev & ~e.excl;
      if (f.dest != dest) begin
        $display("dest %h, expected %h", f.dest, dest);
        finish_fail("broadcast mask is not the domain mask less the exclusion");
      end
      if (int'(f.bslot) >= NumBcastSlots || slot_busy_model[f.bslot]) begin
        finish_fail($sformatf("broadcast on slot %0d, which is not free", f.bslot));
      end
      slot_busy_model[f.bslot] = 1;
      slot_mask_model[f.bslot] = dest;
      slot_htag_model[f.bslot] = f.htag;
      slots_in_use++;
      bcast_flits_seen++;
      last_bcast_flit = f;
      if (f.op == SNP_BCAST_FULL) bcast_full_seen++;
      else bcast_counted_seen++;
      if (e.excl != '0) bcast_excl_seen++;
      bcast_reports.push_back('{f.htag, (f.op == SNP_BCAST_FULL) ? AckW'($countones(dest)) : '0,
                              cycle + 1});
      add_event(EV_BDONE, 0, f.htag, 0, f.bslot, $urandom_range(bdone_max, bdone_min));
      for (int i = 0; i < NumCores; i++) begin
        if (dest[i] && (f.op == SNP_BCAST_FULL || $urandom_range(99) < counted_ack_pct)) begin
          trk_acks[t]++;
          add_event(EV_ACK, i, f.htag, 0, 0, $urandom_range(ack_max, ack_min));
        end
      end
    end else begin
      for (int i = 0; i < NumCores; i++) begin
        if (f.dest[i]) begin
          outstanding_model[i]++;
          trk_acks[t]++;
          add_event(EV_ACK, i, f.htag, 1, 0, $urandom_range(ack_max, ack_min));
        end
      end
    end
  endtask

  task automatic check_reports();
    if (snp_trk_bcast_valid) begin
      exp_report_t r;
      if (bcast_reports.size() == 0) finish_fail("broadcast report without a broadcast");
      r = bcast_reports.pop_front();
      if (r.cycle != cycle || r.htag != snp_trk_bcast_htag || r.acks != snp_trk_bcast_acks) begin
        $display("report htag %h acks %0d, expected htag %h acks %0d in cycle %0d",
                 snp_trk_bcast_htag, snp_trk_bcast_acks, r.htag, r.acks, r.cycle);
        finish_fail("broadcast report");
      end
    end
    if (bcast_reports.size() != 0 && bcast_reports[0].cycle <= cycle) begin
      finish_fail("broadcast report missing");
    end
    if (snp_trk_bdone_valid) begin
      exp_report_t r;
      if (bdone_reports.size() == 0) finish_fail("delivery report without a delivery");
      r = bdone_reports.pop_front();
      if (r.cycle != cycle || r.htag != snp_trk_bdone_htag) begin
        finish_fail("delivery report to the trackers");
      end
    end
    if (bdone_reports.size() != 0 && bdone_reports[0].cycle <= cycle) begin
      finish_fail("delivery report to the trackers missing");
    end
  endtask

  task automatic check_bcast_pending();
    logic [NumCores-1:0] pending;
    pending = '0;
    for (int s = 0; s < NumBcastSlots; s++) if (slot_busy_model[s]) pending |= slot_mask_model[s];
    if (snp_ctrl_bcast_pending != pending) begin
      $display("pending %h, expected %h", snp_ctrl_bcast_pending, pending);
      finish_fail("broadcast pending mask");
    end
  endtask

  // a named snoop is pending from the cycle its flit is at the port until its ack is seen
  task automatic check_named();
    logic [NumCores-1:0] at_port;
    at_port = '0;
    if (hn_mesh_snp_valid && hn_mesh_snp_flit.op != SNP_BCAST_COUNTED &&
        hn_mesh_snp_flit.op != SNP_BCAST_FULL) begin
      at_port = hn_mesh_snp_flit.dest;
    end
    for (int i = 0; i < NumCores; i++) begin
      if (int'(u_dut.outstanding_q[i]) != outstanding_model[i]) begin
        finish_fail($sformatf("outstanding count of core %0d", i));
      end
      if (snp_ctrl_named_pending[i] != (outstanding_model[i] != 0 || at_port[i])) begin
        finish_fail($sformatf("named pending of core %0d", i));
      end
    end
  endtask

  // no broadcast leaves while held, and idle means no slot held and none sent in that cycle
  task automatic check_hold(input snp_flit_t f, input bit valid);
    bit bcast_at_port;
    bcast_at_port = valid && (f.op == SNP_BCAST_COUNTED || f.op == SNP_BCAST_FULL);
    if (hold_prev && bcast_at_port) finish_fail("broadcast sent while held");
    if (hold_prev && valid && !bcast_at_port) held_named_flits++;
    if (hold_prev) hold_cycles++;
    if (idle_prev != (!slots_busy_prev && !bcast_at_port)) begin
      finish_fail($sformatf("broadcast idle %0d, expected %0d", idle_prev, !idle_prev));
    end
    if (idle_prev) idle_cycles++;
  endtask

  // next response: the first due event in list order, so reports overtake each other
  task automatic drive_response();
    rsp_snp_ack_valid   <= 1'b0;
    rsp_snp_bdone_valid <= 1'b0;
    foreach (events[i]) begin
      if (events[i].due <= cycle) begin
        if (events[i].kind == EV_BDONE) begin
          if (bdone_hold && bdone_release != int'(events[i].slot)) continue;
          rsp_snp_bdone_valid <= 1'b1;
          rsp_snp_bdone_slot  <= BslotW'(events[i].slot);
          if (bdone_release == int'(events[i].slot)) bdone_release = -1;
        end else begin
          rsp_snp_ack_valid <= 1'b1;
          rsp_snp_ack_src   <= CoreW'(events[i].core);
          rsp_snp_ack_htag  <= events[i].htag;
          if (events[i].named) outstanding_ack_named.push_back(1);
          else outstanding_ack_named.push_back(0);
        end
        events.delete(i);
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      dir_snp_valid_d6 <= 1'b0;
      dir_bi_valid_d6 <= 1'b0;
      rsp_snp_ack_valid <= 1'b0;
      rsp_snp_bdone_valid <= 1'b0;
      mesh_hn_snp_credit <= 1'b0;
      ctrl_snp_domain_mask <= '1;
      mask_prev = '1;
      ctrl_snp_bcast_hold <= 1'b0;
      hold_prev = 0;
      idle_prev = 1;
      slots_busy_prev = 0;
      foreach (issue_pipe[i]) issue_pipe[i] = -1;
    end else begin
      cycle++;

      // counts and reports against the model
      check_reports();
      check_named();
      if (!snp_trk_ready) ready_low++;

      // flit at the port, then the slots and pending mask it leaves
      check_hold(hn_mesh_snp_flit, hn_mesh_snp_valid);
      if (hn_mesh_snp_valid) port_flit(hn_mesh_snp_flit);
      check_bcast_pending();
      idle_prev = snp_ctrl_bcast_idle;
      slots_busy_prev = (slots_in_use != 0);
      if (slots_in_use == NumBcastSlots) slots_full_cycles++;
      if (u_dut.bi_fwd_done_q && bi_snp_valid && bi_snp_disp.bcast != BC_NONE && !snp_bi_ready) begin
        bi_split_cycles++;
      end
      if (u_dut.cand_fwd_done[0] && u_dut.cand_bcast_next[0] && !u_dut.disp_pop) begin
        dir_split_cycles++;
      end

      // responses seen by the unit this cycle
      if (rsp_snp_ack_valid) begin
        int unsigned t;
        t = rsp_snp_ack_htag[TrkW-1:0];
        if (outstanding_ack_named.pop_front()) outstanding_model[rsp_snp_ack_src]--;
        trk_acks[t]--;
        release_trk(t);
      end
      if (rsp_snp_bdone_valid) begin
        slot_busy_model[rsp_snp_bdone_slot] = 0;
        slots_in_use--;
        bdone_reports.push_back('{slot_htag_model[rsp_snp_bdone_slot], '0, cycle + 1});
      end
      if (hn_mesh_snp_valid) release_trk(hn_mesh_snp_flit.htag[TrkW-1:0]);

      // dispatches seen by the unit this cycle
      if (dir_snp_valid_d6) begin
        if (directed_on) begin
          directed_d5_cycle = cycle;
          directed_first_cycle = 0;
        end
        expect_flits(dir_snp_disp_d6, dir_expected);
        dir_dispatches++;
        release_trk(dir_snp_disp_d6.htag[TrkW-1:0]);
      end
      if (dir_bi_valid_d6) begin
        expect_flits(dir_bi_snp_d6, bi_expected);
        bi_dispatches++;
      end
      if (snp_bi_ready && bi_snp_valid) bi_in_flight--;

      // broadcast hold for the next cycle
      hold_prev = ctrl_snp_bcast_hold;
      if (hold_forced) begin
        ctrl_snp_bcast_hold <= 1'b1;
      end else if (hold_pct != 0 && $urandom_range(999) < hold_pct) begin
        ctrl_snp_bcast_hold <= !ctrl_snp_bcast_hold;
      end else if (hold_pct == 0) begin
        ctrl_snp_bcast_hold <= 1'b0;
      end

      // domain mask for the next cycle
      mask_prev = ctrl_snp_domain_mask;
      if (mask_forced) begin
        ctrl_snp_domain_mask <= mask_force;
      end else if (mask_mode == 0) begin
        ctrl_snp_domain_mask <= '1;
      end else if (mask_mode == 2 || (mask_mode == 1 && $urandom_range(99) < 10)) begin
        ctrl_snp_domain_mask <= random_mask();
      end

      // mesh credit return, one per cycle
      mesh_hn_snp_credit <= 1'b0;
      if (mesh_hold.size() != 0 && mesh_hold[0] <= cycle) begin
        void'(mesh_hold.pop_front());
        mesh_credits_to_return++;
      end
      if (!credit_held && mesh_credits_to_return != 0 && $urandom_range(99) < credit_pct) begin
        mesh_credits_to_return--;
        mesh_credits_out++;
        mesh_hn_snp_credit <= 1'b1;
      end

      drive_response();

      // trackers bound the named snoops per core, modelled by holding issue while any core is busy
      acks_busy = (events.size() > EventBusy);
      foreach (outstanding_model[i]) if (outstanding_model[i] >= AckBusy) acks_busy = 1;

      // tracker issue, seen at d6 six cycles later
      dir_snp_valid_d6 <= 1'b0;
      if (issue_pipe[IssueToD6-1] >= 0) begin
        int t;
        t = issue_pipe[IssueToD6-1];
        if (flood_form) begin
          dir_snp_valid_d6 <= 1'b1;
          dir_snp_disp_d6  <= forward_disp(t);
        end else if ($urandom_range(99) < disp_pct) begin
          dir_snp_valid_d6 <= 1'b1;
          dir_snp_disp_d6  <= random_disp(1'b0, t);
        end else begin
          release_trk(t);
        end
      end
      for (int i = IssueToD6 - 1; i > 0; i--) issue_pipe[i] = issue_pipe[i-1];
      issue_pipe[0] = -1;
      if (traffic_on && !acks_busy && snp_trk_ready && trk_free_count > TrkSpare && ($urandom_range(
              99
          ) < issue_pct)) begin
        issue_pipe[0] = alloc_trk();
      end
      if (flood_issue && snp_trk_ready) begin
        issue_pipe[0] = alloc_trk();
        flood_issued++;
      end
      if (directed_on) begin
        dir_snp_valid_d6 <= directed_send;
        dir_snp_disp_d6  <= directed_disp;
        directed_send = 0;
      end

      // victims, bounded by the eviction-class trackers
      dir_bi_valid_d6 <= 1'b0;
      if (traffic_on && !acks_busy && (bi_in_flight < BiLimit) && trk_free_count > TrkSpare &&
          ($urandom_range(
              99
          ) < 15)) begin
        dir_bi_valid_d6 <= 1'b1;
        dir_bi_snp_d6   <= random_disp(1'b1, alloc_trk());
        bi_in_flight++;
      end
      if (directed_on && directed_bi_send) begin
        dir_bi_valid_d6 <= 1'b1;
        dir_bi_snp_d6   <= directed_bi_disp;
        bi_in_flight++;
        directed_bi_send = 0;
      end
    end
  end

  // directed dispatches, sent at the next edge while the unit is ready for them
  task automatic send_dir(input snp_disp_t d);
    @(negedge clk);
    while (!snp_trk_ready) @(negedge clk);
    directed_disp = d;
    directed_send = 1;
    @(posedge clk);
  endtask

  task automatic send_bi(input snp_disp_t d);
    @(negedge clk);
    directed_bi_disp = d;
    directed_bi_send = 1;
    @(posedge clk);
  endtask

  function automatic snp_disp_t plain_disp(input int unsigned trk);
    snp_disp_t d;
    d = '0;
    d.htag = trk_htag(trk);
    d.line = LaW'({$urandom, $urandom});
    set_requester(d, 1'b0);
    d.slot = WdbW'($urandom);
    return d;
  endfunction

  function automatic snp_disp_t forward_disp(input int unsigned trk);
    snp_disp_t d;
    d = plain_disp(trk);
    d.fwd_valid = 1'b1;
    d.fwd_op = SNP_FWD_SHARED;
    d.fwd_core = CoreW'($urandom);
    return d;
  endfunction

  task automatic wait_quiet();
    wait (events.size() == 0 && dir_expected.size() == 0 && bi_expected.size() == 0 &&
          mesh_hold.size() == 0 && mesh_credits_to_return == 0 && bcast_reports.size() == 0);
    repeat (10) @(posedge clk);
  endtask

  // cycles from d5 to the first and the last flit of a directed dispatch
  task automatic check_latency(input int unsigned first, input int unsigned last,
                               input string what);
    if (directed_first_cycle != directed_d5_cycle + first ||
        last_flit_cycle != directed_d5_cycle + last) begin
      finish_fail($sformatf(
                  "%s: flits after %0d and %0d cycles, expected %0d and %0d",
                  what,
                  directed_first_cycle - directed_d5_cycle,
                  last_flit_cycle - directed_d5_cycle,
                  first,
                  last
                  ));
    end
  endtask

  initial begin
    snp_disp_t   d;
    int unsigned bcast_base;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    cycle = 0;
    traffic_on = 0;
    directed_on = 0;
    directed_send = 0;
    directed_bi_send = 0;
    flits_seen = 0;
    bcast_flits_seen = 0;
    dir_dispatches = 0;
    bi_dispatches = 0;
    bcast_counted_seen = 0;
    bcast_full_seen = 0;
    bcast_excl_seen = 0;
    mesh_buffers = 8;
    mesh_credits_out = 0;
    mesh_credits_to_return = mesh_buffers;
    credit_pct = 100;
    credit_held = 0;
    flood_issue = 0;
    flood_form = 0;
    flood_issued = 0;
    issue_pct = 0;
    disp_pct = 0;
    bcast_pct = 40;
    ack_min = 2;
    ack_max = 40;
    bdone_min = 2;
    bdone_max = 40;
    counted_ack_pct = 30;
    bdone_hold = 0;
    bdone_release = -1;
    mask_mode = 0;
    mask_forced = 0;
    hold_pct = 0;
    hold_forced = 0;
    hold_cycles = 0;
    held_named_flits = 0;
    idle_cycles = 0;
    directed_d5_cycle = 0;
    directed_first_cycle = 0;
    slots_in_use = 0;
    slots_full_cycles = 0;
    bi_split_cycles = 0;
    dir_split_cycles = 0;
    bi_in_flight = 0;
    ready_low = 0;
    trk_free_count = NumTrk;
    foreach (trk_busy[i]) trk_busy[i] = 0;
    foreach (trk_gen[i]) trk_gen[i] = 0;
    foreach (outstanding_model[i]) outstanding_model[i] = 0;
    foreach (slot_busy_model[i]) slot_busy_model[i] = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (20) @(posedge clk);
    directed_on = 1;

    // idle latency, a forward and an invalidation from one dispatch
    d = plain_disp(alloc_trk());
    d.fwd_valid = 1'b1;
    d.fwd_op = SNP_FWD_UNIQUE;
    d.fwd_core = 6'd17;
    d.inv_mask = 64'h0000_0100_0000_0003;
    send_dir(d);
    repeat (10) @(posedge clk);
    check_latency(1, 2, "forward and invalidation");
    wait_quiet();

    // idle latency of a broadcast, and its report one cycle after the port
    d = plain_disp(alloc_trk());
    d.bcast = BC_COUNTED;
    send_dir(d);
    repeat (10) @(posedge clk);
    check_latency(1, 1, "counted broadcast");
    if (last_bcast_flit.dest != '1) finish_fail("counted broadcast without exclusion");
    wait_quiet();

    // named forward, then the counted broadcast to every other core
    d = plain_disp(alloc_trk());
    d.bcast = BC_COUNTED;
    d.fwd_valid = 1'b1;
    d.fwd_op = SNP_FWD_UNIQUE;
    d.fwd_core = 6'd9;
    d.bcast_excl_valid = 1'b1;
    d.bcast_excl = 6'd9;
    send_dir(d);
    repeat (10) @(posedge clk);
    check_latency(1, 2, "forward and broadcast");
    if (last_bcast_flit.dest != ~(64'd1 << 9)) finish_fail("exclusion of the owner");
    wait_quiet();

    // full-ack count of a known mask: 37 cores
    mask_forced = 1;
    mask_force  = 64'h0000_001f_ffff_ffff;
    repeat (2) @(posedge clk);
    d = plain_disp(alloc_trk());
    d.bcast = BC_FULL;
    send_dir(d);
    wait (snp_trk_bcast_valid);
    if (snp_trk_bcast_acks != 7'd37) finish_fail("full-ack count of 37 cores");
    wait_quiet();
    mask_forced = 0;
    repeat (2) @(posedge clk);

    // a held broadcast waits while a victim's named snoop goes out, and goes once released
    hold_forced = 1;
    repeat (2) @(posedge clk);
    bcast_base = bcast_flits_seen;
    d = plain_disp(alloc_trk());
    d.bcast = BC_FULL;
    send_dir(d);
    d = plain_disp(alloc_trk());
    d.fwd_valid = 1'b1;
    d.fwd_op = SNP_TO_HOME;
    d.fwd_core = 6'd21;
    set_requester(d, 1'b1);
    send_bi(d);
    repeat (30) @(posedge clk);
    if (bcast_flits_seen != bcast_base) finish_fail("broadcast sent while held");
    if (bi_expected.size() != 0) finish_fail("victim snoop held behind a held broadcast");
    if (snp_ctrl_bcast_idle != 1'b1) finish_fail("not idle with broadcasts held and no slot");
    hold_forced = 0;
    wait_quiet();
    if (bcast_flits_seen != bcast_base + 1) finish_fail("held broadcast not sent after release");

    // slot exhaustion: ten broadcasts with no delivery report
    bdone_hold = 1;
    bcast_base = bcast_flits_seen;
    for (int i = 0; i < 10; i++) begin
      d = plain_disp(alloc_trk());
      d.bcast = (i % 3 == 0) ? BC_FULL : BC_COUNTED;
      send_dir(d);
    end
    d = plain_disp(alloc_trk());
    d.inv_mask = 64'h0000_0000_0000_0300;
    send_dir(d);
    repeat (40) @(posedge clk);
    if (bcast_flits_seen - bcast_base != NumBcastSlots || slots_in_use != NumBcastSlots) begin
      finish_fail($sformatf(
                  "%0d broadcasts sent with every slot held", bcast_flits_seen - bcast_base));
    end

    // a victim's named snoop goes ahead while the pipeline's broadcasts wait
    d = plain_disp(alloc_trk());
    d.fwd_valid = 1'b1;
    d.fwd_op = SNP_TO_HOME;
    d.fwd_core = 6'd3;
    set_requester(d, 1'b1);
    send_bi(d);
    repeat (20) @(posedge clk);
    if (bi_expected.size() != 0) finish_fail("victim snoop held behind a broadcast");
    if (dir_expected.size() != 3) finish_fail("queued dispatches overtaken");
    if (bcast_flits_seen - bcast_base != NumBcastSlots)
      finish_fail("broadcast sent on a held slot");

    // reports out of order: slot 5, then slot 2, then the rest in reverse
    bdone_release = 5;
    wait (bcast_flits_seen - bcast_base == NumBcastSlots + 1);
    @(posedge clk);
    if (last_bcast_flit.bslot != 3'd5) finish_fail("broadcast not on the one free slot 5");
    bdone_release = 2;
    wait (bcast_flits_seen - bcast_base == NumBcastSlots + 2);
    @(posedge clk);
    if (last_bcast_flit.bslot != 3'd2) finish_fail("broadcast not on the one free slot 2");
    for (int s = NumBcastSlots - 1; s >= 0; s--) begin
      if (slot_busy_model[s]) begin
        bdone_release = s;
        wait (bdone_release < 0);
        @(posedge clk);
      end
    end
    bdone_hold = 0;
    wait_quiet();
    if (slots_in_use != 0) finish_fail("slots held after every report");

    // full-ack counts while the domain mask changes every cycle
    mask_mode = 2;
    for (int i = 0; i < 24; i++) begin
      d = plain_disp(alloc_trk());
      d.bcast = BC_FULL;
      send_dir(d);
      if (i % 4 == 0) begin
        d = plain_disp(alloc_trk());
        d.bcast = BC_FULL;
        d.slot = WdbW'(i);
        set_requester(d, 1'b1);
        send_bi(d);
      end
    end
    wait_quiet();
    mask_mode   = 0;

    // credits held back: the unit spends the ones it has on single forwards
    credit_held = 1;
    for (int i = 0; i < mesh_buffers; i++) begin
      d = plain_disp(alloc_trk());
      d.fwd_valid = 1'b1;
      d.fwd_op = SNP_FWD_SHARED;
      d.fwd_core = CoreW'(i);
      send_dir(d);
    end
    repeat (20) @(posedge clk);
    if (mesh_credits_out != 0 || dir_expected.size() != 0) begin
      finish_fail("snoop credits not spent before the hold");
    end
    directed_on = 0;

    // an issue in every cycle that ready allows, none of which can be sent
    @(negedge clk);
    flits_before_flood = flits_seen;
    flood_form = 1;
    flood_issue = 1;
    repeat (FloodCycles) @(posedge clk);
    @(negedge clk);
    flood_issue = 0;
    repeat (IssueToD6 + 2) @(posedge clk);
    flood_form = 0;
    if (flits_seen != flits_before_flood) finish_fail("flit sent during the hold");
    if (snp_trk_ready) finish_fail("ready with the dispatch queue full");
    if (flood_issued != DispQueueEntries) begin
      finish_fail(
          $sformatf(
          "%0d dispatches issued during the hold, expected %0d", flood_issued, DispQueueEntries));
    end

    // credits back: every dispatch of the hold leaves, in issue order
    credit_held = 0;
    repeat (FloodDrainCycles) @(posedge clk);
    if (dir_expected.size() != 0) begin
      finish_fail($sformatf("%0d dispatches of the hold lost", dir_expected.size()));
    end
    wait_quiet();
    $display("credit hold: %0d dispatches issued and sent", flood_issued);
    repeat (2) @(posedge clk);
    $display("directed: %0d broadcasts, %0d flits", bcast_flits_seen, flits_seen);

    // random traffic in phases of load, credit return, report delay and mask changes
    @(negedge clk);
    traffic_on = 1;
    for (int phase = 0; phase < 6; phase++) begin
      issue_pct  = (phase % 2 == 0) ? 90 : 40;
      disp_pct   = (phase % 3 == 0) ? 90 : 50;
      credit_pct = (phase % 3 == 1) ? 20 : 90;
      bdone_min  = (phase % 2 == 1) ? 30 : 2;
      bdone_max  = (phase % 2 == 1) ? 120 : 40;
      bcast_pct  = (phase % 2 == 1) ? 8 : 30;
      mask_mode  = phase % 3;
      hold_pct   = (phase % 2 == 0) ? 30 : 0;
      repeat (Cycles / 6) @(posedge clk);
    end
    hold_pct   = 0;
    traffic_on = 0;
    credit_pct = 100;
    repeat (100) @(posedge clk);
    wait_quiet();
    $display("%0d pipeline dispatches, %0d victims, %0d flits", dir_dispatches, bi_dispatches,
             flits_seen);
    $display("%0d counted and %0d full-ack broadcasts, %0d with an exclusion", bcast_counted_seen,
             bcast_full_seen, bcast_excl_seen);
    $display("%0d cycles with every broadcast slot held", slots_full_cycles);
    $display("%0d and %0d cycles with a pipeline or victim forward sent and its broadcast waiting",
             dir_split_cycles, bi_split_cycles);
    $display("%0d cycles with snp_trk_ready low", ready_low);
    $display("%0d cycles with broadcasts held, %0d named flits sent meanwhile, %0d idle cycles",
             hold_cycles, held_named_flits, idle_cycles);
    if (dir_expected.size() != 0 || bi_expected.size() != 0) finish_fail("flits missing");
    if (events.size() != 0) finish_fail("responses still pending");
    foreach (outstanding_model[i]) begin
      if (u_dut.outstanding_q[i] != '0) finish_fail("outstanding count not zero at the end");
    end
    if (snp_ctrl_bcast_pending != '0 || slots_in_use != 0) finish_fail("broadcasts pending");
    if (trk_free_count != NumTrk) finish_fail("trackers not all released");
    if (mesh_credits_out != mesh_buffers) finish_fail("credits not all returned");
    if (ready_low == 0) finish_fail("dispatch queue never reached its slack");
    if (slots_full_cycles == 0) finish_fail("broadcast slots never ran out");
    if (dir_split_cycles == 0 || bi_split_cycles == 0) finish_fail("split dispatches not seen");
    if (dir_dispatches < 1000 || bi_dispatches < 1000) finish_fail("too little traffic");
    if (hold_cycles < 1000 || held_named_flits < 100) finish_fail("too little traffic under hold");
    if (bcast_counted_seen < 500 || bcast_full_seen < 100 || bcast_excl_seen < 200) begin
      finish_fail("too few broadcasts");
    end
    $display("RESULT shr_snp PASS");
    $finish;
  end

  initial begin
    repeat (Cycles * 3) @(posedge clk);
    $display("RESULT shr_snp FAIL watchdog");
    $fatal(1);
  end

endmodule
