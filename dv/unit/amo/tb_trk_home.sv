module tb_trk_home;
  import lhn_pkg::*;

  logic                                   clk;
  logic                                   rst_n;
  logic          [NumTrk-1:0]             pool_home_alloc;
  logic          [NumTrk-1:0]             lock_home_free;
  dir_op_e       [NumTrk-1:0]             pool_home_op;
  logic                                   pool_home_io_take;
  io_req_t                                pool_home_io_req;
  logic          [NumTrk-1:0]             home_pool_slot_valid;
  logic          [NumTrk-1:0][  WdbW-1:0] home_pool_slot;
  logic          [NumTrk-1:0]             home_pool_full;
  logic          [NumTrk-1:0][IoTagW-1:0] home_pool_io_tag;
  logic                                   dir_trk_disp_valid_d6;
  dir_trk_disp_t                          dir_trk_disp_d6;
  logic          [NumTrk-1:0]             state_home_acks_done;
  logic          [NumTrk-1:0][       1:0] state_home_beats;
  logic          [NumTrk-1:0]             state_home_capture_sure;
  logic          [NumTrk-1:0][  WdbW-1:0] state_home_slot;
  logic          [NumTrk-1:0]             state_home_wr_done;
  logic          [NumTrk-1:0]             state_home_rd_take;
  logic          [NumTrk-1:0]             home_state_own;
  logic          [NumTrk-1:0]             home_state_busy;
  logic          [NumTrk-1:0]             home_state_wr_ok;
  logic          [NumTrk-1:0]             home_state_wr_write;
  logic          [NumTrk-1:0]             home_state_rd_ok;
  rd_dest_e      [NumTrk-1:0]             home_state_rd_dest;
  logic                                   mem_trk_sent_valid;
  logic          [  TrkW-1:0]             mem_trk_sent_trk;
  logic                                   trk_mem_fetch_valid;
  mem_fetch_t                             trk_mem_fetch;
  logic                                   mem_trk_fetch_ready;
  logic          [NumTrk-1:0]             trk_amo_send_ok;
  logic                                   amo_trk_done_valid;
  logic          [  TrkW-1:0]             amo_trk_done_trk;
  logic                                   trk_io_ready_valid;
  logic          [IoTagW-1:0]             trk_io_ready_tag;
  logic                                   io_trk_go_valid;
  logic          [IoTagW-1:0]             io_trk_go_tag;
  logic                                   trk_io_done_valid;
  logic          [IoTagW-1:0]             trk_io_done_tag;

  lhn_trk_home u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pool_home_alloc        (pool_home_alloc),
      .lock_home_free         (lock_home_free),
      .pool_home_op           (pool_home_op),
      .pool_home_io_take      (pool_home_io_take),
      .pool_home_io_req       (pool_home_io_req),
      .home_pool_slot_valid   (home_pool_slot_valid),
      .home_pool_slot         (home_pool_slot),
      .home_pool_full         (home_pool_full),
      .home_pool_io_tag       (home_pool_io_tag),
      .dir_trk_disp_valid_d6  (dir_trk_disp_valid_d6),
      .dir_trk_disp_d6        (dir_trk_disp_d6),
      .state_home_acks_done   (state_home_acks_done),
      .state_home_beats       (state_home_beats),
      .state_home_capture_sure(state_home_capture_sure),
      .state_home_slot        (state_home_slot),
      .state_home_wr_done     (state_home_wr_done),
      .state_home_rd_take     (state_home_rd_take),
      .home_state_own         (home_state_own),
      .home_state_busy        (home_state_busy),
      .home_state_wr_ok       (home_state_wr_ok),
      .home_state_wr_write    (home_state_wr_write),
      .home_state_rd_ok       (home_state_rd_ok),
      .home_state_rd_dest     (home_state_rd_dest),
      .mem_trk_sent_valid     (mem_trk_sent_valid),
      .mem_trk_sent_trk       (mem_trk_sent_trk),
      .trk_mem_fetch_valid    (trk_mem_fetch_valid),
      .trk_mem_fetch          (trk_mem_fetch),
      .mem_trk_fetch_ready    (mem_trk_fetch_ready),
      .trk_amo_send_ok        (trk_amo_send_ok),
      .amo_trk_done_valid     (amo_trk_done_valid),
      .amo_trk_done_trk       (amo_trk_done_trk),
      .trk_io_ready_valid     (trk_io_ready_valid),
      .trk_io_ready_tag       (trk_io_ready_tag),
      .io_trk_go_valid        (io_trk_go_valid),
      .io_trk_go_tag          (io_trk_go_tag),
      .trk_io_done_valid      (trk_io_done_valid),
      .trk_io_done_tag        (trk_io_done_tag)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // What a flow must do, from the protocol chapter's home actions
  typedef enum {
    FL_AMO_MEMORY,
    FL_AMO_OWNER,
    FL_AMO_OWNER_EMPTY,
    FL_AMO_COUNTED,
    FL_AMO_UNKNOWN,
    FL_RD_MEMORY,
    FL_RD_OWNER,
    FL_RD_OWNER_EMPTY,
    FL_RD_UNKNOWN,
    FL_RD_UNKNOWN_EMPTY,
    FL_WR_PLAIN,
    FL_WR_OWNER,
    FL_WR_OWNER_EMPTY,
    FL_COUNT
  } flow_e;

  string       name;
  int unsigned seed;
  int          errors;
  int          flows_done          [FL_COUNT];
  int          t_cur;
  int          tag_cur;
  int          slot_cur;

  // what the testbench has seen of the running flow
  int          n_fetch;
  mem_fetch_t  last_fetch;
  int          n_read;
  rd_dest_e    last_read_dest;
  int          n_write;
  bit          last_write;
  int          n_ready;
  int          n_done;
  bit          go_given;
  bit          result_sent;
  bit          write_before_go;
  bit          write_before_acks;
  int          ready_before_acks;
  bit          write_before_result;
  bit          read_before_write;
  bit          send_before_acks;

  task automatic fail(input string what);
    errors++;
    if (errors <= 12) $display("mismatch at %0t: %s", $time, what);
  endtask

  // memory interface, tracker state registers, atomic unit and bridge models
  always @(posedge clk) begin
    mem_trk_fetch_ready <= 1'($urandom_range(1));
    state_home_wr_done <= '0;
    state_home_rd_take <= '0;
    amo_trk_done_valid <= 1'b0;
    io_trk_go_valid <= 1'b0;
    if (rst_n) begin
      if (trk_mem_fetch_valid && mem_trk_fetch_ready) begin
        n_fetch++;
        last_fetch = trk_mem_fetch;
      end
      if (home_state_wr_ok[t_cur] && !state_home_wr_done[t_cur] && $urandom_range(2) == 0) begin
        state_home_wr_done[t_cur] <= 1'b1;
        n_write++;
        last_write = home_state_wr_write[t_cur];
        if (pool_home_op[t_cur] == OP_IO_WRITE && !go_given) write_before_go = 1;
        if (pool_home_op[t_cur] == OP_IO_WRITE && !state_home_acks_done[t_cur])
          write_before_acks = 1;
        if (pool_home_op[t_cur] == OP_AMO && !result_sent) write_before_result = 1;
      end
      if (home_state_rd_ok[t_cur] && !state_home_rd_take[t_cur] && $urandom_range(2) == 0) begin
        state_home_rd_take[t_cur] <= 1'b1;
        n_read++;
        last_read_dest = home_state_rd_dest[t_cur];
        if (n_write == 0 && pool_home_op[t_cur] == OP_IO_READ) read_before_write = 1;
      end
      if (trk_amo_send_ok[t_cur] && !result_sent && $urandom_range(3) == 0) begin
        amo_trk_done_valid <= 1'b1;
        amo_trk_done_trk   <= TrkW'(t_cur);
        result_sent = 1;
      end
      if ((trk_amo_send_ok & ~state_home_acks_done) != '0) send_before_acks = 1;
      if (trk_io_ready_valid) begin
        n_ready++;
        if (trk_io_ready_tag != IoTagW'(tag_cur)) fail("ready tag");
        if (!state_home_acks_done[t_cur]) ready_before_acks++;
      end
      if (n_ready > 0 && !go_given && $urandom_range(4) == 0) begin
        io_trk_go_valid <= 1'b1;
        io_trk_go_tag   <= IoTagW'(tag_cur);
        go_given = 1;
      end
      if (trk_io_done_valid) begin
        n_done++;
        if (trk_io_done_tag != IoTagW'(tag_cur)) fail("done tag");
      end
    end
  end

  task automatic clear_seen();
    n_fetch = 0;
    n_read = 0;
    n_write = 0;
    n_ready = 0;
    n_done = 0;
    go_given = 0;
    result_sent = 0;
    write_before_go = 0;
    write_before_acks = 0;
    write_before_result = 0;
    read_before_write = 0;
    send_before_acks = 0;
  endtask

  // one flow on one tracker, from allocation to the end of its phases
  task automatic run_flow(input flow_e flow);
    dir_op_e op;
    bit mem_read;
    bit mem_defer;
    bit capture;
    bit data;
    bcast_e bcast;
    bit full;
    int cycles;
    t_cur = $urandom_range(NumTrk - 1);
    tag_cur = $urandom_range((1 << IoTagW) - 1);
    slot_cur = $urandom_range(NumWdb - 1);
    op = (flow <= FL_AMO_UNKNOWN) ? OP_AMO : (flow <= FL_RD_UNKNOWN_EMPTY) ? OP_IO_READ :
        OP_IO_WRITE;
    mem_read = (flow == FL_AMO_MEMORY) || (flow == FL_RD_MEMORY);
    mem_defer = (flow == FL_AMO_COUNTED) || (flow == FL_AMO_UNKNOWN) || (flow == FL_RD_UNKNOWN) ||
        (flow == FL_RD_UNKNOWN_EMPTY);
    bcast = (flow inside {FL_AMO_UNKNOWN, FL_RD_UNKNOWN, FL_RD_UNKNOWN_EMPTY}) ? BC_FULL :
        (flow == FL_AMO_COUNTED) ? BC_COUNTED : BC_NONE;
    capture = !(flow inside {FL_AMO_MEMORY, FL_AMO_COUNTED, FL_RD_MEMORY, FL_WR_PLAIN});
    data = flow inside {FL_AMO_OWNER, FL_AMO_UNKNOWN, FL_RD_OWNER, FL_RD_UNKNOWN, FL_WR_OWNER};
    full = (flow == FL_WR_PLAIN) && $urandom_range(1);
    clear_seen();

    // allocation, the i/o fields taken in d0 and the tracker written in d1
    pool_home_op[t_cur] <= op;
    pool_home_alloc <= '0;
    pool_home_io_take <= (op != OP_AMO);
    pool_home_io_req.write <= (op == OP_IO_WRITE);
    pool_home_io_req.line <= LaW'({$urandom, $urandom});
    pool_home_io_req.full <= full;
    pool_home_io_req.slot <= WdbW'(slot_cur);
    pool_home_io_req.tag <= IoTagW'(tag_cur);
    @(posedge clk);
    pool_home_alloc[t_cur] <= 1'b1;
    pool_home_io_take <= 1'b0;
    pool_home_io_req <= '0;
    @(posedge clk);
    pool_home_alloc <= '0;
    @(posedge clk);
    if (home_pool_slot_valid[t_cur] !== (op == OP_IO_WRITE)) fail("slot kept for re-issue");
    if (op == OP_IO_WRITE && (home_pool_slot[t_cur] !== WdbW'(slot_cur) ||
                              home_pool_full[t_cur] !== full))
      fail("i/o write fields for re-issue");
    if (op != OP_AMO && home_pool_io_tag[t_cur] !== IoTagW'(tag_cur)) fail("tag for re-issue");
    if (!home_state_own[t_cur]) fail("own");
    if (home_state_busy[t_cur]) fail("busy before its pass");

    // d5 disposition
    repeat ($urandom_range(3)) @(posedge clk);
    state_home_acks_done[t_cur] <= 1'b0;
    state_home_beats[t_cur] <= '0;
    state_home_capture_sure[t_cur] <= 1'b0;
    state_home_slot[t_cur] <= WdbW'(slot_cur);
    dir_trk_disp_valid_d6 <= 1'b1;
    dir_trk_disp_d6 <= '0;
    dir_trk_disp_d6.trk <= TrkW'(t_cur);
    dir_trk_disp_d6.disp <= DISP_ACTIVE;
    dir_trk_disp_d6.mem_read <= mem_read;
    dir_trk_disp_d6.mem_defer <= mem_defer;
    dir_trk_disp_d6.data_capture <= capture || (op == OP_AMO);
    dir_trk_disp_d6.slot <= WdbW'(slot_cur);
    dir_trk_disp_d6.bcast <= bcast;
    @(posedge clk);
    dir_trk_disp_valid_d6 <= 1'b0;

    // acks and recalled data arrive in either order
    repeat ($urandom_range(6)) @(posedge clk);
    if (data) begin
      state_home_capture_sure[t_cur] <= 1'b1;
      repeat ($urandom_range(4)) @(posedge clk);
      state_home_beats[t_cur] <= 2'b01;
      repeat ($urandom_range(3)) @(posedge clk);
      if (n_fetch != 0 || n_read != 0) fail("line used before both beats");
      state_home_beats[t_cur] <= 2'b11;
    end
    repeat ($urandom_range(6)) @(posedge clk);
    if (n_fetch != 0 || n_read != 0) fail("acted before its acks");
    state_home_acks_done[t_cur] <= 1'b1;

    // memory read data sent, some time after the read
    cycles = 0;
    while (home_state_busy[t_cur] || cycles < 3) begin
      @(posedge clk);
      cycles++;
      mem_trk_sent_valid <= 1'b0;
      if (u_dut.mem_wait_q[t_cur] && $urandom_range(7) == 0) begin
        mem_trk_sent_valid <= 1'b1;
        mem_trk_sent_trk   <= TrkW'(t_cur);
      end
      if (cycles > 400) begin
        fail($sformatf("flow %s never finished", flow.name()));
        break;
      end
    end
    mem_trk_sent_valid <= 1'b0;

    // outcome
    case (op)
      OP_AMO: begin
        if (!result_sent) fail("atomic without a result");
        if (n_write != 1 || !last_write) fail("atomic slot not written to memory once");
        if (write_before_result) fail("atomic slot written before its result");
        if (data) begin
          if (n_fetch != 1 || n_read != 0) fail("atomic with data must fetch its slot");
          if (last_fetch.dest != RD_DEST_AMO || last_fetch.release_slot ||
              last_fetch.slot != WdbW'(slot_cur) || last_fetch.trk != TrkW'(t_cur))
            fail("atomic fetch fields");
        end else if (mem_read) begin
          if (n_fetch != 0 || n_read != 0) fail("atomic with a d5 read reads nothing more");
        end else begin
          if (n_fetch != 0 || n_read != 1 || last_read_dest != RD_DEST_AMO)
            fail("atomic without data reads memory for the atomic unit");
        end
      end
      OP_IO_READ: begin
        if (flow == FL_RD_OWNER) begin
          if (n_fetch != 1 || n_read != 0 || n_write != 0) fail("copied line goes to the bridge");
          if (last_fetch.dest != RD_DEST_IO || !last_fetch.release_slot ||
              last_fetch.io_tag != IoTagW'(tag_cur) || last_fetch.slot != WdbW'(slot_cur))
            fail("i/o fetch fields");
        end else if (mem_read) begin
          if (n_fetch != 0 || n_read != 0 || n_write != 0) fail("i/o read from memory at d5");
        end else begin
          if (n_fetch != 0 || n_read != 1 || n_write != 1 || last_read_dest != RD_DEST_IO)
            fail("i/o read frees or writes its slot, then reads memory");
          if (last_write != data) fail("dirty data written, an empty slot only freed");
          if (read_before_write) fail("i/o read before the dirty data was written");
        end
      end
      default: begin
        if (n_ready != 1 || n_done != 1 || n_write != 1 || !last_write)
          fail("i/o write commits once");
        if (write_before_go) fail("i/o write handed to memory before go");
        if (write_before_acks) fail("i/o write handed to memory before its acks");
        if (n_fetch != 0 || n_read != 0) fail("i/o write reads nothing");
      end
    endcase
    if (send_before_acks) fail("result permitted before every ack");

    // free
    lock_home_free[t_cur] <= 1'b1;
    @(posedge clk);
    lock_home_free[t_cur] <= 1'b0;
    flows_done[flow]++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "trk_home";
    void'($urandom(seed));
    errors = 0;
    ready_before_acks = 0;
    foreach (flows_done[i]) flows_done[i] = 0;
    rst_n = 1'b0;
    pool_home_alloc = '0;
    lock_home_free = '0;
    pool_home_op = {NumTrk{OP_READ_SHARED}};
    pool_home_io_take = 1'b0;
    pool_home_io_req = '0;
    dir_trk_disp_valid_d6 = 1'b0;
    dir_trk_disp_d6 = '0;
    state_home_acks_done = '0;
    state_home_beats = '0;
    state_home_capture_sure = '0;
    state_home_slot = '0;
    state_home_wr_done = '0;
    state_home_rd_take = '0;
    mem_trk_sent_valid = 1'b0;
    mem_trk_sent_trk = '0;
    mem_trk_fetch_ready = 1'b0;
    amo_trk_done_valid = 1'b0;
    amo_trk_done_trk = '0;
    io_trk_go_valid = 1'b0;
    io_trk_go_tag = '0;
    t_cur = 0;
    tag_cur = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < 600; n++) begin
      run_flow(flow_e'($urandom_range(int'(FL_COUNT) - 1)));
    end

    for (int i = 0; i < int'(FL_COUNT); i++) begin
      $display("%s %0d", flow_e'(i), flows_done[i]);
      if (flows_done[i] == 0) begin
        $display("RESULT %s FAIL flow %s not run", name, flow_e'(i));
        $fatal(1);
      end
    end
    // an i/o write is reported as soon as it holds its line, before its acks
    $display("i/o writes reported before their acks: %0d", ready_before_acks);
    if (ready_before_acks == 0) fail("no i/o write was reported before its acks");
    if (errors != 0) begin
      $display("RESULT %s FAIL %0d mismatches", name, errors);
      $fatal(1);
    end
    $display("RESULT %s PASS", name);
    $finish;
  end

  initial begin
    #20000000;
    $display("RESULT %s FAIL watchdog", name);
    $fatal(1);
  end

endmodule
