module lhn_mem_wr
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot offer to the directory pipeline
    input  logic            dir_mem_wdb_take_d5,
    output logic            mem_dir_wdb_avail,
    output logic [WdbW-1:0] mem_dir_wdb_slot,

    // buffer fill
    input logic      rsp_mem_wdb_valid,
    input wdb_fill_t rsp_mem_wdb_fill,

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

    // write data
    output logic                hn_mem_wvalid,
    output logic [AxiDataW-1:0] hn_mem_wdata,
    output logic [AxiStrbW-1:0] hn_mem_wstrb,
    output logic                hn_mem_wlast,
    input  logic                mem_hn_wready,

    // write response
    input  logic              mem_hn_bvalid,
    // awid is a slot number, so the high id bits are not decoded, and a
    // non-okay response is not expected and is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [MemIdW-1:0] mem_hn_bid,
    input  logic [       1:0] mem_hn_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              hn_mem_bready
);

  localparam int unsigned WdbDepth = NumWdb * BeatsPerLine;
  localparam int unsigned WdbAddrW = $clog2(WdbDepth);
  localparam int unsigned SlotCountW = $clog2(NumWdb + 1);
  localparam int unsigned WoutDepth = 4;
  localparam int unsigned WoutCountW = $clog2(WoutDepth + 1);

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } w_beat_t;

  // queue status, watched only by the bound checker because every queue is
  // sized so that it cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      new_push_ready;
  logic    [SlotCountW-1:0]                                  new_count;
  logic                                                      wake_push_ready;
  logic    [SlotCountW-1:0]                                  wake_count;
  logic                                                      wq_push_ready;
  logic    [SlotCountW-1:0]                                  wq_count;
  logic                                                      wout_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // slot offer
  logic    [    NumWdb-1:0]                                  free_q;
  logic                                                      offer_avail_q;
  logic    [      WdbW-1:0]                                  offer_slot_q;
  logic    [      WdbW-1:0]                                  offer_prev_q;
  logic    [    NumWdb-1:0]                                  take_mask;
  logic    [    NumWdb-1:0]                                  offer_mask;
  logic    [    NumWdb-1:0]                                  offer_cand;
  logic    [      WdbW-1:0]                                  offer_next;
  logic    [    NumWdb-1:0]                                  release_mask;

  // byte valid per slot and beat
  logic    [    NumWdb-1:0][BeatsPerLine-1:0][BeatStrbW-1:0] byte_valid_q;

  // writes awaiting bresp
  logic    [    NumWdb-1:0]                                  live_q;
  logic    [    NumWdb-1:0]                                  tail_q;
  logic    [    NumWdb-1:0][         LaW-1:0]                line_q;
  logic    [    NumWdb-1:0]                                  wait_valid_q;
  logic    [    NumWdb-1:0][        WdbW-1:0]                wait_slot_q;
  logic                                                      ready_q;
  logic                                                      req_fire;
  logic                                                      write_fire;
  logic                                                      discard_fire;
  logic    [    NumWdb-1:0]                                  write_match;
  logic    [    NumWdb-1:0]                                  read_match;
  logic                                                      read_same_cycle;
  logic                                                      write_hit;
  logic    [      WdbW-1:0]                                  write_hit_slot;
  logic                                                      bready_q;
  logic                                                      bresp_fire;
  logic    [      WdbW-1:0]                                  bresp_slot;
  logic    [    NumWdb-1:0]                                  bresp_mask;

  // aw queues
  logic                                                      new_push_valid;
  logic                                                      new_pop_valid;
  logic    [      WdbW-1:0]                                  new_pop_slot;
  logic                                                      new_pop_ready;
  logic                                                      wake_push_valid;
  logic    [      WdbW-1:0]                                  wake_push_slot;
  logic                                                      wake_pop_valid;
  logic    [      WdbW-1:0]                                  wake_pop_slot;
  logic                                                      wake_pop_ready;

  // aw register
  logic                                                      aw_valid_q;
  logic    [      WdbW-1:0]                                  aw_slot_q;
  logic    [       LaW-1:0]                                  aw_line_q;
  logic                                                      aw_load;
  logic    [      WdbW-1:0]                                  aw_slot_next;
  logic                                                      aw_fire;

  // w path
  logic                                                      wq_pop_valid;
  logic    [      WdbW-1:0]                                  wq_pop_slot;
  logic                                                      wq_pop_ready;
  logic                                                      w_beat_q;
  logic                                                      w_read;
  logic                                                      w_rd_valid_q;
  logic    [      WdbW-1:0]                                  w_rd_slot_q;
  logic                                                      w_rd_beat_q;
  logic    [     BeatW-1:0]                                  wdb_rd_data;
  w_beat_t                                                   wout_push_beat;
  logic                                                      wout_pop_valid;
  w_beat_t                                                   wout_pop_beat;
  logic    [WoutCountW-1:0]                                  wout_count;
  logic    [     BeatW-1:0]                                  fill_mask;

  function automatic logic [WdbW-1:0] lowest_slot(input logic [NumWdb-1:0] vec);
    logic [WdbW-1:0] slot;
    slot = '0;
    for (int i = NumWdb - 1; i >= 0; i--) begin
      if (vec[i]) begin
        slot = WdbW'(i);
      end
    end
    return slot;
  endfunction

  function automatic logic [WdbW-1:0] onehot_slot(input logic [NumWdb-1:0] vec);
    logic [WdbW-1:0] slot;
    slot = '0;
    for (int i = 0; i < NumWdb; i++) begin
      if (vec[i]) begin
        slot = slot | WdbW'(i);
      end
    end
    return slot;
  endfunction

  // slot offer
  // The slot offered in one cycle can be taken in the next, so the following
  // offer skips it as well as the slot being taken now.
  assign take_mask  = dir_mem_wdb_take_d5 ? (NumWdb'(1) << offer_prev_q) : '0;
  assign offer_mask = offer_avail_q ? (NumWdb'(1) << offer_slot_q) : '0;
  assign offer_cand = free_q & ~take_mask & ~offer_mask;
  assign offer_next = lowest_slot(offer_cand);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_avail_q <= 1'b0;
      offer_slot_q  <= '0;
      offer_prev_q  <= '0;
    end else begin
      offer_avail_q <= (offer_cand != '0);
      offer_slot_q  <= offer_next;
      offer_prev_q  <= offer_slot_q;
    end
  end

  assign mem_dir_wdb_avail = offer_avail_q;
  assign mem_dir_wdb_slot = offer_slot_q;

  // slot release
  assign bresp_fire = mem_hn_bvalid && bready_q;
  assign bresp_slot = WdbW'(mem_hn_bid);
  assign bresp_mask = bresp_fire ? (NumWdb'(1) << bresp_slot) : '0;
  assign req_fire = trk_mem_wr_valid && ready_q;
  assign write_fire = req_fire && trk_mem_wr_req.write;
  assign discard_fire = req_fire && !trk_mem_wr_req.write;
  assign release_mask = bresp_mask | (discard_fire ? (NumWdb'(1) << trk_mem_wr_req.slot) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else if (dir_mem_wdb_take_d5 || bresp_fire || discard_fire) begin
      free_q <= (free_q & ~take_mask) | release_mask;
    end
  end

  // byte valid
  always_ff @(posedge clk) begin
    for (int s = 0; s < NumWdb; s++) begin
      if (take_mask[s]) begin
        byte_valid_q[s] <= '0;
      end
    end
    if (rsp_mem_wdb_valid) begin
      byte_valid_q[rsp_mem_wdb_fill.slot][rsp_mem_wdb_fill.beat] <=
          byte_valid_q[rsp_mem_wdb_fill.slot][rsp_mem_wdb_fill.beat] | rsp_mem_wdb_fill.strb;
    end
  end

  // line match against the youngest live write of each line
  // A write whose bresp arrives in this cycle is left out, so nothing waits on it.
  always_comb begin
    for (int s = 0; s < NumWdb; s++) begin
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
        live_q[bresp_slot] <= 1'b0;
        tail_q[bresp_slot] <= 1'b0;
        wait_valid_q[bresp_slot] <= 1'b0;
      end
      if (write_fire) begin
        live_q[trk_mem_wr_req.slot] <= 1'b1;
        tail_q[trk_mem_wr_req.slot] <= 1'b1;
      end
      if (write_hit) begin
        tail_q[write_hit_slot] <= 1'b0;
        wait_valid_q[write_hit_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      line_q[trk_mem_wr_req.slot] <= trk_mem_wr_req.line;
    end
    if (write_hit) begin
      wait_slot_q[write_hit_slot] <= trk_mem_wr_req.slot;
    end
  end

  assign mem_trk_wr_ready = ready_q;
  assign hn_mem_bready = bready_q;

  // aw queues: writes released by a bresp go first
  assign new_push_valid = write_fire && !write_hit;
  assign wake_push_valid = bresp_fire && wait_valid_q[bresp_slot];
  assign wake_push_slot = wait_slot_q[bresp_slot];

  lhn_fifo #(
      .Width(WdbW),
      .Depth(NumWdb)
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
      .Depth(NumWdb)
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
      aw_line_q <= line_q[aw_slot_next];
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
      .Depth(NumWdb)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_data (aw_slot_q),
      .push_ready(wq_push_ready),
      .pop_valid (wq_pop_valid),
      .pop_data  (wq_pop_slot),
      .pop_ready (wq_pop_ready),
      .count     (wq_count)
  );

  // buffer reads run a cycle ahead of the w queue
  assign w_read = wq_pop_valid &&
      ((wout_count + WoutCountW'(w_rd_valid_q)) <= WoutCountW'(WoutDepth - 2));
  assign wq_pop_ready = w_read && w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
      w_rd_valid_q <= 1'b0;
    end else begin
      w_rd_valid_q <= w_read;
      if (w_read) begin
        w_beat_q <= !w_beat_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_read) begin
      w_rd_slot_q <= wq_pop_slot;
      w_rd_beat_q <= w_beat_q;
    end
  end

  always_comb begin
    for (int b = 0; b < BeatStrbW; b++) begin
      fill_mask[b*8+:8] = {8{rsp_mem_wdb_fill.strb[b]}};
    end
  end

  lhn_ram_1r1w #(
      .Depth(WdbDepth),
      .Width(BeatW)
  ) u_wdb_ram (
      .clk    (clk),
      .wr_en  (rsp_mem_wdb_valid),
      .wr_addr(WdbAddrW'({rsp_mem_wdb_fill.slot, rsp_mem_wdb_fill.beat})),
      .wr_data(rsp_mem_wdb_fill.data),
      .wr_mask(fill_mask),
      .rd_en  (w_read),
      .rd_addr(WdbAddrW'({wq_pop_slot, w_beat_q})),
      .rd_data(wdb_rd_data)
  );

  assign wout_push_beat.data = wdb_rd_data;
  assign wout_push_beat.strb = byte_valid_q[w_rd_slot_q][w_rd_beat_q];
  assign wout_push_beat.last = w_rd_beat_q;

  lhn_fifo #(
      .Width($bits(w_beat_t)),
      .Depth(WoutDepth)
  ) u_wout_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_rd_valid_q),
      .push_data (wout_push_beat),
      .push_ready(wout_push_ready),
      .pop_valid (wout_pop_valid),
      .pop_data  (wout_pop_beat),
      .pop_ready (mem_hn_wready),
      .count     (wout_count)
  );

  assign hn_mem_wvalid = wout_pop_valid;
  assign hn_mem_wdata  = wout_pop_beat.data;
  assign hn_mem_wstrb  = wout_pop_beat.strb;
  assign hn_mem_wlast  = wout_pop_beat.last;

endmodule
