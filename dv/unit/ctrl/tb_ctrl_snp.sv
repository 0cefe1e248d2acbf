// the models keep behavioural state updated in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
module tb_ctrl_snp;
  import lhn_pkg::*;

  localparam logic [ApbAddrW-1:0] DomainCtl = 12'h000;
  localparam logic [ApbAddrW-1:0] IrqSts = 12'h040;
  localparam logic [ApbAddrW-1:0] IrqEn = 12'h044;
  localparam logic [31:0] OpJoin = 32'h40;
  localparam logic [31:0] OpLeave = 32'h80;
  localparam logic [31:0] IrqDomain = 32'h2;
  localparam int unsigned MeshBuffers = 8;
  localparam int unsigned Watchdog = 2000000;

  typedef enum int {
    KIND_BCAST,
    KIND_FWD,
    KIND_INV
  } kind_e;

  typedef struct {
    bit               ack;
    int unsigned      core;
    logic [HtagW-1:0] htag;
    int unsigned      slot;
    int unsigned      due;
  } event_t;

  logic                     clk;
  logic                     rst_n;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic      [ApbAddrW-1:0] paddr;
  logic      [ApbDataW-1:0] pwdata;
  logic      [ApbDataW-1:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     irq;
  logic      [NumCores-1:0] refuse;
  logic      [   CoreW-1:0] query_core;
  logic      [NumCores-1:0] mask;
  logic                     hold;
  logic                     bcast_idle;
  logic      [NumCores-1:0] named_pending;
  logic      [NumCores-1:0] bcast_pending;
  logic                     walk_valid;
  walk_cmd_t                walk;
  logic                     walk_ready;
  logic                     walk_done;
  logic                     dir_snp_valid_d5;
  snp_disp_t                dir_snp_disp_d5;
  logic                     snp_trk_ready;
  logic                     snp_bi_ready;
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

  lhn_ctrl u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_hn_psel           (psel),
      .apb_hn_penable        (penable),
      .apb_hn_pwrite         (pwrite),
      .apb_hn_paddr          (paddr),
      .apb_hn_pwdata         (pwdata),
      .hn_apb_prdata         (prdata),
      .hn_apb_pready         (pready),
      .hn_apb_pslverr        (pslverr),
      .ctrl_irq              (irq),
      .dir_init_done         (1'b1),
      .ctrl_dir_retired_ways (),
      .dir_ctrl_ecc_valid    (1'b0),
      .dir_ctrl_ecc          ('0),
      .ctrl_dir_inject_valid (),
      .ctrl_dir_inject       (),
      .dir_ctrl_inject_done  (1'b0),
      .ctrl_trk_quota        (),
      .trk_ctrl_usage        ('0),
      .ctrl_ing_refuse       (refuse),
      .ctrl_query_core       (query_core),
      .ing_ctrl_core_busy    (1'b0),
      .trk_ctrl_core_busy    (1'b0),
      .ctrl_snp_domain_mask  (mask),
      .ctrl_snp_bcast_hold   (hold),
      .snp_ctrl_bcast_idle   (bcast_idle),
      .snp_ctrl_named_pending(named_pending),
      .snp_ctrl_bcast_pending(bcast_pending),
      .ctrl_bi_walk_valid    (walk_valid),
      .ctrl_bi_walk          (walk),
      .bi_ctrl_walk_ready    (walk_ready),
      .bi_ctrl_walk_done     (walk_done)
  );

  lhn_snoop_issue u_snoop_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dir_snp_valid_d6      (dir_snp_valid_d5),
      .dir_snp_disp_d6       (dir_snp_disp_d5),
      .snp_trk_ready         (snp_trk_ready),
      .bi_snp_valid          (1'b0),
      .bi_snp_disp           ('0),
      .snp_bi_ready          (snp_bi_ready),
      .ctrl_snp_domain_mask  (mask),
      .ctrl_snp_bcast_hold   (hold),
      .snp_ctrl_bcast_idle   (bcast_idle),
      .snp_ctrl_bcast_pending(bcast_pending),
      .snp_ctrl_named_pending(named_pending),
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

  string       name;
  int unsigned seed;
  int unsigned cycle;

  task automatic fail(input string why);
    $display("RESULT %s FAIL %s (cycle %0d, seed %0d)", name, why, cycle, seed);
    $fatal(1);
  endtask

  // traffic state: trackers, named snoops and broadcasts in flight as seen at the port
  bit                         traffic_on;
  int unsigned                trk_left      [       NumTrk];
  bit                         trk_busy      [       NumTrk];
  int unsigned                named_out     [     NumCores];
  int unsigned                named_unsent  [     NumCores];
  logic        [NumCores-1:0] bcast_mask    [NumBcastSlots];
  bit                         bcast_out     [NumBcastSlots];
  event_t                     events        [            $];
  int unsigned                credits_due   [            $];
  int unsigned                credits_start;
  logic        [NumCores-1:0] no_named;
  bit                         walk_running;
  bit                         walk_scan;
  int unsigned                walk_core;
  int unsigned                walk_done_at;
  logic        [NumCores-1:0] mask_prev;
  int unsigned                bcast_flits;
  int unsigned                named_flits;
  int unsigned                held_cycles;
  int unsigned                mask_falls;
  int unsigned                mask_rises;
  int unsigned                busy_at_fall;

  function automatic int pick_core(input logic [NumCores-1:0] allowed);
    int c;
    for (int n = 0; n < 200; n++) begin
      c = $urandom_range(NumCores - 1);
      if (allowed[c]) return c;
    end
    return -1;
  endfunction

  function automatic int free_trk();
    for (int n = 0; n < 20; n++) begin
      int t;
      t = $urandom_range(NumTrk - 1);
      if (!trk_busy[t]) return t;
    end
    return -1;
  endfunction

  function automatic void release_step(input int unsigned t);
    trk_left[t]--;
    if (trk_left[t] == 0) trk_busy[t] = 0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      dir_snp_valid_d5 <= 1'b0;
      rsp_snp_ack_valid <= 1'b0;
      rsp_snp_bdone_valid <= 1'b0;
      mesh_hn_snp_credit <= 1'b0;
      walk_ready <= 1'b0;
      walk_done <= 1'b0;
      credits_start = MeshBuffers;
    end else begin
      // flit at the port
      if (hn_mesh_snp_valid) begin
        snp_flit_t   f;
        int unsigned t;
        f = hn_mesh_snp_flit;
        t = int'(f.htag[TrkW-1:0]);
        credits_due.push_back(cycle + $urandom_range(10, 1));
        if (f.op == SNP_BCAST_COUNTED || f.op == SNP_BCAST_FULL) begin
          if ((f.dest & ~mask_prev) != '0) fail("broadcast to a core outside the mask");
          bcast_out[f.bslot]  = 1;
          bcast_mask[f.bslot] = f.dest;
          bcast_flits++;
          events.push_back('{0, 0, f.htag, f.bslot, cycle + $urandom_range(80, 3)});
        end else begin
          for (int c = 0; c < NumCores; c++) begin
            if (f.dest[c]) begin
              named_out[c]++;
              named_unsent[c]--;
              named_flits++;
              events.push_back('{1, c, f.htag, 0, cycle + $urandom_range(40, 2)});
            end
          end
        end
        release_step(t);
      end

      // leave and join rules against the snoops in flight
      for (int c = 0; c < NumCores; c++) begin
        if (mask_prev[c] && !mask[c]) begin
          mask_falls++;
          if (named_out[c] != 0) fail($sformatf("core %0d left with a named snoop unanswered", c));
          for (int s = 0; s < NumBcastSlots; s++)
          if (bcast_out[s] && bcast_mask[s][c]) busy_at_fall++;
        end
        if (!mask_prev[c] && mask[c]) begin
          mask_rises++;
          for (int s = 0; s < NumBcastSlots; s++) begin
            if (bcast_out[s]) fail($sformatf("core %0d joined with a broadcast in flight", c));
          end
        end
      end
      if (hold) held_cycles++;
      mask_prev = mask;

      // responses, one ack and one delivery report per cycle
      rsp_snp_ack_valid   <= 1'b0;
      rsp_snp_bdone_valid <= 1'b0;
      begin
        bit ack_sent;
        bit bdone_sent;
        ack_sent   = 0;
        bdone_sent = 0;
        for (int i = 0; i < events.size(); i++) begin
          if (events[i].due > cycle) continue;
          if (events[i].ack && !ack_sent) begin
            ack_sent = 1;
            rsp_snp_ack_valid <= 1'b1;
            rsp_snp_ack_src   <= CoreW'(events[i].core);
            rsp_snp_ack_htag  <= events[i].htag;
            named_out[events[i].core]--;
            release_step(events[i].htag[TrkW-1:0]);
            events.delete(i);
            i--;
          end else if (!events[i].ack && !bdone_sent) begin
            bdone_sent = 1;
            rsp_snp_bdone_valid <= 1'b1;
            rsp_snp_bdone_slot  <= BslotW'(events[i].slot);
            bcast_out[events[i].slot] = 0;
            release_step(events[i].htag[TrkW-1:0]);
            events.delete(i);
            i--;
          end
        end
      end

      // link credits, the initial ones first
      mesh_hn_snp_credit <= 1'b0;
      if (credits_start != 0) begin
        credits_start--;
        mesh_hn_snp_credit <= 1'b1;
      end else if (credits_due.size() != 0 && credits_due[0] <= cycle) begin
        void'(credits_due.pop_front());
        mesh_hn_snp_credit <= 1'b1;
      end

      // dispatches; a core whose scan has started is named no more
      dir_snp_valid_d5 <= 1'b0;
      if (traffic_on && snp_trk_ready && $urandom_range(99) < 30) begin
        int        t;
        int        c0;
        int        c1;
        kind_e     kind;
        snp_disp_t d;
        t = free_trk();
        c0 = pick_core(mask & ~no_named);
        c1 = pick_core(mask & ~no_named);
        kind = kind_e'($urandom_range(2));
        if (t >= 0 && c0 >= 0 && c1 >= 0 && (kind == KIND_BCAST || c0 != c1)) begin
          d = '0;
          d.htag = HtagW'(t);
          d.line = LaW'($urandom);
          case (kind)
            KIND_BCAST: d.bcast = ($urandom_range(1) == 0) ? BC_COUNTED : BC_FULL;
            KIND_FWD: begin
              d.fwd_valid = 1'b1;
              d.fwd_op = SNP_FWD_SHARED;
              d.fwd_core = CoreW'(c0);
            end
            default: begin
              d.inv_mask[c0] = 1'b1;
              d.inv_mask[c1] = 1'b1;
            end
          endcase
          if (kind == KIND_FWD) named_unsent[c0]++;
          if (kind == KIND_INV) begin
            named_unsent[c0]++;
            named_unsent[c1]++;
          end
          trk_busy[t] = 1;
          trk_left[t] = 1 + ((kind == KIND_INV) ? 2 : 1);
          dir_snp_valid_d5 <= 1'b1;
          dir_snp_disp_d5  <= d;
        end
      end

      // walk engine: a scan removes the core from every entry when it starts, and ends only
      // once the transactions that named the core before have sent their snoops
      walk_done <= 1'b0;
      if (walk_valid && walk_ready) begin
        walk_running = 1;
        walk_core = walk.core;
        walk_scan = (walk.kind == WALK_SCAN);
        walk_done_at = cycle + $urandom_range(60, 5);
        if (walk_scan) no_named[walk.core] = 1'b1;
      end
      if (walk_running && walk_scan && cycle == walk_done_at && named_unsent[walk_core] != 0) begin
        walk_done_at++;
      end
      if (walk_running && cycle == walk_done_at) begin
        walk_running = 0;
        walk_done <= 1'b1;
      end
      walk_ready <= ($urandom_range(99) < 50);
    end
  end

  // apb access between falling edges
  task automatic apb(input bit write, input logic [ApbAddrW-1:0] addr,
                     input logic [ApbDataW-1:0] wdata, output bit err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (!pready) fail("PREADY low in the access cycle");
    err = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic domain_op(input logic [31:0] op, input int unsigned core);
    bit err;
    apb(1'b1, DomainCtl, op | 32'(core), err);
    if (err) fail($sformatf("domain operation %h on core %0d refused", op, core));
    wait (irq);
    @(negedge clk);
    apb(1'b1, IrqSts, IrqDomain, err);
    if (op == OpLeave) begin
      for (int s = 0; s < NumBcastSlots; s++) begin
        if (bcast_out[s] && bcast_mask[s][core]) begin
          fail($sformatf("leave of core %0d done with a broadcast to it in flight", core));
        end
      end
      if (mask[core] || !refuse[core]) fail("mask or refusal after a leave");
    end else begin
      if (!mask[core] || refuse[core]) fail("mask or refusal after a join");
      no_named[core] = 1'b0;
    end
  endtask

  initial begin
    bit err;
    int c;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    cycle = 0;
    traffic_on = 0;
    no_named = '0;
    walk_running = 0;
    mask_prev = '1;
    bcast_flits = 0;
    named_flits = 0;
    held_cycles = 0;
    mask_falls = 0;
    mask_rises = 0;
    busy_at_fall = 0;
    foreach (trk_busy[i]) trk_busy[i] = 0;
    foreach (named_out[i]) named_out[i] = 0;
    foreach (named_unsent[i]) named_unsent[i] = 0;
    foreach (bcast_out[i]) bcast_out[i] = 0;
    if (!$value$plusargs("name=%s", name)) name = "ctrl_snp";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    apb(1'b1, IrqEn, IrqDomain, err);
    traffic_on = 1;
    repeat (200) @(negedge clk);

    // cores leave and join while snoops and broadcasts run
    for (int n = 0; n < 60; n++) begin
      if ($countones(mask) > 40 || $urandom_range(1) == 0) begin
        c = pick_core(mask);
        if (c >= 0 && $countones(mask) > 1) domain_op(OpLeave, c);
      end else begin
        c = pick_core(~mask);
        if (c >= 0) domain_op(OpJoin, c);
      end
      repeat ($urandom_range(50)) @(negedge clk);
    end
    traffic_on = 0;
    repeat (300) @(negedge clk);
    $display("%0d broadcast and %0d named flits, %0d leaves, %0d joins, %0d held cycles",
             bcast_flits, named_flits, mask_falls, mask_rises, held_cycles);
    $display("%0d broadcasts in flight to a leaving core when its mask bit was cleared",
             busy_at_fall);
    if (mask_falls < 20 || mask_rises < 10 || busy_at_fall < 5 || held_cycles < 100) begin
      fail("too few cases");
    end
    $display("RESULT %s PASS", name);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    fail("watchdog");
  end

endmodule
/* verilator lint_on BLKSEQ */
