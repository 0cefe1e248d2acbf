module lhn_dir_disp
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // d5 operation, the line of its issue carried to the trackers as its set only
    input logic         valid_d5,
    input logic         pass_d5,
    input logic         hazard_d5,
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_resolve_t resolve_d5,
    /* verilator lint_on UNUSEDSIGNAL */

    // lock result and resources
    input logic                  trk_dir_lock_held_d5,
    input logic [   DirWays-1:0] ctrl_dir_retired_ways,
    input logic                  trk_dir_bi_avail,
    input logic [     HtagW-1:0] trk_dir_bi_htag,
    input logic                  trk_dir_walk_room,
    input logic [NumClasses-1:0] mem_dir_wdb_avail,
    input logic [      WdbW-1:0] mem_dir_wdb_slot,

    // d5 row write and victim start
    output logic active_d5,
    output logic write_d5,
    output logic way_write_d5,
    output logic way_clear_d5,

    // d5 to the trackers
    output logic            dir_trk_hazard_d5,
    output logic            dir_trk_bi_claim_d5,
    output logic            dir_trk_bi_queue_d5,
    output logic [ LaW-1:0] dir_trk_bi_line_d5,
    output logic [WayW-1:0] dir_trk_bi_way_d5,
    output logic [SetW-1:0] dir_trk_way_set_d5,
    output logic [WayW-1:0] dir_trk_way_d5,
    output logic            dir_trk_way_line_d5,

    // walk pass results
    output logic            dir_bi_walk_valid_d5,
    output logic            dir_bi_walk_replay_d5,
    output logic [SetW-1:0] dir_bi_walk_set_d5,
    output logic [  WayW:0] dir_bi_walk_left_d5,

    // d6 dispositions
    output logic          dir_trk_disp_valid_d6,
    output dir_trk_disp_t dir_trk_disp_d6,
    output logic          dir_trk_bi_valid_d6,
    output dir_trk_disp_t dir_trk_bi_d6,

    // d6 dispatch
    output logic         dir_snp_valid_d6,
    output snp_disp_t    dir_snp_disp_d6,
    output logic         dir_bi_valid_d6,
    output snp_disp_t    dir_bi_snp_d6,
    output logic         dir_mem_rd_valid_d6,
    output mem_rd_disp_t dir_mem_rd_d6,
    output logic         dir_mem_wdb_take_d6,
    output cls_e         dir_mem_wdb_take_cls_d6
);

  // d5
  logic                                   need_slot_d5;
  logic                                   op_take_d5;
  cls_e                                   slot_cls_d5;
  logic                                   slot_free_d5;
  logic          [   WdbW-1:0]            slot_d5;
  logic                                   resource_wait_d5;
  logic                                   two_slots_d5;
  logic                                   victim_first_d5;
  logic                                   resource_replay_d5;
  disp_e                                  disp_d5;
  logic                                   pass_ok_d5;
  logic                                   pass_slot_d5;
  logic                                   pass_start_d5;
  logic                                   pass_claim_d5;
  logic                                   pass_queue_d5;
  logic                                   take_d5;
  logic                                   bi_claim_d5;

  // d6
  logic                                   valid_d6;
  logic                                   pass_d6;
  logic                                   active_d6;
  disp_e                                  disp_d6;
  logic          [   TrkW-1:0]            trk_d6;
  logic                                   slot_valid_d6;
  logic          [   SetW-1:0]            set_d6;
  logic          [   WayW-1:0]            way_d6;
  logic                                   snp_valid_d6;
  snp_disp_t                              snp_d6;
  mem_rd_disp_t                           mem_rd_d6;
  dir_trk_disp_t                          op_disp_d6;
  logic                                   take_d6;
  cls_e                                   take_cls_d6;
  logic                                   bi_d6;
  logic          [   WayW-1:0]            victim_way_d6;
  logic          [    LaW-1:0]            victim_line_d6;
  dir_shr_t                               victim_shr_d6;
  logic                                   victim_slot_d6;
  logic          [   WdbW-1:0]            slot_d6;
  logic          [  HtagW-1:0]            bi_htag_d6;
  dir_issue_t                             victim_issue_d6;
  logic                                   victim_entry_write_d6;
  logic                                   victim_entry_keep_d6;
  logic                                   victim_alloc_d6;
  dir_shr_t                               victim_shr_next_d6;
  logic                                   victim_snp_valid_d6;
  snp_disp_t                              victim_snp_d6;
  logic                                   victim_mem_read_d6;
  logic                                   victim_mem_defer_d6;
  mem_rd_disp_t                           victim_mem_rd_d6;
  logic          [   AckW-1:0]            victim_acks_d6;
  logic                                   victim_need_slot_d6;
  ans_e                                   victim_answer_d6;
  grant_e                                 victim_state_d6;
  logic                                   victim_comp_follows_d6;
  bcast_e                                 victim_bcast_d6;
  logic                                   victim_owner_valid_d6;
  logic          [  CoreW-1:0]            victim_owner_d6;
  logic          [NumPtrs-1:0]            victim_inv_valid_d6;
  logic          [NumPtrs-1:0][CoreW-1:0] victim_inv_core_d6;

  assign need_slot_d5 = resolve_d5.op_disp.data_capture;

  // The slot offered in d5 is the one taken in d6, so a slot that the d6
  // operation takes in this cycle is not free for the d5 operation.
  // a victim's dirty data lands in an eviction-class line
  assign op_take_d5 = need_slot_d5 && !resolve_d5.issue.slot_valid;
  assign slot_cls_d5 = (resolve_d5.victim_slot || pass_d5) ? CLS_EVICT : resolve_d5.issue.cls;
  assign slot_free_d5 = mem_dir_wdb_avail[slot_cls_d5] && !take_d6;

  // an i/o write brings its own slot, every other operation takes the one offered
  assign slot_d5 = (resolve_d5.issue.slot_valid && !pass_d5) ? resolve_d5.issue.slot :
      mem_dir_wdb_slot;

  // d5 lock result and disposition
  assign resource_wait_d5 = (resolve_d5.alloc && (!resolve_d5.victim_found ||
                                                  ctrl_dir_retired_ways[resolve_d5.victim_way])) ||
                            (resolve_d5.needs_bi && !trk_dir_bi_avail) ||
                            ((op_take_d5 || resolve_d5.victim_slot) && !slot_free_d5);
  assign two_slots_d5 = need_slot_d5 && resolve_d5.victim_slot;
  assign resource_replay_d5 = resource_wait_d5 || two_slots_d5;

  // A miss that needs a slot of its own and one for its victim's owner cannot take both
  // from the one offer. Its victim is then claimed with the offered slot and written
  // invalid, and the miss is replayed, to allocate the freed way without a victim.
  assign victim_first_d5 = valid_d5 && !pass_d5 && !hazard_d5 && !trk_dir_lock_held_d5 &&
      !resource_wait_d5 && two_slots_d5;

  always_comb begin
    if (hazard_d5) begin
      disp_d5 = DISP_REPLAY;
    end else if (trk_dir_lock_held_d5) begin
      disp_d5 = DISP_CHAINED;
    end else if (resource_replay_d5) begin
      disp_d5 = DISP_REPLAY;
    end else begin
      disp_d5 = DISP_ACTIVE;
    end
  end

  assign active_d5 = valid_d5 && !pass_d5 && (disp_d5 == DISP_ACTIVE);

  // A pass starts at most one back-invalidation, on the one spare tracker. An unlocked way
  // is claimed and invalidated as a conflict victim is, and a locked way gets the tracker
  // queued behind its line, because the holder may keep the line for a long time.
  assign pass_ok_d5 = valid_d5 && pass_d5 && !hazard_d5;
  assign pass_slot_d5 = !resolve_d5.pass_locked && resolve_d5.victim_owner;
  assign pass_start_d5 = pass_ok_d5 && resolve_d5.pass_found && trk_dir_bi_avail &&
      trk_dir_walk_room && !(pass_slot_d5 && !slot_free_d5);
  assign pass_claim_d5 = pass_start_d5 && !resolve_d5.pass_locked;
  assign pass_queue_d5 = pass_start_d5 && resolve_d5.pass_locked;

  // the way of the pass takes the new entry
  assign way_write_d5 = pass_d5 ? pass_claim_d5 : resolve_d5.op_way_write;
  assign way_clear_d5 = victim_first_d5;
  assign write_d5 = ((active_d5 || pass_ok_d5) && resolve_d5.row_write) || pass_claim_d5 ||
      victim_first_d5;
  assign take_d5 = (active_d5 && (op_take_d5 || resolve_d5.victim_slot)) ||
      (pass_claim_d5 && pass_slot_d5) || victim_first_d5;
  assign bi_claim_d5 = (active_d5 && resolve_d5.needs_bi) || pass_claim_d5 || victim_first_d5;

  assign dir_trk_hazard_d5 = valid_d5 && hazard_d5;
  assign dir_trk_bi_claim_d5 = bi_claim_d5;
  assign dir_trk_bi_queue_d5 = pass_queue_d5;
  assign dir_trk_bi_line_d5 = resolve_d5.victim_line;
  assign dir_trk_bi_way_d5 = resolve_d5.pass_way;

  // the recorded way holds the line, or is invalid, after this pass
  assign dir_trk_way_set_d5 = resolve_d5.set;
  assign dir_trk_way_d5 = resolve_d5.way;
  assign dir_trk_way_line_d5 = valid_d5 && !pass_d5 && !hazard_d5 &&
      (resolve_d5.hit_any || (active_d5 && resolve_d5.alloc));

  // pass results to the back-invalidation engine
  assign dir_bi_walk_valid_d5 = valid_d5 && pass_d5;
  assign dir_bi_walk_replay_d5 = hazard_d5;
  assign dir_bi_walk_set_d5 = resolve_d5.set;
  assign dir_bi_walk_left_d5 = resolve_d5.pass_left - (WayW + 1)'(pass_start_d5);

  // d5 to d6
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d6 <= 1'b0;
      pass_d6 <= 1'b0;
      active_d6 <= 1'b0;
      take_d6 <= 1'b0;
      take_cls_d6 <= CLS_CORE;
      bi_d6 <= 1'b0;
      disp_d6 <= DISP_REPLAY;
    end else begin
      valid_d6 <= valid_d5;
      pass_d6 <= pass_d5;
      active_d6 <= active_d5;
      take_d6 <= take_d5;
      take_cls_d6 <= slot_cls_d5;
      bi_d6 <= bi_claim_d5;
      if (valid_d5) begin
        disp_d6 <= disp_d5;
      end
    end
  end

  // the d6 fields are loaded for every operation, and the d6 flags above qualify them
  always_ff @(posedge clk) begin
    if (valid_d5) begin
      trk_d6 <= resolve_d5.issue.trk;
      slot_valid_d6 <= resolve_d5.issue.slot_valid;
      set_d6 <= resolve_d5.set;
      way_d6 <= resolve_d5.way;
      slot_d6 <= slot_d5;
    end
    if (valid_d5 && !hazard_d5) begin
      snp_valid_d6 <= resolve_d5.snp_valid;
      snp_d6 <= resolve_d5.snp;
      mem_rd_d6 <= resolve_d5.mem_rd;
      op_disp_d6 <= resolve_d5.op_disp;
      victim_way_d6 <= pass_d5 ? resolve_d5.pass_way : resolve_d5.victim_way;
      victim_line_d6 <= resolve_d5.victim_line;
      victim_shr_d6 <= resolve_d5.victim_shr;
      victim_slot_d6 <= pass_d5 ? pass_slot_d5 : resolve_d5.victim_slot;
      bi_htag_d6 <= trk_dir_bi_htag;
    end
  end

  // d6 sharer encoding of the victim
  always_comb begin
    victim_issue_d6 = '0;
    victim_issue_d6.trk = bi_htag_d6[TrkW-1:0];
    victim_issue_d6.gen = bi_htag_d6[TrkW];
    victim_issue_d6.cls = CLS_EVICT;
    victim_issue_d6.op = OP_BACK_INV;
    victim_issue_d6.line = victim_line_d6;
    victim_issue_d6.lock_owned = 1'b1;
  end

  lhn_sharer_enc u_enc_victim (
      .issue       (victim_issue_d6),
      .hit         (1'b1),
      .shr         (victim_shr_d6),
      .unknown_tag (1'b0),
      .slot        (slot_d6),
      .entry_write (victim_entry_write_d6),
      .entry_keep  (victim_entry_keep_d6),
      .alloc       (victim_alloc_d6),
      .shr_next    (victim_shr_next_d6),
      .snp_valid   (victim_snp_valid_d6),
      .snp         (victim_snp_d6),
      .mem_read    (victim_mem_read_d6),
      .mem_defer   (victim_mem_defer_d6),
      .mem_rd      (victim_mem_rd_d6),
      .acks        (victim_acks_d6),
      .need_slot   (victim_need_slot_d6),
      .answer      (victim_answer_d6),
      .state       (victim_state_d6),
      .comp_follows(victim_comp_follows_d6),
      .bcast       (victim_bcast_d6),
      .owner_valid (victim_owner_valid_d6),
      .owner       (victim_owner_d6),
      .inv_valid   (victim_inv_valid_d6),
      .inv_core    (victim_inv_core_d6)
  );

  // The victim's entry is overwritten by the allocation, and the checker
  // compares its slot need with the d4 prediction.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_victim_d6;
  assign unused_victim_d6 = ^{victim_entry_write_d6, victim_entry_keep_d6, victim_alloc_d6,
                              victim_shr_next_d6, victim_mem_read_d6, victim_mem_rd_d6,
                              victim_need_slot_d6};
  /* verilator lint_on UNUSEDSIGNAL */

  // d6 dispositions
  always_comb begin
    dir_trk_disp_d6 = '0;
    if (active_d6) begin
      dir_trk_disp_d6 = op_disp_d6;
      dir_trk_disp_d6.slot = (op_disp_d6.data_capture || slot_valid_d6) ? slot_d6 : '0;
    end
    dir_trk_disp_d6.trk  = trk_d6;
    dir_trk_disp_d6.disp = disp_d6;
    dir_trk_disp_d6.set  = set_d6;
    dir_trk_disp_d6.way  = way_d6;
  end

  assign dir_trk_disp_valid_d6 = valid_d6 && !pass_d6;

  always_comb begin
    dir_trk_bi_d6 = '0;
    dir_trk_bi_d6.trk = bi_htag_d6[TrkW-1:0];
    dir_trk_bi_d6.disp = DISP_ACTIVE;
    dir_trk_bi_d6.set = set_d6;
    dir_trk_bi_d6.way = victim_way_d6;
    dir_trk_bi_d6.acks = victim_acks_d6;
    dir_trk_bi_d6.data_capture = victim_slot_d6;
    dir_trk_bi_d6.slot = victim_slot_d6 ? slot_d6 : '0;
    dir_trk_bi_d6.answer = victim_answer_d6;
    dir_trk_bi_d6.state = victim_state_d6;
    dir_trk_bi_d6.comp_follows = victim_comp_follows_d6;
    dir_trk_bi_d6.bcast = victim_bcast_d6;
    dir_trk_bi_d6.mem_defer = victim_mem_defer_d6;
    dir_trk_bi_d6.owner_valid = victim_owner_valid_d6;
    dir_trk_bi_d6.owner = victim_owner_d6;
    dir_trk_bi_d6.inv_valid = victim_inv_valid_d6;
    dir_trk_bi_d6.inv_core = victim_inv_core_d6;
  end

  assign dir_trk_bi_valid_d6 = bi_d6;

  // d6 dispatch, the slot offered in d5 is the one taken in d6
  always_comb begin
    dir_snp_disp_d6 = snp_d6;
    dir_snp_disp_d6.slot = slot_d6;
    dir_bi_snp_d6 = victim_snp_d6;
    if (victim_slot_d6) begin
      dir_bi_snp_d6.slot = slot_d6;
    end
  end

  assign dir_snp_valid_d6 = active_d6 && snp_valid_d6;
  assign dir_bi_valid_d6 = bi_d6 && victim_snp_valid_d6;
  assign dir_mem_rd_valid_d6 = active_d6 && op_disp_d6.mem_read;
  assign dir_mem_rd_d6 = mem_rd_d6;
  assign dir_mem_wdb_take_d6 = take_d6;
  assign dir_mem_wdb_take_cls_d6 = take_cls_d6;

endmodule
