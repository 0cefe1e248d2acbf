module lhn_mem_wr_order
  import lhn_pkg::*;
#(
    parameter int unsigned Lines = NumWdb
) (
    input logic clk,
    input logic rst_n,

    // write or discard from a tracker
    input  logic        trk_mem_wr_valid,
    input  mem_wr_req_t trk_mem_wr_req,
    output logic        mem_trk_wr_ready,

    // hazard lookup for reads
    input  logic [ LaW-1:0] rd_wr_hazard_line,
    output logic            wr_rd_hazard_hit,
    output logic [WdbW-1:0] wr_rd_hazard_slot,
    output logic            wr_rd_bresp_valid,
    output logic [WdbW-1:0] wr_rd_bresp_slot,

    // write address
    output logic                hn_mem_awvalid,
    output logic [  MemIdW-1:0] hn_mem_awid,
    output logic [AxiAddrW-1:0] hn_mem_awaddr,
    output logic [         7:0] hn_mem_awlen,
    output logic [         2:0] hn_mem_awsize,
    output logic [         1:0] hn_mem_awburst,
    input  logic                mem_hn_awready,

    // write response
    input  logic              mem_hn_bvalid,
    // awid is a slot number, so the high id bits are not decoded, and a
    // non-okay response is not expected and is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [MemIdW-1:0] mem_hn_bid,
    input  logic [       1:0] mem_hn_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              hn_mem_bready,

    // lines handed back
    output logic            order_alloc_bresp_valid,
    output logic [WdbW-1:0] order_alloc_bresp_slot,
    output logic            order_alloc_discard_valid,
    output logic [WdbW-1:0] order_alloc_discard_slot,

    // lines in write address order, to the buffer reads
    output logic            order_buf_valid,
    output logic [WdbW-1:0] order_buf_slot,
    input  logic            buf_order_ready
);

  localparam int unsigned SlotCountW = $clog2(Lines + 1);
  localparam int unsigned IndexW = $clog2(Lines);

  // queue status, watched only by the bound checker because every queue is
  // sized so that it cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            new_push_ready;
  logic [SlotCountW-1:0]           new_count;
  logic                            wake_push_ready;
  logic [SlotCountW-1:0]           wake_count;
  logic                            wq_push_ready;
  logic [SlotCountW-1:0]           wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // writes awaiting bresp
  logic [     Lines-1:0]           live_q;
  logic [     Lines-1:0]           tail_q;
  logic [     Lines-1:0][ LaW-1:0] line_q;
  logic [     Lines-1:0]           wait_valid_q;
  logic [     Lines-1:0][WdbW-1:0] wait_slot_q;
  logic                            ready_q;
  logic                            req_fire;
  logic                            write_fire;
  logic                            discard_fire;
  logic [     Lines-1:0]           write_match;
  logic [     Lines-1:0]           read_match;
  logic                            read_same_cycle;
  logic                            write_hit;
  logic [      WdbW-1:0]           write_hit_slot;
  logic                            bready_q;
  logic                            bresp_fire;
  logic [      WdbW-1:0]           bresp_slot;
  logic [     Lines-1:0]           bresp_mask;

  // aw queues
  logic                            new_push_valid;
  logic                            new_pop_valid;
  logic [      WdbW-1:0]           new_pop_slot;
  logic                            new_pop_ready;
  logic                            wake_push_valid;
  logic [      WdbW-1:0]           wake_push_slot;
  logic                            wake_pop_valid;
  logic [      WdbW-1:0]           wake_pop_slot;
  logic                            wake_pop_ready;

  // aw register
  logic                            aw_valid_q;
  logic [      WdbW-1:0]           aw_slot_q;
  logic [       LaW-1:0]           aw_line_q;
  logic                            aw_load;
  logic [      WdbW-1:0]           aw_slot_next;
  logic                            aw_fire;

  // slot fields are sized for the full buffer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IndexW-1:0] line_index(input logic [WdbW-1:0] slot);
    return IndexW'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [WdbW-1:0] onehot_slot(input logic [Lines-1:0] vec);
    logic [WdbW-1:0] slot;
    slot = '0;
    for (int i = 0; i < Lines; i++) begin
      if (vec[i]) begin
        slot = slot | WdbW'(i);
      end
    end
    return slot;
  endfunction

  // requests and responses
  assign bresp_fire = mem_hn_bvalid && bready_q;
  assign bresp_slot = WdbW'(mem_hn_bid);
  assign bresp_mask = bresp_fire ? (Lines'(1) << bresp_slot) : '0;
  assign req_fire = trk_mem_wr_valid && ready_q;
  assign write_fire = req_fire && trk_mem_wr_req.write;
  assign discard_fire = req_fire && !trk_mem_wr_req.write;

  assign order_alloc_bresp_valid = bresp_fire;
  assign order_alloc_bresp_slot = bresp_slot;
  assign order_alloc_discard_valid = discard_fire;
  assign order_alloc_discard_slot = trk_mem_wr_req.slot;

  // line match against the youngest live write of each line
  // A write whose bresp arrives in this cycle is left out, so nothing waits on it.
  always_comb begin
    for (int s = 0; s < Lines; s++) begin
      write_match[s] = live_q[s] && tail_q[s] && !bresp_mask[s] &&
          (line_q[s] == trk_mem_wr_req.line);
      read_match[s] = live_q[s] && tail_q[s] && !bresp_mask[s] && (line_q[s] == rd_wr_hazard_line);
    end
  end

  assign write_hit = write_fire && (write_match != '0);
  assign write_hit_slot = onehot_slot(write_match);
  // a write handed over in the cycle of the read dispatch is the youngest
  assign read_same_cycle = write_fire && (trk_mem_wr_req.line == rd_wr_hazard_line);
  assign wr_rd_hazard_hit = (read_match != '0) || read_same_cycle;
  assign wr_rd_hazard_slot = read_same_cycle ? trk_mem_wr_req.slot : onehot_slot(read_match);
  assign wr_rd_bresp_valid = bresp_fire;
  assign wr_rd_bresp_slot = bresp_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      bready_q <= 1'b0;
      live_q <= '0;
      tail_q <= '0;
      wait_valid_q <= '0;
    end else begin
      ready_q  <= 1'b1;
      bready_q <= 1'b1;
      if (bresp_fire) begin
        live_q[line_index(bresp_slot)] <= 1'b0;
        tail_q[line_index(bresp_slot)] <= 1'b0;
        wait_valid_q[line_index(bresp_slot)] <= 1'b0;
      end
      if (write_fire) begin
        live_q[line_index(trk_mem_wr_req.slot)] <= 1'b1;
        tail_q[line_index(trk_mem_wr_req.slot)] <= 1'b1;
      end
      if (write_hit) begin
        tail_q[line_index(write_hit_slot)] <= 1'b0;
        wait_valid_q[line_index(write_hit_slot)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      line_q[line_index(trk_mem_wr_req.slot)] <= trk_mem_wr_req.line;
    end
    if (write_hit) begin
      wait_slot_q[line_index(write_hit_slot)] <= trk_mem_wr_req.slot;
    end
  end

  assign mem_trk_wr_ready = ready_q;
  assign hn_mem_bready = bready_q;

  // aw queues: writes released by a bresp go first
  assign new_push_valid = write_fire && !write_hit;
  assign wake_push_valid = bresp_fire && wait_valid_q[line_index(bresp_slot)];
  assign wake_push_slot = wait_slot_q[line_index(bresp_slot)];

  lhn_fifo #(
      .Width(WdbW),
      .Depth(Lines)
  ) u_new_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(new_push_valid),
      .push_data (trk_mem_wr_req.slot),
      .push_ready(new_push_ready),
      .pop_valid (new_pop_valid),
      .pop_data  (new_pop_slot),
      .pop_ready (new_pop_ready),
      .count     (new_count)
  );

  lhn_fifo #(
      .Width(WdbW),
      .Depth(Lines)
  ) u_wake_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wake_push_valid),
      .push_data (wake_push_slot),
      .push_ready(wake_push_ready),
      .pop_valid (wake_pop_valid),
      .pop_data  (wake_pop_slot),
      .pop_ready (wake_pop_ready),
      .count     (wake_count)
  );

  assign aw_load = !aw_valid_q || mem_hn_awready;
  assign wake_pop_ready = aw_load;
  assign new_pop_ready = aw_load && !wake_pop_valid;
  assign aw_slot_next = wake_pop_valid ? wake_pop_slot : new_pop_slot;
  assign aw_fire = aw_valid_q && mem_hn_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= wake_pop_valid || new_pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_slot_q <= aw_slot_next;
      aw_line_q <= line_q[line_index(aw_slot_next)];
    end
  end

  assign hn_mem_awvalid = aw_valid_q;
  assign hn_mem_awid = MemIdW'(aw_slot_q);
  assign hn_mem_awaddr = {aw_line_q, {LineOffW{1'b0}}};
  assign hn_mem_awlen = 8'd1;
  assign hn_mem_awsize = 3'd5;
  assign hn_mem_awburst = 2'b01;

  // w order follows aw order
  lhn_fifo #(
      .Width(WdbW),
      .Depth(Lines)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_data (aw_slot_q),
      .push_ready(wq_push_ready),
      .pop_valid (order_buf_valid),
      .pop_data  (order_buf_slot),
      .pop_ready (buf_order_ready),
      .count     (wq_count)
  );

endmodule
