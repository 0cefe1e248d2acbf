module lhn_snoop_issue
  import lhn_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  dir_snp_valid_d5,
    input  snp_disp_t             dir_snp_disp_d5,
    output logic                  snp_trk_ready,
    input  logic                  bi_snp_valid,
    input  snp_disp_t             bi_snp_disp,
    output logic                  snp_bi_ready,
    input  logic                  rsp_snp_ack_valid,
    input  logic      [CoreW-1:0] rsp_snp_ack_src,
    output logic                  hn_mesh_snp_valid,
    output snp_flit_t             hn_mesh_snp_flit,
    input  logic                  mesh_hn_snp_credit
);

  localparam int unsigned DispQueueDepth = 16;
  localparam int unsigned DispCountW = $clog2(DispQueueDepth + 1);
  localparam int unsigned DispW = $bits(snp_disp_t);
  localparam int unsigned OutstandingW = 7;
  localparam int unsigned NumSources = 2;

  typedef enum logic [0:0] {
    SRC_DIR = 1'b0,
    SRC_BI  = 1'b1
  } snp_src_e;

  // destination form from the population of a mask, saturated at five
  localparam int unsigned TallyW = 3;
  localparam logic [TallyW-1:0] TallyMax = TallyW'(NumPtrs + 1);

  function automatic logic [TallyW-1:0] tally_add(input logic [TallyW-1:0] a,
                                                  input logic [TallyW-1:0] b);
    logic [TallyW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > {1'b0, TallyMax}) ? TallyMax : sum[TallyW-1:0];
  endfunction

  function automatic dest_form_e mask_form(input logic [NumCores-1:0] mask);
    logic [NumCores/4-1:0][TallyW-1:0] tally;
    logic [    TallyW-1:0]             total;
    for (int i = 0; i < NumCores / 4; i++) begin
      tally[i] = TallyW'(mask[4*i]) + TallyW'(mask[4*i+1]) + TallyW'(mask[4*i+2]) +
          TallyW'(mask[4*i+3]);
    end
    for (int step = 1; step < NumCores / 4; step = step * 2) begin
      for (int i = 0; i + step < NumCores / 4; i = i + 2 * step) begin
        tally[i] = tally_add(tally[i], tally[i+step]);
      end
    end
    total = tally[0];
    if (total == TallyW'(1)) begin
      return DEST_UNICAST;
    end else if (total < TallyMax) begin
      return DEST_MULTICAST;
    end
    return DEST_BROADCAST;
  endfunction

  // pipeline dispatch queue
  logic                       disp_push_valid;
  snp_disp_t                  disp_push_data;
  // read only by the checker, because snp_trk_ready keeps the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       disp_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       disp_head_valid;
  snp_disp_t                  disp_head;
  logic                       disp_pop;
  logic      [DispCountW-1:0] disp_count;

  lhn_fifo #(
      .Width (DispW),
      .Depth (DispQueueDepth),
      .CountW(DispCountW)
  ) u_disp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(disp_push_valid),
      .push_data (disp_push_data),
      .push_ready(disp_push_ready),
      .pop_valid (disp_head_valid),
      .pop_data  (disp_head),
      .pop_ready (disp_pop),
      .count     (disp_count)
  );

  // the count is a flop, and every operation issued while ready finds a free entry
  assign snp_trk_ready = ((DispCountW'(DispQueueDepth) - disp_count) >= DispCountW'(PipeSlack));

  // candidates, a bypass of the queue when it is empty
  logic                       dir_bypass;
  logic                       head_fwd_done_q;
  logic                       bi_fwd_done_q;
  logic      [NumSources-1:0] cand_valid;
  snp_disp_t [NumSources-1:0] cand_disp;
  logic      [NumSources-1:0] cand_fwd_done;

  assign dir_bypass = !disp_head_valid && dir_snp_valid_d5;

  assign cand_valid[SRC_DIR] = disp_head_valid || dir_snp_valid_d5;
  assign cand_disp[SRC_DIR] = disp_head_valid ? disp_head : dir_snp_disp_d5;
  assign cand_fwd_done[SRC_DIR] = disp_head_valid && head_fwd_done_q;
  assign cand_valid[SRC_BI] = bi_snp_valid;
  assign cand_disp[SRC_BI] = bi_snp_disp;
  assign cand_fwd_done[SRC_BI] = bi_fwd_done_q;

  // flit arbitration
  logic      [   CreditW-1:0] credit_q;
  logic                       credit_avail;
  logic      [NumSources-1:0] grant;
  logic                       grant_bi;
  snp_disp_t                  sel_disp;
  logic                       sel_fwd;
  logic                       sel_inv;
  logic                       sel_last;
  logic                       sel_empty;
  logic                       consume;
  logic                       send;

  assign credit_avail = (credit_q != '0);

  lhn_rr_arb #(
      .Width(NumSources)
  ) u_source_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cand_valid),
      .advance(consume),
      .grant  (grant)
  );

  assign grant_bi = grant[SRC_BI];
  assign sel_disp = grant_bi ? cand_disp[SRC_BI] : cand_disp[SRC_DIR];
  assign sel_fwd = sel_disp.fwd_valid && !(grant_bi ? cand_fwd_done[SRC_BI] :
      cand_fwd_done[SRC_DIR]);
  assign sel_inv = (sel_disp.inv_mask != '0);
  assign sel_last = !sel_fwd || !sel_inv;

  // a dispatch without targets is dropped without a flit
  assign sel_empty = !sel_fwd && !sel_inv;
  assign consume = (grant != '0) && (credit_avail || sel_empty);
  assign send = consume && !sel_empty;

  // flit
  snp_flit_t flit;

  always_comb begin
    flit = '0;
    flit.op = sel_fwd ? sel_disp.fwd_op : SNP_INV;
    flit.form = sel_fwd ? DEST_UNICAST : mask_form(sel_disp.inv_mask);
    flit.dest = sel_disp.inv_mask;
    if (sel_fwd) begin
      flit.dest = '0;
      flit.dest[sel_disp.fwd_core] = 1'b1;
    end
    flit.line = sel_disp.line;
    flit.htag = sel_disp.htag;
    flit.req_core = sel_disp.req_core;
    flit.req_txn = sel_disp.req_txn;
    flit.comp_follows = sel_disp.comp_follows;
    flit.slot = sel_disp.slot;
  end

  // source progress
  logic dir_consume;
  logic bi_consume;

  assign dir_consume = consume && grant[SRC_DIR];
  assign bi_consume = consume && grant[SRC_BI];
  assign snp_bi_ready = bi_consume && sel_last;
  assign disp_pop = dir_consume && sel_last && disp_head_valid;

  // a bypassed dispatch that still owes its snoop invalidation is queued without its forward
  always_comb begin
    disp_push_valid = dir_snp_valid_d5 && !(dir_bypass && dir_consume && sel_last);
    disp_push_data  = dir_snp_disp_d5;
    if (dir_bypass && dir_consume) begin
      disp_push_data.fwd_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_fwd_done_q <= 1'b0;
      bi_fwd_done_q   <= 1'b0;
    end else begin
      if (disp_pop) begin
        head_fwd_done_q <= 1'b0;
      end else if (dir_consume && disp_head_valid) begin
        head_fwd_done_q <= 1'b1;
      end
      if (snp_bi_ready) begin
        bi_fwd_done_q <= 1'b0;
      end else if (bi_consume) begin
        bi_fwd_done_q <= 1'b1;
      end
    end
  end

  // link credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (mesh_hn_snp_credit != send) begin
      credit_q <= mesh_hn_snp_credit ? credit_q + 1'b1 : credit_q - 1'b1;
    end
  end

  // output register
  snp_flit_t flit_q;
  logic      flit_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_q <= 1'b0;
    end else begin
      flit_valid_q <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      flit_q <= flit;
    end
  end

  assign hn_mesh_snp_valid = flit_valid_q;
  assign hn_mesh_snp_flit  = flit_q;

  // outstanding named snoops per core, counted from the flit at the port
  logic [NumCores-1:0]                   outstanding_inc;
  logic [NumCores-1:0]                   outstanding_dec;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the domain-exit logic, which is not built yet, and by the checker
  logic [NumCores-1:0][OutstandingW-1:0] outstanding_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign outstanding_inc = flit_valid_q ? flit_q.dest : '0;

  always_comb begin
    outstanding_dec = '0;
    outstanding_dec[rsp_snp_ack_src] = rsp_snp_ack_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int i = 0; i < NumCores; i++) begin
        if (outstanding_inc[i] != outstanding_dec[i]) begin
          outstanding_q[i] <= outstanding_inc[i] ? outstanding_q[i] + 1'b1 :
              outstanding_q[i] - 1'b1;
        end
      end
    end
  end

endmodule
