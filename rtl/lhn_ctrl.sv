module lhn_ctrl
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb slave
    input  logic                apb_hn_psel,
    input  logic                apb_hn_penable,
    input  logic                apb_hn_pwrite,
    input  logic [ApbAddrW-1:0] apb_hn_paddr,
    input  logic [ApbDataW-1:0] apb_hn_pwdata,
    output logic [ApbDataW-1:0] hn_apb_prdata,
    output logic                hn_apb_pready,
    output logic                hn_apb_pslverr,
    output logic                ctrl_irq,

    // directory pipeline
    input  logic                      dir_init_done,
    output logic        [DirWays-1:0] ctrl_dir_retired_ways,
    input  logic                      dir_ctrl_ecc_valid,
    input  ecc_report_t               dir_ctrl_ecc,
    output logic                      ctrl_dir_inject_valid,
    output ecc_inject_t               ctrl_dir_inject,
    input  logic                      dir_ctrl_inject_done,

    // ingress and trackers
    output quota_t                ctrl_trk_quota,
    input  quota_t                trk_ctrl_usage,
    output logic   [NumCores-1:0] ctrl_ing_refuse,
    output logic   [   CoreW-1:0] ctrl_query_core,
    input  logic                  ing_ctrl_core_busy,
    input  logic                  trk_ctrl_core_busy,

    // snoop issue
    output logic [NumCores-1:0] ctrl_snp_domain_mask,
    output logic                ctrl_snp_bcast_hold,
    input  logic                snp_ctrl_bcast_idle,
    input  logic [NumCores-1:0] snp_ctrl_named_pending,
    input  logic [NumCores-1:0] snp_ctrl_bcast_pending,

    // back-invalidation engine
    output logic      ctrl_bi_walk_valid,
    output walk_cmd_t ctrl_bi_walk,
    input  logic      bi_ctrl_walk_ready,
    input  logic      bi_ctrl_walk_done
);

  localparam int unsigned EccCountW = 16;
  localparam int unsigned IrqW = 3;
  localparam logic [7:0] QuotaMax = 8'(NumTrk);
  localparam logic [EntryBitW-1:0] EntryBits = EntryBitW'(EntryW);

  // register offsets
  localparam logic [ApbAddrW-1:0] AddrDomainCtl = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrDomainSts = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrDomainMaskLo = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrDomainMaskHi = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrWayRetire = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrWaySts = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrTrkQuota = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrTrkQuotaSts = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrTrkUsage = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrEccSts = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrEccLog = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrEccCtl = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrEccInject = 12'h03C;
  localparam logic [ApbAddrW-1:0] AddrIrqSts = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrIrqEn = 12'h044;

  typedef enum logic [1:0] {
    DOMAIN_OP_NONE     = 2'd0,
    DOMAIN_OP_JOIN     = 2'd1,
    DOMAIN_OP_LEAVE    = 2'd2,
    DOMAIN_OP_RESERVED = 2'd3
  } domain_op_e;

  typedef enum logic [1:0] {
    QUOTA_CLASS_CORE     = 2'd0,
    QUOTA_CLASS_IO       = 2'd1,
    QUOTA_CLASS_EVICT    = 2'd2,
    QUOTA_CLASS_RESERVED = 2'd3
  } quota_class_e;

  // interrupt bits
  typedef struct packed {
    logic sweep_done;
    logic domain_done;
    logic ecc_uncorr;
  } irq_t;

  // ecc log fields
  typedef struct packed {
    logic [TagCheckW-1:0] syndrome;
    logic                 marker;
    ecc_word_e            word;
    logic [WayW-1:0]      way;
    logic [SetW-1:0]      set;
  } ecc_log_t;

  // fields of written data
  typedef struct packed {
    logic [23:0] reserved;
    domain_op_e op;
    logic [CoreW-1:0] core;
  } domain_ctl_t;

  typedef struct packed {
    logic [21:0]  reserved;
    quota_class_e cls;
    logic [7:0]   quota;
  } trk_quota_t;

  typedef struct packed {
    logic                 arm;
    logic [10:0]          reserved_high;
    logic [WayW-1:0]      way;
    logic                 two;
    logic [EntryBitW-1:0] bit1;
    logic                 reserved_low;
    logic [EntryBitW-1:0] bit0;
  } ecc_inject_wr_t;

  logic           seq_regs_domain_busy;
  logic           seq_regs_domain_done;
  logic           seq_regs_domain_finish;
  logic           seq_regs_sweep_busy;
  logic           seq_regs_sweep_finish;
  logic           seq_regs_clear_busy;

  // apb access phase
  logic           ready_q;
  logic           access;
  logic           write;
  logic           aligned;
  // reserved bits of written data are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  domain_ctl_t    wr_domain;
  trk_quota_t     wr_quota;
  ecc_inject_wr_t wr_inject;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign access = apb_hn_psel && apb_hn_penable && ready_q;
  assign write = access && apb_hn_pwrite;
  assign aligned = (apb_hn_paddr[1:0] == 2'b00);
  assign wr_domain = domain_ctl_t'(apb_hn_pwdata);
  assign wr_quota = trk_quota_t'(apb_hn_pwdata);
  assign wr_inject = ecc_inject_wr_t'(apb_hn_pwdata);

  // address decode
  logic sel_domain_ctl;
  logic sel_domain_sts;
  logic sel_mask_lo;
  logic sel_mask_hi;
  logic sel_way_retire;
  logic sel_way_sts;
  logic sel_quota;
  logic sel_quota_sts;
  logic sel_usage;
  logic sel_ecc_sts;
  logic sel_ecc_log;
  logic sel_ecc_ctl;
  logic sel_ecc_inject;
  logic sel_irq_sts;
  logic sel_irq_en;
  logic sel_known;
  logic sel_read_only;

  assign sel_domain_ctl = aligned && (apb_hn_paddr == AddrDomainCtl);
  assign sel_domain_sts = aligned && (apb_hn_paddr == AddrDomainSts);
  assign sel_mask_lo = aligned && (apb_hn_paddr == AddrDomainMaskLo);
  assign sel_mask_hi = aligned && (apb_hn_paddr == AddrDomainMaskHi);
  assign sel_way_retire = aligned && (apb_hn_paddr == AddrWayRetire);
  assign sel_way_sts = aligned && (apb_hn_paddr == AddrWaySts);
  assign sel_quota = aligned && (apb_hn_paddr == AddrTrkQuota);
  assign sel_quota_sts = aligned && (apb_hn_paddr == AddrTrkQuotaSts);
  assign sel_usage = aligned && (apb_hn_paddr == AddrTrkUsage);
  assign sel_ecc_sts = aligned && (apb_hn_paddr == AddrEccSts);
  assign sel_ecc_log = aligned && (apb_hn_paddr == AddrEccLog);
  assign sel_ecc_ctl = aligned && (apb_hn_paddr == AddrEccCtl);
  assign sel_ecc_inject = aligned && (apb_hn_paddr == AddrEccInject);
  assign sel_irq_sts = aligned && (apb_hn_paddr == AddrIrqSts);
  assign sel_irq_en = aligned && (apb_hn_paddr == AddrIrqEn);

  assign sel_known = sel_domain_ctl || sel_domain_sts || sel_mask_lo || sel_mask_hi ||
      sel_way_retire || sel_way_sts || sel_quota || sel_quota_sts || sel_usage || sel_ecc_sts ||
      sel_ecc_log || sel_ecc_ctl || sel_ecc_inject || sel_irq_sts || sel_irq_en;
  assign sel_read_only = sel_domain_sts || sel_mask_lo || sel_mask_hi || sel_way_sts ||
      sel_quota_sts || sel_usage;

  // write refusals of single registers
  logic [ DirWays-1:0] retired_q;
  logic                domain_refuse;
  logic                retire_refuse;
  logic                quota_refuse;
  logic                clear_refuse;
  logic                inject_refuse;
  logic [NumCores-1:0] wr_core_onehot;
  logic                wr_core_in_mask;
  logic                wr_core_last;
  logic [ DirWays-1:0] wr_retired;
  logic                wr_retire_adds;
  logic [         7:0] wr_quota_reserve;

  always_comb begin
    wr_core_onehot = '0;
    wr_core_onehot[wr_domain.core] = 1'b1;
  end

  assign wr_core_in_mask = ctrl_snp_domain_mask[wr_domain.core];
  assign wr_core_last = ((ctrl_snp_domain_mask & ~wr_core_onehot) == '0);
  assign domain_refuse = seq_regs_domain_busy ||
      ((wr_domain.op != DOMAIN_OP_JOIN) && (wr_domain.op != DOMAIN_OP_LEAVE)) ||
      ((wr_domain.op == DOMAIN_OP_JOIN) && wr_core_in_mask) ||
      ((wr_domain.op == DOMAIN_OP_LEAVE) && (!wr_core_in_mask || wr_core_last));

  assign wr_retired = apb_hn_pwdata[DirWays-1:0];
  assign wr_retire_adds = ((wr_retired & ~retired_q) != '0);
  assign retire_refuse = (wr_retired == '1) || (wr_retire_adds && seq_regs_sweep_busy);

  always_comb begin
    unique case (wr_quota.cls)
      QUOTA_CLASS_CORE: wr_quota_reserve = 8'(ReserveCore);
      QUOTA_CLASS_IO: wr_quota_reserve = 8'(ReserveIo);
      default: wr_quota_reserve = 8'(ReserveEvict);
    endcase
  end

  assign quota_refuse = (wr_quota.cls == QUOTA_CLASS_RESERVED) ||
      (wr_quota.quota < wr_quota_reserve) || (wr_quota.quota > QuotaMax);

  assign clear_refuse = apb_hn_pwdata[31] && seq_regs_clear_busy;

  assign inject_refuse = wr_inject.arm && ((wr_inject.bit0 >= EntryBits) ||
      (wr_inject.two && ((wr_inject.bit1 >= EntryBits) || (wr_inject.bit1 == wr_inject.bit0))));

  // refusal and accepted writes
  logic refuse;
  logic write_ok;

  assign refuse = access && (!sel_known || (apb_hn_pwrite && (sel_read_only ||
      (sel_domain_ctl && domain_refuse) || (sel_way_retire && retire_refuse) ||
      (sel_quota && quota_refuse) || (sel_ecc_ctl && clear_refuse) ||
      (sel_ecc_inject && inject_refuse))));
  assign write_ok = write && !refuse;

  // operations started by writes
  logic domain_start;
  logic sweep_start;
  logic clear_start;

  assign domain_start = write_ok && sel_domain_ctl;
  assign sweep_start  = write_ok && sel_way_retire && wr_retire_adds;
  assign clear_start  = write_ok && sel_ecc_ctl && apb_hn_pwdata[31];

  // domain operation fields
  domain_op_e             domain_op_q;
  logic       [CoreW-1:0] domain_core_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      domain_op_q   <= DOMAIN_OP_NONE;
      domain_core_q <= '0;
    end else if (domain_start) begin
      domain_op_q   <= wr_domain.op;
      domain_core_q <= wr_domain.core;
    end
  end

  // retired ways
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
    end else if (write_ok && sel_way_retire) begin
      retired_q <= wr_retired;
    end
  end

  assign ctrl_dir_retired_ways = retired_q;

  // quotas
  quota_t quota_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_q.core  <= QuotaCoreDefault;
      quota_q.io    <= QuotaIoDefault;
      quota_q.evict <= QuotaEvictDefault;
    end else if (write_ok && sel_quota) begin
      unique case (wr_quota.cls)
        QUOTA_CLASS_CORE: quota_q.core <= wr_quota.quota[QuotaW-1:0];
        QUOTA_CLASS_IO: quota_q.io <= wr_quota.quota[QuotaW-1:0];
        default: quota_q.evict <= wr_quota.quota[QuotaW-1:0];
      endcase
    end
  end

  assign ctrl_trk_quota = quota_q;

  // error reports, registered on entry
  logic        ecc_valid_q;
  ecc_report_t ecc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_valid_q <= 1'b0;
    end else begin
      ecc_valid_q <= dir_ctrl_ecc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dir_ctrl_ecc_valid) begin
      ecc_q <= dir_ctrl_ecc;
    end
  end

  // error counters, cleared and counted in one cycle when both happen
  logic [EccCountW-1:0] corr_count_q;
  logic [EccCountW-1:0] uncorr_count_q;
  logic                 corr_clear;
  logic                 uncorr_clear;
  logic                 uncorr_event;
  logic [  EccCountW:0] corr_sum;
  logic [  EccCountW:0] uncorr_sum;

  assign corr_clear = write_ok && sel_ecc_sts && (apb_hn_pwdata[EccCountW-1:0] != '0);
  assign uncorr_clear = write_ok && sel_ecc_sts && (apb_hn_pwdata[2*EccCountW-1:EccCountW] != '0);
  assign uncorr_event = ecc_valid_q && (ecc_q.uncorr != '0);

  assign corr_sum = {1'b0, corr_clear ? '0 : corr_count_q} +
      (ecc_valid_q ? (EccCountW + 1)'(ecc_q.corr) : '0);
  assign uncorr_sum = {1'b0, uncorr_clear ? '0 : uncorr_count_q} +
      (ecc_valid_q ? (EccCountW + 1)'(ecc_q.uncorr) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_count_q   <= '0;
      uncorr_count_q <= '0;
    end else begin
      if (corr_clear || ecc_valid_q) begin
        corr_count_q <= corr_sum[EccCountW] ? '1 : corr_sum[EccCountW-1:0];
      end
      if (uncorr_clear || ecc_valid_q) begin
        uncorr_count_q <= uncorr_sum[EccCountW] ? '1 : uncorr_sum[EccCountW-1:0];
      end
    end
  end

  // error log, free again in the cycle its valid bit is cleared
  logic     log_valid_q;
  ecc_log_t log_q;
  logic     log_clear;
  logic     log_take;

  assign log_clear = write_ok && sel_ecc_log && apb_hn_pwdata[31];
  assign log_take  = ecc_valid_q && ecc_q.log_valid && (!log_valid_q || log_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
    end else begin
      if (log_take || log_clear) begin
        log_valid_q <= log_take;
      end
      if (log_take) begin
        log_q.syndrome <= ecc_q.syndrome;
        log_q.marker   <= ecc_q.marker;
        log_q.word     <= ecc_q.word;
        log_q.way      <= ecc_q.way;
        log_q.set      <= ecc_q.set;
      end
    end
  end

  // marker clear set
  logic [SetW-1:0] clear_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_set_q <= '0;
    end else if (write_ok && sel_ecc_ctl) begin
      clear_set_q <= apb_hn_pwdata[SetW-1:0];
    end
  end

  // error injection, disarmed in the cycle after the row is changed unless rearmed
  logic        inject_arm_q;
  ecc_inject_t inject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_arm_q <= 1'b0;
      inject_q     <= '0;
    end else if (write_ok && sel_ecc_inject) begin
      inject_arm_q  <= wr_inject.arm;
      inject_q.way  <= wr_inject.way;
      inject_q.two  <= wr_inject.two;
      inject_q.bit1 <= wr_inject.bit1;
      inject_q.bit0 <= wr_inject.bit0;
    end else if (dir_ctrl_inject_done) begin
      inject_arm_q <= 1'b0;
    end
  end

  assign ctrl_dir_inject_valid = inject_arm_q;
  assign ctrl_dir_inject = inject_q;

  // interrupts
  irq_t irq_sts_q;
  irq_t irq_en_q;
  irq_t irq_set;
  irq_t irq_clear;
  logic irq_q;

  assign irq_set.ecc_uncorr = uncorr_event;
  assign irq_set.domain_done = seq_regs_domain_finish;
  assign irq_set.sweep_done = seq_regs_sweep_finish;
  assign irq_clear = (write_ok && sel_irq_sts) ? irq_t'(apb_hn_pwdata[IrqW-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_sts_q <= '0;
      irq_en_q  <= '0;
      irq_q     <= 1'b0;
    end else begin
      irq_sts_q <= (irq_sts_q & ~irq_clear) | irq_set;
      if (write_ok && sel_irq_en) begin
        irq_en_q <= irq_t'(apb_hn_pwdata[IrqW-1:0]);
      end
      irq_q <= ((irq_sts_q & irq_en_q) != '0);
    end
  end

  assign ctrl_irq = irq_q;

  // read data
  logic [ApbDataW-1:0] rdata;

  always_comb begin
    rdata = '0;
    unique case (1'b1)
      sel_domain_ctl: rdata[7:0] = {domain_op_q, domain_core_q};
      sel_domain_sts: rdata[1:0] = {seq_regs_domain_busy, seq_regs_domain_done};
      sel_mask_lo: rdata = ctrl_snp_domain_mask[ApbDataW-1:0];
      sel_mask_hi: rdata = ctrl_snp_domain_mask[NumCores-1:ApbDataW];
      sel_way_retire: rdata[DirWays-1:0] = retired_q;
      sel_way_sts: rdata[1:0] = {seq_regs_sweep_busy, !seq_regs_sweep_busy};
      sel_quota_sts: begin
        rdata[7:0]   = 8'(quota_q.core);
        rdata[15:8]  = 8'(quota_q.io);
        rdata[23:16] = 8'(quota_q.evict);
      end
      sel_usage: begin
        rdata[7:0]   = 8'(trk_ctrl_usage.core);
        rdata[15:8]  = 8'(trk_ctrl_usage.io);
        rdata[23:16] = 8'(trk_ctrl_usage.evict);
      end
      sel_ecc_sts: rdata = {uncorr_count_q, corr_count_q};
      sel_ecc_log: begin
        rdata[31]    = log_valid_q;
        rdata[30:24] = log_q.syndrome;
        rdata[17]    = log_q.marker;
        rdata[16]    = log_q.word;
        rdata[15:12] = log_q.way;
        rdata[10:0]  = log_q.set;
      end
      sel_ecc_ctl: begin
        rdata[30]   = seq_regs_clear_busy;
        rdata[10:0] = clear_set_q;
      end
      sel_ecc_inject: begin
        rdata[31]    = inject_arm_q;
        rdata[19:16] = inject_q.way;
        rdata[15]    = inject_q.two;
        rdata[14:8]  = inject_q.bit1;
        rdata[6:0]   = inject_q.bit0;
      end
      sel_irq_sts: rdata[IrqW-1:0] = irq_sts_q;
      sel_irq_en: rdata[IrqW-1:0] = irq_en_q;
      default: rdata = '0;
    endcase
  end

  // writes and refused reads return zero
  assign hn_apb_prdata  = (access && !apb_hn_pwrite && !refuse) ? rdata : '0;
  assign hn_apb_pready  = ready_q;
  assign hn_apb_pslverr = refuse;

  lhn_ctrl_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dir_init_done         (dir_init_done),
      .regs_seq_domain_start (domain_start),
      .regs_seq_domain_join  (wr_domain.op == DOMAIN_OP_JOIN),
      .regs_seq_domain_core  (wr_domain.core),
      .regs_seq_sweep_start  (sweep_start),
      .regs_seq_clear_start  (clear_start),
      .regs_seq_clear_set    (apb_hn_pwdata[SetW-1:0]),
      .seq_regs_domain_busy  (seq_regs_domain_busy),
      .seq_regs_domain_done  (seq_regs_domain_done),
      .seq_regs_domain_finish(seq_regs_domain_finish),
      .seq_regs_sweep_busy   (seq_regs_sweep_busy),
      .seq_regs_sweep_finish (seq_regs_sweep_finish),
      .seq_regs_clear_busy   (seq_regs_clear_busy),
      .ctrl_ing_refuse       (ctrl_ing_refuse),
      .ctrl_query_core       (ctrl_query_core),
      .ing_ctrl_core_busy    (ing_ctrl_core_busy),
      .trk_ctrl_core_busy    (trk_ctrl_core_busy),
      .ctrl_snp_domain_mask  (ctrl_snp_domain_mask),
      .ctrl_snp_bcast_hold   (ctrl_snp_bcast_hold),
      .snp_ctrl_bcast_idle   (snp_ctrl_bcast_idle),
      .snp_ctrl_named_pending(snp_ctrl_named_pending),
      .snp_ctrl_bcast_pending(snp_ctrl_bcast_pending),
      .ctrl_bi_walk_valid    (ctrl_bi_walk_valid),
      .ctrl_bi_walk          (ctrl_bi_walk),
      .bi_ctrl_walk_ready    (bi_ctrl_walk_ready),
      .bi_ctrl_walk_done     (bi_ctrl_walk_done)
  );

endmodule
