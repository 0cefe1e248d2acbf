module lhn_rr_arb #(
    parameter int unsigned Width = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] req,
    input  logic             advance,
    output logic [Width-1:0] grant
);

  logic [Width-1:0] mask_q;
  logic [Width-1:0] masked_req;
  logic [Width-1:0] masked_grant;
  logic [Width-1:0] plain_grant;

  assign masked_req = req & mask_q;
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant = req & ~(req - 1'b1);
  assign grant = (masked_req != '0) ? masked_grant : plain_grant;

  // requesters above the last winner go first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      mask_q <= ~((grant << 1) - 1'b1) & ~grant;
    end
  end

endmodule
