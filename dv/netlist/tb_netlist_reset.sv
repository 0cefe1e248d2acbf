`timescale 1ns / 1ps

module tb_netlist_reset
  import lhn_pkg::*;
;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 200;

  logic clk;
  logic rst_n;
  logic mesh_hn_req_valid;
  req_flit_t mesh_hn_req_flit;
  logic [1:0] hn_mesh_req_credit;
  logic hn_mesh_snp_valid;
  snp_flit_t hn_mesh_snp_flit;
  logic mesh_hn_snp_credit;
  logic mesh_hn_rsp_valid;
  rspi_flit_t mesh_hn_rsp_flit;
  logic hn_mesh_rsp_credit;
  logic hn_mesh_rsp_valid;
  rspo_flit_t hn_mesh_rsp_flit;
  logic mesh_hn_rsp_credit;
  logic mesh_hn_dat_valid;
  dat_flit_t mesh_hn_dat_flit;
  logic hn_mesh_dat_credit;
  logic hn_mesh_dat_valid;
  dat_flit_t hn_mesh_dat_flit;
  logic mesh_hn_dat_credit;
  logic hn_mem_awvalid;
  logic [MemIdW-1:0] hn_mem_awid;
  logic [AxiAddrW-1:0] hn_mem_awaddr;
  logic [7:0] hn_mem_awlen;
  logic [2:0] hn_mem_awsize;
  logic [1:0] hn_mem_awburst;
  logic mem_hn_awready;
  logic hn_mem_wvalid;
  logic [AxiDataW-1:0] hn_mem_wdata;
  logic [AxiStrbW-1:0] hn_mem_wstrb;
  logic hn_mem_wlast;
  logic mem_hn_wready;
  logic mem_hn_bvalid;
  logic [MemIdW-1:0] mem_hn_bid;
  logic [1:0] mem_hn_bresp;
  logic hn_mem_bready;
  logic hn_mem_arvalid;
  logic [MemIdW-1:0] hn_mem_arid;
  logic [AxiAddrW-1:0] hn_mem_araddr;
  logic [7:0] hn_mem_arlen;
  logic [2:0] hn_mem_arsize;
  logic [1:0] hn_mem_arburst;
  logic mem_hn_arready;
  logic mem_hn_rvalid;
  logic [MemIdW-1:0] mem_hn_rid;
  logic [AxiDataW-1:0] mem_hn_rdata;
  logic [1:0] mem_hn_rresp;
  logic mem_hn_rlast;
  logic hn_mem_rready;
  logic io_hn_awvalid;
  logic [IoIdW-1:0] io_hn_awid;
  logic [AxiAddrW-1:0] io_hn_awaddr;
  logic [7:0] io_hn_awlen;
  logic [2:0] io_hn_awsize;
  logic [1:0] io_hn_awburst;
  logic hn_io_awready;
  logic io_hn_wvalid;
  logic [AxiDataW-1:0] io_hn_wdata;
  logic [AxiStrbW-1:0] io_hn_wstrb;
  logic io_hn_wlast;
  logic hn_io_wready;
  logic hn_io_bvalid;
  logic [IoIdW-1:0] hn_io_bid;
  logic [1:0] hn_io_bresp;
  logic io_hn_bready;
  logic io_hn_arvalid;
  logic [IoIdW-1:0] io_hn_arid;
  logic [AxiAddrW-1:0] io_hn_araddr;
  logic [7:0] io_hn_arlen;
  logic [2:0] io_hn_arsize;
  logic [1:0] io_hn_arburst;
  logic hn_io_arready;
  logic hn_io_rvalid;
  logic [IoIdW-1:0] hn_io_rid;
  logic [AxiDataW-1:0] hn_io_rdata;
  logic [1:0] hn_io_rresp;
  logic hn_io_rlast;
  logic io_hn_rready;
  logic apb_hn_psel;
  logic apb_hn_penable;
  logic apb_hn_pwrite;
  logic [ApbAddrW-1:0] apb_hn_paddr;
  logic [ApbDataW-1:0] apb_hn_pwdata;
  logic [ApbDataW-1:0] hn_apb_prdata;
  logic hn_apb_pready;
  logic hn_apb_pslverr;
  logic hn_irq;

  int errors;
  int checked;

  lhn_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .mesh_hn_req_valid(mesh_hn_req_valid),
      .mesh_hn_req_flit(mesh_hn_req_flit),
      .hn_mesh_req_credit(hn_mesh_req_credit),
      .hn_mesh_snp_valid(hn_mesh_snp_valid),
      .hn_mesh_snp_flit(hn_mesh_snp_flit),
      .mesh_hn_snp_credit(mesh_hn_snp_credit),
      .mesh_hn_rsp_valid(mesh_hn_rsp_valid),
      .mesh_hn_rsp_flit(mesh_hn_rsp_flit),
      .hn_mesh_rsp_credit(hn_mesh_rsp_credit),
      .hn_mesh_rsp_valid(hn_mesh_rsp_valid),
      .hn_mesh_rsp_flit(hn_mesh_rsp_flit),
      .mesh_hn_rsp_credit(mesh_hn_rsp_credit),
      .mesh_hn_dat_valid(mesh_hn_dat_valid),
      .mesh_hn_dat_flit(mesh_hn_dat_flit),
      .hn_mesh_dat_credit(hn_mesh_dat_credit),
      .hn_mesh_dat_valid(hn_mesh_dat_valid),
      .hn_mesh_dat_flit(hn_mesh_dat_flit),
      .mesh_hn_dat_credit(mesh_hn_dat_credit),
      .hn_mem_awvalid(hn_mem_awvalid),
      .hn_mem_awid(hn_mem_awid),
      .hn_mem_awaddr(hn_mem_awaddr),
      .hn_mem_awlen(hn_mem_awlen),
      .hn_mem_awsize(hn_mem_awsize),
      .hn_mem_awburst(hn_mem_awburst),
      .mem_hn_awready(mem_hn_awready),
      .hn_mem_wvalid(hn_mem_wvalid),
      .hn_mem_wdata(hn_mem_wdata),
      .hn_mem_wstrb(hn_mem_wstrb),
      .hn_mem_wlast(hn_mem_wlast),
      .mem_hn_wready(mem_hn_wready),
      .mem_hn_bvalid(mem_hn_bvalid),
      .mem_hn_bid(mem_hn_bid),
      .mem_hn_bresp(mem_hn_bresp),
      .hn_mem_bready(hn_mem_bready),
      .hn_mem_arvalid(hn_mem_arvalid),
      .hn_mem_arid(hn_mem_arid),
      .hn_mem_araddr(hn_mem_araddr),
      .hn_mem_arlen(hn_mem_arlen),
      .hn_mem_arsize(hn_mem_arsize),
      .hn_mem_arburst(hn_mem_arburst),
      .mem_hn_arready(mem_hn_arready),
      .mem_hn_rvalid(mem_hn_rvalid),
      .mem_hn_rid(mem_hn_rid),
      .mem_hn_rdata(mem_hn_rdata),
      .mem_hn_rresp(mem_hn_rresp),
      .mem_hn_rlast(mem_hn_rlast),
      .hn_mem_rready(hn_mem_rready),
      .io_hn_awvalid(io_hn_awvalid),
      .io_hn_awid(io_hn_awid),
      .io_hn_awaddr(io_hn_awaddr),
      .io_hn_awlen(io_hn_awlen),
      .io_hn_awsize(io_hn_awsize),
      .io_hn_awburst(io_hn_awburst),
      .hn_io_awready(hn_io_awready),
      .io_hn_wvalid(io_hn_wvalid),
      .io_hn_wdata(io_hn_wdata),
      .io_hn_wstrb(io_hn_wstrb),
      .io_hn_wlast(io_hn_wlast),
      .hn_io_wready(hn_io_wready),
      .hn_io_bvalid(hn_io_bvalid),
      .hn_io_bid(hn_io_bid),
      .hn_io_bresp(hn_io_bresp),
      .io_hn_bready(io_hn_bready),
      .io_hn_arvalid(io_hn_arvalid),
      .io_hn_arid(io_hn_arid),
      .io_hn_araddr(io_hn_araddr),
      .io_hn_arlen(io_hn_arlen),
      .io_hn_arsize(io_hn_arsize),
      .io_hn_arburst(io_hn_arburst),
      .hn_io_arready(hn_io_arready),
      .hn_io_rvalid(hn_io_rvalid),
      .hn_io_rid(hn_io_rid),
      .hn_io_rdata(hn_io_rdata),
      .hn_io_rresp(hn_io_rresp),
      .hn_io_rlast(hn_io_rlast),
      .io_hn_rready(io_hn_rready),
      .apb_hn_psel(apb_hn_psel),
      .apb_hn_penable(apb_hn_penable),
      .apb_hn_pwrite(apb_hn_pwrite),
      .apb_hn_paddr(apb_hn_paddr),
      .apb_hn_pwdata(apb_hn_pwdata),
      .hn_apb_prdata(hn_apb_prdata),
      .hn_apb_pready(hn_apb_pready),
      .hn_apb_pslverr(hn_apb_pslverr),
      .hn_irq(hn_irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // every valid, ready, credit and interrupt output
  function automatic logic [19:0] control_outputs();
    return {
      hn_mesh_req_credit,
      hn_mesh_snp_valid,
      hn_mesh_rsp_credit,
      hn_mesh_rsp_valid,
      hn_mesh_dat_credit,
      hn_mesh_dat_valid,
      hn_mem_awvalid,
      hn_mem_wvalid,
      hn_mem_bready,
      hn_mem_arvalid,
      hn_mem_rready,
      hn_io_awready,
      hn_io_wready,
      hn_io_bvalid,
      hn_io_arready,
      hn_io_rvalid,
      hn_apb_pready,
      hn_apb_pslverr,
      hn_irq
    };
  endfunction

  task automatic check(string when);
    logic [19:0] value;
    value = control_outputs();
    checked++;
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) begin
        $display("%t %s: unknown control output %b", $time, when, value);
        if ($isunknown(hn_mesh_req_credit))
          $display("  hn_mesh_req_credit = %b", hn_mesh_req_credit);
        if ($isunknown(hn_mesh_snp_valid)) $display("  hn_mesh_snp_valid = %b", hn_mesh_snp_valid);
        if ($isunknown(hn_mesh_rsp_credit))
          $display("  hn_mesh_rsp_credit = %b", hn_mesh_rsp_credit);
        if ($isunknown(hn_mesh_rsp_valid)) $display("  hn_mesh_rsp_valid = %b", hn_mesh_rsp_valid);
        if ($isunknown(hn_mesh_dat_credit))
          $display("  hn_mesh_dat_credit = %b", hn_mesh_dat_credit);
        if ($isunknown(hn_mesh_dat_valid)) $display("  hn_mesh_dat_valid = %b", hn_mesh_dat_valid);
        if ($isunknown(hn_mem_awvalid)) $display("  hn_mem_awvalid = %b", hn_mem_awvalid);
        if ($isunknown(hn_mem_wvalid)) $display("  hn_mem_wvalid = %b", hn_mem_wvalid);
        if ($isunknown(hn_mem_bready)) $display("  hn_mem_bready = %b", hn_mem_bready);
        if ($isunknown(hn_mem_arvalid)) $display("  hn_mem_arvalid = %b", hn_mem_arvalid);
        if ($isunknown(hn_mem_rready)) $display("  hn_mem_rready = %b", hn_mem_rready);
        if ($isunknown(hn_io_awready)) $display("  hn_io_awready = %b", hn_io_awready);
        if ($isunknown(hn_io_wready)) $display("  hn_io_wready = %b", hn_io_wready);
        if ($isunknown(hn_io_bvalid)) $display("  hn_io_bvalid = %b", hn_io_bvalid);
        if ($isunknown(hn_io_arready)) $display("  hn_io_arready = %b", hn_io_arready);
        if ($isunknown(hn_io_rvalid)) $display("  hn_io_rvalid = %b", hn_io_rvalid);
        if ($isunknown(hn_apb_pready)) $display("  hn_apb_pready = %b", hn_apb_pready);
        if ($isunknown(hn_apb_pslverr)) $display("  hn_apb_pslverr = %b", hn_apb_pslverr);
        if ($isunknown(hn_irq)) $display("  hn_irq = %b", hn_irq);
      end
    end
  endtask

  // idle inputs, every flop and macro row left unknown
  initial begin
    mesh_hn_req_valid = 0;
    mesh_hn_req_flit = 0;
    mesh_hn_snp_credit = 0;
    mesh_hn_rsp_valid = 0;
    mesh_hn_rsp_flit = 0;
    mesh_hn_rsp_credit = 0;
    mesh_hn_dat_valid = 0;
    mesh_hn_dat_flit = 0;
    mesh_hn_dat_credit = 0;
    mem_hn_awready = 1;
    mem_hn_wready = 1;
    mem_hn_bvalid = 0;
    mem_hn_bid = 0;
    mem_hn_bresp = 0;
    mem_hn_arready = 1;
    mem_hn_rvalid = 0;
    mem_hn_rid = 0;
    mem_hn_rdata = 0;
    mem_hn_rresp = 0;
    mem_hn_rlast = 0;
    io_hn_awvalid = 0;
    io_hn_awid = 0;
    io_hn_awaddr = 0;
    io_hn_awlen = 0;
    io_hn_awsize = 0;
    io_hn_awburst = 0;
    io_hn_wvalid = 0;
    io_hn_wdata = 0;
    io_hn_wstrb = 0;
    io_hn_wlast = 0;
    io_hn_bready = 1;
    io_hn_arvalid = 0;
    io_hn_arid = 0;
    io_hn_araddr = 0;
    io_hn_arlen = 0;
    io_hn_arsize = 0;
    io_hn_arburst = 0;
    io_hn_rready = 1;
    apb_hn_psel = 0;
    apb_hn_penable = 0;
    apb_hn_pwrite = 0;
    apb_hn_paddr = 0;
    apb_hn_pwdata = 0;
    errors = 0;
    checked = 0;
    rst_n = 1'b1;

    // the check below means nothing unless the netlist starts unknown
    #0.25;
    if (!$isunknown(control_outputs())) begin
      errors++;
      $display("control outputs known before reset: %b", control_outputs());
    end
    #0.25 rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check("last cycle of reset");
    rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(negedge clk);
      check("after reset");
    end
    if (errors == 0 && checked == CheckCycles + 1) begin
      $display("RESULT netlist_reset PASS, %0d control output bits known for %0d cycles",
               $bits(control_outputs()), checked);
    end else begin
      $display("RESULT netlist_reset FAIL, %0d errors in %0d checked cycles", errors, checked);
    end
    $finish;
  end

endmodule
