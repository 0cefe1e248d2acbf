module lhn_trk_pool_fv
  import lhn_pkg::*;
#(
    parameter int unsigned Trackers = 32,
    parameter int unsigned IdxW = $clog2(Trackers)
) (
    input logic                   clk,
    input logic                   rst_n,
    input quota_t                 ctrl_trk_quota,
    input logic                   issue_pool_core,
    input logic                   issue_pool_evict,
    input logic                   issue_pool_io,
    input dir_op_e                issue_pool_op,
    input logic    [     LaW-1:0] issue_pool_line,
    input logic    [   CoreW-1:0] issue_pool_core_id,
    input logic    [    TxnW-1:0] issue_pool_txn,
    input logic                   issue_pool_stage_load,
    input logic    [Trackers-1:0] issue_pool_stage_grant,
    input logic                   issue_pool_replay_d6,
    input logic    [    IdxW-1:0] issue_pool_op_trk_d6,
    input logic    [Trackers-1:0] lock_pool_head,
    input logic    [Trackers-1:0] lock_pool_wake,
    input logic    [Trackers-1:0] lock_pool_block,
    input logic                   lock_pool_rel_valid,
    input logic    [    IdxW-1:0] lock_pool_rel_trk,
    input logic                   lock_pool_move_valid,
    input logic    [    IdxW-1:0] lock_pool_move_trk,
    input logic                   dir_trk_bi_claim_d5,
    input logic    [     LaW-1:0] dir_trk_bi_line_d5,
    input logic                   walk_pool_queue,
    input dir_op_e                walk_pool_queue_op,
    input logic    [   CoreW-1:0] walk_pool_queue_core
);

  quota_t                            trk_ctrl_usage;
  logic    [  QuotaW-1:0]            trk_ing_core_free;
  logic    [  QuotaW-1:0]            pool_walk_used_evict;
  logic                              pool_issue_core_ok;
  logic                              pool_issue_evict_ok;
  logic                              pool_issue_io_ok;
  cls_e                              issue_pool_cls;
  logic                              pool_issue_alloc_any;
  logic    [    IdxW-1:0]            pool_issue_alloc_trk;
  logic                              pool_issue_alloc_gen;
  logic    [Trackers-1:0]            pool_issue_reissue;
  logic    [Trackers-1:0]            pool_issue_reissue_owned;
  logic    [Trackers-1:0]            pool_valid;
  logic    [Trackers-1:0]            pool_gen;
  cls_e    [Trackers-1:0]            pool_cls;
  dir_op_e [Trackers-1:0]            pool_op;
  logic    [Trackers-1:0][  LaW-1:0] pool_line;
  logic    [Trackers-1:0][CoreW-1:0] pool_core;
  logic    [Trackers-1:0][ TxnW-1:0] pool_txn;
  logic    [Trackers-1:0]            pool_needs_compack;
  logic    [Trackers-1:0]            pool_req_valid;
  logic    [Trackers-1:0]            pool_alloc;
  logic                              trk_dir_bi_avail;
  logic    [      IdxW:0]            trk_dir_bi_htag;
  logic    [    IdxW-1:0]            pool_spare_trk;
  logic    [Trackers-1:0]            lock_pool_free;

  assign issue_pool_cls = issue_pool_evict ? CLS_EVICT : issue_pool_io ? CLS_IO : CLS_CORE;

  always_comb begin
    lock_pool_free = '0;
    lock_pool_free[lock_pool_rel_trk] = lock_pool_rel_valid;
    lock_pool_free[lock_pool_move_trk] = lock_pool_free[lock_pool_move_trk] || lock_pool_move_valid;
  end

  lhn_trk_pool #(
      .Trackers(Trackers)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_trk_quota          (ctrl_trk_quota),
      .trk_ctrl_usage          (trk_ctrl_usage),
      .trk_ing_core_free       (trk_ing_core_free),
      .pool_walk_used_evict    (pool_walk_used_evict),
      .pool_issue_core_ok      (pool_issue_core_ok),
      .pool_issue_evict_ok     (pool_issue_evict_ok),
      .pool_issue_io_ok        (pool_issue_io_ok),
      .issue_pool_core         (issue_pool_core),
      .issue_pool_evict        (issue_pool_evict),
      .issue_pool_io           (issue_pool_io),
      .issue_pool_cls          (issue_pool_cls),
      .issue_pool_op           (issue_pool_op),
      .issue_pool_line         (issue_pool_line),
      .issue_pool_core_id      (issue_pool_core_id),
      .issue_pool_txn          (issue_pool_txn),
      .pool_issue_alloc_any    (pool_issue_alloc_any),
      .pool_issue_alloc_trk    (pool_issue_alloc_trk),
      .pool_issue_alloc_gen    (pool_issue_alloc_gen),
      .issue_pool_stage_load   (issue_pool_stage_load),
      .issue_pool_stage_grant  (issue_pool_stage_grant),
      .issue_pool_replay_d6    (issue_pool_replay_d6),
      .issue_pool_op_trk_d6    (issue_pool_op_trk_d6),
      .pool_issue_reissue      (pool_issue_reissue),
      .pool_issue_reissue_owned(pool_issue_reissue_owned),
      .pool_valid              (pool_valid),
      .pool_gen                (pool_gen),
      .pool_cls                (pool_cls),
      .pool_op                 (pool_op),
      .pool_line               (pool_line),
      .pool_core               (pool_core),
      .pool_txn                (pool_txn),
      .pool_needs_compack      (pool_needs_compack),
      .pool_req_valid          (pool_req_valid),
      .pool_alloc              (pool_alloc),
      .lock_pool_head          (lock_pool_head),
      .lock_pool_wake          (lock_pool_wake),
      .lock_pool_block         (lock_pool_block),
      .lock_pool_free          (lock_pool_free),
      .lock_pool_rel_valid     (lock_pool_rel_valid),
      .lock_pool_rel_trk       (lock_pool_rel_trk),
      .lock_pool_move_valid    (lock_pool_move_valid),
      .lock_pool_move_trk      (lock_pool_move_trk),
      .trk_dir_bi_avail        (trk_dir_bi_avail),
      .trk_dir_bi_htag         (trk_dir_bi_htag),
      .pool_spare_trk          (pool_spare_trk),
      .dir_trk_bi_claim_d5     (dir_trk_bi_claim_d5),
      .dir_trk_bi_line_d5      (dir_trk_bi_line_d5),
      .walk_pool_queue         (walk_pool_queue),
      .walk_pool_queue_op      (walk_pool_queue_op),
      .walk_pool_queue_core    (walk_pool_queue_core)
  );

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // The issue unit allocates one class at a time and only when its class may grow, the lock
  // frees a held tracker once by release or move, and the spare is claimed only while held.
  logic spare_held;

  assign spare_held = trk_dir_bi_avail;

  always_comb begin
    if (rst_n) begin
      assume (2'(issue_pool_core) + 2'(issue_pool_evict) + 2'(issue_pool_io) <= 2'd1);
      assume (!issue_pool_core || (pool_issue_core_ok && pool_issue_alloc_any));
      assume (!issue_pool_evict || (pool_issue_evict_ok && pool_issue_alloc_any));
      assume (!issue_pool_io || (pool_issue_io_ok && pool_issue_alloc_any));
      assume (!lock_pool_rel_valid || (pool_valid[lock_pool_rel_trk] &&
                                       !(spare_held && (pool_spare_trk == lock_pool_rel_trk))));
      assume (!lock_pool_move_valid || (pool_valid[lock_pool_move_trk] &&
                                        !(spare_held && (pool_spare_trk == lock_pool_move_trk))));
      assume (!(lock_pool_rel_valid && lock_pool_move_valid &&
                (lock_pool_rel_trk == lock_pool_move_trk)));
      assume (!(dir_trk_bi_claim_d5 || walk_pool_queue) || spare_held);
      assume (!(dir_trk_bi_claim_d5 && walk_pool_queue));
    end
  end

  // trackers held, by class
  logic [QuotaW-1:0] held_core;
  logic [QuotaW-1:0] held_io;
  logic [QuotaW-1:0] held_evict;
  logic [QuotaW-1:0] held_all;

  always_comb begin
    held_core = '0;
    held_io = '0;
    held_evict = '0;
    held_all = '0;
    for (int t = 0; t < Trackers; t++) begin
      held_all = held_all + QuotaW'(pool_valid[t]);
      held_core = held_core + QuotaW'(pool_valid[t] && (pool_cls[t] == CLS_CORE));
      held_io = held_io + QuotaW'(pool_valid[t] && (pool_cls[t] == CLS_IO));
      held_evict = held_evict + QuotaW'(pool_valid[t] && (pool_cls[t] == CLS_EVICT));
    end
  end

  always_comb begin
    if (rst_n) begin
      // an allocation takes one tracker that nobody holds
      assert ((pool_alloc & (pool_alloc - 1'b1)) == '0);
      assert ((pool_alloc & pool_valid) == '0);

      // usage counts and the free count agree with the trackers held
      assert (trk_ctrl_usage.core == held_core);
      assert (trk_ctrl_usage.io == held_io);
      assert (trk_ctrl_usage.evict == held_evict);
      assert (held_all == held_core + held_io + held_evict);
      assert (u_dut.free_count_q == QuotaW'(Trackers) - held_all);

      // the spare is a held eviction-class tracker
      if (spare_held) begin
        assert (pool_valid[pool_spare_trk] && (pool_cls[pool_spare_trk] == CLS_EVICT));
      end
    end
  end

endmodule
