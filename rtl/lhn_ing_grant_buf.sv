module lhn_ing_grant_buf
  import lhn_pkg::*;
#(
    parameter int unsigned Depth  = GrantBufDepth,
    parameter int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // granted resends
    input  logic      push_valid,
    input  req_flit_t push_flit,
    output logic      push_ready,

    // set whose new requests the trackers hold back
    input logic            trk_ing_blocked_set_valid,
    input logic [SetW-1:0] trk_ing_blocked_set,

    input logic [NumCores-1:0] ctrl_ing_refuse,

    // oldest entry open for issue, or a refused one to answer
    output logic                   head_any,
    output logic                   head_valid,
    output logic                   head_refused,
    output req_flit_t              head,
    input  logic                   head_issue,
    input  logic                   head_answer,
    output logic      [LevelW-1:0] count
);

  localparam int unsigned ReqW = $bits(req_flit_t);

  logic      [LevelW-1:0] count_q;
  logic      [LevelW-1:0] append;
  logic      [ Depth-1:0] used;
  logic      [ Depth-1:0] stall_q;
  logic      [ Depth-1:0] open;
  logic      [ Depth-1:0] cand;
  logic      [ Depth-1:0] refused_q;
  logic      [ Depth-1:0] refuse_now;
  logic      [ Depth-1:0] pick;
  logic      [ Depth-1:0] below;
  logic      [ Depth-1:0] shift;
  logic      [ Depth-1:0] fill;
  logic      [ Depth-1:0] match;
  logic                   remove;
  logic                   arrival_match;
  req_flit_t [ Depth-1:0] req_q;
  logic      [  ReqW-1:0] pick_bits;

  assign push_ready = (count_q != LevelW'(Depth));
  assign count = count_q;

  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      used[index] = (LevelW'(index) < count_q);
    end
  end

  // Entries stay oldest first and close up over an entry that leaves. The oldest entry
  // whose set was not blocked in the previous cycle is presented. The blocked flags are
  // registered to keep the set compare out of the tracker's issue cycle, so the tracker
  // unit must still refuse a request of its blocked set in the first cycle of a block.
  // A resend of a refused core is picked even when its set is blocked, and is answered with
  // an error on the response path instead of being presented.
  assign open = used & ~stall_q;
  assign cand = open | (used & refused_q);
  assign pick = cand & ~(cand - 1'b1);
  assign head_any = |cand;
  assign head_refused = |(pick & refused_q);
  assign head_valid = head_any && !head_refused;
  assign remove = head_issue || head_answer;
  // entries at or above the pick
  assign below = pick - 1'b1;

  // one-hot and-or pick
  always_comb begin
    pick_bits = '0;
    for (int index = 0; index < Depth; index++) begin
      pick_bits = pick_bits | ({ReqW{pick[index]}} & req_q[index]);
    end
  end

  always_comb begin
    head = pick_bits;
    head.granted = 1'b1;
  end

  // close up over the leaving entry, then append
  assign shift  = remove ? ~below : '0;
  assign append = count_q - LevelW'(remove);

  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      fill[index] = push_valid && (append == LevelW'(index));
      match[index] = trk_ing_blocked_set_valid &&
          (la_set(req_q[index].addr[PaW-1:LineOffW]) == trk_ing_blocked_set);
      refuse_now[index] = ctrl_ing_refuse[req_q[index].src];
    end
  end

  assign arrival_match = trk_ing_blocked_set_valid && (la_set(
      push_flit.addr[PaW-1:LineOffW]
  ) == trk_ing_blocked_set);

  always_ff @(posedge clk) begin
    for (int index = 0; index < Depth; index++) begin
      if (fill[index]) begin
        req_q[index] <= push_flit;
      end else if (shift[index] && (index < Depth - 1)) begin
        req_q[index] <= req_q[index+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      stall_q   <= '0;
      refused_q <= '0;
    end else begin
      count_q <= append + LevelW'(push_valid);
      for (int index = 0; index < Depth; index++) begin
        if (fill[index]) begin
          stall_q[index]   <= arrival_match;
          refused_q[index] <= ctrl_ing_refuse[push_flit.src];
        end else if (shift[index] && (index < Depth - 1)) begin
          stall_q[index]   <= match[index+1];
          refused_q[index] <= refuse_now[index+1];
        end else begin
          stall_q[index]   <= match[index];
          refused_q[index] <= refuse_now[index];
        end
      end
    end
  end

endmodule
