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
    output logic      [LevelW-1:0] count,

    // head of the next cycle, as kept or as after an issue in this cycle
    output logic      keep_any,
    output req_flit_t keep_head,
    output logic      issue_any,
    output req_flit_t issue_head
);

  localparam int unsigned ReqW = $bits(req_flit_t);
  localparam int unsigned SlotW = Depth + 1;

  logic      [LevelW-1:0] count_q;
  logic      [LevelW-1:0] append;
  logic      [ Depth-1:0] used;
  logic      [ Depth-1:0] stall_q;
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

  // head registers and their next values
  logic                   head_any_q;
  logic                   head_refused_q;
  req_flit_t              head_q;
  logic      [ SlotW-1:0] slot_cand;
  logic      [ SlotW-1:0] slot_refused;
  logic      [ SlotW-1:0] keep_cand;
  logic      [ SlotW-1:0] keep_pick;
  logic      [ SlotW-1:0] issue_cand;
  logic      [ SlotW-1:0] issue_pick;
  req_flit_t [ SlotW-1:0] slot_req;
  logic                   keep_refused;
  logic                   issue_refused;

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
  assign cand   = used & (~stall_q | refused_q);
  assign pick   = cand & ~(cand - 1'b1);
  assign remove = head_issue || head_answer;
  // entries at or above the pick
  assign below  = pick - 1'b1;

  // The head and its flags are registered from the next cycle's entries, so nothing is
  // picked in the tracker's issue cycle. Both outcomes of the issue are picked ahead, in
  // the present order with the arrival last, and the issue only selects between them.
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

  assign slot_req = {push_flit, req_q};
  assign slot_refused = {ctrl_ing_refuse[push_flit.src], refuse_now};
  assign slot_cand = {
    push_valid && (!arrival_match || ctrl_ing_refuse[push_flit.src]), used & (~match | refuse_now)
  };
  assign keep_cand = slot_cand & ~({1'b0, pick} &{SlotW{head_answer}});
  assign issue_cand = slot_cand & ~{1'b0, pick};
  assign keep_pick = keep_cand & ~(keep_cand - 1'b1);
  assign issue_pick = issue_cand & ~(issue_cand - 1'b1);
  assign keep_any = |keep_cand;
  assign issue_any = |issue_cand;
  assign keep_refused = |(keep_pick & slot_refused);
  assign issue_refused = |(issue_pick & slot_refused);

  // one-hot and-or picks
  always_comb begin
    keep_head  = '0;
    issue_head = '0;
    for (int slot = 0; slot < SlotW; slot++) begin
      keep_head  = keep_head | ({ReqW{keep_pick[slot]}} & slot_req[slot]);
      issue_head = issue_head | ({ReqW{issue_pick[slot]}} & slot_req[slot]);
    end
    keep_head.granted  = 1'b1;
    issue_head.granted = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_any_q     <= 1'b0;
      head_refused_q <= 1'b0;
    end else if (head_issue) begin
      head_any_q     <= issue_any;
      head_refused_q <= issue_refused;
    end else begin
      head_any_q     <= keep_any;
      head_refused_q <= keep_refused;
    end
  end

  always_ff @(posedge clk) begin
    head_q <= head_issue ? issue_head : keep_head;
  end

  assign head_any = head_any_q;
  assign head_refused = head_refused_q;
  assign head_valid = head_any_q && !head_refused_q;
  assign head = head_q;

  // close up over the leaving entry, then append
  assign shift = remove ? ~below : '0;
  assign append = count_q - LevelW'(remove);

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
