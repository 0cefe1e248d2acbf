// rst_n both clears the shadow state and gates every property through disable iff
/* verilator lint_off SYNCASYNCNET */
module lhn_ing_notice_chk
  import lhn_pkg::*;
#(
    parameter int unsigned EvictCountW = $clog2(EvictQueueDepth + 1),
    parameter int unsigned AnswerQueueDepth = 4,
    parameter int unsigned AnswerCountW = $clog2(AnswerQueueDepth + 1)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      notice_valid,
    input logic          [       CoreW-1:0]          notice_core,
    input logic          [         LaW-1:0]          notice_line,
    input logic                                      notice_wb,
    input logic                                      notice_credit,
    input logic                                      ing_trk_evict_valid,
    input req_flit_t                                 ing_trk_evict_req,
    input logic                                      trk_ing_evict_ready,
    input logic          [    NumCores-1:0]          ing_trk_evq_valid,
    input logic          [    NumCores-1:0][LaW-1:0] ing_trk_evq_line,
    input logic          [    NumCores-1:0]          ing_trk_evq_wb,
    input logic                                      trk_ing_claim_valid,
    input notice_claim_t                             trk_ing_claim,
    input logic                                      ing_trk_claim_ready,
    input logic                                      answer_valid,
    input rspo_flit_t                                answer_flit,
    input logic                                      answer_take,
    input logic          [    NumCores-1:0]          evq_used_q,
    input logic                                      answer_push_ready,
    input logic          [AnswerCountW-1:0]          answer_count,
    input logic          [ EvictCountW-1:0]          evict_owed_q
);

  localparam int unsigned EvictHeldW = EvictCountW + 1;
  localparam int unsigned EvictCreditSum = EvictQueueDepth;

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_OPEN    = 2'd1,
    SLOT_CLAIMED = 2'd2
  } slot_e;

  // credits held by the mesh
  logic          [EvictHeldW-1:0]          evict_held_q;

  // eviction queue shadow, kept from the ports alone
  slot_e         [  NumCores-1:0]          slot_q;
  logic          [  NumCores-1:0][LaW-1:0] slot_line_q;
  logic          [  NumCores-1:0]          slot_wb_q;
  notice_claim_t [  NumCores-1:0]          slot_claim_q;
  logic                                    claim_fire;
  logic                                    take_fire;
  logic          [     CoreW-1:0]          claim_core;
  logic          [     CoreW-1:0]          take_core;
  logic          [     CoreW-1:0]          answer_core;
  logic          [  NumCores-1:0]          shadow_open;
  logic          [  NumCores-1:0]          contents_bad;
  logic          [  NumCores-1:0]          shadow_claimed;

  assign claim_fire  = trk_ing_claim_valid && ing_trk_claim_ready;
  assign take_fire   = ing_trk_evict_valid && trk_ing_evict_ready;
  assign claim_core  = trk_ing_claim.core;
  assign take_core   = ing_trk_evict_req.src;
  assign answer_core = answer_flit.dst;

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      shadow_open[core] = (slot_q[core] == SLOT_OPEN);
      shadow_claimed[core] = (slot_q[core] == SLOT_CLAIMED);
      contents_bad[core] = shadow_open[core] && ((ing_trk_evq_line[core] != slot_line_q[core]) ||
          (ing_trk_evq_wb[core] != slot_wb_q[core]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_held_q <= '0;
    end else begin
      evict_held_q <= evict_held_q + EvictHeldW'(notice_credit) - EvictHeldW'(notice_valid);
    end
  end

  // eviction queue shadow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= {NumCores{SLOT_EMPTY}};
      slot_line_q <= '0;
      slot_wb_q <= '0;
      slot_claim_q <= '0;
    end else begin
      if (answer_take) begin
        slot_q[answer_core] <= SLOT_EMPTY;
      end
      if (take_fire) begin
        slot_q[take_core] <= SLOT_EMPTY;
      end
      if (claim_fire) begin
        slot_q[claim_core] <= SLOT_CLAIMED;
        slot_claim_q[claim_core] <= trk_ing_claim;
      end
      if (notice_valid) begin
        slot_q[notice_core] <= SLOT_OPEN;
        slot_line_q[notice_core] <= notice_line;
        slot_wb_q[notice_core] <= notice_wb;
      end
    end
  end

  // link credits
  evict_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) notice_valid |-> evict_held_q != '0);

  evict_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(evict_held_q) + 32'($countones(
      evq_used_q
  )) + 32'(evict_owed_q) + 32'(notice_credit) == EvictCreditSum);

  evict_owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(evict_owed_q) <= EvictQueueDepth);

  // eviction queue
  // A second notice from a core whose entry is still used breaks the one-notice rule of
  // the sender.
  notice_for_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    notice_valid |-> slot_q[notice_core] == SLOT_EMPTY && !evq_used_q[notice_core]);

  evq_valid_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_evq_valid == shadow_open);

  evq_used_covers_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) (shadow_open & ~evq_used_q) == '0);

  evq_contents_match :
  assert property (@(posedge clk) disable iff (!rst_n) contents_bad == '0);

  claim_names_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n) claim_fire |-> shadow_open[claim_core]);

  claim_answer_fits_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_fire |-> (slot_wb_q[claim_core] ?
        (trk_ing_claim.answer == ANS_WB_PULL || trk_ing_claim.answer == ANS_WB_DONE) :
        (trk_ing_claim.answer == ANS_EVICT_ACK)));

  // The tracker does not take the offered notice in the cycle it claims it.
  never_claimed_and_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(claim_fire && take_fire && claim_core == take_core));

  offer_is_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_evict_valid |-> shadow_open[take_core] &&
        ing_trk_evict_req.addr == {slot_line_q[take_core], LineOffW'(0)} &&
        ing_trk_evict_req.op == (slot_wb_q[take_core] ? REQ_WRITEBACK : REQ_EVICT));

  answer_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(answer_count) <= AnswerQueueDepth && !(claim_fire && !answer_push_ready));

  // every claim not yet answered waits in the answer queue
  answer_queue_holds_claims :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(answer_count) == 32'($countones(
      shadow_claimed
  )));

  answer_take_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) answer_take |-> answer_valid);

  answer_frees_claimed_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_take |-> evq_used_q[answer_core] && !ing_trk_evq_valid[answer_core]);

  // Each claimed entry is answered once, with the claim's fields and the entry's line.
  answer_matches_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_valid |-> slot_q[answer_core] == SLOT_CLAIMED &&
        answer_flit.htag == slot_claim_q[answer_core].htag &&
        answer_flit.slot == slot_claim_q[answer_core].slot &&
        answer_flit.line == slot_line_q[answer_core] &&
        answer_flit.txn == '0 && answer_flit.state == GRANT_S &&
        answer_flit.op == (slot_claim_q[answer_core].answer == ANS_WB_PULL ? RSPO_WB_PULL :
        (slot_claim_q[answer_core].answer == ANS_WB_DONE ? RSPO_WB_DONE : RSPO_EVICT_ACK)));

  // The offer holds until it is taken or claimed.
  evict_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_evict_valid && !trk_ing_evict_ready && !(claim_fire && claim_core == take_core) |=>
        ing_trk_evict_valid && $stable(
      ing_trk_evict_req
  ));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lhn_ing_notice lhn_ing_notice_chk #(
    .AnswerQueueDepth(AnswerQueueDepth)
) u_ing_notice_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .notice_valid       (notice_valid),
    .notice_core        (notice_core),
    .notice_line        (notice_line),
    .notice_wb          (notice_wb),
    .notice_credit      (notice_credit),
    .ing_trk_evict_valid(ing_trk_evict_valid),
    .ing_trk_evict_req  (ing_trk_evict_req),
    .trk_ing_evict_ready(trk_ing_evict_ready),
    .ing_trk_evq_valid  (ing_trk_evq_valid),
    .ing_trk_evq_line   (ing_trk_evq_line),
    .ing_trk_evq_wb     (ing_trk_evq_wb),
    .trk_ing_claim_valid(trk_ing_claim_valid),
    .trk_ing_claim      (trk_ing_claim),
    .ing_trk_claim_ready(ing_trk_claim_ready),
    .answer_valid       (answer_valid),
    .answer_flit        (answer_flit),
    .answer_take        (answer_take),
    .evq_used_q         (evq_used_q),
    .answer_push_ready  (answer_push_ready),
    .answer_count       (answer_count),
    .evict_owed_q       (evict_owed_q)
);
