module lhn_mem_wr
  import lhn_pkg::*;
#(
    parameter int unsigned Lines = NumWdb
) (
    input logic clk,
    input logic rst_n,

    // line offer to the directory pipeline
    input  logic                  dir_mem_wdb_take_d6,
    input  cls_e                  dir_mem_wdb_take_cls_d6,
    output logic [NumClasses-1:0] mem_dir_wdb_avail,
    output logic [      WdbW-1:0] mem_dir_wdb_slot,

    // line offer to the i/o bridge
    output logic            mem_io_wdb_avail,
    output logic [WdbW-1:0] mem_io_wdb_slot,
    input  logic            io_mem_wdb_take,

    // buffer fills
    input  logic      rsp_mem_wdb_valid,
    input  wdb_fill_t rsp_mem_wdb_fill,
    input  logic      io_mem_wdb_fill_valid,
    input  wdb_fill_t io_mem_wdb_fill,
    output logic      mem_io_wdb_fill_ready,
    input  logic      amo_mem_wdb_fill_valid,
    input  wdb_fill_t amo_mem_wdb_fill,

    // write or discard from a tracker
    input  logic        trk_mem_wr_valid,
    input  mem_wr_req_t trk_mem_wr_req,
    output logic        mem_trk_wr_ready,

    // line fetch from a tracker
    input  logic       trk_mem_fetch_valid,
    input  mem_fetch_t trk_mem_fetch,
    output logic       mem_trk_fetch_ready,

    // fetched beats, to the read side
    output logic                  wr_rd_fetch_valid,
    output rd_dest_e              wr_rd_fetch_dest,
    output logic     [  TrkW-1:0] wr_rd_fetch_trk,
    output logic     [IoTagW-1:0] wr_rd_fetch_io_tag,
    output logic                  wr_rd_fetch_beat,
    output logic     [ BeatW-1:0] wr_rd_fetch_data,

    // hazard lookup for reads
    input  logic [ LaW-1:0] rd_wr_hazard_line,
    output logic            wr_rd_hazard_hit,
    output logic [WdbW-1:0] wr_rd_hazard_slot,
    output logic            wr_rd_bresp_valid,
    output logic [WdbW-1:0] wr_rd_bresp_slot,

    // write address
    output logic                hn_mem_awvalid,
    output logic [  MemIdW-1:0] hn_mem_awid,
    output logic [AxiAddrW-1:0] hn_mem_awaddr,
    output logic [         7:0] hn_mem_awlen,
    output logic [         2:0] hn_mem_awsize,
    output logic [         1:0] hn_mem_awburst,
    input  logic                mem_hn_awready,

    // write data
    output logic                hn_mem_wvalid,
    output logic [AxiDataW-1:0] hn_mem_wdata,
    output logic [AxiStrbW-1:0] hn_mem_wstrb,
    output logic                hn_mem_wlast,
    input  logic                mem_hn_wready,

    // write response
    input  logic              mem_hn_bvalid,
    input  logic [MemIdW-1:0] mem_hn_bid,
    input  logic [       1:0] mem_hn_bresp,
    output logic              hn_mem_bready
);

  // a power of two from 4 to the slot field's range
  if ((Lines < 4) || (Lines > NumWdb) || ((Lines & (Lines - 1)) != 0)) begin : g_bad_lines
    $fatal(1, "lhn_mem_wr: Lines must be a power of two from 4 to NumWdb");
  end

  logic             order_alloc_bresp_valid;
  logic [ WdbW-1:0] order_alloc_bresp_slot;
  logic             order_alloc_discard_valid;
  logic [ WdbW-1:0] order_alloc_discard_slot;
  logic             buf_alloc_release_valid;
  logic [ WdbW-1:0] buf_alloc_release_slot;
  logic [Lines-1:0] alloc_buf_take_mask;
  logic             order_buf_valid;
  logic [ WdbW-1:0] order_buf_slot;
  logic             buf_order_ready;

  // line offers and class shares
  lhn_mem_wr_alloc #(
      .Lines(Lines)
  ) u_alloc (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .dir_mem_wdb_take_d6      (dir_mem_wdb_take_d6),
      .dir_mem_wdb_take_cls_d6  (dir_mem_wdb_take_cls_d6),
      .mem_dir_wdb_avail        (mem_dir_wdb_avail),
      .mem_dir_wdb_slot         (mem_dir_wdb_slot),
      .mem_io_wdb_avail         (mem_io_wdb_avail),
      .mem_io_wdb_slot          (mem_io_wdb_slot),
      .io_mem_wdb_take          (io_mem_wdb_take),
      .order_alloc_bresp_valid  (order_alloc_bresp_valid),
      .order_alloc_bresp_slot   (order_alloc_bresp_slot),
      .order_alloc_discard_valid(order_alloc_discard_valid),
      .order_alloc_discard_slot (order_alloc_discard_slot),
      .buf_alloc_release_valid  (buf_alloc_release_valid),
      .buf_alloc_release_slot   (buf_alloc_release_slot),
      .alloc_buf_take_mask      (alloc_buf_take_mask)
  );

  // write order per line and the write address channel
  lhn_mem_wr_order #(
      .Lines(Lines)
  ) u_order (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .trk_mem_wr_valid         (trk_mem_wr_valid),
      .trk_mem_wr_req           (trk_mem_wr_req),
      .mem_trk_wr_ready         (mem_trk_wr_ready),
      .rd_wr_hazard_line        (rd_wr_hazard_line),
      .wr_rd_hazard_hit         (wr_rd_hazard_hit),
      .wr_rd_hazard_slot        (wr_rd_hazard_slot),
      .wr_rd_bresp_valid        (wr_rd_bresp_valid),
      .wr_rd_bresp_slot         (wr_rd_bresp_slot),
      .hn_mem_awvalid           (hn_mem_awvalid),
      .hn_mem_awid              (hn_mem_awid),
      .hn_mem_awaddr            (hn_mem_awaddr),
      .hn_mem_awlen             (hn_mem_awlen),
      .hn_mem_awsize            (hn_mem_awsize),
      .hn_mem_awburst           (hn_mem_awburst),
      .mem_hn_awready           (mem_hn_awready),
      .mem_hn_bvalid            (mem_hn_bvalid),
      .mem_hn_bid               (mem_hn_bid),
      .mem_hn_bresp             (mem_hn_bresp),
      .hn_mem_bready            (hn_mem_bready),
      .order_alloc_bresp_valid  (order_alloc_bresp_valid),
      .order_alloc_bresp_slot   (order_alloc_bresp_slot),
      .order_alloc_discard_valid(order_alloc_discard_valid),
      .order_alloc_discard_slot (order_alloc_discard_slot),
      .order_buf_valid          (order_buf_valid),
      .order_buf_slot           (order_buf_slot),
      .buf_order_ready          (buf_order_ready)
  );

  // buffer, fetches and the write data channel
  lhn_mem_wr_buf #(
      .Lines(Lines)
  ) u_buf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rsp_mem_wdb_valid      (rsp_mem_wdb_valid),
      .rsp_mem_wdb_fill       (rsp_mem_wdb_fill),
      .io_mem_wdb_fill_valid  (io_mem_wdb_fill_valid),
      .io_mem_wdb_fill        (io_mem_wdb_fill),
      .mem_io_wdb_fill_ready  (mem_io_wdb_fill_ready),
      .amo_mem_wdb_fill_valid (amo_mem_wdb_fill_valid),
      .amo_mem_wdb_fill       (amo_mem_wdb_fill),
      .alloc_buf_take_mask    (alloc_buf_take_mask),
      .trk_mem_fetch_valid    (trk_mem_fetch_valid),
      .trk_mem_fetch          (trk_mem_fetch),
      .mem_trk_fetch_ready    (mem_trk_fetch_ready),
      .wr_rd_fetch_valid      (wr_rd_fetch_valid),
      .wr_rd_fetch_dest       (wr_rd_fetch_dest),
      .wr_rd_fetch_trk        (wr_rd_fetch_trk),
      .wr_rd_fetch_io_tag     (wr_rd_fetch_io_tag),
      .wr_rd_fetch_beat       (wr_rd_fetch_beat),
      .wr_rd_fetch_data       (wr_rd_fetch_data),
      .buf_alloc_release_valid(buf_alloc_release_valid),
      .buf_alloc_release_slot (buf_alloc_release_slot),
      .order_buf_valid        (order_buf_valid),
      .order_buf_slot         (order_buf_slot),
      .buf_order_ready        (buf_order_ready),
      .hn_mem_wvalid          (hn_mem_wvalid),
      .hn_mem_wdata           (hn_mem_wdata),
      .hn_mem_wstrb           (hn_mem_wstrb),
      .hn_mem_wlast           (hn_mem_wlast),
      .mem_hn_wready          (mem_hn_wready)
  );

endmodule
