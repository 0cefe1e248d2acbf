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

function automatic line_t set_line(int unsigned set, int unsigned index);
  logic [63:0] addr;
  addr = set_line_addr(set, index);
  return line_of(addr[PaW-1:0]);
endfunction

// conflict victims in a set whose sixteen ways all hold unknown entries, first with the
// allocating miss alone on the set and then with three misses at once
task automatic test_cov_victim_unknown();
  localparam int unsigned Set = 32'h155;
  int bcasts;
  longint start;
  begin_directed(200000);
  for (int k = 0; k < int'(DirWays); k++) begin
    mark_unknown(set_line_addr(Set, k));
    if (dir_mode_of(set_line(Set, k)) != MODE_UNKNOWN)
      tb_error($sformatf("setup: %s, expected an unknown entry", dir_show(set_line(Set, k))));
  end

  // one miss, one unknown victim
  start = cyc;
  tc(20, TC_READ_SHARED, set_line_addr(Set, 16));
  expect_cstate(20, set_line_addr(Set, 16), ST_E, "miss that takes an unknown victim");
  bcasts = 0;
  for (int k = 0; k < int'(DirWays); k++)
    bcasts += pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, set_line(Set, k), start);
  if (bcasts != 1)
    tb_error($sformatf("%0d full-ack back-invalidations for one miss, expected 1", bcasts));

  // the new entry made unknown as well, then three misses together
  mark_unknown(set_line_addr(Set, 16));
  start = cyc;
  tc(21, TC_READ_SHARED_NB, set_line_addr(Set, 17));
  tc(22, TC_READ_SHARED_NB, set_line_addr(Set, 18));
  tc(23, TC_READ_SHARED_NB, set_line_addr(Set, 19));
  for (int c = 21; c <= 23; c++)
    wait_core_line(c, set_line_addr(Set, c - 4), 6000, "miss that takes an unknown victim");
  for (int c = 21; c <= 23; c++)
    expect_cstate(c, set_line_addr(Set, c - 4), ST_E, "misses that take unknown victims");
  bcasts = 0;
  for (int k = 0; k <= int'(DirWays); k++)
    bcasts += pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, set_line(Set, k), start);
  if (bcasts != 3)
    tb_error($sformatf("%0d full-ack back-invalidations for three misses, expected 3", bcasts));
  finish_test();
endtask

// a sweep that meets two unknown entries held by their owners' write-backs, so that both
// back-invalidations are queued and reach the encoder, one beside a waiting read of its set
task automatic test_cov_sweep_held_unknown();
  localparam int unsigned SetQuiet = 32'h0a3;
  localparam int unsigned SetBusy = 32'h0a4;
  logic [63:0] quiet;
  logic [63:0] busy;
  logic [63:0] other;
  line_t quiet_line;
  line_t busy_line;
  line_t other_line;
  dir_peek_t quiet_peek;
  dir_peek_t busy_peek;
  dir_peek_t other_peek;
  logic [DirWays-1:0] ways;
  int unsigned queues;
  int unsigned expected;
  int n;
  longint start;
  longint at;
  begin_directed(200000);
  quiet = set_line_addr(SetQuiet, 0);
  busy = set_line_addr(SetBusy, 0);
  other = set_line_addr(SetBusy, 1);
  quiet_line = line_of(quiet[PaW-1:0]);
  busy_line = line_of(busy[PaW-1:0]);
  other_line = line_of(other[PaW-1:0]);

  // dirty owners of both lines, entries then marked unknown, and an owner of the other line
  tc(10, TC_STORE, quiet);
  tc(11, TC_STORE, busy);
  tc(31, TC_STORE, other);
  mark_unknown(quiet);
  mark_unknown(busy);
  quiet_peek = dir_peek(quiet_line);
  busy_peek = dir_peek(busy_line);
  other_peek = dir_peek(other_line);
  if (!quiet_peek.found || quiet_peek.mode != MODE_UNKNOWN ||
      !busy_peek.found || busy_peek.mode != MODE_UNKNOWN || !other_peek.found) begin
    tb_error($sformatf("setup: %s, %s, %s", dir_show(quiet_line), dir_show(busy_line),
                       dir_show(other_line)));
    finish_test();
    return;
  end

  // write-backs pulled but their data held in the mesh
  hold_line(CH_DATI, -1, 10, quiet_line);
  hold_line(CH_DATI, -1, 11, busy_line);
  start = cyc;
  tc(10, TC_EVICT_NB, quiet);
  tc(11, TC_EVICT_NB, busy);
  wait_event(PE_RSPO, int'(RSPO_WB_PULL), 10, quiet_line, start, 2000, "pull of the quiet line", at);
  wait_event(PE_RSPO, int'(RSPO_WB_PULL), 11, busy_line, start, 2000, "pull of the busy line", at);

  // a read of the other line waits on its forward
  hold_line(CH_SNP, -1, 31, other_line);
  tc(30, TC_READ_SHARED_NB, other);
  wait_event(PE_SNP, int'(SNP_FWD_SHARED), 30, other_line, start, 2000, "forward of the other line",
             at);

  // both held entries get a queued back-invalidation, and the other line one if its way retires
  ways = '0;
  ways[quiet_peek.way] = 1'b1;
  ways[busy_peek.way] = 1'b1;
  expected = (ways[other_peek.way]) ? 3 : 2;
  queues = walk_queues;
  write_reg(WAY_RETIRE, 32'(ways), "retire the ways of two held unknown entries");
  n = 0;
  while (walk_queues < queues + expected && n < 40000) begin
    @(posedge clk);
    n++;
  end
  if (walk_queues < queues + expected)
    tb_error($sformatf("%0d back-invalidations queued, expected %0d", walk_queues - queues,
                       expected));
  repeat (200) @(posedge clk);
  if (pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, quiet_line, start) +
      pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, busy_line, start) != 0)
    tb_error("back-invalidation of a line whose write-back is still open");

  // the busy line first, while the other read still waits, then the quiet line alone
  start = cyc;
  release_hold_line(CH_DATI, -1, 11, busy_line);
  expect_broadcast(busy, SNP_BCAST_FULL, start, DomainMask, "queued back-invalidation, busy set",
                   at);
  if (cstate(30, other) != ST_I) tb_error("read of the other line finished too early");
  release_hold_line(CH_DATI, -1, 10, quiet_line);
  expect_broadcast(quiet, SNP_BCAST_FULL, start, DomainMask,
                   "queued back-invalidation, quiet set", at);
  release_hold_line(CH_SNP, -1, 31, other_line);
  wait_core_line(30, other, 4000, "read of the other line");
  wait_done(WAY_STS, PollLong, "sweep of two held unknown entries");
  expect_ways_empty(ways, "sweep of two held unknown entries");
  expect_cstate(10, quiet, ST_I, "owner after its write-back");
  expect_cstate(11, busy, ST_I, "owner after its write-back");
  wait_quiet();
  expect_memory_latest(quiet, "write-back ahead of the back-invalidation");
  expect_memory_latest(busy, "write-back ahead of the back-invalidation");
  write_reg(WAY_RETIRE, 32'h0, "ways returned");
  finish_test();
endtask

// an Evict from a holder of an unknown entry that reaches the home after the ReadUnique of the
// line and before its full-ack broadcast leaves
task automatic test_cov_notice_first_full();
  logic [63:0] a;
  line_t line;
  longint start;
  longint req_at;
  longint notice_at;
  longint bcast_at;
  longint answer_at;
  begin_directed(80000);
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 1;
  a = addr_at(42'h6_0a40);
  line = line_of(a[PaW-1:0]);
  build_shared(a, span(1, 3));
  mark_unknown(a);

  hold_notice(3, 1'b0);
  tc(3, TC_EVICT_NB, a);
  repeat (20) @(posedge clk);
  start = cyc;
  tc(20, TC_READ_UNIQUE_NB, a);
  wait_event(PE_REQ, int'(REQ_READ_UNIQUE), 20, line, start, 200, "ReadUnique at the home", req_at);
  release_notice(3, 1'b0);
  expect_broadcast(a, SNP_BCAST_FULL, start, DomainMask, "full-ack broadcast", bcast_at);
  wait_event(PE_RSPO, int'(RSPO_EVICT_ACK), 3, line, start, 4000, "answer to the notice",
             answer_at);
  wait_core_line(20, a, 4000, "requester");
  wait_core_line(3, a, 4000, "evicting core");

  notice_at = pev_first(PE_REQ, int'(REQ_EVICT), 3, line, start);
  $display("notice_first_full: request %0d, notice %0d, broadcast %0d, answer %0d", req_at,
           notice_at, bcast_at, answer_at);
  if (notice_at < 0 || notice_at > bcast_at)
    tb_error("the notice did not reach the home before the full-ack broadcast left");
  if (answer_at < bcast_at) tb_error("the notice was answered before the broadcast left");
  expect_cstate(20, a, ST_M, "requester after the full-ack broadcast");
  for (int c = 1; c <= 3; c++) expect_cstate(c, a, ST_I, "holder after the full-ack broadcast");
  finish_test();
endtask

task automatic run_cov_test();
  case (test_name)
    "cov_sweep_modes": fork test_cov_sweep_modes(); join
    "cov_victim_unknown": fork test_cov_victim_unknown(); join
    "cov_sweep_held_unknown": fork test_cov_sweep_held_unknown(); join
    "cov_notice_first_full": fork test_cov_notice_first_full(); join
    default: ;
  endcase
endtask

initial begin
  @(posedge clk);
  run_cov_test();
end
