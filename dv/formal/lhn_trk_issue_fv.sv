module lhn_trk_issue_fv
  import lhn_pkg::*;
#(
    parameter int unsigned AgeTickW  = 1,
    parameter int unsigned AgeW      = 1,
    parameter int unsigned ActiveTrk = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               dir_trk_init_done,
    input logic                               snp_trk_ready,
    input logic                               ing_trk_core_valid,
    input req_flit_t                          ing_trk_core_req,
    input logic                               ing_trk_evict_valid,
    input req_flit_t                          ing_trk_evict_req,
    input logic                               notice_issue_busy_valid,
    input logic       [ CoreW-1:0]            notice_issue_busy_core,
    input logic                               io_trk_req_valid,
    input io_req_t                            io_trk_req,
    input logic                               bi_trk_walk_valid,
    input dir_issue_t                         bi_trk_walk,
    input logic                               pool_issue_core_ok,
    input logic                               pool_issue_evict_ok,
    input logic                               pool_issue_io_ok,
    input logic                               pool_issue_alloc_any,
    input logic       [  TrkW-1:0]            pool_issue_alloc_trk,
    input logic                               pool_issue_alloc_gen,
    input logic       [NumTrk-1:0]            pool_issue_reissue,
    input logic       [NumTrk-1:0]            pool_issue_reissue_owned,
    input logic       [NumTrk-1:0]            pool_gen,
    input cls_e       [NumTrk-1:0]            pool_cls,
    input dir_op_e    [NumTrk-1:0]            pool_op,
    input logic       [NumTrk-1:0][  LaW-1:0] pool_line,
    input logic       [NumTrk-1:0][CoreW-1:0] pool_core,
    input logic       [NumTrk-1:0][ TxnW-1:0] pool_txn,
    input logic       [NumTrk-1:0]            home_issue_slot_valid,
    input logic       [NumTrk-1:0][ WdbW-1:0] home_issue_slot,
    input logic       [NumTrk-1:0]            home_issue_full,
    input disp_e                              dir_trk_disp_kind_d6,
    input logic                               lock_issue_replay_d5,
    input logic       [  TrkW-1:0]            watch_trk
);

  // bounds in issue cycles, derived as in the microarchitecture for ActiveTrk trackers
  localparam int unsigned OverdueWait = ((2 ** AgeW) - 1) * (2 ** AgeTickW);
  localparam int unsigned UrgentWait = 5 + 3;
  localparam int unsigned ReissueWait = OverdueWait + ActiveTrk * (UrgentWait + 1);
  localparam int unsigned StageWait = 15 + UrgentWait;
  localparam int unsigned WaitW = $clog2(ReissueWait + 2);

  logic                    trk_ing_core_ready;
  logic                    trk_ing_evict_ready;
  logic                    trk_ing_blocked_set_valid;
  logic       [  SetW-1:0] trk_ing_blocked_set;
  logic                    issue_notice_take_valid;
  logic                    trk_io_req_ready;
  logic                    issue_home_io_take;
  logic                    trk_amo_alloc_valid;
  logic       [  TrkW-1:0] trk_amo_alloc_trk;
  logic                    trk_amo_alloc_gen;
  req_flit_t               trk_amo_alloc_req;
  logic                    trk_bi_walk_ready;
  logic                    issue_pool_core;
  logic                    issue_pool_evict;
  logic                    issue_pool_io;
  cls_e                    issue_pool_cls;
  dir_op_e                 issue_pool_op;
  logic       [   LaW-1:0] issue_pool_line;
  logic       [ CoreW-1:0] issue_pool_core_id;
  logic       [  TxnW-1:0] issue_pool_txn;
  logic                    issue_pool_stage_load;
  logic       [NumTrk-1:0] issue_pool_stage_grant;
  logic                    issue_pool_replay_d6;
  logic       [  TrkW-1:0] issue_pool_op_trk_d6;
  logic                    trk_dir_issue_valid_d1;
  dir_issue_t              trk_dir_issue_d1;
  logic                    trk_dir_pass_valid_d1;
  logic                    dir_trk_disp_valid_d6;
  logic                    issue_op_notice_d4;
  logic       [ CoreW-1:0] issue_op_core_d4;
  logic                    issue_op_wb_d4;
  logic                    issue_op_valid_d5;
  logic       [  TrkW-1:0] issue_op_trk_d5;
  logic                    issue_op_owned_d5;
  logic                    issue_op_notice_d5;

  lhn_trk_issue #(
      .AgeTickW(AgeTickW),
      .AgeW    (AgeW)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .dir_trk_init_done        (dir_trk_init_done),
      .snp_trk_ready            (snp_trk_ready),
      .ing_trk_core_valid       (ing_trk_core_valid),
      .ing_trk_core_req         (ing_trk_core_req),
      .trk_ing_core_ready       (trk_ing_core_ready),
      .ing_trk_evict_valid      (ing_trk_evict_valid),
      .ing_trk_evict_req        (ing_trk_evict_req),
      .trk_ing_evict_ready      (trk_ing_evict_ready),
      .trk_ing_blocked_set_valid(trk_ing_blocked_set_valid),
      .trk_ing_blocked_set      (trk_ing_blocked_set),
      .notice_issue_busy_valid  (notice_issue_busy_valid),
      .notice_issue_busy_core   (notice_issue_busy_core),
      .issue_notice_take_valid  (issue_notice_take_valid),
      .io_trk_req_valid         (io_trk_req_valid),
      .io_trk_req               (io_trk_req),
      .trk_io_req_ready         (trk_io_req_ready),
      .issue_home_io_take       (issue_home_io_take),
      .trk_amo_alloc_valid      (trk_amo_alloc_valid),
      .trk_amo_alloc_trk        (trk_amo_alloc_trk),
      .trk_amo_alloc_gen        (trk_amo_alloc_gen),
      .trk_amo_alloc_req        (trk_amo_alloc_req),
      .bi_trk_walk_valid        (bi_trk_walk_valid),
      .bi_trk_walk              (bi_trk_walk),
      .trk_bi_walk_ready        (trk_bi_walk_ready),
      .pool_issue_core_ok       (pool_issue_core_ok),
      .pool_issue_evict_ok      (pool_issue_evict_ok),
      .pool_issue_io_ok         (pool_issue_io_ok),
      .pool_issue_alloc_any     (pool_issue_alloc_any),
      .pool_issue_alloc_trk     (pool_issue_alloc_trk),
      .pool_issue_alloc_gen     (pool_issue_alloc_gen),
      .pool_issue_reissue       (pool_issue_reissue),
      .pool_issue_reissue_owned (pool_issue_reissue_owned),
      .pool_gen                 (pool_gen),
      .pool_cls                 (pool_cls),
      .pool_op                  (pool_op),
      .pool_line                (pool_line),
      .pool_core                (pool_core),
      .pool_txn                 (pool_txn),
      .home_issue_slot_valid    (home_issue_slot_valid),
      .home_issue_slot          (home_issue_slot),
      .home_issue_full          (home_issue_full),
      .issue_pool_core          (issue_pool_core),
      .issue_pool_evict         (issue_pool_evict),
      .issue_pool_io            (issue_pool_io),
      .issue_pool_cls           (issue_pool_cls),
      .issue_pool_op            (issue_pool_op),
      .issue_pool_line          (issue_pool_line),
      .issue_pool_core_id       (issue_pool_core_id),
      .issue_pool_txn           (issue_pool_txn),
      .issue_pool_stage_load    (issue_pool_stage_load),
      .issue_pool_stage_grant   (issue_pool_stage_grant),
      .issue_pool_replay_d6     (issue_pool_replay_d6),
      .issue_pool_op_trk_d6     (issue_pool_op_trk_d6),
      .trk_dir_issue_valid_d1   (trk_dir_issue_valid_d1),
      .trk_dir_issue_d1         (trk_dir_issue_d1),
      .trk_dir_pass_valid_d1    (trk_dir_pass_valid_d1),
      .dir_trk_disp_valid_d6    (dir_trk_disp_valid_d6),
      .dir_trk_disp_kind_d6     (dir_trk_disp_kind_d6),
      .issue_op_notice_d4       (issue_op_notice_d4),
      .issue_op_core_d4         (issue_op_core_d4),
      .issue_op_wb_d4           (issue_op_wb_d4),
      .issue_op_valid_d5        (issue_op_valid_d5),
      .issue_op_trk_d5          (issue_op_trk_d5),
      .issue_op_owned_d5        (issue_op_owned_d5),
      .issue_op_notice_d5       (issue_op_notice_d5),
      .lock_issue_replay_d5     (lock_issue_replay_d5)
  );

  // the pipeline answers every operation in d6
  assign dir_trk_disp_valid_d6 = u_dut.op_valid_d6_q;

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // A re-issue request stays up until it is staged and drops in the next cycle, as the pool's
  // flag does. Only the first ActiveTrk trackers ask for re-issues, and the pool allocates only
  // trackers below NumTrk.
  logic [NumTrk-1:0] held_q;
  logic [NumTrk-1:0] staged;
  logic issue_en;

  assign staged   = issue_pool_stage_load ? issue_pool_stage_grant : '0;
  assign issue_en = dir_trk_init_done && snp_trk_ready;

  logic [NumTrk-1:0] staged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      staged_q <= '0;
    end else begin
      held_q   <= pool_issue_reissue & ~staged;
      staged_q <= staged;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((pool_issue_reissue & held_q) == held_q);
      assume ((pool_issue_reissue & staged_q) == '0);
      assume (pool_issue_reissue[NumTrk-1:ActiveTrk] == '0);
      assume (32'(pool_issue_alloc_trk) < NumTrk);
    end
  end

  // issue cycles that the watched tracker's request has waited for the stage
  logic [TrkW-1:0] watch_q;
  logic [WaitW-1:0] wait_q;
  logic waiting;

  always_ff @(posedge clk) begin
    if (start_q) begin
      watch_q <= watch_trk;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (32'(watch_q) < ActiveTrk);
    end
  end

  assign waiting = pool_issue_reissue[watch_q] && !staged[watch_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!waiting) begin
      wait_q <= '0;
    end else if (issue_en && (wait_q <= WaitW'(ReissueWait))) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // issue cycles that the staged re-issue has waited, in all and since it turned urgent
  logic [WaitW-1:0] stage_wait_q;
  logic [WaitW-1:0] urgent_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wait_q  <= '0;
      urgent_wait_q <= '0;
    end else begin
      if (!u_dut.stage_valid_q || u_dut.pick_stage) begin
        stage_wait_q <= '0;
      end else if (issue_en && (stage_wait_q <= WaitW'(StageWait))) begin
        stage_wait_q <= stage_wait_q + 1'b1;
      end
      if (!u_dut.stage_urgent || u_dut.pick_stage) begin
        urgent_wait_q <= '0;
      end else if (issue_en && (urgent_wait_q <= WaitW'(UrgentWait))) begin
        urgent_wait_q <= urgent_wait_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (wait_q <= WaitW'(ReissueWait));
      assert (stage_wait_q <= WaitW'(StageWait));
      assert (urgent_wait_q <= WaitW'(UrgentWait));
    end
  end

endmodule
