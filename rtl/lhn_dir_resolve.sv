module lhn_dir_resolve
  import lhn_pkg::*;
#(
    parameter int unsigned HoldersW = CountW + 1
) (
    input logic clk,
    input logic rst_n,

    // d4 row, tag compare and error flags
    input logic                                   valid_d4,
    input logic                                   pass_d4,
    input logic                                   hazard_d4,
    input dir_issue_t                             issue_d4,
    input logic       [   SetW-1:0]               set_d4,
    input dir_row_t                               row_d4,
    input logic       [DirWays-1:0]               locked_d4,
    input logic       [DirWays-1:0]               retired_d4,
    input logic       [DirWays-1:0]               hit_d4,
    input logic       [DirWays-1:0]               occupied_d4,
    input logic       [DirWays-1:0]               owner_d4,
    input logic       [DirWays-1:0][HoldersW-1:0] holders_d4,
    input logic                                   unknown_tag_d4,
    input logic       [DirWays-1:0]               marker_d4,
    input logic       [DirWays-1:0]               marker_read_d4,
    input logic       [DirWays-1:0]               tag_bad_d4,
    input logic       [DirWays-1:0]               shr_bad_d4,
    input logic       [DirWays-1:0]               tag_corr_d4,
    input logic       [DirWays-1:0]               shr_corr_d4,

    // d4 walk pass match
    input logic            pass_found_d4,
    input logic [WayW-1:0] pass_way_d4,
    input logic            pass_locked_d4,
    input logic [  WayW:0] pass_left_d4,
    input logic            pass_hit_match_d4,

    // d4 row write inputs
    output logic                     load_d4,
    output logic       [DirWays-1:0] clear_d4,
    output dir_entry_t               entry_d4,

    // d5 registers
    input  logic         active_d5,
    output logic         valid_d5,
    output logic         pass_d5,
    output logic         hazard_d5,
    output dir_resolve_t resolve_d5
);

  typedef struct packed {
    logic            owner;
    logic [TagW-1:0] tag;
    dir_shr_t        shr;
  } victim_data_t;

  localparam dir_shr_t UnknownShr = '{state: DST_S, mode: MODE_UNKNOWN, count: '0, ptr: '0};

  // check bits and tags of the d4 row are only carried to the write-back
  /* verilator lint_off UNUSEDSIGNAL */
  dir_code_t     [DirWays-1:0]            row_code_d4;
  /* verilator lint_on UNUSEDSIGNAL */

  // hit select and allocation
  logic                                   hit_any_d4;
  logic          [   WayW-1:0]            hit_way_d4;
  dir_shr_t                               hit_row_shr_d4;
  dir_shr_t                               hit_shr_d4;
  logic                                   marked_miss_d4;
  logic                                   alloc_d4;
  logic                                   entry_write_d4;
  logic                                   errors_d4;
  logic                                   way_write_d4;
  logic                                   row_write_d4;

  // victim and back-invalidation
  logic                                   victim_found_d4;
  logic          [   WayW-1:0]            victim_way_d4;
  logic                                   victim_valid_d4;
  logic                                   victim_owner_d4;
  victim_data_t  [DirWays-1:0]            way_data_d4;
  victim_data_t                           victim_data_d4;
  victim_data_t                           pass_data_d4;
  victim_data_t                           bi_data_d4;
  logic                                   needs_bi_d4;
  logic                                   victim_slot_d4;
  logic                                   walk_bi_d4;
  logic                                   walk_bi_write_d4;
  logic          [   WayW-1:0]            way_d4;

  // d5 registers
  dir_issue_t                             issue_d5;
  logic          [   SetW-1:0]            set_d5;
  logic          [   WayW-1:0]            way_d5;
  logic                                   row_write_d5;
  logic                                   op_way_write_d5;
  logic                                   hit_any_d5;
  logic                                   alloc_d5;
  logic                                   victim_found_d5;
  logic          [   WayW-1:0]            victim_way_d5;
  logic                                   needs_bi_d5;
  logic                                   victim_slot_d5;
  logic                                   victim_owner_d5;
  logic          [    LaW-1:0]            victim_line_d5;
  dir_shr_t                               victim_shr_d5;
  logic                                   pass_found_d5;
  logic          [   WayW-1:0]            pass_way_d5;
  logic                                   pass_locked_d5;
  logic          [     WayW:0]            pass_left_d5;
  logic                                   snp_valid_d5;
  snp_disp_t                              snp_d5;
  mem_rd_disp_t                           mem_rd_d5;
  dir_trk_disp_t                          op_disp_d5;

  // sharer encoding of the operation
  dir_issue_t                             enc_issue_d4;
  logic                                   enc_hit_d4;
  dir_shr_t                               enc_shr_d4;
  logic                                   op_entry_write_d4;
  logic                                   op_entry_keep_d4;
  logic                                   op_alloc_d4;
  dir_shr_t                               op_shr_next_d4;
  logic                                   op_snp_valid_d4;
  snp_disp_t                              op_snp_d4;
  logic                                   op_mem_read_d4;
  logic                                   op_mem_defer_d4;
  mem_rd_disp_t                           op_mem_rd_d4;
  logic          [   AckW-1:0]            op_acks_d4;
  logic                                   op_need_slot_d4;
  ans_e                                   op_answer_d4;
  grant_e                                 op_state_d4;
  logic                                   op_comp_follows_d4;
  bcast_e                                 op_bcast_d4;
  logic                                   op_owner_valid_d4;
  logic          [  CoreW-1:0]            op_owner_d4;
  logic          [NumPtrs-1:0]            op_inv_valid_d4;
  logic          [NumPtrs-1:0][CoreW-1:0] op_inv_core_d4;
  dir_trk_disp_t                          op_disp_d4;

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

  // An entry lands only in the hit way or the allocated one. A marked miss that the encoder
  // leaves invalid (an I/O read, an I/O write or an atomic) must write no way, because its
  // way select falls back to way 0 on a miss.
  assign entry_write_d4 = alloc_d4 || (op_entry_write_d4 && hit_any_d4);

  // tag, sharers and owner flag of every way, for the victim choice
  always_comb begin
    for (int way = 0; way < DirWays; way++) begin
      way_data_d4[way].owner = owner_d4[way];
      way_data_d4[way].tag   = row_code_d4[way].tag_word.data.tag;
      way_data_d4[way].shr   = row_code_d4[way].shr_word.data;
    end
  end

  // d4 victim, its start advanced by the allocation in d5
  lhn_dir_victim #(
      .HoldersW(HoldersW),
      .DataW   ($bits(victim_data_t))
  ) u_victim (
      .clk         (clk),
      .rst_n       (rst_n),
      .way_valid   (occupied_d4),
      .way_locked  (locked_d4),
      .way_retired (retired_d4 | marker_d4),
      .way_holders (holders_d4),
      .way_data    (way_data_d4),
      .advance     (active_d5 && alloc_d5),
      .advance_way (victim_way_d5),
      .found       (victim_found_d4),
      .way         (victim_way_d4),
      .data        (victim_data_d4),
      .victim_valid(victim_valid_d4)
  );

  assign pass_data_d4 = way_data_d4[pass_way_d4];
  assign bi_data_d4 = pass_d4 ? pass_data_d4 : victim_data_d4;
  assign victim_owner_d4 = bi_data_d4.owner;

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
      victim_line_d5 <= la_from(bi_data_d4.tag, set_d4);
      victim_shr_d5 <= bi_data_d4.shr;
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

  always_comb begin
    resolve_d5.issue = issue_d5;
    resolve_d5.set = set_d5;
    resolve_d5.way = way_d5;
    resolve_d5.row_write = row_write_d5;
    resolve_d5.op_way_write = op_way_write_d5;
    resolve_d5.hit_any = hit_any_d5;
    resolve_d5.alloc = alloc_d5;
    resolve_d5.victim_found = victim_found_d5;
    resolve_d5.victim_way = victim_way_d5;
    resolve_d5.needs_bi = needs_bi_d5;
    resolve_d5.victim_slot = victim_slot_d5;
    resolve_d5.victim_owner = victim_owner_d5;
    resolve_d5.victim_line = victim_line_d5;
    resolve_d5.victim_shr = victim_shr_d5;
    resolve_d5.pass_found = pass_found_d5;
    resolve_d5.pass_way = pass_way_d5;
    resolve_d5.pass_locked = pass_locked_d5;
    resolve_d5.pass_left = pass_left_d5;
    resolve_d5.snp_valid = snp_valid_d5;
    resolve_d5.snp = snp_d5;
    resolve_d5.mem_rd = mem_rd_d5;
    resolve_d5.op_disp = op_disp_d5;
  end

endmodule
