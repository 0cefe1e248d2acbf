module lhn_dir_row
  import lhn_pkg::*;
(
    input logic clk,

    // d4 row and new entry
    input logic                     load_d4,
    input logic       [DirWays-1:0] clear_d4,
    input dir_row_t                 row_d4,
    input dir_entry_t               entry_d4,

    // d5 row write
    input  logic                post_valid_d5,
    input  logic     [WayW-1:0] way_d5,
    input  logic                way_write_d5,
    input  logic                way_clear_d5,
    output dir_row_t            post_data_d5,

    // error injection
    input  logic        ctrl_dir_inject_valid,
    input  ecc_inject_t ctrl_dir_inject,
    output logic        dir_ctrl_inject_done
);

  dir_row_t   row_d5;
  dir_entry_t entry_d5;
  dir_code_t  post_code_d5;
  dir_code_t  way_code_d5;
  dir_row_t   post_base_d5;
  dir_row_t   inject_mask_d5;

  // d4 to d5, the markers that a clear pass read are dropped
  always_ff @(posedge clk) begin
    if (load_d4) begin
      entry_d5 <= entry_d4;
      for (int unsigned way = 0; way < DirWays; way++) begin
        row_d5[way] <= clear_d4[way] ? '0 : row_d4[way];
      end
    end
  end

  // d5 row build, the changed way re-encoded
  assign post_code_d5.tag_word.data = entry_d5.tag;
  assign post_code_d5.shr_word.data = entry_d5.shr;

  lhn_secded_enc #(
      .DataW (TagDataW),
      .CheckW(TagCheckW)
  ) u_tag_enc (
      .data (entry_d5.tag),
      .check(post_code_d5.tag_word.check)
  );

  lhn_secded_enc #(
      .DataW (ShrDataW),
      .CheckW(ShrCheckW)
  ) u_shr_enc (
      .data (entry_d5.shr),
      .check(post_code_d5.shr_word.check)
  );

  // a way cleared in d5 takes the all-zero invalid codeword
  assign way_code_d5 = way_clear_d5 ? '0 : post_code_d5;

  always_comb begin
    for (int unsigned way = 0; way < DirWays; way++) begin
      post_base_d5[way] = (way_write_d5 && (way_d5 == WayW'(way))) ? way_code_d5 : row_d5[way];
    end
  end

  // Injection inverts entry bits after the check bits are computed. A bit
  // number past the entry selects nothing.
  always_comb begin
    inject_mask_d5 = '0;
    for (int unsigned bit_index = 0; bit_index < EntryW; bit_index++) begin
      inject_mask_d5[ctrl_dir_inject.way][bit_index] =
          (ctrl_dir_inject.bit0 == EntryBitW'(bit_index)) ||
          (ctrl_dir_inject.two && (ctrl_dir_inject.bit1 == EntryBitW'(bit_index)));
    end
  end

  assign dir_ctrl_inject_done = ctrl_dir_inject_valid && post_valid_d5;
  assign post_data_d5 = dir_ctrl_inject_done ? (post_base_d5 ^ inject_mask_d5) : post_base_d5;

endmodule
