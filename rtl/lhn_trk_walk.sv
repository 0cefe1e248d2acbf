module lhn_trk_walk
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // quota and eviction-class use
    // only the eviction quota bounds walks
    /* verilator lint_off UNUSEDSIGNAL */
    input quota_t              ctrl_trk_quota,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [QuotaW-1:0] pool_walk_used_evict,

    // issue register
    input logic       pool_walk_issue_valid_d1,
    input logic       pool_walk_pass_valid_d1,
    // a pass carries its set, kind and core only
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_issue_t pool_walk_issue_d1,
    /* verilator lint_on UNUSEDSIGNAL */

    // tracker pool
    input logic [NumTrk-1:0][LaW-1:0] pool_walk_line,
    input logic [NumTrk-1:0]          pool_walk_gen,
    input logic [  TrkW-1:0]          pool_walk_spare_trk,

    // back-invalidations started by a pass in d5
    input logic            dir_trk_bi_claim_d5,
    input logic            dir_trk_bi_queue_d5,
    input logic [WayW-1:0] dir_trk_bi_way_d5,

    // trackers and completion entries leaving
    input logic [NumTrk-1:0] lock_walk_free,
    input logic              lock_walk_rel_valid,
    input logic [  TrkW-1:0] lock_walk_rel_trk,
    input logic              lock_walk_move_valid,
    input logic [  TrkW-1:0] lock_walk_move_trk,
    input logic              lock_walk_cmp_rel_valid,
    input logic [ HtagW-1:0] lock_walk_cmp_rel_htag,

    // to the pool
    output logic                walk_pool_queue,
    output dir_op_e             walk_pool_queue_op,
    output logic    [CoreW-1:0] walk_pool_queue_core,

    // to the pipeline and the engine
    output logic [DirWays-1:0] trk_dir_walk_ways_d2,
    output logic               trk_dir_walk_room,
    output logic               trk_bi_walk_room,
    output logic [ QuotaW-1:0] trk_bi_walk_held,
    output logic               trk_bi_walk_busy
);

  localparam int unsigned SumW = QuotaW + 1;
  localparam int unsigned CmpCountW = CmpW + 1;

  // pass shadow, d2 to d5
  logic    [          5:2]            pass_q;
  dir_op_e [          5:2]            pass_op_q;
  logic    [          5:2][CoreW-1:0] pass_core_q;

  // walk trackers
  logic    [   NumTrk-1:0]            walk_q;
  logic    [   NumTrk-1:0]            queued_q;
  logic    [   NumTrk-1:0][ WayW-1:0] way_q;
  logic    [   NumTrk-1:0][      1:0] cmp_q;
  logic    [   QuotaW-1:0]            held_q;
  logic    [CmpCountW-1:0]            cmp_count_q;
  logic                               start;
  logic                               rel_walk;
  logic                               move_walk;
  logic                               cmp_rel_walk;
  logic    [     TrkW-1:0]            cmp_rel_trk;
  logic                               cmp_rel_gen;
  logic    [  DirWays-1:0]            ways_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= '0;
    end else begin
      pass_q <= {pass_q[4:2], pool_walk_pass_valid_d1};
    end
  end

  always_ff @(posedge clk) begin
    pass_op_q[2]   <= pool_walk_issue_d1.op;
    pass_op_q[3]   <= pass_op_q[2];
    pass_op_q[4]   <= pass_op_q[3];
    pass_op_q[5]   <= pass_op_q[4];
    pass_core_q[2] <= pool_walk_issue_d1.req_core;
    pass_core_q[3] <= pass_core_q[2];
    pass_core_q[4] <= pass_core_q[3];
    pass_core_q[5] <= pass_core_q[4];
  end

  // d5 pass result
  assign start = pass_q[5] && (dir_trk_bi_claim_d5 || dir_trk_bi_queue_d5);
  assign walk_pool_queue = pass_q[5] && dir_trk_bi_queue_d5;
  assign walk_pool_queue_op = pass_op_q[5];
  assign walk_pool_queue_core = pass_core_q[5];

  // leaving trackers and completion entries
  assign rel_walk = lock_walk_rel_valid && walk_q[lock_walk_rel_trk];
  assign move_walk = lock_walk_move_valid && walk_q[lock_walk_move_trk];
  assign cmp_rel_trk = lock_walk_cmp_rel_htag[TrkW-1:0];
  assign cmp_rel_gen = lock_walk_cmp_rel_htag[TrkW];
  assign cmp_rel_walk = lock_walk_cmp_rel_valid && cmp_q[cmp_rel_trk][cmp_rel_gen];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q   <= '0;
      queued_q <= '0;
      way_q    <= '0;
      cmp_q    <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (lock_walk_free[t]) begin
          walk_q[t]   <= 1'b0;
          queued_q[t] <= 1'b0;
        end
        if (start && (pool_walk_spare_trk == TrkW'(t))) begin
          walk_q[t]   <= 1'b1;
          queued_q[t] <= dir_trk_bi_queue_d5;
          way_q[t]    <= dir_trk_bi_way_d5;
        end
      end
      if (move_walk) begin
        cmp_q[lock_walk_move_trk][pool_walk_gen[lock_walk_move_trk]] <= 1'b1;
      end
      if (cmp_rel_walk) begin
        cmp_q[cmp_rel_trk][cmp_rel_gen] <= 1'b0;
      end
    end
  end

  // counts of walk back-invalidations in trackers and in completion entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      cmp_count_q <= '0;
    end else begin
      held_q <= held_q + QuotaW'(start) - QuotaW'(rel_walk) - QuotaW'(move_walk);
      cmp_count_q <= cmp_count_q + CmpCountW'(move_walk) - CmpCountW'(cmp_rel_walk);
    end
  end

  assign trk_bi_walk_held = held_q;
  assign trk_bi_walk_busy = (held_q != '0) || (cmp_count_q != '0);

  // half of the eviction quota at most, and never the last trackers kept for notices
  assign trk_dir_walk_room = (held_q < (ctrl_trk_quota.evict >> 1)) &&
      ((SumW'(pool_walk_used_evict) + SumW'(EvictKeepFromBi)) <= SumW'(ctrl_trk_quota.evict));
  assign trk_bi_walk_room = trk_dir_walk_room;

  // ways of the issued set that already have a queued back-invalidation
  always_comb begin
    ways_d1 = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (queued_q[t] && (la_set(pool_walk_line[t]) == la_set(pool_walk_issue_d1.line))) begin
        ways_d1[way_q[t]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_dir_walk_ways_d2 <= '0;
    end else begin
      trk_dir_walk_ways_d2 <= pool_walk_issue_valid_d1 ? ways_d1 : '0;
    end
  end

endmodule
