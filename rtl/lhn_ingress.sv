module lhn_ingress
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // mesh request channel
    input  logic            mesh_hn_req_valid,
    input  req_flit_t       mesh_hn_req_flit,
    output logic      [1:0] hn_mesh_req_credit,

    input logic dir_ing_init_done,

    // core requests to the trackers
    output logic                   ing_trk_core_valid,
    output req_flit_t              ing_trk_core_req,
    input  logic                   trk_ing_core_ready,
    input  logic      [QuotaW-1:0] trk_ing_core_free,

    // eviction notices to the trackers
    output logic      ing_trk_evict_valid,
    output req_flit_t ing_trk_evict_req,
    input  logic      trk_ing_evict_ready,

    // retry, credit grant and error responses
    output logic       ing_out_rsp_valid,
    output rspo_flit_t ing_out_rsp_flit,
    input  logic       out_ing_rsp_ready
);

  localparam int unsigned ReqW = $bits(req_flit_t);
  localparam int unsigned RspW = $bits(rspo_flit_t);
  localparam int unsigned CoreCountW = $clog2(CoreQueueDepth + 1);
  localparam int unsigned EvictCountW = $clog2(EvictQueueDepth + 1);
  localparam int unsigned GrantCountW = $clog2(GrantBufDepth + 1);
  localparam int unsigned RetryListDepth = NumCores + 1;
  localparam int unsigned RetryCountW = $clog2(RetryListDepth + 1);
  localparam int unsigned RspQueueDepth = 2;
  localparam int unsigned RspCountW = $clog2(RspQueueDepth + 1);
  localparam int unsigned PendW = TxnW + 1;
  localparam int unsigned PromiseW = QuotaW + 1;
  localparam int unsigned SumW = QuotaW + 2;
  localparam logic [CoreCountW-1:0] CoreCredits = CoreCountW'(CoreQueueDepth);
  localparam logic [EvictCountW-1:0] EvictCredits = EvictCountW'(EvictQueueDepth);
  localparam int unsigned CreditCore = 0;
  localparam int unsigned CreditEvict = 1;

  // request class split
  logic                                    req_is_evict;
  logic                                    core_queue_push;
  logic                                    core_queue_pop;
  logic                                    core_head_valid;
  req_flit_t                               core_head;
  logic                                    evict_queue_push;
  logic                                    evict_queue_pop;

  // head decode and tracker headroom
  logic                                    head_is_read;
  logic                                    head_is_refused;
  logic       [       SumW-1:0]            free_wide;
  logic       [       SumW-1:0]            buffered_wide;
  logic       [       SumW-1:0]            promised_wide;
  logic                                    new_has_tracker;

  // presentation to the trackers
  logic                                    present_buffer;
  logic                                    present_head;
  logic                                    core_taken;
  logic                                    head_issued;

  // granted-request buffer
  logic                                    grant_buf_push;
  logic                                    grant_buf_push_ready;
  logic                                    grant_buf_valid;
  req_flit_t                               grant_buf_head;
  logic                                    grant_buf_pop;
  logic       [GrantCountW-1:0]            grant_buf_count;

  // refusals and grants
  logic                                    head_retry;
  logic                                    head_answer;
  logic                                    head_answer_go;
  logic                                    retry_fire;
  logic                                    refused_granted;
  logic                                    grant_room;
  logic                                    req_is_resend;
  logic                                    grant_go;

  // grants outstanding plus buffer entries
  logic       [   PromiseW-1:0]            promised_q;
  logic       [   PromiseW-1:0]            promised_next;
  logic                                    promised_change;

  // retry list
  logic       [   NumCores-1:0][PendW-1:0] pending_q;
  logic                                    retry_list_push;
  logic       [      CoreW-1:0]            retry_list_push_core;
  logic                                    retry_list_valid;
  logic       [      CoreW-1:0]            retry_list_head;
  logic                                    retry_src_idle;
  logic                                    grant_core_requeue;

  // response queue
  logic                                    rsp_push;
  logic                                    rsp_push_ready;
  rspo_flit_t                              rsp_flit;

  // link credits
  logic       [ CoreCountW-1:0]            core_owed_q;
  logic       [EvictCountW-1:0]            evict_owed_q;
  logic                                    core_credit_send;
  logic                                    evict_credit_send;
  logic       [            1:0]            credit_q;

  // checker observation points, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    core_queue_push_ready;
  logic       [ CoreCountW-1:0]            core_queue_count;
  logic                                    evict_queue_push_ready;
  logic       [EvictCountW-1:0]            evict_queue_count;
  logic                                    grant_buf_blocked;
  logic                                    retry_list_push_ready;
  logic       [RetryCountW-1:0]            retry_list_count;
  logic       [  RspCountW-1:0]            rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // request class split
  assign req_is_evict = (mesh_hn_req_flit.op == REQ_EVICT) || (mesh_hn_req_flit.op == REQ_WRITEBACK);
  // A granted resend goes straight into the granted-request buffer, whose room its
  // grant reserved, so it never waits behind new requests in the core queue.
  assign req_is_resend = mesh_hn_req_valid && !req_is_evict && mesh_hn_req_flit.granted &&
      ((mesh_hn_req_flit.op == REQ_READ_SHARED) || (mesh_hn_req_flit.op == REQ_READ_UNIQUE));
  assign core_queue_push = mesh_hn_req_valid && !req_is_evict && !req_is_resend;
  assign evict_queue_push = mesh_hn_req_valid && req_is_evict;

  lhn_fifo #(
      .Width(ReqW),
      .Depth(CoreQueueDepth)
  ) u_core_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(core_queue_push),
      .push_data (mesh_hn_req_flit),
      .push_ready(core_queue_push_ready),
      .pop_valid (core_head_valid),
      .pop_data  (core_head),
      .pop_ready (core_queue_pop),
      .count     (core_queue_count)
  );

  lhn_fifo #(
      .Width(ReqW),
      .Depth(EvictQueueDepth)
  ) u_evict_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(evict_queue_push),
      .push_data (mesh_hn_req_flit),
      .push_ready(evict_queue_push_ready),
      .pop_valid (ing_trk_evict_valid),
      .pop_data  (ing_trk_evict_req),
      .pop_ready (trk_ing_evict_ready),
      .count     (evict_queue_count)
  );

  assign evict_queue_pop = ing_trk_evict_valid && trk_ing_evict_ready;

  // head decode
  assign head_is_read = core_head_valid &&
      ((core_head.op == REQ_READ_SHARED) || (core_head.op == REQ_READ_UNIQUE));
  assign head_is_refused = core_head_valid && !head_is_read;

  // tracker headroom
  // A new request needs a tracker beyond the resends already buffered, because those
  // go first.
  assign free_wide = SumW'(trk_ing_core_free);
  assign buffered_wide = SumW'(grant_buf_count);
  assign promised_wide = SumW'(promised_q);
  assign new_has_tracker = free_wide > buffered_wide;

  // presentation, buffer head first
  assign present_buffer = grant_buf_valid;
  assign present_head = !grant_buf_valid && head_is_read && new_has_tracker;
  assign ing_trk_core_valid = present_buffer || present_head;
  assign ing_trk_core_req = present_buffer ? grant_buf_head : core_head;
  assign core_taken = ing_trk_core_valid && trk_ing_core_ready;
  assign grant_buf_pop = core_taken && present_buffer;
  assign head_issued = core_taken && present_head;

  // resend arrival
  assign grant_buf_push = req_is_resend;
  assign grant_buf_blocked = req_is_resend && !grant_buf_push_ready;

  lhn_fifo #(
      .Width(ReqW),
      .Depth(GrantBufDepth)
  ) u_grant_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_buf_push),
      .push_data (mesh_hn_req_flit),
      .push_ready(grant_buf_push_ready),
      .pop_valid (grant_buf_valid),
      .pop_data  (grant_buf_head),
      .pop_ready (grant_buf_pop),
      .count     (grant_buf_count)
  );

  // grants
  // Grants go ahead of refusals on the single response push. Every resend lands in
  // the buffer, so grants are bounded by its depth alone.
  assign grant_room = promised_wide < SumW'(GrantBufDepth);
  assign grant_go = retry_list_valid && grant_room && rsp_push_ready;

  // refusals
  assign head_retry = head_is_read && !new_has_tracker;
  assign head_answer = head_retry || head_is_refused;
  assign head_answer_go = head_answer && rsp_push_ready && !grant_go;
  assign retry_fire = head_answer_go && head_retry;
  assign refused_granted = head_answer_go && head_is_refused && core_head.granted;

  assign core_queue_pop = head_issued || head_answer_go;

  // promised count
  always_comb begin
    promised_next = promised_q + PromiseW'(grant_go);
    promised_next = promised_next - PromiseW'(grant_buf_pop) - PromiseW'(refused_granted);
  end

  assign promised_change = grant_go || grant_buf_pop || refused_granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promised_q <= '0;
    end else if (promised_change) begin
      promised_q <= promised_next;
    end
  end

  // pending grants per core
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (retry_fire && (core_head.src == CoreW'(core))) begin
          pending_q[core] <= pending_q[core] + 1'b1;
        end else if (grant_go && (retry_list_head == CoreW'(core))) begin
          pending_q[core] <= pending_q[core] - 1'b1;
        end
      end
    end
  end

  // retry list, each waiting core at most once
  assign retry_src_idle = (pending_q[core_head.src] == '0);
  assign grant_core_requeue = (pending_q[retry_list_head] > PendW'(1));
  assign retry_list_push = grant_go ? grant_core_requeue : (retry_fire && retry_src_idle);
  assign retry_list_push_core = grant_go ? retry_list_head : core_head.src;

  // One entry beyond the core count, because the fifo does not count a pop in its push
  // ready and a re-queued grant pops and pushes in the same cycle.
  lhn_fifo #(
      .Width(CoreW),
      .Depth(RetryListDepth)
  ) u_retry_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(retry_list_push),
      .push_data (retry_list_push_core),
      .push_ready(retry_list_push_ready),
      .pop_valid (retry_list_valid),
      .pop_data  (retry_list_head),
      .pop_ready (grant_go),
      .count     (retry_list_count)
  );

  // response flit
  always_comb begin
    rsp_flit = '0;
    if (grant_go) begin
      rsp_flit.op  = RSPO_CREDIT_GRANT;
      rsp_flit.dst = retry_list_head;
    end else begin
      rsp_flit.op   = head_retry ? RSPO_RETRY : RSPO_ERROR;
      rsp_flit.dst  = core_head.src;
      rsp_flit.txn  = core_head.txn;
      rsp_flit.line = core_head.addr[PaW-1:LineOffW];
    end
  end

  assign rsp_push = grant_go || head_answer_go;

  // The two-entry queue keeps the valid and flit held until taken and sustains one
  // response per cycle without a path from the arbiter's ready.
  lhn_fifo #(
      .Width(RspW),
      .Depth(RspQueueDepth)
  ) u_rsp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rsp_push),
      .push_data (rsp_flit),
      .push_ready(rsp_push_ready),
      .pop_valid (ing_out_rsp_valid),
      .pop_data  (ing_out_rsp_flit),
      .pop_ready (out_ing_rsp_ready),
      .count     (rsp_count)
  );

  // link credits
  // The owed counters start at the queue depths, so the initial credits leave one per
  // cycle once the directory is initialized.
  assign core_credit_send  = dir_ing_init_done && (core_owed_q != '0);
  assign evict_credit_send = dir_ing_init_done && (evict_owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_owed_q <= CoreCredits;
    end else if (core_queue_pop || grant_buf_push || core_credit_send) begin
      core_owed_q <= core_owed_q + CoreCountW'(core_queue_pop) + CoreCountW'(grant_buf_push) -
          CoreCountW'(core_credit_send);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_owed_q <= EvictCredits;
    end else if (evict_queue_pop != evict_credit_send) begin
      evict_owed_q <= evict_queue_pop ? evict_owed_q + 1'b1 : evict_owed_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q[CreditCore]  <= core_credit_send;
      credit_q[CreditEvict] <= evict_credit_send;
    end
  end

  assign hn_mesh_req_credit = credit_q;

endmodule
