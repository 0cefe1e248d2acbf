// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_tracker_chk
  import lhn_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input quota_t ctrl_trk_quota,

    // control block status and core grant accounting
    input quota_t                           trk_ctrl_usage,
    input logic   [   CoreW-1:0]            ctrl_query_core,
    input logic                             trk_ctrl_core_busy,
    input logic   [  QuotaW-1:0]            trk_ing_core_free,
    input logic                             trk_ing_core_ready,
    input logic   [  NumTrk-1:0][CoreW-1:0] trk_core,
    input logic   [2*NumTrk-1:0]            busy_cmp_wait,
    input logic   [  NumCmp-1:0]            cmp_compack,

    // pool
    input logic [NumTrk-1:0]          trk_valid,
    input logic [NumTrk-1:0]          trk_gen,
    input cls_e [NumTrk-1:0]          trk_cls,
    input logic [NumTrk-1:0][LaW-1:0] trk_line,
    input logic [QuotaW-1:0]          used_core,
    input logic [QuotaW-1:0]          used_io,
    input logic [QuotaW-1:0]          used_evict,
    input logic [QuotaW-1:0]          free_count,
    input logic                       spare_valid,
    input logic [  TrkW-1:0]          spare_trk,
    input logic [NumTrk-1:0]          finished,

    // lock entries
    input logic [NumTrk-1:0]            lk_valid,
    input logic [NumTrk-1:0]            lk_head,
    input logic [NumTrk-1:0]            lk_tail,
    input logic [NumTrk-1:0][ TrkW-1:0] lk_next,
    input logic [NumCmp-1:0]            cmp_valid,
    input logic [NumCmp-1:0][  LaW-1:0] cmp_line,
    input logic [NumCmp-1:0]            cmp_tail,
    input logic [NumCmp-1:0][ TrkW-1:0] cmp_next,
    input logic [NumCmp-1:0][HtagW-1:0] cmp_htag,

    // transaction state
    input logic [NumTrk-1:0]           active,
    input logic [NumTrk-1:0][AckW-1:0] acks_left,
    input logic [NumTrk-1:0][     1:0] acks_taken,
    input logic [NumTrk-1:0][AckW-1:0] acks_added,
    input logic [NumTrk-1:0]           bcast_wait,
    input logic [NumTrk-1:0]           bdone_pend,
    input logic [NumTrk-1:0]           notices_done,
    input logic [NumTrk-1:0]           lk_solo,
    input logic [NumCmp-1:0]           cmp_bdone,
    input logic [NumTrk-1:0]           rel_trk_oh,
    input logic [NumTrk-1:0]           mv_trk_oh,
    input logic [NumTrk-1:0]           alloc,
    input logic                        claim_trk_valid,
    input logic [  TrkW-1:0]           claim_trk,

    // shadow pipeline
    input logic            op_valid_d6,
    input logic [TrkW-1:0] op_trk_d6,
    input logic            op_notice_replay_d6,

    // ports
    input logic                                  dir_trk_disp_valid_d6,
    input dir_trk_disp_t                         dir_trk_disp_d6,
    input logic                                  dir_trk_bi_claim_d5,
    input logic                                  rsp_trk_ack_valid,
    input snp_ack_t                              rsp_trk_ack,
    input logic                                  rsp_trk_data_valid,
    input logic          [   HtagW-1:0]          rsp_trk_data_htag,
    input logic                                  rsp_trk_compack_valid,
    input logic          [   HtagW-1:0]          rsp_trk_compack_htag,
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
    input logic                                  snp_trk_bdone_valid,
    input logic          [   HtagW-1:0]          snp_trk_bdone_htag,
    input logic          [NumCores-1:0]          ing_trk_evq_valid,
    input logic          [NumCores-1:0][LaW-1:0] ing_trk_evq_line,
    input logic                                  trk_ing_claim_valid,
    input notice_claim_t                         trk_ing_claim,
    input logic                                  ing_trk_claim_ready,
    input logic                                  snp_trk_ready,
    input logic                                  trk_dir_issue_valid_d1
);

  logic              dup_head;
  logic              bad_next;
  logic              compack_known;
  logic [QuotaW-1:0] count_core;
  logic [QuotaW-1:0] count_evict;
  logic [QuotaW-1:0] count_valid;
  logic [  TrkW-1:0] ack_trk;
  logic [  TrkW-1:0] data_trk;
  logic [NumTrk-1:0] read_issued_q;
  logic              underflow;
  logic              bdone_known;
  logic [  TrkW-1:0] bcast_trk;

  // an issue is made only while snoop issue has room for it
  assert property (@(posedge clk) disable iff (!rst_n) trk_dir_issue_valid_d1 |-> $past(
      snp_trk_ready
  ));

  // expected acks never fall below zero
  always_comb begin
    underflow = 1'b0;
    for (int t = 0; t < NumTrk; t++) begin
      if ((AckW + 1)'(acks_left[t]) + (AckW + 1)'(acks_added[t]) < (AckW + 1)'(acks_taken[t])) begin
        underflow = 1'b1;
      end
    end
  end

  // a delivery report names a tracker or completion entry that waits for it
  always_comb begin
    bdone_known = trk_valid[snp_trk_bdone_htag[TrkW-1:0]] &&
        (trk_gen[snp_trk_bdone_htag[TrkW-1:0]] == snp_trk_bdone_htag[TrkW]) &&
        bdone_pend[snp_trk_bdone_htag[TrkW-1:0]];
    for (int c = 0; c < NumCmp; c++) begin
      if (cmp_valid[c] && cmp_bdone[c] && (cmp_htag[c] == snp_trk_bdone_htag)) bdone_known = 1'b1;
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

  // one head per line over trackers and completion entries
  always_comb begin
    dup_head = 1'b0;
    for (int i = 0; i < NumTrk; i++) begin
      if (lk_valid[i] && lk_head[i]) begin
        for (int j = i + 1; j < NumTrk; j++) begin
          if (lk_valid[j] && lk_head[j] && (trk_line[j] == trk_line[i])) dup_head = 1'b1;
        end
        for (int c = 0; c < NumCmp; c++) begin
          if (cmp_valid[c] && (cmp_line[c] == trk_line[i])) dup_head = 1'b1;
        end
      end
    end
    for (int c = 0; c < NumCmp; c++) begin
      for (int d = c + 1; d < NumCmp; d++) begin
        if (cmp_valid[c] && cmp_valid[d] && (cmp_line[c] == cmp_line[d])) dup_head = 1'b1;
      end
    end
  end

  // a next pointer names a waiting tracker of the same line
  always_comb begin
    bad_next = 1'b0;
    for (int i = 0; i < NumTrk; i++) begin
      if (lk_valid[i] && !lk_tail[i]) begin
        if (!lk_valid[lk_next[i]] || lk_head[lk_next[i]] || (lk_next[i] == TrkW'(i)) ||
            (trk_line[lk_next[i]] != trk_line[i])) begin
          bad_next = 1'b1;
        end
      end
    end
    for (int c = 0; c < NumCmp; c++) begin
      if (cmp_valid[c] && !cmp_tail[c]) begin
        if (!lk_valid[cmp_next[c]] || lk_head[cmp_next[c]] || (trk_line[cmp_next[c]] != cmp_line[c])) begin
          bad_next = 1'b1;
        end
      end
    end
  end

  // core status and completion shadow
  logic [QuotaW-1:0] count_io;
  logic              query_active;
  logic              query_active_q;
  logic              shadow_orphan;
  logic              cmp_unshadowed;

  always_comb begin
    count_io = '0;
    query_active = 1'b0;
    for (int t = 0; t < NumTrk; t++) begin
      count_io = count_io + QuotaW'(trk_valid[t] && (trk_cls[t] == CLS_IO));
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

  usage_io_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_io == used_io);

  usage_port_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_ctrl_usage.core == used_core && trk_ctrl_usage.io == used_io &&
        trk_ctrl_usage.evict == used_evict);

  io_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) (used_io > $past(
      used_io
  )) |-> ($past(
      used_io
  ) < $past(
      ctrl_trk_quota.io
  )));

  // the free count that the ingress sees never exceeds the quota room or the pool
  core_free_in_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(trk_ing_core_free) + 32'(used_core) <= ((used_core < ctrl_trk_quota.core) ?
        32'(ctrl_trk_quota.core) : 32'(used_core)) && trk_ing_core_free <= free_count);

  core_alloc_within_free :
  assert property (@(posedge clk) disable iff (!rst_n) trk_ing_core_ready |-> trk_ing_core_free != '0);

  busy_covers_active :
  assert property (@(posedge clk) disable iff (!rst_n) query_active_q |-> trk_ctrl_core_busy);

  // a completion entry that waits for a CompAck is reported busy
  busy_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_orphan && !cmp_unshadowed);

  // usage counters against the pool
  always_comb begin
    count_core  = '0;
    count_evict = '0;
    count_valid = '0;
    for (int t = 0; t < NumTrk; t++) begin
      count_valid = count_valid + QuotaW'(trk_valid[t]);
      count_core  = count_core + QuotaW'(trk_valid[t] && (trk_cls[t] == CLS_CORE));
      count_evict = count_evict + QuotaW'(trk_valid[t] && (trk_cls[t] == CLS_EVICT));
    end
  end

  always_comb begin
    compack_known = 1'b0;
    if (trk_valid[rsp_trk_compack_htag[TrkW-1:0]] &&
        (trk_gen[rsp_trk_compack_htag[TrkW-1:0]] == rsp_trk_compack_htag[TrkW])) begin
      compack_known = 1'b1;
    end
    for (int c = 0; c < NumCmp; c++) begin
      if (cmp_valid[c] && (cmp_htag[c] == rsp_trk_compack_htag)) compack_known = 1'b1;
    end
  end

  assign ack_trk  = rsp_trk_ack.htag[TrkW-1:0];
  assign data_trk = rsp_trk_data_htag[TrkW-1:0];

  one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_head);

  chain_link_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_next);

  usage_core_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_core == used_core);

  usage_evict_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_evict == used_evict);

  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) (count_valid + free_count) == QuotaW'(NumTrk));

  // a class grows only while under its quota, so a lowered quota only drains
  core_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) (used_core > $past(
      used_core
  )) |-> ($past(
      used_core
  ) < $past(
      ctrl_trk_quota.core
  )));

  evict_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) (used_evict > $past(
      used_evict
  )) |-> ($past(
      used_evict
  ) < $past(
      ctrl_trk_quota.evict
  )));

  reserves_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((used_core > ReserveCore) ? used_core : ReserveCore) + ((used_io > ReserveIo) ? used_io : ReserveIo) +
        ((used_evict > ReserveEvict) ? used_evict : ReserveEvict) <= QuotaW'(NumTrk));

  spare_is_evict_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_valid |-> (trk_valid[spare_trk] && (trk_cls[spare_trk] == CLS_EVICT) && !lk_valid[spare_trk]));

  claim_needs_spare :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_bi_claim_d5 |-> spare_valid);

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

  compack_matches :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_trk_compack_valid |-> compack_known);

  // dispositions agree with the operation the unit tracks in d6
  disposition_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_disp_valid_d6 == op_valid_d6);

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

  release_after_bdone :
  assert property (@(posedge clk) disable iff (!rst_n) (rel_trk_oh & bdone_pend) == '0);

  solo_not_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) (lk_solo & (lk_valid | lk_head)) == '0);

  bcast_report_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_trk_bcast_valid |-> (trk_valid[bcast_trk] && (trk_gen[bcast_trk] == snp_trk_bcast_htag[TrkW]) &&
        active[bcast_trk] && bcast_wait[bcast_trk]));

  bdone_report_expected :
  assert property (@(posedge clk) disable iff (!rst_n) snp_trk_bdone_valid |-> bdone_known);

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
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_trk_quota        (ctrl_trk_quota),
    .trk_ctrl_usage        (trk_ctrl_usage),
    .ctrl_query_core       (ctrl_query_core),
    .trk_ctrl_core_busy    (trk_ctrl_core_busy),
    .trk_ing_core_free     (trk_ing_core_free),
    .trk_ing_core_ready    (trk_ing_core_ready),
    .trk_core              (trk_core_q),
    .busy_cmp_wait         (u_busy.cmp_wait_q),
    .cmp_compack           (u_lock.cmp_compack_q),
    .trk_valid             (trk_valid_q),
    .trk_gen               (trk_gen_q),
    .trk_cls               (trk_cls_q),
    .trk_line              (trk_line_q),
    .used_core             (used_core_q),
    .used_io               (used_io_q),
    .used_evict            (used_evict_q),
    .free_count            (free_count_q),
    .spare_valid           (spare_valid_q),
    .spare_trk             (spare_trk_q),
    .finished              (state_finished),
    .lk_valid              (u_lock.lk_valid_q),
    .lk_head               (u_lock.lk_head_q),
    .lk_tail               (u_lock.lk_tail_q),
    .lk_next               (u_lock.lk_next_q),
    .cmp_valid             (u_lock.cmp_valid_q),
    .cmp_line              (u_lock.cmp_line_q),
    .cmp_tail              (u_lock.cmp_tail_q),
    .cmp_next              (u_lock.cmp_next_q),
    .cmp_htag              (u_lock.cmp_htag_q),
    .active                (u_state.active_q),
    .acks_left             (u_state.acks_left_q),
    .acks_taken            (u_state.acks_taken),
    .acks_added            (u_state.acks_added),
    .bcast_wait            (u_state.bcast_wait_q),
    .bdone_pend            (u_state.bdone_pend_q),
    .notices_done          (u_state.notices_done),
    .lk_solo               (u_lock.lk_solo_q),
    .cmp_bdone             (u_lock.cmp_bdone_q),
    .rel_trk_oh            (u_lock.rel_trk_oh_q),
    .mv_trk_oh             (u_lock.mv_trk_oh_q),
    .alloc                 (trk_alloc),
    .claim_trk_valid       (u_notice.claim_valid_q),
    .claim_trk             (u_notice.claim_trk_q),
    .op_valid_d6           (op_valid_d6_q),
    .op_trk_d6             (op_trk_d6_q),
    .op_notice_replay_d6   (op_replay_d6_q),
    .dir_trk_disp_valid_d6 (dir_trk_disp_valid_d6),
    .dir_trk_disp_d6       (dir_trk_disp_d6),
    .dir_trk_bi_claim_d5   (dir_trk_bi_claim_d5),
    .rsp_trk_ack_valid     (rsp_trk_ack_valid),
    .rsp_trk_ack           (rsp_trk_ack),
    .rsp_trk_data_valid    (rsp_trk_data_valid),
    .rsp_trk_data_htag     (rsp_trk_data_htag),
    .rsp_trk_compack_valid (rsp_trk_compack_valid),
    .rsp_trk_compack_htag  (rsp_trk_compack_htag),
    .trk_out_rsp_valid     (trk_out_rsp_valid),
    .trk_out_rsp_flit      (trk_out_rsp_flit),
    .out_trk_rsp_ready     (out_trk_rsp_ready),
    .trk_mem_wr_valid      (trk_mem_wr_valid),
    .trk_mem_wr_req        (trk_mem_wr_req),
    .mem_trk_wr_ready      (mem_trk_wr_ready),
    .trk_mem_rd_valid      (trk_mem_rd_valid),
    .trk_mem_rd            (trk_mem_rd),
    .mem_trk_rd_ready      (mem_trk_rd_ready),
    .snp_trk_bcast_valid   (snp_trk_bcast_valid),
    .snp_trk_bcast_htag    (snp_trk_bcast_htag),
    .snp_trk_bdone_valid   (snp_trk_bdone_valid),
    .snp_trk_bdone_htag    (snp_trk_bdone_htag),
    .ing_trk_evq_valid     (ing_trk_evq_valid),
    .ing_trk_evq_line      (ing_trk_evq_line),
    .trk_ing_claim_valid   (trk_ing_claim_valid),
    .trk_ing_claim         (trk_ing_claim),
    .ing_trk_claim_ready   (ing_trk_claim_ready),
    .snp_trk_ready         (snp_trk_ready),
    .trk_dir_issue_valid_d1(trk_dir_issue_valid_d1)
);
