module lhn_out_arb_fv
  import lhn_pkg::*;
#(
    parameter bit CheckCredits = 1'b1,
    parameter bit CheckOrder   = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ing_out_rsp_valid,
    input rspo_flit_t               ing_out_rsp_flit,
    input logic                     trk_out_rsp_valid,
    input rspo_flit_t               trk_out_rsp_flit,
    input logic                     mesh_hn_rsp_credit,
    input logic                     mem_out_dat_valid,
    input dat_flit_t                mem_out_dat_flit,
    input logic                     amo_out_dat_valid,
    input dat_flit_t                amo_out_dat_flit,
    input logic                     mesh_hn_dat_credit,
    input logic       [CreditW-1:0] rsp_credits,
    input logic       [CreditW-1:0] dat_credits
);

  localparam int unsigned HeldW = CreditW + 1;

  logic       out_ing_rsp_ready;
  logic       out_trk_rsp_ready;
  logic       hn_mesh_rsp_valid;
  rspo_flit_t hn_mesh_rsp_flit;
  logic       out_mem_dat_ready;
  logic       out_amo_dat_ready;
  logic       hn_mesh_dat_valid;
  dat_flit_t  hn_mesh_dat_flit;
  logic       mem_send;
  logic       dat_credit_avail;
  logic       rsp_credit_avail;

  lhn_out_arb u_dut (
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
      .hn_mesh_dat_valid (hn_mesh_dat_valid),
      .hn_mesh_dat_flit  (hn_mesh_dat_flit),
      .mesh_hn_dat_credit(mesh_hn_dat_credit)
  );

  assign mem_send = mem_out_dat_valid && out_mem_dat_ready;
  assign dat_credit_avail = (u_dut.dat_credit_q != '0);

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // The mesh owns a fixed number of buffers per channel, chosen freely at reset, and returns a
  // credit only for a buffer it holds.
  logic [HeldW-1:0] rsp_total_q = '0;
  logic [HeldW-1:0] dat_total_q = '0;
  logic [HeldW-1:0] rsp_owed_q;
  logic [HeldW-1:0] dat_owed_q;

  always_ff @(posedge clk) begin
    if (start_q) begin
      rsp_total_q <= HeldW'(rsp_credits);
      dat_total_q <= HeldW'(dat_credits);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_owed_q <= HeldW'(rsp_credits);
      dat_owed_q <= HeldW'(dat_credits);
    end else begin
      rsp_owed_q <= rsp_owed_q - HeldW'(mesh_hn_rsp_credit) + HeldW'(hn_mesh_rsp_valid);
      dat_owed_q <= dat_owed_q - HeldW'(mesh_hn_dat_credit) + HeldW'(hn_mesh_dat_valid);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!mesh_hn_rsp_credit || (rsp_owed_q != '0));
      assume (!mesh_hn_dat_credit || (dat_owed_q != '0));
    end
  end

  // Sources hold an offer until it is taken, and memory data comes as two beats in order. The
  // flit contents are left free, because no property reads them.
  logic ing_wait_q;
  logic trk_wait_q;
  logic mem_wait_q;
  logic amo_wait_q;
  logic mem_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_wait_q <= 1'b0;
      trk_wait_q <= 1'b0;
      mem_wait_q <= 1'b0;
      amo_wait_q <= 1'b0;
      mem_beat_q <= 1'b0;
    end else begin
      ing_wait_q <= ing_out_rsp_valid && !out_ing_rsp_ready;
      trk_wait_q <= trk_out_rsp_valid && !out_trk_rsp_ready;
      mem_wait_q <= mem_out_dat_valid && !out_mem_dat_ready;
      amo_wait_q <= amo_out_dat_valid && !out_amo_dat_ready;
      if (mem_send) begin
        mem_beat_q <= !mem_beat_q;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!ing_wait_q || ing_out_rsp_valid);
      assume (!trk_wait_q || trk_out_rsp_valid);
      assume (!mem_wait_q || mem_out_dat_valid);
      assume (!amo_wait_q || amo_out_dat_valid);
      assume (!mem_out_dat_valid || (mem_out_dat_flit.beat == mem_beat_q));
    end
  end

  // Cycles that an offer waits while its port has a credit, counted from the cycle the offer is
  // first made. A cycle without a credit pauses the count. An atomic result also pauses while the
  // memory holds a line open without offering its second beat, because lines are never split.
  logic [2:0] ing_wait_cycles_q;
  logic [2:0] trk_wait_cycles_q;
  logic [2:0] mem_wait_cycles_q;
  logic [2:0] amo_wait_cycles_q;

  assign rsp_credit_avail = (u_dut.rsp_credit_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_wait_cycles_q <= '0;
      trk_wait_cycles_q <= '0;
      mem_wait_cycles_q <= '0;
      amo_wait_cycles_q <= '0;
    end else begin
      ing_wait_cycles_q <= !(ing_out_rsp_valid && !out_ing_rsp_ready) ? '0 :
          ing_wait_cycles_q + 3'(rsp_credit_avail);
      trk_wait_cycles_q <= !(trk_out_rsp_valid && !out_trk_rsp_ready) ? '0 :
          trk_wait_cycles_q + 3'(rsp_credit_avail);
      mem_wait_cycles_q <= !(mem_out_dat_valid && !out_mem_dat_ready) ? '0 :
          mem_wait_cycles_q + 3'(dat_credit_avail);
      amo_wait_cycles_q <= !(amo_out_dat_valid && !out_amo_dat_ready) ? '0 :
          amo_wait_cycles_q + 3'(dat_credit_avail && !(u_dut.mid_line_q && !mem_out_dat_valid));
    end
  end

  always_comb begin
    // credits: held at the home, in the port register and owed by the mesh
    if (rst_n && CheckCredits) begin
      assert (!rsp_total_q[CreditW] && !dat_total_q[CreditW]);
      assert (rsp_owed_q <= rsp_total_q);
      assert (dat_owed_q <= dat_total_q);
      assert (HeldW'(u_dut.rsp_credit_q) + HeldW'(hn_mesh_rsp_valid) + rsp_owed_q == rsp_total_q);
      assert (HeldW'(u_dut.dat_credit_q) + HeldW'(hn_mesh_dat_valid) + dat_owed_q == dat_total_q);
    end

    // arbitration
    if (rst_n && CheckOrder) begin
      assert (ing_wait_cycles_q <= 3'd1);
      assert (trk_wait_cycles_q <= 3'd1);
      assert (mem_wait_cycles_q <= 3'd1);
      assert (amo_wait_cycles_q <= 3'd2);
    end
  end

endmodule
