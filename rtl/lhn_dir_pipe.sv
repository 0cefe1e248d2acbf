module lhn_dir_pipe
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic               dir_init_done,
    input  logic [DirWays-1:0] ctrl_dir_retired_ways,

    // issue and lock from the trackers
    input logic                               trk_dir_issue_valid_d1,
    input dir_issue_t                         trk_dir_issue_d1,
    input logic       [DirWays-1:0]           trk_dir_locked_ways_d2,
    input logic       [DirWays-1:0]           trk_dir_held_ways_d2,
    input logic       [DirWays-1:0][TagW-1:0] trk_dir_held_tags_d2,
    input logic                               trk_dir_lock_held_d5,
    input logic                               trk_dir_bi_avail,
    input logic       [  HtagW-1:0]           trk_dir_bi_htag,

    // walk passes
    input logic               trk_dir_pass_valid_d1,
    input logic [DirWays-1:0] trk_dir_walk_ways_d2,
    input logic               trk_dir_walk_room,

    // write data buffer offer, availability per class share
    input logic [NumClasses-1:0] mem_dir_wdb_avail,
    input logic [      WdbW-1:0] mem_dir_wdb_slot,

    // d5 to the trackers
    output logic            dir_trk_hazard_d5,
    output logic            dir_trk_bi_claim_d5,
    output logic            dir_trk_bi_queue_d5,
    output logic [ LaW-1:0] dir_trk_bi_line_d5,
    output logic [WayW-1:0] dir_trk_bi_way_d5,
    output logic [SetW-1:0] dir_trk_way_set_d5,
    output logic [WayW-1:0] dir_trk_way_d5,
    output logic            dir_trk_way_line_d5,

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
    output cls_e         dir_mem_wdb_take_cls_d6,

    // walk pass results
    output logic            dir_bi_walk_valid_d5,
    output logic            dir_bi_walk_replay_d5,
    output logic [SetW-1:0] dir_bi_walk_set_d5,
    output logic [  WayW:0] dir_bi_walk_left_d5,

    // directory errors
    output logic        dir_ctrl_ecc_valid,
    output ecc_report_t dir_ctrl_ecc,
    input  logic        ctrl_dir_inject_valid,
    input  ecc_inject_t ctrl_dir_inject,
    output logic        dir_ctrl_inject_done
);

  localparam int unsigned HoldersW = CountW + 1;
  localparam logic [HoldersW-1:0] HoldersUnknown = HoldersW'(NumCores);
  localparam dir_shr_t UnknownShr = '{state: DST_S, mode: MODE_UNKNOWN, count: '0, ptr: '0};

  // held lines and errors, d2 and d3
  dir_tag_word_t [DirWays-1:0] held_word_d2;
  logic [DirWays-1:0] held_hit_d2;
  logic [DirWays-1:0] held_d3;
  dir_tag_word_t [DirWays-1:0] held_word_d3;
  logic [DirWays-1:0] held_hit_d3;
  logic [DirWays-1:0] tag_corr_d3;
  logic [DirWays-1:0] shr_corr_d3;
  logic [DirWays-1:0][TagCheckW-1:0] tag_syn_d3;
  logic [DirWays-1:0][ShrCheckW-1:0] shr_syn_d3;
  logic [DirWays-1:0] marker_d3;

  // error flags and markers, d4
  logic [DirWays-1:0] tag_corr_d4;
  logic [DirWays-1:0] shr_corr_d4;
  logic [DirWays-1:0][TagCheckW-1:0] tag_syn_d4;
  logic [DirWays-1:0][ShrCheckW-1:0] shr_syn_d4;
  logic [DirWays-1:0] marker_read_d4;
  logic [DirWays-1:0] marker_d4;
  dir_shr_t hit_row_shr_d4;
  logic marked_miss_d4;
  logic alloc_d4;
  logic entry_write_d4;
  logic load_d4;
  logic errors_d4;
  logic [DirWays-1:0] clear_d4;
  logic way_write_d4;
  logic row_write_d4;

  // victim weight: pointers, or counted sharers plus the owner, or every core
  function automatic logic [HoldersW-1:0] holders_of(input dir_mode_e mode, input dir_state_e state,
                                                     input logic [CountW-1:0] count);
    case (mode)
      MODE_POINTER: return HoldersW'(count);
      MODE_COUNTED: return HoldersW'(count) + HoldersW'(state != DST_S) + 1'b1;
      default:      return HoldersUnknown;
    endcase
  endfunction

  // directory clear
  logic                                       init_done_q;
  logic          [    RowW-1:0]               init_row_q;

  // d1
  logic                                       issue_valid_d1;
  logic          [    SetW-1:0]               set_d1;
  logic          [   BankW-1:0]               bank_d1;
  logic          [    RowW-1:0]               row_d1;
  logic                                       set_match_d1;
  logic                                       port_conflict_d1;
  logic                                       replay_d1;

  // banks
  logic          [DirBanks-1:0]               bank_lookup_valid;
  logic          [DirBanks-1:0]               bank_post_valid;
  logic          [DirBanks-1:0]               bank_slot_valid;
  logic          [DirBanks-1:0][    RowW-1:0] bank_slot_row;
  // drain is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [DirBanks-1:0]               bank_slot_drain;
  /* verilator lint_on UNUSEDSIGNAL */
  dir_row_t      [DirBanks-1:0]               bank_read_data;

  // d2
  logic                                       valid_d2;
  logic                                       pass_d2;
  logic                                       hazard_d2;
  dir_issue_t                                 issue_d2;
  logic          [    SetW-1:0]               set_d2;

  // d3
  logic                                       valid_d3;
  logic                                       pass_d3;
  logic                                       hazard_d3;
  dir_issue_t                                 issue_d3;
  logic          [    SetW-1:0]               set_d3;
  dir_row_t                                   row_d3;
  logic          [ DirWays-1:0]               locked_d3;
  logic          [ DirWays-1:0]               walk_ways_d3;
  dir_row_t                                   row_repaired_d3;
  logic          [ DirWays-1:0]               rebuilt_d3;
  logic          [ DirWays-1:0]               marker_read_d3;
  dir_tag_t      [ DirWays-1:0]               tag_d3;
  dir_shr_t      [ DirWays-1:0]               shr_d3;
  logic          [ DirWays-1:0]               tag_bad_d3;
  logic          [ DirWays-1:0]               shr_bad_d3;
  logic          [ DirWays-1:0]               hit_d3;
  logic          [ DirWays-1:0]               occupied_d3;
  logic          [ DirWays-1:0]               owner_d3;
  logic          [ DirWays-1:0][HoldersW-1:0] holders_d3;
  logic                                       unknown_tag_d3;

  // d4
  logic                                       valid_d4;
  logic                                       pass_d4;
  logic                                       hazard_d4;
  dir_issue_t                                 issue_d4;
  logic          [    SetW-1:0]               set_d4;
  dir_row_t                                   row_d4;
  // check bits and tags of the d4 row are only carried to the write-back
  /* verilator lint_off UNUSEDSIGNAL */
  dir_code_t     [ DirWays-1:0]               row_code_d4;
  dir_code_t                                  victim_code_d4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [ DirWays-1:0]               locked_d4;
  logic          [ DirWays-1:0]               retired_d4;
  logic          [ DirWays-1:0]               walk_ways_d4;
  logic          [ DirWays-1:0]               hit_d4;
  logic          [ DirWays-1:0]               occupied_d4;
  logic          [ DirWays-1:0]               owner_d4;
  logic          [ DirWays-1:0]               tag_bad_d4;
  logic          [ DirWays-1:0]               shr_bad_d4;
  logic          [ DirWays-1:0][HoldersW-1:0] holders_d4;
  logic                                       unknown_tag_d4;
  logic                                       hit_any_d4;
  logic          [    WayW-1:0]               hit_way_d4;
  dir_shr_t                                   hit_shr_d4;
  logic                                       victim_found_d4;
  logic          [    WayW-1:0]               victim_way_d4;
  logic                                       victim_valid_d4;
  logic                                       victim_owner_d4;
  logic          [    WayW-1:0]               bi_way_d4;
  dir_issue_t                                 enc_issue_d4;
  logic                                       enc_hit_d4;
  dir_shr_t                                   enc_shr_d4;
  logic                                       walk_bi_d4;
  logic                                       walk_bi_write_d4;
  logic                                       pass_found_d4;
  logic          [    WayW-1:0]               pass_way_d4;
  logic                                       pass_locked_d4;
  logic          [      WayW:0]               pass_left_d4;
  logic                                       pass_hit_match_d4;
  logic                                       op_entry_write_d4;
  logic                                       op_entry_keep_d4;
  logic                                       op_alloc_d4;
  dir_shr_t                                   op_shr_next_d4;
  logic                                       op_snp_valid_d4;
  snp_disp_t                                  op_snp_d4;
  logic                                       op_mem_read_d4;
  logic                                       op_mem_defer_d4;
  mem_rd_disp_t                               op_mem_rd_d4;
  logic          [    AckW-1:0]               op_acks_d4;
  logic                                       op_need_slot_d4;
  ans_e                                       op_answer_d4;
  grant_e                                     op_state_d4;
  logic                                       op_comp_follows_d4;
  bcast_e                                     op_bcast_d4;
  logic                                       op_owner_valid_d4;
  logic          [   CoreW-1:0]               op_owner_d4;
  logic          [ NumPtrs-1:0]               op_inv_valid_d4;
  logic          [ NumPtrs-1:0][   CoreW-1:0] op_inv_core_d4;
  logic                                       needs_bi_d4;
  logic                                       victim_slot_d4;
  logic          [    WayW-1:0]               way_d4;
  dir_entry_t                                 entry_d4;

  // d5
  logic                                       valid_d5;
  logic                                       pass_d5;
  logic                                       hazard_d5;
  dir_issue_t                                 issue_d5;
  logic          [    SetW-1:0]               set_d5;
  logic          [    WayW-1:0]               way_d5;
  logic                                       row_write_d5;
  logic                                       op_way_write_d5;
  logic                                       hit_any_d5;
  logic                                       alloc_d5;
  logic                                       victim_found_d5;
  logic          [    WayW-1:0]               victim_way_d5;
  logic                                       needs_bi_d5;
  logic                                       victim_slot_d5;
  logic                                       victim_owner_d5;
  logic          [     LaW-1:0]               victim_line_d5;
  dir_shr_t                                   victim_shr_d5;
  logic                                       pass_found_d5;
  logic          [    WayW-1:0]               pass_way_d5;
  logic                                       pass_locked_d5;
  logic          [      WayW:0]               pass_left_d5;
  logic                                       snp_valid_d5;
  snp_disp_t                                  snp_d5;
  mem_rd_disp_t                               mem_rd_d5;
  dir_trk_disp_t                              op_disp_d4;
  dir_trk_disp_t                              op_disp_d5;
  logic                                       active_d5;
  logic                                       write_d5;
  logic                                       way_write_d5;
  dir_row_t                                   post_data_d5;
  logic                                       post_valid_d5;
  logic          [   BankW-1:0]               post_bank_d5;
  logic          [    RowW-1:0]               post_row_d5;

  // directory clear, all banks in parallel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == RowW'(DirRows - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign dir_init_done = init_done_q;

  // d1 set hazard and port conflict
  assign issue_valid_d1 = trk_dir_issue_valid_d1 || trk_dir_pass_valid_d1;
  assign set_d1 = la_set(trk_dir_issue_d1.line);
  assign bank_d1 = set_bank(set_d1);
  assign row_d1 = set_row(set_d1);

  // A replayed operation reads and writes nothing, so it does not hold its set. Counting
  // it would make a stream of operations to one set replay each other in turn.
  assign set_match_d1 = (valid_d2 && !hazard_d2 && (set_d2 == set_d1)) ||
                        (valid_d3 && !hazard_d3 && (set_d3 == set_d1)) ||
                        (valid_d4 && !hazard_d4 && (set_d4 == set_d1)) ||
                        (valid_d5 && !hazard_d5 && (set_d5 == set_d1)) ||
                        (bank_slot_valid[bank_d1] && (bank_slot_row[bank_d1] == row_d1));

  // A full slot that may receive another write takes the port from the lookup. The d5 row
  // write is known only after the lock result, so the rule uses every d5 pass that may
  // write, which keeps the tracker's lock result out of the bank port select.
  assign port_conflict_d1 = bank_slot_valid[bank_d1] && valid_d5 && !hazard_d5 &&
      (row_write_d5 || (pass_d5 && pass_found_d5)) && (post_bank_d5 == bank_d1);

  assign replay_d1 = set_match_d1 || port_conflict_d1;

  always_comb begin
    for (int unsigned bank = 0; bank < DirBanks; bank++) begin
      bank_lookup_valid[bank] = issue_valid_d1 && !replay_d1 && (bank_d1 == BankW'(bank));
      bank_post_valid[bank]   = post_valid_d5 && (post_bank_d5 == BankW'(bank));
    end
  end

  for (genvar bank = 0; bank < DirBanks; bank++) begin : g_bank
    lhn_dir_bank u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .init_valid  (!init_done_q),
        .init_row    (init_row_q),
        .lookup_valid(bank_lookup_valid[bank]),
        .lookup_row  (row_d1),
        .post_valid  (bank_post_valid[bank]),
        .post_row    (post_row_d5),
        .post_data   (post_data_d5),
        .slot_valid  (bank_slot_valid[bank]),
        .slot_row    (bank_slot_row[bank]),
        .slot_drain  (bank_slot_drain[bank]),
        .read_data   (bank_read_data[bank])
    );
  end

  // d1 to d2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2  <= 1'b0;
      pass_d2   <= 1'b0;
      hazard_d2 <= 1'b0;
    end else begin
      valid_d2 <= issue_valid_d1;
      pass_d2  <= trk_dir_pass_valid_d1;
      if (issue_valid_d1) begin
        hazard_d2 <= replay_d1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_d1) begin
      issue_d2 <= trk_dir_issue_d1;
    end
  end

  assign set_d2 = la_set(issue_d2.line);

  // d2 held lines re-encoded for a tag rebuild
  for (genvar way = 0; way < DirWays; way++) begin : g_held
    assign held_word_d2[way].data.valid = 1'b1;
    assign held_word_d2[way].data.tag = trk_dir_held_tags_d2[way];
    assign held_hit_d2[way] = (trk_dir_held_tags_d2[way] == la_tag(issue_d2.line));

    lhn_secded_enc #(
        .DataW (TagDataW),
        .CheckW(TagCheckW)
    ) u_held_enc (
        .data (held_word_d2[way].data),
        .check(held_word_d2[way].check)
    );
  end

  // d2 to d3, through the bank mux
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d3  <= 1'b0;
      pass_d3   <= 1'b0;
      hazard_d3 <= 1'b0;
    end else begin
      valid_d3 <= valid_d2;
      pass_d3  <= pass_d2;
      if (valid_d2) begin
        hazard_d3 <= hazard_d2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      issue_d3 <= issue_d2;
      locked_d3 <= trk_dir_locked_ways_d2;
      walk_ways_d3 <= trk_dir_walk_ways_d2;
      held_d3 <= trk_dir_held_ways_d2;
      held_word_d3 <= held_word_d2;
      held_hit_d3 <= held_hit_d2 & trk_dir_held_ways_d2;
    end
    if (valid_d2 && !hazard_d2) begin
      row_d3 <= bank_read_data[set_bank(set_d2)];
    end
  end

  assign set_d3 = la_set(issue_d3.line);

  // d3 correction and tag compare
  lhn_dir_ecc u_ecc (
      .row_in           (row_d3),
      .held             (held_d3),
      .held_word        (held_word_d3),
      .row_repaired     (row_repaired_d3),
      .way_tag          (tag_d3),
      .way_shr          (shr_d3),
      .tag_corrected    (tag_corr_d3),
      .shr_corrected    (shr_corr_d3),
      .tag_uncorrectable(tag_bad_d3),
      .shr_uncorrectable(shr_bad_d3),
      .tag_syndrome     (tag_syn_d3),
      .shr_syndrome     (shr_syn_d3),
      .tag_rebuilt      (rebuilt_d3),
      .marker_read      (marker_read_d3),
      .marker           (marker_d3)
  );

  always_comb begin
    for (int unsigned way = 0; way < DirWays; way++) begin
      hit_d3[way] = (tag_d3[way].valid && !tag_bad_d3[way] &&
                     (tag_d3[way].tag == la_tag(issue_d3.line))) ||
          (rebuilt_d3[way] && held_hit_d3[way]);
      occupied_d3[way] = (tag_d3[way].valid && !tag_bad_d3[way]) || rebuilt_d3[way];
      owner_d3[way] = (shr_d3[way].state != DST_S) || (shr_d3[way].mode == MODE_UNKNOWN) ||
          tag_bad_d3[way] || shr_bad_d3[way];
      holders_d3[way] = (tag_bad_d3[way] || shr_bad_d3[way]) ? HoldersUnknown :
          holders_of(shr_d3[way].mode, shr_d3[way].state, shr_d3[way].count);
    end
  end

  // a marker may stand for any line of the set
  assign unknown_tag_d3 = |marker_d3;

  // d3 to d4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d4  <= 1'b0;
      pass_d4   <= 1'b0;
      hazard_d4 <= 1'b0;
    end else begin
      valid_d4 <= valid_d3;
      pass_d4  <= pass_d3;
      if (valid_d3) begin
        hazard_d4 <= hazard_d3;
      end
    end
  end

  always_ff @(posedge clk) begin
    // The retired mask is sampled in D3 to keep the control register out of the victim
    // choice path. D5 replays an allocation into a way retired since then.
    if (valid_d3) begin
      issue_d4 <= issue_d3;
      locked_d4 <= locked_d3;
      retired_d4 <= ctrl_dir_retired_ways;
      walk_ways_d4 <= walk_ways_d3;
    end
    if (valid_d3 && !hazard_d3) begin
      row_d4 <= row_repaired_d3;
      hit_d4 <= hit_d3;
      occupied_d4 <= occupied_d3;
      owner_d4 <= owner_d3;
      tag_bad_d4 <= tag_bad_d3;
      shr_bad_d4 <= shr_bad_d3;
      tag_corr_d4 <= tag_corr_d3;
      shr_corr_d4 <= shr_corr_d3;
      tag_syn_d4 <= tag_syn_d3;
      shr_syn_d4 <= shr_syn_d3;
      marker_read_d4 <= marker_read_d3;
      marker_d4 <= marker_d3;
      holders_d4 <= holders_d3;
      unknown_tag_d4 <= unknown_tag_d3;
    end
  end

  assign set_d4 = la_set(issue_d4.line);
  assign row_code_d4 = row_d4;

  // d4 hit select
  always_comb begin
    hit_any_d4 = |hit_d4;
    hit_way_d4 = '0;
    hit_row_shr_d4 = '0;
    for (int unsigned way = 0; way < DirWays; way++) begin
      hit_way_d4 = hit_way_d4 | (WayW'(way) & {WayW{hit_d4[way]}});
      hit_row_shr_d4 = hit_row_shr_d4 | (row_code_d4[way].shr_word.data & {ShrDataW{hit_d4[way]}});
    end
  end

  // A miss in a set with a marker is encoded as a hit on an unknown entry, so
  // it broadcasts with full acks. It still allocates where the encoding keeps
  // an entry, because no core holds the line after the broadcast.
  assign marked_miss_d4 = !hit_any_d4 && unknown_tag_d4;

  // The row select is zero when no way hits, so the unknown mode is ORed in
  // rather than selected, which keeps the encoder input one gate deep.
  always_comb begin
    hit_shr_d4 = hit_row_shr_d4;
    hit_shr_d4.mode = dir_mode_e'(hit_row_shr_d4.mode | (UnknownShr.mode & {2{marked_miss_d4}}));
  end
  assign alloc_d4 = marked_miss_d4 ? (op_entry_write_d4 && op_entry_keep_d4) : op_alloc_d4;
  assign entry_write_d4 = alloc_d4 || op_entry_write_d4;

  // d4 victim, its start advanced by the allocation in d5
  lhn_dir_victim #(
      .HoldersW(HoldersW)
  ) u_victim (
      .clk         (clk),
      .rst_n       (rst_n),
      .way_valid   (occupied_d4),
      .way_locked  (locked_d4),
      .way_retired (retired_d4 | marker_d4),
      .way_holders (holders_d4),
      .advance     (active_d5 && alloc_d5),
      .advance_way (victim_way_d5),
      .found       (victim_found_d4),
      .way         (victim_way_d4),
      .victim_valid(victim_valid_d4)
  );

  // walk passes and their queued back-invalidations
  lhn_bi_walk_match u_walk_match (
      .clk          (clk),
      .load_d3      (valid_d3 && !hazard_d3),
      .op_d3        (issue_d3.op),
      .core_d3      (issue_d3.req_core),
      .tag_d3       (tag_d3),
      .shr_d3       (shr_d3),
      .tag_bad_d3   (tag_bad_d3),
      .op_d4        (issue_d4.op),
      .retired_d4   (retired_d4),
      .locked_d4    (locked_d4),
      .walk_ways_d4 (walk_ways_d4),
      .hit_d4       (hit_d4),
      .found_d4     (pass_found_d4),
      .way_d4       (pass_way_d4),
      .way_locked_d4(pass_locked_d4),
      .left_d4      (pass_left_d4),
      .hit_match_d4 (pass_hit_match_d4)
  );

  assign bi_way_d4 = pass_d4 ? pass_way_d4 : victim_way_d4;
  assign victim_code_d4 = row_code_d4[bi_way_d4];
  assign victim_owner_d4 = owner_d4[bi_way_d4];

  // a queued back-invalidation reaches the encoder as one, and only while its entry matches
  assign walk_bi_d4 = !pass_d4 && ((issue_d4.op == OP_SWEEP) || (issue_d4.op == OP_SCAN));

  always_comb begin
    enc_issue_d4 = issue_d4;
    enc_hit_d4   = hit_any_d4 || marked_miss_d4;
    enc_shr_d4   = hit_shr_d4;
    if (walk_bi_d4) begin
      enc_issue_d4.op = OP_BACK_INV;
      enc_hit_d4 = hit_any_d4 && pass_hit_match_d4;
      if (!enc_hit_d4) begin
        enc_shr_d4 = '0;
      end
    end
  end

  // d4 sharer encoding of the operation, its slot field replaced in d6
  lhn_sharer_enc u_enc_op (
      .issue       (enc_issue_d4),
      .hit         (enc_hit_d4),
      .shr         (enc_shr_d4),
      .unknown_tag (unknown_tag_d4),
      .slot        (issue_d4.slot),
      .entry_write (op_entry_write_d4),
      .entry_keep  (op_entry_keep_d4),
      .alloc       (op_alloc_d4),
      .shr_next    (op_shr_next_d4),
      .snp_valid   (op_snp_valid_d4),
      .snp         (op_snp_d4),
      .mem_read    (op_mem_read_d4),
      .mem_defer   (op_mem_defer_d4),
      .mem_rd      (op_mem_rd_d4),
      .acks        (op_acks_d4),
      .need_slot   (op_need_slot_d4),
      .answer      (op_answer_d4),
      .state       (op_state_d4),
      .comp_follows(op_comp_follows_d4),
      .bcast       (op_bcast_d4),
      .owner_valid (op_owner_valid_d4),
      .owner       (op_owner_d4),
      .inv_valid   (op_inv_valid_d4),
      .inv_core    (op_inv_core_d4)
  );

  assign needs_bi_d4 = alloc_d4 && victim_valid_d4;
  assign victim_slot_d4 = needs_bi_d4 && victim_owner_d4;
  assign walk_bi_write_d4 = walk_bi_d4 && enc_hit_d4;
  assign way_d4 = pass_d4 ? pass_way_d4 : alloc_d4 ? victim_way_d4 : hit_way_d4;

  // every pass writes back the corrections and repairs it found
  assign errors_d4 = |{tag_corr_d4, shr_corr_d4, tag_bad_d4, shr_bad_d4};

  always_comb begin
    for (int unsigned way = 0; way < DirWays; way++) begin
      clear_d4[way] = (issue_d4.op == OP_MARK_CLEAR) && marker_read_d4[way];
    end
  end

  // A sweep or scan pass writes its way only when it claims it in d5, so its row write
  // is decided there.
  assign way_write_d4 = walk_bi_d4 ? walk_bi_write_d4 : !pass_d4 && entry_write_d4;
  assign row_write_d4 = way_write_d4 || errors_d4 || (|clear_d4);

  // The row is loaded for every lookup, so no d4 choice drives the enables of the
  // 1280-bit row register.
  assign load_d4 = valid_d4 && !hazard_d4;

  // new entry, zero when invalidated
  always_comb begin
    entry_d4 = '0;
    if (!pass_d4 && !walk_bi_d4 && (alloc_d4 || op_entry_keep_d4)) begin
      entry_d4.tag.valid = 1'b1;
      entry_d4.tag.tag = la_tag(issue_d4.line);
      entry_d4.shr = op_shr_next_d4;
    end
  end

  // error report
  lhn_dir_ecc_log u_ecc_log (
      .clk                 (clk),
      .rst_n               (rst_n),
      .load_d4             (load_d4),
      .set_d4              (set_d4),
      .tag_corrected_d4    (tag_corr_d4),
      .shr_corrected_d4    (shr_corr_d4),
      .tag_uncorrectable_d4(tag_bad_d4),
      .shr_uncorrectable_d4(shr_bad_d4),
      .tag_syndrome_d4     (tag_syn_d4),
      .shr_syndrome_d4     (shr_syn_d4),
      .marker_d4           (marker_d4),
      .write_d5            (write_d5),
      .dir_ctrl_ecc_valid  (dir_ctrl_ecc_valid),
      .dir_ctrl_ecc        (dir_ctrl_ecc)
  );

  // encoded fields of the operation, completed with its tracker, set, way and slot in d6
  always_comb begin
    op_disp_d4 = '0;
    op_disp_d4.acks = op_acks_d4;
    op_disp_d4.mem_read = op_mem_read_d4;
    op_disp_d4.data_capture = op_need_slot_d4;
    op_disp_d4.answer = op_answer_d4;
    op_disp_d4.state = op_state_d4;
    op_disp_d4.comp_follows = op_comp_follows_d4;
    op_disp_d4.bcast = op_bcast_d4;
    op_disp_d4.mem_defer = op_mem_defer_d4;
    op_disp_d4.owner_valid = op_owner_valid_d4;
    op_disp_d4.owner = op_owner_d4;
    op_disp_d4.inv_valid = op_inv_valid_d4;
    op_disp_d4.inv_core = op_inv_core_d4;
  end

  // d4 to d5
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d5  <= 1'b0;
      pass_d5   <= 1'b0;
      hazard_d5 <= 1'b0;
    end else begin
      valid_d5 <= valid_d4;
      pass_d5  <= pass_d4;
      if (valid_d4) begin
        hazard_d5 <= hazard_d4;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d4) begin
      issue_d5 <= issue_d4;
      way_d5   <= way_d4;
    end
    if (load_d4) begin
      row_write_d5 <= row_write_d4;
      op_way_write_d5 <= way_write_d4;
      hit_any_d5 <= hit_any_d4;
      alloc_d5 <= alloc_d4;
      victim_found_d5 <= victim_found_d4;
      victim_way_d5 <= victim_way_d4;
      needs_bi_d5 <= needs_bi_d4;
      victim_slot_d5 <= victim_slot_d4;
      victim_owner_d5 <= victim_owner_d4;
      victim_line_d5 <= la_from(victim_code_d4.tag_word.data.tag, set_d4);
      victim_shr_d5 <= victim_code_d4.shr_word.data;
      pass_found_d5 <= pass_found_d4;
      pass_way_d5 <= pass_way_d4;
      pass_locked_d5 <= pass_locked_d4;
      snp_valid_d5 <= op_snp_valid_d4;
      snp_d5 <= op_snp_d4;
      mem_rd_d5 <= op_mem_rd_d4;
      op_disp_d5 <= op_disp_d4;
    end
    if (valid_d4 && pass_d4) begin
      pass_left_d5 <= pass_left_d4;
    end
  end

  assign set_d5 = la_set(issue_d5.line);

  // d5 lock result, claims and dispatch
  lhn_dir_disp u_disp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .valid_d5               (valid_d5),
      .pass_d5                (pass_d5),
      .hazard_d5              (hazard_d5),
      .issue_d5               (issue_d5),
      .set_d5                 (set_d5),
      .way_d5                 (way_d5),
      .row_write_d5           (row_write_d5),
      .op_way_write_d5        (op_way_write_d5),
      .hit_any_d5             (hit_any_d5),
      .alloc_d5               (alloc_d5),
      .victim_found_d5        (victim_found_d5),
      .victim_way_d5          (victim_way_d5),
      .needs_bi_d5            (needs_bi_d5),
      .victim_slot_d5         (victim_slot_d5),
      .victim_owner_d5        (victim_owner_d5),
      .victim_line_d5         (victim_line_d5),
      .victim_shr_d5          (victim_shr_d5),
      .pass_found_d5          (pass_found_d5),
      .pass_way_d5            (pass_way_d5),
      .pass_locked_d5         (pass_locked_d5),
      .pass_left_d5           (pass_left_d5),
      .snp_valid_d5           (snp_valid_d5),
      .snp_d5                 (snp_d5),
      .mem_rd_d5              (mem_rd_d5),
      .op_disp_d5             (op_disp_d5),
      .trk_dir_lock_held_d5   (trk_dir_lock_held_d5),
      .ctrl_dir_retired_ways  (ctrl_dir_retired_ways),
      .trk_dir_bi_avail       (trk_dir_bi_avail),
      .trk_dir_bi_htag        (trk_dir_bi_htag),
      .trk_dir_walk_room      (trk_dir_walk_room),
      .mem_dir_wdb_avail      (mem_dir_wdb_avail),
      .mem_dir_wdb_slot       (mem_dir_wdb_slot),
      .active_d5              (active_d5),
      .write_d5               (write_d5),
      .way_write_d5           (way_write_d5),
      .dir_trk_hazard_d5      (dir_trk_hazard_d5),
      .dir_trk_bi_claim_d5    (dir_trk_bi_claim_d5),
      .dir_trk_bi_queue_d5    (dir_trk_bi_queue_d5),
      .dir_trk_bi_line_d5     (dir_trk_bi_line_d5),
      .dir_trk_bi_way_d5      (dir_trk_bi_way_d5),
      .dir_trk_way_set_d5     (dir_trk_way_set_d5),
      .dir_trk_way_d5         (dir_trk_way_d5),
      .dir_trk_way_line_d5    (dir_trk_way_line_d5),
      .dir_bi_walk_valid_d5   (dir_bi_walk_valid_d5),
      .dir_bi_walk_replay_d5  (dir_bi_walk_replay_d5),
      .dir_bi_walk_set_d5     (dir_bi_walk_set_d5),
      .dir_bi_walk_left_d5    (dir_bi_walk_left_d5),
      .dir_trk_disp_valid_d6  (dir_trk_disp_valid_d6),
      .dir_trk_disp_d6        (dir_trk_disp_d6),
      .dir_trk_bi_valid_d6    (dir_trk_bi_valid_d6),
      .dir_trk_bi_d6          (dir_trk_bi_d6),
      .dir_snp_valid_d6       (dir_snp_valid_d6),
      .dir_snp_disp_d6        (dir_snp_disp_d6),
      .dir_bi_valid_d6        (dir_bi_valid_d6),
      .dir_bi_snp_d6          (dir_bi_snp_d6),
      .dir_mem_rd_valid_d6    (dir_mem_rd_valid_d6),
      .dir_mem_rd_d6          (dir_mem_rd_d6),
      .dir_mem_wdb_take_d6    (dir_mem_wdb_take_d6),
      .dir_mem_wdb_take_cls_d6(dir_mem_wdb_take_cls_d6)
  );

  // d5 row write
  lhn_dir_row u_row (
      .clk                  (clk),
      .load_d4              (load_d4),
      .clear_d4             (clear_d4),
      .row_d4               (row_d4),
      .entry_d4             (entry_d4),
      .post_valid_d5        (post_valid_d5),
      .way_d5               (way_d5),
      .way_write_d5         (way_write_d5),
      .post_data_d5         (post_data_d5),
      .ctrl_dir_inject_valid(ctrl_dir_inject_valid),
      .ctrl_dir_inject      (ctrl_dir_inject),
      .dir_ctrl_inject_done (dir_ctrl_inject_done)
  );

  assign post_valid_d5 = write_d5;
  assign post_bank_d5  = set_bank(set_d5);
  assign post_row_d5   = set_row(set_d5);

endmodule
