module lhn_dir_lookup
  import lhn_pkg::*;
#(
    parameter int unsigned HoldersW = CountW + 1,
    parameter int unsigned Banks = DirBanks
) (
    input logic clk,
    input logic rst_n,

    output logic               dir_init_done,
    input  logic [DirWays-1:0] ctrl_dir_retired_ways,

    // issue, lock and walk pass from the trackers
    input logic                               trk_dir_issue_valid_d1,
    input dir_issue_t                         trk_dir_issue_d1,
    input logic                               trk_dir_pass_valid_d1,
    input logic       [DirWays-1:0]           trk_dir_locked_ways_d2,
    input logic       [DirWays-1:0]           trk_dir_held_ways_d2,
    input logic       [DirWays-1:0][TagW-1:0] trk_dir_held_tags_d2,
    input logic       [DirWays-1:0]           trk_dir_walk_ways_d2,

    // d5 operation and its posted row write
    input logic            valid_d5,
    input logic            pass_d5,
    input logic            hazard_d5,
    input logic [SetW-1:0] set_d5,
    input logic            row_write_d5,
    input logic            pass_found_d5,
    input logic            post_valid_d5,

    // bank ports
    output logic                           init_valid,
    output logic     [ RowW-1:0]           init_row,
    output logic     [Banks-1:0]           bank_lookup_valid,
    output logic     [ RowW-1:0]           row_d1,
    output logic     [Banks-1:0]           bank_post_valid,
    output logic     [ RowW-1:0]           post_row_d5,
    input  logic     [Banks-1:0]           bank_slot_valid,
    input  logic     [Banks-1:0][RowW-1:0] bank_slot_row,
    input  dir_row_t [Banks-1:0]           bank_read_data,

    // d4 row, tag compare and error flags
    output logic                                    valid_d4,
    output logic                                    pass_d4,
    output logic                                    hazard_d4,
    output dir_issue_t                              issue_d4,
    output logic       [   SetW-1:0]                set_d4,
    output dir_row_t                                row_d4,
    output logic       [DirWays-1:0]                locked_d4,
    output logic       [DirWays-1:0]                retired_d4,
    output logic       [DirWays-1:0]                hit_d4,
    output logic       [DirWays-1:0]                occupied_d4,
    output logic       [DirWays-1:0]                owner_d4,
    output logic       [DirWays-1:0][ HoldersW-1:0] holders_d4,
    output logic                                    unknown_tag_d4,
    output logic       [DirWays-1:0]                marker_d4,
    output logic       [DirWays-1:0]                marker_read_d4,
    output logic       [DirWays-1:0]                tag_bad_d4,
    output logic       [DirWays-1:0]                shr_bad_d4,
    output logic       [DirWays-1:0]                tag_corr_d4,
    output logic       [DirWays-1:0]                shr_corr_d4,
    output logic       [DirWays-1:0][TagCheckW-1:0] tag_syn_d4,
    output logic       [DirWays-1:0][ShrCheckW-1:0] shr_syn_d4,

    // d4 walk pass match
    output logic            pass_found_d4,
    output logic [WayW-1:0] pass_way_d4,
    output logic            pass_locked_d4,
    output logic [  WayW:0] pass_left_d4,
    output logic            pass_hit_match_d4
);

  localparam logic [HoldersW-1:0] HoldersUnknown = HoldersW'(NumCores);
  localparam int unsigned BankSelW = (Banks > 1) ? $clog2(Banks) : 1;

  // A smaller Banks is for a reduced layout only, because sets then alias in the banks.
  if ((Banks < 2) || (Banks > DirBanks) || ((Banks & (Banks - 1)) != 0)) begin : g_banks_check
    $error("Banks must be a power of two from 2 to DirBanks");
  end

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
  logic                                        init_done_q;
  logic          [    RowW-1:0]                init_row_q;

  // d1
  logic                                        issue_valid_d1;
  logic          [    SetW-1:0]                set_d1;
  logic          [BankSelW-1:0]                bank_d1;
  logic                                        set_match_d1;
  logic                                        port_conflict_d1;
  logic                                        replay_d1;

  // bank of the posted write
  logic          [BankSelW-1:0]                post_bank_d5;

  // d2
  logic                                        valid_d2;
  logic                                        pass_d2;
  logic                                        hazard_d2;
  dir_issue_t                                  issue_d2;
  logic          [    SetW-1:0]                set_d2;
  dir_tag_word_t [ DirWays-1:0]                held_word_d2;
  logic          [ DirWays-1:0]                held_hit_d2;

  // d3
  logic                                        valid_d3;
  logic                                        pass_d3;
  logic                                        hazard_d3;
  dir_issue_t                                  issue_d3;
  logic          [    SetW-1:0]                set_d3;
  dir_row_t                                    row_d3;
  logic          [ DirWays-1:0]                locked_d3;
  logic          [ DirWays-1:0]                walk_ways_d3;
  logic          [ DirWays-1:0]                held_d3;
  dir_tag_word_t [ DirWays-1:0]                held_word_d3;
  logic          [ DirWays-1:0]                held_hit_d3;
  dir_row_t                                    row_repaired_d3;
  logic          [ DirWays-1:0]                rebuilt_d3;
  logic          [ DirWays-1:0]                marker_read_d3;
  logic          [ DirWays-1:0]                marker_d3;
  dir_tag_t      [ DirWays-1:0]                tag_d3;
  dir_shr_t      [ DirWays-1:0]                shr_d3;
  logic          [ DirWays-1:0]                tag_bad_d3;
  logic          [ DirWays-1:0]                shr_bad_d3;
  logic          [ DirWays-1:0]                tag_corr_d3;
  logic          [ DirWays-1:0]                shr_corr_d3;
  logic          [ DirWays-1:0][TagCheckW-1:0] tag_syn_d3;
  logic          [ DirWays-1:0][ShrCheckW-1:0] shr_syn_d3;
  logic          [ DirWays-1:0]                hit_d3;
  logic          [ DirWays-1:0]                occupied_d3;
  logic          [ DirWays-1:0]                owner_d3;
  logic          [ DirWays-1:0][ HoldersW-1:0] holders_d3;
  logic                                        unknown_tag_d3;

  // d4 walk ways
  logic          [ DirWays-1:0]                walk_ways_d4;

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
  assign init_valid = !init_done_q;
  assign init_row = init_row_q;

  // d1 set hazard and port conflict
  assign issue_valid_d1 = trk_dir_issue_valid_d1 || trk_dir_pass_valid_d1;
  assign set_d1 = la_set(trk_dir_issue_d1.line);
  assign bank_d1 = BankSelW'(set_bank(set_d1));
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
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_lookup_valid[bank] = issue_valid_d1 && !replay_d1 && (bank_d1 == BankSelW'(bank));
      bank_post_valid[bank]   = post_valid_d5 && (post_bank_d5 == BankSelW'(bank));
    end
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
      row_d3 <= bank_read_data[BankSelW'(set_bank(set_d2))];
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

  assign post_bank_d5 = BankSelW'(set_bank(set_d5));
  assign post_row_d5  = set_row(set_d5);

endmodule
