module lhn_dir_ecc
  import lhn_pkg::*;
(
    input  dir_row_t                                   row_in,
    input  logic          [DirWays-1:0]                held,
    input  dir_tag_word_t [DirWays-1:0]                held_word,
    output dir_row_t                                   row_repaired,
    output dir_tag_t      [DirWays-1:0]                way_tag,
    output dir_shr_t      [DirWays-1:0]                way_shr,
    output logic          [DirWays-1:0]                tag_corrected,
    output logic          [DirWays-1:0]                shr_corrected,
    output logic          [DirWays-1:0]                tag_uncorrectable,
    output logic          [DirWays-1:0]                shr_uncorrectable,
    output logic          [DirWays-1:0][TagCheckW-1:0] tag_syndrome,
    output logic          [DirWays-1:0][ShrCheckW-1:0] shr_syndrome,
    output logic          [DirWays-1:0]                tag_rebuilt,
    output logic          [DirWays-1:0]                marker_read,
    output logic          [DirWays-1:0]                marker
);

  localparam dir_shr_t UnknownShr = '{state: DST_S, mode: MODE_UNKNOWN, count: '0, ptr: '0};

  logic [ShrCheckW-1:0] unknown_check;

  lhn_secded_enc #(
      .DataW (ShrDataW),
      .CheckW(ShrCheckW)
  ) u_unknown_enc (
      .data (UnknownShr),
      .check(unknown_check)
  );

  for (genvar way = 0; way < DirWays; way++) begin : g_way
    dir_code_t code_in;
    dir_code_t code_out;
    logic      new_marker;
    logic      shr_lost;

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

    assign way_tag[way] = code_out.tag_word.data;
    assign way_shr[way] = code_out.shr_word.data;

    // repair of uncorrectable codewords
    assign tag_rebuilt[way] = tag_uncorrectable[way] && held[way];
    assign new_marker = tag_uncorrectable[way] && !held[way];
    assign shr_lost = tag_uncorrectable[way] || shr_uncorrectable[way];

    assign marker_read[way] = !shr_lost && entry_is_marker({way_tag[way], way_shr[way]});

    // an invalid way whose sharer word is lost may have been a marker, so it stays one
    assign marker[way] = marker_read[way] || new_marker ||
        (shr_uncorrectable[way] && !tag_uncorrectable[way] && !way_tag[way].valid);

    always_comb begin
      row_repaired[way] = code_out;
      if (tag_rebuilt[way]) begin
        row_repaired[way][EntryW-1:ShrWordW] = held_word[way];
      end else if (new_marker) begin
        row_repaired[way][EntryW-1:ShrWordW] = '0;
      end
      if (shr_lost) begin
        row_repaired[way][ShrWordW-1:0] = {unknown_check, UnknownShr};
      end
    end
  end

endmodule
