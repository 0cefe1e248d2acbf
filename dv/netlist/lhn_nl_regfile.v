// The PDK gives the register file macros timing and layout views only. The model follows the
// contract of lhn_ram_1r1w: a bit-masked write, a registered read that is held until the next
// read, and a read of the row written at the same edge that returns the old contents. An
// unknown enable or address destroys every row.
module lhn_nl_regfile #(
    parameter integer Rows = 64,
    parameter integer Bits = 64,
    parameter integer AddrBits = $clog2(Rows)
) (
    input  wire                wclk,
    input  wire                wen_in,
    input  wire [AddrBits-1:0] waddr_in,
    input  wire [    Bits-1:0] wdata_in,
    input  wire [    Bits-1:0] wmask_in,
    input  wire                rclk,
    input  wire                ren_in,
    input  wire [AddrBits-1:0] raddr_in,
    output reg  [    Bits-1:0] rdata_out
);

  reg [Bits-1:0] mem[Rows];

  integer row;

  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && (wen_in !== 1'b1 || ^waddr_in === 1'bx)) begin
      for (row = 0; row < Rows; row = row + 1) begin
        mem[row] <= {Bits{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in !== 1'b0 && (ren_in !== 1'b1 || ^raddr_in === 1'bx)) begin
      rdata_out <= {Bits{1'bx}};
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
