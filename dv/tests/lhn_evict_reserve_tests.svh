// conflict victims, a way sweep, a leave scan and notices with the eviction quota at the
// least value that TRK_QUOTA accepts, selected by +test=<name>

localparam int unsigned EvrSet = 677;
localparam int unsigned EvrNoticeSet = 1200;
localparam int unsigned EvrLeaveSet = 1500;
localparam int EvrRequester = 50;
localparam int EvrLeaver = 37;
localparam int EvrLeaveLines = 4;
localparam int EvrNoticeFirst = 20;
localparam int EvrNoticeCores = 8;
localparam int EvrSetNotices = 4;
localparam int unsigned EvrSweepWay = 3;

// A walk loads a pass at most every fourth cycle, so it needs at least four cycles a set. Twice
// that is allowed on an idle slice.
localparam int EvrWalkBound = 8 * int'(DirSets);

bit evr_on;
int evr_home_snoops;
snp_flit_t evr_home_last;
longint evr_home_cycle;
longint evr_first_out_cycle;

// back-invalidation snoops, and the first snoop or read address
always @(posedge clk)
  if (rst_n && evr_on) begin
    if (hn_mesh_snp_valid && hn_mesh_snp_flit.req_kind == SREQ_HOME) begin
      evr_home_snoops++;
      evr_home_last  = hn_mesh_snp_flit;
      evr_home_cycle = cyc;
    end
    if ((hn_mesh_snp_valid || hn_mem_arvalid) && evr_first_out_cycle < 0)
      evr_first_out_cycle = cyc;
  end

function automatic logic [63:0] evr_addr(int index);
  return set_line_addr(EvrSet, index);
endfunction

function automatic line_t evr_line(int index);
  return line_of(evr_addr(index)[PaW-1:0]);
endfunction

function automatic int evr_dest_core(logic [NumCores-1:0] dest);
  if ($countones(dest) != 1) return -1;
  for (int c = 0; c < NumCores; c++) if (dest[c]) return c;
  return -1;
endfunction

task automatic evr_start();
  claim_test();
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 4;
  evr_on = 1'b1;
  start_traffic();
  evr_home_snoops = 0;
  evr_first_out_cycle = -1;
endtask

// one below the reserve is refused, the reserve itself is taken
task automatic evr_quota_at_reserve();
  apb.expect_wr(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(ReserveEvict - 7'd1)}, 1'b1,
                "eviction quota below its reserve");
  apb.expect_rd(TRK_QUOTA_STS, '1, QuotaStsDefault, 1'b0, "quotas after the refused write");
  apb.expect_wr(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(ReserveEvict)}, 1'b0,
                "eviction quota at its reserve");
  if (apb.last_error)
    fail_test($sformatf("[%0d] eviction quota %0d (ReserveEvict) expected accepted, refused", cyc,
                        ReserveEvict));
  apb.expect_rd(TRK_QUOTA_STS, 32'hFF_0000, 32'(ReserveEvict) << 16, 1'b0,
                "eviction quota at its reserve");
  $display("[%0d] evict reserve: eviction quota %0d refused, %0d accepted", cyc,
           ReserveEvict - 7'd1, ReserveEvict);
endtask

// sixteen lines of one set, each read by its own core into E
task automatic evr_fill_set();
  for (int i = 0; i < int'(DirWays); i++) begin
    core_steps::rd_shared(i, evr_addr(i));
    expect_state(i, ST_E, state_at(i, evr_addr(i)), "set line");
  end
  wait_quiet();
endtask

task automatic evr_wait_request(int c, logic [63:0] addr, int limit, string what, output int took);
  longint start;
  start = cyc;
  while (core_h[c].pend.exists(line_of(addr[PaW-1:0])) && cyc - start < longint'(limit))
    @(posedge clk);
  took = int'(cyc - start);
  if (core_h[c].pend.exists(line_of(addr[PaW-1:0])))
    fail_test($sformatf("[%0d] %s: answer to core %0d line %h expected within %0d cycles, none after %0d (%0d back-invalidation snoops)",
                        cyc, what, c, line_of(addr[PaW-1:0]), limit, took, evr_home_snoops));
endtask

task automatic evr_wait_home_snoop(int snoops_from, int limit, string what);
  longint start;
  start = cyc;
  while (evr_home_snoops == snoops_from && cyc - start < longint'(limit)) @(posedge clk);
  if (evr_home_snoops == snoops_from) begin
    logic [ApbDataW-1:0] usage;
    read_reg(TRK_USAGE, usage);
    fail_test($sformatf("[%0d] %s: back-invalidation snoop expected within %0d cycles, none seen, TRK_USAGE %h",
                        cyc, what, limit, usage));
  end
endtask

// the one back-invalidation snoop since a count, to the holder of a set line; returns the index
// of that line
function automatic int evr_victim_of(int snoops_from, string what);
  int holder;
  if (evr_home_snoops != snoops_from + 1) begin
    tb_error($sformatf("%s: %0d back-invalidation snoops, expected 1", what,
                       evr_home_snoops - snoops_from));
    return -1;
  end
  holder = evr_dest_core(evr_home_last.dest);
  if (evr_home_last.op != SNP_TO_HOME || evr_home_last.form != DEST_UNICAST)
    tb_error($sformatf("%s: back-invalidation %s %s, SnpToHome to the owner expected", what,
                       evr_home_last.op.name(), evr_home_last.form.name()));
  for (int i = 0; i < int'(DirWays); i++)
  if (evr_home_last.line == evr_line(i)) begin
    if (holder != i)
      tb_error($sformatf("%s: snoop of line %h sent to %h, its holder is core %0d", what,
                         evr_line(i), evr_home_last.dest, i));
    return i;
  end
  tb_error($sformatf("%s: back-invalidation of line %h, not a line of set %0d", what,
                     evr_home_last.line, EvrSet));
  return -1;
endfunction

// the victim's holder has lost its line and every other holder keeps its own
function automatic void evr_expect_set(int victim, string what);
  for (int i = 0; i < int'(DirWays); i++) begin
    expect_state(i, i == victim ? ST_I : ST_E, state_at(i, evr_addr(i)), what);
    if (i == victim && dir_peek(evr_line(i)).found)
      tb_error($sformatf("%s: line %h still in the directory", what, evr_line(i)));
  end
endfunction

task automatic evr_expect_idle_usage(string what);
  logic [ApbDataW-1:0] usage;
  bit seen;
  apb.poll_bits(TRK_USAGE, 32'hFF_FFFF, 32'h1_0000, PollShort, seen);
  if (!seen) begin
    read_reg(TRK_USAGE, usage);
    fail_test($sformatf("[%0d] %s: idle slice, TRK_USAGE 00010000 (EVICT_USED 1) expected, reads %h",
                        cyc, what, usage));
  end
endtask

// The issue case. Sixteen lines fill one set, and a seventeenth needs a victim.
task automatic test_evict_reserve_victim();
  int snoops_from;
  int victim;
  int took;
  longint sent;
  logic [63:0] addr;
  evr_start();
  evr_quota_at_reserve();
  u_wait.arm(mesh_cfg.delay_max, u_mem.latency_max);
  evr_fill_set();

  addr = evr_addr(DirWays);
  snoops_from = evr_home_snoops;
  evr_first_out_cycle = -1;
  sent = cyc;
  core_steps::rd_shared_nb(EvrRequester, addr);
  evr_wait_request(EvrRequester, addr, LatencyLimit, "miss in a full set", took);
  evr_wait_home_snoop(snoops_from, LatencyLimit, "miss in a full set");
  $display("[%0d] evict reserve: miss answered after %0d cycles, first snoop or read %0d and back-invalidation snoop %0d cycles after the request",
           cyc, took, evr_first_out_cycle - sent, evr_home_cycle - sent);
  victim = evr_victim_of(snoops_from, "miss in a full set");
  wait_quiet();
  expect_state(EvrRequester, ST_E, state_at(EvrRequester, addr), "miss in a full set");
  expect_data(core[EvrRequester].data_of(addr), init_line(line_of(addr[PaW-1:0])),
              "miss in a full set");
  evr_expect_set(victim, "after the victim");
  evr_expect_idle_usage("after the victim");
  u_wait.report();
  finish_test();
endtask

// A sweep of one way of a full set, then the way taken back and refilled without a victim.
task automatic test_evict_reserve_sweep();
  logic [ApbDataW-1:0] status;
  logic [63:0] addr;
  int swept;
  int victim;
  int snoops_from;
  int took;
  longint start;
  dir_peek_t peek;
  evr_start();
  evr_quota_at_reserve();
  u_wait.arm(mesh_cfg.delay_max, u_mem.latency_max);
  evr_fill_set();
  swept = -1;
  for (int i = 0; i < int'(DirWays); i++) begin
    peek = dir_peek(evr_line(i));
    if (peek.found && peek.way == int'(EvrSweepWay)) swept = i;
  end
  if (swept < 0) fail_test($sformatf("no line of set %0d in way %0d", EvrSet, EvrSweepWay));

  snoops_from = evr_home_snoops;
  write_reg(WAY_RETIRE, ApbDataW'(1) << EvrSweepWay, "retire one way");
  start = cyc;
  apb.expect_rd(WAY_STS, '1, STS_BUSY, 1'b0, "sweep started");
  do begin
    read_reg(WAY_STS, status);
  end while (status != SWEPT && cyc - start < longint'(EvrWalkBound));
  if (status != SWEPT)
    fail_test($sformatf("[%0d] WAY_STS SWEPT expected within %0d cycles of the retire, reads %h, %0d back-invalidation snoops",
                        cyc, EvrWalkBound, status, evr_home_snoops - snoops_from));
  $display("[%0d] evict reserve: sweep of way %0d finished after %0d cycles", cyc, EvrSweepWay,
           cyc - start);
  victim = evr_victim_of(snoops_from, "sweep");
  if (victim != swept)
    tb_error($sformatf("sweep: line of core %0d back-invalidated, core %0d holds the line in way %0d",
                       victim, swept, EvrSweepWay));
  wait_quiet();
  evr_expect_set(swept, "after the sweep");
  if (set_entries(EvrSet, DirWays'(1) << EvrSweepWay) != 0)
    tb_error($sformatf("sweep: retired way %0d of set %0d still valid", EvrSweepWay, EvrSet));

  // the way back in use, so the next miss takes it without a victim
  write_reg(WAY_RETIRE, 32'h0, "way re-enabled");
  apb.expect_rd(WAY_STS, '1, SWEPT, 1'b0, "way re-enabled");
  addr = evr_addr(DirWays);
  snoops_from = evr_home_snoops;
  core_steps::rd_shared_nb(EvrRequester, addr);
  evr_wait_request(EvrRequester, addr, LatencyLimit, "miss after the re-enable", took);
  wait_quiet();
  expect_state(EvrRequester, ST_E, state_at(EvrRequester, addr), "miss after the re-enable");
  if (evr_home_snoops != snoops_from)
    tb_error($sformatf("miss after the re-enable: %0d back-invalidation snoops, expected none",
                       evr_home_snoops - snoops_from));
  peek = dir_peek(line_of(addr[PaW-1:0]));
  if (!peek.found || peek.way != int'(EvrSweepWay))
    tb_error($sformatf("miss after the re-enable: entry in way %0d, the only invalid way is %0d",
                       peek.way, EvrSweepWay));
  evr_expect_idle_usage("after the sweep");
  u_wait.report();
  finish_test();
endtask

// A core that has held lines flushes them and leaves while one more read of it is still in its
// completion entry, so the scan has a line named by the core to back-invalidate.
task automatic test_evict_reserve_leave();
  logic [ApbDataW-1:0] status;
  logic [63:0] addr;
  int snoops_from;
  int took;
  int unsigned reads;
  longint start;
  evr_start();
  evr_quota_at_reserve();
  for (int k = 0; k < EvrLeaveLines; k++) begin
    addr = set_line_addr(EvrLeaveSet + k, 0);
    if (k % 2 == 0) core_steps::store(EvrLeaver, addr);
    else core_steps::rd_shared(EvrLeaver, addr);
  end
  wait_quiet();
  flush_core(EvrLeaver);
  if (!core_h[EvrLeaver].flushed())
    fail_test($sformatf("[%0d] core %0d: flush under eviction quota %0d not finished", cyc,
                        EvrLeaver, ReserveEvict));

  // the read data is held, so the read stays in its completion entry
  addr = set_line_addr(EvrLeaveSet + EvrLeaveLines, 0);
  reads = flits_seen(CH_DATO, int'(DAT_READ));
  hold(CH_DATO, int'(DAT_READ), EvrLeaver);
  core_steps::rd_shared_nb(EvrLeaver, addr);
  start = cyc;
  while (flits_seen(CH_DATO, int'(DAT_READ)) < reads + 2 &&
         cyc - start < longint'(LatencyLimit))
    @(posedge clk);
  if (flits_seen(CH_DATO, int'(DAT_READ)) < reads + 2)
    fail_test($sformatf("[%0d] read data of core %0d expected within %0d cycles, %0d beats sent",
                        cyc, EvrLeaver, LatencyLimit, flits_seen(CH_DATO, int'(DAT_READ)) - reads));

  snoops_from = evr_home_snoops;
  write_reg(DOMAIN_CTL, {24'd0, OP_LEAVE, 6'(EvrLeaver)}, "leave");
  start = cyc;
  repeat (20) @(posedge clk);
  release_hold(CH_DATO, int'(DAT_READ), EvrLeaver);
  evr_wait_request(EvrLeaver, addr, LatencyLimit, "read in flight at the leave", took);
  do begin
    read_reg(DOMAIN_STS, status);
  end while (status != DONE && cyc - start < longint'(EvrWalkBound));
  if (status != DONE)
    fail_test($sformatf("[%0d] DOMAIN_STS DONE expected within %0d cycles of the leave, reads %h, %0d back-invalidation snoops",
                        cyc, EvrWalkBound, status, evr_home_snoops - snoops_from));
  $display("[%0d] evict reserve: leave of core %0d finished after %0d cycles", cyc, EvrLeaver,
           cyc - start);
  core_h[EvrLeaver].no_snoop = 1'b1;
  core_h[EvrLeaver].refuse_ok = 1'b1;

  if (evr_home_snoops != snoops_from + 1 || evr_home_last.op != SNP_TO_HOME ||
      evr_dest_core(evr_home_last.dest) != EvrLeaver ||
      evr_home_last.line != line_of(addr[PaW-1:0]))
    tb_error($sformatf("leave: %0d back-invalidation snoops, the last %s of line %h to %h, one SnpToHome of line %h to core %0d expected",
                       evr_home_snoops - snoops_from, evr_home_last.op.name(), evr_home_last.line,
                       evr_home_last.dest, line_of(addr[PaW-1:0]), EvrLeaver));
  expect_state(EvrLeaver, ST_I, state_at(EvrLeaver, addr), "leaving core after DONE");
  if (dir_peek(line_of(addr[PaW-1:0])).found)
    tb_error($sformatf("leave: line %h of the leaving core still in the directory",
                       line_of(addr[PaW-1:0])));
  read_reg(DOMAIN_MASK_HI, status);
  if (status[EvrLeaver-32]) tb_error("leave: mask bit still set after DONE");
  wait_quiet();
  expect_refused(EvrLeaver, set_line_addr(EvrLeaveSet, 0));
  join_core(EvrLeaver);
  evr_expect_idle_usage("after the leave");
  finish_test();
endtask

function automatic logic [63:0] evr_notice_addr(int index);
  return set_line_addr(EvrNoticeSet + index, 0);
endfunction

function automatic int evr_notices_open();
  int n;
  n = 0;
  for (int c = 0; c < NumCores; c++) n += core_h[c].evb.num();
  return n;
endfunction

// Every snoop is held in the mesh while a victim is back-invalidated, and Evict and WriteBack
// notices of other cores, some of them for lines of the victim's set, must be answered meanwhile.
task automatic test_evict_reserve_notices();
  logic [63:0] addr;
  int snoops_from;
  int victim;
  int set_notices;
  int notices;
  int took;
  int used;
  int most;
  int unsigned acks;
  int unsigned pulls;
  longint start;
  evr_start();
  evr_quota_at_reserve();
  for (int k = 0; k < EvrNoticeCores; k++) begin
    if (k % 2 == 0) core_steps::store(EvrNoticeFirst + k, evr_notice_addr(k));
    else core_steps::rd_shared(EvrNoticeFirst + k, evr_notice_addr(k));
  end
  evr_fill_set();

  // the snoops and the misses behind them may wait past the core models' 2,000-cycle check,
  // which the bounded waits below replace
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;
  hold(CH_SNP, -1, -1);
  addr = evr_addr(DirWays);
  snoops_from = evr_home_snoops;
  core_steps::rd_shared_nb(EvrRequester, addr);
  evr_wait_home_snoop(snoops_from, LatencyLimit, "miss in a full set with the snoops held");
  victim = evr_victim_of(snoops_from, "miss in a full set with the snoops held");
  if (victim < 0) fail_test($sformatf("[%0d] back-invalidation of no set line", cyc));

  acks = flits_seen(CH_RSPO, int'(RSPO_EVICT_ACK));
  pulls = flits_seen(CH_RSPO, int'(RSPO_WB_PULL));
  notices = 0;
  for (int k = 0; k < EvrNoticeCores; k++) begin
    core_steps::evict_nb(EvrNoticeFirst + k, evr_notice_addr(k));
    notices++;
  end
  set_notices = 0;
  for (int i = 0; i < int'(DirWays) && set_notices < EvrSetNotices; i++) begin
    if (i == victim) continue;
    core_steps::evict_nb(i, evr_addr(i));
    set_notices++;
    notices++;
  end
  most = 0;
  start = cyc;
  while (evr_notices_open() != 0 && cyc - start < longint'(LatencyLimit)) begin
    usage_sample(16, used);
    if (used > most) most = used;
  end
  $display("[%0d] evict reserve: %0d of %0d notices answered in %0d cycles with the back-invalidation open, eviction usage at most %0d",
           cyc, notices - evr_notices_open(), notices, cyc - start, most);
  if (evr_notices_open() != 0)
    fail_test($sformatf("[%0d] %0d notices answered within %0d cycles under eviction quota %0d expected, %0d of them open",
                        cyc, notices, LatencyLimit, ReserveEvict, evr_notices_open()));
  if (flits_seen(CH_RSPO, int'(RSPO_EVICT_ACK)) - acks != EvrNoticeCores / 2 + EvrSetNotices ||
      flits_seen(CH_RSPO, int'(RSPO_WB_PULL)) - pulls != EvrNoticeCores / 2)
    tb_error($sformatf("notices: %0d RSPO_EVICT_ACK and %0d RSPO_WB_PULL, expected %0d and %0d",
                       flits_seen(CH_RSPO, int'(RSPO_EVICT_ACK)) - acks,
                       flits_seen(CH_RSPO, int'(RSPO_WB_PULL)) - pulls,
                       EvrNoticeCores / 2 + EvrSetNotices, EvrNoticeCores / 2));
  if (most > int'(ReserveEvict))
    tb_error($sformatf("eviction usage %0d over its quota %0d", most, ReserveEvict));
  if (state_at(victim, evr_addr(victim)) != ST_E)
    tb_error("notices: the victim's snoop reached its holder while the snoops were held");

  release_hold(CH_SNP, -1, -1);
  evr_wait_request(EvrRequester, addr, LatencyLimit, "miss after the snoops were released", took);
  wait_quiet();
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b0;
  expect_state(EvrRequester, ST_E, state_at(EvrRequester, addr), "miss in a full set");
  expect_data(core[EvrRequester].data_of(addr), init_line(line_of(addr[PaW-1:0])),
              "miss in a full set");
  expect_state(victim, ST_I, state_at(victim, evr_addr(victim)), "victim holder");
  for (int k = 0; k < EvrNoticeCores; k += 2)
    expect_memory_latest(evr_notice_addr(k), "written back under the reserve quota");
  evr_expect_idle_usage("after the notices");
  finish_test();
endtask

task automatic run_evict_reserve_test();
  case (test_name)
    "evict_reserve_victim": begin
      max_cycles = 60000;
      fork test_evict_reserve_victim(); join
    end
    "evict_reserve_sweep": begin
      max_cycles = 100000;
      fork test_evict_reserve_sweep(); join
    end
    "evict_reserve_leave": begin
      max_cycles = 100000;
      fork test_evict_reserve_leave(); join
    end
    "evict_reserve_notices": begin
      max_cycles = 60000;
      fork test_evict_reserve_notices(); join
    end
    default: ;
  endcase
endtask
