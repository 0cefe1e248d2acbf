/* verilator lint_off SYNCASYNCNET */
module lhn_rr_arb_chk #(
    parameter int unsigned Width = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Width-1:0] req,
    input logic             advance,
    input logic [Width-1:0] grant
);

  localparam int unsigned PassW = $clog2(Width + 1);

  // grants to others while a request waits
  logic [Width-1:0][PassW-1:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int i = 0; i < Width; i++) begin
        if (!req[i] || grant[i]) begin
          passed_q[i] <= '0;
        end else if (advance && (grant != '0)) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));

  for (genvar i = 0; i < Width; i++) begin : g_requester
    passed_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[i] < PassW'(Width));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lhn_rr_arb lhn_rr_arb_chk #(
    .Width(Width)
) u_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);
