// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_bi_walk_pipe_chk
  import lhn_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic       [DirWays-1:0] ctrl_dir_retired_ways,
    input logic                     trk_dir_bi_avail,
    input logic                     trk_dir_walk_room,
    input logic                     valid_d4,
    input logic                     pass_d4,
    input logic                     active_d4,
    input logic                     write_d4,
    input logic                     way_write_d4,
    input logic                     errors_d4,
    input dir_issue_t               issue_d4,
    input logic       [   WayW-1:0] way_d4,
    input logic       [DirWays-1:0] hit_d4,
    input logic       [DirWays-1:0] locked_d4,
    input logic                     walk_bi_d4,
    input logic                     pass_claim_d4,
    input logic                     pass_queue_d4,
    input logic       [   WayW-1:0] pass_way_d4,
    input logic                     valid_d5,
    input logic                     pass_d5,
    input logic                     dir_trk_disp_valid_d5,
    input logic                     dir_snp_valid_d5,
    input logic                     dir_mem_rd_valid_d5,
    input logic                     dir_bi_walk_valid_d5
);

  // a pass starts at most one back-invalidation, on the spare, with room for it
  pass_start_has_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pass_claim_d4 || pass_queue_d4) |-> (trk_dir_bi_avail && trk_dir_walk_room && valid_d4 && pass_d4));

  pass_claims_unlocked_way :
  assert property (@(posedge clk) disable iff (!rst_n) pass_claim_d4 |-> !locked_d4[pass_way_d4]);

  pass_queues_locked_way :
  assert property (@(posedge clk) disable iff (!rst_n) pass_queue_d4 |-> locked_d4[pass_way_d4]);

  // a sweep or scan pass writes its row only to invalidate the claimed way or to repair errors
  pass_writes_only_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_d4 && pass_d4 && (issue_d4.op != OP_MARK_CLEAR) && write_d4) |->
      ((pass_claim_d4 && (way_d4 == pass_way_d4)) || errors_d4));

  pass_not_active :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_d4 && pass_d4) |-> !active_d4);

  // a queued sweep back-invalidation removes only a hit in a retired way
  walk_bi_write_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active_d4 && walk_bi_d4 && way_write_d4 && (issue_d4.op == OP_SWEEP)) |->
      (hit_d4[way_d4] && ctrl_dir_retired_ways[way_d4]));

  walk_bi_write_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active_d4 && walk_bi_d4 && way_write_d4) |-> hit_d4[way_d4]);

  // pass results go to the engine only
  pass_result_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_d5 && pass_d5) |-> (dir_bi_walk_valid_d5 && !dir_trk_disp_valid_d5 && !dir_snp_valid_d5 &&
                               !dir_mem_rd_valid_d5));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_dir_pipe lhn_bi_walk_pipe_chk u_bi_walk_pipe_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_dir_retired_ways(ctrl_dir_retired_ways),
    .trk_dir_bi_avail     (trk_dir_bi_avail),
    .trk_dir_walk_room    (trk_dir_walk_room),
    .valid_d4             (valid_d4),
    .pass_d4              (pass_d4),
    .active_d4            (active_d4),
    .write_d4             (write_d4),
    .way_write_d4         (way_write_d4),
    .errors_d4            (errors_d4),
    .issue_d4             (issue_d4),
    .way_d4               (way_d4),
    .hit_d4               (hit_d4),
    .locked_d4            (locked_d4),
    .walk_bi_d4           (walk_bi_d4),
    .pass_claim_d4        (pass_claim_d4),
    .pass_queue_d4        (pass_queue_d4),
    .pass_way_d4          (pass_way_d4),
    .valid_d5             (valid_d5),
    .pass_d5              (pass_d5),
    .dir_trk_disp_valid_d5(dir_trk_disp_valid_d5),
    .dir_snp_valid_d5     (dir_snp_valid_d5),
    .dir_mem_rd_valid_d5  (dir_mem_rd_valid_d5),
    .dir_bi_walk_valid_d5 (dir_bi_walk_valid_d5)
);
