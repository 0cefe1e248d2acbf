module lhn_trk_issue_fv
  import lhn_pkg::*;
#(
    parameter bit          CheckBound  = 1'b1,
    parameter int unsigned Bound       = 1088,
    parameter bit          CoverStarve = 1'b0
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
    input logic       [  TrkW-1:0]            watch_trk,
    input logic                               snap
);

  localparam int unsigned WaitW = $clog2(Bound + 2);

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

  lhn_trk_issue u_dut (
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

  // A re-issue request stays up until it is staged, with its tracker's line and owned mark.
  // The pool offers only trackers below NumTrk.
  logic [NumTrk-1:0] held_q;
  logic [NumTrk-1:0] owned_q;

  always_ff @(posedge clk) begin
    owned_q <= pool_issue_reissue_owned;
  end
  logic [NumTrk-1:0] staged;
  logic issue_en;

  assign staged   = issue_pool_stage_load ? issue_pool_stage_grant : '0;
  assign issue_en = dir_trk_init_done && snp_trk_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= pool_issue_reissue & ~staged;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((pool_issue_reissue & held_q) == held_q);
      assume (((pool_issue_reissue_owned ^ owned_q) & held_q) == '0);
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
      assume (32'(watch_q) < NumTrk);
    end
  end

  assign waiting = pool_issue_reissue[watch_q] && !staged[watch_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!waiting) begin
      wait_q <= '0;
    end else if (issue_en && (wait_q <= WaitW'(Bound))) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && CheckBound) begin
      assert (wait_q <= WaitW'(Bound));
    end
  end

  // A quiet slice with re-issue requests of the first eight trackers alone, each tracker on a
  // set of its own. The
  // state of the unit is taken once while the watched request waits, and the cover asks for
  // the same state again, with the request waiting throughout and some other re-issue staged
  // in between. The loop between the two can then repeat for ever.
  if (CoverStarve) begin : g_starve
    localparam int unsigned StateW = 1024;
    localparam int unsigned StarveTrk = 8;

    logic [StateW-1:0] state_now;
    logic [StateW-1:0] state_snap_q;
    logic snapped_q;
    logic kept_waiting_q;
    logic other_staged_q;

    assign state_now = StateW'({
      u_dut.stage_valid_q,
      u_dut.stage_issue_q,
      u_dut.reissue_skip_q,
      u_dut.reissue_run_q,
      u_dut.u_reissue_arb.mask_q,
      u_dut.u_reissue_other_arb.mask_q,
      u_dut.notice_wait_q,
      u_dut.io_turn_q,
      u_dut.walk_turn_q,
      u_dut.hold_d2_q,
      u_dut.hold_d3_q,
      u_dut.hold_d4_q,
      u_dut.hold_d5_q,
      u_dut.trk_dir_issue_valid_d1,
      u_dut.trk_dir_pass_valid_d1,
      u_dut.trk_dir_issue_d1,
      u_dut.op_valid_d2_q,
      u_dut.op_valid_d3_q,
      u_dut.op_valid_d4_q,
      u_dut.op_valid_d5_q,
      u_dut.op_valid_d6_q,
      u_dut.op_trk_d2_q,
      u_dut.op_trk_d3_q,
      u_dut.op_trk_d4_q,
      u_dut.op_trk_d5_q,
      u_dut.op_trk_d6_q,
      u_dut.op_owned_d2_q,
      u_dut.op_owned_d3_q,
      u_dut.op_owned_d4_q,
      u_dut.op_owned_d5_q,
      u_dut.op_notice_d2_q,
      u_dut.op_notice_d3_q,
      u_dut.op_notice_d4_q,
      u_dut.op_notice_d5_q,
      u_dut.op_core_d2_q,
      u_dut.op_core_d3_q,
      u_dut.op_core_d4_q,
      u_dut.op_wb_d2_q,
      u_dut.op_wb_d3_q,
      u_dut.op_wb_d4_q,
      u_dut.op_replay_d6_q,
      u_dut.op_set_d2_q,
      u_dut.op_set_d3_q,
      u_dut.op_set_d4_q,
      u_dut.op_set_d5_q,
      held_q
    });

    always_comb begin
      if (rst_n) begin
        assume (dir_trk_init_done && snp_trk_ready);
        assume (!ing_trk_core_valid && !ing_trk_evict_valid && !io_trk_req_valid);
        assume (!bi_trk_walk_valid && !lock_issue_replay_d5);
        assume (pool_issue_reissue[NumTrk-1:StarveTrk] == '0);
        for (int t = 0; t < NumTrk; t++) begin
          assume (la_set(pool_line[t]) == SetW'(t));
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snapped_q <= 1'b0;
        kept_waiting_q <= 1'b0;
        other_staged_q <= 1'b0;
      end else if (!snapped_q) begin
        if (snap && waiting) begin
          snapped_q <= 1'b1;
          kept_waiting_q <= 1'b1;
          other_staged_q <= 1'b0;
        end
      end else begin
        kept_waiting_q <= kept_waiting_q && waiting;
        other_staged_q <= other_staged_q || (staged != '0);
      end
    end

    always_ff @(posedge clk) begin
      if (!snapped_q && snap && waiting) begin
        state_snap_q <= state_now;
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (snapped_q && kept_waiting_q && waiting && other_staged_q &&
               (state_now == state_snap_q));
      end
    end
  end

endmodule
