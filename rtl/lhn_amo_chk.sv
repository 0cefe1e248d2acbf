module lhn_amo_chk
  import lhn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   trk_amo_alloc_valid,
    input req_flit_t              trk_amo_alloc_req,
    input logic                   mem_amo_rdat_valid,
    input logic                   amo_mem_wdb_fill_valid,
    input wdb_fill_t              amo_mem_wdb_fill,
    input logic                   amo_out_dat_valid,
    input dat_flit_t              amo_out_dat_flit,
    input logic                   out_amo_dat_ready,
    input logic                   amo_trk_done_valid,
    input logic      [NumTrk-1:0] trk_amo_send_ok,
    input logic      [NumTrk-1:0] pending_q,
    input logic      [NumTrk-1:0] send_grant,
    input logic                   send_pick,
    input logic                   read_valid_q,
    input logic                   queue_push_ready,
    input logic                   valid_s2_q,
    input logic                   valid_s3_q,
    input logic                   result_wr_q,
    input logic      [  TrkW-1:0] result_trk_q
);

  // misaligned and undefined atomics are answered before allocation
  alloc_defined_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_amo_alloc_valid |-> (trk_amo_alloc_req.op == REQ_AMO) &&
        (trk_amo_alloc_req.amo_op inside {AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR, AMO_MIN,
                                          AMO_MAX, AMO_MINU, AMO_MAXU, AMO_CAS}));

  alloc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_amo_alloc_valid |-> (trk_amo_alloc_req.amo_size == AMO_SIZE_D) ?
        (trk_amo_alloc_req.addr[2:0] == '0) : (trk_amo_alloc_req.addr[1:0] == '0));

  // result queue
  result_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_q |-> queue_push_ready);

  result_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    amo_out_dat_valid && !out_amo_dat_ready |=> amo_out_dat_valid && $stable(
      amo_out_dat_flit
  ));

  result_is_amo_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    amo_out_dat_valid |-> (amo_out_dat_flit.op == DAT_AMO_RESULT) && !amo_out_dat_flit.beat);

  done_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    amo_trk_done_valid == (amo_out_dat_valid && out_amo_dat_ready));

  // a result leaves only with the tracker's permission, once per computation
  send_only_permitted :
  assert property (@(posedge clk) disable iff (!rst_n)
    send_pick |-> ((send_grant & pending_q & trk_amo_send_ok) == send_grant) && $onehot(
      send_grant
  ));

  result_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) result_wr_q |-> !pending_q[result_trk_q]);

  // the fill carries one naturally aligned word or doubleword
  function automatic logic aligned_block(input logic [BeatStrbW-1:0] strb);
    for (int s = 0; s < BeatStrbW / 4; s++) begin
      if (strb == (BeatStrbW'(4'hf) << (s * 4))) return 1'b1;
    end
    for (int s = 0; s < BeatStrbW / 8; s++) begin
      if (strb == (BeatStrbW'(8'hff) << (s * 8))) return 1'b1;
    end
    return 1'b0;
  endfunction

  fill_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) amo_mem_wdb_fill_valid |-> aligned_block(
      amo_mem_wdb_fill.strb
  ));

  // the pipeline runs at one beat a cycle and never stalls
  fill_follows_compute :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3_q |=> amo_mem_wdb_fill_valid);

  compute_follows_first_half :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2_q |=> valid_s3_q);

  // read data for the atomic unit is never refused, so nothing here may look at it twice
  no_beat_without_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2_q |-> $past(mem_amo_rdat_valid, 2));

endmodule

bind lhn_amo lhn_amo_chk u_amo_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .trk_amo_alloc_valid   (trk_amo_alloc_valid),
    .trk_amo_alloc_req     (trk_amo_alloc_req),
    .mem_amo_rdat_valid    (mem_amo_rdat_valid),
    .amo_mem_wdb_fill_valid(amo_mem_wdb_fill_valid),
    .amo_mem_wdb_fill      (amo_mem_wdb_fill),
    .amo_out_dat_valid     (amo_out_dat_valid),
    .amo_out_dat_flit      (amo_out_dat_flit),
    .out_amo_dat_ready     (out_amo_dat_ready),
    .amo_trk_done_valid    (amo_trk_done_valid),
    .trk_amo_send_ok       (trk_amo_send_ok),
    .pending_q             (pending_q),
    .send_grant            (send_grant),
    .send_pick             (send_pick),
    .read_valid_q          (read_valid_q),
    .queue_push_ready      (queue_push_ready),
    .valid_s2_q            (valid_s2_q),
    .valid_s3_q            (valid_s3_q),
    .result_wr_q           (result_wr_q),
    .result_trk_q          (result_trk_q)
);
