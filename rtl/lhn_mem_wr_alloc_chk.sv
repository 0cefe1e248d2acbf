// rst_n gates every property through disable iff as well as resetting the design's flops
/* verilator lint_off SYNCASYNCNET */
module lhn_mem_wr_alloc_chk
  import lhn_pkg::*;
#(
    parameter int unsigned Lines = NumWdb
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumClasses-1:0] mem_dir_wdb_avail,
    input logic [     Lines-1:0] free_q,
    input logic                  offer_valid_q,
    input logic [      WdbW-1:0] offer_slot_q,
    input logic [      WdbW-1:0] offer_prev_q,
    input logic                  io_valid_q,
    input logic [      WdbW-1:0] io_slot_q
);

  // offers name free lines, never the same one
  io_offer_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) io_valid_q |-> free_q[io_slot_q]);

  dir_offer_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid_q |-> free_q[offer_slot_q]);

  offers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_valid_q && offer_valid_q |-> io_slot_q != offer_slot_q);

  // the line offered last cycle, which the pipeline may take now, is free and offered to no one
  previous_offer_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      mem_dir_wdb_avail != '0
  ) |-> free_q[offer_prev_q] && !(io_valid_q && (io_slot_q == offer_prev_q)) &&
      !(offer_valid_q && (offer_slot_q == offer_prev_q)));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lhn_mem_wr_alloc lhn_mem_wr_alloc_chk #(
    .Lines(Lines)
) u_mem_wr_alloc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .mem_dir_wdb_avail(mem_dir_wdb_avail),
    .free_q           (free_q),
    .offer_valid_q    (offer_valid_q),
    .offer_slot_q     (offer_slot_q),
    .offer_prev_q     (offer_prev_q),
    .io_valid_q       (io_valid_q),
    .io_slot_q        (io_slot_q)
);
