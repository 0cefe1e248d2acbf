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

  // banks
  logic                                       init_valid;
  logic         [    RowW-1:0]                init_row;
  logic         [    RowW-1:0]                row_d1;
  logic         [    RowW-1:0]                post_row_d5;
  logic         [DirBanks-1:0]                bank_lookup_valid;
  logic         [DirBanks-1:0]                bank_post_valid;
  logic         [DirBanks-1:0]                bank_slot_valid;
  logic         [DirBanks-1:0][     RowW-1:0] bank_slot_row;
  // drain is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [DirBanks-1:0]                bank_slot_drain;
  /* verilator lint_on UNUSEDSIGNAL */
  dir_row_t     [DirBanks-1:0]                bank_read_data;

  // d4, from the lookup to the resolve stage
  logic                                       valid_d4;
  logic                                       pass_d4;
  logic                                       hazard_d4;
  dir_issue_t                                 issue_d4;
  logic         [    SetW-1:0]                set_d4;
  dir_row_t                                   row_d4;
  logic         [ DirWays-1:0]                locked_d4;
  logic         [ DirWays-1:0]                retired_d4;
  logic         [ DirWays-1:0]                hit_d4;
  logic         [ DirWays-1:0]                occupied_d4;
  logic         [ DirWays-1:0]                owner_d4;
  logic         [ DirWays-1:0][ HoldersW-1:0] holders_d4;
  logic                                       unknown_tag_d4;
  logic         [ DirWays-1:0]                marker_d4;
  logic         [ DirWays-1:0]                marker_read_d4;
  logic         [ DirWays-1:0]                tag_bad_d4;
  logic         [ DirWays-1:0]                shr_bad_d4;
  logic         [ DirWays-1:0]                tag_corr_d4;
  logic         [ DirWays-1:0]                shr_corr_d4;
  logic         [ DirWays-1:0][TagCheckW-1:0] tag_syn_d4;
  logic         [ DirWays-1:0][ShrCheckW-1:0] shr_syn_d4;
  logic                                       pass_found_d4;
  logic         [    WayW-1:0]                pass_way_d4;
  logic                                       pass_locked_d4;
  logic         [      WayW:0]                pass_left_d4;
  logic                                       pass_hit_match_d4;

  // d4 row write inputs
  logic                                       load_d4;
  logic         [ DirWays-1:0]                clear_d4;
  dir_entry_t                                 entry_d4;

  // d5
  logic                                       valid_d5;
  logic                                       pass_d5;
  logic                                       hazard_d5;
  dir_resolve_t                               resolve_d5;
  logic                                       active_d5;
  logic                                       write_d5;
  logic                                       way_write_d5;
  logic                                       way_clear_d5;
  dir_row_t                                   post_data_d5;
  logic                                       post_valid_d5;

  // d1 to d4, set hazard, bank port choice, correction and tag compare
  lhn_dir_lookup #(
      .HoldersW(HoldersW)
  ) u_lookup (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dir_init_done         (dir_init_done),
      .ctrl_dir_retired_ways (ctrl_dir_retired_ways),
      .trk_dir_issue_valid_d1(trk_dir_issue_valid_d1),
      .trk_dir_issue_d1      (trk_dir_issue_d1),
      .trk_dir_pass_valid_d1 (trk_dir_pass_valid_d1),
      .trk_dir_locked_ways_d2(trk_dir_locked_ways_d2),
      .trk_dir_held_ways_d2  (trk_dir_held_ways_d2),
      .trk_dir_held_tags_d2  (trk_dir_held_tags_d2),
      .trk_dir_walk_ways_d2  (trk_dir_walk_ways_d2),
      .valid_d5              (valid_d5),
      .pass_d5               (pass_d5),
      .hazard_d5             (hazard_d5),
      .set_d5                (resolve_d5.set),
      .row_write_d5          (resolve_d5.row_write),
      .pass_found_d5         (resolve_d5.pass_found),
      .post_valid_d5         (post_valid_d5),
      .init_valid            (init_valid),
      .init_row              (init_row),
      .bank_lookup_valid     (bank_lookup_valid),
      .row_d1                (row_d1),
      .bank_post_valid       (bank_post_valid),
      .post_row_d5           (post_row_d5),
      .bank_slot_valid       (bank_slot_valid),
      .bank_slot_row         (bank_slot_row),
      .bank_read_data        (bank_read_data),
      .valid_d4              (valid_d4),
      .pass_d4               (pass_d4),
      .hazard_d4             (hazard_d4),
      .issue_d4              (issue_d4),
      .set_d4                (set_d4),
      .row_d4                (row_d4),
      .locked_d4             (locked_d4),
      .retired_d4            (retired_d4),
      .hit_d4                (hit_d4),
      .occupied_d4           (occupied_d4),
      .owner_d4              (owner_d4),
      .holders_d4            (holders_d4),
      .unknown_tag_d4        (unknown_tag_d4),
      .marker_d4             (marker_d4),
      .marker_read_d4        (marker_read_d4),
      .tag_bad_d4            (tag_bad_d4),
      .shr_bad_d4            (shr_bad_d4),
      .tag_corr_d4           (tag_corr_d4),
      .shr_corr_d4           (shr_corr_d4),
      .tag_syn_d4            (tag_syn_d4),
      .shr_syn_d4            (shr_syn_d4),
      .pass_found_d4         (pass_found_d4),
      .pass_way_d4           (pass_way_d4),
      .pass_locked_d4        (pass_locked_d4),
      .pass_left_d4          (pass_left_d4),
      .pass_hit_match_d4     (pass_hit_match_d4)
  );

  // the RAM macros of the banks stay at this level, where the testbench backdoor finds them
  for (genvar bank = 0; bank < DirBanks; bank++) begin : g_bank
    lhn_dir_bank u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .init_valid  (init_valid),
        .init_row    (init_row),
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

  // d4 hit select, victim and sharer encoding, to the d5 registers
  lhn_dir_resolve #(
      .HoldersW(HoldersW)
  ) u_resolve (
      .clk              (clk),
      .rst_n            (rst_n),
      .valid_d4         (valid_d4),
      .pass_d4          (pass_d4),
      .hazard_d4        (hazard_d4),
      .issue_d4         (issue_d4),
      .set_d4           (set_d4),
      .row_d4           (row_d4),
      .locked_d4        (locked_d4),
      .retired_d4       (retired_d4),
      .hit_d4           (hit_d4),
      .occupied_d4      (occupied_d4),
      .owner_d4         (owner_d4),
      .holders_d4       (holders_d4),
      .unknown_tag_d4   (unknown_tag_d4),
      .marker_d4        (marker_d4),
      .marker_read_d4   (marker_read_d4),
      .tag_bad_d4       (tag_bad_d4),
      .shr_bad_d4       (shr_bad_d4),
      .tag_corr_d4      (tag_corr_d4),
      .shr_corr_d4      (shr_corr_d4),
      .pass_found_d4    (pass_found_d4),
      .pass_way_d4      (pass_way_d4),
      .pass_locked_d4   (pass_locked_d4),
      .pass_left_d4     (pass_left_d4),
      .pass_hit_match_d4(pass_hit_match_d4),
      .load_d4          (load_d4),
      .clear_d4         (clear_d4),
      .entry_d4         (entry_d4),
      .active_d5        (active_d5),
      .valid_d5         (valid_d5),
      .pass_d5          (pass_d5),
      .hazard_d5        (hazard_d5),
      .resolve_d5       (resolve_d5)
  );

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


  // d5 lock result, claims and dispatch
  lhn_dir_disp u_disp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .valid_d5               (valid_d5),
      .pass_d5                (pass_d5),
      .hazard_d5              (hazard_d5),
      .resolve_d5             (resolve_d5),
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
      .way_clear_d5           (way_clear_d5),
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
      .way_d5               (resolve_d5.way),
      .way_write_d5         (way_write_d5),
      .way_clear_d5         (way_clear_d5),
      .post_data_d5         (post_data_d5),
      .ctrl_dir_inject_valid(ctrl_dir_inject_valid),
      .ctrl_dir_inject      (ctrl_dir_inject),
      .dir_ctrl_inject_done (dir_ctrl_inject_done)
  );

  assign post_valid_d5 = write_d5;

endmodule
