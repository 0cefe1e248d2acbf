// models take whole flits and ports and use only the fields they act on
/* verilator lint_off UNUSEDSIGNAL */
// models keep behavioural state updated in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
module lhn_tb_io
  import lhn_pkg::*;
  import lhn_tb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    output logic                io_hn_awvalid,
    output logic [   IoIdW-1:0] io_hn_awid,
    output logic [AxiAddrW-1:0] io_hn_awaddr,
    output logic [         7:0] io_hn_awlen,
    output logic [         2:0] io_hn_awsize,
    output logic [         1:0] io_hn_awburst,
    input  logic                hn_io_awready,
    output logic                io_hn_wvalid,
    output logic [AxiDataW-1:0] io_hn_wdata,
    output logic [AxiStrbW-1:0] io_hn_wstrb,
    output logic                io_hn_wlast,
    input  logic                hn_io_wready,
    input  logic                hn_io_bvalid,
    input  logic [   IoIdW-1:0] hn_io_bid,
    input  logic [         1:0] hn_io_bresp,
    output logic                io_hn_bready,
    output logic                io_hn_arvalid,
    output logic [   IoIdW-1:0] io_hn_arid,
    output logic [AxiAddrW-1:0] io_hn_araddr,
    output logic [         7:0] io_hn_arlen,
    output logic [         2:0] io_hn_arsize,
    output logic [         1:0] io_hn_arburst,
    input  logic                hn_io_arready,
    input  logic                hn_io_rvalid,
    input  logic [   IoIdW-1:0] hn_io_rid,
    input  logic [AxiDataW-1:0] hn_io_rdata,
    input  logic [         1:0] hn_io_rresp,
    input  logic                hn_io_rlast,
    output logic                io_hn_rready
);

  // the I/O bridge is not built, so every handshake on its slave port is an error
  bit expect_idle = 1'b1;
  int unsigned timeout = 2000;

  initial begin
    io_hn_awvalid = 1'b0;
    io_hn_awid = '0;
    io_hn_awaddr = '0;
    io_hn_awlen = '0;
    io_hn_awsize = '0;
    io_hn_awburst = '0;
    io_hn_wvalid = 1'b0;
    io_hn_wdata = '0;
    io_hn_wstrb = '0;
    io_hn_wlast = 1'b0;
    io_hn_bready = 1'b1;
    io_hn_arvalid = 1'b0;
    io_hn_arid = '0;
    io_hn_araddr = '0;
    io_hn_arlen = '0;
    io_hn_arsize = '0;
    io_hn_arburst = '0;
    io_hn_rready = 1'b1;
  end

  always @(posedge clk)
    if (expect_idle && (hn_io_awready || hn_io_wready || hn_io_arready || hn_io_bvalid ||
                        hn_io_rvalid))
      tb_error("I/O slave port is active, but the I/O bridge is not built");

  task automatic axi_wr(logic [IoIdW-1:0] id, logic [AxiAddrW-1:0] addr, int len,
                        logic [AxiDataW-1:0] data = '1, output bit ok);
    int n;
    ok = 1'b0;
    io_hn_awvalid <= 1'b1;
    io_hn_awid <= id;
    io_hn_awaddr <= addr;
    io_hn_awlen <= 8'(len);
    io_hn_awsize <= 3'd5;
    io_hn_awburst <= 2'd1;
    n = 0;
    do begin
      @(posedge clk);
      n++;
    end while (!hn_io_awready && n < timeout);
    io_hn_awvalid <= 1'b0;
    if (!hn_io_awready) return;
    for (int b = 0; b <= len; b++) begin
      io_hn_wvalid <= 1'b1;
      io_hn_wdata  <= data;
      io_hn_wstrb  <= '1;
      io_hn_wlast  <= b == len;
      do begin
        @(posedge clk);
        n++;
      end while (!hn_io_wready && n < timeout);
      if (!hn_io_wready) begin
        io_hn_wvalid <= 1'b0;
        return;
      end
    end
    io_hn_wvalid <= 1'b0;
    do begin
      @(posedge clk);
      n++;
    end while (!(hn_io_bvalid && hn_io_bid == id) && n < timeout);
    ok = hn_io_bvalid && hn_io_bid == id && hn_io_bresp == 2'b00;
  endtask

  task automatic axi_rd(logic [IoIdW-1:0] id, logic [AxiAddrW-1:0] addr, int len, output bit ok);
    int n;
    int beats;
    ok = 1'b0;
    io_hn_arvalid <= 1'b1;
    io_hn_arid <= id;
    io_hn_araddr <= addr;
    io_hn_arlen <= 8'(len);
    io_hn_arsize <= 3'd5;
    io_hn_arburst <= 2'd1;
    n = 0;
    do begin
      @(posedge clk);
      n++;
    end while (!hn_io_arready && n < timeout);
    io_hn_arvalid <= 1'b0;
    if (!hn_io_arready) return;
    beats = 0;
    while (n < timeout) begin
      @(posedge clk);
      n++;
      if (hn_io_rvalid && hn_io_rid == id) begin
        beats++;
        if (hn_io_rlast) break;
      end
    end
    ok = beats == len + 1;
  endtask

endmodule
