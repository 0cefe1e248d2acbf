// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_snoop_issue_chk
  import lhn_pkg::*;
#(
    parameter int unsigned OutstandingW   = 7,
    parameter int unsigned DispQueueDepth = 16,
    parameter int unsigned DispCountW     = 5
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            dir_snp_valid_d6,
    input snp_disp_t                                       dir_snp_disp_d6,
    input logic                                            disp_push_valid,
    input logic                                            disp_push_ready,
    input logic                                            dir_bypass,
    input logic                                            snp_trk_ready,
    input logic      [   DispCountW-1:0]                   disp_count,
    input logic                                            dir_consume,
    input logic                                            sel_last,
    input logic                                            send,
    input logic      [      CreditW-1:0]                   credit_q,
    input logic                                            mesh_hn_snp_credit,
    input logic                                            hn_mesh_snp_valid,
    input snp_flit_t                                       hn_mesh_snp_flit,
    input logic                                            bi_snp_valid,
    input snp_disp_t                                       bi_snp_disp,
    input logic                                            snp_bi_ready,
    input logic      [     NumCores-1:0]                   ctrl_snp_domain_mask,
    input logic                                            ctrl_snp_bcast_hold,
    input logic                                            snp_ctrl_bcast_idle,
    input logic      [     NumCores-1:0]                   snp_ctrl_bcast_pending,
    input logic      [     NumCores-1:0]                   snp_ctrl_named_pending,
    input logic                                            bcast_send,
    input snp_disp_t                                       sel_disp,
    input logic      [NumBcastSlots-1:0]                   bslot_busy_q,
    input logic                                            rsp_snp_bdone_valid,
    input logic      [       BslotW-1:0]                   rsp_snp_bdone_slot,
    input logic                                            snp_trk_bcast_valid,
    input logic      [        HtagW-1:0]                   snp_trk_bcast_htag,
    input logic      [         AckW-1:0]                   snp_trk_bcast_acks,
    input logic                                            snp_trk_bdone_valid,
    input logic      [        HtagW-1:0]                   snp_trk_bdone_htag,
    input logic      [     NumCores-1:0]                   outstanding_inc,
    input logic      [     NumCores-1:0]                   outstanding_dec,
    input logic      [     NumCores-1:0][OutstandingW-1:0] outstanding_q
);

  localparam int unsigned SlotCountW = $clog2(NumBcastSlots + 1);

  function automatic logic is_bcast_op(input snp_op_e op);
    return (op == SNP_BCAST_COUNTED) || (op == SNP_BCAST_FULL);
  endfunction

  // link credits
  credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mesh_hn_snp_credit && !send) |-> (credit_q != '1));

  send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> (credit_q != '0));

  // dispatch queue
  disp_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) disp_push_valid |-> disp_push_ready);

  // An operation may be issued in every cycle with ready high, and its dispatch is pushed in
  // the dispatch stage and counted one cycle later. The queue must hold every one of them that
  // its count does not show yet.
  localparam int unsigned IssueAheadCycles = DispatchStage - IssueStage;
  localparam int unsigned IssueWindowW = $clog2(IssueAheadCycles + 2);

  logic [IssueAheadCycles-1:0] ready_hist_q;
  logic [    IssueWindowW-1:0] issue_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_hist_q <= '0;
    end else begin
      ready_hist_q <= {ready_hist_q[IssueAheadCycles-2:0], snp_trk_ready};
    end
  end

  assign issue_window = IssueWindowW'($countones(ready_hist_q)) + IssueWindowW'(snp_trk_ready);

  disp_room_for_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((DispCountW + 1)'(disp_count) + (DispCountW + 1)'(issue_window)) <=
      (DispCountW + 1)'(DispQueueDepth));

  disp_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_snp_valid_d6 |-> ((disp_push_valid && disp_push_ready) ||
                          (dir_bypass && dir_consume && sel_last)));

  disp_has_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_snp_valid_d6 |-> (dir_snp_disp_d6.fwd_valid || (dir_snp_disp_d6.inv_mask != '0) ||
                          (dir_snp_disp_d6.bcast != BC_NONE)));

  bi_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) snp_bi_ready |-> bi_snp_valid);

  // dispatch rules: a core named by the dispatch is left out of its broadcast,
  // a full-ack broadcast goes to the whole domain, and the tag names a tracker
  for (genvar src = 0; src < 2; src++) begin : g_source
    logic      valid;
    snp_disp_t disp;

    assign valid = (src == 0) ? dir_snp_valid_d6 : bi_snp_valid;
    assign disp  = (src == 0) ? dir_snp_disp_d6 : bi_snp_disp;

    disp_bcast_known :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> (disp.bcast != bcast_e'(2'd3)));

    disp_named_excluded :
    assert property (@(posedge clk) disable iff (!rst_n)
      (valid && (disp.bcast != BC_NONE) && disp.fwd_valid) |->
        (disp.bcast_excl_valid && (disp.bcast_excl == disp.fwd_core)));

    disp_full_whole_domain :
    assert property (@(posedge clk) disable iff (!rst_n)
      (valid && (disp.bcast == BC_FULL)) |-> !disp.bcast_excl_valid);

    disp_htag_tracker :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> (disp.htag[TrkW-1:0] < TrkW'(NumTrk)));

    disp_req_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> (disp.req_kind != snp_req_e'(2'd3)));

    disp_req_io :
    assert property (@(posedge clk) disable iff (!rst_n)
      (valid && (disp.req_kind == SREQ_IO)) |->
        ((disp.req_core < CoreW'(NumIoOps)) && (disp.req_txn == '0)));

    disp_req_home :
    assert property (@(posedge clk) disable iff (!rst_n)
      (valid && (disp.req_kind == SREQ_HOME)) |-> ((disp.req_core == '0) && (disp.req_txn == '0)));
  end

  // a back-invalidation engine dispatch serves the home alone
  bi_req_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    bi_snp_valid |-> (bi_snp_disp.req_kind == SREQ_HOME));

  // requester fields of each tracker's dispatch, taken as it arrives, since a tracker has one
  // dispatch at a time
  typedef struct packed {
    snp_req_e         kind;
    logic [CoreW-1:0] core;
    logic [TxnW-1:0]  txn;
  } req_fields_t;

  req_fields_t [NumTrk-1:0] trk_req_q;
  req_fields_t              port_req;

  always_ff @(posedge clk) begin
    if (dir_snp_valid_d6) begin
      trk_req_q[dir_snp_disp_d6.htag[TrkW-1:0]] <= '{
          kind: dir_snp_disp_d6.req_kind,
          core: dir_snp_disp_d6.req_core,
          txn: dir_snp_disp_d6.req_txn
      };
    end
    if (bi_snp_valid) begin
      trk_req_q[bi_snp_disp.htag[TrkW-1:0]] <= '{
          kind: bi_snp_disp.req_kind,
          core: bi_snp_disp.req_core,
          txn: bi_snp_disp.req_txn
      };
    end
  end

  assign port_req = trk_req_q[hn_mesh_snp_flit.htag[TrkW-1:0]];

  snp_req_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_mesh_snp_valid |-> ((hn_mesh_snp_flit.req_kind == port_req.kind) &&
                           (hn_mesh_snp_flit.req_core == port_req.core) &&
                           (hn_mesh_snp_flit.req_txn == port_req.txn)));

  // flit form matches its destinations
  snp_unicast_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hn_mesh_snp_valid && (hn_mesh_snp_flit.form == DEST_UNICAST)) |->
      $onehot(
      hn_mesh_snp_flit.dest
  ));

  snp_multicast_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hn_mesh_snp_valid && (hn_mesh_snp_flit.form == DEST_MULTICAST)) |->
      (($countones(
      hn_mesh_snp_flit.dest
  ) >= 2) && ($countones(
      hn_mesh_snp_flit.dest
  ) <= NumPtrs)));

  snp_named_broadcast_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hn_mesh_snp_valid && (hn_mesh_snp_flit.form == DEST_BROADCAST) &&
     !is_bcast_op(
      hn_mesh_snp_flit.op
  )) |-> ($countones(
      hn_mesh_snp_flit.dest
  ) > NumPtrs));

  snp_bcast_op_form :
  assert property (@(posedge clk) disable iff (!rst_n) (hn_mesh_snp_valid && is_bcast_op(
      hn_mesh_snp_flit.op
  )) |-> (hn_mesh_snp_flit.form == DEST_BROADCAST));

  snp_form_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_mesh_snp_valid |-> (hn_mesh_snp_flit.form != 2'd3));

  // a broadcast goes to the domain mask of the cycle it was registered, less its exclusion
  logic [NumCores-1:0] send_domain_q;
  logic [NumCores-1:0] send_excl_q;

  always_ff @(posedge clk) begin
    send_domain_q <= ctrl_snp_domain_mask;
    send_excl_q   <= '0;
    if (sel_disp.bcast_excl_valid) begin
      send_excl_q[sel_disp.bcast_excl] <= 1'b1;
    end
  end

  snp_bcast_dest :
  assert property (@(posedge clk) disable iff (!rst_n) (hn_mesh_snp_valid && is_bcast_op(
      hn_mesh_snp_flit.op
  )) |-> (hn_mesh_snp_flit.dest == (send_domain_q & ~send_excl_q)));

  // broadcast slots: a shadow set when the flit is at the port and cleared by the report
  logic [NumBcastSlots-1:0]            slot_out_q;
  logic [NumBcastSlots-1:0][HtagW-1:0] slot_htag_q;
  logic [   SlotCountW-1:0]            slot_count_q;
  logic [NumBcastSlots-1:0]            port_take;
  logic                                port_bcast;
  logic                                port_bcast_q;
  logic                                port_full_q;
  logic [        HtagW-1:0]            port_htag_q;
  logic [     NumCores-1:0]            port_dest_q;
  logic                                bdone_q;
  logic [        HtagW-1:0]            bdone_htag_q;

  assign port_bcast = hn_mesh_snp_valid && is_bcast_op(hn_mesh_snp_flit.op);

  always_comb begin
    port_take = '0;
    port_take[hn_mesh_snp_flit.bslot] = port_bcast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_out_q   <= '0;
      slot_count_q <= '0;
      port_bcast_q <= 1'b0;
      bdone_q      <= 1'b0;
    end else begin
      port_bcast_q <= port_bcast;
      bdone_q <= rsp_snp_bdone_valid;
      if (rsp_snp_bdone_valid) begin
        slot_out_q[rsp_snp_bdone_slot] <= 1'b0;
      end
      if (port_bcast) begin
        slot_out_q[hn_mesh_snp_flit.bslot] <= 1'b1;
      end
      slot_count_q <= slot_count_q + SlotCountW'(port_bcast) - SlotCountW'(rsp_snp_bdone_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (port_bcast) begin
      slot_htag_q[hn_mesh_snp_flit.bslot] <= hn_mesh_snp_flit.htag;
      port_full_q <= (hn_mesh_snp_flit.op == SNP_BCAST_FULL);
      port_htag_q <= hn_mesh_snp_flit.htag;
      port_dest_q <= hn_mesh_snp_flit.dest;
    end
    if (rsp_snp_bdone_valid) begin
      bdone_htag_q <= slot_htag_q[rsp_snp_bdone_slot];
    end
  end

  bslot_free_at_send :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_bcast |-> !slot_out_q[hn_mesh_snp_flit.bslot]);

  bslot_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slot_count_q <= SlotCountW'(NumBcastSlots));

  bdone_names_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_snp_bdone_valid |-> slot_out_q[rsp_snp_bdone_slot]);

  bslot_busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) bslot_busy_q == (slot_out_q | port_take));

  // reports to the trackers
  bcast_report :
  assert property (@(posedge clk) disable iff (!rst_n) snp_trk_bcast_valid == port_bcast_q);

  bcast_report_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_trk_bcast_valid |-> ((snp_trk_bcast_htag == port_htag_q) &&
                             (snp_trk_bcast_acks == (port_full_q ? AckW'($countones(
      port_dest_q
  )) : '0))));

  bdone_report :
  assert property (@(posedge clk) disable iff (!rst_n) snp_trk_bdone_valid == bdone_q);

  bdone_report_htag :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_trk_bdone_valid |-> (snp_trk_bdone_htag == bdone_htag_q));

  // join hold and the control block's view of snoops in flight
  bcast_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_snp_bcast_hold |-> !bcast_send);

  bcast_idle_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_ctrl_bcast_idle |-> ((slot_out_q == '0) && !port_bcast));

  bcast_idle_no_send :
  assert property (@(posedge clk) disable iff (!rst_n) snp_ctrl_bcast_idle |=> !port_bcast);

  bcast_pending_at_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_bcast |-> ((hn_mesh_snp_flit.dest & ~snp_ctrl_bcast_pending) == '0));

  named_pending_at_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hn_mesh_snp_valid && !port_bcast) |->
      ((hn_mesh_snp_flit.dest & ~snp_ctrl_named_pending) == '0));

  // outstanding named snoops
  for (genvar core = 0; core < NumCores; core++) begin : g_core
    outstanding_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding_dec[core] && !outstanding_inc[core]) |-> (outstanding_q[core] != '0));

    outstanding_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding_inc[core] && !outstanding_dec[core]) |-> (outstanding_q[core] != '1));
  end

  // snoop credits held, counted from the port alone
  logic [CreditW:0] credit_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_held_q <= '0;
    end else begin
      credit_held_q <= credit_held_q + (CreditW + 1)'(mesh_hn_snp_credit) -
          (CreditW + 1)'(hn_mesh_snp_valid);
    end
  end

  credit_matches_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    (CreditW + 1)'(credit_q) + (CreditW + 1)'(hn_mesh_snp_valid) == credit_held_q);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_snoop_issue lhn_snoop_issue_chk #(
    .OutstandingW  (OutstandingW),
    .DispQueueDepth(DispQueueDepth),
    .DispCountW    (DispCountW)
) u_snoop_issue_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .dir_snp_valid_d6      (dir_snp_valid_d6),
    .dir_snp_disp_d6       (dir_snp_disp_d6),
    .disp_push_valid       (disp_push_valid),
    .disp_push_ready       (disp_push_ready),
    .dir_bypass            (dir_bypass),
    .snp_trk_ready         (snp_trk_ready),
    .disp_count            (disp_count),
    .dir_consume           (dir_consume),
    .sel_last              (sel_last),
    .send                  (send),
    .credit_q              (credit_q),
    .mesh_hn_snp_credit    (mesh_hn_snp_credit),
    .hn_mesh_snp_valid     (hn_mesh_snp_valid),
    .hn_mesh_snp_flit      (hn_mesh_snp_flit),
    .bi_snp_valid          (bi_snp_valid),
    .bi_snp_disp           (bi_snp_disp),
    .snp_bi_ready          (snp_bi_ready),
    .ctrl_snp_domain_mask  (ctrl_snp_domain_mask),
    .ctrl_snp_bcast_hold   (ctrl_snp_bcast_hold),
    .snp_ctrl_bcast_idle   (snp_ctrl_bcast_idle),
    .snp_ctrl_bcast_pending(snp_ctrl_bcast_pending),
    .snp_ctrl_named_pending(snp_ctrl_named_pending),
    .bcast_send            (bcast_send),
    .sel_disp              (sel_disp),
    .bslot_busy_q          (bslot_busy_q),
    .rsp_snp_bdone_valid   (rsp_snp_bdone_valid),
    .rsp_snp_bdone_slot    (rsp_snp_bdone_slot),
    .snp_trk_bcast_valid   (snp_trk_bcast_valid),
    .snp_trk_bcast_htag    (snp_trk_bcast_htag),
    .snp_trk_bcast_acks    (snp_trk_bcast_acks),
    .snp_trk_bdone_valid   (snp_trk_bdone_valid),
    .snp_trk_bdone_htag    (snp_trk_bdone_htag),
    .outstanding_inc       (outstanding_inc),
    .outstanding_dec       (outstanding_dec),
    .outstanding_q         (outstanding_q)
);
