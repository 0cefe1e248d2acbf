// models keep behavioural state updated in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
module lhn_tb_axi_mem
  import lhn_pkg::*;
  import lhn_tb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                hn_mem_awvalid,
    input  logic [  MemIdW-1:0] hn_mem_awid,
    input  logic [AxiAddrW-1:0] hn_mem_awaddr,
    input  logic [         7:0] hn_mem_awlen,
    input  logic [         2:0] hn_mem_awsize,
    input  logic [         1:0] hn_mem_awburst,
    output logic                mem_hn_awready,
    input  logic                hn_mem_wvalid,
    input  logic [AxiDataW-1:0] hn_mem_wdata,
    input  logic [AxiStrbW-1:0] hn_mem_wstrb,
    input  logic                hn_mem_wlast,
    output logic                mem_hn_wready,
    output logic                mem_hn_bvalid,
    output logic [  MemIdW-1:0] mem_hn_bid,
    output logic [         1:0] mem_hn_bresp,
    input  logic                hn_mem_bready,
    input  logic                hn_mem_arvalid,
    input  logic [  MemIdW-1:0] hn_mem_arid,
    input  logic [AxiAddrW-1:0] hn_mem_araddr,
    input  logic [         7:0] hn_mem_arlen,
    input  logic [         2:0] hn_mem_arsize,
    input  logic [         1:0] hn_mem_arburst,
    output logic                mem_hn_arready,
    output logic                mem_hn_rvalid,
    output logic [  MemIdW-1:0] mem_hn_rid,
    output logic [AxiDataW-1:0] mem_hn_rdata,
    output logic [         1:0] mem_hn_rresp,
    output logic                mem_hn_rlast,
    input  logic                hn_mem_rready
);

  typedef struct {
    logic [MemIdW-1:0] id;
    line_t             line;
    longint            due;
  } burst_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } wbeat_t;

  // settings
  int unsigned latency_min = 120;
  int unsigned latency_max = 120;
  int unsigned ready_bp_pct = 0;
  int unsigned valid_bp_pct = 0;

  // Read data of different ids interleaved by beat. Every due burst is opened, and
  // R_FIRST_BEATS sends the first beat of every open burst, oldest first, ahead of any last
  // beat, while R_RANDOM sends a beat of an open burst picked at random. Bursts of one id
  // never overlap.
  r_order_e    r_order = R_WHOLE_BURST;
  burst_t      r_open            [     $];
  bit          r_open_beat       [     $];
  int unsigned r_split_beats;

  line_data_t  mem               [line_t];
  burst_t      rd_q              [     $];
  burst_t      aw_q              [     $];
  wbeat_t      w_q               [     $];
  burst_t      b_q               [     $];
  bit          r_busy;
  burst_t      r_cur;
  bit          r_beat;
  int unsigned reads;
  int unsigned writes;

  function automatic line_data_t read_line(line_t line);
    return mem.exists(line) ? mem[line] : init_line(line);
  endfunction

  function automatic longint latency();
    return longint'(rand_range(latency_max, latency_min));
  endfunction

  function automatic bit ready_now();
    return ready_bp_pct == 0 || rand_range(99) >= ready_bp_pct;
  endfunction

  function automatic bit valid_now();
    return valid_bp_pct == 0 || rand_range(99) >= valid_bp_pct;
  endfunction

  function automatic void check_burst(string ch, logic [AxiAddrW-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (addr[5:0] != 0 || len != 8'd1 || size != 3'd5 || burst != 2'd1)
      tb_error(
          $sformatf(
          "%s burst addr %h len %0d size %0d burst %0d is not one line", ch, addr, len, size, burst
          ));
  endfunction

  // oldest entry of its id whose time has come, picked at random among ids
  function automatic int pick(ref burst_t q[$]);
    int choice[$];
    bit older;
    for (int i = 0; i < q.size(); i++) begin
      if (q[i].due > cyc) continue;
      older = 1'b0;
      for (int j = 0; j < i; j++) if (q[j].id == q[i].id) older = 1'b1;
      if (!older) choice.push_back(i);
    end
    if (choice.size() == 0) return -1;
    return choice[rand_range(choice.size()-1)];
  endfunction

  function automatic bit is_idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 &&
        !r_busy && !mem_hn_bvalid && r_open.size() == 0;
  endfunction

  // every due burst that is the oldest of its id and whose id has no burst open
  function automatic void open_due();
    bit blocked;
    int i;
    i = 0;
    while (i < rd_q.size()) begin
      blocked = rd_q[i].due > cyc;
      for (int j = 0; j < i && !blocked; j++) if (rd_q[j].id == rd_q[i].id) blocked = 1'b1;
      foreach (r_open[k]) if (r_open[k].id == rd_q[i].id) blocked = 1'b1;
      if (blocked) begin
        i++;
      end else begin
        r_open.push_back(rd_q[i]);
        r_open_beat.push_back(1'b0);
        rd_q.delete(i);
      end
    end
  endfunction

  // one beat of an open burst, with the other bursts still open counted as split
  function automatic void send_interleaved();
    int k;
    line_data_t data;
    burst_t cur;
    bit beat;
    open_due();
    if (r_open.size() == 0 || !valid_now()) return;
    k = 0;
    if (r_order == R_RANDOM) k = int'(rand_range(r_open.size() - 1));
    else
      for (int j = r_open.size() - 1; j >= 0; j--) if (!r_open_beat[j]) k = j;
    cur = r_open[k];
    beat = r_open_beat[k];
    r_open.delete(k);
    r_open_beat.delete(k);
    if (!beat) begin
      r_open.push_back(cur);
      r_open_beat.push_back(1'b1);
    end
    foreach (r_open_beat[j]) if (r_open_beat[j] && r_open[j].id != cur.id) r_split_beats++;
    data = read_line(cur.line);
    mem_hn_rvalid <= 1'b1;
    mem_hn_rid <= cur.id;
    mem_hn_rdata <= data[beat*AxiDataW+:AxiDataW];
    mem_hn_rresp <= 2'b00;
    mem_hn_rlast <= beat;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int i;
    line_data_t data;
    random_now = random_mem;
    if (!rst_n) begin
      rd_q.delete();
      r_open.delete();
      r_open_beat.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      r_busy = 1'b0;
      r_beat = 1'b0;
      mem_hn_awready <= 1'b0;
      mem_hn_wready <= 1'b0;
      mem_hn_arready <= 1'b0;
      mem_hn_bvalid <= 1'b0;
      mem_hn_bid <= '0;
      mem_hn_bresp <= '0;
      mem_hn_rvalid <= 1'b0;
      mem_hn_rid <= '0;
      mem_hn_rdata <= '0;
      mem_hn_rresp <= '0;
      mem_hn_rlast <= 1'b0;
    end else begin
      // address and write data
      if (hn_mem_arvalid && mem_hn_arready) begin
        check_burst("AR", hn_mem_araddr, hn_mem_arlen, hn_mem_arsize, hn_mem_arburst);
        rd_q.push_back('{id: hn_mem_arid, line: line_of(hn_mem_araddr), due: cyc + latency()});
        reads++;
      end
      if (hn_mem_awvalid && mem_hn_awready) begin
        check_burst("AW", hn_mem_awaddr, hn_mem_awlen, hn_mem_awsize, hn_mem_awburst);
        aw_q.push_back('{id: hn_mem_awid, line: line_of(hn_mem_awaddr), due: 0});
      end
      if (hn_mem_wvalid && mem_hn_wready)
        w_q.push_back('{data: hn_mem_wdata, strb: hn_mem_wstrb, last: hn_mem_wlast});
      mem_hn_arready <= ready_now();
      mem_hn_awready <= ready_now();
      mem_hn_wready  <= ready_now();

      // commit a write once its address and both beats are in
      if (aw_q.size() > 0 && w_q.size() >= 2) begin
        if (w_q[0].last || !w_q[1].last)
          tb_error("W burst is not two beats with WLAST on the second");
        data = read_line(aw_q[0].line);
        for (int b = 0; b < 2; b++)
        for (int k = 0; k < AxiStrbW; k++)
        if (w_q[b].strb[k]) data[b*AxiDataW+k*8+:8] = w_q[b].data[k*8+:8];
        mem[aw_q[0].line] = data;
        writes++;
        b_q.push_back('{id: aw_q[0].id, line: aw_q[0].line, due: cyc + latency() / 4});
        void'(aw_q.pop_front());
        void'(w_q.pop_front());
        void'(w_q.pop_front());
      end

      // write responses
      if (mem_hn_bvalid && hn_mem_bready) mem_hn_bvalid <= 1'b0;
      if (!mem_hn_bvalid || hn_mem_bready) begin
        i = pick(b_q);
        if (i >= 0 && valid_now()) begin
          mem_hn_bvalid <= 1'b1;
          mem_hn_bid <= b_q[i].id;
          mem_hn_bresp <= 2'b00;
          b_q.delete(i);
        end
      end

      // read data, bursts out of order across ids, one at a time or interleaved by beat
      if (r_order != R_WHOLE_BURST) begin
        if (mem_hn_rvalid && hn_mem_rready) mem_hn_rvalid <= 1'b0;
        if (!mem_hn_rvalid || hn_mem_rready) send_interleaved();
      end else begin
        if (mem_hn_rvalid && hn_mem_rready) begin
          mem_hn_rvalid <= 1'b0;
          if (r_beat) r_busy = 1'b0;
          r_beat = !r_beat;
        end
        if (!mem_hn_rvalid || hn_mem_rready) begin
          if (!r_busy) begin
            i = pick(rd_q);
            if (i >= 0) begin
              r_cur = rd_q[i];
              rd_q.delete(i);
              r_busy = 1'b1;
              r_beat = 1'b0;
            end
          end
          if (r_busy && valid_now()) begin
            data = read_line(r_cur.line);
            mem_hn_rvalid <= 1'b1;
            mem_hn_rid <= r_cur.id;
            mem_hn_rdata <= data[r_beat*AxiDataW+:AxiDataW];
            mem_hn_rresp <= 2'b00;
            mem_hn_rlast <= r_beat;
          end
        end
      end
    end
    random_now = random_test;
  end

endmodule
