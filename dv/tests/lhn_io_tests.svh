// I/O-coherent AXI4 slave port and the mixed random test, selected by +test=<name>

localparam logic [63:0] IoBase = 64'h8002_0000;
localparam logic [1:0] IoOkay = 2'b00;
localparam logic [1:0] IoSlvErr = 2'b10;

// lines of the I/O tests, one directory set apart
function automatic logic [63:0] io_addr(int index, int offset = 0);
  return IoBase + 64'(index) * 64'h400 + 64'(offset);
endfunction

function automatic line_t io_line(int index);
  return line_of(io_addr(index)[PaW-1:0]);
endfunction

// the line an I/O write leaves, from the value before it and the bytes of the burst
function automatic line_data_t io_merged(line_data_t old_line, int handle, line_t line);
  line_data_t bytes;
  logic [63:0] mask;
  line_data_t data;
  io.burst_line(handle, line, bytes, mask);
  data = old_line;
  for (int k = 0; k < 64; k++) if (mask[k]) data[k*8+:8] = bytes[k*8+:8];
  return data;
endfunction

// the bytes an I/O read returned, against the value expected for them
function automatic void expect_io_read(int handle, line_t line, line_data_t expected, string what);
  line_data_t bytes;
  logic [63:0] mask;
  io.burst_line(handle, line, bytes, mask);
  if (mask == 0) begin
    tb_error($sformatf("%s: I/O read returned no byte of line %h", what, line));
    return;
  end
  for (int k = 0; k < 64; k++)
  if (mask[k] && bytes[k*8+:8] !== expected[k*8+:8]) begin
    tb_error($sformatf("%s: I/O read byte %0d of line %h is %h, expected %h", what, k, line,
                       bytes[k*8+:8], expected[k*8+:8]));
    return;
  end
endfunction

task automatic io_wait_idle(int limit = 20000);
  int n;
  n = 0;
  while (!io.is_idle() && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (!io.is_idle()) tb_error($sformatf("%0d I/O bursts still open", io.outstanding()));
endtask

// every line that no core holds dirty must be in memory as the checker last saw it
function automatic void expect_lines_latest(line_t base, int lines, string what);
  line_t line;
  int bad;
  bad = 0;
  for (int i = 0; i < lines; i++) begin
    line = base + line_t'(i);
    if ((lhn_tb_chk_pkg::mask_of(lhn_tb_chk_pkg::hold_m, line) |
         lhn_tb_chk_pkg::mask_of(lhn_tb_chk_pkg::hold_o, line)) != 0)
      continue;
    if (u_mem.read_line(line) !== lhn_tb_chk_pkg::latest_value(line)) begin
      if (bad++ < 5)
        tb_error($sformatf("%s: memory of line %h is %h, latest %h", what, line,
                           u_mem.read_line(line) [63:0],
                           lhn_tb_chk_pkg::latest_value(line) [63:0]));
    end
  end
endfunction

// a line held by a given number of sharers and no owner
task automatic io_sharers(int index, int first, int count);
  make_shared(io_addr(index), first, count);
endtask

// two same-ID writes, the second to a line with 40 sharers: the first waits for an owner whose
// snoop is held, so the second invalidates every sharer first but must not become visible
// before the first; then twenty same-ID writes behind one stalled write, so that later writes
// hold write buffer lines while the first waits
task automatic test_io_same_id();
  line_t line_a;
  line_t line_b;
  int first;
  int second;
  int handles[$];
  line_data_t data_a;
  line_data_t data_b;
  int n;
  line_a = io_line(0);
  line_b = io_line(1);
  start_traffic();

  io_sharers(1, 0, 40);
  if (u_ref.model.entry_show(line_b) != "S counted 40")
    tb_error($sformatf("entry of the shared line is %s, expected S counted 40",
                       u_ref.model.entry_show(line_b)));
  core[50].store(io_addr(0));
  data_a = core[50].data_of(io_addr(0));
  data_b = lhn_tb_chk_pkg::latest_value(line_b);

  hold_line(CH_SNP, -1, 50, line_a);
  first = io.axi_wr_start(.id(3), .addr(io_addr(0)), .len(1));
  second = io.axi_wr_start(.id(3), .addr(io_addr(1)), .len(1));
  data_a = io_merged(data_a, first, line_a);
  data_b = io_merged(data_b, second, line_b);

  // the sharers go while the first write still waits
  n = 0;
  while (n < 5000) begin
    bit any;
    any = 1'b0;
    for (int c = 1; c <= 40; c++) if (core_h[c].state_now(line_b) != ST_I) any = 1'b1;
    if (!any) break;
    @(posedge clk);
    n++;
  end
  for (int c = 1; c <= 40; c++) expect_invalid(c, line_b, "sharer of the second write");
  fork
    core[63].rd_shared(io_addr(1));
  join_none
  repeat (500) @(posedge clk);
  if (io.done(first) || io.done(second))
    tb_error("a write completed while the owner of the first line held its snoop");
  if (!core[63].pending(io_addr(1)))
    tb_error("the second write's line was read before the first write was visible");

  release_hold_line(CH_SNP, -1, 50, line_a);
  io.wait_done(first);
  io.wait_done(second);
  if (io.done_cycle(first) > io.done_cycle(second)) tb_error("BRESP of the same ID out of order");
  core[63].wait_line(io_addr(1));
  expect_data(core[63].data_of(io_addr(1)), data_b, "read of the second write's line");
  core[62].rd_shared(io_addr(0));
  expect_data(core[62].data_of(io_addr(0)), data_a, "read of the first write's line after it");
  expect_invalid(50, line_a, "owner of the first write's line");
  core[62].evict(io_addr(0));
  core[63].evict(io_addr(1));
  wait_quiet();

  // twenty writes of one ID behind a write whose owner snoop is held
  core[50].store(io_addr(2));
  hold_line(CH_SNP, -1, 50, io_line(2));
  for (int i = 2; i < 22; i++) handles.push_back(io.axi_wr_start(.id(5), .addr(io_addr(i)), .len(1)));
  repeat (800) @(posedge clk);
  foreach (handles[i])
  if (io.done(handles[i])) tb_error($sformatf("write %0d of ID 5 done before the first", i));
  release_hold_line(CH_SNP, -1, 50, io_line(2));
  foreach (handles[i]) io.wait_done(handles[i]);
  for (int i = 1; i < handles.size(); i++)
  if (io.done_cycle(handles[i]) < io.done_cycle(handles[i-1]))
    tb_error("BRESP of ID 5 out of order");
  wait_quiet();
  foreach (handles[i])
  expect_data(u_mem.read_line(io_line(2 + i)), io_merged(init_line(io_line(2 + i)), handles[i],
                                                         io_line(2 + i)),
              $sformatf("memory after write %0d of ID 5", i));
  finish_test();
endtask

// L6: with the I/O quota raised above the write data buffer, sixteen four-line writes of one ID
// queue behind a first write whose owner's snoop is held
task automatic test_io_quota();
  int handles[$];
  line_t line;
  start_traffic();
  apb.wr(12'h020, {22'd0, 2'd1, 8'd48});
  if (apb.last_error) tb_error("TRK_QUOTA write of I/O quota 48 refused");

  core[50].store(io_addr(0));
  hold_line(CH_SNP, -1, 50, io_line(0));
  for (int i = 0; i < 16; i++)
    handles.push_back(io.axi_wr_start(.id(6), .addr(io_addr(i)), .len(7)));
  repeat (1000) @(posedge clk);
  foreach (handles[i])
  if (io.done(handles[i])) tb_error($sformatf("write %0d of ID 6 done before the first", i));
  release_hold_line(CH_SNP, -1, 50, io_line(0));
  foreach (handles[i]) io.wait_done(handles[i]);
  for (int i = 1; i < handles.size(); i++)
  if (io.done_cycle(handles[i]) < io.done_cycle(handles[i-1])) tb_error("BRESP of ID 6 out of order");
  wait_quiet();
  foreach (handles[i])
  for (int k = 0; k < 4; k++) begin
    line = io_line(i) + line_t'(k);
    expect_data(u_mem.read_line(line), io_merged(init_line(line), handles[i], line),
                $sformatf("memory after write %0d of ID 6, line %0d", i, k));
  end
  finish_test();
endtask

// one write burst on prepared lines; every holder of every line it touches must be gone and
// memory must hold the merge
task automatic io_write_on(int index, int holders[$], logic [63:0] byte_mask, string what,
                           int len = 1, int offset = 0);
  line_t first;
  line_t line;
  int lines;
  line_data_t old_lines[$];
  int handle;
  int read_handle;
  logic [63:0] addr;
  addr = io_addr(index, offset);
  first = line_of(addr[PaW-1:0]);
  lines = int'(line_of(addr[PaW-1:0] + PaW'(32 * len)) - first) + 1;
  for (int i = 0; i < lines; i++) old_lines.push_back(lhn_tb_chk_pkg::latest_value(first + line_t'(i)));
  $display("[%0d] I/O write on %s, entry %s", cyc, what, u_ref.model.entry_show(first));
  handle = io.axi_wr_start(.id(index % 16), .addr(addr), .len(len), .byte_mask(byte_mask));
  io.wait_done(handle);
  foreach (holders[i]) expect_invalid(holders[i], first, what);
  for (int i = 0; i < lines; i++) begin
    line = first + line_t'(i);
    if (lhn_tb_chk_pkg::holders(line) != 0)
      tb_error($sformatf("%s: line %h still held by %h at BRESP", what, line,
                         lhn_tb_chk_pkg::holders(line)));
  end

  // the write is visible once its B response is in, so a read issued now returns it
  read_handle = io.axi_rd_start(.id((index + 1) % 16), .addr(io_addr(index, offset & 32)),
                                .len(len));
  io.wait_done(read_handle);
  for (int i = 0; i < lines; i++)
    expect_io_read(read_handle, first + line_t'(i),
                   io_merged(old_lines[i], handle, first + line_t'(i)),
                   $sformatf("%s, read after BRESP, line %0d of the burst", what, i));
  wait_quiet();
  for (int i = 0; i < lines; i++) begin
    line = first + line_t'(i);
    expect_data(u_mem.read_line(line), io_merged(old_lines[i], handle, line),
                $sformatf("%s, line %0d of the burst", what, i));
    expect_no_entry(line, what);
  end
endtask

task automatic test_io_partial();
  int none[$];
  logic [63:0] mask;
  start_traffic();
  mask = 64'h00ff_0000_f0f0_0001;

  core[5].store(io_addr(0));
  io_write_on(0, '{5}, mask, "partial, dirty owner in M");

  core[5].rd_shared(io_addr(1));
  io_write_on(1, '{5}, mask, "partial, clean owner in E");

  core[5].store(io_addr(2));
  core[6].rd_shared(io_addr(2));
  core[7].rd_shared(io_addr(2));
  io_write_on(2, '{5, 6, 7}, mask, "partial, owner in O with sharers");

  io_write_on(3, none, mask, "partial, no holder");

  io_sharers(4, 1, 3);
  io_write_on(4, '{2, 3, 4}, mask, "partial, DST_S pointers");

  core[5].store(io_addr(5));
  for (int c = 20; c < 26; c++) core_run(c, CMD_READ_SHARED, io_addr(5));
  io_write_on(5, '{5, 20, 21, 22, 23, 24, 25}, mask, "partial, counted with an owner");

  io_sharers(6, 20, 6);
  io_write_on(6, '{21, 22, 23, 24, 25, 26}, mask, "partial, counted without an owner");

  core[5].store(io_addr(7));
  wait_quiet();
  dir_set_unknown(io_line(7));
  io_write_on(7, '{5}, mask, "partial, unknown with a dirty holder");

  core[5].store(io_addr(8));
  io_write_on(8, '{5}, '1, "one lower beat, dirty owner", 0, 0);

  core[5].store(io_addr(9));
  io_write_on(9, '{5}, '1, "one upper beat, dirty owner", 0, 32);

  // a burst across a line boundary makes two partial line operations
  core[5].store(io_addr(11));
  core[6].store(io_addr(11) + 64'h40);
  core[7].rd_shared(io_addr(11) + 64'h40);
  io_write_on(11, '{5, 6, 7}, mask, "two beats across a line boundary, dirty owners", 1, 32);

  core[5].store(io_addr(10));
  io_write_on(10, '{5}, 64'h8000_0000_0000_0000, "one byte, dirty owner");

  core[8].rd_shared(io_addr(0));
  expect_data(core[8].data_of(io_addr(0)), u_mem.read_line(io_line(0)), "read after a partial write");
  core[8].evict(io_addr(0));
  finish_test();
endtask

task automatic test_io_full();
  int none[$];
  start_traffic();

  core[5].store(io_addr(0));
  io_write_on(0, '{5}, '1, "full, dirty owner in M");

  core[5].rd_shared(io_addr(1));
  io_write_on(1, '{5}, '1, "full, clean owner in E");

  core[5].store(io_addr(2));
  core[6].rd_shared(io_addr(2));
  core[7].rd_shared(io_addr(2));
  io_write_on(2, '{5, 6, 7}, '1, "full, owner in O with sharers");

  io_write_on(3, none, '1, "full, no holder");

  io_sharers(4, 1, 3);
  io_write_on(4, '{2, 3, 4}, '1, "full, DST_S pointers");

  core[5].store(io_addr(5));
  for (int c = 20; c < 26; c++) core_run(c, CMD_READ_SHARED, io_addr(5));
  io_write_on(5, '{5, 20, 21, 22, 23, 24, 25}, '1, "full, counted with an owner");

  io_sharers(6, 20, 6);
  io_write_on(6, '{21, 22, 23, 24, 25, 26}, '1, "full, counted without an owner");

  core[5].store(io_addr(7));
  wait_quiet();
  dir_set_unknown(io_line(7));
  io_write_on(7, '{5}, '1, "full, unknown with a dirty holder");

  io_write_on(8, none, '1, "full, two lines", 3, 0);

  core[5].store(io_addr(9));
  core[6].store(io_addr(9) + 64'h40);
  core[7].rd_shared(io_addr(9) + 64'h40);
  core[8].rd_shared(io_addr(9) + 64'h80);
  io_write_on(9, '{5}, '1, "full, four lines with owners and sharers", 7, 0);

  // a write-back racing the full-line write: the owner's WriteBack is held in the mesh
  core[5].store(io_addr(10));
  hold_line(CH_REQ, int'(REQ_WRITEBACK), 5, io_line(10));
  core[5].evict_nb(io_addr(10));
  repeat (20) @(posedge clk);
  fork
    io_write_on(10, '{5}, '1, "full, owner writing back");
    begin
      repeat (200) @(posedge clk);
      release_hold_line(CH_REQ, int'(REQ_WRITEBACK), 5, io_line(10));
    end
  join
  finish_test();
endtask

// one full-line read of a prepared line, which must leave every holder as it was
task automatic io_read_on(int index, int holders[$], line_data_t expected, string what);
  line_t line;
  int handle;
  int states[$];
  line = io_line(index);
  foreach (holders[i]) states.push_back(int'(core_h[holders[i]].state_now(line)));
  $display("[%0d] I/O read on %s, entry %s", cyc, what, u_ref.model.entry_show(line));
  handle = io.axi_rd_start(.id(index % 16), .addr(io_addr(index)), .len(1));
  io.wait_done(handle);
  expect_io_read(handle, line, expected, what);
  foreach (holders[i]) expect_state(holders[i], states[i], core_h[holders[i]].state_now(line), what);
  wait_quiet();
endtask

task automatic test_io_read();
  int none[$];
  int handle;
  line_data_t data;
  start_traffic();

  core[5].store(io_addr(0));
  io_read_on(0, '{5}, core[5].data_of(io_addr(0)), "owner in M");

  core[5].store(io_addr(1));
  core[6].rd_shared(io_addr(1));
  core[7].rd_shared(io_addr(1));
  io_read_on(1, '{5, 6, 7}, core[5].data_of(io_addr(1)), "owner in O with sharers");

  core[5].rd_shared(io_addr(2));
  io_read_on(2, '{5}, core[5].data_of(io_addr(2)), "owner in E");

  io_sharers(3, 1, 3);
  io_read_on(3, '{2, 3, 4}, core[2].data_of(io_addr(3)), "DST_S pointers");

  io_read_on(4, none, init_line(io_line(4)), "no holder");

  core[5].store(io_addr(5));
  for (int c = 20; c < 26; c++) core_run(c, CMD_READ_SHARED, io_addr(5));
  io_read_on(5, '{5, 20, 21, 22, 23, 24, 25}, core[5].data_of(io_addr(5)),
             "counted with an owner in O");

  // an unknown entry is recalled by a full-ack broadcast and heals
  core[5].store(io_addr(6));
  data = core[5].data_of(io_addr(6));
  wait_quiet();
  dir_set_unknown(io_line(6));
  handle = io.axi_rd_start(.id(6), .addr(io_addr(6)), .len(1));
  io.wait_done(handle);
  expect_io_read(handle, io_line(6), data, "unknown with a dirty holder");
  expect_invalid(5, io_line(6), "unknown with a dirty holder");
  wait_quiet();
  expect_data(u_mem.read_line(io_line(6)), data, "memory after the unknown read");
  if (dir_mode_of(io_line(6)) == MODE_UNKNOWN && dir_peek(io_line(6)).found)
    tb_error("the unknown entry did not heal");

  // single beats of a dirty line, and a burst over four lines in different states
  core[5].store(io_addr(7));
  data = core[5].data_of(io_addr(7));
  handle = io.axi_rd_start(.id(7), .addr(io_addr(7, 32)), .len(0));
  io.wait_done(handle);
  expect_io_read(handle, io_line(7), data, "upper beat");
  handle = io.axi_rd_start(.id(7), .addr(io_addr(7)), .len(0));
  io.wait_done(handle);
  expect_io_read(handle, io_line(7), data, "lower beat");
  core[6].store(io_addr(7) + 64'h40);
  core[7].rd_shared(io_addr(7) + 64'h40);
  core[8].rd_shared(io_addr(7) + 64'h80);
  handle = io.axi_rd_start(.id(7), .addr(io_addr(7, 32)), .len(7));
  io.wait_done(handle);
  for (int i = 0; i < 5; i++)
    expect_io_read(handle, io_line(7) + line_t'(i), lhn_tb_chk_pkg::latest_value(io_line(7) + line_t'(i)),
                   $sformatf("line %0d of a burst over five lines", i));
  expect_state(5, ST_M, core[5].state_of(io_addr(7)), "owner after the reads");
  expect_state(6, ST_O, core[6].state_of(io_addr(7) + 64'h40), "owner after the reads");
  expect_state(7, ST_S, core[7].state_of(io_addr(7) + 64'h40), "sharer after the reads");
  expect_state(8, ST_E, core[8].state_of(io_addr(7) + 64'h80), "owner after the reads");

  // several reads of one ID in flight return in order
  for (int i = 0; i < 8; i++) void'(io.axi_rd_start(.id(9), .addr(io_addr(i)), .len(1)));
  io_wait_idle();
  finish_test();
endtask

// refused bursts are answered SLVERR and change nothing
task automatic test_io_bursts();
  line_data_t owned;
  line_data_t memory[$];
  line_t lines[$];
  int snoops;
  int handle;
  logic [63:0] page_end;
  start_traffic();

  page_end = io_addr(0) + 64'hfe0;
  lines = '{io_line(0), io_line(0) + 1, line_of(page_end[PaW-1:0]),
            line_of(page_end[PaW-1:0]) + 1};
  core[5].store(io_addr(0));
  owned = core[5].data_of(io_addr(0));
  wait_quiet();
  foreach (lines[i]) memory.push_back(u_mem.read_line(lines[i]));
  snoops = snoops_sent();

  io.axi_wr(.id(1), .addr(io_addr(0)), .len(1), .burst(2'b00), .expect_resp(IoSlvErr));
  io.axi_wr(.id(1), .addr(io_addr(0)), .len(1), .burst(2'b10), .expect_resp(IoSlvErr));
  io.axi_wr(.id(2), .addr(io_addr(0)), .len(3), .size(4), .expect_resp(IoSlvErr));
  io.axi_wr(.id(2), .addr(io_addr(0, 8)), .len(7), .size(3), .expect_resp(IoSlvErr));
  io.axi_wr(.id(3), .addr(io_addr(0, 8)), .len(0), .expect_resp(IoSlvErr));
  io.axi_wr(.id(3), .addr(io_addr(0)), .len(8), .expect_resp(IoSlvErr));
  io.axi_wr(.id(3), .addr(page_end), .len(1), .expect_resp(IoSlvErr));
  io.axi_rd(.id(1), .addr(io_addr(0)), .len(1), .burst(2'b00), .expect_resp(IoSlvErr));
  io.axi_rd(.id(1), .addr(io_addr(0)), .len(1), .burst(2'b10), .expect_resp(IoSlvErr));
  io.axi_rd(.id(2), .addr(io_addr(0)), .len(1), .size(3), .expect_resp(IoSlvErr));
  io.axi_rd(.id(2), .addr(io_addr(0, 16)), .len(0), .expect_resp(IoSlvErr));
  io.axi_rd(.id(3), .addr(io_addr(0)), .len(9), .expect_resp(IoSlvErr));
  io.axi_rd(.id(3), .addr(page_end), .len(1), .expect_resp(IoSlvErr));
  io_wait_idle();
  wait_quiet();
  if (snoops_sent() != snoops) tb_error("a refused burst sent a snoop");
  expect_state(5, ST_M, core[5].state_of(io_addr(0)), "owner after refused bursts");
  expect_data(core[5].data_of(io_addr(0)), owned, "owner after refused bursts");
  foreach (lines[i])
    expect_data(u_mem.read_line(lines[i]), memory[i], $sformatf("line %0d after refused bursts", i));

  // served bursts of every length, each ID with refused bursts between them, so that every
  // response must keep its place in the order of its ID
  for (int len = 0; len <= 7; len++) begin
    void'(io.axi_wr_start(.id(len % 3), .addr(io_addr(1, 32 * (len % 2))), .len(len),
                          .byte_mask(rand_long())));
    void'(io.axi_wr_start(.id(len % 3), .addr(io_addr(1)), .len(1), .size(4),
                          .expect_resp(IoSlvErr)));
    void'(io.axi_rd_start(.id(len % 3), .addr(io_addr(1, 32 * (len % 2))), .len(len)));
    void'(io.axi_rd_start(.id(len % 3), .addr(io_addr(1, 4)), .len(0), .expect_resp(IoSlvErr)));
    io_wait_idle();
  end
  wait_quiet();
  expect_lines_latest(io_line(1), 6, "after served bursts");
  $display("io bursts: %0d SLVERR responses", io.slverr_seen);
  finish_test();
endtask

// random reads and writes of several IDs with heavy R and B backpressure and gaps in the valids
bit io_traffic_on;

task automatic io_traffic(int bursts, int ids, int lines, int max_open, line_t base);
  bit open_lines[line_t];
  line_t handle_line[int];
  int handle_lines[int];
  int index;
  int span;
  int len;
  int offset;
  int kind;
  int handle;
  int id;
  bit busy;
  logic [1:0] resp;
  logic [63:0] addr;
  io_traffic_on = 1'b1;
  for (int n = 0; n < bursts && io_traffic_on; n++) begin
    while (io.outstanding() >= max_open) @(posedge clk);

    // one open burst per line, so that the reference model can tell line operations apart
    foreach (handle_line[h])
    if (io.done(h)) begin
      for (int i = 0; i < handle_lines[h]; i++) open_lines.delete(handle_line[h] + line_t'(i));
      handle_line.delete(h);
      handle_lines.delete(h);
    end
    kind = rand_range(19);
    offset = 32 * rand_range(1);
    len = kind inside {6, 13} ? rand_range(7, 2) : kind inside {5, 12} ? 0 : 1;
    if (kind inside {5, 12}) offset = 32 * rand_range(1);
    else if (!(kind inside {6, 13})) offset = 0;
    span = (offset + 32 * (len + 1) + 63) / 64;
    index = rand_range(lines - span);
    addr = {base + line_t'(index), 6'(offset)};
    busy = 1'b0;
    for (int i = 0; i < span; i++) if (open_lines.exists(base + line_t'(index + i))) busy = 1'b1;
    if (busy) begin
      @(posedge clk);
      continue;
    end
    id = rand_range(ids - 1);

    // a burst that crosses a 4 KiB page is refused
    resp = int'(addr[11:0]) + 32 * (len + 1) > 4096 ? IoSlvErr : IoOkay;
    case (kind)
      0, 1, 2, 3: handle = io.axi_wr_start(.id(id), .addr(addr), .len(len), .expect_resp(resp));
      4, 5, 6: handle = io.axi_wr_start(.id(id), .addr(addr), .len(len),
                                        .byte_mask(rand_long()), .expect_resp(resp));
      7: handle = io.axi_wr_start(.id(id), .addr(addr), .len(len), .size(3),
                                  .expect_resp(IoSlvErr));
      8: handle = io.axi_rd_start(.id(id), .addr(addr + 64'd8), .len(len),
                                  .expect_resp(IoSlvErr));
      default: handle = io.axi_rd_start(.id(id), .addr(addr), .len(len), .expect_resp(resp));
    endcase
    for (int i = 0; i < span; i++) open_lines[base + line_t'(index + i)] = 1'b1;
    handle_line[handle] = base + line_t'(index);
    handle_lines[handle] = span;
    if (rand_range(3) == 0) @(posedge clk);
  end
endtask

task automatic test_io_backpressure();
  line_t base;
  base = io_line(0);
  stress_setup();
  io.bready_bp_pct = 70;
  io.rready_bp_pct = 70;
  io.valid_gap_pct = 20;
  start_traffic();
  for (int c = 0; c < 8; c++) begin
    core_cfg[c].random_on = 1'b1;
    core_cfg[c].rate_permil = 4;
    core_cfg[c].write_pct = 50;
    core_cfg[c].evict_permil = 4;
    core_cfg[c].capacity = 4;
    core_cfg[c].max_outstanding = 2;
    core_cfg[c].base = base;
    core_cfg[c].lines = 8;
  end
  io_traffic(400, 4, 8, 8, base);
  stop_random();
  io_wait_idle(40000);
  wait_quiet(40000);
  expect_lines_latest(base, 8, "after backpressure traffic");
  $display("io backpressure: %0d writes, %0d reads, %0d read lines checked", io.writes_done,
           io.reads_done, io.reads_checked);
  if (lhn_tb_chk_pkg::gchk_io_writes == 0 || lhn_tb_chk_pkg::gchk_io_reads == 0)
    tb_error("the checker saw no I/O line write or no I/O read");
  finish_test(40000);
endtask

// AMOs from a few cores on random lines, until stopped
bit amo_traffic_on;

task automatic amo_traffic(int first, int count, line_t base, int lines, int refused_pct = 0);
  amo_traffic_on = 1'b1;
  for (int k = 0; k < count; k++) begin
    automatic int c = first + k;
    fork
      begin
        logic [63:0] addr;
        logic [63:0] operand;
        logic [63:0] compare;
        amo_size_e size;
        amo_op_e op;
        while (amo_traffic_on) begin
          repeat (rand_range(300, 50)) @(posedge clk);
          if (!amo_traffic_on || in_reset) break;
          size = amo_size_e'(rand_range(1));
          op = amo_op_e'(rand_range(int'(AMO_CAS)));
          addr = {base + line_t'(rand_range(lines - 1)), 6'd0};
          addr = addr + 64'(size == AMO_SIZE_D ? 8 * rand_range(7) : 4 * rand_range(15));
          if (rand_range(99) < refused_pct) begin
            if (rand_range(1) == 0) addr = addr + 64'd2;
            else op = amo_op_e'(rand_range(15, 10));
          end
          operand = rand_long();
          compare = rand_range(1) == 0 ? rand_long() : 64'(0);
          amo_steps::run(c, op, addr, operand, size, compare);
        end
      end
    join_none
  end
endtask

// reset with I/O bursts and AMOs in flight, then I/O accesses in the first cycle after it
task automatic test_io_reset();
  line_t base;
  int write_handle;
  int read_handle;
  line_data_t data;
  base = io_line(0);
  stress_setup();
  io.bready_bp_pct = 30;
  io.rready_bp_pct = 30;
  start_traffic();
  random_setup(line_t'(42'h3_4000), 64, 6);
  for (int c = 48; c < 56; c++) core_cfg[c].random_on = 1'b0;
  amo_traffic(48, 8, base, 8);
  fork
    io_traffic(1 << 30, 4, 8, 8, base);
  join_none
  repeat (2000) @(posedge clk);
  if (io.outstanding() == 0) tb_error("no I/O burst in flight at the reset");
  io_traffic_on = 1'b0;
  amo_traffic_on = 1'b0;
  stop_random();

  // the first write and read are queued during reset, so the I/O master presents them in the
  // first cycle after it
  data = random_line();
  fork
    apply_reset(4);
    begin
      @(negedge clk);
      @(negedge clk);
      io.drop_queued();
      write_handle = io.axi_wr_start(.id(1), .addr(io_addr(10)), .len(1), .data(data),
                                     .use_data(1'b1));
      read_handle = io.axi_rd_start(.id(2), .addr(io_addr(11)), .len(1));
    end
  join
  @(posedge clk);
  @(negedge clk);
  if (!io_hn_awvalid || !io_hn_arvalid)
    tb_error("the I/O master did not present its bursts in the first cycle after reset");
  io.wait_done(write_handle);
  io.wait_done(read_handle);
  expect_io_read(read_handle, io_line(11), init_line(io_line(11)), "read in the first cycle");
  core[3].amo(AMO_ADD, io_addr(10, 8), 64'd1);
  expect_amo(3, data[64+:64], "AMO after the first-cycle write");
  wait_quiet();
  data[64+:64] = data[64+:64] + 64'd1;
  expect_data(u_mem.read_line(io_line(10)), data, "memory after the first-cycle write and AMO");

  // traffic again on lines that no reset touched
  random_setup(line_t'(42'h3_8000), 64, 6);
  for (int c = 48; c < 56; c++) core_cfg[c].random_on = 1'b0;
  amo_traffic(48, 8, io_line(16), 8);
  io_traffic(100, 4, 8, 8, io_line(16));
  amo_traffic_on = 1'b0;
  io_wait_idle();
  finish_test(40000);
endtask

// core traffic, AMOs and I/O traffic on the same lines under the global checker
task automatic test_amo_io_mix();
  line_t base;
  int unsigned cycles;
  int unsigned lines;
  int unsigned rate;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("mix_lines=%d", lines)) lines = 64;
  if (!$value$plusargs("mix_rate=%d", rate)) rate = 6;
  base = line_t'(42'h3_c000);
  stress_setup();
  io.bready_bp_pct = 30;
  io.rready_bp_pct = 30;
  io.valid_gap_pct = 10;

  // +wait_rule_only checks the wait rule of a line in place of the 2,000-cycle bound, which
  // the specification states for the workload mix at 60% load only
  u_wait.arm(mesh_cfg.delay_max, u_mem.latency_max);
  if ($test$plusargs("wait_rule_only")) lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;
  start_traffic();
  evict_quota_option();
  random_setup(base, lines, rate);
  for (int c = 48; c < 56; c++) core_cfg[c].random_on = 1'b0;

  // +mix_no_amo and +mix_no_io leave out one kind of traffic, to compare waits
  if (!$test$plusargs("mix_no_amo")) amo_traffic(48, 8, base, lines, 5);
  if (!$test$plusargs("mix_no_io"))
    fork
      io_traffic(1 << 30, 4, lines, 8, base);
    join_none
  repeat (cycles) @(posedge clk);
  io_traffic_on = 1'b0;
  amo_traffic_on = 1'b0;
  stop_random();
  io_wait_idle(40000);
  wait_quiet(40000);
  expect_lines_latest(base, lines, "end of the mixed traffic");
  $display("mix: %0d requests, %0d AMOs, %0d I/O writes, %0d I/O reads, %0d read lines checked",
           sum(core_issued), lhn_tb_chk_pkg::gchk_amos, io.writes_done, io.reads_done,
           io.reads_checked);
  if ((lhn_tb_chk_pkg::gchk_amos == 0 && !$test$plusargs("mix_no_amo")) ||
      ((lhn_tb_chk_pkg::gchk_io_writes == 0 || lhn_tb_chk_pkg::gchk_io_reads == 0) &&
       !$test$plusargs("mix_no_io")))
    tb_error("the checker saw no AMO, no I/O line write or no I/O read");
  u_wait.report();
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b0;
  finish_test(40000);
endtask

// one fork branch per test, as in run_top_test
task automatic run_io_test();
  case (test_name)
    "io_same_id": begin
      claim_test();
      max_cycles = 60000;
      fork test_io_same_id(); join
    end
    "io_quota": begin
      claim_test();
      max_cycles = 60000;
      fork test_io_quota(); join
    end
    "io_partial": begin
      claim_test();
      max_cycles = 80000;
      fork test_io_partial(); join
    end
    "io_full": begin
      claim_test();
      max_cycles = 80000;
      fork test_io_full(); join
    end
    "io_read": begin
      claim_test();
      max_cycles = 80000;
      fork test_io_read(); join
    end
    "io_bursts": begin
      claim_test();
      max_cycles = 40000;
      fork test_io_bursts(); join
    end
    "io_backpressure": begin
      claim_test();
      max_cycles = 150000;
      fork test_io_backpressure(); join
    end
    "io_reset": begin
      claim_test();
      max_cycles = 150000;
      fork test_io_reset(); join
    end
    "amo_io_mix": begin
      claim_test();
      max_cycles = 200000;
      fork test_amo_io_mix(); join
    end
    default: ;
  endcase
endtask

// further atomic, I/O, leave and hot-set tests, each file with its own dispatch
`include "tests/lhn_amo_owned_tests.svh"
`include "tests/lhn_io_order_tests.svh"
`include "tests/lhn_leave_probe_tests.svh"
`include "tests/lhn_hot_load_tests.svh"
