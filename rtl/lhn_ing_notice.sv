module lhn_ing_notice
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // notices from the mesh request channel
    input  logic             notice_valid,
    input  logic [CoreW-1:0] notice_core,
    input  logic [  LaW-1:0] notice_line,
    input  logic             notice_wb,
    input  logic             dir_ing_init_done,
    output logic             notice_credit,

    // eviction notices to the trackers
    output logic      ing_trk_evict_valid,
    output req_flit_t ing_trk_evict_req,
    input  logic      trk_ing_evict_ready,

    // eviction queue entries open for claims
    output logic [NumCores-1:0]          ing_trk_evq_valid,
    output logic [NumCores-1:0][LaW-1:0] ing_trk_evq_line,
    output logic [NumCores-1:0]          ing_trk_evq_wb,

    // notices answered without a tracker of their own
    input  logic          trk_ing_claim_valid,
    input  notice_claim_t trk_ing_claim,
    output logic          ing_trk_claim_ready,

    // claimed answers to the response path
    output logic       answer_valid,
    output rspo_flit_t answer_flit,
    input  logic       answer_take
);

  localparam int unsigned ClaimW = $bits(notice_claim_t);
  localparam int unsigned EvictCountW = $clog2(EvictQueueDepth + 1);
  localparam int unsigned AnswerQueueDepth = 4;
  localparam int unsigned NumOfferCases = 2;
  localparam int unsigned AnswerCountW = $clog2(AnswerQueueDepth + 1);
  localparam logic [EvictCountW-1:0] EvictCredits = EvictCountW'(EvictQueueDepth);

  // eviction queue, one entry per core
  logic          [     NumCores-1:0]               evq_used_q;
  logic          [     NumCores-1:0]               evq_open_q;
  logic          [     NumCores-1:0][     LaW-1:0] evq_line_q;
  logic          [     NumCores-1:0]               evq_wb_q;
  logic          [     NumCores-1:0]               arrive_onehot;
  logic          [     NumCores-1:0]               claim_onehot;
  logic          [     NumCores-1:0]               take_onehot;
  logic          [     NumCores-1:0]               answer_onehot;
  logic                                            claim_fire;
  logic                                            take_fire;

  // notice offer for issue
  logic                                            offer_valid_q;
  logic          [        CoreW-1:0]               offer_core_q;
  logic          [          LaW-1:0]               offer_line_q;
  logic                                            offer_wb_q;
  logic                                            offer_done;
  logic                                            offer_load;
  logic          [     NumCores-1:0]               offer_onehot;
  logic          [     NumCores-1:0]               offer_mask_q;
  logic          [NumOfferCases-1:0][NumCores-1:0] case_cand;
  logic          [NumOfferCases-1:0][NumCores-1:0] case_grant;
  logic          [NumOfferCases-1:0][NumCores-1:0] case_mask_next;
  logic          [NumOfferCases-1:0]               case_any;
  logic          [NumOfferCases-1:0][   CoreW-1:0] case_core;
  logic          [NumOfferCases-1:0][     LaW-1:0] case_line;
  logic          [NumOfferCases-1:0]               case_wb;
  logic                                            offer_grant_any;
  logic          [        CoreW-1:0]               offer_core_next;
  logic          [          LaW-1:0]               offer_line_next;
  logic                                            offer_wb_next;

  // claimed notices waiting for the response path
  notice_claim_t                                   answer_head;
  rspo_op_e                                        answer_op;

  // link credits
  logic          [  EvictCountW-1:0]               evict_owed_q;
  logic                                            evict_credit_send;
  logic                                            credit_q;

  // checker observation points, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            answer_push_ready;
  logic          [ AnswerCountW-1:0]               answer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [NumCores-1:0] core_onehot(input logic [CoreW-1:0] core);
    return NumCores'(1) << core;
  endfunction

  // eviction queue events
  assign claim_fire = trk_ing_claim_valid && ing_trk_claim_ready;
  assign take_fire = ing_trk_evict_valid && trk_ing_evict_ready;
  assign arrive_onehot = notice_valid ? core_onehot(notice_core) : '0;
  assign claim_onehot = claim_fire ? core_onehot(trk_ing_claim.core) : '0;
  assign take_onehot = take_fire ? core_onehot(offer_core_q) : '0;
  assign answer_onehot = answer_take ? core_onehot(answer_head.core) : '0;

  // An entry stays used while its claimed answer waits, and becomes open to claims and
  // issue in the cycle after its notice arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_used_q <= '0;
      evq_open_q <= '0;
    end else begin
      evq_used_q <= (evq_used_q & ~take_onehot & ~answer_onehot) | arrive_onehot;
      evq_open_q <= (evq_open_q & ~take_onehot & ~claim_onehot) | arrive_onehot;
    end
  end

  always_ff @(posedge clk) begin
    for (int core = 0; core < NumCores; core++) begin
      if (arrive_onehot[core]) begin
        evq_line_q[core] <= notice_line;
        evq_wb_q[core]   <= notice_wb;
      end
    end
  end

  assign ing_trk_evq_valid = evq_open_q;
  assign ing_trk_evq_line = evq_line_q;
  assign ing_trk_evq_wb = evq_wb_q;

  // notice offer
  // The offer holds until it is taken or claimed. A notice arriving into an idle offer
  // is offered in the next cycle, straight from the flit.
  assign offer_done = offer_valid_q && (take_fire ||
      (claim_fire && (trk_ing_claim.core == offer_core_q)));
  assign offer_load = !offer_valid_q || offer_done;
  assign offer_onehot = core_onehot(offer_core_q);

  // The next offer is chosen round robin twice, once as if the offered entry stays and once
  // as if it is taken, because the take arrives late from the tracker's allocation. The take
  // then only selects between the two results.
  for (genvar taken = 0; taken < NumOfferCases; taken++) begin : g_case
    assign case_cand[taken] = (evq_open_q & ~(taken != 0 ? offer_onehot : '0) & ~claim_onehot) |
        arrive_onehot;

    lhn_rr_pick #(
        .Width(NumCores)
    ) u_pick (
        .req      (case_cand[taken]),
        .mask     (offer_mask_q),
        .grant    (case_grant[taken]),
        .mask_next(case_mask_next[taken])
    );
  end

  always_comb begin
    for (int taken = 0; taken < NumOfferCases; taken++) begin
      logic offer_from_flit;
      case_any[taken]  = |case_grant[taken];
      case_core[taken] = '0;
      case_line[taken] = '0;
      case_wb[taken]   = 1'b0;
      for (int core = 0; core < NumCores; core++) begin
        if (case_grant[taken][core]) begin
          case_core[taken] = case_core[taken] | CoreW'(core);
          case_line[taken] = case_line[taken] | evq_line_q[core];
          case_wb[taken]   = case_wb[taken] | evq_wb_q[core];
        end
      end
      offer_from_flit = |(case_grant[taken] & arrive_onehot);
      if (offer_from_flit) begin
        case_line[taken] = notice_line;
        case_wb[taken]   = notice_wb;
      end
    end
  end

  assign offer_grant_any = case_any[take_fire];
  assign offer_core_next = case_core[take_fire];
  assign offer_line_next = case_line[take_fire];
  assign offer_wb_next   = case_wb[take_fire];

  // requesters above the last winner go first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_mask_q <= '1;
    end else if (offer_grant_any && offer_load) begin
      offer_mask_q <= case_mask_next[take_fire];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (offer_load) begin
      offer_valid_q <= offer_grant_any;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_load && offer_grant_any) begin
      offer_core_q <= offer_core_next;
      offer_line_q <= offer_line_next;
      offer_wb_q   <= offer_wb_next;
    end
  end

  always_comb begin
    ing_trk_evict_req      = '0;
    ing_trk_evict_req.op   = offer_wb_q ? REQ_WRITEBACK : REQ_EVICT;
    ing_trk_evict_req.src  = offer_core_q;
    ing_trk_evict_req.addr = {offer_line_q, LineOffW'(0)};
  end

  assign ing_trk_evict_valid = offer_valid_q;

  // claimed notices
  lhn_fifo #(
      .Width(ClaimW),
      .Depth(AnswerQueueDepth)
  ) u_answer_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(claim_fire),
      .push_data (trk_ing_claim),
      .push_ready(answer_push_ready),
      .pop_valid (answer_valid),
      .pop_data  (answer_head),
      .pop_ready (answer_take),
      .count     (answer_count)
  );

  assign ing_trk_claim_ready = answer_push_ready;

  always_comb begin
    case (answer_head.answer)
      ANS_WB_PULL: answer_op = RSPO_WB_PULL;
      ANS_WB_DONE: answer_op = RSPO_WB_DONE;
      default:     answer_op = RSPO_EVICT_ACK;
    endcase
  end

  always_comb begin
    answer_flit       = '0;
    answer_flit.op    = answer_op;
    answer_flit.dst   = answer_head.core;
    answer_flit.htag  = answer_head.htag;
    answer_flit.state = GRANT_S;
    answer_flit.slot  = answer_head.slot;
    answer_flit.line  = evq_line_q[answer_head.core];
  end

  // link credits
  // The owed counter starts at the queue depth, so the initial credits leave one per
  // cycle once the directory is initialized. An entry owes its credit once it is taken
  // or its answer has entered the response queue.
  assign evict_credit_send = dir_ing_init_done && (evict_owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_owed_q <= EvictCredits;
    end else if (take_fire || answer_take || evict_credit_send) begin
      evict_owed_q <= evict_owed_q + EvictCountW'(take_fire) + EvictCountW'(answer_take) -
          EvictCountW'(evict_credit_send);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= evict_credit_send;
    end
  end

  assign notice_credit = credit_q;

endmodule
