module tb_out_arb;
  import lhn_pkg::*;

  localparam int unsigned NumRspSrc = 2;
  localparam int unsigned SrcIng = 0;
  localparam int unsigned SrcTrk = 1;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned ResetHold = 3;

  logic       clk;
  logic       rst_n;
  logic       ing_out_rsp_valid;
  rspo_flit_t ing_out_rsp_flit;
  logic       out_ing_rsp_ready;
  logic       trk_out_rsp_valid;
  rspo_flit_t trk_out_rsp_flit;
  logic       out_trk_rsp_ready;
  logic       hn_mesh_rsp_valid;
  rspo_flit_t hn_mesh_rsp_flit;
  logic       mesh_hn_rsp_credit;
  logic       mem_out_dat_valid;
  dat_flit_t  mem_out_dat_flit;
  logic       out_mem_dat_ready;
  logic       hn_mesh_dat_valid;
  dat_flit_t  hn_mesh_dat_flit;
  logic       mesh_hn_dat_credit;

  lhn_out_arb u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_out_rsp_valid (ing_out_rsp_valid),
      .ing_out_rsp_flit  (ing_out_rsp_flit),
      .out_ing_rsp_ready (out_ing_rsp_ready),
      .trk_out_rsp_valid (trk_out_rsp_valid),
      .trk_out_rsp_flit  (trk_out_rsp_flit),
      .out_trk_rsp_ready (out_trk_rsp_ready),
      .hn_mesh_rsp_valid (hn_mesh_rsp_valid),
      .hn_mesh_rsp_flit  (hn_mesh_rsp_flit),
      .mesh_hn_rsp_credit(mesh_hn_rsp_credit),
      .mem_out_dat_valid (mem_out_dat_valid),
      .mem_out_dat_flit  (mem_out_dat_flit),
      .out_mem_dat_ready (out_mem_dat_ready),
      .amo_out_dat_valid (1'b0),
      .amo_out_dat_flit  ('0),
      .out_amo_dat_ready (),
      .hn_mesh_dat_valid (hn_mesh_dat_valid),
      .hn_mesh_dat_flit  (hn_mesh_dat_flit),
      .mesh_hn_dat_credit(mesh_hn_dat_credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // mesh receiver model of one channel: buffers, credits owed and flits to drain
  class mesh_sink;
    int buffers;
    int owed;
    int held;
    int draining;
    int return_pct;

    function void restart(int buffer_count, int percent);
      buffers = buffer_count;
      owed = buffer_count;
      held = 0;
      draining = 0;
      return_pct = percent;
    endfunction

    // one credit pulse at most per cycle
    function bit credit_now();
      if (draining > 0 && ($urandom % 100) < return_pct) begin
        draining--;
        owed++;
      end
      if (owed > 0 && ($urandom % 100) < return_pct) begin
        owed--;
        held++;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit receive();
      if (held == 0) begin
        return 1'b0;
      end
      held--;
      draining++;
      return 1'b1;
    endfunction

    function bit idle();
      return (held == buffers);
    endfunction
  endclass

  string       name;
  int unsigned seed;
  int unsigned traffic_cycles;
  int unsigned reset_at;
  longint      cycle;
  longint      watchdog;

  mesh_sink    rsp_sink;
  mesh_sink    dat_sink;

  // sources and their flits taken but not yet seen at the port
  int          rsp_next_seq     [NumRspSrc];
  int          rsp_offer_pct    [NumRspSrc];
  rspo_flit_t  rsp_taken        [NumRspSrc] [$];
  longint      rsp_taken_cycle  [NumRspSrc] [$];
  int          rsp_sent         [NumRspSrc];
  int          rsp_losses       [NumRspSrc];
  int          dat_next_seq;
  int          dat_offer_pct;
  dat_flit_t   dat_taken        [        $];
  longint      dat_taken_cycle  [        $];
  int          dat_sent;
  int          rsp_delivered;
  int          dat_delivered;
  bit          generate_new;
  bit          ing_taken;
  bit          trk_taken;
  bit          dat_taken_now;
  int          rsp_credit_model;
  int          dat_credit_model;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string reason);
    $display("RESULT %s FAIL %s (cycle %0d, seed %0d)", name, reason, cycle, seed);
    $fatal(1, reason);
  endtask

  function automatic rspo_flit_t make_rsp(int src, int seq);
    rspo_flit_t flit;
    flit = '0;
    flit.op = rspo_op_e'($urandom % 8);
    flit.dst = CoreW'($urandom);
    flit.txn = TxnW'($urandom);
    flit.slot = WdbW'(src);
    flit.line = LaW'(seq);
    return flit;
  endfunction

  function automatic dat_flit_t make_dat(int seq);
    dat_flit_t flit;
    flit = '0;
    flit.op = DAT_READ;
    flit.dst = CoreW'($urandom);
    flit.beat = seq[0];
    flit.data = {8{$urandom}};
    flit.data[31:0] = 32'(seq);
    return flit;
  endfunction

  // present or hold each source
  task automatic drive_sources();
    if (!ing_out_rsp_valid && generate_new && chance(rsp_offer_pct[SrcIng])) begin
      ing_out_rsp_valid = 1'b1;
      ing_out_rsp_flit  = make_rsp(SrcIng, rsp_next_seq[SrcIng]);
      rsp_next_seq[SrcIng]++;
    end
    if (!trk_out_rsp_valid && generate_new && chance(rsp_offer_pct[SrcTrk])) begin
      trk_out_rsp_valid = 1'b1;
      trk_out_rsp_flit  = make_rsp(SrcTrk, rsp_next_seq[SrcTrk]);
      rsp_next_seq[SrcTrk]++;
    end
    if (!mem_out_dat_valid && generate_new && chance(dat_offer_pct)) begin
      mem_out_dat_valid = 1'b1;
      mem_out_dat_flit  = make_dat(dat_next_seq);
      dat_next_seq++;
    end
  endtask

  task automatic observe();
    bit rsp_avail;
    rsp_avail = (rsp_credit_model > 0);
    if (out_mem_dat_ready != (dat_credit_model > 0)) begin
      fail("data ready differs from the credits held");
    end

    // port side
    if (hn_mesh_rsp_valid) begin
      int src = int'(hn_mesh_rsp_flit.slot);
      if (!rsp_sink.receive()) begin
        fail("response sent without a credit");
      end
      if (src >= int'(NumRspSrc) || rsp_taken[src].size() == 0) begin
        fail("response at the port that no source gave");
      end
      if (hn_mesh_rsp_flit != rsp_taken[src][0]) begin
        fail($sformatf("response from source %0d out of order or corrupted", src));
      end
      if (cycle != rsp_taken_cycle[src][0] + 1) begin
        fail("response not registered at the port in the cycle after it was taken");
      end
      void'(rsp_taken[src].pop_front());
      void'(rsp_taken_cycle[src].pop_front());
      rsp_delivered++;
    end
    if (hn_mesh_dat_valid) begin
      if (!dat_sink.receive()) begin
        fail("data sent without a credit");
      end
      if (dat_taken.size() == 0 || hn_mesh_dat_flit != dat_taken[0]) begin
        fail("data beat out of order or corrupted");
      end
      if (cycle != dat_taken_cycle[0] + 1) begin
        fail("data not registered at the port in the cycle after it was taken");
      end
      void'(dat_taken.pop_front());
      void'(dat_taken_cycle.pop_front());
      dat_delivered++;
    end

    // source side
    if (out_ing_rsp_ready && !ing_out_rsp_valid || out_trk_rsp_ready && !trk_out_rsp_valid) begin
      fail("ready without valid");
    end
    if (ing_out_rsp_valid && out_ing_rsp_ready) begin
      rsp_taken[SrcIng].push_back(ing_out_rsp_flit);
      rsp_taken_cycle[SrcIng].push_back(cycle);
      rsp_sent[SrcIng]++;
    end
    if (trk_out_rsp_valid && out_trk_rsp_ready) begin
      rsp_taken[SrcTrk].push_back(trk_out_rsp_flit);
      rsp_taken_cycle[SrcTrk].push_back(cycle);
      rsp_sent[SrcTrk]++;
    end
    if (rsp_avail && ing_out_rsp_valid && trk_out_rsp_valid && !out_ing_rsp_ready &&
        !out_trk_rsp_ready) begin
      fail("both sources valid with a credit and neither taken");
    end

    // round robin: a waiting source loses at most once
    for (int s = 0; s < int'(NumRspSrc); s++) begin
      bit valid = (s == int'(SrcIng)) ? ing_out_rsp_valid : trk_out_rsp_valid;
      bit ready = (s == int'(SrcIng)) ? out_ing_rsp_ready : out_trk_rsp_ready;
      if (valid && !ready && rsp_avail) begin
        rsp_losses[s]++;
        if (rsp_losses[s] > 1) begin
          fail($sformatf("response source %0d passed over twice", s));
        end
      end else if (ready) begin
        rsp_losses[s] = 0;
      end
    end

    if (mem_out_dat_valid && out_mem_dat_ready) begin
      dat_taken.push_back(mem_out_dat_flit);
      dat_taken_cycle.push_back(cycle);
      dat_sent++;
    end

    // credits as the arbiter should count them
    ing_taken = ing_out_rsp_valid && out_ing_rsp_ready;
    trk_taken = trk_out_rsp_valid && out_trk_rsp_ready;
    dat_taken_now = mem_out_dat_valid && out_mem_dat_ready;
    rsp_credit_model += int'(mesh_hn_rsp_credit) - int'(ing_taken) - int'(trk_taken);
    dat_credit_model += int'(mesh_hn_dat_credit) - int'(dat_taken_now);
  endtask

  // sources drop what was taken, then offer again
  task automatic retire_taken();
    if (ing_taken) begin
      ing_out_rsp_valid = 1'b0;
    end
    if (trk_taken) begin
      trk_out_rsp_valid = 1'b0;
    end
    if (dat_taken_now) begin
      mem_out_dat_valid = 1'b0;
    end
    ing_taken = 1'b0;
    trk_taken = 1'b0;
    dat_taken_now = 1'b0;
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > watchdog) begin
      fail("cycle watchdog");
    end
    #1;
    retire_taken();
    drive_sources();
    mesh_hn_rsp_credit = rsp_sink.credit_now();
    mesh_hn_dat_credit = dat_sink.credit_now();
    #3;
    observe();
  endtask

  task automatic restart_mesh();
    rsp_sink.restart(1 + ($urandom % 8), 30 + ($urandom % 70));
    dat_sink.restart(1 + ($urandom % 8), 30 + ($urandom % 70));
    for (int s = 0; s < int'(NumRspSrc); s++) begin
      rsp_offer_pct[s] = 10 + ($urandom % 90);
      rsp_losses[s] = 0;
    end
    dat_offer_pct = 10 + ($urandom % 90);
  endtask

  task automatic reset_phase();
    #1;
    rst_n = 1'b0;
    ing_out_rsp_valid = 1'b0;
    trk_out_rsp_valid = 1'b0;
    mem_out_dat_valid = 1'b0;
    mesh_hn_rsp_credit = 1'b0;
    mesh_hn_dat_credit = 1'b0;
    for (int s = 0; s < int'(NumRspSrc); s++) begin
      rsp_taken[s].delete();
      rsp_taken_cycle[s].delete();
    end
    dat_taken.delete();
    dat_taken_cycle.delete();
    ing_taken = 1'b0;
    trk_taken = 1'b0;
    dat_taken_now = 1'b0;
    rsp_credit_model = 0;
    dat_credit_model = 0;
    #1;
    if (hn_mesh_rsp_valid || hn_mesh_dat_valid || out_ing_rsp_ready || out_trk_rsp_ready ||
        out_mem_dat_ready) begin
      fail("port valid or source ready during reset");
    end
    repeat (ResetHold) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // with every source valid and no credit nothing may move
    ing_out_rsp_valid = 1'b1;
    ing_out_rsp_flit = make_rsp(SrcIng, rsp_next_seq[SrcIng]);
    rsp_next_seq[SrcIng]++;
    trk_out_rsp_valid = 1'b1;
    trk_out_rsp_flit  = make_rsp(SrcTrk, rsp_next_seq[SrcTrk]);
    rsp_next_seq[SrcTrk]++;
    mem_out_dat_valid = 1'b1;
    mem_out_dat_flit  = make_dat(dat_next_seq);
    dat_next_seq++;
    repeat (4) begin
      @(posedge clk);
      cycle++;
      #4;
      if (out_ing_rsp_ready || out_trk_rsp_ready || out_mem_dat_ready || hn_mesh_rsp_valid ||
          hn_mesh_dat_valid) begin
        fail("flit taken without a credit after reset");
      end
    end

    // the first credit of each channel moves one flit, at the port two cycles later
    @(posedge clk);
    cycle++;
    #1;
    restart_mesh();
    rsp_sink.owed--;
    rsp_sink.held++;
    dat_sink.owed--;
    dat_sink.held++;
    mesh_hn_rsp_credit = 1'b1;
    mesh_hn_dat_credit = 1'b1;
    #3;
    observe();
    @(posedge clk);
    cycle++;
    #1;
    mesh_hn_rsp_credit = 1'b0;
    mesh_hn_dat_credit = 1'b0;
    #3;
    if (!out_mem_dat_ready || !(out_ing_rsp_ready || out_trk_rsp_ready)) begin
      fail("first credit after reset not used in the next cycle");
    end
    observe();
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) begin
      name = "out_arb";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", traffic_cycles)) begin
      traffic_cycles = 20000;
    end
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = traffic_cycles / 2;
    end
    void'($urandom(seed));
    $display("%s: seed %0d", name, seed);
    watchdog = 2 * (longint'(traffic_cycles) + DrainLimit) + 1000;
    rsp_sink = new();
    dat_sink = new();
    cycle = 0;
    generate_new = 1'b1;
    rst_n = 1'b1;
    rsp_next_seq = '{default: 0};
    dat_next_seq = 0;
    rsp_sent = '{default: 0};
    dat_sent = 0;
    rsp_delivered = 0;
    dat_delivered = 0;
    reset_phase();

    // traffic, with the mesh settings changed now and then
    for (int i = 0; i < int'(traffic_cycles); i++) begin
      step();
      if (i % 1000 == 999) begin
        for (int s = 0; s < int'(NumRspSrc); s++) begin
          rsp_offer_pct[s] = 10 + ($urandom % 91);
        end
        dat_offer_pct = 10 + ($urandom % 91);
        rsp_sink.return_pct = 5 + ($urandom % 96);
        dat_sink.return_pct = 5 + ($urandom % 96);
      end
      if (i == int'(reset_at)) begin
        reset_phase();
      end
    end

    // drain
    generate_new = 1'b0;
    rsp_sink.return_pct = 100;
    dat_sink.return_pct = 100;
    for (int i = 0; i <= int'(DrainLimit); i++) begin
      if (!ing_out_rsp_valid && !trk_out_rsp_valid && !mem_out_dat_valid &&
          rsp_taken[SrcIng].size() == 0 && rsp_taken[SrcTrk].size() == 0 &&
          dat_taken.size() == 0 && rsp_sink.idle() && dat_sink.idle()) begin
        break;
      end
      if (i == int'(DrainLimit)) begin
        fail("watchdog: flits never delivered");
      end
      step();
    end
    if (rsp_credit_model != rsp_sink.buffers || dat_credit_model != dat_sink.buffers) begin
      fail("credits not all returned");
    end
    if (rsp_delivered == 0 || dat_delivered == 0 || rsp_sent[SrcIng] == 0 ||
        rsp_sent[SrcTrk] == 0) begin
      fail("no traffic");
    end
    $display("%s: %0d responses (%0d ingress, %0d tracker), %0d data beats", name, rsp_delivered,
             rsp_sent[SrcIng], rsp_sent[SrcTrk], dat_delivered);
    $display("RESULT %s PASS", name);
    $finish;
  end

endmodule
