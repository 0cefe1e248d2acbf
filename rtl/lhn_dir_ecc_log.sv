module lhn_dir_ecc_log
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // d4 flags, loaded for a pass that may write its row
    input logic                              load_d4,
    input logic [   SetW-1:0]                set_d4,
    input logic [DirWays-1:0]                tag_corrected_d4,
    input logic [DirWays-1:0]                shr_corrected_d4,
    input logic [DirWays-1:0]                tag_uncorrectable_d4,
    input logic [DirWays-1:0]                shr_uncorrectable_d4,
    input logic [DirWays-1:0][TagCheckW-1:0] tag_syndrome_d4,
    input logic [DirWays-1:0][ShrCheckW-1:0] shr_syndrome_d4,
    input logic [DirWays-1:0]                marker_d4,

    // d5 row write, known after the lock result
    input logic write_d5,

    // one cycle after d5
    output logic        dir_ctrl_ecc_valid,
    output ecc_report_t dir_ctrl_ecc
);

  localparam int unsigned NumWords = 2 * DirWays;

  logic        [  DirWays-1:0] log_ways_d4;
  logic        [     WayW-1:0] log_way_d4;
  ecc_word_e                   log_word_d4;
  logic        [TagCheckW-1:0] log_syndrome_d4;

  logic        [     SetW-1:0] set_d5;
  logic        [ NumWords-1:0] corr_flags_d5;
  logic        [ NumWords-1:0] uncorr_flags_d5;
  logic        [     WayW-1:0] log_way_d5;
  ecc_word_e                   log_word_d5;
  logic                        log_marker_d5;
  logic        [TagCheckW-1:0] log_syndrome_d5;
  logic        [ EccPassW-1:0] corr_count_d5;
  logic        [ EccPassW-1:0] uncorr_count_d5;

  logic                        ecc_valid_q;
  ecc_report_t                 ecc_q;

  // lowest way, tag word before sharer word
  assign log_ways_d4 = tag_uncorrectable_d4 | shr_uncorrectable_d4;

  always_comb begin
    log_way_d4 = '0;
    for (int way = DirWays - 1; way >= 0; way--) begin
      if (log_ways_d4[way]) begin
        log_way_d4 = WayW'(way);
      end
    end
  end

  assign log_word_d4 = tag_uncorrectable_d4[log_way_d4] ? ECC_WORD_TAG : ECC_WORD_SHR;
  assign log_syndrome_d4 = tag_uncorrectable_d4[log_way_d4] ? tag_syndrome_d4[log_way_d4] :
      shr_syndrome_d4[log_way_d4];

  // d4 to d5
  always_ff @(posedge clk) begin
    if (load_d4) begin
      set_d5 <= set_d4;
      corr_flags_d5 <= {shr_corrected_d4, tag_corrected_d4};
      uncorr_flags_d5 <= {shr_uncorrectable_d4, tag_uncorrectable_d4};
      log_way_d5 <= log_way_d4;
      log_word_d5 <= log_word_d4;
      log_marker_d5 <= marker_d4[log_way_d4];
      log_syndrome_d5 <= log_syndrome_d4;
    end
  end

  // d5 counts
  always_comb begin
    corr_count_d5   = '0;
    uncorr_count_d5 = '0;
    for (int unsigned word = 0; word < NumWords; word++) begin
      corr_count_d5   = corr_count_d5 + EccPassW'(corr_flags_d5[word]);
      uncorr_count_d5 = uncorr_count_d5 + EccPassW'(uncorr_flags_d5[word]);
    end
  end

  // report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_valid_q <= 1'b0;
      ecc_q <= '0;
    end else begin
      ecc_valid_q <= write_d5 && ((corr_flags_d5 != '0) || (uncorr_flags_d5 != '0));
      if (write_d5) begin
        ecc_q.corr <= corr_count_d5;
        ecc_q.uncorr <= uncorr_count_d5;
        ecc_q.log_valid <= (uncorr_flags_d5 != '0);
        ecc_q.set <= set_d5;
        ecc_q.way <= log_way_d5;
        ecc_q.word <= log_word_d5;
        ecc_q.marker <= log_marker_d5;
        ecc_q.syndrome <= log_syndrome_d5;
      end
    end
  end

  assign dir_ctrl_ecc_valid = ecc_valid_q;
  assign dir_ctrl_ecc = ecc_q;

endmodule
