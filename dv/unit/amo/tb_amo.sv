module tb_amo;
  import lhn_pkg::*;

  logic                             clk;
  logic                             rst_n;
  logic                             trk_amo_alloc_valid;
  logic      [  TrkW-1:0]           trk_amo_alloc_trk;
  logic                             trk_amo_alloc_gen;
  req_flit_t                        trk_amo_alloc_req;
  logic      [NumTrk-1:0][WdbW-1:0] trk_amo_slot;
  logic      [NumTrk-1:0]           trk_amo_send_ok;
  logic                             mem_amo_rdat_valid;
  logic      [  TrkW-1:0]           mem_amo_rdat_trk;
  logic                             mem_amo_rdat_beat;
  logic      [ BeatW-1:0]           mem_amo_rdat_data;
  logic                             amo_mem_wdb_fill_valid;
  wdb_fill_t                        amo_mem_wdb_fill;
  logic                             amo_out_dat_valid;
  dat_flit_t                        amo_out_dat_flit;
  logic                             out_amo_dat_ready;
  logic                             amo_trk_done_valid;
  logic      [  TrkW-1:0]           amo_trk_done_trk;

  lhn_amo u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_amo_alloc_valid   (trk_amo_alloc_valid),
      .trk_amo_alloc_trk     (trk_amo_alloc_trk),
      .trk_amo_alloc_gen     (trk_amo_alloc_gen),
      .trk_amo_alloc_req     (trk_amo_alloc_req),
      .trk_amo_slot          (trk_amo_slot),
      .trk_amo_send_ok       (trk_amo_send_ok),
      .mem_amo_rdat_valid    (mem_amo_rdat_valid),
      .mem_amo_rdat_trk      (mem_amo_rdat_trk),
      .mem_amo_rdat_beat     (mem_amo_rdat_beat),
      .mem_amo_rdat_data     (mem_amo_rdat_data),
      .amo_mem_wdb_fill_valid(amo_mem_wdb_fill_valid),
      .amo_mem_wdb_fill      (amo_mem_wdb_fill),
      .amo_out_dat_valid     (amo_out_dat_valid),
      .amo_out_dat_flit      (amo_out_dat_flit),
      .out_amo_dat_ready     (out_amo_dat_ready),
      .amo_trk_done_valid    (amo_trk_done_valid),
      .amo_trk_done_trk      (amo_trk_done_trk)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // one atomic as the testbench sees it
  typedef struct {
    bit             busy;
    amo_op_e        op;
    amo_size_e      size;
    bit [5:0]       offset;
    bit [63:0]      data;
    bit [63:0]      compare;
    bit [CoreW-1:0] src;
    bit [TxnW-1:0]  txn;
    bit             gen;
    bit [511:0]     line;
    bit [63:0]      new_value;
    bit [63:0]      result;
    bit             filled;
    bit             answered;
  } amo_t;

  amo_t        amos         [NumTrk];
  int unsigned seed;
  string       name;
  int          errors;
  int          issued;
  int          filled;
  int          answered;
  int          back_to_back;
  int          op_seen      [    10] [2];
  int          cas_equal;
  int          cas_unequal;
  int          fill_runs;
  bit          fill_last;
  int          ready_pct;
  int          send_pct;

  // RISC-V AMO semantics: the new memory value and the value returned in rd
  function automatic void riscv_amo(
      input amo_op_e op, input amo_size_e size, input bit [63:0] memory, input bit [63:0] rs2,
      input bit [63:0] expected, output bit [63:0] store, output bit [63:0] rd);
    if (size == AMO_SIZE_W) begin
      int          a = int'(memory[31:0]);
      int          b = int'(rs2[31:0]);
      int unsigned ua = memory[31:0];
      int unsigned ub = rs2[31:0];
      int          w;
      case (op)
        AMO_SWAP: w = b;
        AMO_ADD:  w = a + b;
        AMO_XOR:  w = a ^ b;
        AMO_AND:  w = a & b;
        AMO_OR:   w = a | b;
        AMO_MIN:  w = (a < b) ? a : b;
        AMO_MAX:  w = (a > b) ? a : b;
        AMO_MINU: w = int'((ua < ub) ? ua : ub);
        AMO_MAXU: w = int'((ua > ub) ? ua : ub);
        default:  w = (ua == expected[31:0]) ? b : a;
      endcase
      store = {32'h0, w};
      rd = 64'(longint'(a));
    end else begin
      longint          a = longint'(memory);
      longint          b = longint'(rs2);
      longint unsigned ua = memory;
      longint unsigned ub = rs2;
      longint          d;
      case (op)
        AMO_SWAP: d = b;
        AMO_ADD:  d = a + b;
        AMO_XOR:  d = a ^ b;
        AMO_AND:  d = a & b;
        AMO_OR:   d = a | b;
        AMO_MIN:  d = (a < b) ? a : b;
        AMO_MAX:  d = (a > b) ? a : b;
        AMO_MINU: d = longint'((ua < ub) ? ua : ub);
        AMO_MAXU: d = longint'((ua > ub) ? ua : ub);
        default:  d = (ua == expected) ? b : a;
      endcase
      store = d;
      rd = a;
    end
  endfunction

  function automatic bit [63:0] pick_value(input amo_size_e size);
    bit [63:0] edges[10] = '{
        64'h0,
        64'h1,
        64'hffff_ffff_ffff_ffff,
        64'h7fff_ffff_ffff_ffff,
        64'h8000_0000_0000_0000,
        64'h0000_0000_7fff_ffff,
        64'h0000_0000_8000_0000,
        64'hffff_ffff_8000_0000,
        64'h0000_0000_ffff_ffff,
        64'hffff_ffff_7fff_ffff
    };
    if ($urandom_range(1)) return edges[$urandom_range(9)];
    return {$urandom, $urandom};
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 12) $display("mismatch at %0t: %s", $time, what);
  endtask

  // a new atomic on a free tracker, its operands written as at allocation
  task automatic allocate(input int t, input bit force_equal);
    amo_t a;
    bit [63:0] old;
    bit [63:0] rd;
    a.busy = 1;
    a.op = amo_op_e'($urandom_range(9));
    a.size = amo_size_e'($urandom_range(1));
    a.offset = (a.size == AMO_SIZE_D) ? 6'($urandom_range(7) * 8) : 6'($urandom_range(15) * 4);
    a.data = pick_value(a.size);
    a.compare = pick_value(a.size);
    a.src = CoreW'($urandom);
    a.txn = TxnW'($urandom);
    a.gen = 1'($urandom);
    for (int i = 0; i < 16; i++) a.line[i*32+:32] = $urandom;
    if (a.size == AMO_SIZE_D) old = a.line[a.offset*8+:64];
    else old = {32'h0, a.line[a.offset*8+:32]};
    if (($urandom_range(3) == 0) || force_equal) begin
      a.line[a.offset*8+:32] = a.compare[31:0];
      if (a.size == AMO_SIZE_D) a.line[a.offset*8+32+:32] = a.compare[63:32];
      old = (a.size == AMO_SIZE_D) ? a.compare : {32'h0, a.compare[31:0]};
    end
    if (force_equal) a.op = AMO_CAS;
    riscv_amo(a.op, a.size, old, a.data, a.compare, a.new_value, rd);
    a.result = rd;
    if (a.op == AMO_CAS) begin
      if ((a.size == AMO_SIZE_D) ? (old == a.compare) : (old[31:0] == a.compare[31:0])) cas_equal++;
      else cas_unequal++;
    end
    op_seen[int'(a.op)][int'(a.size)]++;
    a.filled = 0;
    a.answered = 0;
    amos[t] = a;
    trk_amo_alloc_valid <= 1'b1;
    trk_amo_alloc_trk <= TrkW'(t);
    trk_amo_alloc_gen <= a.gen;
    trk_amo_alloc_req <= '0;
    trk_amo_alloc_req.op <= REQ_AMO;
    trk_amo_alloc_req.src <= a.src;
    trk_amo_alloc_req.txn <= a.txn;
    trk_amo_alloc_req.addr <= {PaW'($urandom), 6'h0} | PaW'(a.offset);
    trk_amo_alloc_req.amo_op <= a.op;
    trk_amo_alloc_req.amo_size <= a.size;
    trk_amo_alloc_req.amo_data <= a.data;
    trk_amo_alloc_req.amo_compare <= a.compare;
    @(posedge clk);
  endtask

  // fill and result monitors
  always @(posedge clk) begin
    if (rst_n && amo_mem_wdb_fill_valid && fill_last) fill_runs++;
    fill_last <= amo_mem_wdb_fill_valid;
    if (rst_n && amo_mem_wdb_fill_valid) begin
      int t;
      bit found;
      found = 0;
      for (int i = 0; i < NumTrk; i++) begin
        if (amos[i].busy && !amos[i].filled && trk_amo_slot[i] == amo_mem_wdb_fill.slot) begin
          t = i;
          found = 1;
        end
      end
      if (!found) begin
        fail("fill for no waiting atomic");
      end else begin
        bit [31:0] strb;
        bit [255:0] data;
        int first;
        int bytes;
        first = amos[t].offset % 32;
        bytes = (amos[t].size == AMO_SIZE_D) ? 8 : 4;
        strb  = '0;
        data  = '0;
        for (int b = 0; b < bytes; b++) begin
          strb[first+b] = 1;
          data[(first+b)*8+:8] = amos[t].new_value[b*8+:8];
        end
        if (amo_mem_wdb_fill.beat !== 1'(amos[t].offset / 32)) fail("fill beat");
        if (amo_mem_wdb_fill.strb !== strb)
          fail($sformatf("fill strobes %h", amo_mem_wdb_fill.strb));
        for (int b = 0; b < 32; b++) begin
          if (strb[b] && amo_mem_wdb_fill.data[b*8+:8] !== data[b*8+:8]) begin
            fail($sformatf(
                 "fill data trk %0d op %s size %s", t, amos[t].op.name(), amos[t].size.name()));
            break;
          end
        end
        amos[t].filled = 1;
        filled++;
      end
    end
    if (rst_n && amo_out_dat_valid && out_amo_dat_ready) begin
      int t;
      t = int'(amo_out_dat_flit.htag[TrkW-1:0]);
      if (!amos[t].busy || !amos[t].filled || amos[t].answered) fail("result for no filled atomic");
      if (!trk_amo_send_ok[t]) fail("result sent without permission");
      if (amo_out_dat_flit.op !== DAT_AMO_RESULT) fail("result opcode");
      if (amo_out_dat_flit.dst !== amos[t].src || amo_out_dat_flit.txn !== amos[t].txn ||
          amo_out_dat_flit.htag[TrkW] !== amos[t].gen)
        fail("result routing");
      if (amo_out_dat_flit.data !== BeatW'(amos[t].result))
        fail($sformatf(
             "result trk %0d op %s size %s: %h expected %h",
             t,
             amos[t].op.name(),
             amos[t].size.name(),
             amo_out_dat_flit.data[63:0],
             amos[t].result
             ));
      if (!amo_trk_done_valid || amo_trk_done_trk !== TrkW'(t)) fail("done report");
      amos[t].answered = 1;
      answered++;
    end else if (rst_n && amo_trk_done_valid) begin
      fail("done without a result");
    end
  end

  // permission and backpressure
  always @(posedge clk) begin
    out_amo_dat_ready <= ($urandom_range(99) < ready_pct);
    for (int t = 0; t < NumTrk; t++) begin
      if (!trk_amo_send_ok[t] && amos[t].busy && $urandom_range(99) < send_pct)
        trk_amo_send_ok[t] <= 1'b1;
    end
  end

  // beats of several atomics, one beat a cycle, beats of one line in order
  task automatic run_batch(input int count, input bit force_equal);
    int list[$];
    int beat_of[$];
    list = {};
    while (list.size() < count) begin
      int t;
      do t = $urandom_range(NumTrk - 1); while (amos[t].busy);
      trk_amo_slot[t] = WdbW'(list.size());
      allocate(t, force_equal);
      list.push_back(t);
    end
    trk_amo_alloc_valid <= 1'b0;
    issued += list.size();
    // both beats of each line, the lines interleaved at random
    beat_of = {};
    foreach (list[i]) beat_of.push_back(0);
    while (list.size() != 0) begin
      int i;
      int t;
      i = $urandom_range(list.size() - 1);
      t = list[i];
      mem_amo_rdat_valid <= 1'b1;
      mem_amo_rdat_trk   <= TrkW'(t);
      mem_amo_rdat_beat  <= 1'(beat_of[i]);
      mem_amo_rdat_data  <= amos[t].line[beat_of[i]*256+:256];
      @(posedge clk);
      back_to_back++;
      if (beat_of[i] == 1) begin
        list.delete(i);
        beat_of.delete(i);
      end else begin
        beat_of[i] = 1;
      end
      if ($urandom_range(9) == 0) begin
        mem_amo_rdat_valid <= 1'b0;
        @(posedge clk);
      end
    end
    mem_amo_rdat_valid <= 1'b0;
  endtask

  // retire every answered atomic
  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while (1) begin
      bit open;
      open = 0;
      for (int t = 0; t < NumTrk; t++) if (amos[t].busy && !amos[t].answered) open = 1;
      if (!open) break;
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 20000) begin
        fail("atomics not answered");
        break;
      end
    end
    for (int t = 0; t < NumTrk; t++) begin
      if (amos[t].busy && !amos[t].filled) fail("atomic never filled");
      amos[t].busy = 0;
      trk_amo_send_ok[t] <= 1'b0;
    end
    @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "amo_alu";
    void'($urandom(seed));
    errors = 0;
    issued = 0;
    filled = 0;
    answered = 0;
    back_to_back = 0;
    cas_equal = 0;
    cas_unequal = 0;
    fill_runs = 0;
    fill_last = 0;
    foreach (op_seen[i, j]) op_seen[i][j] = 0;
    for (int t = 0; t < NumTrk; t++) begin
      amos[t].busy = 0;
      trk_amo_slot[t] = WdbW'(t);
    end
    rst_n = 1'b0;
    trk_amo_alloc_valid = 1'b0;
    trk_amo_alloc_trk = '0;
    trk_amo_alloc_gen = 1'b0;
    trk_amo_alloc_req = '0;
    trk_amo_send_ok = '0;
    mem_amo_rdat_valid = 1'b0;
    mem_amo_rdat_trk = '0;
    mem_amo_rdat_beat = 1'b0;
    mem_amo_rdat_data = '0;
    out_amo_dat_ready = 1'b0;
    ready_pct = 100;
    send_pct = 100;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // one at a time, no backpressure
    for (int n = 0; n < 200; n++) begin
      run_batch(1, 0);
      drain();
    end

    // compare-and-swap that matches
    for (int n = 0; n < 40; n++) begin
      run_batch(1, 1);
      drain();
    end

    // many in flight, beats every cycle, slots up to 32 apart
    for (int n = 0; n < 60; n++) begin
      ready_pct = (n % 3 == 0) ? 100 : 30;
      send_pct  = (n % 2 == 0) ? 100 : 5;
      run_batch(NumWdb, 0);
      drain();
    end

    $display("%0d issued, %0d filled, %0d answered, %0d beats, cas equal %0d unequal %0d", issued,
             filled, answered, back_to_back, cas_equal, cas_unequal);
    $display("%0d fills in the cycle after another fill", fill_runs);
    if (fill_runs == 0) begin
      $display("RESULT %s FAIL no atomics on consecutive cycles", name);
      $fatal(1);
    end
    for (int i = 0; i < 10; i++) begin
      if (op_seen[i][0] == 0 || op_seen[i][1] == 0) begin
        $display("RESULT %s FAIL operation %s not run at both sizes", name, amo_op_e'(i));
        $fatal(1);
      end
    end
    if (issued == 0 || answered != issued || filled != issued) begin
      $display("RESULT %s FAIL %0d issued, %0d filled, %0d answered", name, issued, filled,
               answered);
      $fatal(1);
    end
    if (cas_equal == 0 || cas_unequal == 0) begin
      $display("RESULT %s FAIL compare-and-swap outcome not reached", name);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("RESULT %s FAIL %0d mismatches", name, errors);
      $fatal(1);
    end
    $display("RESULT %s PASS", name);
    $finish;
  end

  initial begin
    #50000000;
    $display("RESULT %s FAIL watchdog", name);
    $fatal(1);
  end

endmodule
