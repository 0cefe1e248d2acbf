// sampled state is kept in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
module lhn_cov_dir_ecc
  import lhn_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              valid_d4,
    input logic                              hazard_d4,
    input logic [DirWays-1:0]                tag_corr_d4,
    input logic [DirWays-1:0]                shr_corr_d4,
    input logic [DirWays-1:0]                tag_bad_d4,
    input logic [DirWays-1:0]                shr_bad_d4,
    input logic [DirWays-1:0][TagCheckW-1:0] tag_syn_d4,
    input logic [DirWays-1:0][ShrCheckW-1:0] shr_syn_d4
);

  typedef enum int {
    ECC_DATA_BIT,
    ECC_CHECK_BIT,
    ECC_DOUBLE
  } ecc_kind_e;

  typedef enum int {
    WORD_TAG,
    WORD_SHR
  } ecc_word_e;

  ecc_kind_e ecc_kind;
  ecc_word_e ecc_word;

  // error kind on each codeword of an entry
  covergroup cg_ecc;
    cp_kind: coverpoint ecc_kind {
      bins data_bit = {ECC_DATA_BIT}; bins check_bit = {ECC_CHECK_BIT}; bins double = {ECC_DOUBLE};
    }
    cp_word: coverpoint ecc_word {bins tag = {WORD_TAG}; bins sharer = {WORD_SHR};}
    kind_x_word: cross cp_kind, cp_word;
  endgroup

  cg_ecc ecc_cg = new();

  // a single error in a check bit has a syndrome of weight one, in a data bit of weight three
  function automatic ecc_kind_e kind_of(logic bad, logic [7:0] syndrome);
    if (bad) return ECC_DOUBLE;
    return ($countones(syndrome) == 1) ? ECC_CHECK_BIT : ECC_DATA_BIT;
  endfunction

  always @(posedge clk) begin
    if (rst_n && valid_d4 && !hazard_d4) begin
      for (int way = 0; way < DirWays; way++) begin
        if (tag_corr_d4[way] || tag_bad_d4[way]) begin
          ecc_word = WORD_TAG;
          ecc_kind = kind_of(tag_bad_d4[way], 8'(tag_syn_d4[way]));
          ecc_cg.sample();
        end
        if (shr_corr_d4[way] || shr_bad_d4[way]) begin
          ecc_word = WORD_SHR;
          ecc_kind = kind_of(shr_bad_d4[way], 8'(shr_syn_d4[way]));
          ecc_cg.sample();
        end
      end
    end
  end

endmodule
