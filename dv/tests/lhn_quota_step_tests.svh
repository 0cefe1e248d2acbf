// the eviction quota stepped through every accepted value, selected by +test=<name>

localparam int QuotaStepFillSetBase = 1200;
localparam int QuotaStepNoticeSetBase = 1400;
localparam int QuotaStepLeaveSet = 1500;
localparam int QuotaStepMissCore = 50;
localparam int QuotaStepNoticeFirst = 16;
localparam int QuotaStepNoticeCores = 16;
localparam int QuotaStepTrafficFirst = 32;
localparam int QuotaStepTrafficCores = 16;
localparam int QuotaStepLeaverFirst = 56;
localparam line_t QuotaStepTrafficBase = 42'h5_0000;
localparam int unsigned QuotaStepTrafficLines = 256;
localparam int QuotaStepAccessCycles = 5000;
localparam int QuotaStepWalkCycles = 60000;

// TRK_QUOTA refuses a quota above the tracker count
localparam int QuotaStepMost = int'(NumTrk);

function automatic logic [63:0] quota_step_fill_addr(int quota, int index);
  return set_line_addr(QuotaStepFillSetBase + quota, index);
endfunction

function automatic logic [63:0] quota_step_notice_addr(int quota, int c);
  return set_line_addr(QuotaStepNoticeSetBase + c - QuotaStepNoticeFirst, quota);
endfunction

function automatic int quota_step_home_snoops(line_t line, int from_index, int c);
  int n;
  n = 0;
  for (int i = from_index; i < marker_home_snoops.size(); i++)
    if (marker_home_snoops[i].line == line && marker_home_snoops[i].dest[c]) n++;
  return n;
endfunction

function automatic int quota_step_busy(int first, int count);
  int n;
  n = 0;
  for (int c = first; c < first + count; c++) n += core_h[c].pend.num() + core_h[c].evb.num();
  return n;
endfunction

function automatic int quota_step_data_held(int c);
  int n;
  n = 0;
  foreach (inbox[c][i]) if (inbox[c][i].chan == CH_DATO) n++;
  return n;
endfunction

task automatic quota_step_wait_cores(int first, int count, int limit, string what);
  longint start;
  start = cyc;
  while (quota_step_busy(first, count) != 0 && cyc - start < longint'(limit)) @(posedge clk);
  if (quota_step_busy(first, count) != 0)
    fail_test($sformatf("[%0d] %s: expected cores %0d to %0d idle within %0d cycles, seen %0d requests and notices open",
                        cyc, what, first, first + count - 1, limit,
                        quota_step_busy(first, count)));
endtask

task automatic quota_step_wait_status(logic [ApbAddrW-1:0] addr, int limit, string what);
  logic [ApbDataW-1:0] status;
  longint start;
  start = cyc;
  read_reg(addr, status);
  while (status[1:0] != 2'b01 && cyc - start < longint'(limit)) read_reg(addr, status);
  if (status[1:0] != 2'b01)
    fail_test($sformatf("[%0d] %s: expected %h to read done within %0d cycles, seen %h", cyc, what,
                        addr, limit, status));
endtask

// a miss in a full set of its own, served with one line of the set back-invalidated
task automatic quota_step_miss(int quota);
  logic [63:0] addr;
  line_t line;
  longint start;
  int first_snoop;
  int victims;
  int victim;
  for (int k = 0; k < int'(DirWays); k++)
    core_steps::rd_shared_nb(k, quota_step_fill_addr(quota, k));
  quota_step_wait_cores(0, DirWays, QuotaStepAccessCycles, "fill of the set");
  for (int k = 0; k < int'(DirWays); k++)
    if (state_at(k, quota_step_fill_addr(quota, k)) != ST_E)
      fail_test($sformatf("[%0d] quota %0d: expected core %0d in E on line %0d of set %0d, seen state %0d",
                          cyc, quota, k, k, QuotaStepFillSetBase + quota,
                          state_at(k, quota_step_fill_addr(quota, k))));
  if (set_entries(QuotaStepFillSetBase + quota, '1) != int'(DirWays))
    fail_test($sformatf("[%0d] quota %0d: expected set %0d full, seen %0d entries", cyc, quota,
                        QuotaStepFillSetBase + quota,
                        set_entries(QuotaStepFillSetBase + quota, '1)));

  addr = quota_step_fill_addr(quota, DirWays);
  line = line_of(addr[PaW-1:0]);
  first_snoop = marker_home_snoops.size();
  start = cyc;
  core_steps::rd_shared_nb(QuotaStepMissCore, addr);
  while (core_h[QuotaStepMissCore].pend.exists(line) &&
         cyc - start < longint'(QuotaStepAccessCycles))
    @(posedge clk);
  if (core_h[QuotaStepMissCore].pend.exists(line))
    fail_test($sformatf("[%0d] quota %0d: expected the ReadShared of line %h in the full set answered within %0d cycles, seen no answer and %0d home snoops",
                        cyc, quota, line, QuotaStepAccessCycles,
                        marker_home_snoops.size() - first_snoop));
  expect_state(QuotaStepMissCore, ST_E, state_at(QuotaStepMissCore, addr), "miss in a full set");
  expect_data(core_h[QuotaStepMissCore].cache[line].data, init_line(line), "miss in a full set");

  victims = 0;
  victim = -1;
  for (int k = 0; k < int'(DirWays); k++)
    if (state_at(k, quota_step_fill_addr(quota, k)) == ST_I) begin
      victims++;
      victim = k;
    end
  if (victims != 1)
    fail_test($sformatf("[%0d] quota %0d: expected one line of the full set back-invalidated, seen %0d",
                        cyc, quota, victims));
  line = line_of(quota_step_fill_addr(quota, victim)[PaW-1:0]);
  if (quota_step_home_snoops(line, first_snoop, victim) == 0 || dir_peek(line).found)
    fail_test($sformatf("[%0d] quota %0d: expected a home snoop to core %0d and no entry for victim line %h, seen %0d snoops, %s",
                        cyc, quota, victim, line, quota_step_home_snoops(line, first_snoop, victim),
                        dir_show(line)));
  $display("[%0d] quota %0d: miss in set %0d served after %0d cycles, line %0d back-invalidated",
           cyc, quota, QuotaStepFillSetBase + quota, cyc - start, victim);
endtask

// Evicts and WriteBacks from several cores at once, the eviction usage held to the quota
task automatic quota_step_notices(int quota);
  longint start;
  int used;
  int most;
  for (int c = QuotaStepNoticeFirst; c < QuotaStepNoticeFirst + QuotaStepNoticeCores; c++)
    if (c % 2 == 0) core_steps::rd_shared_nb(c, quota_step_notice_addr(quota, c));
    else core_steps::rd_unique_nb(c, quota_step_notice_addr(quota, c));
  quota_step_wait_cores(QuotaStepNoticeFirst, QuotaStepNoticeCores, QuotaStepAccessCycles,
                        "reads ahead of the notices");
  for (int c = QuotaStepNoticeFirst + 1; c < QuotaStepNoticeFirst + QuotaStepNoticeCores; c += 2)
    core_h[c].do_store(line_of(quota_step_notice_addr(quota, c)[PaW-1:0]));

  start = cyc;
  for (int c = QuotaStepNoticeFirst; c < QuotaStepNoticeFirst + QuotaStepNoticeCores; c++)
    core_steps::evict_nb(c, quota_step_notice_addr(quota, c));
  most = 0;
  while (quota_step_busy(QuotaStepNoticeFirst, QuotaStepNoticeCores) != 0 &&
         cyc - start < longint'(QuotaStepAccessCycles)) begin
    usage_sample(16, used);
    if (used > most) most = used;
  end
  if (quota_step_busy(QuotaStepNoticeFirst, QuotaStepNoticeCores) != 0)
    fail_test($sformatf("[%0d] quota %0d: expected %0d notices answered within %0d cycles, seen %0d open",
                        cyc, quota, QuotaStepNoticeCores, QuotaStepAccessCycles,
                        quota_step_busy(QuotaStepNoticeFirst, QuotaStepNoticeCores)));
  if (most > quota)
    fail_test($sformatf("[%0d] quota %0d: expected EVICT_USED at most the quota, seen %0d", cyc,
                        quota, most));
  $display("[%0d] quota %0d: %0d notices answered in %0d cycles, EVICT_USED at most %0d", cyc,
           quota, QuotaStepNoticeCores, cyc - start, most);
endtask

// a sweep of one way, which holds a line of every filled set
task automatic quota_step_sweep(int quota);
  int way;
  int left;
  int passes;
  longint start;
  way = quota % int'(DirWays);
  left = way_entries(way);
  if (left == 0)
    fail_test($sformatf("[%0d] quota %0d: expected entries in way %0d before its sweep, seen none",
                        cyc, quota, way));
  passes = walk_passes;
  start = cyc;
  write_reg(WAY_RETIRE, ApbDataW'(1) << way, "retire of one way");
  quota_step_wait_status(WAY_STS, QuotaStepWalkCycles, $sformatf("quota %0d, sweep", quota));
  if (way_entries(way) != 0 || walk_passes - passes < int'(DirSets))
    fail_test($sformatf("[%0d] quota %0d: expected way %0d empty after %0d passes, seen %0d entries after %0d passes",
                        cyc, quota, way, DirSets, way_entries(way), walk_passes - passes));
  write_reg(WAY_RETIRE, 32'h0, "way returned");
  $display("[%0d] quota %0d: sweep of way %0d with %0d entries done in %0d cycles", cyc, quota,
           way, left, cyc - start);
endtask

// A leave whose core receives a line from a read made before the leave, so that the scan
// finds that line named by the core and must back-invalidate it. The core then joins again.
task automatic quota_step_leave(int quota);
  logic [63:0] addr;
  logic [ApbDataW-1:0] mask;
  line_t line;
  longint start;
  int leaver;
  int first_snoop;
  int passes;
  leaver = QuotaStepLeaverFirst + quota % 8;
  addr = set_line_addr(QuotaStepLeaveSet, quota);
  line = line_of(addr[PaW-1:0]);
  hold(CH_DATO, int'(DAT_READ), leaver);
  core_steps::rd_shared_nb(leaver, addr);
  start = cyc;
  while (quota_step_data_held(leaver) < int'(BeatsPerLine) &&
         cyc - start < longint'(QuotaStepAccessCycles))
    @(posedge clk);
  if (quota_step_data_held(leaver) < int'(BeatsPerLine))
    fail_test($sformatf("[%0d] quota %0d: expected the read data of core %0d within %0d cycles, seen %0d beats",
                        cyc, quota, leaver, QuotaStepAccessCycles, quota_step_data_held(leaver)));

  first_snoop = marker_home_snoops.size();
  passes = walk_passes;
  start = cyc;
  write_reg(DOMAIN_CTL, {24'd0, OP_LEAVE, 6'(leaver)}, "leave");
  repeat (20) @(posedge clk);
  release_hold(CH_DATO, int'(DAT_READ), leaver);
  quota_step_wait_status(DOMAIN_STS, QuotaStepWalkCycles, $sformatf("quota %0d, leave", quota));
  core_h[leaver].no_snoop = 1'b1;
  core_h[leaver].refuse_ok = 1'b1;
  read_reg(DOMAIN_MASK_HI, mask);
  if (mask[leaver-32] || state_at(leaver, addr) != ST_I ||
      quota_step_home_snoops(line, first_snoop, leaver) == 0)
    fail_test($sformatf("[%0d] quota %0d: expected core %0d out of the mask and its line %h back-invalidated, seen mask %h, state %0d, %0d home snoops",
                        cyc, quota, leaver, line, mask, state_at(leaver, addr),
                        quota_step_home_snoops(line, first_snoop, leaver)));
  if (walk_naming(CoreW'(leaver)) != 0 || walk_passes - passes < int'(DirSets))
    fail_test($sformatf("[%0d] quota %0d: expected no entry naming core %0d after %0d passes, seen %0d entries after %0d passes",
                        cyc, quota, leaver, DirSets, walk_naming(CoreW'(leaver)),
                        walk_passes - passes));
  $display("[%0d] quota %0d: leave of core %0d done in %0d cycles", cyc, quota, leaver,
           cyc - start);
  join_core(leaver);
endtask

function automatic bit quota_step_walks_at(int quota, int stride);
  if (quota == int'(ReserveEvict) || quota == int'(ReserveEvict) + 1) return 1'b1;
  if (quota == QuotaStepMost / 2 || quota >= QuotaStepMost - 1) return 1'b1;
  return stride > 0 && (quota - int'(ReserveEvict)) % stride == 0;
endfunction

// Each accepted eviction quota from +quota_from to +quota_to in turn, with light traffic from
// other cores. Sweeps and leave scans run at the quotas that quota_step_walks_at picks for
// +walk_stride, every quota at a stride of 1.
task automatic test_quota_step();
  logic [ApbDataW-1:0] data;
  int from;
  int to;
  int stride;
  int steps;
  int unsigned rate;
  int walks;
  bit seen;
  if (!$value$plusargs("quota_from=%d", from)) from = int'(ReserveEvict);
  if (!$value$plusargs("quota_to=%d", to)) to = QuotaStepMost;
  if (!$value$plusargs("walk_stride=%d", stride)) stride = 1;
  if (!$value$plusargs("rate=%d", rate)) rate = 4;
  if (from < int'(ReserveEvict) || to > QuotaStepMost || from > to)
    fail_test($sformatf("quotas %0d to %0d outside %0d to %0d", from, to, ReserveEvict,
                        QuotaStepMost));
  steps = to - from + 1;
  begin_directed(100000 + 30000 * longint'(steps));
  u_wait.arm(mesh_cfg.delay_max, u_mem.latency_max);
  if ($test$plusargs("wait_rule_only")) lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;

  // quotas outside the accepted range
  apb.expect_wr(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(ReserveEvict) - 8'd1}, 1'b1,
                "eviction quota below its reserve");
  apb.expect_wr(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(QuotaStepMost + 1)}, 1'b1,
                "eviction quota above the pool");
  if (QuotaStepMost != 96)
    apb.expect_wr(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'd97}, 1'b1, "eviction quota of 97");
  apb.expect_rd(TRK_QUOTA_STS, '1, QuotaStsDefault, 1'b0, "after refused eviction quotas");

  // background traffic
  random_setup(QuotaStepTrafficBase, QuotaStepTrafficLines, rate);
  for (int c = 0; c < NumCores; c++)
    if (c < QuotaStepTrafficFirst || c >= QuotaStepTrafficFirst + QuotaStepTrafficCores) begin
      core_cfg[c].random_on = 1'b0;
      core_cfg[c].capacity  = 0;
    end

  walks = 0;
  for (int quota = from; quota <= to; quota++) begin
    write_reg(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(quota)}, $sformatf("eviction quota %0d", quota));
    read_reg(TRK_QUOTA_STS, data);
    if (int'(data[23:16]) != quota)
      fail_test($sformatf("[%0d] expected EVICT_QUOTA %0d, seen TRK_QUOTA_STS %h", cyc, quota,
                          data));
    quota_step_miss(quota);
    quota_step_notices(quota);
    if (quota_step_walks_at(quota, stride)) begin
      quota_step_sweep(quota);
      quota_step_leave(quota);
      walks++;
    end
  end
  $display("[%0d] quotas %0d to %0d stepped, sweeps and leave scans at %0d of them", cyc, from, to,
           walks);

  // default quota on an idle slice
  write_reg(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(QuotaEvictDefault)}, "eviction quota restored");
  apb.expect_rd(TRK_QUOTA_STS, '1, QuotaStsDefault, 1'b0, "default quotas");
  stop_random();
  wait_quiet(40000);
  apb.poll_bits(TRK_USAGE, '1, 32'h0001_0000, PollShort, seen);
  if (!seen) begin
    read_reg(TRK_USAGE, data);
    fail_test($sformatf("[%0d] expected TRK_USAGE 00010000 on an idle slice, seen %h", cyc, data));
  end
  u_wait.report();
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b0;
  finish_test(40000);
endtask

task automatic run_quota_step_test();
  case (test_name)
    "quota_step": fork test_quota_step(); join
    default: ;
  endcase
endtask
