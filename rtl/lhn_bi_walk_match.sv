module lhn_bi_walk_match
  import lhn_pkg::*;
(
    input logic clk,

    // d3 row
    input logic                   load_d3,
    input dir_op_e                op_d3,
    input logic     [  CoreW-1:0] core_d3,
    input dir_tag_t [DirWays-1:0] tag_d3,
    input dir_shr_t [DirWays-1:0] shr_d3,
    input logic     [DirWays-1:0] tag_bad_d3,

    // d4 choice
    input  dir_op_e               op_d4,
    input  logic    [DirWays-1:0] retired_d4,
    input  logic    [DirWays-1:0] locked_d4,
    input  logic    [DirWays-1:0] walk_ways_d4,
    input  logic    [DirWays-1:0] hit_d4,
    output logic                  found_d4,
    output logic    [   WayW-1:0] way_d4,
    output logic                  way_locked_d4,
    output logic    [     WayW:0] left_d4,
    output logic                  hit_match_d4
);

  logic [DirWays-1:0] names_d3;
  logic [DirWays-1:0] match_d3;
  logic [DirWays-1:0] match_d4;
  logic [DirWays-1:0] cond_d4;
  logic [DirWays-1:0] cand_d4;
  logic [DirWays-1:0] free_d4;
  logic [DirWays-1:0] held_d4;
  logic [DirWays-1:0] pick_d4;
  logic               sweep_d3;
  logic               scan_d3;
  logic               sweep_d4;

  // entries that name the core, pointers of a pointer entry or the owner of a counted one
  always_comb begin
    for (int unsigned way = 0; way < DirWays; way++) begin
      names_d3[way] = 1'b0;
      if (shr_d3[way].mode == MODE_POINTER) begin
        for (int unsigned ptr = 0; ptr < NumPtrs; ptr++) begin
          if ((shr_d3[way].count > CountW'(ptr)) && (shr_d3[way].ptr[ptr] == core_d3)) begin
            names_d3[way] = 1'b1;
          end
        end
      end else if (shr_d3[way].mode == MODE_COUNTED) begin
        names_d3[way] = (shr_d3[way].state != DST_S) && (shr_d3[way].ptr[0] == core_d3);
      end
    end
  end

  assign sweep_d3 = (op_d3 == OP_SWEEP);
  assign scan_d3  = (op_d3 == OP_SCAN);

  always_comb begin
    for (int unsigned way = 0; way < DirWays; way++) begin
      match_d3[way] = tag_d3[way].valid && !tag_bad_d3[way] &&
          (sweep_d3 || (scan_d3 && names_d3[way]));
    end
  end

  always_ff @(posedge clk) begin
    if (load_d3) begin
      match_d4 <= match_d3;
    end
  end

  // the retired mask is taken live, so a way re-enabled during a sweep is left alone
  assign sweep_d4 = (op_d4 == OP_SWEEP);
  assign cond_d4 = match_d4 & (sweep_d4 ? retired_d4 : {DirWays{1'b1}});
  assign cand_d4 = cond_d4 & ~walk_ways_d4;
  assign free_d4 = cand_d4 & ~locked_d4;
  assign held_d4 = cand_d4 & locked_d4;

  // unlocked ways first, lowest way first
  assign pick_d4 = (free_d4 != '0) ? (free_d4 & (~free_d4 + 1'b1)) : (held_d4 & (~held_d4 + 1'b1));
  assign found_d4 = (cand_d4 != '0);
  assign way_locked_d4 = (free_d4 == '0);

  always_comb begin
    way_d4  = '0;
    left_d4 = '0;
    for (int unsigned way = 0; way < DirWays; way++) begin
      way_d4  = way_d4 | (WayW'(way) & {WayW{pick_d4[way]}});
      left_d4 = left_d4 + (WayW + 1)'(cand_d4[way]);
    end
  end

  // a queued back-invalidation acts only while its entry still matches
  assign hit_match_d4 = (hit_d4 & cond_d4) != '0;

endmodule
