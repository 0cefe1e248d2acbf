// eviction notices of a lost line behind a miss that waits for the back-invalidation spare,
// selected by +test=<name>

localparam int ProbeLostSet = 901;
localparam int ProbeBiSet = 902;
localparam int ProbeLostWay = 5;
localparam int ProbeBiHolder = 16;
localparam int ProbeExtraHolder = 32;
localparam int ProbeMissCore = 44;
localparam int ProbeReader = 60;
localparam int ProbeGap = 200;
localparam int ProbeLimit = 20000;

function automatic logic [63:0] probe_lost_addr(int index);
  return set_line_addr(ProbeLostSet, index);
endfunction

function automatic logic [63:0] probe_bi_addr(int index);
  return set_line_addr(ProbeBiSet, index);
endfunction

function automatic bit probe_marker_at(int way);
  logic [DirRowW-1:0] row;
  dir_code_t code;
  row  = dir_row_read(SetW'(ProbeLostSet));
  code = row[way*EntryW+:EntryW];
  return !code.tag_word.data.valid && code.shr_word.data.mode == MODE_UNKNOWN;
endfunction

logic [ApbDataW-1:0] probe_usage_q;

function automatic int probe_evict_used();
  return int'(probe_usage_q[23:16]);
endfunction

task automatic probe_usage(string what);
  read_reg(TRK_USAGE, probe_usage_q);
  $display("[%0d] review probe: %s, TRK_USAGE %h", cyc, what, probe_usage_q);
endtask

// A full set loses the tag of a line that n cores hold, so that line's way becomes a marker.
// With the eviction class held at its quota by n conflict victims whose snoops the mesh holds,
// a ReadShared of the lost line replays for the spare while it holds the line's lock. The n
// holders then evict the line. Their notices find a head that is not active and replay on
// eviction-class trackers. Once the snoops go, the victims finish one at a time and the
// notices take their trackers. n is the quota less EvictKeepFromBi, so the notices alone keep
// the spare from being taken.
task automatic test_probe_marker_notice(bit at_reserve);
  int quota;
  int n;
  int lost;
  int holders[$];
  logic [63:0] lost_addr;
  line_t lost_line;
  longint start;
  int open_notices;
  bit read_open;

  begin_directed(600000);
  clear_ecc_state();
  quota = at_reserve ? int'(ReserveEvict) : int'(QuotaEvictDefault);
  n = quota - int'(EvictKeepFromBi);
  if (at_reserve)
    write_reg(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(quota)}, "eviction quota at its reserve");

  // the set of the lost line, line k read by core k, and n - 1 more readers of the lost line
  for (int k = 0; k < int'(DirWays); k++) core_steps::rd_shared(k, probe_lost_addr(k));
  wait_quiet();
  lost = -1;
  for (int k = 0; k < int'(DirWays); k++)
  if (way_of_addr(probe_lost_addr(k)) == ProbeLostWay) lost = k;
  if (lost < 0) begin
    fail_test("lost set not filled");
    return;
  end
  lost_addr = probe_lost_addr(lost);
  lost_line = line_of(lost_addr[PaW-1:0]);
  holders.push_back(lost);
  for (int h = 0; h < n - 1; h++) begin
    core_steps::rd_shared(ProbeExtraHolder + h, lost_addr);
    holders.push_back(ProbeExtraHolder + h);
  end
  wait_quiet();

  // the set of the conflict victims, line k read by core 16 + k
  for (int k = 0; k < int'(DirWays); k++) core_steps::rd_shared(ProbeBiHolder + k, probe_bi_addr(k));
  wait_quiet();

  // the lost line's tag word made uncorrectable, and found by a read of another line
  ecc_inject(ProbeLostWay, TagDataBit + 1, TagDataBit + 2, 1'b1, 20,
             probe_lost_addr(lost == 15 ? 14 : 15), "tag word of the lost line's way");
  u_ref.model.ecc_marker(lost_line);
  wait_quiet();
  core_steps::rd_shared(21, probe_lost_addr(lost == 0 ? 1 : 0));
  wait_quiet();
  if (!probe_marker_at(ProbeLostWay)) begin
    fail_test($sformatf("way %0d of set %0d is not a marker", ProbeLostWay, ProbeLostSet));
    return;
  end
  probe_usage("idle slice with a marker");

  // n conflict victims held by the mesh, with the CompAcks of their misses held so that the
  // missed lines stay locked and every victim is a line of the victim set
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;
  for (int k = 0; k < int'(DirWays); k++) hold(CH_SNP, -1, ProbeBiHolder + k);
  for (int j = 0; j < n; j++) hold(CH_RSPI, int'(RSPI_COMP_ACK), ProbeMissCore + j);
  for (int j = 0; j < n; j++)
    core_steps::rd_shared_nb(ProbeMissCore + j, probe_bi_addr(int'(DirWays) + j));
  for (int j = 0; j < n; j++) begin
    start = cyc;
    while (core_h[ProbeMissCore+j].pend.exists(line_of(probe_bi_addr(int'(DirWays) + j))) &&
           cyc - start < 5000)
      @(posedge clk);
  end
  repeat (ProbeGap) @(posedge clk);
  probe_usage($sformatf("%0d conflict victims held", n));

  // the miss of the lost line, then the notices of its holders
  core_steps::rd_shared_nb(ProbeReader, lost_addr);
  repeat (ProbeGap) @(posedge clk);
  foreach (holders[i]) core_steps::evict_nb(holders[i], lost_addr);
  repeat (ProbeGap) @(posedge clk);
  probe_usage("notices of the lost line sent");

  // the victims' snoops go one core at a time
  for (int k = 0; k < int'(DirWays); k++) begin
    release_hold(CH_SNP, -1, ProbeBiHolder + k);
    repeat (ProbeGap) @(posedge clk);
  end
  for (int j = 0; j < n; j++) release_hold(CH_RSPI, int'(RSPI_COMP_ACK), ProbeMissCore + j);
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b0;
  probe_usage("every hold released");

  start = cyc;
  do begin
    @(posedge clk);
    read_open = core_h[ProbeReader].pend.exists(lost_line);
    open_notices = 0;
    foreach (holders[i]) if (core_h[holders[i]].evb.exists(lost_line)) open_notices++;
  end while ((read_open || open_notices != 0) && cyc - start < ProbeLimit);
  if (read_open || open_notices != 0) begin
    probe_usage("end of the wait");
    fail_test($sformatf({"[%0d] eviction quota %0d, keep %0d: ReadShared of core %0d for lost ",
                         "line %h in a full marked set open %0d, %0d of %0d notices of the line ",
                         "unanswered, %0d cycles after every hold was released, EVICT_USED %0d; ",
                         "expected a victim back-invalidated, the ReadShared served and every ",
                         "notice answered"}, cyc, quota, int'(EvictKeepFromBi), ProbeReader,
                        lost_line, read_open, open_notices, n, ProbeLimit, probe_evict_used()));
    return;
  end
  $display("[%0d] review probe: lost line read and %0d notices answered %0d cycles after release",
           cyc, n, cyc - start);
  finish_test();
endtask

task automatic run_review_probe_test();
  case (test_name)
    "review_marker_notice_reserve": fork test_probe_marker_notice(1'b1); join
    "review_marker_notice_default": fork test_probe_marker_notice(1'b0); join
    default: ;
  endcase
endtask

initial begin
  @(posedge clk);
  run_review_probe_test();
end
