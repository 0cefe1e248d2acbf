module lhn_out_arb
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // response sources
    input  logic       ing_out_rsp_valid,
    input  rspo_flit_t ing_out_rsp_flit,
    output logic       out_ing_rsp_ready,
    input  logic       trk_out_rsp_valid,
    input  rspo_flit_t trk_out_rsp_flit,
    output logic       out_trk_rsp_ready,

    // mesh response out
    output logic       hn_mesh_rsp_valid,
    output rspo_flit_t hn_mesh_rsp_flit,
    input  logic       mesh_hn_rsp_credit,

    // read data source
    input  logic      mem_out_dat_valid,
    input  dat_flit_t mem_out_dat_flit,
    output logic      out_mem_dat_ready,

    // atomic results
    input  logic      amo_out_dat_valid,
    input  dat_flit_t amo_out_dat_flit,
    output logic      out_amo_dat_ready,

    // mesh data out
    output logic      hn_mesh_dat_valid,
    output dat_flit_t hn_mesh_dat_flit,
    input  logic      mesh_hn_dat_credit
);

  localparam int unsigned NumRspSrc = 2;
  localparam int unsigned SrcIng = 0;
  localparam int unsigned SrcTrk = 1;

  // response credits and arbitration
  logic       [  CreditW-1:0] rsp_credit_q;
  logic                       rsp_credit_avail;
  logic       [NumRspSrc-1:0] rsp_req;
  logic       [NumRspSrc-1:0] rsp_grant;
  logic                       rsp_send;
  rspo_flit_t                 rsp_flit_sel;
  logic                       rsp_valid_q;
  rspo_flit_t                 rsp_flit_q;

  // data credits
  logic       [  CreditW-1:0] dat_credit_q;
  logic                       dat_credit_avail;
  logic                       dat_send;
  logic                       mem_send;
  logic                       amo_send;
  logic                       mid_line_q;
  logic                       amo_turn_q;
  logic                       mem_owed_q;
  logic                       dat_valid_q;
  dat_flit_t                  dat_flit_q;

  // response arbitration
  assign rsp_credit_avail = (rsp_credit_q != '0);
  assign rsp_req[SrcIng]  = ing_out_rsp_valid && rsp_credit_avail;
  assign rsp_req[SrcTrk]  = trk_out_rsp_valid && rsp_credit_avail;

  lhn_rr_arb #(
      .Width(NumRspSrc)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rsp_req),
      .advance(rsp_send),
      .grant  (rsp_grant)
  );

  assign rsp_send = (rsp_grant != '0);
  assign out_ing_rsp_ready = rsp_grant[SrcIng];
  assign out_trk_rsp_ready = rsp_grant[SrcTrk];
  assign rsp_flit_sel = rsp_grant[SrcTrk] ? trk_out_rsp_flit : ing_out_rsp_flit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credit_q <= '0;
    end else if (rsp_send != mesh_hn_rsp_credit) begin
      rsp_credit_q <= rsp_send ? rsp_credit_q - 1'b1 : rsp_credit_q + 1'b1;
    end
  end

  // response port register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_send;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_send) begin
      rsp_flit_q <= rsp_flit_sel;
    end
  end

  assign hn_mesh_rsp_valid = rsp_valid_q;
  assign hn_mesh_rsp_flit = rsp_flit_q;

  // data credits
  // Ready depends on flops alone, so the memory interface can choose between
  // cut-through and its buffer without a path back from this valid. An atomic
  // result goes between lines, never between the two beats of one, and takes
  // the next line boundary once it has waited. A line that a result passed is
  // owed the boundary after it, and no result takes the turn until the line has
  // started, so a stream of results cannot hold read data back while credits
  // return one at a time.
  assign dat_credit_avail = (dat_credit_q != '0);
  assign out_mem_dat_ready = dat_credit_avail && !(amo_turn_q && !mid_line_q);
  assign mem_send = mem_out_dat_valid && out_mem_dat_ready;
  assign amo_send = amo_out_dat_valid && dat_credit_avail && !mid_line_q &&
      (amo_turn_q || !mem_out_dat_valid);
  assign out_amo_dat_ready = amo_send;
  assign dat_send = mem_send || amo_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_line_q <= 1'b0;
      amo_turn_q <= 1'b0;
      mem_owed_q <= 1'b0;
    end else begin
      if (mem_send) begin
        mid_line_q <= !mem_out_dat_flit.beat;
      end
      amo_turn_q <= amo_out_dat_valid && !amo_send && !(mem_owed_q && !mem_send);
      mem_owed_q <= amo_send ? mem_out_dat_valid : mem_owed_q && !mem_send;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_credit_q <= '0;
    end else if (dat_send != mesh_hn_dat_credit) begin
      dat_credit_q <= dat_send ? dat_credit_q - 1'b1 : dat_credit_q + 1'b1;
    end
  end

  // data port register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_valid_q <= 1'b0;
    end else begin
      dat_valid_q <= dat_send;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_send) begin
      dat_flit_q <= amo_send ? amo_out_dat_flit : mem_out_dat_flit;
    end
  end

  assign hn_mesh_dat_valid = dat_valid_q;
  assign hn_mesh_dat_flit  = dat_flit_q;

endmodule
