// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_ctrl_seq_chk
  import lhn_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     dir_init_done,
    input logic                     regs_seq_domain_start,
    input logic                     regs_seq_domain_join,
    input logic      [   CoreW-1:0] regs_seq_domain_core,
    input logic                     regs_seq_sweep_start,
    input logic                     regs_seq_clear_start,
    input logic      [    SetW-1:0] regs_seq_clear_set,
    input logic                     seq_regs_domain_busy,
    input logic                     seq_regs_domain_done,
    input logic                     seq_regs_domain_finish,
    input logic      [NumCores-1:0] ctrl_ing_refuse,
    input logic      [   CoreW-1:0] ctrl_query_core,
    input logic                     ing_ctrl_core_busy,
    input logic                     trk_ctrl_core_busy,
    input logic      [NumCores-1:0] ctrl_snp_domain_mask,
    input logic                     ctrl_snp_bcast_hold,
    input logic                     snp_ctrl_bcast_idle,
    input logic      [NumCores-1:0] snp_ctrl_named_pending,
    input logic      [NumCores-1:0] snp_ctrl_bcast_pending,
    input logic                     ctrl_bi_walk_valid,
    input walk_cmd_t                ctrl_bi_walk,
    input logic                     bi_ctrl_walk_ready,
    input logic                     bi_ctrl_walk_done,
    input logic                     walk_active_q
);

  localparam int unsigned ShadowDepth = 4;
  localparam int unsigned ShadowW = $clog2(ShadowDepth + 1);

  logic [NumCores-1:0] mask_prev_q;
  logic [NumCores-1:0] named_prev_q;
  logic [NumCores-1:0] refuse_prev_q;
  logic                hold_prev_q;
  logic                idle_prev_q;
  logic [NumCores-1:0] mask_fell;
  logic [NumCores-1:0] mask_rose;

  logic                live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    mask_prev_q   <= ctrl_snp_domain_mask;
    named_prev_q  <= snp_ctrl_named_pending;
    refuse_prev_q <= ctrl_ing_refuse;
    hold_prev_q   <= ctrl_snp_bcast_hold;
    idle_prev_q   <= snp_ctrl_bcast_idle;
  end

  assign mask_fell = mask_prev_q & ~ctrl_snp_domain_mask;
  assign mask_rose = ~mask_prev_q & ctrl_snp_domain_mask;

  // leave: the bit falls only for a refused core without named snoops, and never the last one
  mask_fall_named_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q |-> ((mask_fell & named_prev_q) == '0));

  mask_fall_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q |-> ((mask_fell & ~refuse_prev_q) == '0));

  mask_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_snp_domain_mask != '0);

  // join: the bit rises only while broadcasts are held and none is in flight
  mask_rise_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_q && (mask_rose != '0)) |-> (hold_prev_q && idle_prev_q && ctrl_snp_bcast_hold));

  mask_one_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q |-> ((mask_fell | mask_rose) & ((mask_fell | mask_rose) - 1'b1)) == '0);

  // done: a leave only once no broadcast that included the core is pending
  done_after_bcast :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_regs_domain_finish && !ctrl_snp_domain_mask[ctrl_query_core]) |->
      !snp_ctrl_bcast_pending[ctrl_query_core]);

  done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(seq_regs_domain_busy && seq_regs_domain_done));

  hold_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_snp_bcast_hold |-> seq_regs_domain_busy);

  // walks: one at a time, held until taken, a scan only of a refused core still in the mask
  walk_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctrl_bi_walk_valid && !bi_ctrl_walk_ready) |=>
      (ctrl_bi_walk_valid && $stable(
      ctrl_bi_walk
  )));

  walk_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_bi_walk_valid |-> !walk_active_q);

  walk_done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) bi_ctrl_walk_done |-> walk_active_q);

  walk_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_bi_walk_valid |-> dir_init_done);

  walk_scan_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctrl_bi_walk_valid && (ctrl_bi_walk.kind == WALK_SCAN)) |->
      (ctrl_ing_refuse[ctrl_bi_walk.core] && ctrl_snp_domain_mask[ctrl_bi_walk.core]));

  walk_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_bi_walk_valid |-> (ctrl_bi_walk.kind != walk_e'(2'd3)));

  // walks start in the order their writes were accepted
  walk_cmd_t [ShadowDepth-1:0] shadow_q;
  logic      [    ShadowW-1:0] shadow_count_q;
  logic                        shadow_push;
  walk_cmd_t                   shadow_push_cmd;
  logic                        walk_take;

  assign walk_take = ctrl_bi_walk_valid && bi_ctrl_walk_ready;

  always_comb begin
    shadow_push = 1'b1;
    shadow_push_cmd = '0;
    if (regs_seq_domain_start && !regs_seq_domain_join) begin
      shadow_push_cmd.kind = WALK_SCAN;
      shadow_push_cmd.core = regs_seq_domain_core;
    end else if (regs_seq_sweep_start) begin
      shadow_push_cmd.kind = WALK_SWEEP;
    end else if (regs_seq_clear_start) begin
      shadow_push_cmd.kind = WALK_CLEAR;
      shadow_push_cmd.set  = regs_seq_clear_set;
    end else begin
      shadow_push = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
    end else begin
      if (walk_take) begin
        for (int i = 0; i < ShadowDepth - 1; i++) begin
          shadow_q[i] <= shadow_q[i+1];
        end
      end
      if (shadow_push) begin
        shadow_q[shadow_count_q-ShadowW'(walk_take)] <= shadow_push_cmd;
      end
      shadow_count_q <= shadow_count_q + ShadowW'(shadow_push) - ShadowW'(walk_take);
    end
  end

  walk_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_bi_walk_valid |-> ((shadow_count_q != '0) && (ctrl_bi_walk == shadow_q[0])));

  walk_shadow_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count_q < ShadowW'(ShadowDepth));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_ctrl_seq lhn_ctrl_seq_chk u_ctrl_seq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .dir_init_done         (dir_init_done),
    .regs_seq_domain_start (regs_seq_domain_start),
    .regs_seq_domain_join  (regs_seq_domain_join),
    .regs_seq_domain_core  (regs_seq_domain_core),
    .regs_seq_sweep_start  (regs_seq_sweep_start),
    .regs_seq_clear_start  (regs_seq_clear_start),
    .regs_seq_clear_set    (regs_seq_clear_set),
    .seq_regs_domain_busy  (seq_regs_domain_busy),
    .seq_regs_domain_done  (seq_regs_domain_done),
    .seq_regs_domain_finish(seq_regs_domain_finish),
    .ctrl_ing_refuse       (ctrl_ing_refuse),
    .ctrl_query_core       (ctrl_query_core),
    .ing_ctrl_core_busy    (ing_ctrl_core_busy),
    .trk_ctrl_core_busy    (trk_ctrl_core_busy),
    .ctrl_snp_domain_mask  (ctrl_snp_domain_mask),
    .ctrl_snp_bcast_hold   (ctrl_snp_bcast_hold),
    .snp_ctrl_bcast_idle   (snp_ctrl_bcast_idle),
    .snp_ctrl_named_pending(snp_ctrl_named_pending),
    .snp_ctrl_bcast_pending(snp_ctrl_bcast_pending),
    .ctrl_bi_walk_valid    (ctrl_bi_walk_valid),
    .ctrl_bi_walk          (ctrl_bi_walk),
    .bi_ctrl_walk_ready    (bi_ctrl_walk_ready),
    .bi_ctrl_walk_done     (bi_ctrl_walk_done),
    .walk_active_q         (walk_active_q)
);
