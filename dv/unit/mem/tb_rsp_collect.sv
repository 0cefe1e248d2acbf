module tb_rsp_collect;
  import lhn_pkg::*;

  localparam int unsigned Flits = 6000;
  localparam longint WatchdogCycles = 100000;

  typedef struct {
    logic [HtagW-1:0] htag;
    logic             beat;
    wdb_fill_t        fill;
  } data_event_t;

  logic                     clk;
  logic                     rst_n;
  logic                     dir_rsp_init_done;
  logic                     mesh_hn_rsp_valid;
  rspi_flit_t               mesh_hn_rsp_flit;
  logic                     hn_mesh_rsp_credit;
  logic                     mesh_hn_dat_valid;
  dat_flit_t                mesh_hn_dat_flit;
  logic                     hn_mesh_dat_credit;
  logic                     rsp_trk_ack_valid;
  snp_ack_t                 rsp_trk_ack;
  logic                     rsp_trk_compack_valid;
  logic        [ HtagW-1:0] rsp_trk_compack_htag;
  logic                     rsp_trk_data_valid;
  logic        [ HtagW-1:0] rsp_trk_data_htag;
  logic                     rsp_trk_data_beat;
  logic                     rsp_mem_wdb_valid;
  wdb_fill_t                rsp_mem_wdb_fill;
  logic                     rsp_snp_ack_valid;
  logic        [ CoreW-1:0] rsp_snp_ack_src;
  logic        [ HtagW-1:0] rsp_snp_ack_htag;
  logic                     rsp_snp_bdone_valid;
  logic        [BslotW-1:0] rsp_snp_bdone_slot;

  string                    name = "rsp_collect";
  int unsigned              seed;
  longint                   cycle;
  int                       rsp_credits;
  int                       dat_credits;
  int unsigned              send_pct;
  int                       rsp_sent;
  int                       dat_sent;
  snp_ack_t                 exp_acks              [$];
  snp_ack_t                 exp_srcs              [$];
  logic        [BslotW-1:0] exp_bdones            [$];
  int                       bdones_sent;
  logic        [ HtagW-1:0] exp_compacks          [$];
  data_event_t              exp_data              [$];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  lhn_rsp_collect u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_rsp_init_done    (dir_rsp_init_done),
      .mesh_hn_rsp_valid    (mesh_hn_rsp_valid),
      .mesh_hn_rsp_flit     (mesh_hn_rsp_flit),
      .hn_mesh_rsp_credit   (hn_mesh_rsp_credit),
      .mesh_hn_dat_valid    (mesh_hn_dat_valid),
      .mesh_hn_dat_flit     (mesh_hn_dat_flit),
      .hn_mesh_dat_credit   (hn_mesh_dat_credit),
      .rsp_trk_ack_valid    (rsp_trk_ack_valid),
      .rsp_trk_ack          (rsp_trk_ack),
      .rsp_trk_compack_valid(rsp_trk_compack_valid),
      .rsp_trk_compack_htag (rsp_trk_compack_htag),
      .rsp_trk_data_valid   (rsp_trk_data_valid),
      .rsp_trk_data_htag    (rsp_trk_data_htag),
      .rsp_trk_data_beat    (rsp_trk_data_beat),
      .rsp_mem_wdb_valid    (rsp_mem_wdb_valid),
      .rsp_mem_wdb_fill     (rsp_mem_wdb_fill),
      .rsp_snp_ack_valid    (rsp_snp_ack_valid),
      .rsp_snp_ack_src      (rsp_snp_ack_src),
      .rsp_snp_ack_htag     (rsp_snp_ack_htag),
      .rsp_snp_bdone_valid  (rsp_snp_bdone_valid),
      .rsp_snp_bdone_slot   (rsp_snp_bdone_slot)
  );

  task automatic fail(string reason);
    $display("RESULT %s FAIL %s", name, reason);
    $fatal(1, reason);
  endtask

  // mesh sender with its own credit counts
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      mesh_hn_rsp_valid <= 1'b0;
      mesh_hn_dat_valid <= 1'b0;
    end else begin
      rsp_credits += int'(hn_mesh_rsp_credit) - int'(mesh_hn_rsp_valid);
      dat_credits += int'(hn_mesh_dat_credit) - int'(mesh_hn_dat_valid);
      if (rsp_credits > int'(RspInCredits) || dat_credits > int'(DatInCredits)) begin
        fail("more credits returned than the initial count");
      end
      if (!dir_rsp_init_done && (hn_mesh_rsp_credit || hn_mesh_dat_credit)) begin
        fail("credit returned before directory init");
      end

      mesh_hn_rsp_valid <= 1'b0;
      if (rsp_credits > 0 && rsp_sent < Flits && ($urandom % 100) < send_pct) begin
        rspi_flit_t flit;
        flit = rspi_flit_t'({$urandom, $urandom});
        case ($urandom % 5)
          0, 1: flit.op = RSPI_SNP_ACK;
          2, 3: flit.op = RSPI_COMP_ACK;
          default: flit.op = RSPI_BCAST_DONE;
        endcase
        if (flit.op == RSPI_BCAST_DONE) begin
          exp_bdones.push_back(flit.bslot);
          bdones_sent++;
        end else if (flit.op == RSPI_SNP_ACK) begin
          snp_ack_t ack;
          ack.htag = flit.htag;
          ack.src = flit.src;
          ack.held = flit.held;
          ack.evict_pending = flit.evict_pending;
          ack.data_follows = flit.data_follows;
          exp_acks.push_back(ack);
          exp_srcs.push_back(ack);
        end else begin
          exp_compacks.push_back(flit.htag);
        end
        mesh_hn_rsp_valid <= 1'b1;
        mesh_hn_rsp_flit  <= flit;
        rsp_sent++;
      end

      mesh_hn_dat_valid <= 1'b0;
      if (dat_credits > 0 && dat_sent < Flits && ($urandom % 100) < send_pct) begin
        dat_flit_t   flit;
        data_event_t event_data;
        flit.op = (($urandom % 2) == 0) ? DAT_SNOOP : DAT_WRITEBACK;
        flit.src = CoreW'($urandom);
        flit.dst = '0;
        flit.txn = TxnW'($urandom);
        flit.htag = HtagW'($urandom);
        flit.slot = WdbW'($urandom);
        flit.state = grant_e'($urandom % 4);
        flit.comp_follows = 1'($urandom);
        flit.beat = 1'($urandom);
        flit.data = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        event_data.htag = flit.htag;
        event_data.beat = flit.beat;
        event_data.fill.slot = flit.slot;
        event_data.fill.beat = flit.beat;
        event_data.fill.strb = '1;
        event_data.fill.data = flit.data;
        exp_data.push_back(event_data);
        mesh_hn_dat_valid <= 1'b1;
        mesh_hn_dat_flit  <= flit;
        dat_sent++;
      end
    end
  end

  // routed events in arrival order
  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_trk_ack_valid) begin
        if (exp_acks.size() == 0 || rsp_trk_ack != exp_acks.pop_front()) begin
          fail("unexpected snoop ack to the trackers");
        end
      end
      if (rsp_snp_ack_valid) begin
        snp_ack_t ack;
        if (exp_srcs.size() == 0) begin
          fail("unexpected snoop ack to snoop issue");
        end
        ack = exp_srcs.pop_front();
        if (rsp_snp_ack_src != ack.src || rsp_snp_ack_htag != ack.htag) begin
          fail("snoop ack to snoop issue with wrong fields");
        end
      end
      if (rsp_snp_bdone_valid) begin
        if (exp_bdones.size() == 0 || rsp_snp_bdone_slot != exp_bdones.pop_front()) begin
          fail("unexpected delivery report");
        end
        if (rsp_trk_ack_valid || rsp_snp_ack_valid || rsp_trk_compack_valid) begin
          fail("delivery report routed as an ack");
        end
      end
      if (rsp_trk_compack_valid) begin
        if (exp_compacks.size() == 0 || rsp_trk_compack_htag != exp_compacks.pop_front()) begin
          fail("unexpected compack");
        end
      end
      if (rsp_mem_wdb_valid != rsp_trk_data_valid) begin
        fail("buffer fill and tracker data report differ");
      end
      if (rsp_mem_wdb_valid) begin
        data_event_t event_data;
        if (exp_data.size() == 0) begin
          fail("unexpected data");
        end
        event_data = exp_data.pop_front();
        if (rsp_mem_wdb_fill != event_data.fill || rsp_trk_data_htag != event_data.htag ||
            rsp_trk_data_beat != event_data.beat) begin
          fail("data routed with wrong fields");
        end
      end
    end
  end

  initial begin
    longint start_cycle;
    int     start_sent;
    real    rate;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("%s seed %0d", name, seed);
    void'($urandom(seed));
    cycle = 0;
    rsp_credits = 0;
    dat_credits = 0;
    bdones_sent = 0;
    send_pct = 0;
    rst_n = 1'b0;
    dir_rsp_init_done = 1'b0;
    mesh_hn_rsp_flit = '0;
    mesh_hn_dat_flit = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    dir_rsp_init_done <= 1'b1;
    repeat (12) @(posedge clk);
    if (rsp_credits != int'(RspInCredits) || dat_credits != int'(DatInCredits)) begin
      fail($sformatf("initial credits %0d and %0d", rsp_credits, dat_credits));
    end

    // full rate: one flit per cycle on each channel
    send_pct = 100;
    repeat (20) @(posedge clk);
    start_cycle = cycle;
    start_sent  = rsp_sent;
    repeat (1000) @(posedge clk);
    rate = real'(rsp_sent - start_sent) / real'(cycle - start_cycle);
    $display("response-in rate: %0.3f flits per cycle", rate);
    if (rate < 0.99) begin
      fail($sformatf("response-in rate %0.3f", rate));
    end

    // random gaps
    send_pct = 40;
    while (rsp_sent < Flits || dat_sent < Flits) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    $display("%0d delivery reports among %0d response flits", bdones_sent, rsp_sent);
    if (bdones_sent < Flits / 10) begin
      fail("too few delivery reports");
    end
    if (exp_acks.size() != 0 || exp_srcs.size() != 0 || exp_compacks.size() != 0 ||
        exp_bdones.size() != 0 || exp_data.size() != 0) begin
      fail("flits not routed");
    end
    if (rsp_credits != int'(RspInCredits) || dat_credits != int'(DatInCredits)) begin
      fail($sformatf("credits not all returned: %0d and %0d", rsp_credits, dat_credits));
    end
    $display("RESULT %s PASS", name);
    $finish;
  end

  initial begin
    #1;
    while (cycle < WatchdogCycles) begin
      @(posedge clk);
    end
    fail("watchdog");
  end

endmodule
