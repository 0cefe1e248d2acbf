`timescale 1ns / 1ps

module tb_dir_ecc;
  import lhn_pkg::*;
  import tb_dir_pkg::*;

  localparam int unsigned MacroW = 256;
  localparam int unsigned NumMacros = DirRowW / MacroW;
  localparam logic [HtagW-1:0] BiHtag = HtagW'(8'h45);
  localparam logic [WdbW-1:0] OfferSlot = WdbW'(7);

  logic                                     clk;
  logic                                     rst_n;
  logic                                     dir_init_done;
  logic          [   DirWays-1:0]           ctrl_dir_retired_ways;
  logic                                     trk_dir_issue_valid_d1;
  dir_issue_t                               trk_dir_issue_d1;
  logic          [   DirWays-1:0]           trk_dir_locked_ways_d2;
  logic          [   DirWays-1:0]           trk_dir_held_ways_d2;
  logic          [   DirWays-1:0][TagW-1:0] trk_dir_held_tags_d2;
  logic                                     trk_dir_lock_held_d5;
  logic                                     trk_dir_bi_avail;
  logic          [NumClasses-1:0]           mem_dir_wdb_avail;
  logic                                     dir_trk_hazard_d5;
  logic                                     dir_trk_bi_claim_d5;
  logic          [       LaW-1:0]           dir_trk_bi_line_d5;
  logic                                     dir_trk_disp_valid_d6;
  dir_trk_disp_t                            dir_trk_disp_d6;
  logic                                     dir_trk_way_line_d5;
  logic                                     dir_trk_bi_valid_d6;
  dir_trk_disp_t                            dir_trk_bi_d6;
  logic                                     dir_snp_valid_d6;
  snp_disp_t                                dir_snp_disp_d6;
  logic                                     dir_bi_valid_d6;
  snp_disp_t                                dir_bi_snp_d6;
  logic                                     dir_mem_rd_valid_d6;
  mem_rd_disp_t                             dir_mem_rd_d6;
  logic                                     dir_mem_wdb_take_d6;
  logic                                     dir_ctrl_ecc_valid;
  ecc_report_t                              dir_ctrl_ecc;
  logic                                     ctrl_dir_inject_valid;
  ecc_inject_t                              ctrl_dir_inject;
  logic                                     dir_ctrl_inject_done;

  lhn_dir_pipe u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dir_init_done          (dir_init_done),
      .ctrl_dir_retired_ways  (ctrl_dir_retired_ways),
      .trk_dir_issue_valid_d1 (trk_dir_issue_valid_d1),
      .trk_dir_issue_d1       (trk_dir_issue_d1),
      .trk_dir_locked_ways_d2 (trk_dir_locked_ways_d2),
      .trk_dir_held_ways_d2   (trk_dir_held_ways_d2),
      .trk_dir_held_tags_d2   (trk_dir_held_tags_d2),
      .trk_dir_lock_held_d5   (trk_dir_lock_held_d5),
      .trk_dir_bi_avail       (trk_dir_bi_avail),
      .trk_dir_bi_htag        (BiHtag),
      .mem_dir_wdb_avail      (mem_dir_wdb_avail),
      .mem_dir_wdb_slot       (OfferSlot),
      .dir_trk_hazard_d5      (dir_trk_hazard_d5),
      .dir_trk_bi_claim_d5    (dir_trk_bi_claim_d5),
      .dir_trk_bi_line_d5     (dir_trk_bi_line_d5),
      .dir_trk_disp_valid_d6  (dir_trk_disp_valid_d6),
      .dir_trk_disp_d6        (dir_trk_disp_d6),
      .dir_trk_way_set_d5     (),
      .dir_trk_way_d5         (),
      .dir_trk_way_line_d5    (dir_trk_way_line_d5),
      .dir_trk_bi_valid_d6    (dir_trk_bi_valid_d6),
      .dir_trk_bi_d6          (dir_trk_bi_d6),
      .dir_snp_valid_d6       (dir_snp_valid_d6),
      .dir_snp_disp_d6        (dir_snp_disp_d6),
      .dir_bi_valid_d6        (dir_bi_valid_d6),
      .dir_bi_snp_d6          (dir_bi_snp_d6),
      .dir_mem_rd_valid_d6    (dir_mem_rd_valid_d6),
      .dir_mem_rd_d6          (dir_mem_rd_d6),
      .dir_mem_wdb_take_d6    (dir_mem_wdb_take_d6),
      .dir_ctrl_ecc_valid     (dir_ctrl_ecc_valid),
      .dir_ctrl_ecc           (dir_ctrl_ecc),
      .ctrl_dir_inject_valid  (ctrl_dir_inject_valid),
      .ctrl_dir_inject        (ctrl_dir_inject),
      .dir_ctrl_inject_done   (dir_ctrl_inject_done),
      .dir_mem_wdb_take_cls_d6(),
      .trk_dir_pass_valid_d1  (1'b0),
      .trk_dir_walk_ways_d2   ('0),
      .trk_dir_walk_room      (1'b0),
      .dir_trk_bi_queue_d5    (),
      .dir_trk_bi_way_d5      (),
      .dir_bi_walk_valid_d5   (),
      .dir_bi_walk_replay_d5  (),
      .dir_bi_walk_set_d5     (),
      .dir_bi_walk_left_d5    ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // what one pass did, sampled mid-cycle
  typedef struct {
    logic           disp_seen;
    dir_trk_disp_t  disp;
    logic           way_line;
    logic           snp_valid;
    snp_disp_t      snp;
    logic           mem_rd_valid;
    logic           claim;
    logic [LaW-1:0] claim_line;
    logic           bi_valid;
    dir_trk_disp_t  bi;
    logic           bi_snp_valid;
    snp_disp_t      bi_snp;
    int             takes;
    int             writes;
    dir_row_t       written;
    int             reports;
    ecc_report_t    report;
    int             injections;
  } seen_t;

  seen_t                     seen;
  ref_code_t                 tag_ref;
  ref_code_t                 shr_ref;
  int unsigned               errors;
  int unsigned               checks;
  string                     test_name;

  // backdoor to the behavioural macros
  event                      put_event;
  event                      get_event;
  logic        [  BankW-1:0] door_bank;
  logic        [   RowW-1:0] door_row;
  logic        [DirRowW-1:0] door_data;

  for (genvar bank = 0; bank < DirBanks; bank++) begin : g_door_bank
    for (genvar macro = 0; macro < NumMacros; macro++) begin : g_door_macro
      always @(put_event) begin
        if (door_bank == bank) begin
          u_dut.g_bank[bank].u_bank.g_macro[macro].u_ram.mem_q[door_row] =
              door_data[macro*MacroW+:MacroW];
        end
      end
      always @(get_event) begin
        if (door_bank == bank) begin
          door_data[macro*MacroW+:MacroW] =
              u_dut.g_bank[bank].u_bank.g_macro[macro].u_ram.mem_q[door_row];
        end
      end
    end
  end

  always @(negedge clk) begin
    if (dir_trk_disp_valid_d6) begin
      seen.disp_seen = 1'b1;
      seen.disp = dir_trk_disp_d6;

      seen.snp_valid = dir_snp_valid_d6;
      seen.snp = dir_snp_disp_d6;
      seen.mem_rd_valid = dir_mem_rd_valid_d6;
    end
    // the way record of d5 goes with the lock result, a cycle ahead of the disposition
    if (u_dut.valid_d5 && !u_dut.pass_d5) begin
      seen.way_line = dir_trk_way_line_d5;
    end
    if (dir_trk_bi_claim_d5) begin
      seen.claim = 1'b1;
      seen.claim_line = dir_trk_bi_line_d5;
    end
    if (dir_trk_bi_valid_d6) begin
      seen.bi_valid = 1'b1;
      seen.bi = dir_trk_bi_d6;
      seen.bi_snp_valid = dir_bi_valid_d6;
      seen.bi_snp = dir_bi_snp_d6;
    end
    if (dir_mem_wdb_take_d6) begin
      seen.takes++;
    end
    if (u_dut.post_valid_d5) begin
      seen.writes++;
      seen.written = u_dut.post_data_d5;
    end
    if (dir_ctrl_ecc_valid) begin
      seen.reports++;
      seen.report = dir_ctrl_ecc;
    end
    if (dir_ctrl_inject_done) begin
      seen.injections++;
    end
  end

  // the control block drops the arm in the cycle after the injection
  always @(posedge clk) begin
    if (dir_ctrl_inject_done) ctrl_dir_inject_valid <= 1'b0;
  end

  task automatic fail(input string reason);
    $display("RESULT %s FAIL %s", test_name, reason);
    $fatal(1, "tb_dir_ecc: %s", reason);
  endtask

  task automatic expect_true(input logic condition, input string what);
    checks++;
    if (condition !== 1'b1) begin
      $display("%0t: check failed: %s", $time, what);
      errors++;
    end
  endtask

  // entries and codewords
  function automatic dir_entry_t pointer_entry(input logic [TagW-1:0] tag, input dir_state_e state,
                                               input int count, input int first_core);
    dir_entry_t entry;
    entry = '0;
    entry.tag.valid = 1'b1;
    entry.tag.tag = tag;
    entry.shr.state = state;
    entry.shr.mode = MODE_POINTER;
    entry.shr.count = CountW'(count);
    for (int p = 0; p < count && p < int'(NumPtrs); p++) begin
      entry.shr.ptr[p] = CoreW'(first_core + p);
    end
    return entry;
  endfunction

  function automatic dir_entry_t counted_entry(input logic [TagW-1:0] tag, input dir_state_e state,
                                               input int count, input int owner);
    dir_entry_t entry;
    entry = '0;
    entry.tag.valid = 1'b1;
    entry.tag.tag = tag;
    entry.shr.state = state;
    entry.shr.mode = MODE_COUNTED;
    entry.shr.count = CountW'(count);
    if (state != DST_S) entry.shr.ptr[0] = CoreW'(owner);
    return entry;
  endfunction

  function automatic dir_entry_t unknown_entry(input logic [TagW-1:0] tag, input logic valid);
    dir_entry_t entry;
    entry = '0;
    entry.tag.valid = valid;
    entry.tag.tag = valid ? tag : '0;
    entry.shr.mode = MODE_UNKNOWN;
    return entry;
  endfunction

  function automatic dir_entry_t marker_entry();
    return unknown_entry('0, 1'b0);
  endfunction

  function automatic dir_code_t encode(input dir_entry_t entry);
    return ref_encode_entry(tag_ref, shr_ref, entry);
  endfunction

  // entry bit numbering of the register map: bit 0 is pointer 0 bit 0,
  // bit 79 the top tag check bit
  function automatic dir_code_t flip(input dir_code_t code, input int bit_index);
    logic [EntryW-1:0] bits;
    bits = code;
    bits[bit_index] = ~bits[bit_index];
    return bits;
  endfunction

  // syndrome of one codeword of a stored entry
  function automatic logic [TagCheckW-1:0] syndrome_of(input dir_code_t code,
                                                       input ecc_word_e word);
    if (word == ECC_WORD_TAG) begin
      return ref_syndrome(tag_ref, RefMaxCodeW'({code.tag_word.check, code.tag_word.data}));
    end
    return ref_syndrome(shr_ref, RefMaxCodeW'({code.shr_word.check, code.shr_word.data}));
  endfunction

  function automatic logic [LaW-1:0] line_of(input int tag, input logic [SetW-1:0] set);
    return la_from(TagW'(tag), set);
  endfunction

  task automatic put_row(input logic [SetW-1:0] set, input dir_row_t row);
    door_bank = set_bank(set);
    door_row  = set_row(set);
    door_data = row;
    ->put_event;
    #1;
  endtask

  task automatic get_row(input logic [SetW-1:0] set, output dir_row_t row);
    door_bank = set_bank(set);
    door_row  = set_row(set);
    ->get_event;
    #1;
    row = door_data;
  endtask

  function automatic dir_row_t encode_row(input dir_entry_t entries[DirWays]);
    dir_row_t row;
    for (int w = 0; w < int'(DirWays); w++) row[w] = encode(entries[w]);
    return row;
  endfunction

  function automatic dir_issue_t make_issue(input dir_op_e op, input logic [LaW-1:0] line,
                                            input int core);
    dir_issue_t issue;
    issue = '0;
    issue.trk = TrkW'(17);
    issue.gen = 1'b1;
    issue.op = op;
    issue.cls = (op == OP_EVICT || op == OP_WRITEBACK || op == OP_BACK_INV ||
                 op == OP_MARK_CLEAR) ? CLS_EVICT : CLS_CORE;
    issue.line = line;
    issue.req_core = CoreW'(core);
    issue.req_txn = TxnW'(3);
    issue.lock_owned = (op == OP_BACK_INV);
    return issue;
  endfunction

  // one pass through an idle pipeline, with its slot drained afterwards
  task automatic run_pass(input dir_issue_t issue);
    seen = '{default: '0};
    @(negedge clk);
    trk_dir_issue_valid_d1 = 1'b1;
    trk_dir_issue_d1 = issue;
    @(negedge clk);
    trk_dir_issue_valid_d1 = 1'b0;
    trk_dir_issue_d1 = '0;
    repeat (8) @(negedge clk);
    expect_true(seen.disp_seen, "disposition seen");
  endtask

  task automatic expect_report(input int corr, input int uncorr);
    expect_true(seen.reports == 1, $sformatf("one report, seen %0d", seen.reports));
    expect_true(seen.report.corr == EccPassW'(corr), $sformatf(
                "corrected %0d, expected %0d", seen.report.corr, corr));
    expect_true(seen.report.uncorr == EccPassW'(uncorr), $sformatf(
                "uncorrectable %0d, expected %0d", seen.report.uncorr, uncorr));
    expect_true(seen.report.log_valid == (uncorr > 0), "log valid");
  endtask

  task automatic expect_log(input logic [SetW-1:0] set, input int way, input ecc_word_e word,
                            input logic marker, input logic [TagCheckW-1:0] syndrome);
    expect_true(seen.report.set == set, "log set");
    expect_true(seen.report.way == WayW'(way), $sformatf(
                "log way %0d, expected %0d", seen.report.way, way));
    expect_true(seen.report.word == word, "log word");
    expect_true(seen.report.marker == marker, "log marker");
    expect_true(seen.report.syndrome == syndrome, $sformatf(
                "log syndrome %h, expected %h", seen.report.syndrome, syndrome));
  endtask

  task automatic expect_row(input logic [SetW-1:0] set, input dir_row_t expected,
                            input string what);
    dir_row_t row;
    get_row(set, row);
    for (int w = 0; w < int'(DirWays); w++) begin
      if (row[w] !== expected[w]) begin
        $display("  way %0d holds %h, expected %h", w, row[w], expected[w]);
      end
    end
    expect_true(row === expected, what);
  endtask

  task automatic start_case(input string name);
    $display("case %s", name);
    trk_dir_locked_ways_d2 = '0;
    trk_dir_held_ways_d2 = '0;
    trk_dir_held_tags_d2 = '0;
    trk_dir_lock_held_d5 = 1'b0;
    trk_dir_bi_avail = 1'b1;
    mem_dir_wdb_avail = '1;
    ctrl_dir_retired_ways = '0;
  endtask

  // sets of the cases, each in its own bank and row
  function automatic logic [SetW-1:0] case_set(input int number);
    return SetW'(number * 37 + 5);
  endfunction

  function automatic void fill_empty(output dir_entry_t entries[DirWays]);
    for (int w = 0; w < int'(DirWays); w++) entries[w] = '0;
  endfunction

  // correctable errors on passes that write and that would not write
  task automatic case_correctable();
    dir_entry_t entries[DirWays];
    dir_entry_t expected_entries[DirWays];
    dir_row_t row;
    logic [SetW-1:0] set;

    // a read that writes its entry, with a flipped sharer bit in its own way and a
    // flipped tag check bit in another way
    start_case("correctable on a read");
    set = case_set(1);
    fill_empty(entries);
    entries[2] = pointer_entry(TagW'(100), DST_S, 1, 5);
    entries[7] = pointer_entry(TagW'(101), DST_EM, 1, 6);
    row = encode_row(entries);
    row[2] = flip(row[2], 12);
    row[7] = flip(row[7], 75);
    put_row(set, row);
    run_pass(make_issue(OP_READ_SHARED, line_of(100, set), 9));
    expect_true(seen.disp.disp == DISP_ACTIVE, "read active");
    expect_true(seen.mem_rd_valid, "read from memory");
    expect_report(2, 0);
    expected_entries = entries;
    expected_entries[2].shr.count = 2;
    expected_entries[2].shr.ptr[1] = 6'd9;
    expect_row(set, encode_row(expected_entries), "read row written corrected");

    // the error is counted once: the next read of the set finds a clean row
    run_pass(make_issue(OP_READ_SHARED, line_of(100, set), 10));
    expect_true(seen.reports == 0, "no second report");

    // an eviction notice from a core that is not listed writes nothing today
    start_case("correctable on a notice");
    set = case_set(2);
    fill_empty(entries);
    entries[4] = pointer_entry(TagW'(200), DST_S, 2, 5);
    row = encode_row(entries);
    row[4] = flip(row[4], 50);
    put_row(set, row);
    run_pass(make_issue(OP_EVICT, line_of(200, set), 20));
    expect_true(seen.disp.answer == ANS_EVICT_ACK, "notice answered");
    expect_true(seen.writes == 1, "notice writes the corrected row");
    expect_report(1, 0);
    expect_row(set, encode_row(entries), "notice row corrected");

    // a notice that misses in its set, with the error in an invalid way
    start_case("correctable on a missing notice");
    set = case_set(3);
    fill_empty(entries);
    entries[1] = pointer_entry(TagW'(300), DST_S, 1, 5);
    row = encode_row(entries);
    row[9] = flip(row[9], 72);
    put_row(set, row);
    run_pass(make_issue(OP_EVICT, line_of(301, set), 8));
    expect_true(seen.writes == 1, "missing notice writes the corrected row");
    expect_report(1, 0);
    expect_row(set, encode_row(entries), "missing notice row corrected");

    // a back-invalidation pass of the line's wait chain
    start_case("correctable on a back-invalidation");
    set = case_set(4);
    fill_empty(entries);
    entries[6] = pointer_entry(TagW'(400), DST_O, 3, 11);
    entries[11] = pointer_entry(TagW'(401), DST_S, 1, 12);
    row = encode_row(entries);
    row[11] = flip(row[11], 3);
    row[11] = flip(row[11], 60);
    put_row(set, row);
    run_pass(make_issue(OP_BACK_INV, line_of(400, set), 0));
    expect_true(seen.disp.disp == DISP_ACTIVE, "back-invalidation active");
    expect_true(seen.writes == 1, "back-invalidation writes the corrected row");
    expect_report(2, 0);
    get_row(set, row);
    expect_true(row[11] === encode(entries[11]), "other way corrected");

    // chained and replayed passes write nothing and count nothing
    start_case("correctable on chained and replayed passes");
    set = case_set(5);
    for (int w = 0; w < int'(DirWays); w++) begin
      entries[w] = pointer_entry(TagW'(500 + 4 * w), DST_S, 1, 5);
    end
    row = encode_row(entries);
    row[0] = flip(row[0], 30);
    put_row(set, row);
    trk_dir_lock_held_d5 = 1'b1;
    run_pass(make_issue(OP_READ_SHARED, line_of(500, set), 9));
    expect_true(seen.disp.disp == DISP_CHAINED, "chained");
    expect_true(seen.writes == 0 && seen.reports == 0, "chained pass silent");
    trk_dir_lock_held_d5   = 1'b0;
    trk_dir_locked_ways_d2 = '1;
    run_pass(make_issue(OP_READ_SHARED, line_of(501, set), 9));
    expect_true(seen.disp.disp == DISP_REPLAY, "replayed without a victim");
    expect_true(seen.writes == 0 && seen.reports == 0, "replayed pass silent");
    trk_dir_locked_ways_d2 = '0;
    run_pass(make_issue(OP_EVICT, line_of(502, set), 9));
    expect_report(1, 0);
    expect_row(set, encode_row(entries), "row corrected by the first active pass");
  endtask

  // uncorrectable sharer word, every mode and state, found by a pass of another line
  task automatic case_sharer();
    dir_entry_t entries[DirWays];
    dir_entry_t expected_entries[DirWays];
    dir_entry_t kinds[6];
    dir_row_t row;
    logic [SetW-1:0] set;
    kinds[0] = pointer_entry(TagW'(600), DST_S, 3, 20);
    kinds[1] = pointer_entry(TagW'(600), DST_EM, 1, 20);
    kinds[2] = pointer_entry(TagW'(600), DST_O, 2, 20);
    kinds[3] = counted_entry(TagW'(600), DST_S, 9, 0);
    kinds[4] = counted_entry(TagW'(600), DST_O, 12, 33);
    kinds[5] = unknown_entry(TagW'(600), 1'b1);
    for (int k = 0; k < 6; k++) begin
      start_case($sformatf("uncorrectable sharer word, kind %0d", k));
      set = case_set(10 + k);
      fill_empty(entries);
      entries[3] = kinds[k];
      entries[8] = pointer_entry(TagW'(601), DST_S, 1, 2);
      row = encode_row(entries);
      row[3] = flip(row[3], 31);
      row[3] = flip(row[3], 2 + k);
      put_row(set, row);
      run_pass(make_issue(OP_EVICT, line_of(601, set), 40));
      expect_report(0, 1);
      expect_log(set, 3, ECC_WORD_SHR, 1'b0, syndrome_of(row[3], ECC_WORD_SHR));
      expected_entries = entries;
      expected_entries[3] = unknown_entry(TagW'(600), 1'b1);
      expect_row(set, encode_row(expected_entries), "entry unknown with fresh check bits");

      // the next read of the line is served as unknown and heals the entry
      run_pass(make_issue(OP_READ_SHARED, line_of(600, set), 41));
      expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL, "full-ack broadcast");
      expect_true(seen.disp.mem_defer && seen.disp.data_capture, "dirty data to the home");
      expect_true(seen.reports == 0, "no second report");
    end

    // an invalid way whose sharer word is lost stays a marker
    start_case("uncorrectable sharer word of an invalid way");
    set = case_set(17);
    fill_empty(entries);
    entries[8] = pointer_entry(TagW'(620), DST_S, 1, 2);
    row = encode_row(entries);
    row[7] = flip(row[7], 30);
    row[7] = flip(row[7], 9);
    put_row(set, row);
    run_pass(make_issue(OP_EVICT, line_of(620, set), 40));
    expect_report(0, 1);
    expect_log(set, 7, ECC_WORD_SHR, 1'b1, syndrome_of(row[7], ECC_WORD_SHR));
    get_row(set, row);
    expect_true(row[7] === encode(marker_entry()), "way 7 is a marker");
    run_pass(make_issue(OP_READ_SHARED, line_of(621, set), 41));
    expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL, "misses served as unknown");

    // the line's own read finds the error and is served as unknown at once
    start_case("uncorrectable sharer word on the line's own read");
    set = case_set(16);
    fill_empty(entries);
    entries[5] = pointer_entry(TagW'(610), DST_EM, 1, 7);
    row = encode_row(entries);
    row[5] = flip(row[5], 0);
    row[5] = flip(row[5], 33);
    put_row(set, row);
    run_pass(make_issue(OP_READ_UNIQUE, line_of(610, set), 8));
    expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL, "own read broadcasts");
    expect_true(seen.disp.answer == ANS_NONE && seen.disp.state == GRANT_M, "granted M later");
    expect_report(0, 1);
    expect_log(set, 5, ECC_WORD_SHR, 1'b0, syndrome_of(row[5], ECC_WORD_SHR));
  endtask

  // uncorrectable tag word of an idle way and of a held way
  task automatic case_tag();
    dir_entry_t entries[DirWays];
    dir_entry_t expected_entries[DirWays];
    dir_row_t row;
    logic [SetW-1:0] set;

    start_case("uncorrectable tag word, idle way");
    set = case_set(20);
    fill_empty(entries);
    entries[6] = pointer_entry(TagW'(700), DST_EM, 1, 4);
    entries[2] = pointer_entry(TagW'(701), DST_S, 1, 4);
    row = encode_row(entries);
    row[6] = flip(row[6], 45);
    row[6] = flip(row[6], 77);
    put_row(set, row);
    run_pass(make_issue(OP_READ_SHARED, line_of(702, set), 12));
    expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL, "miss in a marked set broadcasts");
    expect_true(!seen.mem_rd_valid && seen.disp.mem_defer, "memory read after the acks");
    expect_true(seen.disp.way != 4'd6, "new entry not in the marker");
    expect_report(0, 1);
    expect_log(set, 6, ECC_WORD_TAG, 1'b1, syndrome_of(row[6], ECC_WORD_TAG));
    expected_entries = entries;
    expected_entries[6] = marker_entry();
    get_row(set, row);
    expect_true(row[6] === encode(marker_entry()), "way 6 is a marker");
    expect_true(row[2] === encode(entries[2]), "way 2 unchanged");

    // the lost line itself now misses and is served as unknown
    run_pass(make_issue(OP_READ_SHARED, line_of(700, set), 13));
    expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL, "lost line broadcasts");
    expect_true(seen.reports == 0, "marker is not an error");

    // a WriteBack that misses in the marked set is pulled, and a clean set answers done
    start_case("writeback missing in a marked set");
    run_pass(make_issue(OP_WRITEBACK, line_of(703, set), 14));
    expect_true(seen.disp.answer == ANS_WB_PULL && seen.disp.data_capture, "pulled");
    run_pass(make_issue(OP_WRITEBACK, line_of(703, case_set(21)), 14));
    expect_true(seen.disp.answer == ANS_WB_DONE, "done where no marker");

    // an eviction notice that misses is answered and changes nothing
    run_pass(make_issue(OP_EVICT, line_of(704, set), 15));
    expect_true(seen.disp.answer == ANS_EVICT_ACK && seen.writes == 0, "notice silent");

    // the marker never allocates, even when every other way is occupied
    start_case("marker never a victim");
    set = case_set(22);
    for (int w = 0; w < int'(DirWays); w++) begin
      entries[w] = pointer_entry(TagW'(720 + w), DST_S, (w == 3) ? 1 : 2, 30);
    end
    entries[9] = marker_entry();
    put_row(set, encode_row(entries));
    run_pass(make_issue(OP_READ_SHARED, line_of(790, set), 1));
    expect_true(seen.disp.disp == DISP_ACTIVE && seen.claim, "a victim is taken");
    expect_true(seen.disp.way == 4'd3, "fewest holders, not the marker");
    expect_true(seen.claim_line == line_of(723, set), "victim line");
    get_row(set, row);
    expect_true(row[9] === encode(marker_entry()), "marker kept");
    trk_dir_locked_ways_d2 = ~16'h0200;
    run_pass(make_issue(OP_READ_SHARED, line_of(791, set), 1));
    expect_true(seen.disp.disp == DISP_REPLAY && !seen.claim, "only the marker left: replay");

    // a held way gets its tag back from the tracker's line
    start_case("uncorrectable tag word, held way");
    set = case_set(23);
    fill_empty(entries);
    entries[10] = pointer_entry(TagW'(800), DST_EM, 1, 4);
    row = encode_row(entries);
    row[10] = flip(row[10], 41);
    row[10] = flip(row[10], 42);
    put_row(set, row);
    trk_dir_locked_ways_d2 = 16'h0400;
    trk_dir_held_ways_d2 = 16'h0400;
    trk_dir_held_tags_d2[10] = TagW'(800);
    run_pass(make_issue(OP_READ_SHARED, line_of(801, set), 12));
    expect_true(seen.snp_valid == 1'b0 && seen.mem_rd_valid, "no marker, normal miss");
    expect_report(0, 1);
    expect_log(set, 10, ECC_WORD_TAG, 1'b0, syndrome_of(row[10], ECC_WORD_TAG));
    get_row(set, row);
    expect_true(row[10] === encode(unknown_entry(TagW'(800), 1'b1)), "tag rebuilt, unknown");

    // the holder's own pass meets the same error and hits the rebuilt entry
    start_case("uncorrectable tag word, the holder's own pass");
    set = case_set(24);
    fill_empty(entries);
    entries[12] = pointer_entry(TagW'(810), DST_S, 2, 4);
    row = encode_row(entries);
    row[12] = flip(row[12], 70);
    row[12] = flip(row[12], 79);
    put_row(set, row);
    trk_dir_locked_ways_d2 = '0;
    trk_dir_held_ways_d2 = 16'h1000;
    trk_dir_held_tags_d2[12] = TagW'(810);
    run_pass(make_issue(OP_BACK_INV, line_of(810, set), 0));
    expect_true(seen.disp.way == 4'd12 && seen.way_line, "hit on the rebuilt way");
    expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL, "served as unknown");
    expect_report(0, 1);
    expect_log(set, 12, ECC_WORD_TAG, 1'b0, syndrome_of(row[12], ECC_WORD_TAG));
  endtask

  // marker clear
  task automatic case_clear();
    dir_entry_t entries[DirWays];
    dir_entry_t expected_entries[DirWays];
    dir_row_t row;
    logic [SetW-1:0] set;
    start_case("marker clear");
    set = case_set(30);
    fill_empty(entries);
    entries[1] = marker_entry();
    entries[9] = marker_entry();
    entries[4] = pointer_entry(TagW'(900), DST_O, 2, 6);
    entries[5] = unknown_entry(TagW'(901), 1'b1);
    put_row(set, encode_row(entries));
    run_pass(make_issue(OP_MARK_CLEAR, la_from('0, set), 0));
    expect_true(seen.disp.disp == DISP_ACTIVE && seen.writes == 1, "clear writes its row");
    expect_true(!seen.snp_valid && !seen.mem_rd_valid && !seen.claim, "clear sends nothing");
    expect_true(seen.reports == 0, "clear reports nothing");
    expected_entries = entries;
    expected_entries[1] = '0;
    expected_entries[9] = '0;
    expect_row(set, encode_row(expected_entries), "markers cleared, other ways kept");
    run_pass(make_issue(OP_READ_SHARED, line_of(902, set), 3));
    expect_true(!seen.snp_valid && seen.mem_rd_valid, "misses served normally again");

    start_case("marker clear of a set without markers");
    set = case_set(31);
    fill_empty(entries);
    entries[0] = pointer_entry(TagW'(910), DST_S, 1, 6);
    put_row(set, encode_row(entries));
    run_pass(make_issue(OP_MARK_CLEAR, la_from('0, set), 0));
    expect_true(seen.writes == 0, "nothing to clear, nothing written");

    // a clear that finds a correctable error writes it back and counts it
    start_case("marker clear with a correctable error");
    set = case_set(32);
    fill_empty(entries);
    entries[2] = marker_entry();
    row = encode_row(entries);
    row[2] = flip(row[2], 31);
    put_row(set, row);
    run_pass(make_issue(OP_MARK_CLEAR, la_from('0, set), 0));
    expect_report(1, 0);
    expected_entries = entries;
    expected_entries[2] = '0;
    expect_row(set, encode_row(expected_entries), "corrected marker cleared");
  endtask

  // injection into the next row written
  task automatic arm(input int way, input int bit0, input logic two, input int bit1);
    @(negedge clk);
    ctrl_dir_inject.way   = WayW'(way);
    ctrl_dir_inject.bit0  = EntryBitW'(bit0);
    ctrl_dir_inject.two   = two;
    ctrl_dir_inject.bit1  = EntryBitW'(bit1);
    ctrl_dir_inject_valid = 1'b1;
  endtask

  task automatic case_inject();
    dir_entry_t entries[DirWays];
    dir_entry_t expected_entries[DirWays];
    dir_row_t row;
    dir_row_t clean;
    logic [SetW-1:0] set;

    start_case("injection of one bit");
    set = case_set(40);
    fill_empty(entries);
    entries[5] = pointer_entry(TagW'(1000), DST_S, 1, 2);
    put_row(set, encode_row(entries));
    arm(5, 10, 1'b0, 0);
    // a pass that writes nothing leaves the injection armed
    run_pass(make_issue(OP_EVICT, line_of(1001, set), 9));
    expect_true(seen.injections == 0 && ctrl_dir_inject_valid, "still armed");
    run_pass(make_issue(OP_READ_SHARED, line_of(1000, set), 9));
    expect_true(seen.injections == 1 && !ctrl_dir_inject_valid, "injected once");
    expected_entries = entries;
    expected_entries[5].shr.count = 2;
    expected_entries[5].shr.ptr[1] = 6'd9;
    clean = encode_row(expected_entries);
    get_row(set, row);
    expect_true(row[5] === flip(clean[5], 10), "bit 10 of way 5 inverted");
    expect_true(row[4:0] === clean[4:0] && row[15:6] === clean[15:6], "other ways clean");
    run_pass(make_issue(OP_EVICT, line_of(1001, set), 9));
    expect_report(1, 0);
    expect_true(seen.injections == 0, "disarmed");
    expect_row(set, clean, "injected error corrected");

    start_case("injection of two bits in one codeword");
    set = case_set(41);
    fill_empty(entries);
    entries[3] = pointer_entry(TagW'(1100), DST_S, 1, 2);
    put_row(set, encode_row(entries));
    arm(3, 45, 1'b1, 50);
    run_pass(make_issue(OP_READ_SHARED, line_of(1101, set), 9));
    expect_true(seen.injections == 1, "injected");
    get_row(set, clean);
    run_pass(make_issue(OP_EVICT, line_of(1102, set), 9));
    expect_report(0, 1);
    expect_log(set, 3, ECC_WORD_TAG, 1'b1, syndrome_of(clean[3], ECC_WORD_TAG));

    start_case("injection of two bits in different codewords");
    set = case_set(42);
    fill_empty(entries);
    entries[0] = pointer_entry(TagW'(1200), DST_EM, 1, 2);
    put_row(set, encode_row(entries));
    arm(0, 3, 1'b1, 75);
    run_pass(make_issue(OP_READ_SHARED, line_of(1201, set), 9));
    expect_true(seen.injections == 1, "injected");
    run_pass(make_issue(OP_EVICT, line_of(1202, set), 9));
    expect_report(2, 0);

    // way 0 is the only free way, so the new entry goes there
    start_case("injection of the sharer word of a new entry");
    set = case_set(43);
    for (int w = 0; w < int'(DirWays); w++) begin
      entries[w] = pointer_entry(TagW'(1310 + w), DST_S, 1, w);
    end
    entries[0] = '0;
    put_row(set, encode_row(entries));
    arm(0, 33, 1'b1, 20);
    run_pass(make_issue(OP_READ_UNIQUE, line_of(1300, set), 9));
    expect_true(seen.injections == 1 && seen.disp.way == 4'd0, "new entry injected");
    get_row(set, clean);
    run_pass(make_issue(OP_READ_SHARED, line_of(1300, set), 10));
    expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL, "unknown after the error");
    expect_report(0, 1);
    expect_log(set, 0, ECC_WORD_SHR, 1'b0, syndrome_of(clean[0], ECC_WORD_SHR));
  endtask

  // several errors in one pass: counts and the lowest way, tag word first
  task automatic case_counting();
    dir_entry_t entries[DirWays];
    dir_row_t row;
    logic [SetW-1:0] set;
    start_case("counting and log fields");
    set = case_set(50);
    for (int w = 0; w < int'(DirWays); w++) begin
      entries[w] = pointer_entry(TagW'(1400 + w), DST_S, 1, w);
    end
    row = encode_row(entries);
    row[0] = flip(row[0], 7);
    row[2] = flip(row[2], 60);
    row[4] = flip(row[4], 10);
    row[4] = flip(row[4], 11);
    row[4] = flip(row[4], 55);
    row[4] = flip(row[4], 56);
    row[9] = flip(row[9], 20);
    row[9] = flip(row[9], 21);
    row[13] = flip(row[13], 40);
    row[13] = flip(row[13], 78);
    put_row(set, row);
    run_pass(make_issue(OP_EVICT, line_of(1499, set), 9));
    expect_report(4, 3);
    expect_log(set, 4, ECC_WORD_TAG, 1'b1, syndrome_of(row[4], ECC_WORD_TAG));

    run_pass(make_issue(OP_EVICT, line_of(1499, set), 9));
    expect_true(seen.reports == 0, "every error counted once");
  endtask

  // the issue of an I/O operation, with the bridge's slot for a write
  function automatic dir_issue_t io_issue(input dir_op_e op, input logic [LaW-1:0] line,
                                          input logic full);
    dir_issue_t issue;
    issue = make_issue(op, line, 2);
    if (op != OP_AMO) issue.cls = CLS_IO;
    if (op == OP_IO_WRITE) begin
      issue.slot_valid = 1'b1;
      issue.slot = WdbW'(5);
      issue.full = full;
    end
    return issue;
  endfunction

  // Issue a pass again while it is replayed, as its tracker does. Every pass
  // must become active within a few issues when every resource is offered.
  localparam int unsigned MaxIssues = 4;

  task automatic run_until_active(input dir_issue_t issue, output int issues, output seen_t first);
    issues = 0;
    do begin
      run_pass(issue);
      if (issues == 0) first = seen;
      issues++;
    end while (seen.disp.disp == DISP_REPLAY && issues < MaxIssues);
    expect_true(seen.disp.disp == DISP_ACTIVE, $sformatf(
                "active within %0d issues, last disposition %s", MaxIssues, seen.disp.disp.name()));
  endtask

  // A set of sixteen lines, line k held in E by core k. An I/O read, I/O write or
  // atomic of another line finds a lost tag in way w and is served as unknown.
  // It must leave every other way as it was, the marker included.
  task automatic case_marked_no_alloc();
    dir_entry_t entries[DirWays];
    dir_entry_t expected_entries[DirWays];
    dir_row_t row;
    logic [SetW-1:0] set;
    dir_op_e ops[4] = '{OP_IO_READ, OP_IO_WRITE, OP_IO_WRITE, OP_AMO};
    int ways[2] = '{5, 0};
    int number;

    number = 60;
    foreach (ways[k]) begin
      foreach (ops[o]) begin
        dir_issue_t issue;
        int lost;
        string kind;
        lost = ways[k];
        kind = ops[o].name();
        if (o == 1) kind = {kind, " full"};
        if (o == 2) kind = {kind, " partial"};
        start_case($sformatf("marked miss of %s, tag lost in way %0d", kind, lost));
        set = case_set(number);
        number++;
        for (int w = 0; w < int'(DirWays); w++) begin
          entries[w] = pointer_entry(TagW'(2000 + w), DST_EM, 1, w);
        end
        row = encode_row(entries);
        row[lost] = flip(row[lost], 45);
        row[lost] = flip(row[lost], 77);
        put_row(set, row);
        issue = io_issue(ops[o], line_of(2099, set), (o == 1));
        run_pass(issue);
        expect_true(seen.disp.disp == DISP_ACTIVE && seen.snp_valid && seen.snp.bcast == BC_FULL,
                    "served as unknown");
        expect_true(!seen.way_line, "no line recorded");
        expect_report(0, 1);
        expect_log(set, lost, ECC_WORD_TAG, 1'b1, syndrome_of(row[lost], ECC_WORD_TAG));
        expected_entries = entries;
        expected_entries[lost] = marker_entry();
        expect_row(set, encode_row(expected_entries), "only the lost way changed, to a marker");

        // the same operation again, in a clean marked set, writes nothing
        run_pass(issue);
        expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL && seen.writes == 0,
                    "second marked miss writes nothing");
        expect_row(set, encode_row(expected_entries), "row unchanged");

        if (lost != 0) begin
          // line 0 keeps its entry and is forwarded by its owner
          run_pass(make_issue(OP_READ_SHARED, line_of(2000, set), 40));
          expect_true(seen.disp.disp == DISP_ACTIVE && seen.way_line && seen.disp.way == 4'd0,
                      "line 0 hits way 0");
          expect_true(
              seen.snp_valid && seen.snp.bcast == BC_NONE && seen.snp.fwd_valid &&
                      seen.snp.fwd_op == SNP_FWD_SHARED && seen.snp.fwd_core == 6'd0,
              "forwarded by core 0");
        end else begin
          // line 0 was lost with the marker, so its WriteBack is pulled
          run_pass(make_issue(OP_WRITEBACK, line_of(2000, set), 0));
          expect_true(seen.disp.answer == ANS_WB_PULL && seen.disp.data_capture,
                      "WriteBack of the lost line pulled");
          expect_true(seen.writes == 0, "pull writes nothing");
          if (o == 0) begin
            int issues;
            seen_t first;
            run_until_active(make_issue(OP_READ_SHARED, line_of(2000, set), 40), issues, first);
            expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL && !seen.mem_rd_valid,
                        "lost line read by a full-ack broadcast, not from memory");
          end
        end
      end
    end
  endtask

  // Fifteen lines held in E and a marker made from an invalid way, so no line was
  // lost and the set is full. A ReadShared of another line needs a slot of its own
  // and one for its victim's owner.
  task automatic case_marked_full_set();
    dir_entry_t entries[DirWays];
    dir_entry_t expected_entries[DirWays];
    dir_row_t row;
    logic [SetW-1:0] set;
    dir_op_e ops[3] = '{OP_IO_WRITE, OP_IO_WRITE, OP_AMO};
    int issues;
    seen_t first;
    int victim;

    for (int variant = 0; variant < 4; variant++) begin
      start_case($sformatf("full set with a marker made from an invalid way, variant %0d", variant
                 ));
      set = case_set(70 + variant);
      for (int w = 0; w < int'(DirWays); w++) begin
        entries[w] = pointer_entry(TagW'(3000 + w), DST_EM, 1, w);
      end
      entries[15] = '0;
      row = encode_row(entries);
      row[15] = flip(row[15], 3);
      row[15] = flip(row[15], 20);
      put_row(set, row);
      run_pass(io_issue(OP_IO_READ, line_of(3099, set), 1'b0));
      expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL, "i/o read served as unknown");
      expect_report(0, 1);
      expect_log(set, 15, ECC_WORD_SHR, 1'b1, syndrome_of(row[15], ECC_WORD_SHR));
      expected_entries = entries;
      expected_entries[15] = marker_entry();
      expect_row(set, encode_row(expected_entries), "invalid way now a marker, lines kept");

      if (variant < 3) begin
        // an I/O write or atomic of another line leaves line 0 to its owner
        run_pass(io_issue(ops[variant], line_of(3098, set), (variant == 0)));
        expect_true(seen.snp_valid && seen.snp.bcast == BC_FULL && seen.writes == 0, $sformatf(
                    "%s served as unknown, nothing written", ops[variant].name()));
        expect_row(set, encode_row(expected_entries), "row unchanged");
        run_pass(make_issue(OP_READ_SHARED, line_of(3000, set), 41));
        expect_true(
            seen.snp_valid && seen.snp.bcast == BC_NONE && seen.snp.fwd_valid &&
                    seen.snp.fwd_core == 6'd0,
            "line 0 forwarded by core 0");
        continue;
      end

      // every line read by a second core, each answered
      for (int w = 0; w < 15; w++) begin
        run_pass(make_issue(OP_READ_SHARED, line_of(3000 + w, set), 20 + w));
        expect_true(seen.disp.disp == DISP_ACTIVE && seen.disp.way == WayW'(w), $sformatf(
                    "second reader of way %0d served", w));
        expected_entries[w].shr.state  = DST_O;
        expected_entries[w].shr.count  = 2;
        expected_entries[w].shr.ptr[1] = CoreW'(20 + w);
      end
      expect_row(set, encode_row(expected_entries), "two holders in every line");

      // the miss of core 60 is served as unknown after its victim's back-invalidation
      run_until_active(make_issue(OP_READ_SHARED, line_of(3097, set), 60), issues, first);
      expect_true(
          seen.snp_valid && seen.snp.bcast == BC_FULL && seen.disp.data_capture &&
                  seen.disp.mem_defer,
          "served by a full-ack broadcast");
      expect_true(first.claim, "victim claimed by the first issue");
      victim = -1;
      for (int w = 0; w < 15; w++) if (first.claim_line == line_of(3000 + w, set)) victim = w;
      expect_true(victim >= 0, "victim is one of the fifteen lines");
      expect_true(
          first.bi_valid && first.bi.data_capture && first.bi_snp_valid &&
                  first.bi_snp.fwd_valid && first.bi_snp.fwd_op == SNP_TO_HOME &&
                  first.bi_snp.slot == OfferSlot && first.takes == 1,
          "victim's owner recalled into the offered slot");
      expect_true(seen.disp.way == WayW'(victim) && seen.way_line, "miss takes the freed way");
      expect_true(seen.takes == 1 && seen.disp.slot == OfferSlot, "miss takes its own slot");
      if (victim >= 0) begin
        expected_entries[victim] = pointer_entry(TagW'(3097), DST_EM, 1, 60);
        expect_row(set, encode_row(expected_entries), "new entry in the victim's way");
      end
      $display("  served after %0d issues, victim way %0d", issues, victim);
    end
  endtask

  initial begin
    int unsigned init_cycles;
    test_name = "dir_ecc";
    errors = 0;
    checks = 0;
    tag_ref = ref_code_build(TagDataW);
    shr_ref = ref_code_build(ShrDataW);
    rst_n = 1'b0;
    trk_dir_issue_valid_d1 = 1'b0;
    trk_dir_issue_d1 = '0;
    ctrl_dir_inject_valid = 1'b0;
    ctrl_dir_inject = '0;
    start_case("reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    init_cycles = 0;
    while (!dir_init_done) begin
      @(negedge clk);
      init_cycles++;
      if (init_cycles > DirRows + 10) fail("directory clear did not finish");
    end

    case_correctable();
    case_sharer();
    case_tag();
    case_clear();
    case_inject();
    case_counting();
    case_marked_no_alloc();
    case_marked_full_set();

    $display("%0d checks, %0d failed", checks, errors);
    if (errors != 0) fail($sformatf("%0d checks failed", errors));
    $display("RESULT %s PASS", test_name);
    $finish;
  end

  initial begin
    #200000;
    fail("watchdog");
  end

endmodule
