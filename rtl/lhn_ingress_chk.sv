// rst_n both clears the shadow counters and gates every property through disable iff
/* verilator lint_off SYNCASYNCNET */
module lhn_ingress_chk
  import lhn_pkg::*;
#(
    parameter int unsigned CoreCountW = $clog2(CoreQueueDepth + 1),
    parameter int unsigned EvictCountW = $clog2(EvictQueueDepth + 1),
    parameter int unsigned GrantCountW = $clog2(GrantBufDepth + 1),
    parameter int unsigned PendW = TxnW + 1,
    parameter int unsigned PromiseW = QuotaW + 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    mesh_hn_req_valid,
    input logic       [            1:0]            hn_mesh_req_credit,
    input logic                                    dir_ing_init_done,
    input logic                                    ing_trk_core_valid,
    input logic       [     QuotaW-1:0]            trk_ing_core_free,
    input logic                                    trk_ing_core_ready,
    input logic                                    ing_trk_evict_valid,
    input req_flit_t                               ing_trk_evict_req,
    input logic                                    trk_ing_evict_ready,
    input logic                                    ing_out_rsp_valid,
    input rspo_flit_t                              ing_out_rsp_flit,
    input logic                                    out_ing_rsp_ready,
    input logic                                    req_is_evict,
    input logic                                    core_queue_push_ready,
    input logic                                    core_queue_pop,
    input logic       [ CoreCountW-1:0]            core_queue_count,
    input logic                                    evict_queue_push_ready,
    input logic                                    evict_queue_pop,
    input logic       [EvictCountW-1:0]            evict_queue_count,
    input logic       [ CoreCountW-1:0]            core_owed_q,
    input logic       [EvictCountW-1:0]            evict_owed_q,
    input logic                                    grant_buf_blocked,
    input logic                                    grant_buf_push,
    input logic                                    grant_buf_push_ready,
    input logic       [GrantCountW-1:0]            grant_buf_count,
    input logic       [   PromiseW-1:0]            promised_q,
    input logic                                    retry_fire,
    input logic                                    grant_go,
    input logic                                    head_answer_go,
    input logic                                    rsp_push,
    input logic                                    rsp_push_ready,
    input logic       [      CoreW-1:0]            core_head_src,
    input logic       [   NumCores-1:0][PendW-1:0] pending_q,
    input logic                                    retry_list_push,
    input logic       [      CoreW-1:0]            retry_list_push_core,
    input logic                                    retry_list_push_ready,
    input logic                                    retry_list_valid,
    input logic       [      CoreW-1:0]            retry_list_head
);

  localparam int unsigned HeldW = CoreCountW + 1;
  localparam int unsigned CoreCreditSum = CoreQueueDepth;
  localparam int unsigned EvictCreditSum = EvictQueueDepth;
  localparam int unsigned CreditCore = 0;
  localparam int unsigned CreditEvict = 1;

  // credits held by the mesh
  logic [   HeldW-1:0] core_held_q;
  logic [   HeldW-1:0] evict_held_q;
  logic                core_arrival;
  logic                evict_arrival;
  logic [NumCores-1:0] listed_q;

  assign core_arrival  = mesh_hn_req_valid && !req_is_evict;
  assign evict_arrival = mesh_hn_req_valid && req_is_evict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_held_q  <= '0;
      evict_held_q <= '0;
    end else begin
      core_held_q <= core_held_q + HeldW'(hn_mesh_req_credit[CreditCore]) - HeldW'(core_arrival);
      evict_held_q <= evict_held_q + HeldW'(hn_mesh_req_credit[CreditEvict]) -
          HeldW'(evict_arrival);
    end
  end

  // cores on the retry list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
    end else begin
      if (grant_go) begin
        listed_q[retry_list_head] <= 1'b0;
      end
      if (retry_list_push) begin
        listed_q[retry_list_push_core] <= 1'b1;
      end
    end
  end

  // link credits
  core_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) core_arrival |-> core_held_q != '0);

  evict_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) evict_arrival |-> evict_held_q != '0);

  core_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(core_held_q) + 32'(core_queue_count) + 32'(core_owed_q) +
        32'(hn_mesh_req_credit[CreditCore]) == CoreCreditSum);

  evict_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(evict_held_q) + 32'(evict_queue_count) + 32'(evict_owed_q) +
        32'(hn_mesh_req_credit[CreditEvict]) == EvictCreditSum);

  core_owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(core_owed_q) <= CoreQueueDepth && !(core_queue_pop && 32'(core_owed_q) == CoreQueueDepth));

  evict_owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(evict_owed_q) <= EvictQueueDepth &&
        !(evict_queue_pop && 32'(evict_owed_q) == EvictQueueDepth));

  no_credit_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      dir_ing_init_done
  ) |-> hn_mesh_req_credit == '0);

  // queues
  core_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) core_arrival |-> core_queue_push_ready);

  evict_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) evict_arrival |-> evict_queue_push_ready);

  grant_buf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !grant_buf_blocked && !(grant_buf_push && !grant_buf_push_ready));

  // Every resend lands in the buffer, so the promises never exceed its depth.
  promise_fits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(promised_q) <= GrantBufDepth);

  promised_covers_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) PromiseW'(grant_buf_count) <= promised_q);

  rsp_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> rsp_push_ready);

  one_response_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_go && head_answer_go));

  // retry list
  retry_list_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_list_push |-> !listed_q[retry_list_push_core] ||
        (grant_go && retry_list_head == retry_list_push_core));

  retry_list_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) retry_list_push |-> retry_list_push_ready);

  retry_list_matches_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_list_valid |-> pending_q[retry_list_head] != '0);

  pending_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_fire |-> pending_q[core_head_src] != '1);

  // handshakes
  core_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) trk_ing_core_ready |-> ing_trk_core_valid);

  evict_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_evict_valid && !trk_ing_evict_ready |=>
        ing_trk_evict_valid && $stable(
      ing_trk_evict_req
  ));

  rsp_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_out_rsp_valid && !out_ing_rsp_ready |=> ing_out_rsp_valid && $stable(
      ing_out_rsp_flit
  ));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lhn_ingress lhn_ingress_chk u_ingress_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .mesh_hn_req_valid     (mesh_hn_req_valid),
    .hn_mesh_req_credit    (hn_mesh_req_credit),
    .dir_ing_init_done     (dir_ing_init_done),
    .ing_trk_core_valid    (ing_trk_core_valid),
    .trk_ing_core_free     (trk_ing_core_free),
    .trk_ing_core_ready    (trk_ing_core_ready),
    .ing_trk_evict_valid   (ing_trk_evict_valid),
    .ing_trk_evict_req     (ing_trk_evict_req),
    .trk_ing_evict_ready   (trk_ing_evict_ready),
    .ing_out_rsp_valid     (ing_out_rsp_valid),
    .ing_out_rsp_flit      (ing_out_rsp_flit),
    .out_ing_rsp_ready     (out_ing_rsp_ready),
    .req_is_evict          (req_is_evict),
    .core_queue_push_ready (core_queue_push_ready),
    .core_queue_pop        (core_queue_pop),
    .core_queue_count      (core_queue_count),
    .evict_queue_push_ready(evict_queue_push_ready),
    .evict_queue_pop       (evict_queue_pop),
    .evict_queue_count     (evict_queue_count),
    .core_owed_q           (core_owed_q),
    .evict_owed_q          (evict_owed_q),
    .grant_buf_blocked     (grant_buf_blocked),
    .grant_buf_push        (grant_buf_push),
    .grant_buf_push_ready  (grant_buf_push_ready),
    .grant_buf_count       (grant_buf_count),
    .promised_q            (promised_q),
    .retry_fire            (retry_fire),
    .grant_go              (grant_go),
    .head_answer_go        (head_answer_go),
    .rsp_push              (rsp_push),
    .rsp_push_ready        (rsp_push_ready),
    .core_head_src         (core_head.src),
    .pending_q             (pending_q),
    .retry_list_push       (retry_list_push),
    .retry_list_push_core  (retry_list_push_core),
    .retry_list_push_ready (retry_list_push_ready),
    .retry_list_valid      (retry_list_valid),
    .retry_list_head       (retry_list_head)
);
