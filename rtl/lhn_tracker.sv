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

  localparam int unsigned SumW = QuotaW + 1;
  localparam logic [1:0] NoticeTurn = 2'd3;

  // tracker pool
  logic       [ NumTrk-1:0]                         trk_valid_q;
  logic       [ NumTrk-1:0]                         trk_gen_q;
  cls_e       [ NumTrk-1:0]                         trk_cls_q;
  dir_op_e    [ NumTrk-1:0]                         trk_op_q;
  logic       [ NumTrk-1:0][    LaW-1:0]            trk_line_q;
  logic       [ NumTrk-1:0][  CoreW-1:0]            trk_core_q;
  logic       [ NumTrk-1:0][   TxnW-1:0]            trk_txn_q;
  logic       [ NumTrk-1:0]                         trk_reissue_q;
  logic       [ NumTrk-1:0]                         trk_reissue_owned_q;
  logic       [ NumTrk-1:0]                         trk_needs_compack;
  logic       [ NumTrk-1:0]                         trk_req_valid;
  logic       [ NumTrk-1:0]                         trk_alloc;

  // class usage
  logic       [ QuotaW-1:0]                         used_core_q;
  logic       [ QuotaW-1:0]                         used_io_q;
  logic       [ QuotaW-1:0]                         used_evict_q;
  logic       [ QuotaW-1:0]                         free_count_q;
  logic       [ QuotaW-1:0]                         owed_core;
  logic       [ QuotaW-1:0]                         owed_io;
  logic       [ QuotaW-1:0]                         owed_evict;
  logic       [   SumW-1:0]                         owed_not_core;
  logic       [   SumW-1:0]                         owed_not_evict;
  logic       [   SumW-1:0]                         owed_not_io;
  logic                                             io_ok;
  logic       [ QuotaW-1:0]                         core_quota_room;
  logic       [ QuotaW-1:0]                         core_pool_room;
  logic                                             core_ok;
  logic                                             evict_ok;
  logic                                             spare_ok;

  // allocation
  logic       [ NumTrk-1:0]                         alloc_able;
  logic       [ NumTrk-1:0]                         alloc_low;
  logic       [ NumTrk-1:0]                         alloc_able_rev;
  logic       [ NumTrk-1:0]                         alloc_high_rev;
  logic       [ NumTrk-1:0]                         alloc_high;
  logic                                             alloc_any;
  logic       [   TrkW-1:0]                         alloc_low_idx;
  logic       [   TrkW-1:0]                         alloc_high_idx;
  logic                                             alloc_low_gen;

  // back-invalidation spare
  logic                                             spare_valid_q;
  logic       [   TrkW-1:0]                         spare_trk_q;
  logic                                             spare_fill;

  // issue arbitration, d0
  logic                                             issue_en;
  logic                                             core_cand;
  logic                                             evict_cand;
  logic       [        1:0]                         notice_wait_q;
  logic                                             pick_evict;
  logic                                             pick_stage;
  logic                                             pick_core;
  logic                                             pick_io;
  logic                                             io_cand;
  logic                                             io_wins;
  logic                                             io_stage_set;
  logic                                             io_turn_q;
  req_flit_t                                        io_as_req;
  logic                                             alloc_now;
  cls_e                                             alloc_cls;
  dir_op_e                                          alloc_op;
  // the line offset and amo operands are not kept by the trackers
  /* verilator lint_off UNUSEDSIGNAL */
  req_flit_t                                        alloc_req;
  /* verilator lint_on UNUSEDSIGNAL */

  // staged re-issue
  logic                                             stage_valid_q;
  dir_issue_t                                       stage_issue_q;
  logic                                             stage_load;
  logic       [ NumTrk-1:0]                         reissue_grant;
  dir_issue_t                                       reissue_pick;

  // operation shadow, d2 to d6
  logic                                             op_valid_d2_q;
  logic                                             op_valid_d3_q;
  logic                                             op_valid_d4_q;
  logic                                             op_valid_d5_q;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                             op_valid_d6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   TrkW-1:0]                         op_trk_d2_q;
  logic       [   TrkW-1:0]                         op_trk_d3_q;
  logic       [   TrkW-1:0]                         op_trk_d4_q;
  logic       [   TrkW-1:0]                         op_trk_d5_q;
  logic       [   TrkW-1:0]                         op_trk_d6_q;
  logic                                             op_owned_d2_q;
  logic                                             op_owned_d3_q;
  logic                                             op_owned_d4_q;
  logic                                             op_owned_d5_q;
  logic                                             op_notice_d2_q;
  logic                                             op_notice_d3_q;
  logic                                             op_notice_d4_q;
  logic                                             op_notice_d5_q;
  logic       [  CoreW-1:0]                         op_core_d2_q;
  logic       [  CoreW-1:0]                         op_core_d3_q;
  logic       [  CoreW-1:0]                         op_core_d4_q;
  logic                                             op_wb_d2_q;
  logic                                             op_wb_d3_q;
  logic                                             op_wb_d4_q;
  logic                                             op_replay_d6_q;
  logic       [   SetW-1:0]                         op_set_d2_q;
  logic       [   SetW-1:0]                         op_set_d3_q;
  logic       [   SetW-1:0]                         op_set_d4_q;
  logic       [   SetW-1:0]                         op_set_d5_q;
  logic                                             hold_d2_q;
  logic                                             hold_d3_q;
  logic                                             hold_d4_q;
  logic                                             hold_d5_q;
  logic                                             issue_any_d1;
  logic       [   SetW-1:0]                         issue_set_d1;
  logic                                             replay_guess_d1;
  logic       [   SetW-1:0]                         stage_set;
  logic                                             stage_conflict;
  logic                                             core_stage_set;
  logic                                             evict_stage_set;
  logic                                             op_notice_d1;

  // walk passes
  logic       [        5:1]                         ahead_valid;
  logic       [        5:1][   SetW-1:0]            ahead_set;
  logic       [   SetW-1:0]                         walk_set;
  logic                                             walk_cand;
  logic                                             walk_conflict;
  logic                                             walk_turn_q;
  logic                                             walk_first;
  logic                                             req_cand;
  logic                                             pick_walk;
  logic                                             walk_queue;
  dir_op_e                                          walk_queue_op;
  logic       [  CoreW-1:0]                         walk_queue_core;
  logic                                             lock_cmp_rel_valid;
  logic       [  HtagW-1:0]                         lock_cmp_rel_htag;

  // lock and state
  logic       [ NumTrk-1:0]                         lock_head;
  logic       [ NumTrk-1:0]                         lock_waiting;
  logic       [ NumTrk-1:0]                         notice_chained;
  logic       [ NumTrk-1:0]                         lock_wake;
  logic       [ NumTrk-1:0]                         lock_block;
  logic       [ NumTrk-1:0]                         lock_free;
  logic                                             lock_rel_valid;
  logic       [   TrkW-1:0]                         lock_rel_trk;
  logic                                             lock_move_valid;
  logic       [   TrkW-1:0]                         lock_move_trk;
  logic       [ NumTrk-1:0]                         state_finished;
  logic       [ NumTrk-1:0]                         state_active;
  logic       [ NumTrk-1:0]                         state_bdone_pend;
  logic                                             replay_d6;

  // atomic and i/o flows
  logic       [ NumTrk-1:0]                         home_slot_valid;
  logic       [ NumTrk-1:0][   WdbW-1:0]            home_slot;
  logic       [ NumTrk-1:0]                         home_full;
  logic       [ NumTrk-1:0][ IoTagW-1:0]            home_io_tag;
  logic       [ NumTrk-1:0]                         home_own;
  logic       [ NumTrk-1:0]                         home_busy;
  logic       [ NumTrk-1:0]                         home_wr_ok;
  logic       [ NumTrk-1:0]                         home_wr_write;
  logic       [ NumTrk-1:0]                         home_rd_ok;
  rd_dest_e   [ NumTrk-1:0]                         home_rd_dest;
  logic       [ NumTrk-1:0]                         home_acks_done;
  logic       [ NumTrk-1:0][        1:0]            home_beats;
  logic       [ NumTrk-1:0]                         home_capture_sure;
  logic       [ NumTrk-1:0]                         home_wr_done;
  logic       [ NumTrk-1:0]                         home_rd_take;

  // notices taken by heads
  logic                                             notice_busy_valid;
  logic       [  CoreW-1:0]                         notice_busy_core;
  logic                                             evict_claimed;
  logic       [ NumTrk-1:0]                         notice_able;
  logic       [ NumTrk-1:0]                         notice_open;
  bcast_e     [ NumTrk-1:0]                         notice_bcast;
  logic       [ NumTrk-1:0]                         notice_owner_valid;
  logic       [ NumTrk-1:0][  CoreW-1:0]            notice_owner;
  logic       [ NumTrk-1:0][NumPtrs-1:0]            notice_inv_valid;
  logic       [ NumTrk-1:0][NumPtrs-1:0][CoreW-1:0] notice_inv_core;
  logic       [ NumTrk-1:0][NumPtrs-1:0]            notice_await;
  logic       [ NumTrk-1:0][   WdbW-1:0]            notice_slot;
  logic       [ NumTrk-1:0]                         notice_head_d4;
  logic       [ NumTrk-1:0]                         notice_leave;
  logic                                             notice_ok_d5;
  logic                                             notice_resolve_d5;
  logic                                             notice_judged_d5;
  logic                                             lock_replay_d5;
  logic                                             lock_notice_d5;
  logic                                             lock_resolve_d5;
  logic                                             claim_fire;
  logic       [   TrkW-1:0]                         claim_trk;
  logic       [NumPtrs-1:0]                         claim_arrive;
  logic                                             claim_dec;
  logic                                             claim_pull;
  logic       [   TrkW-1:0]                         res_trk_d5;
  logic       [NumPtrs-1:0]                         res_arrive_d5;
  logic                                             res_dec_d5;
  logic                                             res_pull_d5;
  logic                                             res_park_d5;
  ans_e                                             res_answer_d5;
  logic       [  HtagW-1:0]                         res_htag_d5;
  logic       [   WdbW-1:0]                         res_slot_d5;
  logic       [ NumTrk-1:0]                         notice_hold;

  function automatic logic [QuotaW-1:0] owed(input logic [QuotaW-1:0] used,
                                             input logic [QuotaW-1:0] reserve);
    return (used < reserve) ? (reserve - used) : '0;
  endfunction

  function automatic logic is_notice(input dir_op_e op);
    return (op == OP_EVICT) || (op == OP_WRITEBACK);
  endfunction

  // quotas and reserves
  assign owed_core = owed(used_core_q, ReserveCore);
  assign owed_io = owed(used_io_q, ReserveIo);
  assign owed_evict = owed(used_evict_q, ReserveEvict);
  assign owed_not_core = SumW'(owed_io) + SumW'(owed_evict);
  assign owed_not_evict = SumW'(owed_core) + SumW'(owed_io);
  assign owed_not_io = SumW'(owed_core) + SumW'(owed_evict);

  assign core_ok = (used_core_q < ctrl_trk_quota.core) && (SumW'(free_count_q) > owed_not_core);
  assign evict_ok = (used_evict_q < ctrl_trk_quota.evict) && (SumW'(free_count_q) > owed_not_evict);
  assign io_ok = (used_io_q < ctrl_trk_quota.io) && (SumW'(free_count_q) > owed_not_io);
  assign spare_ok = !spare_valid_q &&
      ((SumW'(used_evict_q) + SumW'(EvictKeepFromBi)) < SumW'(ctrl_trk_quota.evict)) &&
      (SumW'(free_count_q) > owed_not_evict);

  assign core_quota_room = (used_core_q < ctrl_trk_quota.core) ?
      (ctrl_trk_quota.core - used_core_q) : '0;
  assign core_pool_room = (SumW'(free_count_q) > owed_not_core) ?
      QuotaW'(SumW'(free_count_q) - owed_not_core) : '0;
  assign trk_ing_core_free = (core_quota_room < core_pool_room) ? core_quota_room : core_pool_room;

  // lowest free index for issue, highest for the spare
  assign alloc_able = ~trk_valid_q & ~lock_block;
  assign alloc_any = |alloc_able;
  assign alloc_low = alloc_able & (~alloc_able + 1'b1);
  assign alloc_able_rev = {<<{alloc_able}};
  assign alloc_high_rev = alloc_able_rev & (~alloc_able_rev + 1'b1);
  assign alloc_high = {<<{alloc_high_rev}};
  assign alloc_low_idx = trk_index(alloc_low);
  assign alloc_high_idx = trk_index(alloc_high);
  assign alloc_low_gen = |(alloc_low & ~trk_gen_q);

  // issue arbitration
  assign issue_en = dir_trk_init_done && snp_trk_ready;
  assign core_cand = ing_trk_core_valid && core_ok && alloc_any && !core_stage_set;
  // a notice held in the claim register is never also issued
  assign evict_claimed = notice_busy_valid && (ing_trk_evict_req.src == notice_busy_core);
  assign evict_cand = ing_trk_evict_valid && evict_ok && alloc_any && !evict_stage_set &&
      !evict_claimed;

  // A re-issue waits until no operation that holds its set is ahead of it. The window runs
  // to d5, because that row stays in the bank's posted slot for one more cycle, and leaves
  // out the operations that the set hazard will replay as far as the sets in flight tell,
  // so a wrong guess costs one replay.
  assign issue_any_d1 = trk_dir_issue_valid_d1 || trk_dir_pass_valid_d1;
  assign issue_set_d1 = la_set(trk_dir_issue_d1.line);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_d2_q <= 1'b0;
      hold_d3_q <= 1'b0;
      hold_d4_q <= 1'b0;
      hold_d5_q <= 1'b0;
    end else begin
      hold_d2_q <= issue_any_d1 && !replay_guess_d1;
      hold_d3_q <= hold_d2_q;
      hold_d4_q <= hold_d3_q;
      hold_d5_q <= hold_d4_q;
    end
  end

  assign ahead_valid = {hold_d5_q, hold_d4_q, hold_d3_q, hold_d2_q, issue_any_d1};
  assign ahead_set = {op_set_d5_q, op_set_d4_q, op_set_d3_q, op_set_d2_q, issue_set_d1};
  assign stage_set = la_set(stage_issue_q.line);
  assign walk_set = la_set(bi_trk_walk.line);

  // sets held ahead, matched against the new issue, the staged re-issue and the walk pass
  always_comb begin
    replay_guess_d1 = 1'b0;
    stage_conflict  = 1'b0;
    walk_conflict   = 1'b0;
    for (int stage = 1; stage <= 5; stage++) begin
      if (ahead_valid[stage]) begin
        replay_guess_d1 |= (stage >= 2) && (ahead_set[stage] == issue_set_d1);
        stage_conflict |= stage_valid_q && (ahead_set[stage] == stage_set);
        walk_conflict |= (ahead_set[stage] == walk_set);
      end
    end
  end

  // new requests of that set wait behind it, so it cannot starve
  assign core_stage_set = stage_valid_q && (la_set(
      ing_trk_core_req.addr[PaW-1:LineOffW]
  ) == stage_set);
  // the ingress passes over resends of the staged set, so one hot set holds up no other
  assign trk_ing_blocked_set_valid = stage_valid_q;
  assign trk_ing_blocked_set = stage_set;

  assign evict_stage_set = stage_valid_q && (la_set(
      ing_trk_evict_req.addr[PaW-1:LineOffW]
  ) == stage_set);

  // walk passes take turns with requests, and a pass waits while its set is ahead
  assign walk_cand = bi_trk_walk_valid && !walk_conflict;
  assign walk_first = walk_cand && walk_turn_q;
  assign req_cand = core_cand || evict_cand || io_cand || (stage_valid_q && !stage_conflict);
  assign pick_walk = issue_en && walk_cand && (walk_turn_q || !req_cand);
  assign trk_bi_walk_ready = pick_walk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_turn_q <= 1'b0;
    end else if (pick_walk) begin
      walk_turn_q <= 1'b0;
    end else if (walk_cand && (pick_core || pick_stage || pick_evict || pick_io)) begin
      walk_turn_q <= 1'b1;
    end
  end

  // i/o operations are held by the bridge rather than retried, and take turns with
  // new core requests
  assign io_stage_set = stage_valid_q && (la_set(io_trk_req.line) == stage_set);
  assign io_cand = io_trk_req_valid && io_ok && alloc_any && !io_stage_set;
  assign io_wins = io_cand && (io_turn_q || !core_cand);

  assign pick_evict = issue_en && evict_cand && !walk_first &&
      ((notice_wait_q == NoticeTurn) || ((!stage_valid_q || stage_conflict) && !core_cand));
  assign pick_stage = issue_en && stage_valid_q && !stage_conflict && !pick_evict && !walk_first;
  assign pick_core = issue_en && core_cand && (!stage_valid_q || stage_conflict) && !pick_evict &&
      !io_wins && !walk_first;
  assign pick_io = issue_en && io_wins && (!stage_valid_q || stage_conflict) && !pick_evict &&
      !walk_first;
  assign alloc_now = pick_core || pick_evict || pick_io;
  assign trk_io_req_ready = pick_io;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_turn_q <= 1'b0;
    end else if (pick_io) begin
      io_turn_q <= 1'b0;
    end else if (pick_core && io_cand) begin
      io_turn_q <= 1'b1;
    end
  end

  assign trk_ing_core_ready  = pick_core;
  assign trk_ing_evict_ready = pick_evict;

  // an i/o operation keeps the bridge's operation number in its requester field
  always_comb begin
    io_as_req = '0;
    io_as_req.src = CoreW'(io_trk_req.tag);
    io_as_req.addr = {io_trk_req.line, {LineOffW{1'b0}}};
  end

  assign alloc_req = pick_evict ? ing_trk_evict_req : pick_io ? io_as_req : ing_trk_core_req;
  assign alloc_cls = pick_evict ? CLS_EVICT : pick_io ? CLS_IO : CLS_CORE;

  always_comb begin
    if (pick_io) begin
      alloc_op = io_trk_req.write ? OP_IO_WRITE : OP_IO_READ;
    end else begin
      case (alloc_req.op)
        REQ_READ_SHARED: alloc_op = OP_READ_SHARED;
        REQ_READ_UNIQUE: alloc_op = OP_READ_UNIQUE;
        REQ_AMO:         alloc_op = OP_AMO;
        REQ_EVICT:       alloc_op = OP_EVICT;
        default:         alloc_op = OP_WRITEBACK;
      endcase
    end
  end

  // operands of an atomic go to the atomic unit at allocation
  assign trk_amo_alloc_valid = pick_core && (ing_trk_core_req.op == REQ_AMO);
  assign trk_amo_alloc_trk   = alloc_low_idx;
  assign trk_amo_alloc_gen   = alloc_low_gen;
  assign trk_amo_alloc_req   = ing_trk_core_req;

  // notices take every fourth cycle while they wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_wait_q <= '0;
    end else if (pick_evict) begin
      notice_wait_q <= '0;
    end else if (issue_en && evict_cand && !walk_first && (notice_wait_q != NoticeTurn)) begin
      notice_wait_q <= notice_wait_q + 1'b1;
    end
  end

  assign spare_fill = spare_ok && alloc_any && !alloc_now;

  always_comb begin
    trk_alloc = '0;
    if (alloc_now) begin
      trk_alloc = alloc_low;
    end else if (spare_fill) begin
      trk_alloc = alloc_high;
    end
  end

  // re-issue staging, one pick ahead of d0
  lhn_rr_arb #(
      .Width(NumTrk)
  ) u_reissue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (trk_reissue_q),
      .advance(stage_load),
      .grant  (reissue_grant)
  );

  assign stage_load = (|trk_reissue_q) && (!stage_valid_q || pick_stage);

  always_comb begin
    reissue_pick = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (reissue_grant[t]) begin
        reissue_pick.trk = reissue_pick.trk | TrkW'(t);
        reissue_pick.gen = reissue_pick.gen | trk_gen_q[t];
        reissue_pick.cls = cls_e'(reissue_pick.cls | trk_cls_q[t]);
        reissue_pick.op = dir_op_e'(reissue_pick.op | trk_op_q[t]);
        reissue_pick.line = reissue_pick.line | trk_line_q[t];
        reissue_pick.req_core = reissue_pick.req_core | trk_core_q[t];
        reissue_pick.req_txn = reissue_pick.req_txn | trk_txn_q[t];
        reissue_pick.lock_owned = reissue_pick.lock_owned | trk_reissue_owned_q[t];
        reissue_pick.slot_valid = reissue_pick.slot_valid | home_slot_valid[t];
        reissue_pick.slot = reissue_pick.slot | home_slot[t];
        reissue_pick.full = reissue_pick.full | home_full[t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_issue_q <= '0;
    end else if (stage_load) begin
      stage_valid_q <= 1'b1;
      stage_issue_q <= reissue_pick;
    end else if (pick_stage) begin
      stage_valid_q <= 1'b0;
    end
  end

  // issue register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_dir_issue_valid_d1 <= 1'b0;
      trk_dir_pass_valid_d1 <= 1'b0;
      trk_dir_issue_d1 <= '0;
    end else begin
      trk_dir_issue_valid_d1 <= pick_stage || alloc_now;
      trk_dir_pass_valid_d1  <= pick_walk;
      if (pick_walk) begin
        trk_dir_issue_d1 <= bi_trk_walk;
      end else if (pick_stage) begin
        trk_dir_issue_d1 <= stage_issue_q;
      end else if (alloc_now) begin
        trk_dir_issue_d1.trk <= alloc_low_idx;
        trk_dir_issue_d1.gen <= alloc_low_gen;
        trk_dir_issue_d1.cls <= alloc_cls;
        trk_dir_issue_d1.op <= alloc_op;
        trk_dir_issue_d1.line <= alloc_req.addr[PaW-1:LineOffW];
        trk_dir_issue_d1.req_core <= alloc_req.src;
        trk_dir_issue_d1.req_txn <= alloc_req.txn;
        trk_dir_issue_d1.lock_owned <= 1'b0;
        trk_dir_issue_d1.slot_valid <= pick_io && io_trk_req.write;
        trk_dir_issue_d1.slot <= pick_io ? io_trk_req.slot : '0;
        trk_dir_issue_d1.full <= pick_io && io_trk_req.full;
      end
    end
  end

  // operation shadow through d5
  assign op_notice_d1 = is_notice(trk_dir_issue_d1.op);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_d2_q <= 1'b0;
      op_valid_d3_q <= 1'b0;
      op_valid_d4_q <= 1'b0;
      op_valid_d5_q <= 1'b0;
      op_valid_d6_q <= 1'b0;
      op_trk_d2_q <= '0;
      op_trk_d3_q <= '0;
      op_trk_d4_q <= '0;
      op_trk_d5_q <= '0;
      op_trk_d6_q <= '0;
      op_owned_d2_q <= 1'b0;
      op_owned_d3_q <= 1'b0;
      op_owned_d4_q <= 1'b0;
      op_owned_d5_q <= 1'b0;
      op_notice_d2_q <= 1'b0;
      op_notice_d3_q <= 1'b0;
      op_notice_d4_q <= 1'b0;
      op_notice_d5_q <= 1'b0;
      op_core_d2_q <= '0;
      op_core_d3_q <= '0;
      op_core_d4_q <= '0;
      op_wb_d2_q <= 1'b0;
      op_wb_d3_q <= 1'b0;
      op_wb_d4_q <= 1'b0;
      op_replay_d6_q <= 1'b0;
      op_set_d2_q <= '0;
      op_set_d3_q <= '0;
      op_set_d4_q <= '0;
      op_set_d5_q <= '0;
    end else begin
      op_set_d2_q <= issue_set_d1;
      op_set_d3_q <= op_set_d2_q;
      op_set_d4_q <= op_set_d3_q;
      op_set_d5_q <= op_set_d4_q;
      op_valid_d2_q <= trk_dir_issue_valid_d1;
      op_valid_d3_q <= op_valid_d2_q;
      op_valid_d4_q <= op_valid_d3_q;
      op_valid_d5_q <= op_valid_d4_q;
      op_valid_d6_q <= op_valid_d5_q;
      op_trk_d2_q <= trk_dir_issue_d1.trk;
      op_trk_d3_q <= op_trk_d2_q;
      op_trk_d4_q <= op_trk_d3_q;
      op_trk_d5_q <= op_trk_d4_q;
      op_trk_d6_q <= op_trk_d5_q;
      op_owned_d2_q <= trk_dir_issue_d1.lock_owned;
      op_owned_d3_q <= op_owned_d2_q;
      op_owned_d4_q <= op_owned_d3_q;
      op_owned_d5_q <= op_owned_d4_q;
      op_notice_d2_q <= op_notice_d1;
      op_notice_d3_q <= op_notice_d2_q;
      op_notice_d4_q <= op_notice_d3_q;
      op_notice_d5_q <= op_notice_d4_q;
      op_core_d2_q <= trk_dir_issue_d1.req_core;
      op_core_d3_q <= op_core_d2_q;
      op_core_d4_q <= op_core_d3_q;
      op_wb_d2_q <= (trk_dir_issue_d1.op == OP_WRITEBACK);
      op_wb_d3_q <= op_wb_d2_q;
      op_wb_d4_q <= op_wb_d3_q;
      op_replay_d6_q <= lock_replay_d5;
    end
  end

  // a notice kept off its chain in d5 is reported chained by the pipeline and replays
  assign replay_d6 = dir_trk_disp_valid_d6 &&
      ((dir_trk_disp_d6.disp == DISP_REPLAY) || op_replay_d6_q);

  // tracker pool registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_q <= '0;
      trk_gen_q <= '0;
      trk_reissue_q <= '0;
      trk_reissue_owned_q <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (lock_free[t]) begin
          trk_valid_q[t] <= 1'b0;
        end
        if (trk_alloc[t]) begin
          trk_valid_q[t] <= 1'b1;
          trk_gen_q[t]   <= !trk_gen_q[t];
        end
        if (stage_load && reissue_grant[t]) begin
          trk_reissue_q[t] <= 1'b0;
        end
        if (replay_d6 && (op_trk_d6_q == TrkW'(t))) begin
          trk_reissue_q[t] <= 1'b1;
          trk_reissue_owned_q[t] <= lock_head[t];
        end
        if (lock_wake[t]) begin
          trk_reissue_q[t] <= 1'b1;
          trk_reissue_owned_q[t] <= 1'b1;
        end
        // a queued back-invalidation issues to find its line's chain
        if (walk_queue && (spare_trk_q == TrkW'(t))) begin
          trk_reissue_q[t] <= 1'b1;
          trk_reissue_owned_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_cls_q  <= {NumTrk{CLS_CORE}};
      trk_op_q   <= {NumTrk{OP_READ_SHARED}};
      trk_line_q <= '0;
      trk_core_q <= '0;
      trk_txn_q  <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (alloc_now && alloc_low[t]) begin
          trk_cls_q[t]  <= alloc_cls;
          trk_op_q[t]   <= alloc_op;
          trk_line_q[t] <= alloc_req.addr[PaW-1:LineOffW];
          trk_core_q[t] <= alloc_req.src;
          trk_txn_q[t]  <= alloc_req.txn;
        end else if (spare_fill && alloc_high[t]) begin
          trk_cls_q[t]  <= CLS_EVICT;
          trk_op_q[t]   <= OP_BACK_INV;
          trk_core_q[t] <= '0;
          trk_txn_q[t]  <= '0;
        end
        if ((dir_trk_bi_claim_d5 || walk_queue) && (spare_trk_q == TrkW'(t))) begin
          trk_line_q[t] <= dir_trk_bi_line_d5;
        end
        if (walk_queue && (spare_trk_q == TrkW'(t))) begin
          trk_op_q[t]   <= walk_queue_op;
          trk_core_q[t] <= walk_queue_core;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      trk_needs_compack[t] = (trk_cls_q[t] == CLS_CORE) &&
          ((trk_op_q[t] == OP_READ_SHARED) || (trk_op_q[t] == OP_READ_UNIQUE) ||
           (trk_op_q[t] == OP_AMO));
      trk_req_valid[t] = (trk_cls_q[t] == CLS_CORE);
    end
  end

  // back-invalidation spare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
      spare_trk_q   <= '0;
    end else if (spare_fill) begin
      spare_valid_q <= 1'b1;
      spare_trk_q   <= alloc_high_idx;
    end else if (dir_trk_bi_claim_d5 || walk_queue) begin
      spare_valid_q <= 1'b0;
    end
  end

  assign trk_dir_bi_avail = spare_valid_q;
  assign trk_dir_bi_htag  = {trk_gen_q[spare_trk_q], spare_trk_q};

  // class usage counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_core_q <= '0;
      used_io_q <= '0;
      used_evict_q <= '0;
      free_count_q <= QuotaW'(NumTrk);
    end else begin
      used_core_q <= used_core_q + QuotaW'(pick_core) -
          QuotaW'(lock_rel_valid && (trk_cls_q[lock_rel_trk] == CLS_CORE)) -
          QuotaW'(lock_move_valid && (trk_cls_q[lock_move_trk] == CLS_CORE));
      used_io_q <= used_io_q + QuotaW'(pick_io) -
          QuotaW'(lock_rel_valid && (trk_cls_q[lock_rel_trk] == CLS_IO)) -
          QuotaW'(lock_move_valid && (trk_cls_q[lock_move_trk] == CLS_IO));
      used_evict_q <= used_evict_q + QuotaW'(pick_evict) + QuotaW'(spare_fill) -
          QuotaW'(lock_rel_valid && (trk_cls_q[lock_rel_trk] == CLS_EVICT)) -
          QuotaW'(lock_move_valid && (trk_cls_q[lock_move_trk] == CLS_EVICT));
      free_count_q <= free_count_q - QuotaW'(alloc_now) - QuotaW'(spare_fill) +
          QuotaW'(lock_rel_valid) + QuotaW'(lock_move_valid);
    end
  end

  // control block status
  assign trk_ctrl_usage.core  = used_core_q;
  assign trk_ctrl_usage.io    = used_io_q;
  assign trk_ctrl_usage.evict = used_evict_q;

  lhn_trk_busy u_busy (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pool_busy_valid        (trk_valid_q),
      .pool_busy_gen          (trk_gen_q),
      .pool_busy_req_valid    (trk_req_valid),
      .pool_busy_core         (trk_core_q),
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

  lhn_trk_lock u_lock (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pool_lock_valid         (trk_valid_q),
      .pool_lock_gen           (trk_gen_q),
      .pool_lock_line          (trk_line_q),
      .pool_lock_alloc         (trk_alloc),
      .state_lock_finished     (state_finished),
      .state_lock_active       (state_active),
      .pool_lock_needs_compack (trk_needs_compack),
      .state_lock_bdone_pend   (state_bdone_pend),
      .pool_lock_issue_valid_d1(trk_dir_issue_valid_d1 || trk_dir_pass_valid_d1),
      .pool_lock_issue_trk_d1  (trk_dir_issue_d1.trk),
      .pool_lock_issue_line_d1 (trk_dir_issue_d1.line),
      .pool_lock_issue_owned_d1(trk_dir_issue_d1.lock_owned),
      .trk_dir_locked_ways_d2  (trk_dir_locked_ways_d2),
      .trk_dir_held_ways_d2    (trk_dir_held_ways_d2),
      .trk_dir_held_tags_d2    (trk_dir_held_tags_d2),
      .pool_lock_op_valid_d5   (op_valid_d5_q),
      .pool_lock_op_trk_d5     (op_trk_d5_q),
      .pool_lock_op_owned_d5   (op_owned_d5_q),
      .pool_lock_op_notice_d5  (op_notice_d5_q),
      .dir_trk_hazard_d5       (dir_trk_hazard_d5),
      .trk_dir_lock_held_d5    (trk_dir_lock_held_d5),
      .dir_trk_bi_claim_d5     (dir_trk_bi_claim_d5),
      .pool_lock_bi_trk_d5     (spare_trk_q),
      .lock_notice_head_d4     (notice_head_d4),
      .lock_notice_leave       (notice_leave),
      .notice_lock_ok_d5       (notice_ok_d5),
      .notice_lock_resolve_d5  (notice_resolve_d5),
      .notice_lock_judged_d5   (notice_judged_d5),
      .lock_pool_replay_d5     (lock_replay_d5),
      .lock_state_notice_d5    (lock_notice_d5),
      .lock_state_resolve_d5   (lock_resolve_d5),
      .dir_trk_way_set_d5      (dir_trk_way_set_d5),
      .dir_trk_way_d5          (dir_trk_way_d5),
      .dir_trk_way_line_d5     (dir_trk_way_line_d5),
      .rsp_trk_compack_valid   (rsp_trk_compack_valid),
      .rsp_trk_compack_htag    (rsp_trk_compack_htag),
      .snp_trk_bdone_valid     (snp_trk_bdone_valid),
      .snp_trk_bdone_htag      (snp_trk_bdone_htag),
      .lock_pool_head          (lock_head),
      .lock_pool_waiting       (lock_waiting),
      .lock_pool_wake          (lock_wake),
      .lock_pool_block         (lock_block),
      .lock_pool_rel_valid     (lock_rel_valid),
      .lock_pool_rel_trk       (lock_rel_trk),
      .lock_pool_move_valid    (lock_move_valid),
      .lock_pool_move_trk      (lock_move_trk),
      .lock_pool_free          (lock_free),
      .lock_pool_cmp_rel_valid (lock_cmp_rel_valid),
      .lock_pool_cmp_rel_htag  (lock_cmp_rel_htag)
  );

  lhn_trk_walk u_walk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_trk_quota          (ctrl_trk_quota),
      .pool_walk_used_evict    (used_evict_q),
      .pool_walk_issue_valid_d1(trk_dir_issue_valid_d1 || trk_dir_pass_valid_d1),
      .pool_walk_pass_valid_d1 (trk_dir_pass_valid_d1),
      .pool_walk_issue_d1      (trk_dir_issue_d1),
      .pool_walk_line          (trk_line_q),
      .pool_walk_gen           (trk_gen_q),
      .pool_walk_spare_trk     (spare_trk_q),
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
      notice_chained[t] = lock_waiting[t] && is_notice(trk_op_q[t]);
    end
  end

  lhn_trk_state u_state (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pool_state_alloc          (trk_alloc),
      .lock_state_free           (lock_free),
      .pool_state_gen            (trk_gen_q),
      .pool_state_line           (trk_line_q),
      .pool_state_core           (trk_core_q),
      .pool_state_txn            (trk_txn_q),
      .pool_state_notice_chained (notice_chained),
      .state_lock_finished       (state_finished),
      .state_lock_active         (state_active),
      .state_lock_bdone_pend     (state_bdone_pend),
      .dir_trk_disp_valid_d5     (dir_trk_disp_valid_d6),
      .dir_trk_disp_d5           (dir_trk_disp_d6),
      .dir_trk_bi_valid_d5       (dir_trk_bi_valid_d6),
      .dir_trk_bi_d5             (dir_trk_bi_d6),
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
      .lock_state_notice_d4      (lock_notice_d5),
      .lock_state_resolve_d4     (lock_resolve_d5),
      .pool_state_op_trk_d4      (op_trk_d5_q),
      .notice_state_claim_fire   (claim_fire),
      .notice_state_claim_trk    (claim_trk),
      .notice_state_claim_arrive (claim_arrive),
      .notice_state_claim_dec    (claim_dec),
      .notice_state_claim_pull   (claim_pull),
      .notice_state_res_trk_d4   (res_trk_d5),
      .notice_state_res_arrive_d4(res_arrive_d5),
      .notice_state_res_dec_d4   (res_dec_d5),
      .notice_state_res_pull_d4  (res_pull_d5),
      .notice_state_res_park_d4  (res_park_d5),
      .notice_state_res_answer_d4(res_answer_d5),
      .notice_state_res_htag_d4  (res_htag_d5),
      .notice_state_res_slot_d4  (res_slot_d5),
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
      .pool_home_op           (trk_op_q),
      .pool_home_io_take      (pick_io),
      .pool_home_io_req       (io_trk_req),
      .home_pool_slot_valid   (home_slot_valid),
      .home_pool_slot         (home_slot),
      .home_pool_full         (home_full),
      .home_pool_io_tag       (home_io_tag),
      .dir_trk_disp_valid_d5  (dir_trk_disp_valid_d6),
      .dir_trk_disp_d5        (dir_trk_disp_d6),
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
      .pool_notice_line          (trk_line_q),
      .pool_notice_gen           (trk_gen_q),
      .pool_notice_req_valid     (trk_req_valid),
      .pool_notice_req           (trk_core_q),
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
      .pool_notice_take_valid    (pick_evict),
      .pool_notice_take_core     (ing_trk_evict_req.src),
      .notice_pool_busy_valid    (notice_busy_valid),
      .notice_pool_busy_core     (notice_busy_core),
      .lock_notice_head_d3       (notice_head_d4),
      .pool_notice_op_d3         (op_notice_d4_q && !op_owned_d4_q),
      .pool_notice_core_d3       (op_core_d4_q),
      .pool_notice_wb_d3         (op_wb_d4_q),
      .lock_notice_leave         (notice_leave),
      .notice_lock_ok_d4         (notice_ok_d5),
      .notice_lock_resolve_d4    (notice_resolve_d5),
      .notice_lock_judged_d4     (notice_judged_d5),
      .notice_state_claim_fire   (claim_fire),
      .notice_state_claim_trk    (claim_trk),
      .notice_state_claim_arrive (claim_arrive),
      .notice_state_claim_dec    (claim_dec),
      .notice_state_claim_pull   (claim_pull),
      .notice_state_res_trk_d4   (res_trk_d5),
      .notice_state_res_arrive_d4(res_arrive_d5),
      .notice_state_res_dec_d4   (res_dec_d5),
      .notice_state_res_pull_d4  (res_pull_d5),
      .notice_state_res_park_d4  (res_park_d5),
      .notice_state_res_answer_d4(res_answer_d5),
      .notice_state_res_htag_d4  (res_htag_d5),
      .notice_state_res_slot_d4  (res_slot_d5),
      .notice_state_hold         (notice_hold)
  );

endmodule
