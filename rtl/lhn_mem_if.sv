module lhn_mem_if
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // directory pipeline
    input  logic                          dir_mem_rd_valid_d6,
    input  mem_rd_disp_t                  dir_mem_rd_d6,
    input  logic                          dir_mem_wdb_take_d6,
    input  cls_e                          dir_mem_wdb_take_cls_d6,
    output logic         [NumClasses-1:0] mem_dir_wdb_avail,
    output logic         [      WdbW-1:0] mem_dir_wdb_slot,

    // response collection
    input logic      rsp_mem_wdb_valid,
    input wdb_fill_t rsp_mem_wdb_fill,

    // i/o bridge
    output logic                 mem_io_wdb_avail,
    output logic      [WdbW-1:0] mem_io_wdb_slot,
    input  logic                 io_mem_wdb_take,
    input  logic                 io_mem_wdb_fill_valid,
    input  wdb_fill_t            io_mem_wdb_fill,
    output logic                 mem_io_wdb_fill_ready,
    output logic                 mem_io_rdat_valid,
    output io_rdat_t             mem_io_rdat,

    // atomic unit
    input  logic                  amo_mem_wdb_fill_valid,
    input  wdb_fill_t             amo_mem_wdb_fill,
    output logic                  mem_amo_rdat_valid,
    output logic      [ TrkW-1:0] mem_amo_rdat_trk,
    output logic                  mem_amo_rdat_beat,
    output logic      [BeatW-1:0] mem_amo_rdat_data,

    // trackers
    input  logic                    trk_mem_rd_valid,
    input  mem_rd_disp_t            trk_mem_rd,
    output logic                    mem_trk_rd_ready,
    input  logic                    trk_mem_wr_valid,
    input  mem_wr_req_t             trk_mem_wr_req,
    output logic                    mem_trk_wr_ready,
    output logic                    mem_trk_sent_valid,
    output logic         [TrkW-1:0] mem_trk_sent_trk,
    input  logic                    trk_mem_fetch_valid,
    input  mem_fetch_t              trk_mem_fetch,
    output logic                    mem_trk_fetch_ready,

    // data out
    output logic      mem_out_dat_valid,
    output dat_flit_t mem_out_dat_flit,
    input  logic      out_mem_dat_ready,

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
    output logic              hn_mem_bready,

    // read address
    output logic                hn_mem_arvalid,
    output logic [  MemIdW-1:0] hn_mem_arid,
    output logic [AxiAddrW-1:0] hn_mem_araddr,
    output logic [         7:0] hn_mem_arlen,
    output logic [         2:0] hn_mem_arsize,
    output logic [         1:0] hn_mem_arburst,
    input  logic                mem_hn_arready,

    // read data
    input  logic                mem_hn_rvalid,
    input  logic [  MemIdW-1:0] mem_hn_rid,
    input  logic [AxiDataW-1:0] mem_hn_rdata,
    input  logic [         1:0] mem_hn_rresp,
    input  logic                mem_hn_rlast,
    output logic                hn_mem_rready
);

  logic     [   LaW-1:0] rd_wr_hazard_line;
  logic                  wr_rd_hazard_hit;
  logic     [  WdbW-1:0] wr_rd_hazard_slot;
  logic                  wr_rd_bresp_valid;
  logic     [  WdbW-1:0] wr_rd_bresp_slot;
  logic                  wr_rd_fetch_valid;
  rd_dest_e              wr_rd_fetch_dest;
  logic     [  TrkW-1:0] wr_rd_fetch_trk;
  logic     [IoTagW-1:0] wr_rd_fetch_io_tag;
  logic                  wr_rd_fetch_beat;
  logic     [ BeatW-1:0] wr_rd_fetch_data;

  lhn_mem_rd u_mem_rd (
      .clk                (clk),
      .rst_n              (rst_n),
      .dir_mem_rd_valid_d6(dir_mem_rd_valid_d6),
      .dir_mem_rd_d6      (dir_mem_rd_d6),
      .trk_mem_rd_valid   (trk_mem_rd_valid),
      .trk_mem_rd         (trk_mem_rd),
      .mem_trk_rd_ready   (mem_trk_rd_ready),
      .mem_out_dat_valid  (mem_out_dat_valid),
      .mem_out_dat_flit   (mem_out_dat_flit),
      .out_mem_dat_ready  (out_mem_dat_ready),
      .mem_trk_sent_valid (mem_trk_sent_valid),
      .mem_trk_sent_trk   (mem_trk_sent_trk),
      .mem_amo_rdat_valid (mem_amo_rdat_valid),
      .mem_amo_rdat_trk   (mem_amo_rdat_trk),
      .mem_amo_rdat_beat  (mem_amo_rdat_beat),
      .mem_amo_rdat_data  (mem_amo_rdat_data),
      .mem_io_rdat_valid  (mem_io_rdat_valid),
      .mem_io_rdat        (mem_io_rdat),
      .wr_rd_fetch_valid  (wr_rd_fetch_valid),
      .wr_rd_fetch_dest   (wr_rd_fetch_dest),
      .wr_rd_fetch_trk    (wr_rd_fetch_trk),
      .wr_rd_fetch_io_tag (wr_rd_fetch_io_tag),
      .wr_rd_fetch_beat   (wr_rd_fetch_beat),
      .wr_rd_fetch_data   (wr_rd_fetch_data),
      .rd_wr_hazard_line  (rd_wr_hazard_line),
      .wr_rd_hazard_hit   (wr_rd_hazard_hit),
      .wr_rd_hazard_slot  (wr_rd_hazard_slot),
      .wr_rd_bresp_valid  (wr_rd_bresp_valid),
      .wr_rd_bresp_slot   (wr_rd_bresp_slot),
      .hn_mem_arvalid     (hn_mem_arvalid),
      .hn_mem_arid        (hn_mem_arid),
      .hn_mem_araddr      (hn_mem_araddr),
      .hn_mem_arlen       (hn_mem_arlen),
      .hn_mem_arsize      (hn_mem_arsize),
      .hn_mem_arburst     (hn_mem_arburst),
      .mem_hn_arready     (mem_hn_arready),
      .mem_hn_rvalid      (mem_hn_rvalid),
      .mem_hn_rid         (mem_hn_rid),
      .mem_hn_rdata       (mem_hn_rdata),
      .mem_hn_rresp       (mem_hn_rresp),
      .mem_hn_rlast       (mem_hn_rlast),
      .hn_mem_rready      (hn_mem_rready)
  );

  lhn_mem_wr u_mem_wr (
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

endmodule
