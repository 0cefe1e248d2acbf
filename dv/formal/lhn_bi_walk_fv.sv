module lhn_bi_walk_fv
  import lhn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ctrl_bi_walk_valid,
    input walk_cmd_t              ctrl_bi_walk,
    input logic                   trk_bi_walk_ready,
    input logic                   dir_bi_walk_valid_d5,
    input logic                   dir_bi_walk_replay_d5,
    input logic      [  SetW-1:0] dir_bi_walk_set_d5,
    input logic      [    WayW:0] dir_bi_walk_left_d5,
    input logic                   trk_bi_walk_room,
    input logic      [QuotaW-1:0] trk_bi_walk_held,
    input logic                   trk_bi_walk_busy,
    input logic                   mesh_hn_rsp_valid
);

  localparam int unsigned PassGap = 4;
  localparam int unsigned SetsOpen = 8;

  logic       bi_ctrl_walk_ready;
  logic       bi_ctrl_walk_done;
  logic       bi_trk_walk_valid;
  dir_issue_t bi_trk_walk;

  lhn_bi_walk u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_bi_walk_valid   (ctrl_bi_walk_valid),
      .ctrl_bi_walk         (ctrl_bi_walk),
      .bi_ctrl_walk_ready   (bi_ctrl_walk_ready),
      .bi_ctrl_walk_done    (bi_ctrl_walk_done),
      .bi_trk_walk_valid    (bi_trk_walk_valid),
      .bi_trk_walk          (bi_trk_walk),
      .trk_bi_walk_ready    (trk_bi_walk_ready),
      .dir_bi_walk_valid_d5 (dir_bi_walk_valid_d5),
      .dir_bi_walk_replay_d5(dir_bi_walk_replay_d5),
      .dir_bi_walk_set_d5   (dir_bi_walk_set_d5),
      .dir_bi_walk_left_d5  (dir_bi_walk_left_d5),
      .trk_bi_walk_room     (trk_bi_walk_room),
      .trk_bi_walk_held     (trk_bi_walk_held),
      .trk_bi_walk_busy     (trk_bi_walk_busy),
      .mesh_hn_rsp_valid    (mesh_hn_rsp_valid)
  );

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // a result comes back for a set only while one is open
  always_comb begin
    if (rst_n) begin
      assume (!dir_bi_walk_valid_d5 || (u_dut.open_q != '0) || dir_bi_walk_replay_d5 ||
              (dir_bi_walk_left_d5 != '0));
    end
  end

  logic load;
  logic waiting;
  logic [2:0] since_load_q;
  logic [2:0] stall_q;

  assign load = u_dut.issue_new || u_dut.issue_revisit;

  // a pass that could go, its tracker class empty of walk back-invalidations
  assign waiting = u_dut.busy_q && !load && u_dut.pass_free && (trk_bi_walk_held == '0) &&
      (trk_bi_walk_room || (u_dut.kind_q == WALK_CLEAR)) &&
      (u_dut.revisit_valid || (!u_dut.visited && (u_dut.open_q < 4'(SetsOpen))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_load_q <= 3'(PassGap);
      stall_q <= '0;
    end else begin
      since_load_q <= load ? '0 : (since_load_q == 3'(PassGap)) ? since_load_q : since_load_q + 1'b1;
      stall_q <= waiting ? stall_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      // passes load at most every fourth cycle, so requests keep three issue slots of four
      if (load) begin
        assert (since_load_q >= 3'(PassGap - 1));
      end

      // a sweep or scan pass starts only within the response-in limit and the class room
      if (load && (u_dut.kind_q != WALK_CLEAR)) begin
        assert (trk_bi_walk_room && (trk_bi_walk_held < u_dut.rsp_limit_q));
      end

      // one walk back-invalidation is always allowed, and at most 14
      assert ((u_dut.rsp_limit_q >= QuotaW'(1)) && (u_dut.rsp_limit_q <= QuotaW'(14)));

      // a pass that can go waits at most for the gap
      assert (stall_q < 3'(PassGap));
    end
  end

endmodule
