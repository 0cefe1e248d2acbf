// misses in a directory set with an unknown-tag marker, selected by +test=<name>

localparam int MarkerSet = 700;
localparam int MarkerIoIndex = 16;
localparam int MarkerNewIndex = 17;
localparam int MarkerReader = 63;
localparam int MarkerFirstReader = 30;

// order window of the wait rule of a line (concurrency chapter, Waiting on one line)
localparam int MarkerOrderWindow = 1176;

typedef enum int {
  MARKER_FWD,
  MARKER_FULL,
  MARKER_NONE
} marker_snoop_e;

typedef struct {
  longint              cycle;
  snp_op_e             op;
  line_t               line;
  logic [NumCores-1:0] dest;
} marker_home_snoop_t;

marker_home_snoop_t marker_home_snoops[$];
line_t marker_reads[$];

// back-invalidation snoops and memory reads, as the ports show them
always @(negedge clk) begin
  if (rst_n && hn_mesh_snp_valid && hn_mesh_snp_flit.req_kind == SREQ_HOME)
    marker_home_snoops.push_back('{cycle: cyc, op: hn_mesh_snp_flit.op,
                                   line: hn_mesh_snp_flit.line, dest: hn_mesh_snp_flit.dest});
  if (rst_n && hn_mem_arvalid && mem_hn_arready)
    marker_reads.push_back(line_of(hn_mem_araddr[PaW-1:0]));
end

function automatic logic [63:0] marker_addr(int index);
  return set_line_addr(MarkerSet, index);
endfunction

function automatic line_t marker_line(int index);
  return line_of(marker_addr(index)[PaW-1:0]);
endfunction

// the wait rule's bound for a request with nothing ahead on its line: W + T
function automatic int marker_bound();
  return MarkerOrderWindow + 2 * 8 + 8 * int'(mesh_cfg.delay_max) + 2 * int'(u_mem.latency_max) +
      int'(NumCores);
endfunction

// setup of the case: the way that holds a line, and the ways no line holds
function automatic int marker_index_in_way(int way, int count);
  for (int k = 0; k < count; k++) if (way_of_addr(marker_addr(k)) == way) return k;
  return -1;
endfunction

function automatic int marker_free_way();
  logic [DirRowW-1:0] row;
  dir_code_t code;
  row = dir_row_read(SetW'(MarkerSet));
  for (int w = 0; w < int'(DirWays); w++) begin
    code = row[w*EntryW+:EntryW];
    if (!code.tag_word.data.valid) return w;
  end
  return -1;
endfunction

function automatic bit marker_at(int way);
  logic [DirRowW-1:0] row;
  dir_code_t code;
  row  = dir_row_read(SetW'(MarkerSet));
  code = row[way*EntryW+:EntryW];
  return !code.tag_word.data.valid && code.shr_word.data.mode == MODE_UNKNOWN;
endfunction

function automatic int marker_home_snoops_after(longint after, int first, int count);
  int n;
  n = 0;
  foreach (marker_home_snoops[i])
  if (marker_home_snoops[i].cycle >= after)
    for (int k = first; k < first + count; k++)
    if (marker_home_snoops[i].line == marker_line(k)) n++;
  return n;
endfunction

function automatic int marker_reads_of(line_t line, int after_index);
  int n;
  n = 0;
  for (int i = after_index; i < marker_reads.size(); i++) if (marker_reads[i] == line) n++;
  return n;
endfunction

// lines 0 to count-1 of the set, line k held by core k, the first dirty ones in M
task automatic marker_fill(int count, int dirty);
  for (int k = 0; k < count; k++) begin
    if (k < dirty) core_steps::store(k, marker_addr(k));
    else core_steps::rd_shared(k, marker_addr(k));
  end
  wait_quiet();
endtask

// One request, answered within the wait rule's bound, with its snoop checked at the port: a
// SNP_FWD_SHARED to the holder, a full-ack broadcast, or no snoop. A request that gets no
// answer ends the test, because the slice would not drain.
task automatic marker_request(int c, int index, bit read_unique, marker_snoop_e want, int holder,
                              string what);
  longint start;
  longint limit;
  line_t line;
  int reads_before;
  int fwd;
  int full;
  int snoops;
  logic [ApbDataW-1:0] usage;
  line = marker_line(index);
  start = cyc;
  reads_before = marker_reads.size();
  if (read_unique) core_steps::rd_unique_nb(c, marker_addr(index));
  else core_steps::rd_shared_nb(c, marker_addr(index));

  // counted cycles of the rule never outnumber clock cycles, so twice the bound is a limit the
  // rule itself never reaches first
  limit = 2 * longint'(marker_bound());
  while (core_h[c].pend.exists(line) && cyc - start < limit) @(posedge clk);
  if (core_h[c].pend.exists(line)) begin
    read_reg(TRK_USAGE, usage);
    fail_test($sformatf({"%s: %s of core %0d for line %h not answered after %0d cycles ",
                         "(bound %0d), %0d snoops, %0d memory reads, TRK_USAGE %h"}, what,
                        read_unique ? "ReadUnique" : "ReadShared", c, line, cyc - start, marker_bound(),
                        pev_count(PE_SNP, -1, -1, line, start),
                        marker_reads_of(line, reads_before), usage));
    return;
  end

  fwd = pev_count(PE_SNP, int'(SNP_FWD_SHARED), -1, line, start);
  full = pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, line, start);
  snoops = pev_count(PE_SNP, -1, -1, line, start);
  case (want)
    MARKER_FWD: begin
      int i;
      i = pev_find(PE_SNP, int'(SNP_FWD_SHARED), -1, line, start);
      if (fwd != 1 || snoops != 1 || plog[i].dest != (NumCores'(1) << holder))
        tb_error($sformatf({"%s: line %h expected SNP_FWD_SHARED to core %0d alone, seen %0d ",
                            "forwards, %0d full-ack broadcasts, %0d snoops"}, what, line, holder,
                           fwd, full, snoops));
    end
    MARKER_FULL:
    if (full != 1)
      tb_error($sformatf({"%s: line %h expected a full-ack broadcast, seen %0d full-ack ",
                          "broadcasts, %0d snoops, %0d memory reads"}, what, line, full, snoops,
                         marker_reads_of(line, reads_before)));
    default:
    if (snoops != 0)
      tb_error($sformatf("%s: line %h expected no snoop, seen %0d", what, line, snoops));
  endcase
endtask

// An I/O read of a line of the set that is not held, with the full-ack broadcast of a miss in a
// marked set and the latest data.
task automatic marker_io_read(int index, string what);
  longint start;
  int handle;
  line_t line;
  line = marker_line(index);
  start = cyc;
  handle = io.axi_rd_start(.id(1), .addr(marker_addr(index)), .len(1));
  io.wait_done(handle);
  expect_io_read(handle, line, lhn_tb_chk_pkg::latest_value(line), what);
  if (pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, line, start) != 1)
    tb_error($sformatf("%s: I/O read of line %h expected a full-ack broadcast, seen %0d", what,
                       line, pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, line, start)));
  wait_quiet();
endtask

// after the pass that found the error: the marker is in its way, the operation's line has no
// entry and the line of way 0 keeps its entry
task automatic expect_marker_kept(int way, int index, int way0_index, string what);
  dir_peek_t peek;
  if (!marker_at(way))
    tb_error($sformatf("%s: way %0d of set %0d is no longer an unknown-tag marker", what, way,
                       MarkerSet));
  peek = dir_peek(marker_line(index));
  if (peek.found)
    tb_error($sformatf("%s: line %h of the operation has an entry in way %0d", what,
                       marker_line(index), peek.way));
  if (way0_index < 0) return;
  peek = dir_peek(marker_line(way0_index));
  if (!peek.found || peek.way != 0)
    tb_error($sformatf("%s: line %h held by core %0d lost its entry in way 0 (%s)", what,
                       marker_line(way0_index), way0_index, dir_show(marker_line(way0_index))));
endtask

task automatic expect_marker_log(int way, bit sharer_word, logic [6:0] syndrome, string what);
  expect_ecc(0, 1, what);
  apb.expect_rd(ECC_LOG, '1, log_value(MarkerSet, way, sharer_word, 1'b1, syndrome), 1'b0,
                {what, " log"});
endtask

// Software's marker clear: every holder flushes the set, the marker is cleared, and every line
// is read back by one core and compared with its latest value.
task automatic marker_clear_and_read_back(int lines);
  line_t lines_held[$];
  line_t line;
  bit seen;
  for (int c = 0; c < NumCores; c++) begin
    lines_held.delete();
    foreach (core_h[c].cache[l])
    if (int'(la_set(l)) == MarkerSet && core_h[c].state_now(l) != ST_I) lines_held.push_back(l);
    foreach (lines_held[i]) core_steps::evict(c, addr_at(lines_held[i]));
  end
  wait_quiet();
  write_reg(ECC_CTL, ECC_CTL_CLEAR | 32'(MarkerSet), "marker clear");
  apb.poll_bits(ECC_CTL, 32'h4000_0000, 32'h0, EccPolls, seen);
  if (!seen) tb_error("marker clear never finished");
  u_ref.model.ecc_marker_clear(MarkerSet);
  clear_ecc_state();

  for (int k = 0; k < lines; k++) begin
    line = marker_line(k);
    core_steps::rd_shared(MarkerReader, marker_addr(k));
    if (core_h[MarkerReader].cache[line].data !== lhn_tb_chk_pkg::latest_value(line))
      tb_error($sformatf("read back of line %h: %h, latest %h", line,
                         core_h[MarkerReader].cache[line].data[63:0],
                         lhn_tb_chk_pkg::latest_value(line) [63:0]));
    core_steps::evict(MarkerReader, marker_addr(k));
  end
endtask

// The wait rule checker is armed before the reset, so that it counts the credits that the mesh
// grants there, and again with the delays of the directed test.
task automatic marker_begin();
  u_wait.arm(mesh_cfg.delay_max, u_mem.latency_max);
  begin_directed(600000);
  u_wait.arm(mesh_cfg.delay_max, u_mem.latency_max);
  marker_home_snoops.delete();
  marker_reads.delete();
  clear_ecc_state();
endtask

task automatic marker_end();
  u_wait.report();
  finish_test();
endtask

// A tag word error on way w of a full set. The I/O read that finds it is served as unknown and
// writes no entry, so the line of way 0 is still served by its entry.
task automatic test_marker_tag(int way);
  int lost;
  int kept;
  int trigger;
  marker_begin();
  marker_fill(16, 0);
  lost = marker_index_in_way(way, 16);
  kept = marker_index_in_way(0, 16);
  trigger = (lost == 15 || kept == 15) ? 14 : 15;
  if (lost < 0 || kept < 0) fail_test("set not filled");

  ecc_inject(way, TagDataBit + 1, TagDataBit + 2, 1'b1, 20, marker_addr(trigger),
             "tag word of a held line's way");
  u_ref.model.ecc_marker(marker_line(lost));
  wait_quiet();

  marker_io_read(MarkerIoIndex, "I/O read that finds the error");
  expect_marker_log(way, 1'b0, syndrome_of(1, 2, 1'b1), "tag word error");
  expect_marker_kept(way, MarkerIoIndex, way == 0 ? -1 : kept, "after the I/O read");

  if (way == 0) begin
    // the line of way 0 was the one lost, so its read is a miss in the marked set
    marker_request(40, kept, 1'b0, MARKER_FULL, -1, "read of the lost line");
    expect_state(40, ST_E, state_at(40, marker_addr(kept)), "read of the lost line");
    expect_state(kept, ST_I, state_at(kept, marker_addr(kept)), "holder of the lost line");
  end else begin
    marker_request(40, kept, 1'b0, MARKER_FWD, kept, "read of the line in way 0");
    expect_state(40, ST_S, state_at(40, marker_addr(kept)), "read of the line in way 0");
    expect_state(kept, ST_O, state_at(kept, marker_addr(kept)), "holder of the line in way 0");
  end
  wait_quiet();

  marker_clear_and_read_back(MarkerIoIndex + 1);
  marker_end();
endtask

// Twelve lines in M with the tag word of way 0 damaged: the WriteBack of the lost line misses in
// the marked set and is pulled, and memory gets its data.
task automatic test_marker_writeback();
  int lost;
  longint start;
  int pulls;
  int done;
  marker_begin();
  marker_fill(16, 12);
  lost = marker_index_in_way(0, 16);
  if (lost < 0 || lost >= 12) fail_test("way 0 does not hold a dirty line");

  ecc_inject(0, TagDataBit + 1, TagDataBit + 2, 1'b1, 20, marker_addr(15), "tag word of way 0");
  u_ref.model.ecc_marker(marker_line(lost));
  wait_quiet();

  marker_io_read(MarkerIoIndex, "I/O read that finds the error");
  expect_marker_log(0, 1'b0, syndrome_of(1, 2, 1'b1), "tag word error");
  expect_marker_kept(0, MarkerIoIndex, -1, "after the I/O read");

  start = cyc;
  core_steps::evict(lost, marker_addr(lost));
  pulls = pev_count(PE_RSPO, int'(RSPO_WB_PULL), lost, marker_line(lost), start);
  done = pev_count(PE_RSPO, int'(RSPO_WB_DONE), lost, marker_line(lost), start);
  if (pulls != 1 || done != 0)
    tb_error($sformatf({"WriteBack of line %h by core %0d expected RSPO_WB_PULL, seen %0d ",
                        "RSPO_WB_PULL and %0d RSPO_WB_DONE"}, marker_line(lost), lost, pulls,
                       done));
  wait_quiet();
  expect_memory_latest(marker_addr(lost), "write-back of the lost line");

  marker_clear_and_read_back(MarkerIoIndex + 1);
  marker_end();
endtask

// A sharer word error on the invalid way of a set of 15 lines, found by an I/O write or an
// atomic to another line of the set. The marker costs no line, and the line of way 0 is still
// served by its entry afterwards.
typedef enum int {
  MARKER_OP_WRITE,
  MARKER_OP_PARTIAL,
  MARKER_OP_AMO
} marker_op_e;

task automatic test_marker_free_way(marker_op_e op);
  int free_way;
  int kept;
  int handle;
  longint start;
  line_t line;
  line_data_t old_value;
  marker_begin();
  marker_fill(15, 0);
  free_way = marker_free_way();
  kept = marker_index_in_way(0, 15);
  if (free_way < 0 || kept < 0) fail_test("set not filled");

  ecc_inject(free_way, ShrDataBit + 4, ShrDataBit + 9, 1'b1, 20, marker_addr(kept == 1 ? 2 : 1),
             "sharer word of the invalid way");
  u_ref.model.ecc_marker(marker_line(MarkerIoIndex));
  wait_quiet();

  line = marker_line(MarkerIoIndex);
  old_value = lhn_tb_chk_pkg::latest_value(line);
  start = cyc;
  case (op)
    MARKER_OP_AMO: core[50].amo(AMO_ADD, marker_addr(MarkerIoIndex) + 64'd8, 64'd5);
    default: begin
      handle = io.axi_wr_start(.id(2), .addr(marker_addr(MarkerIoIndex)), .len(1),
                               .byte_mask(op == MARKER_OP_PARTIAL ? 64'h00ff_0000_f0f0_0001 : '1));
      io.wait_done(handle);
      if (io.resp_of(handle) != 2'b00)
        tb_error($sformatf("I/O write of line %h answered %0d", line, io.resp_of(handle)));
    end
  endcase
  if (pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, line, start) != 1)
    tb_error($sformatf("%s of line %h expected a full-ack broadcast, seen %0d",
                       op == MARKER_OP_AMO ? "atomic" : "I/O write", line,
                       pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, line, start)));
  wait_quiet();
  if (op != MARKER_OP_AMO)
    expect_data(u_mem.read_line(line), io_merged(old_value, handle, line), "memory after the I/O write");
  expect_memory_latest(marker_addr(MarkerIoIndex), "memory of the written line");
  expect_marker_log(free_way, 1'b1, syndrome_of(4, 9, 1'b0), "sharer word error");
  expect_marker_kept(free_way, MarkerIoIndex, kept, "after the write");

  marker_request(40, kept, 1'b0, MARKER_FWD, kept, "read of the line in way 0");
  expect_state(40, ST_S, state_at(40, marker_addr(kept)), "read of the line in way 0");
  wait_quiet();

  marker_clear_and_read_back(MarkerIoIndex + 1);
  marker_end();
endtask

// A miss in a full set with a marker: a victim among the lines is back-invalidated and the miss
// is served as unknown. The lines are read by other cores first, so that every way has two
// holders.
task automatic marker_full_miss(int lines, int skip, int first_reader, bit read_unique);
  longint start;
  int reader;
  reader = first_reader;
  for (int k = 0; k < lines; k++) begin
    if (k == skip) continue;
    marker_request(reader, k, 1'b0, MARKER_FWD, k, $sformatf("read of line %0d of the set", k));
    reader++;
  end
  wait_quiet();

  start = cyc;
  marker_request(60, MarkerNewIndex, read_unique, MARKER_FULL, -1, "miss in the full marked set");
  expect_state(60, read_unique ? ST_M : ST_E, state_at(60, marker_addr(MarkerNewIndex)),
               "miss in the full marked set");
  if (marker_home_snoops_after(start, 0, lines) == 0)
    tb_error($sformatf("miss of line %h in the full marked set back-invalidated no line of the set",
                       marker_line(MarkerNewIndex)));
  wait_quiet();
endtask

// The marker is found by a read that hits the line of way 0, so no miss passes the set before
// the one in the full set.
task automatic test_marker_full_set(bit read_unique);
  int free_way;
  int kept;
  marker_begin();
  marker_fill(15, 0);
  free_way = marker_free_way();
  kept = marker_index_in_way(0, 15);
  if (free_way < 0 || kept < 0) fail_test("set not filled");

  ecc_inject(free_way, ShrDataBit + 4, ShrDataBit + 9, 1'b1, 20, marker_addr(kept == 1 ? 2 : 1),
             "sharer word of the invalid way");
  // a marker that cost no line counts in its set like the entry of a line never used
  u_ref.model.ecc_marker(marker_line(MarkerNewIndex + 1));
  wait_quiet();
  marker_request(MarkerFirstReader - 1, kept, 1'b0, MARKER_FWD, kept, "read that finds the error");
  wait_quiet();
  expect_marker_log(free_way, 1'b1, syndrome_of(4, 9, 1'b0), "sharer word error");
  expect_marker_kept(free_way, MarkerNewIndex, kept, "after the read");

  marker_full_miss(15, kept, MarkerFirstReader, read_unique);
  marker_clear_and_read_back(MarkerNewIndex + 1);
  marker_end();
endtask

// the tag word case on way 5, followed into a full set
task automatic test_marker_lost_full();
  int lost;
  int kept;
  marker_begin();
  marker_fill(16, 0);
  lost = marker_index_in_way(5, 16);
  kept = marker_index_in_way(0, 16);
  if (lost < 0 || kept < 0) fail_test("set not filled");

  ecc_inject(5, TagDataBit + 1, TagDataBit + 2, 1'b1, 20, marker_addr(lost == 15 || kept == 15 ? 14 : 15),
             "tag word of way 5");
  u_ref.model.ecc_marker(marker_line(lost));
  wait_quiet();
  marker_io_read(MarkerIoIndex, "I/O read that finds the error");
  expect_marker_log(5, 1'b0, syndrome_of(1, 2, 1'b1), "tag word error");
  expect_marker_kept(5, MarkerIoIndex, kept, "after the I/O read");

  marker_full_miss(16, lost, MarkerFirstReader, 1'b0);
  marker_clear_and_read_back(MarkerNewIndex + 1);
  marker_end();
endtask

task automatic run_marker_test();
  case (test_name)
    "marker_tag_way5": fork test_marker_tag(5); join
    "marker_tag_way0": fork test_marker_tag(0); join
    "marker_writeback": fork test_marker_writeback(); join
    "marker_io_write": fork test_marker_free_way(MARKER_OP_WRITE); join
    "marker_io_partial": fork test_marker_free_way(MARKER_OP_PARTIAL); join
    "marker_amo": fork test_marker_free_way(MARKER_OP_AMO); join
    "marker_full_set": fork test_marker_full_set(1'b0); join
    "marker_full_set_unique": fork test_marker_full_set(1'b1); join
    "marker_lost_full": fork test_marker_lost_full(); join
    default: ;
  endcase
endtask
