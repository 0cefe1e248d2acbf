// The PDK gives this macro timing and layout views only. The model follows the contract of
// lhn_ram_1r1w: a bit-masked write, a registered read that is held until the next read, and a
// read of the row written at the same edge that returns the old contents. An unknown enable or
// address destroys every row.
module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[128];

  integer row;

  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && (wen_in !== 1'b1 || ^waddr_in === 1'bx)) begin
      for (row = 0; row < 128; row = row + 1) begin
        mem[row] <= 64'bx;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in !== 1'b0 && (ren_in !== 1'b1 || ^raddr_in === 1'bx)) begin
      rdata_out <= 64'bx;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
