`include "tb/lhn_tb_slice_probe.sv"
`include "tb/lhn_tb_wdb_race_probe.sv"

// models keep behavioural state updated in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
// rst_n is asynchronous at the slice and sampled on the clock by the models
/* verilator lint_off SYNCASYNCNET */
module tb_top;
  import lhn_pkg::*;
  import lhn_tb_pkg::*;
  import lhn_tb_core_pkg::*;

  // starts low, because a random start at 1 would make the first assignment a falling edge at
  // time 0, which the reference model would sample as a cycle out of reset
  logic                       clk = 1'b0;
  logic                       rst_n;

  // top-level nets, named as the ports of lhn_top
  logic                       mesh_hn_req_valid;
  req_flit_t                  mesh_hn_req_flit;
  logic        [         1:0] hn_mesh_req_credit;
  logic                       hn_mesh_snp_valid;
  snp_flit_t                  hn_mesh_snp_flit;
  logic                       mesh_hn_snp_credit;
  logic                       mesh_hn_rsp_valid;
  rspi_flit_t                 mesh_hn_rsp_flit;
  logic                       hn_mesh_rsp_credit;
  logic                       hn_mesh_rsp_valid;
  rspo_flit_t                 hn_mesh_rsp_flit;
  logic                       mesh_hn_rsp_credit;
  logic                       mesh_hn_dat_valid;
  dat_flit_t                  mesh_hn_dat_flit;
  logic                       hn_mesh_dat_credit;
  logic                       hn_mesh_dat_valid;
  dat_flit_t                  hn_mesh_dat_flit;
  logic                       mesh_hn_dat_credit;
  logic                       hn_mem_awvalid;
  logic        [  MemIdW-1:0] hn_mem_awid;
  logic        [AxiAddrW-1:0] hn_mem_awaddr;
  logic        [         7:0] hn_mem_awlen;
  logic        [         2:0] hn_mem_awsize;
  logic        [         1:0] hn_mem_awburst;
  logic                       mem_hn_awready;
  logic                       hn_mem_wvalid;
  logic        [AxiDataW-1:0] hn_mem_wdata;
  logic        [AxiStrbW-1:0] hn_mem_wstrb;
  logic                       hn_mem_wlast;
  logic                       mem_hn_wready;
  logic                       mem_hn_bvalid;
  logic        [  MemIdW-1:0] mem_hn_bid;
  logic        [         1:0] mem_hn_bresp;
  logic                       hn_mem_bready;
  logic                       hn_mem_arvalid;
  logic        [  MemIdW-1:0] hn_mem_arid;
  logic        [AxiAddrW-1:0] hn_mem_araddr;
  logic        [         7:0] hn_mem_arlen;
  logic        [         2:0] hn_mem_arsize;
  logic        [         1:0] hn_mem_arburst;
  logic                       mem_hn_arready;
  logic                       mem_hn_rvalid;
  logic        [  MemIdW-1:0] mem_hn_rid;
  logic        [AxiDataW-1:0] mem_hn_rdata;
  logic        [         1:0] mem_hn_rresp;
  logic                       mem_hn_rlast;
  logic                       hn_mem_rready;
  logic                       io_hn_awvalid;
  logic        [   IoIdW-1:0] io_hn_awid;
  logic        [AxiAddrW-1:0] io_hn_awaddr;
  logic        [         7:0] io_hn_awlen;
  logic        [         2:0] io_hn_awsize;
  logic        [         1:0] io_hn_awburst;
  logic                       hn_io_awready;
  logic                       io_hn_wvalid;
  logic        [AxiDataW-1:0] io_hn_wdata;
  logic        [AxiStrbW-1:0] io_hn_wstrb;
  logic                       io_hn_wlast;
  logic                       hn_io_wready;
  logic                       hn_io_bvalid;
  logic        [   IoIdW-1:0] hn_io_bid;
  logic        [         1:0] hn_io_bresp;
  logic                       io_hn_bready;
  logic                       io_hn_arvalid;
  logic        [   IoIdW-1:0] io_hn_arid;
  logic        [AxiAddrW-1:0] io_hn_araddr;
  logic        [         7:0] io_hn_arlen;
  logic        [         2:0] io_hn_arsize;
  logic        [         1:0] io_hn_arburst;
  logic                       hn_io_arready;
  logic                       hn_io_rvalid;
  logic        [   IoIdW-1:0] hn_io_rid;
  logic        [AxiDataW-1:0] hn_io_rdata;
  logic        [         1:0] hn_io_rresp;
  logic                       hn_io_rlast;
  logic                       io_hn_rready;
  logic                       apb_hn_psel;
  logic                       apb_hn_penable;
  logic                       apb_hn_pwrite;
  logic        [ApbAddrW-1:0] apb_hn_paddr;
  logic        [ApbDataW-1:0] apb_hn_pwdata;
  logic        [ApbDataW-1:0] hn_apb_prdata;
  logic                       hn_apb_pready;
  logic                       hn_apb_pslverr;
  logic                       hn_irq;

  // The mesh, memory and I/O models read the slice's outputs as taken at the falling edge,
  // where they have settled on every build. Read at the rising edge, they would depend on
  // whether a build updates the slice's flops before or after the models, which a netlist
  // built in blocks can do either way.
  logic        [         1:0] hn_mesh_req_credit_q;
  logic                       hn_mesh_snp_valid_q;
  snp_flit_t                  hn_mesh_snp_flit_q;
  logic                       hn_mesh_rsp_credit_q;
  logic                       hn_mesh_rsp_valid_q;
  rspo_flit_t                 hn_mesh_rsp_flit_q;
  logic                       hn_mesh_dat_credit_q;
  logic                       hn_mesh_dat_valid_q;
  dat_flit_t                  hn_mesh_dat_flit_q;
  logic                       hn_mem_awvalid_q;
  logic        [  MemIdW-1:0] hn_mem_awid_q;
  logic        [AxiAddrW-1:0] hn_mem_awaddr_q;
  logic        [         7:0] hn_mem_awlen_q;
  logic        [         2:0] hn_mem_awsize_q;
  logic        [         1:0] hn_mem_awburst_q;
  logic                       hn_mem_wvalid_q;
  logic        [AxiDataW-1:0] hn_mem_wdata_q;
  logic        [AxiStrbW-1:0] hn_mem_wstrb_q;
  logic                       hn_mem_wlast_q;
  logic                       hn_mem_bready_q;
  logic                       hn_mem_arvalid_q;
  logic        [  MemIdW-1:0] hn_mem_arid_q;
  logic        [AxiAddrW-1:0] hn_mem_araddr_q;
  logic        [         7:0] hn_mem_arlen_q;
  logic        [         2:0] hn_mem_arsize_q;
  logic        [         1:0] hn_mem_arburst_q;
  logic                       hn_mem_rready_q;
  logic                       hn_io_awready_q;
  logic                       hn_io_wready_q;
  logic                       hn_io_bvalid_q;
  logic        [   IoIdW-1:0] hn_io_bid_q;
  logic        [         1:0] hn_io_bresp_q;
  logic                       hn_io_arready_q;
  logic                       hn_io_rvalid_q;
  logic        [   IoIdW-1:0] hn_io_rid_q;
  logic        [AxiDataW-1:0] hn_io_rdata_q;
  logic        [         1:0] hn_io_rresp_q;
  logic                       hn_io_rlast_q;

  always @(negedge clk) begin
    hn_mesh_req_credit_q <= hn_mesh_req_credit;
    hn_mesh_snp_valid_q <= hn_mesh_snp_valid;
    hn_mesh_snp_flit_q <= hn_mesh_snp_flit;
    hn_mesh_rsp_credit_q <= hn_mesh_rsp_credit;
    hn_mesh_rsp_valid_q <= hn_mesh_rsp_valid;
    hn_mesh_rsp_flit_q <= hn_mesh_rsp_flit;
    hn_mesh_dat_credit_q <= hn_mesh_dat_credit;
    hn_mesh_dat_valid_q <= hn_mesh_dat_valid;
    hn_mesh_dat_flit_q <= hn_mesh_dat_flit;
    hn_mem_awvalid_q <= hn_mem_awvalid;
    hn_mem_awid_q <= hn_mem_awid;
    hn_mem_awaddr_q <= hn_mem_awaddr;
    hn_mem_awlen_q <= hn_mem_awlen;
    hn_mem_awsize_q <= hn_mem_awsize;
    hn_mem_awburst_q <= hn_mem_awburst;
    hn_mem_wvalid_q <= hn_mem_wvalid;
    hn_mem_wdata_q <= hn_mem_wdata;
    hn_mem_wstrb_q <= hn_mem_wstrb;
    hn_mem_wlast_q <= hn_mem_wlast;
    hn_mem_bready_q <= hn_mem_bready;
    hn_mem_arvalid_q <= hn_mem_arvalid;
    hn_mem_arid_q <= hn_mem_arid;
    hn_mem_araddr_q <= hn_mem_araddr;
    hn_mem_arlen_q <= hn_mem_arlen;
    hn_mem_arsize_q <= hn_mem_arsize;
    hn_mem_arburst_q <= hn_mem_arburst;
    hn_mem_rready_q <= hn_mem_rready;
    hn_io_awready_q <= hn_io_awready;
    hn_io_wready_q <= hn_io_wready;
    hn_io_bvalid_q <= hn_io_bvalid;
    hn_io_bid_q <= hn_io_bid;
    hn_io_bresp_q <= hn_io_bresp;
    hn_io_arready_q <= hn_io_arready;
    hn_io_rvalid_q <= hn_io_rvalid;
    hn_io_rid_q <= hn_io_rid;
    hn_io_rdata_q <= hn_io_rdata;
    hn_io_rresp_q <= hn_io_rresp;
    hn_io_rlast_q <= hn_io_rlast;
  end

  // run control
  string                      test_name;
  string                      result_name;
  int unsigned                seed;
  longint                     max_cycles;
  bit                         test_claimed;
  bit                         result_done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(negedge clk) cyc++;

  lhn_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .mesh_hn_req_valid (mesh_hn_req_valid),
      .mesh_hn_req_flit  (mesh_hn_req_flit),
      .hn_mesh_req_credit(hn_mesh_req_credit),
      .hn_mesh_snp_valid (hn_mesh_snp_valid),
      .hn_mesh_snp_flit  (hn_mesh_snp_flit),
      .mesh_hn_snp_credit(mesh_hn_snp_credit),
      .mesh_hn_rsp_valid (mesh_hn_rsp_valid),
      .mesh_hn_rsp_flit  (mesh_hn_rsp_flit),
      .hn_mesh_rsp_credit(hn_mesh_rsp_credit),
      .hn_mesh_rsp_valid (hn_mesh_rsp_valid),
      .hn_mesh_rsp_flit  (hn_mesh_rsp_flit),
      .mesh_hn_rsp_credit(mesh_hn_rsp_credit),
      .mesh_hn_dat_valid (mesh_hn_dat_valid),
      .mesh_hn_dat_flit  (mesh_hn_dat_flit),
      .hn_mesh_dat_credit(hn_mesh_dat_credit),
      .hn_mesh_dat_valid (hn_mesh_dat_valid),
      .hn_mesh_dat_flit  (hn_mesh_dat_flit),
      .mesh_hn_dat_credit(mesh_hn_dat_credit),
      .hn_mem_awvalid    (hn_mem_awvalid),
      .hn_mem_awid       (hn_mem_awid),
      .hn_mem_awaddr     (hn_mem_awaddr),
      .hn_mem_awlen      (hn_mem_awlen),
      .hn_mem_awsize     (hn_mem_awsize),
      .hn_mem_awburst    (hn_mem_awburst),
      .mem_hn_awready    (mem_hn_awready),
      .hn_mem_wvalid     (hn_mem_wvalid),
      .hn_mem_wdata      (hn_mem_wdata),
      .hn_mem_wstrb      (hn_mem_wstrb),
      .hn_mem_wlast      (hn_mem_wlast),
      .mem_hn_wready     (mem_hn_wready),
      .mem_hn_bvalid     (mem_hn_bvalid),
      .mem_hn_bid        (mem_hn_bid),
      .mem_hn_bresp      (mem_hn_bresp),
      .hn_mem_bready     (hn_mem_bready),
      .hn_mem_arvalid    (hn_mem_arvalid),
      .hn_mem_arid       (hn_mem_arid),
      .hn_mem_araddr     (hn_mem_araddr),
      .hn_mem_arlen      (hn_mem_arlen),
      .hn_mem_arsize     (hn_mem_arsize),
      .hn_mem_arburst    (hn_mem_arburst),
      .mem_hn_arready    (mem_hn_arready),
      .mem_hn_rvalid     (mem_hn_rvalid),
      .mem_hn_rid        (mem_hn_rid),
      .mem_hn_rdata      (mem_hn_rdata),
      .mem_hn_rresp      (mem_hn_rresp),
      .mem_hn_rlast      (mem_hn_rlast),
      .hn_mem_rready     (hn_mem_rready),
      .io_hn_awvalid     (io_hn_awvalid),
      .io_hn_awid        (io_hn_awid),
      .io_hn_awaddr      (io_hn_awaddr),
      .io_hn_awlen       (io_hn_awlen),
      .io_hn_awsize      (io_hn_awsize),
      .io_hn_awburst     (io_hn_awburst),
      .hn_io_awready     (hn_io_awready),
      .io_hn_wvalid      (io_hn_wvalid),
      .io_hn_wdata       (io_hn_wdata),
      .io_hn_wstrb       (io_hn_wstrb),
      .io_hn_wlast       (io_hn_wlast),
      .hn_io_wready      (hn_io_wready),
      .hn_io_bvalid      (hn_io_bvalid),
      .hn_io_bid         (hn_io_bid),
      .hn_io_bresp       (hn_io_bresp),
      .io_hn_bready      (io_hn_bready),
      .io_hn_arvalid     (io_hn_arvalid),
      .io_hn_arid        (io_hn_arid),
      .io_hn_araddr      (io_hn_araddr),
      .io_hn_arlen       (io_hn_arlen),
      .io_hn_arsize      (io_hn_arsize),
      .io_hn_arburst     (io_hn_arburst),
      .hn_io_arready     (hn_io_arready),
      .hn_io_rvalid      (hn_io_rvalid),
      .hn_io_rid         (hn_io_rid),
      .hn_io_rdata       (hn_io_rdata),
      .hn_io_rresp       (hn_io_rresp),
      .hn_io_rlast       (hn_io_rlast),
      .io_hn_rready      (io_hn_rready),
      .apb_hn_psel       (apb_hn_psel),
      .apb_hn_penable    (apb_hn_penable),
      .apb_hn_pwrite     (apb_hn_pwrite),
      .apb_hn_paddr      (apb_hn_paddr),
      .apb_hn_pwdata     (apb_hn_pwdata),
      .hn_apb_prdata     (hn_apb_prdata),
      .hn_apb_pready     (hn_apb_pready),
      .hn_apb_pslverr    (hn_apb_pslverr),
      .hn_irq            (hn_irq)
  );

  lhn_ref_model u_ref (
      .clk               (clk),
      .rst_n             (rst_n),
      .mesh_hn_req_valid (mesh_hn_req_valid),
      .mesh_hn_req_flit  (mesh_hn_req_flit),
      .hn_mesh_req_credit(hn_mesh_req_credit),
      .hn_mesh_snp_valid (hn_mesh_snp_valid),
      .hn_mesh_snp_flit  (hn_mesh_snp_flit),
      .mesh_hn_snp_credit(mesh_hn_snp_credit),
      .mesh_hn_rsp_valid (mesh_hn_rsp_valid),
      .mesh_hn_rsp_flit  (mesh_hn_rsp_flit),
      .hn_mesh_rsp_credit(hn_mesh_rsp_credit),
      .hn_mesh_rsp_valid (hn_mesh_rsp_valid),
      .hn_mesh_rsp_flit  (hn_mesh_rsp_flit),
      .mesh_hn_rsp_credit(mesh_hn_rsp_credit),
      .mesh_hn_dat_valid (mesh_hn_dat_valid),
      .mesh_hn_dat_flit  (mesh_hn_dat_flit),
      .hn_mesh_dat_credit(hn_mesh_dat_credit),
      .hn_mesh_dat_valid (hn_mesh_dat_valid),
      .hn_mesh_dat_flit  (hn_mesh_dat_flit),
      .mesh_hn_dat_credit(mesh_hn_dat_credit),
      .hn_mem_awvalid    (hn_mem_awvalid),
      .hn_mem_awid       (hn_mem_awid),
      .hn_mem_awaddr     (hn_mem_awaddr),
      .hn_mem_awlen      (hn_mem_awlen),
      .hn_mem_awsize     (hn_mem_awsize),
      .hn_mem_awburst    (hn_mem_awburst),
      .mem_hn_awready    (mem_hn_awready),
      .hn_mem_wvalid     (hn_mem_wvalid),
      .hn_mem_wdata      (hn_mem_wdata),
      .hn_mem_wstrb      (hn_mem_wstrb),
      .hn_mem_wlast      (hn_mem_wlast),
      .mem_hn_wready     (mem_hn_wready),
      .mem_hn_bvalid     (mem_hn_bvalid),
      .mem_hn_bid        (mem_hn_bid),
      .mem_hn_bresp      (mem_hn_bresp),
      .hn_mem_bready     (hn_mem_bready),
      .hn_mem_arvalid    (hn_mem_arvalid),
      .hn_mem_arid       (hn_mem_arid),
      .hn_mem_araddr     (hn_mem_araddr),
      .hn_mem_arlen      (hn_mem_arlen),
      .hn_mem_arsize     (hn_mem_arsize),
      .hn_mem_arburst    (hn_mem_arburst),
      .mem_hn_arready    (mem_hn_arready),
      .mem_hn_rvalid     (mem_hn_rvalid),
      .mem_hn_rid        (mem_hn_rid),
      .mem_hn_rdata      (mem_hn_rdata),
      .mem_hn_rresp      (mem_hn_rresp),
      .mem_hn_rlast      (mem_hn_rlast),
      .hn_mem_rready     (hn_mem_rready),
      .io_hn_awvalid     (io_hn_awvalid),
      .io_hn_awid        (io_hn_awid),
      .io_hn_awaddr      (io_hn_awaddr),
      .io_hn_awlen       (io_hn_awlen),
      .io_hn_awsize      (io_hn_awsize),
      .io_hn_awburst     (io_hn_awburst),
      .hn_io_awready     (hn_io_awready),
      .io_hn_wvalid      (io_hn_wvalid),
      .io_hn_wdata       (io_hn_wdata),
      .io_hn_wstrb       (io_hn_wstrb),
      .io_hn_wlast       (io_hn_wlast),
      .hn_io_wready      (hn_io_wready),
      .hn_io_bvalid      (hn_io_bvalid),
      .hn_io_bid         (hn_io_bid),
      .hn_io_bresp       (hn_io_bresp),
      .io_hn_bready      (io_hn_bready),
      .io_hn_arvalid     (io_hn_arvalid),
      .io_hn_arid        (io_hn_arid),
      .io_hn_araddr      (io_hn_araddr),
      .io_hn_arlen       (io_hn_arlen),
      .io_hn_arsize      (io_hn_arsize),
      .io_hn_arburst     (io_hn_arburst),
      .hn_io_arready     (hn_io_arready),
      .hn_io_rvalid      (hn_io_rvalid),
      .hn_io_rid         (hn_io_rid),
      .hn_io_rdata       (hn_io_rdata),
      .hn_io_rresp       (hn_io_rresp),
      .hn_io_rlast       (hn_io_rlast),
      .io_hn_rready      (io_hn_rready),
      .apb_hn_psel       (apb_hn_psel),
      .apb_hn_penable    (apb_hn_penable),
      .apb_hn_pwrite     (apb_hn_pwrite),
      .apb_hn_paddr      (apb_hn_paddr),
      .apb_hn_pwdata     (apb_hn_pwdata),
      .hn_apb_prdata     (hn_apb_prdata),
      .hn_apb_pready     (hn_apb_pready),
      .hn_apb_pslverr    (hn_apb_pslverr),
      .hn_irq            (hn_irq)
  );

  // wait rule of a line, from the ports
  lhn_tb_wait_chk u_wait (
      .clk               (clk),
      .rst_n             (rst_n),
      .mesh_hn_req_valid (mesh_hn_req_valid),
      .mesh_hn_req_flit  (mesh_hn_req_flit),
      .hn_mesh_snp_valid (hn_mesh_snp_valid),
      .hn_mesh_snp_flit  (hn_mesh_snp_flit),
      .mesh_hn_snp_credit(mesh_hn_snp_credit),
      .mesh_hn_rsp_valid (mesh_hn_rsp_valid),
      .mesh_hn_rsp_flit  (mesh_hn_rsp_flit),
      .hn_mesh_rsp_valid (hn_mesh_rsp_valid),
      .hn_mesh_rsp_flit  (hn_mesh_rsp_flit),
      .mesh_hn_rsp_credit(mesh_hn_rsp_credit),
      .hn_mesh_dat_valid (hn_mesh_dat_valid),
      .hn_mesh_dat_flit  (hn_mesh_dat_flit),
      .mesh_hn_dat_credit(mesh_hn_dat_credit),
      .io_hn_awvalid     (io_hn_awvalid),
      .io_hn_awid        (io_hn_awid),
      .io_hn_awaddr      (io_hn_awaddr),
      .io_hn_awlen       (io_hn_awlen),
      .io_hn_awsize      (io_hn_awsize),
      .io_hn_awburst     (io_hn_awburst),
      .hn_io_awready     (hn_io_awready),
      .hn_io_bvalid      (hn_io_bvalid),
      .hn_io_bid         (hn_io_bid),
      .io_hn_bready      (io_hn_bready),
      .io_hn_arvalid     (io_hn_arvalid),
      .io_hn_arid        (io_hn_arid),
      .io_hn_araddr      (io_hn_araddr),
      .io_hn_arlen       (io_hn_arlen),
      .io_hn_arsize      (io_hn_arsize),
      .io_hn_arburst     (io_hn_arburst),
      .hn_io_arready     (hn_io_arready),
      .hn_io_rvalid      (hn_io_rvalid),
      .hn_io_rid         (hn_io_rid),
      .hn_io_rlast       (hn_io_rlast),
      .io_hn_rready      (io_hn_rready)
  );

  lhn_tb_mesh u_mesh (
      .clk               (clk),
      .rst_n             (rst_n),
      .mesh_hn_req_valid (mesh_hn_req_valid),
      .mesh_hn_req_flit  (mesh_hn_req_flit),
      .hn_mesh_req_credit(hn_mesh_req_credit_q),
      .hn_mesh_snp_valid (hn_mesh_snp_valid_q),
      .hn_mesh_snp_flit  (hn_mesh_snp_flit_q),
      .mesh_hn_snp_credit(mesh_hn_snp_credit),
      .mesh_hn_rsp_valid (mesh_hn_rsp_valid),
      .mesh_hn_rsp_flit  (mesh_hn_rsp_flit),
      .hn_mesh_rsp_credit(hn_mesh_rsp_credit_q),
      .hn_mesh_rsp_valid (hn_mesh_rsp_valid_q),
      .hn_mesh_rsp_flit  (hn_mesh_rsp_flit_q),
      .mesh_hn_rsp_credit(mesh_hn_rsp_credit),
      .mesh_hn_dat_valid (mesh_hn_dat_valid),
      .mesh_hn_dat_flit  (mesh_hn_dat_flit),
      .hn_mesh_dat_credit(hn_mesh_dat_credit_q),
      .hn_mesh_dat_valid (hn_mesh_dat_valid_q),
      .hn_mesh_dat_flit  (hn_mesh_dat_flit_q),
      .mesh_hn_dat_credit(mesh_hn_dat_credit)
  );

  lhn_tb_axi_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .hn_mem_awvalid(hn_mem_awvalid_q),
      .hn_mem_awid   (hn_mem_awid_q),
      .hn_mem_awaddr (hn_mem_awaddr_q),
      .hn_mem_awlen  (hn_mem_awlen_q),
      .hn_mem_awsize (hn_mem_awsize_q),
      .hn_mem_awburst(hn_mem_awburst_q),
      .mem_hn_awready(mem_hn_awready),
      .hn_mem_wvalid (hn_mem_wvalid_q),
      .hn_mem_wdata  (hn_mem_wdata_q),
      .hn_mem_wstrb  (hn_mem_wstrb_q),
      .hn_mem_wlast  (hn_mem_wlast_q),
      .mem_hn_wready (mem_hn_wready),
      .mem_hn_bvalid (mem_hn_bvalid),
      .mem_hn_bid    (mem_hn_bid),
      .mem_hn_bresp  (mem_hn_bresp),
      .hn_mem_bready (hn_mem_bready_q),
      .hn_mem_arvalid(hn_mem_arvalid_q),
      .hn_mem_arid   (hn_mem_arid_q),
      .hn_mem_araddr (hn_mem_araddr_q),
      .hn_mem_arlen  (hn_mem_arlen_q),
      .hn_mem_arsize (hn_mem_arsize_q),
      .hn_mem_arburst(hn_mem_arburst_q),
      .mem_hn_arready(mem_hn_arready),
      .mem_hn_rvalid (mem_hn_rvalid),
      .mem_hn_rid    (mem_hn_rid),
      .mem_hn_rdata  (mem_hn_rdata),
      .mem_hn_rresp  (mem_hn_rresp),
      .mem_hn_rlast  (mem_hn_rlast),
      .hn_mem_rready (hn_mem_rready_q)
  );

  lhn_tb_io io (
      .clk          (clk),
      .rst_n        (rst_n),
      .io_hn_awvalid(io_hn_awvalid),
      .io_hn_awid   (io_hn_awid),
      .io_hn_awaddr (io_hn_awaddr),
      .io_hn_awlen  (io_hn_awlen),
      .io_hn_awsize (io_hn_awsize),
      .io_hn_awburst(io_hn_awburst),
      .hn_io_awready(hn_io_awready_q),
      .io_hn_wvalid (io_hn_wvalid),
      .io_hn_wdata  (io_hn_wdata),
      .io_hn_wstrb  (io_hn_wstrb),
      .io_hn_wlast  (io_hn_wlast),
      .hn_io_wready (hn_io_wready_q),
      .hn_io_bvalid (hn_io_bvalid_q),
      .hn_io_bid    (hn_io_bid_q),
      .hn_io_bresp  (hn_io_bresp_q),
      .io_hn_bready (io_hn_bready),
      .io_hn_arvalid(io_hn_arvalid),
      .io_hn_arid   (io_hn_arid),
      .io_hn_araddr (io_hn_araddr),
      .io_hn_arlen  (io_hn_arlen),
      .io_hn_arsize (io_hn_arsize),
      .io_hn_arburst(io_hn_arburst),
      .hn_io_arready(hn_io_arready_q),
      .hn_io_rvalid (hn_io_rvalid_q),
      .hn_io_rid    (hn_io_rid_q),
      .hn_io_rdata  (hn_io_rdata_q),
      .hn_io_rresp  (hn_io_rresp_q),
      .hn_io_rlast  (hn_io_rlast_q),
      .io_hn_rready (io_hn_rready)
  );

  lhn_tb_apb apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_hn_psel   (apb_hn_psel),
      .apb_hn_penable(apb_hn_penable),
      .apb_hn_pwrite (apb_hn_pwrite),
      .apb_hn_paddr  (apb_hn_paddr),
      .apb_hn_pwdata (apb_hn_pwdata),
      .hn_apb_prdata (hn_apb_prdata),
      .hn_apb_pready (hn_apb_pready),
      .hn_apb_pslverr(hn_apb_pslverr)
  );

  // each element of the instance array takes its own slice of the id vector, which must
  // ascend like the array so that core[i] gets id i
  /* verilator lint_off ASCRANGE */
  logic [0:NumCores-1][CoreW-1:0] core_ids;
  for (genvar i = 0; i < NumCores; i++) begin : g_core_id
    assign core_ids[i] = CoreW'(i);
  end

  lhn_tb_core core[NumCores] (
      .clk    (clk),
      .rst_n  (rst_n),
      .core_id(core_ids)
  );
  /* verilator lint_on ASCRANGE */

  // the core models by number, so that test code indexes them at run time instead of being
  // built once for every core
  core_model core_h[NumCores];
  for (genvar g = 0; g < NumCores; g++) begin : g_core_h
    initial core_h[g] = core[g].model;
  end

  // blocking steps of one core by number, as class tasks, because Verilator inlines a module
  // task into every per-core process that calls it
  class core_steps;
    static task wait_line(int c, logic [63:0] addr);
      while (core_h[c].pend.exists(
          line_of(addr[PaW-1:0])
      ) || core_h[c].evb.exists(
          line_of(addr[PaW-1:0])
      ))
        @(posedge clk);
    endtask

    static task rd_shared_nb(int c, logic [63:0] addr);
      while (!core_h[c].issue(line_of(addr[PaW-1:0]), PEND_READ_SHARED, 1'b0)) @(posedge clk);
    endtask

    static task rd_unique_nb(int c, logic [63:0] addr);
      while (!core_h[c].issue(line_of(addr[PaW-1:0]), PEND_READ_UNIQUE, 1'b0)) @(posedge clk);
    endtask

    static task rd_shared(int c, logic [63:0] addr);
      rd_shared_nb(c, addr);
      while (core_h[c].pend.exists(line_of(addr[PaW-1:0]))) @(posedge clk);
    endtask

    static task rd_unique(int c, logic [63:0] addr);
      rd_unique_nb(c, addr);
      while (core_h[c].pend.exists(line_of(addr[PaW-1:0]))) @(posedge clk);
    endtask

    static task evict_nb(int c, logic [63:0] addr);
      while (core_h[c].evb.num() != 0) @(posedge clk);
      if (!core_h[c].evict_line(line_of(addr[PaW-1:0])))
        core_h[c].error($sformatf("evict of line %h not held", line_of(addr[PaW-1:0])));
    endtask

    static task evict(int c, logic [63:0] addr);
      evict_nb(c, addr);
      wait_line(c, addr);
    endtask

    static task store(int c, logic [63:0] addr);
      line_t line;
      line = line_of(addr[PaW-1:0]);
      wait_line(c, addr);
      if (core_h[c].state_now(line) != ST_E && core_h[c].state_now(line) != ST_M)
        rd_unique(c, addr);
      if (core_h[c].state_now(line) == ST_E || core_h[c].state_now(line) == ST_M)
        core_h[c].do_store(line);
      else core_h[c].error($sformatf("store to line %h without ownership", line));
    endtask

    static task run(int c, core_cmd_e op, logic [63:0] addr);
      case (op)
        CMD_READ_SHARED: rd_shared(c, addr);
        CMD_READ_UNIQUE: rd_unique(c, addr);
        CMD_READ_SHARED_NB: rd_shared_nb(c, addr);
        CMD_READ_UNIQUE_NB: rd_unique_nb(c, addr);
        CMD_EVICT: evict(c, addr);
        CMD_EVICT_NB: evict_nb(c, addr);
        CMD_STORE: store(c, addr);
        default: wait_line(c, addr);
      endcase
    endtask
  endclass

  task automatic core_run(int c, core_cmd_e op, logic [63:0] addr);
    core_steps::run(c, op, addr);
  endtask

  // directed protocol tests
  lhn_directed_tests u_directed ();

  // results
  function automatic int errors();
    return tb_errors + int'(lhn_tb_chk_pkg::chk_errors);
  endfunction

  task automatic pass_test();
    if (result_done) return;
    result_done = 1'b1;
    if (digest_on) digest_report();
    $display("RESULT %s PASS", result_name);
    $finish;
  endtask

  task automatic fail_test(string reason);
    if (result_done) return;
    result_done = 1'b1;
    if (digest_on) digest_report();
    $display("RESULT %s FAIL %s", result_name, reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic void claim_test();
    test_claimed = 1'b1;
  endfunction

  // reset for a number of cycles, every model resets with the slice
  task automatic apply_reset(int cycles = 5);
    rst_n <= 1'b0;
    in_reset = 1'b1;

    // clear the checker only after the edge that asserts reset, because a core model may still
    // take a flit at that edge and close a notice that the cleared table no longer holds
    @(negedge clk);
    lhn_tb_chk_pkg::gchk_reset();
    repeat (cycles) @(posedge clk);

    // release between edges, so that the first clock edge after reset sees what the caller
    // drives next
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic wait_credits(int limit = 2000);
    int n;
    n = 0;
    while (u_mesh.first_credit_cycle < 0 && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (u_mesh.first_credit_cycle < 0) fail_test("no request credit after reset");
  endtask

  function automatic int busy_cores();
    int n;
    n = 0;
    // kept as a loop, because this is inlined wherever a test waits for the traffic to drain
    /*verilator unroll_disable*/
    for (int c = 0; c < NumCores; c++) if (core_busy[c] != 0) n++;
    return n;
  endfunction

  function automatic bit quiet();
    return busy_cores() == 0 && network_count() == 0 && u_mem.is_idle();
  endfunction

  task automatic stop_random();
    /*verilator unroll_disable*/
    for (int c = 0; c < NumCores; c++) core_cfg[c].random_on = 1'b0;
  endtask

  task automatic wait_quiet(int limit = 20000);
    int n;
    int still;
    n = 0;
    still = 0;
    while (still < 20) begin
      @(posedge clk);
      still = quiet() ? still + 1 : 0;
      n++;
      if (n > limit) begin
        $display("drain: %0d busy cores, %0d messages in the mesh, memory idle %0d", busy_cores(),
                 network_count(), u_mem.is_idle());
        fail_test("traffic did not drain");
        return;
      end
    end
  endtask

  // Pools and credit counters inside the slice that must be back at their reset value once
  // the slice is idle, as the probes bound into its units show them.
  function automatic logic [ProbeW-1:0] probe(probe_e kind);
    return probe_value[kind];
  endfunction

  function automatic logic [ProbeW-1:0] probe_ones(probe_e kind);
    return (ProbeW'(1) << probe_width[kind]) - ProbeW'(1);
  endfunction

  function automatic string slice_leftovers();
    string text;
    logic [ProbeW-1:0] trackers;
    text = "";

    // a probe that is not bound once leaves the check without its value
    for (int k = 0; k < int'(NumProbes); k++)
      if (probe_count[k] != 1)
        text = {text, $sformatf(" probe %s bound %0d times", probe_e'(k), probe_count[k])};

    // outbound link credits, as the mesh granted them at reset
    if (int'(probe(PROBE_SNOOP_CREDITS)) != u_mesh.out_granted)
      text = {text, $sformatf(" snoop credits %0d of %0d", probe(PROBE_SNOOP_CREDITS),
                              u_mesh.out_granted)};
    if (int'(probe(PROBE_RSP_CREDITS)) != u_mesh.out_granted)
      text = {text, $sformatf(" response-out credits %0d of %0d", probe(PROBE_RSP_CREDITS),
                              u_mesh.out_granted)};
    if (int'(probe(PROBE_DAT_CREDITS)) != u_mesh.out_granted)
      text = {text, $sformatf(" data-out credits %0d of %0d", probe(PROBE_DAT_CREDITS),
                              u_mesh.out_granted)};

    // pools, less the spare tracker that the eviction class keeps for back-invalidations
    trackers = probe(PROBE_TRACKERS);
    if (probe(PROBE_SPARE_VALID) != 0) trackers[probe(PROBE_SPARE_TRACKER)] = 1'b0;
    if (trackers != '0) text = {text, $sformatf(" trackers %h", trackers)};
    if (probe(PROBE_COMPLETIONS) != '0)
      text = {text, $sformatf(" completion entries %h", probe(PROBE_COMPLETIONS))};
    if (probe(PROBE_GRANT_BUFFER) != '0)
      text = {text, $sformatf(" granted-request buffer %0d", probe(PROBE_GRANT_BUFFER))};
    if (probe(PROBE_WDB_FREE) != probe_ones(PROBE_WDB_FREE))
      text = {text, $sformatf(" write data buffer lines %h",
                              probe_ones(PROBE_WDB_FREE) & ~probe(PROBE_WDB_FREE))};
    if (probe(PROBE_WRITES_LIVE) != '0)
      text = {text, $sformatf(" writes awaiting BRESP %h", probe(PROBE_WRITES_LIVE))};
    if (probe(PROBE_READ_SPILL) != '0 || probe(PROBE_READ_OUT) != '0)
      text = {text, $sformatf(" read data buffer %0d, output queue %0d", probe(PROBE_READ_SPILL),
                              probe(PROBE_READ_OUT))};
    if (probe(PROBE_READS_WAITING) != '0)
      text = {text, $sformatf(" reads behind a write %h", probe(PROBE_READS_WAITING))};
    if (probe(PROBE_BCAST_SLOTS) != '0)
      text = {text, $sformatf(" broadcast slots %h", probe(PROBE_BCAST_SLOTS))};
    if (probe(PROBE_IO_WRITE_OPS) != '0)
      text = {text, $sformatf(" I/O write operations %h", probe(PROBE_IO_WRITE_OPS))};
    if (probe(PROBE_IO_READ_OPS) != '0)
      text = {text, $sformatf(" I/O read operations %h", probe(PROBE_IO_READ_OPS))};
    if (probe(PROBE_IO_READ_BURSTS) != '0)
      text = {text, $sformatf(" I/O read bursts %h", probe(PROBE_IO_READ_BURSTS))};
    return text;
  endfunction

  function automatic string end_leftovers();
    string slice;
    string mesh;
    slice = slice_leftovers();
    mesh  = u_mesh.leftovers();
    if (slice == "" && mesh == "") return "";
    return {slice == "" ? "" : {" slice:", slice}, mesh == "" ? "" : {" mesh:", mesh}};
  endfunction

  // Credits come back one per cycle and can be held back at random by the mesh, so the state
  // is given some cycles to settle before it counts as left over.
  task automatic check_end_state(int limit = 2000);
    int n;
    n = 0;
    while (end_leftovers() != "" && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (end_leftovers() != "") begin
      $display("[%0d] end state:%s", cyc, end_leftovers());
      fail_test("end state not at reset value");
    end else begin
      $display("end state: credits and pools at their reset value after %0d cycles", n);
    end
  endtask

  // Every line that a core, a port or memory has seen, against its latest value on an idle
  // slice: a dirty holder's copy, every clean copy, and memory when no core holds the line
  // dirty. Returns the number of lines that differ and prints the first few.
  function automatic int end_data_mismatches(int print_limit = 8);
    bit lines[line_t];
    line_data_t expected;
    int dirty;
    int bad;
    bit line_bad;
    foreach (lhn_tb_chk_pkg::latest[line]) lines[line] = 1'b1;
    foreach (u_mem.mem[line]) lines[line] = 1'b1;
    for (int c = 0; c < NumCores; c++) foreach (core_h[c].cache[line]) lines[line] = 1'b1;
    bad = 0;
    foreach (lines[line]) begin
      expected = lhn_tb_chk_pkg::latest_value(line);
      dirty = 0;
      line_bad = 1'b0;
      for (int c = 0; c < NumCores; c++) begin
        if (!core_h[c].cache.exists(line)) continue;
        if (core_h[c].cache[line].state inside {ST_M, ST_O}) dirty++;
        if (core_h[c].cache[line].data !== expected) begin
          if (bad < print_limit)
            $display("[%0d] end data: core %0d line %h in state %s holds %h, latest %h", cyc, c,
                     line, core_h[c].cache[line].state.name(), core_h[c].cache[line].data[63:0],
                     expected[63:0]);
          line_bad = 1'b1;
        end
      end
      if (dirty == 0 && u_mem.read_line(line) !== expected) begin
        if (bad < print_limit)
          $display("[%0d] end data: memory of line %h is %h, latest %h", cyc, line,
                   u_mem.read_line(line), expected);
        line_bad = 1'b1;
      end
      if (dirty > 1) begin
        if (bad < print_limit) $display("[%0d] end data: line %h dirty in %0d cores", cyc, line, dirty);
        line_bad = 1'b1;
      end
      if (line_bad) bad++;
    end
    end_data_lines = lines.num();
    return bad;
  endfunction

  int end_data_lines;

  task automatic check_end_data();
    int bad;
    bad = end_data_mismatches();
    if (bad != 0) fail_test($sformatf("end data: %0d of %0d lines differ from their latest value",
                                      bad, end_data_lines));
    $display("end data: %0d lines in memory and caches at their latest value", end_data_lines);
  endtask

  // idle usage, EVICT_USED 1 for the back-invalidation spare
  localparam logic [ApbDataW-1:0] IdleUsage = 32'h0001_0000;

  // The spare is taken again a few cycles after a claim or a reset, so TRK_USAGE is read for
  // a short while before it counts as wrong.
  task automatic check_end_usage(longint limit = 32);
    logic [ApbDataW-1:0] usage;
    longint start;
    start = cyc;
    do begin
      apb.rd(TRK_USAGE, usage);
    end while ((apb.last_error || usage != IdleUsage) && cyc - start < limit);
    if (apb.last_error || usage != IdleUsage) begin
      $display("[%0d] end usage: CORE_USED %0d, IO_USED %0d, EVICT_USED %0d, refused %0d", cyc,
               usage[7:0], usage[15:8], usage[23:16], apb.last_error);
      fail_test($sformatf("end usage: TRK_USAGE %h on the idle slice, expected %h", usage,
                          IdleUsage));
    end else begin
      $display("end usage: TRK_USAGE %h on the idle slice", usage);
    end
  endtask

  // drain, let the checkers close, check the data, the end state and the usage, and print the
  // one result line
  task automatic finish_test(int drain_limit = 20000);
    stop_random();
    wait_quiet(drain_limit);
    lhn_tb_chk_pkg::ref_final();
    if (errors() != 0) fail_test($sformatf("%0d errors", errors()));
    check_end_data();
    check_end_state();
    check_end_usage();
    pass_test();
  endtask

  // cycle watchdog and early stop on errors
  always @(posedge clk) begin
    if (cyc > max_cycles) fail_test($sformatf("watchdog at cycle %0d", cyc));
    if (errors() > 100) fail_test($sformatf("%0d errors", errors()));
  end

  // a test of the reduced build names its tracker count, so that it fails on a build made
  // without the define
  initial begin
    int unsigned trackers;
    if ($value$plusargs("trackers=%d", trackers)) begin
      @(posedge clk);
      $display("slice of %0d trackers and %0d completion entries, %0d pool probe bits", NumTrk,
               NumCmp, probe_width[PROBE_TRACKERS]);
      if (trackers != NumTrk || probe_width[PROBE_TRACKERS] != NumTrk)
        fail_test($sformatf("a slice of %0d trackers expected", trackers));
    end
  end

  // first snoop or read address after a request
  longint lat_req_cycle;
  longint lat_out_cycle;
  always @(posedge clk)
    if (rst_n) begin
      if (mesh_hn_req_valid && lat_req_cycle < 0) lat_req_cycle = cyc;
      if ((hn_mesh_snp_valid || hn_mem_arvalid) && lat_req_cycle >= 0 && lat_out_cycle < 0)
        lat_out_cycle = cyc;
    end

  `include "tb/lhn_tb_dir_backdoor.svh"
  `include "tests/lhn_top_tests.svh"

  // reconfiguration, load and directory error tests
  `include "tests/lhn_reconf_tests.svh"
  `include "tests/lhn_load_tests.svh"
  `include "tests/lhn_ecc_tests.svh"
  `include "tests/lhn_marker_tests.svh"
  `include "tests/lhn_walk_tests.svh"

  // atomic and I/O tests, dispatched apart from the other top tests
  `include "tests/lhn_amo_tests.svh"
  `include "tests/lhn_io_tests.svh"

  // leaves against a request in transit from the port to a tracker
  `include "tests/lhn_leave_transit_tests.svh"

  // cover-point bins that no other test reaches
  `include "tests/lhn_cov_tests.svh"

  // atomics and I/O racing each other and the cores, with data checked
  `include "tests/lhn_amo_io_data_tests.svh"

  // atomics and I/O against setting changes, write-backs in flight, backpressure and a full
  // write data buffer
  `include "tests/lhn_amo_io_corner_tests.svh"

  // orders of waiting operations on one line that the checker must tell apart
  `include "tests/lhn_chain_order_tests.svh"

  // mesh and I/O data meeting in the write data buffer
  `include "tests/lhn_wdb_race_tests.svh"

  // snoop credits withheld, interleaved read data and the eviction quota at its reserve
  `include "tests/lhn_credit_order_tests.svh"
  // conflict victims under a raised eviction quota with every snoop held
  `include "tests/lhn_bi_queue_tests.svh"
  // notices of a lost line behind a miss that waits for the back-invalidation spare
  `include "tests/lhn_review_probe_tests.svh"
  // the same notices beside a shared pool, a lowered quota and the marker recovery
  `include "tests/lhn_notice_pool_tests.svh"
  // conflict victims, walks and notices with the eviction quota at its reserve
  `include "tests/lhn_evict_reserve_tests.svh"
  `include "tests/lhn_quota_step_tests.svh"
  // the lost-line case at every accepted eviction quota
  `include "tests/lhn_notice_spare_tests.svh"

  initial begin
    @(posedge clk);
    run_amo_test();
    run_io_test();
    run_credit_order_test();
    run_bi_queue_test();
    run_evict_reserve_test();
    run_quota_step_test();
  end

  // Test drivers of single cores, then every core model, step in this one process in core
  // order, each with its own random source, so that their draws and the order of their
  // messages do not depend on the order in which the simulator runs processes.
  always @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int c = 0; c < NumCores; c++) begin
      random_now = random_driver[c];
      if (rst_n && mix_on) mix_cores::mix_step(c);
      if (rst_n && hot_on && c < HotCores) hot_cores::step(c);
      if (rst_n && walk_hot_on && c >= WalkHotFirst) walk_hot::step(c);
    end
    random_now = random_load;
    if (rst_n && load_on) load_cores::step();
    /*verilator unroll_disable*/
    for (int c = 0; c < NumCores; c++) begin
      random_now = random_core[c];
      core_h[c].clock(rst_n, c);
    end
    random_now = random_test;
  end

  // Port digest, printed at the end with +port_digest. Every valid flit, credit pulse, AXI
  // transfer and APB access is folded in with its cycle, once with its payload and once with
  // its kind alone, so that a difference in payload bits can be told from one in traffic.
  typedef enum int {
    DIGEST_MESH_IN,
    DIGEST_MESH_OUT,
    DIGEST_MEM,
    DIGEST_IO,
    DIGEST_APB,
    NumDigests
  } digest_e;

  localparam logic [63:0] DigestPrime = 64'h0000_0100_0000_01b3;

  bit          digest_on;
  logic [63:0] digest_full  [NumDigests];
  logic [63:0] digest_timing[NumDigests];
  longint      digest_events[NumDigests];
  logic        digest_irq;

  initial begin
    digest_on = $test$plusargs("port_digest");
    digest_full = '{default: '0};
    digest_timing = '{default: '0};
    digest_events = '{default: 0};
    digest_irq = 1'b0;
  end

  function automatic void digest(digest_e group, int kind, logic [1023:0] value);
    logic [63:0] full;
    logic [63:0] timing;
    timing = (digest_timing[group] ^ 64'(cyc)) * DigestPrime;
    timing = (timing ^ 64'(kind)) * DigestPrime;
    full = (digest_full[group] ^ timing) * DigestPrime;
    for (int i = 0; i < 16; i++) full = (full ^ value[i*64+:64]) * DigestPrime;
    digest_timing[group] = timing;
    digest_full[group] = full;
    digest_events[group]++;
  endfunction

  function automatic void digest_report();
    for (int g = 0; g < int'(NumDigests); g++)
      $display("port digest %-15s %8d events, timing %h, payload %h", digest_e'(g), digest_events[g],
               digest_timing[g], digest_full[g]);
  endfunction

  always @(posedge clk)
    if (digest_on && rst_n) begin
      if (mesh_hn_req_valid) digest(DIGEST_MESH_IN, 0, 1024'(mesh_hn_req_flit));
      if (mesh_hn_rsp_valid) digest(DIGEST_MESH_IN, 1, 1024'(mesh_hn_rsp_flit));
      if (mesh_hn_dat_valid) digest(DIGEST_MESH_IN, 2, 1024'(mesh_hn_dat_flit));
      if (mesh_hn_snp_credit || mesh_hn_rsp_credit || mesh_hn_dat_credit)
        digest(DIGEST_MESH_IN, 3, 1024'({mesh_hn_snp_credit, mesh_hn_rsp_credit, mesh_hn_dat_credit}));

      if (hn_mesh_snp_valid_q) digest(DIGEST_MESH_OUT, 0, 1024'(hn_mesh_snp_flit_q));
      if (hn_mesh_rsp_valid_q) digest(DIGEST_MESH_OUT, 1, 1024'(hn_mesh_rsp_flit_q));
      if (hn_mesh_dat_valid_q) digest(DIGEST_MESH_OUT, 2, 1024'(hn_mesh_dat_flit_q));
      if (hn_mesh_req_credit_q != 0 || hn_mesh_rsp_credit_q || hn_mesh_dat_credit_q)
        digest(DIGEST_MESH_OUT, 3, 1024'({hn_mesh_req_credit_q, hn_mesh_rsp_credit_q, hn_mesh_dat_credit_q}));

      if (hn_mem_awvalid_q && mem_hn_awready)
        digest(DIGEST_MEM, 0, 1024'({hn_mem_awid_q, hn_mem_awaddr_q, hn_mem_awlen_q, hn_mem_awsize_q,
                                    hn_mem_awburst_q}));
      if (hn_mem_wvalid_q && mem_hn_wready)
        digest(DIGEST_MEM, 1, 1024'({hn_mem_wdata_q, hn_mem_wstrb_q, hn_mem_wlast_q}));
      if (mem_hn_bvalid && hn_mem_bready_q) digest(DIGEST_MEM, 2, 1024'({mem_hn_bid, mem_hn_bresp}));
      if (hn_mem_arvalid_q && mem_hn_arready)
        digest(DIGEST_MEM, 3, 1024'({hn_mem_arid_q, hn_mem_araddr_q, hn_mem_arlen_q, hn_mem_arsize_q,
                                    hn_mem_arburst_q}));
      if (mem_hn_rvalid && hn_mem_rready_q)
        digest(DIGEST_MEM, 4, 1024'({mem_hn_rid, mem_hn_rdata, mem_hn_rresp, mem_hn_rlast}));

      if (io_hn_awvalid && hn_io_awready_q)
        digest(DIGEST_IO, 0, 1024'({io_hn_awid, io_hn_awaddr, io_hn_awlen, io_hn_awsize,
                                   io_hn_awburst}));
      if (io_hn_wvalid && hn_io_wready_q)
        digest(DIGEST_IO, 1, 1024'({io_hn_wdata, io_hn_wstrb, io_hn_wlast}));
      if (hn_io_bvalid_q && io_hn_bready) digest(DIGEST_IO, 2, 1024'({hn_io_bid_q, hn_io_bresp_q}));
      if (io_hn_arvalid && hn_io_arready_q)
        digest(DIGEST_IO, 3, 1024'({io_hn_arid, io_hn_araddr, io_hn_arlen, io_hn_arsize,
                                   io_hn_arburst}));
      if (hn_io_rvalid_q && io_hn_rready)
        digest(DIGEST_IO, 4, 1024'({hn_io_rid_q, hn_io_rdata_q, hn_io_rresp_q, hn_io_rlast_q}));

      if (apb_hn_psel && apb_hn_penable && hn_apb_pready)
        digest(DIGEST_APB, 0, 1024'({apb_hn_pwrite, apb_hn_paddr, apb_hn_pwdata, hn_apb_prdata,
                                    hn_apb_pslverr}));
      if (hn_irq != digest_irq) digest(DIGEST_APB, 1, 1024'(hn_irq));
      digest_irq = hn_irq;
    end

  // a real falling edge at time zero, so that every asynchronous reset fires
  initial begin
    rst_n = 1'b1;
    rst_n <= 1'b0;
    in_reset = 1'b1;
    lat_req_cycle = -1;
    lat_out_cycle = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("name=%s", result_name)) result_name = {"top_", test_name};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    random_start(seed);
    $display("test %s seed %0d", test_name, seed);
    for (int c = 0; c < NumCores; c++)
    core_cfg[c] = '{
        random_on: 1'b0,
        stream: 1'b0,
        rate_permil: 0,
        write_pct: 33,
        evict_permil: 0,
        capacity: 0,
        max_outstanding: MaxOutstanding,
        base: '0,
        lines: 1
    };
    run_top_test();
    run_reconf_test();
    run_load_test();
    run_ecc_test();
    run_marker_test();
    #0;
    if (!test_claimed) begin
      repeat (2) @(posedge clk);
      if (!test_claimed) fail_test($sformatf("unknown test %s", test_name));
    end
  end

endmodule
