// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_trk_walk_chk
  import lhn_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input quota_t ctrl_trk_quota,

    // pool and lock
    input logic [NumTrk-1:0]          trk_valid,
    input logic [NumTrk-1:0][LaW-1:0] trk_line,
    input logic [QuotaW-1:0]          used_evict,
    input logic [NumTrk-1:0]          lk_valid,
    input logic [NumTrk-1:0]          lk_head,
    input logic [NumCmp-1:0]          cmp_valid,
    input logic [NumCmp-1:0][LaW-1:0] cmp_line,

    // walk state
    input logic              walk_start,
    input logic [NumTrk-1:0] walk_flag,
    input logic [NumTrk-1:0] walk_queued,
    input logic [QuotaW-1:0] walk_held,
    input logic [       5:2] walk_pass,

    // issue and dispositions
    input logic          bi_trk_walk_valid,
    input dir_issue_t    bi_trk_walk,
    input logic          trk_bi_walk_ready,
    input logic          trk_dir_issue_valid_d1,
    input logic          trk_dir_pass_valid_d1,
    input logic          op_valid_d4,
    input logic          dir_trk_disp_valid_d6,
    input dir_trk_disp_t dir_trk_disp_d6,
    input logic          dir_trk_bi_claim_d5,
    input logic          dir_trk_bi_queue_d5
);

  localparam int unsigned SumW = QuotaW + 1;

  logic              queued_active_d6;
  logic [  TrkW-1:0] queued_trk;
  logic              line_shared;
  logic [QuotaW-1:0] flag_count;

  // a walk never takes the last trackers kept for notices, nor more than half of the quota
  walk_keeps_notice_trackers :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_start |-> ((SumW'(used_evict) + SumW'(EvictKeepFromBi)) <= SumW'(ctrl_trk_quota.evict)));

  walk_half_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_start |-> (walk_held < (ctrl_trk_quota.evict >> 1)));

  walk_start_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(dir_trk_bi_claim_d5 && dir_trk_bi_queue_d5));

  queue_from_pass :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_bi_queue_d5 |-> walk_pass[5]);

  // passes share the issue register with tracker operations and never reach the lock
  pass_issue_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(trk_dir_issue_valid_d1 && trk_dir_pass_valid_d1));

  pass_not_an_operation :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_pass[4] && op_valid_d4));

  pass_offer_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) trk_bi_walk_ready |-> bi_trk_walk_valid);

  // walk flags name live trackers, counted exactly
  always_comb begin
    flag_count = '0;
    for (int t = 0; t < NumTrk; t++) begin
      flag_count = flag_count + QuotaW'(walk_flag[t]);
    end
  end

  walk_flags_live :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_flag & ~trk_valid) == '0);

  walk_held_counted :
  assert property (@(posedge clk) disable iff (!rst_n) walk_held == flag_count);

  // a queued back-invalidation runs only once no other transaction holds its line
  assign queued_trk = dir_trk_disp_d6.trk;
  assign queued_active_d6 = dir_trk_disp_valid_d6 && (dir_trk_disp_d6.disp == DISP_ACTIVE) &&
      walk_queued[queued_trk];

  always_comb begin
    line_shared = 1'b0;
    for (int t = 0; t < NumTrk; t++) begin
      if ((TrkW'(t) != queued_trk) && lk_valid[t] && lk_head[t] &&
          (trk_line[t] == trk_line[queued_trk])) begin
        line_shared = 1'b1;
      end
    end
    for (int c = 0; c < NumCmp; c++) begin
      if (cmp_valid[c] && (cmp_line[c] == trk_line[queued_trk])) begin
        line_shared = 1'b1;
      end
    end
  end

  queued_bi_behind_holder :
  assert property (@(posedge clk) disable iff (!rst_n) queued_active_d6 |-> !line_shared);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_tracker lhn_trk_walk_chk u_trk_walk_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_trk_quota        (ctrl_trk_quota),
    .trk_valid             (u_pool.trk_valid_q),
    .trk_line              (u_pool.trk_line_q),
    .used_evict            (u_pool.used_evict_q),
    .lk_valid              (u_lock.lk_valid_q),
    .lk_head               (u_lock.lk_head_q),
    .cmp_valid             (u_lock.cmp_valid_q),
    .cmp_line              (u_lock.cmp_line_q),
    .walk_start            (u_walk.start),
    .walk_flag             (u_walk.walk_q),
    .walk_queued           (u_walk.queued_q),
    .walk_held             (u_walk.held_q),
    .walk_pass             (u_walk.pass_q),
    .bi_trk_walk_valid     (bi_trk_walk_valid),
    .bi_trk_walk           (bi_trk_walk),
    .trk_bi_walk_ready     (trk_bi_walk_ready),
    .trk_dir_issue_valid_d1(trk_dir_issue_valid_d1),
    .trk_dir_pass_valid_d1 (trk_dir_pass_valid_d1),
    .op_valid_d4           (u_issue.op_valid_d4_q),
    .dir_trk_disp_valid_d6 (dir_trk_disp_valid_d6),
    .dir_trk_disp_d6       (dir_trk_disp_d6),
    .dir_trk_bi_claim_d5   (dir_trk_bi_claim_d5),
    .dir_trk_bi_queue_d5   (dir_trk_bi_queue_d5)
);
