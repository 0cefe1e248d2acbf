module lhn_rsp_collect_chk
  import lhn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       dir_rsp_init_done,
    input logic       mesh_hn_rsp_valid,
    input rspi_flit_t mesh_hn_rsp_flit,
    input logic       hn_mesh_rsp_credit,
    input logic       mesh_hn_dat_valid,
    input dat_flit_t  mesh_hn_dat_flit,
    input logic       hn_mesh_dat_credit,
    input logic       rsp_trk_ack_valid,
    input logic       rsp_trk_compack_valid,
    input logic       rsp_snp_ack_valid,
    input logic       rsp_snp_bdone_valid
);

  logic [CreditW-1:0] rsp_held_q;
  logic [CreditW-1:0] dat_held_q;
  logic               init_seen_q;

  // credits held by the mesh
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_held_q  <= '0;
      dat_held_q  <= '0;
      init_seen_q <= 1'b0;
    end else begin
      if (dir_rsp_init_done) begin
        init_seen_q <= 1'b1;
      end
      rsp_held_q <= rsp_held_q + CreditW'(hn_mesh_rsp_credit) - CreditW'(mesh_hn_rsp_valid);
      dat_held_q <= dat_held_q + CreditW'(hn_mesh_dat_credit) - CreditW'(mesh_hn_dat_valid);
    end
  end

  rsp_credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_held_q <= CreditW'(RspInCredits));

  dat_credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) dat_held_q <= CreditW'(DatInCredits));

  rsp_credit_after_init_a :
  assert property (@(posedge clk) disable iff (!rst_n) hn_mesh_rsp_credit |-> init_seen_q);

  dat_credit_after_init_a :
  assert property (@(posedge clk) disable iff (!rst_n) hn_mesh_dat_credit |-> init_seen_q);

  // the sender uses only credits it holds
  rsp_sender_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_hn_rsp_valid |-> rsp_held_q != '0);

  dat_sender_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_hn_dat_valid |-> dat_held_q != '0);

  rsp_in_op_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_hn_rsp_valid |-> (mesh_hn_rsp_flit.op != rspi_op_e'(2'd3)));

  // one response flit a cycle goes to exactly one place, and a delivery report is never an ack
  rsp_routed_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rsp_trk_ack_valid, rsp_trk_compack_valid, rsp_snp_bdone_valid}
  ));

  ack_to_both_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_snp_ack_valid == rsp_trk_ack_valid);

  dat_in_op_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_hn_dat_valid |-> (mesh_hn_dat_flit.op == DAT_SNOOP) ||
        (mesh_hn_dat_flit.op == DAT_WRITEBACK));

endmodule

bind lhn_rsp_collect lhn_rsp_collect_chk u_rsp_collect_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dir_rsp_init_done    (dir_rsp_init_done),
    .mesh_hn_rsp_valid    (mesh_hn_rsp_valid),
    .mesh_hn_rsp_flit     (mesh_hn_rsp_flit),
    .hn_mesh_rsp_credit   (hn_mesh_rsp_credit),
    .mesh_hn_dat_valid    (mesh_hn_dat_valid),
    .mesh_hn_dat_flit     (mesh_hn_dat_flit),
    .hn_mesh_dat_credit   (hn_mesh_dat_credit),
    .rsp_trk_ack_valid    (rsp_trk_ack_valid),
    .rsp_trk_compack_valid(rsp_trk_compack_valid),
    .rsp_snp_ack_valid    (rsp_snp_ack_valid),
    .rsp_snp_bdone_valid  (rsp_snp_bdone_valid)
);
