module tb_shr_bi;
  import lhn_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned QueueLimit = 16;

  logic      clk;
  logic      rst_n;
  logic      dir_bi_valid_d5;
  snp_disp_t dir_bi_snp_d5;
  logic      bi_snp_valid;
  snp_disp_t bi_snp_disp;
  logic      snp_bi_ready;

  lhn_bi_engine u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dir_bi_valid_d5(dir_bi_valid_d5),
      .dir_bi_snp_d5  (dir_bi_snp_d5),
      .bi_snp_valid   (bi_snp_valid),
      .bi_snp_disp    (bi_snp_disp),
      .snp_bi_ready   (snp_bi_ready)
  );

  int unsigned seed;
  int unsigned cycle;
  int unsigned pushed;
  int unsigned popped;
  int unsigned push_pct;
  int unsigned ready_pct;
  snp_disp_t   expected  [$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic snp_disp_t random_disp();
    snp_disp_t   d;
    int unsigned kind;
    d = '0;
    d.htag = HtagW'($urandom);
    d.line = LaW'({$urandom, $urandom});
    d.fwd_valid = 1'($urandom);
    d.fwd_op = SNP_TO_HOME;
    d.fwd_core = CoreW'($urandom);
    d.slot = WdbW'($urandom);
    kind = $urandom_range(3);
    if (kind == 1) begin
      // counted victim: the owner, if any, gets SnpToHome and is left out of the broadcast
      d.bcast = BC_COUNTED;
      d.bcast_excl_valid = d.fwd_valid;
      d.bcast_excl = d.fwd_core;
      return d;
    end else if (kind == 2) begin
      // unknown victim: full-ack broadcast with capture
      d.bcast = BC_FULL;
      d.fwd_valid = 1'b0;
      return d;
    end
    for (int i = 0; i < 4; i++) if ($urandom_range(1) != 0) d.inv_mask[$urandom_range(63)] = 1;
    if (!d.fwd_valid && d.inv_mask == '0) d.inv_mask[$urandom_range(63)] = 1;
    return d;
  endfunction

  task automatic finish_fail(input string why);
    $display("RESULT shr_bi FAIL %s", why);
    $fatal(1);
  endtask

  // sources and sink registered on the clock, like the pipeline and snoop issue
  always @(posedge clk) begin
    if (!rst_n) begin
      dir_bi_valid_d5 <= 1'b0;
      snp_bi_ready <= 1'b0;
    end else begin
      cycle++;
      if (bi_snp_valid && snp_bi_ready) begin
        if (expected.size() == 0) finish_fail("offer with nothing queued");
        else if (bi_snp_disp !== expected[0]) finish_fail("offer out of order or corrupted");
        void'(expected.pop_front());
        popped++;
        if (bi_snp_disp.bcast == BC_COUNTED) counted_offered++;
        if (bi_snp_disp.bcast == BC_FULL) full_offered++;
      end
      if (!bi_snp_valid && expected.size() != 0 && !dir_bi_valid_d5) begin
        // nothing may sit in the queue unoffered
        finish_fail("queued dispatch not offered");
      end
      if (dir_bi_valid_d5) begin
        expected.push_back(dir_bi_snp_d5);
        pushed++;
      end
      // phases change the load so that the queue fills to its limit and drains
      push_pct  = ((cycle / 2000) % 2 == 0) ? 70 : 20;
      ready_pct = ((cycle / 2000) % 3 == 0) ? 10 : 60;
      if (cycle > Cycles) push_pct = 0;
      dir_bi_valid_d5 <= 1'b0;
      if (($urandom_range(
              99
          ) < push_pct) && (expected.size() + 1 + int'(dir_bi_valid_d5) <= QueueLimit)) begin
        dir_bi_valid_d5 <= 1'b1;
        dir_bi_snp_d5   <= random_disp();
      end
      snp_bi_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  int unsigned max_fill;
  int unsigned counted_offered;
  int unsigned full_offered;

  always @(posedge clk) begin
    if (expected.size() > max_fill) max_fill = expected.size();
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    cycle = 0;
    pushed = 0;
    popped = 0;
    max_fill = 0;
    counted_offered = 0;
    full_offered = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (cycle > Cycles && expected.size() == 0 && !dir_bi_valid_d5);
    repeat (4) @(posedge clk);
    $display("%0d pushed, %0d offered, deepest %0d", pushed, popped, max_fill);
    $display("%0d counted and %0d full-ack broadcasts offered", counted_offered, full_offered);
    if (pushed == 0 || pushed != popped) finish_fail("counts differ");
    if (counted_offered < 100 || full_offered < 100) finish_fail("too few broadcast victims");
    if (max_fill < QueueLimit - 1) finish_fail("queue never filled");
    $display("RESULT shr_bi PASS");
    $finish;
  end

  initial begin
    repeat (Cycles * 3) @(posedge clk);
    $display("RESULT shr_bi FAIL watchdog");
    $fatal(1);
  end

endmodule
