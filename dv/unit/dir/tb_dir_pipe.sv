`timescale 1ns / 1ps

module tb_dir_pipe;
  import lhn_pkg::*;
  import tb_dir_pkg::*;

  localparam int unsigned Cycles = 12000;
  localparam int unsigned DrainCycles = 40;
  localparam int unsigned MacroW = 256;
  localparam int unsigned NumMacros = DirRowW / MacroW;
  localparam int unsigned NumTags = 22;
  localparam int unsigned NumSets = 10;
  localparam int unsigned MarkClearRate = 32;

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
  logic          [     HtagW-1:0]           trk_dir_bi_htag;
  logic          [NumClasses-1:0]           mem_dir_wdb_avail;
  logic          [      WdbW-1:0]           mem_dir_wdb_slot;
  logic                                     dir_trk_hazard_d5;
  logic                                     dir_trk_bi_claim_d5;
  logic          [       LaW-1:0]           dir_trk_bi_line_d5;
  logic                                     dir_trk_disp_valid_d6;
  dir_trk_disp_t                            dir_trk_disp_d6;
  logic          [      SetW-1:0]           dir_trk_way_set_d5;
  logic          [      WayW-1:0]           dir_trk_way_d5;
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
  cls_e                                     dir_mem_wdb_take_cls_d6;
  logic                                     dir_ctrl_ecc_valid;
  ecc_report_t                              dir_ctrl_ecc;
  logic                                     dir_ctrl_inject_done;
  logic                                     trk_dir_pass_valid_d1;
  logic          [   DirWays-1:0]           trk_dir_walk_ways_d2;
  logic                                     trk_dir_walk_room;
  logic                                     dir_trk_bi_queue_d5;
  logic          [      WayW-1:0]           dir_trk_bi_way_d5;
  logic                                     dir_bi_walk_valid_d5;
  logic                                     dir_bi_walk_replay_d5;
  logic          [      SetW-1:0]           dir_bi_walk_set_d5;
  logic          [        WayW:0]           dir_bi_walk_left_d5;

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
      .trk_dir_bi_htag        (trk_dir_bi_htag),
      .mem_dir_wdb_avail      (mem_dir_wdb_avail),
      .mem_dir_wdb_slot       (mem_dir_wdb_slot),
      .dir_trk_hazard_d5      (dir_trk_hazard_d5),
      .dir_trk_bi_claim_d5    (dir_trk_bi_claim_d5),
      .dir_trk_bi_line_d5     (dir_trk_bi_line_d5),
      .dir_trk_disp_valid_d6  (dir_trk_disp_valid_d6),
      .dir_trk_disp_d6        (dir_trk_disp_d6),
      .dir_trk_way_set_d5     (dir_trk_way_set_d5),
      .dir_trk_way_d5         (dir_trk_way_d5),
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
      .dir_mem_wdb_take_cls_d6(dir_mem_wdb_take_cls_d6),
      .dir_ctrl_ecc_valid     (dir_ctrl_ecc_valid),
      .dir_ctrl_ecc           (dir_ctrl_ecc),
      .ctrl_dir_inject_valid  (1'b0),
      .ctrl_dir_inject        ('0),
      .dir_ctrl_inject_done   (dir_ctrl_inject_done),
      .trk_dir_pass_valid_d1  (trk_dir_pass_valid_d1),
      .trk_dir_walk_ways_d2   (trk_dir_walk_ways_d2),
      .trk_dir_walk_room      (trk_dir_walk_room),
      .dir_trk_bi_queue_d5    (dir_trk_bi_queue_d5),
      .dir_trk_bi_way_d5      (dir_trk_bi_way_d5),
      .dir_bi_walk_valid_d5   (dir_bi_walk_valid_d5),
      .dir_bi_walk_replay_d5  (dir_bi_walk_replay_d5),
      .dir_bi_walk_set_d5     (dir_bi_walk_set_d5),
      .dir_bi_walk_left_d5    (dir_bi_walk_left_d5)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // one operation as the model sees it
  typedef struct {
    logic                         valid;
    dir_issue_t                   issue;
    logic                         hazard;
    dir_row_t                     snap;
    logic                         snap_corrected;
    logic [DirWays-1:0]           locked;
    logic [DirWays-1:0]           held;
    logic [DirWays-1:0][TagW-1:0] held_tags;
    disp_e                        disp;
    logic                         active;
    logic                         write;
    logic [WayW-1:0]              way;
    dir_entry_t                   entry;
    enc_out_t                     enc;
    logic                         claim;
    logic [WayW-1:0]              victim_way;
    logic [LaW-1:0]               victim_line;
    dir_shr_t                     victim_shr;
    logic                         victim_slot;
    logic [HtagW-1:0]             bi_htag;
    logic                         take;
    logic [WdbW-1:0]              slot;
    logic                         hit;
    logic                         marked;
    logic [DirWays-1:0]           bad_ways;
    int                           corr;
    int                           uncorr;
    int                           log_way;
    logic                         pass;
    logic [DirWays-1:0]           walk_ways;
    logic                         queue;
    logic [WayW:0]                left;
    logic                         way_write;
    logic [DirWays-1:0]           clear;
    int                           hit_way;
    int                           victim;
    logic [DirWays-1:0]           valid_ways;
    logic                         needs_bi;
    logic                         weighed;
    logic                         walk_bi;
    logic                         still;
    int                           pick;
    logic                         pick_slot;
    logic [DirWays-1:0]           markers_read;
    logic [DirWays-1:0]           retired;
  } model_op_t;

  // model state
  ref_code_t                      tag_ref;
  ref_code_t                      shr_ref;
  logic          [   DirRowW-1:0] ram_model           [DirBanks] [DirRows];
  dir_entry_t                     golden              [ DirSets] [DirWays];
  logic                           bad_tag             [ DirSets] [DirWays];
  dir_tag_word_t                  bad_tag_word        [ DirSets] [DirWays];
  logic                           slot_valid          [DirBanks];
  logic          [      RowW-1:0] slot_row            [DirBanks];
  dir_row_t                       slot_data           [DirBanks];
  model_op_t                      stage               [     2:6];
  int                             victim_start;
  logic                           report_due;
  ecc_report_t                    report_expected;
  int unsigned                    n_reports;
  int unsigned                    n_rebuilt;
  int unsigned                    n_rebuilt_hits;

  // stimulus pools
  logic          [      TagW-1:0] tag_pool            [ NumTags];
  logic          [      SetW-1:0] set_pool            [ NumSets];
  string                          mode;
  string                          test_name;
  int unsigned                    seed;
  int unsigned                    errors;
  logic          [    NumWdb-1:0] wdb_free;
  logic          [      WdbW-1:0] previous_slot;
  logic          [NumClasses-1:0] previous_avail;
  bit                             trace;
  bit                             refuse_on_take;

  // coverage counters
  int unsigned                    n_issued;
  int unsigned                    n_active;
  int unsigned                    n_writes;
  int unsigned                    n_stage_hazard;
  int unsigned                    n_slot_hazard;
  int unsigned                    n_port_conflict;
  int unsigned                    n_chained;
  int unsigned                    n_no_victim;
  int unsigned                    n_retired_replay;
  int unsigned                    n_no_bi;
  int unsigned                    n_slot_replay;
  int unsigned                    n_class_replay;
  int unsigned                    n_takes             [       3];
  int unsigned                    n_claims;
  int unsigned                    n_claim_slot;
  int unsigned                    n_corrected_writes;
  int unsigned                    n_injected;
  int unsigned                    n_invalidations;
  int unsigned                    n_mismatch_rows;
  int unsigned                    n_double_injected;
  int unsigned                    n_marked_ops;
  int unsigned                    n_marked_pulls;
  int unsigned                    n_weighed;
  int unsigned                    n_counted_written;
  int unsigned                    n_unknown_written;
  int unsigned                    n_bcast_disp        [       3];
  int unsigned                    n_bcast_victims     [       3];
  int unsigned                    n_passes            [       2];
  int unsigned                    n_pass_claims       [       2];
  int unsigned                    n_pass_queues       [       2];
  int unsigned                    n_pass_left;
  int unsigned                    n_pass_replays;
  int unsigned                    n_pass_no_room;
  int unsigned                    n_pass_skipped;
  int unsigned                    n_pass_repairs;
  int unsigned                    n_pass_queue_writes;
  int unsigned                    n_walk_bi_match;
  int unsigned                    n_walk_bi_stale;
  int unsigned                    n_walk_bi_repairs;
  int unsigned                    n_retired_changes;
  int unsigned                    n_clear_passes;
  int unsigned                    n_clear_writes;
  int unsigned                    n_markers_cleared;
  int unsigned                    n_marked_no_alloc;
  int unsigned                    n_victim_first;

  // backdoor to the behavioural macros
  event                           inject_event;
  event                           compare_event;
  event                           scramble_event;
  logic          [     BankW-1:0] inject_bank;
  logic          [      RowW-1:0] inject_row;
  int unsigned                    inject_pos;
  int unsigned                    inject_pos2;
  logic                           inject_two;

  for (genvar bank = 0; bank < DirBanks; bank++) begin : g_hook_bank
    for (genvar macro = 0; macro < NumMacros; macro++) begin : g_hook_macro
      always @(inject_event) begin
        if (inject_bank == bank && inject_pos / MacroW == macro) begin
          u_dut.g_bank[bank].u_bank.g_macro[macro].u_ram.mem_q[inject_row][inject_pos % MacroW] =
              ~u_dut.g_bank[bank].u_bank.g_macro[macro].u_ram.mem_q[inject_row][inject_pos % MacroW];
        end
        if (inject_two && inject_bank == bank && inject_pos2 / MacroW == macro) begin
          u_dut.g_bank[bank].u_bank.g_macro[macro].u_ram.mem_q[inject_row][inject_pos2 % MacroW] =
              ~u_dut.g_bank[bank].u_bank.g_macro[macro].u_ram.mem_q[inject_row][inject_pos2 % MacroW];
        end
      end
      always @(scramble_event) begin
        for (int row = 0; row < int'(DirRows); row++) begin
          u_dut.g_bank[bank].u_bank.g_macro[macro].u_ram.mem_q[row] = {8{$urandom()}};
        end
      end
      always @(compare_event) begin
        for (int row = 0; row < int'(DirRows); row++) begin
          if (u_dut.g_bank[bank].u_bank.g_macro[macro].u_ram.mem_q[row] !==
              ram_model[bank][row][macro*MacroW+:MacroW]) begin
            if (n_mismatch_rows < 5) begin
              $display("ram bank %0d row %0d macro %0d differs from the model", bank, row, macro);
            end
            n_mismatch_rows++;
          end
        end
      end
    end
  end

  task automatic fail(input string reason);
    $display("RESULT %s FAIL %s", test_name, reason);
    $fatal(1, "tb_dir_pipe: %s", reason);
  endtask

  task automatic mismatch(input string what);
    $display("%0t: mismatch: %s", $time, what);
    errors++;
    if (errors > 10) fail("too many mismatches");
  endtask

  function automatic model_op_t empty_op();
    model_op_t op;
    op.valid = 1'b0;
    op.issue = '0;
    op.hazard = 1'b0;
    op.snap = '0;
    op.snap_corrected = 1'b0;
    op.locked = '0;
    op.held = '0;
    op.held_tags = '0;
    op.disp = DISP_REPLAY;
    op.active = 1'b0;
    op.write = 1'b0;
    op.way = '0;
    op.entry = '0;
    op.enc = '0;
    op.claim = 1'b0;
    op.victim_way = '0;
    op.victim_line = '0;
    op.victim_shr = '0;
    op.victim_slot = 1'b0;
    op.bi_htag = '0;
    op.take = 1'b0;
    op.hit = 1'b0;
    op.marked = 1'b0;
    op.bad_ways = '0;
    op.corr = 0;
    op.uncorr = 0;
    op.log_way = 0;
    op.pass = 1'b0;
    op.walk_ways = '0;
    op.queue = 1'b0;
    op.left = '0;
    op.way_write = 1'b0;
    op.clear = '0;
    op.hit_way = -1;
    op.victim = -1;
    op.valid_ways = '0;
    op.needs_bi = 1'b0;
    op.weighed = 1'b0;
    op.walk_bi = 1'b0;
    op.still = 1'b0;
    op.pick = -1;
    op.pick_slot = 1'b0;
    op.markers_read = '0;
    op.retired = '0;
    return op;
  endfunction

  function automatic logic [SetW-1:0] op_set(input model_op_t op);
    return la_set(op.issue.line);
  endfunction

  function automatic dir_row_t encode_row(input logic [SetW-1:0] set);
    dir_row_t row;
    for (int w = 0; w < int'(DirWays); w++) begin
      dir_code_t code;
      code = ref_encode_entry(tag_ref, shr_ref, golden[set][w]);
      // an uncorrectable tag word is written back as it was read
      if (bad_tag[set][w]) code.tag_word = bad_tag_word[set][w];
      row[w] = code;
    end
    return row;
  endfunction

  function automatic logic [DirWays-1:0] sparse_mask(input int unsigned n);
    logic [DirWays-1:0] mask;
    for (int w = 0; w < int'(DirWays); w++) mask[w] = ($urandom_range(n - 1) == 0);
    return mask;
  endfunction

  // random operation on the pools
  function automatic dir_issue_t random_issue();
    dir_issue_t  issue;
    int unsigned pick;
    issue = '0;
    pick  = $urandom_range(99);
    if (pick < 35) issue.op = OP_READ_SHARED;
    else if (pick < 55) issue.op = OP_READ_UNIQUE;
    else if (pick < 70) issue.op = OP_EVICT;
    else if (pick < 82) issue.op = OP_WRITEBACK;
    else if (pick < 87) issue.op = OP_AMO;
    else if (pick < 93) issue.op = OP_IO_READ;
    else issue.op = OP_IO_WRITE;
    issue.cls = (issue.op == OP_EVICT || issue.op == OP_WRITEBACK) ? CLS_EVICT :
                (issue.op == OP_IO_READ || issue.op == OP_IO_WRITE) ? CLS_IO : CLS_CORE;
    issue.trk = TrkW'($urandom_range(NumTrk - 1));
    issue.gen = 1'($urandom());
    issue.line = la_from(tag_pool[$urandom_range(NumTags-1)], set_pool[$urandom_range(NumSets-1)]);
    issue.req_core = CoreW'($urandom_range(7));
    issue.req_txn = TxnW'($urandom());
    issue.lock_owned = 1'($urandom());
    // a back-invalidation queued by a pass carries the kind of its walk
    if ($urandom_range(19) == 0) begin
      issue.op  = ($urandom_range(1) == 0) ? OP_SWEEP : OP_SCAN;
      issue.cls = CLS_EVICT;
    end
    return issue;
  endfunction

  // a marker clear goes to a set with a marker half of the time, as after an error report
  function automatic dir_issue_t random_pass();
    dir_issue_t issue;
    issue = '0;
    if ($urandom_range(MarkClearRate - 1) == 0) issue.op = OP_MARK_CLEAR;
    else issue.op = ($urandom_range(1) == 0) ? OP_SWEEP : OP_SCAN;
    issue.cls  = CLS_EVICT;
    issue.line = la_from('0, set_pool[$urandom_range(NumSets-1)]);
    if (issue.op == OP_MARK_CLEAR && $urandom_range(1) == 0) begin
      for (int s = 0; s < int'(NumSets); s++) begin
        for (int w = 0; w < int'(DirWays); w++) begin
          if (!bad_tag[set_pool[s]][w] && entry_is_marker(golden[set_pool[s]][w])) begin
            issue.line = la_from('0, set_pool[s]);
          end
        end
      end
    end
    issue.req_core = CoreW'($urandom_range(7));
    return issue;
  endfunction

  // the entry names the core in a pointer, or as owner of a counted entry
  function automatic logic entry_names(input dir_shr_t shr, input logic [CoreW-1:0] core);
    if (shr.mode == MODE_POINTER) begin
      for (int i = 0; i < int'(NumPtrs); i++) begin
        if (int'(shr.count) > i && shr.ptr[i] == core) return 1'b1;
      end
      return 1'b0;
    end
    if (shr.mode == MODE_COUNTED) return (shr.state != DST_S) && (shr.ptr[0] == core);
    return 1'b0;
  endfunction

  // ways a sweep or scan acts on, with the retired mask sampled in d3
  function automatic logic [DirWays-1:0] walk_matches(
      input dir_issue_t issue, input logic [SetW-1:0] set, input logic [DirWays-1:0] bad_ways,
      input logic [DirWays-1:0] retired);
    logic [DirWays-1:0] match;
    for (int w = 0; w < int'(DirWays); w++) begin
      match[w] = golden[set][w].tag.valid && !bad_ways[w] &&
          ((issue.op == OP_SWEEP && retired[w]) ||
           (issue.op == OP_SCAN && entry_names(golden[set][w].shr, issue.req_core)));
    end
    return match;
  endfunction

  task automatic inject_error();
    logic [SetW-1:0] set;
    int way;
    logic tag_word;
    int bit_index;
    int base;
    int width;
    logic [RefMaxCodeW-1:0] word;
    ref_code_t code;
    set = set_pool[$urandom_range(NumSets-1)];
    way = $urandom_range(DirWays - 1);
    if (bad_tag[set][way]) return;
    tag_word = 1'($urandom());
    code = tag_word ? tag_ref : shr_ref;
    width = tag_word ? TagWordW : ShrWordW;
    base = way * EntryW + (tag_word ? ShrWordW : 0);
    word = '0;
    for (int p = 0; p < width; p++) word[p] = ram_model[set_bank(set)][set_row(set)][base+p];
    if (ref_syndrome(code, word) != 0) return;
    bit_index = $urandom_range(width - 1);
    inject_bank = set_bank(set);
    inject_row = set_row(set);
    inject_pos = base + bit_index;
    inject_two = 1'b0;
    ram_model[inject_bank][inject_row][inject_pos] = ~ram_model[inject_bank][inject_row][inject_pos];
    ->inject_event;
    n_injected++;
  endtask

  // Two bits of one tag word, in a set that no operation holds in flight
  // and no posted write covers, so that every later read sees the error.
  task automatic inject_double_error();
    logic [SetW-1:0] set;
    int way;
    int first;
    int second;
    int base;
    logic [RefMaxCodeW-1:0] word;
    dir_code_t code;
    set = set_pool[$urandom_range(NumSets-1)];
    way = $urandom_range(DirWays - 1);
    if (bad_tag[set][way]) return;
    for (int st = 2; st <= 5; st++) if (stage[st].valid && op_set(stage[st]) == set) return;
    if (slot_valid[set_bank(set)] && slot_row[set_bank(set)] == set_row(set)) return;
    base = way * EntryW + ShrWordW;
    word = '0;
    for (int p = 0; p < int'(TagWordW); p++)
      word[p] = ram_model[set_bank(set)][set_row(set)][base+p];
    if (ref_syndrome(tag_ref, word) != 0) return;
    first = $urandom_range(TagWordW - 1);
    second = (first + 1 + $urandom_range(TagWordW - 2)) % TagWordW;
    inject_bank = set_bank(set);
    inject_row = set_row(set);
    inject_pos = base + first;
    inject_pos2 = base + second;
    inject_two = 1'b1;
    ram_model[inject_bank][inject_row][inject_pos] = ~ram_model[inject_bank][inject_row][inject_pos];
    ram_model[inject_bank][inject_row][inject_pos2] =
        ~ram_model[inject_bank][inject_row][inject_pos2];
    ->inject_event;
    code = ram_model[set_bank(set)][set_row(set)][way*EntryW+:EntryW];
    bad_tag[set][way] = 1'b1;
    bad_tag_word[set][way] = code.tag_word;
    n_double_injected++;
  endtask

  // d6: compare the dispatch with the operation decided in d5
  task automatic check_d6();
    model_op_t op;
    enc_out_t victim_enc;
    dir_issue_t victim_issue;
    dir_trk_disp_t expected;
    snp_disp_t expected_snp;
    op = stage[6];
    if (dir_trk_disp_valid_d6 !== (op.valid && !op.pass)) mismatch("disposition valid");
    if (op.valid && !op.pass) begin
      expected = '0;
      expected.trk = op.issue.trk;
      expected.disp = op.disp;
      expected.set = op_set(op);
      if (op.active) begin
        expected.way = op.way;
        expected.acks = op.enc.acks;
        expected.mem_read = op.enc.mem_read;
        expected.data_capture = op.enc.need_slot;
        expected.slot = op.enc.need_slot ? op.slot : '0;
        expected.answer = op.enc.answer;
        expected.state = op.enc.state;
        expected.comp_follows = op.enc.comp_follows;
        expected.bcast = op.enc.bcast;
        expected.mem_defer = op.enc.mem_defer;
        expected.owner_valid = op.enc.owner_valid;
        expected.owner = op.enc.owner;
        expected.inv_valid = op.enc.inv_valid;
        expected.inv_core = op.enc.inv_core;
        n_bcast_disp[op.enc.bcast]++;
        if (!op.hit && op.marked) begin
          n_marked_ops++;
          if (op.enc.answer == ANS_WB_PULL) n_marked_pulls++;
        end
      end else begin
        expected.way = dir_trk_disp_d6.way;
      end
      if (dir_trk_disp_d6 !== expected) begin
        mismatch($sformatf("disposition %p expected %p", dir_trk_disp_d6, expected));
      end
    end

    // operation dispatch, the snoop carries the line offered in d5
    if (dir_snp_valid_d6 !== (op.valid && op.active && op.enc.snp_valid)) mismatch("snoop valid");
    if (dir_snp_valid_d6) begin
      expected_snp = op.enc.snp;
      expected_snp.slot = op.slot;
      if (dir_snp_disp_d6 !== expected_snp) mismatch("snoop dispatch");
    end
    if (dir_mem_rd_valid_d6 !== (op.valid && op.active && op.enc.mem_read))
      mismatch("mem read valid");
    if (dir_mem_rd_valid_d6 && dir_mem_rd_d6 !== op.enc.mem_rd) mismatch("mem read dispatch");
    if (dir_mem_wdb_take_d6 !== (op.valid && op.take)) mismatch("slot take");
    // a victim or a pass takes an eviction-class line, an operation one of its own class
    if (op.valid && op.take) begin
      cls_e take_cls;
      take_cls = (op.victim_slot || op.pass) ? CLS_EVICT : op.issue.cls;
      n_takes[take_cls]++;
      if (dir_mem_wdb_take_cls_d6 !== take_cls) begin
        mismatch(
            $sformatf(
            "slot taken for class %s, expected %s", dir_mem_wdb_take_cls_d6.name(), take_cls.name()
            ));
      end
    end

    // back-invalidation of the victim
    victim_issue = '0;
    victim_issue.trk = op.bi_htag[TrkW-1:0];
    victim_issue.gen = op.bi_htag[TrkW];
    victim_issue.cls = CLS_EVICT;
    victim_issue.op = OP_BACK_INV;
    victim_issue.line = op.victim_line;
    victim_issue.lock_owned = 1'b1;
    victim_enc = enc_double(victim_issue, 1'b1, op.victim_shr, 1'b0, op.slot);
    if (dir_trk_bi_valid_d6 !== (op.valid && op.claim)) mismatch("back-invalidation valid");
    if (op.valid && op.claim) begin
      if (victim_enc.need_slot != op.victim_slot) mismatch("model victim slot prediction");
      expected = '0;
      expected.trk = op.bi_htag[TrkW-1:0];
      expected.disp = DISP_ACTIVE;
      expected.set = op_set(op);
      expected.way = op.victim_way;
      expected.acks = victim_enc.acks;
      expected.data_capture = op.victim_slot;
      expected.slot = op.victim_slot ? op.slot : '0;
      expected.answer = victim_enc.answer;
      expected.state = victim_enc.state;
      expected.comp_follows = victim_enc.comp_follows;
      expected.bcast = victim_enc.bcast;
      expected.mem_defer = victim_enc.mem_defer;
      expected.owner_valid = victim_enc.owner_valid;
      expected.owner = victim_enc.owner;
      expected.inv_valid = victim_enc.inv_valid;
      expected.inv_core = victim_enc.inv_core;
      n_bcast_victims[victim_enc.bcast]++;
      if (dir_trk_bi_d6 !== expected) begin
        mismatch($sformatf("victim disposition %p expected %p", dir_trk_bi_d6, expected));
      end
      expected_snp = victim_enc.snp;
      if (op.victim_slot) expected_snp.slot = op.slot;
      if (dir_bi_valid_d6 !== victim_enc.snp_valid) mismatch("victim snoop valid");
      if (dir_bi_valid_d6 && dir_bi_snp_d6 !== expected_snp) mismatch("victim snoop dispatch");
    end else if (dir_bi_valid_d6 !== 1'b0) begin
      mismatch("victim snoop without a claim");
    end
  endtask

  // d4: lookup outcome from the model directory, with the victim start and the
  // retired ways of this cycle
  task automatic evaluate_d4();
    model_op_t op;
    logic [SetW-1:0] set;
    int holders[DirWays];
    dir_shr_t hit_shr;
    logic [DirWays-1:0] markers;
    logic [DirWays-1:0] cand;
    logic [DirWays-1:0] free;
    logic [DirWays-1:0] held;
    op = stage[4];
    if (!op.valid || op.hazard) return;
    set = op_set(op);
    op.walk_bi = !op.pass && (op.issue.op == OP_SWEEP || op.issue.op == OP_SCAN);
    op.snap_corrected = 1'b0;
    op.clear = '0;
    op.victim_slot = 1'b0;

    // the row read must be the model directory, after correction
    op.hit_way = -1;
    op.bad_ways = '0;
    markers = '0;
    op.markers_read = '0;
    op.corr = 0;
    op.uncorr = 0;
    op.log_way = -1;
    for (int w = 0; w < int'(DirWays); w++) begin
      logic [RefMaxCodeW-1:0] word;
      logic [RefMaxCodeW-1:0] fixed;
      dir_code_t code;
      int status;
      code = op.snap[w];
      word = RefMaxCodeW'({code.tag_word.check, code.tag_word.data});
      status = ref_decode(tag_ref, word, fixed);
      op.bad_ways[w] = (status == 2);
      if (bad_tag[set][w]) begin
        if (status != 2) mismatch($sformatf("uncorrectable tag lost, set %0h way %0d", set, w));
      end else if (status == 2 || fixed[TagDataW-1:0] !== golden[set][w].tag) begin
        mismatch($sformatf("stale or bad tag read, set %0h way %0d", set, w));
      end
      if (status == 1) op.snap_corrected = 1'b1;
      if (status == 1) op.corr++;
      if (status == 2) op.uncorr++;
      if (status == 2 && op.log_way < 0) op.log_way = w;
      word   = RefMaxCodeW'({code.shr_word.check, code.shr_word.data});
      status = ref_decode(shr_ref, word, fixed);
      if (status == 2 || fixed[ShrDataW-1:0] !== golden[set][w].shr) begin
        mismatch($sformatf("stale or bad sharer read, set %0h way %0d", set, w));
      end
      if (status == 1) op.snap_corrected = 1'b1;
      if (status == 1) op.corr++;
      op.markers_read[w] = !bad_tag[set][w] && entry_is_marker(golden[set][w]);
      markers[w] = (op.bad_ways[w] && !op.held[w]) || op.markers_read[w];
      op.valid_ways[w] = (golden[set][w].tag.valid && !op.bad_ways[w]) ||
          (op.bad_ways[w] && op.held[w]);
      holders[w] = op.bad_ways[w] ? 64 : ref_holders(golden[set][w].shr);
      if (!op.bad_ways[w] && golden[set][w].tag.valid && golden[set][w].tag.tag == la_tag(
              op.issue.line
          )) begin
        op.hit_way = w;
      end
      if (op.bad_ways[w] && op.held[w] && op.held_tags[w] == la_tag(op.issue.line)) begin
        op.hit_way = w;
        n_rebuilt_hits++;
      end
    end

    // victim weight of every readable way
    for (int w = 0; w < int'(DirWays); w++) begin
      if (golden[set][w].tag.valid && !op.bad_ways[w] && !bad_tag[set][w] &&
          int'(u_dut.holders_d4[w]) != holders[w]) begin
        mismatch($sformatf(
                 "victim weight of way %0d is %0d, expected %0d", w, u_dut.holders_d4[w], holders[w]
                 ));
      end
    end
    hit_shr = (op.hit_way >= 0) ? golden[set][op.hit_way].shr : '0;
    if (op.hit_way >= 0 && op.bad_ways[op.hit_way]) begin
      hit_shr = '0;
      hit_shr.mode = MODE_UNKNOWN;
    end
    op.hit = (op.hit_way >= 0);
    op.marked = (markers != '0);

    // the snoop slot of the encoding is replaced by the line offered in d5
    if (op.walk_bi) begin
      // a queued back-invalidation acts only on a hit that still matches
      dir_issue_t bi_issue;
      bi_issue = op.issue;
      bi_issue.op = OP_BACK_INV;
      op.still = op.hit && walk_matches(op.issue, set, op.bad_ways, op.retired) [op.hit_way];
      op.enc = enc_double(bi_issue, op.still, op.still ? hit_shr : '0, op.marked, '0);
      op.enc.entry_write = op.still;
      if (!op.hit && op.marked) op.enc.alloc = op.enc.entry_write && op.enc.entry_keep;
    end else if (!op.hit && op.marked) begin
      // a miss in a marked set is served as an unknown entry, and allocates
      // where the encoding keeps an entry
      hit_shr = '0;
      hit_shr.mode = MODE_UNKNOWN;
      op.enc = enc_double(op.issue, 1'b1, hit_shr, 1'b1, '0);
      op.enc.alloc = op.enc.entry_write && op.enc.entry_keep;
    end else begin
      op.enc = enc_double(op.issue, op.hit, hit_shr, op.marked, '0);
    end
    op.victim  = ref_victim(op.valid_ways, op.locked, op.retired | markers, holders, victim_start);
    op.weighed = 1'b0;
    for (int w = 0; w < int'(DirWays); w++) begin
      if (op.valid_ways[w] && !markers[w] && !op.locked[w] && !op.retired[w] &&
          golden[set][w].shr.mode != MODE_POINTER)
        op.weighed = 1'b1;
    end

    if (op.pass) begin
      cand = walk_matches(op.issue, set, op.bad_ways, op.retired) & ~op.walk_ways;
      free = cand & ~op.locked;
      held = cand & op.locked;
      op.pick = -1;
      for (int w = int'(DirWays) - 1; w >= 0; w--) if (held[w]) op.pick = w;
      for (int w = int'(DirWays) - 1; w >= 0; w--) if (free[w]) op.pick = w;
      op.left = '0;
      for (int w = 0; w < int'(DirWays); w++) op.left += (WayW + 1)'(cand[w]);
      op.pick_slot = (op.pick >= 0) && !op.locked[op.pick] &&
          (golden[set][op.pick].shr.state != DST_S ||
           golden[set][op.pick].shr.mode == MODE_UNKNOWN);
      if (op.issue.op == OP_MARK_CLEAR) op.clear = op.markers_read;
      if (op.pick >= 0) begin
        op.victim_way  = WayW'(op.pick);
        op.victim_line = la_from(golden[set][op.pick].tag.tag, set);
        op.victim_shr  = golden[set][op.pick].shr;
      end
    end else begin
      op.needs_bi = op.enc.alloc && op.victim >= 0 && op.valid_ways[op.victim];
      op.victim_slot = op.needs_bi && (golden[set][op.victim].shr.state != DST_S ||
                                       golden[set][op.victim].shr.mode == MODE_UNKNOWN ||
                                       op.bad_ways[op.victim]);
      if (op.needs_bi) begin
        op.victim_way  = WayW'(op.victim);
        op.victim_line = la_from(golden[set][op.victim].tag.tag, set);
        op.victim_shr  = golden[set][op.victim].shr;
      end
    end
    stage[4] = op;
  endtask

  // d5: lock result, resources and disposition, then the row write and the
  // outputs of this stage
  task automatic evaluate_d5(output dir_row_t post_row, output logic post_valid);
    model_op_t op;
    logic [SetW-1:0] set;
    logic slot_free;
    logic resource_replay;
    logic victim_first;
    logic take_d6;
    op = stage[5];
    post_valid = 1'b0;
    post_row = '0;
    take_d6 = stage[6].valid && stage[6].take;
    set = op_set(op);
    if (dir_trk_hazard_d5 !== (op.valid && op.hazard)) mismatch("hazard");
    if (op.valid) begin
      op.active = 1'b0;
      op.write = 1'b0;
      op.way_write = 1'b0;
      op.claim = 1'b0;
      op.queue = 1'b0;
      op.take = 1'b0;
      op.slot = mem_dir_wdb_slot;
      op.bi_htag = trk_dir_bi_htag;
      if (op.hazard) begin
        op.disp = DISP_REPLAY;
        if (op.pass) n_pass_replays++;
      end else if (op.pass) begin
        // A pass writes its row when it claims a way, clears a marker or found an
        // error, whether or not it starts a back-invalidation.
        slot_free = mem_dir_wdb_avail[CLS_EVICT] && !take_d6;
        if (op.issue.op == OP_MARK_CLEAR) n_clear_passes++;
        else n_passes[op.issue.op==OP_SCAN]++;
        if (op.pick < 0) begin
          if (op.issue.op != OP_MARK_CLEAR) n_pass_skipped++;
        end else if (!trk_dir_bi_avail || !trk_dir_walk_room || (op.pick_slot && !slot_free)) begin
          n_pass_no_room++;
        end else begin
          op.left--;
          if (op.locked[op.pick]) begin
            op.queue = 1'b1;
            n_pass_queues[op.issue.op==OP_SCAN]++;
          end else begin
            op.claim = 1'b1;
            op.way_write = 1'b1;
            op.take = op.pick_slot;
            op.victim_slot = op.pick_slot;
            op.entry = '0;
            n_pass_claims[op.issue.op==OP_SCAN]++;
          end
          op.way = WayW'(op.pick);
        end
        op.write = op.claim || op.corr > 0 || op.uncorr > 0 || op.clear != '0;
        if (op.left != 0) n_pass_left++;
      end else begin
        if (op.walk_bi && !trk_dir_lock_held_d5) begin
          if (op.still) n_walk_bi_match++;
          else n_walk_bi_stale++;
        end
        slot_free = mem_dir_wdb_avail[op.victim_slot?CLS_EVICT : op.issue.cls] && !take_d6;
        if ((op.enc.need_slot || op.victim_slot) && !slot_free && mem_dir_wdb_avail != '0 &&
            !take_d6 && !trk_dir_lock_held_d5)
          n_class_replay++;
        resource_replay = 1'b0;
        victim_first = 1'b0;
        if (op.enc.alloc && op.victim < 0) begin
          resource_replay = 1'b1;
          if (!trk_dir_lock_held_d5) n_no_victim++;
        end else if (op.enc.alloc && ctrl_dir_retired_ways[op.victim]) begin
          // the way was retired after the mask was sampled in d3
          resource_replay = 1'b1;
          if (!trk_dir_lock_held_d5) n_retired_replay++;
        end else if (op.needs_bi && !trk_dir_bi_avail) begin
          resource_replay = 1'b1;
          if (!trk_dir_lock_held_d5) n_no_bi++;
        end else if ((op.enc.need_slot || op.victim_slot) && !slot_free) begin
          resource_replay = 1'b1;
          if (!trk_dir_lock_held_d5) n_slot_replay++;
        end else if (op.enc.need_slot && op.victim_slot) begin
          // one offered slot cannot serve both, so the victim goes first
          resource_replay = 1'b1;
          victim_first = 1'b1;
        end
        if (trk_dir_lock_held_d5) begin
          op.disp = DISP_CHAINED;
          n_chained++;
        end else if (resource_replay) begin
          op.disp = DISP_REPLAY;
          if (victim_first) begin
            op.claim = 1'b1;
            op.take = 1'b1;
            op.way_write = 1'b1;
            op.write = 1'b1;
            op.way = WayW'(op.victim);
            op.entry = '0;
            n_victim_first++;
          end
        end else begin
          op.disp   = DISP_ACTIVE;
          op.active = 1'b1;
          n_active++;
          // an entry is written only in the way hit or the way allocated
          op.way_write = op.enc.alloc || (op.enc.entry_write && op.hit);
          if (!op.hit && op.marked && op.enc.entry_write && !op.enc.alloc) n_marked_no_alloc++;
          op.write = op.way_write || op.corr > 0 || op.uncorr > 0;
          op.way   = op.enc.alloc ? WayW'(op.victim) : WayW'((op.hit_way >= 0) ? op.hit_way : 0);
          op.entry = '0;
          if (!op.walk_bi && (op.enc.alloc || op.enc.entry_keep)) begin
            op.entry.tag.valid = 1'b1;
            op.entry.tag.tag = la_tag(op.issue.line);
            op.entry.shr = op.enc.shr_next;
          end
          op.take = op.enc.need_slot || op.victim_slot;
          if (op.needs_bi) begin
            op.claim = 1'b1;
            n_claims++;
            if (op.victim_slot) n_claim_slot++;
            if (op.weighed) n_weighed++;
          end
          if (op.enc.alloc) victim_start = (op.victim + 1) % DirWays;
        end
      end
    end

    // claims, the way record and the pass result of this stage
    if (dir_trk_bi_claim_d5 !== (op.valid && op.claim)) mismatch("back-invalidation claim");
    if (dir_trk_bi_queue_d5 !== (op.valid && op.queue)) mismatch("back-invalidation queue");
    if (op.valid && (op.claim || op.queue)) begin
      if (dir_trk_bi_line_d5 !== op.victim_line) mismatch("victim line");
      if (op.pass && dir_trk_bi_way_d5 !== op.victim_way) mismatch("pass way");
    end
    if (dir_trk_way_line_d5 !== (op.valid && !op.pass && !op.hazard &&
                                 (op.hit || (op.active && op.enc.alloc))))
      mismatch("way holds line flag");
    if (op.valid && op.active && (dir_trk_way_d5 !== op.way || dir_trk_way_set_d5 !== set))
      mismatch("recorded way");
    if (dir_bi_walk_valid_d5 !== (op.valid && op.pass)) mismatch("pass result valid");
    if (op.valid && op.pass) begin
      if (dir_bi_walk_replay_d5 !== op.hazard) mismatch("pass replay");
      if (dir_bi_walk_set_d5 !== set) mismatch("pass set");
      if (!op.hazard && dir_bi_walk_left_d5 !== op.left) begin
        mismatch($sformatf("pass left %0d expected %0d", dir_bi_walk_left_d5, op.left));
      end
    end

    // error report of the previous row write
    post_valid = op.valid && op.write;
    if (dir_ctrl_ecc_valid !== report_due) mismatch("error report valid");
    if (report_due && ({dir_ctrl_ecc.corr, dir_ctrl_ecc.uncorr, dir_ctrl_ecc.log_valid,
                        dir_ctrl_ecc.set} !== {report_expected.corr, report_expected.uncorr,
                        report_expected.log_valid, report_expected.set} ||
                       (report_expected.log_valid && dir_ctrl_ecc !== report_expected))) begin
      mismatch($sformatf("error report %p expected %p", dir_ctrl_ecc, report_expected));
    end
    report_due = post_valid && (op.corr + op.uncorr > 0);
    if (report_due && trace) begin
      $display("%0t report expected: set %h op %s corr %0d uncorr %0d dut corr flags %b", $time,
               set, op.issue.op.name(), op.corr, op.uncorr, u_dut.u_ecc_log.corr_flags_d5);
    end
    if (report_due) begin
      n_reports++;
      report_expected = '0;
      report_expected.corr = EccPassW'(op.corr);
      report_expected.uncorr = EccPassW'(op.uncorr);
      report_expected.log_valid = (op.uncorr > 0);
      report_expected.set = set;
      if (op.uncorr > 0) begin
        dir_code_t code;
        logic [RefMaxCodeW-1:0] word;
        code = op.snap[op.log_way];
        word = RefMaxCodeW'({code.tag_word.check, code.tag_word.data});
        report_expected.way = WayW'(op.log_way);
        report_expected.word = ECC_WORD_TAG;
        report_expected.marker = !op.held[op.log_way];
        report_expected.syndrome = ref_syndrome(tag_ref, word);
      end
    end

    // row write, checked against the whole set re-encoded from the model
    if (u_dut.post_valid_d5 !== post_valid) mismatch("row write valid");
    if (post_valid) begin
      // uncorrectable tag words are rebuilt from a held line or become markers
      for (int w = 0; w < int'(DirWays); w++) begin
        if (op.bad_ways[w]) begin
          golden[set][w] = '0;
          golden[set][w].shr.mode = MODE_UNKNOWN;
          if (op.held[w]) begin
            golden[set][w].tag.valid = 1'b1;
            golden[set][w].tag.tag   = op.held_tags[w];
            n_rebuilt++;
          end
          bad_tag[set][w] = 1'b0;
        end
      end
      // a marker clear zeroes the markers it read, not those it made
      for (int w = 0; w < int'(DirWays); w++) begin
        if (op.clear[w]) golden[set][w] = '0;
      end
      if (op.way_write) golden[set][op.way] = op.entry;
      post_row = encode_row(set);
      if (u_dut.post_data_d5 !== post_row) begin
        for (int w = 0; w < int'(DirWays); w++) begin
          if (u_dut.post_data_d5[w] !== post_row[w]) begin
            $display("way %0d got %h expected %h (op way %0d)", w, u_dut.post_data_d5[w],
                     post_row[w], op.way);
          end
        end
        mismatch($sformatf("row written to set %0h", set));
      end
      n_writes++;
      if (op.snap_corrected) n_corrected_writes++;
      if (op.pass && !op.claim && op.issue.op != OP_MARK_CLEAR) n_pass_repairs++;
      if (op.pass && op.queue) n_pass_queue_writes++;
      if (!op.pass && !op.way_write && (op.issue.op == OP_SWEEP || op.issue.op == OP_SCAN))
        n_walk_bi_repairs++;
      if (op.clear != '0) begin
        n_clear_writes++;
        for (int w = 0; w < int'(DirWays); w++) n_markers_cleared += int'(op.clear[w]);
      end
      if (op.way_write) begin
        if (!op.entry.tag.valid) n_invalidations++;
        else if (op.entry.shr.mode == MODE_COUNTED) n_counted_written++;
        else if (op.entry.shr.mode == MODE_UNKNOWN) n_unknown_written++;
      end
    end
    stage[5] = op;
  endtask

  // A d5 pass that may write its row takes the bank port from a lookup while the
  // posted slot is full, whatever its lock result.
  function automatic logic may_write(input model_op_t op);
    logic errors;
    errors = (op.corr + op.uncorr > 0) || (op.clear != '0);
    if (!op.valid || op.hazard) return 1'b0;
    if (op.pass) return (op.pick >= 0) || errors;
    if (op.walk_bi) return op.still || errors;
    return op.enc.alloc || (op.enc.entry_write && op.hit) || errors;
  endfunction

  // d1 hazard and bank ports, then the posted write of d5
  task automatic step_d1_and_banks(input dir_row_t post_row, input logic post_valid);
    model_op_t op;
    logic [SetW-1:0] set;
    logic [BankW-1:0] bank;
    logic [RowW-1:0] row;
    logic [BankW-1:0] post_bank;
    op = empty_op();
    op.valid = trk_dir_issue_valid_d1 || trk_dir_pass_valid_d1;
    op.pass = trk_dir_pass_valid_d1;
    op.issue = trk_dir_issue_d1;
    set = la_set(op.issue.line);
    bank = set_bank(set);
    row = set_row(set);
    post_bank = set_bank(op_set(stage[5]));
    if (op.valid) begin
      n_issued++;
      for (int s = 2; s <= 5; s++) begin
        if (stage[s].valid && !stage[s].hazard && op_set(stage[s]) == set && !op.hazard) begin
          op.hazard = 1'b1;
          n_stage_hazard++;
        end
      end
      if (!op.hazard && slot_valid[bank] && slot_row[bank] == row) begin
        op.hazard = 1'b1;
        n_slot_hazard++;
      end
      if (!op.hazard && slot_valid[bank] && may_write(stage[5]) && post_bank == bank) begin
        op.hazard = 1'b1;
        n_port_conflict++;
      end
      if (!op.hazard) op.snap = ram_model[bank][row];
    end
    if (trace) begin
      $display(
          "%0t d1 v%0d set %h bank %0d row %h hz %0d | post v%0d bank %0d row %h | slots %b dut %b",
          $time, op.valid, set, bank, row, op.hazard, post_valid, post_bank, set_row(op_set(
                                                                                     stage[5])), {
          slot_valid[7], slot_valid[6], slot_valid[5], slot_valid[4], slot_valid[3], slot_valid[2],
          slot_valid[1], slot_valid[0]}, u_dut.bank_slot_valid);
    end
    for (int b = 0; b < int'(DirBanks); b++) begin
      if (!(op.valid && !op.hazard && bank == BankW'(b)) && slot_valid[b]) begin
        ram_model[b][slot_row[b]] = slot_data[b];
        slot_valid[b] = 1'b0;
      end
      if (post_valid && post_bank == BankW'(b)) begin
        if (slot_valid[b]) mismatch("model posted slot overflow");
        slot_valid[b] = 1'b1;
        slot_row[b]   = set_row(op_set(stage[5]));
        slot_data[b]  = post_row;
      end
    end
    stage[6] = stage[5];
    stage[5] = stage[4];
    stage[4] = stage[3];
    stage[3] = stage[2];
    stage[2] = op;
  endtask

  initial begin
    int unsigned init_cycles;
    dir_row_t post_row;
    logic post_valid;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "spread";
    trace = $test$plusargs("trace");
    refuse_on_take = $test$plusargs("refuse_on_take");
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = (mode == "bank") ? "dir_pipe_bank" : "dir_pipe";
    end
    $display("tb_dir_pipe seed %0d mode %s", seed, mode);
    void'($urandom(seed));
    errors  = 0;
    tag_ref = ref_code_build(TagDataW);
    shr_ref = ref_code_build(ShrDataW);
    for (int b = 0; b < int'(DirBanks); b++) begin
      slot_valid[b] = 1'b0;
      slot_row[b]   = '0;
      slot_data[b]  = '0;
      for (int r = 0; r < int'(DirRows); r++) ram_model[b][r] = '0;
    end
    for (int s = 0; s < int'(DirSets); s++) begin
      for (int w = 0; w < int'(DirWays); w++) begin
        golden[s][w] = '0;
        bad_tag[s][w] = 1'b0;
        bad_tag_word[s][w] = '0;
      end
    end
    n_bcast_disp = '{0, 0, 0};
    n_bcast_victims = '{0, 0, 0};
    n_takes = '{0, 0, 0};
    n_passes = '{0, 0};
    n_pass_claims = '{0, 0};
    n_pass_queues = '{0, 0};
    inject_two = 1'b0;
    for (int s = 2; s <= 6; s++) stage[s] = empty_op();
    victim_start = 0;
    report_due = 1'b0;
    report_expected = '0;
    n_reports = 0;
    n_rebuilt = 0;
    n_rebuilt_hits = 0;
    for (int t = 0; t < int'(NumTags); t++) tag_pool[t] = TagW'($urandom());

    // bank mode puts most sets in bank 0 so that its posted slot is busy
    for (int s = 0; s < int'(NumSets); s++) begin
      if (mode == "bank") begin
        set_pool[s] = (s < 8) ? {RowW'(s * 29 + 3), 3'd0} : {RowW'(s * 7), 3'd5};
      end else begin
        set_pool[s] = SetW'($urandom());
      end
    end

    rst_n = 1'b0;
    ctrl_dir_retired_ways = '0;
    trk_dir_issue_valid_d1 = 1'b0;
    trk_dir_issue_d1 = '0;
    trk_dir_pass_valid_d1 = 1'b0;
    trk_dir_walk_ways_d2 = '0;
    trk_dir_walk_room = 1'b0;
    trk_dir_locked_ways_d2 = '0;
    trk_dir_lock_held_d5 = 1'b0;
    trk_dir_bi_avail = 1'b0;
    trk_dir_bi_htag = '0;
    mem_dir_wdb_avail = '0;
    mem_dir_wdb_slot = '0;
    wdb_free = 32'h0000_000f;
    #1;
    ->scramble_event;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // directory clear
    init_cycles = 0;
    while (!dir_init_done) begin
      @(negedge clk);
      init_cycles++;
      if (init_cycles > DirRows + 10) fail("directory clear did not finish");
    end
    $display("directory clear took %0d cycles", init_cycles);
    if (init_cycles < DirRows) fail("directory clear too short");

    for (int unsigned cycle = 0; cycle < Cycles + DrainCycles; cycle++) begin
      logic draining;
      @(negedge clk);
      draining = (cycle >= Cycles);
      if (!draining && $urandom_range(39) == 0) inject_error();
      // one injection a cycle, because the backdoor event fires once per time step
      else if (!draining && $urandom_range(299) == 0) inject_double_error();
      // retired ways change while passes and allocations are in flight
      if ($urandom_range(
              299
          ) == 0 || (stage[3].valid && stage[3].pass && $urandom_range(
              29
          ) == 0) || (stage[4].valid && !stage[4].pass && $urandom_range(
              29
          ) == 0)) begin
        ctrl_dir_retired_ways = ($urandom_range(1) == 0) ? '0 : sparse_mask(6);
        n_retired_changes++;
      end
      stage[3].retired = ctrl_dir_retired_ways;
      trk_dir_issue_valid_d1 = !draining && ($urandom_range(99) < 85);
      trk_dir_issue_d1 = random_issue();
      trk_dir_pass_valid_d1 = 1'b0;
      if (trk_dir_issue_valid_d1 && $urandom_range(7) == 0) begin
        trk_dir_issue_valid_d1 = 1'b0;
        trk_dir_pass_valid_d1 = 1'b1;
        trk_dir_issue_d1 = random_pass();
      end
      trk_dir_walk_ways_d2 = ($urandom_range(3) == 0) ? sparse_mask(8) : '0;
      stage[2].walk_ways = trk_dir_walk_ways_d2;
      trk_dir_walk_room = ($urandom_range(9) != 0);
      trk_dir_locked_ways_d2 = ($urandom_range(24) == 0) ? '1 : sparse_mask(5);
      // now and then only counted and unknown ways are left for the victim
      if (stage[2].valid && $urandom_range(5) == 0) begin
        for (int w = 0; w < int'(DirWays); w++) begin
          trk_dir_locked_ways_d2[w] = golden[op_set(stage[2])][w].tag.valid &&
              golden[op_set(stage[2])][w].shr.mode == MODE_POINTER;
        end
      end
      // held lines: a valid way's own tag, or any tag for an invalid way, and
      // a held way is locked as the line-lock unit would report it
      trk_dir_held_ways_d2 = '0;
      trk_dir_held_tags_d2 = '0;
      if (stage[2].valid) begin
        for (int w = 0; w < int'(DirWays); w++) begin
          // a way with a lost tag is held more often, so that every seed rebuilds some
          if ($urandom_range(bad_tag[op_set(stage[2])][w] ? 1 : 3) == 0) begin
            trk_dir_held_ways_d2[w] = 1'b1;
            trk_dir_held_tags_d2[w] = golden[op_set(stage[2])][w].tag.valid ?
                golden[op_set(stage[2])][w].tag.tag : TagW'($urandom());
          end
        end
      end
      trk_dir_locked_ways_d2 = trk_dir_locked_ways_d2 | trk_dir_held_ways_d2;
      stage[2].held = trk_dir_held_ways_d2;
      stage[2].held_tags = trk_dir_held_tags_d2;
      stage[2].locked = trk_dir_locked_ways_d2;
      trk_dir_lock_held_d5 = ($urandom_range(9) == 0);
      trk_dir_bi_avail = ($urandom_range(99) < 85);
      trk_dir_bi_htag = HtagW'($urandom());
      // write buffer: slots free slowly, the offer moves only now and then
      previous_slot = mem_dir_wdb_slot;
      previous_avail = mem_dir_wdb_avail;
      if ($urandom_range(3) == 0) wdb_free[$urandom_range(NumWdb-1)] = 1'b1;
      if (!wdb_free[mem_dir_wdb_slot] || $urandom_range(7) == 0) begin
        for (int k = 0; k < int'(NumWdb); k++) begin
          int candidate;
          candidate = (k + int'($urandom_range(NumWdb - 1))) % NumWdb;
          if (wdb_free[candidate]) begin
            mem_dir_wdb_slot = WdbW'(candidate);
            break;
          end
        end
      end
      // Now and then one class is refused a line that the others may take. Only
      // +refuse_on_take does so in a cycle in which D6 takes, because the bound
      // checker a_take_has_slot reads the offer of that cycle, not the one taken.
      mem_dir_wdb_avail = {NumClasses{wdb_free[mem_dir_wdb_slot]}};
      if ((refuse_on_take || !(stage[6].valid && stage[6].take)) && $urandom_range(7) == 0) begin
        mem_dir_wdb_avail[$urandom_range(NumClasses-1)] = 1'b0;
      end
      #1;
      check_d6();
      // a take in d6 claims the slot offered in the previous cycle
      if (dir_mem_wdb_take_d6) begin
        if (!previous_avail[dir_mem_wdb_take_cls_d6]) begin
          mismatch("slot taken while none was offered to its class");
        end
        wdb_free[previous_slot] = 1'b0;
      end
      // d4 reads the victim start before the d5 allocation advances it
      evaluate_d4();
      evaluate_d5(post_row, post_valid);
      step_d1_and_banks(post_row, post_valid);
    end

    // the whole RAM must match the model after the slots drain
    @(negedge clk);
    n_mismatch_rows = 0;
    ->compare_event;
    #1;
    if (n_mismatch_rows != 0) mismatch($sformatf("%0d macro rows differ", n_mismatch_rows));
    for (int b = 0; b < int'(DirBanks); b++) begin
      if (slot_valid[b]) mismatch("model slot not drained");
    end

    $display("issued %0d active %0d writes %0d chained %0d claims %0d (with slot %0d)", n_issued,
             n_active, n_writes, n_chained, n_claims, n_claim_slot);
    $display("hazards: stage %0d slot %0d port %0d; replays: no victim %0d no tracker %0d slot %0d",
             n_stage_hazard, n_slot_hazard, n_port_conflict, n_no_victim, n_no_bi, n_slot_replay);
    $display("slot takes by class %p, replays for a refused class %0d", n_takes, n_class_replay);
    $display("errors injected %0d, corrected rows written %0d, invalidations %0d", n_injected,
             n_corrected_writes, n_invalidations);
    $display("uncorrectable tags %0d, operations in marked sets %0d, pulled misses %0d",
             n_double_injected, n_marked_ops, n_marked_pulls);
    $display("counted rows %0d, unknown rows %0d, victims weighed %0d, broadcasts %p, victims %p",
             n_counted_written, n_unknown_written, n_weighed, n_bcast_disp, n_bcast_victims);
    $display("error reports %0d, tags rebuilt %0d, hits on rebuilt ways %0d", n_reports, n_rebuilt,
             n_rebuilt_hits);
    $display("passes %p claims %p queues %p left %0d replays %0d no room %0d nothing %0d",
             n_passes, n_pass_claims, n_pass_queues, n_pass_left, n_pass_replays, n_pass_no_room,
             n_pass_skipped);
    $display("queued back-invalidations matching %0d stale %0d, retired mask changes %0d",
             n_walk_bi_match, n_walk_bi_stale, n_retired_changes);
    $display("allocations replayed for a way retired after d3: %0d", n_retired_replay);
    $display("repair writes: passes %0d (queueing %0d), queued back-invalidations %0d",
             n_pass_repairs, n_pass_queue_writes, n_walk_bi_repairs);
    $display("marker clears %0d, clears written %0d, markers cleared %0d", n_clear_passes,
             n_clear_writes, n_markers_cleared);
    $display("marked misses left invalid %0d, victims sent ahead of their miss %0d",
             n_marked_no_alloc, n_victim_first);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (n_double_injected == 0 || n_marked_pulls == 0 || n_rebuilt == 0 || n_counted_written == 0 ||
        n_unknown_written == 0 || n_weighed == 0 || n_bcast_disp[BC_COUNTED] == 0 ||
        n_bcast_disp[BC_FULL] == 0 || n_bcast_victims[BC_COUNTED] == 0 ||
        n_bcast_victims[BC_FULL] == 0) begin
      fail("a counted or unknown case was never exercised");
    end
    if (n_writes == 0 || n_stage_hazard == 0 || n_slot_hazard == 0 || n_chained == 0 ||
        n_claims == 0 || n_claim_slot == 0 || n_no_bi == 0 || n_slot_replay == 0 ||
        n_class_replay == 0 || n_takes[CLS_CORE] == 0 || n_takes[CLS_IO] == 0 ||
        n_takes[CLS_EVICT] == 0 ||
        n_corrected_writes == 0 || n_invalidations == 0) begin
      fail("a pipeline case was never exercised");
    end
    for (int kind = 0; kind < 2; kind++) begin
      if (n_passes[kind] == 0 || n_pass_claims[kind] == 0 || n_pass_queues[kind] == 0) begin
        fail("a sweep or scan pass case was never exercised");
      end
    end
    if (n_retired_replay == 0) fail("an allocation into a newly retired way was never replayed");
    if (n_marked_no_alloc == 0 || n_victim_first == 0) begin
      fail("a marked miss left invalid or a victim sent ahead of its miss was never exercised");
    end
    if (n_pass_left == 0 || n_pass_replays == 0 || n_pass_no_room == 0 || n_pass_skipped == 0 ||
        n_walk_bi_match == 0 || n_walk_bi_stale == 0) begin
      fail("a walk case was never exercised");
    end
    if (n_pass_repairs == 0 || n_clear_writes == 0 || n_clear_passes == n_clear_writes) begin
      fail("a repair or marker clear pass case was never exercised");
    end
    if (mode == "bank" && (n_port_conflict == 0 || n_no_victim == 0)) begin
      fail("port conflict or full set never exercised");
    end
    $display("RESULT %s PASS", test_name);
    $finish;
  end

  initial begin
    #((Cycles + DrainCycles + DirRows + 100) * 10);
    fail("watchdog");
  end

endmodule
