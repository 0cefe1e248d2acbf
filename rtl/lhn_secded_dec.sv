module lhn_secded_dec #(
    parameter int unsigned DataW  = 32,
    parameter int unsigned CheckW = 7
) (
    input  logic [ DataW-1:0] data_in,
    input  logic [CheckW-1:0] check_in,
    output logic [ DataW-1:0] data_out,
    output logic [CheckW-1:0] check_out,
    output logic [CheckW-1:0] syndrome,
    output logic              corrected,
    output logic              uncorrectable
);

  typedef logic [DataW-1:0][CheckW-1:0] column_table_t;

  // same column order as lhn_secded_enc
  function automatic column_table_t decoder_columns();
    column_table_t columns;
    int unsigned   next;
    columns = '0;
    next = 0;
    for (int unsigned value = 0; value < (1 << CheckW); value++) begin
      if ($countones(value) == 3 && next < DataW) begin
        columns[next] = CheckW'(value);
        next++;
      end
    end
    return columns;
  endfunction

  localparam column_table_t Columns = decoder_columns();

  logic [CheckW-1:0] check_calc;
  logic [ DataW-1:0] data_flip;
  logic [CheckW-1:0] check_flip;

  lhn_secded_enc #(
      .DataW (DataW),
      .CheckW(CheckW)
  ) u_enc (
      .data (data_in),
      .check(check_calc)
  );

  assign syndrome = check_calc ^ check_in;

  // single-bit error locator
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      data_flip[bit_index] = (syndrome == Columns[bit_index]);
    end
    for (int unsigned bit_index = 0; bit_index < CheckW; bit_index++) begin
      check_flip[bit_index] = (syndrome == CheckW'(1 << bit_index));
    end
  end

  assign data_out = data_in ^ data_flip;
  assign check_out = check_in ^ check_flip;
  assign corrected = (|data_flip) || (|check_flip);

  // even weight, or an odd weight that names no column
  assign uncorrectable = (syndrome != '0) && !corrected;

endmodule
