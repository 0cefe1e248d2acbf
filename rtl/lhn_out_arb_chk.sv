// rst_n both clears the shadow counters and gates every property through disable iff
/* verilator lint_off SYNCASYNCNET */
module lhn_out_arb_chk
  import lhn_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ing_out_rsp_valid,
    input rspo_flit_t               ing_out_rsp_flit,
    input logic                     out_ing_rsp_ready,
    input logic                     trk_out_rsp_valid,
    input rspo_flit_t               trk_out_rsp_flit,
    input logic                     out_trk_rsp_ready,
    input logic                     hn_mesh_rsp_valid,
    input rspo_flit_t               hn_mesh_rsp_flit,
    input logic                     mesh_hn_rsp_credit,
    input logic                     mem_out_dat_valid,
    input dat_flit_t                mem_out_dat_flit,
    input logic                     out_mem_dat_ready,
    input logic                     amo_out_dat_valid,
    input dat_flit_t                amo_out_dat_flit,
    input logic                     out_amo_dat_ready,
    input logic                     mid_line_q,
    input logic                     amo_turn_q,
    input logic                     hn_mesh_dat_valid,
    input dat_flit_t                hn_mesh_dat_flit,
    input logic                     mesh_hn_dat_credit,
    input logic       [CreditW-1:0] rsp_credit_q,
    input logic       [CreditW-1:0] dat_credit_q
);

  localparam int unsigned HeldW = CreditW + 1;

  // credits held at the port, counted from the port signals alone
  logic [HeldW-1:0] rsp_held_q;
  logic [HeldW-1:0] dat_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_held_q <= '0;
      dat_held_q <= '0;
    end else begin
      rsp_held_q <= rsp_held_q + HeldW'(mesh_hn_rsp_credit) - HeldW'(hn_mesh_rsp_valid);
      dat_held_q <= dat_held_q + HeldW'(mesh_hn_dat_credit) - HeldW'(hn_mesh_dat_valid);
    end
  end

  // credits
  rsp_port_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) hn_mesh_rsp_valid |-> rsp_held_q != '0);

  dat_port_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) hn_mesh_dat_valid |-> dat_held_q != '0);

  rsp_credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_hn_rsp_credit && !out_ing_rsp_ready && !out_trk_rsp_ready |-> rsp_credit_q != '1);

  dat_credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_hn_dat_credit && !(mem_out_dat_valid && out_mem_dat_ready) && !out_amo_dat_ready |->
        dat_credit_q != '1);

  rsp_credit_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ing_rsp_ready || out_trk_rsp_ready |-> rsp_credit_q != '0);

  dat_credit_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_mem_dat_ready || out_amo_dat_ready |-> dat_credit_q != '0);

  rsp_credit_matches_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    HeldW'(rsp_credit_q) + HeldW'(hn_mesh_rsp_valid) == rsp_held_q);

  dat_credit_matches_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    HeldW'(dat_credit_q) + HeldW'(hn_mesh_dat_valid) == dat_held_q);

  // response arbitration
  rsp_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_ing_rsp_ready && out_trk_rsp_ready));

  ing_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_ing_rsp_ready |-> ing_out_rsp_valid);

  trk_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_trk_rsp_ready |-> trk_out_rsp_valid);

  ing_flit_to_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ing_rsp_ready |=> hn_mesh_rsp_valid && hn_mesh_rsp_flit == $past(
      ing_out_rsp_flit
  ));

  trk_flit_to_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_trk_rsp_ready |=> hn_mesh_rsp_valid && hn_mesh_rsp_flit == $past(
      trk_out_rsp_flit
  ));

  rsp_port_only_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) hn_mesh_rsp_valid |-> $past(
      out_ing_rsp_ready || out_trk_rsp_ready
  ));

  dat_flit_to_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_out_dat_valid && out_mem_dat_ready |=>
        hn_mesh_dat_valid && hn_mesh_dat_flit == $past(
      mem_out_dat_flit
  ));

  dat_port_only_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) hn_mesh_dat_valid |-> $past(
      (mem_out_dat_valid && out_mem_dat_ready) || out_amo_dat_ready
  ));

  // atomic results
  amo_flit_to_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_amo_dat_ready |=> hn_mesh_dat_valid && hn_mesh_dat_flit == $past(
      amo_out_dat_flit
  ));

  amo_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_amo_dat_ready |-> amo_out_dat_valid);

  one_data_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(out_amo_dat_ready && mem_out_dat_valid && out_mem_dat_ready));

  amo_between_lines :
  assert property (@(posedge clk) disable iff (!rst_n) out_amo_dat_ready |-> !mid_line_q);

  amo_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    amo_out_dat_valid && !out_amo_dat_ready |=> amo_out_dat_valid && $stable(
      amo_out_dat_flit
  ));

  // a result that has waited goes at the next line boundary
  amo_turn_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    amo_out_dat_valid && amo_turn_q && !mid_line_q && (dat_credit_q != '0) |-> out_amo_dat_ready);

  // Wait bounds. An offer counts the cycles it waits while its port holds a credit, from the
  // cycle it is first offered, so cycles without a credit pause the count and never restart
  // it. An atomic result also pauses while the memory holds a line open without offering its
  // second beat.
  logic [2:0] ing_wait_cycles_q;
  logic [2:0] trk_wait_cycles_q;
  logic [2:0] mem_wait_cycles_q;
  logic [2:0] amo_wait_cycles_q;
  logic       ing_waits;
  logic       trk_waits;
  logic       mem_waits;
  logic       amo_waits;
  logic       mem_line_open;

  assign ing_waits = ing_out_rsp_valid && !out_ing_rsp_ready;
  assign trk_waits = trk_out_rsp_valid && !out_trk_rsp_ready;
  assign mem_waits = mem_out_dat_valid && !out_mem_dat_ready;
  assign amo_waits = amo_out_dat_valid && !out_amo_dat_ready;
  assign mem_line_open = mid_line_q && !mem_out_dat_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_wait_cycles_q <= '0;
      trk_wait_cycles_q <= '0;
      mem_wait_cycles_q <= '0;
      amo_wait_cycles_q <= '0;
    end else begin
      ing_wait_cycles_q <= !ing_waits ? '0 : ing_wait_cycles_q + 3'(rsp_credit_q != '0);
      trk_wait_cycles_q <= !trk_waits ? '0 : trk_wait_cycles_q + 3'(rsp_credit_q != '0);
      mem_wait_cycles_q <= !mem_waits ? '0 : mem_wait_cycles_q + 3'(dat_credit_q != '0);
      amo_wait_cycles_q <= !amo_waits ? '0 :
          amo_wait_cycles_q + 3'((dat_credit_q != '0) && !mem_line_open);
    end
  end

  ing_rsp_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ing_wait_cycles_q <= 3'd1);

  trk_rsp_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) trk_wait_cycles_q <= 3'd1);

  // at most one atomic result goes ahead of a read beat
  mem_dat_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wait_cycles_q <= 3'd1);

  amo_dat_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) amo_wait_cycles_q <= 3'd2);

  // a line that a result passed goes before the next result
  logic passed_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_line_q <= 1'b0;
    end else if (out_amo_dat_ready || (mem_out_dat_valid && out_mem_dat_ready)) begin
      passed_line_q <= out_amo_dat_ready && mem_out_dat_valid;
    end
  end

  passed_line_first :
  assert property (@(posedge clk) disable iff (!rst_n) passed_line_q |-> !out_amo_dat_ready);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lhn_out_arb lhn_out_arb_chk u_out_arb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ing_out_rsp_valid (ing_out_rsp_valid),
    .ing_out_rsp_flit  (ing_out_rsp_flit),
    .out_ing_rsp_ready (out_ing_rsp_ready),
    .trk_out_rsp_valid (trk_out_rsp_valid),
    .trk_out_rsp_flit  (trk_out_rsp_flit),
    .out_trk_rsp_ready (out_trk_rsp_ready),
    .hn_mesh_rsp_valid (hn_mesh_rsp_valid),
    .hn_mesh_rsp_flit  (hn_mesh_rsp_flit),
    .mesh_hn_rsp_credit(mesh_hn_rsp_credit),
    .mem_out_dat_valid (mem_out_dat_valid),
    .mem_out_dat_flit  (mem_out_dat_flit),
    .out_mem_dat_ready (out_mem_dat_ready),
    .amo_out_dat_valid (amo_out_dat_valid),
    .amo_out_dat_flit  (amo_out_dat_flit),
    .out_amo_dat_ready (out_amo_dat_ready),
    .mid_line_q        (mid_line_q),
    .amo_turn_q        (amo_turn_q),
    .hn_mesh_dat_valid (hn_mesh_dat_valid),
    .hn_mesh_dat_flit  (hn_mesh_dat_flit),
    .mesh_hn_dat_credit(mesh_hn_dat_credit),
    .rsp_credit_q      (rsp_credit_q),
    .dat_credit_q      (dat_credit_q)
);
