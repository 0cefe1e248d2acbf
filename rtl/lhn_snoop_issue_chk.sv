// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_snoop_issue_chk
  import lhn_pkg::*;
#(
    parameter int unsigned OutstandingW = 7
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       dir_snp_valid_d5,
    input snp_disp_t                                  dir_snp_disp_d5,
    input logic                                       disp_push_valid,
    input logic                                       disp_push_ready,
    input logic                                       dir_bypass,
    input logic                                       dir_consume,
    input logic                                       sel_last,
    input logic                                       send,
    input logic      [ CreditW-1:0]                   credit_q,
    input logic                                       mesh_hn_snp_credit,
    input logic                                       hn_mesh_snp_valid,
    input snp_flit_t                                  hn_mesh_snp_flit,
    input logic                                       bi_snp_valid,
    input logic                                       snp_bi_ready,
    input logic      [NumCores-1:0]                   outstanding_inc,
    input logic      [NumCores-1:0]                   outstanding_dec,
    input logic      [NumCores-1:0][OutstandingW-1:0] outstanding_q
);

  // link credits
  credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mesh_hn_snp_credit && !send) |-> (credit_q != '1));

  send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> (credit_q != '0));

  // dispatch queue
  disp_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) disp_push_valid |-> disp_push_ready);

  disp_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_snp_valid_d5 |-> ((disp_push_valid && disp_push_ready) ||
                          (dir_bypass && dir_consume && sel_last)));

  disp_has_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_snp_valid_d5 |-> (dir_snp_disp_d5.fwd_valid || (dir_snp_disp_d5.inv_mask != '0)));

  bi_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) snp_bi_ready |-> bi_snp_valid);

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

  snp_broadcast_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hn_mesh_snp_valid && (hn_mesh_snp_flit.form == DEST_BROADCAST)) |->
      ($countones(
      hn_mesh_snp_flit.dest
  ) > NumPtrs));

  snp_form_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_mesh_snp_valid |-> (hn_mesh_snp_flit.form != 2'd3));

  // outstanding named snoops
  for (genvar core = 0; core < NumCores; core++) begin : g_core
    outstanding_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding_dec[core] && !outstanding_inc[core]) |-> (outstanding_q[core] != '0));

    outstanding_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding_inc[core] && !outstanding_dec[core]) |-> (outstanding_q[core] != '1));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_snoop_issue lhn_snoop_issue_chk #(
    .OutstandingW(OutstandingW)
) u_snoop_issue_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dir_snp_valid_d5  (dir_snp_valid_d5),
    .dir_snp_disp_d5   (dir_snp_disp_d5),
    .disp_push_valid   (disp_push_valid),
    .disp_push_ready   (disp_push_ready),
    .dir_bypass        (dir_bypass),
    .dir_consume       (dir_consume),
    .sel_last          (sel_last),
    .send              (send),
    .credit_q          (credit_q),
    .mesh_hn_snp_credit(mesh_hn_snp_credit),
    .hn_mesh_snp_valid (hn_mesh_snp_valid),
    .hn_mesh_snp_flit  (hn_mesh_snp_flit),
    .bi_snp_valid      (bi_snp_valid),
    .snp_bi_ready      (snp_bi_ready),
    .outstanding_inc   (outstanding_inc),
    .outstanding_dec   (outstanding_dec),
    .outstanding_q     (outstanding_q)
);
