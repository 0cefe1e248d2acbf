// only the tracker number and disposition fields of the structs are checked
/* verilator lint_off UNUSEDSIGNAL */
// assertions sample rst_n in disable iff while the design resets with it
/* verilator lint_off SYNCASYNCNET */
module lhn_dir_pipe_chk
  import lhn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           trk_dir_issue_valid_d1,
    input dir_issue_t                     trk_dir_issue_d1,
    input logic          [NumClasses-1:0] mem_dir_wdb_avail,
    input cls_e                           dir_mem_wdb_take_cls_d6,
    input dir_shr_t                       hit_shr_d4,
    input logic                           post_valid_d5,
    input dir_entry_t                     entry_d5,
    input logic                           bi_d6,
    input logic                           victim_slot_d6,
    input logic                           victim_need_slot_d6,
    input logic                           victim_mem_read_d6,
    input dir_shr_t                       victim_shr_d6,
    input logic                           dir_trk_disp_valid_d6,
    input dir_trk_disp_t                  dir_trk_disp_d6,
    input logic                           dir_trk_bi_valid_d6,
    input dir_trk_disp_t                  dir_trk_bi_d6,
    input logic                           dir_snp_valid_d6,
    input snp_disp_t                      dir_snp_disp_d6,
    input logic                           dir_bi_valid_d6,
    input snp_disp_t                      dir_bi_snp_d6,
    input logic                           dir_mem_rd_valid_d6,
    input logic                           dir_mem_wdb_take_d6,
    input dir_row_t                       post_data_d5,
    input logic          [  DirBanks-1:0] bank_post_valid,
    input logic          [  DirBanks-1:0] bank_slot_valid,
    input logic          [  DirBanks-1:0] bank_slot_drain,
    input logic          [  DirBanks-1:0] bank_lookup_valid,
    input logic                           dir_ctrl_inject_done,
    input logic                           dir_ctrl_ecc_valid,
    input logic                           valid_d5,
    input logic                           pass_d5,
    input logic                           hazard_d5,
    input logic                           lock_held_d5,
    input dir_resolve_t                   resolve_d5,
    input logic          [   DirWays-1:0] retired_ways,
    input logic                           bi_avail,
    input logic                           active_d5,
    input logic                           victim_first_d5,
    input logic                           bi_claim_d5,
    input logic                           way_clear_d5,
    input logic                           way_write_d5,
    input logic                           write_d5
);

  // one user of a bank port per cycle, and no posted write lost
  for (genvar bank = 0; bank < DirBanks; bank++) begin : g_bank
    a_slot_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_post_valid[bank] |-> (!bank_slot_valid[bank] || bank_slot_drain[bank]));

    a_port_one_user :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_lookup_valid[bank] && bank_slot_drain[bank]));
  end

  // a miss replayed behind its victim dispatches the victim alone
  logic victim_first_d6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_first_d6 <= 1'b0;
    end else begin
      victim_first_d6 <= victim_first_d5;
    end
  end

  a_victim_first_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    victim_first_d6 |->
      (dir_trk_disp_valid_d6 && (dir_trk_disp_d6.disp == DISP_REPLAY) && dir_trk_bi_valid_d6 &&
       dir_trk_bi_d6.data_capture && dir_mem_wdb_take_d6 &&
       (dir_mem_wdb_take_cls_d6 == CLS_EVICT) && !dir_snp_valid_d6 && !dir_mem_rd_valid_d6));

  a_victim_first_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    victim_first_d5 |-> (bi_claim_d5 && write_d5 && way_write_d5 && way_clear_d5));

  // A replay waits only on a resource that a later cycle can free. An operation whose lock,
  // victim, tracker and first slot are all offered becomes active or claims its victim.
  logic offered_d5;
  cls_e offer_cls_d5;

  assign offer_cls_d5 = resolve_d5.victim_slot ? CLS_EVICT : resolve_d5.issue.cls;
  assign offered_d5 = !(resolve_d5.alloc && (!resolve_d5.victim_found ||
                                             retired_ways[resolve_d5.victim_way])) &&
      !(resolve_d5.needs_bi && !bi_avail) &&
      (!(resolve_d5.victim_slot || (resolve_d5.op_disp.data_capture &&
                                    !resolve_d5.issue.slot_valid)) ||
       (mem_dir_wdb_avail[offer_cls_d5] && !dir_mem_wdb_take_d6));

  a_replay_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_d5 && !pass_d5 && !hazard_d5 && !lock_held_d5 && offered_d5) |->
      (active_d5 || bi_claim_d5));

  a_replay_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
        (dir_trk_disp_valid_d6 && (dir_trk_disp_d6.disp != DISP_ACTIVE) && !victim_first_d6) |->
      (!$past(
      post_valid_d5
  ) && !dir_snp_valid_d6 && !dir_bi_valid_d6 && !dir_trk_bi_valid_d6 && !dir_mem_rd_valid_d6 &&
      !dir_mem_wdb_take_d6));

  a_disp_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
        trk_dir_issue_valid_d1 |-> ##5 (dir_trk_disp_valid_d6 &&
      (dir_trk_disp_d6.trk == $past(
      trk_dir_issue_d1.trk, 5
  ))));

  a_disp_has_issue :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_disp_valid_d6 |-> $past(
      trk_dir_issue_valid_d1, 5
  ));

  // a d6 take uses the line offered to its class in d5
  logic [NumClasses-1:0] avail_q;

  always_ff @(posedge clk) avail_q <= mem_dir_wdb_avail;

  a_take_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
        dir_mem_wdb_take_d6 |-> avail_q[dir_mem_wdb_take_cls_d6]);

  a_victim_slot_predicted :
  assert property (@(posedge clk) disable iff (!rst_n)
        bi_d6 |-> ((victim_need_slot_d6 == victim_slot_d6) && !victim_mem_read_d6));

  // broadcast dispositions
  logic          op_active_d6;
  dir_shr_t      op_shr_d5;
  dir_shr_t      op_shr_d6;
  dir_trk_disp_t op_disp_d6;

  assign op_active_d6 = dir_trk_disp_valid_d6 && (dir_trk_disp_d6.disp == DISP_ACTIVE);
  assign op_disp_d6   = dir_trk_disp_d6;

  always_ff @(posedge clk) begin
    op_shr_d5 <= hit_shr_d4;
    op_shr_d6 <= op_shr_d5;
  end

  for (genvar kind = 0; kind < 2; kind++) begin : g_kind
    logic          active;
    dir_trk_disp_t disp;
    dir_shr_t      shr;

    assign active = (kind == 0) ? op_active_d6 : dir_trk_bi_valid_d6;
    assign disp   = (kind == 0) ? op_disp_d6 : dir_trk_bi_d6;
    assign shr    = (kind == 0) ? op_shr_d6 : victim_shr_d6;

    a_counted_acks :
    assert property (@(posedge clk) disable iff (!rst_n)
      (active && (disp.bcast == BC_COUNTED)) |->
        (disp.acks == AckW'(shr.count) + AckW'(1) + AckW'($countones(
        disp.inv_valid
    ))));

    a_counted_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      (active && (disp.bcast == BC_COUNTED)) |->
        ((shr.mode == MODE_COUNTED) && (disp.owner_valid == (shr.state != DST_S)) &&
         (!disp.owner_valid || (disp.owner == shr.ptr[0]))));

    a_counted_named_owner_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      (active && (disp.bcast == BC_COUNTED)) |->
        ((disp.inv_valid[NumPtrs-1:1] == '0) &&
         (!disp.inv_valid[0] || (disp.owner_valid && (disp.inv_core[0] == disp.owner)))));

    a_full_no_named :
    assert property (@(posedge clk) disable iff (!rst_n)
      (active && (disp.bcast == BC_FULL)) |->
        ((disp.acks == '0) && (disp.inv_valid == '0) && !disp.owner_valid &&
         disp.data_capture));

    a_owner_only_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      (active && disp.owner_valid) |-> (disp.bcast == BC_COUNTED));

    a_defer_no_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      (active && disp.mem_defer) |-> !disp.mem_read);

    for (genvar ptr = 0; ptr < NumPtrs; ptr++) begin : g_ptr
      a_inv_core_named :
      assert property (@(posedge clk) disable iff (!rst_n)
        (active && disp.inv_valid[ptr]) |->
          ((disp.inv_core[ptr] == shr.ptr[ptr]) && (shr.mode == MODE_POINTER ||
                                                     shr.mode == MODE_COUNTED)));
    end
  end

  a_bi_no_defer :
  assert property (@(posedge clk) disable iff (!rst_n)
        dir_trk_bi_valid_d6 |-> !dir_trk_bi_d6.mem_defer);

  // snoop dispatches agree with their dispositions
  a_snp_bcast_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
        op_active_d6 |-> ((op_disp_d6.bcast != BC_NONE) ? (dir_snp_valid_d6 &&
      (dir_snp_disp_d6.bcast == op_disp_d6.bcast)) : (!dir_snp_valid_d6 ||
      (dir_snp_disp_d6.bcast == BC_NONE))));

  a_bi_snp_bcast_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
        dir_trk_bi_valid_d6 |-> ((dir_trk_bi_d6.bcast != BC_NONE) ? (dir_bi_valid_d6 &&
      (dir_bi_snp_d6.bcast == dir_trk_bi_d6.bcast)) : (!dir_bi_valid_d6 ||
      (dir_bi_snp_d6.bcast == BC_NONE))));

  for (genvar kind = 0; kind < 2; kind++) begin : g_snp
    logic          valid;
    snp_disp_t     snp;
    dir_trk_disp_t disp;

    assign valid = (kind == 0) ? dir_snp_valid_d6 : dir_bi_valid_d6;
    assign snp   = (kind == 0) ? dir_snp_disp_d6 : dir_bi_snp_d6;
    assign disp  = (kind == 0) ? op_disp_d6 : dir_trk_bi_d6;

    a_counted_excludes_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      (valid && (snp.bcast == BC_COUNTED)) |->
        ((snp.bcast_excl_valid == disp.owner_valid) &&
         (!snp.bcast_excl_valid || (snp.bcast_excl == disp.owner)) &&
         (!snp.fwd_valid || (snp.bcast_excl_valid && (snp.fwd_core == snp.bcast_excl)))));

    a_full_whole_domain :
    assert property (@(posedge clk) disable iff (!rst_n)
      (valid && (snp.bcast == BC_FULL)) |-> (!snp.bcast_excl_valid && !snp.fwd_valid));

    a_bcast_no_multicast :
    assert property (@(posedge clk) disable iff (!rst_n)
      (valid && (snp.bcast != BC_NONE)) |-> (snp.inv_mask == '0));
  end

  // counted entries keep only the owner pointer
  a_counted_entry_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    (post_valid_d5 && entry_d5.tag.valid && (entry_d5.shr.mode == MODE_COUNTED)) |->
      ((entry_d5.shr.ptr[NumPtrs-1:1] == '0) &&
       ((entry_d5.shr.state != DST_S) || (entry_d5.shr.ptr[0] == '0))));


  // every codeword written is clean, except where injection changed it
  logic [DirWays-1:0] written_clean;

  for (genvar way = 0; way < DirWays; way++) begin : g_written
    dir_code_t                 code;
    logic      [TagCheckW-1:0] tag_check;
    logic      [ShrCheckW-1:0] shr_check;

    assign code = post_data_d5[way];

    lhn_secded_enc #(
        .DataW (TagDataW),
        .CheckW(TagCheckW)
    ) u_tag_enc (
        .data (code.tag_word.data),
        .check(tag_check)
    );

    lhn_secded_enc #(
        .DataW (ShrDataW),
        .CheckW(ShrCheckW)
    ) u_shr_enc (
        .data (code.shr_word.data),
        .check(shr_check)
    );

    assign written_clean[way] = (tag_check == code.tag_word.check) &&
        (shr_check == code.shr_word.check);
  end

  a_row_written_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    (post_valid_d5 && !dir_ctrl_inject_done) |-> (written_clean == '1));

  a_inject_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) dir_ctrl_inject_done |-> post_valid_d5);

  a_report_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) dir_ctrl_ecc_valid |-> $past(post_valid_d5));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_dir_pipe lhn_dir_pipe_chk u_lhn_dir_pipe_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .trk_dir_issue_valid_d1 (trk_dir_issue_valid_d1),
    .trk_dir_issue_d1       (trk_dir_issue_d1),
    .mem_dir_wdb_avail      (mem_dir_wdb_avail),
    .dir_mem_wdb_take_cls_d6(dir_mem_wdb_take_cls_d6),
    .hit_shr_d4             (u_resolve.hit_shr_d4),
    .post_valid_d5          (post_valid_d5),
    .entry_d5               (u_row.entry_d5),
    .bi_d6                  (u_disp.bi_d6),
    .victim_slot_d6         (u_disp.victim_slot_d6),
    .victim_need_slot_d6    (u_disp.victim_need_slot_d6),
    .victim_mem_read_d6     (u_disp.victim_mem_read_d6),
    .victim_shr_d6          (u_disp.victim_shr_d6),
    .dir_trk_disp_valid_d6  (dir_trk_disp_valid_d6),
    .dir_trk_disp_d6        (dir_trk_disp_d6),
    .dir_trk_bi_valid_d6    (dir_trk_bi_valid_d6),
    .dir_trk_bi_d6          (dir_trk_bi_d6),
    .dir_snp_valid_d6       (dir_snp_valid_d6),
    .dir_snp_disp_d6        (dir_snp_disp_d6),
    .dir_bi_valid_d6        (dir_bi_valid_d6),
    .dir_bi_snp_d6          (dir_bi_snp_d6),
    .dir_mem_rd_valid_d6    (dir_mem_rd_valid_d6),
    .dir_mem_wdb_take_d6    (dir_mem_wdb_take_d6),
    .post_data_d5           (post_data_d5),
    .bank_post_valid        (bank_post_valid),
    .bank_slot_valid        (bank_slot_valid),
    .bank_slot_drain        (bank_slot_drain),
    .bank_lookup_valid      (bank_lookup_valid),
    .dir_ctrl_inject_done   (dir_ctrl_inject_done),
    .dir_ctrl_ecc_valid     (dir_ctrl_ecc_valid),
    .valid_d5               (valid_d5),
    .pass_d5                (pass_d5),
    .hazard_d5              (hazard_d5),
    .lock_held_d5           (trk_dir_lock_held_d5),
    .resolve_d5             (resolve_d5),
    .retired_ways           (ctrl_dir_retired_ways),
    .bi_avail               (trk_dir_bi_avail),
    .active_d5              (active_d5),
    .victim_first_d5        (u_disp.victim_first_d5),
    .bi_claim_d5            (dir_trk_bi_claim_d5),
    .way_clear_d5           (way_clear_d5),
    .way_write_d5           (way_write_d5),
    .write_d5               (write_d5)
);
