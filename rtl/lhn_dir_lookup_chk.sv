// assertions sample rst_n in disable iff while the design resets with it
/* verilator lint_off SYNCASYNCNET */
module lhn_dir_lookup_chk
  import lhn_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   dir_init_done,
    input logic                                   trk_dir_issue_valid_d1,
    input logic                                   valid_d2,
    input logic                                   hazard_d2,
    input logic          [    SetW-1:0]           set_d2,
    input logic                                   valid_d3,
    input logic                                   hazard_d3,
    input logic          [    SetW-1:0]           set_d3,
    input logic                                   valid_d4,
    input logic                                   hazard_d4,
    input logic          [    SetW-1:0]           set_d4,
    input logic          [ DirWays-1:0]           hit_d4,
    input logic          [ DirWays-1:0]           marker_d4,
    input logic                                   valid_d5,
    input logic                                   hazard_d5,
    input logic          [    SetW-1:0]           set_d5,
    input logic          [DirBanks-1:0]           bank_slot_valid,
    input logic          [DirBanks-1:0][RowW-1:0] bank_slot_row,
    input logic          [ DirWays-1:0]           held_d3,
    input dir_tag_word_t [ DirWays-1:0]           held_word_d3,
    input dir_tag_t      [ DirWays-1:0]           tag_d3,
    input logic          [ DirWays-1:0]           tag_bad_d3
);

  logic [3:0]           writer_valid;
  logic [3:0][SetW-1:0] writer_set;

  // operations in d2..d5 that may still write
  assign writer_valid = {
    valid_d5 && !hazard_d5, valid_d4 && !hazard_d4, valid_d3 && !hazard_d3, valid_d2 && !hazard_d2
  };
  assign writer_set = {set_d5, set_d4, set_d3, set_d2};

  for (genvar first = 0; first < 4; first++) begin : g_first
    for (genvar second = first + 1; second < 4; second++) begin : g_second
      a_one_writer_per_set :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(writer_valid[first] && writer_valid[second] &&
          (writer_set[first] == writer_set[second])));
    end

    a_writer_not_posted :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(writer_valid[first] && bank_slot_valid[set_bank(
        writer_set[first]
    )] && (bank_slot_row[set_bank(
        writer_set[first]
    )] == set_row(
        writer_set[first]
    ))));
  end

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) dir_init_done |=> dir_init_done);

  a_no_issue_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !dir_init_done |-> !trk_dir_issue_valid_d1);

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_d4 && !hazard_d4) |-> $onehot0(
      hit_d4
  ));

  // markers never hit
  a_hit_not_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_d4 && !hazard_d4) |-> ((hit_d4 & marker_d4) == '0));

  // a held way holds its line or is invalid, which makes the tag rebuild exact
  for (genvar way = 0; way < DirWays; way++) begin : g_held
    a_held_way_holds_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      (valid_d3 && !hazard_d3 && held_d3[way] && !tag_bad_d3[way] && tag_d3[way].valid) |->
        (tag_d3[way].tag == held_word_d3[way].data.tag));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lhn_dir_lookup lhn_dir_lookup_chk u_dir_lookup_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .dir_init_done         (dir_init_done),
    .trk_dir_issue_valid_d1(trk_dir_issue_valid_d1),
    .valid_d2              (valid_d2),
    .hazard_d2             (hazard_d2),
    .set_d2                (set_d2),
    .valid_d3              (valid_d3),
    .hazard_d3             (hazard_d3),
    .set_d3                (set_d3),
    .valid_d4              (valid_d4),
    .hazard_d4             (hazard_d4),
    .set_d4                (set_d4),
    .hit_d4                (hit_d4),
    .marker_d4             (marker_d4),
    .valid_d5              (valid_d5),
    .hazard_d5             (hazard_d5),
    .set_d5                (set_d5),
    .bank_slot_valid       (bank_slot_valid),
    .bank_slot_row         (bank_slot_row),
    .held_d3               (held_d3),
    .held_word_d3          (held_word_d3),
    .tag_d3                (tag_d3),
    .tag_bad_d3            (tag_bad_d3)
);
