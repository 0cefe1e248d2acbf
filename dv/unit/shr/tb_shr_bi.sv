module tb_shr_bi;
  import lhn_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned QueueLimit = 16;
  localparam int unsigned PassLatency = 5;
  localparam int unsigned WalkQuota = 8;
  localparam int unsigned PhaseCycles = 3000;

  logic                    clk;
  logic                    rst_n;
  logic                    dir_bi_valid_d6;
  snp_disp_t               dir_bi_snp_d6;
  logic                    bi_snp_valid;
  snp_disp_t               bi_snp_disp;
  logic                    snp_bi_ready;

  // walk ports
  logic                    ctrl_bi_walk_valid;
  walk_cmd_t               ctrl_bi_walk;
  logic                    bi_ctrl_walk_ready;
  logic                    bi_ctrl_walk_done;
  logic                    bi_trk_walk_valid;
  dir_issue_t              bi_trk_walk;
  logic                    trk_bi_walk_ready;
  logic                    dir_bi_walk_valid_d5;
  logic                    dir_bi_walk_replay_d5;
  logic       [  SetW-1:0] dir_bi_walk_set_d5;
  logic       [    WayW:0] dir_bi_walk_left_d5;
  logic                    trk_bi_walk_room;
  logic       [QuotaW-1:0] trk_bi_walk_held;
  logic                    trk_bi_walk_busy;
  logic                    mesh_hn_rsp_valid;

  lhn_bi_engine u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_bi_valid_d6      (dir_bi_valid_d6),
      .dir_bi_snp_d6        (dir_bi_snp_d6),
      .bi_snp_valid         (bi_snp_valid),
      .bi_snp_disp          (bi_snp_disp),
      .snp_bi_ready         (snp_bi_ready),
      .ctrl_bi_walk_valid   (ctrl_bi_walk_valid),
      .ctrl_bi_walk         (ctrl_bi_walk),
      .bi_ctrl_walk_ready   (bi_ctrl_walk_ready),
      .bi_ctrl_walk_done    (bi_ctrl_walk_done),
      .bi_trk_walk_valid    (bi_trk_walk_valid),
      .bi_trk_walk          (bi_trk_walk),
      .trk_bi_walk_ready    (trk_bi_walk_ready),
      .dir_bi_walk_valid_d5 (dir_bi_walk_valid_d5),
      .dir_bi_walk_replay_d5(dir_bi_walk_replay_d5),
      .dir_bi_walk_set_d5   (dir_bi_walk_set_d5),
      .dir_bi_walk_left_d5  (dir_bi_walk_left_d5),
      .trk_bi_walk_room     (trk_bi_walk_room),
      .trk_bi_walk_held     (trk_bi_walk_held),
      .trk_bi_walk_busy     (trk_bi_walk_busy),
      .mesh_hn_rsp_valid    (mesh_hn_rsp_valid)
  );

  int unsigned seed;
  int unsigned cycle;
  int unsigned pushed;
  int unsigned popped;
  int unsigned push_pct;
  int unsigned ready_pct;
  snp_disp_t   expected  [$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic snp_disp_t random_disp();
    snp_disp_t   d;
    int unsigned kind;
    d = '0;
    d.htag = HtagW'($urandom);
    d.line = LaW'({$urandom, $urandom});
    d.fwd_valid = 1'($urandom);
    d.fwd_op = SNP_TO_HOME;
    d.fwd_core = CoreW'($urandom);
    d.slot = WdbW'($urandom);
    kind = $urandom_range(3);
    if (kind == 1) begin
      // counted victim: the owner, if any, gets SnpToHome and is left out of the broadcast
      d.bcast = BC_COUNTED;
      d.bcast_excl_valid = d.fwd_valid;
      d.bcast_excl = d.fwd_core;
      return d;
    end else if (kind == 2) begin
      // unknown victim: full-ack broadcast with capture
      d.bcast = BC_FULL;
      d.fwd_valid = 1'b0;
      return d;
    end
    for (int i = 0; i < 4; i++) if ($urandom_range(1) != 0) d.inv_mask[$urandom_range(63)] = 1;
    if (!d.fwd_valid && d.inv_mask == '0) d.inv_mask[$urandom_range(63)] = 1;
    return d;
  endfunction

  task automatic finish_fail(input string why);
    $display("RESULT shr_bi FAIL %s", why);
    $fatal(1);
  endtask

  // sources and sink registered on the clock, like the pipeline and snoop issue
  always @(posedge clk) begin
    if (!rst_n) begin
      dir_bi_valid_d6 <= 1'b0;
      snp_bi_ready <= 1'b0;
    end else begin
      cycle++;
      if (bi_snp_valid && snp_bi_ready) begin
        if (expected.size() == 0) finish_fail("offer with nothing queued");
        else if (bi_snp_disp !== expected[0]) finish_fail("offer out of order or corrupted");
        void'(expected.pop_front());
        popped++;
        if (bi_snp_disp.bcast == BC_COUNTED) counted_offered++;
        if (bi_snp_disp.bcast == BC_FULL) full_offered++;
      end
      if (!bi_snp_valid && expected.size() != 0 && !dir_bi_valid_d6) begin
        // nothing may sit in the queue unoffered
        finish_fail("queued dispatch not offered");
      end
      if (dir_bi_valid_d6) begin
        expected.push_back(dir_bi_snp_d6);
        pushed++;
      end
      // phases change the load so that the queue fills to its limit and drains
      push_pct  = ((cycle / 2000) % 2 == 0) ? 70 : 20;
      ready_pct = ((cycle / 2000) % 3 == 0) ? 10 : 60;
      if (cycle > Cycles) push_pct = 0;
      dir_bi_valid_d6 <= 1'b0;
      if (($urandom_range(
              99
          ) < push_pct) && (expected.size() + 1 + int'(dir_bi_valid_d6) <= QueueLimit)) begin
        dir_bi_valid_d6 <= 1'b1;
        dir_bi_snp_d6   <= random_disp();
      end
      snp_bi_ready <= ($urandom_range(99) < ready_pct);
    end
  end


  // Walk side. The testbench stands in for the trackers and the pipeline: a pass returns
  // its result a fixed time after it is taken, and a set holds a number of matching
  // entries, one of which a pass may start a back-invalidation for.
  typedef struct {
    dir_issue_t  pass;
    int unsigned due;
  } pass_rec_t;

  walk_cmd_t   walk_cmd;
  bit          walk_running;
  int unsigned walks_done;
  int unsigned done_pulses;
  int          remaining       [DirSets];
  int unsigned visits          [DirSets];
  pass_rec_t   in_flight       [      $];
  int unsigned bi_finish       [      $];
  int unsigned walk_cycle;
  int unsigned rsp_flits;
  int unsigned phase_start;
  int unsigned passes_taken;
  int unsigned passes_replayed;
  int unsigned bi_started;
  int unsigned bi_peak;
  int unsigned pacing_stalls;
  int unsigned pacing_checked;
  int unsigned limit_reached   [      4];
  bit          prev_valid;
  bit          prev_taken;
  bit          prev_room;
  int unsigned prev_held;
  int unsigned prev_limit;
  bit          prev_settled;
  int unsigned ready_pct_walk;
  int unsigned replay_pct;

  task automatic walk_fail(input string why);
    $display("RESULT shr_bi FAIL walk: %s", why);
    $fatal(1);
  endtask

  // walk back-invalidations the response-in rule allows, with K flits in every 64 cycles
  function automatic int unsigned rsp_limit(input int unsigned flits);
    int unsigned spare;
    spare = (flits + 8 < 64) ? (64 - 8 - flits) : 0;
    return ((spare >> 2) > 1) ? (spare >> 2) : 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_bi_walk_ready <= 1'b0;
      dir_bi_walk_valid_d5 <= 1'b0;
      dir_bi_walk_replay_d5 <= 1'b0;
      dir_bi_walk_set_d5 <= '0;
      dir_bi_walk_left_d5 <= '0;
      trk_bi_walk_room <= 1'b0;
      trk_bi_walk_held <= '0;
      trk_bi_walk_busy <= 1'b0;
      mesh_hn_rsp_valid <= 1'b0;
      prev_valid <= 1'b0;
      prev_taken <= 1'b0;
      prev_settled <= 1'b0;
    end else begin
      walk_cycle++;

      // a newly loaded pass was started under the pacing rule of the cycle before
      if (bi_trk_walk_valid && (!prev_valid || prev_taken) &&
          (bi_trk_walk.op != OP_MARK_CLEAR) && prev_settled) begin
        pacing_checked++;
        if (!prev_room) walk_fail("pass started without eviction-class room");
        if (prev_held >= prev_limit) begin
          walk_fail($sformatf(
                    "pass started with %0d walk trackers, limit %0d", prev_held, prev_limit));
        end
      end
      if (walk_running && (walk_cmd.kind != WALK_CLEAR) && !bi_trk_walk_valid && prev_settled &&
          prev_room && (prev_held >= prev_limit)) begin
        pacing_stalls++;
      end

      // pass taken
      if (bi_trk_walk_valid && trk_bi_walk_ready) begin
        pass_rec_t rec;
        if (!walk_running) walk_fail("pass outside a walk");
        if (bi_trk_walk.lock_owned || la_tag(
                bi_trk_walk.line
            ) != '0 || bi_trk_walk.cls != CLS_EVICT)
          walk_fail("pass fields");
        case (walk_cmd.kind)
          WALK_SWEEP: if (bi_trk_walk.op != OP_SWEEP) walk_fail("sweep pass op");
          WALK_SCAN:
          if (bi_trk_walk.op != OP_SCAN || bi_trk_walk.req_core != walk_cmd.core)
            walk_fail("scan pass op or core");
          default:
          if (bi_trk_walk.op != OP_MARK_CLEAR || la_set(bi_trk_walk.line) != walk_cmd.set)
            walk_fail("marker clear pass op or set");
        endcase
        rec.pass = bi_trk_walk;
        rec.due  = walk_cycle + PassLatency;
        in_flight.push_back(rec);
        visits[la_set(bi_trk_walk.line)]++;
        passes_taken++;
      end

      // pass results
      dir_bi_walk_valid_d5 <= 1'b0;
      if (in_flight.size() != 0 && in_flight[0].due == walk_cycle) begin
        pass_rec_t rec;
        logic [SetW-1:0] set;
        bit replay;
        rec = in_flight.pop_front();
        set = la_set(rec.pass.line);
        replay = ($urandom_range(99) < replay_pct);
        dir_bi_walk_valid_d5 <= 1'b1;
        dir_bi_walk_replay_d5 <= replay;
        dir_bi_walk_set_d5 <= set;
        dir_bi_walk_left_d5 <= 'x;
        if (replay) begin
          passes_replayed++;
        end else begin
          if (remaining[set] > 0 && bi_finish.size() < WalkQuota && $urandom_range(9) != 0) begin
            remaining[set]--;
            bi_started++;
            bi_finish.push_back(walk_cycle + $urandom_range(400, 20));
          end
          dir_bi_walk_left_d5 <= (WayW + 1)'(remaining[set]);
        end
      end

      // back-invalidations finish out of order
      for (int i = bi_finish.size() - 1; i >= 0; i--) begin
        if (bi_finish[i] <= walk_cycle) bi_finish.delete(i);
      end
      if (bi_finish.size() > bi_peak) bi_peak = bi_finish.size();
      trk_bi_walk_held  <= QuotaW'(bi_finish.size());
      trk_bi_walk_busy  <= (bi_finish.size() != 0);
      trk_bi_walk_room  <= (bi_finish.size() < WalkQuota) && ($urandom_range(9) != 0);
      trk_bi_walk_ready <= ($urandom_range(99) < ready_pct_walk);

      // response-in load: K flits in every run of 64 cycles, K set per phase
      if ((walk_cycle - phase_start) >= PhaseCycles) begin
        phase_start = walk_cycle;
        rsp_flits   = (rsp_flits == 0) ? 20 : (rsp_flits == 20) ? 45 : (rsp_flits == 45) ? 60 : 0;
      end
      mesh_hn_rsp_valid <= ((walk_cycle % 64) < rsp_flits);

      // state seen by the pacing check in the next cycle
      prev_valid <= bi_trk_walk_valid;
      prev_taken <= bi_trk_walk_valid && trk_bi_walk_ready;
      prev_room <= trk_bi_walk_room;
      prev_held <= trk_bi_walk_held;
      prev_limit <= rsp_limit(rsp_flits);
      prev_settled <= (walk_cycle - phase_start) > 3 * 64;
      if (trk_bi_walk_held >= rsp_limit(rsp_flits)) begin
        limit_reached[(rsp_flits==0)?0 : (rsp_flits==20)?1 : (rsp_flits==45)?2 : 3]++;
      end

      // done pulses once, after every set is clean and every back-invalidation finished
      if (bi_ctrl_walk_done) begin
        done_pulses++;
        if (!walk_running) walk_fail("done without a walk");
        if (in_flight.size() != 0) walk_fail("done with passes in flight");
        if (bi_finish.size() != 0 || trk_bi_walk_busy)
          walk_fail("done with back-invalidations active");
        for (int s = 0; s < int'(DirSets); s++) begin
          if (walk_cmd.kind != WALK_CLEAR && visits[s] == 0)
            walk_fail($sformatf("set %0d never visited", s));
          if (remaining[s] != 0) walk_fail($sformatf("set %0d still holds entries", s));
        end
        if (walk_cmd.kind == WALK_CLEAR && visits[walk_cmd.set] == 0)
          walk_fail("marker set not visited");
        walk_running = 1'b0;
        walks_done++;
      end
      if (walk_running && bi_ctrl_walk_ready && !(ctrl_bi_walk_valid))
        walk_fail("engine idle during a walk");
    end
  end

  task automatic run_walk(input walk_e kind, input int unsigned sets_with_entries,
                          input logic [CoreW-1:0] core, input logic [SetW-1:0] set);
    int unsigned limit_cycles;
    for (int s = 0; s < int'(DirSets); s++) begin
      remaining[s] = 0;
      visits[s] = 0;
    end
    for (int i = 0; i < int'(sets_with_entries); i++) begin
      remaining[$urandom_range(DirSets-1)] += $urandom_range(3, 1);
    end
    walk_cmd.kind = kind;
    walk_cmd.core = core;
    walk_cmd.set  = set;
    @(posedge clk);
    while (!bi_ctrl_walk_ready) @(posedge clk);
    ctrl_bi_walk_valid <= 1'b1;
    ctrl_bi_walk <= walk_cmd;
    walk_running <= 1'b1;
    @(posedge clk);
    ctrl_bi_walk_valid <= 1'b0;
    ctrl_bi_walk <= '0;
    limit_cycles = 0;
    while (walk_running) begin
      @(posedge clk);
      limit_cycles++;
      if (limit_cycles > 150000) walk_fail("walk did not finish");
    end
    $display("walk %s done after %0d cycles, %0d passes, %0d replayed, %0d back-invalidations",
             kind.name(), limit_cycles, passes_taken, passes_replayed, bi_started);
  endtask

  initial begin
    bit victims_done;
    ctrl_bi_walk_valid = 1'b0;
    ctrl_bi_walk = '0;
    walk_running = 1'b0;
    walks_done = 0;
    done_pulses = 0;
    walk_cycle = 0;
    phase_start = 0;
    rsp_flits = 0;
    passes_taken = 0;
    passes_replayed = 0;
    bi_started = 0;
    bi_peak = 0;
    pacing_stalls = 0;
    pacing_checked = 0;
    limit_reached = '{0, 0, 0, 0};
    ready_pct_walk = 60;
    replay_pct = 10;
    wait (rst_n === 1'b1);
    run_walk(WALK_SWEEP, 600, '0, '0);
    ready_pct_walk = 90;
    run_walk(WALK_SCAN, 200, 6'd37, '0);
    replay_pct = 60;
    run_walk(WALK_CLEAR, 0, '0, 11'h123);
    replay_pct = 5;
    ready_pct_walk = 100;
    run_walk(WALK_SWEEP, 0, '0, '0);
    run_walk(WALK_SCAN, 900, 6'd2, '0);
    $display("walks %0d, done pulses %0d, pacing checks %0d, paced stalls %0d, peak %0d",
             walks_done, done_pulses, pacing_checked, pacing_stalls, bi_peak);
    $display("cycles at the response-in limit by load %p", limit_reached);
    if (walks_done != 5 || done_pulses != 5) walk_fail("walk count");
    if (pacing_checked == 0 || pacing_stalls == 0) walk_fail("pacing never exercised");
    // the two heavier loads allow fewer walk trackers than the eviction class does
    if (limit_reached[2] == 0 || limit_reached[3] == 0) walk_fail("a load limit never reached");
    walk_finished = 1'b1;
  end

  bit          walk_finished = 1'b0;
  int unsigned max_fill;
  int unsigned counted_offered;
  int unsigned full_offered;

  always @(posedge clk) begin
    if (expected.size() > max_fill) max_fill = expected.size();
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    cycle = 0;
    pushed = 0;
    popped = 0;
    max_fill = 0;
    counted_offered = 0;
    full_offered = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (cycle > Cycles && expected.size() == 0 && !dir_bi_valid_d6 && walk_finished);
    repeat (4) @(posedge clk);
    $display("%0d pushed, %0d offered, deepest %0d", pushed, popped, max_fill);
    $display("%0d counted and %0d full-ack broadcasts offered", counted_offered, full_offered);
    if (pushed == 0 || pushed != popped) finish_fail("counts differ");
    if (counted_offered < 100 || full_offered < 100) finish_fail("too few broadcast victims");
    if (max_fill < QueueLimit - 1) finish_fail("queue never filled");
    $display("RESULT shr_bi PASS");
    $finish;
  end

  initial begin
    repeat (Cycles * 30) @(posedge clk);
    $display("RESULT shr_bi FAIL watchdog");
    $fatal(1);
  end

endmodule
