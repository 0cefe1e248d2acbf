// directed tests for cover-point bins that no other test reaches, selected by +test=<name>

// a way sweep that meets a counted entry and an unknown entry
task automatic test_cov_sweep_modes();
  logic [63:0] counted;
  logic [63:0] unknown;
  dir_peek_t counted_peek;
  dir_peek_t unknown_peek;
  logic [DirWays-1:0] ways;
  longint start;
  longint at;
  begin_directed(200000);
  counted = set_line_addr(12, 0);
  unknown = set_line_addr(13, 0);

  // six counted sharers, and five sharers of an entry then marked unknown
  build_shared(counted, span(1, 6));
  build_shared(unknown, span(10, 5));
  mark_unknown(unknown);
  counted_peek = dir_peek(line_of(counted[PaW-1:0]));
  unknown_peek = dir_peek(line_of(unknown[PaW-1:0]));
  if (!counted_peek.found || counted_peek.mode != MODE_COUNTED)
    tb_error($sformatf("setup: %s, expected a counted entry", dir_show(line_of(counted[PaW-1:0]))));
  if (!unknown_peek.found || unknown_peek.mode != MODE_UNKNOWN)
    tb_error($sformatf("setup: %s, expected an unknown entry", dir_show(line_of(unknown[PaW-1:0]))));
  if (!counted_peek.found || !unknown_peek.found) begin
    finish_test();
    return;
  end

  // both ways retired at once, each entry back-invalidated by the sweep
  ways = '0;
  ways[counted_peek.way] = 1'b1;
  ways[unknown_peek.way] = 1'b1;
  start = cyc;
  write_reg(WAY_RETIRE, 32'(ways), "retire the ways of a counted and an unknown entry");
  wait_done(WAY_STS, PollLong, "sweep of a counted and an unknown entry");
  expect_ways_empty(ways, "sweep of a counted and an unknown entry");
  expect_broadcast(counted, SNP_BCAST_COUNTED, start, DomainMask, "sweep of the counted entry", at);
  expect_broadcast(unknown, SNP_BCAST_FULL, start, DomainMask, "sweep of the unknown entry", at);
  for (int c = 1; c <= 6; c++) expect_cstate(c, counted, ST_I, "sharer after the sweep");
  for (int c = 10; c <= 14; c++) expect_cstate(c, unknown, ST_I, "sharer after the sweep");

  // the lines are served again from other ways
  write_reg(WAY_RETIRE, 32'h0, "ways returned");
  tc(20, TC_READ_SHARED, counted);
  tc(21, TC_READ_UNIQUE, unknown);
  expect_cstate(20, counted, ST_E, "read after the sweep");
  expect_cstate(21, unknown, ST_E, "unique read after the sweep");
  finish_test();
endtask

task automatic run_cov_test();
  case (test_name)
    "cov_sweep_modes": fork test_cov_sweep_modes(); join
    default: ;
  endcase
endtask

initial begin
  @(posedge clk);
  run_cov_test();
end
