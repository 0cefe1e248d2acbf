// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_quiet_chk
  import lhn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  mesh_hn_req_valid,
    input req_flit_t             mesh_hn_req_flit,
    input logic                  ing_trk_core_valid,
    input req_flit_t             ing_trk_core_req,
    input logic                  trk_ing_core_ready,
    input logic      [CoreW-1:0] ctrl_query_core,
    input logic                  ing_ctrl_core_busy,
    input logic                  trk_ctrl_core_busy
);

  // low busy samples in a row that the leave sequencer takes as quiet
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned RunW = $clog2(QuietCycles + 1);

  logic                        busy;
  logic [CoreW-1:0]            query_prev_q;

  // core-class arrivals at the port and hand-offs to the trackers, two cycles of history
  logic [      2:1]            arrival_valid_q;
  logic [      2:1][CoreW-1:0] arrival_core_q;
  logic [      2:1]            handoff_valid_q;
  logic [      2:1][CoreW-1:0] handoff_core_q;
  logic                        arrival;
  logic                        handoff;

  // checkpoints at which a request of the query core is known to be in the slice
  logic                        seen_arrival;
  logic                        seen_handoff_ingress;
  logic                        seen_handoff_tracker;
  logic                        checkpoint;

  // low samples in a row from a checkpoint on
  logic [ RunW-1:0]            low_run_q;
  logic [ RunW-1:0]            low_run;
  logic                        exposed_q;
  logic                        exposed;

  assign busy = ing_ctrl_core_busy || trk_ctrl_core_busy;
  assign arrival = mesh_hn_req_valid && (mesh_hn_req_flit.op == REQ_READ_SHARED ||
                                         mesh_hn_req_flit.op == REQ_READ_UNIQUE ||
                                         mesh_hn_req_flit.op == REQ_AMO);
  assign handoff = ing_trk_core_valid && trk_ing_core_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid_q <= '0;
      handoff_valid_q <= '0;
    end else begin
      arrival_valid_q <= {arrival_valid_q[1], arrival};
      handoff_valid_q <= {handoff_valid_q[1], handoff};
    end
  end

  always_ff @(posedge clk) begin
    query_prev_q      <= ctrl_query_core;
    arrival_core_q[1] <= mesh_hn_req_flit.src;
    arrival_core_q[2] <= arrival_core_q[1];
    handoff_core_q[1] <= ing_trk_core_req.src;
    handoff_core_q[2] <= handoff_core_q[1];
  end

  // A report in cycle t+1 describes the query core of cycle t. A request that arrives in cycle a
  // is held by the ingress at the start of a+1, and one handed off in cycle h is held by the
  // ingress at the start of h and by a tracker at the start of h+1.
  assign seen_arrival = arrival_valid_q[2] && (arrival_core_q[2] == query_prev_q);
  assign seen_handoff_ingress = handoff_valid_q[1] && (handoff_core_q[1] == query_prev_q);
  assign seen_handoff_tracker = handoff_valid_q[2] && (handoff_core_q[2] == query_prev_q);
  assign checkpoint = seen_arrival || seen_handoff_ingress || seen_handoff_tracker;

  // A checkpoint that falls on a low sample starts a run, which must end before the sequencer
  // would count it as quiet. A change of query core ends the run, because the sequencer ignores
  // the busy signals after it.
  assign exposed = (checkpoint || exposed_q) && !busy;
  assign low_run = !exposed ? '0 : !exposed_q ? RunW'(1) :
      (low_run_q == RunW'(QuietCycles) ? low_run_q : low_run_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_run_q <= '0;
      exposed_q <= 1'b0;
    end else begin
      low_run_q <= low_run;
      exposed_q <= exposed && (ctrl_query_core == query_prev_q);
    end
  end

  quiet_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) exposed |-> (low_run < RunW'(QuietCycles)));

  arrival_seen :
  assert property (@(posedge clk) disable iff (!rst_n) seen_arrival |-> busy);

  handoff_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seen_handoff_ingress || seen_handoff_tracker) |-> busy);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_top lhn_quiet_chk u_quiet_chk (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .mesh_hn_req_valid (mesh_hn_req_valid),
    .mesh_hn_req_flit  (mesh_hn_req_flit),
    .ing_trk_core_valid(ing_trk_core_valid),
    .ing_trk_core_req  (ing_trk_core_req),
    .trk_ing_core_ready(trk_ing_core_ready),
    .ctrl_query_core   (ctrl_query_core),
    .ing_ctrl_core_busy(ing_ctrl_core_busy),
    .trk_ctrl_core_busy(trk_ctrl_core_busy)
);
