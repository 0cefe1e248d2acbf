module tb_mem_rd;
  import lhn_pkg::*;

  `include "unit/mem/mem_if_harness.svh"

  localparam int unsigned RandomReads = 4000;
  localparam longint WatchdogCycles = 200000;
  localparam longint RateWindow = 3000;

  typedef struct {
    bit           active;
    mem_rd_disp_t disp;
    bit [1:0]     beats;
  } trk_sb_t;

  string        name = "mem_rd";
  int unsigned  seed;
  trk_sb_t      sb              [  NumTrk];
  bit           gen             [  NumTrk];
  int unsigned  ready_pct;
  int           completed;
  longint       beats_out;
  longint       disp_cycle;
  longint       ar_cycle;

  // deferred reads from the trackers, presented in order and held until taken
  mem_rd_disp_t defer_q         [       $];
  int unsigned  defer_pct;
  int           defer_accepted;
  int           defer_refused;
  int           defer_with_d6;

  // read data destinations: i/o tags in use map back to their tracker
  bit           dest_mix;
  int           io_tag_trk      [NumIoOps];
  int           dest_count      [       3];

  // line order on data out, and r beats that arrive inside another id's burst
  bit           interleave;
  int           out_open_trk;
  bit           r_open          [  NumTrk];
  int           r_open_count;
  longint       r_interleaved;
  longint       r_first_cycle;
  longint       out_first_cycle;

  task automatic fail(string reason);
    $display("RESULT %s FAIL %s", name, reason);
    $fatal(1, reason);
  endtask

  // data-out backpressure
  always @(posedge clk) begin
    out_mem_dat_ready <= ($urandom % 100) < ready_pct;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_mem_rd_valid <= 1'b0;
      if (mem_trk_rd_ready) begin
        fail("deferred read ready in reset");
      end
    end else begin
      if (trk_mem_rd_valid && mem_trk_rd_ready) begin
        void'(defer_q.pop_front());
        defer_accepted++;
        if (dir_mem_rd_valid_d6) begin
          defer_with_d6++;
        end
      end
      if (trk_mem_rd_valid && !mem_trk_rd_ready) begin
        defer_refused++;
      end else if (defer_q.size() > 0 && ($urandom % 100) < defer_pct) begin
        trk_mem_rd_valid <= 1'b1;
        trk_mem_rd <= defer_q[0];
      end else begin
        trk_mem_rd_valid <= 1'b0;
      end
    end
  end

  // one beat on the atomic or i/o port
  task automatic check_side_beat(int trk, rd_dest_e dest, logic beat, logic [BeatW-1:0] data);
    logic [BeatW-1:0] expect_data;
    if (trk < 0 || trk >= NumTrk || !sb[trk].active || sb[trk].disp.dest != dest) begin
      fail($sformatf("%s beat for tracker %0d that expects none", dest.name(), trk));
    end
    expect_data = u_mem.peek(sb[trk].disp.line) [beat*BeatW+:BeatW];
    if (data != expect_data) begin
      fail($sformatf("bad %s data for tracker %0d beat %0d", dest.name(), trk, beat));
    end
    if (sb[trk].beats[beat]) begin
      fail($sformatf("beat %0d of tracker %0d sent twice", beat, trk));
    end
    if (beat && !sb[trk].beats[0]) begin
      fail($sformatf("%s beat 1 of tracker %0d before its beat 0", dest.name(), trk));
    end
    sb[trk].beats[beat] = 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      r_open_count = 0;
      foreach (r_open[i]) begin
        r_open[i] = 1'b0;
      end
    end else if (mem_hn_rvalid && hn_mem_rready) begin
      int id;
      id = int'(mem_hn_rid);
      if (r_first_cycle < 0) begin
        r_first_cycle = cycle;
      end
      if (r_open_count > (r_open[id] ? 1 : 0)) begin
        r_interleaved++;
      end
      if (!mem_hn_rlast && !r_open[id]) begin
        r_open[id] = 1'b1;
        r_open_count++;
      end else if (mem_hn_rlast && r_open[id]) begin
        r_open[id] = 1'b0;
        r_open_count--;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && mem_amo_rdat_valid) begin
      check_side_beat(int'(mem_amo_rdat_trk), RD_DEST_AMO, mem_amo_rdat_beat, mem_amo_rdat_data);
    end
    if (rst_n && mem_io_rdat_valid) begin
      check_side_beat(io_tag_trk[mem_io_rdat.tag], RD_DEST_IO, mem_io_rdat.beat, mem_io_rdat.data);
    end
  end

  // scoreboard
  always @(posedge clk) begin
    if (rst_n && mem_out_dat_valid && out_mem_dat_ready) begin
      dat_flit_t             flit;
      logic      [ TrkW-1:0] trk;
      logic      [BeatW-1:0] expect_data;
      flit = mem_out_dat_flit;
      trk  = flit.htag[TrkW-1:0];
      beats_out++;
      if (trk >= TrkW'(NumTrk) || !sb[trk].active || sb[trk].disp.dest != RD_DEST_MESH) begin
        fail($sformatf("data beat for idle tracker %0d", trk));
      end
      expect_data = u_mem.peek(sb[trk].disp.line) [flit.beat*BeatW+:BeatW];
      if (flit.op != DAT_READ || flit.src != '0 || flit.dst != sb[trk].disp.req_core ||
          flit.txn != sb[trk].disp.req_txn || flit.htag != sb[trk].disp.htag ||
          flit.state != sb[trk].disp.state || flit.comp_follows != sb[trk].disp.comp_follows) begin
        fail($sformatf("bad fields for tracker %0d", trk));
      end
      if (flit.data != expect_data) begin
        fail($sformatf("bad data for tracker %0d beat %0d", trk, flit.beat));
      end
      if (sb[trk].beats[flit.beat]) begin
        fail($sformatf("beat %0d of tracker %0d sent twice", flit.beat, trk));
      end
      sb[trk].beats[flit.beat] = 1'b1;

      // the two beats of a line leave in order with no other beat between them
      if (out_open_trk >= 0 && (!flit.beat || int'(trk) != out_open_trk)) begin
        fail($sformatf(
             "beat %0d of tracker %0d sent between the beats of tracker %0d",
             flit.beat,
             trk,
             out_open_trk
             ));
      end
      if (out_open_trk < 0 && flit.beat) begin
        fail($sformatf("beat 1 of tracker %0d sent before its beat 0", trk));
      end
      out_open_trk = flit.beat ? -1 : int'(trk);
    end
    if (rst_n && mem_trk_sent_valid) begin
      if (!sb[mem_trk_sent_trk].active || sb[mem_trk_sent_trk].beats != 2'b11) begin
        fail($sformatf("sent for tracker %0d before both beats", mem_trk_sent_trk));
      end
      sb[mem_trk_sent_trk].active = 1'b0;
      if (sb[mem_trk_sent_trk].disp.dest == RD_DEST_IO) begin
        io_tag_trk[sb[mem_trk_sent_trk].disp.io_tag] = -1;
      end
      dest_count[sb[mem_trk_sent_trk].disp.dest]++;
      completed++;
    end
    if (rst_n && dir_mem_rd_valid_d6 && disp_cycle < 0) begin
      disp_cycle = cycle;
    end
    if (rst_n && hn_mem_arvalid && ar_cycle < 0) begin
      ar_cycle = cycle;
    end
    if (rst_n && mem_out_dat_valid && out_first_cycle < 0) begin
      out_first_cycle = cycle;
    end
  end

  // pick a destination, an i/o read taking a free i/o tag
  function automatic void pick_dest(int trk, inout mem_rd_disp_t disp);
    int roll;
    disp.dest = RD_DEST_MESH;
    disp.io_tag = IoTagW'($urandom);
    roll = $urandom % 100;
    if (dest_mix && roll < 15) begin
      disp.dest = RD_DEST_AMO;
    end else if (dest_mix && roll < 30) begin
      for (int t = 0; t < NumIoOps; t++) begin
        if (io_tag_trk[t] < 0 && disp.dest == RD_DEST_MESH) begin
          disp.dest = RD_DEST_IO;
          disp.io_tag = IoTagW'(t);
          io_tag_trk[t] = trk;
        end
      end
    end
  endfunction

  function automatic mem_rd_disp_t new_read(int trk);
    mem_rd_disp_t disp;
    pick_dest(trk, disp);
    gen[trk] = !gen[trk];
    disp.trk = TrkW'(trk);
    disp.htag = {gen[trk], TrkW'(trk)};
    disp.line = {$urandom, $urandom};
    disp.req_core = CoreW'($urandom);
    disp.req_txn = TxnW'($urandom);
    disp.state = grant_e'($urandom % 4);
    disp.comp_follows = 1'($urandom);
    sb[trk].active = 1'b1;
    sb[trk].disp = disp;
    sb[trk].beats = 2'b00;
    return disp;
  endfunction

  task automatic dispatch_deferred(int trk);
    defer_q.push_back(new_read(trk));
  endtask

  task automatic dispatch(int trk, int core = -1);
    mem_rd_disp_t disp;
    pick_dest(trk, disp);
    gen[trk] = !gen[trk];
    disp.trk = TrkW'(trk);
    disp.htag = {gen[trk], TrkW'(trk)};
    disp.line = {$urandom, $urandom};
    disp.req_core = (core < 0) ? CoreW'($urandom) : CoreW'(core);
    disp.req_txn = TxnW'($urandom);
    disp.state = grant_e'($urandom % 4);
    disp.comp_follows = 1'($urandom);
    sb[trk].active = 1'b1;
    sb[trk].disp = disp;
    sb[trk].beats = 2'b00;
    dir_mem_rd_valid_d6 <= 1'b1;
    dir_mem_rd_d6 <= disp;
  endtask

  function automatic int pick_free();
    int start;
    start = $urandom % NumTrk;
    for (int i = 0; i < NumTrk; i++) begin
      if (!sb[(start+i)%NumTrk].active) begin
        return (start + i) % NumTrk;
      end
    end
    return -1;
  endfunction

  task automatic drain(int target);
    while (completed < target) begin
      @(posedge clk);
    end
  endtask

  initial begin
    int     issued;
    longint start_cycle;
    longint start_beats;
    real    rate;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    interleave = $test$plusargs("interleave");
    if (interleave) begin
      name = "mem_rd_interleave";
    end
    $display("%s seed %0d", name, seed);
    void'($urandom(seed));
    cycle = 0;
    out_open_trk = -1;
    r_interleaved = 0;
    mem_interleave = 1'b0;
    dest_mix = 1'b0;
    foreach (io_tag_trk[i]) begin
      io_tag_trk[i] = -1;
    end
    disp_cycle = -1;
    ar_cycle = -1;
    r_first_cycle = -1;
    out_first_cycle = -1;
    ready_pct = 100;
    defer_pct = 0;
    defer_accepted = 0;
    defer_refused = 0;
    defer_with_d6 = 0;
    mem_ready_pct = 100;
    mem_lat_min = 20;
    mem_lat_max = 20;
    rst_n = 1'b0;
    dir_mem_rd_valid_d6 = 1'b0;
    dir_mem_rd_d6 = '0;
    dir_mem_wdb_take_d6 = 1'b0;
    rsp_mem_wdb_valid = 1'b0;
    rsp_mem_wdb_fill = '0;
    trk_mem_wr_valid = 1'b0;
    trk_mem_wr_req = '0;
    dir_mem_wdb_take_cls_d6 = CLS_CORE;
    io_mem_wdb_take = 1'b0;
    io_mem_wdb_fill_valid = 1'b0;
    io_mem_wdb_fill = '0;
    amo_mem_wdb_fill_valid = 1'b0;
    amo_mem_wdb_fill = '0;
    trk_mem_fetch_valid = 1'b0;
    trk_mem_fetch = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // idle latency: ar one cycle after the dispatch
    dispatch(5);
    @(posedge clk);
    dir_mem_rd_valid_d6 <= 1'b0;
    drain(1);
    if (ar_cycle != disp_cycle + 1) begin
      fail($sformatf("idle ar took %0d cycles", ar_cycle - disp_cycle));
    end
    $display("idle dispatch to arvalid: %0d cycle", ar_cycle - disp_cycle);

    // a line whose beats arrive together cuts through
    if (out_first_cycle != r_first_cycle + 2) begin
      fail($sformatf(
           "idle read data took %0d cycles from r to data out", out_first_cycle - r_first_cycle));
    end
    $display("idle r beat to data out: %0d cycles", out_first_cycle - r_first_cycle);

    // Two reads on consecutive cycles whose r beats come back as first id beat 0, second id
    // beat 0, first id beat 1, second id beat 1. From here on the memory interleaves the
    // beats of different ids wherever it can.
    if (interleave) begin
      longint interleaved_before;
      mem_interleave = 1'b1;
      interleaved_before = r_interleaved;
      @(posedge clk);
      dispatch(2, 2);
      @(posedge clk);
      dispatch(1, 1);
      @(posedge clk);
      dir_mem_rd_valid_d6 <= 1'b0;
      drain(1 + 2);
      if (r_interleaved - interleaved_before != 2) begin
        fail($sformatf(
             "%0d r beats of the two reads interleaved, 2 expected",
             r_interleaved - interleaved_before
             ));
      end
      $display("two interleaved bursts sent as whole lines");
    end

    // pipeline reads every cycle keep priority, so two deferred reads fill the queue and wait
    defer_pct = 100;
    for (int i = 0; i < 4; i++) begin
      dispatch_deferred(10 + i);
    end
    for (int i = 0; i < 12; i++) begin
      @(posedge clk);
      dispatch(20 + i);
    end
    @(posedge clk);
    dir_mem_rd_valid_d6 <= 1'b0;
    if (defer_accepted != 2 || defer_refused == 0 || defer_with_d6 == 0) begin
      fail($sformatf("%0d deferred reads taken behind pipeline reads", defer_accepted));
    end
    drain(1 + (interleave ? 2 : 0) + 12 + 4);
    $display("deferred reads behind pipeline reads: %0d refused cycles", defer_refused);

    // random latency, order and backpressure, some reads deferred, some to the
    // atomic unit or the i/o bridge
    dest_mix = 1'b1;
    defer_pct = 70;
    ready_pct = 60;
    mem_ready_pct = 70;
    mem_lat_min = 2;
    mem_lat_max = 90;
    issued = 0;
    while (issued < RandomReads) begin
      @(posedge clk);
      dir_mem_rd_valid_d6 <= 1'b0;
      if (($urandom % 100) < 70) begin
        int trk;
        trk = pick_free();
        if (trk >= 0 && ($urandom % 100) < 30) begin
          dispatch_deferred(trk);
          issued++;
        end else if (trk >= 0) begin
          dispatch(trk);
          issued++;
        end
      end
    end
    @(posedge clk);
    dir_mem_rd_valid_d6 <= 1'b0;
    drain(1 + 16 + (interleave ? 2 : 0) + RandomReads);
    $display("random reads completed: %0d, %0d deferred, %0d taken beside a pipeline read",
             completed - 17 - (interleave ? 2 : 0), defer_accepted, defer_with_d6);
    $display("r beats inside another burst: %0d", r_interleaved);
    if (interleave && r_interleaved < RandomReads) begin
      fail("too few interleaved r beats");
    end
    if (defer_accepted < RandomReads / 5 || defer_with_d6 < 50) begin
      fail("too few deferred reads");
    end
    $display("destinations: %0d mesh, %0d atomic, %0d i/o", dest_count[RD_DEST_MESH],
             dest_count[RD_DEST_AMO], dest_count[RD_DEST_IO]);
    if (dest_count[RD_DEST_AMO] < RandomReads / 10 || dest_count[RD_DEST_IO] < RandomReads / 10) begin
      fail("too few atomic or i/o reads");
    end
    dest_mix = 1'b0;

    // sustained rate, no backpressure, 120 cycles of latency
    ready_pct = 100;
    mem_ready_pct = 100;
    mem_lat_min = 120;
    mem_lat_max = 120;
    start_cycle = 0;
    start_beats = 0;
    for (longint c = 0; c < 400 + RateWindow; c++) begin
      @(posedge clk);
      dir_mem_rd_valid_d6 <= 1'b0;
      begin
        int trk;
        trk = pick_free();
        if (trk >= 0) begin
          dispatch(trk);
        end
      end
      if (c == 400) begin
        start_cycle = cycle;
        start_beats = beats_out;
      end
    end
    rate = real'(beats_out - start_beats) / real'(cycle - start_cycle);
    @(posedge clk);
    dir_mem_rd_valid_d6 <= 1'b0;
    $display("sustained data-out rate: %0.3f beats per cycle", rate);
    if (rate < 0.95) begin
      fail($sformatf("sustained rate %0.3f below 0.95 beats per cycle", rate));
    end
    repeat (300) @(posedge clk);
    foreach (sb[i]) begin
      if (sb[i].active) begin
        fail($sformatf("tracker %0d never completed", i));
      end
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
