// notices of a lost line, conflict misses and reads from many cores meeting in the tracker pool
// while a miss of the lost line waits for the back-invalidation spare, selected by +test=<name>

localparam int PoolLostSet = 'h4C1;
localparam int PoolBiSetBase = 'h00B;
localparam int PoolBiSets = 3;
localparam int PoolLostWay = 13;
localparam int PoolExtraHolder = 16;
localparam int PoolMissCore = 44;
localparam int PoolReader = 60;
localparam int PoolTrigger = 20;
localparam int PoolFinder = 21;
localparam int PoolGap = 200;
localparam int PoolSettle = 1500;
localparam int PoolRelease = 100;
localparam int PoolLimit = 20000;
localparam int PoolTrafficIndex = 24;

typedef enum int {
  POOL_SHARED,
  POOL_LOWER_HELD,
  POOL_LOWER_MID
} pool_case_e;

typedef struct {
  int    quota;
  int    bi_misses;
  int    holders;
  int    readers;
  int    reads_each;
  int    unique_pct;
  int    release_gap;
  int    flush_delay;
} pool_recovery_t;

int    pool_holders[$];
line_t pool_bi_lines[$];
line_t pool_lost_line;
logic [63:0] pool_lost_addr;
int    pool_lost_index;
longint pool_last_release;
logic [ApbDataW-1:0] pool_usage_q;

function automatic logic [63:0] pool_lost_set_addr(int index);
  return set_line_addr(PoolLostSet, index);
endfunction

function automatic logic [63:0] pool_bi_addr(int set, int index);
  return set_line_addr(PoolBiSetBase + set * 'h100, index);
endfunction

function automatic bit pool_marker_at(int way);
  logic [DirRowW-1:0] row;
  dir_code_t code;
  row  = dir_row_read(SetW'(PoolLostSet));
  code = row[way*EntryW+:EntryW];
  return !code.tag_word.data.valid && code.shr_word.data.mode == MODE_UNKNOWN;
endfunction

task automatic pool_usage(string what);
  read_reg(TRK_USAGE, pool_usage_q);
  $display("[%0d] notice pool: %s, TRK_USAGE %h", cyc, what, pool_usage_q);
endtask

function automatic int pool_open_notices();
  int n;
  n = 0;
  foreach (pool_holders[i]) if (core_h[pool_holders[i]].evb.exists(pool_lost_line)) n++;
  return n;
endfunction

function automatic int pool_open_total();
  int n;
  n = io.outstanding();
  for (int c = 0; c < NumCores; c++) n += core_h[c].pend.num() + core_h[c].evb.num();
  return n;
endfunction

function automatic bit pool_in(int cores[$], int c);
  foreach (cores[i]) if (cores[i] == c) return 1'b1;
  return 1'b0;
endfunction

function automatic bit pool_is_holder(int c);
  return pool_in(pool_holders, c);
endfunction

function automatic bit pool_is_miss_core(int c, int misses);
  return c >= PoolMissCore && c < PoolMissCore + misses;
endfunction

// a ReadShared, or a ReadUnique followed by a store
task automatic pool_issue(int c, logic [63:0] addr, bit read_unique);
  while (!core_h[c].issue(line_of(addr[PaW-1:0]), read_unique ? PEND_READ_UNIQUE : PEND_READ_SHARED,
                          read_unique))
    @(posedge clk);
endtask

task automatic pool_set_quota(logic [1:0] class_id, int quota, string what);
  write_reg(TRK_QUOTA, {22'd0, class_id, 8'(quota)}, what);
endtask

// The lost set, line k read by core k, and the lost line (the one in PoolLostWay) read by more
// cores until it has the given number of holders. With sharers set, every line also gets the
// sharers 16+k and 32+k, and every third line an owner in O.
task automatic pool_fill_lost_set(int holders, bit sharers);
  for (int k = 0; k < int'(DirWays); k++) begin
    if (sharers && k % 3 == 0) core_steps::store(k, pool_lost_set_addr(k));
    else core_steps::rd_shared(k, pool_lost_set_addr(k));
  end
  wait_quiet();
  pool_lost_index = -1;
  for (int k = 0; k < int'(DirWays); k++)
  if (way_of_addr(pool_lost_set_addr(k)) == PoolLostWay) pool_lost_index = k;
  if (pool_lost_index < 0) begin
    fail_test("lost set not filled");
    return;
  end
  pool_lost_addr = pool_lost_set_addr(pool_lost_index);
  pool_lost_line = line_of(pool_lost_addr[PaW-1:0]);
  pool_holders.delete();
  pool_holders.push_back(pool_lost_index);
  if (sharers)
    for (int k = 0; k < int'(DirWays); k++) begin
      core_steps::rd_shared(16 + k, pool_lost_set_addr(k));
      core_steps::rd_shared(32 + k, pool_lost_set_addr(k));
      if (k == pool_lost_index) begin
        pool_holders.push_back(16 + k);
        pool_holders.push_back(32 + k);
      end
    end
  for (int c = PoolExtraHolder; pool_holders.size() < holders; c++)
  if (!pool_is_holder(c)) begin
    core_steps::rd_shared(c, pool_lost_addr);
    pool_holders.push_back(c);
  end
  wait_quiet();
endtask

// The sets of the conflict victims, each line held in S by one core. One set is read at a
// time, because 48 reads at once would keep some of them past the wait limit of the core
// models on the reduced build's three core trackers.
task automatic pool_fill_bi_sets();
  pool_bi_lines.delete();
  for (int s = 0; s < PoolBiSets; s++) begin
    for (int k = 0; k < int'(DirWays); k++) begin
      core_steps::rd_shared_nb((28 + s * int'(DirWays) + k) % NumCores, pool_bi_addr(s, k));
      pool_bi_lines.push_back(line_of(pool_bi_addr(s, k)[PaW-1:0]));
    end
    wait_quiet();
  end
endtask

// the tag word of the lost line's way made uncorrectable, found by a read of another line of
// the set, and the log read back as software reads it
task automatic pool_lose_tag();
  logic [ApbDataW-1:0] log_word;
  clear_ecc_state();
  ecc_inject(PoolLostWay, TagDataBit + 1, TagDataBit + 2, 1'b1, PoolTrigger,
             pool_lost_set_addr(pool_lost_index == 15 ? 14 : 15), "tag word of the lost line's way");
  u_ref.model.ecc_marker(pool_lost_line);
  wait_quiet();
  core_steps::rd_shared(PoolFinder, pool_lost_set_addr(pool_lost_index == 0 ? 1 : 0));
  wait_quiet();
  if (!pool_marker_at(PoolLostWay)) begin
    fail_test($sformatf("way %0d of set %0d is not a marker", PoolLostWay, PoolLostSet));
    return;
  end
  read_reg(ECC_LOG, log_word);
  if ((log_word & (ECC_LOG_VALID | ECC_LOG_MARKER)) != (ECC_LOG_VALID | ECC_LOG_MARKER) ||
      int'(log_word[10:0]) != PoolLostSet || int'(log_word[15:12]) != PoolLostWay)
    fail_test($sformatf("ECC_LOG %h, expected a marker on set %0d way %0d", log_word, PoolLostSet,
                        PoolLostWay));
endtask

// Conflict misses that take eviction-class trackers: every snoop for a line of the victim
// sets is held, and the CompAcks of the misses are held so that their lines stay locked and
// each victim is one of the held lines.
task automatic pool_hold_victims(int misses);
  longint start;
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;
  foreach (pool_bi_lines[i]) hold_line(CH_SNP, -1, -1, pool_bi_lines[i]);
  for (int j = 0; j < misses; j++) hold(CH_RSPI, int'(RSPI_COMP_ACK), PoolMissCore + j);
  for (int j = 0; j < misses; j++)
    core_steps::rd_shared_nb(PoolMissCore + j, pool_bi_addr(j % PoolBiSets,
                                                            int'(DirWays) + j / PoolBiSets));
  for (int j = 0; j < misses; j++) begin
    start = cyc;
    while (core_h[PoolMissCore+j].pend.num() != 0 && cyc - start < 5000) @(posedge clk);
  end
  repeat (PoolGap) @(posedge clk);
  pool_usage($sformatf("%0d conflict victims held", misses));
endtask

// snoops of the victim sets delivered one line at a time, then the CompAcks
task automatic pool_release_victims(int misses, int gap);
  foreach (pool_bi_lines[i]) begin
    release_hold_line(CH_SNP, -1, -1, pool_bi_lines[i]);
    repeat (gap) @(posedge clk);
  end
  for (int j = 0; j < misses; j++) release_hold(CH_RSPI, int'(RSPI_COMP_ACK), PoolMissCore + j);
  pool_last_release = cyc;
  pool_usage("every hold released");
endtask

// every request, notice and I/O read answered within the bound after the last release
task automatic pool_wait_answered(int quota, string what);
  bit read_open;
  while (pool_open_total() != 0 && cyc - pool_last_release < longint'(PoolLimit)) @(posedge clk);
  if (pool_open_total() != 0) begin
    read_open = core_h[PoolReader].pend.exists(pool_lost_line);
    pool_usage("end of the wait");
    fail_test($sformatf({"[%0d] %s, eviction quota %0d: ReadShared of core %0d for lost line %h ",
                         "open %0d, %0d of %0d notices of the line unanswered, %0d requests, ",
                         "notices and I/O reads open %0d cycles after the last release, ",
                         "EVICT_USED %0d; expected every one answered"}, cyc, what, quota,
                        PoolReader, pool_lost_line, read_open, pool_open_notices(),
                        pool_holders.size(), pool_open_total(), PoolLimit,
                        int'(pool_usage_q[23:16])));
    return;
  end
  $display("[%0d] notice pool: %s, everything answered %0d cycles after the last release", cyc,
           what, cyc - pool_last_release);
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b0;
  io.timeout = 4000;
endtask

// the miss of the lost line, which must still wait for the spare when the holders' notices come
task automatic pool_start_lost_read(bit must_wait);
  core_steps::rd_shared_nb(PoolReader, pool_lost_addr);
  repeat (PoolGap) @(posedge clk);
  if (must_wait && !core_h[PoolReader].pend.exists(pool_lost_line))
    fail_test("ReadShared of the lost line answered while every victim was held");
endtask

task automatic pool_send_notices();
  foreach (pool_holders[i]) core_steps::evict_nb(pool_holders[i], pool_lost_addr);
endtask

// Many cores read the lost line, which queues them behind the waiting miss, and miss in the
// full victim sets, each of which needs a back-invalidation, while the I/O port reads both.
task automatic pool_flood(int misses);
  int k;
  int handle;
  k = 0;
  for (int c = 0; c < NumCores; c++) begin
    if (pool_is_holder(c) || pool_is_miss_core(c, misses) || c == PoolReader) continue;
    if (c % 2 == 0) pool_issue(c, pool_lost_addr, c % 4 == 2);
    for (int m = 0; m < 2; m++) begin
      pool_issue(c, pool_bi_addr(k % PoolBiSets, PoolTrafficIndex + k / PoolBiSets), k % 3 == 2);
      k++;
    end
  end
  // the I/O reads of the lost line wait behind the held victims on purpose
  io.timeout = 1000000;
  for (int i = 0; i < 8; i++) begin
    if (i < 2) handle = io.axi_rd_start(.id(i), .addr(pool_lost_addr), .len(1));
    else
      handle = io.axi_rd_start(.id(i), .addr(pool_bi_addr(i % PoolBiSets, 80 + i)), .len(1));
  end
  $display("[%0d] notice pool: %0d core requests and 8 I/O reads sent", cyc, k);
endtask

// The lost line's miss waits for the spare behind quota less keep conflict victims, its
// holders' notices come, and the victims' snoops are then delivered. POOL_SHARED raises the
// core and I/O quotas beyond the pool and floods it with requests that wait; the two others
// lower the eviction quota to its reserve while the notices wait, before or in the middle of
// the release.
task automatic test_pool_case(pool_case_e kind);
  int quota;
  int misses;
  int holders;
  int core_quota;
  int io_quota;
  string what;

  begin_directed(1000000);
  quota = int'(QuotaEvictDefault);
  misses = quota - int'(EvictKeepFromBi);
  holders = misses;
  what = kind.name();

  if (kind == POOL_SHARED) begin
    core_quota = int'(NumTrk) - int'(ReserveEvict);
    io_quota = 2 * int'(QuotaIoDefault);
    pool_set_quota(CORE_CLASS, core_quota, "core quota raised");
    pool_set_quota(IO_CLASS, io_quota, "I/O quota raised");
    if (core_quota + io_quota + quota <= int'(NumTrk))
      fail_test("quotas do not exceed the pool");
  end

  pool_fill_lost_set(holders, 1'b0);
  pool_fill_bi_sets();
  pool_lose_tag();
  pool_usage("idle slice with a marker");

  pool_hold_victims(misses);
  if (int'(pool_usage_q[23:16]) != misses)
    tb_error($sformatf("%0d eviction-class trackers with %0d victims held, expected %0d",
                       pool_usage_q[23:16], misses, misses));
  pool_start_lost_read(1'b1);
  if (kind == POOL_SHARED) begin
    pool_flood(misses);
    repeat (PoolGap) @(posedge clk);
  end
  pool_send_notices();
  repeat (PoolSettle) @(posedge clk);
  pool_usage("notices of the lost line sent");
  if (!core_h[PoolReader].pend.exists(pool_lost_line) || pool_open_notices() != holders)
    tb_error($sformatf("lost line read open %0d and %0d notices open before any release",
                       core_h[PoolReader].pend.exists(pool_lost_line), pool_open_notices()));
  if (kind == POOL_SHARED &&
      int'(pool_usage_q[7:0]) + int'(pool_usage_q[15:8]) + int'(pool_usage_q[23:16]) <
      int'(NumTrk) - int'(ReserveIo) - 1)
    tb_error($sformatf("TRK_USAGE %h, the pool was not filled", pool_usage_q));

  if (kind == POOL_LOWER_HELD) pool_set_quota(EVICT_CLASS, int'(ReserveEvict), "eviction quota lowered");
  if (kind == POOL_LOWER_MID) begin
    for (int i = 0; i < pool_bi_lines.size() / 2; i++) begin
      release_hold_line(CH_SNP, -1, -1, pool_bi_lines[i]);
      repeat (PoolRelease) @(posedge clk);
    end
    pool_set_quota(EVICT_CLASS, int'(ReserveEvict), "eviction quota lowered");
  end
  if (kind != POOL_SHARED) quota = int'(ReserveEvict);
  pool_release_victims(misses, PoolRelease);
  pool_wait_answered(quota, what);
  finish_test();
endtask

// Software's recovery from a lost tag: once ECC_LOG.MARKER reads 1, every core flushes the
// lines of the logged set while other cores read them and conflict victims hold eviction
// trackers, then the readers stop, the set is flushed once more and the marker is cleared.
task automatic test_pool_recovery(pool_recovery_t cfg, string what);
  logic [ApbDataW-1:0] log_word;
  int log_set;
  int flushers[$];
  int readers[$];
  int reads_left[NumCores];
  int released;
  longint next_release;
  longint flush_start;
  line_t held[$];
  line_t line;
  bit busy;
  bit seen;
  int index;

  begin_directed(1000000);
  $display("notice pool: %s, eviction quota %0d, %0d victims held, %0d holders, %0d readers of %0d reads",
           what, cfg.quota, cfg.bi_misses, cfg.holders, cfg.readers, cfg.reads_each);
  if (cfg.quota != int'(QuotaEvictDefault)) pool_set_quota(EVICT_CLASS, cfg.quota, "eviction quota");
  pool_fill_lost_set(cfg.holders, 1'b1);
  pool_fill_bi_sets();
  pool_lose_tag();

  // what software sees
  read_reg(ECC_LOG, log_word);
  if ((log_word & ECC_LOG_MARKER) == 0) begin
    fail_test($sformatf("ECC_LOG %h, MARKER expected", log_word));
    return;
  end
  log_set = int'(log_word[10:0]);

  if (cfg.bi_misses > 0) pool_hold_victims(cfg.bi_misses);
  else lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;
  pool_start_lost_read(cfg.bi_misses == cfg.quota - int'(EvictKeepFromBi));

  // flushers hold lines of the set, readers are cores that hold none
  for (int c = 0; c < NumCores; c++) begin
    seen = 1'b0;
    foreach (core_h[c].cache[l]) if (int'(la_set(l)) == log_set) seen = 1'b1;
    if (seen) flushers.push_back(c);
  end
  for (int c = NumCores - 1; c >= 0 && readers.size() < cfg.readers; c--)
  if (c != PoolReader && !pool_is_miss_core(c, cfg.bi_misses) && !pool_in(flushers, c)) begin
    readers.push_back(c);
    reads_left[c] = cfg.reads_each;
  end
  repeat (cfg.flush_delay) @(posedge clk);

  // flush, reads and victim releases together
  flush_start = cyc;
  released = cfg.bi_misses > 0 ? 0 : pool_bi_lines.size();
  next_release = cyc + longint'(PoolGap);
  busy = 1'b1;
  while (busy && cyc - flush_start < 200000) begin
    @(posedge clk);
    busy = 1'b0;
    foreach (flushers[i]) begin
      held.delete();
      foreach (core_h[flushers[i]].cache[l])
      if (int'(la_set(l)) == log_set && !core_h[flushers[i]].pend.exists(l)) held.push_back(l);
      if (held.size() != 0) begin
        busy = 1'b1;
        if (core_h[flushers[i]].evb.num() == 0) void'(core_h[flushers[i]].evict_line(held[0]));
      end
    end
    foreach (readers[i]) begin
      if (reads_left[readers[i]] == 0) continue;
      busy = 1'b1;
      if (core_h[readers[i]].pend.num() >= 2) continue;
      index = int'(random_test.range(DirWays - 1));
      if (random_test.range(2) == 0) index = pool_lost_index;
      line = line_of(pool_lost_set_addr(index)[PaW-1:0]);
      if (core_h[readers[i]].cache.exists(line) || core_h[readers[i]].evb.exists(line)) continue;
      if (core_h[readers[i]].issue(line, random_test.range(99) < cfg.unique_pct ?
                                   PEND_READ_UNIQUE : PEND_READ_SHARED, 1'b1))
        reads_left[readers[i]]--;
    end
    if (released < pool_bi_lines.size()) begin
      busy = 1'b1;
      if (cyc >= next_release) begin
        release_hold_line(CH_SNP, -1, -1, pool_bi_lines[released]);
        released++;
        next_release = cyc + longint'(cfg.release_gap);
        if (released == pool_bi_lines.size()) begin
          for (int j = 0; j < cfg.bi_misses; j++)
            release_hold(CH_RSPI, int'(RSPI_COMP_ACK), PoolMissCore + j);
          pool_last_release = cyc;
        end
      end
    end
  end
  if (cfg.bi_misses == 0) pool_last_release = cyc;
  pool_usage("flush and reads issued");
  pool_wait_answered(cfg.quota, what);

  // the documented clear: the set flushed by every core, then ECC_CTL
  for (int c = 0; c < NumCores; c++) begin
    held.delete();
    foreach (core_h[c].cache[l]) if (int'(la_set(l)) == log_set) held.push_back(l);
    foreach (held[i]) core_steps::evict(c, addr_at(held[i]));
  end
  wait_quiet();
  write_reg(ECC_CTL, ECC_CTL_CLEAR | 32'(log_set), "marker clear");
  apb.poll_bits(ECC_CTL, 32'h4000_0000, 32'h0, EccPolls, seen);
  if (!seen) tb_error("marker clear never finished");
  u_ref.model.ecc_marker_clear(log_set);
  clear_ecc_state();
  if (pool_marker_at(PoolLostWay)) tb_error("marker still in place after the clear");

  // every line of the set read back, the lost line included
  for (int k = 0; k < int'(DirWays); k++) begin
    line = line_of(pool_lost_set_addr(k)[PaW-1:0]);
    core_steps::rd_shared(PoolReader, pool_lost_set_addr(k));
    if (core_h[PoolReader].cache[line].data !== lhn_tb_chk_pkg::latest_value(line))
      tb_error($sformatf("read back of line %h: %h, latest %h", line,
                         core_h[PoolReader].cache[line].data[63:0],
                         lhn_tb_chk_pkg::latest_value(line) [63:0]));
    core_steps::evict(PoolReader, pool_lost_set_addr(k));
  end
  finish_test();
endtask

function automatic pool_recovery_t pool_recovery_at(int quota);
  pool_recovery_t cfg;
  cfg.quota = quota;
  cfg.bi_misses = quota - int'(EvictKeepFromBi);
  cfg.holders = quota - int'(EvictKeepFromBi);
  if (cfg.holders < 3) cfg.holders = 3;
  cfg.readers = 8;
  cfg.reads_each = 6;
  cfg.unique_pct = 30;
  cfg.release_gap = PoolRelease;
  cfg.flush_delay = 16;
  return cfg;
endfunction

function automatic pool_recovery_t pool_recovery_random();
  pool_recovery_t cfg;
  cfg.quota = int'(random_test.range(int'(QuotaEvictDefault), int'(ReserveEvict)));
  cfg.bi_misses = int'(random_test.range(cfg.quota - int'(EvictKeepFromBi)));
  cfg.holders = int'(random_test.range(cfg.quota - int'(EvictKeepFromBi) + 2, 3));
  cfg.readers = int'(random_test.range(12, 2));
  cfg.reads_each = int'(random_test.range(10, 2));
  cfg.unique_pct = int'(random_test.range(60));
  cfg.release_gap = int'(random_test.range(200, 10));
  cfg.flush_delay = int'(random_test.range(300));
  return cfg;
endfunction

task automatic run_notice_pool_test();
  case (test_name)
    "notice_pool_shared": fork test_pool_case(POOL_SHARED); join
    "notice_pool_lower_held": fork test_pool_case(POOL_LOWER_HELD); join
    "notice_pool_lower_mid": fork test_pool_case(POOL_LOWER_MID); join
    "notice_pool_recovery_reserve":
    fork test_pool_recovery(pool_recovery_at(int'(ReserveEvict)), test_name); join
    "notice_pool_recovery_mid":
    fork
      test_pool_recovery(pool_recovery_at((int'(ReserveEvict) + int'(QuotaEvictDefault)) / 2),
                         test_name);
    join
    "notice_pool_recovery_default":
    fork test_pool_recovery(pool_recovery_at(int'(QuotaEvictDefault)), test_name); join
    "notice_pool_recovery_random": fork test_pool_recovery(pool_recovery_random(), test_name); join
    default: ;
  endcase
endtask

initial begin
  @(posedge clk);
  run_notice_pool_test();
end
