module lhn_trk_notice
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // absorb state of every tracker
    input logic   [NumTrk-1:0]                         state_notice_able,
    input logic   [NumTrk-1:0]                         state_notice_open,
    input logic   [NumTrk-1:0][    LaW-1:0]            pool_notice_line,
    input logic   [NumTrk-1:0]                         pool_notice_gen,
    input logic   [NumTrk-1:0]                         pool_notice_req_valid,
    input logic   [NumTrk-1:0][  CoreW-1:0]            pool_notice_req,
    input bcast_e [NumTrk-1:0]                         state_notice_bcast,
    input logic   [NumTrk-1:0]                         state_notice_owner_valid,
    input logic   [NumTrk-1:0][  CoreW-1:0]            state_notice_owner,
    input logic   [NumTrk-1:0][NumPtrs-1:0]            state_notice_inv_valid,
    input logic   [NumTrk-1:0][NumPtrs-1:0][CoreW-1:0] state_notice_inv_core,
    input logic   [NumTrk-1:0][NumPtrs-1:0]            state_notice_await,
    input logic   [NumTrk-1:0][   WdbW-1:0]            state_notice_slot,

    // eviction queue
    input  logic          [NumCores-1:0]          ing_trk_evq_valid,
    input  logic          [NumCores-1:0][LaW-1:0] ing_trk_evq_line,
    input  logic          [NumCores-1:0]          ing_trk_evq_wb,
    output logic                                  trk_ing_claim_valid,
    output notice_claim_t                         trk_ing_claim,
    input  logic                                  ing_trk_claim_ready,
    input  logic                                  issue_notice_take_valid,
    input  logic          [   CoreW-1:0]          ing_notice_take_core,
    output logic                                  notice_issue_busy_valid,
    output logic          [   CoreW-1:0]          notice_issue_busy_core,

    // tracked notice, head sampled in d4
    input  logic [NumTrk-1:0] lock_notice_head_d4,
    input  logic              issue_notice_op_d4,
    input  logic [ CoreW-1:0] issue_notice_core_d4,
    input  logic              issue_notice_wb_d4,
    input  logic [NumTrk-1:0] lock_notice_leave,
    output logic              notice_lock_ok_d5,
    output logic              notice_lock_resolve_d5,
    output logic              notice_lock_judged_d5,

    // effects on the head
    output logic               notice_state_claim_fire,
    output logic [   TrkW-1:0] notice_state_claim_trk,
    output logic [NumPtrs-1:0] notice_state_claim_arrive,
    output logic               notice_state_claim_dec,
    output logic               notice_state_claim_pull,
    output logic [   TrkW-1:0] notice_state_res_trk_d5,
    output logic [NumPtrs-1:0] notice_state_res_arrive_d5,
    output logic               notice_state_res_dec_d5,
    output logic               notice_state_res_pull_d5,
    output logic               notice_state_res_park_d5,
    output ans_e               notice_state_res_answer_d5,
    output logic [  HtagW-1:0] notice_state_res_htag_d5,
    output logic [   WdbW-1:0] notice_state_res_slot_d5,
    output logic [ NumTrk-1:0] notice_state_hold
);

  typedef struct packed {
    logic [LaW-1:0]                line;
    logic [HtagW-1:0]              htag;
    bcast_e                        bcast;
    logic                          req_valid;
    logic [CoreW-1:0]              req;
    logic                          owner_valid;
    logic [CoreW-1:0]              owner;
    logic [NumPtrs-1:0]            inv_valid;
    logic [NumPtrs-1:0][CoreW-1:0] inv_core;
    logic [NumPtrs-1:0]            await;
    logic [WdbW-1:0]               slot;
  } head_t;

  typedef struct packed {
    logic               take;
    ans_e               answer;
    logic [NumPtrs-1:0] arrive;
    logic               dec;
    logic               pull;
    logic               park;
  } verdict_t;

  // scanner
  logic          [  NumTrk-1:0] scan_grant;
  head_t                        scan_pick;
  logic                         scan_valid_q;
  logic          [    TrkW-1:0] scan_trk_q;
  head_t                        scan_head_q;
  logic          [NumCores-1:0] scan_line_hit;
  logic          [NumCores-1:0] scan_match;
  logic          [NumCores-1:0] scan_first;
  verdict_t      [NumCores-1:0] scan_verdict;
  verdict_t                     scan_take;
  logic          [   CoreW-1:0] scan_core;
  logic                         scan_load;

  // claim register
  logic                         claim_valid_q;
  logic          [    TrkW-1:0] claim_trk_q;
  notice_claim_t                claim_q;
  // the answer is kept in the claim itself
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_t                     claim_verdict_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         claim_fire;

  // tracked notice
  logic                         res_any_d4;
  logic          [    TrkW-1:0] res_trk_d4;
  head_t                        res_pick_d4;
  verdict_t                     res_verdict_d4;
  logic                         res_valid_q;
  logic                         res_judged_q;
  logic          [    TrkW-1:0] res_trk_q;
  verdict_t                     res_verdict_q;
  logic          [   HtagW-1:0] res_htag_q;
  logic          [    WdbW-1:0] res_slot_q;

  function automatic head_t head_of(
      input logic [NumTrk-1:0] onehot, input logic [NumTrk-1:0][LaW-1:0] line,
      input logic [NumTrk-1:0] gen, input bcast_e [NumTrk-1:0] bcast,
      input logic [NumTrk-1:0] req_valid, input logic [NumTrk-1:0][CoreW-1:0] req,
      input logic [NumTrk-1:0] owner_valid, input logic [NumTrk-1:0][CoreW-1:0] owner,
      input logic [NumTrk-1:0][NumPtrs-1:0] inv_valid,
      input logic [NumTrk-1:0][NumPtrs-1:0][CoreW-1:0] inv_core,
      input logic [NumTrk-1:0][NumPtrs-1:0] await, input logic [NumTrk-1:0][WdbW-1:0] slot);
    head_t head;
    head = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (onehot[t]) begin
        head.line = head.line | line[t];
        head.htag = head.htag | {gen[t], TrkW'(t)};
        head.bcast = bcast_e'(head.bcast | bcast[t]);
        head.req_valid = head.req_valid | req_valid[t];
        head.req = head.req | req[t];
        head.owner_valid = head.owner_valid | owner_valid[t];
        head.owner = head.owner | owner[t];
        head.inv_valid = head.inv_valid | inv_valid[t];
        head.inv_core = head.inv_core | inv_core[t];
        head.await = head.await | await[t];
        head.slot = head.slot | slot[t];
      end
    end
    return head;
  endfunction

  // how a head takes a notice from core c; the line, tag and slot are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic verdict_t judge(input head_t head, input logic [CoreW-1:0] core,
                                     input logic wb);
    verdict_t               verdict;
    logic     [NumPtrs-1:0] inv_hit;
    logic                   awaited;
    logic                   own;
    logic                   owner;
    verdict = '0;
    for (int i = 0; i < NumPtrs; i++) begin
      inv_hit[i] = head.inv_valid[i] && (head.inv_core[i] == core);
    end
    awaited = |(inv_hit & head.await);
    own = head.req_valid && (head.req == core);
    owner = head.owner_valid && (head.owner == core);
    verdict.arrive = inv_hit;
    if (inv_hit != '0) begin
      verdict.take   = 1'b1;
      verdict.answer = wb ? ANS_WB_DONE : ANS_EVICT_ACK;
      verdict.park   = !awaited;
    end else if (!own && (head.bcast == BC_FULL)) begin
      verdict.take   = 1'b1;
      verdict.answer = wb ? ANS_WB_PULL : ANS_EVICT_ACK;
      verdict.pull   = wb;
    end else if (!own && !owner && !wb && (head.bcast == BC_COUNTED)) begin
      verdict.take   = 1'b1;
      verdict.answer = ANS_EVICT_ACK;
      verdict.dec    = 1'b1;
    end
    return verdict;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // candidate tracker, one per cycle round robin
  lhn_rr_arb #(
      .Width(NumTrk)
  ) u_scan_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (state_notice_able),
      .advance(1'b1),
      .grant  (scan_grant)
  );

  assign scan_pick = head_of(
      scan_grant,
      pool_notice_line,
      pool_notice_gen,
      state_notice_bcast,
      pool_notice_req_valid,
      pool_notice_req,
      state_notice_owner_valid,
      state_notice_owner,
      state_notice_inv_valid,
      state_notice_inv_core,
      state_notice_await,
      state_notice_slot
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_q <= 1'b0;
      scan_trk_q   <= '0;
      scan_head_q  <= '0;
    end else begin
      scan_valid_q <= |scan_grant;
      if (|scan_grant) begin
        scan_trk_q  <= trk_index(scan_grant);
        scan_head_q <= scan_pick;
      end
    end
  end

  // candidate against every queue entry; an entry taken for issue or held in the
  // claim register this cycle is still shown valid, so it is masked here
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      scan_line_hit[c] = ing_trk_evq_valid[c] && (ing_trk_evq_line[c] == scan_head_q.line) &&
          !(issue_notice_take_valid && (ing_notice_take_core == CoreW'(c))) &&
          !(claim_valid_q && (claim_q.core == CoreW'(c)));
      scan_verdict[c] = judge(scan_head_q, CoreW'(c), ing_trk_evq_wb[c]);
      scan_match[c] = scan_valid_q && scan_line_hit[c] && scan_verdict[c].take &&
          !scan_verdict[c].park;
    end
  end

  assign scan_first = scan_match & (~scan_match + 1'b1);

  always_comb begin
    scan_take = '0;
    scan_core = '0;
    for (int c = 0; c < NumCores; c++) begin
      if (scan_first[c]) begin
        scan_take = scan_take | scan_verdict[c];
        scan_core = scan_core | CoreW'(c);
      end
    end
  end

  // claim register, held until the ingress takes it
  assign claim_fire = claim_valid_q && ing_trk_claim_ready;
  assign scan_load  = (|scan_match) && (!claim_valid_q || claim_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q   <= 1'b0;
      claim_trk_q     <= '0;
      claim_q         <= '0;
      claim_verdict_q <= '0;
    end else begin
      if (scan_load) begin
        claim_valid_q <= 1'b1;
        claim_trk_q <= scan_trk_q;
        claim_q.core <= scan_core;
        claim_q.answer <= scan_take.answer;
        claim_q.htag <= scan_head_q.htag;
        claim_q.slot <= scan_head_q.slot;
        claim_verdict_q <= scan_take;
        claim_verdict_q.arrive <= scan_take.arrive & scan_head_q.await;
      end else if (claim_fire) begin
        claim_valid_q <= 1'b0;
      end
    end
  end

  assign trk_ing_claim_valid = claim_valid_q;
  assign trk_ing_claim = claim_q;
  assign notice_issue_busy_valid = claim_valid_q;
  assign notice_issue_busy_core = claim_q.core;

  assign notice_state_claim_fire = claim_fire;
  assign notice_state_claim_trk = claim_trk_q;
  assign notice_state_claim_arrive = claim_verdict_q.arrive;
  assign notice_state_claim_dec = claim_verdict_q.dec;
  assign notice_state_claim_pull = claim_verdict_q.pull;

  // tracked notice: head state read in d4, applied at the d5 edge
  assign res_any_d4 = issue_notice_op_d4 && |(lock_notice_head_d4 & state_notice_open);
  assign res_trk_d4 = trk_index(lock_notice_head_d4);
  assign res_pick_d4 = head_of(
      lock_notice_head_d4,
      pool_notice_line,
      pool_notice_gen,
      state_notice_bcast,
      pool_notice_req_valid,
      pool_notice_req,
      state_notice_owner_valid,
      state_notice_owner,
      state_notice_inv_valid,
      state_notice_inv_core,
      state_notice_await,
      state_notice_slot
  );
  assign res_verdict_d4 = judge(res_pick_d4, issue_notice_core_d4, issue_notice_wb_d4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q   <= 1'b0;
      res_judged_q  <= 1'b0;
      res_trk_q     <= '0;
      res_verdict_q <= '0;
      res_htag_q    <= '0;
      res_slot_q    <= '0;
    end else begin
      res_valid_q  <= res_any_d4 && res_verdict_d4.take;
      res_judged_q <= res_any_d4;
      if (res_any_d4) begin
        res_trk_q     <= res_trk_d4;
        res_verdict_q <= res_verdict_d4;
        res_htag_q    <= res_pick_d4.htag;
        res_slot_q    <= res_pick_d4.slot;
      end
    end
  end

  // a head that releases or moves at this edge takes nothing
  assign notice_lock_ok_d5 = res_valid_q && !lock_notice_leave[res_trk_q];
  assign notice_lock_resolve_d5 = notice_lock_ok_d5 && res_verdict_q.take;
  assign notice_lock_judged_d5 = res_judged_q && !lock_notice_leave[res_trk_q];

  assign notice_state_res_trk_d5 = res_trk_q;
  assign notice_state_res_arrive_d5 = res_verdict_q.arrive;
  assign notice_state_res_dec_d5 = res_verdict_q.dec;
  assign notice_state_res_pull_d5 = res_verdict_q.pull;
  assign notice_state_res_park_d5 = res_verdict_q.park;
  assign notice_state_res_answer_d5 = res_verdict_q.answer;
  assign notice_state_res_htag_d5 = res_htag_q;
  assign notice_state_res_slot_d5 = res_slot_q;

  // a head does not finish while a notice it may take is in flight here
  always_comb begin
    notice_state_hold = '0;
    if (scan_valid_q) notice_state_hold[scan_trk_q] = 1'b1;
    if (claim_valid_q) notice_state_hold[claim_trk_q] = 1'b1;
    if (res_valid_q) notice_state_hold[res_trk_q] = 1'b1;
  end

endmodule
