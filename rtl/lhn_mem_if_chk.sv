module lhn_mem_if_chk
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          dir_mem_rd_valid_d6,
    input mem_rd_disp_t                  dir_mem_rd_d6,
    input logic                          dir_mem_wdb_take_d6,
    input cls_e                          dir_mem_wdb_take_cls_d6,
    input logic         [NumClasses-1:0] mem_dir_wdb_avail,
    input logic         [      WdbW-1:0] mem_dir_wdb_slot,
    input logic                          rsp_mem_wdb_valid,
    input wdb_fill_t                     rsp_mem_wdb_fill,
    input logic                          mem_io_wdb_avail,
    input logic         [      WdbW-1:0] mem_io_wdb_slot,
    input logic                          io_mem_wdb_take,
    input logic                          io_mem_wdb_fill_valid,
    input wdb_fill_t                     io_mem_wdb_fill,
    input logic                          mem_io_wdb_fill_ready,
    input logic                          amo_mem_wdb_fill_valid,
    input wdb_fill_t                     amo_mem_wdb_fill,
    input logic                          trk_mem_fetch_valid,
    input mem_fetch_t                    trk_mem_fetch,
    input logic                          mem_trk_fetch_ready,
    input logic                          trk_mem_rd_valid,
    input mem_rd_disp_t                  trk_mem_rd,
    input logic                          mem_trk_rd_ready,
    input logic                          trk_mem_wr_valid,
    input mem_wr_req_t                   trk_mem_wr_req,
    input logic                          mem_trk_wr_ready,
    input logic                          mem_trk_sent_valid,
    input logic         [      TrkW-1:0] mem_trk_sent_trk,
    input logic                          mem_out_dat_valid,
    input dat_flit_t                     mem_out_dat_flit,
    input logic                          out_mem_dat_ready,

    input logic                hn_mem_awvalid,
    input logic [  MemIdW-1:0] hn_mem_awid,
    input logic [AxiAddrW-1:0] hn_mem_awaddr,
    input logic [         7:0] hn_mem_awlen,
    input logic [         2:0] hn_mem_awsize,
    input logic [         1:0] hn_mem_awburst,
    input logic                mem_hn_awready,
    input logic                hn_mem_wvalid,
    input logic [AxiDataW-1:0] hn_mem_wdata,
    input logic [AxiStrbW-1:0] hn_mem_wstrb,
    input logic                hn_mem_wlast,
    input logic                mem_hn_wready,
    input logic                mem_hn_bvalid,
    input logic [  MemIdW-1:0] mem_hn_bid,
    input logic                hn_mem_bready,
    input logic                hn_mem_arvalid,
    input logic [  MemIdW-1:0] hn_mem_arid,
    input logic [AxiAddrW-1:0] hn_mem_araddr,
    input logic [         7:0] hn_mem_arlen,
    input logic [         2:0] hn_mem_arsize,
    input logic [         1:0] hn_mem_arburst,
    input logic                mem_hn_arready,
    input logic                mem_hn_rvalid,
    input logic [  MemIdW-1:0] mem_hn_rid,
    input logic                mem_hn_rlast,
    input logic                hn_mem_rready,

    // internal queues
    input logic            rd_defer_pop,
    input logic            rd_queue_push_valid,
    input logic            rd_queue_push_ready,
    input logic            rd_wake_push_valid,
    input logic            rd_wake_push_ready,
    input logic            rd_spill_push_valid,
    input logic            rd_spill_push_ready,
    input logic            rd_out_push_valid,
    input logic            rd_out_push_ready,
    input logic [TrkW-1:0] rd_out_push_trk,
    input logic            rd_out_push_beat,
    input logic            wr_new_push_valid,
    input logic            wr_new_push_ready,
    input logic            wr_wake_push_valid,
    input logic            wr_wake_push_ready,
    input logic            wr_wq_push_valid,
    input logic            wr_wq_push_ready,
    input logic            wr_wout_push_valid,
    input logic            wr_wout_push_ready,

    // buffer line freed after a fetch
    input logic            wr_fetch_release,
    input logic [WdbW-1:0] wr_fetch_slot,

    // free lines of the write data buffer
    input logic [NumWdb-1:0] wr_free
);

  localparam int unsigned ShareReserve = 4;
  localparam int unsigned ShareShared = NumWdb - NumClasses * ShareReserve;
  localparam int unsigned SlotCountW = $clog2(NumWdb + 1);

  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_TAKEN = 2'd1,
    SLOT_LIVE  = 2'd2
  } slot_state_e;

  logic                                         out_of_reset_q;
  logic        [    NumTrk-1:0]                 rd_active_q;
  logic        [    NumTrk-1:0]                 ar_out_q;
  slot_state_e [    NumWdb-1:0]                 slot_state_q;
  logic        [    NumWdb-1:0][       LaW-1:0] slot_line_q;
  logic        [    NumWdb-1:0]                 slot_aw_sent_q;
  logic                                         offer_avail_q;
  logic        [NumClasses-1:0]                 offer_cls_q;
  logic        [    NumWdb-1:0][           1:0] slot_cls_q;
  logic        [NumClasses-1:0][SlotCountW-1:0] cls_used;
  logic        [SlotCountW-1:0]                 shared_used;
  logic        [      WdbW-1:0]                 offer_slot_q;
  logic                                         ar_fire;
  logic                                         aw_fire;
  logic                                         r_fire;
  logic                                         b_fire;
  logic                                         wr_fire;
  logic        [       LaW-1:0]                 ar_line;
  logic        [       LaW-1:0]                 aw_line;
  logic                                         ar_line_live;
  logic                                         aw_line_busy;
  logic                                         defer_fire;
  logic        [           1:0]                 defer_held_q;

  localparam int unsigned DeferDepth = 2;

  assign ar_fire = hn_mem_arvalid && mem_hn_arready;
  assign aw_fire = hn_mem_awvalid && mem_hn_awready;
  assign r_fire = mem_hn_rvalid && hn_mem_rready;
  assign b_fire = mem_hn_bvalid && hn_mem_bready;
  assign wr_fire = trk_mem_wr_valid && mem_trk_wr_ready;
  assign defer_fire = trk_mem_rd_valid && mem_trk_rd_ready;
  assign ar_line = hn_mem_araddr[AxiAddrW-1:LineOffW];
  assign aw_line = hn_mem_awaddr[AxiAddrW-1:LineOffW];

  always_comb begin
    ar_line_live = 1'b0;
    aw_line_busy = 1'b0;
    for (int s = 0; s < NumWdb; s++) begin
      if ((slot_state_q[s] == SLOT_LIVE) && (slot_line_q[s] == ar_line)) begin
        ar_line_live = 1'b1;
      end
      if (slot_aw_sent_q[s] && (slot_line_q[s] == aw_line)) begin
        aw_line_busy = 1'b1;
      end
    end
  end

  // shadow state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      rd_active_q <= '0;
      ar_out_q <= '0;
      slot_state_q <= {NumWdb{SLOT_FREE}};
      slot_aw_sent_q <= '0;
      offer_avail_q <= 1'b0;
      offer_cls_q <= '0;
      offer_slot_q <= '0;
      defer_held_q <= '0;
    end else begin
      defer_held_q   <= defer_held_q + 2'(defer_fire) - 2'(rd_defer_pop);
      out_of_reset_q <= 1'b1;
      offer_avail_q  <= (mem_dir_wdb_avail != '0);
      offer_cls_q    <= mem_dir_wdb_avail;
      offer_slot_q   <= mem_dir_wdb_slot;
      if (mem_trk_sent_valid) begin
        rd_active_q[mem_trk_sent_trk] <= 1'b0;
      end
      if (dir_mem_rd_valid_d6) begin
        rd_active_q[dir_mem_rd_d6.trk] <= 1'b1;
      end
      if (defer_fire) begin
        rd_active_q[trk_mem_rd.trk] <= 1'b1;
      end
      if (r_fire && mem_hn_rlast) begin
        ar_out_q[TrkW'(mem_hn_rid)] <= 1'b0;
      end
      if (ar_fire) begin
        ar_out_q[TrkW'(hn_mem_arid)] <= 1'b1;
      end
      if (dir_mem_wdb_take_d6) begin
        slot_state_q[offer_slot_q] <= SLOT_TAKEN;
      end
      if (io_mem_wdb_take) begin
        slot_state_q[mem_io_wdb_slot] <= SLOT_TAKEN;
      end
      if (wr_fetch_release) begin
        slot_state_q[wr_fetch_slot] <= SLOT_FREE;
      end
      if (wr_fire) begin
        slot_state_q[trk_mem_wr_req.slot] <= trk_mem_wr_req.write ? SLOT_LIVE : SLOT_FREE;
      end
      if (aw_fire) begin
        slot_aw_sent_q[WdbW'(hn_mem_awid)] <= 1'b1;
      end
      if (b_fire) begin
        slot_state_q[WdbW'(mem_hn_bid)]   <= SLOT_FREE;
        slot_aw_sent_q[WdbW'(mem_hn_bid)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dir_mem_wdb_take_d6) begin
      slot_cls_q[offer_slot_q] <= dir_mem_wdb_take_cls_d6;
    end
    if (io_mem_wdb_take) begin
      slot_cls_q[mem_io_wdb_slot] <= CLS_IO;
    end
    if (wr_fire && trk_mem_wr_req.write) begin
      slot_line_q[trk_mem_wr_req.slot] <= trk_mem_wr_req.line;
    end
  end

  // lines held per class beyond the reserves
  always_comb begin
    cls_used = '0;
    for (int s = 0; s < NumWdb; s++) begin
      if (slot_state_q[s] != SLOT_FREE) begin
        cls_used[slot_cls_q[s]] = cls_used[slot_cls_q[s]] + SlotCountW'(1);
      end
    end
    shared_used = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (cls_used[c] > SlotCountW'(ShareReserve)) begin
        shared_used = shared_used + cls_used[c] - SlotCountW'(ShareReserve);
      end
    end
  end

  // axi handshakes hold until ready
  ar_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_mem_arvalid && !mem_hn_arready |=> hn_mem_arvalid && $stable(
      hn_mem_arid
  ) && $stable(
      hn_mem_araddr
  ) && $stable(
      hn_mem_arlen
  ) && $stable(
      hn_mem_arsize
  ) && $stable(
      hn_mem_arburst
  ));

  aw_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_mem_awvalid && !mem_hn_awready |=> hn_mem_awvalid && $stable(
      hn_mem_awid
  ) && $stable(
      hn_mem_awaddr
  ) && $stable(
      hn_mem_awlen
  ) && $stable(
      hn_mem_awsize
  ) && $stable(
      hn_mem_awburst
  ));

  w_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_mem_wvalid && !mem_hn_wready |=> hn_mem_wvalid && $stable(
      hn_mem_wdata
  ) && $stable(
      hn_mem_wstrb
  ) && $stable(
      hn_mem_wlast
  ));

  dat_out_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_out_dat_valid && !out_mem_dat_ready |=> mem_out_dat_valid && $stable(
      mem_out_dat_flit
  ));

  // Lines on data out. A line starts with beat 0 between lines, and from the cycle after it
  // leaves its beat 1 is offered with no beat of another line before it.
  logic             dat_fire;
  logic             dat_mid_line_q;
  logic [HtagW-1:0] dat_line_htag_q;

  assign dat_fire = mem_out_dat_valid && out_mem_dat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_mid_line_q <= 1'b0;
    end else if (dat_fire) begin
      dat_mid_line_q <= !mem_out_dat_flit.beat;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_fire) begin
      dat_line_htag_q <= mem_out_dat_flit.htag;
    end
  end

  dat_out_line_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_out_dat_valid && !dat_mid_line_q |-> !mem_out_dat_flit.beat);

  dat_out_line_whole_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_mid_line_q |-> mem_out_dat_valid && mem_out_dat_flit.beat &&
        (mem_out_dat_flit.htag == dat_line_htag_q));

  // every destination gets the beats of a line queued in consecutive cycles
  logic            out_push_open_q;
  logic [TrkW-1:0] out_push_trk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_push_open_q <= 1'b0;
    end else if (rd_out_push_valid) begin
      out_push_open_q <= !rd_out_push_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_out_push_valid) begin
      out_push_trk_q <= rd_out_push_trk;
    end
  end

  rd_out_line_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_out_push_valid && !out_push_open_q |-> !rd_out_push_beat);

  rd_out_line_whole_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_push_open_q |-> rd_out_push_valid && rd_out_push_beat &&
        (rd_out_push_trk == out_push_trk_q));

  // ready held high once out of reset
  rready_high_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> hn_mem_rready);

  bready_high_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> hn_mem_bready);

  // reads
  dispatch_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_mem_rd_valid_d6 |-> (dir_mem_rd_d6.trk < TrkW'(NumTrk)) && !rd_active_q[dir_mem_rd_d6.trk]);

  // deferred reads: accepted while there is room, never in a pipeline dispatch's cycle,
  // and dispatched in the first cycle without one
  defer_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    defer_fire |-> (trk_mem_rd.trk < TrkW'(NumTrk)) && !rd_active_q[trk_mem_rd.trk] &&
        !(dir_mem_rd_valid_d6 && (dir_mem_rd_d6.trk == trk_mem_rd.trk)));

  defer_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_rd_valid && !mem_trk_rd_ready |=> trk_mem_rd_valid && $stable(
      trk_mem_rd
  ));

  defer_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_of_reset_q && (defer_held_q < 2'(DeferDepth)) |-> mem_trk_rd_ready);

  defer_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) defer_held_q <= 2'(DeferDepth));

  defer_after_pipeline_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_defer_pop |-> !dir_mem_rd_valid_d6 && (defer_held_q != '0));

  defer_progress_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dir_mem_rd_valid_d6 && (defer_held_q != '0) |-> rd_defer_pop);

  ar_one_per_trk_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_fire |-> (hn_mem_arid < MemIdW'(NumTrk)) && !ar_out_q[TrkW'(hn_mem_arid)] &&
        rd_active_q[TrkW'(hn_mem_arid)]);

  ar_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_line_live);

  r_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> (mem_hn_rid < MemIdW'(NumTrk)) && ar_out_q[TrkW'(mem_hn_rid)]);

  sent_active_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_trk_sent_valid |-> rd_active_q[mem_trk_sent_trk]);

  // write data buffer slots
  offer_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mem_dir_wdb_avail != '0) |-> (slot_state_q[mem_dir_wdb_slot] == SLOT_FREE));

  io_offer_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_io_wdb_avail |-> (slot_state_q[mem_io_wdb_slot] == SLOT_FREE));

  offers_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_io_wdb_avail && (mem_dir_wdb_avail != '0) |-> (mem_io_wdb_slot != mem_dir_wdb_slot));

  io_take_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) io_mem_wdb_take |-> mem_io_wdb_avail);

  take_class_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_mem_wdb_take_d6 |-> ((offer_cls_q & (NumClasses'(1) << dir_mem_wdb_take_cls_d6)) != '0));

  take_spaced_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_mem_wdb_take_d6 |=> !dir_mem_wdb_take_d6);

  shares_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) shared_used <= SlotCountW'(ShareShared));

  io_fill_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_mem_wdb_fill_valid && mem_io_wdb_fill_ready |->
        (slot_state_q[io_mem_wdb_fill.slot] == SLOT_TAKEN));

  amo_fill_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    amo_mem_wdb_fill_valid |-> (slot_state_q[amo_mem_wdb_fill.slot] == SLOT_TAKEN));

  fetch_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_fetch_valid && mem_trk_fetch_ready |->
        (slot_state_q[trk_mem_fetch.slot] == SLOT_TAKEN) &&
        (trk_mem_fetch.dest != RD_DEST_MESH));

  fetch_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_fetch_valid && !mem_trk_fetch_ready |=> trk_mem_fetch_valid && $stable(
      trk_mem_fetch
  ));

  take_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_mem_wdb_take_d6 |-> offer_avail_q && (slot_state_q[offer_slot_q] == SLOT_FREE));

  fill_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_mem_wdb_valid |-> (slot_state_q[rsp_mem_wdb_fill.slot] == SLOT_TAKEN));

  write_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_fire |-> (slot_state_q[trk_mem_wr_req.slot] == SLOT_TAKEN));

  aw_live_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_fire |-> (hn_mem_awid < MemIdW'(NumWdb)) &&
        (slot_state_q[WdbW'(hn_mem_awid)] == SLOT_LIVE) && !slot_aw_sent_q[WdbW'(hn_mem_awid)]);

  aw_one_per_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_line_busy);

  b_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> (mem_hn_bid < MemIdW'(NumWdb)) && slot_aw_sent_q[WdbW'(mem_hn_bid)]);

  // internal queues never overflow
  rd_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_queue_push_valid |-> rd_queue_push_ready);

  rd_wake_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_wake_push_valid |-> rd_wake_push_ready);

  rd_spill_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_spill_push_valid |-> rd_spill_push_ready);

  rd_out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out_push_valid |-> rd_out_push_ready);

  wr_new_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_new_push_valid |-> wr_new_push_ready);

  wr_wake_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_wake_push_valid |-> wr_wake_push_ready);

  wr_wq_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_wq_push_valid |-> wr_wq_push_ready);

  wr_wout_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_wout_push_valid |-> wr_wout_push_ready);

  // Write data buffer lines: free exactly when the users have handed them back, and one write
  // address for each live line.
  for (genvar s = 0; s < NumWdb; s++) begin : g_wdb_line
    wdb_free_matches_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_free[s] == (slot_state_q[s] == SLOT_FREE));
  end

  aw_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    hn_mem_awvalid |-> (slot_state_q[WdbW'(hn_mem_awid)] == SLOT_LIVE) &&
        !slot_aw_sent_q[WdbW'(hn_mem_awid)]);

endmodule

bind lhn_mem_if lhn_mem_if_chk u_mem_if_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dir_mem_rd_valid_d6    (dir_mem_rd_valid_d6),
    .dir_mem_rd_d6          (dir_mem_rd_d6),
    .dir_mem_wdb_take_d6    (dir_mem_wdb_take_d6),
    .dir_mem_wdb_take_cls_d6(dir_mem_wdb_take_cls_d6),
    .mem_dir_wdb_avail      (mem_dir_wdb_avail),
    .mem_io_wdb_avail       (mem_io_wdb_avail),
    .mem_io_wdb_slot        (mem_io_wdb_slot),
    .io_mem_wdb_take        (io_mem_wdb_take),
    .io_mem_wdb_fill_valid  (io_mem_wdb_fill_valid),
    .io_mem_wdb_fill        (io_mem_wdb_fill),
    .mem_io_wdb_fill_ready  (mem_io_wdb_fill_ready),
    .amo_mem_wdb_fill_valid (amo_mem_wdb_fill_valid),
    .amo_mem_wdb_fill       (amo_mem_wdb_fill),
    .trk_mem_fetch_valid    (trk_mem_fetch_valid),
    .trk_mem_fetch          (trk_mem_fetch),
    .mem_trk_fetch_ready    (mem_trk_fetch_ready),
    .mem_dir_wdb_slot       (mem_dir_wdb_slot),
    .rsp_mem_wdb_valid      (rsp_mem_wdb_valid),
    .rsp_mem_wdb_fill       (rsp_mem_wdb_fill),
    .trk_mem_rd_valid       (trk_mem_rd_valid),
    .trk_mem_rd             (trk_mem_rd),
    .mem_trk_rd_ready       (mem_trk_rd_ready),
    .trk_mem_wr_valid       (trk_mem_wr_valid),
    .trk_mem_wr_req         (trk_mem_wr_req),
    .mem_trk_wr_ready       (mem_trk_wr_ready),
    .mem_trk_sent_valid     (mem_trk_sent_valid),
    .mem_trk_sent_trk       (mem_trk_sent_trk),
    .mem_out_dat_valid      (mem_out_dat_valid),
    .mem_out_dat_flit       (mem_out_dat_flit),
    .out_mem_dat_ready      (out_mem_dat_ready),
    .hn_mem_awvalid         (hn_mem_awvalid),
    .hn_mem_awid            (hn_mem_awid),
    .hn_mem_awaddr          (hn_mem_awaddr),
    .hn_mem_awlen           (hn_mem_awlen),
    .hn_mem_awsize          (hn_mem_awsize),
    .hn_mem_awburst         (hn_mem_awburst),
    .mem_hn_awready         (mem_hn_awready),
    .hn_mem_wvalid          (hn_mem_wvalid),
    .hn_mem_wdata           (hn_mem_wdata),
    .hn_mem_wstrb           (hn_mem_wstrb),
    .hn_mem_wlast           (hn_mem_wlast),
    .mem_hn_wready          (mem_hn_wready),
    .mem_hn_bvalid          (mem_hn_bvalid),
    .mem_hn_bid             (mem_hn_bid),
    .hn_mem_bready          (hn_mem_bready),
    .hn_mem_arvalid         (hn_mem_arvalid),
    .hn_mem_arid            (hn_mem_arid),
    .hn_mem_araddr          (hn_mem_araddr),
    .hn_mem_arlen           (hn_mem_arlen),
    .hn_mem_arsize          (hn_mem_arsize),
    .hn_mem_arburst         (hn_mem_arburst),
    .mem_hn_arready         (mem_hn_arready),
    .mem_hn_rvalid          (mem_hn_rvalid),
    .mem_hn_rid             (mem_hn_rid),
    .mem_hn_rlast           (mem_hn_rlast),
    .hn_mem_rready          (hn_mem_rready),
    .rd_defer_pop           (u_mem_rd.defer_pop),
    .rd_queue_push_valid    (u_mem_rd.queue_push_valid),
    .rd_queue_push_ready    (u_mem_rd.queue_push_ready),
    .rd_wake_push_valid     (u_mem_rd.wake_push_valid),
    .rd_wake_push_ready     (u_mem_rd.wake_push_ready),
    .rd_spill_push_valid    (u_mem_rd.spill_push_valid),
    .rd_spill_push_ready    (u_mem_rd.spill_push_ready),
    .rd_out_push_valid      (u_mem_rd.out_push_valid),
    .rd_out_push_ready      (u_mem_rd.out_push_ready),
    .rd_out_push_trk        (u_mem_rd.out_push_entry.trk),
    .rd_out_push_beat       (u_mem_rd.out_push_entry.flit.beat),
    .wr_new_push_valid      (u_mem_wr.u_order.new_push_valid),
    .wr_new_push_ready      (u_mem_wr.u_order.new_push_ready),
    .wr_wake_push_valid     (u_mem_wr.u_order.wake_push_valid),
    .wr_wake_push_ready     (u_mem_wr.u_order.wake_push_ready),
    .wr_wq_push_valid       (u_mem_wr.u_order.aw_fire),
    .wr_wq_push_ready       (u_mem_wr.u_order.wq_push_ready),
    .wr_wout_push_valid     (u_mem_wr.u_buf.w_rd_valid_q),
    .wr_wout_push_ready     (u_mem_wr.u_buf.wout_push_ready),
    .wr_fetch_release       (u_mem_wr.u_buf.fetch_release),
    .wr_fetch_slot          (u_mem_wr.u_buf.fetch_q.slot),
    .wr_free                (u_mem_wr.u_alloc.free_q)
);
