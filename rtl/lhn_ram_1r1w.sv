module lhn_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,

    input logic             wr_en,
    input logic [AddrW-1:0] wr_addr,
    input logic [Width-1:0] wr_data,
    input logic [Width-1:0] wr_mask,

    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

`ifdef LHN_ASAP7

  // register-file macros, 64 bits wide with a bit mask
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 128;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadW = Cols * MacroWidth;
  localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [   PadW-1:0]           wr_data_pad;
  logic [   PadW-1:0]           wr_mask_pad;
  logic [   Rows-1:0][PadW-1:0] row_rd_data;
  logic [RowSelW-1:0]           rd_row_q;
  logic [   PadW-1:0]           rd_data_pad;

  assign wr_data_pad = PadW'(wr_data);
  assign wr_mask_pad = PadW'(wr_mask);

  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic row_wr_en;
    logic row_rd_en;

    if (Rows > 1) begin : g_sel
      assign row_wr_en = wr_en && (wr_addr[AddrW-1:MacroAddrW] == RowSelW'(row));
      assign row_rd_en = rd_en && (rd_addr[AddrW-1:MacroAddrW] == RowSelW'(row));
    end else begin : g_one
      assign row_wr_en = wr_en;
      assign row_rd_en = rd_en;
    end

    for (genvar col = 0; col < Cols; col++) begin : g_col
      if (MacroDepth == 64) begin : g_64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (MacroAddrW'(wr_addr)),
            .wdata_in (wr_data_pad[col*MacroWidth+:MacroWidth]),
            .wmask_in (wr_mask_pad[col*MacroWidth+:MacroWidth]),
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (MacroAddrW'(rd_addr)),
            .rdata_out(row_rd_data[row][col*MacroWidth+:MacroWidth])
        );
      end else begin : g_128
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (MacroAddrW'(wr_addr)),
            .wdata_in (wr_data_pad[col*MacroWidth+:MacroWidth]),
            .wmask_in (wr_mask_pad[col*MacroWidth+:MacroWidth]),
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (MacroAddrW'(rd_addr)),
            .rdata_out(row_rd_data[row][col*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  // row select follows the registered read
  if (Rows > 1) begin : g_row_sel
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_addr[AddrW-1:MacroAddrW];
      end
    end
  end else begin : g_row_one
    assign rd_row_q = '0;
  end

  assign rd_data_pad = row_rd_data[rd_row_q];
  assign rd_data = rd_data_pad[Width-1:0];

`else

  logic [Width-1:0] mem_q[Depth];

  // a read of the row written in the same cycle returns the old contents
  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= (mem_q[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem_q[rd_addr];
    end
  end

`endif

endmodule
