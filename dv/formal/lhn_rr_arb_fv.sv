module lhn_rr_arb_fv #(
    parameter int unsigned Width = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Width-1:0] req,
    input logic             advance
);

  localparam int unsigned PassW = $clog2(Width + 1);

  logic [Width-1:0]            grant;
  logic [Width-1:0][PassW-1:0] passed_q;
  logic                        start_q = 1'b1;

  lhn_rr_arb #(
      .Width(Width)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  // the proof starts in reset, which is then held off
  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // grants to others while a request waits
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

  always_comb begin
    if (rst_n) begin
      assert ((grant & ~req) == '0);
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((req == '0) || (grant != '0));
      for (int i = 0; i < Width; i++) begin
        assert (passed_q[i] < PassW'(Width));
      end
    end
  end

endmodule
