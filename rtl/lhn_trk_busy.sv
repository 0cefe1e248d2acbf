module lhn_trk_busy
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tracker pool
    input logic [NumTrk-1:0]            pool_busy_valid,
    input logic [NumTrk-1:0]            pool_busy_gen,
    input logic [NumTrk-1:0]            pool_busy_req_valid,
    input logic [NumTrk-1:0][CoreW-1:0] pool_busy_core,
    input logic [NumTrk-1:0]            pool_busy_needs_compack,
    input logic [NumTrk-1:0]            pool_busy_alloc,

    // moves into completion entries
    input logic              lock_busy_move_valid,
    input logic [  TrkW-1:0] lock_busy_move_trk,
    input logic [NumTrk-1:0] state_busy_bdone_pend,

    // messages that completion entries wait for
    input logic             rsp_trk_compack_valid,
    input logic [HtagW-1:0] rsp_trk_compack_htag,
    input logic             snp_trk_bdone_valid,
    input logic [HtagW-1:0] snp_trk_bdone_htag,

    input  logic [CoreW-1:0] ctrl_query_core,
    output logic             trk_ctrl_core_busy
);

  // one shadow entry per home tag, generation in the high half
  localparam int unsigned NumTags = 2 * NumTrk;

  logic [NumTags-1:0]            cmp_wait_q;
  logic [NumTags-1:0]            cmp_ack_q;
  logic [NumTags-1:0]            cmp_bdone_q;
  logic [NumTags-1:0]            compack_seen_q;
  logic [NumTags-1:0][CoreW-1:0] cmp_core_q;
  logic [NumTags-1:0]            cmp_done;
  logic [NumTags-1:0]            tag_alloc;
  logic [NumTags-1:0]            tag_move;
  logic [NumTags-1:0]            tag_compack;
  logic [NumTags-1:0]            tag_bdone;
  logic [ NumTrk-1:0]            trk_match;
  logic [NumTags-1:0]            cmp_match;
  logic                          move_gen;

  function automatic logic [NumTags-1:0] tag_onehot(input logic [HtagW-1:0] htag);
    return NumTags'(1) << (32'(htag[TrkW]) * NumTrk + 32'(htag[TrkW-1:0]));
  endfunction

  // events by home tag
  assign move_gen = pool_busy_gen[lock_busy_move_trk];
  assign tag_move = lock_busy_move_valid ? tag_onehot({move_gen, lock_busy_move_trk}) : '0;
  assign tag_compack = rsp_trk_compack_valid ? tag_onehot(rsp_trk_compack_htag) : '0;
  assign tag_bdone = snp_trk_bdone_valid ? tag_onehot(snp_trk_bdone_htag) : '0;
  // an allocation starts the other generation of its tracker
  assign tag_alloc = {pool_busy_alloc & ~pool_busy_gen, pool_busy_alloc & pool_busy_gen};

  // An entry is dropped once its CompAck and delivery report are both in. The lock unit
  // frees the completion entry itself a few cycles later, and the line stays locked until then.
  always_comb begin
    for (int e = 0; e < NumTags; e++) begin
      cmp_done[e] = cmp_wait_q[e] && (!cmp_ack_q[e] || compack_seen_q[e]) && !cmp_bdone_q[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_wait_q <= '0;
      cmp_ack_q <= '0;
      cmp_bdone_q <= '0;
      compack_seen_q <= '0;
    end else begin
      cmp_wait_q <= (cmp_wait_q & ~cmp_done & ~tag_move) | (tag_move & {2{pool_busy_req_valid}});
      cmp_ack_q <= (cmp_ack_q & ~tag_move) | (tag_move & {2{pool_busy_needs_compack}});
      cmp_bdone_q <= ((cmp_bdone_q & ~tag_move) | (tag_move & {2{state_busy_bdone_pend}})) &
          ~tag_bdone;
      compack_seen_q <= (compack_seen_q & ~tag_alloc) | tag_compack;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NumTags; e++) begin
      if (tag_move[e]) begin
        cmp_core_q[e] <= pool_busy_core[e%NumTrk];
      end
    end
  end

  // query
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      trk_match[t] = pool_busy_valid[t] && pool_busy_req_valid[t] &&
          (pool_busy_core[t] == ctrl_query_core);
    end
    for (int e = 0; e < NumTags; e++) begin
      cmp_match[e] = cmp_wait_q[e] && (cmp_core_q[e] == ctrl_query_core);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ctrl_core_busy <= 1'b0;
    end else begin
      trk_ctrl_core_busy <= (|trk_match) || (|cmp_match);
    end
  end

endmodule
