module lhn_mem_rd
  import lhn_pkg::*;
#(
    parameter int unsigned Trackers = NumTrk
) (
    input logic clk,
    input logic rst_n,

    // read dispatch from the pipeline, and deferred reads from the trackers
    input  logic         dir_mem_rd_valid_d6,
    input  mem_rd_disp_t dir_mem_rd_d6,
    input  logic         trk_mem_rd_valid,
    input  mem_rd_disp_t trk_mem_rd,
    output logic         mem_trk_rd_ready,

    // data out
    output logic                 mem_out_dat_valid,
    output dat_flit_t            mem_out_dat_flit,
    input  logic                 out_mem_dat_ready,
    output logic                 mem_trk_sent_valid,
    output logic      [TrkW-1:0] mem_trk_sent_trk,

    // atomic unit and i/o bridge
    output logic                 mem_amo_rdat_valid,
    output logic     [ TrkW-1:0] mem_amo_rdat_trk,
    output logic                 mem_amo_rdat_beat,
    output logic     [BeatW-1:0] mem_amo_rdat_data,
    output logic                 mem_io_rdat_valid,
    output io_rdat_t             mem_io_rdat,

    // fetched buffer lines
    input logic                  wr_rd_fetch_valid,
    input rd_dest_e              wr_rd_fetch_dest,
    input logic     [  TrkW-1:0] wr_rd_fetch_trk,
    input logic     [IoTagW-1:0] wr_rd_fetch_io_tag,
    input logic                  wr_rd_fetch_beat,
    input logic     [ BeatW-1:0] wr_rd_fetch_data,

    // write hazard lookup
    output logic [ LaW-1:0] rd_wr_hazard_line,
    input  logic            wr_rd_hazard_hit,
    input  logic [WdbW-1:0] wr_rd_hazard_slot,
    input  logic            wr_rd_bresp_valid,
    input  logic [WdbW-1:0] wr_rd_bresp_slot,

    // read address
    output logic                hn_mem_arvalid,
    output logic [  MemIdW-1:0] hn_mem_arid,
    output logic [AxiAddrW-1:0] hn_mem_araddr,
    output logic [         7:0] hn_mem_arlen,
    output logic [         2:0] hn_mem_arsize,
    output logic [         1:0] hn_mem_arburst,
    input  logic                mem_hn_arready,

    // read data
    input  logic                mem_hn_rvalid,
    // only ids below Trackers are issued, so the high id bits are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  MemIdW-1:0] mem_hn_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [AxiDataW-1:0] mem_hn_rdata,
    // a non-okay response is not expected and is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] mem_hn_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                mem_hn_rlast,
    output logic                hn_mem_rready
);

  localparam int unsigned DeferDepth = 2;
  localparam int unsigned DeferCountW = $clog2(DeferDepth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned RdbDepth = Trackers * BeatsPerLine;
  localparam int unsigned RdbAddrW = $clog2(RdbDepth);
  localparam int unsigned SpillCountW = $clog2(Trackers + 1);
  localparam int unsigned TrkQueueCountW = $clog2(Trackers + 1);
  localparam int unsigned WakeCountW = $clog2(NumWdb + 1);

  typedef struct packed {
    rd_dest_e          dest;
    logic [IoTagW-1:0] io_tag;
    logic [HtagW-1:0]  htag;
    logic [CoreW-1:0]  req_core;
    logic [TxnW-1:0]   req_txn;
    grant_e            state;
    logic              comp_follows;
  } rd_meta_t;

  typedef struct packed {
    logic [TrkW-1:0] trk;
    logic            beat;
  } rdb_ref_t;

  typedef struct packed {
    logic [TrkW-1:0]   trk;
    rd_dest_e          dest;
    logic [IoTagW-1:0] io_tag;
    dat_flit_t         flit;
  } out_entry_t;

  // queue status, watched only by the bound checker because every queue is
  // sized so that it cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        queue_push_ready;
  logic         [TrkQueueCountW-1:0]           queue_count;
  logic                                        wake_push_ready;
  logic         [    WakeCountW-1:0]           wake_count;
  logic                                        spill_push_ready;
  logic         [   SpillCountW-1:0]           spill_count;
  logic         [   DeferCountW-1:0]           defer_count;
  logic                                        out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // deferred reads and the dispatch taken this cycle
  logic                                        defer_valid;
  mem_rd_disp_t                                defer_head;
  logic                                        defer_pop;
  logic                                        disp_valid;
  mem_rd_disp_t                                disp;
  logic                                        defer_push_valid;
  logic                                        defer_push_ready;

  // per-tracker dispatch state
  rd_meta_t     [      Trackers-1:0]           meta_q;
  logic         [      Trackers-1:0][ LaW-1:0] line_q;
  logic         [      Trackers-1:0]           half_sent_q;

  // reads held behind a write, one per write slot at most
  logic         [        NumWdb-1:0]           wait_valid_q;
  logic         [        NumWdb-1:0][TrkW-1:0] wait_trk_q;

  // ar queues
  logic                                        queue_push_valid;
  logic                                        queue_pop_valid;
  logic         [          TrkW-1:0]           queue_pop_trk;
  logic                                        queue_pop_ready;
  logic                                        wake_push_valid;
  logic         [          TrkW-1:0]           wake_push_trk;
  logic                                        wake_pop_valid;
  logic         [          TrkW-1:0]           wake_pop_trk;
  logic                                        wake_pop_ready;

  // ar register
  logic                                        ar_valid_q;
  logic         [          TrkW-1:0]           ar_trk_q;
  logic         [           LaW-1:0]           ar_line_q;
  logic                                        ar_load;
  logic                                        ar_bypass;
  logic         [          TrkW-1:0]           ar_trk_next;
  logic         [           LaW-1:0]           ar_line_next;
  logic                                        dispatch_hazard;

  // r stage
  logic                                        rready_q;
  logic                                        r_valid_r1;
  logic         [          TrkW-1:0]           r_trk_r1;
  logic                                        r_beat_r1;
  logic         [         BeatW-1:0]           r_data_r1;

  // line assembly
  logic                                        r_pair_next;
  logic                                        out_idle;
  logic                                        cut_first;
  logic                                        cut_second_q;
  logic                                        cut_through;

  // spill path
  logic                                        spill_push_valid;
  logic                                        spill_pop_valid;
  logic         [          TrkW-1:0]           spill_pop_trk;
  logic                                        spill_read;
  logic                                        second_read_q;
  logic         [          TrkW-1:0]           second_trk_q;
  logic                                        rdb_rd_en;
  rdb_ref_t                                    rdb_rd_ref;
  logic                                        rdb_valid_q;
  rdb_ref_t                                    rdb_ref_q;
  logic         [         BeatW-1:0]           rdb_rd_data;

  // output queue
  logic                                        out_push_valid;
  out_entry_t                                  out_push_entry;
  logic                                        out_pop_valid;
  out_entry_t                                  out_pop_entry;
  logic         [     OutCountW-1:0]           out_count;
  logic                                        out_fire;
  logic                                        out_pop_ready;
  logic                                        out_head_mesh;
  logic                                        fetch_amo;
  logic                                        fetch_io;
  logic         [          TrkW-1:0]           out_sel_trk;
  logic                                        out_sel_beat;
  logic         [         BeatW-1:0]           out_sel_data;
  rd_meta_t                                    out_sel_meta;
  logic                                        sent_valid_q;
  logic         [          TrkW-1:0]           sent_trk_q;

  // deferred reads wait in a small queue and take any cycle without a pipeline dispatch
  assign mem_trk_rd_ready = defer_push_ready && rready_q;
  assign defer_push_valid = trk_mem_rd_valid && mem_trk_rd_ready;

  lhn_fifo #(
      .Width($bits(mem_rd_disp_t)),
      .Depth(DeferDepth)
  ) u_defer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(defer_push_valid),
      .push_data (trk_mem_rd),
      .push_ready(defer_push_ready),
      .pop_valid (defer_valid),
      .pop_data  (defer_head),
      .pop_ready (defer_pop),
      .count     (defer_count)
  );

  assign defer_pop  = defer_valid && !dir_mem_rd_valid_d6;
  assign disp_valid = dir_mem_rd_valid_d6 || defer_valid;
  assign disp       = dir_mem_rd_valid_d6 ? dir_mem_rd_d6 : defer_head;

  // dispatch record
  always_ff @(posedge clk) begin
    if (disp_valid) begin
      meta_q[disp.trk].dest <= disp.dest;
      meta_q[disp.trk].io_tag <= disp.io_tag;
      meta_q[disp.trk].htag <= disp.htag;
      meta_q[disp.trk].req_core <= disp.req_core;
      meta_q[disp.trk].req_txn <= disp.req_txn;
      meta_q[disp.trk].state <= disp.state;
      meta_q[disp.trk].comp_follows <= disp.comp_follows;
      line_q[disp.trk] <= disp.line;
    end
  end

  // write hazard
  assign rd_wr_hazard_line = disp.line;
  assign dispatch_hazard   = disp_valid && wr_rd_hazard_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
    end else begin
      if (wr_rd_bresp_valid) begin
        wait_valid_q[wr_rd_bresp_slot] <= 1'b0;
      end
      if (dispatch_hazard) begin
        wait_valid_q[wr_rd_hazard_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_hazard) begin
      wait_trk_q[wr_rd_hazard_slot] <= disp.trk;
    end
  end

  assign wake_push_valid = wr_rd_bresp_valid && wait_valid_q[wr_rd_bresp_slot];
  assign wake_push_trk   = wait_trk_q[wr_rd_bresp_slot];

  lhn_fifo #(
      .Width(TrkW),
      .Depth(NumWdb)
  ) u_wake_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wake_push_valid),
      .push_data (wake_push_trk),
      .push_ready(wake_push_ready),
      .pop_valid (wake_pop_valid),
      .pop_data  (wake_pop_trk),
      .pop_ready (wake_pop_ready),
      .count     (wake_count)
  );

  // ar source: woken reads, then queued reads, then the dispatch itself
  assign ar_load = !ar_valid_q || mem_hn_arready;
  assign wake_pop_ready = ar_load;
  assign queue_pop_ready = ar_load && !wake_pop_valid;
  assign ar_bypass = ar_load && !wake_pop_valid && !queue_pop_valid && disp_valid &&
      !wr_rd_hazard_hit;
  assign queue_push_valid = disp_valid && !wr_rd_hazard_hit && !ar_bypass;

  lhn_fifo #(
      .Width(TrkW),
      .Depth(Trackers)
  ) u_queue_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push_valid),
      .push_data (disp.trk),
      .push_ready(queue_push_ready),
      .pop_valid (queue_pop_valid),
      .pop_data  (queue_pop_trk),
      .pop_ready (queue_pop_ready),
      .count     (queue_count)
  );

  always_comb begin
    ar_trk_next  = disp.trk;
    ar_line_next = disp.line;
    if (wake_pop_valid) begin
      ar_trk_next  = wake_pop_trk;
      ar_line_next = line_q[wake_pop_trk];
    end else if (queue_pop_valid) begin
      ar_trk_next  = queue_pop_trk;
      ar_line_next = line_q[queue_pop_trk];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= wake_pop_valid || queue_pop_valid || ar_bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_trk_q  <= ar_trk_next;
      ar_line_q <= ar_line_next;
    end
  end

  assign hn_mem_arvalid = ar_valid_q;
  assign hn_mem_arid = MemIdW'(ar_trk_q);
  assign hn_mem_araddr = {ar_line_q, {LineOffW{1'b0}}};
  assign hn_mem_arlen = 8'd1;
  assign hn_mem_arsize = 3'd5;
  assign hn_mem_arburst = 2'b01;

  // r capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q   <= 1'b0;
      r_valid_r1 <= 1'b0;
    end else begin
      rready_q   <= 1'b1;
      r_valid_r1 <= mem_hn_rvalid && rready_q;
    end
  end

  // a two-beat burst from an aligned address, so rlast names the beat
  always_ff @(posedge clk) begin
    if (mem_hn_rvalid) begin
      r_trk_r1  <= TrkW'(mem_hn_rid);
      r_beat_r1 <= mem_hn_rlast;
      r_data_r1 <= mem_hn_rdata;
    end
  end

  assign hn_mem_rready = rready_q;

  // A line goes to the output queue only as its two beats in consecutive cycles. A beat 0
  // whose beat 1 is on the r channel behind it cuts through with it, when nothing older is
  // queued or being read back and the queue has room for both. Every other line is queued
  // once its beat 1 is in and read back from the buffer, one beat per cycle.
  assign r_pair_next = mem_hn_rvalid && rready_q && mem_hn_rlast && (TrkW'(mem_hn_rid) == r_trk_r1);
  assign out_idle = !spill_pop_valid && !second_read_q && !rdb_valid_q;
  assign cut_first = r_valid_r1 && !r_beat_r1 && r_pair_next && out_idle &&
      (out_count <= OutCountW'(OutDepth - 2));
  assign cut_through = cut_first || cut_second_q;
  assign spill_push_valid = r_valid_r1 && r_beat_r1 && !cut_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_second_q <= 1'b0;
    end else begin
      cut_second_q <= cut_first;
    end
  end

  lhn_fifo #(
      .Width(TrkW),
      .Depth(Trackers)
  ) u_spill_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(spill_push_valid),
      .push_data (r_trk_r1),
      .push_ready(spill_push_ready),
      .pop_valid (spill_pop_valid),
      .pop_data  (spill_pop_trk),
      .pop_ready (spill_read),
      .count     (spill_count)
  );

  // read back only with room for both beats
  assign spill_read = spill_pop_valid && !second_read_q &&
      ((out_count + OutCountW'(rdb_valid_q)) <= OutCountW'(OutDepth - 2));
  assign rdb_rd_en = spill_read || second_read_q;
  assign rdb_rd_ref.trk = second_read_q ? second_trk_q : spill_pop_trk;
  assign rdb_rd_ref.beat = second_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_read_q <= 1'b0;
    end else begin
      second_read_q <= spill_read;
    end
  end

  always_ff @(posedge clk) begin
    if (spill_read) begin
      second_trk_q <= spill_pop_trk;
    end
  end

  // every beat is written, which keeps the write enable off the r channel compare
  lhn_ram_1r1w #(
      .Depth(RdbDepth),
      .Width(BeatW)
  ) u_rdb_ram (
      .clk    (clk),
      .wr_en  (r_valid_r1),
      .wr_addr(RdbAddrW'({r_trk_r1, r_beat_r1})),
      .wr_data(r_data_r1),
      .wr_mask({BeatW{1'b1}}),
      .rd_en  (rdb_rd_en),
      .rd_addr(RdbAddrW'({rdb_rd_ref.trk, rdb_rd_ref.beat})),
      .rd_data(rdb_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdb_valid_q <= 1'b0;
    end else begin
      rdb_valid_q <= rdb_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rdb_rd_en) begin
      rdb_ref_q <= rdb_rd_ref;
    end
  end

  // flit build
  assign out_push_valid = cut_through || rdb_valid_q;
  assign out_sel_trk = rdb_valid_q ? rdb_ref_q.trk : r_trk_r1;
  assign out_sel_beat = rdb_valid_q ? rdb_ref_q.beat : r_beat_r1;
  assign out_sel_data = rdb_valid_q ? rdb_rd_data : r_data_r1;
  assign out_sel_meta = meta_q[out_sel_trk];

  always_comb begin
    out_push_entry.trk = out_sel_trk;
    out_push_entry.dest = out_sel_meta.dest;
    out_push_entry.io_tag = out_sel_meta.io_tag;
    out_push_entry.flit.op = DAT_READ;
    out_push_entry.flit.src = '0;
    out_push_entry.flit.dst = out_sel_meta.req_core;
    out_push_entry.flit.txn = out_sel_meta.req_txn;
    out_push_entry.flit.htag = out_sel_meta.htag;
    out_push_entry.flit.slot = '0;
    out_push_entry.flit.state = out_sel_meta.state;
    out_push_entry.flit.comp_follows = out_sel_meta.comp_follows;
    out_push_entry.flit.beat = out_sel_beat;
    out_push_entry.flit.data = out_sel_data;
  end

  lhn_fifo #(
      .Width($bits(out_entry_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push_valid),
      .push_data (out_push_entry),
      .push_ready(out_push_ready),
      .pop_valid (out_pop_valid),
      .pop_data  (out_pop_entry),
      .pop_ready (out_pop_ready),
      .count     (out_count)
  );

  // Fetched beats own the atomic and i/o outputs in their cycle, and read
  // data for the same unit waits at the queue head, since neither unit refuses data.
  assign fetch_amo = wr_rd_fetch_valid && (wr_rd_fetch_dest == RD_DEST_AMO);
  assign fetch_io = wr_rd_fetch_valid && (wr_rd_fetch_dest == RD_DEST_IO);
  assign out_head_mesh = (out_pop_entry.dest == RD_DEST_MESH);

  always_comb begin
    case (out_pop_entry.dest)
      RD_DEST_AMO: out_pop_ready = !fetch_amo;
      RD_DEST_IO:  out_pop_ready = !fetch_io;
      default:     out_pop_ready = out_mem_dat_ready;
    endcase
  end

  assign mem_out_dat_valid = out_pop_valid && out_head_mesh;
  assign mem_out_dat_flit = out_pop_entry.flit;
  assign out_fire = out_pop_valid && out_pop_ready;

  // atomic and i/o data
  assign mem_amo_rdat_valid = fetch_amo || (out_pop_valid && (out_pop_entry.dest == RD_DEST_AMO));
  assign mem_amo_rdat_trk = fetch_amo ? wr_rd_fetch_trk : out_pop_entry.trk;
  assign mem_amo_rdat_beat = fetch_amo ? wr_rd_fetch_beat : out_pop_entry.flit.beat;
  assign mem_amo_rdat_data = fetch_amo ? wr_rd_fetch_data : out_pop_entry.flit.data;
  assign mem_io_rdat_valid = fetch_io || (out_pop_valid && (out_pop_entry.dest == RD_DEST_IO));
  assign mem_io_rdat.tag = fetch_io ? wr_rd_fetch_io_tag : out_pop_entry.io_tag;
  assign mem_io_rdat.beat = fetch_io ? wr_rd_fetch_beat : out_pop_entry.flit.beat;
  assign mem_io_rdat.data = fetch_io ? wr_rd_fetch_data : out_pop_entry.flit.data;

  // line sent after its second beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_sent_q  <= '0;
      sent_valid_q <= 1'b0;
    end else begin
      sent_valid_q <= out_fire && half_sent_q[out_pop_entry.trk];
      if (out_fire) begin
        half_sent_q[out_pop_entry.trk] <= !half_sent_q[out_pop_entry.trk];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire) begin
      sent_trk_q <= out_pop_entry.trk;
    end
  end

  assign mem_trk_sent_valid = sent_valid_q;
  assign mem_trk_sent_trk   = sent_trk_q;

endmodule
