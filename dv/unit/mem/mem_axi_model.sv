module mem_axi_model
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input int unsigned ready_pct,
    input int unsigned lat_min,
    input int unsigned lat_max,
    input bit          interleave,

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
    logic [LaW-1:0]    line;
    logic [LineW-1:0]  data;
    int                beat;
    longint            due;
  } rd_t;

  typedef struct {
    logic [MemIdW-1:0] id;
    logic [LaW-1:0]    line;
  } aw_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } w_t;

  typedef struct {
    logic [MemIdW-1:0] id;
    logic [LaW-1:0]    line;
    logic [LineW-1:0]  data;
    logic [63:0]       strb;
    longint            due;
  } wr_t;

  logic   [ LineW-1:0] mem         [logic [LaW-1:0]];
  int                  busy_lines  [logic [LaW-1:0]];
  rd_t                 reads       [$];
  aw_t                 aws         [$];
  w_t                  ws          [$];
  wr_t                 writes      [$];
  longint              now;
  int                  r_index;
  int                  b_index;
  int                  errors;
  int                  reads_done;
  int                  writes_done;
  int                  r_beats;
  logic   [MemIdW-1:0] r_last_id;

  function automatic logic [LineW-1:0] init_value(logic [LaW-1:0] line);
    logic [LineW-1:0] value;
    for (int i = 0; i < 16; i++) begin
      value[i*32+:32] = line[31:0] * 32'(2 * i + 1) ^ (32'h9e37_79b9 + 32'(i) + 32'(line[LaW-1:32]));
    end
    return value;
  endfunction

  function automatic logic [LineW-1:0] peek(logic [LaW-1:0] line);
    if (mem.exists(line)) begin
      return mem[line];
    end
    return init_value(line);
  endfunction

  function automatic int unsigned latency();
    return lat_min + ((lat_max > lat_min) ? ($urandom % (lat_max - lat_min + 1)) : 0);
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  task automatic error(string text);
    errors++;
    $display("mem model error at cycle %0d: %s", now, text);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
      reads.delete();
      aws.delete();
      ws.delete();
      writes.delete();
      busy_lines.delete();
      now = 0;
      r_index = -1;
      b_index = -1;
      r_last_id = '0;
    end else begin
      now++;

      // read address
      if (hn_mem_arvalid && mem_hn_arready) begin
        rd_t rd;
        if (hn_mem_arlen != 8'd1 || hn_mem_arsize != 3'd5 || hn_mem_arburst != 2'b01 ||
            hn_mem_araddr[LineOffW-1:0] != '0) begin
          error("bad ar burst");
        end
        rd.id   = hn_mem_arid;
        rd.line = hn_mem_araddr[AxiAddrW-1:LineOffW];
        if (busy_lines.exists(rd.line)) begin
          error($sformatf("ar to line %h with a write awaiting bresp", rd.line));
        end
        rd.data = peek(rd.line);
        rd.beat = 0;
        rd.due  = now + longint'(latency());
        reads.push_back(rd);
      end

      // write address and data
      if (hn_mem_awvalid && mem_hn_awready) begin
        aw_t aw;
        if (hn_mem_awlen != 8'd1 || hn_mem_awsize != 3'd5 || hn_mem_awburst != 2'b01 ||
            hn_mem_awaddr[LineOffW-1:0] != '0) begin
          error("bad aw burst");
        end
        aw.id   = hn_mem_awid;
        aw.line = hn_mem_awaddr[AxiAddrW-1:LineOffW];
        if (busy_lines.exists(aw.line)) begin
          error($sformatf("second write to line %h before bresp", aw.line));
          busy_lines[aw.line]++;
        end else begin
          busy_lines[aw.line] = 1;
        end
        aws.push_back(aw);
      end
      if (hn_mem_wvalid && mem_hn_wready) begin
        w_t w;
        w.data = hn_mem_wdata;
        w.strb = hn_mem_wstrb;
        w.last = hn_mem_wlast;
        ws.push_back(w);
      end
      if (aws.size() > 0 && ws.size() >= 2) begin
        wr_t wr;
        aw_t aw;
        w_t  w0;
        w_t  w1;
        aw = aws.pop_front();
        w0 = ws.pop_front();
        w1 = ws.pop_front();
        if (w0.last || !w1.last) begin
          error("wlast not on the second beat");
        end
        wr.id   = aw.id;
        wr.line = aw.line;
        wr.data = {w1.data, w0.data};
        wr.strb = {w1.strb, w0.strb};
        wr.due  = now + longint'(latency());
        writes.push_back(wr);
      end

      // write response, committed when accepted
      if (mem_hn_bvalid && hn_mem_bready) begin
        wr_t wr;
        logic [LineW-1:0] value;
        wr = writes[b_index];
        writes.delete(b_index);
        value = peek(wr.line);
        for (int i = 0; i < 64; i++) begin
          if (wr.strb[i]) begin
            value[i*8+:8] = wr.data[i*8+:8];
          end
        end
        mem[wr.line] = value;
        busy_lines[wr.line]--;
        if (busy_lines[wr.line] == 0) begin
          busy_lines.delete(wr.line);
        end
        writes_done++;
        b_index = -1;
      end
      if (b_index < 0) begin
        int pick;
        int seen;
        pick = -1;
        seen = 0;
        for (int i = 0; i < writes.size(); i++) begin
          if (writes[i].due <= now) begin
            seen++;
            if (($urandom % seen) == 0) begin
              pick = i;
            end
          end
        end
        if (pick >= 0 && chance(ready_pct)) begin
          b_index = pick;
        end
      end
      mem_hn_bvalid <= (b_index >= 0);
      mem_hn_bid <= (b_index >= 0) ? writes[b_index].id : '0;
      mem_hn_bresp <= 2'b00;

      // read data, any due read and beat order free across ids
      if (mem_hn_rvalid && hn_mem_rready) begin
        reads[r_index].beat++;
        r_beats++;
        if (reads[r_index].beat == 2) begin
          reads.delete(r_index);
          reads_done++;
        end
        r_index = -1;
      end
      // in interleave mode a read of another id goes first whenever one is due
      if (r_index < 0) begin
        int pick;
        int seen;
        int other;
        int seen_other;
        pick = -1;
        seen = 0;
        other = -1;
        seen_other = 0;
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].due <= now) begin
            seen++;
            if (($urandom % seen) == 0) begin
              pick = i;
            end
            if (reads[i].id != r_last_id) begin
              seen_other++;
              if (($urandom % seen_other) == 0) begin
                other = i;
              end
            end
          end
        end
        if (interleave && other >= 0) begin
          pick = other;
        end
        if (pick >= 0 && chance(ready_pct)) begin
          r_index = pick;
        end
      end
      mem_hn_rvalid <= (r_index >= 0);
      if (r_index >= 0) begin
        r_last_id = reads[r_index].id;
        mem_hn_rid   <= reads[r_index].id;
        mem_hn_rdata <= reads[r_index].data[reads[r_index].beat*256+:256];
        mem_hn_rlast <= (reads[r_index].beat == 1);
      end
      mem_hn_rresp   <= 2'b00;

      mem_hn_awready <= chance(ready_pct);
      mem_hn_wready  <= chance(ready_pct);
      mem_hn_arready <= chance(ready_pct);
    end
  end

endmodule
