// atomics at the home, selected by +test=<name>

localparam logic [63:0] AmoBase = 64'h8001_0000;

// one AMO by core number, as a class task so that a loop over cores is not expanded per core
class amo_steps;
  static task run(int c, amo_op_e op, logic [63:0] addr, logic [AmoDataW-1:0] operand,
                  amo_size_e size = AMO_SIZE_D, logic [AmoDataW-1:0] compare = '0);
    while (!core_h[c].issue_amo(line_of(addr[PaW-1:0]), op, addr, operand, size, compare))
      @(posedge clk);
    while (core_h[c].pend.exists(line_of(addr[PaW-1:0]))) @(posedge clk);
  endtask
endclass

// lines of the atomic tests, one directory set apart
function automatic logic [63:0] amo_addr(int index, int offset = 8);
  return AmoBase + 64'(index) * 64'h400 + 64'(offset);
endfunction

function automatic logic [63:0] word_of(line_data_t data, int offset, amo_size_e size);
  return size == AMO_SIZE_W ? {32'd0, data[offset*8+:32]} : data[offset*8+:64];
endfunction

function automatic void expect_amo(int c, logic [63:0] expected, string what);
  if (!core_h[c].amo_done) tb_error($sformatf("%s: core %0d has no AMO answer", what, c));
  else if (core_h[c].amo_refused) tb_error($sformatf("%s: AMO of core %0d refused", what, c));
  else if (core_h[c].amo_result !== expected)
    tb_error($sformatf("%s: AMO returned %h, expected %h", what, core_h[c].amo_result, expected));
endfunction

function automatic void expect_amo_refused(int c, string what);
  if (!core_h[c].amo_done || !core_h[c].amo_refused)
    tb_error($sformatf("%s: AMO of core %0d not answered with RSPO_ERROR", what, c));
endfunction

function automatic void expect_invalid(int c, line_t line, string what);
  if (core_h[c].state_now(line) != ST_I)
    tb_error($sformatf("%s: core %0d still holds line %h in state %0d", what, c, line,
                       core_h[c].state_now(line)));
endfunction

function automatic void expect_no_entry(line_t line, string what);
  if (u_ref.model.entry_show(line) != "none")
    tb_error($sformatf("%s: reference entry of line %h is %s, expected invalid", what, line,
                       u_ref.model.entry_show(line)));
  if (dir_peek(line).found) tb_error($sformatf("%s: directory still holds %s", what, dir_show(line)));
endfunction

function automatic int snoops_sent();
  int n;
  n = 0;
  for (int op = 0; op < 8; op++) n += int'(flits_seen(CH_SNP, op));
  return n;
endfunction

// wait until the latest broadcast of a line has been reported delivered
task automatic wait_bcast_done(line_t line, int known, string what, int limit = 5000);
  int n;
  int index;
  n = 0;
  index = -1;
  while (n < limit) begin
    index = -1;
    foreach (bcast_log[i]) if (bcast_log[i].flit.line == line) index = i;
    if (bcasts_of(line) > known && index >= 0 && bcast_log[index].done >= 0) return;
    @(posedge clk);
    n++;
  end
  tb_error($sformatf("%s: no delivered broadcast for line %h within %0d cycles", what, line, limit
           ));
endtask

// make a DST_S entry with the given sharers: the first reads E, the next is forwarded, more
// read, and the owner then writes back
task automatic make_shared(logic [63:0] addr, int first, int count);
  core_run(first, CMD_READ_SHARED, addr);
  for (int c = first + 1; c <= first + count; c++) core_run(c, CMD_READ_SHARED, addr);
  core_run(first, CMD_EVICT, addr);
  wait_quiet();
endtask

// L5: an AMO to a counted line owned in O; SnpToHome to the owner is held until the broadcast
// has been delivered, so a broadcast that reached the owner would meet it still in O
task automatic test_amo_owner_o();
  logic [63:0] addr;
  line_t line;
  line_data_t old_line;
  line_data_t after;
  int bcasts;
  int home_snoops;
  addr = amo_addr(0);
  line = line_of(addr[PaW-1:0]);
  start_traffic();

  core[3].store(addr);
  for (int c = 10; c < 16; c++) core_run(c, CMD_READ_SHARED, addr);
  expect_state(3, ST_O, core[3].state_of(addr), "owner before the AMO");
  if (u_ref.model.entry_show(line) != "O 3 counted 6")
    tb_error($sformatf("entry before the AMO is %s, expected O 3 counted 6",
                       u_ref.model.entry_show(line)));
  old_line = core[3].data_of(addr);
  after = old_line;
  after[64+:64] = old_line[64+:64] + 64'd5;

  bcasts = bcasts_of(line);
  home_snoops = int'(flits_seen(CH_SNP, int'(SNP_TO_HOME)));
  hold_line(CH_SNP, int'(SNP_TO_HOME), 3, line);
  fork
    core[7].amo(AMO_ADD, addr, 64'd5);
  join_none
  wait_bcast_done(line, bcasts, "counted broadcast of the AMO");
  expect_state(3, ST_O, core[3].state_of(addr), "owner while SnpToHome is held");
  release_hold_line(CH_SNP, int'(SNP_TO_HOME), 3, line);
  core[7].wait_line(addr);

  expect_amo(7, old_line[64+:64], "AMO on an O line with counted sharers");
  if (int'(flits_seen(CH_SNP, int'(SNP_TO_HOME))) != home_snoops + 1)
    tb_error("the owner did not get exactly one SnpToHome");
  expect_invalid(3, line, "owner after the AMO");
  for (int c = 10; c < 16; c++) expect_invalid(c, line, "counted sharer after the AMO");
  expect_invalid(7, line, "requester after the AMO");
  wait_quiet();
  expect_data(u_mem.read_line(line), after, "memory after the AMO");
  expect_no_entry(line, "entry after the AMO");

  core[20].rd_shared(addr);
  expect_state(20, ST_E, core[20].state_of(addr), "read after the AMO");
  expect_data(core[20].data_of(addr), after, "read after the AMO");
  core[20].evict(addr);
  finish_test();
endtask

// one AMO_ADD on a line prepared in some directory state, then every holder must be gone
task automatic amo_on_state(int index, int requester, int holders[$], string what);
  logic [63:0] addr;
  line_t line;
  line_data_t old_line;
  line_data_t after;
  addr = amo_addr(index);
  line = line_of(addr[PaW-1:0]);
  old_line = lhn_tb_chk_pkg::latest_value(line);
  after = old_line;
  after[64+:64] = old_line[64+:64] + 64'd5;
  $display("[%0d] AMO on %s, entry %s", cyc, what, u_ref.model.entry_show(line));
  amo_steps::run(requester, AMO_ADD, addr, 64'd5);
  expect_amo(requester, old_line[64+:64], what);
  foreach (holders[i]) expect_invalid(holders[i], line, what);
  expect_invalid(requester, line, what);
  wait_quiet();
  expect_data(u_mem.read_line(line), after, what);
  expect_no_entry(line, what);
endtask

task automatic test_amo_states();
  int none[$];
  start_traffic();

  amo_on_state(1, 7, none, "a miss");

  make_shared(amo_addr(2), 1, 2);
  amo_on_state(2, 7, '{2, 3}, "DST_S, pointers, requester not listed");

  make_shared(amo_addr(3), 1, 2);
  amo_on_state(3, 2, '{3}, "DST_S, pointers, requester listed");

  core[4].rd_shared(amo_addr(4));
  amo_on_state(4, 7, '{4}, "DST_EM, clean owner");

  core[4].store(amo_addr(5));
  amo_on_state(5, 7, '{4}, "DST_EM, dirty owner");

  core[4].store(amo_addr(6));
  core[5].rd_shared(amo_addr(6));
  core[6].rd_shared(amo_addr(6));
  amo_on_state(6, 7, '{4, 5, 6}, "DST_O, pointers");

  core[4].store(amo_addr(7));
  amo_on_state(7, 4, none, "DST_EM, the requester is the dirty owner");

  core[4].store(amo_addr(8));
  for (int c = 20; c < 25; c++) core_run(c, CMD_READ_SHARED, amo_addr(8));
  amo_on_state(8, 7, '{4, 20, 21, 22, 23, 24}, "DST_O, counted");

  make_shared(amo_addr(9), 20, 6);
  amo_on_state(9, 7, '{21, 22, 23, 24, 25, 26}, "DST_S, counted");

  make_shared(amo_addr(10), 20, 6);
  amo_on_state(10, 23, '{21, 22, 24, 25, 26}, "DST_S, counted, requester a sharer");

  core[4].store(amo_addr(11));
  wait_quiet();
  dir_set_unknown(line_of(amo_addr(11, 0)));
  amo_on_state(11, 7, '{4}, "unknown, dirty holder");

  core[5].rd_shared(amo_addr(12));
  core[6].rd_shared(amo_addr(12));
  wait_quiet();
  dir_set_unknown(line_of(amo_addr(12, 0)));
  amo_on_state(12, 7, '{5, 6}, "unknown, holders in O and S");

  finish_test();
endtask

// every operation at both sizes, with signed and unsigned edge values
typedef struct {
  amo_op_e     op;
  amo_size_e   size;
  int          offset;
  logic [63:0] init;
  logic [63:0] operand;
  logic [63:0] compare;
  logic [63:0] old_value;
  logic [63:0] result_dword;
} amo_case_t;

task automatic test_amo_ops();
  amo_case_t cases[$];
  logic [63:0] addr;
  logic [63:0] dword_addr;
  line_t line;
  line_data_t expected;
  int c;
  start_traffic();

  // doubleword operations at offset 8, the dword after the operation in result_dword
  cases.push_back('{AMO_SWAP, AMO_SIZE_D, 8, 64'h0123_4567_89ab_cdef, 64'hfedc_ba98_7654_3210,
                    0, 64'h0123_4567_89ab_cdef, 64'hfedc_ba98_7654_3210});
  cases.push_back('{AMO_ADD, AMO_SIZE_D, 8, 64'hffff_ffff_ffff_ffff, 64'd1, 0,
                    64'hffff_ffff_ffff_ffff, 64'd0});
  cases.push_back('{AMO_ADD, AMO_SIZE_D, 8, 64'h7fff_ffff_ffff_ffff, 64'd1, 0,
                    64'h7fff_ffff_ffff_ffff, 64'h8000_0000_0000_0000});
  cases.push_back('{AMO_XOR, AMO_SIZE_D, 8, 64'hf0f0_f0f0_f0f0_f0f0, 64'hff00_ff00_ff00_ff00, 0,
                    64'hf0f0_f0f0_f0f0_f0f0, 64'h0ff0_0ff0_0ff0_0ff0});
  cases.push_back('{AMO_AND, AMO_SIZE_D, 8, 64'hf0f0_f0f0_f0f0_f0f0, 64'hff00_ff00_ff00_ff00, 0,
                    64'hf0f0_f0f0_f0f0_f0f0, 64'hf000_f000_f000_f000});
  cases.push_back('{AMO_OR, AMO_SIZE_D, 8, 64'hf0f0_f0f0_f0f0_f0f0, 64'hff00_ff00_ff00_ff00, 0,
                    64'hf0f0_f0f0_f0f0_f0f0, 64'hfff0_fff0_fff0_fff0});
  cases.push_back('{AMO_MIN, AMO_SIZE_D, 8, 64'h8000_0000_0000_0000, 64'd1, 0,
                    64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000});
  cases.push_back('{AMO_MAX, AMO_SIZE_D, 8, 64'h8000_0000_0000_0000, 64'd1, 0,
                    64'h8000_0000_0000_0000, 64'd1});
  cases.push_back('{AMO_MINU, AMO_SIZE_D, 8, 64'h8000_0000_0000_0000, 64'd1, 0,
                    64'h8000_0000_0000_0000, 64'd1});
  cases.push_back('{AMO_MAXU, AMO_SIZE_D, 8, 64'h8000_0000_0000_0000, 64'd1, 0,
                    64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000});
  cases.push_back('{AMO_MIN, AMO_SIZE_D, 8, 64'hffff_ffff_ffff_ffff, 64'd0, 0,
                    64'hffff_ffff_ffff_ffff, 64'hffff_ffff_ffff_ffff});
  cases.push_back('{AMO_MAX, AMO_SIZE_D, 8, 64'hffff_ffff_ffff_ffff, 64'd0, 0,
                    64'hffff_ffff_ffff_ffff, 64'd0});
  cases.push_back('{AMO_MINU, AMO_SIZE_D, 8, 64'hffff_ffff_ffff_ffff, 64'd0, 0,
                    64'hffff_ffff_ffff_ffff, 64'd0});
  cases.push_back('{AMO_MAXU, AMO_SIZE_D, 8, 64'hffff_ffff_ffff_ffff, 64'd0, 0,
                    64'hffff_ffff_ffff_ffff, 64'hffff_ffff_ffff_ffff});
  cases.push_back('{AMO_CAS, AMO_SIZE_D, 8, 64'd5, 64'd9, 64'd5, 64'd5, 64'd9});
  cases.push_back('{AMO_CAS, AMO_SIZE_D, 8, 64'd5, 64'd9, 64'd6, 64'd5, 64'd5});
  cases.push_back('{AMO_CAS, AMO_SIZE_D, 56, 64'h8000_0000_0000_0000, 64'd1,
                    64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'd1});

  // word operations on either half of a dword; the old word comes back sign-extended
  cases.push_back('{AMO_ADD, AMO_SIZE_W, 0, 64'h8000_0000_7fff_ffff, 64'hdead_beef_0000_0001, 0,
                    64'h0000_0000_7fff_ffff, 64'h8000_0000_8000_0000});
  cases.push_back('{AMO_ADD, AMO_SIZE_W, 4, 64'hffff_ffff_1234_5678, 64'd1, 0,
                    64'hffff_ffff_ffff_ffff, 64'h0000_0000_1234_5678});
  cases.push_back('{AMO_MIN, AMO_SIZE_W, 4, 64'h8000_0000_0000_0001, 64'd1, 0,
                    64'hffff_ffff_8000_0000, 64'h8000_0000_0000_0001});
  cases.push_back('{AMO_MAX, AMO_SIZE_W, 4, 64'h8000_0000_0000_0001, 64'd1, 0,
                    64'hffff_ffff_8000_0000, 64'h0000_0001_0000_0001});
  cases.push_back('{AMO_MINU, AMO_SIZE_W, 0, 64'h0000_0000_8000_0000, 64'd1, 0,
                    64'hffff_ffff_8000_0000, 64'h0000_0000_0000_0001});
  cases.push_back('{AMO_MAXU, AMO_SIZE_W, 0, 64'h0000_0000_8000_0000, 64'd1, 0,
                    64'hffff_ffff_8000_0000, 64'h0000_0000_8000_0000});
  cases.push_back('{AMO_MIN, AMO_SIZE_W, 0, 64'h0000_0000_ffff_ffff, 64'hffff_ffff_0000_0000, 0,
                    64'hffff_ffff_ffff_ffff, 64'h0000_0000_ffff_ffff});
  cases.push_back('{AMO_MAXU, AMO_SIZE_W, 4, 64'h0000_0001_0000_0000, 64'h0000_0000_ffff_fffe, 0,
                    64'h0000_0000_0000_0001, 64'hffff_fffe_0000_0000});
  cases.push_back('{AMO_SWAP, AMO_SIZE_W, 4, 64'h1111_1111_2222_2222, 64'haaaa_aaaa_bbbb_bbbb, 0,
                    64'h0000_0000_1111_1111, 64'hbbbb_bbbb_2222_2222});
  cases.push_back('{AMO_XOR, AMO_SIZE_W, 0, 64'h0000_0000_ffff_0000, 64'h0f0f_0f0f, 0,
                    64'hffff_ffff_ffff_0000, 64'h0000_0000_f0f0_0f0f});
  cases.push_back('{AMO_AND, AMO_SIZE_W, 0, 64'h1234_5678_ffff_ffff, 64'h0000_ffff, 0,
                    64'hffff_ffff_ffff_ffff, 64'h1234_5678_0000_ffff});
  cases.push_back('{AMO_OR, AMO_SIZE_W, 4, 64'h0000_0001_0000_0000, 64'h8000_0000, 0,
                    64'h0000_0000_0000_0001, 64'h8000_0001_0000_0000});
  cases.push_back('{AMO_CAS, AMO_SIZE_W, 0, 64'h5555_5555_0000_0007, 64'h42, 64'd7,
                    64'd7, 64'h5555_5555_0000_0042});
  cases.push_back('{AMO_CAS, AMO_SIZE_W, 4, 64'h0000_0007_0000_0000, 64'h42, 64'd8,
                    64'd7, 64'h0000_0007_0000_0000});
  cases.push_back('{AMO_CAS, AMO_SIZE_W, 4, 64'hffff_fffe_0000_0000, 64'd3, 64'h0000_0000_ffff_fffe,
                    64'hffff_ffff_ffff_fffe, 64'h0000_0003_0000_0000});

  foreach (cases[i]) begin
    c = 1 + i % 8;
    addr = amo_addr(13 + i % 4, cases[i].offset);
    dword_addr = {addr[63:3], 3'd0};
    line = line_of(addr[PaW-1:0]);

    // the initial dword comes from a swap, whose own answer is the value left before it
    expected = u_mem.read_line(line);
    amo_steps::run(c, AMO_SWAP, dword_addr, cases[i].init);
    expect_amo(c, expected[int'(dword_addr[5:0])*8+:64], $sformatf("case %0d: initial swap", i));
    wait_quiet();
    expected = u_mem.read_line(line);
    if (expected[int'(dword_addr[5:0])*8+:64] !== cases[i].init)
      tb_error($sformatf("case %0d: initial dword %h in memory, expected %h", i,
                         expected[int'(dword_addr[5:0])*8+:64], cases[i].init));

    amo_steps::run(c, cases[i].op, addr, cases[i].operand, cases[i].size, cases[i].compare);
    expect_amo(c, cases[i].old_value, $sformatf("case %0d %s %s at offset %0d", i,
                                               cases[i].op.name(), cases[i].size.name(),
                                               cases[i].offset));
    expected[int'(dword_addr[5:0])*8+:64] = cases[i].result_dword;
    wait_quiet();
    expect_data(u_mem.read_line(line), expected, $sformatf("case %0d: memory", i));
  end

  // the value in memory is also what a core reads next
  core[30].rd_shared(addr);
  expect_data(core[30].data_of(addr), u_mem.read_line(line), "read after the AMOs");
  core[30].evict(addr);
  finish_test();
endtask

// misaligned and undefined AMOs are refused and change nothing
task automatic test_amo_refused();
  logic [63:0] base;
  line_t line;
  line_data_t owned;
  line_data_t memory;
  int snoops;
  base = amo_addr(20, 0);
  line = line_of(base[PaW-1:0]);
  start_traffic();

  core[5].store(base);
  owned = core[5].data_of(base);
  wait_quiet();
  memory = u_mem.read_line(line);
  snoops = snoops_sent();

  core[7].amo(AMO_ADD, base + 64'd4, 64'd1, AMO_SIZE_D);
  expect_amo_refused(7, "doubleword AMO at offset 4");
  core[7].amo(AMO_ADD, base + 64'd2, 64'd1, AMO_SIZE_W);
  expect_amo_refused(7, "word AMO at offset 2");
  core[7].amo(AMO_SWAP, base + 64'd63, 64'd1, AMO_SIZE_W);
  expect_amo_refused(7, "word AMO at offset 63");
  core[7].amo(amo_op_e'(4'd10), base + 64'd8, 64'd1, AMO_SIZE_D);
  expect_amo_refused(7, "operation 10");
  core[7].amo(amo_op_e'(4'd15), base + 64'd8, 64'd1, AMO_SIZE_W);
  expect_amo_refused(7, "operation 15");
  core[8].amo(amo_op_e'(4'd12), base + 64'd16, 64'd1, AMO_SIZE_D);
  expect_amo_refused(8, "operation 12");

  wait_quiet();
  if (snoops_sent() != snoops) tb_error("a refused AMO sent a snoop");
  expect_state(5, ST_M, core[5].state_of(base), "owner after refused AMOs");
  expect_data(core[5].data_of(base), owned, "owner after refused AMOs");
  expect_data(u_mem.read_line(line), memory, "memory after refused AMOs");

  // a valid AMO afterwards still works on the owner's data
  core[7].amo(AMO_ADD, base + 64'd8, 64'd1);
  expect_amo(7, owned[64+:64], "AMO after refused ones");
  finish_test();
endtask

// one fork branch per test, as in run_top_test
task automatic run_amo_test();
  case (test_name)
    "amo_owner_o": begin
      claim_test();
      max_cycles = 40000;
      fork test_amo_owner_o(); join
    end
    "amo_states": begin
      claim_test();
      max_cycles = 100000;
      fork test_amo_states(); join
    end
    "amo_ops": begin
      claim_test();
      max_cycles = 150000;
      fork test_amo_ops(); join
    end
    "amo_refused": begin
      claim_test();
      max_cycles = 40000;
      fork test_amo_refused(); join
    end
    default: ;
  endcase
endtask
