// assertions sample rst_n in disable iff while the design resets with it
/* verilator lint_off SYNCASYNCNET */
module lhn_dir_resolve_chk
  import lhn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               valid_d4,
    input logic               hazard_d4,
    input logic               pass_d4,
    input logic [DirWays-1:0] hit_d4,
    input logic [DirWays-1:0] marker_d4,
    input logic [DirWays-1:0] locked_d4,
    input logic [DirWays-1:0] occupied_d4,
    input logic [DirWays-1:0] retired_d4,
    input logic               alloc_d4,
    input logic               victim_found_d4,
    input logic [   WayW-1:0] victim_way_d4,
    input logic               hit_any_d4,
    input logic [   WayW-1:0] hit_way_d4,
    input logic               load_d4,
    input logic               way_write_d4,
    input logic [   WayW-1:0] way_d4
);

  // markers never allocate
  a_marker_not_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
        (valid_d4 && !hazard_d4 && alloc_d4 && victim_found_d4) |-> !marker_d4[victim_way_d4]);

  // a victim is never retired, and is free or not locked
  a_victim_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_d4 && !hazard_d4 && !pass_d4 && alloc_d4 && victim_found_d4) |->
      (!retired_d4[victim_way_d4] &&
       (!occupied_d4[victim_way_d4] || !locked_d4[victim_way_d4])));

  // the hit way is the one hit
  a_hit_way_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
    (load_d4 && hit_any_d4) |-> hit_d4[hit_way_d4]);

  // a hit never allocates a second entry
  a_hit_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) (load_d4 && hit_any_d4) |-> !alloc_d4);

  // an operation writes only the way it hit or the one it allocated
  a_write_own_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    (load_d4 && !pass_d4 && way_write_d4) |->
      (alloc_d4 ? (way_d4 == victim_way_d4) : (hit_any_d4 && hit_d4[way_d4])));


endmodule
/* verilator lint_on SYNCASYNCNET */

bind lhn_dir_resolve lhn_dir_resolve_chk u_dir_resolve_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid_d4       (valid_d4),
    .hazard_d4      (hazard_d4),
    .pass_d4        (pass_d4),
    .hit_d4         (hit_d4),
    .marker_d4      (marker_d4),
    .locked_d4      (locked_d4),
    .occupied_d4    (occupied_d4),
    .retired_d4     (retired_d4),
    .alloc_d4       (alloc_d4),
    .victim_found_d4(victim_found_d4),
    .victim_way_d4  (victim_way_d4),
    .hit_any_d4     (hit_any_d4),
    .hit_way_d4     (hit_way_d4),
    .load_d4        (load_d4),
    .way_write_d4   (way_write_d4),
    .way_d4         (way_d4)
);
