// I/O order across IDs, response limits, refused bursts and I/O quotas, selected by +test=<name>

// port limits of the interface specification
localparam int unsigned IoWriteLimit = 16;
localparam int unsigned IoReadLimit = 8;
localparam int unsigned IoStreamLines = 64;

// B and R outputs must hold while they wait for their ready
bit io_hold_check;
logic io_b_waiting;
logic [IoIdW-1:0] io_b_id;
logic [1:0] io_b_resp;
logic io_r_waiting;
logic [IoIdW-1:0] io_r_id;
logic [AxiDataW-1:0] io_r_data;
logic [1:0] io_r_resp;
logic io_r_last;
int unsigned io_aw_taken;
int unsigned io_ar_taken;

always @(posedge clk) begin
  if (!rst_n) begin
    io_b_waiting <= 1'b0;
    io_r_waiting <= 1'b0;
  end else begin
    if (io_hold_check && io_b_waiting &&
        (!hn_io_bvalid || hn_io_bid != io_b_id || hn_io_bresp != io_b_resp))
      tb_error("B response changed before it was accepted");
    if (io_hold_check && io_r_waiting &&
        (!hn_io_rvalid || hn_io_rid != io_r_id || hn_io_rdata != io_r_data ||
         hn_io_rresp != io_r_resp || hn_io_rlast != io_r_last))
      tb_error("R beat changed before it was accepted");
    io_b_waiting <= hn_io_bvalid && !io_hn_bready;
    io_b_id <= hn_io_bid;
    io_b_resp <= hn_io_bresp;
    io_r_waiting <= hn_io_rvalid && !io_hn_rready;
    io_r_id <= hn_io_rid;
    io_r_data <= hn_io_rdata;
    io_r_resp <= hn_io_rresp;
    io_r_last <= hn_io_rlast;
    if (io_hn_awvalid && hn_io_awready) io_aw_taken++;
    if (io_hn_arvalid && hn_io_arready) io_ar_taken++;
  end
end

task automatic io_wait_handle(int handle, int limit, string what);
  int n;
  n = 0;
  while (!io.done(handle) && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (!io.done(handle)) tb_error($sformatf("%s: not done after %0d cycles", what, limit));
endtask

// a write and a read stalled at an owner whose snoop is held; other IDs must pass them, the
// same IDs must not
task automatic test_io_pass();
  int stalled_write;
  int stalled_read;
  int same_write;
  int same_read;
  int other_writes[$];
  int other_reads[$];
  line_data_t owned_read;
  start_traffic();
  io_hold_check = 1'b1;
  io.timeout = 20000;

  core[50].store(io_addr(0));
  core[51].store(io_addr(1));
  owned_read = core[51].data_of(io_addr(1));
  io_sharers(2, 1, 3);
  for (int c = 20; c < 26; c++) core_run(c, CMD_READ_SHARED, io_addr(3));
  core[52].store(io_addr(4));
  core[52].store(io_addr(5));
  wait_quiet();

  hold_line(CH_SNP, -1, 50, io_line(0));
  hold_line(CH_SNP, -1, 51, io_line(1));
  stalled_write = io.axi_wr_start(.id(1), .addr(io_addr(0)), .len(1));
  stalled_read = io.axi_rd_start(.id(2), .addr(io_addr(1)), .len(1));
  repeat (100) @(posedge clk);
  same_write = io.axi_wr_start(.id(1), .addr(io_addr(6)), .len(1));
  same_read = io.axi_rd_start(.id(2), .addr(io_addr(7)), .len(1));

  // writes of other IDs to lines in every kind of state, reads of other IDs
  other_writes.push_back(io.axi_wr_start(.id(3), .addr(io_addr(2)), .len(1)));
  other_writes.push_back(io.axi_wr_start(.id(4), .addr(io_addr(3)), .len(3)));
  other_writes.push_back(io.axi_wr_start(.id(5), .addr(io_addr(4, 32)), .len(0),
                                         .byte_mask(64'h0000_ffff_0000_0000)));
  other_writes.push_back(io.axi_wr_start(.id(6), .addr(io_addr(8)), .len(7)));
  other_reads.push_back(io.axi_rd_start(.id(7), .addr(io_addr(5)), .len(1)));
  other_reads.push_back(io.axi_rd_start(.id(8), .addr(io_addr(9)), .len(3)));
  other_reads.push_back(io.axi_rd_start(.id(9), .addr(io_addr(10, 32)), .len(0)));
  foreach (other_writes[i])
    io_wait_handle(other_writes[i], 3000, $sformatf("write %0d of another ID", i));
  foreach (other_reads[i])
    io_wait_handle(other_reads[i], 3000, $sformatf("read %0d of another ID", i));
  expect_invalid(52, io_line(4), "owner of the partial write of ID 5");
  for (int c = 2; c < 5; c++) expect_invalid(c, io_line(2), "sharer of the write of ID 3");
  for (int c = 20; c < 26; c++) expect_invalid(c, io_line(3), "counted sharer of the write of ID 4");
  expect_state(52, ST_M, core[52].state_of(io_addr(5)), "owner read by ID 7");
  expect_io_read(other_reads[0], io_line(5), core[52].data_of(io_addr(5)), "read of ID 7");

  // the stalled bursts and the bursts of their IDs behind them are still open
  if (io.done(stalled_write) || io.done(stalled_read)) tb_error("a stalled burst completed");
  if (io.done(same_write)) tb_error("write of ID 1 passed the stalled write of its ID");
  if (io.done(same_read)) tb_error("read of ID 2 passed the stalled read of its ID");
  expect_state(50, ST_M, core[50].state_of(io_addr(0)), "owner of the stalled write's line");

  release_hold_line(CH_SNP, -1, 50, io_line(0));
  release_hold_line(CH_SNP, -1, 51, io_line(1));
  io.wait_done(stalled_write);
  io.wait_done(stalled_read);
  io.wait_done(same_write);
  io.wait_done(same_read);
  if (io.done_cycle(same_write) < io.done_cycle(stalled_write)) tb_error("BRESP of ID 1 out of order");
  if (io.done_cycle(same_read) < io.done_cycle(stalled_read)) tb_error("reads of ID 2 out of order");
  expect_io_read(stalled_read, io_line(1), owned_read, "stalled read of an M line");
  expect_state(51, ST_M, core[51].state_of(io_addr(1)), "owner after the SnpCopy");
  wait_quiet();
  expect_data(u_mem.read_line(io_line(0)), io_merged(init_line(io_line(0)), stalled_write,
                                                      io_line(0)), "memory of the stalled write");
  finish_test();
endtask

// B held while reads run, then R held while writes run; the held bursts count against the
// port's limits
task automatic test_io_resp_hold();
  int writes[$];
  int reads[$];
  int unsigned taken;
  start_traffic();
  io_hold_check = 1'b1;
  io.timeout = 20000;

  // no B accepted: sixteen write bursts answered and held, the next ones not taken
  io.bready_bp_pct = 100;
  taken = io_aw_taken;
  for (int i = 0; i < int'(IoWriteLimit) + 4; i++)
    writes.push_back(io.axi_wr_start(.id(i % 16), .addr(io_addr(i)), .len(1)));
  repeat (3000) @(posedge clk);
  if (io_aw_taken - taken != IoWriteLimit)
    tb_error($sformatf("%0d write bursts taken with every B held, expected %0d",
                       io_aw_taken - taken, IoWriteLimit));
  if (!hn_io_bvalid) tb_error("no B response offered while BREADY is low");

  // reads go on meanwhile
  for (int i = 0; i < 12; i++) reads.push_back(io.axi_rd_start(.id(i % 4), .addr(io_addr(32 + i)), .len(1)));
  foreach (reads[i]) io_wait_handle(reads[i], 3000, $sformatf("read %0d while B is held", i));
  foreach (writes[i]) if (io.done(writes[i])) tb_error($sformatf("write %0d done with B held", i));
  io.bready_bp_pct = 0;
  foreach (writes[i]) io.wait_done(writes[i]);
  wait_quiet();
  foreach (writes[i])
    expect_data(u_mem.read_line(io_line(i)), io_merged(init_line(io_line(i)), writes[i], io_line(i)),
                $sformatf("memory after write %0d", i));

  // no R accepted: eight read bursts taken, and writes go on
  io.rready_bp_pct = 100;
  reads.delete();
  writes.delete();
  taken = io_ar_taken;
  for (int i = 0; i < int'(IoReadLimit) + 4; i++)
    reads.push_back(io.axi_rd_start(.id(i % 16), .addr(io_addr(i)), .len(3)));
  repeat (3000) @(posedge clk);
  if (io_ar_taken - taken != IoReadLimit)
    tb_error($sformatf("%0d read bursts taken with every R beat held, expected %0d",
                       io_ar_taken - taken, IoReadLimit));
  if (!hn_io_rvalid) tb_error("no R beat offered while RREADY is low");
  for (int i = 0; i < 12; i++)
    writes.push_back(io.axi_wr_start(.id(i % 4), .addr(io_addr(40 + i)), .len(1)));
  foreach (writes[i]) io_wait_handle(writes[i], 3000, $sformatf("write %0d while R is held", i));
  foreach (reads[i]) if (io.done(reads[i])) tb_error($sformatf("read %0d done with R held", i));
  io.rready_bp_pct = 0;
  foreach (reads[i]) io.wait_done(reads[i]);
  for (int i = 0; i < int'(IoReadLimit) + 4; i++)
    for (int k = 0; k < 2; k++)
      expect_io_read(reads[i], io_line(i) + line_t'(k), lhn_tb_chk_pkg::latest_value(io_line(i) + line_t'(k)),
                     $sformatf("read %0d after R was held, line %0d", i, k));
  finish_test();
endtask

// every kind of refused burst, on lines held in several states, changes nothing at all
typedef struct {
  logic [63:0] offset;
  int          len;
  int          size;
  logic [1:0]  burst;
  string       what;
} io_bad_t;

task automatic test_io_refused();
  io_bad_t bad[$];
  line_t lines[$];
  line_data_t memory[$];
  string entries[$];
  int states[NumCores][$];
  int handles[$];
  int served[$];
  int snoops;
  logic [63:0] addr;
  start_traffic();
  io_hold_check = 1'b1;

  // line 0 dirty at core 5, line 1 owned in O by core 6 with counted sharers, line 2 shared by
  // six counted sharers, line 3 by three pointers, line 4 unknown and dirty at core 9
  core[5].store(io_addr(0));
  core[6].store(io_addr(1));
  for (int c = 20; c < 26; c++) core_run(c, CMD_READ_SHARED, io_addr(1));
  io_sharers(2, 30, 6);
  io_sharers(3, 40, 3);
  core[9].store(io_addr(4));
  wait_quiet();
  dir_set_unknown(io_line(4));

  bad.push_back('{0, 1, 5, 2'b00, "FIXED"});
  bad.push_back('{0, 1, 5, 2'b10, "WRAP"});
  bad.push_back('{0, 1, 5, 2'b11, "reserved burst type"});
  bad.push_back('{0, 7, 0, 2'b01, "byte beats"});
  bad.push_back('{0, 3, 1, 2'b01, "halfword beats"});
  bad.push_back('{0, 3, 2, 2'b01, "word beats"});
  bad.push_back('{0, 1, 4, 2'b01, "16-byte beats"});
  bad.push_back('{0, 1, 6, 2'b01, "64-byte beats, wider than the bus"});
  bad.push_back('{0, 0, 7, 2'b01, "128-byte beats, wider than the bus"});
  bad.push_back('{1, 0, 5, 2'b01, "address off by one"});
  bad.push_back('{31, 1, 5, 2'b01, "address off by 31"});
  bad.push_back('{16, 1, 5, 2'b01, "address off by 16"});
  bad.push_back('{0, 8, 5, 2'b01, "nine beats"});
  bad.push_back('{0, 15, 5, 2'b01, "sixteen beats"});
  bad.push_back('{0, 255, 5, 2'b01, "256 beats"});
  bad.push_back('{64'hfe0, 1, 5, 2'b01, "4 KiB crossing by one beat"});
  bad.push_back('{64'hf40, 7, 5, 2'b01, "4 KiB crossing by three beats"});

  for (int i = 0; i < 5; i++) begin
    lines.push_back(io_line(i));
    lines.push_back(io_line(i) + 1);
  end
  for (int i = 0; i < 5; i++) lines.push_back(io_line(0) + line_t'(61) + line_t'(i));
  foreach (lines[i]) begin
    memory.push_back(u_mem.read_line(lines[i]));
    entries.push_back(u_ref.model.entry_show(lines[i]));
    for (int c = 0; c < NumCores; c++) states[c].push_back(int'(core_h[c].state_now(lines[i])));
  end
  snoops = snoops_sent();

  // each kind, as a write and a read, on each prepared line, with served bursts of the same
  // IDs on other lines between them so that every refused burst keeps its place in its ID
  foreach (bad[k])
  for (int i = 0; i < 5; i++) begin
    addr = io_addr(i) + bad[k].offset;
    if (bad[k].offset >= 64'hf00 && i != 0) continue;
    handles.push_back(io.axi_wr_start(.id(k % 16), .addr(addr), .len(bad[k].len),
                                      .size(bad[k].size), .burst(bad[k].burst),
                                      .expect_resp(IoSlvErr)));
    handles.push_back(io.axi_rd_start(.id(k % 16), .addr(addr), .len(bad[k].len),
                                      .size(bad[k].size), .burst(bad[k].burst),
                                      .expect_resp(IoSlvErr)));
    if (i == 2) begin
      served.push_back(io.axi_wr_start(.id(k % 16), .addr(io_addr(8 + k)), .len(1)));
      served.push_back(io.axi_rd_start(.id(k % 16), .addr(io_addr(32 + k)), .len(1)));
    end
  end
  io_wait_idle(60000);
  foreach (handles[i])
  if (io.resp_of(handles[i]) != IoSlvErr)
    tb_error($sformatf("refused burst %0d answered %0d", i, io.resp_of(handles[i])));
  foreach (served[i])
  if (io.resp_of(served[i]) != 2'b00) tb_error($sformatf("served burst %0d answered %0d", i, io.resp_of(served[i])));
  wait_quiet();

  // the served bursts snoop nobody, because no core holds their lines
  if (snoops_sent() != snoops) tb_error("a refused burst sent a snoop");
  foreach (lines[i]) begin
    expect_data(u_mem.read_line(lines[i]), memory[i], $sformatf("memory of line %h", lines[i]));
    if (u_ref.model.entry_show(lines[i]) != entries[i])
      tb_error($sformatf("entry of line %h is %s, was %s", lines[i],
                         u_ref.model.entry_show(lines[i]), entries[i]));
    for (int c = 0; c < NumCores; c++)
    if (int'(core_h[c].state_now(lines[i])) != states[c][i])
      tb_error($sformatf("core %0d changed state on line %h", c, lines[i]));
  end
  if (dir_mode_of(io_line(4)) != MODE_UNKNOWN) tb_error("the unknown entry changed mode");
  expect_data(core[5].data_of(io_addr(0)), lhn_tb_chk_pkg::latest_value(io_line(0)), "owner data");
  $display("io refused: %0d refused bursts, %0d served, %0d SLVERR responses", handles.size(),
           served.size(), io.slverr_seen);
  finish_test();
endtask

// I/O trackers: the reserve when the core class may take the whole pool, then the I/O quota
// lowered and raised while I/O line operations hold trackers
task automatic io_usage(output int core_used, output int io_used, output int evict_used);
  logic [ApbDataW-1:0] usage;
  read_reg(TRK_USAGE, usage);
  core_used = int'(usage[7:0]);
  io_used = int'(usage[15:8]);
  evict_used = int'(usage[23:16]);
endtask

task automatic test_io_quota_live();
  int core_used;
  int io_used;
  int evict_used;
  int io_most;
  int handles[$];
  bit io_seen;
  bit below;
  line_data_t owned[$];
  start_traffic();
  io.timeout = 20000;

  // the core quota covers the pool, the other classes keep their reserves
  write_reg(TRK_QUOTA, {22'd0, CORE_CLASS, 8'(NumTrk)}, "core quota raised to the pool");
  u_mem.latency_min = 700;
  u_mem.latency_max = 700;
  for (int k = 0; k < 2; k++)
  for (int c = 0; c < NumCores; c++) core_steps::rd_shared_nb(c, io_addr(64 + 2 * c + k));
  repeat (30) @(posedge clk);
  for (int i = 0; i < 8; i++) handles.push_back(io.axi_rd_start(.id(i), .addr(io_addr(200 + i)), .len(1)));
  io_seen = 1'b0;
  for (int n = 0; n < 300; n++) begin
    io_usage(core_used, io_used, evict_used);
    if (core_used + (io_used > int'(ReserveIo) ? io_used : int'(ReserveIo)) +
        (evict_used > int'(ReserveEvict) ? evict_used : int'(ReserveEvict)) > int'(NumTrk))
      tb_error($sformatf("core class holds %0d trackers, the I/O and eviction reserves are not kept free (I/O %0d, eviction %0d)",
                         core_used, io_used, evict_used));
    if (io_used > 0 && core_used >= int'(QuotaCoreDefault)) io_seen = 1'b1;
  end
  if (!io_seen) tb_error("no I/O tracker taken while the core class held the pool");
  foreach (handles[i]) io.wait_done(handles[i]);
  wait_quiet();
  write_reg(TRK_QUOTA, {22'd0, CORE_CLASS, 8'(QuotaCoreDefault)}, "core quota restored");

  // reads that wait long for memory fill the I/O quota, which is then lowered
  u_mem.latency_min = 600;
  u_mem.latency_max = 600;
  handles.delete();
  for (int i = 0; i < int'(IoReadLimit); i++)
    handles.push_back(io.axi_rd_start(.id(i), .addr(io_addr(300 + i)), .len(3)));
  io_most = 0;
  for (int n = 0; n < 200 && io_most < int'(QuotaIoDefault); n++) begin
    io_usage(core_used, io_used, evict_used);
    if (io_used > io_most) io_most = io_used;
  end
  if (io_most != int'(QuotaIoDefault))
    tb_error($sformatf("I/O reads held %0d trackers, expected the quota of %0d", io_most,
                       QuotaIoDefault));
  write_reg(TRK_QUOTA, {22'd0, IO_CLASS, 8'd4}, "I/O quota lowered to 4");
  io_usage(core_used, io_used, evict_used);
  $display("io quota: %0d I/O trackers right after lowering the quota to 4", io_used);
  if (io_used <= 4) tb_error("I/O trackers fell to the new quota at once, so some were aborted");
  for (int i = 0; i < int'(IoReadLimit); i++)
    handles.push_back(io.axi_rd_start(.id(i), .addr(io_addr(320 + i)), .len(3)));

  // once usage is within the lowered quota it stays there, and the reads still progress
  below = 1'b0;
  io_most = 0;
  for (int n = 0; n < 1500; n++) begin
    io_usage(core_used, io_used, evict_used);
    if (below && io_used > 4) tb_error($sformatf("%0d I/O trackers under quota 4", io_used));
    if (io_used <= 4) below = 1'b1;
    if (below && io_used > io_most) io_most = io_used;
  end
  $display("io quota: at most %0d I/O trackers under quota 4", io_most);
  if (!below) tb_error("I/O usage never fell to the lowered quota");
  if (io_most == 0) tb_error("no I/O tracker in use under quota 4 while reads wait");

  // writes stalled at an owner whose snoops are held, beside the reads, then the quota raised
  for (int i = 0; i < 8; i++) begin
    core[50].store(io_addr(340 + i));
    owned.push_back(core[50].data_of(io_addr(340 + i)));
  end
  hold(CH_SNP, -1, 50);
  for (int i = 0; i < 8; i++)
    handles.push_back(io.axi_wr_start(.id(8 + i), .addr(io_addr(340 + i)), .len(1),
                                      .byte_mask(64'h0000_0000_ffff_ffff)));
  for (int i = 0; i < int'(IoReadLimit); i++)
    handles.push_back(io.axi_rd_start(.id(i), .addr(io_addr(360 + i)), .len(3)));
  repeat (200) @(posedge clk);
  write_reg(TRK_QUOTA, {22'd0, IO_CLASS, 8'd24}, "I/O quota raised to 24");
  io_most = 0;
  for (int n = 0; n < 1500; n++) begin
    io_usage(core_used, io_used, evict_used);
    if (io_used > io_most) io_most = io_used;
  end
  $display("io quota: at most %0d I/O trackers under quota 24", io_most);
  if (io_most > 24) tb_error($sformatf("%0d I/O trackers under quota 24", io_most));
  if (io_most <= int'(QuotaIoDefault))
    tb_error($sformatf("I/O trackers stayed at %0d after the quota rose to 24", io_most));
  release_hold(CH_SNP, -1, 50);
  foreach (handles[i]) io.wait_done(handles[i]);
  u_mem.latency_min = 120;
  u_mem.latency_max = 120;
  wait_quiet(40000);
  write_reg(TRK_QUOTA, {22'd0, IO_CLASS, 8'(QuotaIoDefault)}, "I/O quota restored");
  for (int i = 0; i < 8; i++) begin
    line_data_t merged;
    merged = io_merged(owned[i], handles[2*IoReadLimit+i], io_line(340 + i));
    expect_invalid(50, io_line(340 + i), "owner of a stalled partial write");
    expect_data(u_mem.read_line(io_line(340 + i)), merged,
                $sformatf("memory after stalled write %0d", i));
  end
  finish_test(40000);
endtask

// rate of a stream of full-line writes of one ID, then of the same stream spread over four IDs
task automatic io_stream_pass(int first, int ids, string what);
  int handles[$];
  longint start;
  longint span;
  longint steady;
  start = cyc;
  for (int i = 0; i < IoStreamLines; i++)
    handles.push_back(io.axi_wr_start(.id(8 + i % ids), .addr(io_addr(first + i)), .len(1)));
  foreach (handles[i]) io.wait_done(handles[i]);
  for (int i = ids; i < handles.size(); i++)
  if (io.done_cycle(handles[i]) < io.done_cycle(handles[i-ids]))
    tb_error($sformatf("%s: BRESP of write %0d ahead of the write before it in its ID", what, i));
  span = io.done_cycle(handles[IoStreamLines-1]) - start;
  steady = io.done_cycle(handles[IoStreamLines-1]) - io.done_cycle(handles[0]);
  $display("io stream, %s: %0d full-line writes in %0d cycles, %.3f lines per cycle", what,
           IoStreamLines, span, real'(IoStreamLines) / real'(span));
  $display("io stream, %s: %.3f lines per cycle from the first B to the last", what,
           real'(IoStreamLines - 1) / real'(steady));
  wait_quiet();
  foreach (handles[i])
  expect_data(u_mem.read_line(io_line(first + i)), io_merged(init_line(io_line(first + i)),
                                                            handles[i], io_line(first + i)),
              $sformatf("%s: memory after write %0d", what, i));
endtask

task automatic test_io_stream();
  start_traffic();
  io_stream_pass(400, 1, "one ID");
  io_stream_pass(400 + IoStreamLines, 4, "four IDs");
  finish_test();
endtask

task automatic run_io_order_test();
  case (test_name)
    "io_pass": begin
      claim_test();
      max_cycles = 60000;
      test_io_pass();
    end
    "io_resp_hold": begin
      claim_test();
      max_cycles = 80000;
      test_io_resp_hold();
    end
    "io_refused": begin
      claim_test();
      max_cycles = 200000;
      test_io_refused();
    end
    "io_quota_live": begin
      claim_test();
      max_cycles = 200000;
      test_io_quota_live();
    end
    "io_stream": begin
      claim_test();
      max_cycles = 60000;
      test_io_stream();
    end
    default: ;
  endcase
endtask

initial begin
  @(posedge clk);
  run_io_order_test();
end
