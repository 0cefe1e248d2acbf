// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_bi_engine_chk
  import lhn_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      dir_bi_valid_d6,
    input logic      victim_push_ready,
    input snp_disp_t dir_bi_snp_d6,
    input logic      bi_snp_valid,
    input snp_disp_t bi_snp_disp,
    input logic      snp_bi_ready,

    // walks
    input logic       ctrl_bi_walk_valid,
    input logic       bi_ctrl_walk_ready,
    input logic       bi_ctrl_walk_done,
    input logic       bi_trk_walk_valid,
    input dir_issue_t bi_trk_walk,
    input logic       trk_bi_walk_ready,
    input logic       dir_bi_walk_valid_d5,
    input logic       walk_busy,
    input logic       walk_revisit_push,
    input logic       walk_revisit_push_ready
);

  // back-invalidations hold eviction-class trackers, so the victim queue has room
  victim_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) dir_bi_valid_d6 |-> victim_push_ready);

  victim_dispatch_has_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_bi_valid_d6 |-> (dir_bi_snp_d6.fwd_valid || (dir_bi_snp_d6.inv_mask != '0) ||
                         (dir_bi_snp_d6.bcast != BC_NONE)));

  // a victim's named snoop is always SnpToHome to its owner, which its broadcast leaves out
  victim_named_to_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dir_bi_valid_d6 && dir_bi_snp_d6.fwd_valid) |-> (dir_bi_snp_d6.fwd_op == SNP_TO_HOME));

  victim_bcast_excludes_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dir_bi_valid_d6 && (dir_bi_snp_d6.bcast != BC_NONE) && dir_bi_snp_d6.fwd_valid) |->
      (dir_bi_snp_d6.bcast_excl_valid && (dir_bi_snp_d6.bcast_excl == dir_bi_snp_d6.fwd_core)));

  // offer held until taken
  offer_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bi_snp_valid && !snp_bi_ready) |=> bi_snp_valid);

  offer_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (bi_snp_valid && !snp_bi_ready) |=> $stable(
      bi_snp_disp
  ));

  // pass offers held until taken, and made only during a walk
  pass_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bi_trk_walk_valid && !trk_bi_walk_ready) |=> bi_trk_walk_valid);

  pass_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bi_trk_walk_valid && !trk_bi_walk_ready) |=> $stable(
      bi_trk_walk
  ));

  pass_during_walk :
  assert property (@(posedge clk) disable iff (!rst_n) bi_trk_walk_valid |-> walk_busy);

  pass_result_during_walk :
  assert property (@(posedge clk) disable iff (!rst_n) dir_bi_walk_valid_d5 |-> walk_busy);

  pass_line_is_set :
  assert property (@(posedge clk) disable iff (!rst_n) bi_trk_walk_valid |-> ((la_tag(
      bi_trk_walk.line
  ) == '0) && !bi_trk_walk.lock_owned));

  // every set in progress has room for its revisit
  revisit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) walk_revisit_push |-> walk_revisit_push_ready);

  // one walk at a time, done once at its end
  walk_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) bi_ctrl_walk_ready == !walk_busy);

  walk_done_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) bi_ctrl_walk_done |-> ($past(
      walk_busy
  ) && !walk_busy));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_bi_engine lhn_bi_engine_chk u_bi_engine_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dir_bi_valid_d6        (dir_bi_valid_d6),
    .victim_push_ready      (victim_push_ready),
    .dir_bi_snp_d6          (dir_bi_snp_d6),
    .bi_snp_valid           (bi_snp_valid),
    .bi_snp_disp            (bi_snp_disp),
    .snp_bi_ready           (snp_bi_ready),
    .ctrl_bi_walk_valid     (ctrl_bi_walk_valid),
    .bi_ctrl_walk_ready     (bi_ctrl_walk_ready),
    .bi_ctrl_walk_done      (bi_ctrl_walk_done),
    .bi_trk_walk_valid      (bi_trk_walk_valid),
    .bi_trk_walk            (bi_trk_walk),
    .trk_bi_walk_ready      (trk_bi_walk_ready),
    .dir_bi_walk_valid_d5   (dir_bi_walk_valid_d5),
    .walk_busy              (u_walk.busy_q),
    .walk_revisit_push      (u_walk.revisit_push),
    .walk_revisit_push_ready(u_walk.revisit_push_ready)
);
