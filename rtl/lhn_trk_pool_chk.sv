// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_trk_pool_chk
  import lhn_pkg::*;
#(
    parameter int unsigned Trackers = NumTrk,
    parameter logic [QuotaW-1:0] CoreReserve = ReserveCore,
    parameter logic [QuotaW-1:0] IoReserve = ReserveIo,
    parameter logic [QuotaW-1:0] EvictReserve = ReserveEvict,
    parameter logic [QuotaW-1:0] EvictKeep = EvictKeepFromBi,
    parameter int unsigned IdxW = $clog2(Trackers)
) (
    input logic                  clk,
    input logic                  rst_n,
    input quota_t                ctrl_trk_quota,
    input quota_t                trk_ctrl_usage,
    input logic   [  QuotaW-1:0] trk_ing_core_free,
    input logic                  issue_pool_core,
    input logic                  issue_pool_io,
    input logic                  issue_pool_evict,
    input logic                  spare_fill,
    input logic   [Trackers-1:0] alloc_low,
    input logic   [Trackers-1:0] alloc_high,
    input logic   [    IdxW-1:0] pool_issue_alloc_trk,
    input logic                  pool_issue_alloc_gen,
    input logic                  new_issue,
    input logic                  new_spare,
    input cls_e                  new_cls,
    input logic   [Trackers-1:0] trk_alloc,
    input logic   [Trackers-1:0] lock_pool_free,
    input logic                  lock_pool_rel_valid,
    input logic   [    IdxW-1:0] lock_pool_rel_trk,
    input logic                  lock_pool_move_valid,
    input logic   [    IdxW-1:0] lock_pool_move_trk,
    input logic   [Trackers-1:0] lock_pool_block,
    input logic                  spare_valid,
    input logic   [    IdxW-1:0] spare_trk,
    input logic                  spare_return,
    input logic                  trk_dir_bi_avail,
    input logic   [      IdxW:0] trk_dir_bi_htag,
    input logic                  pool_issue_core_ok,
    input logic                  pool_issue_evict_ok,
    input logic                  pool_issue_io_ok,
    input logic   [Trackers-1:0] trk_valid,
    input logic   [Trackers-1:0] trk_gen,
    input cls_e   [Trackers-1:0] trk_cls,
    input logic   [Trackers-1:0] trk_bi,
    input logic   [  QuotaW-1:0] used_core,
    input logic   [  QuotaW-1:0] used_io,
    input logic   [  QuotaW-1:0] used_evict,
    input logic   [  QuotaW-1:0] used_bi,
    input logic   [  QuotaW-1:0] free_count
);


  logic [  QuotaW-1:0] count_core;
  logic [  QuotaW-1:0] count_io;
  logic [  QuotaW-1:0] count_evict;
  logic [  QuotaW-1:0] count_bi;
  logic [  QuotaW-1:0] count_valid;
  logic                started_q;
  logic [  QuotaW-1:0] quota_core_q;
  int                  owed_core_ref;
  int                  owed_io_ref;
  int                  owed_evict_ref;
  int                  owed_spare_ref;
  int                  owed_evict_side_ref;
  logic                spare_owed;
  logic                spare_room_ref;
  logic                spare_quota_ok;
  int                  pool_room_ref;
  int                  quota_room_ref;
  int                  core_free_ref;
  logic                core_ok_ref;
  logic                core_ok_now;
  int                  released_core_q;
  int                  released_io_q;
  int                  released_evict_q;
  int                  seen_core;
  int                  seen_io;
  int                  seen_evict;
  int                  seen_free;
  logic                evict_ok_ref;
  logic                io_ok_ref;

  // place of the spare in the eviction class
  logic [Trackers-1:0] ahead_q;
  int                  spare_place;
  logic [  QuotaW-1:0] quota_evict_q;
  logic [    IdxW-1:0] spare_trk_q;
  logic                spare_keeps;
  logic                lowered_now;
  logic                lowered_q;

  // allocation ledger
  logic                issue_now;
  logic [Trackers-1:0] pick;
  logic [Trackers-1:0] pick_q;
  logic [Trackers-1:0] issue_onehot;
  cls_e                new_trk_cls;
  logic [Trackers-1:0] gen_handed_q;
  logic [    IdxW-1:0] spare_pick;
  logic [    IdxW-1:0] spare_pick_q;

  function automatic int owed_after(input int used, input logic [QuotaW-1:0] reserve);
    return (used < int'(reserve)) ? int'(reserve) - used : 0;
  endfunction

  function automatic logic [Trackers-1:0] evict_mask();
    logic [Trackers-1:0] mask;
    for (int t = 0; t < Trackers; t++) begin
      mask[t] = trk_cls[t] == CLS_EVICT;
    end
    return mask;
  endfunction

  // The tracker chosen in a cycle is written in the next. Usage counts from the choice, so a
  // tracker being written counts with the class it is written with.
  assign issue_now = issue_pool_core || issue_pool_io || issue_pool_evict;
  assign pick = issue_now ? alloc_low : (spare_fill ? alloc_high : '0);
  assign new_trk_cls = new_issue ? new_cls : CLS_EVICT;

  always_comb begin
    issue_onehot = '0;
    issue_onehot[pool_issue_alloc_trk] = 1'b1;
    spare_pick = '0;
    for (int t = 0; t < Trackers; t++) begin
      if (alloc_high[t]) begin
        spare_pick = IdxW'(t);
      end
    end
  end

  // usage counters against the pool
  always_comb begin
    count_core  = '0;
    count_io    = '0;
    count_evict = '0;
    count_bi    = '0;
    count_valid = '0;
    for (int t = 0; t < Trackers; t++) begin
      count_valid = count_valid + QuotaW'(trk_valid[t] || trk_alloc[t]);
      count_core = count_core + QuotaW'((trk_valid[t] && (trk_cls[t] == CLS_CORE)) ||
                                        (trk_alloc[t] && (new_trk_cls == CLS_CORE)));
      count_io = count_io + QuotaW'((trk_valid[t] && (trk_cls[t] == CLS_IO)) ||
                                    (trk_alloc[t] && (new_trk_cls == CLS_IO)));
      count_evict = count_evict + QuotaW'((trk_valid[t] && (trk_cls[t] == CLS_EVICT)) ||
                                          (trk_alloc[t] && (new_trk_cls == CLS_EVICT)));
      count_bi = count_bi + QuotaW'((trk_valid[t] && trk_bi[t]) || (trk_alloc[t] && new_spare));
    end
  end

  // a back-invalidation tracker is an eviction tracker that the spare took
  bi_is_evict :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_valid & trk_bi & ~trk_alloc) == (trk_valid & trk_bi & ~trk_alloc & evict_mask()));

  usage_bi_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_bi == used_bi);

  usage_core_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_core == used_core);

  usage_io_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_io == used_io);

  usage_evict_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_evict == used_evict);

  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) (count_valid + free_count) == QuotaW'(Trackers));

  usage_port_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_ctrl_usage.core == used_core && trk_ctrl_usage.io == used_io &&
        trk_ctrl_usage.evict == used_evict);

  // a class grows only while under its quota, so a lowered quota only drains
  core_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) (used_core > $past(
      used_core
  )) |-> ($past(
      used_core
  ) < $past(
      ctrl_trk_quota.core
  )));

  io_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) (used_io > $past(
      used_io
  )) |-> ($past(
      used_io
  ) < $past(
      ctrl_trk_quota.io
  )));

  // the eviction class also grows by a spare beyond the quota when it holds no back-invalidation
  evict_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) (used_evict > $past(
      used_evict
  )) |-> ($past(
      used_evict
  ) < $past(
      ctrl_trk_quota.evict
  )) || ($past(
      spare_fill
  ) && ($past(
      used_bi
  ) == '0)));

  // a notice leaves the last tracker of the quota while no spare is held
  notice_leaves_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_pool_evict |-> 32'(used_evict) + 32'(spare_owed) < 32'(ctrl_trk_quota.evict));

  reserves_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((used_core > CoreReserve) ? used_core : CoreReserve) + ((used_io > IoReserve) ? used_io : IoReserve) +
        ((used_evict > EvictReserve) ? used_evict : EvictReserve) <= QuotaW'(Trackers));

  // Reference class checks and free count. The registered part of each check leaves out the
  // releases of the cycle before, so the reference adds them back to the counts. The
  // compare with the quota uses the counts of the cycle itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_core_q <= 0;
      released_io_q <= 0;
      released_evict_q <= 0;
    end else begin
      released_core_q <= int'(lock_pool_rel_valid && (trk_cls[lock_pool_rel_trk] == CLS_CORE)) +
          int'(lock_pool_move_valid && (trk_cls[lock_pool_move_trk] == CLS_CORE));
      released_io_q <= int'(lock_pool_rel_valid && (trk_cls[lock_pool_rel_trk] == CLS_IO)) +
          int'(lock_pool_move_valid && (trk_cls[lock_pool_move_trk] == CLS_IO));
      released_evict_q <= int'(lock_pool_rel_valid && (trk_cls[lock_pool_rel_trk] == CLS_EVICT)) +
          int'(lock_pool_move_valid && (trk_cls[lock_pool_move_trk] == CLS_EVICT)) +
          int'(spare_return);
    end
  end

  always_comb begin
    seen_core = int'(used_core) + released_core_q;
    seen_io = int'(used_io) + released_io_q;
    seen_evict = int'(used_evict) + released_evict_q;
    seen_free = int'(free_count) - released_core_q - released_io_q - released_evict_q;
    owed_core_ref = (seen_core < int'(CoreReserve)) ? int'(CoreReserve) - seen_core : 0;
    owed_io_ref = (seen_io < int'(IoReserve)) ? int'(IoReserve) - seen_io : 0;
    owed_evict_ref = (seen_evict < int'(EvictReserve)) ? int'(EvictReserve) - seen_evict : 0;
    // the registered checks owe the spare a tracker unless it is held in this cycle
    owed_spare_ref = int'(!spare_valid);
    owed_evict_side_ref = (owed_evict_ref > 0) ? owed_evict_ref : owed_spare_ref;
    spare_owed = !spare_valid && !new_spare &&
        (32'(used_bi) + 32'(EvictKeep) < 32'(ctrl_trk_quota.evict));
    core_ok_ref = (used_core < ctrl_trk_quota.core) && (seen_free > owed_io_ref + owed_evict_side_ref);
    evict_ok_ref = (32'(used_evict) + 32'(spare_owed) < 32'(ctrl_trk_quota.evict)) &&
        (seen_free > owed_core_ref + owed_io_ref + owed_spare_ref);
    io_ok_ref = (used_io < ctrl_trk_quota.io) && (seen_free > owed_core_ref + owed_evict_side_ref);
    spare_room_ref = seen_free > owed_core_ref + owed_io_ref;
    spare_quota_ok = (32'(used_bi) + 32'(EvictKeep) < 32'(ctrl_trk_quota.evict)) &&
        ((used_evict < ctrl_trk_quota.evict) || (used_bi == '0));
    pool_room_ref = seen_free - owed_io_ref - owed_evict_side_ref;
    pool_room_ref = (pool_room_ref > 0) ? pool_room_ref : 0;
    quota_room_ref = (seen_core < int'(quota_core_q)) ? int'(quota_core_q) - seen_core : 0;
    core_free_ref = (quota_room_ref < pool_room_ref) ? quota_room_ref : pool_room_ref;
    core_ok_now = (used_core < ctrl_trk_quota.core) && (int'(free_count) >
        ((used_io < IoReserve) ? int'(IoReserve) - int'(used_io) : 0) +
        ((used_evict < EvictReserve) ? int'(EvictReserve) - int'(used_evict) : int'(!spare_valid)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      quota_core_q <= '0;
    end else begin
      started_q <= 1'b1;
      quota_core_q <= ctrl_trk_quota.core;
    end
  end

  // the registered checks are prepared for one allocation a cycle
  one_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {issue_pool_core, issue_pool_io, issue_pool_evict, spare_fill}
  ));

  class_checks_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_issue_core_ok == core_ok_ref && pool_issue_evict_ok == evict_ok_ref &&
        pool_issue_io_ok == io_ok_ref);

  // The free count for the ingress is registered, so it has the previous cycle's quota. It
  // is reset to zero and right from the second cycle.
  core_free_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q |-> 32'(trk_ing_core_free) == 32'(core_free_ref));

  // allocation and the back-invalidation spare
  alloc_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick
  ) && ((pick & (trk_valid | lock_pool_block | trk_alloc)) == '0));

  issue_takes_offered :
  assert property (@(posedge clk) disable iff (!rst_n) issue_now |-> (pick == issue_onehot));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
      gen_handed_q <= '0;
      spare_pick_q <= '0;
    end else begin
      pick_q <= pick;
      gen_handed_q <= gen_handed_q ^ pick;
      if (spare_fill) begin
        spare_pick_q <= spare_pick;
      end
    end
  end

  alloc_written_next :
  assert property (@(posedge clk) disable iff (!rst_n) trk_alloc == pick_q);

  // the lock frees a tracker only after its lookup, never in the cycle it is written
  alloc_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_alloc & lock_pool_free) == '0);

  // every allocation hands out the other generation, which the tracker then carries
  alloc_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_now |-> pool_issue_alloc_gen != gen_handed_q[pool_issue_alloc_trk]);

  generation_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ((trk_gen ^ gen_handed_q) & trk_valid) == '0);

  spare_is_evict :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_valid |-> trk_valid[spare_trk] && (trk_cls[spare_trk] == CLS_EVICT));

  // the spare's home tag names the tracker and generation handed out with it
  spare_home_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_valid |-> (spare_trk == spare_pick_q) &&
        (trk_dir_bi_htag == {gen_handed_q[spare_pick_q], spare_pick_q}));

  // back-invalidations, the spare counted, never take the last EvictKeep trackers of the quota
  spare_keeps_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_fill |-> 32'(used_bi) + 32'(EvictKeep) < 32'(ctrl_trk_quota.evict));

  // the spare goes beyond the eviction quota only while the class holds no back-invalidation
  spare_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_fill |-> (used_evict < ctrl_trk_quota.evict) || (used_bi == '0));

  // The core and I/O classes below their reserves are never refused while a spare is held or
  // the eviction class is below its reserve, and a notice is never refused while the eviction
  // class, the spare's tracker counted, is below its reserve. The checks see a release one
  // cycle late, so the cycle after one is left out.
  reserve_not_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q && (released_core_q + released_io_q + released_evict_q == 0) |->
        (!((used_core < CoreReserve) && (used_core < ctrl_trk_quota.core) &&
           (spare_valid || (used_evict < EvictReserve))) || pool_issue_core_ok) &&
        (!((used_io < IoReserve) && (used_io < ctrl_trk_quota.io) &&
           (spare_valid || (used_evict < EvictReserve))) || pool_issue_io_ok) &&
        (!(32'(used_evict) + 32'(!spare_valid) < 32'(EvictReserve)) || pool_issue_evict_ok));

  // The spare is chosen exactly when no spare is held, nothing allocates, a tracker is free,
  // the back-invalidations and the quota leave it room and the other reserves leave it a
  // tracker, and it is offered once written. Notices count only against the quota, and not
  // at all while the class holds no back-invalidation.
  spare_chosen :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_fill == (!spare_valid && !new_spare && ((~trk_valid & ~lock_pool_block & ~trk_alloc) != '0) &&
        !issue_now && spare_room_ref && spare_quota_ok));

  spare_offered :
  assert property (@(posedge clk) disable iff (!rst_n) new_spare |=> spare_valid);

  // An eviction class that holds no back-invalidation but the spare offers the spare at every
  // accepted quota, whatever notices it holds, once a tracker is free and the other reserves
  // leave it room. An issue in the same cycle takes the tracker first.
  no_bi_offers_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctrl_trk_quota.evict >= EvictReserve) && (used_bi == QuotaW'(spare_valid || new_spare)) &&
        ((~trk_valid & ~lock_pool_block & ~trk_alloc) != '0) && spare_room_ref |->
        spare_valid || new_spare || spare_fill || issue_now);

  // While no spare is held, an issue never takes the tracker beyond the core and I/O reserves
  // that the spare needs.
  spare_room_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q && issue_now && !spare_valid && !new_spare &&
        (seen_free > owed_core_ref + owed_io_ref) |-> seen_free - 1 >
        owed_after(
      seen_core + int'(issue_pool_core), CoreReserve
  ) + owed_after(
      seen_io + int'(issue_pool_io), IoReserve
  ));

  // No back-invalidation is taken while the spare is held, so its place among them counts
  // those taken before it and still held. Back-invalidations never take the last EvictKeep
  // trackers of the quota, so an offered spare keeps its place within the quota less the keep,
  // and a spare that a lowered quota leaves beyond it is given back in the cycle the quota is
  // seen.
  assign lowered_now = started_q && (ctrl_trk_quota.evict < quota_evict_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
      quota_evict_q <= '0;
      spare_trk_q <= '0;
      lowered_q <= 1'b0;
    end else begin
      quota_evict_q <= ctrl_trk_quota.evict;
      spare_trk_q <= spare_trk;
      lowered_q <= (lowered_q && !new_spare) || lowered_now;
      for (int t = 0; t < Trackers; t++) begin
        if (new_spare) begin
          ahead_q[t] <= trk_valid[t] && trk_bi[t] && !lock_pool_free[t];
        end else if (lock_pool_free[t]) begin
          ahead_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    spare_place = 1;
    for (int t = 0; t < Trackers; t++) begin
      spare_place = spare_place + int'(ahead_q[t]);
    end
    spare_keeps = spare_place + int'(EvictKeep) <= int'(ctrl_trk_quota.evict);
  end

  spare_place_counts_bi :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> spare_place == int'(used_bi));

  spare_offer_keeps_last :
  assert property (@(posedge clk) disable iff (!rst_n) trk_dir_bi_avail |-> spare_valid && spare_keeps);

  spare_given_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_valid && !spare_keeps |=> !spare_valid && !trk_valid[spare_trk_q]);

  // only a lowered quota gives a spare back, never one that a claim takes in the same cycle
  spare_return_lowered :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_return |-> spare_valid && !trk_dir_bi_avail && (lowered_q || lowered_now));

  // the issue check uses the quota of its own cycle
  core_alloc_within_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_pool_core |-> core_ok_now);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_trk_pool lhn_trk_pool_chk #(
    .Trackers    (Trackers),
    .CoreReserve (CoreReserve),
    .IoReserve   (IoReserve),
    .EvictReserve(EvictReserve),
    .EvictKeep   (EvictKeep),
    .IdxW        (IdxW)
) u_trk_pool_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_trk_quota      (ctrl_trk_quota),
    .trk_ctrl_usage      (trk_ctrl_usage),
    .trk_ing_core_free   (trk_ing_core_free),
    .issue_pool_core     (issue_pool_core),
    .issue_pool_io       (issue_pool_io),
    .issue_pool_evict    (issue_pool_evict),
    .spare_fill          (spare_fill),
    .alloc_low           (alloc_low),
    .alloc_high          (alloc_high),
    .pool_issue_alloc_trk(pool_issue_alloc_trk),
    .pool_issue_alloc_gen(pool_issue_alloc_gen),
    .new_issue           (new_issue_q),
    .new_spare           (new_spare_q),
    .new_cls             (new_cls_q),
    .trk_alloc           (trk_alloc),
    .lock_pool_free      (lock_pool_free),
    .lock_pool_rel_valid (lock_pool_rel_valid),
    .lock_pool_rel_trk   (lock_pool_rel_trk),
    .lock_pool_move_valid(lock_pool_move_valid),
    .lock_pool_move_trk  (lock_pool_move_trk),
    .lock_pool_block     (lock_pool_block),
    .spare_valid         (spare_valid_q),
    .spare_trk           (spare_trk_q),
    .spare_return        (spare_return),
    .trk_dir_bi_avail    (trk_dir_bi_avail),
    .trk_dir_bi_htag     (trk_dir_bi_htag),
    .pool_issue_core_ok  (pool_issue_core_ok),
    .pool_issue_evict_ok (pool_issue_evict_ok),
    .pool_issue_io_ok    (pool_issue_io_ok),
    .trk_valid           (trk_valid_q),
    .trk_gen             (trk_gen_q),
    .trk_cls             (trk_cls_q),
    .trk_bi              (trk_bi_q),
    .used_core           (used_core_q),
    .used_io             (used_io_q),
    .used_evict          (used_evict_q),
    .used_bi             (used_bi_q),
    .free_count          (free_count_q)
);
