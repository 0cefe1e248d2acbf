// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_bi_walk_pipe_chk
  import lhn_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic       [DirWays-1:0] retired_d4,
    input logic                     trk_dir_bi_avail,
    input logic                     trk_dir_walk_room,
    input logic                     valid_d4,
    input logic                     hazard_d4,
    input logic                     errors_d4,
    input logic       [DirWays-1:0] hit_d4,
    input logic       [DirWays-1:0] locked_d4,
    input logic                     walk_bi_d4,
    input logic                     valid_d5,
    input logic                     pass_d5,
    input logic                     active_d5,
    input logic                     write_d5,
    input logic                     way_write_d5,
    input dir_issue_t               issue_d5,
    input logic       [   WayW-1:0] way_d5,
    input logic                     pass_claim_d5,
    input logic                     pass_queue_d5,
    input logic       [   WayW-1:0] pass_way_d5,
    input logic                     dir_bi_walk_valid_d5,
    input logic                     valid_d6,
    input logic                     pass_d6,
    input logic                     dir_trk_disp_valid_d6,
    input logic                     dir_snp_valid_d6,
    input logic                     dir_mem_rd_valid_d6
);

  logic               errors_d5;
  logic [DirWays-1:0] hit_d5;
  logic [DirWays-1:0] locked_d5;
  logic [DirWays-1:0] retired_d5;
  logic               walk_bi_d5;

  // d4 facts carried to the d5 decision
  always_ff @(posedge clk) begin
    if (valid_d4 && !hazard_d4) begin
      errors_d5  <= errors_d4;
      hit_d5     <= hit_d4;
      walk_bi_d5 <= walk_bi_d4;
    end
    if (valid_d4) begin
      locked_d5  <= locked_d4;
      retired_d5 <= retired_d4;
    end
  end

  // a pass starts at most one back-invalidation, on the spare, with room for it
  pass_start_has_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pass_claim_d5 || pass_queue_d5) |-> (trk_dir_bi_avail && trk_dir_walk_room && valid_d5 && pass_d5));

  pass_claims_unlocked_way :
  assert property (@(posedge clk) disable iff (!rst_n) pass_claim_d5 |-> !locked_d5[pass_way_d5]);

  pass_queues_locked_way :
  assert property (@(posedge clk) disable iff (!rst_n) pass_queue_d5 |-> locked_d5[pass_way_d5]);

  // a sweep or scan pass writes its row only to invalidate the claimed way or to repair errors
  pass_writes_only_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_d5 && pass_d5 && (issue_d5.op != OP_MARK_CLEAR) && write_d5) |->
      ((pass_claim_d5 && (way_d5 == pass_way_d5)) || errors_d5));

  pass_not_active :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_d5 && pass_d5) |-> !active_d5);

  // a queued sweep back-invalidation removes only a hit in a way retired in d3, where the
  // walk match samples the mask
  walk_bi_write_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active_d5 && walk_bi_d5 && way_write_d5 && (issue_d5.op == OP_SWEEP)) |->
      (hit_d5[way_d5] && retired_d5[way_d5]));

  walk_bi_write_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active_d5 && walk_bi_d5 && way_write_d5) |-> hit_d5[way_d5]);

  // pass results go to the engine only
  pass_result_to_engine :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_d5 && pass_d5) |-> dir_bi_walk_valid_d5);

  pass_result_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_d6 && pass_d6) |-> (!dir_trk_disp_valid_d6 && !dir_snp_valid_d6 && !dir_mem_rd_valid_d6));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_dir_pipe lhn_bi_walk_pipe_chk u_bi_walk_pipe_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .retired_d4           (retired_d4),
    .trk_dir_bi_avail     (trk_dir_bi_avail),
    .trk_dir_walk_room    (trk_dir_walk_room),
    .valid_d4             (valid_d4),
    .hazard_d4            (hazard_d4),
    .errors_d4            (u_resolve.errors_d4),
    .hit_d4               (hit_d4),
    .locked_d4            (locked_d4),
    .walk_bi_d4           (u_resolve.walk_bi_d4),
    .valid_d5             (valid_d5),
    .pass_d5              (pass_d5),
    .active_d5            (active_d5),
    .write_d5             (write_d5),
    .way_write_d5         (way_write_d5),
    .issue_d5             (resolve_d5.issue),
    .way_d5               (resolve_d5.way),
    .pass_claim_d5        (u_disp.pass_claim_d5),
    .pass_queue_d5        (u_disp.pass_queue_d5),
    .pass_way_d5          (resolve_d5.pass_way),
    .dir_bi_walk_valid_d5 (dir_bi_walk_valid_d5),
    .valid_d6             (u_disp.valid_d6),
    .pass_d6              (u_disp.pass_d6),
    .dir_trk_disp_valid_d6(dir_trk_disp_valid_d6),
    .dir_snp_valid_d6     (dir_snp_valid_d6),
    .dir_mem_rd_valid_d6  (dir_mem_rd_valid_d6)
);
