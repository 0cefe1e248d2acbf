module lhn_trk_pool
  import lhn_pkg::*;
#(
    parameter int unsigned Trackers = NumTrk,
    parameter logic [QuotaW-1:0] CoreReserve = ReserveCore,
    parameter logic [QuotaW-1:0] IoReserve = ReserveIo,
    parameter logic [QuotaW-1:0] EvictReserve = ReserveEvict,
    parameter logic [QuotaW-1:0] EvictKeep = EvictKeepFromBi,
    // index width of a tracker; the tracker passes TrkW so that its reduced layout keeps widths
    parameter int unsigned IdxW = $clog2(Trackers)
) (
    input logic   clk,
    input logic   rst_n,
    input quota_t ctrl_trk_quota,

    // class usage
    output quota_t              trk_ctrl_usage,
    output logic   [QuotaW-1:0] trk_ing_core_free,
    output logic   [QuotaW-1:0] pool_walk_used_evict,
    output logic                pool_issue_core_ok,
    output logic                pool_issue_evict_ok,
    output logic                pool_issue_io_ok,

    // allocation in d0
    input  logic                issue_pool_core,
    input  logic                issue_pool_evict,
    input  logic                issue_pool_io,
    input  cls_e                issue_pool_cls,
    input  dir_op_e             issue_pool_op,
    input  logic    [  LaW-1:0] issue_pool_line,
    input  logic    [CoreW-1:0] issue_pool_core_id,
    input  logic    [ TxnW-1:0] issue_pool_txn,
    output logic                pool_issue_alloc_any,
    output logic    [ IdxW-1:0] pool_issue_alloc_trk,
    output logic                pool_issue_alloc_gen,

    // re-issue requests
    input  logic                issue_pool_stage_load,
    input  logic [Trackers-1:0] issue_pool_stage_grant,
    input  logic                issue_pool_replay_d6,
    input  logic [    IdxW-1:0] issue_pool_op_trk_d6,
    output logic [Trackers-1:0] pool_issue_reissue,
    output logic [Trackers-1:0] pool_issue_reissue_owned,

    // tracker contents
    output logic    [Trackers-1:0]            pool_valid,
    output logic    [Trackers-1:0]            pool_gen,
    output cls_e    [Trackers-1:0]            pool_cls,
    output dir_op_e [Trackers-1:0]            pool_op,
    output logic    [Trackers-1:0][  LaW-1:0] pool_line,
    output logic    [Trackers-1:0][CoreW-1:0] pool_core,
    output logic    [Trackers-1:0][ TxnW-1:0] pool_txn,
    output logic    [Trackers-1:0]            pool_needs_compack,
    output logic    [Trackers-1:0]            pool_req_valid,
    output logic    [Trackers-1:0]            pool_alloc,

    // trackers held, those being written included, for the core busy report
    output logic [Trackers-1:0]            pool_held,
    output logic [Trackers-1:0]            pool_held_req_valid,
    output logic [Trackers-1:0][CoreW-1:0] pool_held_core,

    // lock events
    input logic [Trackers-1:0] lock_pool_head,
    input logic [Trackers-1:0] lock_pool_wake,
    input logic [Trackers-1:0] lock_pool_block,
    input logic [Trackers-1:0] lock_pool_free,
    input logic                lock_pool_rel_valid,
    input logic [    IdxW-1:0] lock_pool_rel_trk,
    input logic                lock_pool_move_valid,
    input logic [    IdxW-1:0] lock_pool_move_trk,

    // back-invalidation spare
    output logic                trk_dir_bi_avail,
    output logic    [   IdxW:0] trk_dir_bi_htag,
    output logic    [ IdxW-1:0] pool_spare_trk,
    input  logic                dir_trk_bi_claim_d5,
    input  logic    [  LaW-1:0] dir_trk_bi_line_d5,
    input  logic                walk_pool_queue,
    input  dir_op_e             walk_pool_queue_op,
    input  logic    [CoreW-1:0] walk_pool_queue_core
);

  if (IdxW < $clog2(Trackers)) begin : g_bad_idx_width
    $error("lhn_trk_pool: IdxW must hold the index of every one of the Trackers");
  end

  // the least eviction quota is EvictReserve, and the spare needs a tracker there
  if (EvictKeep == 0 || EvictKeep >= EvictReserve) begin : g_bad_evict_keep
    $fatal(1, "lhn_trk_pool: EvictKeep must be above zero and below EvictReserve");
  end

  localparam int unsigned SumW = QuotaW + 1;
  localparam int unsigned NumAdds = 4;
  localparam int unsigned AddNone = 0;
  localparam int unsigned AddCore = 1;
  localparam int unsigned AddIo = 2;
  localparam int unsigned AddEvict = 3;

  // class checks and the ingress free count, registered; evict is the notices' check and spare
  // the back-invalidation spare's
  typedef struct packed {
    logic              core;
    logic              evict;
    logic              io;
    logic              spare;
    logic [QuotaW-1:0] core_free;
  } room_t;

  // tracker pool
  logic    [Trackers-1:0]            trk_valid_q;
  logic    [Trackers-1:0]            trk_gen_q;
  cls_e    [Trackers-1:0]            trk_cls_q;
  dir_op_e [Trackers-1:0]            trk_op_q;
  logic    [Trackers-1:0][  LaW-1:0] trk_line_q;
  logic    [Trackers-1:0][CoreW-1:0] trk_core_q;
  logic    [Trackers-1:0][ TxnW-1:0] trk_txn_q;
  logic    [Trackers-1:0]            trk_reissue_q;
  logic    [Trackers-1:0]            trk_reissue_owned_q;
  logic    [Trackers-1:0]            trk_bi_q;
  logic    [Trackers-1:0]            trk_alloc;

  // class usage
  logic    [  QuotaW-1:0]            used_core_q;
  logic    [  QuotaW-1:0]            used_io_q;
  logic    [  QuotaW-1:0]            used_evict_q;
  logic    [  QuotaW-1:0]            used_bi_q;
  logic    [  QuotaW-1:0]            free_count_q;
  logic    [  QuotaW-1:0]            used_core_next;
  logic    [  QuotaW-1:0]            used_io_next;
  logic    [  QuotaW-1:0]            used_evict_next;
  logic    [  QuotaW-1:0]            used_bi_next;
  logic    [  QuotaW-1:0]            free_count_next;
  logic    [  QuotaW-1:0]            used_core_base;
  logic    [  QuotaW-1:0]            used_io_base;
  logic    [  QuotaW-1:0]            used_evict_base;
  logic    [  QuotaW-1:0]            used_bi_base;
  logic    [  QuotaW-1:0]            free_count_base;
  logic                              add_core;
  logic                              add_io;
  logic                              add_evict;
  room_t                             room_kept_next;
  room_t                             room_owed_next;
  room_t                             room_kept_q;
  room_t                             room_owed_q;
  room_t                             room_now;
  logic                              spare_ok;
  logic                              spare_owed_now;
  logic                              evict_below_quota;
  logic                              evict_below_last;
  logic                              evict_quota_ok;
  logic                              bi_quota_ok;
  logic    [  QuotaW-1:0]            used_core_up;
  logic    [  QuotaW-1:0]            used_io_up;
  logic    [  QuotaW-1:0]            used_evict_up;
  logic    [  QuotaW-1:0]            free_count_down;

  // allocation
  logic                              alloc_now;
  logic    [Trackers-1:0]            alloc_able;
  logic    [Trackers-1:0]            alloc_low;
  logic    [Trackers-1:0]            alloc_able_rev;
  logic    [Trackers-1:0]            alloc_high_rev;
  logic    [Trackers-1:0]            alloc_high;
  logic                              alloc_any;
  logic    [    IdxW-1:0]            alloc_high_idx;

  // allocation of the cycle before, written to its tracker in this cycle
  logic                              new_issue_q;
  logic                              new_spare_q;
  logic    [Trackers-1:0]            new_low_q;
  logic    [Trackers-1:0]            new_high_q;
  logic    [    IdxW-1:0]            new_high_idx_q;
  cls_e                              new_cls_q;
  dir_op_e                           new_op_q;
  logic    [     LaW-1:0]            new_line_q;
  logic    [   CoreW-1:0]            new_core_q;
  logic    [    TxnW-1:0]            new_txn_q;

  // back-invalidation spare
  logic                              spare_valid_q;
  logic                              spare_valid_next;
  logic    [    IdxW-1:0]            spare_trk_q;
  logic                              spare_fill;
  logic                              spare_ready;
  logic                              spare_keep_ok;
  logic                              spare_return;

  function automatic logic [QuotaW-1:0] owed(input logic [QuotaW-1:0] used,
                                             input logic [QuotaW-1:0] reserve);
    return (used < reserve) ? (reserve - used) : '0;
  endfunction

  function automatic logic [IdxW-1:0] index_of(input logic [Trackers-1:0] onehot);
    logic [IdxW-1:0] index;
    index = '0;
    for (int i = 0; i < Trackers; i++) begin
      index = index | ({IdxW{onehot[i]}} & IdxW'(i));
    end
    return index;
  endfunction

  // Class checks against the reserves owed to the other classes. With spare_owed the eviction
  // class is owed at least one tracker for the spare, which the core and I/O classes and the
  // notices leave free.
  function automatic room_t rooms(
      input logic [QuotaW-1:0] used_core, input logic [QuotaW-1:0] used_io,
      input logic [QuotaW-1:0] used_evict, input logic [QuotaW-1:0] free_count,
      input logic [QuotaW-1:0] quota_core, input logic spare_owed);
    logic  [QuotaW-1:0] owed_core;
    logic  [QuotaW-1:0] owed_io;
    logic  [QuotaW-1:0] owed_evict;
    logic  [  SumW-1:0] owed_not_core;
    logic  [  SumW-1:0] owed_not_evict;
    logic  [QuotaW-1:0] quota_room;
    logic  [QuotaW-1:0] pool_room;
    room_t              room;
    owed_core = owed(used_core, CoreReserve);
    owed_io = owed(used_io, IoReserve);
    owed_evict = (used_evict < EvictReserve) ? (EvictReserve - used_evict) : QuotaW'(spare_owed);
    owed_not_core = SumW'(owed_io) + SumW'(owed_evict);
    owed_not_evict = SumW'(owed_core) + SumW'(owed_io);
    room.core = SumW'(free_count) > owed_not_core;
    room.evict = SumW'(free_count) > (owed_not_evict + SumW'(spare_owed));
    room.spare = SumW'(free_count) > owed_not_evict;
    room.io = SumW'(free_count) > (SumW'(owed_core) + SumW'(owed_evict));
    quota_room = (used_core < quota_core) ? (quota_core - used_core) : '0;
    pool_room = room.core ? QuotaW'(SumW'(free_count) - owed_not_core) : '0;
    room.core_free = (quota_room < pool_room) ? quota_room : pool_room;
    return room;
  endfunction

  // quotas and reserves
  // The pool's share of each check is registered from this cycle's counts and allocation,
  // so only the quota compare is left in the issue cycle. Releases are left out, because
  // the class of a released tracker arrives too late for the sums, so a freed tracker
  // counts from the cycle after it is seen in the usage counts. A returned spare is left
  // out in the same way. The free count for the ingress is registered whole, so it also
  // follows a quota write one cycle late. The allocation arrives late, so the value is
  // worked out for each kind of allocation and the allocation selects.
  assign add_core = issue_pool_core;
  assign add_io = issue_pool_io;
  assign add_evict = issue_pool_evict || spare_fill;

  // Each check is registered both with and without the tracker owed to the spare, and the
  // spare's own flag, which the claim in D5 drives late, selects between them in the next cycle.
  for (genvar variant = 0; variant < 2; variant++) begin : g_room
    room_t [NumAdds-1:0] add_room;
    room_t               room_next;

    assign add_room[AddNone] = rooms(
        used_core_q, used_io_q, used_evict_q, free_count_q, ctrl_trk_quota.core, 1'(variant)
    );
    assign add_room[AddCore] = rooms(
        used_core_q + 1'b1,
        used_io_q,
        used_evict_q,
        free_count_q - 1'b1,
        ctrl_trk_quota.core,
        1'(variant)
    );
    assign add_room[AddIo] = rooms(
        used_core_q,
        used_io_q + 1'b1,
        used_evict_q,
        free_count_q - 1'b1,
        ctrl_trk_quota.core,
        1'(variant)
    );
    assign add_room[AddEvict] = rooms(
        used_core_q,
        used_io_q,
        used_evict_q + 1'b1,
        free_count_q - 1'b1,
        ctrl_trk_quota.core,
        1'(variant)
    );

    always_comb begin
      if (add_core) begin
        room_next = add_room[AddCore];
      end else if (add_io) begin
        room_next = add_room[AddIo];
      end else if (add_evict) begin
        room_next = add_room[AddEvict];
      end else begin
        room_next = add_room[AddNone];
      end
    end

    if (variant == 0) begin : g_kept
      assign room_kept_next = room_next;
    end else begin : g_owed
      assign room_owed_next = room_next;
    end
  end

  // reset to the empty pool's checks, with no free count offered until the first edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_kept_q <= '{core: 1'b1, evict: 1'b1, io: 1'b1, spare: 1'b1, core_free: '0};
      room_owed_q <= '{core: 1'b1, evict: 1'b1, io: 1'b1, spare: 1'b1, core_free: '0};
    end else begin
      room_kept_q <= room_kept_next;
      room_owed_q <= room_owed_next;
    end
  end

  // the spare is owed a tracker of the pool while it is not held
  assign room_now = spare_valid_q ? room_kept_q : room_owed_q;

  assign pool_issue_core_ok = (used_core_q < ctrl_trk_quota.core) && room_now.core;
  assign pool_issue_io_ok = (used_io_q < ctrl_trk_quota.io) && room_now.io;

  // Back-invalidations, the spare counted, never take the last EvictKeep trackers of the
  // eviction quota, and notices leave the last tracker of it while a spare could be taken and
  // none is held. Notices and back-invalidations queued behind a line are not counted against
  // the keep, so what waits behind a request that needs the spare never keeps it out. The
  // spare goes beyond the quota only when the class holds no counted back-invalidation, whose
  // end would free a tracker.
  assign bi_quota_ok = (SumW'(used_bi_q) + SumW'(EvictKeep)) < SumW'(ctrl_trk_quota.evict);
  assign spare_owed_now = !spare_valid_q && !new_spare_q && bi_quota_ok;
  assign evict_below_quota = used_evict_q < ctrl_trk_quota.evict;
  assign evict_below_last = (SumW'(used_evict_q) + 1'b1) < SumW'(ctrl_trk_quota.evict);
  assign evict_quota_ok = spare_owed_now ? evict_below_last : evict_below_quota;
  assign pool_issue_evict_ok = evict_quota_ok && room_now.evict;
  assign spare_ok = spare_owed_now && (evict_below_quota || (used_bi_q == '0)) && room_now.spare;
  assign trk_ing_core_free = room_now.core_free;

  // lowest free index for issue, highest for the spare
  assign alloc_able = ~trk_valid_q & ~lock_pool_block & ~trk_alloc;
  assign alloc_any = |alloc_able;
  assign alloc_low = alloc_able & (~alloc_able + 1'b1);
  assign alloc_able_rev = {<<{alloc_able}};
  assign alloc_high_rev = alloc_able_rev & (~alloc_able_rev + 1'b1);
  assign alloc_high = {<<{alloc_high_rev}};
  assign alloc_high_idx = index_of(alloc_high);
  assign alloc_now = issue_pool_core || issue_pool_evict || issue_pool_io;
  assign spare_ready = spare_ok && alloc_any;
  assign spare_fill = spare_ready && !alloc_now;

  assign pool_issue_alloc_any = alloc_any;
  assign pool_issue_alloc_trk = index_of(alloc_low);
  assign pool_issue_alloc_gen = |(alloc_low & ~trk_gen_q);

  // The allocation arrives late in the cycle, so it is only registered here with both
  // candidates, and the tracker is written in the next cycle. Until then the written tracker
  // is kept out of the candidates. Nothing reads a new tracker before its lookup reaches D5.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_issue_q <= 1'b0;
      new_spare_q <= 1'b0;
      new_low_q <= '0;
      new_high_q <= '0;
      new_high_idx_q <= '0;
      new_cls_q <= CLS_CORE;
      new_op_q <= OP_READ_SHARED;
      new_line_q <= '0;
      new_core_q <= '0;
      new_txn_q <= '0;
    end else begin
      new_issue_q <= alloc_now;
      new_spare_q <= spare_fill;
      new_low_q <= alloc_low;
      new_high_q <= alloc_high;
      new_high_idx_q <= alloc_high_idx;
      new_cls_q <= issue_pool_cls;
      new_op_q <= issue_pool_op;
      new_line_q <= issue_pool_line;
      new_core_q <= issue_pool_core_id;
      new_txn_q <= issue_pool_txn;
    end
  end

  assign trk_alloc = ({Trackers{new_issue_q}} & new_low_q) | ({Trackers{new_spare_q}} & new_high_q);

  // tracker state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_q <= '0;
      trk_gen_q <= '0;
      trk_reissue_q <= '0;
      trk_reissue_owned_q <= '0;
      trk_bi_q <= '0;
    end else begin
      for (int t = 0; t < Trackers; t++) begin
        if (lock_pool_free[t] || (spare_return && (spare_trk_q == IdxW'(t)))) begin
          trk_valid_q[t] <= 1'b0;
        end
        if (trk_alloc[t]) begin
          trk_valid_q[t] <= 1'b1;
          trk_gen_q[t]   <= !trk_gen_q[t];
          // a back-invalidation from the spare, through its claim or queue to its end
          trk_bi_q[t]    <= new_spare_q && new_high_q[t];
        end
        // a queued back-invalidation waits in its line's chain, so it leaves the keep
        if (walk_pool_queue && (spare_trk_q == IdxW'(t))) begin
          trk_bi_q[t] <= 1'b0;
        end
        if (issue_pool_stage_load && issue_pool_stage_grant[t]) begin
          trk_reissue_q[t] <= 1'b0;
        end
        if (issue_pool_replay_d6 && (issue_pool_op_trk_d6 == IdxW'(t))) begin
          trk_reissue_q[t] <= 1'b1;
          trk_reissue_owned_q[t] <= lock_pool_head[t];
        end
        if (lock_pool_wake[t]) begin
          trk_reissue_q[t] <= 1'b1;
          trk_reissue_owned_q[t] <= 1'b1;
        end
        // a queued back-invalidation issues to find its line's chain
        if (walk_pool_queue && (spare_trk_q == IdxW'(t))) begin
          trk_reissue_q[t] <= 1'b1;
          trk_reissue_owned_q[t] <= 1'b0;
        end
      end
    end
  end

  // tracker contents
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_cls_q  <= {Trackers{CLS_CORE}};
      trk_op_q   <= {Trackers{OP_READ_SHARED}};
      trk_line_q <= '0;
      trk_core_q <= '0;
      trk_txn_q  <= '0;
    end else begin
      for (int t = 0; t < Trackers; t++) begin
        if (new_issue_q && new_low_q[t]) begin
          trk_cls_q[t]  <= new_cls_q;
          trk_op_q[t]   <= new_op_q;
          trk_line_q[t] <= new_line_q;
          trk_core_q[t] <= new_core_q;
          trk_txn_q[t]  <= new_txn_q;
        end else if (new_spare_q && new_high_q[t]) begin
          trk_cls_q[t]  <= CLS_EVICT;
          trk_op_q[t]   <= OP_BACK_INV;
          trk_core_q[t] <= '0;
          trk_txn_q[t]  <= '0;
        end
        if ((dir_trk_bi_claim_d5 || walk_pool_queue) && (spare_trk_q == IdxW'(t))) begin
          trk_line_q[t] <= dir_trk_bi_line_d5;
        end
        if (walk_pool_queue && (spare_trk_q == IdxW'(t))) begin
          trk_op_q[t]   <= walk_pool_queue_op;
          trk_core_q[t] <= walk_pool_queue_core;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      pool_needs_compack[t] = (trk_cls_q[t] == CLS_CORE) &&
          ((trk_op_q[t] == OP_READ_SHARED) || (trk_op_q[t] == OP_READ_UNIQUE) ||
           (trk_op_q[t] == OP_AMO));
      pool_req_valid[t] = (trk_cls_q[t] == CLS_CORE);
    end
  end

  // back-invalidation spare
  assign spare_valid_next = new_spare_q ||
      (spare_valid_q && !(dir_trk_bi_claim_d5 || walk_pool_queue || spare_return));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
    end else begin
      spare_valid_q <= spare_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_trk_q <= '0;
    end else if (new_spare_q) begin
      spare_trk_q <= new_high_idx_q;
    end
  end

  // Every other back-invalidation was taken before the spare, so the spare's place among them
  // is their count with it. A quota lowered so far that this place falls among the kept
  // trackers withdraws the offer at once and frees the tracker.
  assign spare_keep_ok = (SumW'(used_bi_q) + SumW'(EvictKeep)) <= SumW'(ctrl_trk_quota.evict);
  assign spare_return = spare_valid_q && !spare_keep_ok;
  assign trk_dir_bi_avail = spare_valid_q && spare_keep_ok;
  assign trk_dir_bi_htag = {trk_gen_q[spare_trk_q], spare_trk_q};
  assign pool_spare_trk = spare_trk_q;

  // class usage counters, releases first
  assign used_core_base = used_core_q -
      QuotaW'(lock_pool_rel_valid && (trk_cls_q[lock_pool_rel_trk] == CLS_CORE)) -
      QuotaW'(lock_pool_move_valid && (trk_cls_q[lock_pool_move_trk] == CLS_CORE));
  assign used_io_base = used_io_q -
      QuotaW'(lock_pool_rel_valid && (trk_cls_q[lock_pool_rel_trk] == CLS_IO)) -
      QuotaW'(lock_pool_move_valid && (trk_cls_q[lock_pool_move_trk] == CLS_IO));
  assign used_evict_base = used_evict_q -
      QuotaW'(lock_pool_rel_valid && (trk_cls_q[lock_pool_rel_trk] == CLS_EVICT)) -
      QuotaW'(lock_pool_move_valid && (trk_cls_q[lock_pool_move_trk] == CLS_EVICT)) -
      QuotaW'(spare_return);
  assign used_bi_base = used_bi_q - QuotaW'(lock_pool_rel_valid && trk_bi_q[lock_pool_rel_trk]) -
      QuotaW'(lock_pool_move_valid && trk_bi_q[lock_pool_move_trk]) - QuotaW'(spare_return) -
      QuotaW'(walk_pool_queue);
  assign free_count_base = free_count_q + QuotaW'(lock_pool_rel_valid) +
      QuotaW'(lock_pool_move_valid) + QuotaW'(spare_return);

  // the allocation comes last, as a select
  assign used_core_up = used_core_base + 1'b1;
  assign used_io_up = used_io_base + 1'b1;
  assign used_evict_up = used_evict_base + 1'b1;
  assign free_count_down = free_count_base - 1'b1;
  assign used_core_next = add_core ? used_core_up : used_core_base;
  assign used_io_next = add_io ? used_io_up : used_io_base;
  assign used_evict_next = add_evict ? used_evict_up : used_evict_base;
  assign used_bi_next = spare_fill ? (used_bi_base + 1'b1) : used_bi_base;
  assign free_count_next = (add_core || add_io || add_evict) ? free_count_down : free_count_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_core_q <= '0;
      used_io_q <= '0;
      used_evict_q <= '0;
      used_bi_q <= '0;
      free_count_q <= QuotaW'(Trackers);
    end else begin
      used_core_q <= used_core_next;
      used_io_q <= used_io_next;
      used_evict_q <= used_evict_next;
      used_bi_q <= used_bi_next;
      free_count_q <= free_count_next;
    end
  end

  assign trk_ctrl_usage.core = used_core_q;
  assign trk_ctrl_usage.io = used_io_q;
  assign trk_ctrl_usage.evict = used_evict_q;
  assign pool_walk_used_evict = used_evict_q;

  assign pool_valid = trk_valid_q;
  assign pool_gen = trk_gen_q;
  assign pool_cls = trk_cls_q;
  assign pool_op = trk_op_q;
  assign pool_line = trk_line_q;
  assign pool_core = trk_core_q;
  assign pool_txn = trk_txn_q;
  assign pool_alloc = trk_alloc;

  // a tracker is reported from the cycle it is written, as if it had been written in d0
  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      pool_held[t] = trk_valid_q[t] || trk_alloc[t];
      pool_held_req_valid[t] = trk_alloc[t] ? (new_issue_q && (new_cls_q == CLS_CORE)) :
          pool_req_valid[t];
      pool_held_core[t] = trk_alloc[t] ? new_core_q : trk_core_q[t];
    end
  end
  assign pool_issue_reissue = trk_reissue_q;
  assign pool_issue_reissue_owned = trk_reissue_owned_q;

endmodule
