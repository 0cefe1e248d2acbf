// The PDK gives this macro timing and layout views only. The model follows the contract of
// lhn_ram_sp: a write does not change the read port, and read data is held until the next read.
// An unknown enable or address with the macro selected destroys every row, as a real array
// would lose the cycle.
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] mem[256];

  integer row;

  always @(posedge clk) begin
    if (ce_in !== 1'b0 && (ce_in !== 1'b1 || ^{we_in, addr_in} === 1'bx)) begin
      for (row = 0; row < 256; row = row + 1) begin
        mem[row] <= 256'bx;
      end
      rd_out <= 256'bx;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
