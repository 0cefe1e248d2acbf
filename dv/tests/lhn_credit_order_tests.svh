// snoop credits withheld, interleaved memory read data and the eviction quota at its reserve,
// selected by +test=<name>

localparam logic [63:0] CreditHoldBase = 64'h8010_0000;
localparam int CreditHoldCycles = 3000;
localparam logic [63:0] InterleaveBase = 64'h8020_0000;
localparam logic [63:0] InterleaveAmoBase = 64'h8030_0000;
localparam int InterleaveAmoLines = 16;
localparam int InterleaveAmoPeriod = 50;
localparam int InterleaveReaders = 48;
localparam int InterleaveAmoCore = 60;
localparam logic [63:0] QuotaReserveBase = 64'h8040_0000;
localparam int QuotaNoticeCores = 16;

// one line per directory set, so that no conflict victim is made
function automatic logic [63:0] credit_hold_addr(int owner, int index);
  return CreditHoldBase + 64'(2 * owner + index) * 64'h400;
endfunction

function automatic int credit_order_pending(logic [63:0] addrs[$], int requesters[$]);
  int n;
  n = 0;
  foreach (addrs[i]) if (core_h[requesters[i]].pend.exists(line_of(addrs[i][PaW-1:0]))) n++;
  return n;
endfunction

// The mesh returns one snoop credit after reset and then none for CreditHoldCycles after 128
// forwarding snoops have been made, so every dispatch but one must wait for a credit.
task automatic test_snoop_credit_hold();
  logic [63:0] addrs[$];
  int requesters[$];
  int owners[$];
  int n;
  int left;
  int forwards;
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 4;
  u_mesh.snp_hold = 1'b1;
  u_mesh.snp_hold_after = 1;

  // the credit hold stretches request waits past the 2,000-cycle bound, which the wait rule
  // does not count while a channel has no credit
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;
  u_wait.arm(mesh_cfg.delay_max, u_mem.latency_max);
  start_traffic();

  // two lines in E at every core
  for (int c = 0; c < NumCores; c++) begin
    core_steps::rd_shared_nb(c, credit_hold_addr(c, 0));
    core_steps::rd_shared_nb(c, credit_hold_addr(c, 1));
  end
  for (int c = 0; c < NumCores; c++) begin
    core_steps::wait_line(c, credit_hold_addr(c, 0));
    core_steps::wait_line(c, credit_hold_addr(c, 1));
    expect_state(c, ST_E, state_at(c, credit_hold_addr(c, 0)), "first line read");
    expect_state(c, ST_E, state_at(c, credit_hold_addr(c, 1)), "second line read");
  end
  if (u_mesh.snp_returned != 1)
    tb_error($sformatf("mesh returned %0d snoop credits, 1 intended", u_mesh.snp_returned));

  // ReadShared of two lines owned by other cores, all in one cycle
  forwards = int'(flits_seen(CH_SNP, int'(SNP_FWD_SHARED)));
  for (int c = 0; c < NumCores; c++) begin
    for (int k = 0; k < 2; k++) begin
      owners.push_back((c + 1 + k) % NumCores);
      requesters.push_back(c);
      addrs.push_back(credit_hold_addr((c + 1 + k) % NumCores, k));
      core_steps::rd_shared_nb(c, addrs[$]);
    end
  end
  $display("[%0d] credit hold: %0d ReadShared sent with the snoop credits held", cyc, addrs.size());
  repeat (CreditHoldCycles) @(posedge clk);
  n = int'(flits_seen(CH_SNP, int'(SNP_FWD_SHARED))) - forwards;
  $display("[%0d] credit hold: %0d SNP_FWD_SHARED sent on 1 credit, %0d requests open", cyc, n,
           credit_order_pending(addrs, requesters));
  if (n > 1) tb_error($sformatf("%0d snoops sent on one credit", n));

  // credits back
  u_mesh.snp_hold = 1'b0;
  n = 0;
  while (credit_order_pending(addrs, requesters) != 0 && n < 20000) begin
    @(posedge clk);
    n++;
  end
  left = credit_order_pending(addrs, requesters);
  n = int'(flits_seen(CH_SNP, int'(SNP_FWD_SHARED))) - forwards;
  $display("[%0d] credit hold: %0d SNP_FWD_SHARED sent, %0d of %0d ReadShared open", cyc, n, left,
           addrs.size());
  if (left != 0) begin
    foreach (addrs[i])
    if (core_h[requesters[i]].pend.exists(line_of(addrs[i][PaW-1:0])))
      $display("[%0d] credit hold: ReadShared of core %0d, line %h owned by core %0d still open",
               cyc, requesters[i], line_of(addrs[i][PaW-1:0]), owners[i]);
    fail_test($sformatf("[%0d] %0d of %0d ReadShared open 20000 cycles after the snoop credits returned, %0d of %0d SNP_FWD_SHARED sent",
                        cyc, left, addrs.size(), n, addrs.size()));
  end
  if (n != addrs.size())
    tb_error($sformatf("%0d SNP_FWD_SHARED sent for %0d ReadShared", n, addrs.size()));
  foreach (addrs[i]) begin
    expect_state(requesters[i], ST_S, state_at(requesters[i], addrs[i]), "forwarded ReadShared");
    expect_state(owners[i], ST_O, state_at(owners[i], addrs[i]), "owner after the forward");
    expect_data(core_h[requesters[i]].cache[line_of(addrs[i][PaW-1:0])].data,
                init_line(line_of(addrs[i][PaW-1:0])), "forwarded ReadShared");
  end
  wait_quiet();
  u_wait.report();
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b0;
  finish_test();
endtask

// The traffic of top_random, with snoop credit returns held back in random windows. The mesh
// gives four credits per outbound channel, so that a window often leaves the slice without a
// snoop credit while dispatches keep coming, which eight or 16 credits rarely do.
localparam int unsigned CreditWindowCredits = 4;

task automatic test_snoop_credit_random();
  int unsigned cycles;
  int unsigned credits;
  int unsigned window;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("window_max=%d", window)) window = 90;
  stress_setup();
  if (!$value$plusargs("out_credits=%d", credits)) credits = CreditWindowCredits;
  mesh_cfg.out_credits = credits;
  u_mesh.snp_window_min = 20;
  u_mesh.snp_window_max = window;
  u_mesh.snp_gap_min = 10;
  u_mesh.snp_gap_max = 150;
  u_wait.arm(mesh_cfg.delay_max, u_mem.latency_max);
  start_traffic();
  random_setup(line_t'(42'h2_0000), 512, 6);
  repeat (cycles) @(posedge clk);
  $display("snoop credit windows: %0d requests issued, %0d retried, %0d windows over %0d cycles, %0d snoop credits returned",
           sum(core_issued), sum(core_retries), u_mesh.snp_windows, u_mesh.snp_withheld_cycles,
           u_mesh.snp_returned);
  stop_random();
  wait_quiet(40000);
  u_mesh.snp_window_max = 0;
  u_wait.report();
  finish_test(40000);
endtask

// Two ReadShared misses on consecutive cycles, whose R beats the memory returns as beat 0 of
// each, then beat 1 of each.
task automatic test_rdata_interleave();
  logic [63:0] first;
  logic [63:0] second;
  int reads;
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 1;
  u_mem.latency_min = 120;
  u_mem.latency_max = 120;
  u_mem.r_order = R_FIRST_BEATS;
  start_traffic();
  first = InterleaveBase;
  second = InterleaveBase + 64'h400;
  reads = int'(flits_seen(CH_DATO, int'(DAT_READ)));

  core_steps::rd_shared_nb(2, first);
  @(posedge clk);
  core_steps::rd_shared_nb(1, second);
  core_steps::wait_line(2, first);
  core_steps::wait_line(1, second);

  $display("[%0d] read data interleave: %0d R beats sent while another burst was open, %0d DAT_READ beats, %0d lines split on data out",
           cyc, u_mem.r_split_beats, int'(flits_seen(CH_DATO, int'(DAT_READ))) - reads,
           u_mesh.dat_line_breaks);
  if (u_mem.r_split_beats == 0) fail_test("memory returned the two reads without interleaving them");
  expect_state(2, ST_E, state_at(2, first), "first read");
  expect_state(1, ST_E, state_at(1, second), "second read");
  expect_data(core[2].data_of(first), init_line(line_of(first[PaW-1:0])), "first read");
  expect_data(core[1].data_of(second), init_line(line_of(second[PaW-1:0])), "second read");
  core_steps::evict(2, first);
  core_steps::evict(1, second);
  finish_test();
endtask

// Read misses from InterleaveReaders cores with R beats interleaved at random, and an
// AMO_ADD from one more core every InterleaveAmoPeriod cycles.
bit interleave_amo_on;
longint interleave_amo_sent[int];
longint interleave_amo_longest;
int interleave_amo_results;

always @(posedge clk)
  if (rst_n && interleave_amo_on) begin
    if (mesh_hn_req_valid && mesh_hn_req_flit.op == REQ_AMO)
      interleave_amo_sent[int'(mesh_hn_req_flit.txn)] = cyc;
    if (hn_mesh_dat_valid && hn_mesh_dat_flit.op == DAT_AMO_RESULT &&
        interleave_amo_sent.exists(int'(hn_mesh_dat_flit.txn))) begin
      if (cyc - interleave_amo_sent[int'(hn_mesh_dat_flit.txn)] > interleave_amo_longest)
        interleave_amo_longest = cyc - interleave_amo_sent[int'(hn_mesh_dat_flit.txn)];
      interleave_amo_sent.delete(int'(hn_mesh_dat_flit.txn));
      interleave_amo_results++;
    end
  end

task automatic test_rdata_interleave_amo();
  int unsigned cycles;
  int sent;
  int index;
  int offset;
  logic [63:0] addr;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 12000;
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 3;
  mesh_cfg.out_credits = 32;
  u_mem.latency_min = 120;
  u_mem.latency_max = 120;
  u_mem.r_order = R_RANDOM;
  interleave_amo_longest = 0;
  interleave_amo_results = 0;
  interleave_amo_on = 1'b1;
  start_traffic();
  for (int c = 0; c < InterleaveReaders; c++) begin
    core_cfg[c].random_on = 1'b1;
    core_cfg[c].stream = 1'b1;
    core_cfg[c].rate_permil = 1000;
    core_cfg[c].evict_permil = 0;
    core_cfg[c].capacity = 2;
    core_cfg[c].max_outstanding = 2;
    core_cfg[c].base = line_t'(42'h10_0000);
    core_cfg[c].lines = 4096;
  end

  sent = 0;
  for (int n = 0; n < int'(cycles) / InterleaveAmoPeriod; n++) begin
    index = n % InterleaveAmoLines;
    offset = 8 * (n % 8);
    addr = InterleaveAmoBase + 64'(index) * 64'h400 + 64'(offset);
    if (core_h[InterleaveAmoCore].issue_amo(line_of(addr[PaW-1:0]), AMO_ADD, addr,
                                            64'(n + 1)))
      sent++;
    repeat (InterleaveAmoPeriod) @(posedge clk);
  end
  stop_random();
  core_steps::wait_line(InterleaveAmoCore, addr);
  $display("read data interleave with atomics: %0d R beats sent while another burst was open, %0d lines split on data out, %0d AMO_ADD sent, %0d results, longest request to result %0d cycles",
           u_mem.r_split_beats, u_mesh.dat_line_breaks, sent, interleave_amo_results,
           interleave_amo_longest);
  if (u_mem.r_split_beats == 0) tb_error("memory never interleaved its read data");
  if (sent == 0) tb_error("no AMO_ADD sent");
  finish_test(40000);
endtask

function automatic int quota_notices_open();
  int n;
  n = 0;
  for (int c = 0; c < QuotaNoticeCores; c++) n += core_h[c].evb.num();
  return n;
endfunction

// The eviction quota lowered to the class's reserve on an idle slice, then an Evict from a
// core holding a line in E, then notices from several cores at once.
task automatic test_evict_quota_reserve();
  logic [ApbDataW-1:0] data;
  logic [63:0] addr;
  line_t line;
  bit seen;
  int acks;
  int n;
  int used;
  int most;
  longint start;
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 4;
  start_traffic();
  addr = QuotaReserveBase;
  line = line_of(addr[PaW-1:0]);

  core_steps::rd_shared(5, addr);
  expect_state(5, ST_E, state_at(5, addr), "read before the quota change");
  wait_quiet();
  apb.poll_bits(TRK_USAGE, 32'hFF_0000, 32'h1_0000, PollShort, seen);
  if (!seen) tb_error("idle slice never read EVICT_USED 1");
  apb.expect_rd(TRK_USAGE, '1, 32'h0001_0000, 1'b0, "idle slice");

  write_reg(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(ReserveEvict)}, "eviction quota at its reserve");
  apb.expect_rd(TRK_QUOTA_STS, 32'hFF_0000, 32'(ReserveEvict) << 16, 1'b0,
                "eviction quota at its reserve");

  // one Evict
  acks = int'(flits_seen(CH_RSPO, int'(RSPO_EVICT_ACK)));
  core_steps::evict_nb(5, addr);
  n = 0;
  while (core_h[5].evb.exists(line) && n < 2000) begin
    @(posedge clk);
    n++;
  end
  if (core_h[5].evb.exists(line)) begin
    usage_sample(16, used);
    fail_test($sformatf("[%0d] Evict of core 5 line %h under eviction quota %0d not answered in %0d cycles, RSPO_EVICT_ACK expected, EVICT_USED reads %0d",
                        cyc, line, ReserveEvict, n, used));
  end
  if (int'(flits_seen(CH_RSPO, int'(RSPO_EVICT_ACK))) != acks + 1)
    tb_error("the Evict was not answered with RSPO_EVICT_ACK");
  $display("[%0d] quota at reserve: Evict answered after %0d cycles", cyc, n);

  // notices from several cores together, within the quota
  for (int c = 0; c < QuotaNoticeCores; c++)
    core_steps::rd_shared_nb(c, QuotaReserveBase + 64'(c + 1) * 64'h400);
  for (int c = 0; c < QuotaNoticeCores; c++)
    core_steps::wait_line(c, QuotaReserveBase + 64'(c + 1) * 64'h400);
  acks = int'(flits_seen(CH_RSPO, int'(RSPO_EVICT_ACK)));
  for (int c = 0; c < QuotaNoticeCores; c++)
    core_steps::evict_nb(c, QuotaReserveBase + 64'(c + 1) * 64'h400);
  most = 0;
  start = cyc;
  while (quota_notices_open() != 0 && cyc - start < 6000) begin
    usage_sample(16, used);
    if (used > most) most = used;
  end
  n = int'(flits_seen(CH_RSPO, int'(RSPO_EVICT_ACK))) - acks;
  $display("[%0d] quota at reserve: %0d of %0d Evicts answered in %0d cycles, eviction usage at most %0d",
           cyc, n, QuotaNoticeCores, cyc - start, most);
  if (quota_notices_open() != 0)
    fail_test($sformatf("[%0d] %0d of %0d Evicts under eviction quota %0d not answered in 6000 cycles",
                        cyc, quota_notices_open(), QuotaNoticeCores, ReserveEvict));
  if (n != QuotaNoticeCores)
    tb_error($sformatf("%0d RSPO_EVICT_ACK for %0d Evicts", n, QuotaNoticeCores));
  if (most > int'(ReserveEvict))
    tb_error($sformatf("eviction usage %0d over its quota %0d", most, ReserveEvict));

  write_reg(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(QuotaEvictDefault)}, "eviction quota restored");
  finish_test();
endtask

task automatic run_credit_order_test();
  case (test_name)
    "snoop_credit_hold": begin
      claim_test();
      max_cycles = 60000;
      fork test_snoop_credit_hold(); join
    end
    "snoop_credit_random": begin
      claim_test();
      max_cycles = 100000;
      fork test_snoop_credit_random(); join
    end
    "rdata_interleave": begin
      claim_test();
      max_cycles = 20000;
      fork test_rdata_interleave(); join
    end
    "rdata_interleave_amo": begin
      claim_test();
      max_cycles = 80000;
      fork test_rdata_interleave_amo(); join
    end
    "evict_quota_reserve": begin
      claim_test();
      max_cycles = 100000;
      fork test_evict_quota_reserve(); join
    end
    default: ;
  endcase
endtask
