module lhn_ctrl_seq
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dir_init_done,

    // operations accepted by the registers
    input  logic             regs_seq_domain_start,
    input  logic             regs_seq_domain_join,
    input  logic [CoreW-1:0] regs_seq_domain_core,
    input  logic             regs_seq_sweep_start,
    input  logic             regs_seq_clear_start,
    input  logic [ SetW-1:0] regs_seq_clear_set,
    output logic             seq_regs_domain_busy,
    output logic             seq_regs_domain_done,
    output logic             seq_regs_domain_finish,
    output logic             seq_regs_sweep_busy,
    output logic             seq_regs_sweep_finish,
    output logic             seq_regs_clear_busy,

    // ingress and trackers
    output logic [NumCores-1:0] ctrl_ing_refuse,
    output logic [   CoreW-1:0] ctrl_query_core,
    input  logic                ing_ctrl_core_busy,
    input  logic                trk_ctrl_core_busy,

    // snoop issue
    output logic [NumCores-1:0] ctrl_snp_domain_mask,
    output logic                ctrl_snp_bcast_hold,
    input  logic                snp_ctrl_bcast_idle,
    input  logic [NumCores-1:0] snp_ctrl_named_pending,
    input  logic [NumCores-1:0] snp_ctrl_bcast_pending,

    // back-invalidation engine
    output logic      ctrl_bi_walk_valid,
    output walk_cmd_t ctrl_bi_walk,
    input  logic      bi_ctrl_walk_ready,
    input  logic      bi_ctrl_walk_done
);

  // The busy signals may lag the query core and the state they report by up to
  // QuerySettle cycles each, by different amounts. Samples of the first
  // QuerySettle cycles are ignored, and a request moving from the ingress to a
  // tracker is caught by asking for QuietCycles low samples in a row.
  localparam int unsigned QuerySettle = 3;
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned QuietW = 3;
  localparam logic [QuietW-1:0] QuietStart = QuietW'(QuerySettle);
  localparam logic [QuietW-1:0] QuietEnd = QuietW'(QuerySettle + QuietCycles - 1);

  // one walk of each kind at most, because a second request is refused while the first runs
  localparam int unsigned WalkQueueDepth = 4;

  typedef enum logic [2:0] {
    DOM_IDLE        = 3'd0,
    DOM_LEAVE_QUIET = 3'd1,
    DOM_LEAVE_WALK  = 3'd2,
    DOM_LEAVE_NAMED = 3'd3,
    DOM_LEAVE_BCAST = 3'd4,
    DOM_JOIN_HOLD   = 3'd5,
    DOM_JOIN_DROP   = 3'd6
  } dom_state_e;

  dom_state_e                dom_state_q;
  dom_state_e                dom_state_d;
  logic       [   CoreW-1:0] dom_core_q;
  logic                      dom_done_q;
  logic       [  QuietW-1:0] quiet_count_q;
  logic       [NumCores-1:0] mask_q;
  logic       [NumCores-1:0] refuse_q;
  logic                      hold_q;
  logic                      core_busy;
  logic                      named_pending;
  logic                      bcast_pending;
  logic                      scan_finish;
  logic                      mask_clear;
  logic                      mask_set;
  logic                      dom_finish;

  assign core_busy = ing_ctrl_core_busy || trk_ctrl_core_busy;
  assign named_pending = snp_ctrl_named_pending[dom_core_q];
  assign bcast_pending = snp_ctrl_bcast_pending[dom_core_q];

  // domain sequencer
  always_comb begin
    dom_state_d = dom_state_q;
    mask_clear  = 1'b0;
    mask_set    = 1'b0;
    dom_finish  = 1'b0;
    unique case (dom_state_q)
      DOM_IDLE: begin
        if (regs_seq_domain_start) begin
          dom_state_d = regs_seq_domain_join ? DOM_JOIN_HOLD : DOM_LEAVE_QUIET;
        end
      end
      DOM_LEAVE_QUIET: begin
        if (dir_init_done && (quiet_count_q == QuietEnd) && !core_busy) begin
          dom_state_d = DOM_LEAVE_WALK;
        end
      end
      DOM_LEAVE_WALK: begin
        if (scan_finish) begin
          dom_state_d = DOM_LEAVE_NAMED;
        end
      end
      DOM_LEAVE_NAMED: begin
        if (!named_pending) begin
          mask_clear  = 1'b1;
          dom_state_d = DOM_LEAVE_BCAST;
        end
      end
      DOM_LEAVE_BCAST: begin
        if (!bcast_pending) begin
          dom_finish  = 1'b1;
          dom_state_d = DOM_IDLE;
        end
      end
      DOM_JOIN_HOLD: begin
        if (dir_init_done && hold_q && snp_ctrl_bcast_idle) begin
          mask_set    = 1'b1;
          dom_state_d = DOM_JOIN_DROP;
        end
      end
      DOM_JOIN_DROP: begin
        dom_finish  = 1'b1;
        dom_state_d = DOM_IDLE;
      end
      default: begin
        dom_state_d = DOM_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dom_state_q <= DOM_IDLE;
    end else begin
      dom_state_q <= dom_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dom_core_q <= '0;
    end else if (regs_seq_domain_start) begin
      dom_core_q <= regs_seq_domain_core;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dom_done_q <= 1'b0;
    end else if (regs_seq_domain_start || dom_finish) begin
      dom_done_q <= dom_finish;
    end
  end

  // consecutive quiet samples of the leaving core
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count_q <= '0;
    end else if (regs_seq_domain_start) begin
      quiet_count_q <= '0;
    end else if ((dom_state_q == DOM_LEAVE_QUIET) && dir_init_done) begin
      if (core_busy && (quiet_count_q >= QuietStart)) begin
        quiet_count_q <= QuietStart;
      end else if (quiet_count_q != QuietEnd) begin
        quiet_count_q <= quiet_count_q + 1'b1;
      end
    end
  end

  // domain mask and refusals
  logic [NumCores-1:0] core_onehot;

  always_comb begin
    core_onehot = '0;
    core_onehot[dom_core_q] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (mask_clear || mask_set) begin
      mask_q <= mask_set ? (mask_q | core_onehot) : (mask_q & ~core_onehot);
    end
  end

  logic [NumCores-1:0] start_onehot;
  logic                refuse_start;

  always_comb begin
    start_onehot = '0;
    start_onehot[regs_seq_domain_core] = 1'b1;
  end

  assign refuse_start = regs_seq_domain_start && !regs_seq_domain_join;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_q <= '0;
    end else if (refuse_start || mask_set) begin
      refuse_q <= refuse_start ? (refuse_q | start_onehot) : (refuse_q & ~core_onehot);
    end
  end

  // the hold rises with the accepted join and falls one cycle after the mask bit is set
  logic hold_drop;

  assign hold_drop = (dom_state_q == DOM_JOIN_DROP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if ((regs_seq_domain_start && regs_seq_domain_join) || hold_drop) begin
      hold_q <= !hold_drop;
    end
  end

  assign ctrl_snp_domain_mask = mask_q;
  assign ctrl_ing_refuse = refuse_q;
  assign ctrl_query_core = dom_core_q;
  assign ctrl_snp_bcast_hold = hold_q;
  assign seq_regs_domain_busy = (dom_state_q != DOM_IDLE);
  assign seq_regs_domain_done = dom_done_q;
  assign seq_regs_domain_finish = dom_finish;

  // walks, queued in the order their writes were accepted
  logic                                     walk_push;
  walk_cmd_t                                walk_push_cmd;
  // the queue has room for one walk of each kind, so a push always finds an entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     walk_push_ready;
  logic      [$clog2(WalkQueueDepth+1)-1:0] walk_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     walk_head_valid;
  walk_cmd_t                                walk_head;
  logic                                     walk_head_go;
  logic                                     walk_load;
  logic                                     walk_valid_q;
  logic                                     walk_active_q;
  walk_cmd_t                                walk_cmd_q;
  logic                                     walk_finish;

  always_comb begin
    walk_push = refuse_start || regs_seq_sweep_start || regs_seq_clear_start;
    walk_push_cmd = '0;
    if (refuse_start) begin
      walk_push_cmd.kind = WALK_SCAN;
      walk_push_cmd.core = regs_seq_domain_core;
    end else if (regs_seq_sweep_start) begin
      walk_push_cmd.kind = WALK_SWEEP;
    end else begin
      walk_push_cmd.kind = WALK_CLEAR;
      walk_push_cmd.set  = regs_seq_clear_set;
    end
  end

  lhn_fifo #(
      .Width($bits(walk_cmd_t)),
      .Depth(WalkQueueDepth)
  ) u_walk_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(walk_push),
      .push_data (walk_push_cmd),
      .push_ready(walk_push_ready),
      .pop_valid (walk_head_valid),
      .pop_data  (walk_head),
      .pop_ready (walk_load),
      .count     (walk_count)
  );

  // a scan at the head waits until its leave has seen the core quiet
  assign walk_head_go = dir_init_done &&
      ((walk_head.kind != WALK_SCAN) || (dom_state_q == DOM_LEAVE_WALK));
  assign walk_load = walk_head_valid && walk_head_go && !walk_valid_q && !walk_active_q;
  assign walk_finish = walk_active_q && bi_ctrl_walk_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q  <= 1'b0;
      walk_active_q <= 1'b0;
    end else begin
      if (walk_load || bi_ctrl_walk_ready) begin
        walk_valid_q <= walk_load;
      end
      if ((walk_valid_q && bi_ctrl_walk_ready) || walk_finish) begin
        walk_active_q <= !walk_finish;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_cmd_q <= '0;
    end else if (walk_load) begin
      walk_cmd_q <= walk_head;
    end
  end

  assign ctrl_bi_walk_valid = walk_valid_q;
  assign ctrl_bi_walk = walk_cmd_q;
  assign scan_finish = walk_finish && (walk_cmd_q.kind == WALK_SCAN);

  // sweep and marker clear status
  logic sweep_busy_q;
  logic clear_busy_q;
  logic sweep_finish;
  logic clear_finish;

  assign sweep_finish = walk_finish && (walk_cmd_q.kind == WALK_SWEEP);
  assign clear_finish = walk_finish && (walk_cmd_q.kind == WALK_CLEAR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_busy_q <= 1'b0;
      clear_busy_q <= 1'b0;
    end else begin
      if (regs_seq_sweep_start || sweep_finish) begin
        sweep_busy_q <= regs_seq_sweep_start;
      end
      if (regs_seq_clear_start || clear_finish) begin
        clear_busy_q <= regs_seq_clear_start;
      end
    end
  end

  assign seq_regs_sweep_busy   = sweep_busy_q;
  assign seq_regs_sweep_finish = sweep_finish;
  assign seq_regs_clear_busy   = clear_busy_q;

endmodule
