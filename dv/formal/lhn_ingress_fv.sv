module lhn_ingress_fv
  import lhn_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         mesh_hn_req_valid,
    input req_flit_t                    mesh_hn_req_flit,
    input logic                         dir_ing_init_done,
    input logic          [NumCores-1:0] ctrl_ing_refuse,
    input logic          [   CoreW-1:0] ctrl_query_core,
    input logic                         trk_ing_core_ready,
    input logic          [  QuotaW-1:0] trk_ing_core_free,
    input logic                         trk_ing_blocked_set_valid,
    input logic          [    SetW-1:0] trk_ing_blocked_set,
    input logic                         trk_ing_evict_ready,
    input logic                         trk_ing_claim_valid,
    input notice_claim_t                trk_ing_claim,
    input logic                         out_ing_rsp_ready
);

  logic                               hn_mesh_req_credit_core;
  logic                               hn_mesh_req_credit_notice;
  logic                               ing_ctrl_core_busy;
  logic                               ing_trk_core_valid;
  req_flit_t                          ing_trk_core_req;
  logic                               ing_trk_evict_valid;
  req_flit_t                          ing_trk_evict_req;
  logic       [NumCores-1:0]          ing_trk_evq_valid;
  logic       [NumCores-1:0][LaW-1:0] ing_trk_evq_line;
  logic       [NumCores-1:0]          ing_trk_evq_wb;
  logic                               ing_trk_claim_ready;
  logic                               ing_out_rsp_valid;
  rspo_flit_t                         ing_out_rsp_flit;

  lhn_ingress u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mesh_hn_req_valid        (mesh_hn_req_valid),
      .mesh_hn_req_flit         (mesh_hn_req_flit),
      .hn_mesh_req_credit       ({hn_mesh_req_credit_notice, hn_mesh_req_credit_core}),
      .dir_ing_init_done        (dir_ing_init_done),
      .ctrl_ing_refuse          (ctrl_ing_refuse),
      .ctrl_query_core          (ctrl_query_core),
      .ing_ctrl_core_busy       (ing_ctrl_core_busy),
      .ing_trk_core_valid       (ing_trk_core_valid),
      .ing_trk_core_req         (ing_trk_core_req),
      .trk_ing_core_ready       (trk_ing_core_ready),
      .trk_ing_core_free        (trk_ing_core_free),
      .trk_ing_blocked_set_valid(trk_ing_blocked_set_valid),
      .trk_ing_blocked_set      (trk_ing_blocked_set),
      .ing_trk_evict_valid      (ing_trk_evict_valid),
      .ing_trk_evict_req        (ing_trk_evict_req),
      .trk_ing_evict_ready      (trk_ing_evict_ready),
      .ing_trk_evq_valid        (ing_trk_evq_valid),
      .ing_trk_evq_line         (ing_trk_evq_line),
      .ing_trk_evq_wb           (ing_trk_evq_wb),
      .trk_ing_claim_valid      (trk_ing_claim_valid),
      .trk_ing_claim            (trk_ing_claim),
      .ing_trk_claim_ready      (ing_trk_claim_ready),
      .ing_out_rsp_valid        (ing_out_rsp_valid),
      .ing_out_rsp_flit         (ing_out_rsp_flit),
      .out_ing_rsp_ready        (out_ing_rsp_ready)
  );

  // an atomic that the trackers may take, from the interface rules
  function automatic logic amo_refused(input req_flit_t req);
    logic aligned;
    aligned = (req.amo_size == AMO_SIZE_D) ? (req.addr[2:0] == '0) : (req.addr[1:0] == '0);
    return (req.op == REQ_AMO) && (!aligned || !(req.amo_op inside {AMO_SWAP, AMO_ADD, AMO_XOR,
        AMO_AND, AMO_OR, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU, AMO_CAS}));
  endfunction

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // The trackers take a request only while one is presented (pick_core needs
  // ing_trk_core_valid), and the ingress's take logic reads the ready alone.
  always_comb begin
    assume (!trk_ing_core_ready || ing_trk_core_valid);
  end

  // The granted-request buffer holds no refused atomic, so the trackers are never offered one.
  // A refused atomic leaves the core queue only with an error response of its own.
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < GrantBufDepth; i++) begin
        if (32'(u_dut.u_grant_buf.count_q) > i) begin
          assert (!amo_refused(u_dut.u_grant_buf.req_q[i]));
        end
      end
      assert (!ing_trk_core_valid || !amo_refused(ing_trk_core_req));
      if (u_dut.core_queue_pop && amo_refused(u_dut.core_head)) begin
        assert (u_dut.rsp_push && u_dut.rsp_push_ready);
        assert (u_dut.rsp_flit.op == RSPO_ERROR);
        assert (u_dut.rsp_flit.dst == u_dut.core_head.src);
        assert (u_dut.rsp_flit.txn == u_dut.core_head.txn);
      end
    end
  end

  // reachability of an error for a refused atomic and of a granted atomic offered
  always_comb begin
    if (rst_n) begin
      cover (u_dut.core_queue_pop && amo_refused(u_dut.core_head));
      cover (ing_trk_core_valid && trk_ing_core_ready && (ing_trk_core_req.op == REQ_AMO) &&
             ing_trk_core_req.granted);
    end
  end

endmodule
