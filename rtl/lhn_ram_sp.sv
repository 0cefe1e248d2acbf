module lhn_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

`ifdef LHN_ASAP7

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroW = 256;
  localparam int unsigned Tiles = (Width + MacroW - 1) / MacroW;
  localparam int unsigned PadW = Tiles * MacroW;

  logic [PadW-1:0] wdata_pad;
  logic [PadW-1:0] rdata_pad;

  if (Depth != MacroDepth) begin : g_bad_depth
    $error("lhn_ram_sp maps only a depth of 256 onto fakeram7_256x256");
  end

  assign wdata_pad = PadW'(wdata);
  assign rdata = rdata_pad[Width-1:0];

  // width tiled over one-port macros without a write mask
  for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata_pad[tile*MacroW+:MacroW]),
        .rd_out (rdata_pad[tile*MacroW+:MacroW])
    );
  end

`else

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk) begin
    if (ce && we) begin
      mem_q[addr] <= wdata;
    end
  end

  // read data is held until the next read
  always_ff @(posedge clk) begin
    if (ce && !we) begin
      rdata <= mem_q[addr];
    end
  end

`endif

endmodule
