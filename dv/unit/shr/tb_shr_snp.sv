module tb_shr_snp;
  import lhn_pkg::*;

  localparam int unsigned Cycles = 30000;
  // issue is sampled at the edge that ends d0, so four more edges reach d5
  localparam int unsigned IssueToD5 = 4;
  localparam int unsigned BiLimit = 16;
  localparam int unsigned AckBusy = 80;

  logic                  clk;
  logic                  rst_n;
  logic                  dir_snp_valid_d5;
  snp_disp_t             dir_snp_disp_d5;
  logic                  snp_trk_ready;
  logic                  dir_bi_valid_d5;
  snp_disp_t             dir_bi_snp_d5;
  logic                  bi_snp_valid;
  snp_disp_t             bi_snp_disp;
  logic                  snp_bi_ready;
  logic                  rsp_snp_ack_valid;
  logic      [CoreW-1:0] rsp_snp_ack_src;
  logic                  hn_mesh_snp_valid;
  snp_flit_t             hn_mesh_snp_flit;
  logic                  mesh_hn_snp_credit;

  lhn_bi_engine u_bi_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .dir_bi_valid_d5(dir_bi_valid_d5),
      .dir_bi_snp_d5  (dir_bi_snp_d5),
      .bi_snp_valid   (bi_snp_valid),
      .bi_snp_disp    (bi_snp_disp),
      .snp_bi_ready   (snp_bi_ready)
  );

  lhn_snoop_issue u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .dir_snp_valid_d5  (dir_snp_valid_d5),
      .dir_snp_disp_d5   (dir_snp_disp_d5),
      .snp_trk_ready     (snp_trk_ready),
      .bi_snp_valid      (bi_snp_valid),
      .bi_snp_disp       (bi_snp_disp),
      .snp_bi_ready      (snp_bi_ready),
      .rsp_snp_ack_valid (rsp_snp_ack_valid),
      .rsp_snp_ack_src   (rsp_snp_ack_src),
      .hn_mesh_snp_valid (hn_mesh_snp_valid),
      .hn_mesh_snp_flit  (hn_mesh_snp_flit),
      .mesh_hn_snp_credit(mesh_hn_snp_credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed;
  int unsigned cycle;
  bit          traffic_on;
  bit          directed_on;
  bit          directed_send;
  snp_disp_t   directed_disp;

  // expected flits per source, in source order
  snp_flit_t   dir_expected           [        $];
  snp_flit_t   bi_expected            [        $];
  int unsigned flits_seen;
  int unsigned dir_dispatches;
  int unsigned bi_dispatches;

  // tracker issue to d5 delay line
  bit          issue_pipe             [IssueToD5];
  int unsigned issue_pct;
  int unsigned disp_pct;

  // mesh receive buffer and credit return
  int unsigned mesh_buffers;
  int unsigned mesh_credits_out;
  int unsigned mesh_credits_to_return;
  int unsigned mesh_hold              [        $];
  int unsigned credit_pct;

  // named snoop acks pending at the cores
  int unsigned ack_pending            [        $];
  int unsigned ack_due                [        $];
  int unsigned outstanding_model      [ NumCores];
  int unsigned bi_in_flight;
  bit          acks_busy;
  int unsigned ready_low;

  function automatic snp_disp_t random_disp(input bit back_inv);
    snp_disp_t d;
    int        form;
    d = '0;
    d.htag = HtagW'($urandom);
    d.line = LaW'({$urandom, $urandom});
    d.req_core = CoreW'($urandom);
    d.req_txn = TxnW'($urandom);
    d.comp_follows = 1'($urandom);
    d.slot = WdbW'($urandom);
    d.fwd_valid = 1'($urandom);
    d.fwd_core = CoreW'($urandom);
    d.fwd_op = back_inv ?
        SNP_TO_HOME : (($urandom_range(1) != 0) ? SNP_FWD_SHARED : SNP_FWD_UNIQUE);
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
  task automatic expect_flits(input snp_disp_t d, ref snp_flit_t q[$]);
    snp_flit_t f;
    int        n;
    f = '0;
    f.line = d.line;
    f.htag = d.htag;
    f.req_core = d.req_core;
    f.req_txn = d.req_txn;
    f.comp_follows = d.comp_follows;
    f.slot = d.slot;
    if (d.fwd_valid) begin
      f.op = d.fwd_op;
      f.form = DEST_UNICAST;
      f.dest = '0;
      f.dest[d.fwd_core] = 1'b1;
      q.push_back(f);
    end
    n = $countones(d.inv_mask);
    if (n != 0) begin
      f.op   = SNP_INV;
      f.form = (n == 1) ? DEST_UNICAST : (n <= 4) ? DEST_MULTICAST : DEST_BROADCAST;
      f.dest = d.inv_mask;
      q.push_back(f);
    end
  endtask

  task automatic finish_fail(input string why);
    $display("RESULT shr_snp FAIL %s (cycle %0d)", why, cycle);
    $fatal(1);
  endtask

  int unsigned directed_cycle;
  int unsigned directed_latency;

  always @(posedge clk) begin
    if (!rst_n) begin
      dir_snp_valid_d5 <= 1'b0;
      dir_bi_valid_d5 <= 1'b0;
      rsp_snp_ack_valid <= 1'b0;
      mesh_hn_snp_credit <= 1'b0;
      foreach (issue_pipe[i]) issue_pipe[i] = 0;
    end else begin
      cycle++;

      // outstanding counters against the model
      for (int i = 0; i < NumCores; i++) begin
        if (int'(u_dut.outstanding_q[i]) != outstanding_model[i]) begin
          finish_fail($sformatf("outstanding count of core %0d", i));
        end
      end

      if (!snp_trk_ready) ready_low++;

      // flit at the port
      if (hn_mesh_snp_valid) begin
        flits_seen++;
        if (mesh_credits_out == 0) finish_fail("flit without a credit");
        mesh_credits_out--;
        mesh_hold.push_back(cycle + $urandom_range(12));
        if (directed_cycle != 0 && directed_latency == 0) directed_latency = cycle - directed_cycle;
        if (dir_expected.size() != 0 && hn_mesh_snp_flit == dir_expected[0]) begin
          void'(dir_expected.pop_front());
        end else if (bi_expected.size() != 0 && hn_mesh_snp_flit == bi_expected[0]) begin
          void'(bi_expected.pop_front());
        end else begin
          $display("flit %p", hn_mesh_snp_flit);
          if (dir_expected.size() != 0) $display("dir head %p", dir_expected[0]);
          if (bi_expected.size() != 0) $display("bi head %p", bi_expected[0]);
          finish_fail("unexpected flit");
        end
        for (int i = 0; i < NumCores; i++) begin
          if (hn_mesh_snp_flit.dest[i]) begin
            outstanding_model[i]++;
            ack_pending.push_back(i);
            ack_due.push_back(cycle + $urandom_range(40, 2));
          end
        end
      end
      if (rsp_snp_ack_valid) outstanding_model[rsp_snp_ack_src]--;

      // dispatches seen by the unit this cycle
      if (dir_snp_valid_d5) begin
        expect_flits(dir_snp_disp_d5, dir_expected);
        dir_dispatches++;
        if (directed_on && directed_cycle == 0) directed_cycle = cycle;
      end
      if (dir_bi_valid_d5) begin
        expect_flits(dir_bi_snp_d5, bi_expected);
        bi_dispatches++;
      end
      if (snp_bi_ready && bi_snp_valid) bi_in_flight--;

      // mesh credit return, one per cycle
      mesh_hn_snp_credit <= 1'b0;
      if (mesh_hold.size() != 0 && mesh_hold[0] <= cycle) begin
        void'(mesh_hold.pop_front());
        mesh_credits_to_return++;
      end
      if (mesh_credits_to_return != 0 && $urandom_range(99) < credit_pct) begin
        mesh_credits_to_return--;
        mesh_credits_out++;
        mesh_hn_snp_credit <= 1'b1;
      end

      // one ack per cycle from the oldest due
      rsp_snp_ack_valid <= 1'b0;
      if (ack_pending.size() != 0 && ack_due[0] <= cycle) begin
        rsp_snp_ack_valid <= 1'b1;
        rsp_snp_ack_src   <= CoreW'(ack_pending.pop_front());
        void'(ack_due.pop_front());
      end

      // trackers bound the named snoops per core, modelled by holding issue while any core is busy
      acks_busy = 0;
      foreach (outstanding_model[i]) if (outstanding_model[i] >= AckBusy) acks_busy = 1;

      // tracker issue, seen at d5 five cycles later
      dir_snp_valid_d5 <= 1'b0;
      if (issue_pipe[IssueToD5-1] && ($urandom_range(99) < disp_pct)) begin
        dir_snp_valid_d5 <= 1'b1;
        dir_snp_disp_d5  <= random_disp(1'b0);
      end
      for (int i = IssueToD5 - 1; i > 0; i--) issue_pipe[i] = issue_pipe[i-1];
      issue_pipe[0] = traffic_on && !acks_busy && snp_trk_ready && ($urandom_range(99) < issue_pct);
      if (directed_on) begin
        dir_snp_valid_d5 <= directed_send;
        dir_snp_disp_d5  <= directed_disp;
        directed_send = 0;
      end

      // victims, bounded by the eviction-class trackers
      dir_bi_valid_d5 <= 1'b0;
      if (traffic_on && !acks_busy && (bi_in_flight < BiLimit) && ($urandom_range(99) < 15)) begin
        dir_bi_valid_d5 <= 1'b1;
        dir_bi_snp_d5   <= random_disp(1'b1);
        bi_in_flight++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    cycle = 0;
    traffic_on = 0;
    directed_on = 0;
    directed_send = 0;
    flits_seen = 0;
    dir_dispatches = 0;
    bi_dispatches = 0;
    mesh_buffers = 8;
    mesh_credits_out = 0;
    mesh_credits_to_return = mesh_buffers;
    credit_pct = 100;
    issue_pct = 0;
    disp_pct = 0;
    bi_in_flight = 0;
    ready_low = 0;
    directed_cycle = 0;
    directed_latency = 0;
    foreach (outstanding_model[i]) outstanding_model[i] = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // idle latency, a forward and an invalidation from one dispatch
    repeat (20) @(posedge clk);
    @(negedge clk);
    directed_disp = random_disp(1'b0);
    directed_disp.fwd_valid = 1'b1;
    directed_on = 1;
    directed_send = 1;
    repeat (10) @(posedge clk);
    @(negedge clk);
    directed_on = 0;
    if (directed_latency != 1) begin
      finish_fail($sformatf("idle latency %0d cycles, expected 1", directed_latency));
    end

    // random traffic in phases of load and credit return
    @(negedge clk);
    traffic_on = 1;
    for (int phase = 0; phase < 6; phase++) begin
      issue_pct  = (phase % 2 == 0) ? 90 : 40;
      disp_pct   = (phase % 3 == 0) ? 90 : 50;
      credit_pct = (phase % 3 == 1) ? 20 : 90;
      repeat (Cycles / 6) @(posedge clk);
    end
    traffic_on = 0;
    credit_pct = 100;
    repeat (100) @(posedge clk);
    wait (ack_pending.size() == 0 && mesh_hold.size() == 0 && mesh_credits_to_return == 0);
    repeat (10) @(posedge clk);
    $display("%0d pipeline dispatches, %0d victims, %0d flits", dir_dispatches, bi_dispatches,
             flits_seen);
    if (dir_expected.size() != 0 || bi_expected.size() != 0) finish_fail("flits missing");
    if (ack_pending.size() != 0) finish_fail("acks still pending");
    foreach (outstanding_model[i]) begin
      if (u_dut.outstanding_q[i] != '0) finish_fail("outstanding count not zero at the end");
    end
    if (mesh_credits_out != mesh_buffers) finish_fail("credits not all returned");
    $display("%0d cycles with snp_trk_ready low", ready_low);
    if (ready_low == 0) finish_fail("dispatch queue never reached its slack");
    if (dir_dispatches < 1000 || bi_dispatches < 1000) finish_fail("too little traffic");
    $display("RESULT shr_snp PASS");
    $finish;
  end

  initial begin
    repeat (Cycles * 2) @(posedge clk);
    $display("RESULT shr_snp FAIL watchdog");
    $fatal(1);
  end

endmodule
