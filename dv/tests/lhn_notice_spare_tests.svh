// the lost-line case of the review probe at every accepted eviction quota, with the notices
// sent at chosen or random offsets after the read, selected by +test=<name>

localparam int SpareMissFirst = 48;
localparam int SpareMissesPerCore = 4;
localparam int SpareReader = 63;
localparam int SpareVictimsPerSet = 12;
localparam int SpareReleaseGap = 100;
localparam int SpareMissLimit = 5000;
localparam int SpareHangLimit = 20000;
localparam int SpareOffsetMin = 10;
localparam int SpareOffsetMax = 129;

// Eviction-class trackers that conflict victims can hold while the other classes keep their
// reserves and one tracker stays free for the spare.
localparam int SpareVictimsMost =
    int'(NumTrk) - int'(ReserveCore) - int'(ReserveIo) - 1 < 44 ?
    int'(NumTrk) - int'(ReserveCore) - int'(ReserveIo) - 1 : 44;

typedef struct {
  longint   cycle;
  rspo_op_e op;
} spare_answer_t;

bit spare_on;
line_t spare_lost_line;
spare_answer_t spare_answers[int];
int spare_lost_set_snoops;
bit spare_home_lines[line_t];

// answers to notices of the lost line, and back-invalidation snoops
always @(negedge clk)
  if (rst_n && spare_on) begin
    if (hn_mesh_rsp_valid && hn_mesh_rsp_flit.line == spare_lost_line &&
        hn_mesh_rsp_flit.op inside {RSPO_EVICT_ACK, RSPO_WB_PULL, RSPO_WB_DONE})
      spare_answers[int'(hn_mesh_rsp_flit.dst)] = '{cycle: cyc, op: hn_mesh_rsp_flit.op};
    if (hn_mesh_snp_valid && hn_mesh_snp_flit.req_kind == SREQ_HOME) begin
      spare_home_lines[hn_mesh_snp_flit.line] = 1'b1;
      if (la_set(hn_mesh_snp_flit.line) == SetW'(ProbeLostSet)) spare_lost_set_snoops++;
    end
  end

function automatic logic [63:0] spare_bi_addr(int set, int index);
  return set_line_addr(ProbeBiSet + set, index);
endfunction

function automatic line_t spare_bi_line(int set, int index);
  logic [63:0] addr;
  addr = spare_bi_addr(set, index);
  return line_of(addr[PaW-1:0]);
endfunction

// Figures of the wait rule of a line (concurrency chapter, Waiting on one line). The re-issue
// wait bound is scaled with the tracker count, as the wait rule checker does.
function automatic longint spare_order_window();
  return 224 + longint'(NumTrk) * 9 + 1 + 23 +
      2 * (longint'(CoreQueueDepth) + longint'(GrantBufDepth));
endfunction

function automatic longint spare_line_time();
  return 2 * 8 + 8 * longint'(mesh_cfg.delay_max) + 2 * longint'(u_mem.latency_max) +
      longint'(NumCores);
endfunction

function automatic longint spare_notice_time();
  return 2 * 8 + 4 * longint'(mesh_cfg.delay_max);
endfunction

// The holds keep snoops longer than the mesh delay, which the rule does not cover, so the read
// and the notices are taken as accepted when the last hold goes. The read then has the n
// notices ahead, and it waits for the spare behind two more operations: the conflict victim
// whose snoop went last, and the back-invalidation of a victim of the lost line's set. Each
// notice has the read and the other notices ahead, which gives the same bound.
function automatic longint spare_bound(int notices);
  return spare_order_window() + 3 * spare_line_time() + longint'(notices) * spare_notice_time();
endfunction

function automatic int spare_open_notices(int holders[$]);
  int n;
  n = 0;
  foreach (holders[i]) if (core_h[holders[i]].evb.exists(spare_lost_line)) n++;
  return n;
endfunction

// holders of the lost line: the core of its way, then others, never the reader
function automatic void spare_pick_holders(int lost, int count, ref int holders[$]);
  holders.delete();
  holders.push_back(lost);
  for (int c = int'(DirWays); c < int'(NumCores) && holders.size() < count; c++)
    if (c != SpareReader) holders.push_back(c);
  for (int c = 0; c < int'(DirWays) && holders.size() < count; c++)
    if (c != lost) holders.push_back(c);
endfunction

// One run of the case from reset at eviction quota Q: v conflict victims hold eviction-class
// trackers with their snoops held, a ReadShared of the lost line needs the spare, and the n
// holders of the line send their notices offset cycles later. v and n are Q less
// EvictKeepFromBi, as far as trackers and cores allow.
task automatic spare_case(int quota, int offset);
  int keep;
  int notices;
  int victims;
  int sets;
  int lost;
  int holders[$];
  bit is_wb[int];
  logic [63:0] lost_addr;
  int evict_used;
  int served;
  longint start;
  longint sent;
  longint released;
  longint bound;
  longint read_done;
  longint last_answer;
  bit read_open;
  int open_notices;
  string what;

  keep = int'(EvictKeepFromBi);
  notices = quota - keep < int'(NumCores) - 1 ? quota - keep : int'(NumCores) - 1;
  victims = quota - keep < SpareVictimsMost ? quota - keep : SpareVictimsMost;
  sets = (victims + SpareVictimsPerSet - 1) / SpareVictimsPerSet;
  what = $sformatf("eviction quota %0d, %0d victims, %0d notices at offset %0d", quota, victims,
                   notices, offset);
  $display("[%0d] notice spare: %s", cyc, what);

  spare_on = 1'b0;
  start_traffic();
  spare_answers.delete();
  spare_home_lines.delete();
  spare_lost_set_snoops = 0;
  clear_ecc_state();
  write_reg(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(quota)}, what);
  apb.expect_rd(TRK_QUOTA_STS, 32'hFF_0000, 32'(quota) << 16, 1'b0, what);

  // the lost line's set, line k read by core k, and the other holders of the lost line
  for (int k = 0; k < int'(DirWays); k++) core_steps::rd_shared(k, probe_lost_addr(k));
  wait_quiet();
  lost = -1;
  for (int k = 0; k < int'(DirWays); k++)
    if (way_of_addr(probe_lost_addr(k)) == ProbeLostWay) lost = k;
  if (lost < 0) fail_test($sformatf("%s: lost line's set not filled", what));
  lost_addr = probe_lost_addr(lost);
  spare_lost_line = line_of(lost_addr[PaW-1:0]);
  spare_pick_holders(lost, notices, holders);
  foreach (holders[i]) if (i > 0) core_steps::rd_shared(holders[i], lost_addr);
  wait_quiet();

  // the victims' sets, line k of each read by core k
  for (int s = 0; s < sets; s++)
    for (int k = 0; k < int'(DirWays); k++) core_steps::rd_shared(k, spare_bi_addr(s, k));
  wait_quiet();

  // the lost line's tag word made uncorrectable, and found by a read of another line
  ecc_inject(ProbeLostWay, TagDataBit + 1, TagDataBit + 2, 1'b1, 20,
             probe_lost_addr(lost == 15 ? 14 : 15), "tag word of the lost line's way");
  u_ref.model.ecc_marker(spare_lost_line);
  wait_quiet();
  core_steps::rd_shared(21, probe_lost_addr(lost == 0 ? 1 : 0));
  wait_quiet();
  if (!probe_marker_at(ProbeLostWay))
    fail_test($sformatf("%s: way %0d of set %0d is not a marker", what, ProbeLostWay,
                        ProbeLostSet));
  spare_on = 1'b1;

  // Conflict misses whose victims' snoops are held, with their CompAcks held so that their new
  // lines stay locked and every victim is one of the first lines of its set.
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;
  for (int s = 0; s < sets; s++)
    for (int k = 0; k < int'(DirWays); k++)
      hold_line(CH_SNP, -1, -1, spare_bi_line(s, k));
  for (int j = 0; j < victims; j++) hold(CH_RSPI, int'(RSPI_COMP_ACK), SpareMissFirst + j / SpareMissesPerCore);
  for (int j = 0; j < victims; j++)
    core_steps::rd_shared_nb(SpareMissFirst + j / SpareMissesPerCore,
                             spare_bi_addr(j % sets, int'(DirWays) + j / sets));
  start = cyc;
  do begin
    @(posedge clk);
    served = 0;
    for (int j = 0; j < victims; j++)
      if (!core_h[SpareMissFirst + j / SpareMissesPerCore].pend.exists(
              spare_bi_line(j % sets, int'(DirWays) + j / sets)))
        served++;
  end while (served < victims && cyc - start < longint'(SpareMissLimit));
  repeat (ProbeGap) @(posedge clk);
  probe_usage($sformatf("%0d of %0d conflict misses served", served, victims));
  evict_used = probe_evict_used();

  // back-invalidations never take the last EvictKeepFromBi trackers, so at quota less keep
  // the victims hold every tracker they may and no spare is ready for the read
  if (served == victims && victims == quota - keep && evict_used != victims)
    tb_error($sformatf("%s: EVICT_USED %0d with %0d conflict victims held, expected %0d", what,
                       evict_used, victims, victims));

  // the read of the lost line, then the notices of its holders
  core_steps::rd_shared_nb(SpareReader, lost_addr);
  sent = cyc;
  repeat (offset) @(posedge clk);
  foreach (holders[i]) begin
    core_steps::evict_nb(holders[i], lost_addr);
    is_wb[holders[i]] = core_h[holders[i]].evb[spare_lost_line].wb;
  end
  $display("[%0d] notice spare: %0d notices sent %0d cycles after the read", cyc,
           holders.size(), cyc - sent);
  repeat (2 * ProbeGap) @(posedge clk);
  probe_usage("notices of the lost line sent");

  // the held snoops go one victim line at a time
  for (int s = 0; s < sets; s++)
    for (int k = 0; k < int'(DirWays); k++) begin
      release_hold_line(CH_SNP, -1, -1, spare_bi_line(s, k));
      if (spare_home_lines.exists(spare_bi_line(s, k))) repeat (SpareReleaseGap) @(posedge clk);
    end
  for (int j = 0; j < victims; j++)
    release_hold(CH_RSPI, int'(RSPI_COMP_ACK), SpareMissFirst + j / SpareMissesPerCore);
  released = cyc;
  bound = spare_bound(notices);
  probe_usage("every hold released");

  // the read and every notice, within the bound, or still open at the hang limit
  read_done = -1;
  do begin
    @(posedge clk);
    read_open = core_h[SpareReader].pend.exists(spare_lost_line);
    if (!read_open && read_done < 0) read_done = cyc;
    open_notices = spare_open_notices(holders);
  end while ((read_open || open_notices != 0) && cyc - released < longint'(SpareHangLimit));
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b0;
  if (read_open || open_notices != 0) begin
    probe_usage("end of the wait");
    fail_test($sformatf({"[%0d] %s: ReadShared of core %0d for lost line %h open %0d, %0d of %0d ",
                         "notices unanswered %0d cycles after every hold was released (bound %0d), ",
                         "EVICT_USED %0d; expected the read served and every notice answered"},
                        cyc, what, SpareReader, spare_lost_line, read_open, open_notices, notices,
                        cyc - released, bound, probe_evict_used()));
  end
  last_answer = read_done;
  foreach (holders[i])
    if (spare_answers.exists(holders[i]) && spare_answers[holders[i]].cycle > last_answer)
      last_answer = spare_answers[holders[i]].cycle;
  $display("[%0d] notice spare: read served %0d and last notice answered %0d cycles after release, bound %0d",
           cyc, read_done - released, last_answer - released, bound);
  if (last_answer - released > bound)
    tb_error($sformatf("%s: read and notices finished %0d cycles after every hold was released, over the bound of %0d",
                       what, last_answer - released, bound));

  // the answers, the read's data and state, and a victim of the lost line's set
  foreach (holders[i]) begin
    if (!spare_answers.exists(holders[i])) begin
      tb_error($sformatf("%s: notice of core %0d answered without a notice answer at the port",
                         what, holders[i]));
      continue;
    end
    if (spare_answers[holders[i]].op != (is_wb[holders[i]] ? RSPO_WB_PULL : RSPO_EVICT_ACK))
      tb_error($sformatf("%s: %s of core %0d answered %s, expected %s", what,
                         is_wb[holders[i]] ? "WriteBack" : "Evict", holders[i],
                         spare_answers[holders[i]].op.name(),
                         is_wb[holders[i]] ? "RSPO_WB_PULL" : "RSPO_EVICT_ACK"));
  end
  wait_quiet();
  expect_state(SpareReader, ST_E, state_at(SpareReader, lost_addr), what);
  expect_data(core_h[SpareReader].cache[spare_lost_line].data,
              lhn_tb_chk_pkg::latest_value(spare_lost_line), what);
  if (spare_lost_set_snoops == 0)
    tb_error($sformatf("%s: no back-invalidation of a line of the lost line's set", what));
  evr_expect_idle_usage(what);
  if (errors() != 0) fail_test($sformatf("%s: %0d errors", what, errors()));
  $display("[%0d] notice spare: %s done, EVICT_USED %0d with the victims held", cyc, what,
           evict_used);
endtask

// every quota of a list, each at the offsets given, or at random offsets from the seed
task automatic test_notice_spare(int quotas[$], int offsets[$], int random_runs);
  int offset;
  claim_test();
  max_cycles = 400000 * (longint'(quotas.size()) * (longint'(offsets.size()) + longint'(random_runs)));
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 4;
  foreach (quotas[q]) begin
    foreach (offsets[i]) spare_case(quotas[q], offsets[i]);
    for (int r = 0; r < random_runs; r++) begin
      offset = int'(rand_range(SpareOffsetMax, SpareOffsetMin));
      spare_case(quotas[q], offset);
    end
  end
  spare_on = 1'b0;
  finish_test();
endtask

task automatic run_notice_spare_test();
  int quotas[$];
  int offsets[$];
  int random_runs;
  random_runs = 0;
  case (test_name)
    "notice_spare_low": begin
      for (int q = int'(ReserveEvict); q <= int'(ReserveEvict) + 4; q++) quotas.push_back(q);
      offsets = {16, 129};
    end
    "notice_spare_high": begin
      for (int q = int'(ReserveEvict) + 5; q <= int'(QuotaEvictDefault); q++) quotas.push_back(q);
      offsets = {10, 64};
    end
    "notice_spare_large": begin
      quotas = {24, 48, 96};
      offsets = {16};
      random_runs = 1;
    end
    "notice_spare_random": begin
      for (int q = int'(ReserveEvict); q <= int'(QuotaEvictDefault); q++) quotas.push_back(q);
      random_runs = 1;
    end
    "reduced_notice_spare": begin
      for (int q = int'(ReserveEvict); q <= int'(NumTrk); q++) quotas.push_back(q);
      offsets = {10, 16, 129};
    end
    "reduced_notice_spare_random": begin
      for (int q = int'(ReserveEvict); q <= int'(NumTrk); q++) quotas.push_back(q);
      random_runs = 2;
    end
    default: ;
  endcase
  if (quotas.size() != 0) fork test_notice_spare(quotas, offsets, random_runs); join
endtask

initial begin
  @(posedge clk);
  run_notice_spare_test();
end
