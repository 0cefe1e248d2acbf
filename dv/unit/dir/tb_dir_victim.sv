`timescale 1ns / 1ps

module tb_dir_victim;
  import lhn_pkg::*;
  import tb_dir_pkg::*;

  localparam int unsigned HoldersW = CountW + 1;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned DataW = 40;

  logic                             clk;
  logic                             rst_n;
  logic [DirWays-1:0]               way_valid;
  logic [DirWays-1:0]               way_locked;
  logic [DirWays-1:0]               way_retired;
  logic [DirWays-1:0][HoldersW-1:0] way_holders;
  logic                             advance;
  logic                             found;
  logic [   WayW-1:0]               way;
  logic [DirWays-1:0][   DataW-1:0] way_data;
  logic [  DataW-1:0]               data;
  logic                             victim_valid;

  lhn_dir_victim #(
      .HoldersW(HoldersW),
      .DataW   (DataW)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .way_valid   (way_valid),
      .way_locked  (way_locked),
      .way_retired (way_retired),
      .way_holders (way_holders),
      .way_data    (way_data),
      .advance     (advance && found),
      .advance_way (way),
      .found       (found),
      .way         (way),
      .data        (data),
      .victim_valid(victim_valid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed;
  int unsigned errors;
  int unsigned ties;
  int unsigned fulls;
  int unsigned frees;
  int          start;

  task automatic fail(input string reason);
    $display("RESULT dir_victim FAIL %s", reason);
    $fatal(1, "dir_victim: %s", reason);
  endtask

  // random mask with roughly one bit in n set
  function automatic logic [DirWays-1:0] sparse_mask(input int unsigned n);
    logic [DirWays-1:0] mask;
    for (int w = 0; w < int'(DirWays); w++) mask[w] = ($urandom_range(n - 1) == 0);
    return mask;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("dir_victim seed %0d", seed);
    void'($urandom(seed));
    errors = 0;
    ties = 0;
    fulls = 0;
    frees = 0;
    start = 0;
    rst_n = 1'b0;
    advance = 1'b0;
    way_valid = '0;
    way_locked = '0;
    way_retired = '0;
    way_holders = '0;
    way_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      int holders[DirWays];
      int expected;
      dir_shr_t shr;
      int min_count;
      @(negedge clk);

      // random rows, mostly full so that the holder count decides
      way_valid   = ($urandom_range(3) == 0) ? ~sparse_mask(8) : '1;
      way_locked  = sparse_mask($urandom_range(2, 6));
      way_retired = ($urandom_range(7) == 0) ? sparse_mask(4) : '0;
      if ($urandom_range(31) == 0) way_locked = '1;
      for (int w = 0; w < int'(DirWays); w++) begin
        shr = dir_shr_t'({$urandom(), $urandom()});
        shr.mode = dir_mode_e'($urandom_range(2));
        if (shr.mode == MODE_POINTER) shr.count = CountW'($urandom_range(4));
        else if ($urandom_range(1) == 0) shr.count = CountW'($urandom_range(3));
        holders[w] = ref_holders(shr);
        way_holders[w] = HoldersW'(holders[w]);
        way_data[w] = {$urandom(), $urandom()};
      end
      advance = ($urandom_range(1) == 0);
      #1;

      expected = ref_victim(way_valid, way_locked, way_retired, holders, start);
      if ((expected >= 0) != found) begin
        $display("cycle %0d found %b expected way %0d", cycle, found, expected);
        errors++;
      end else if (expected >= 0) begin
        if (int'(way) != expected) begin
          $display("cycle %0d way %0d expected %0d valid %h locked %h retired %h start %0d", cycle,
                   way, expected, way_valid, way_locked, way_retired, start);
          errors++;
        end
        if (data != way_data[expected]) begin
          $display("cycle %0d data %h expected that of way %0d, %h", cycle, data, expected,
                   way_data[expected]);
          errors++;
        end
        if (victim_valid != way_valid[expected]) begin
          $display("cycle %0d victim_valid %b", cycle, victim_valid);
          errors++;
        end
      end

      // coverage of the cases that matter
      if (expected < 0) fulls++;
      else if (!way_valid[expected]) frees++;
      else begin
        min_count = 0;
        for (int w = 0; w < int'(DirWays); w++) begin
          if (way_valid[w] && !way_locked[w] && !way_retired[w] && holders[w] == holders[expected])
            min_count++;
        end
        if (min_count > 1) ties++;
      end
      if (advance && expected >= 0) start = (expected + 1) % DirWays;
      if (errors > 20) fail("too many mismatches");
    end
    $display("dir_victim: %0d ties, %0d free picks, %0d with no victim", ties, frees, fulls);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (ties == 0 || frees == 0 || fulls == 0) fail("a victim case was never exercised");
    $display("RESULT dir_victim PASS");
    $finish;
  end

  initial begin
    #(Cycles * 10 + 1000);
    fail("watchdog");
  end

endmodule
