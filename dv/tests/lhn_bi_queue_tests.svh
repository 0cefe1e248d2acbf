// conflict victims back-invalidated under a raised eviction quota while the mesh holds every
// snoop, selected by +test=<name>

localparam int unsigned BiqSets = 4;
localparam int unsigned BiqSetBase = 32'h300;
localparam int unsigned BiqMisses = 48;
localparam int unsigned BiqQuota = 64;
localparam int unsigned BiqHoldCycles = 1500;

function automatic logic [63:0] biq_addr(int unsigned set, int unsigned index);
  return set_line_addr(BiqSetBase + set, index);
endfunction

// lines that follow the sixteen first lines of each set, one per miss
function automatic logic [63:0] biq_miss_addr(int unsigned k);
  return biq_addr(k % BiqSets, DirWays + k / BiqSets);
endfunction

function automatic int biq_holders(logic [63:0] addr);
  int n;
  n = 0;
  for (int c = 0; c < NumCores; c++) if (cstate(c, addr) != ST_I) n++;
  return n;
endfunction

task automatic biq_wait_cores(int limit, string what);
  int n;
  bit busy;
  n = 0;
  busy = 1'b1;
  while (busy && n < limit) begin
    @(posedge clk);
    n++;
    busy = 1'b0;
    for (int c = 0; c < NumCores; c++) if (core_h[c].pend.num() != 0) busy = 1'b1;
  end
  if (busy) tb_error($sformatf("%s: requests still open after %0d cycles", what, limit));
endtask

// Sixty-four lines fill four sets, each line held in S by one core and no owner. With every
// snoop held at the cores, the snoop credits stay in the mesh, and 48 misses to those sets each
// need a back-invalidation of a victim, more than the mesh credits and the victim queue can
// take. The CompAcks of the misses are held as well, so that their new lines stay locked and
// every victim is one of the first sixty-four lines.
task automatic test_bi_queue_held();
  logic [ApbDataW-1:0] usage;
  int unsigned evict_used;
  int helper;
  int holder;
  int kept;
  int gone;
  logic [63:0] addr;
  line_t line;
  dir_peek_t peek;
  claim_test();
  max_cycles = 200000;
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 4;
  start_traffic();
  write_reg(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(BiqQuota)}, "eviction quota raised");

  // every way of the sets holds a line in S at one core: a helper reads it first, the holder
  // reads it from the helper, and the helper's write-back leaves the holder alone
  for (int s = 0; s < int'(BiqSets); s++)
    for (int i = 0; i < int'(DirWays); i++)
      core_steps::rd_shared_nb(s * DirWays + i, biq_addr(s, i));
  wait_quiet();
  for (int s = 0; s < int'(BiqSets); s++)
    for (int i = 0; i < int'(DirWays); i++)
      core_steps::rd_shared_nb((s * DirWays + i + 1) % NumCores, biq_addr(s, i));
  wait_quiet();
  for (int s = 0; s < int'(BiqSets); s++)
    for (int i = 0; i < int'(DirWays); i++) core_steps::evict_nb(s * DirWays + i, biq_addr(s, i));
  wait_quiet();
  for (int s = 0; s < int'(BiqSets); s++)
    for (int i = 0; i < int'(DirWays); i++) begin
      helper = s * DirWays + i;
      holder = (helper + 1) % NumCores;
      expect_cstate(holder, biq_addr(s, i), ST_S, "holder of a set line");
      if (biq_holders(biq_addr(s, i)) != 1)
        tb_error($sformatf("set line %h has %0d holders, expected 1", biq_addr(s, i),
                           biq_holders(biq_addr(s, i))));
    end

  // The held snoops and the misses behind them stay open beyond the wait limit of the core
  // models on purpose, and the reference model's limit pauses while the holds last.
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;
  hold(CH_SNP, -1, -1);
  hold(CH_RSPI, int'(RSPI_COMP_ACK), -1);
  for (int k = 0; k < int'(BiqMisses); k++) core_steps::rd_shared_nb(k, biq_miss_addr(k));
  repeat (BiqHoldCycles) @(posedge clk);

  // trackers held by back-invalidations while no snoop can be delivered, beyond the default quota
  read_reg(TRK_USAGE, usage);
  evict_used = int'(usage[23:16]);
  $display("[%0d] bi_queue: %0d eviction-class trackers held with every snoop held", cyc,
           evict_used);
  if (evict_used <= int'(QuotaEvictDefault))
    tb_error($sformatf("bi_queue: %0d eviction-class trackers held, the raised quota was not used",
                       evict_used));

  release_hold(CH_SNP, -1, -1);
  biq_wait_cores(20000, "misses after the snoops were released");
  release_hold(CH_RSPI, int'(RSPI_COMP_ACK), -1);
  wait_quiet();
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b0;

  // every miss holds its line, and each took one of the first lines of its set as its victim
  for (int k = 0; k < int'(BiqMisses); k++) begin
    addr = biq_miss_addr(k);
    line = line_of(addr[PaW-1:0]);
    expect_cstate(k, addr, ST_E, "miss to a full set");
    peek = dir_peek(line);
    if (!peek.found) tb_error($sformatf("miss line %h not in the directory", line));
  end
  for (int s = 0; s < int'(BiqSets); s++) begin
    kept = 0;
    gone = 0;
    for (int i = 0; i < int'(DirWays); i++) begin
      addr = biq_addr(s, i);
      line = line_of(addr[PaW-1:0]);
      peek = dir_peek(line);
      if (biq_holders(addr) == 0) begin
        gone++;
        if (peek.found) tb_error($sformatf("victim line %h still in the directory", line));
      end else begin
        kept++;
        if (!peek.found) tb_error($sformatf("held line %h not in the directory", line));
      end
    end
    if (gone != int'(BiqMisses / BiqSets) || kept != int'(DirWays - BiqMisses / BiqSets))
      tb_error($sformatf("set %0d: %0d lines kept and %0d back-invalidated, expected %0d and %0d",
                         s, kept, gone, DirWays - BiqMisses / BiqSets, BiqMisses / BiqSets));
  end

  write_reg(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(QuotaEvictDefault)}, "eviction quota restored");
  finish_test();
endtask

task automatic run_bi_queue_test();
  case (test_name)
    "bi_queue_held": fork test_bi_queue_held(); join
    default: ;
  endcase
endtask
