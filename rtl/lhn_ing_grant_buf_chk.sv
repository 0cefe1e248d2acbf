// rst_n both clears the shadow state and gates every property through disable iff
/* verilator lint_off SYNCASYNCNET */
module lhn_ing_grant_buf_chk
  import lhn_pkg::*;
#(
    parameter int unsigned Depth  = GrantBufDepth,
    parameter int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input req_flit_t              push_flit,
    input logic                   push_ready,
    input logic                   head_any,
    input logic                   head_valid,
    input logic                   head_refused,
    input req_flit_t              head,
    input logic                   head_issue,
    input logic                   head_answer,
    input logic      [LevelW-1:0] count,
    input logic      [ Depth-1:0] stall_q,
    input logic      [ Depth-1:0] refused_q,
    input req_flit_t [ Depth-1:0] req_q
);

  // shadow entries, kept from the ports in arrival order
  req_flit_t [Depth-1:0] shadow_req_q;
  logic      [Depth-1:0] shadow_used_q;
  logic      [Depth-1:0] head_hit;
  logic      [Depth-1:0] shadow_fill;
  logic                  head_leave;

  // the head as picked from the entries in the cycle itself
  logic      [Depth-1:0] ref_cand;
  logic      [Depth-1:0] ref_pick;
  req_flit_t             ref_head;

  assign head_leave = head_issue || head_answer;

  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      ref_cand[index] = (32'(index) < 32'(count)) && (!stall_q[index] || refused_q[index]);
    end
    ref_pick = '0;
    ref_head = '0;
    for (int index = Depth - 1; index >= 0; index--) begin
      if (ref_cand[index]) begin
        ref_pick = Depth'(1) << index;
        ref_head = req_q[index];
      end
    end
    ref_head.granted = 1'b1;
  end

  // the oldest shadow entry equal to the head, and the lowest free entry
  always_comb begin
    head_hit    = '0;
    shadow_fill = '0;
    for (int index = Depth - 1; index >= 0; index--) begin
      if (shadow_used_q[index] && (shadow_req_q[index] == head)) begin
        head_hit = Depth'(1) << index;
      end
    end
    for (int index = Depth - 1; index >= 0; index--) begin
      if (!shadow_used_q[index]) begin
        shadow_fill = Depth'(1) << index;
      end
    end
    if (!push_valid) begin
      shadow_fill = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_used_q <= '0;
      shadow_req_q  <= '0;
    end else begin
      for (int index = 0; index < Depth; index++) begin
        if (shadow_fill[index]) begin
          shadow_used_q[index] <= 1'b1;
          shadow_req_q[index]  <= push_flit;
        end else if (head_leave && head_hit[index]) begin
          shadow_used_q[index] <= 1'b0;
        end
      end
    end
  end

  buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);

  // only granted resends are buffered
  buffer_holds_resends :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_flit.granted);

  buffer_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == 32'($countones(
      shadow_used_q
  )) && 32'(count) <= Depth);

  // a resend leaves field for field as it came, issued or answered
  head_is_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) head_any |-> head_hit != '0);

  head_flags_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid == (head_any && !head_refused) && (head_any || !head_refused));

  issue_needs_open_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_issue |-> head_valid && !head_answer);

  answer_needs_refused_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_answer |-> head_any && head_refused);

  // the registered head is the one picked from the entries in its own cycle
  head_registered_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_any == (ref_cand != '0) && head_refused == ((ref_pick & refused_q) != '0) &&
        (!head_any || head == ref_head));

  empty_presents_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !head_any);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lhn_ing_grant_buf lhn_ing_grant_buf_chk #(
    .Depth (Depth),
    .LevelW(LevelW)
) u_ing_grant_buf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .push_flit   (push_flit),
    .push_ready  (push_ready),
    .head_any    (head_any),
    .head_valid  (head_valid),
    .head_refused(head_refused),
    .head        (head),
    .head_issue  (head_issue),
    .head_answer (head_answer),
    .count       (count),
    .stall_q     (stall_q),
    .refused_q   (refused_q),
    .req_q       (req_q)
);
