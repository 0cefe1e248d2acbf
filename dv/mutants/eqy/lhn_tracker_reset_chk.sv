module lhn_tracker_reset_chk
  import lhn_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [NumTrk-1:0] notice_head_d4,
    input logic [NumTrk-1:0] notice_open,
    input logic              op_notice_d4,
    input logic              op_valid_d5,
    input logic              held
);

  logic [2:0] edges_q;

  // clock edges since the last reset, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_q <= '0;
    end else if (edges_q != 3'd7) begin
      edges_q <= edges_q + 3'd1;
    end
  end

  always_comb begin
    if (edges_q == 3'd1) begin
      assert (!(|(notice_head_d4 & notice_open)));
    end
    if (edges_q == 3'd2) begin
      assert (!op_notice_d4);
      assert (!op_valid_d5);
    end
    if (edges_q == 3'd3) begin
      assert (!op_valid_d5);
      assert (!held);
    end
  end

  // the proof starts in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
    end
  end

endmodule

bind lhn_tracker lhn_tracker_reset_chk u_reset_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .notice_head_d4(notice_head_d4),
    .notice_open   (notice_open),
    .op_notice_d4  (u_issue.op_notice_d4_q),
    .op_valid_d5   (u_issue.op_valid_d5_q),
    .held          (u_lock.held)
);
