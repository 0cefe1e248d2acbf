module lhn_mem_wr_fv
  import lhn_pkg::*;
#(
    parameter int unsigned Lines = NumWdb,
    parameter bit CheckAw = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     dir_mem_wdb_take_d6,
    input cls_e                     dir_mem_wdb_take_cls_d6,
    input logic                     io_mem_wdb_take,
    input logic                     rsp_mem_wdb_valid,
    input wdb_fill_t                rsp_mem_wdb_fill,
    input logic                     io_mem_wdb_fill_valid,
    input wdb_fill_t                io_mem_wdb_fill,
    input logic                     amo_mem_wdb_fill_valid,
    input wdb_fill_t                amo_mem_wdb_fill,
    input logic                     trk_mem_wr_valid,
    input mem_wr_req_t              trk_mem_wr_req,
    input logic                     trk_mem_fetch_valid,
    input mem_fetch_t               trk_mem_fetch,
    input logic        [   LaW-1:0] rd_wr_hazard_line,
    input logic                     mem_hn_awready,
    input logic                     mem_hn_wready,
    input logic                     mem_hn_bvalid,
    input logic        [MemIdW-1:0] mem_hn_bid,
    input logic        [       1:0] mem_hn_bresp
);

  logic     [NumClasses-1:0] mem_dir_wdb_avail;
  logic     [      WdbW-1:0] mem_dir_wdb_slot;
  logic                      mem_io_wdb_avail;
  logic     [      WdbW-1:0] mem_io_wdb_slot;
  logic                      mem_io_wdb_fill_ready;
  logic                      mem_trk_wr_ready;
  logic                      mem_trk_fetch_ready;
  logic                      wr_rd_fetch_valid;
  rd_dest_e                  wr_rd_fetch_dest;
  logic     [      TrkW-1:0] wr_rd_fetch_trk;
  logic     [    IoTagW-1:0] wr_rd_fetch_io_tag;
  logic                      wr_rd_fetch_beat;
  logic     [     BeatW-1:0] wr_rd_fetch_data;
  logic                      wr_rd_hazard_hit;
  logic     [      WdbW-1:0] wr_rd_hazard_slot;
  logic                      wr_rd_bresp_valid;
  logic     [      WdbW-1:0] wr_rd_bresp_slot;
  logic                      hn_mem_awvalid;
  logic     [    MemIdW-1:0] hn_mem_awid;
  logic     [  AxiAddrW-1:0] hn_mem_awaddr;
  logic     [           7:0] hn_mem_awlen;
  logic     [           2:0] hn_mem_awsize;
  logic     [           1:0] hn_mem_awburst;
  logic                      hn_mem_wvalid;
  logic     [  AxiDataW-1:0] hn_mem_wdata;
  logic     [  AxiStrbW-1:0] hn_mem_wstrb;
  logic                      hn_mem_wlast;
  logic                      hn_mem_bready;

  lhn_mem_wr #(
      .Lines(Lines)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dir_mem_wdb_take_d6    (dir_mem_wdb_take_d6),
      .dir_mem_wdb_take_cls_d6(dir_mem_wdb_take_cls_d6),
      .mem_dir_wdb_avail      (mem_dir_wdb_avail),
      .mem_dir_wdb_slot       (mem_dir_wdb_slot),
      .mem_io_wdb_avail       (mem_io_wdb_avail),
      .mem_io_wdb_slot        (mem_io_wdb_slot),
      .io_mem_wdb_take        (io_mem_wdb_take),
      .rsp_mem_wdb_valid      (rsp_mem_wdb_valid),
      .rsp_mem_wdb_fill       (rsp_mem_wdb_fill),
      .io_mem_wdb_fill_valid  (io_mem_wdb_fill_valid),
      .io_mem_wdb_fill        (io_mem_wdb_fill),
      .mem_io_wdb_fill_ready  (mem_io_wdb_fill_ready),
      .amo_mem_wdb_fill_valid (amo_mem_wdb_fill_valid),
      .amo_mem_wdb_fill       (amo_mem_wdb_fill),
      .trk_mem_wr_valid       (trk_mem_wr_valid),
      .trk_mem_wr_req         (trk_mem_wr_req),
      .mem_trk_wr_ready       (mem_trk_wr_ready),
      .trk_mem_fetch_valid    (trk_mem_fetch_valid),
      .trk_mem_fetch          (trk_mem_fetch),
      .mem_trk_fetch_ready    (mem_trk_fetch_ready),
      .wr_rd_fetch_valid      (wr_rd_fetch_valid),
      .wr_rd_fetch_dest       (wr_rd_fetch_dest),
      .wr_rd_fetch_trk        (wr_rd_fetch_trk),
      .wr_rd_fetch_io_tag     (wr_rd_fetch_io_tag),
      .wr_rd_fetch_beat       (wr_rd_fetch_beat),
      .wr_rd_fetch_data       (wr_rd_fetch_data),
      .rd_wr_hazard_line      (rd_wr_hazard_line),
      .wr_rd_hazard_hit       (wr_rd_hazard_hit),
      .wr_rd_hazard_slot      (wr_rd_hazard_slot),
      .wr_rd_bresp_valid      (wr_rd_bresp_valid),
      .wr_rd_bresp_slot       (wr_rd_bresp_slot),
      .hn_mem_awvalid         (hn_mem_awvalid),
      .hn_mem_awid            (hn_mem_awid),
      .hn_mem_awaddr          (hn_mem_awaddr),
      .hn_mem_awlen           (hn_mem_awlen),
      .hn_mem_awsize          (hn_mem_awsize),
      .hn_mem_awburst         (hn_mem_awburst),
      .mem_hn_awready         (mem_hn_awready),
      .hn_mem_wvalid          (hn_mem_wvalid),
      .hn_mem_wdata           (hn_mem_wdata),
      .hn_mem_wstrb           (hn_mem_wstrb),
      .hn_mem_wlast           (hn_mem_wlast),
      .mem_hn_wready          (mem_hn_wready),
      .mem_hn_bvalid          (mem_hn_bvalid),
      .mem_hn_bid             (mem_hn_bid),
      .mem_hn_bresp           (mem_hn_bresp),
      .hn_mem_bready          (hn_mem_bready)
  );

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // each line of the buffer as its users see it
  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_TAKEN = 2'd1,
    SLOT_LIVE  = 2'd2
  } slot_state_e;

  slot_state_e [     Lines-1:0] slot_state_q;
  logic        [     Lines-1:0] slot_aw_sent_q;
  logic        [     Lines-1:0] slot_fetching_q;
  logic        [NumClasses-1:0] offer_cls_q;
  logic        [      WdbW-1:0] offer_slot_q;
  logic                         dir_take_q;
  logic                         wr_fire;
  logic                         aw_fire;
  logic                         b_fire;
  logic                         fetch_fire;

  assign wr_fire = trk_mem_wr_valid && mem_trk_wr_ready;
  assign aw_fire = hn_mem_awvalid && mem_hn_awready;
  assign b_fire = mem_hn_bvalid && hn_mem_bready;
  assign fetch_fire = trk_mem_fetch_valid && mem_trk_fetch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q <= {Lines{SLOT_FREE}};
      slot_aw_sent_q <= '0;
      slot_fetching_q <= '0;
      offer_cls_q <= '0;
      offer_slot_q <= '0;
      dir_take_q <= 1'b0;
    end else begin
      offer_cls_q  <= mem_dir_wdb_avail;
      offer_slot_q <= mem_dir_wdb_slot;
      dir_take_q   <= dir_mem_wdb_take_d6;
      if (dir_mem_wdb_take_d6) begin
        slot_state_q[offer_slot_q] <= SLOT_TAKEN;
      end
      if (io_mem_wdb_take) begin
        slot_state_q[mem_io_wdb_slot] <= SLOT_TAKEN;
      end
      if (fetch_fire && trk_mem_fetch.release_slot) begin
        slot_fetching_q[trk_mem_fetch.slot] <= 1'b1;
      end
      if (u_dut.buf_alloc_release_valid) begin
        slot_state_q[u_dut.buf_alloc_release_slot] <= SLOT_FREE;
        slot_fetching_q[u_dut.buf_alloc_release_slot] <= 1'b0;
      end
      if (wr_fire) begin
        slot_state_q[trk_mem_wr_req.slot] <= trk_mem_wr_req.write ? SLOT_LIVE : SLOT_FREE;
      end
      if (aw_fire) begin
        slot_aw_sent_q[WdbW'(hn_mem_awid)] <= 1'b1;
      end
      if (b_fire) begin
        slot_state_q[WdbW'(mem_hn_bid)]   <= SLOT_FREE;
        slot_aw_sent_q[WdbW'(mem_hn_bid)] <= 1'b0;
      end
    end
  end

  // Line addresses differ in their two low bits only, which keeps write-after-write chains likely.
  // Users take only what is offered and hand back only what they hold, a line being fetched
  // for release is left alone, and memory answers only a write whose address it has.
  always_comb begin
    if (rst_n) begin
      assume ((32'(trk_mem_wr_req.slot) < Lines) && (32'(trk_mem_fetch.slot) < Lines));
      assume (!io_mem_wdb_take || mem_io_wdb_avail);
      assume (!dir_mem_wdb_take_d6 ||
              ((offer_cls_q & (NumClasses'(1) << dir_mem_wdb_take_cls_d6)) != '0));
      assume (!(dir_mem_wdb_take_d6 && dir_take_q));
      assume (!trk_mem_wr_valid || ((slot_state_q[trk_mem_wr_req.slot] == SLOT_TAKEN) &&
                                    !slot_fetching_q[trk_mem_wr_req.slot]));
      assume (!trk_mem_fetch_valid || ((slot_state_q[trk_mem_fetch.slot] == SLOT_TAKEN) &&
                                       !slot_fetching_q[trk_mem_fetch.slot]));
      assume (!(trk_mem_wr_valid && trk_mem_fetch_valid &&
                (trk_mem_wr_req.slot == trk_mem_fetch.slot)));
      assume ((trk_mem_wr_req.line >> 2) == '0);
      assume ((rd_wr_hazard_line >> 2) == '0);
      assume (!mem_hn_bvalid || ((mem_hn_bid < MemIdW'(Lines)) &&
                                 slot_aw_sent_q[WdbW'(mem_hn_bid)]));
    end
  end

  always_comb begin
    if (rst_n) begin
      // offers name free lines of the buffer, never the same one
      if (mem_dir_wdb_avail != '0) begin
        assert ((32'(mem_dir_wdb_slot) < Lines) && (slot_state_q[mem_dir_wdb_slot] == SLOT_FREE));
      end
      if (mem_io_wdb_avail) begin
        assert ((32'(mem_io_wdb_slot) < Lines) && (slot_state_q[mem_io_wdb_slot] == SLOT_FREE));
      end
      if (mem_io_wdb_avail && (mem_dir_wdb_avail != '0)) begin
        assert (mem_io_wdb_slot != mem_dir_wdb_slot);
      end

      // offers held in the allocator for the next cycles
      if (u_dut.u_alloc.io_valid_q) begin
        assert ((32'(u_dut.u_alloc.io_slot_q) < Lines) && u_dut.u_alloc.free_q[u_dut.u_alloc.io_slot_q]);
      end
      if (u_dut.u_alloc.offer_valid_q) begin
        assert ((32'(u_dut.u_alloc.offer_slot_q) < Lines) &&
                u_dut.u_alloc.free_q[u_dut.u_alloc.offer_slot_q]);
      end
      if (u_dut.u_alloc.io_valid_q && u_dut.u_alloc.offer_valid_q) begin
        assert (u_dut.u_alloc.io_slot_q != u_dut.u_alloc.offer_slot_q);
      end
      assert (u_dut.u_alloc.offer_prev_q == offer_slot_q);
      if (offer_cls_q != '0) begin
        assert ((32'(offer_slot_q) < Lines) && u_dut.u_alloc.free_q[offer_slot_q]);
        assert (!u_dut.u_alloc.io_valid_q || (u_dut.u_alloc.io_slot_q != offer_slot_q));
        assert (!u_dut.u_alloc.offer_valid_q || (u_dut.u_alloc.offer_slot_q != offer_slot_q));
      end

      // no line lost or held twice
      for (int s = 0; s < Lines; s++) begin
        assert (u_dut.u_alloc.free_q[s] == (slot_state_q[s] == SLOT_FREE));
      end

      // one write address for each live line
      if (CheckAw && hn_mem_awvalid) begin
        assert ((hn_mem_awid < MemIdW'(Lines)) && (slot_state_q[WdbW'(hn_mem_awid)] == SLOT_LIVE) &&
                !slot_aw_sent_q[WdbW'(hn_mem_awid)]);
      end
    end
  end

endmodule
