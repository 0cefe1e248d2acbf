// the models keep behavioural state updated in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
module tb_ctrl;
  import lhn_pkg::*;

  // register offsets and fields of the register map
  localparam logic [ApbAddrW-1:0] DomainCtl = 12'h000;
  localparam logic [ApbAddrW-1:0] DomainSts = 12'h004;
  localparam logic [ApbAddrW-1:0] DomainMaskLo = 12'h008;
  localparam logic [ApbAddrW-1:0] DomainMaskHi = 12'h00C;
  localparam logic [ApbAddrW-1:0] WayRetire = 12'h010;
  localparam logic [ApbAddrW-1:0] WaySts = 12'h014;
  localparam logic [ApbAddrW-1:0] TrkQuota = 12'h020;
  localparam logic [ApbAddrW-1:0] TrkQuotaSts = 12'h024;
  localparam logic [ApbAddrW-1:0] TrkUsage = 12'h028;
  localparam logic [ApbAddrW-1:0] EccSts = 12'h030;
  localparam logic [ApbAddrW-1:0] EccLog = 12'h034;
  localparam logic [ApbAddrW-1:0] EccCtl = 12'h038;
  localparam logic [ApbAddrW-1:0] EccInject = 12'h03C;
  localparam logic [ApbAddrW-1:0] IrqSts = 12'h040;
  localparam logic [ApbAddrW-1:0] IrqEn = 12'h044;
  localparam int unsigned NumRegs = 15;

  localparam logic [31:0] OpJoin = 32'h40;
  localparam logic [31:0] OpLeave = 32'h80;
  localparam logic [31:0] StsDone = 32'h1;
  localparam logic [31:0] StsBusy = 32'h2;
  localparam logic [31:0] CtlBusy = 32'h4000_0000;
  localparam logic [31:0] CtlClear = 32'h8000_0000;
  localparam logic [31:0] InjArm = 32'h8000_0000;
  localparam logic [31:0] InjTwo = 32'h0000_8000;
  localparam logic [31:0] LogValid = 32'h8000_0000;
  localparam logic [2:0] IrqEcc = 3'b001;
  localparam logic [2:0] IrqDomain = 3'b010;
  localparam logic [2:0] IrqSweep = 3'b100;

  // the control block allows each busy signal to lag by up to three cycles
  localparam int unsigned MaxBusyLag = 3;
  localparam int unsigned Watchdog = 400000;

  logic                       clk;
  logic                       rst_n;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic        [ApbAddrW-1:0] paddr;
  logic        [ApbDataW-1:0] pwdata;
  logic        [ApbDataW-1:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;
  logic                       dir_init_done;
  logic        [ DirWays-1:0] retired_ways;
  logic                       ecc_valid;
  ecc_report_t                ecc;
  logic                       inject_valid;
  ecc_inject_t                inject;
  logic                       inject_done;
  quota_t                     quota;
  quota_t                     usage;
  logic        [NumCores-1:0] refuse;
  logic        [   CoreW-1:0] query_core;
  logic                       ing_busy;
  logic                       trk_busy;
  logic        [NumCores-1:0] mask;
  logic                       hold;
  logic                       bcast_idle;
  logic        [NumCores-1:0] named_pending;
  logic        [NumCores-1:0] bcast_pending;
  logic                       walk_valid;
  walk_cmd_t                  walk;
  logic                       walk_ready;
  logic                       walk_done;

  lhn_ctrl u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_hn_psel           (psel),
      .apb_hn_penable        (penable),
      .apb_hn_pwrite         (pwrite),
      .apb_hn_paddr          (paddr),
      .apb_hn_pwdata         (pwdata),
      .hn_apb_prdata         (prdata),
      .hn_apb_pready         (pready),
      .hn_apb_pslverr        (pslverr),
      .ctrl_irq              (irq),
      .dir_init_done         (dir_init_done),
      .ctrl_dir_retired_ways (retired_ways),
      .dir_ctrl_ecc_valid    (ecc_valid),
      .dir_ctrl_ecc          (ecc),
      .ctrl_dir_inject_valid (inject_valid),
      .ctrl_dir_inject       (inject),
      .dir_ctrl_inject_done  (inject_done),
      .ctrl_trk_quota        (quota),
      .trk_ctrl_usage        (usage),
      .ctrl_ing_refuse       (refuse),
      .ctrl_query_core       (query_core),
      .ing_ctrl_core_busy    (ing_busy),
      .trk_ctrl_core_busy    (trk_busy),
      .ctrl_snp_domain_mask  (mask),
      .ctrl_snp_bcast_hold   (hold),
      .snp_ctrl_bcast_idle   (bcast_idle),
      .snp_ctrl_named_pending(named_pending),
      .snp_ctrl_bcast_pending(bcast_pending),
      .ctrl_bi_walk_valid    (walk_valid),
      .ctrl_bi_walk          (walk),
      .bi_ctrl_walk_ready    (walk_ready),
      .bi_ctrl_walk_done     (walk_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string       name;
  string       test;
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;

  task automatic fail(input string why);
    $display("RESULT %s FAIL %s (cycle %0d, seed %0d)", name, why, cycle, seed);
    $fatal(1);
  endtask

  task automatic expect_eq(input logic [63:0] seen, input logic [63:0] want, input string what);
    checks++;
    if (seen !== want) fail($sformatf("%s: read %h, expected %h", what, seen, want));
  endtask

  // models of the other units
  int unsigned                init_cycles;
  int unsigned                reset_cycle;
  int                         ing_end          [  NumCores];
  int                         trk_start        [  NumCores];
  int                         trk_end          [  NumCores];
  int unsigned                ing_lag;
  int unsigned                trk_lag;
  bit                         ing_hist         [MaxBusyLag];
  bit                         trk_hist         [MaxBusyLag];
  int                         named_end        [  NumCores];
  int                         bcast_end        [  NumCores];
  int                         mask_last        [  NumCores];
  int unsigned                bcast_trail;
  int                         idle_from;
  int unsigned                walk_ready_pct;
  int unsigned                walk_len_min;
  int unsigned                walk_len_max;
  bit                         walk_running;
  int                         walk_done_at;
  walk_cmd_t                  walks_taken      [         $];
  int                         walk_take_cycle  [         $];
  int                         walk_done_cycle  [         $];
  logic        [NumCores-1:0] mask_prev;
  logic        [NumCores-1:0] refuse_prev;
  logic                       hold_prev;
  logic                       idle_prev;
  logic        [NumCores-1:0] named_prev;
  int                         mask_fall_cycle  [  NumCores];
  int                         mask_rise_cycle  [  NumCores];
  int                         refuse_rise_cycle[  NumCores];
  int                         refuse_fall_cycle[  NumCores];
  int                         hold_rise_cycle;
  int                         hold_fall_cycle;
  int                         irq_rise_cycle;
  bit                         irq_prev;
  bit                         inject_in_access;

  function automatic void models_reset();
    foreach (ing_end[i]) ing_end[i] = 0;
    foreach (trk_start[i]) trk_start[i] = 0;
    foreach (trk_end[i]) trk_end[i] = 0;
    foreach (named_end[i]) named_end[i] = 0;
    foreach (bcast_end[i]) bcast_end[i] = 0;
    foreach (mask_last[i]) mask_last[i] = -1000;
    foreach (mask_fall_cycle[i]) mask_fall_cycle[i] = -1;
    foreach (mask_rise_cycle[i]) mask_rise_cycle[i] = -1;
    foreach (refuse_rise_cycle[i]) refuse_rise_cycle[i] = -1;
    foreach (refuse_fall_cycle[i]) refuse_fall_cycle[i] = -1;
    foreach (ing_hist[i]) ing_hist[i] = 0;
    foreach (trk_hist[i]) trk_hist[i] = 0;
    walks_taken.delete();
    walk_take_cycle.delete();
    walk_done_cycle.delete();
    walk_running = 0;
    walk_done_at = -1;
    idle_from = 0;
    bcast_trail = 0;
    hold_rise_cycle = -1;
    hold_fall_cycle = -1;
    irq_rise_cycle = -1;
    mask_prev = '1;
    refuse_prev = '0;
    hold_prev = 0;
    idle_prev = 1;
    named_prev = '0;
    irq_prev = 0;
    inject_in_access = 0;
    acc_seen.delete();
  endfunction

  // Every process below runs at the rising edge and sees the values of the cycle that ends,
  // numbered t, and drives the values of cycle t + 1.
  always @(posedge clk) begin
    int t;
    t = int'(cycle);
    cycle++;
    if (!rst_n) begin
      dir_init_done <= 1'b0;
      ing_busy <= 1'b0;
      trk_busy <= 1'b0;
      walk_ready <= 1'b0;
      walk_done <= 1'b0;
      named_pending <= '0;
      bcast_pending <= '0;
      bcast_idle <= 1'b1;
      walk_running = 0;
      reset_cycle  = cycle;
    end else begin
      observe(t);
      if (random_on) model_cycle(t);

      // directory clear
      dir_init_done <= (cycle >= reset_cycle + init_cycles);

      // busy signals of the query core, each lagging by its own number of cycles
      for (int i = MaxBusyLag - 1; i > 0; i--) begin
        ing_hist[i] = ing_hist[i-1];
        trk_hist[i] = trk_hist[i-1];
      end
      ing_hist[0] = (t < ing_end[query_core]);
      trk_hist[0] = (t >= trk_start[query_core]) && (t < trk_end[query_core]);
      ing_busy <= ing_hist[ing_lag-1];
      trk_busy <= trk_hist[trk_lag-1];

      // snoops: a broadcast is sent in every cycle, so one that included a core stays
      // pending for the trail after the last cycle the core was in the mask
      for (int c = 0; c < NumCores; c++) begin
        if (mask[c]) mask_last[c] = t;
        named_pending[c] <= (int'(cycle) < named_end[c]);
        bcast_pending[c] <= (int'(cycle) < bcast_end[c]) ||
            ((bcast_trail != 0) && (int'(cycle) <= mask_last[c] + int'(bcast_trail)));
      end
      bcast_idle <= (int'(cycle) >= idle_from);

      // walk engine, one walk at a time
      walk_done  <= 1'b0;
      if (walk_valid && walk_ready) begin
        if (walk_running) fail("walk started while another runs");
        walk_running = 1;
        walks_taken.push_back(walk);
        walk_take_cycle.push_back(t);
        walk_done_at = t + int'($urandom_range(walk_len_max, walk_len_min));
        check_walk_start(t);
      end
      if (walk_running && (int'(cycle) == walk_done_at)) begin
        walk_done <= 1'b1;
        walk_running = 0;
        walk_done_cycle.push_back(int'(cycle));
      end
      walk_ready <= ($urandom_range(99) < walk_ready_pct);
    end
  end

  // a scan starts only after the core was quiet and refused
  task automatic check_walk_start(input int t);
    int c;
    if (walk.kind != WALK_SCAN) return;
    c = int'(walk.core);
    if (!refuse[c]) fail($sformatf("scan of core %0d without its refusal", c));
    if (t < ing_end[c] || t < trk_end[c]) begin
      fail($sformatf(
           "scan of core %0d started in cycle %0d while it was busy until %0d",
           c,
           t,
           (ing_end[c] > trk_end[c]) ? ing_end[c] : trk_end[c]
           ));
    end
  endtask

  // output changes, checked against the leave and join rules as they happen
  task automatic observe(input int t);
    for (int c = 0; c < NumCores; c++) begin
      if (mask_prev[c] && !mask[c]) begin
        mask_fall_cycle[c] = t;
        if (named_prev[c]) fail($sformatf("mask bit %0d cleared with a named snoop pending", c));
        if (!refuse[c]) fail($sformatf("mask bit %0d cleared without its refusal", c));
      end
      if (!mask_prev[c] && mask[c]) begin
        mask_rise_cycle[c] = t;
        if (!hold_prev || !idle_prev || !hold) begin
          fail($sformatf("mask bit %0d set without the hold and idle", c));
        end
      end
      if (!refuse_prev[c] && refuse[c]) refuse_rise_cycle[c] = t;
      if (refuse_prev[c] && !refuse[c]) refuse_fall_cycle[c] = t;
    end
    if (!hold_prev && hold) hold_rise_cycle = t;
    if (hold_prev && !hold) hold_fall_cycle = t;
    if (!irq_prev && irq) irq_rise_cycle = t;
    if (mask == '0) fail("domain mask empty");
    mask_prev = mask;
    refuse_prev = refuse;
    hold_prev = hold;
    idle_prev = bcast_idle;
    named_prev = named_pending;
    irq_prev = irq;
  endtask

  // The tests run between falling edges. An access is set up in the current cycle, the
  // next cycle is its access cycle and must complete it, and the task returns in the
  // cycle after that. Error reports set before an access last for its setup cycle, and
  // an injection report can be given in its access cycle.
  typedef struct {
    bit                  write;
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] wdata;
    logic [ApbDataW-1:0] rdata;
    bit                  err;
    int unsigned         cycle;
  } access_t;

  bit                         random_on;
  access_t                    acc_seen         [$];
  int unsigned                access_cycle;
  bit                         last_err;
  logic        [ApbDataW-1:0] last_rdata;
  logic        [NumCores-1:0] acc_refuse;
  logic        [NumCores-1:0] acc_mask;
  logic                       acc_hold;
  quota_t                     acc_quota;
  logic        [ DirWays-1:0] acc_retired;
  logic                       acc_inject_valid;

  task automatic apb(input bit write, input logic [ApbAddrW-1:0] addr,
                     input logic [ApbDataW-1:0] wdata);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    @(negedge clk);
    penable = 1'b1;
    if (!random_on) begin
      ecc_valid = 1'b0;
      if (inject_in_access) inject_done = 1'b1;
      inject_in_access = 0;
    end
    #1;
    access_cycle = cycle;
    if (!pready) fail($sformatf("PREADY low in the access cycle of %h", addr));
    last_rdata = prdata;
    last_err = pslverr;
    acc_refuse = refuse;
    acc_mask = mask;
    acc_hold = hold;
    acc_quota = quota;
    acc_retired = retired_ways;
    acc_inject_valid = inject_valid;
    acc_seen.push_back('{write, addr, wdata, last_rdata, last_err, access_cycle});
    if (write && prdata != '0) fail($sformatf("write to %h returned data %h", addr, prdata));
    if (last_err && prdata != '0) fail($sformatf("refused access to %h returned data", addr));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    if (!random_on) inject_done = 1'b0;
  endtask

  task automatic wr(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    apb(1'b1, addr, data);
    checks++;
    if (last_err) fail($sformatf("write of %h to %h refused", data, addr));
  endtask

  task automatic wr_refused(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    apb(1'b1, addr, data);
    checks++;
    if (!last_err) fail($sformatf("write of %h to %h accepted", data, addr));
  endtask

  task automatic rd(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    apb(1'b0, addr, '0);
    if (last_err) fail($sformatf("read of %h refused", addr));
    data = last_rdata;
  endtask

  task automatic expect_rd(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] want);
    logic [ApbDataW-1:0] data;
    rd(addr, data);
    expect_eq(64'(data), 64'(want), $sformatf("register %h", addr));
  endtask

  task automatic poll(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] want,
                      input int unsigned limit = 20000);
    logic [ApbDataW-1:0] data;
    for (int n = 0; n < limit; n++) begin
      rd(addr, data);
      if (data == want) return;
    end
    fail($sformatf("register %h never read %h (last %h)", addr, want, data));
  endtask

  task automatic idle(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // reset is released just after a rising edge, as the reset synchronizer does, and the
  // task returns in the first cycle out of reset
  task automatic apply_reset(input int unsigned init);
    init_cycles = init;
    psel = 1'b0;
    penable = 1'b0;
    ecc_valid = 1'b0;
    inject_done = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b0;
    models_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic sync();
    @(negedge clk);
  endtask

  // reset values of the register map
  logic [ApbAddrW-1:0] reg_addr [NumRegs];
  logic [ApbDataW-1:0] reg_reset[NumRegs];
  bit                  reg_ro   [NumRegs];

  initial begin
    reg_addr = '{
        DomainCtl,
        DomainSts,
        DomainMaskLo,
        DomainMaskHi,
        WayRetire,
        WaySts,
        TrkQuota,
        TrkQuotaSts,
        TrkUsage,
        EccSts,
        EccLog,
        EccCtl,
        EccInject,
        IrqSts,
        IrqEn
    };
    reg_reset = '{
        32'h0,
        32'h0,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0,
        32'h1,
        32'h0,
        32'h0010_1040,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0
    };
    reg_ro = '{0, 1, 1, 1, 0, 1, 0, 1, 1, 0, 0, 0, 0, 0, 0};
  end

  function automatic bit in_map(input logic [ApbAddrW-1:0] addr);
    foreach (reg_addr[i]) if (reg_addr[i] == addr) return 1;
    return 0;
  endfunction

  task automatic check_reset_values();
    foreach (reg_addr[i]) expect_rd(reg_addr[i], reg_reset[i]);
  endtask

  // an error report for one cycle, counted by the block in the next cycle; report_start
  // leaves it to the setup cycle of the access that follows
  task automatic report_start(input int unsigned corr, input int unsigned uncorr, input bit log,
                              input int unsigned set, input int unsigned way, input bit word,
                              input bit marker, input int unsigned syndrome);
    ecc.corr = EccPassW'(corr);
    ecc.uncorr = EccPassW'(uncorr);
    ecc.log_valid = log;
    ecc.set = SetW'(set);
    ecc.way = WayW'(way);
    ecc.word = ecc_word_e'(word);
    ecc.marker = marker;
    ecc.syndrome = TagCheckW'(syndrome);
    ecc_valid = 1'b1;
  endtask

  task automatic report(input int unsigned corr, input int unsigned uncorr, input bit log,
                        input int unsigned set, input int unsigned way, input bit word,
                        input bit marker, input int unsigned syndrome);
    report_start(corr, uncorr, log, set, way, word, marker, syndrome);
    @(negedge clk);
    ecc_valid = 1'b0;
  endtask

  function automatic logic [31:0] log_value(input int unsigned set, input int unsigned way,
                                            input bit word, input bit marker,
                                            input int unsigned syndrome);
    return LogValid | (32'(syndrome) << 24) | (32'(marker) << 17) | (32'(word) << 16) |
        (32'(way) << 12) | 32'(set);
  endfunction

  // ------------------------------------------------------------------
  // register access rules, reset values and refusals

  task automatic test_regs();

    // an access whose setup is the first cycle after reset completes in its access cycle
    apply_reset(300);
    apb(1'b0, DomainMaskHi, '0);
    if (last_err || last_rdata != 32'hFFFF_FFFF || access_cycle != reset_cycle + 1) begin
      fail($sformatf(
           "first read after reset: error %0d, data %h, access cycle %0d after reset",
           last_err,
           last_rdata,
           access_cycle - reset_cycle
           ));
    end
    apply_reset(300);
    wr(IrqEn, 32'h5);
    if (access_cycle != reset_cycle + 1) fail("first write after reset not in cycle 1");
    expect_rd(IrqEn, 32'h5);
    apply_reset(300);
    usage = '0;
    check_reset_values();
    if (quota.core != 7'd64 || quota.io != 7'd16 || quota.evict != 7'd16) fail("reset quotas");
    if (retired_ways != '0 || inject_valid || refuse != '0 || mask != '1 || hold || walk_valid) begin
      fail("reset value of an output");
    end

    // offsets outside the map
    for (int a = 0; a < 'h100; a += 4) begin
      if (in_map(ApbAddrW'(a))) continue;
      apb(1'b0, ApbAddrW'(a), '0);
      if (!last_err) fail($sformatf("read of unmapped %h accepted", a));
      wr_refused(ApbAddrW'(a), '1);
    end
    foreach (reg_addr[i]) begin
      apb(1'b0, reg_addr[i] + 12'h800, '0);
      if (!last_err) fail("read of an aliased offset accepted");
    end
    apb(1'b0, 12'hFFC, '0);
    if (!last_err) fail("read of 0xFFC accepted");

    // unaligned addresses, refused without effect
    foreach (reg_addr[i]) begin
      for (int b = 1; b < 4; b++) begin
        apb(1'b0, reg_addr[i] + ApbAddrW'(b), '0);
        if (!last_err) fail($sformatf("unaligned read of %h accepted", int'(reg_addr[i]) + b));
        wr_refused(reg_addr[i] + ApbAddrW'(b), 32'h7);
      end
    end
    check_reset_values();

    // writes to read-only registers, refused without effect
    foreach (reg_addr[i]) begin
      if (reg_ro[i]) wr_refused(reg_addr[i], ~reg_reset[i]);
    end
    check_reset_values();

    // reserved bits and the data of writes
    wr(IrqEn, 32'hFFFF_FFFF);
    expect_rd(IrqEn, 32'h7);
    wr(IrqEn, 32'h0);
    wr(IrqSts, 32'hFFFF_FFFF);
    expect_rd(IrqSts, 32'h0);

    // quotas: class, reserve and the pool size
    wr_refused(TrkQuota, 32'h300 | 32'd40);
    wr_refused(TrkQuota, 32'h000 | 32'd7);
    wr_refused(TrkQuota, 32'h000 | 32'd97);
    wr_refused(TrkQuota, 32'h000 | 32'd255);
    wr_refused(TrkQuota, 32'h100 | 32'd1);
    wr_refused(TrkQuota, 32'h200 | 32'd7);
    wr_refused(TrkQuota, 32'h200 | 32'd128);
    expect_rd(TrkQuotaSts, 32'h0010_1040);
    wr(TrkQuota, 32'h000 | 32'd96);
    if (quota.core != 7'd96 || acc_quota.core != 7'd64) begin
      fail("core quota not applied in the cycle after the write");
    end
    wr(TrkQuota, 32'h000 | 32'd8);
    wr(TrkQuota, 32'h100 | 32'd2);
    wr(TrkQuota, 32'hFFFF_FC00 | 32'h200 | 32'd8);
    expect_rd(TrkQuotaSts, 32'h0008_0208);
    if (quota.core != 7'd8 || quota.io != 7'd2 || quota.evict != 7'd8) fail("quota outputs");
    wr(TrkQuota, 32'h100 | 32'd96);
    wr(TrkQuota, 32'h200 | 32'd33);
    wr(TrkQuota, 32'h000 | 32'd50);
    expect_rd(TrkQuotaSts, 32'h0021_6032);
    expect_rd(TrkQuota, 32'h0);

    // usage comes straight from the trackers
    usage.core  = 7'd40;
    usage.io    = 7'd3;
    usage.evict = 7'd5;
    expect_rd(TrkUsage, 32'h0005_0328);
    usage.core = 7'd96;
    expect_rd(TrkUsage, 32'h0005_0360);

    // domain operations with undefined fields
    wr_refused(DomainCtl, 32'h00 | 32'd5);
    wr_refused(DomainCtl, 32'hC0 | 32'd5);
    wr_refused(DomainCtl, OpJoin | 32'd5);
    expect_rd(DomainCtl, 32'h0);
    expect_rd(DomainSts, 32'h0);

    // retirement of all ways
    wr_refused(WayRetire, 32'hFFFF);
    wr_refused(WayRetire, 32'h0001_FFFF);
    expect_rd(WayRetire, 32'h0);
    expect_rd(WaySts, 32'h1);

    // injection fields and their limits
    wr_refused(EccInject, InjArm | 32'd80);
    wr_refused(EccInject, InjArm | 32'd127);
    wr_refused(EccInject, InjArm | InjTwo | (32'd80 << 8) | 32'd3);
    wr_refused(EccInject, InjArm | InjTwo | (32'd9 << 8) | 32'd9);
    expect_rd(EccInject, 32'h0);
    if (inject_valid) fail("refused injection armed");
    wr(EccInject, 32'd127 | (32'd127 << 8) | InjTwo);
    expect_rd(EccInject, 32'h0000_FF7F);
    if (inject_valid) fail("injection armed without ARM");
    wr(EccInject, InjArm | (32'd9 << 8) | 32'd9);
    expect_rd(EccInject, InjArm | 32'h0909);
    wr(EccInject, InjArm | 32'd127 << 8 | 32'd79);
    expect_rd(EccInject, InjArm | 32'h7F4F);
    wr(EccInject, 32'hFFFF_FFFF & ~32'h7F & ~(32'h7F << 8) | (32'd41 << 8) | 32'd5);
    if (!inject_valid || inject.way != 4'hF || !inject.two || inject.bit1 != 7'd41 ||
        inject.bit0 != 7'd5) begin
      fail("injection outputs");
    end
    expect_rd(EccInject, 32'h800F_A905);
    wr(EccInject, 32'h0);
    if (inject_valid) fail("injection not disarmed");

    // marker clear set without a clear
    wr(EccCtl, 32'h3FFF_FFFF);
    expect_rd(EccCtl, 32'h0000_07FF);
    if (walk_valid) fail("walk started by a write without CLEAR");
    wr(EccCtl, 32'h0);

    // error counters and log with bits written as zero
    wr(EccSts, 32'h0);
    wr(EccLog, 32'h7FFF_FFFF);
    expect_rd(EccLog, 32'h0);
  endtask

  // ------------------------------------------------------------------
  // domain leave and join

  // wait for a domain operation to finish, taking the cycle of DONE from the interrupt
  task automatic wait_domain_done(output int done_cycle);
    wait (irq_rise_cycle >= 0);
    sync();
    done_cycle = irq_rise_cycle - 1;
    irq_rise_cycle = -1;
    expect_rd(DomainSts, StsDone);
    wr(IrqSts, 32'(IrqDomain));
    idle(1);
  endtask

  task automatic leave_core(input int unsigned c, input int ing_busy_for, input int trk_from,
                            input int trk_for, input int named_for, input int unsigned trail);
    int start;
    int done_cycle;
    int scan_index;
    // a request of the core is always somewhere, so tracker activity starts by the time
    // the ingress lets the request go
    if (trk_for != 0 && trk_from > ing_busy_for) fail("busy model with a gap");
    start = int'(cycle);
    ing_end[c] = start + ing_busy_for;
    trk_start[c] = start + trk_from;
    trk_end[c] = start + trk_from + trk_for;
    named_end[c] = start + named_for;
    bcast_trail = trail;
    scan_index = walks_taken.size();
    irq_rise_cycle = -1;
    wr(DomainCtl, OpLeave | 32'(c));
    if (!refuse[c] || acc_refuse[c]) begin
      fail($sformatf("refusal of core %0d not set in the cycle after the write", c));
    end
    if (query_core != CoreW'(c)) fail("query core");
    expect_rd(DomainSts, StsBusy);
    wr_refused(DomainCtl, OpLeave | 32'((c + 1) % NumCores));
    wait_domain_done(done_cycle);
    if (walks_taken.size() <= scan_index || walks_taken[scan_index].kind != WALK_SCAN ||
        walks_taken[scan_index].core != CoreW'(c)) begin
      fail($sformatf("no scan of core %0d", c));
    end
    if (mask_fall_cycle[c] <= walk_done_cycle[scan_index]) begin
      fail("mask bit cleared before the scan finished");
    end
    if (mask_fall_cycle[c] <= named_end[c]) fail("mask bit cleared before named snoops ended");
    if (done_cycle <= mask_fall_cycle[c]) fail("done not after the mask bit was cleared");
    if (trail != 0 && done_cycle <= mask_fall_cycle[c] + int'(trail)) begin
      fail($sformatf(
           "done in cycle %0d with a broadcast to core %0d pending until %0d",
           done_cycle,
           c,
           mask_fall_cycle[c] + int'(trail)
           ));
    end
    if (done_cycle <= bcast_end[c]) fail("done with a broadcast pending");
    if (mask[c] || !refuse[c]) fail("mask or refusal after a leave");
    expect_rd(DomainCtl, OpLeave | 32'(c));
  endtask

  task automatic join_core(input int unsigned c, input int idle_after);
    int done_cycle;
    idle_from = int'(cycle) + 1_000_000;
    irq_rise_cycle = -1;
    wr(DomainCtl, OpJoin | 32'(c));
    if (!hold || acc_hold) fail("hold not raised in the cycle after the join");
    idle_from = int'(cycle) + idle_after;
    wait_domain_done(done_cycle);
    if (mask_rise_cycle[c] <= idle_from) fail("mask bit set before broadcasts were idle");
    if (refuse_fall_cycle[c] != mask_rise_cycle[c]) fail("refusal not cleared with the mask bit");
    if (done_cycle <= mask_rise_cycle[c]) fail("done not after the mask bit was set");
    if (hold_fall_cycle != done_cycle) fail("hold not dropped with done");
    if (!mask[c] || refuse[c] || hold) fail("mask, refusal or hold after a join");
    expect_rd(DomainCtl, OpJoin | 32'(c));
    idle_from = 0;
  endtask

  task automatic test_domain();
    apply_reset(50);
    walk_ready_pct = 50;
    walk_len_min   = 5;
    walk_len_max   = 60;
    wait (dir_init_done);
    sync();
    wr(IrqEn, 32'(IrqDomain));

    // a request moves from the ingress to a tracker, each reporting with its own lag
    ing_lag = 1;
    trk_lag = 3;
    leave_core(37, 40, 40, 50, 150, 6);
    expect_rd(DomainMaskHi, 32'hFFFF_FFDF);
    expect_rd(DomainMaskLo, 32'hFFFF_FFFF);

    // a core no longer in the mask cannot leave, one in the mask cannot join
    wr_refused(DomainCtl, OpLeave | 32'd37);
    wr_refused(DomainCtl, OpJoin | 32'd12);

    // named snoops outlast the scan, and a broadcast started before the leave outlasts both
    ing_lag = 3;
    trk_lag = 1;
    bcast_end[3] = int'(cycle) + 400;
    leave_core(3, 10, 10, 20, 300, 0);

    // join while broadcasts are in flight, then while idle
    bcast_trail = 4;
    join_core(37, 80);
    join_core(3, 0);
    expect_rd(DomainMaskLo, 32'hFFFF_FFFF);
    expect_rd(DomainMaskHi, 32'hFFFF_FFFF);

    // every core but the last leaves, then the last is refused
    walk_len_min = 2;
    walk_len_max = 8;
    for (int c = 0; c < NumCores - 1; c++) begin
      ing_lag = 1 + (c % MaxBusyLag);
      trk_lag = 1 + ((c / MaxBusyLag) % MaxBusyLag);
      leave_core(c, c % 5, c % 5, c % 7, c % 11, c % 3);
    end
    expect_rd(DomainMaskLo, 32'h0);
    expect_rd(DomainMaskHi, 32'h8000_0000);
    wr_refused(DomainCtl, OpLeave | 32'd63);
    wr(IrqSts, 32'h7);
    join_core(17, 5);
    leave_core(63, 3, 3, 3, 3, 3);
    expect_rd(DomainMaskLo, 32'h0002_0000);
    expect_rd(DomainMaskHi, 32'h0);
    wr_refused(DomainCtl, OpLeave | 32'd17);

    // reset in the middle of a leave whose core stays busy
    trk_lag = 1;
    ing_lag = 1;
    ing_end[17] = int'(cycle) + 1_000_000;
    idle_from = int'(cycle) + 1_000_000;
    wr(DomainCtl, OpJoin | 32'd40);
    wr_refused(DomainCtl, OpJoin | 32'd42);
    idle_from = 0;
    wait (mask[40]);
    sync();
    idle(4);
    wr(IrqSts, 32'h7);
    wr(DomainCtl, OpLeave | 32'd17);
    idle(200);
    if (walk_valid) fail("scan of a busy core");
    expect_rd(DomainSts, StsBusy);
    apply_reset(20);
    idle(1);
    if (mask != '1 || refuse != '0 || hold || walk_valid) fail("outputs after a reset");
    check_reset_values();
  endtask

  // ------------------------------------------------------------------
  // walks in the order their writes were accepted

  task automatic expect_walks(input walk_cmd_t want[$]);
    if (walks_taken.size() != want.size()) begin
      fail($sformatf("%0d walks started, expected %0d", walks_taken.size(), want.size()));
    end
    foreach (want[i]) begin
      if (walks_taken[i] != want[i]) begin
        fail($sformatf("walk %0d is %p, expected %p", i, walks_taken[i], want[i]));
      end
      if (i > 0 && walk_take_cycle[i] <= walk_done_cycle[i-1]) fail("walks overlapped");
    end
  endtask

  function automatic walk_cmd_t cmd(input walk_e kind, input int unsigned core,
                                    input int unsigned set);
    walk_cmd_t w;
    w.kind = kind;
    w.core = (kind == WALK_SCAN) ? CoreW'(core) : '0;
    w.set  = (kind == WALK_CLEAR) ? SetW'(set) : '0;
    return w;
  endfunction

  task automatic test_walk();
    walk_cmd_t want      [$];
    int        sweep_end;

    // writes during the directory clear are accepted and their operations wait for it
    apply_reset(400);
    walk_ready_pct = 30;
    walk_len_min = 20;
    walk_len_max = 80;
    ing_lag = 2;
    trk_lag = 2;
    trk_start[9] = 0;
    trk_end[9] = 600;
    wr(DomainCtl, OpLeave | 32'd9);
    wr(WayRetire, 32'h0004);
    if (retired_ways != 16'h0004 || acc_retired != '0) begin
      fail("retired ways not applied in the cycle after the write");
    end
    wr(EccCtl, CtlClear | 32'h2AA);
    expect_rd(DomainSts, StsBusy);
    expect_rd(WaySts, StsBusy);
    expect_rd(EccCtl, CtlBusy | 32'h2AA);
    wr(IrqEn, 32'h7);
    wait (dir_init_done);
    sync();
    if (walks_taken.size() != 0 || walk_valid) fail("walk before the directory clear finished");
    poll(DomainSts, StsDone);
    poll(WaySts, 32'h1);
    poll(EccCtl, 32'h2AA);
    want = '{cmd(WALK_SCAN, 9, 0), cmd(WALK_SWEEP, 0, 0), cmd(WALK_CLEAR, 0, 'h2AA)};
    expect_walks(want);
    if (walk_take_cycle[0] < 600) fail("scan before the core was quiet");
    expect_rd(IrqSts, 32'(IrqSweep | IrqDomain));
    wr(IrqSts, 32'h7);

    // a sweep, then a leave of a quiet core and a clear, which wait behind it
    walks_taken.delete();
    walk_take_cycle.delete();
    walk_done_cycle.delete();
    walk_len_min = 300;
    walk_len_max = 300;
    wr(WayRetire, 32'h0104);
    wr(DomainCtl, OpLeave | 32'd50);
    wr(EccCtl, CtlClear | 32'h001);
    expect_rd(WaySts, StsBusy);
    walk_len_min = 10;
    walk_len_max = 30;

    // during the sweep: adding a way is refused, removing one is accepted
    wr_refused(WayRetire, 32'h0106);
    expect_rd(WayRetire, 32'h0104);
    wr(WayRetire, 32'h0100);
    if (retired_ways != 16'h0100 || acc_retired != 16'h0104) begin
      fail("way not re-enabled in the cycle after the write");
    end
    wr_refused(WayRetire, 32'h0104);
    wr(WayRetire, 32'h0100);
    wr_refused(EccCtl, CtlClear | 32'h003);
    wr(EccCtl, 32'h005);
    expect_rd(EccCtl, CtlBusy | 32'h005);
    poll(WaySts, 32'h1);
    sweep_end = int'(cycle);
    if (irq_rise_cycle < 0) fail("no interrupt for the sweep");
    poll(DomainSts, StsDone);
    poll(EccCtl, 32'h005);
    want = '{cmd(WALK_SWEEP, 0, 0), cmd(WALK_SCAN, 50, 0), cmd(WALK_CLEAR, 0, 1)};
    expect_walks(want);
    expect_rd(IrqSts, 32'(IrqSweep | IrqDomain));
    wr(IrqSts, 32'h7);
    idle(2);
    if (irq) fail("interrupt after every status was cleared");

    // a clear alone raises no interrupt, and a write that only clears ways starts no sweep
    walks_taken.delete();
    walk_take_cycle.delete();
    walk_done_cycle.delete();
    wr(EccCtl, CtlClear | 32'h7FF);
    poll(EccCtl, 32'h7FF);
    wr(WayRetire, 32'h0);
    expect_rd(WaySts, 32'h1);
    wr(WayRetire, 32'hFFFE);
    expect_rd(WaySts, StsBusy);
    poll(WaySts, 32'h1);
    want = '{cmd(WALK_CLEAR, 0, 'h7FF), cmd(WALK_SWEEP, 0, 0)};
    expect_walks(want);
    expect_rd(IrqSts, 32'(IrqSweep));
    expect_rd(WayRetire, 32'hFFFE);

    // reset during a sweep
    wr(WayRetire, 32'h0);
    walk_len_min = 1000;
    walk_len_max = 1000;
    wr(WayRetire, 32'h0001);
    idle(50);
    apply_reset(10);
    idle(1);
    if (retired_ways != '0 || walk_valid) fail("walk state after a reset");
    check_reset_values();
    if (sweep_end == 0) fail("no sweep seen");
  endtask

  // ------------------------------------------------------------------
  // error counters, log, injection and interrupts

  task automatic test_ecc();
    apply_reset(20);
    wait (dir_init_done);
    sync();

    // counters and the first uncorrectable error
    report(3, 0, 0, 0, 0, 0, 0, 0);
    idle(3);
    expect_rd(EccSts, 32'h0000_0003);
    expect_rd(IrqSts, 32'h0);
    report(1, 2, 1, 'h155, 9, 1, 0, 'h5A);
    idle(3);
    expect_rd(EccSts, 32'h0002_0004);
    expect_rd(EccLog, log_value('h155, 9, 1, 0, 'h5A));
    expect_rd(IrqSts, 32'(IrqEcc));
    if (irq) fail("interrupt while not enabled");

    // later errors are counted but not logged
    report(0, 1, 1, 'h7FF, 15, 0, 1, 'h7F);
    idle(3);
    expect_rd(EccSts, 32'h0003_0004);
    expect_rd(EccLog, log_value('h155, 9, 1, 0, 'h5A));

    // each field clears on its own
    wr(EccSts, 32'h0000_8000);
    expect_rd(EccSts, 32'h0003_0000);
    wr(EccSts, 32'h0100_0000);
    expect_rd(EccSts, 32'h0);

    // a report counted in the cycle its field is cleared
    report(4, 0, 0, 0, 0, 0, 0, 0);
    idle(2);
    report_start(5, 2, 0, 0, 0, 0, 0, 0);
    wr(EccSts, 32'h0000_FFFF);
    expect_rd(EccSts, 32'h0002_0005);
    report_start(0, 1, 0, 0, 0, 0, 0, 0);
    wr(EccSts, 32'hFFFF_0000);
    expect_rd(EccSts, 32'h0001_0005);
    wr(EccSts, 32'hFFFF_FFFF);

    // the log cleared in the cycle of a new error keeps the new error
    report_start(0, 1, 1, 'h0AA, 3, 0, 1, 'h11);
    wr(EccLog, LogValid);
    expect_rd(EccLog, log_value('h0AA, 3, 0, 1, 'h11));
    wr(EccLog, LogValid);
    expect_rd(EccLog, 32'(log_value('h0AA, 3, 0, 1, 'h11)) & ~LogValid);
    report(0, 1, 1, 'h001, 0, 1, 0, 'h22);
    idle(3);
    expect_rd(EccLog, log_value('h001, 0, 1, 0, 'h22));
    wr(EccLog, LogValid);

    // saturation
    wr(EccSts, 32'hFFFF_FFFF);
    for (int i = 0; i < 1100; i++) begin
      report(63, 63, 0, 0, 0, 0, 0, 0);
    end
    idle(3);
    expect_rd(EccSts, 32'hFFFF_FFFF);
    report(1, 1, 0, 0, 0, 0, 0, 0);
    idle(3);
    expect_rd(EccSts, 32'hFFFF_FFFF);
    wr(EccSts, 32'hFFFF_FFFF);
    expect_rd(EccSts, 32'h0);

    // interrupt line: from a flop, one cycle after a status and its enable are both set
    expect_rd(IrqSts, 32'(IrqEcc));
    wr(IrqEn, 32'(IrqEcc));
    if (irq) fail("interrupt in the cycle the enable was set");
    idle(1);
    if (!irq) fail("interrupt not raised in the cycle after the enable");
    wr(IrqSts, 32'(IrqDomain | IrqSweep));
    if (!irq) fail("interrupt cleared by a write of other bits");
    wr(IrqSts, 32'(IrqEcc));
    if (!irq) fail("interrupt dropped in the cycle the status was cleared");
    idle(1);
    if (irq) fail("interrupt not dropped in the cycle after the status was cleared");
    expect_rd(IrqSts, 32'h0);

    // a status set and cleared in the same cycle stays set
    report_start(0, 1, 0, 0, 0, 0, 0, 0);
    wr(IrqSts, 32'(IrqEcc));
    expect_rd(IrqSts, 32'(IrqEcc));
    if (!irq) fail("interrupt for a status set while being cleared");
    wr(IrqSts, 32'(IrqEcc));
    wr(IrqEn, 32'h0);
    idle(2);
    if (irq) fail("interrupt with nothing enabled");

    // injection: cleared in the cycle after the report, kept when rewritten in that cycle
    wr(EccInject, InjArm | (32'd6 << 16) | 32'd72);
    if (!inject_valid || inject.way != 4'd6 || inject.bit0 != 7'd72 || inject.two) begin
      fail("injection not armed in the cycle after the write");
    end
    idle(5);
    inject_done = 1'b1;
    if (!inject_valid) fail("injection cleared before the report");
    idle(1);
    inject_done = 1'b0;
    if (inject_valid) fail("injection not cleared in the cycle after the report");
    expect_rd(EccInject, (32'd6 << 16) | 32'd72);
    wr(EccInject, InjArm | InjTwo | (32'd10 << 8) | 32'd11);
    inject_in_access = 1;
    wr(EccInject, InjArm | (32'd2 << 16) | 32'd1);
    idle(2);
    if (!inject_valid || inject.way != 4'd2) fail("rewritten injection lost to the report");
    wr(EccInject, (32'd2 << 16) | 32'd1);
    if (inject_valid) fail("injection not disarmed by a write");
  endtask

  // ------------------------------------------------------------------
  // random accesses and reports against a model of the register map

  logic        [DirWays-1:0] m_retired;
  bit                        m_sweep_busy;
  bit                        m_clear_busy;
  logic        [   SetW-1:0] m_clear_set;
  logic        [        7:0] m_quota      [3];
  logic        [       15:0] m_corr;
  logic        [       15:0] m_uncorr;
  bit                        m_log_valid;
  logic        [       31:0] m_log;
  bit                        m_arm;
  logic        [       31:0] m_inject;
  logic        [        2:0] m_irq_sts;
  logic        [        2:0] m_irq_en;
  bit                        m_irq;
  bit                        m_rep_valid;
  ecc_report_t               m_rep;
  walk_e                     m_walks      [$];
  int unsigned               m_reads;
  int unsigned               m_refused;
  int unsigned               m_collisions;
  int unsigned               m_sweeps;
  bit                        report_hot;

  function automatic void model_reset();
    m_retired = '0;
    m_sweep_busy = 0;
    m_clear_busy = 0;
    m_clear_set = '0;
    m_quota = '{8'd64, 8'd16, 8'd16};
    m_corr = '0;
    m_uncorr = '0;
    m_log_valid = 0;
    m_log = '0;
    m_arm = 0;
    m_inject = '0;
    m_irq_sts = '0;
    m_irq_en = '0;
    m_irq = 0;
    m_rep_valid = 0;
    m_walks.delete();
  endfunction

  // refusal and read data of an access, from the state at the start of its access cycle
  function automatic void model_access(input access_t a, output bit err, output logic [31:0] rdata);
    logic [31:0] d;
    logic [ 7:0] reserve[3];
    reserve = '{8'd8, 8'd2, 8'd8};
    d = a.wdata;
    err = 0;
    rdata = '0;
    if (a.addr[1:0] != 0 || !in_map(a.addr)) begin
      err = 1;
      return;
    end
    if (a.write) begin
      case (a.addr)
        DomainSts, DomainMaskLo, DomainMaskHi, WaySts, TrkQuotaSts, TrkUsage: err = 1;
        DomainCtl: err = 1;
        WayRetire: err = (d[15:0] == 16'hFFFF) || (((d[15:0] & ~m_retired) != 0) && m_sweep_busy);
        TrkQuota: err = (d[9:8] == 2'd3) || (d[7:0] > 8'd96) || (d[7:0] < reserve[d[9:8]]);
        EccCtl: err = d[31] && m_clear_busy;
        EccInject:
        err = d[31] && ((d[6:0] >= 7'd80) || (d[15] && ((d[14:8] >= 7'd80) || (d[14:8] == d[6:0]))));
        default: err = 0;
      endcase
      return;
    end
    case (a.addr)
      DomainMaskLo, DomainMaskHi: rdata = '1;
      WayRetire: rdata = 32'(m_retired);
      WaySts: rdata = m_sweep_busy ? 32'h2 : 32'h1;
      TrkQuotaSts: rdata = {8'h0, m_quota[2], m_quota[1], m_quota[0]};
      TrkUsage: rdata = {8'h0, 1'b0, usage.evict, 1'b0, usage.io, 1'b0, usage.core};
      EccSts: rdata = {m_uncorr, m_corr};
      EccLog: rdata = m_log_valid ? (m_log | LogValid) : m_log;
      EccCtl: rdata = (m_clear_busy ? CtlBusy : 32'h0) | 32'(m_clear_set);
      EccInject: rdata = m_arm ? (m_inject | InjArm) : m_inject;
      IrqSts: rdata = 32'(m_irq_sts);
      IrqEn: rdata = 32'(m_irq_en);
      default: rdata = '0;
    endcase
  endfunction

  function automatic logic [15:0] saturate(input logic [16:0] sum);
    return sum[16] ? 16'hFFFF : sum[15:0];
  endfunction

  // one cycle of the model: outputs of cycle t, then every event of t applied at its end
  task automatic model_cycle(input int t);
    access_t        a;
    bit             acc;
    bit             err;
    logic    [31:0] rdata;
    bit             ok;
    logic    [31:0] d;
    bit             corr_clear;
    bit             uncorr_clear;
    bit             log_clear;
    bit             log_take;
    logic    [ 2:0] irq_set;
    logic    [ 2:0] irq_clear;
    bit             irq_next;
    walk_e          done_kind;

    if (irq != m_irq) fail($sformatf("hn_irq %0d, model %0d", irq, m_irq));
    if (retired_ways != m_retired) fail("retired ways output");
    if ({1'b0, quota.core} != m_quota[0] || {1'b0, quota.io} != m_quota[1] ||
        {1'b0, quota.evict} != m_quota[2]) begin
      fail("quota outputs");
    end
    if (inject_valid != m_arm) fail("injection valid output");
    if (m_arm && ({inject.way, inject.two, inject.bit1, 1'b0, inject.bit0} != m_inject[19:0])) begin
      fail("injection fields");
    end

    // the access of this cycle against the model
    acc = 0;
    ok  = 0;
    d   = '0;
    if (psel && penable) begin
      if (acc_seen.size() == 0) fail("access not recorded");
      a = acc_seen[$];
      if (a.cycle != t) fail("access cycle");
      acc = 1;
      model_access(a, err, rdata);
      checks++;
      if (a.err != err || a.rdata != rdata) begin
        fail($sformatf(
             "%s %h data %h: error %0d data %h, model error %0d data %h",
             a.write ? "write" : "read",
             a.addr,
             a.wdata,
             a.err,
             a.rdata,
             err,
             rdata
             ));
      end
      if (err) m_refused++;
      if (!a.write) m_reads++;
      ok = a.write && !err;
      d  = a.wdata;
    end

    // clears and sets meeting in this cycle
    corr_clear = ok && a.addr == EccSts && d[15:0] != 0;
    uncorr_clear = ok && a.addr == EccSts && d[31:16] != 0;
    log_clear = ok && a.addr == EccLog && d[31];
    irq_clear = (ok && a.addr == IrqSts) ? d[2:0] : 3'b0;
    irq_set = '0;
    irq_next = ((m_irq_sts & m_irq_en) != 0);
    if ((corr_clear || uncorr_clear || log_clear || irq_clear != 0) && m_rep_valid) m_collisions++;

    // error report presented in the cycle before
    log_take = m_rep_valid && m_rep.log_valid && (!m_log_valid || log_clear);
    m_corr =
        saturate({1'b0, corr_clear ? 16'h0 : m_corr} + (m_rep_valid ? 17'(m_rep.corr) : 17'h0));
    m_uncorr = saturate({1'b0, uncorr_clear ? 16'h0 : m_uncorr} +
                        (m_rep_valid ? 17'(m_rep.uncorr) : 17'h0));
    if (log_take) begin
      m_log = (32'(m_rep.syndrome) << 24) | (32'(m_rep.marker) << 17) | (32'(m_rep.word) << 16) |
          (32'(m_rep.way) << 12) | 32'(m_rep.set);
    end
    m_log_valid = log_take || (m_log_valid && !log_clear);
    if (m_rep_valid && m_rep.uncorr != 0) irq_set[0] = 1;
    m_rep_valid = ecc_valid;
    m_rep = ecc;

    // walks finished in this cycle
    if (walk_done) begin
      if (m_walks.size() == 0) fail("walk done without a walk");
      done_kind = m_walks.pop_front();
      if (done_kind == WALK_SWEEP) begin
        m_sweep_busy = 0;
        irq_set[2]   = 1;
        m_sweeps++;
      end else begin
        m_clear_busy = 0;
      end
    end

    // injection report, unless a write to the register is accepted in the same cycle
    if (inject_done && !(ok && a.addr == EccInject)) m_arm = 0;

    // accepted writes
    if (ok) begin
      case (a.addr)
        WayRetire: begin
          if ((d[15:0] & ~m_retired) != 0) begin
            m_sweep_busy = 1;
            m_walks.push_back(WALK_SWEEP);
          end
          m_retired = d[15:0];
        end
        TrkQuota: m_quota[d[9:8]] = d[7:0];
        EccCtl: begin
          m_clear_set = d[10:0];
          if (d[31]) begin
            m_clear_busy = 1;
            m_walks.push_back(WALK_CLEAR);
          end
        end
        EccInject: begin
          m_arm = d[31];
          m_inject = d & 32'h000F_FF7F;
        end
        IrqEn: m_irq_en = d[2:0];
        default: ;
      endcase
    end
    m_irq_sts = (m_irq_sts & ~irq_clear) | irq_set;
    m_irq = irq_next;
  endtask

  // random data with the fields that decide refusals near their limits
  function automatic logic [31:0] random_wdata(input logic [ApbAddrW-1:0] addr);
    logic [31:0] d;
    d = $urandom;
    case (addr)
      WayRetire: begin
        case ($urandom_range(
            3
        ))
          0: d[15:0] = 16'hFFFF;
          1: d[15:0] = m_retired & 16'($urandom);
          2: d[15:0] = m_retired | (16'h1 << $urandom_range(15));
          default: ;
        endcase
      end
      TrkQuota: begin
        d[9:8] = 2'($urandom_range(3));
        d[7:0] = ($urandom_range(3) == 0) ? 8'($urandom) : 8'($urandom_range(100));
      end
      EccSts, IrqSts: if ($urandom_range(1) == 0) d = d & (32'h1 << $urandom_range(31));
      EccLog: d[31] = ($urandom_range(3) != 0);
      EccCtl: d[31] = ($urandom_range(2) == 0);
      EccInject: begin
        d[6:0]  = 7'($urandom_range(85));
        d[14:8] = ($urandom_range(3) == 0) ? d[6:0] : 7'($urandom_range(85));
      end
      DomainCtl: d[7:6] = ($urandom_range(1) == 0) ? 2'd0 : 2'd3;
      default: ;
    endcase
    return d;
  endfunction

  // reports and injection pulses in random cycles
  always @(negedge clk) begin
    if (random_on) begin
      ecc_valid = ($urandom_range(99) < (report_hot ? 60 : 8));
      ecc.corr = EccPassW'(($urandom_range(3) == 0) ? $urandom_range(63) : $urandom_range(2));
      ecc.uncorr = EccPassW'(($urandom_range(2) == 0) ? $urandom_range(2) : 0);
      ecc.log_valid = (ecc.uncorr != 0) && ($urandom_range(3) != 0);
      ecc.set = SetW'($urandom);
      ecc.way = WayW'($urandom);
      ecc.word = ecc_word_e'($urandom_range(1));
      ecc.marker = $urandom_range(1);
      ecc.syndrome = TagCheckW'($urandom);
      inject_done = ($urandom_range(99) < 5);
      usage.core = QuotaW'($urandom_range(96));
      usage.io = QuotaW'($urandom_range(96));
      usage.evict = QuotaW'($urandom_range(96));
    end
  end

  task automatic test_random();
    logic        [ApbAddrW-1:0] addr;
    int unsigned                pick;
    apply_reset(30);
    walk_ready_pct = 40;
    walk_len_min   = 1;
    walk_len_max   = 40;
    model_reset();
    m_reads = 0;
    m_refused = 0;
    m_collisions = 0;
    m_sweeps = 0;
    report_hot = 0;
    random_on = 1;
    for (int n = 0; n < 20000; n++) begin
      if (n % 2000 == 0) report_hot = !report_hot;
      pick = $urandom_range(99);
      if (pick < 80) begin
        addr = reg_addr[$urandom_range(NumRegs-1)];
      end else if (pick < 90) begin
        addr = reg_addr[$urandom_range(NumRegs-1)] + ApbAddrW'($urandom_range(3));
      end else begin
        addr = ApbAddrW'($urandom_range(1023) * 4);
      end
      apb($urandom_range(1), addr, random_wdata(addr));
      if ($urandom_range(3) == 0) idle($urandom_range(3));
    end
    random_on   = 0;
    ecc_valid   = 1'b0;
    inject_done = 1'b0;
    idle(2);
    $display("%0d reads, %0d refused, %0d clears meeting a report, %0d sweeps", m_reads, m_refused,
             m_collisions, m_sweeps);
    if (m_collisions < 100 || m_sweeps < 100 || m_refused < 2000) fail("too few cases");
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    usage = '0;
    random_on = 0;
    report_hot = 0;
    ecc = '0;
    ecc_valid = 1'b0;
    inject_done = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    checks = 0;
    init_cycles = 20;
    ing_lag = 1;
    trk_lag = 1;
    walk_ready_pct = 50;
    walk_len_min = 5;
    walk_len_max = 20;
    models_reset();
    if (!$value$plusargs("name=%s", name)) name = "ctrl";
    if (!$value$plusargs("test=%s", test)) test = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    case (test)
      "regs": test_regs();
      "domain": test_domain();
      "walk": test_walk();
      "ecc": test_ecc();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test));
    endcase
    $display("%0d checks in %0d cycles", checks, cycle);
    $display("RESULT %s PASS", name);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    fail("watchdog");
  end

endmodule
/* verilator lint_on BLKSEQ */
