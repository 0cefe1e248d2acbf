module lhn_mem_wr
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // line offer to the directory pipeline
    input  logic                  dir_mem_wdb_take_d6,
    input  cls_e                  dir_mem_wdb_take_cls_d6,
    output logic [NumClasses-1:0] mem_dir_wdb_avail,
    output logic [      WdbW-1:0] mem_dir_wdb_slot,

    // line offer to the i/o bridge
    output logic            mem_io_wdb_avail,
    output logic [WdbW-1:0] mem_io_wdb_slot,
    input  logic            io_mem_wdb_take,

    // buffer fills
    input  logic      rsp_mem_wdb_valid,
    input  wdb_fill_t rsp_mem_wdb_fill,
    input  logic      io_mem_wdb_fill_valid,
    input  wdb_fill_t io_mem_wdb_fill,
    output logic      mem_io_wdb_fill_ready,
    input  logic      amo_mem_wdb_fill_valid,
    input  wdb_fill_t amo_mem_wdb_fill,

    // write or discard from a tracker
    input  logic        trk_mem_wr_valid,
    input  mem_wr_req_t trk_mem_wr_req,
    output logic        mem_trk_wr_ready,

    // line fetch from a tracker
    input  logic       trk_mem_fetch_valid,
    input  mem_fetch_t trk_mem_fetch,
    output logic       mem_trk_fetch_ready,

    // fetched beats, to the read side
    output logic                  wr_rd_fetch_valid,
    output rd_dest_e              wr_rd_fetch_dest,
    output logic     [  TrkW-1:0] wr_rd_fetch_trk,
    output logic     [IoTagW-1:0] wr_rd_fetch_io_tag,
    output logic                  wr_rd_fetch_beat,
    output logic     [ BeatW-1:0] wr_rd_fetch_data,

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

  // reserved lines per class, the rest shared
  localparam int unsigned ShareReserve = 4;
  localparam int unsigned ShareShared = NumWdb - NumClasses * ShareReserve;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } w_beat_t;

  // queue status, watched only by the bound checker because every queue is
  // sized so that it cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                         new_push_ready;
  logic       [SlotCountW-1:0]                                  new_count;
  logic                                                         wake_push_ready;
  logic       [SlotCountW-1:0]                                  wake_count;
  logic                                                         wq_push_ready;
  logic       [SlotCountW-1:0]                                  wq_count;
  logic                                                         wout_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // line offers
  logic       [    NumWdb-1:0]                                  free_q;
  logic       [    NumWdb-1:0][             1:0]                cls_q;
  logic                                                         offer_valid_q;
  logic       [      WdbW-1:0]                                  offer_slot_q;
  logic       [      WdbW-1:0]                                  offer_prev_q;
  logic                                                         io_valid_q;
  logic       [      WdbW-1:0]                                  io_slot_q;
  logic       [NumClasses-1:0]                                  offer_cls_ok_q;
  logic                                                         io_cls_ok_q;
  logic                                                         dir_take;
  logic                                                         io_take;
  logic       [    NumWdb-1:0]                                  take_mask;
  logic       [    NumWdb-1:0]                                  io_take_mask;
  logic       [    NumWdb-1:0]                                  offer_mask;
  logic       [    NumWdb-1:0]                                  io_keep_mask;
  logic       [    NumWdb-1:0]                                  offer_cand;
  logic                                                         io_keep;
  logic       [      WdbW-1:0]                                  cand_low;
  logic       [      WdbW-1:0]                                  cand_high;
  logic                                                         cand_any;
  logic                                                         io_valid_next;
  logic       [      WdbW-1:0]                                  io_slot_next;
  logic                                                         offer_valid_next;
  logic       [    NumWdb-1:0]                                  release_mask;

  // class usage
  logic       [NumClasses-1:0][  SlotCountW-1:0]                used_q;
  logic       [NumClasses-1:0][             1:0]                released;
  logic       [NumClasses-1:0][  SlotCountW-1:0]                used_next;
  logic       [NumClasses-1:0][  SlotCountW-1:0]                used_dir;
  logic       [SlotCountW-1:0]                                  over_io;
  logic       [SlotCountW-1:0]                                  over_dir;
  logic       [NumClasses-1:0]                                  offer_cls_ok_next;
  logic                                                         io_cls_ok_next;

  // byte masks per slot and beat: written bytes, and bytes written by i/o or atomics
  logic       [    NumWdb-1:0][BeatsPerLine-1:0][BeatStrbW-1:0] byte_valid_q;
  logic       [    NumWdb-1:0][BeatsPerLine-1:0][BeatStrbW-1:0] byte_host_q;

  // writes awaiting bresp
  logic       [    NumWdb-1:0]                                  live_q;
  logic       [    NumWdb-1:0]                                  tail_q;
  logic       [    NumWdb-1:0][         LaW-1:0]                line_q;
  logic       [    NumWdb-1:0]                                  wait_valid_q;
  logic       [    NumWdb-1:0][        WdbW-1:0]                wait_slot_q;
  logic                                                         ready_q;
  logic                                                         req_fire;
  logic                                                         write_fire;
  logic                                                         discard_fire;
  logic       [    NumWdb-1:0]                                  write_match;
  logic       [    NumWdb-1:0]                                  read_match;
  logic                                                         read_same_cycle;
  logic                                                         write_hit;
  logic       [      WdbW-1:0]                                  write_hit_slot;
  logic                                                         bready_q;
  logic                                                         bresp_fire;
  logic       [      WdbW-1:0]                                  bresp_slot;
  logic       [    NumWdb-1:0]                                  bresp_mask;

  // aw queues
  logic                                                         new_push_valid;
  logic                                                         new_pop_valid;
  logic       [      WdbW-1:0]                                  new_pop_slot;
  logic                                                         new_pop_ready;
  logic                                                         wake_push_valid;
  logic       [      WdbW-1:0]                                  wake_push_slot;
  logic                                                         wake_pop_valid;
  logic       [      WdbW-1:0]                                  wake_pop_slot;
  logic                                                         wake_pop_ready;

  // aw register
  logic                                                         aw_valid_q;
  logic       [      WdbW-1:0]                                  aw_slot_q;
  logic       [       LaW-1:0]                                  aw_line_q;
  logic                                                         aw_load;
  logic       [      WdbW-1:0]                                  aw_slot_next;
  logic                                                         aw_fire;

  // fetch
  logic                                                         fetch_busy_q;
  mem_fetch_t                                                   fetch_q;
  logic                                                         fetch_beat_q;
  logic                                                         fetch_read;
  logic                                                         fetch_release;
  logic                                                         fetch_rd_valid_q;
  rd_dest_e                                                     fetch_rd_dest_q;
  logic       [      TrkW-1:0]                                  fetch_rd_trk_q;
  logic       [    IoTagW-1:0]                                  fetch_rd_io_tag_q;
  logic                                                         fetch_rd_beat_q;

  // buffer reads
  logic                                                         wq_pop_valid;
  logic       [      WdbW-1:0]                                  wq_pop_slot;
  logic                                                         wq_pop_ready;
  logic                                                         w_beat_q;
  logic                                                         w_read;
  logic                                                         w_rd_valid_q;
  logic       [      WdbW-1:0]                                  w_rd_slot_q;
  logic                                                         w_rd_beat_q;
  logic                                                         buf_read;
  logic       [  WdbAddrW-1:0]                                  buf_rd_addr;
  logic       [ BeatStrbW-1:0]                                  buf_rd_host_q;
  logic       [     BeatW-1:0]                                  mesh_rd_data;
  logic       [     BeatW-1:0]                                  host_rd_data;
  logic       [     BeatW-1:0]                                  buf_rd_data;
  w_beat_t                                                      wout_push_beat;
  logic                                                         wout_pop_valid;
  w_beat_t                                                      wout_pop_beat;
  logic       [WoutCountW-1:0]                                  wout_count;

  // buffer writes
  logic       [ BeatStrbW-1:0]                                  mesh_strb;
  logic       [     BeatW-1:0]                                  mesh_mask;
  logic                                                         host_wr_valid;
  wdb_fill_t                                                    host_fill;
  logic       [     BeatW-1:0]                                  host_mask;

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

  function automatic logic [WdbW-1:0] highest_slot(input logic [NumWdb-1:0] vec);
    logic [WdbW-1:0] slot;
    slot = '0;
    for (int i = 0; i < NumWdb; i++) begin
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

  function automatic logic [BeatW-1:0] byte_mask(input logic [BeatStrbW-1:0] strb);
    logic [BeatW-1:0] mask;
    for (int b = 0; b < BeatStrbW; b++) begin
      mask[b*8+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // lines above the class reserve count against the shared lines
  function automatic logic [SlotCountW-1:0] over_reserve(
      input logic [NumClasses-1:0][SlotCountW-1:0] count);
    logic [SlotCountW-1:0] over;
    over = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (count[c] > SlotCountW'(ShareReserve)) begin
        over = over + count[c] - SlotCountW'(ShareReserve);
      end
    end
    return over;
  endfunction

  // line offers
  // The pipeline takes the line offered in the cycle before, so the next
  // directory offer skips it as well as the line being taken now. The bridge
  // takes its offer in the same cycle, and an untaken bridge offer is kept.
  assign dir_take = dir_mem_wdb_take_d6;
  assign io_take = io_mem_wdb_take;
  assign take_mask = dir_take ? (NumWdb'(1) << offer_prev_q) : '0;
  assign io_take_mask = io_take ? (NumWdb'(1) << io_slot_q) : '0;
  assign offer_mask = offer_valid_q ? (NumWdb'(1) << offer_slot_q) : '0;
  assign io_keep = io_valid_q && !io_take;
  assign io_keep_mask = io_keep ? (NumWdb'(1) << io_slot_q) : '0;
  assign offer_cand = free_q & ~take_mask & ~io_take_mask & ~offer_mask & ~io_keep_mask;
  assign cand_low = lowest_slot(offer_cand);
  assign cand_high = highest_slot(offer_cand);
  assign cand_any = (offer_cand != '0);

  // the bridge keeps the low candidate, the directory takes the high one
  assign io_valid_next = io_keep || cand_any;
  assign io_slot_next = io_keep ? io_slot_q : cand_low;
  assign offer_valid_next = cand_any && (io_keep || (cand_low != cand_high));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_slot_q <= '0;
      offer_prev_q <= '0;
      io_valid_q <= 1'b0;
      io_slot_q <= '0;
      offer_cls_ok_q <= '0;
      io_cls_ok_q <= 1'b0;
    end else begin
      offer_valid_q <= offer_valid_next;
      offer_slot_q <= cand_high;
      offer_prev_q <= offer_slot_q;
      io_valid_q <= io_valid_next;
      io_slot_q <= io_slot_next;
      offer_cls_ok_q <= offer_cls_ok_next;
      io_cls_ok_q <= io_cls_ok_next;
    end
  end

  // class usage
  // The held count of each class is kept in a counter, and this cycle's
  // releases reach it a cycle late. Each port assumes that the other port's
  // open offer is taken and spends a shared line, so one cycle's two takes
  // never overrun a reserve. The pipeline never takes in two consecutive
  // cycles, so its own offer needs no such allowance.
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      released[c] = '0;
      if (bresp_fire && (cls_q[bresp_slot] == 2'(c))) begin
        released[c] = released[c] + 2'd1;
      end
      if (discard_fire && (cls_q[trk_mem_wr_req.slot] == 2'(c))) begin
        released[c] = released[c] + 2'd1;
      end
      if (fetch_release && (cls_q[fetch_q.slot] == 2'(c))) begin
        released[c] = released[c] + 2'd1;
      end
    end
    used_next = used_q;
    if (dir_take) begin
      used_next[dir_mem_wdb_take_cls_d6] = used_next[dir_mem_wdb_take_cls_d6] + SlotCountW'(1);
    end
    if (io_take) begin
      used_next[CLS_IO] = used_next[CLS_IO] + SlotCountW'(1);
    end
    used_dir = used_next;
    if (io_valid_next) begin
      used_dir[CLS_IO] = used_dir[CLS_IO] + SlotCountW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        used_q[c] <= used_next[c] - SlotCountW'(released[c]);
      end
    end
  end

  assign over_io  = over_reserve(used_next) + SlotCountW'(offer_valid_q);
  assign over_dir = over_reserve(used_dir);

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      offer_cls_ok_next[c] = (used_dir[c] < SlotCountW'(ShareReserve)) ||
          (over_dir < SlotCountW'(ShareShared));
    end
  end

  assign io_cls_ok_next = (used_next[CLS_IO] < SlotCountW'(ShareReserve)) ||
      (over_io < SlotCountW'(ShareShared));

  assign mem_dir_wdb_avail = offer_valid_q ? offer_cls_ok_q : '0;
  assign mem_dir_wdb_slot = offer_slot_q;
  assign mem_io_wdb_avail = io_valid_q && io_cls_ok_q;
  assign mem_io_wdb_slot = io_slot_q;

  // line release
  assign bresp_fire = mem_hn_bvalid && bready_q;
  assign bresp_slot = WdbW'(mem_hn_bid);
  assign bresp_mask = bresp_fire ? (NumWdb'(1) << bresp_slot) : '0;
  assign req_fire = trk_mem_wr_valid && ready_q;
  assign write_fire = req_fire && trk_mem_wr_req.write;
  assign discard_fire = req_fire && !trk_mem_wr_req.write;
  assign release_mask = bresp_mask |
      (discard_fire ? (NumWdb'(1) << trk_mem_wr_req.slot) : '0) |
      (fetch_release ? (NumWdb'(1) << fetch_q.slot) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else if (dir_take || io_take || (release_mask != '0)) begin
      free_q <= (free_q & ~take_mask & ~io_take_mask) | release_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_q <= '0;
    end else begin
      if (dir_take) begin
        cls_q[offer_prev_q] <= dir_mem_wdb_take_cls_d6;
      end
      if (io_take) begin
        cls_q[io_slot_q] <= CLS_IO;
      end
    end
  end

  // byte masks
  assign mesh_strb = rsp_mem_wdb_fill.strb & ~byte_valid_q[rsp_mem_wdb_fill.slot][rsp_mem_wdb_fill.beat];
  assign mesh_mask = byte_mask(mesh_strb);

  // atomic results go first, and the bridge holds its fill for a cycle
  assign host_wr_valid = amo_mem_wdb_fill_valid || io_mem_wdb_fill_valid;
  assign host_fill = amo_mem_wdb_fill_valid ? amo_mem_wdb_fill : io_mem_wdb_fill;
  assign host_mask = byte_mask(host_fill.strb);
  assign mem_io_wdb_fill_ready = !amo_mem_wdb_fill_valid;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumWdb; s++) begin
      if (take_mask[s] || io_take_mask[s]) begin
        byte_valid_q[s] <= '0;
        byte_host_q[s]  <= '0;
      end
    end
    if (rsp_mem_wdb_valid) begin
      byte_valid_q[rsp_mem_wdb_fill.slot][rsp_mem_wdb_fill.beat] <=
          byte_valid_q[rsp_mem_wdb_fill.slot][rsp_mem_wdb_fill.beat] | rsp_mem_wdb_fill.strb;
    end
    if (host_wr_valid) begin
      byte_valid_q[host_fill.slot][host_fill.beat] <=
          byte_valid_q[host_fill.slot][host_fill.beat] | host_fill.strb;
      byte_host_q[host_fill.slot][host_fill.beat] <=
          byte_host_q[host_fill.slot][host_fill.beat] | host_fill.strb;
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

  // line fetch, two beats, ahead of memory writes on the buffer read port
  assign mem_trk_fetch_ready = ready_q && !fetch_busy_q;
  assign fetch_read = fetch_busy_q;
  assign fetch_release = fetch_read && fetch_beat_q && fetch_q.release_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy_q <= 1'b0;
      fetch_beat_q <= 1'b0;
      fetch_rd_valid_q <= 1'b0;
    end else begin
      fetch_rd_valid_q <= fetch_read;
      if (fetch_read) begin
        fetch_beat_q <= !fetch_beat_q;
        if (fetch_beat_q) begin
          fetch_busy_q <= 1'b0;
        end
      end else if (trk_mem_fetch_valid && mem_trk_fetch_ready) begin
        fetch_busy_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trk_mem_fetch_valid && mem_trk_fetch_ready) begin
      fetch_q <= trk_mem_fetch;
    end
    if (fetch_read) begin
      fetch_rd_dest_q <= fetch_q.dest;
      fetch_rd_trk_q <= fetch_q.trk;
      fetch_rd_io_tag_q <= fetch_q.io_tag;
      fetch_rd_beat_q <= fetch_beat_q;
    end
  end

  // memory write reads run a cycle ahead of the w queue
  assign w_read = wq_pop_valid && !fetch_read &&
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

  // two banks: mesh data, and i/o and atomic bytes, chosen per byte on read
  assign buf_read = fetch_read || w_read;
  assign buf_rd_addr = fetch_read ? WdbAddrW'({fetch_q.slot, fetch_beat_q}) :
      WdbAddrW'({wq_pop_slot, w_beat_q});

  always_ff @(posedge clk) begin
    if (buf_read) begin
      buf_rd_host_q <= byte_host_q[buf_rd_addr[WdbAddrW-1:1]][buf_rd_addr[0]];
    end
  end

  lhn_ram_1r1w #(
      .Depth(WdbDepth),
      .Width(BeatW)
  ) u_mesh_ram (
      .clk    (clk),
      .wr_en  (rsp_mem_wdb_valid),
      .wr_addr(WdbAddrW'({rsp_mem_wdb_fill.slot, rsp_mem_wdb_fill.beat})),
      .wr_data(rsp_mem_wdb_fill.data),
      .wr_mask(mesh_mask),
      .rd_en  (buf_read),
      .rd_addr(buf_rd_addr),
      .rd_data(mesh_rd_data)
  );

  lhn_ram_1r1w #(
      .Depth(WdbDepth),
      .Width(BeatW)
  ) u_host_ram (
      .clk    (clk),
      .wr_en  (host_wr_valid),
      .wr_addr(WdbAddrW'({host_fill.slot, host_fill.beat})),
      .wr_data(host_fill.data),
      .wr_mask(host_mask),
      .rd_en  (buf_read),
      .rd_addr(buf_rd_addr),
      .rd_data(host_rd_data)
  );

  always_comb begin
    for (int b = 0; b < BeatStrbW; b++) begin
      buf_rd_data[b*8+:8] = buf_rd_host_q[b] ? host_rd_data[b*8+:8] : mesh_rd_data[b*8+:8];
    end
  end

  assign wr_rd_fetch_valid = fetch_rd_valid_q;
  assign wr_rd_fetch_dest = fetch_rd_dest_q;
  assign wr_rd_fetch_trk = fetch_rd_trk_q;
  assign wr_rd_fetch_io_tag = fetch_rd_io_tag_q;
  assign wr_rd_fetch_beat = fetch_rd_beat_q;
  assign wr_rd_fetch_data = buf_rd_data;

  assign wout_push_beat.data = buf_rd_data;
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
