module lhn_rr_pick #(
    parameter int unsigned Width = 4
) (
    input  logic [Width-1:0] req,
    input  logic [Width-1:0] mask,
    output logic [Width-1:0] grant,
    output logic [Width-1:0] mask_next
);

  logic [Width-1:0] masked_req;
  logic [Width-1:0] masked_grant;
  logic [Width-1:0] plain_grant;

  assign masked_req = req & mask;
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant = req & ~(req - 1'b1);
  assign grant = (masked_req != '0) ? masked_grant : plain_grant;

  // requesters above the winner go first next time
  assign mask_next = ~((grant << 1) - 1'b1) & ~grant;

endmodule
