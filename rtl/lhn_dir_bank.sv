module lhn_dir_bank
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // directory clear after reset
    input logic            init_valid,
    input logic [RowW-1:0] init_row,

    // d1 lookup
    input logic            lookup_valid,
    input logic [RowW-1:0] lookup_row,

    // d5 row write
    input logic                post_valid,
    input logic     [RowW-1:0] post_row,
    input dir_row_t            post_data,

    // posted write slot
    output logic            slot_valid,
    output logic [RowW-1:0] slot_row,
    output logic            slot_drain,

    // d2 read data
    output dir_row_t read_data
);

  localparam int unsigned MacroW = 256;
  localparam int unsigned NumMacros = DirRowW / MacroW;

  logic                   slot_valid_q;
  logic     [   RowW-1:0] slot_row_q;
  dir_row_t               slot_data_q;
  logic                   ram_ce;
  logic                   ram_we;
  logic     [   RowW-1:0] ram_addr;
  logic     [DirRowW-1:0] ram_wdata;
  logic     [DirRowW-1:0] ram_rdata;

  // port owner: clear, then lookup, then posted write
  always_comb begin
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = lookup_row;
    slot_drain = 1'b0;
    if (init_valid) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_row;
    end else if (lookup_valid) begin
      ram_ce = 1'b1;
    end else if (slot_valid_q) begin
      ram_ce = 1'b1;
      ram_we = 1'b1;
      ram_addr = slot_row_q;
      slot_drain = 1'b1;
    end
  end

  assign ram_wdata = init_valid ? '0 : slot_data_q;

  // posted write slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_row_q   <= '0;
    end else begin
      if (post_valid || slot_drain) begin
        slot_valid_q <= post_valid;
      end
      if (post_valid) begin
        slot_row_q <= post_row;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (post_valid) begin
      slot_data_q <= post_data;
    end
  end

  assign slot_valid = slot_valid_q;
  assign slot_row   = slot_row_q;

  // five 256 x 256 macros side by side
  for (genvar macro = 0; macro < NumMacros; macro++) begin : g_macro
    lhn_ram_sp #(
        .Depth(DirRows),
        .Width(MacroW)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata[macro*MacroW+:MacroW]),
        .rdata(ram_rdata[macro*MacroW+:MacroW])
    );
  end

  assign read_data = ram_rdata;

endmodule
