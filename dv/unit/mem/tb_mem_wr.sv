module tb_mem_wr;
  import lhn_pkg::*;

  `include "unit/mem/mem_if_harness.svh"

  localparam int unsigned PoolLines = 12;
  localparam longint WatchdogCycles = 200000;

  typedef struct {
    logic [LaW-1:0] line;
    bit             write;
    bit             partial;
    bit             then_read;
  } wr_want_t;

  typedef struct {
    logic [WdbW-1:0] slot;
    logic [LaW-1:0]  line;
    bit              write;
    bit              partial;
    bit              then_read;
    bit [1:0]        filled;
    int              fills_left;
  } job_t;

  typedef struct {
    bit               active;
    mem_rd_disp_t     disp;
    logic [LineW-1:0] expect_line;
    bit [1:0]         beats;
  } rd_sb_t;

  string                    name;
  int unsigned              seed;
  bit                       raw_only;
  logic         [  LaW-1:0] pool              [PoolLines];
  logic         [LineW-1:0] ref_line          [logic       [LaW-1:0]];
  bit                       locked            [logic       [LaW-1:0]];
  bit                       slot_busy         [   NumWdb];
  logic         [LineW-1:0] slot_data         [   NumWdb];
  logic         [     63:0] slot_strb         [   NumWdb];
  logic         [ WdbW-1:0] spare_slots       [        $];
  wr_want_t                 wr_wants          [        $];
  logic         [  LaW-1:0] rd_wants          [        $];
  job_t                     jobs              [        $];
  rd_sb_t                   rd_sb             [   NumTrk];
  bit                       gen               [   NumTrk];
  longint                   b_cycle           [logic       [LaW-1:0]];
  logic         [  LaW-1:0] aw_line_of        [   NumWdb];
  longint                   ar_cycle          [logic       [LaW-1:0]];
  longint                   aw_cycle          [logic       [LaW-1:0]];
  int                       writes_handed;
  int                       discards_handed;
  int                       reads_done;
  int                       reads_issued;
  int                       rd_hazards;
  int                       wr_hazards;
  int unsigned              take_pct;
  int unsigned              fill_pct;
  int unsigned              hand_pct;
  int unsigned              ready_pct;

  // deferred reads from the trackers, presented in order and held until taken
  mem_rd_disp_t             defer_q           [        $];
  int unsigned              defer_pct;
  int unsigned              rd_defer_pct;
  int                       defer_taken;
  int                       defer_after_write;

  task automatic fail(string reason);
    $display("RESULT %s FAIL %s", name, reason);
    $fatal(1, reason);
  endtask

  function automatic logic [LineW-1:0] ref_of(logic [LaW-1:0] line);
    if (ref_line.exists(line)) begin
      return ref_line[line];
    end
    return u_mem.init_value(line);
  endfunction

  function automatic bit is_locked(logic [LaW-1:0] line);
    return locked.exists(line) && locked[line];
  endfunction

  // a read waits for writes to its line requested before it
  function automatic bit write_ahead(logic [LaW-1:0] line);
    foreach (wr_wants[i]) begin
      if (wr_wants[i].line == line) begin
        return 1'b1;
      end
    end
    foreach (jobs[i]) begin
      if (jobs[i].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a read expects the line as the writes handed over so far leave it
  function automatic mem_rd_disp_t new_read(int trk, logic [LaW-1:0] line);
    mem_rd_disp_t disp;
    gen[trk] = !gen[trk];
    disp.dest = RD_DEST_MESH;
    disp.io_tag = '0;
    disp.trk = TrkW'(trk);
    disp.htag = {gen[trk], TrkW'(trk)};
    disp.line = line;
    disp.req_core = CoreW'($urandom);
    disp.req_txn = TxnW'($urandom);
    disp.state = grant_e'($urandom % 4);
    disp.comp_follows = 1'($urandom);
    rd_sb[trk].active = 1'b1;
    rd_sb[trk].disp = disp;
    rd_sb[trk].expect_line = ref_of(line);
    rd_sb[trk].beats = 2'b00;
    reads_issued++;
    return disp;
  endfunction

  function automatic int free_trk();
    int start;
    start = $urandom % NumTrk;
    for (int i = 0; i < NumTrk; i++) begin
      if (!rd_sb[(start+i)%NumTrk].active) begin
        return (start + i) % NumTrk;
      end
    end
    return -1;
  endfunction

  // per-cycle engine: slot takes, fills, hand-offs and read dispatches
  always @(posedge clk) begin
    if (!rst_n) begin
      dir_mem_wdb_take_d6 <= 1'b0;
      rsp_mem_wdb_valid <= 1'b0;
      trk_mem_wr_valid <= 1'b0;
      dir_mem_rd_valid_d6 <= 1'b0;
      trk_mem_rd_valid <= 1'b0;
    end else begin
      // deferred reads
      if (trk_mem_rd_valid && mem_trk_rd_ready) begin
        void'(defer_q.pop_front());
        defer_taken++;
      end
      if (!(trk_mem_rd_valid && !mem_trk_rd_ready)) begin
        if (defer_q.size() > 0 && ($urandom % 100) < defer_pct) begin
          trk_mem_rd_valid <= 1'b1;
          trk_mem_rd <= defer_q[0];
        end else begin
          trk_mem_rd_valid <= 1'b0;
        end
      end

      // start a job on a slot taken in an earlier cycle
      if (spare_slots.size() > 0 && wr_wants.size() > 0 && !is_locked(wr_wants[0].line)) begin
        job_t     job;
        wr_want_t want;
        want = wr_wants.pop_front();
        job.slot = spare_slots.pop_front();
        job.line = want.line;
        job.write = want.write;
        job.partial = want.partial;
        job.then_read = want.then_read;
        job.filled = 2'b00;
        job.fills_left = want.partial ? 3 : 2;
        locked[job.line] = 1'b1;
        jobs.push_back(job);
      end

      // offer checked against slot releases seen at the ports
      dir_mem_wdb_take_d6 <= 1'b0;
      // the pipeline never takes lines in two consecutive cycles
      if (mem_dir_wdb_avail[CLS_CORE] && !dir_mem_wdb_take_d6) begin
        if (slot_busy[mem_dir_wdb_slot]) begin
          fail($sformatf("slot %0d offered while in use", mem_dir_wdb_slot));
        end
        if (spare_slots.size() + jobs.size() < wr_wants.size() + 2 &&
            ($urandom % 100) < take_pct) begin
          dir_mem_wdb_take_d6 <= 1'b1;
          slot_busy[mem_dir_wdb_slot] = 1'b1;
          slot_strb[mem_dir_wdb_slot] = '0;
          spare_slots.push_back(mem_dir_wdb_slot);
        end
      end

      // write completion
      if (mem_hn_bvalid && hn_mem_bready) begin
        if (!slot_busy[mem_hn_bid[WdbW-1:0]]) begin
          fail($sformatf("bresp for idle slot %0d", mem_hn_bid));
        end
        slot_busy[mem_hn_bid[WdbW-1:0]] = 1'b0;
        b_cycle[aw_line_of[mem_hn_bid[WdbW-1:0]]] = cycle;
      end
      if (hn_mem_awvalid && mem_hn_awready) begin
        aw_line_of[hn_mem_awid[WdbW-1:0]] = hn_mem_awaddr[AxiAddrW-1:LineOffW];
        aw_cycle[hn_mem_awaddr[AxiAddrW-1:LineOffW]] = cycle;
      end
      if (hn_mem_arvalid && mem_hn_arready) begin
        ar_cycle[hn_mem_araddr[AxiAddrW-1:LineOffW]] = cycle;
      end

      // one fill per cycle
      rsp_mem_wdb_valid <= 1'b0;
      if (jobs.size() > 0 && ($urandom % 100) < fill_pct) begin
        int j;
        j = $urandom % jobs.size();
        if (jobs[j].fills_left > 0) begin
          wdb_fill_t fill;
          logic      beat;
          beat = (jobs[j].filled == 2'b01) ? 1'b1 : (jobs[j].filled == 2'b10) ? 1'b0 : 1'($urandom);
          fill.slot = jobs[j].slot;
          fill.beat = beat;
          fill.data = {
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          };
          fill.strb = jobs[j].partial ? {$urandom} : '1;
          // mesh data fills only bytes not yet written
          for (int b = 0; b < BeatStrbW; b++) begin
            if (fill.strb[b] && !slot_strb[jobs[j].slot][beat*BeatStrbW+b]) begin
              slot_data[jobs[j].slot][beat*BeatW+b*8+:8] = fill.data[b*8+:8];
            end
          end
          slot_strb[jobs[j].slot][beat*BeatStrbW+:BeatStrbW] =
              slot_strb[jobs[j].slot][beat*BeatStrbW+:BeatStrbW] | fill.strb;
          jobs[j].filled[beat] = 1'b1;
          jobs[j].fills_left--;
          rsp_mem_wdb_valid <= 1'b1;
          rsp_mem_wdb_fill  <= fill;
        end
      end

      // hand-off, held until ready
      if (trk_mem_wr_valid && mem_trk_wr_ready) begin
        trk_mem_wr_valid <= 1'b0;
      end
      if (!(trk_mem_wr_valid && !mem_trk_wr_ready) && jobs.size() > 0 &&
          jobs[0].fills_left == 0 && ($urandom % 100) < hand_pct) begin
        job_t        job;
        mem_wr_req_t req;
        job = jobs.pop_front();
        req.slot = job.slot;
        req.line = job.line;
        req.write = job.write;
        trk_mem_wr_valid <= 1'b1;
        trk_mem_wr_req   <= req;
        if (job.write) begin
          logic [LineW-1:0] value;
          value = ref_of(job.line);
          for (int b = 0; b < 64; b++) begin
            if (slot_strb[job.slot][b]) begin
              value[b*8+:8] = slot_data[job.slot][b*8+:8];
            end
          end
          ref_line[job.line] = value;
          writes_handed++;
        end else begin
          slot_busy[job.slot] = 1'b0;
          discards_handed++;
        end
        // the tracker releases the line once the write is handed over, unless it reads
        // the line afterwards, which it does from the next cycle on the deferred port
        if (job.then_read) begin
          int trk;
          trk = free_trk();
          if (trk < 0) begin
            fail("no tracker for a deferred read");
          end
          defer_q.push_back(new_read(trk, job.line));
          defer_after_write++;
        end else begin
          locked[job.line] = 1'b0;
        end
      end

      // read dispatch on an unlocked line
      dir_mem_rd_valid_d6 <= 1'b0;
      if (rd_wants.size() > 0 && !is_locked(rd_wants[0]) && !write_ahead(rd_wants[0])) begin
        int trk;
        trk = free_trk();
        if (trk >= 0) begin
          mem_rd_disp_t disp;
          disp = new_read(trk, rd_wants.pop_front());
          locked[disp.line] = 1'b1;
          if (($urandom % 100) < rd_defer_pct) begin
            defer_q.push_back(disp);
          end else begin
            dir_mem_rd_valid_d6 <= 1'b1;
            dir_mem_rd_d6 <= disp;
          end
        end
      end

      // read data against the latest write in hand-off order
      if (mem_out_dat_valid && out_mem_dat_ready) begin
        dat_flit_t            flit;
        logic      [TrkW-1:0] trk;
        flit = mem_out_dat_flit;
        trk  = flit.htag[TrkW-1:0];
        if (!rd_sb[trk].active || flit.htag != rd_sb[trk].disp.htag) begin
          fail($sformatf("data for idle tracker %0d", trk));
        end
        if (flit.data != rd_sb[trk].expect_line[flit.beat*BeatW+:BeatW]) begin
          fail($sformatf("stale data for line %h beat %0d", rd_sb[trk].disp.line, flit.beat));
        end
        rd_sb[trk].beats[flit.beat] = 1'b1;
      end
      if (mem_trk_sent_valid) begin
        if (rd_sb[mem_trk_sent_trk].beats != 2'b11) begin
          fail("sent before both beats");
        end
        rd_sb[mem_trk_sent_trk].active = 1'b0;
        locked[rd_sb[mem_trk_sent_trk].disp.line] = 1'b0;
        reads_done++;
      end
      out_mem_dat_ready <= ($urandom % 100) < ready_pct;

      // hazard coverage
      if (u_dut.u_mem_rd.dispatch_hazard) begin
        rd_hazards++;
      end
      if (u_dut.u_mem_wr.u_order.write_hit) begin
        wr_hazards++;
      end
    end
  end

  task automatic want_write(logic [LaW-1:0] line, bit write, bit partial, bit then_read);
    wr_want_t want;
    want.line = line;
    want.write = write;
    want.partial = partial;
    want.then_read = then_read;
    wr_wants.push_back(want);
  endtask

  task automatic wait_idle();
    while (wr_wants.size() > 0 || jobs.size() > 0 || rd_wants.size() > 0 ||
           reads_done != reads_issued || u_mem.writes_done != writes_handed ||
           trk_mem_wr_valid || defer_q.size() > 0 || trk_mem_rd_valid) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // read after two writes to one line, with slow responses
  task automatic directed_raw(logic [LaW-1:0] line);
    mem_lat_min = 60;
    mem_lat_max = 60;
    want_write(line, 1'b1, 1'b0, 1'b0);
    want_write(line, 1'b1, 1'b1, 1'b0);
    rd_wants.push_back(line);
    wait_idle();
    if (!(aw_cycle[line] > 0 && ar_cycle[line] > b_cycle[line])) begin
      fail($sformatf(
           "read of line %h issued at %0d before bresp at %0d", line, ar_cycle[line], b_cycle[line]
           ));
    end
  endtask

  // captured data handed over as a write, then the same tracker's deferred read of the line
  task automatic directed_capture(logic [LaW-1:0] line, bit write);
    longint start;
    start = cycle;
    mem_lat_min = 60;
    mem_lat_max = 60;
    want_write(line, write, 1'b0, 1'b1);
    wait_idle();
    if (!(ar_cycle.exists(line) && ar_cycle[line] > start)) begin
      fail($sformatf("deferred read of line %h not issued", line));
    end
    if (write && !(ar_cycle[line] > b_cycle[line])) begin
      fail($sformatf(
           "deferred read of line %h issued at %0d before bresp at %0d",
           line,
           ar_cycle[line],
           b_cycle[line]
           ));
    end
  endtask

  initial begin
    int writes_target;
    int reads_target;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    raw_only = $test$plusargs("raw_only");
    name = raw_only ? "mem_raw" : "mem_wr";
    $display("%s seed %0d", name, seed);
    void'($urandom(seed));
    foreach (pool[i]) begin
      pool[i] = {$urandom, $urandom};
    end
    cycle = 0;
    defer_pct = 100;
    rd_defer_pct = 0;
    defer_taken = 0;
    defer_after_write = 0;
    take_pct = 100;
    fill_pct = 100;
    hand_pct = 100;
    ready_pct = 100;
    mem_ready_pct = 100;
    mem_lat_min = 10;
    mem_lat_max = 10;
    rst_n = 1'b0;
    dir_mem_rd_valid_d6 = 1'b0;
    dir_mem_rd_d6 = '0;
    dir_mem_wdb_take_d6 = 1'b0;
    rsp_mem_wdb_valid = 1'b0;
    rsp_mem_wdb_fill = '0;
    trk_mem_wr_valid = 1'b0;
    trk_mem_wr_req = '0;
    out_mem_dat_ready = 1'b1;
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

    // directed hazards
    directed_raw(pool[0]);
    directed_raw(pool[1]);
    mem_ready_pct = 50;
    directed_raw(pool[2]);
    defer_pct = 100;
    directed_capture(pool[3], 1'b1);
    directed_capture(pool[4], 1'b0);
    mem_ready_pct = 100;
    directed_capture(pool[3], 1'b1);
    rd_defer_pct = 100;
    directed_raw(pool[5]);
    rd_defer_pct  = 0;
    mem_ready_pct = 50;
    if (rd_hazards == 0 || wr_hazards == 0) begin
      fail($sformatf("hazards not exercised: %0d reads, %0d writes held", rd_hazards, wr_hazards));
    end
    $display("directed read-after-write: %0d reads and %0d writes held", rd_hazards, wr_hazards);

    // random writes, discards and reads over a small line pool
    if (!raw_only) begin
      take_pct = 70;
      fill_pct = 60;
      hand_pct = 50;
      ready_pct = 60;
      mem_ready_pct = 60;
      mem_lat_min = 1;
      mem_lat_max = 80;
      defer_pct = 60;
      rd_defer_pct = 40;
      writes_target = 3000;
      reads_target = 1500;
      while (writes_target > 0 || reads_target > 0) begin
        @(posedge clk);
        if (writes_target > 0 && wr_wants.size() < 8 && ($urandom % 100) < 40) begin
          want_write(pool[$urandom%PoolLines], ($urandom % 100) < 85, ($urandom % 100) < 30,
                     ($urandom % 100) < 20);
          writes_target--;
        end
        if (reads_target > 0 && rd_wants.size() < 4 && ($urandom % 100) < 25) begin
          rd_wants.push_back(pool[$urandom%PoolLines]);
          reads_target--;
        end
      end
      wait_idle();
      $display("random: %0d writes, %0d discards, %0d reads, %0d reads and %0d writes held",
               writes_handed, discards_handed, reads_done, rd_hazards, wr_hazards);
      $display("%0d deferred reads, %0d of them after the tracker's own write or discard",
               defer_taken, defer_after_write);
      if (defer_taken < 500 || defer_after_write < 300) begin
        fail("too few deferred reads");
      end
    end

    // final memory image
    foreach (pool[i]) begin
      if (u_mem.peek(pool[i]) != ref_of(pool[i])) begin
        fail($sformatf("memory line %h differs from the write order", pool[i]));
      end
    end
    // slots taken ahead of need are the only ones still held
    foreach (spare_slots[i]) begin
      slot_busy[spare_slots[i]] = 1'b0;
    end
    foreach (slot_busy[i]) begin
      if (slot_busy[i]) begin
        fail($sformatf("slot %0d never released", i));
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
