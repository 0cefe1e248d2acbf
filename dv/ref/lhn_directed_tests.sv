module lhn_directed_tests;
  import lhn_pkg::*;
  import lhn_tb_pkg::*;
  import lhn_tb_core_pkg::*;

  localparam logic [63:0] ExampleAddr = 64'h8000_1240;
  localparam int unsigned ConflictSet = 32'h2c5;

  // per-core command slots, so that loops can address any core
  bit          cmd_go  [NumCores];
  core_cmd_e   cmd_op  [NumCores];
  logic [63:0] cmd_addr[NumCores];

  // instance index to the core number the core reports
  int          core_id [NumCores];

  for (genvar g = 0; g < NumCores; g++) begin : g_cmd
    always @(posedge tb_top.clk) core_id[g] = tb_top.core[g].Id;

    initial begin
      forever begin
        @(posedge tb_top.clk);
        if (cmd_go[g]) begin
          tb_top.core_run(g, cmd_op[g], cmd_addr[g]);
          cmd_go[g] = 1'b0;
        end
      end
    end
  end

  task automatic run(int core, core_cmd_e op, logic [63:0] addr);
    while (cmd_go[core]) @(posedge tb_top.clk);
    cmd_op[core]   = op;
    cmd_addr[core] = addr;
    cmd_go[core]   = 1'b1;
    while (cmd_go[core]) @(posedge tb_top.clk);
  endtask

  // expectations
  function automatic void expect_true(bit ok, string what);
    if (!ok) lhn_tb_chk_pkg::chk_error({"directed: ", what});
  endfunction

  function automatic int state(int core, logic [63:0] addr);
    return lhn_tb_chk_pkg::cache_state(core_id[core], line_of(addr[PaW-1:0]));
  endfunction

  function automatic void expect_state(int core, logic [63:0] addr, int want, string what);
    int seen;
    seen = state(core, addr);
    if (seen != want)
      lhn_tb_chk_pkg::chk_error($sformatf(
                                "directed: %s: core %0d line %h in state %0d, expected %0d",
                                what,
                                core,
                                line_of(
                                    addr[PaW-1:0]
                                ),
                                seen,
                                want
                                ));
  endfunction

  function automatic void expect_memory(logic [63:0] addr, line_data_t want, string what);
    line_data_t seen;
    seen = tb_top.u_mem.read_line(line_of(addr[PaW-1:0]));
    if (seen !== want)
      lhn_tb_chk_pkg::chk_error($sformatf(
                                "directed: %s: memory line %h holds %h, expected %h",
                                what,
                                line_of(
                                    addr[PaW-1:0]
                                ),
                                seen[63:0],
                                want[63:0]
                                ));
  endfunction

  function automatic line_data_t latest(logic [63:0] addr);
    return lhn_tb_chk_pkg::latest_value(line_of(addr[PaW-1:0]));
  endfunction

  function automatic logic [63:0] addr_of(line_t line);
    return 64'({line, 6'd0});
  endfunction

  // lines of one directory set differ only above bit 14
  function automatic logic [63:0] set_addr(int unsigned set, int unsigned index);
    line_t line;
    line = ((line_t'(index) + line_t'(4)) << 15) | (line_t'(set) << 4);
    return addr_of(line);
  endfunction

  task automatic begin_test(longint limit);
    tb_top.claim_test();
    tb_top.max_cycles  = limit;
    mesh_cfg.delay_min = 1;
    mesh_cfg.delay_max = 4;
    tb_top.start_traffic();
  endtask

  task automatic settle(int cycles);
    repeat (cycles) @(posedge tb_top.clk);
  endtask

  // the first example lines of the requirements
  task automatic test_example();
    logic [63:0] a;
    a = ExampleAddr;
    begin_test(20000);
    tb_top.core[12].rd_shared(a);
    expect_state(12, a, ST_E, "read miss");
    tb_top.core[40].rd_unique(a);
    expect_state(12, a, ST_I, "unique from a clean owner");
    expect_state(40, a, ST_E, "unique from a clean owner");
    tb_top.core[7].amo(AMO_ADD, a + 64'h8, 64'd5);
    expect_state(40, a, ST_I, "AMO recalls the owner");
    if (tb_top.core_h[7].amo_refused ||
        tb_top.core_h[7].amo_result !== lhn_tb_pkg::init_line(a[PaW-1:LineOffW]) [64+:64])
      lhn_tb_chk_pkg::chk_error($sformatf("directed: AMO returned %h, refused %0d",
                                          tb_top.core_h[7].amo_result,
                                          tb_top.core_h[7].amo_refused));
    tb_top.core[40].store(a);
    tb_top.core[12].rd_shared(a);
    expect_state(40, a, ST_O, "shared from a dirty owner");
    expect_state(12, a, ST_S, "shared from a dirty owner");
    tb_top.finish_test();
  endtask

  // forward to an owner in E, M and O
  task automatic test_fwd_e();
    logic [63:0] a;
    a = addr_of(42'h3_0010);
    begin_test(20000);
    tb_top.core[1].rd_shared(a);
    tb_top.core[2].rd_shared(a);
    expect_state(1, a, ST_O, "SnpFwdShared to E");
    expect_state(2, a, ST_S, "SnpFwdShared to E");
    tb_top.core[3].rd_unique(a);
    expect_state(1, a, ST_I, "SnpFwdUnique to O");
    expect_state(2, a, ST_I, "SnpFwdUnique to O");
    tb_top.finish_test();
  endtask

  task automatic test_fwd_m();
    logic [63:0] a;
    a = addr_of(42'h3_0020);
    begin_test(20000);
    tb_top.core[1].store(a);
    tb_top.core[2].rd_shared(a);
    expect_state(1, a, ST_O, "SnpFwdShared to M");
    expect_state(2, a, ST_S, "SnpFwdShared to M");
    tb_top.core[4].store(addr_of(42'h3_0021));
    tb_top.core[5].rd_unique(addr_of(42'h3_0021));
    expect_state(4, addr_of(42'h3_0021), ST_I, "SnpFwdUnique to M");
    expect_state(5, addr_of(42'h3_0021), ST_M, "SnpFwdUnique to M");
    tb_top.finish_test();
  endtask

  task automatic test_fwd_o();
    logic [63:0] a;
    a = addr_of(42'h3_0030);
    begin_test(20000);
    tb_top.core[1].store(a);
    tb_top.core[2].rd_shared(a);
    tb_top.core[3].rd_shared(a);
    expect_state(1, a, ST_O, "SnpFwdShared to O");
    expect_state(3, a, ST_S, "SnpFwdShared to O");
    tb_top.core[4].rd_unique(a);
    expect_state(4, a, ST_M, "SnpFwdUnique to O with sharers");
    for (int c = 1; c <= 3; c++) expect_state(c, a, ST_I, "SnpFwdUnique to O with sharers");
    tb_top.finish_test();
  endtask

  // upgrades
  task automatic test_upgrade_s();
    logic [63:0] a;
    a = addr_of(42'h3_0040);
    begin_test(20000);
    tb_top.core[1].rd_shared(a);
    tb_top.core[2].rd_shared(a);
    tb_top.core[1].evict(a);
    tb_top.core[3].rd_shared(a);
    expect_state(3, a, ST_S, "read of a shared line");
    tb_top.core[2].rd_unique(a);
    expect_state(2, a, ST_E, "upgrade from S");
    expect_state(3, a, ST_I, "upgrade from S");
    tb_top.core[4].rd_shared(addr_of(42'h3_0041));
    tb_top.core[5].rd_shared(addr_of(42'h3_0041));
    tb_top.core[4].evict(addr_of(42'h3_0041));
    tb_top.core[5].rd_unique(addr_of(42'h3_0041));
    expect_state(5, addr_of(42'h3_0041), ST_E, "upgrade of the only sharer");
    tb_top.finish_test();
  endtask

  task automatic test_upgrade_o();
    logic [63:0] a;
    a = addr_of(42'h3_0050);
    begin_test(20000);
    tb_top.core[1].store(a);
    tb_top.core[2].rd_shared(a);
    tb_top.core[3].rd_shared(a);
    tb_top.core[1].rd_unique(a);
    expect_state(1, a, ST_M, "upgrade from O");
    expect_state(2, a, ST_I, "upgrade from O");
    expect_state(3, a, ST_I, "upgrade from O");
    tb_top.finish_test();
  endtask

  // a sharer of a line owned in O upgrades, and the owner gets SnpInv
  task automatic test_upgrade_s_of_o();
    logic [63:0] a;
    a = addr_of(42'h3_0060);
    begin_test(20000);
    tb_top.core[1].store(a);
    tb_top.core[2].rd_shared(a);
    tb_top.core[2].rd_unique(a);
    expect_state(2, a, ST_M, "upgrade from S of an O line");
    expect_state(1, a, ST_I, "upgrade from S of an O line");
    tb_top.finish_test();
  endtask

  // a clean E eviction crossing SnpFwdShared
  task automatic test_evict_cross_fwd();
    logic [63:0] a;
    a = addr_of(42'h3_0070);
    begin_test(20000);
    tb_top.core[1].rd_shared(a);
    hold(CH_REQ, int'(REQ_EVICT), core_id[1]);
    tb_top.core[1].evict_nb(a);
    tb_top.core[2].rd_shared(a);
    expect_state(2, a, ST_S, "forward from the eviction buffer");
    settle(60);
    release_hold(CH_REQ, int'(REQ_EVICT), core_id[1]);
    tb_top.core[1].wait_line(a);
    expect_state(1, a, ST_I, "evict after the forward");
    tb_top.core[3].rd_unique(a);
    expect_state(3, a, ST_E, "unique after the crossing");
    tb_top.finish_test();
  endtask

  // a clean E eviction crossing SnpFwdUnique, the transaction answers the notice
  task automatic test_evict_cross_fwd_unique();
    logic [63:0] a;
    a = addr_of(42'h3_0075);
    begin_test(20000);
    tb_top.core[1].rd_shared(a);
    hold(CH_REQ, int'(REQ_EVICT), core_id[1]);
    tb_top.core[1].evict_nb(a);
    tb_top.core[2].rd_unique(a);
    expect_state(2, a, ST_E, "unique forward from the eviction buffer");
    settle(60);
    release_hold(CH_REQ, int'(REQ_EVICT), core_id[1]);
    tb_top.core[1].wait_line(a);
    tb_top.core[3].rd_shared(a);
    expect_state(2, a, ST_O, "read after the crossing");
    expect_state(3, a, ST_S, "read after the crossing");
    tb_top.finish_test();
  endtask

  // CompAck before the owner's snoop ack
  task automatic test_compack_early();
    logic [63:0] a;
    a = addr_of(42'h3_0080);
    begin_test(20000);
    tb_top.core[1].store(a);
    hold(CH_RSPI, int'(RSPI_SNP_ACK), core_id[1]);
    tb_top.core[2].rd_shared(a);
    settle(60);
    release_hold(CH_RSPI, int'(RSPI_SNP_ACK), core_id[1]);
    tb_top.wait_quiet();
    tb_top.core[3].rd_unique(a);
    expect_state(3, a, ST_M, "unique after the early CompAck");
    tb_top.finish_test();
  endtask

  // two write-backs of one line while the first awaits BRESP
  task automatic test_wb_order();
    logic [63:0] a;
    a = addr_of(42'h3_0090);
    begin_test(30000);
    tb_top.u_mem.latency_min = 400;
    tb_top.u_mem.latency_max = 400;
    tb_top.core[1].store(a);
    tb_top.core[2].rd_shared(a);
    tb_top.core[1].evict(a);
    tb_top.core[2].rd_unique(a);
    expect_state(2, a, ST_E, "upgrade after the first write-back");
    tb_top.core[2].store(a);
    tb_top.core[2].evict(a);
    tb_top.wait_quiet();
    expect_memory(a, latest(a), "second write-back last");
    tb_top.core[3].rd_shared(a);
    tb_top.finish_test(30000);
  endtask

  // an Evict crossing a named SnpInv
  task automatic test_evict_cross_inv();
    logic [63:0] a;
    a = addr_of(42'h3_00a0);
    begin_test(20000);
    tb_top.core[1].store(a);
    tb_top.core[2].rd_shared(a);
    hold(CH_REQ, int'(REQ_EVICT), core_id[2]);
    tb_top.core[2].evict_nb(a);
    tb_top.core[3].rd_unique(a);
    expect_state(3, a, ST_M, "unique with a crossing Evict");
    settle(60);
    release_hold(CH_REQ, int'(REQ_EVICT), core_id[2]);
    tb_top.wait_quiet();
    tb_top.core[4].rd_shared(a);
    expect_state(3, a, ST_O, "read after the crossing");
    tb_top.finish_test();
  endtask

  // a WriteBack racing a forward, shared and unique
  task automatic test_wb_race_fwd();
    logic [63:0] a;
    logic [63:0] b;
    line_data_t stored;
    a = addr_of(42'h3_00b0);
    b = addr_of(42'h3_00b1);
    begin_test(20000);
    tb_top.core[1].store(a);
    stored = latest(a);
    hold(CH_REQ, int'(REQ_WRITEBACK), core_id[1]);
    tb_top.core[1].evict_nb(a);
    tb_top.core[2].rd_shared(a);
    settle(60);
    release_hold(CH_REQ, int'(REQ_WRITEBACK), core_id[1]);
    tb_top.wait_quiet();
    expect_state(2, a, ST_S, "WriteBack after SnpFwdShared");
    expect_memory(a, stored, "WriteBack after SnpFwdShared");

    tb_top.core[3].store(b);
    hold(CH_REQ, int'(REQ_WRITEBACK), core_id[3]);
    tb_top.core[3].evict_nb(b);
    tb_top.core[4].rd_unique(b);
    settle(60);
    release_hold(CH_REQ, int'(REQ_WRITEBACK), core_id[3]);
    tb_top.wait_quiet();
    expect_state(4, b, ST_M, "WriteBack after SnpFwdUnique");
    expect_memory(b, init_line(line_of(b[PaW-1:0])), "WriteBack after SnpFwdUnique writes nothing");
    tb_top.finish_test();
  endtask

  // 17 lines in one set, the victims holding four cores or one dirty owner
  task automatic test_conflict_sharers();
    int invalid_lines;
    bit all_gone;
    begin_test(60000);
    tb_top.u_mem.latency_min = 20;
    tb_top.u_mem.latency_max = 20;
    for (int k = 0; k < int'(DirWays); k++)
      for (int j = 0; j < 4; j++)
        run((4 * k + j) % NumCores, CMD_READ_SHARED, set_addr(ConflictSet, k));
    run(0, CMD_READ_SHARED, set_addr(ConflictSet, DirWays));
    tb_top.wait_quiet();
    invalid_lines = 0;
    for (int k = 0; k < int'(DirWays); k++) begin
      all_gone = 1'b1;
      for (int j = 0; j < 4; j++)
      if (state((4 * k + j) % NumCores, set_addr(ConflictSet, k)) != ST_I) all_gone = 1'b0;
      if (all_gone) begin
        invalid_lines++;
        expect_memory(set_addr(ConflictSet, k), latest(set_addr(ConflictSet, k)),
                      "victim owner data");
      end
    end
    expect_true(invalid_lines == 1, $sformatf("%0d victims for one conflict miss", invalid_lines));
    tb_top.finish_test(30000);
  endtask

  task automatic test_conflict_dirty();
    int victims;
    int victim;
    begin_test(60000);
    tb_top.u_mem.latency_min = 20;
    tb_top.u_mem.latency_max = 20;
    for (int k = 0; k < int'(DirWays); k++) run(k, CMD_STORE, set_addr(ConflictSet + 1, k));
    run(20, CMD_READ_SHARED, set_addr(ConflictSet + 1, DirWays));
    tb_top.wait_quiet();
    victims = 0;
    victim  = -1;
    for (int k = 0; k < int'(DirWays); k++) begin
      if (state(k, set_addr(ConflictSet + 1, k)) == ST_I) begin
        victims++;
        victim = k;
        expect_memory(set_addr(ConflictSet + 1, k), latest(set_addr(ConflictSet + 1, k)),
                      "dirty victim written back");
      end
    end
    expect_true(victims == 1, $sformatf("%0d victims for one conflict miss", victims));

    // reading the victim again takes another way of the full set
    if (victim >= 0) run(21, CMD_READ_SHARED, set_addr(ConflictSet + 1, victim));
    tb_top.finish_test(30000);
  endtask

  // a fifth holder turns the entry counted and invalidates nobody
  task automatic test_fifth_sharer();
    logic [63:0] a;
    logic [63:0] b;
    int kept;
    a = addr_of(42'h3_00c0);
    b = addr_of(42'h3_00c1);
    begin_test(20000);
    for (int c = 1; c <= 4; c++) run(c, CMD_READ_SHARED, a);
    run(5, CMD_READ_SHARED, a);
    expect_state(1, a, ST_O, "fifth holder of an O line");
    for (int c = 2; c <= 5; c++) expect_state(c, a, ST_S, "fifth holder of an O line");

    run(10, CMD_READ_SHARED, b);
    run(11, CMD_READ_SHARED, b);
    run(10, CMD_EVICT, b);
    for (int c = 12; c <= 14; c++) run(c, CMD_READ_SHARED, b);
    run(15, CMD_READ_SHARED, b);
    kept = 0;
    for (int c = 11; c <= 15; c++) if (state(c, b) == ST_S) kept++;
    expect_true(kept == 5, $sformatf("fifth sharer of an S line left %0d of 5 sharers", kept));
    tb_top.finish_test();
  endtask

  // counted ReadUnique with a forwarding owner, on a DST_S entry, and with a crossing Evict
  task automatic test_counted_upgrade();
    logic [63:0] a;
    logic [63:0] b;
    a = addr_of(42'h3_00d0);
    b = addr_of(42'h3_00d1);
    begin_test(40000);
    for (int c = 1; c <= 6; c++) run(c, CMD_READ_SHARED, a);
    run(3, CMD_READ_UNIQUE, a);
    expect_state(3, a, ST_M, "counted unique from a sharer, owner forwards");
    for (int c = 1; c <= 6; c++)
    if (c != 3) expect_state(c, a, ST_I, "counted unique from a sharer, owner forwards");

    for (int c = 10; c <= 15; c++) run(c, CMD_READ_SHARED, b);
    run(10, CMD_EVICT, b);
    hold(CH_REQ, int'(REQ_EVICT), core_id[12]);
    run(12, CMD_EVICT_NB, b);
    run(20, CMD_READ_UNIQUE_NB, b);
    settle(100);
    release_hold(CH_REQ, int'(REQ_EVICT), core_id[12]);
    run(20, CMD_WAIT_LINE, b);
    run(12, CMD_WAIT_LINE, b);
    expect_state(20, b, ST_M, "counted unique of a DST_S entry with a crossing Evict");
    for (int c = 11; c <= 15; c++)
    expect_state(c, b, ST_I, "counted unique of a DST_S entry with a crossing Evict");
    tb_top.finish_test(30000);
  endtask

  // an entry made unknown through the backdoor heals on its next access
  task automatic test_unknown_read();
    logic [63:0] a;
    logic [63:0] b;
    a = addr_of(42'h3_00e0);
    b = addr_of(42'h3_00e1);
    begin_test(40000);
    tb_top.core[1].store(a);
    tb_top.core[2].rd_shared(a);
    tb_top.dir_set_unknown(line_of(a[PaW-1:0]));
    expect_true(tb_top.dir_mode_of(line_of(a[PaW-1:0])) == MODE_UNKNOWN,
                "backdoor entry reads back unknown");
    tb_top.core[3].rd_shared(a);
    expect_state(3, a, ST_E, "read of an unknown entry");
    expect_state(1, a, ST_I, "read of an unknown entry");
    expect_state(2, a, ST_I, "read of an unknown entry");
    expect_true(tb_top.dir_mode_of(line_of(a[PaW-1:0])) == MODE_POINTER,
                "unknown entry healed by the read");

    tb_top.core[4].store(b);
    tb_top.dir_set_unknown(line_of(b[PaW-1:0]));
    hold(CH_REQ, int'(REQ_WRITEBACK), core_id[4]);
    tb_top.core[4].evict_nb(b);
    tb_top.core[5].rd_unique_nb(b);
    settle(100);
    release_hold(CH_REQ, int'(REQ_WRITEBACK), core_id[4]);
    tb_top.core[5].wait_line(b);
    tb_top.core[4].wait_line(b);
    expect_state(5, b, ST_M, "unique of an unknown entry with a crossing WriteBack");
    expect_true(tb_top.core[5].data_of(b) === latest(b), "pulled write-back data reaches the reader");
    tb_top.finish_test(30000);
  endtask

  // a read arriving while the first reader's completion entry is freed
  task automatic test_cmp_race();
    logic [63:0] a;
    int offset;
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    a = addr_of(42'h3_0100 + 42'(offset));
    begin_test(20000);
    mesh_cfg.delay_min = 1;
    mesh_cfg.delay_max = 1;
    hold(CH_RSPI, int'(RSPI_COMP_ACK), core_id[1]);
    tb_top.core[1].rd_shared(a);
    tb_top.core[2].rd_shared_nb(a);
    settle(offset);
    release_hold(CH_RSPI, int'(RSPI_COMP_ACK), core_id[1]);
    tb_top.core[2].wait_line(a);
    expect_state(1, a, ST_O, $sformatf("completion race at offset %0d", offset));
    expect_state(2, a, ST_S, $sformatf("completion race at offset %0d", offset));
    tb_top.finish_test();
  endtask

  // the checkers must fire on broken input; the errors raised on purpose are removed again
  task automatic test_checker_selftest();
    int unsigned chk_before;
    int unsigned ref_before;
    line_t fake;
    lhn_tb_chk_pkg::core_mask_t dest;
    snp_flit_t snp;
    rspo_flit_t rsp;
    fake = 42'h3_0200;
    begin_test(20000);
    tb_top.core[1].rd_shared(addr_of(fake + 1));

    // single writer, latest value and snoop destinations
    chk_before = lhn_tb_chk_pkg::chk_errors;
    lhn_tb_chk_pkg::gchk_cache_state(60, fake, lhn_tb_chk_pkg::CacheM);
    lhn_tb_chk_pkg::gchk_cache_state(61, fake, lhn_tb_chk_pkg::CacheS);
    expect_selftest(chk_before, "shared copy beside a writer");
    chk_before = lhn_tb_chk_pkg::chk_errors;
    lhn_tb_chk_pkg::gchk_load(61, fake, ~lhn_tb_chk_pkg::latest_value(fake));
    expect_selftest(chk_before, "stale load");
    chk_before = lhn_tb_chk_pkg::chk_errors;
    snp = '0;
    snp.op = SNP_INV;
    snp.form = DEST_UNICAST;
    dest = '0;
    dest[62] = 1'b1;
    snp.dest = dest;
    snp.line = fake;
    lhn_tb_chk_pkg::gchk_snoop(snp);
    expect_selftest(chk_before, "snoop to a core without the line");
    lhn_tb_chk_pkg::gchk_cache_state(60, fake, lhn_tb_chk_pkg::CacheI);
    lhn_tb_chk_pkg::gchk_cache_state(61, fake, lhn_tb_chk_pkg::CacheI);

    // a response that answers no request, handed to the reference model alone
    chk_before = lhn_tb_chk_pkg::chk_errors;
    ref_before = lhn_tb_chk_pkg::ref_errors;
    rsp = '0;
    rsp.op = RSPO_GRANT;
    rsp.dst = CoreW'(core_id[5]);
    rsp.txn = 4'd9;
    rsp.state = GRANT_E;
    rsp.line = fake;
    lhn_tb_chk_pkg::ref_inject_rspo.push_back(rsp);
    settle(4);
    if (lhn_tb_chk_pkg::ref_errors == ref_before)
      lhn_tb_chk_pkg::chk_error("directed: reference model missed a Grant that answers nothing");
    else lhn_tb_chk_pkg::chk_errors = chk_before;

    // the end-of-test data check, on a line whose memory and latest value differ
    tb_top.wait_quiet();
    lhn_tb_chk_pkg::latest[fake+2] = ~lhn_tb_chk_pkg::mem_init_line(fake + 2);
    if (tb_top.end_data_mismatches(0) != 1)
      lhn_tb_chk_pkg::chk_error("directed: end data check missed a stale memory line");
    lhn_tb_chk_pkg::latest.delete(fake + 2);
    tb_top.finish_test();
  endtask

  function automatic void expect_selftest(int unsigned count_before, string what);
    if (lhn_tb_chk_pkg::chk_errors == count_before)
      lhn_tb_chk_pkg::chk_error({"directed: global checker missed ", what});
    else lhn_tb_chk_pkg::chk_errors = count_before;
  endfunction

  // one fork branch per test, so that each test is a C++ function of its own
  initial begin
    @(posedge tb_top.clk);
    case (tb_top.test_name)
      "ref_example": fork test_example(); join
      "ref_fwd_e": fork test_fwd_e(); join
      "ref_fwd_m": fork test_fwd_m(); join
      "ref_fwd_o": fork test_fwd_o(); join
      "ref_upgrade_s": fork test_upgrade_s(); join
      "ref_upgrade_o": fork test_upgrade_o(); join
      "ref_upgrade_s_of_o": fork test_upgrade_s_of_o(); join
      "ref_evict_cross_fwd": fork test_evict_cross_fwd(); join
      "ref_evict_cross_fwd_unique": fork test_evict_cross_fwd_unique(); join
      "ref_compack_early": fork test_compack_early(); join
      "ref_wb_order": fork test_wb_order(); join
      "ref_evict_cross_inv": fork test_evict_cross_inv(); join
      "ref_wb_race_fwd": fork test_wb_race_fwd(); join
      "ref_conflict_sharers": fork test_conflict_sharers(); join
      "ref_conflict_dirty": fork test_conflict_dirty(); join
      "ref_fifth_sharer": fork test_fifth_sharer(); join
      "ref_counted_upgrade": fork test_counted_upgrade(); join
      "ref_unknown_read": fork test_unknown_read(); join
      "ref_cmp_race": fork test_cmp_race(); join
      "ref_checker_selftest": fork test_checker_selftest(); join
      default: ;
    endcase
  end

endmodule
