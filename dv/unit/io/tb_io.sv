module tb_io;
  import lhn_pkg::*;

  localparam longint WatchdogCycles = 400000;
  localparam int unsigned NumIds = 1 << IoIdW;
  localparam int unsigned MaxLen = 7;
  localparam int unsigned NumSlots = 12;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  // writes and reads use separate regions, so read data is the initial image
  localparam logic [AxiAddrW-1:0] WriteBase = 48'h1000_0000;
  localparam logic [AxiAddrW-1:0] ReadBase = 48'h2000_0000;

  // one expected line operation of a write burst
  typedef struct {
    int               burst;
    int               id;
    logic [LaW-1:0]   line;
    bit               full;
    logic [LineW-1:0] data;
    logic [63:0]      strb;
  } wop_t;

  typedef struct {
    int           id;
    bit           err;
    int           nops;
    int           first_op;
    logic [255:0] beats_data[8];
  } wburst_t;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    bit                  err;
  } shape_t;

  typedef struct {
    int                  id;
    bit                  err;
    logic [7:0]          len;
    logic [AxiAddrW-1:0] addr;
    int                  seq;
  } rburst_t;

  typedef struct {
    longint            due;
    logic [IoTagW-1:0] tag;
    logic              beat;
  } event_t;

  logic                       clk;
  logic                       rst_n;
  longint                     cycle;

  logic                       io_hn_awvalid;
  logic        [   IoIdW-1:0] io_hn_awid;
  logic        [AxiAddrW-1:0] io_hn_awaddr;
  logic        [         7:0] io_hn_awlen;
  logic        [         2:0] io_hn_awsize;
  logic        [         1:0] io_hn_awburst;
  logic                       hn_io_awready;
  logic                       io_hn_wvalid;
  logic        [AxiDataW-1:0] io_hn_wdata;
  logic        [AxiStrbW-1:0] io_hn_wstrb;
  logic                       io_hn_wlast;
  logic                       hn_io_wready;
  logic                       hn_io_bvalid;
  logic        [   IoIdW-1:0] hn_io_bid;
  logic        [         1:0] hn_io_bresp;
  logic                       io_hn_bready;
  logic                       io_hn_arvalid;
  logic        [   IoIdW-1:0] io_hn_arid;
  logic        [AxiAddrW-1:0] io_hn_araddr;
  logic        [         7:0] io_hn_arlen;
  logic        [         2:0] io_hn_arsize;
  logic        [         1:0] io_hn_arburst;
  logic                       hn_io_arready;
  logic                       hn_io_rvalid;
  logic        [   IoIdW-1:0] hn_io_rid;
  logic        [AxiDataW-1:0] hn_io_rdata;
  logic        [         1:0] hn_io_rresp;
  logic                       hn_io_rlast;
  logic                       io_hn_rready;
  logic                       io_trk_req_valid;
  io_req_t                    io_trk_req;
  logic                       trk_io_req_ready;
  logic                       trk_io_ready_valid;
  logic        [  IoTagW-1:0] trk_io_ready_tag;
  logic                       io_trk_go_valid;
  logic        [  IoTagW-1:0] io_trk_go_tag;
  logic                       trk_io_done_valid;
  logic        [  IoTagW-1:0] trk_io_done_tag;
  logic                       mem_io_rdat_valid;
  io_rdat_t                   mem_io_rdat;
  logic                       mem_io_wdb_avail;
  logic        [    WdbW-1:0] mem_io_wdb_slot;
  logic                       io_mem_wdb_take;
  logic                       io_mem_wdb_fill_valid;
  wdb_fill_t                  io_mem_wdb_fill;
  logic                       mem_io_wdb_fill_ready;

  string                      name = "io_bridge";
  int unsigned                seed;

  // knobs, in percent
  int unsigned                aw_pct;
  int unsigned                w_pct;
  int unsigned                ar_pct;
  int unsigned                b_ready_pct;
  int unsigned                r_ready_pct;
  int unsigned                req_ready_pct;
  int unsigned                avail_pct;
  int unsigned                fill_ready_pct;
  int unsigned                err_pct;
  int unsigned                trk_delay_max;

  // master side
  shape_t                     aw_q                  [       $];
  int                         aw_id_q               [       $];
  logic        [AxiDataW-1:0] w_data_q              [       $];
  logic        [AxiStrbW-1:0] w_strb_q              [       $];
  bit                         w_last_q              [       $];
  shape_t                     ar_q                  [       $];
  int                         ar_id_q               [       $];
  bit                         hold_reset;
  wburst_t                    wbursts               [       $];
  int                         wb_pending            [  NumIds] [$];
  rburst_t                    rb_pending            [  NumIds] [$];
  wop_t                       wops                  [       $];
  int                         wop_next;
  int                         wop_taken;
  int                         slot_wop              [NumSlots];
  bit                         wop_issued            [int];
  bit                         wop_ready             [int];
  int                         held_same_id;
  int                         commit_next           [  NumIds];
  int                         id_ops                [  NumIds] [$];
  bit                         wop_done              [int];
  int                         r_cur_id;
  int                         r_cur_beat;

  // buffer model
  bit                         slot_busy             [NumSlots];
  logic        [   LineW-1:0] slot_data             [NumSlots];
  logic        [        63:0] slot_strb             [NumSlots];

  // tracker model
  bit                         tag_busy              [NumIoOps];
  int                         tag_wop               [NumIoOps];
  logic        [     LaW-1:0] tag_line              [NumIoOps];
  logic        [    WdbW-1:0] tag_slot              [NumIoOps];
  bit                         tag_ready             [NumIoOps];
  event_t                     ready_ev              [       $];
  event_t                     done_ev               [       $];
  event_t                     rdat_ev               [       $];
  longint                     free_slot_at          [NumSlots];

  // results
  int                         writes_done;
  int                         read_ops_expected;
  int                         read_ops_seen;
  int                         ar_seq;
  int                         r_done_seq;
  int                         r_passes;
  int                         reads_done;
  int                         wr_bursts_done;
  int                         rd_bursts_done;
  int                         err_b;
  int                         err_r;
  int                         overlap_same_id;
  int                         full_ops;
  int                         partial_ops;
  int                         multi_line;
  int                         b_stalls;
  int                         r_stalls;

  lhn_io_bridge u_dut (.*);

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  task automatic fail(string reason);
    $display("RESULT %s FAIL cycle %0d: %s", name, cycle, reason);
    $fatal(1, reason);
  endtask

  function automatic logic [BeatW-1:0] init_beat(logic [AxiAddrW-1:0] addr);
    logic [BeatW-1:0] beat;
    for (int i = 0; i < BeatW / 64; i++) begin
      beat[i*64+:64] = {addr[47:5], 5'd0} ^ (64'h9e37_79b9_7f4a_7c15 * (i + 1));
    end
    return beat;
  endfunction

  function automatic bit in_slot_range(logic [WdbW-1:0] slot);
    return slot < WdbW'(NumSlots);
  endfunction

  // burst shape, served or refused as the specification lists
  function automatic shape_t pick_shape(logic [AxiAddrW-1:0] base);
    shape_t shape;
    int     kind;
    shape.size  = 3'd5;
    shape.burst = 2'b01;
    shape.len   = 8'($urandom % (MaxLen + 1));
    shape.addr  = base + AxiAddrW'(($urandom % 96) * 32);
    shape.err   = 1'b0;
    if (($urandom % 100) < err_pct) begin
      kind = $urandom % 6;
      shape.err = 1'b1;
      case (kind)
        0: shape.burst = 2'b00;
        1: shape.burst = 2'b10;
        2: shape.size = 3'($urandom % 5);
        3: shape.addr = shape.addr + AxiAddrW'(8 * (1 + $urandom % 3));
        4: shape.len = 8'(MaxLen + 1 + $urandom % 9);
        default: begin
          shape.addr = base + 48'hfe0 - AxiAddrW'(32 * ($urandom % 3));
          shape.len  = 8'(4 + $urandom % 4);
        end
      endcase
    end
    return shape;
  endfunction

  // a write burst: its beats and its expected line operations
  task automatic new_write(int id);
    shape_t  shape;
    wburst_t wb;
    int      pos;
    int      prev_line;
    shape = pick_shape(WriteBase + AxiAddrW'(id * 32'h1_0000));
    wb.id = id;
    wb.err = shape.err;
    wb.nops = 0;
    wb.first_op = wops.size();
    prev_line = -1;
    for (int k = 0; k <= int'(shape.len); k++) begin
      logic [AxiDataW-1:0] data;
      logic [AxiStrbW-1:0] strb;
      data = {8{$urandom}};
      strb = (($urandom % 100) < 60) ? '1 : AxiStrbW'($urandom);
      w_data_q.push_back(data);
      w_strb_q.push_back(strb);
      w_last_q.push_back(k == int'(shape.len));
      if (!shape.err) begin
        wop_t op;
        int   line_index;
        int   half;
        pos = int'(shape.addr[5]) + k;
        line_index = pos / 2;
        half = pos % 2;
        if (line_index != prev_line) begin
          op.burst = wbursts.size();
          op.id = id;
          op.line = shape.addr[AxiAddrW-1:LineOffW] + LaW'(line_index);
          op.full = 1'b0;
          op.data = '0;
          op.strb = '0;
          wops.push_back(op);
          id_ops[id].push_back(wops.size() - 1);
          wb.nops++;
          prev_line = line_index;
        end
        for (int b = 0; b < AxiStrbW; b++) begin
          if (strb[b]) begin
            wops[wops.size()-1].data[(half*32+b)*8+:8] = data[b*8+:8];
          end
        end
        wops[wops.size()-1].strb[half*32+:32] |= strb;
        wops[wops.size()-1].full = (wops[wops.size()-1].strb == '1);
      end
    end
    if (wb.nops > 1) begin
      multi_line++;
    end
    aw_q.push_back(shape);
    aw_id_q.push_back(id);
    wb_pending[id].push_back(wbursts.size());
    wbursts.push_back(wb);
  endtask

  task automatic new_read(int id);
    shape_t  shape;
    rburst_t rb;
    shape   = pick_shape(ReadBase + AxiAddrW'(id * 32'h1_0000));
    rb.id   = id;
    rb.err  = shape.err;
    rb.len  = shape.len;
    rb.addr = shape.addr;
    rb.seq  = ar_seq++;
    if (!shape.err) begin
      read_ops_expected += (int'(shape.addr[5]) + int'(shape.len)) / 2 + 1;
    end
    ar_q.push_back(shape);
    ar_id_q.push_back(id);
    rb_pending[id].push_back(rb);
  endtask

  // master channels
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!hold_reset) begin
        io_hn_awvalid <= 1'b0;
        io_hn_wvalid  <= 1'b0;
        io_hn_arvalid <= 1'b0;
      end
    end else begin
      if (io_hn_awvalid && hn_io_awready) begin
        void'(aw_q.pop_front());
        void'(aw_id_q.pop_front());
      end
      if (!(io_hn_awvalid && !hn_io_awready)) begin
        io_hn_awvalid <= 1'b0;
        if (aw_q.size() > 0 && ($urandom % 100) < aw_pct) begin
          int i;
          i = 0;
          io_hn_awvalid <= 1'b1;
          io_hn_awid <= IoIdW'(aw_id_q[i]);
          io_hn_awaddr <= aw_q[i].addr;
          io_hn_awlen <= aw_q[i].len;
          io_hn_awsize <= aw_q[i].size;
          io_hn_awburst <= aw_q[i].burst;
        end
      end

      if (io_hn_wvalid && hn_io_wready) begin
        void'(w_data_q.pop_front());
        void'(w_strb_q.pop_front());
        void'(w_last_q.pop_front());
      end
      if (!(io_hn_wvalid && !hn_io_wready)) begin
        int i;
        i = 0;
        io_hn_wvalid <= 1'b0;
        if (w_data_q.size() > i && ($urandom % 100) < w_pct) begin
          io_hn_wvalid <= 1'b1;
          io_hn_wdata  <= w_data_q[i];
          io_hn_wstrb  <= w_strb_q[i];
          io_hn_wlast  <= w_last_q[i];
        end
      end

      if (io_hn_arvalid && hn_io_arready) begin
        void'(ar_q.pop_front());
        void'(ar_id_q.pop_front());
      end
      if (!(io_hn_arvalid && !hn_io_arready)) begin
        int i;
        i = 0;
        io_hn_arvalid <= 1'b0;
        if (ar_q.size() > i && ($urandom % 100) < ar_pct) begin
          io_hn_arvalid <= 1'b1;
          io_hn_arid <= IoIdW'(ar_id_q[i]);
          io_hn_araddr <= ar_q[i].addr;
          io_hn_arlen <= ar_q[i].len;
          io_hn_arsize <= ar_q[i].size;
          io_hn_arburst <= ar_q[i].burst;
        end
      end

      io_hn_bready <= ($urandom % 100) < b_ready_pct;
      io_hn_rready <= ($urandom % 100) < r_ready_pct;
    end
  end

  // write responses: in aw order per id, after every line of the burst is visible
  always @(posedge clk) begin
    if (rst_n && hn_io_bvalid && !io_hn_bready) begin
      b_stalls++;
    end
    if (rst_n && hn_io_bvalid && io_hn_bready) begin
      int      b;
      wburst_t wb;
      if (wb_pending[hn_io_bid].size() == 0) begin
        fail($sformatf("b for id %0d with no write outstanding", hn_io_bid));
      end
      b  = wb_pending[hn_io_bid].pop_front();
      wb = wbursts[b];
      if (hn_io_bresp != (wb.err ? RespSlverr : RespOkay)) begin
        fail($sformatf("burst %0d id %0d answered %0d", b, wb.id, hn_io_bresp));
      end
      for (int i = 0; i < wb.nops; i++) begin
        if (!wop_done.exists(wb.first_op + i)) begin
          fail($sformatf("b for burst %0d before its line %0d is visible", b, i));
        end
      end
      if (wb.err) begin
        err_b++;
      end
      wr_bursts_done++;
    end
  end

  // read data: bursts of one id in ar order, beats together, initial image
  always @(posedge clk) begin
    if (rst_n && hn_io_rvalid && !io_hn_rready) begin
      r_stalls++;
    end
    if (rst_n && hn_io_rvalid && io_hn_rready) begin
      rburst_t rb;
      if (r_cur_id < 0) begin
        if (rb_pending[hn_io_rid].size() == 0) begin
          fail($sformatf("read data for id %0d with no read outstanding", hn_io_rid));
        end
        r_cur_id   = int'(hn_io_rid);
        r_cur_beat = 0;
      end else if (int'(hn_io_rid) != r_cur_id) begin
        fail($sformatf("burst of id %0d interleaved with id %0d", r_cur_id, hn_io_rid));
      end
      rb = rb_pending[r_cur_id][0];
      if (hn_io_rresp != (rb.err ? RespSlverr : RespOkay)) begin
        fail($sformatf("read id %0d beat %0d answered %0d", r_cur_id, r_cur_beat, hn_io_rresp));
      end
      if (!rb.err && hn_io_rdata != init_beat(rb.addr + AxiAddrW'(32 * r_cur_beat))) begin
        fail($sformatf("read id %0d addr %h beat %0d data", r_cur_id, rb.addr, r_cur_beat));
      end
      if (rb.err && hn_io_rdata != '0) begin
        fail("refused read returned data");
      end
      if (hn_io_rlast != (r_cur_beat == int'(rb.len))) begin
        fail($sformatf("rlast on beat %0d of %0d", r_cur_beat, rb.len + 1));
      end
      r_cur_beat++;
      if (hn_io_rlast) begin
        void'(rb_pending[r_cur_id].pop_front());
        // a burst returned after a younger one of another id
        if (rb.seq < r_done_seq) begin
          r_passes++;
        end else begin
          r_done_seq = rb.seq;
        end
        if (rb.err) begin
          err_r++;
        end
        r_cur_id = -1;
        rd_bursts_done++;
      end
    end
  end

  // buffer model: i/o share offers, fills with backpressure, lines freed after commit
  always @(posedge clk) begin
    if (!rst_n) begin
      mem_io_wdb_avail <= 1'b0;
      mem_io_wdb_fill_ready <= 1'b0;
      foreach (slot_busy[i]) begin
        slot_busy[i] = 1'b0;
        free_slot_at[i] = -1;
      end
    end else begin
      if (io_mem_wdb_take) begin
        if (!mem_io_wdb_avail || slot_busy[mem_io_wdb_slot]) begin
          fail("line taken without an offer");
        end
        slot_busy[mem_io_wdb_slot] = 1'b1;
        slot_wop[mem_io_wdb_slot] = wop_taken;
        wop_taken++;
        slot_strb[mem_io_wdb_slot] = '0;
        slot_data[mem_io_wdb_slot] = '0;
      end
      if (io_mem_wdb_fill_valid && mem_io_wdb_fill_ready) begin
        wdb_fill_t fill;
        fill = io_mem_wdb_fill;
        if (!in_slot_range(fill.slot) || !slot_busy[fill.slot]) begin
          fail($sformatf("fill of free line %0d", fill.slot));
        end
        for (int b = 0; b < BeatStrbW; b++) begin
          if (fill.strb[b]) begin
            slot_data[fill.slot][(fill.beat*32+b)*8+:8] = fill.data[b*8+:8];
          end
        end
        slot_strb[fill.slot][fill.beat*32+:32] |= fill.strb;
      end
      foreach (free_slot_at[i]) begin
        if (free_slot_at[i] >= 0 && free_slot_at[i] <= cycle) begin
          slot_busy[i] = 1'b0;
          free_slot_at[i] = -1;
        end
      end
      mem_io_wdb_avail <= 1'b0;
      if (($urandom % 100) < avail_pct) begin
        int start;
        start = $urandom % NumSlots;
        for (int i = 0; i < NumSlots; i++) begin
          int s;
          s = (start + i) % NumSlots;
          if (!slot_busy[s] && !(io_mem_wdb_take && mem_io_wdb_slot == WdbW'(s))) begin
            mem_io_wdb_avail <= 1'b1;
            mem_io_wdb_slot  <= WdbW'(s);
          end
        end
      end
      mem_io_wdb_fill_ready <= ($urandom % 100) < fill_ready_pct;
    end
  end

  // tracker model
  function automatic longint later();
    return cycle + 1 + longint'($urandom % trk_delay_max);
  endfunction

  function automatic int due_index(ref event_t q[$]);
    foreach (q[i]) begin
      if (q[i].due <= cycle) begin
        return i;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_io_req_ready   <= 1'b0;
      trk_io_ready_valid <= 1'b0;
      trk_io_done_valid  <= 1'b0;
      mem_io_rdat_valid  <= 1'b0;
      foreach (tag_busy[i]) begin
        tag_busy[i] = 1'b0;
      end
      ready_ev.delete();
      done_ev.delete();
      rdat_ev.delete();
    end else begin
      // line operations
      if (io_trk_req_valid && trk_io_req_ready) begin
        io_req_t req;
        req = io_trk_req;
        if (tag_busy[req.tag]) begin
          fail($sformatf("tag %0d reused while busy", req.tag));
        end
        tag_busy[req.tag]  = 1'b1;
        tag_ready[req.tag] = 1'b0;
        tag_line[req.tag]  = req.line;
        if (req.write) begin
          wop_t op;
          int   w;
          // lines are taken in aw order, so the line names the operation
          if (!in_slot_range(req.slot) || !slot_busy[req.slot]) begin
            fail($sformatf("write op names line %0d not taken", req.slot));
          end
          w = slot_wop[req.slot];
          if (w >= wops.size() || wop_issued.exists(w)) begin
            fail($sformatf("write op on line %0d issued twice or never written", req.slot));
          end
          op = wops[w];
          if (req.line != op.line || req.full != op.full) begin
            fail($sformatf(
                 "write op %0d line %h full %0d, expected line %h full %0d",
                 w,
                 req.line,
                 req.full,
                 op.line,
                 op.full
                 ));
          end
          // every older operation of the id must hold its line already
          foreach (id_ops[op.id][k]) begin
            if (id_ops[op.id][k] == w) break;
            if (!wop_ready.exists(id_ops[op.id][k])) begin
              fail($sformatf("write op %0d of id %0d issued before op %0d holds its line", w,
                             op.id, id_ops[op.id][k]));
            end
          end
          // a later same-id operation issued before the earlier one committed
          if (id_ops[op.id].size() > 0 && id_ops[op.id][0] != w) begin
            overlap_same_id++;
          end
          tag_wop[req.tag]  = w;
          tag_slot[req.tag] = req.slot;
          wop_issued[w] = 1'b1;
          wop_next++;
          ready_ev.push_back('{due: later(), tag: req.tag, beat: 1'b0});
        end else begin
          read_ops_seen++;
          rdat_ev.push_back('{due: later(), tag: req.tag, beat: 1'b0});
          rdat_ev.push_back('{due: later() + 1, tag: req.tag, beat: 1'b1});
        end
      end
      trk_io_req_ready   <= ($urandom % 100) < req_ready_pct;

      // ready reports, one per cycle
      trk_io_ready_valid <= 1'b0;
      begin
        int i;
        i = due_index(ready_ev);
        if (i >= 0) begin
          trk_io_ready_valid <= 1'b1;
          trk_io_ready_tag   <= ready_ev[i].tag;
          tag_ready[ready_ev[i].tag] = 1'b1;
          wop_ready[tag_wop[ready_ev[i].tag]] = 1'b1;
          ready_ev.delete(i);
        end
      end

      // commit in aw order per id, with every byte already in the line
      if (io_trk_go_valid) begin
        int   w;
        wop_t op;
        if (!io_trk_go_tag[IoTagW-1] || !tag_busy[io_trk_go_tag] || !tag_ready[io_trk_go_tag]) begin
          fail($sformatf("go for tag %0d not ready", io_trk_go_tag));
        end
        w  = tag_wop[io_trk_go_tag];
        op = wops[w];
        if (id_ops[op.id].size() == 0 || id_ops[op.id][0] != w) begin
          fail($sformatf("id %0d commits op %0d out of aw order", op.id, w));
        end
        if (slot_strb[tag_slot[io_trk_go_tag]] != op.strb) begin
          fail($sformatf(
               "op %0d committed with strobes %h, expected %h",
               w,
               slot_strb[tag_slot[io_trk_go_tag]],
               op.strb
               ));
        end
        for (int b = 0; b < 64; b++) begin
          if (op.strb[b] && slot_data[tag_slot[io_trk_go_tag]][b*8+:8] != op.data[b*8+:8]) begin
            fail($sformatf("op %0d byte %0d differs", w, b));
          end
        end
        if (op.full) begin
          full_ops++;
        end else begin
          partial_ops++;
        end
        done_ev.push_back('{due: later(), tag: io_trk_go_tag, beat: 1'b0});
      end

      // done reports, one per cycle; the line is then visible
      trk_io_done_valid <= 1'b0;
      begin
        int i;
        i = due_index(done_ev);
        if (i >= 0) begin
          int w;
          w = tag_wop[done_ev[i].tag];
          trk_io_done_valid <= 1'b1;
          trk_io_done_tag   <= done_ev[i].tag;
          tag_busy[done_ev[i].tag] = 1'b0;
          free_slot_at[tag_slot[done_ev[i].tag]] = cycle + 2 + longint'($urandom % 20);
          void'(id_ops[wops[w].id].pop_front());
          wop_done[w] = 1'b1;
          writes_done++;
          done_ev.delete(i);
        end
      end

      // read data, two beats per operation, one beat per cycle
      mem_io_rdat_valid <= 1'b0;
      begin
        int i;
        i = due_index(rdat_ev);
        // the second beat follows the first
        if (i >= 0 && rdat_ev[i].beat) begin
          foreach (rdat_ev[j]) begin
            if (j < i && rdat_ev[j].tag == rdat_ev[i].tag) begin
              i = -1;
            end
          end
        end
        if (i >= 0) begin
          mem_io_rdat_valid <= 1'b1;
          mem_io_rdat.tag   <= rdat_ev[i].tag;
          mem_io_rdat.beat  <= rdat_ev[i].beat;
          mem_io_rdat.data  <= init_beat({tag_line[rdat_ev[i].tag], rdat_ev[i].beat, 5'd0});
          if (rdat_ev[i].beat) begin
            tag_busy[rdat_ev[i].tag] = 1'b0;
            reads_done++;
          end
          rdat_ev.delete(i);
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic bit all_idle();
    bit idle;
    idle = (aw_q.size() == 0) && (w_data_q.size() == 0) && (ar_q.size() == 0) &&
        !io_hn_awvalid && !io_hn_wvalid && !io_hn_arvalid;
    for (int i = 0; i < NumIds; i++) begin
      idle = idle && (wb_pending[i].size() == 0) && (rb_pending[i].size() == 0);
    end
    return idle;
  endfunction

  // every served line is read exactly once, and a refused burst reads nothing
  task automatic wait_idle(longint limit);
    longint start;
    start = cycle;
    while (!all_idle()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("traffic did not drain");
      end
    end
    repeat (20) @(posedge clk);
    if (read_ops_seen != read_ops_expected) begin
      fail($sformatf("%0d read line operations for %0d lines read", read_ops_seen, read_ops_expected
           ));
    end
  endtask

  task automatic clear_models();
    aw_q.delete();
    aw_id_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    ar_q.delete();
    ar_id_q.delete();
    for (int i = 0; i < NumIds; i++) begin
      wb_pending[i].delete();
      rb_pending[i].delete();
      id_ops[i].delete();
    end
    wops.delete();
    wbursts.delete();
    wop_done.delete();
    wop_next = 0;
    wop_taken = 0;
    wop_issued.delete();
    wop_ready.delete();
    r_cur_id = -1;
    read_ops_expected = 0;
    read_ops_seen = 0;
    ar_seq = 0;
    r_done_seq = -1;
  endtask

  task automatic random_traffic(int bursts, int ids);
    for (int n = 0; n < bursts; n++) begin
      while (aw_q.size() > 6 || ar_q.size() > 6) begin
        @(posedge clk);
      end
      if ($urandom % 2) begin
        new_write($urandom % ids);
      end else begin
        new_read($urandom % ids);
      end
      if (($urandom % 100) < 30) begin
        @(posedge clk);
      end
    end
  endtask

  task automatic set_knobs(int unsigned pct);
    aw_pct = pct;
    w_pct = pct;
    ar_pct = pct;
    b_ready_pct = pct;
    r_ready_pct = pct;
    req_ready_pct = pct;
    avail_pct = pct;
    fill_ready_pct = pct;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("%s seed %0d", name, seed);
    void'($urandom(seed));
    cycle = 0;
    set_knobs(100);
    hold_reset = 1'b0;
    err_pct = 0;
    trk_delay_max = 4;
    clear_models();
    rst_n = 1'b0;
    io_hn_awvalid = 1'b0;
    io_hn_wvalid = 1'b0;
    io_hn_arvalid = 1'b0;
    io_hn_bready = 1'b0;
    io_hn_rready = 1'b0;
    trk_io_req_ready = 1'b0;
    trk_io_ready_valid = 1'b0;
    trk_io_done_valid = 1'b0;
    mem_io_rdat_valid = 1'b0;
    mem_io_wdb_avail = 1'b0;
    mem_io_wdb_fill_ready = 1'b0;

    // nothing is taken in reset, and a transfer waiting at reset release completes
    new_write(3);
    new_read(3);
    hold_reset = 1'b1;
    io_hn_awvalid = 1'b1;
    io_hn_awid = 4'd3;
    io_hn_awaddr = aw_q[0].addr;
    io_hn_awlen = aw_q[0].len;
    io_hn_awsize = aw_q[0].size;
    io_hn_awburst = aw_q[0].burst;
    io_hn_arvalid = 1'b1;
    io_hn_arid = 4'd3;
    io_hn_araddr = ar_q[0].addr;
    io_hn_arlen = ar_q[0].len;
    io_hn_arsize = ar_q[0].size;
    io_hn_arburst = ar_q[0].burst;
    io_hn_wvalid = 1'b1;
    io_hn_wdata = w_data_q[0];
    io_hn_wstrb = w_strb_q[0];
    io_hn_wlast = w_last_q[0];
    repeat (5) begin
      @(negedge clk);
      if (hn_io_awready || hn_io_arready || hn_io_wready || hn_io_bvalid || hn_io_rvalid) begin
        fail("transfer offered in reset");
      end
    end
    rst_n = 1'b1;
    #0.5;
    if (hn_io_awready || hn_io_arready) begin
      fail("address ready before the first edge after reset");
    end
    @(posedge clk);
    #0.5;
    if (!hn_io_awready || !hn_io_arready) begin
      fail("address not ready in the first cycle after reset");
    end
    hold_reset = 1'b0;
    wait_idle(2000);
    $display("access at reset release: done");

    // directed: two same-id writes held apart by slow commits, and every refusal kind
    trk_delay_max = 40;
    for (int i = 0; i < 12; i++) begin
      new_write(5);
    end
    wait_idle(20000);
    if (overlap_same_id == 0) begin
      fail("same-id writes never overlapped");
    end
    err_pct = 100;
    for (int i = 0; i < 24; i++) begin
      new_write(i % 4);
      new_read(i % 4);
    end
    wait_idle(20000);
    if (err_b < 24 || err_r < 24) begin
      fail($sformatf("%0d refused writes and %0d refused reads answered", err_b, err_r));
    end
    $display("directed: %0d same-id overlaps, %0d refused writes, %0d refused reads",
             overlap_same_id, err_b, err_r);

    // random traffic with backpressure everywhere
    err_pct = 8;
    set_knobs(60);
    trk_delay_max = 60;
    random_traffic(3000, NumIds);
    wait_idle(100000);
    set_knobs(90);
    b_ready_pct   = 20;
    r_ready_pct   = 20;
    trk_delay_max = 10;
    random_traffic(1000, 3);
    wait_idle(100000);

    // reset in mid-traffic, then an access in the first cycle after it
    set_knobs(70);
    random_traffic(60, NumIds);
    repeat (20) @(posedge clk);
    rst_n = 1'b0;
    clear_models();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    new_write(7);
    new_read(7);
    wait_idle(20000);

    $display("writes: %0d bursts, %0d lines (%0d full, %0d partial), %0d bursts over lines",
             wr_bursts_done, writes_done, full_ops, partial_ops, multi_line);
    $display("reads: %0d bursts, %0d lines, %0d ahead of older ids; %0d b and %0d r stalls",
             rd_bursts_done, reads_done, r_passes, b_stalls, r_stalls);
    if (full_ops < 100 || partial_ops < 100 || multi_line < 100 || b_stalls < 100 ||
        r_stalls < 100 || r_passes < 100) begin
      fail("too little traffic of some kind");
    end
    $display("RESULT %s PASS", name);
    $finish;
  end

  initial begin
    #1;
    while (cycle < WatchdogCycles) begin
      @(posedge clk);
    end
    fail("watchdog");
  end

endmodule
