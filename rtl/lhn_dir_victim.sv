module lhn_dir_victim
  import lhn_pkg::*;
#(
    parameter int unsigned HoldersW = CountW + 1,
    parameter int unsigned DataW    = 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [DirWays-1:0]               way_valid,
    input  logic [DirWays-1:0]               way_locked,
    input  logic [DirWays-1:0]               way_retired,
    input  logic [DirWays-1:0][HoldersW-1:0] way_holders,
    input  logic [DirWays-1:0][   DataW-1:0] way_data,
    input  logic                             advance,
    input  logic [   WayW-1:0]               advance_way,
    output logic                             found,
    output logic [   WayW-1:0]               way,
    output logic [  DataW-1:0]               data,
    output logic                             victim_valid
);

  localparam int unsigned KeyW = 1 + HoldersW + WayW;

  logic [     WayW-1:0]            start_q;
  logic [  DirWays-1:0]            free_way;
  logic [  DirWays-1:0]            evictable_way;
  logic [  DirWays-1:0][ KeyW-1:0] key_l0;
  logic [  DirWays-1:0][ WayW-1:0] way_l0;
  logic [DirWays/2-1:0][ KeyW-1:0] key_l1;
  logic [DirWays/2-1:0][ WayW-1:0] way_l1;
  logic [DirWays/4-1:0][ KeyW-1:0] key_l2;
  logic [DirWays/4-1:0][ WayW-1:0] way_l2;
  logic [DirWays/8-1:0][ KeyW-1:0] key_l3;
  logic [DirWays/8-1:0][ WayW-1:0] way_l3;
  logic [DirWays/2-1:0][DataW-1:0] data_l1;
  logic [DirWays/4-1:0][DataW-1:0] data_l2;
  logic [DirWays/8-1:0][DataW-1:0] data_l3;
  logic [     KeyW-1:0]            key_best;

  assign free_way = ~way_valid & ~way_retired;
  assign evictable_way = way_valid & ~way_locked & ~way_retired;

  // key: occupied, holders, distance from the round-robin start
  always_comb begin
    for (int unsigned index = 0; index < DirWays; index++) begin
      way_l0[index] = WayW'(index);
      if (free_way[index]) begin
        key_l0[index] = {1'b0, HoldersW'(0), WayW'(index) - start_q};
      end else if (evictable_way[index]) begin
        key_l0[index] = {1'b1, way_holders[index], WayW'(index) - start_q};
      end else begin
        key_l0[index] = '1;
      end
    end
  end

  // Minimum over a balanced tree, keys are unique. The way's data is carried along with its
  // key, because a select by the winning way after the tree is too slow for the cycle.
  always_comb begin
    for (int unsigned index = 0; index < DirWays / 2; index++) begin
      if (key_l0[2*index+1] < key_l0[2*index]) begin
        key_l1[index]  = key_l0[2*index+1];
        way_l1[index]  = way_l0[2*index+1];
        data_l1[index] = way_data[2*index+1];
      end else begin
        key_l1[index]  = key_l0[2*index];
        way_l1[index]  = way_l0[2*index];
        data_l1[index] = way_data[2*index];
      end
    end
    for (int unsigned index = 0; index < DirWays / 4; index++) begin
      if (key_l1[2*index+1] < key_l1[2*index]) begin
        key_l2[index]  = key_l1[2*index+1];
        way_l2[index]  = way_l1[2*index+1];
        data_l2[index] = data_l1[2*index+1];
      end else begin
        key_l2[index]  = key_l1[2*index];
        way_l2[index]  = way_l1[2*index];
        data_l2[index] = data_l1[2*index];
      end
    end
    for (int unsigned index = 0; index < DirWays / 8; index++) begin
      if (key_l2[2*index+1] < key_l2[2*index]) begin
        key_l3[index]  = key_l2[2*index+1];
        way_l3[index]  = way_l2[2*index+1];
        data_l3[index] = data_l2[2*index+1];
      end else begin
        key_l3[index]  = key_l2[2*index];
        way_l3[index]  = way_l2[2*index];
        data_l3[index] = data_l2[2*index];
      end
    end
    if (key_l3[1] < key_l3[0]) begin
      key_best = key_l3[1];
      way      = way_l3[1];
      data     = data_l3[1];
    end else begin
      key_best = key_l3[0];
      way      = way_l3[0];
      data     = data_l3[0];
    end
  end

  // a real key never reaches all ones, because holders stay below 127
  assign found = (key_best != '1);
  assign victim_valid = key_best[KeyW-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (advance) begin
      start_q <= advance_way + 1'b1;
    end
  end

endmodule
