module lhn_secded_enc #(
    parameter int unsigned DataW  = 32,
    parameter int unsigned CheckW = 7
) (
    input  logic [ DataW-1:0] data,
    output logic [CheckW-1:0] check
);

  typedef logic [DataW-1:0][CheckW-1:0] column_table_t;

  // Hsiao code: data bit i uses the i-th weight-3 column in ascending order,
  // check bit j the column with only bit j set. Zero data encodes to zero.
  function automatic column_table_t encoder_columns();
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

  localparam column_table_t Columns = encoder_columns();

  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      check = check ^ (Columns[bit_index] & {CheckW{data[bit_index]}});
    end
  end

endmodule
