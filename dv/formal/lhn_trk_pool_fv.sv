module lhn_trk_pool_fv
  import lhn_pkg::*;
#(
    parameter int unsigned Trackers = 8,
    parameter logic [QuotaW-1:0] CoreReserve = 7'd2,
    parameter logic [QuotaW-1:0] IoReserve = 7'd1,
    parameter logic [QuotaW-1:0] EvictReserve = 7'd2,
    parameter logic [QuotaW-1:0] EvictKeep = 7'd1,
    parameter int unsigned IdxW = $clog2(Trackers)
) (
    input logic clk,
    input logic rst_n,

    // choices of the surroundings
    input quota_t                 ctrl_trk_quota,
    input logic                   issue_core,
    input logic                   issue_evict,
    input logic                   issue_io,
    input logic                   rel_valid,
    input logic    [    IdxW-1:0] rel_trk,
    input logic                   move_valid,
    input logic    [    IdxW-1:0] move_trk,
    input logic    [Trackers-1:0] lock_block,
    input logic    [Trackers-1:0] lock_head,
    input logic    [Trackers-1:0] lock_wake,
    input logic                   stage_load,
    input logic    [Trackers-1:0] stage_grant,
    input logic                   replay_d6,
    input logic    [    IdxW-1:0] op_trk_d6,
    input logic                   bi_claim_d5,
    input logic    [     LaW-1:0] bi_line_d5,
    input logic                   walk_queue,
    input dir_op_e                walk_queue_op,
    input logic    [   CoreW-1:0] walk_queue_core
);

  localparam cls_e ClsUnused = cls_e'(2'd3);

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // pool ports
  quota_t                 usage;
  logic    [  QuotaW-1:0] core_free;
  logic    [  QuotaW-1:0] walk_used_evict;
  logic                   core_ok;
  logic                   evict_ok;
  logic                   io_ok;
  cls_e                   issue_cls;
  logic                   alloc_any;
  logic    [    IdxW-1:0] alloc_trk;
  logic                   alloc_gen;
  logic    [Trackers-1:0] reissue;
  logic    [Trackers-1:0] reissue_owned;
  logic    [Trackers-1:0] pool_valid;
  logic    [Trackers-1:0] pool_gen;
  cls_e    [Trackers-1:0] pool_cls;
  dir_op_e [Trackers-1:0] pool_op;
  logic    [Trackers-1:0] needs_compack;
  logic    [Trackers-1:0] req_valid;
  logic    [Trackers-1:0] pool_alloc;
  logic    [Trackers-1:0] pool_held;
  logic    [Trackers-1:0] lock_free;
  logic                   bi_avail;
  logic    [      IdxW:0] bi_htag;
  logic    [    IdxW-1:0] spare_trk;

  assign issue_cls = issue_evict ? CLS_EVICT : issue_io ? CLS_IO : CLS_CORE;

  always_comb begin
    lock_free = '0;
    if (rel_valid) begin
      lock_free[rel_trk] = 1'b1;
    end
    if (move_valid) begin
      lock_free[move_trk] = 1'b1;
    end
  end

  lhn_trk_pool #(
      .Trackers    (Trackers),
      .CoreReserve (CoreReserve),
      .IoReserve   (IoReserve),
      .EvictReserve(EvictReserve),
      .EvictKeep   (EvictKeep)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_trk_quota          (ctrl_trk_quota),
      .trk_ctrl_usage          (usage),
      .trk_ing_core_free       (core_free),
      .pool_walk_used_evict    (walk_used_evict),
      .pool_issue_core_ok      (core_ok),
      .pool_issue_evict_ok     (evict_ok),
      .pool_issue_io_ok        (io_ok),
      .issue_pool_core         (issue_core),
      .issue_pool_evict        (issue_evict),
      .issue_pool_io           (issue_io),
      .issue_pool_cls          (issue_cls),
      .issue_pool_op           (OP_READ_SHARED),
      .issue_pool_line         ('0),
      .issue_pool_core_id      ('0),
      .issue_pool_txn          ('0),
      .pool_issue_alloc_any    (alloc_any),
      .pool_issue_alloc_trk    (alloc_trk),
      .pool_issue_alloc_gen    (alloc_gen),
      .issue_pool_stage_load   (stage_load),
      .issue_pool_stage_grant  (stage_grant),
      .issue_pool_replay_d6    (replay_d6),
      .issue_pool_op_trk_d6    (op_trk_d6),
      .pool_issue_reissue      (reissue),
      .pool_issue_reissue_owned(reissue_owned),
      .pool_valid              (pool_valid),
      .pool_gen                (pool_gen),
      .pool_cls                (pool_cls),
      .pool_op                 (pool_op),
      .pool_line               (),
      .pool_core               (),
      .pool_txn                (),
      .pool_needs_compack      (needs_compack),
      .pool_req_valid          (req_valid),
      .pool_alloc              (pool_alloc),
      .pool_held               (pool_held),
      .pool_held_req_valid     (),
      .pool_held_core          (),
      .lock_pool_head          (lock_head),
      .lock_pool_wake          (lock_wake),
      .lock_pool_block         (lock_block),
      .lock_pool_free          (lock_free),
      .lock_pool_rel_valid     (rel_valid),
      .lock_pool_rel_trk       (rel_trk),
      .lock_pool_move_valid    (move_valid),
      .lock_pool_move_trk      (move_trk),
      .trk_dir_bi_avail        (bi_avail),
      .trk_dir_bi_htag         (bi_htag),
      .pool_spare_trk          (spare_trk),
      .dir_trk_bi_claim_d5     (bi_claim_d5),
      .dir_trk_bi_line_d5      (bi_line_d5),
      .walk_pool_queue         (walk_queue),
      .walk_pool_queue_op      (walk_queue_op),
      .walk_pool_queue_core    (walk_queue_core)
  );

  // Ledger of the surroundings: a tracker is held from the cycle it is chosen until the lock
  // frees it or, for a spare that nothing has claimed, until the pool gives it back. The spare
  // back-invalidation tracker is held but not yet in use. The pool writes a chosen tracker in
  // the next cycle.
  logic [Trackers-1:0] held_q;
  logic [Trackers-1:0] held_bi_q;
  cls_e [Trackers-1:0] held_cls_q;
  logic [Trackers-1:0] held_gen_q;
  logic [Trackers-1:0] in_use;
  logic [Trackers-1:0] spare_mask;
  logic [Trackers-1:0] chosen;
  logic [Trackers-1:0] chosen_q;
  logic [  QuotaW-1:0] held_core;
  logic [  QuotaW-1:0] held_io;
  logic [  QuotaW-1:0] held_evict;
  logic [  QuotaW-1:0] held_bi;
  logic [  QuotaW-1:0] held_notices;
  logic [  QuotaW-1:0] held_all;
  logic [  QuotaW-1:0] free_count;
  cls_e                alloc_cls;
  logic                issue_any;

  assign issue_any = issue_core || issue_evict || issue_io;

  always_comb begin
    chosen = '0;
    if (issue_any) begin
      chosen[alloc_trk] = 1'b1;
    end else if (u_dut.spare_fill) begin
      chosen = u_dut.alloc_high;
    end
  end

  always_comb begin
    spare_mask = '0;
    spare_mask[spare_trk] = u_dut.spare_valid_q;
    in_use = held_q & ~spare_mask & ~chosen_q;
  end

  assign alloc_cls = issue_any ? issue_cls : CLS_EVICT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_bi_q <= '0;
      held_cls_q <= {Trackers{CLS_CORE}};
      held_gen_q <= '0;
      chosen_q <= '0;
    end else begin
      chosen_q <= chosen;
      for (int t = 0; t < Trackers; t++) begin
        if (lock_free[t] || (u_dut.spare_return && spare_mask[t])) begin
          held_q[t] <= 1'b0;
        end
        if (chosen[t]) begin
          held_q[t] <= 1'b1;
          held_bi_q[t] <= !issue_any;
          held_cls_q[t] <= alloc_cls;
          held_gen_q[t] <= !held_gen_q[t];
        end
        // a queued back-invalidation leaves the keep
        if (walk_queue && spare_mask[t]) begin
          held_bi_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    held_core  = '0;
    held_io    = '0;
    held_evict = '0;
    held_bi    = '0;
    held_all   = '0;
    for (int t = 0; t < Trackers; t++) begin
      held_all   = held_all + QuotaW'(held_q[t]);
      held_bi    = held_bi + QuotaW'(held_q[t] && held_bi_q[t]);
      held_core  = held_core + QuotaW'(held_q[t] && (held_cls_q[t] == CLS_CORE));
      held_io    = held_io + QuotaW'(held_q[t] && (held_cls_q[t] == CLS_IO));
      held_evict = held_evict + QuotaW'(held_q[t] && (held_cls_q[t] == CLS_EVICT));
    end
    held_notices = held_evict - held_bi;
  end

  assign free_count = u_dut.free_count_q;

  // Reserves owed to the classes below them, and the ingress free count under the quota of the
  // cycle before, because the pool registers it.
  quota_t              quota_q;
  logic                first_q;
  logic                released_q;
  logic   [QuotaW-1:0] owed_core;
  logic   [QuotaW-1:0] owed_io;
  logic   [QuotaW-1:0] owed_evict;
  logic                spare_owed_now;
  logic                spare_owed_room;
  logic                spare_room;
  logic                spare_quota_ok;
  logic   [QuotaW-1:0] owed_not_core;
  logic   [QuotaW-1:0] owed_not_io;
  logic   [QuotaW-1:0] owed_not_evict;
  logic   [QuotaW-1:0] quota_room;
  logic   [QuotaW-1:0] pool_room;
  logic   [QuotaW-1:0] core_free_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_q <= '0;
      first_q <= 1'b1;
      released_q <= 1'b0;
    end else begin
      quota_q <= ctrl_trk_quota;
      first_q <= 1'b0;
      released_q <= rel_valid || move_valid || u_dut.spare_return;
    end
  end

  assign owed_core = (usage.core < CoreReserve) ? CoreReserve - usage.core : '0;
  assign owed_io = (usage.io < IoReserve) ? IoReserve - usage.io : '0;
  // While no spare is held or being written and the back-invalidations leave it room, a notice
  // leaves the last tracker of the quota. The registered class checks owe the spare a tracker
  // of the pool unless it is held in this cycle, within the eviction reserve or on top of it.
  assign spare_owed_now = !u_dut.spare_valid_q && !u_dut.new_spare_q &&
      (32'(u_dut.used_bi_q) + 32'(EvictKeep) < 32'(ctrl_trk_quota.evict));
  assign spare_owed_room = !u_dut.spare_valid_q;
  assign owed_evict = (usage.evict < EvictReserve) ? EvictReserve - usage.evict :
      QuotaW'(spare_owed_room);
  assign owed_not_core = owed_io + owed_evict;
  assign owed_not_io = owed_core + owed_evict;
  assign owed_not_evict = owed_core + owed_io + QuotaW'(spare_owed_room);
  assign spare_room = free_count > owed_core + owed_io;

  // Back-invalidations, the spare counted, leave the last EvictKeep trackers of the quota, and
  // the spare goes beyond the quota only while the class holds no back-invalidation.
  assign spare_quota_ok = (32'(held_bi) + 32'(EvictKeep) < 32'(ctrl_trk_quota.evict)) &&
      ((usage.evict < ctrl_trk_quota.evict) || (held_bi == '0));
  assign quota_room = (usage.core < quota_q.core) ? quota_q.core - usage.core : '0;
  assign pool_room = (free_count > owed_not_core) ? free_count - owed_not_core : '0;
  assign core_free_expected = (quota_room < pool_room) ? quota_room : pool_room;

  // Issue allocates one class at a time and only where the pool allows it, the lock frees two
  // different trackers in use, and the spare is claimed or queued only while it is offered.
  // A tracker in use excludes one chosen in the cycle before, because the lock frees a tracker
  // only after its lookup has passed D5. Quotas change at any time but never below their class
  // reserve.
  always_comb begin
    if (rst_n) begin
      assume ((32'(issue_core) + 32'(issue_evict) + 32'(issue_io)) <= 1);
      assume (!issue_core || (core_ok && alloc_any));
      assume (!issue_evict || (evict_ok && alloc_any));
      assume (!issue_io || (io_ok && alloc_any));
      assume ((32'(rel_trk) < Trackers) && (32'(move_trk) < Trackers));
      assume (32'(op_trk_d6) < Trackers);
      assume (!rel_valid || in_use[rel_trk]);
      assume (!move_valid || in_use[move_trk]);
      assume (!(rel_valid && move_valid && (rel_trk == move_trk)));
      assume (!(bi_claim_d5 && walk_queue));
      assume (!(bi_claim_d5 || walk_queue) || bi_avail);
      assume (ctrl_trk_quota.core >= CoreReserve);
      assume (ctrl_trk_quota.io >= IoReserve);
      assume (ctrl_trk_quota.evict >= EvictReserve);
    end
  end

  always_comb begin
    if (rst_n) begin
      // no tracker is handed out twice or while a completion entry holds its last generation,
      // at most one a cycle, and each is written in the cycle after it is chosen
      assert ((chosen & (chosen - 1'b1)) == '0);
      assert ((chosen & held_q) == '0);
      assert ((chosen & lock_block) == '0);
      assert (!u_dut.spare_fill || !issue_any);
      assert (!issue_any || (alloc_gen != held_gen_q[alloc_trk]));
      assert (pool_alloc == chosen_q);
      assert ((chosen_q & ~held_q) == '0);

      // nothing lost: the pool holds exactly the trackers chosen and not yet freed, the ones
      // chosen in the cycle before being written now with the other generation
      assert (pool_valid == (held_q & ~chosen_q));
      assert (pool_held == held_q);
      assert ((pool_gen ^ chosen_q) == held_gen_q);
      assert (32'(free_count) + 32'(held_all) == Trackers);

      // class usage counts the trackers held in each class
      for (int t = 0; t < Trackers; t++) begin
        assert (!held_q[t] || (held_cls_q[t] != ClsUnused));
        assert (!pool_valid[t] || (pool_cls[t] == held_cls_q[t]));
        assert (!(chosen_q[t] && u_dut.new_issue_q) || (u_dut.new_cls_q == held_cls_q[t]));
        assert (!(chosen_q[t] && u_dut.new_spare_q) || (held_cls_q[t] == CLS_EVICT));
      end
      assert (usage.core == held_core);
      assert (usage.io == held_io);
      assert (usage.evict == held_evict);
      assert (walk_used_evict == held_evict);
      assert (u_dut.used_bi_q == held_bi);
      assert (!(u_dut.new_issue_q && u_dut.new_spare_q));
      for (int t = 0; t < Trackers; t++) begin
        assert (!held_bi_q[t] || !held_q[t] || (held_cls_q[t] == CLS_EVICT));
        assert (!pool_valid[t] || (u_dut.trk_bi_q[t] == held_bi_q[t]));
        assert (!chosen_q[t] || (held_bi_q[t] == u_dut.new_spare_q));
      end

      // A class grows only below its quota, and a notice also leaves the spare the last
      // tracker of it. Back-invalidations leave the last eviction trackers, and the spare goes
      // beyond the quota only while the class holds no back-invalidation.
      assert (!core_ok || (usage.core < ctrl_trk_quota.core));
      assert (!io_ok || (usage.io < ctrl_trk_quota.io));
      assert (!evict_ok || (32'(usage.evict) + 32'(spare_owed_now) < 32'(ctrl_trk_quota.evict)));
      assert (!u_dut.spare_fill || (32'(held_bi) + 32'(EvictKeep) < 32'(ctrl_trk_quota.evict)));
      assert (!u_dut.spare_fill || (usage.evict < ctrl_trk_quota.evict) || (held_bi == '0));

      // the reserves of the other classes stay free, and a class below its reserve is never refused
      assert (32'((usage.core > CoreReserve) ? usage.core : CoreReserve) +
              32'((usage.io > IoReserve) ? usage.io : IoReserve) +
              32'((usage.evict > EvictReserve) ? usage.evict : EvictReserve) <= Trackers);
      // The core and I/O reserves hold while a spare is held or the eviction class is below
      // its reserve. A notice below the reserve, the spare's tracker counted, is never refused.
      if (!released_q) begin
        assert (!((usage.core < CoreReserve) && (usage.core < ctrl_trk_quota.core) &&
                  (u_dut.spare_valid_q || (usage.evict < EvictReserve))) || core_ok);
        assert (!((usage.io < IoReserve) && (usage.io < ctrl_trk_quota.io) &&
                  (u_dut.spare_valid_q || (usage.evict < EvictReserve))) || io_ok);
        assert (!(32'(usage.evict) + 32'(spare_owed_room) < 32'(EvictReserve)) || evict_ok);
      end

      // The class checks and the ingress free count are exact, except in the cycle after a
      // release, which they see one cycle late and in which they can only be short.
      if (!released_q) begin
        assert (core_ok == ((usage.core < ctrl_trk_quota.core) && (free_count > owed_not_core)));
        assert (io_ok == ((usage.io < ctrl_trk_quota.io) && (free_count > owed_not_io)));
        assert (evict_ok == ((32'(usage.evict) + 32'(spare_owed_now) < 32'(ctrl_trk_quota.evict)) &&
                             (free_count > owed_not_evict)));
      end else begin
        assert (!core_ok || ((usage.core < ctrl_trk_quota.core) && (free_count > owed_not_core)));
        assert (!io_ok || ((usage.io < ctrl_trk_quota.io) && (free_count > owed_not_io)));
        assert (!evict_ok ||
                ((32'(usage.evict) + 32'(spare_owed_now) < 32'(ctrl_trk_quota.evict)) &&
                 (free_count > owed_not_evict)));
      end
      if (!first_q && !released_q) begin
        assert (core_free == core_free_expected);
      end
      if (!first_q && released_q) begin
        assert (core_free <= core_free_expected);
      end

      // the held spare is a written eviction tracker that nothing uses yet
      assert (!u_dut.spare_valid_q || (32'(spare_trk) < Trackers));
      assert (!u_dut.spare_valid_q ||
              (pool_valid[spare_trk] && (held_cls_q[spare_trk] == CLS_EVICT)));
      assert (!u_dut.spare_valid_q || (bi_htag == {held_gen_q[spare_trk], spare_trk}));
      assert (!(bi_avail && u_dut.new_spare_q));
      assert (!u_dut.new_spare_q || (chosen_q == (Trackers'(1) << u_dut.new_high_idx_q)));
    end
  end

  // The spare is chosen exactly when none is held, a tracker is free, no request takes it,
  // the back-invalidations and the quota leave it room and the core and I/O reserves leave it
  // a tracker, except in the cycle after a release, which the pool sees one cycle late. It is
  // written in the next cycle.
  logic spare_due;
  logic spare_chosen_q;

  assign spare_due = spare_owed_now && alloc_any && !issue_any && spare_quota_ok && spare_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_chosen_q <= 1'b0;
    end else begin
      spare_chosen_q <= u_dut.spare_fill;
    end
  end

  always_comb begin
    if (rst_n && !released_q) begin
      assert (u_dut.spare_fill == spare_due);
    end
    if (rst_n && released_q && u_dut.spare_fill) begin
      assert (spare_due);
    end
    if (rst_n && spare_chosen_q) begin
      assert (u_dut.new_spare_q);
    end
    if (rst_n && u_dut.new_spare_q) begin
      assert (!u_dut.spare_valid_q);
    end
  end

  // Place of the spare: one more than the back-invalidations held when it was chosen and still
  // held, because no back-invalidation is taken while it is held. An offered spare leaves the
  // last EvictKeep trackers of the quota, a spare beyond them is given back at once, and only a
  // quota lowered since the spare was chosen gives one back.
  logic [Trackers-1:0] ahead_q;
  logic [  QuotaW-1:0] place;
  logic                lowered_now;
  logic                lowered_q;

  assign lowered_now = ctrl_trk_quota.evict < quota_q.evict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q   <= '0;
      lowered_q <= 1'b0;
    end else begin
      lowered_q <= (lowered_q && !u_dut.new_spare_q) || lowered_now;
      for (int t = 0; t < Trackers; t++) begin
        if (u_dut.new_spare_q) begin
          ahead_q[t] <= held_q[t] && !chosen_q[t] && held_bi_q[t] && !lock_free[t];
        end else if (lock_free[t]) begin
          ahead_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    place = QuotaW'(1);
    for (int t = 0; t < Trackers; t++) begin
      place = place + QuotaW'(ahead_q[t]);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!bi_avail || (32'(place) + 32'(EvictKeep) <= 32'(ctrl_trk_quota.evict)));
      assert (!bi_avail || u_dut.spare_valid_q);
      assert (!(u_dut.spare_valid_q && (32'(place) + 32'(EvictKeep) > 32'(ctrl_trk_quota.evict))) ||
              u_dut.spare_return);
      assert (!u_dut.spare_return || (u_dut.spare_valid_q && (lowered_q || lowered_now)));

      // the ledger's place and the pool's bound on it
      assert ((ahead_q & ~(held_q & ~spare_mask & ~chosen_q)) == '0);
      for (int t = 0; t < Trackers; t++) begin
        assert (!ahead_q[t] || held_bi_q[t]);
      end
      assert (!u_dut.spare_valid_q || (ahead_q == (held_q & held_bi_q & ~spare_mask)));
      assert (!u_dut.spare_valid_q || (place == held_bi));
      assert (!u_dut.new_spare_q || (32'(held_bi) + 32'(EvictKeep) <= 32'(quota_q.evict)));
      assert (!(u_dut.spare_valid_q && !lowered_q) ||
              (32'(held_bi) + 32'(EvictKeep) <= 32'(quota_q.evict)));
    end
  end

  logic spare_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_written_q <= 1'b0;
    end else begin
      spare_written_q <= u_dut.new_spare_q;
    end
  end

  // a written spare is offered in the next cycle unless a quota lowered since it was chosen
  // gives it back
  always_comb begin
    if (rst_n && spare_written_q) begin
      assert (u_dut.spare_valid_q);
      assert (bi_avail || lowered_q || lowered_now);
    end
  end

  // An eviction class that holds no back-invalidation but the spare offers the spare at every
  // accepted quota, whatever notices it holds, once a tracker is free and the core and I/O
  // reserves leave it room. An issue in the same cycle takes the tracker first.
  always_comb begin
    if (rst_n && !released_q && (ctrl_trk_quota.evict >= EvictReserve) &&
        (held_bi == QuotaW'(u_dut.spare_valid_q || u_dut.new_spare_q)) && alloc_any &&
        spare_room) begin
      assert (u_dut.spare_valid_q || u_dut.new_spare_q || u_dut.spare_fill || issue_any);
    end
  end

  // notices holding the quota less one with no spare held, and the spare taken then
  logic notices_at_quota_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notices_at_quota_q <= 1'b0;
    end else if (32'(held_notices) + 1 == 32'(ctrl_trk_quota.evict) && spare_owed_now) begin
      notices_at_quota_q <= 1'b1;
    end
  end

  // Reachable corners: a full pool, the spare offered with no tracker left, the spare taken,
  // held and given back at the eviction reserve, the spare taken beside notices that hold the
  // quota less one and taken beyond a lowered quota.
  always_comb begin
    if (rst_n) begin
      cover (held_all == QuotaW'(Trackers));
      cover (bi_avail && (free_count == '0));
      cover (u_dut.spare_fill && (ctrl_trk_quota.evict == EvictReserve));
      cover (bi_avail && (ctrl_trk_quota.evict == EvictReserve));
      cover (u_dut.spare_return && (ctrl_trk_quota.evict == EvictReserve));
      cover (notices_at_quota_q && u_dut.spare_fill &&
             (32'(held_notices) + 1 == 32'(ctrl_trk_quota.evict)));
      cover (u_dut.spare_fill && (usage.evict >= ctrl_trk_quota.evict));
    end
  end

endmodule
