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
  logic [Width-1:0] mask_next;

  lhn_rr_pick #(
      .Width(Width)
  ) u_pick (
      .req      (req),
      .mask     (mask_q),
      .grant    (grant),
      .mask_next(mask_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      mask_q <= mask_next;
    end
  end

endmodule
