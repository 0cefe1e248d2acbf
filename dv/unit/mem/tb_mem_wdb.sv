module tb_mem_wdb;
  import lhn_pkg::*;

  `include "unit/mem/mem_if_harness.svh"

  localparam int unsigned Reserve = 4;
  localparam int unsigned Shared = NumWdb - NumClasses * Reserve;
  localparam longint WatchdogCycles = 100000;

  string                    name = "mem_wdb";
  int unsigned              seed;

  // beats seen at the atomic and i/o ports
  logic        [ LineW-1:0] amo_line;
  bit          [       1:0] amo_beats;
  logic        [  TrkW-1:0] amo_trk;
  logic        [ LineW-1:0] io_line;
  bit          [       1:0] io_beats;
  logic        [IoTagW-1:0] io_tag;
  logic        [      63:0] last_wstrb;
  int                       wstrb_beats;

  task automatic fail(string reason);
    $display("RESULT %s FAIL %s", name, reason);
    $fatal(1, reason);
  endtask

  function automatic logic [LineW-1:0] random_line();
    logic [LineW-1:0] line;
    for (int i = 0; i < LineW / 32; i++) begin
      line[i*32+:32] = $urandom;
    end
    return line;
  endfunction

  always @(posedge clk) begin
    if (rst_n && mem_amo_rdat_valid) begin
      amo_line[mem_amo_rdat_beat*BeatW+:BeatW] = mem_amo_rdat_data;
      amo_beats[mem_amo_rdat_beat] = 1'b1;
      amo_trk = mem_amo_rdat_trk;
    end
    if (rst_n && mem_io_rdat_valid) begin
      io_line[mem_io_rdat.beat*BeatW+:BeatW] = mem_io_rdat.data;
      io_beats[mem_io_rdat.beat] = 1'b1;
      io_tag = mem_io_rdat.tag;
    end
    if (rst_n && hn_mem_wvalid && mem_hn_wready) begin
      last_wstrb[hn_mem_wlast*32+:32] = hn_mem_wstrb;
      wstrb_beats++;
    end
  end

  // take the pipeline offer for a class, one take per two cycles as the pipeline does
  task automatic dir_take(cls_e cls, output logic [WdbW-1:0] slot, output bit ok);
    ok = 1'b0;
    for (int tries = 0; tries < 8 && !ok; tries++) begin
      @(negedge clk);
      if (mem_dir_wdb_avail[cls]) begin
        slot = mem_dir_wdb_slot;
        ok   = 1'b1;
        @(negedge clk);
        dir_mem_wdb_take_d6 = 1'b1;
        dir_mem_wdb_take_cls_d6 = cls;
        @(negedge clk);
        dir_mem_wdb_take_d6 = 1'b0;
      end
    end
  endtask

  task automatic io_take(output logic [WdbW-1:0] slot, output bit ok);
    ok = 1'b0;
    for (int tries = 0; tries < 8 && !ok; tries++) begin
      @(negedge clk);
      if (mem_io_wdb_avail) begin
        slot = mem_io_wdb_slot;
        ok = 1'b1;
        io_mem_wdb_take = 1'b1;
        @(negedge clk);
        io_mem_wdb_take = 1'b0;
      end
    end
  endtask

  task automatic mesh_fill(logic [WdbW-1:0] slot, logic beat, logic [BeatStrbW-1:0] strb,
                           logic [BeatW-1:0] data);
    @(negedge clk);
    rsp_mem_wdb_valid = 1'b1;
    rsp_mem_wdb_fill  = '{slot: slot, beat: beat, strb: strb, data: data};
    @(negedge clk);
    rsp_mem_wdb_valid = 1'b0;
  endtask

  task automatic io_fill(logic [WdbW-1:0] slot, logic beat, logic [BeatStrbW-1:0] strb,
                         logic [BeatW-1:0] data);
    @(negedge clk);
    io_mem_wdb_fill_valid = 1'b1;
    io_mem_wdb_fill = '{slot: slot, beat: beat, strb: strb, data: data};
    @(posedge clk);
    while (!mem_io_wdb_fill_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    io_mem_wdb_fill_valid = 1'b0;
  endtask

  task automatic amo_fill(logic [WdbW-1:0] slot, logic beat, logic [BeatStrbW-1:0] strb,
                          logic [BeatW-1:0] data);
    @(negedge clk);
    amo_mem_wdb_fill_valid = 1'b1;
    amo_mem_wdb_fill = '{slot: slot, beat: beat, strb: strb, data: data};
    @(negedge clk);
    amo_mem_wdb_fill_valid = 1'b0;
  endtask

  task automatic write_line(logic [WdbW-1:0] slot, logic [LaW-1:0] line);
    int start;
    start = wstrb_beats;
    @(negedge clk);
    trk_mem_wr_valid = 1'b1;
    trk_mem_wr_req   = '{slot: slot, line: line, write: 1'b1};
    @(negedge clk);
    trk_mem_wr_valid = 1'b0;
    while (wstrb_beats < start + 2) begin
      @(posedge clk);
    end
    repeat (40) @(posedge clk);
  endtask

  task automatic fetch(logic [WdbW-1:0] slot, rd_dest_e dest, logic [TrkW-1:0] trk,
                       logic [IoTagW-1:0] tag, bit release_slot);
    amo_beats = 2'b00;
    io_beats  = 2'b00;
    @(negedge clk);
    trk_mem_fetch_valid = 1'b1;
    trk_mem_fetch = '{
        slot: slot,
        trk: trk,
        dest: dest,
        io_tag: tag,
        release_slot: release_slot
    };
    @(posedge clk);
    while (!mem_trk_fetch_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    trk_mem_fetch_valid = 1'b0;
    repeat (6) @(posedge clk);
  endtask

  // expected line: mesh bytes where no host byte, host bytes where strobed
  function automatic logic [LineW-1:0] merge(logic [LineW-1:0] base, logic [LineW-1:0] mesh,
                                             logic [63:0] mesh_strb, logic [LineW-1:0] host,
                                             logic [63:0] host_strb);
    logic [LineW-1:0] line;
    line = base;
    for (int b = 0; b < 64; b++) begin
      if (mesh_strb[b]) begin
        line[b*8+:8] = mesh[b*8+:8];
      end
      if (host_strb[b]) begin
        line[b*8+:8] = host[b*8+:8];
      end
    end
    return line;
  endfunction

  // an i/o partial write and an owner's line in one slot, in either order
  task automatic merge_case(bit io_first, logic [LaW-1:0] line);
    logic [ WdbW-1:0] slot;
    bit               ok;
    logic [LineW-1:0] mesh;
    logic [LineW-1:0] host;
    logic [     63:0] host_strb;
    logic [LineW-1:0] expect_line;
    mesh = random_line();
    host = random_line();
    host_strb = {$urandom, $urandom};
    io_take(slot, ok);
    if (!ok) begin
      fail("no i/o line offered");
    end
    if (io_first) begin
      io_fill(slot, 1'b0, host_strb[31:0], host[255:0]);
      io_fill(slot, 1'b1, host_strb[63:32], host[511:256]);
    end
    mesh_fill(slot, 1'b0, '1, mesh[255:0]);
    mesh_fill(slot, 1'b1, '1, mesh[511:256]);
    if (!io_first) begin
      io_fill(slot, 1'b1, host_strb[63:32], host[511:256]);
      io_fill(slot, 1'b0, host_strb[31:0], host[255:0]);
    end
    expect_line = merge(u_mem.peek(line), mesh, '1, host, host_strb);
    write_line(slot, line);
    if (u_mem.peek(line) != expect_line) begin
      fail($sformatf("merge with i/o %s differs", io_first ? "first" : "last"));
    end
    if (last_wstrb != '1) begin
      fail("merged line not written whole");
    end
  endtask

  initial begin
    logic [ WdbW-1:0] slot;
    logic [ WdbW-1:0] held        [$];
    bit               ok;
    int               io_count;
    int               core_count;
    int               evict_count;
    logic [  LaW-1:0] line;
    logic [LineW-1:0] prior;
    logic [LineW-1:0] mesh;
    logic [LineW-1:0] second;
    logic [LineW-1:0] host;
    logic [     63:0] strb;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("%s seed %0d", name, seed);
    void'($urandom(seed));
    cycle = 0;
    mem_ready_pct = 100;
    mem_lat_min = 10;
    mem_lat_max = 10;
    rst_n = 1'b0;
    dir_mem_rd_valid_d6 = 1'b0;
    dir_mem_rd_d6 = '0;
    dir_mem_wdb_take_d6 = 1'b0;
    dir_mem_wdb_take_cls_d6 = CLS_CORE;
    rsp_mem_wdb_valid = 1'b0;
    rsp_mem_wdb_fill = '0;
    trk_mem_wr_valid = 1'b0;
    trk_mem_wr_req = '0;
    trk_mem_rd_valid = 1'b0;
    trk_mem_rd = '0;
    out_mem_dat_ready = 1'b1;
    io_mem_wdb_take = 1'b0;
    io_mem_wdb_fill_valid = 1'b0;
    io_mem_wdb_fill = '0;
    amo_mem_wdb_fill_valid = 1'b0;
    amo_mem_wdb_fill = '0;
    trk_mem_fetch_valid = 1'b0;
    trk_mem_fetch = '0;
    wstrb_beats = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // merge rule in both orders
    for (int i = 0; i < 6; i++) begin
      merge_case(i % 2, LaW'(42'h100 + i));
    end
    $display("i/o partial writes merged with owner data in both orders");

    // partial i/o write alone: wstrb from the mask, other bytes kept in memory
    line  = LaW'(42'h200);
    prior = u_mem.peek(line);
    host  = random_line();
    strb  = {$urandom, $urandom};
    io_take(slot, ok);
    io_fill(slot, 1'b0, strb[31:0], host[255:0]);
    io_fill(slot, 1'b1, strb[63:32], host[511:256]);
    write_line(slot, line);
    if (last_wstrb != strb) begin
      fail($sformatf("wstrb %h for written bytes %h", last_wstrb, strb));
    end
    if (u_mem.peek(line) != merge(prior, '0, '0, host, strb)) begin
      fail("partial write changed unwritten bytes");
    end

    // mesh data fills only bytes not yet written
    line   = LaW'(42'h201);
    mesh   = random_line();
    second = random_line();
    strb   = {$urandom, $urandom};
    dir_take(CLS_EVICT, slot, ok);
    mesh_fill(slot, 1'b0, strb[31:0], mesh[255:0]);
    mesh_fill(slot, 1'b1, strb[63:32], mesh[511:256]);
    mesh_fill(slot, 1'b0, '1, second[255:0]);
    mesh_fill(slot, 1'b1, '1, second[511:256]);
    write_line(slot, line);
    if (u_mem.peek(line) != merge(second, mesh, strb, '0, '0)) begin
      fail("later mesh data overwrote written bytes");
    end

    // atomic bytes replace the owner's and the i/o fill waits for them
    line = LaW'(42'h202);
    mesh = random_line();
    host = random_line();
    dir_take(CLS_CORE, slot, ok);
    mesh_fill(slot, 1'b0, '1, mesh[255:0]);
    mesh_fill(slot, 1'b1, '1, mesh[511:256]);
    @(negedge clk);
    amo_mem_wdb_fill_valid = 1'b1;
    amo_mem_wdb_fill = '{slot: slot, beat: 1'b1, strb: 32'h0000_ff00, data: host[511:256]};
    io_mem_wdb_fill_valid = 1'b1;
    io_mem_wdb_fill = '{slot: slot, beat: 1'b0, strb: '0, data: '0};
    #0.5;
    if (mem_io_wdb_fill_ready) begin
      fail("i/o fill taken beside an atomic fill");
    end
    @(negedge clk);
    amo_mem_wdb_fill_valid = 1'b0;
    io_mem_wdb_fill_valid  = 1'b0;
    write_line(slot, line);
    if (u_mem.peek(line) != merge(mesh, '0, '0, host, {32'h0000_ff00, 32'h0})) begin
      fail("atomic bytes not applied over the owner's line");
    end

    // fetch to the atomic unit, keeping the line, then to the bridge, releasing it
    mesh = random_line();
    host = random_line();
    dir_take(CLS_CORE, slot, ok);
    mesh_fill(slot, 1'b0, '1, mesh[255:0]);
    mesh_fill(slot, 1'b1, '1, mesh[511:256]);
    amo_fill(slot, 1'b0, 32'h0000_000f, host[255:0]);
    fetch(slot, RD_DEST_AMO, TrkW'(77), '0, 1'b0);
    if (amo_beats != 2'b11 || amo_trk != TrkW'(77) || amo_line != merge(
            mesh, '0, '0, host, 64'hf
        )) begin
      fail("fetch to the atomic unit");
    end
    if (u_mem_wr_free(slot)) begin
      fail("fetched line freed without release");
    end
    fetch(slot, RD_DEST_IO, '0, IoTagW'(9), 1'b1);
    if (io_beats != 2'b11 || io_tag != IoTagW'(9) || io_line != merge(
            mesh, '0, '0, host, 64'hf
        )) begin
      fail("fetch to the bridge");
    end
    if (!u_mem_wr_free(slot)) begin
      fail("fetched line not released");
    end
    $display("merge, wstrb, atomic fill and fetches checked");

    // shares: the pipeline fills its classes, the bridge keeps its reserve
    core_count = 0;
    do begin
      dir_take(CLS_CORE, slot, ok);
      if (ok) begin
        held.push_back(slot);
        core_count++;
      end
    end while (ok);
    io_count = 0;
    do begin
      io_take(slot, ok);
      if (ok) begin
        held.push_back(slot);
        io_count++;
      end
    end while (ok);
    $display("shares: core took %0d, then i/o took %0d", core_count, io_count);
    if (core_count < Reserve + Shared - 1 || core_count > Reserve + Shared || io_count < Reserve) begin
      fail("core class crossed into the i/o reserve");
    end
    // the eviction class takes what is left, down to the line the bridge's offer keeps
    evict_count = 0;
    do begin
      dir_take(CLS_EVICT, slot, ok);
      if (ok) begin
        held.push_back(slot);
        evict_count++;
      end
    end while (ok);
    $display("shares: eviction took %0d", evict_count);
    if (evict_count < Reserve) begin
      fail($sformatf("eviction class took %0d lines of its reserve of %0d", evict_count, Reserve));
    end

    // one i/o line handed back, so the bridge takes the line its offer kept
    @(negedge clk);
    trk_mem_wr_valid = 1'b1;
    trk_mem_wr_req   = '{slot: held[core_count], line: '0, write: 1'b0};
    @(negedge clk);
    trk_mem_wr_valid = 1'b0;
    held.delete(core_count);
    io_take(slot, ok);
    if (!ok) begin
      fail("i/o line not offered after a release");
    end
    held.push_back(slot);
    foreach (held[i]) begin
      for (int j = 0; j < i; j++) begin
        if (held[j] == held[i]) begin
          fail($sformatf("line %0d handed out twice", held[i]));
        end
      end
    end
    foreach (held[i]) begin
      @(negedge clk);
      trk_mem_wr_valid = 1'b1;
      trk_mem_wr_req   = '{slot: held[i], line: '0, write: 1'b0};
    end
    @(negedge clk);
    trk_mem_wr_valid = 1'b0;
    held.delete();

    // the bridge alone reaches its reserve and the shared lines, and the core reserve stays
    io_count = 0;
    do begin
      io_take(slot, ok);
      if (ok) begin
        held.push_back(slot);
        io_count++;
      end
    end while (ok);
    dir_take(CLS_CORE, slot, ok);
    $display("shares: i/o alone took %0d", io_count);
    if (io_count < Reserve + Shared - 1 || io_count > Reserve + Shared || !ok) begin
      fail("i/o share or core reserve wrong");
    end

    if (u_mem.errors != 0) begin
      fail("memory model errors");
    end
    $display("RESULT %s PASS", name);
    $finish;
  end

  function automatic bit u_mem_wr_free(logic [WdbW-1:0] slot);
    return u_dut.u_mem_wr.u_alloc.free_q[slot];
  endfunction

  initial begin
    #1;
    while (cycle < WatchdogCycles) begin
      @(posedge clk);
    end
    fail("watchdog");
  end

endmodule
