// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_tracker_chk
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // control block status and core grant accounting
    input logic [   CoreW-1:0]            ctrl_query_core,
    input logic                           trk_ctrl_core_busy,
    input logic [  NumTrk-1:0][CoreW-1:0] trk_core,
    input logic [2*NumTrk-1:0]            busy_cmp_wait,
    input logic [  NumCmp-1:0]            cmp_compack,

    // pool
    input logic [NumTrk-1:0]          trk_valid,
    input logic [NumTrk-1:0]          trk_gen,
    input cls_e [NumTrk-1:0]          trk_cls,
    input logic [NumTrk-1:0][LaW-1:0] trk_line,
    input logic                       spare_valid,
    input logic [  TrkW-1:0]          spare_trk,
    input logic [NumTrk-1:0]          finished,

    // lock entries
    input logic [NumTrk-1:0]            lk_valid,
    input logic [NumTrk-1:0]            lk_head,
    input logic [NumCmp-1:0]            cmp_valid,
    input logic [NumCmp-1:0][HtagW-1:0] cmp_htag,

    // transaction state
    input logic [NumTrk-1:0]           active,
    input logic [NumTrk-1:0][AckW-1:0] acks_left,
    input logic [NumTrk-1:0][     1:0] acks_taken,
    input logic [NumTrk-1:0][AckW-1:0] acks_added,
    input logic [NumTrk-1:0]           bcast_wait,
    input logic [NumTrk-1:0]           notices_done,
    input logic [NumTrk-1:0]           lk_solo,
    input logic [NumTrk-1:0]           rel_trk_oh,
    input logic [NumTrk-1:0]           mv_trk_oh,
    input logic [NumTrk-1:0]           alloc,
    input logic                        claim_trk_valid,
    input logic [  TrkW-1:0]           claim_trk,

    // shadow pipeline
    input logic [TrkW-1:0] op_trk_d6,
    input logic            op_notice_replay_d6,

    // ports
    input logic                                  dir_trk_disp_valid_d6,
    input dir_trk_disp_t                         dir_trk_disp_d6,
    input logic                                  dir_trk_bi_claim_d5,
    input logic                                  trk_dir_bi_avail,
    input logic                                  dir_bi_valid_d6,
    input logic                                  bi_snp_valid,
    input logic                                  snp_bi_ready,
    input logic                                  rsp_trk_ack_valid,
    input snp_ack_t                              rsp_trk_ack,
    input logic                                  rsp_trk_data_valid,
    input logic          [   HtagW-1:0]          rsp_trk_data_htag,
    input logic                                  trk_out_rsp_valid,
    input rspo_flit_t                            trk_out_rsp_flit,
    input logic                                  out_trk_rsp_ready,
    input logic                                  trk_mem_wr_valid,
    input mem_wr_req_t                           trk_mem_wr_req,
    input logic                                  mem_trk_wr_ready,
    input logic                                  trk_mem_rd_valid,
    input mem_rd_disp_t                          trk_mem_rd,
    input logic                                  mem_trk_rd_ready,
    input logic                                  snp_trk_bcast_valid,
    input logic          [   HtagW-1:0]          snp_trk_bcast_htag,
    input logic          [NumCores-1:0]          ing_trk_evq_valid,
    input logic          [NumCores-1:0][LaW-1:0] ing_trk_evq_line,
    input logic                                  trk_ing_claim_valid,
    input notice_claim_t                         trk_ing_claim,
    input logic                                  ing_trk_claim_ready
);

  logic [  TrkW-1:0] ack_trk;
  logic [  TrkW-1:0] data_trk;
  logic [NumTrk-1:0] read_issued_q;
  logic              underflow;
  logic [  TrkW-1:0] bcast_trk;

  // expected acks never fall below zero
  always_comb begin
    underflow = 1'b0;
    for (int t = 0; t < NumTrk; t++) begin
      if ((AckW + 1)'(acks_left[t]) + (AckW + 1)'(acks_added[t]) < (AckW + 1)'(acks_taken[t])) begin
        underflow = 1'b1;
      end
    end
  end

  assign bcast_trk = snp_trk_bcast_htag[TrkW-1:0];

  // each deferred read is issued once per allocation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (alloc[t]) begin
          read_issued_q[t] <= 1'b0;
        end else if (trk_mem_rd_valid && mem_trk_rd_ready && (trk_mem_rd.trk == TrkW'(t))) begin
          read_issued_q[t] <= 1'b1;
        end
      end
    end
  end

  // core status and completion shadow
  logic query_active;
  logic query_active_q;
  logic shadow_orphan;
  logic cmp_unshadowed;

  always_comb begin
    query_active = 1'b0;
    for (int t = 0; t < NumTrk; t++) begin
      query_active = query_active ||
          (trk_valid[t] && (trk_cls[t] == CLS_CORE) && (trk_core[t] == ctrl_query_core));
    end
    shadow_orphan = 1'b0;
    for (int e = 0; e < 2 * NumTrk; e++) begin
      logic held;
      held = 1'b0;
      for (int c = 0; c < NumCmp; c++) begin
        if (cmp_valid[c] && (32'(cmp_htag[c][TrkW]) * NumTrk + 32'(cmp_htag[c][TrkW-1:0]) == e)) begin
          held = 1'b1;
        end
      end
      shadow_orphan = shadow_orphan || (busy_cmp_wait[e] && !held);
    end
    cmp_unshadowed = 1'b0;
    for (int c = 0; c < NumCmp; c++) begin
      cmp_unshadowed = cmp_unshadowed || (cmp_valid[c] && !cmp_compack[c] &&
          !busy_cmp_wait[32'(cmp_htag[c][TrkW])*NumTrk+32'(cmp_htag[c][TrkW-1:0])]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_active_q <= 1'b0;
    end else begin
      query_active_q <= query_active;
    end
  end

  busy_covers_active :
  assert property (@(posedge clk) disable iff (!rst_n) query_active_q |-> trk_ctrl_core_busy);

  // a completion entry that waits for a CompAck is reported busy
  busy_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_orphan && !cmp_unshadowed);

  assign ack_trk  = rsp_trk_ack.htag[TrkW-1:0];
  assign data_trk = rsp_trk_data_htag[TrkW-1:0];

  spare_is_evict_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_valid |-> (trk_valid[spare_trk] && (trk_cls[spare_trk] == CLS_EVICT) && !lk_valid[spare_trk]));

  claim_needs_spare :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_bi_claim_d5 |-> spare_valid);

  // every victim pushed in D6 finds an entry in the victim queue
  logic [VictimQueueCountW-1:0] victim_count_q;
  logic [VictimQueueCountW-1:0] victim_count_next;
  logic                         victim_pop;
  logic                         claim_q;

  assign victim_pop = bi_snp_valid && snp_bi_ready;
  assign victim_count_next = victim_count_q + VictimQueueCountW'(dir_bi_valid_d6) -
      VictimQueueCountW'(victim_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_count_q <= '0;
      claim_q <= 1'b0;
    end else begin
      victim_count_q <= victim_count_next;
      claim_q <= dir_trk_bi_claim_d5;
    end
  end

  claim_needs_avail :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_bi_claim_d5 |-> trk_dir_bi_avail);

  victim_push_after_claim :
  assert property (@(posedge clk) disable iff (!rst_n) dir_bi_valid_d6 |-> claim_q);

  victim_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) victim_pop |-> (victim_count_q != '0));

  claim_finds_victim_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_trk_bi_claim_d5 |-> (victim_count_next < VictimQueueCountW'(VictimQueueDepth)));

  // acks and data name a live tracker of the right generation
  ack_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_trk_ack_valid |-> (trk_valid[ack_trk] && (trk_gen[ack_trk] == rsp_trk_ack.htag[TrkW])));

  ack_not_beyond_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_trk_ack_valid |-> (active[ack_trk] && (acks_left[ack_trk] != '0)));

  data_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_trk_data_valid |-> (trk_valid[data_trk] && active[data_trk] && (trk_gen[data_trk] == rsp_trk_data_htag[TrkW])));

  disposition_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_trk_disp_valid_d6 |-> (dir_trk_disp_d6.trk == op_trk_d6));

  active_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dir_trk_disp_valid_d6 && (dir_trk_disp_d6.disp == DISP_ACTIVE)) |-> lk_head[dir_trk_disp_d6.trk]);

  chained_is_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dir_trk_disp_valid_d6 && (dir_trk_disp_d6.disp == DISP_CHAINED) && !op_notice_replay_d6) |->
        ((lk_valid[dir_trk_disp_d6.trk] && !lk_head[dir_trk_disp_d6.trk]) || lk_solo[dir_trk_disp_d6.trk]));

  finished_holds_lock :
  assert property (@(posedge clk) disable iff (!rst_n) (finished & ~(lk_valid & lk_head) & ~lk_solo) == '0);

  acks_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !underflow);

  // a tracker leaves with every awaited notice in, and releases only after its delivery report
  free_notices_done :
  assert property (@(posedge clk) disable iff (!rst_n) ((rel_trk_oh | mv_trk_oh) & ~notices_done) == '0);

  bcast_report_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_trk_bcast_valid |-> (trk_valid[bcast_trk] && (trk_gen[bcast_trk] == snp_trk_bcast_htag[TrkW]) &&
        active[bcast_trk] && bcast_wait[bcast_trk]));

  // claims name a queued notice of the head's line and stay until taken
  claim_names_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_ing_claim_valid |-> (claim_trk_valid && ing_trk_evq_valid[trk_ing_claim.core] &&
        (ing_trk_evq_line[trk_ing_claim.core] == trk_line[claim_trk]) && active[claim_trk]));

  claim_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_ing_claim_valid && !ing_trk_claim_ready) |=> trk_ing_claim_valid);

  claim_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_ing_claim_valid && !ing_trk_claim_ready) |=> $stable(
      trk_ing_claim
  ));

  read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_mem_rd_valid && mem_trk_rd_ready) |-> !read_issued_q[trk_mem_rd.trk]);

  rd_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_mem_rd_valid && !mem_trk_rd_ready) |=> trk_mem_rd_valid);

  rd_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_mem_rd_valid && !mem_trk_rd_ready) |=> $stable(
      trk_mem_rd
  ));

  // response and write offers held until taken
  rsp_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_out_rsp_valid && !out_trk_rsp_ready) |=> trk_out_rsp_valid);

  rsp_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_out_rsp_valid && !out_trk_rsp_ready) |=> $stable(
      trk_out_rsp_flit
  ));

  wr_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_mem_wr_valid && !mem_trk_wr_ready) |=> trk_mem_wr_valid);

  wr_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_mem_wr_valid && !mem_trk_wr_ready) |=> $stable(
      trk_mem_wr_req
  ));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_tracker lhn_tracker_chk u_tracker_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_query_core      (ctrl_query_core),
    .trk_ctrl_core_busy   (trk_ctrl_core_busy),
    .trk_core             (u_pool.trk_core_q),
    .busy_cmp_wait        (u_busy.cmp_wait_q),
    .cmp_compack          (u_lock.cmp_compack_q),
    .trk_valid            (u_pool.trk_valid_q),
    .trk_gen              (u_pool.trk_gen_q),
    .trk_cls              (u_pool.trk_cls_q),
    .trk_line             (u_pool.trk_line_q),
    .spare_valid          (u_pool.spare_valid_q),
    .spare_trk            (u_pool.spare_trk_q),
    .finished             (state_finished),
    .lk_valid             (u_lock.lk_valid_q),
    .lk_head              (u_lock.lk_head_q),
    .cmp_valid            (u_lock.cmp_valid_q),
    .cmp_htag             (u_lock.cmp_htag_q),
    .active               (u_state.active_q),
    .acks_left            (u_state.acks_left_q),
    .acks_taken           (u_state.acks_taken),
    .acks_added           (u_state.acks_added),
    .bcast_wait           (u_state.bcast_wait_q),
    .notices_done         (u_state.notices_done),
    .lk_solo              (u_lock.lk_solo_q),
    .rel_trk_oh           (u_lock.rel_trk_oh_q),
    .mv_trk_oh            (u_lock.mv_trk_oh_q),
    .alloc                (u_pool.trk_alloc),
    .claim_trk_valid      (u_notice.claim_valid_q),
    .claim_trk            (u_notice.claim_trk_q),
    .op_trk_d6            (u_issue.op_trk_d6_q),
    .op_notice_replay_d6  (u_issue.op_replay_d6_q),
    .dir_trk_disp_valid_d6(dir_trk_disp_valid_d6),
    .dir_trk_disp_d6      (dir_trk_disp_d6),
    .dir_trk_bi_claim_d5  (dir_trk_bi_claim_d5),
    .trk_dir_bi_avail     (trk_dir_bi_avail),
    .dir_bi_valid_d6      (dir_bi_valid_d6),
    .bi_snp_valid         (bi_snp_valid),
    .snp_bi_ready         (snp_bi_ready),
    .rsp_trk_ack_valid    (rsp_trk_ack_valid),
    .rsp_trk_ack          (rsp_trk_ack),
    .rsp_trk_data_valid   (rsp_trk_data_valid),
    .rsp_trk_data_htag    (rsp_trk_data_htag),
    .trk_out_rsp_valid    (trk_out_rsp_valid),
    .trk_out_rsp_flit     (trk_out_rsp_flit),
    .out_trk_rsp_ready    (out_trk_rsp_ready),
    .trk_mem_wr_valid     (trk_mem_wr_valid),
    .trk_mem_wr_req       (trk_mem_wr_req),
    .mem_trk_wr_ready     (mem_trk_wr_ready),
    .trk_mem_rd_valid     (trk_mem_rd_valid),
    .trk_mem_rd           (trk_mem_rd),
    .mem_trk_rd_ready     (mem_trk_rd_ready),
    .snp_trk_bcast_valid  (snp_trk_bcast_valid),
    .snp_trk_bcast_htag   (snp_trk_bcast_htag),
    .ing_trk_evq_valid    (ing_trk_evq_valid),
    .ing_trk_evq_line     (ing_trk_evq_line),
    .trk_ing_claim_valid  (trk_ing_claim_valid),
    .trk_ing_claim        (trk_ing_claim),
    .ing_trk_claim_ready  (ing_trk_claim_ready)
);
