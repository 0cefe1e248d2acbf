`timescale 1ns / 1ps

module tb_dir_secded;
  import lhn_pkg::*;
  import tb_dir_pkg::*;

  localparam int unsigned Samples = 300;
  localparam int unsigned DoublesPerSample = 40;

  logic [ TagDataW-1:0] tag_data_in;
  logic [TagCheckW-1:0] tag_check_enc;
  logic [ TagDataW-1:0] tag_dec_data_in;
  logic [TagCheckW-1:0] tag_dec_check_in;
  logic [ TagDataW-1:0] tag_dec_data_out;
  logic [TagCheckW-1:0] tag_dec_check_out;
  logic [TagCheckW-1:0] tag_dec_syndrome;
  logic                 tag_dec_corrected;
  logic                 tag_dec_uncorrectable;

  logic [ ShrDataW-1:0] shr_data_in;
  logic [ShrCheckW-1:0] shr_check_enc;
  logic [ ShrDataW-1:0] shr_dec_data_in;
  logic [ShrCheckW-1:0] shr_dec_check_in;
  logic [ ShrDataW-1:0] shr_dec_data_out;
  logic [ShrCheckW-1:0] shr_dec_check_out;
  logic [ShrCheckW-1:0] shr_dec_syndrome;
  logic                 shr_dec_corrected;
  logic                 shr_dec_uncorrectable;

  lhn_secded_enc #(
      .DataW (TagDataW),
      .CheckW(TagCheckW)
  ) u_tag_enc (
      .data (tag_data_in),
      .check(tag_check_enc)
  );

  lhn_secded_dec #(
      .DataW (TagDataW),
      .CheckW(TagCheckW)
  ) u_tag_dec (
      .data_in      (tag_dec_data_in),
      .check_in     (tag_dec_check_in),
      .data_out     (tag_dec_data_out),
      .check_out    (tag_dec_check_out),
      .syndrome     (tag_dec_syndrome),
      .corrected    (tag_dec_corrected),
      .uncorrectable(tag_dec_uncorrectable)
  );

  lhn_secded_enc #(
      .DataW (ShrDataW),
      .CheckW(ShrCheckW)
  ) u_shr_enc (
      .data (shr_data_in),
      .check(shr_check_enc)
  );

  lhn_secded_dec #(
      .DataW (ShrDataW),
      .CheckW(ShrCheckW)
  ) u_shr_dec (
      .data_in      (shr_dec_data_in),
      .check_in     (shr_dec_check_in),
      .data_out     (shr_dec_data_out),
      .check_out    (shr_dec_check_out),
      .syndrome     (shr_dec_syndrome),
      .corrected    (shr_dec_corrected),
      .uncorrectable(shr_dec_uncorrectable)
  );

  int unsigned seed;
  int unsigned errors;
  int unsigned singles_checked;
  int unsigned doubles_checked;
  ref_code_t   tag_ref;
  ref_code_t   shr_ref;

  task automatic fail(input string reason);
    $display("RESULT dir_secded FAIL %s", reason);
    $fatal(1, "dir_secded: %s", reason);
  endtask

  // drive one codeword into the decoder of the chosen width and compare
  task automatic check_word(input int unsigned width, input logic [RefMaxCodeW-1:0] word);
    ref_code_t code;
    logic [RefMaxCodeW-1:0] fixed;
    int expected_status;
    logic [RefMaxCodeW-1:0] got_fixed;
    logic [RefCheckW-1:0] got_syndrome;
    logic got_corrected;
    logic got_uncorrectable;
    code = (width == TagDataW) ? tag_ref : shr_ref;
    expected_status = ref_decode(code, word, fixed);
    if (width == TagDataW) begin
      tag_dec_data_in  = word[TagDataW-1:0];
      tag_dec_check_in = word[TagDataW+:TagCheckW];
      #1;
      got_fixed = RefMaxCodeW'({tag_dec_check_out, tag_dec_data_out});
      got_syndrome = tag_dec_syndrome;
      got_corrected = tag_dec_corrected;
      got_uncorrectable = tag_dec_uncorrectable;
    end else begin
      shr_dec_data_in  = word[ShrDataW-1:0];
      shr_dec_check_in = word[ShrDataW+:ShrCheckW];
      #1;
      got_fixed = RefMaxCodeW'({shr_dec_check_out, shr_dec_data_out});
      got_syndrome = shr_dec_syndrome;
      got_corrected = shr_dec_corrected;
      got_uncorrectable = shr_dec_uncorrectable;
    end
    if (got_syndrome != ref_syndrome(code, word)) begin
      $display("width %0d word %h syndrome %h expected %h", width, word, got_syndrome,
               ref_syndrome(code, word));
      errors++;
    end
    if (got_corrected != (expected_status == 1) ||
        got_uncorrectable != (expected_status == 2)) begin
      $display("width %0d word %h flags %b%b expected status %0d", width, word, got_corrected,
               got_uncorrectable, expected_status);
      errors++;
    end
    if (expected_status != 2 && got_fixed != fixed) begin
      $display("width %0d word %h corrected %h expected %h", width, word, got_fixed, fixed);
      errors++;
    end
    if (expected_status == 2 && got_fixed != word) begin
      $display("width %0d word %h altered to %h on an uncorrectable error", width, word, got_fixed);
      errors++;
    end
  endtask

  task automatic run_width(input int unsigned width);
    ref_code_t   code;
    int unsigned code_width;
    code = (width == TagDataW) ? tag_ref : shr_ref;
    code_width = width + RefCheckW;
    for (int unsigned sample = 0; sample <= Samples; sample ++) begin
      logic [RefMaxDataW-1:0] data;
      logic [  RefCheckW-1:0] check;
      logic [RefMaxCodeW-1:0] word;
      data = {$urandom(), $urandom()};
      if (sample == 0) data = '0;
      if (sample == 1) data = '1;
      data = data & ((RefMaxDataW'(1) << width) - 1);

      // encoder against the reference
      if (width == TagDataW) begin
        tag_data_in = data[TagDataW-1:0];
        #1;
        check = tag_check_enc;
      end else begin
        shr_data_in = data[ShrDataW-1:0];
        #1;
        check = shr_check_enc;
      end
      if (check != ref_check(code, data)) begin
        $display("width %0d data %h check %h expected %h", width, data, check, ref_check(code, data
                 ));
        errors++;
      end
      if (sample == 0 && check != '0) begin
        $display("width %0d: zero data does not encode to the zero codeword", width);
        errors++;
      end
      word = '0;
      word[RefMaxDataW-1:0] = data;
      word = word | (RefMaxCodeW'(ref_check(code, data)) << width);
      check_word(width, word);

      // every single-bit error
      for (int unsigned position = 0; position < code_width; position++) begin
        check_word(width, word ^ (RefMaxCodeW'(1) << position));
        singles_checked++;
      end

      // a random sample of double-bit errors
      for (int unsigned pick = 0; pick < DoublesPerSample; pick++) begin
        int unsigned first;
        int unsigned second;
        first  = $urandom_range(code_width - 1);
        second = $urandom_range(code_width - 2);
        if (second >= first) second++;
        check_word(width, word ^ (RefMaxCodeW'(1) << first) ^ (RefMaxCodeW'(1) << second));
        doubles_checked++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("dir_secded seed %0d", seed);
    void'($urandom(seed));
    errors = 0;
    singles_checked = 0;
    doubles_checked = 0;
    tag_ref = ref_code_build(TagDataW);
    shr_ref = ref_code_build(ShrDataW);
    tag_data_in = '0;
    shr_data_in = '0;
    tag_dec_data_in = '0;
    tag_dec_check_in = '0;
    shr_dec_data_in = '0;
    shr_dec_check_in = '0;
    run_width(TagDataW);
    run_width(ShrDataW);
    $display("dir_secded: %0d single and %0d double errors checked", singles_checked,
             doubles_checked);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (singles_checked == 0 || doubles_checked == 0) fail("nothing checked");
    $display("RESULT dir_secded PASS");
    $finish;
  end

  initial begin
    #10ms;
    fail("watchdog");
  end

endmodule
