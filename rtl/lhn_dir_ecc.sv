module lhn_dir_ecc
  import lhn_pkg::*;
(
    input  dir_row_t                              row_in,
    output dir_row_t                              row_fixed,
    output dir_tag_t [DirWays-1:0]                way_tag,
    output dir_shr_t [DirWays-1:0]                way_shr,
    output logic     [DirWays-1:0]                tag_corrected,
    output logic     [DirWays-1:0]                shr_corrected,
    output logic     [DirWays-1:0]                tag_uncorrectable,
    output logic     [DirWays-1:0]                shr_uncorrectable,
    output logic     [DirWays-1:0][TagCheckW-1:0] tag_syndrome,
    output logic     [DirWays-1:0][ShrCheckW-1:0] shr_syndrome
);

  for (genvar way = 0; way < DirWays; way++) begin : g_way
    dir_code_t code_in;
    dir_code_t code_out;

    assign code_in = row_in[way];

    lhn_secded_dec #(
        .DataW (TagDataW),
        .CheckW(TagCheckW)
    ) u_tag_dec (
        .data_in      (code_in.tag_word.data),
        .check_in     (code_in.tag_word.check),
        .data_out     (code_out.tag_word.data),
        .check_out    (code_out.tag_word.check),
        .syndrome     (tag_syndrome[way]),
        .corrected    (tag_corrected[way]),
        .uncorrectable(tag_uncorrectable[way])
    );

    lhn_secded_dec #(
        .DataW (ShrDataW),
        .CheckW(ShrCheckW)
    ) u_shr_dec (
        .data_in      (code_in.shr_word.data),
        .check_in     (code_in.shr_word.check),
        .data_out     (code_out.shr_word.data),
        .check_out    (code_out.shr_word.check),
        .syndrome     (shr_syndrome[way]),
        .corrected    (shr_corrected[way]),
        .uncorrectable(shr_uncorrectable[way])
    );

    assign row_fixed[way] = code_out;
    assign way_tag[way]   = code_out.tag_word.data;
    assign way_shr[way]   = code_out.shr_word.data;
  end

endmodule
