module lhn_bi_engine
  import lhn_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      dir_bi_valid_d6,
    input  snp_disp_t dir_bi_snp_d6,
    output logic      bi_snp_valid,
    output snp_disp_t bi_snp_disp,
    input  logic      snp_bi_ready,

    // walks
    input  logic      ctrl_bi_walk_valid,
    input  walk_cmd_t ctrl_bi_walk,
    output logic      bi_ctrl_walk_ready,
    output logic      bi_ctrl_walk_done,

    // passes
    output logic                    bi_trk_walk_valid,
    output dir_issue_t              bi_trk_walk,
    input  logic                    trk_bi_walk_ready,
    input  logic                    dir_bi_walk_valid_d5,
    input  logic                    dir_bi_walk_replay_d5,
    input  logic       [  SetW-1:0] dir_bi_walk_set_d5,
    input  logic       [    WayW:0] dir_bi_walk_left_d5,
    input  logic                    trk_bi_walk_room,
    input  logic       [QuotaW-1:0] trk_bi_walk_held,
    input  logic                    trk_bi_walk_busy,
    input  logic                    mesh_hn_rsp_valid
);

  localparam int unsigned VictimDepth = VictimQueueDepth;
  localparam int unsigned VictimCountW = $clog2(VictimDepth + 1);
  localparam int unsigned DispW = $bits(snp_disp_t);

  // request sources, victims first
  typedef enum logic [0:0] {SRC_VICTIM = 1'b0} bi_src_e;
  localparam int unsigned NumSources = 1;

  // conflict victims
  // read only by the checker, because the tracker offers no spare to a claim that finds no entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic      victim_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      victim_valid;
  snp_disp_t victim_disp;
  logic      victim_pop;

  // the fill level is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  lhn_fifo #(
      .Width (DispW),
      .Depth (VictimDepth),
      .CountW(VictimCountW)
  ) u_victim_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dir_bi_valid_d6),
      .push_data (dir_bi_snp_d6),
      .push_ready(victim_push_ready),
      .pop_valid (victim_valid),
      .pop_data  (victim_disp),
      .pop_ready (victim_pop),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // source arbitration
  logic      [NumSources-1:0] source_valid;
  snp_disp_t [NumSources-1:0] source_disp;
  logic      [NumSources-1:0] arb_grant;
  logic      [NumSources-1:0] source_grant;
  logic      [NumSources-1:0] held_grant_q;
  logic                       held_q;
  logic                       offer_taken;

  assign source_valid[SRC_VICTIM] = victim_valid;
  assign source_disp[SRC_VICTIM] = victim_disp;
  assign offer_taken = bi_snp_valid && snp_bi_ready;

  if (NumSources > 1) begin : g_arb
    lhn_rr_arb #(
        .Width(NumSources)
    ) u_source_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (source_valid),
        .advance(offer_taken),
        .grant  (arb_grant)
    );
  end else begin : g_single
    assign arb_grant = source_valid;
  end

  // a refused offer is held, because snoop issue may have sent part of it
  assign source_grant = held_q ? held_grant_q : arb_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_grant_q <= '0;
    end else begin
      held_q <= bi_snp_valid && !snp_bi_ready;
      if (!held_q) begin
        held_grant_q <= arb_grant;
      end
    end
  end

  always_comb begin
    bi_snp_valid = 1'b0;
    bi_snp_disp  = '0;
    for (int i = 0; i < NumSources; i++) begin
      if (source_grant[i] && source_valid[i]) begin
        bi_snp_valid = 1'b1;
        bi_snp_disp  = source_disp[i];
      end
    end
  end

  assign victim_pop = offer_taken && source_grant[SRC_VICTIM];

  // sweeps, scans and marker clears
  lhn_bi_walk u_walk (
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

endmodule
