module lhn_tracker
  import lhn_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   dir_trk_init_done,
    input quota_t ctrl_trk_quota,

    // control block status
    output quota_t             trk_ctrl_usage,
    input  logic   [CoreW-1:0] ctrl_query_core,
    output logic               trk_ctrl_core_busy,

    // ingress
    input  logic                   ing_trk_core_valid,
    input  req_flit_t              ing_trk_core_req,
    output logic                   trk_ing_core_ready,
    output logic      [QuotaW-1:0] trk_ing_core_free,
    input  logic                   ing_trk_evict_valid,
    input  req_flit_t              ing_trk_evict_req,
    output logic                   trk_ing_evict_ready,

    // i/o bridge
    input  logic                 io_trk_req_valid,
    input  io_req_t              io_trk_req,
    output logic                 trk_io_req_ready,
    output logic                 trk_io_ready_valid,
    output logic    [IoTagW-1:0] trk_io_ready_tag,
    input  logic                 io_trk_go_valid,
    input  logic    [IoTagW-1:0] io_trk_go_tag,
    output logic                 trk_io_done_valid,
    output logic    [IoTagW-1:0] trk_io_done_tag,

    // atomic unit
    output logic                             trk_amo_alloc_valid,
    output logic      [  TrkW-1:0]           trk_amo_alloc_trk,
    output logic                             trk_amo_alloc_gen,
    output req_flit_t                        trk_amo_alloc_req,
    output logic      [NumTrk-1:0][WdbW-1:0] trk_amo_slot,
    output logic      [NumTrk-1:0]           trk_amo_send_ok,
    input  logic                             amo_trk_done_valid,
    input  logic      [  TrkW-1:0]           amo_trk_done_trk,

    // eviction queue entries and claims
    input  logic          [NumCores-1:0]          ing_trk_evq_valid,
    input  logic          [NumCores-1:0][LaW-1:0] ing_trk_evq_line,
    input  logic          [NumCores-1:0]          ing_trk_evq_wb,
    output logic                                  trk_ing_claim_valid,
    output notice_claim_t                         trk_ing_claim,
    input  logic                                  ing_trk_claim_ready,
    output logic                                  trk_ing_blocked_set_valid,
    output logic          [    SetW-1:0]          trk_ing_blocked_set,

    // directory pipeline
    input  logic                                  snp_trk_ready,
    output logic                                  trk_dir_issue_valid_d1,
    output dir_issue_t                            trk_dir_issue_d1,
    output logic          [DirWays-1:0]           trk_dir_locked_ways_d2,
    output logic          [DirWays-1:0]           trk_dir_held_ways_d2,
    output logic          [DirWays-1:0][TagW-1:0] trk_dir_held_tags_d2,
    output logic                                  trk_dir_lock_held_d5,
    output logic                                  trk_dir_bi_avail,
    output logic          [  HtagW-1:0]           trk_dir_bi_htag,
    input  logic                                  dir_trk_hazard_d5,
    input  logic                                  dir_trk_bi_claim_d5,
    input  logic                                  dir_trk_bi_queue_d5,
    input  logic          [    LaW-1:0]           dir_trk_bi_line_d5,
    input  logic          [   WayW-1:0]           dir_trk_bi_way_d5,
    input  logic          [   SetW-1:0]           dir_trk_way_set_d5,
    input  logic          [   WayW-1:0]           dir_trk_way_d5,
    input  logic                                  dir_trk_way_line_d5,
    input  logic                                  dir_trk_disp_valid_d6,
    input  dir_trk_disp_t                         dir_trk_disp_d6,
    input  logic                                  dir_trk_bi_valid_d6,
    input  dir_trk_disp_t                         dir_trk_bi_d6,
    input  logic                                  dir_bi_valid_d6,
    input  logic                                  bi_snp_valid,
    input  logic                                  snp_bi_ready,

    // walk passes from the back-invalidation engine
    input  logic                     bi_trk_walk_valid,
    input  dir_issue_t               bi_trk_walk,
    output logic                     trk_bi_walk_ready,
    output logic                     trk_dir_pass_valid_d1,
    output logic       [DirWays-1:0] trk_dir_walk_ways_d2,
    output logic                     trk_dir_walk_room,
    output logic                     trk_bi_walk_room,
    output logic       [ QuotaW-1:0] trk_bi_walk_held,
    output logic                     trk_bi_walk_busy,

    // response collection
    input logic                 rsp_trk_ack_valid,
    input snp_ack_t             rsp_trk_ack,
    input logic                 rsp_trk_compack_valid,
    input logic     [HtagW-1:0] rsp_trk_compack_htag,
    input logic                 rsp_trk_data_valid,
    input logic     [HtagW-1:0] rsp_trk_data_htag,
    input logic                 rsp_trk_data_beat,

    // snoop issue broadcasts
    input logic             snp_trk_bcast_valid,
    input logic [HtagW-1:0] snp_trk_bcast_htag,
    input logic [ AckW-1:0] snp_trk_bcast_acks,
    input logic             snp_trk_bdone_valid,
    input logic [HtagW-1:0] snp_trk_bdone_htag,

    // memory interface
    input  logic                    mem_trk_sent_valid,
    input  logic         [TrkW-1:0] mem_trk_sent_trk,
    output logic                    trk_mem_wr_valid,
    output mem_wr_req_t             trk_mem_wr_req,
    input  logic                    mem_trk_wr_ready,
    output logic                    trk_mem_rd_valid,
    output mem_rd_disp_t            trk_mem_rd,
    input  logic                    mem_trk_rd_ready,
    output logic                    trk_mem_fetch_valid,
    output mem_fetch_t              trk_mem_fetch,
    input  logic                    mem_trk_fetch_ready,

    // response out
    output logic       trk_out_rsp_valid,
    output rspo_flit_t trk_out_rsp_flit,
    input  logic       out_trk_rsp_ready
);

  // tracker pool
  logic     [ NumTrk-1:0]                         trk_valid;
  logic     [ NumTrk-1:0]                         trk_gen;
  cls_e     [ NumTrk-1:0]                         trk_cls;
  dir_op_e  [ NumTrk-1:0]                         trk_op;
  logic     [ NumTrk-1:0][    LaW-1:0]            trk_line;
  logic     [ NumTrk-1:0][  CoreW-1:0]            trk_core;
  logic     [ NumTrk-1:0][   TxnW-1:0]            trk_txn;
  logic     [ NumTrk-1:0]                         trk_needs_compack;
  logic     [ NumTrk-1:0]                         trk_req_valid;
  logic     [ NumTrk-1:0]                         trk_alloc;
  logic     [ NumTrk-1:0]                         trk_held;
  logic     [ NumTrk-1:0]                         trk_held_req_valid;
  logic     [ NumTrk-1:0][  CoreW-1:0]            trk_held_core;
  logic     [ QuotaW-1:0]                         used_evict;
  logic                                           core_ok;
  logic                                           evict_ok;
  logic                                           io_ok;
  logic                                           alloc_any;
  logic     [   TrkW-1:0]                         alloc_trk;
  logic                                           alloc_gen;
  logic     [ NumTrk-1:0]                         reissue;
  logic     [ NumTrk-1:0]                         reissue_owned;
  logic     [   TrkW-1:0]                         spare_trk;
  logic                                           pool_bi_avail;

  // issue
  logic                                           pick_core;
  logic                                           pick_evict;
  logic                                           pick_io;
  cls_e                                           alloc_cls;
  dir_op_e                                        alloc_op;
  logic     [    LaW-1:0]                         alloc_line;
  logic     [  CoreW-1:0]                         alloc_core;
  logic     [   TxnW-1:0]                         alloc_txn;
  logic                                           stage_load;
  logic     [ NumTrk-1:0]                         stage_grant;
  logic                                           replay_d6;
  logic     [   TrkW-1:0]                         op_trk_d6;
  logic                                           notice_take;
  logic                                           io_take;
  logic                                           op_notice_d4;
  logic     [  CoreW-1:0]                         op_core_d4;
  logic                                           op_wb_d4;
  logic                                           op_valid_d5;
  logic     [   TrkW-1:0]                         op_trk_d5;
  logic                                           op_owned_d5;
  logic                                           op_notice_d5;
  logic                                           issue_any_d1;

  // walk passes
  logic                                           walk_queue;
  dir_op_e                                        walk_queue_op;
  logic     [  CoreW-1:0]                         walk_queue_core;

  // lock and state
  logic     [ NumTrk-1:0]                         lock_head;
  logic     [ NumTrk-1:0]                         lock_waiting;
  logic     [ NumTrk-1:0]                         notice_chained;
  logic     [ NumTrk-1:0]                         lock_wake;
  logic     [ NumTrk-1:0]                         lock_block;
  logic     [ NumTrk-1:0]                         lock_free;
  logic                                           lock_rel_valid;
  logic     [   TrkW-1:0]                         lock_rel_trk;
  logic                                           lock_move_valid;
  logic     [   TrkW-1:0]                         lock_move_trk;
  logic                                           lock_cmp_rel_valid;
  logic     [  HtagW-1:0]                         lock_cmp_rel_htag;
  logic     [ NumTrk-1:0]                         state_finished;
  logic     [ NumTrk-1:0]                         state_active;
  logic     [ NumTrk-1:0]                         state_bdone_pend;

  // atomic and i/o flows
  logic     [ NumTrk-1:0]                         home_slot_valid;
  logic     [ NumTrk-1:0][   WdbW-1:0]            home_slot;
  logic     [ NumTrk-1:0]                         home_full;
  logic     [ NumTrk-1:0][ IoTagW-1:0]            home_io_tag;
  logic     [ NumTrk-1:0]                         home_own;
  logic     [ NumTrk-1:0]                         home_busy;
  logic     [ NumTrk-1:0]                         home_wr_ok;
  logic     [ NumTrk-1:0]                         home_wr_write;
  logic     [ NumTrk-1:0]                         home_rd_ok;
  rd_dest_e [ NumTrk-1:0]                         home_rd_dest;
  logic     [ NumTrk-1:0]                         home_acks_done;
  logic     [ NumTrk-1:0][        1:0]            home_beats;
  logic     [ NumTrk-1:0]                         home_capture_sure;
  logic     [ NumTrk-1:0]                         home_wr_done;
  logic     [ NumTrk-1:0]                         home_rd_take;

  // notices taken by heads
  logic                                           notice_busy_valid;
  logic     [  CoreW-1:0]                         notice_busy_core;
  logic     [ NumTrk-1:0]                         notice_able;
  logic     [ NumTrk-1:0]                         notice_open;
  bcast_e   [ NumTrk-1:0]                         notice_bcast;
  logic     [ NumTrk-1:0]                         notice_owner_valid;
  logic     [ NumTrk-1:0][  CoreW-1:0]            notice_owner;
  logic     [ NumTrk-1:0][NumPtrs-1:0]            notice_inv_valid;
  logic     [ NumTrk-1:0][NumPtrs-1:0][CoreW-1:0] notice_inv_core;
  logic     [ NumTrk-1:0][NumPtrs-1:0]            notice_await;
  logic     [ NumTrk-1:0][   WdbW-1:0]            notice_slot;
  logic     [ NumTrk-1:0]                         notice_head_d4;
  logic     [ NumTrk-1:0]                         notice_leave;
  logic                                           notice_ok_d5;
  logic                                           notice_resolve_d5;
  logic                                           notice_judged_d5;
  logic                                           lock_replay_d5;
  logic                                           lock_notice_d5;
  logic                                           lock_resolve_d5;
  logic                                           claim_fire;
  logic     [   TrkW-1:0]                         claim_trk;
  logic     [NumPtrs-1:0]                         claim_arrive;
  logic                                           claim_dec;
  logic                                           claim_pull;
  logic     [   TrkW-1:0]                         res_trk_d5;
  logic     [NumPtrs-1:0]                         res_arrive_d5;
  logic                                           res_dec_d5;
  logic                                           res_pull_d5;
  logic                                           res_park_d5;
  ans_e                                           res_answer_d5;
  logic     [  HtagW-1:0]                         res_htag_d5;
  logic     [   WdbW-1:0]                         res_slot_d5;
  logic     [ NumTrk-1:0]                         notice_hold;

  function automatic logic is_notice(input dir_op_e op);
    return (op == OP_EVICT) || (op == OP_WRITEBACK);
  endfunction

  lhn_trk_pool #(
      .IdxW(TrkW)
  ) u_pool (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_trk_quota          (ctrl_trk_quota),
      .trk_ctrl_usage          (trk_ctrl_usage),
      .trk_ing_core_free       (trk_ing_core_free),
      .pool_walk_used_evict    (used_evict),
      .pool_issue_core_ok      (core_ok),
      .pool_issue_evict_ok     (evict_ok),
      .pool_issue_io_ok        (io_ok),
      .issue_pool_core         (pick_core),
      .issue_pool_evict        (pick_evict),
      .issue_pool_io           (pick_io),
      .issue_pool_cls          (alloc_cls),
      .issue_pool_op           (alloc_op),
      .issue_pool_line         (alloc_line),
      .issue_pool_core_id      (alloc_core),
      .issue_pool_txn          (alloc_txn),
      .pool_issue_alloc_any    (alloc_any),
      .pool_issue_alloc_trk    (alloc_trk),
      .pool_issue_alloc_gen    (alloc_gen),
      .issue_pool_stage_load   (stage_load),
      .issue_pool_stage_grant  (stage_grant),
      .issue_pool_replay_d6    (replay_d6),
      .issue_pool_op_trk_d6    (op_trk_d6),
      .pool_issue_reissue      (reissue),
      .pool_issue_reissue_owned(reissue_owned),
      .pool_valid              (trk_valid),
      .pool_gen                (trk_gen),
      .pool_cls                (trk_cls),
      .pool_op                 (trk_op),
      .pool_line               (trk_line),
      .pool_core               (trk_core),
      .pool_txn                (trk_txn),
      .pool_needs_compack      (trk_needs_compack),
      .pool_req_valid          (trk_req_valid),
      .pool_alloc              (trk_alloc),
      .pool_held               (trk_held),
      .pool_held_req_valid     (trk_held_req_valid),
      .pool_held_core          (trk_held_core),
      .lock_pool_head          (lock_head),
      .lock_pool_wake          (lock_wake),
      .lock_pool_block         (lock_block),
      .lock_pool_free          (lock_free),
      .lock_pool_rel_valid     (lock_rel_valid),
      .lock_pool_rel_trk       (lock_rel_trk),
      .lock_pool_move_valid    (lock_move_valid),
      .lock_pool_move_trk      (lock_move_trk),
      .trk_dir_bi_avail        (pool_bi_avail),
      .trk_dir_bi_htag         (trk_dir_bi_htag),
      .pool_spare_trk          (spare_trk),
      .dir_trk_bi_claim_d5     (dir_trk_bi_claim_d5),
      .dir_trk_bi_line_d5      (dir_trk_bi_line_d5),
      .walk_pool_queue         (walk_queue),
      .walk_pool_queue_op      (walk_queue_op),
      .walk_pool_queue_core    (walk_queue_core)
  );

  // victim queue room
  logic [VictimQueueCountW-1:0] victim_count_q;
  logic [VictimQueueCountW-1:0] victim_count_next;
  logic                         victim_pop;
  logic                         victim_room_q;
  logic                         victim_room_next;

  // The victim queue of the back-invalidation engine takes every claim without a ready, so
  // the spare is offered only while the queue has an entry for one more claim beyond its
  // queued victims and a claim still on its way from D5 to D6. The count follows the
  // queue's own pushes and pops.
  assign victim_pop = bi_snp_valid && snp_bi_ready;

  always_comb begin
    victim_count_next = victim_count_q;
    if (dir_bi_valid_d6 && !victim_pop) begin
      victim_count_next = victim_count_q + 1'b1;
    end else if (!dir_bi_valid_d6 && victim_pop) begin
      victim_count_next = victim_count_q - 1'b1;
    end
  end

  assign victim_room_next = dir_trk_bi_claim_d5 ?
      (victim_count_next < VictimQueueCountW'(VictimQueueDepth - 1)) :
      (victim_count_next < VictimQueueCountW'(VictimQueueDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_count_q <= '0;
      victim_room_q  <= 1'b1;
    end else begin
      victim_count_q <= victim_count_next;
      victim_room_q  <= victim_room_next;
    end
  end

  assign trk_dir_bi_avail = pool_bi_avail && victim_room_q;

  lhn_trk_issue u_issue (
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
      .notice_issue_busy_valid  (notice_busy_valid),
      .notice_issue_busy_core   (notice_busy_core),
      .issue_notice_take_valid  (notice_take),
      .io_trk_req_valid         (io_trk_req_valid),
      .io_trk_req               (io_trk_req),
      .trk_io_req_ready         (trk_io_req_ready),
      .issue_home_io_take       (io_take),
      .trk_amo_alloc_valid      (trk_amo_alloc_valid),
      .trk_amo_alloc_trk        (trk_amo_alloc_trk),
      .trk_amo_alloc_gen        (trk_amo_alloc_gen),
      .trk_amo_alloc_req        (trk_amo_alloc_req),
      .bi_trk_walk_valid        (bi_trk_walk_valid),
      .bi_trk_walk              (bi_trk_walk),
      .trk_bi_walk_ready        (trk_bi_walk_ready),
      .pool_issue_core_ok       (core_ok),
      .pool_issue_evict_ok      (evict_ok),
      .pool_issue_io_ok         (io_ok),
      .pool_issue_alloc_any     (alloc_any),
      .pool_issue_alloc_trk     (alloc_trk),
      .pool_issue_alloc_gen     (alloc_gen),
      .pool_issue_reissue       (reissue),
      .pool_issue_reissue_owned (reissue_owned),
      .pool_gen                 (trk_gen),
      .pool_cls                 (trk_cls),
      .pool_op                  (trk_op),
      .pool_line                (trk_line),
      .pool_core                (trk_core),
      .pool_txn                 (trk_txn),
      .home_issue_slot_valid    (home_slot_valid),
      .home_issue_slot          (home_slot),
      .home_issue_full          (home_full),
      .issue_pool_core          (pick_core),
      .issue_pool_evict         (pick_evict),
      .issue_pool_io            (pick_io),
      .issue_pool_cls           (alloc_cls),
      .issue_pool_op            (alloc_op),
      .issue_pool_line          (alloc_line),
      .issue_pool_core_id       (alloc_core),
      .issue_pool_txn           (alloc_txn),
      .issue_pool_stage_load    (stage_load),
      .issue_pool_stage_grant   (stage_grant),
      .issue_pool_replay_d6     (replay_d6),
      .issue_pool_op_trk_d6     (op_trk_d6),
      .trk_dir_issue_valid_d1   (trk_dir_issue_valid_d1),
      .trk_dir_issue_d1         (trk_dir_issue_d1),
      .trk_dir_pass_valid_d1    (trk_dir_pass_valid_d1),
      .dir_trk_disp_valid_d6    (dir_trk_disp_valid_d6),
      .dir_trk_disp_kind_d6     (dir_trk_disp_d6.disp),
      .issue_op_notice_d4       (op_notice_d4),
      .issue_op_core_d4         (op_core_d4),
      .issue_op_wb_d4           (op_wb_d4),
      .issue_op_valid_d5        (op_valid_d5),
      .issue_op_trk_d5          (op_trk_d5),
      .issue_op_owned_d5        (op_owned_d5),
      .issue_op_notice_d5       (op_notice_d5),
      .lock_issue_replay_d5     (lock_replay_d5)
  );

  assign issue_any_d1 = trk_dir_issue_valid_d1 || trk_dir_pass_valid_d1;

  lhn_trk_busy u_busy (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pool_busy_valid        (trk_held),
      .pool_busy_gen          (trk_gen),
      .pool_busy_req_valid    (trk_held_req_valid),
      .pool_busy_core         (trk_held_core),
      .pool_busy_needs_compack(trk_needs_compack),
      .pool_busy_alloc        (trk_alloc),
      .lock_busy_move_valid   (lock_move_valid),
      .lock_busy_move_trk     (lock_move_trk),
      .state_busy_bdone_pend  (state_bdone_pend),
      .rsp_trk_compack_valid  (rsp_trk_compack_valid),
      .rsp_trk_compack_htag   (rsp_trk_compack_htag),
      .snp_trk_bdone_valid    (snp_trk_bdone_valid),
      .snp_trk_bdone_htag     (snp_trk_bdone_htag),
      .ctrl_query_core        (ctrl_query_core),
      .trk_ctrl_core_busy     (trk_ctrl_core_busy)
  );

  lhn_trk_lock #(
      .IdxW(TrkW)
  ) u_lock (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pool_lock_valid        (trk_valid),
      .pool_lock_gen          (trk_gen),
      .pool_lock_line         (trk_line),
      .pool_lock_alloc        (trk_alloc),
      .state_lock_finished    (state_finished),
      .state_lock_active      (state_active),
      .pool_lock_needs_compack(trk_needs_compack),
      .state_lock_bdone_pend  (state_bdone_pend),
      .issue_lock_valid_d1    (issue_any_d1),
      .issue_lock_trk_d1      (trk_dir_issue_d1.trk),
      .issue_lock_line_d1     (trk_dir_issue_d1.line),
      .issue_lock_owned_d1    (trk_dir_issue_d1.lock_owned),
      .trk_dir_locked_ways_d2 (trk_dir_locked_ways_d2),
      .trk_dir_held_ways_d2   (trk_dir_held_ways_d2),
      .trk_dir_held_tags_d2   (trk_dir_held_tags_d2),
      .issue_lock_op_valid_d5 (op_valid_d5),
      .issue_lock_op_trk_d5   (op_trk_d5),
      .issue_lock_op_owned_d5 (op_owned_d5),
      .issue_lock_op_notice_d5(op_notice_d5),
      .dir_trk_hazard_d5      (dir_trk_hazard_d5),
      .trk_dir_lock_held_d5   (trk_dir_lock_held_d5),
      .dir_trk_bi_claim_d5    (dir_trk_bi_claim_d5),
      .pool_lock_spare_trk    (spare_trk),
      .lock_notice_head_d4    (notice_head_d4),
      .lock_notice_leave      (notice_leave),
      .notice_lock_ok_d5      (notice_ok_d5),
      .notice_lock_resolve_d5 (notice_resolve_d5),
      .notice_lock_judged_d5  (notice_judged_d5),
      .lock_issue_replay_d5   (lock_replay_d5),
      .lock_state_notice_d5   (lock_notice_d5),
      .lock_state_resolve_d5  (lock_resolve_d5),
      .dir_trk_way_set_d5     (dir_trk_way_set_d5),
      .dir_trk_way_d5         (dir_trk_way_d5),
      .dir_trk_way_line_d5    (dir_trk_way_line_d5),
      .rsp_trk_compack_valid  (rsp_trk_compack_valid),
      .rsp_trk_compack_htag   (rsp_trk_compack_htag),
      .snp_trk_bdone_valid    (snp_trk_bdone_valid),
      .snp_trk_bdone_htag     (snp_trk_bdone_htag),
      .lock_pool_head         (lock_head),
      .lock_pool_waiting      (lock_waiting),
      .lock_pool_wake         (lock_wake),
      .lock_pool_block        (lock_block),
      .lock_pool_rel_valid    (lock_rel_valid),
      .lock_pool_rel_trk      (lock_rel_trk),
      .lock_pool_move_valid   (lock_move_valid),
      .lock_pool_move_trk     (lock_move_trk),
      .lock_pool_free         (lock_free),
      .lock_pool_cmp_rel_valid(lock_cmp_rel_valid),
      .lock_pool_cmp_rel_htag (lock_cmp_rel_htag)
  );

  lhn_trk_walk u_walk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_trk_quota          (ctrl_trk_quota),
      .pool_walk_used_evict    (used_evict),
      .pool_walk_issue_valid_d1(issue_any_d1),
      .pool_walk_pass_valid_d1 (trk_dir_pass_valid_d1),
      .pool_walk_issue_d1      (trk_dir_issue_d1),
      .pool_walk_line          (trk_line),
      .pool_walk_gen           (trk_gen),
      .pool_walk_spare_trk     (spare_trk),
      .dir_trk_bi_claim_d5     (dir_trk_bi_claim_d5),
      .dir_trk_bi_queue_d5     (dir_trk_bi_queue_d5),
      .dir_trk_bi_way_d5       (dir_trk_bi_way_d5),
      .lock_walk_free          (lock_free),
      .lock_walk_rel_valid     (lock_rel_valid),
      .lock_walk_rel_trk       (lock_rel_trk),
      .lock_walk_move_valid    (lock_move_valid),
      .lock_walk_move_trk      (lock_move_trk),
      .lock_walk_cmp_rel_valid (lock_cmp_rel_valid),
      .lock_walk_cmp_rel_htag  (lock_cmp_rel_htag),
      .walk_pool_queue         (walk_queue),
      .walk_pool_queue_op      (walk_queue_op),
      .walk_pool_queue_core    (walk_queue_core),
      .trk_dir_walk_ways_d2    (trk_dir_walk_ways_d2),
      .trk_dir_walk_room       (trk_dir_walk_room),
      .trk_bi_walk_room        (trk_bi_walk_room),
      .trk_bi_walk_held        (trk_bi_walk_held),
      .trk_bi_walk_busy        (trk_bi_walk_busy)
  );

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      notice_chained[t] = lock_waiting[t] && is_notice(trk_op[t]);
    end
  end

  lhn_trk_state u_state (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pool_state_alloc          (trk_alloc),
      .lock_state_free           (lock_free),
      .pool_state_gen            (trk_gen),
      .pool_state_line           (trk_line),
      .pool_state_core           (trk_core),
      .pool_state_txn            (trk_txn),
      .pool_state_notice_chained (notice_chained),
      .state_lock_finished       (state_finished),
      .state_lock_active         (state_active),
      .state_lock_bdone_pend     (state_bdone_pend),
      .dir_trk_disp_valid_d6     (dir_trk_disp_valid_d6),
      .dir_trk_disp_d6           (dir_trk_disp_d6),
      .dir_trk_bi_valid_d6       (dir_trk_bi_valid_d6),
      .dir_trk_bi_d6             (dir_trk_bi_d6),
      .rsp_trk_ack_valid         (rsp_trk_ack_valid),
      .rsp_trk_ack               (rsp_trk_ack),
      .rsp_trk_data_valid        (rsp_trk_data_valid),
      .rsp_trk_data_htag         (rsp_trk_data_htag),
      .rsp_trk_data_beat         (rsp_trk_data_beat),
      .mem_trk_sent_valid        (mem_trk_sent_valid),
      .mem_trk_sent_trk          (mem_trk_sent_trk),
      .snp_trk_bcast_valid       (snp_trk_bcast_valid),
      .snp_trk_bcast_htag        (snp_trk_bcast_htag),
      .snp_trk_bcast_acks        (snp_trk_bcast_acks),
      .snp_trk_bdone_valid       (snp_trk_bdone_valid),
      .snp_trk_bdone_htag        (snp_trk_bdone_htag),
      .lock_state_notice_d5      (lock_notice_d5),
      .lock_state_resolve_d5     (lock_resolve_d5),
      .issue_state_op_trk_d5     (op_trk_d5),
      .notice_state_claim_fire   (claim_fire),
      .notice_state_claim_trk    (claim_trk),
      .notice_state_claim_arrive (claim_arrive),
      .notice_state_claim_dec    (claim_dec),
      .notice_state_claim_pull   (claim_pull),
      .notice_state_res_trk_d5   (res_trk_d5),
      .notice_state_res_arrive_d5(res_arrive_d5),
      .notice_state_res_dec_d5   (res_dec_d5),
      .notice_state_res_pull_d5  (res_pull_d5),
      .notice_state_res_park_d5  (res_park_d5),
      .notice_state_res_answer_d5(res_answer_d5),
      .notice_state_res_htag_d5  (res_htag_d5),
      .notice_state_res_slot_d5  (res_slot_d5),
      .notice_state_hold         (notice_hold),
      .home_state_own            (home_own),
      .home_state_busy           (home_busy),
      .home_state_wr_ok          (home_wr_ok),
      .home_state_wr_write       (home_wr_write),
      .home_state_rd_ok          (home_rd_ok),
      .home_state_rd_dest        (home_rd_dest),
      .home_state_rd_io_tag      (home_io_tag),
      .state_home_acks_done      (home_acks_done),
      .state_home_beats          (home_beats),
      .state_home_capture_sure   (home_capture_sure),
      .state_home_wr_done        (home_wr_done),
      .state_home_rd_take        (home_rd_take),
      .state_notice_able         (notice_able),
      .state_notice_open         (notice_open),
      .state_notice_bcast        (notice_bcast),
      .state_notice_owner_valid  (notice_owner_valid),
      .state_notice_owner        (notice_owner),
      .state_notice_inv_valid    (notice_inv_valid),
      .state_notice_inv_core     (notice_inv_core),
      .state_notice_await        (notice_await),
      .state_notice_slot         (notice_slot),
      .trk_mem_rd_valid          (trk_mem_rd_valid),
      .trk_mem_rd                (trk_mem_rd),
      .mem_trk_rd_ready          (mem_trk_rd_ready),
      .trk_mem_wr_valid          (trk_mem_wr_valid),
      .trk_mem_wr_req            (trk_mem_wr_req),
      .mem_trk_wr_ready          (mem_trk_wr_ready),
      .trk_out_rsp_valid         (trk_out_rsp_valid),
      .trk_out_rsp_flit          (trk_out_rsp_flit),
      .out_trk_rsp_ready         (out_trk_rsp_ready)
  );

  lhn_trk_home u_home (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pool_home_alloc        (trk_alloc),
      .lock_home_free         (lock_free),
      .pool_home_op           (trk_op),
      .pool_home_io_take      (io_take),
      .pool_home_io_req       (io_trk_req),
      .home_pool_slot_valid   (home_slot_valid),
      .home_pool_slot         (home_slot),
      .home_pool_full         (home_full),
      .home_pool_io_tag       (home_io_tag),
      .dir_trk_disp_valid_d6  (dir_trk_disp_valid_d6),
      .dir_trk_disp_d6        (dir_trk_disp_d6),
      .state_home_acks_done   (home_acks_done),
      .state_home_beats       (home_beats),
      .state_home_capture_sure(home_capture_sure),
      .state_home_slot        (notice_slot),
      .state_home_wr_done     (home_wr_done),
      .state_home_rd_take     (home_rd_take),
      .home_state_own         (home_own),
      .home_state_busy        (home_busy),
      .home_state_wr_ok       (home_wr_ok),
      .home_state_wr_write    (home_wr_write),
      .home_state_rd_ok       (home_rd_ok),
      .home_state_rd_dest     (home_rd_dest),
      .mem_trk_sent_valid     (mem_trk_sent_valid),
      .mem_trk_sent_trk       (mem_trk_sent_trk),
      .trk_mem_fetch_valid    (trk_mem_fetch_valid),
      .trk_mem_fetch          (trk_mem_fetch),
      .mem_trk_fetch_ready    (mem_trk_fetch_ready),
      .trk_amo_send_ok        (trk_amo_send_ok),
      .amo_trk_done_valid     (amo_trk_done_valid),
      .amo_trk_done_trk       (amo_trk_done_trk),
      .trk_io_ready_valid     (trk_io_ready_valid),
      .trk_io_ready_tag       (trk_io_ready_tag),
      .io_trk_go_valid        (io_trk_go_valid),
      .io_trk_go_tag          (io_trk_go_tag),
      .trk_io_done_valid      (trk_io_done_valid),
      .trk_io_done_tag        (trk_io_done_tag)
  );

  assign trk_amo_slot = notice_slot;

  lhn_trk_notice u_notice (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .state_notice_able         (notice_able),
      .state_notice_open         (notice_open),
      .pool_notice_line          (trk_line),
      .pool_notice_gen           (trk_gen),
      .pool_notice_req_valid     (trk_req_valid),
      .pool_notice_req           (trk_core),
      .state_notice_bcast        (notice_bcast),
      .state_notice_owner_valid  (notice_owner_valid),
      .state_notice_owner        (notice_owner),
      .state_notice_inv_valid    (notice_inv_valid),
      .state_notice_inv_core     (notice_inv_core),
      .state_notice_await        (notice_await),
      .state_notice_slot         (notice_slot),
      .ing_trk_evq_valid         (ing_trk_evq_valid),
      .ing_trk_evq_line          (ing_trk_evq_line),
      .ing_trk_evq_wb            (ing_trk_evq_wb),
      .trk_ing_claim_valid       (trk_ing_claim_valid),
      .trk_ing_claim             (trk_ing_claim),
      .ing_trk_claim_ready       (ing_trk_claim_ready),
      .issue_notice_take_valid   (notice_take),
      .ing_notice_take_core      (ing_trk_evict_req.src),
      .notice_issue_busy_valid   (notice_busy_valid),
      .notice_issue_busy_core    (notice_busy_core),
      .lock_notice_head_d4       (notice_head_d4),
      .issue_notice_op_d4        (op_notice_d4),
      .issue_notice_core_d4      (op_core_d4),
      .issue_notice_wb_d4        (op_wb_d4),
      .lock_notice_leave         (notice_leave),
      .notice_lock_ok_d5         (notice_ok_d5),
      .notice_lock_resolve_d5    (notice_resolve_d5),
      .notice_lock_judged_d5     (notice_judged_d5),
      .notice_state_claim_fire   (claim_fire),
      .notice_state_claim_trk    (claim_trk),
      .notice_state_claim_arrive (claim_arrive),
      .notice_state_claim_dec    (claim_dec),
      .notice_state_claim_pull   (claim_pull),
      .notice_state_res_trk_d5   (res_trk_d5),
      .notice_state_res_arrive_d5(res_arrive_d5),
      .notice_state_res_dec_d5   (res_dec_d5),
      .notice_state_res_pull_d5  (res_pull_d5),
      .notice_state_res_park_d5  (res_park_d5),
      .notice_state_res_answer_d5(res_answer_d5),
      .notice_state_res_htag_d5  (res_htag_d5),
      .notice_state_res_slot_d5  (res_slot_d5),
      .notice_state_hold         (notice_hold)
  );

endmodule
