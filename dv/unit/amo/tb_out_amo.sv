module tb_out_amo;
  import lhn_pkg::*;

  logic       clk;
  logic       rst_n;
  logic       ing_out_rsp_valid;
  rspo_flit_t ing_out_rsp_flit;
  logic       out_ing_rsp_ready;
  logic       trk_out_rsp_valid;
  rspo_flit_t trk_out_rsp_flit;
  logic       out_trk_rsp_ready;
  logic       hn_mesh_rsp_valid;
  rspo_flit_t hn_mesh_rsp_flit;
  logic       mesh_hn_rsp_credit;
  logic       mem_out_dat_valid;
  dat_flit_t  mem_out_dat_flit;
  logic       out_mem_dat_ready;
  logic       amo_out_dat_valid;
  dat_flit_t  amo_out_dat_flit;
  logic       out_amo_dat_ready;
  logic       hn_mesh_dat_valid;
  dat_flit_t  hn_mesh_dat_flit;
  logic       mesh_hn_dat_credit;

  lhn_out_arb u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_out_rsp_valid (ing_out_rsp_valid),
      .ing_out_rsp_flit  (ing_out_rsp_flit),
      .out_ing_rsp_ready (out_ing_rsp_ready),
      .trk_out_rsp_valid (trk_out_rsp_valid),
      .trk_out_rsp_flit  (trk_out_rsp_flit),
      .out_trk_rsp_ready (out_trk_rsp_ready),
      .hn_mesh_rsp_valid (hn_mesh_rsp_valid),
      .hn_mesh_rsp_flit  (hn_mesh_rsp_flit),
      .mesh_hn_rsp_credit(mesh_hn_rsp_credit),
      .mem_out_dat_valid (mem_out_dat_valid),
      .mem_out_dat_flit  (mem_out_dat_flit),
      .out_mem_dat_ready (out_mem_dat_ready),
      .amo_out_dat_valid (amo_out_dat_valid),
      .amo_out_dat_flit  (amo_out_dat_flit),
      .out_amo_dat_ready (out_amo_dat_ready),
      .hn_mesh_dat_valid (hn_mesh_dat_valid),
      .hn_mesh_dat_flit  (hn_mesh_dat_flit),
      .mesh_hn_dat_credit(mesh_hn_dat_credit)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  string              name;
  int unsigned        seed;
  int                 errors;
  int                 cycles;
  int                 credits_out;
  int                 credit_pct;
  int                 mem_pct;
  int                 amo_pct;
  int                 mem_lines;
  int                 amo_sent;
  int                 amo_made;
  int                 mem_beats;
  int                 amo_wait;
  int                 amo_wait_max;
  int                 amo_waited_past_line;
  int                 mem_wait;
  int                 mem_wait_max;
  int                 mem_passed;
  int                 mem_passed_max;
  int                 starve_lines;
  int                 starve_results;
  bit                 line_owed;
  bit                 amo_back_to_back;
  bit                 credit_single;
  bit                 starving;
  bit                 starve_mode;
  bit                 mid_line;
  dat_flit_t          mem_expect           [$];
  dat_flit_t          amo_expect           [$];
  bit          [15:0] next_htag;

  task automatic fail(input string what);
    errors++;
    if (errors <= 12) $display("mismatch at %0t: %s", $time, what);
  endtask

  function automatic dat_flit_t random_flit(input dat_op_e op, input bit beat);
    dat_flit_t f;
    f = '0;
    f.op = op;
    f.dst = CoreW'($urandom);
    f.txn = TxnW'($urandom);
    f.htag = HtagW'(next_htag);
    f.beat = beat;
    f.data = {8{$urandom}};
    return f;
  endfunction

  // sources: the memory interface holds a line's beats in order, the atomic unit
  // holds its result until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      mem_out_dat_valid <= 1'b0;
      amo_out_dat_valid <= 1'b0;
    end else begin
      if (mem_out_dat_valid && out_mem_dat_ready) begin
        mem_beats++;
        if (mem_out_dat_flit.beat == 1'b0) begin
          // the second beat of a line follows at once or a little later
          mem_out_dat_flit <= random_flit(DAT_READ, 1'b1);
          mem_out_dat_flit.htag <= mem_out_dat_flit.htag;
          mem_out_dat_valid <= ($urandom_range(3) != 0);
        end else begin
          mem_out_dat_valid <= 1'b0;
        end
      end else if (!mem_out_dat_valid && mem_out_dat_flit.beat == 1'b1 && mid_line) begin
        mem_out_dat_valid <= 1'b1;
      end else if (!mem_out_dat_valid && ($urandom_range(99) < mem_pct)) begin
        next_htag++;
        mem_out_dat_flit  <= random_flit(DAT_READ, 1'b0);
        mem_out_dat_valid <= 1'b1;
        mem_lines++;
      end
      if (amo_out_dat_valid && out_amo_dat_ready) begin
        amo_sent++;
        if (amo_back_to_back && ($urandom_range(99) < amo_pct)) begin
          next_htag++;
          amo_out_dat_flit <= random_flit(DAT_AMO_RESULT, 1'b0);
          amo_made++;
        end else begin
          amo_out_dat_valid <= 1'b0;
        end
      end else if (!amo_out_dat_valid && ($urandom_range(99) < amo_pct)) begin
        next_htag++;
        amo_out_dat_flit  <= random_flit(DAT_AMO_RESULT, 1'b0);
        amo_out_dat_valid <= 1'b1;
        amo_made++;
      end
    end
  end

  // what the arbiter took, in order, and the line the memory side is in
  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_out_dat_valid && out_mem_dat_ready) begin
        mem_expect.push_back(mem_out_dat_flit);
        mid_line <= !mem_out_dat_flit.beat;
      end
      if (amo_out_dat_valid && out_amo_dat_ready) begin
        mem_expect.push_back(amo_out_dat_flit);
        if (mid_line) fail("result between the beats of a line");
      end
      if (mem_out_dat_valid && out_mem_dat_ready && amo_out_dat_valid && out_amo_dat_ready)
        fail("two data flits taken in one cycle");
      if (amo_out_dat_valid && !out_amo_dat_ready) begin
        amo_wait++;
        if (amo_wait > amo_wait_max) amo_wait_max = amo_wait;
      end else begin
        amo_wait = 0;
      end
      // a result that went ahead of a waiting line leaves the next boundary to that line
      if (amo_out_dat_valid && !out_amo_dat_ready && mem_out_dat_valid && out_mem_dat_ready &&
          !mem_out_dat_flit.beat && amo_wait > 1 && !line_owed)
        amo_waited_past_line++;
      if (mem_out_dat_valid && out_mem_dat_ready) begin
        line_owed <= 1'b0;
      end else if (amo_out_dat_valid && out_amo_dat_ready && mem_out_dat_valid) begin
        line_owed <= 1'b1;
      end

      // read beats: wait and results sent ahead of each
      if (mem_out_dat_valid && !out_mem_dat_ready) begin
        mem_wait++;
        if (mem_wait > mem_wait_max) mem_wait_max = mem_wait;
        if (amo_out_dat_valid && out_amo_dat_ready) begin
          mem_passed++;
          if (mem_passed > mem_passed_max) mem_passed_max = mem_passed;
        end
      end else begin
        mem_wait   = 0;
        mem_passed = 0;
      end
      if (starving && mem_out_dat_valid && out_mem_dat_ready && !mem_out_dat_flit.beat)
        starve_lines++;
      if (starving && amo_out_dat_valid && out_amo_dat_ready) starve_results++;
    end else begin
      mid_line  <= 1'b0;
      line_owed <= 1'b0;
    end
  end

  // port and credits
  always @(posedge clk) begin
    mesh_hn_dat_credit <= 1'b0;
    mesh_hn_rsp_credit <= 1'b0;
    if (rst_n) begin
      cycles++;
      if (hn_mesh_dat_valid) begin
        dat_flit_t e;
        credits_out--;
        if (credits_out < 0) fail("data sent without a credit");
        if (mem_expect.size() == 0) begin
          fail("data flit that no source offered");
        end else begin
          e = mem_expect.pop_front();
          if (hn_mesh_dat_flit !== e) fail("data flit changed or out of order");
        end
      end
      // one credit at a time: the mesh returns the next only after the last flit has arrived
      if (credit_single ? (credits_out == 0 && $urandom_range(
              99
          ) < credit_pct) : (credits_out < 8 && $urandom_range(
              99
          ) < credit_pct)) begin
        mesh_hn_dat_credit <= 1'b1;
        credits_out++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "out_amo";
    void'($urandom(seed));
    errors = 0;
    cycles = 0;
    credits_out = 0;
    mem_lines = 0;
    mem_beats = 0;
    amo_sent = 0;
    amo_made = 0;
    amo_wait = 0;
    amo_wait_max = 0;
    amo_waited_past_line = 0;
    mem_wait = 0;
    mem_wait_max = 0;
    mem_passed = 0;
    mem_passed_max = 0;
    starve_lines = 0;
    starve_results = 0;
    line_owed = 0;
    amo_back_to_back = 0;
    credit_single = 0;
    starving = 0;
    next_htag = 0;
    mid_line = 0;
    rst_n = 1'b0;
    ing_out_rsp_valid = 1'b0;
    ing_out_rsp_flit = '0;
    trk_out_rsp_valid = 1'b0;
    trk_out_rsp_flit = '0;
    mem_out_dat_valid = 1'b0;
    mem_out_dat_flit = '0;
    amo_out_dat_valid = 1'b0;
    amo_out_dat_flit = '0;
    mesh_hn_dat_credit = 1'b0;
    mesh_hn_rsp_credit = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    starve_mode = $test$plusargs("starve");
    if (!starve_mode) begin
      // saturated read data beside atomics, then scarce credits
      credit_pct = 100;
      mem_pct = 100;
      amo_pct = 30;
      repeat (4000) @(posedge clk);
      credit_pct = 30;
      mem_pct = 60;
      amo_pct = 50;
      repeat (4000) @(posedge clk);
    end else begin
      // results back to back while credits return one at a time
      credit_pct = 50;
      mem_pct = 100;
      amo_pct = 100;
      amo_back_to_back = 1;
      credit_single = 1;
      starving = 1;
      repeat (8000) @(posedge clk);
      starving = 0;
    end
    credit_single = 0;
    amo_back_to_back = 0;
    credit_pct = 100;
    mem_pct = 0;
    amo_pct = 0;
    repeat (100) @(posedge clk);

    $display("%0d lines, %0d beats, %0d results of %0d, longest result wait %0d", mem_lines,
             mem_beats, amo_sent, amo_made, amo_wait_max);
    $display("longest read beat wait %0d cycles, at most %0d results ahead of one beat",
             mem_wait_max, mem_passed_max);
    if (starve_mode)
      $display("single credits: %0d lines and %0d results", starve_lines, starve_results);
    if (mem_expect.size() != 0) fail("flits taken but never sent");
    if (amo_sent != amo_made || amo_sent == 0 || mem_lines == 0) fail("results or lines missing");
    // with credits free, a waiting result goes at the first line boundary
    if (amo_waited_past_line != 0) fail("result passed over at a line boundary");
    // a waiting read beat lets at most one result go ahead, so with one credit at a time lines
    // and results alternate
    if (mem_passed_max > 1) fail("more than one result sent ahead of a waiting read beat");
    if (starve_mode && (starve_results == 0 || starve_lines < starve_results - 1))
      fail("read lines held back by a stream of results");
    if (errors != 0) begin
      $display("RESULT %s FAIL %0d mismatches", name, errors);
      $fatal(1);
    end
    $display("RESULT %s PASS", name);
    $finish;
  end

endmodule
