logic                          clk;
logic                          rst_n;
logic                          dir_mem_rd_valid_d6;
mem_rd_disp_t                  dir_mem_rd_d6;
logic                          dir_mem_wdb_take_d6;
cls_e                          dir_mem_wdb_take_cls_d6;
logic         [NumClasses-1:0] mem_dir_wdb_avail;
logic         [      WdbW-1:0] mem_dir_wdb_slot;
logic                          rsp_mem_wdb_valid;
wdb_fill_t                     rsp_mem_wdb_fill;
logic                          trk_mem_rd_valid;
mem_rd_disp_t                  trk_mem_rd;
logic                          mem_trk_rd_ready;
logic                          trk_mem_wr_valid;
mem_wr_req_t                   trk_mem_wr_req;
logic                          mem_trk_wr_ready;
logic                          mem_trk_sent_valid;
logic         [      TrkW-1:0] mem_trk_sent_trk;
logic                          mem_out_dat_valid;
dat_flit_t                     mem_out_dat_flit;
logic                          out_mem_dat_ready;
logic                          hn_mem_awvalid;
logic         [    MemIdW-1:0] hn_mem_awid;
logic         [  AxiAddrW-1:0] hn_mem_awaddr;
logic         [           7:0] hn_mem_awlen;
logic         [           2:0] hn_mem_awsize;
logic         [           1:0] hn_mem_awburst;
logic                          mem_hn_awready;
logic                          hn_mem_wvalid;
logic         [  AxiDataW-1:0] hn_mem_wdata;
logic         [  AxiStrbW-1:0] hn_mem_wstrb;
logic                          hn_mem_wlast;
logic                          mem_hn_wready;
logic                          mem_hn_bvalid;
logic         [    MemIdW-1:0] mem_hn_bid;
logic         [           1:0] mem_hn_bresp;
logic                          hn_mem_bready;
logic                          hn_mem_arvalid;
logic         [    MemIdW-1:0] hn_mem_arid;
logic         [  AxiAddrW-1:0] hn_mem_araddr;
logic         [           7:0] hn_mem_arlen;
logic         [           2:0] hn_mem_arsize;
logic         [           1:0] hn_mem_arburst;
logic                          mem_hn_arready;
logic                          mem_hn_rvalid;
logic         [    MemIdW-1:0] mem_hn_rid;
logic         [  AxiDataW-1:0] mem_hn_rdata;
logic         [           1:0] mem_hn_rresp;
logic                          mem_hn_rlast;
logic                          hn_mem_rready;
logic                          mem_io_wdb_avail;
logic         [      WdbW-1:0] mem_io_wdb_slot;
logic                          io_mem_wdb_take;
logic                          io_mem_wdb_fill_valid;
wdb_fill_t                     io_mem_wdb_fill;
logic                          mem_io_wdb_fill_ready;
logic                          mem_io_rdat_valid;
io_rdat_t                      mem_io_rdat;
logic                          amo_mem_wdb_fill_valid;
wdb_fill_t                     amo_mem_wdb_fill;
logic                          mem_amo_rdat_valid;
logic         [      TrkW-1:0] mem_amo_rdat_trk;
logic                          mem_amo_rdat_beat;
logic         [     BeatW-1:0] mem_amo_rdat_data;
logic                          trk_mem_fetch_valid;
mem_fetch_t                    trk_mem_fetch;
logic                          mem_trk_fetch_ready;
int unsigned                   mem_ready_pct;
int unsigned                   mem_lat_min;
int unsigned                   mem_lat_max;
bit                            mem_interleave;
longint                        cycle;

initial begin
  clk = 1'b0;
  forever #1 clk = !clk;
end

always @(posedge clk) begin
  cycle <= cycle + 1;
end

lhn_mem_if u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dir_mem_rd_valid_d6    (dir_mem_rd_valid_d6),
    .dir_mem_rd_d6          (dir_mem_rd_d6),
    .dir_mem_wdb_take_d6    (dir_mem_wdb_take_d6),
    .dir_mem_wdb_take_cls_d6(dir_mem_wdb_take_cls_d6),
    .mem_dir_wdb_avail      (mem_dir_wdb_avail),
    .mem_io_wdb_avail       (mem_io_wdb_avail),
    .mem_io_wdb_slot        (mem_io_wdb_slot),
    .io_mem_wdb_take        (io_mem_wdb_take),
    .io_mem_wdb_fill_valid  (io_mem_wdb_fill_valid),
    .io_mem_wdb_fill        (io_mem_wdb_fill),
    .mem_io_wdb_fill_ready  (mem_io_wdb_fill_ready),
    .mem_io_rdat_valid      (mem_io_rdat_valid),
    .mem_io_rdat            (mem_io_rdat),
    .amo_mem_wdb_fill_valid (amo_mem_wdb_fill_valid),
    .amo_mem_wdb_fill       (amo_mem_wdb_fill),
    .mem_amo_rdat_valid     (mem_amo_rdat_valid),
    .mem_amo_rdat_trk       (mem_amo_rdat_trk),
    .mem_amo_rdat_beat      (mem_amo_rdat_beat),
    .mem_amo_rdat_data      (mem_amo_rdat_data),
    .trk_mem_fetch_valid    (trk_mem_fetch_valid),
    .trk_mem_fetch          (trk_mem_fetch),
    .mem_trk_fetch_ready    (mem_trk_fetch_ready),
    .mem_dir_wdb_slot       (mem_dir_wdb_slot),
    .rsp_mem_wdb_valid      (rsp_mem_wdb_valid),
    .rsp_mem_wdb_fill       (rsp_mem_wdb_fill),
    .trk_mem_rd_valid       (trk_mem_rd_valid),
    .trk_mem_rd             (trk_mem_rd),
    .mem_trk_rd_ready       (mem_trk_rd_ready),
    .trk_mem_wr_valid       (trk_mem_wr_valid),
    .trk_mem_wr_req         (trk_mem_wr_req),
    .mem_trk_wr_ready       (mem_trk_wr_ready),
    .mem_trk_sent_valid     (mem_trk_sent_valid),
    .mem_trk_sent_trk       (mem_trk_sent_trk),
    .mem_out_dat_valid      (mem_out_dat_valid),
    .mem_out_dat_flit       (mem_out_dat_flit),
    .out_mem_dat_ready      (out_mem_dat_ready),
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
    .hn_mem_bready          (hn_mem_bready),
    .hn_mem_arvalid         (hn_mem_arvalid),
    .hn_mem_arid            (hn_mem_arid),
    .hn_mem_araddr          (hn_mem_araddr),
    .hn_mem_arlen           (hn_mem_arlen),
    .hn_mem_arsize          (hn_mem_arsize),
    .hn_mem_arburst         (hn_mem_arburst),
    .mem_hn_arready         (mem_hn_arready),
    .mem_hn_rvalid          (mem_hn_rvalid),
    .mem_hn_rid             (mem_hn_rid),
    .mem_hn_rdata           (mem_hn_rdata),
    .mem_hn_rresp           (mem_hn_rresp),
    .mem_hn_rlast           (mem_hn_rlast),
    .hn_mem_rready          (hn_mem_rready)
);

mem_axi_model u_mem (
    .clk           (clk),
    .rst_n         (rst_n),
    .ready_pct     (mem_ready_pct),
    .lat_min       (mem_lat_min),
    .lat_max       (mem_lat_max),
    .interleave    (mem_interleave),
    .hn_mem_awvalid(hn_mem_awvalid),
    .hn_mem_awid   (hn_mem_awid),
    .hn_mem_awaddr (hn_mem_awaddr),
    .hn_mem_awlen  (hn_mem_awlen),
    .hn_mem_awsize (hn_mem_awsize),
    .hn_mem_awburst(hn_mem_awburst),
    .mem_hn_awready(mem_hn_awready),
    .hn_mem_wvalid (hn_mem_wvalid),
    .hn_mem_wdata  (hn_mem_wdata),
    .hn_mem_wstrb  (hn_mem_wstrb),
    .hn_mem_wlast  (hn_mem_wlast),
    .mem_hn_wready (mem_hn_wready),
    .mem_hn_bvalid (mem_hn_bvalid),
    .mem_hn_bid    (mem_hn_bid),
    .mem_hn_bresp  (mem_hn_bresp),
    .hn_mem_bready (hn_mem_bready),
    .hn_mem_arvalid(hn_mem_arvalid),
    .hn_mem_arid   (hn_mem_arid),
    .hn_mem_araddr (hn_mem_araddr),
    .hn_mem_arlen  (hn_mem_arlen),
    .hn_mem_arsize (hn_mem_arsize),
    .hn_mem_arburst(hn_mem_arburst),
    .mem_hn_arready(mem_hn_arready),
    .mem_hn_rvalid (mem_hn_rvalid),
    .mem_hn_rid    (mem_hn_rid),
    .mem_hn_rdata  (mem_hn_rdata),
    .mem_hn_rresp  (mem_hn_rresp),
    .mem_hn_rlast  (mem_hn_rlast),
    .hn_mem_rready (hn_mem_rready)
);
