module tb_io_mem;
  import lhn_pkg::*;

  `include "unit/mem/mem_if_harness.svh"

  localparam longint WatchdogCycles = 400000;
  localparam int unsigned NumIds = 4;
  localparam int unsigned Bursts = 1500;
  localparam logic [AxiAddrW-1:0] WriteBase = 48'h3000_0000;
  localparam logic [AxiAddrW-1:0] ReadBase = 48'h4000_0000;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    int                  id;
  } burst_t;

  typedef struct {
    longint            due;
    logic [IoTagW-1:0] tag;
  } event_t;

  logic                        io_hn_awvalid;
  logic         [   IoIdW-1:0] io_hn_awid;
  logic         [AxiAddrW-1:0] io_hn_awaddr;
  logic         [         7:0] io_hn_awlen;
  logic         [         2:0] io_hn_awsize;
  logic         [         1:0] io_hn_awburst;
  logic                        hn_io_awready;
  logic                        io_hn_wvalid;
  logic         [AxiDataW-1:0] io_hn_wdata;
  logic         [AxiStrbW-1:0] io_hn_wstrb;
  logic                        io_hn_wlast;
  logic                        hn_io_wready;
  logic                        hn_io_bvalid;
  logic         [   IoIdW-1:0] hn_io_bid;
  logic         [         1:0] hn_io_bresp;
  logic                        io_hn_bready;
  logic                        io_hn_arvalid;
  logic         [   IoIdW-1:0] io_hn_arid;
  logic         [AxiAddrW-1:0] io_hn_araddr;
  logic         [         7:0] io_hn_arlen;
  logic         [         2:0] io_hn_arsize;
  logic         [         1:0] io_hn_arburst;
  logic                        hn_io_arready;
  logic                        hn_io_rvalid;
  logic         [   IoIdW-1:0] hn_io_rid;
  logic         [AxiDataW-1:0] hn_io_rdata;
  logic         [         1:0] hn_io_rresp;
  logic                        hn_io_rlast;
  logic                        io_hn_rready;
  logic                        io_trk_req_valid;
  io_req_t                     io_trk_req;
  logic                        trk_io_req_ready;
  logic                        trk_io_ready_valid;
  logic         [  IoTagW-1:0] trk_io_ready_tag;
  logic                        io_trk_go_valid;
  logic         [  IoTagW-1:0] io_trk_go_tag;
  logic                        trk_io_done_valid;
  logic         [  IoTagW-1:0] trk_io_done_tag;

  string                       name = "io_mem";
  int unsigned                 seed;

  // reference image of the written region: ids write disjoint regions and
  // same-id writes become visible in aw order
  logic         [   LineW-1:0] image              [logic      [LaW-1:0]];
  burst_t                      aw_q               [       $];
  logic         [AxiDataW-1:0] w_data_q           [       $];
  logic         [AxiStrbW-1:0] w_strb_q           [       $];
  burst_t                      ar_q               [       $];
  burst_t                      rd_pending         [  NumIds]             [$];
  int                          wr_pending         [  NumIds];
  int                          r_beat;

  // tracker model: operations by tag
  io_req_t                     op                 [NumIoOps];
  event_t                      ready_ev           [       $];
  event_t                      done_ev            [       $];
  io_req_t                     wr_hand_q          [       $];
  logic         [  IoTagW-1:0] wr_hand_tag_q      [       $];
  mem_rd_disp_t                rd_q               [       $];
  io_req_t                     fetch_q            [       $];
  int                          fetches;
  int                          mem_reads;
  int                          lines_written;
  int                          beats_read;

  lhn_io_bridge u_bridge (.*);

  task automatic fail(string reason);
    $display("RESULT %s FAIL cycle %0d: %s", name, cycle, reason);
    $fatal(1, reason);
  endtask

  function automatic logic [LineW-1:0] image_of(logic [LaW-1:0] line);
    if (image.exists(line)) begin
      return image[line];
    end
    return u_mem.init_value(line);
  endfunction

  task automatic new_write(int id);
    burst_t b;
    b.id   = id;
    b.len  = 8'($urandom % 8);
    b.addr = WriteBase + AxiAddrW'(id * 32'h1_0000) + AxiAddrW'(($urandom % 40) * 32);
    for (int k = 0; k <= int'(b.len); k++) begin
      logic [AxiDataW-1:0] data;
      logic [AxiStrbW-1:0] strb;
      logic [AxiAddrW-1:0] addr;
      logic [   LineW-1:0] value;
      data = {8{$urandom}};
      strb = (($urandom % 100) < 50) ? '1 : AxiStrbW'($urandom);
      w_data_q.push_back(data);
      w_strb_q.push_back(strb);
      addr  = b.addr + AxiAddrW'(32 * k);
      value = image_of(addr[AxiAddrW-1:LineOffW]);
      for (int n = 0; n < AxiStrbW; n++) begin
        if (strb[n]) begin
          value[(int'(addr[5])*32+n)*8+:8] = data[n*8+:8];
        end
      end
      image[addr[AxiAddrW-1:LineOffW]] = value;
    end
    aw_q.push_back(b);
    wr_pending[id]++;
  endtask

  task automatic new_read(int id);
    burst_t b;
    b.id   = id;
    b.len  = 8'($urandom % 8);
    b.addr = ReadBase + AxiAddrW'(($urandom % 64) * 32);
    ar_q.push_back(b);
    rd_pending[id].push_back(b);
  endtask

  // master
  always @(posedge clk) begin
    if (!rst_n) begin
      io_hn_awvalid <= 1'b0;
      io_hn_wvalid  <= 1'b0;
      io_hn_arvalid <= 1'b0;
    end else begin
      if (io_hn_awvalid && hn_io_awready) begin
        void'(aw_q.pop_front());
      end
      if (!(io_hn_awvalid && !hn_io_awready)) begin
        io_hn_awvalid <= 1'b0;
        if (aw_q.size() > 0 && ($urandom % 100) < 70) begin
          io_hn_awvalid <= 1'b1;
          io_hn_awid <= IoIdW'(aw_q[0].id);
          io_hn_awaddr <= aw_q[0].addr;
          io_hn_awlen <= aw_q[0].len;
          io_hn_awsize <= 3'd5;
          io_hn_awburst <= 2'b01;
        end
      end
      if (io_hn_wvalid && hn_io_wready) begin
        void'(w_data_q.pop_front());
        void'(w_strb_q.pop_front());
      end
      if (!(io_hn_wvalid && !hn_io_wready)) begin
        io_hn_wvalid <= 1'b0;
        if (w_data_q.size() > 0 && ($urandom % 100) < 80) begin
          io_hn_wvalid <= 1'b1;
          io_hn_wdata  <= w_data_q[0];
          io_hn_wstrb  <= w_strb_q[0];
          io_hn_wlast  <= 1'b0;
        end
      end
      if (io_hn_arvalid && hn_io_arready) begin
        void'(ar_q.pop_front());
      end
      if (!(io_hn_arvalid && !hn_io_arready)) begin
        io_hn_arvalid <= 1'b0;
        if (ar_q.size() > 0 && ($urandom % 100) < 70) begin
          io_hn_arvalid <= 1'b1;
          io_hn_arid <= IoIdW'(ar_q[0].id);
          io_hn_araddr <= ar_q[0].addr;
          io_hn_arlen <= ar_q[0].len;
          io_hn_arsize <= 3'd5;
          io_hn_arburst <= 2'b01;
        end
      end
      io_hn_bready <= ($urandom % 100) < 70;
      io_hn_rready <= ($urandom % 100) < 70;
    end
  end

  // responses: every write answered okay, read data as memory holds it
  always @(posedge clk) begin
    if (rst_n && hn_io_bvalid && io_hn_bready) begin
      if (wr_pending[hn_io_bid] == 0 || hn_io_bresp != 2'b00) begin
        fail($sformatf("b for id %0d resp %0d", hn_io_bid, hn_io_bresp));
      end
      wr_pending[hn_io_bid]--;
    end
    if (rst_n && hn_io_rvalid && io_hn_rready) begin
      burst_t                b;
      logic   [AxiAddrW-1:0] addr;
      logic   [   LineW-1:0] line;
      if (rd_pending[hn_io_rid].size() == 0) begin
        fail("read data without a read");
      end
      b = rd_pending[hn_io_rid][0];
      addr = b.addr + AxiAddrW'(32 * r_beat);
      line = u_mem.init_value(addr[AxiAddrW-1:LineOffW]);
      if (hn_io_rresp != 2'b00 || hn_io_rdata != line[addr[5]*BeatW+:BeatW]) begin
        fail($sformatf("read id %0d addr %h data", hn_io_rid, addr));
      end
      if (hn_io_rlast != (r_beat == int'(b.len))) begin
        fail("rlast misplaced");
      end
      beats_read++;
      r_beat++;
      if (hn_io_rlast) begin
        void'(rd_pending[hn_io_rid].pop_front());
        r_beat = 0;
      end
    end
  end

  function automatic longint later(int span);
    return cycle + 1 + longint'($urandom % span);
  endfunction

  function automatic int due_index(ref event_t q[$]);
    foreach (q[i]) begin
      if (q[i].due <= cycle) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A write commits by handing its line to memory. A read is served from memory
  // on the deferred read port, or, as for an owner's copy, through a pipeline
  // line filled with mesh data and fetched to the bridge.
  always @(posedge clk) begin
    if (!rst_n) begin
      trk_io_req_ready <= 1'b0;
      trk_io_ready_valid <= 1'b0;
      trk_io_done_valid <= 1'b0;
      trk_mem_wr_valid <= 1'b0;
      trk_mem_rd_valid <= 1'b0;
      trk_mem_fetch_valid <= 1'b0;
      dir_mem_wdb_take_d6 <= 1'b0;
      rsp_mem_wdb_valid <= 1'b0;
    end else begin
      if (io_trk_req_valid && trk_io_req_ready) begin
        op[io_trk_req.tag] = io_trk_req;
        if (io_trk_req.write) begin
          ready_ev.push_back('{due: later(30), tag: io_trk_req.tag});
        end else if (($urandom % 100) < 30) begin
          fetch_q.push_back(io_trk_req);
        end else begin
          mem_rd_disp_t disp;
          disp = '0;
          disp.dest = RD_DEST_IO;
          disp.io_tag = io_trk_req.tag;
          disp.trk = TrkW'(io_trk_req.tag);
          disp.htag = HtagW'(io_trk_req.tag);
          disp.line = io_trk_req.line;
          rd_q.push_back(disp);
        end
      end
      trk_io_req_ready   <= ($urandom % 100) < 80;

      trk_io_ready_valid <= 1'b0;
      begin
        int i;
        i = due_index(ready_ev);
        if (i >= 0) begin
          trk_io_ready_valid <= 1'b1;
          trk_io_ready_tag   <= ready_ev[i].tag;
          ready_ev.delete(i);
        end
      end

      // commit: apply the strobed bytes to the image as memory will see them
      if (io_trk_go_valid) begin
        wr_hand_q.push_back(op[io_trk_go_tag]);
        wr_hand_tag_q.push_back(io_trk_go_tag);
      end
      if (trk_mem_wr_valid && mem_trk_wr_ready) begin
        trk_mem_wr_valid <= 1'b0;
      end
      if (!(trk_mem_wr_valid && !mem_trk_wr_ready) && wr_hand_q.size() > 0) begin
        io_req_t req;
        req = wr_hand_q.pop_front();
        trk_mem_wr_valid <= 1'b1;
        trk_mem_wr_req   <= '{slot: req.slot, line: req.line, write: 1'b1};
        done_ev.push_back('{due: cycle + 1, tag: wr_hand_tag_q.pop_front()});
        lines_written++;
      end
      trk_io_done_valid <= 1'b0;
      begin
        int i;
        i = due_index(done_ev);
        if (i >= 0) begin
          trk_io_done_valid <= 1'b1;
          trk_io_done_tag   <= done_ev[i].tag;
          done_ev.delete(i);
        end
      end

      // memory reads for the bridge
      if (trk_mem_rd_valid && mem_trk_rd_ready) begin
        trk_mem_rd_valid <= 1'b0;
        mem_reads++;
      end
      if (!(trk_mem_rd_valid && !mem_trk_rd_ready) && rd_q.size() > 0) begin
        trk_mem_rd_valid <= 1'b1;
        trk_mem_rd <= rd_q.pop_front();
      end

      // owner copies through a fetched line, one at a time
      if (trk_mem_fetch_valid && mem_trk_fetch_ready) begin
        trk_mem_fetch_valid <= 1'b0;
        void'(fetch_q.pop_front());
        fetches++;
      end
      rsp_mem_wdb_valid   <= 1'b0;
      dir_mem_wdb_take_d6 <= 1'b0;
      if (!trk_mem_fetch_valid && fetch_q.size() > 0) begin
        fetch_step();
      end
    end
  end

  // take a pipeline line, fill it with the line's data as an owner would, fetch it
  logic [WdbW-1:0] fetch_slot;
  int              fetch_phase;

  task automatic fetch_step();
    logic [LineW-1:0] data;
    data = u_mem.init_value(fetch_q[0].line);
    case (fetch_phase)
      0: begin
        if (mem_dir_wdb_avail[CLS_IO] && !dir_mem_wdb_take_d6) begin
          fetch_slot = mem_dir_wdb_slot;
          dir_mem_wdb_take_d6 <= 1'b1;
          dir_mem_wdb_take_cls_d6 <= CLS_IO;
          fetch_phase = 2;
        end
      end
      2: begin
        rsp_mem_wdb_valid <= 1'b1;
        rsp_mem_wdb_fill  <= '{slot: fetch_slot, beat: 1'b0, strb: '1, data: data[255:0]};
        fetch_phase = 3;
      end
      3: begin
        rsp_mem_wdb_valid <= 1'b1;
        rsp_mem_wdb_fill  <= '{slot: fetch_slot, beat: 1'b1, strb: '1, data: data[511:256]};
        fetch_phase = 4;
      end
      default: begin
        trk_mem_fetch_valid <= 1'b1;
        trk_mem_fetch <= '{
            slot: fetch_slot,
            trk: '0,
            dest: RD_DEST_IO,
            io_tag: fetch_q[0].tag,
            release_slot: 1'b1
        };
        fetch_phase = 0;
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("%s seed %0d", name, seed);
    void'($urandom(seed));
    cycle = 0;
    fetch_phase = 0;
    r_beat = 0;
    mem_ready_pct = 70;
    mem_lat_min = 5;
    mem_lat_max = 60;
    rst_n = 1'b0;
    dir_mem_rd_valid_d6 = 1'b0;
    dir_mem_rd_d6 = '0;
    dir_mem_wdb_take_d6 = 1'b0;
    dir_mem_wdb_take_cls_d6 = CLS_IO;
    rsp_mem_wdb_valid = 1'b0;
    rsp_mem_wdb_fill = '0;
    trk_mem_wr_valid = 1'b0;
    trk_mem_wr_req = '0;
    trk_mem_rd_valid = 1'b0;
    trk_mem_rd = '0;
    out_mem_dat_ready = 1'b1;
    amo_mem_wdb_fill_valid = 1'b0;
    amo_mem_wdb_fill = '0;
    trk_mem_fetch_valid = 1'b0;
    trk_mem_fetch = '0;
    io_hn_bready = 1'b0;
    io_hn_rready = 1'b0;
    foreach (wr_pending[i]) begin
      wr_pending[i] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int n = 0; n < Bursts; n++) begin
      while (aw_q.size() > 4 || ar_q.size() > 4) begin
        @(posedge clk);
      end
      if ($urandom % 2) begin
        new_write($urandom % NumIds);
      end else begin
        new_read($urandom % NumIds);
      end
    end
    begin
      bit busy;
      do begin
        @(posedge clk);
        busy = (aw_q.size() > 0) || (ar_q.size() > 0) || (w_data_q.size() > 0);
        foreach (wr_pending[i]) begin
          busy = busy || (wr_pending[i] > 0) || (rd_pending[i].size() > 0);
        end
      end while (busy);
    end
    repeat (300) @(posedge clk);

    // memory holds every committed byte
    foreach (image[line]) begin
      if (u_mem.peek(line) != image[line]) begin
        fail($sformatf("memory line %h differs from the committed bytes", line));
      end
    end
    $display("%0d lines written, %0d read beats, %0d memory reads, %0d fetched lines",
             lines_written, beats_read, mem_reads, fetches);
    if (lines_written < 500 || mem_reads < 300 || fetches < 100) begin
      fail("too little traffic of some kind");
    end
    if (u_mem.errors != 0) begin
      fail("memory model errors");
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
