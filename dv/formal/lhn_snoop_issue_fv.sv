module lhn_snoop_issue_fv
  import lhn_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     issue_d0,
    input logic                     dir_snp_valid_d6,
    input snp_disp_t                dir_snp_disp_d6,
    input logic                     bi_snp_valid,
    input snp_disp_t                bi_snp_disp,
    input logic      [NumCores-1:0] ctrl_snp_domain_mask,
    input logic                     ctrl_snp_bcast_hold,
    input logic                     rsp_snp_ack_valid,
    input logic      [   CoreW-1:0] rsp_snp_ack_src,
    input logic      [   HtagW-1:0] rsp_snp_ack_htag,
    input logic                     rsp_snp_bdone_valid,
    input logic      [  BslotW-1:0] rsp_snp_bdone_slot,
    input logic                     mesh_hn_snp_credit,
    input logic      [ CreditW-1:0] snp_credits,
    input logic      [   HtagW-1:0] watch_htag,
    input snp_req_e                 watch_kind,
    input logic      [   CoreW-1:0] watch_core,
    input logic      [    TxnW-1:0] watch_txn
);

  localparam int unsigned HeldW = CreditW + 1;

  function automatic logic is_bcast_op(input snp_op_e op);
    return (op == SNP_BCAST_COUNTED) || (op == SNP_BCAST_FULL);
  endfunction

  logic                     snp_trk_ready;
  logic                     snp_bi_ready;
  logic                     snp_ctrl_bcast_idle;
  logic      [NumCores-1:0] snp_ctrl_bcast_pending;
  logic      [NumCores-1:0] snp_ctrl_named_pending;
  logic                     snp_trk_bcast_valid;
  logic      [   HtagW-1:0] snp_trk_bcast_htag;
  logic      [    AckW-1:0] snp_trk_bcast_acks;
  logic                     snp_trk_bdone_valid;
  logic      [   HtagW-1:0] snp_trk_bdone_htag;
  logic                     hn_mesh_snp_valid;
  snp_flit_t                hn_mesh_snp_flit;

  lhn_snoop_issue u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dir_snp_valid_d6      (dir_snp_valid_d6),
      .dir_snp_disp_d6       (dir_snp_disp_d6),
      .snp_trk_ready         (snp_trk_ready),
      .bi_snp_valid          (bi_snp_valid),
      .bi_snp_disp           (bi_snp_disp),
      .snp_bi_ready          (snp_bi_ready),
      .ctrl_snp_domain_mask  (ctrl_snp_domain_mask),
      .ctrl_snp_bcast_hold   (ctrl_snp_bcast_hold),
      .snp_ctrl_bcast_idle   (snp_ctrl_bcast_idle),
      .snp_ctrl_bcast_pending(snp_ctrl_bcast_pending),
      .snp_ctrl_named_pending(snp_ctrl_named_pending),
      .rsp_snp_ack_valid     (rsp_snp_ack_valid),
      .rsp_snp_ack_src       (rsp_snp_ack_src),
      .rsp_snp_ack_htag      (rsp_snp_ack_htag),
      .rsp_snp_bdone_valid   (rsp_snp_bdone_valid),
      .rsp_snp_bdone_slot    (rsp_snp_bdone_slot),
      .snp_trk_bcast_valid   (snp_trk_bcast_valid),
      .snp_trk_bcast_htag    (snp_trk_bcast_htag),
      .snp_trk_bcast_acks    (snp_trk_bcast_acks),
      .snp_trk_bdone_valid   (snp_trk_bdone_valid),
      .snp_trk_bdone_htag    (snp_trk_bdone_htag),
      .hn_mesh_snp_valid     (hn_mesh_snp_valid),
      .hn_mesh_snp_flit      (hn_mesh_snp_flit),
      .mesh_hn_snp_credit    (mesh_hn_snp_credit)
  );

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // One home tag and one set of requester fields are chosen freely and held. Every dispatch
  // with that tag carries those fields, and so must every flit that names the tag.
  logic     [HtagW-1:0] watch_htag_q;
  snp_req_e             watch_kind_q;
  logic     [CoreW-1:0] watch_core_q;
  logic     [ TxnW-1:0] watch_txn_q;

  always_ff @(posedge clk) begin
    watch_htag_q <= watch_htag;
    watch_kind_q <= watch_kind;
    watch_core_q <= watch_core;
    watch_txn_q  <= watch_txn;
  end

  always_comb begin
    if (!start_q) begin
      assume (watch_htag == watch_htag_q);
      assume (watch_kind == watch_kind_q);
      assume (watch_core == watch_core_q);
      assume (watch_txn == watch_txn_q);
    end
  end

  function automatic logic disp_watched(input snp_disp_t disp);
    return (disp.htag != watch_htag) || ((disp.req_kind == watch_kind) &&
        (disp.req_core == watch_core) && (disp.req_txn == watch_txn));
  endfunction

  function automatic logic flit_watched(input snp_flit_t flit);
    return (flit.htag != watch_htag) || ((flit.req_kind == watch_kind) &&
        (flit.req_core == watch_core) && (flit.req_txn == watch_txn));
  endfunction

  // snoop credits: the mesh returns one only for a buffer it holds
  logic [HeldW-1:0] total_q = '0;
  logic [HeldW-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (start_q) begin
      total_q <= HeldW'(snp_credits);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= HeldW'(snp_credits);
    end else begin
      owed_q <= owed_q - HeldW'(mesh_hn_snp_credit) + HeldW'(hn_mesh_snp_valid);
    end
  end

  // Trackers issue in d0 while ready and the directory pipeline dispatches in d6, so an
  // operation may be issued in every cycle and only one issued six cycles earlier may dispatch.
  localparam int unsigned IssueToDispatch = 6;
  localparam int unsigned InFlightW = $clog2(IssueToDispatch + 1);

  logic [IssueToDispatch:1] issued_q;
  logic [    InFlightW-1:0] issued_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[IssueToDispatch-1:1], issue_d0};
    end
  end

  always_comb begin
    issued_count = '0;
    for (int stage = 1; stage <= IssueToDispatch; stage++) begin
      issued_count = issued_count + InFlightW'(issued_q[stage]);
    end
  end

  // queued dispatches, oldest first
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);

  snp_disp_t [QueueDepth-1:0] queued;

  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      queued[i] = snp_disp_t'(u_dut.u_disp_queue.mem_q[QueuePtrW'(u_dut.u_disp_queue.rd_ptr_q +
          QueuePtrW'(i))][$bits(snp_disp_t)-1:0]);
    end
  end

  // broadcasts in the mesh, each reported once on the slot it carried
  logic                                port_bcast;
  logic [NumBcastSlots-1:0]            port_take;
  logic [NumBcastSlots-1:0]            slot_out_q;
  logic [NumBcastSlots-1:0][HtagW-1:0] slot_htag_q;
  logic                                bdone_q;
  logic [        HtagW-1:0]            bdone_htag_q;

  assign port_bcast = hn_mesh_snp_valid && is_bcast_op(hn_mesh_snp_flit.op);

  always_comb begin
    port_take = '0;
    port_take[hn_mesh_snp_flit.bslot] = port_bcast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_out_q <= '0;
      bdone_q    <= 1'b0;
    end else begin
      bdone_q <= rsp_snp_bdone_valid;
      if (rsp_snp_bdone_valid) begin
        slot_out_q[rsp_snp_bdone_slot] <= 1'b0;
      end
      if (port_bcast) begin
        slot_out_q[hn_mesh_snp_flit.bslot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (port_bcast) begin
      slot_htag_q[hn_mesh_snp_flit.bslot] <= hn_mesh_snp_flit.htag;
    end
    if (rsp_snp_bdone_valid) begin
      bdone_htag_q <= slot_htag_q[rsp_snp_bdone_slot];
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!mesh_hn_snp_credit || (owed_q != '0));
      assume (!rsp_snp_bdone_valid || slot_out_q[rsp_snp_bdone_slot]);
      assume (!issue_d0 || snp_trk_ready);
      assume (!dir_snp_valid_d6 || issued_q[IssueToDispatch]);
      assume (!dir_snp_valid_d6 || !is_bcast_op(dir_snp_disp_d6.fwd_op));
      assume (!bi_snp_valid || !is_bcast_op(bi_snp_disp.fwd_op));
      assume (!dir_snp_valid_d6 || disp_watched(dir_snp_disp_d6));
      assume (!bi_snp_valid || disp_watched(bi_snp_disp));
    end
  end

  always_comb begin
    if (rst_n) begin
      // credits: held at the home, in the port register and owed by the mesh
      assert (!total_q[CreditW]);
      assert (owed_q <= total_q);
      assert (HeldW'(u_dut.credit_q) + HeldW'(hn_mesh_snp_valid) + owed_q == total_q);

      // broadcast slots: one broadcast each, busy until its report
      assert (!port_bcast || !slot_out_q[hn_mesh_snp_flit.bslot]);
      assert (u_dut.bslot_busy_q == (slot_out_q | port_take));
      assert (!snp_trk_bdone_valid || (snp_trk_bdone_htag == bdone_htag_q));
      assert (!bdone_q == !snp_trk_bdone_valid);
      for (int s = 0; s < NumBcastSlots; s++) begin
        assert (!slot_out_q[s] || (u_dut.bslot_htag_q[s] == slot_htag_q[s]));
      end
      assert (!port_bcast || (u_dut.bslot_htag_q[hn_mesh_snp_flit.bslot] == hn_mesh_snp_flit.htag));

      // every operation issued while ready finds an entry, queued or still in the pipeline
      assert (!u_dut.disp_push_valid || u_dut.disp_push_ready);
      assert ((QueueCountW + 1)'(u_dut.u_disp_queue.count_q) + (QueueCountW + 1)'(issued_count) <=
              (QueueCountW + 1)'(QueueDepth));

      // queued dispatches keep their forward opcodes named
      assert (u_dut.u_disp_queue.count_q <= QueueCountW'(QueueDepth));
      assert (u_dut.u_disp_queue.wr_ptr_q ==
              QueuePtrW'(u_dut.u_disp_queue.rd_ptr_q + u_dut.u_disp_queue.count_q));
      for (int i = 0; i < QueueDepth; i++) begin
        if (QueueCountW'(i) < u_dut.u_disp_queue.count_q) begin
          assert (!is_bcast_op(queued[i].fwd_op));
          assert (disp_watched(queued[i]));
        end
      end

      // every flit carries the requester fields of its dispatch
      assert (!hn_mesh_snp_valid || flit_watched(hn_mesh_snp_flit));
    end
  end

endmodule
