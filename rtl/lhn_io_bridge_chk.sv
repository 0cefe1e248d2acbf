module lhn_io_bridge_chk
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                hn_io_awready,
    input logic                hn_io_wready,
    input logic                hn_io_bvalid,
    input logic [   IoIdW-1:0] hn_io_bid,
    input logic [         1:0] hn_io_bresp,
    input logic                io_hn_bready,
    input logic                hn_io_arready,
    input logic                hn_io_rvalid,
    input logic [   IoIdW-1:0] hn_io_rid,
    input logic [AxiDataW-1:0] hn_io_rdata,
    input logic [         1:0] hn_io_rresp,
    input logic                hn_io_rlast,
    input logic                io_hn_rready,

    input logic                  io_trk_req_valid,
    input io_req_t               io_trk_req,
    input logic                  trk_io_req_ready,
    input logic                  trk_io_ready_valid,
    input logic     [IoTagW-1:0] trk_io_ready_tag,
    input logic                  io_trk_go_valid,
    input logic     [IoTagW-1:0] io_trk_go_tag,
    input logic                  trk_io_done_valid,
    input logic     [IoTagW-1:0] trk_io_done_tag,
    input logic                  mem_io_rdat_valid,
    input io_rdat_t              mem_io_rdat,

    input logic      mem_io_wdb_avail,
    input logic      io_mem_wdb_take,
    input logic      io_mem_wdb_fill_valid,
    input wdb_fill_t io_mem_wdb_fill,
    input logic      mem_io_wdb_fill_ready,

    // internal queues
    input logic wr_b_push_valid,
    input logic wr_b_push_ready,
    input logic rd_r_push_valid,
    input logic rd_r_push_ready
);

  logic [NumIoOps-1:0] issued_q;
  logic [NumIoOps-1:0] ready_q;
  logic [NumIoOps-1:0] go_q;
  logic                req_fire;

  assign req_fire = io_trk_req_valid && trk_io_req_ready;

  // shadow of each operation tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      ready_q  <= '0;
      go_q     <= '0;
    end else begin
      if (req_fire) begin
        issued_q[io_trk_req.tag] <= 1'b1;
      end
      if (trk_io_ready_valid) begin
        ready_q[trk_io_ready_tag] <= 1'b1;
      end
      if (io_trk_go_valid) begin
        go_q[io_trk_go_tag] <= 1'b1;
      end
      if (mem_io_rdat_valid && mem_io_rdat.beat) begin
        issued_q[mem_io_rdat.tag] <= 1'b0;
      end
      if (trk_io_done_valid) begin
        issued_q[trk_io_done_tag] <= 1'b0;
        ready_q[trk_io_done_tag]  <= 1'b0;
        go_q[trk_io_done_tag]     <= 1'b0;
      end
    end
  end

  // axi outputs hold until taken
  b_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_io_bvalid && !io_hn_bready |=> hn_io_bvalid && $stable(
      hn_io_bid
  ) && $stable(
      hn_io_bresp
  ));

  r_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_io_rvalid && !io_hn_rready |=> hn_io_rvalid && $stable(
      hn_io_rid
  ) && $stable(
      hn_io_rdata
  ) && $stable(
      hn_io_rresp
  ) && $stable(
      hn_io_rlast
  ));

  bresp_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_io_bvalid |-> (hn_io_bresp == 2'b00) || (hn_io_bresp == 2'b10));

  rresp_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_io_rvalid |-> (hn_io_rresp == 2'b00) || (hn_io_rresp == 2'b10));

  // tracker handshakes
  req_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_trk_req_valid && !trk_io_req_ready |=> io_trk_req_valid && $stable(
      io_trk_req
  ));

  req_tag_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire |-> !issued_q[io_trk_req.tag] && (io_trk_req.write == io_trk_req.tag[IoTagW-1]));

  go_after_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_trk_go_valid |-> io_trk_go_tag[IoTagW-1] && issued_q[io_trk_go_tag] &&
        ready_q[io_trk_go_tag] && !go_q[io_trk_go_tag]);

  done_after_go_a :
  assert property (@(posedge clk) disable iff (!rst_n) trk_io_done_valid |-> go_q[trk_io_done_tag]);

  rdat_for_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_io_rdat_valid |-> !mem_io_rdat.tag[IoTagW-1] && issued_q[mem_io_rdat.tag]);

  // write data buffer
  take_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) io_mem_wdb_take |-> mem_io_wdb_avail);

  fill_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_mem_wdb_fill_valid && !mem_io_wdb_fill_ready |=> io_mem_wdb_fill_valid && $stable(
      io_mem_wdb_fill
  ));

  // response queues never overflow
  b_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_b_push_valid |-> wr_b_push_ready);

  r_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_r_push_valid |-> rd_r_push_ready);

  // no transfer is taken in the first cycle out of reset
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  first_cycle_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !out_of_reset_q |-> !hn_io_awready && !hn_io_wready && !hn_io_arready && !hn_io_bvalid &&
        !hn_io_rvalid && !io_trk_req_valid);

endmodule

bind lhn_io_bridge lhn_io_bridge_chk u_io_bridge_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .hn_io_awready        (hn_io_awready),
    .hn_io_wready         (hn_io_wready),
    .hn_io_bvalid         (hn_io_bvalid),
    .hn_io_bid            (hn_io_bid),
    .hn_io_bresp          (hn_io_bresp),
    .io_hn_bready         (io_hn_bready),
    .hn_io_arready        (hn_io_arready),
    .hn_io_rvalid         (hn_io_rvalid),
    .hn_io_rid            (hn_io_rid),
    .hn_io_rdata          (hn_io_rdata),
    .hn_io_rresp          (hn_io_rresp),
    .hn_io_rlast          (hn_io_rlast),
    .io_hn_rready         (io_hn_rready),
    .io_trk_req_valid     (io_trk_req_valid),
    .io_trk_req           (io_trk_req),
    .trk_io_req_ready     (trk_io_req_ready),
    .trk_io_ready_valid   (trk_io_ready_valid),
    .trk_io_ready_tag     (trk_io_ready_tag),
    .io_trk_go_valid      (io_trk_go_valid),
    .io_trk_go_tag        (io_trk_go_tag),
    .trk_io_done_valid    (trk_io_done_valid),
    .trk_io_done_tag      (trk_io_done_tag),
    .mem_io_rdat_valid    (mem_io_rdat_valid),
    .mem_io_rdat          (mem_io_rdat),
    .mem_io_wdb_avail     (mem_io_wdb_avail),
    .io_mem_wdb_take      (io_mem_wdb_take),
    .io_mem_wdb_fill_valid(io_mem_wdb_fill_valid),
    .io_mem_wdb_fill      (io_mem_wdb_fill),
    .mem_io_wdb_fill_ready(mem_io_wdb_fill_ready),
    .wr_b_push_valid      (u_io_wr.b_push_valid),
    .wr_b_push_ready      (u_io_wr.b_push_ready),
    .rd_r_push_valid      (u_io_rd.rd_valid_q),
    .rd_r_push_ready      (u_io_rd.r_push_ready)
);
