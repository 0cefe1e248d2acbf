module lhn_bi_walk
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // walks from the control block
    input  logic      ctrl_bi_walk_valid,
    input  walk_cmd_t ctrl_bi_walk,
    output logic      bi_ctrl_walk_ready,
    output logic      bi_ctrl_walk_done,

    // passes to the trackers
    output logic       bi_trk_walk_valid,
    output dir_issue_t bi_trk_walk,
    input  logic       trk_bi_walk_ready,

    // pass results
    input logic            dir_bi_walk_valid_d5,
    input logic            dir_bi_walk_replay_d5,
    input logic [SetW-1:0] dir_bi_walk_set_d5,
    input logic [  WayW:0] dir_bi_walk_left_d5,

    // pacing
    input logic              trk_bi_walk_room,
    input logic [QuotaW-1:0] trk_bi_walk_held,
    input logic              trk_bi_walk_busy,
    input logic              mesh_hn_rsp_valid
);

  // sets in progress, passes in flight plus sets waiting for a revisit
  localparam int unsigned SetsOpen = 8;
  localparam int unsigned OpenW = $clog2(SetsOpen + 1);
  localparam int unsigned NextW = SetW + 1;

  // a pass issues at most every fourth cycle, so passes take at most a quarter of issue
  localparam int unsigned PassGap = 4;
  localparam int unsigned GapW = $clog2(PassGap);

  // response-in window, in flits of 64 cycles
  localparam int unsigned RspWindowW = 6;
  localparam int unsigned RspCountW = RspWindowW + 1;
  localparam logic [RspCountW-1:0] RspWindow = RspCountW'(1 << RspWindowW);
  localparam logic [RspCountW-1:0] RspMargin = RspCountW'(8);
  localparam int unsigned RspPerBiShift = 2;

  // walk in progress
  logic                        busy_q;
  walk_e                       kind_q;
  logic       [     CoreW-1:0] core_q;
  logic       [     NextW-1:0] next_set_q;
  logic       [     OpenW-1:0] open_q;
  logic                        done_q;
  logic                        start;
  logic                        visited;
  logic                        finish;

  // revisits
  // read only by the checker, because a set is opened only with room for its revisit
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        revisit_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        revisit_push;
  logic                        revisit_valid;
  logic       [      SetW-1:0] revisit_set;
  logic                        revisit_pop;

  // pass issue
  logic                        pass_valid_q;
  dir_issue_t                  pass_q;
  logic                        pass_free;
  logic                        paced;
  logic       [      GapW-1:0] gap_q;
  logic                        issue_new;
  logic                        issue_revisit;
  logic       [      SetW-1:0] issue_set;
  logic                        result_final;

  // response-in load
  logic       [RspWindowW-1:0] window_q;
  logic       [ RspCountW-1:0] rsp_count_q;
  logic       [ RspCountW-1:0] rsp_last_q;
  logic       [ RspCountW-1:0] rsp_spare;
  logic       [    QuotaW-1:0] rsp_limit_q;

  assign bi_ctrl_walk_ready = !busy_q;
  assign start = ctrl_bi_walk_valid && !busy_q;

  // a set is done when its pass was not replayed and left nothing behind
  assign result_final = dir_bi_walk_valid_d5 && !dir_bi_walk_replay_d5 &&
      (dir_bi_walk_left_d5 == '0);
  assign revisit_push = dir_bi_walk_valid_d5 && !result_final;

  // the fill level is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  lhn_fifo #(
      .Width (SetW),
      .Depth (SetsOpen),
      .CountW(OpenW)
  ) u_revisit (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(revisit_push),
      .push_data (dir_bi_walk_set_d5),
      .push_ready(revisit_push_ready),
      .pop_valid (revisit_valid),
      .pop_data  (revisit_set),
      .pop_ready (revisit_pop),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A pass starts only with room in the eviction class and spare response-in capacity.
  // A marker clear starts no back-invalidation, so it is not paced.
  assign paced = (gap_q == '0) &&
      ((kind_q == WALK_CLEAR) || (trk_bi_walk_room && (trk_bi_walk_held < rsp_limit_q)));
  assign pass_free = !pass_valid_q || trk_bi_walk_ready;
  assign visited = next_set_q[SetW];
  assign issue_revisit = busy_q && pass_free && paced && revisit_valid;
  assign issue_new = busy_q && pass_free && paced && !revisit_valid && !visited &&
      (open_q < OpenW'(SetsOpen));
  assign revisit_pop = issue_revisit;
  assign issue_set = issue_revisit ? revisit_set : SetW'(next_set_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_q <= 1'b0;
      pass_q <= '0;
    end else if (issue_new || issue_revisit) begin
      pass_valid_q <= 1'b1;
      pass_q.trk <= '0;
      pass_q.gen <= 1'b0;
      pass_q.cls <= CLS_EVICT;
      pass_q.op <= (kind_q == WALK_SWEEP) ? OP_SWEEP : (kind_q == WALK_SCAN) ? OP_SCAN :
          OP_MARK_CLEAR;
      pass_q.line <= la_from('0, issue_set);
      pass_q.req_core <= core_q;
      pass_q.req_txn <= '0;
      pass_q.lock_owned <= 1'b0;
      pass_q.slot_valid <= 1'b0;
      pass_q.slot <= '0;
      pass_q.full <= 1'b0;
    end else if (trk_bi_walk_ready) begin
      pass_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (issue_new || issue_revisit) begin
      gap_q <= GapW'(PassGap - 1);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  assign bi_trk_walk_valid = pass_valid_q;
  assign bi_trk_walk = pass_q;

  // walk state
  assign finish = busy_q && visited && (open_q == '0) && !pass_valid_q && !trk_bi_walk_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      kind_q <= WALK_SWEEP;
      core_q <= '0;
      next_set_q <= '0;
      open_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= finish;
      if (start) begin
        busy_q <= 1'b1;
        kind_q <= ctrl_bi_walk.kind;
        core_q <= ctrl_bi_walk.core;
        next_set_q <= (ctrl_bi_walk.kind == WALK_CLEAR) ? NextW'(ctrl_bi_walk.set) : '0;
      end else if (finish) begin
        busy_q <= 1'b0;
      end
      if (issue_new) begin
        next_set_q <= (kind_q == WALK_CLEAR) ? '1 : next_set_q + 1'b1;
      end
      open_q <= open_q + OpenW'(issue_new) - OpenW'(result_final);
    end
  end

  assign bi_ctrl_walk_done = done_q;

  // response-in flits per window, and the walk back-invalidations the spare part can carry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      rsp_count_q <= '0;
      rsp_last_q <= '0;
    end else begin
      window_q <= window_q + 1'b1;
      if (window_q == '1) begin
        rsp_last_q  <= rsp_count_q + RspCountW'(mesh_hn_rsp_valid);
        rsp_count_q <= '0;
      end else begin
        rsp_count_q <= rsp_count_q + RspCountW'(mesh_hn_rsp_valid);
      end
    end
  end

  assign rsp_spare = (rsp_last_q + RspMargin < RspWindow) ? (RspWindow - RspMargin - rsp_last_q) : '0;

  // one walk back-invalidation is always allowed, so a walk finishes at any load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_limit_q <= QuotaW'(1);
    end else begin
      rsp_limit_q <= ((rsp_spare >> RspPerBiShift) > RspCountW'(1)) ?
          QuotaW'(rsp_spare >> RspPerBiShift) : QuotaW'(1);
    end
  end

endmodule
