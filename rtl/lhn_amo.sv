module lhn_amo
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // operands, written when the tracker is allocated
    input logic                 trk_amo_alloc_valid,
    input logic      [TrkW-1:0] trk_amo_alloc_trk,
    input logic                 trk_amo_alloc_gen,
    // the line part of the address and the class fields are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input req_flit_t            trk_amo_alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // slot of each tracker and permission to answer
    input logic [NumTrk-1:0][WdbW-1:0] trk_amo_slot,
    input logic [NumTrk-1:0]           trk_amo_send_ok,

    // old line data, from memory or fetched from the slot
    input logic             mem_amo_rdat_valid,
    input logic [ TrkW-1:0] mem_amo_rdat_trk,
    input logic             mem_amo_rdat_beat,
    input logic [BeatW-1:0] mem_amo_rdat_data,

    // new bytes into the slot
    output logic      amo_mem_wdb_fill_valid,
    output wdb_fill_t amo_mem_wdb_fill,

    // result beat
    output logic      amo_out_dat_valid,
    output dat_flit_t amo_out_dat_flit,
    input  logic      out_amo_dat_ready,

    output logic            amo_trk_done_valid,
    output logic [TrkW-1:0] amo_trk_done_trk
);

  localparam int unsigned WordW = 32;
  localparam int unsigned OffsetW = LineOffW - 2;
  localparam int unsigned WordsPerBeat = BeatW / WordW;
  localparam int unsigned DwordsPerBeat = BeatW / AmoDataW;
  localparam int unsigned ResultDepth = 2;
  localparam int unsigned ResultCountW = $clog2(ResultDepth + 1);

  // operand table row
  typedef struct packed {
    amo_op_e             op;
    amo_size_e           size;
    logic [OffsetW-1:0]  offset;
    logic [AmoDataW-1:0] data;
    logic [AmoDataW-1:0] compare;
    logic [CoreW-1:0]    src;
    logic [TxnW-1:0]     txn;
    logic                gen;
  } operand_t;

  // what follows an atomic through the alu
  typedef struct packed {
    amo_op_e            op;
    amo_size_e          size;
    logic [OffsetW-1:0] offset;
    logic [CoreW-1:0]   src;
    logic [TxnW-1:0]    txn;
    logic               gen;
  } info_t;

  // result table row
  typedef struct packed {
    logic [AmoDataW-1:0] old;
    logic [CoreW-1:0]    src;
    logic [TxnW-1:0]     txn;
    logic                gen;
  } result_t;

  localparam int unsigned OperandW = $bits(operand_t);
  localparam int unsigned ResultW = $bits(result_t);

  // s1: beat and operands
  logic                         valid_s1_q;
  logic      [        TrkW-1:0] trk_s1_q;
  logic                         beat_s1_q;
  logic      [       BeatW-1:0] data_s1_q;
  operand_t                     operand_s1;
  logic                         match_s1;
  logic      [    AmoDataW-1:0] old_raw_s1;
  logic                         signed_s1;

  // s2: first half of the alu
  logic                         valid_s2_q;
  logic      [        TrkW-1:0] trk_s2_q;
  info_t                        info_s2_q;
  logic      [    AmoDataW-1:0] old_s2_q;
  logic      [    AmoDataW-1:0] arg_s2_q;
  logic      [    AmoDataW-1:0] cmp_s2_q;
  logic      [         WordW:0] sum_low_s2;
  logic                         low_less_s2;
  logic                         high_less_u_s2;
  logic                         high_less_s_s2;
  logic                         high_equal_s2;
  logic                         cas_equal_s2;

  // s3: second half and select
  logic                         valid_s3_q;
  logic      [        TrkW-1:0] trk_s3_q;
  info_t                        info_s3_q;
  logic      [    AmoDataW-1:0] old_s3_q;
  logic      [    AmoDataW-1:0] arg_s3_q;
  logic      [         WordW:0] sum_low_s3_q;
  logic                         low_less_s3_q;
  logic                         high_less_u_s3_q;
  logic                         high_less_s_s3_q;
  logic                         high_equal_s3_q;
  logic                         cas_equal_s3_q;
  logic      [       WordW-1:0] sum_high_s3;
  logic                         less_s3;
  logic      [    AmoDataW-1:0] new_s3;
  logic      [    AmoDataW-1:0] result_s3;
  wdb_fill_t                    fill_s3;

  // s4: fill and result table write
  logic                         fill_valid_q;
  wdb_fill_t                    fill_q;
  logic                         result_wr_q;
  logic      [        TrkW-1:0] result_trk_q;
  result_t                      result_q;

  // result sender
  logic      [      NumTrk-1:0] pending_q;
  logic      [      NumTrk-1:0] send_req;
  logic      [      NumTrk-1:0] send_grant;
  logic                         send_pick;
  logic      [        TrkW-1:0] send_trk;
  logic                         read_valid_q;
  logic      [        TrkW-1:0] read_trk_q;
  result_t                      read_row;
  dat_flit_t                    read_flit;
  logic                         queue_push_ready;
  logic      [ResultCountW-1:0] queue_count;

  // operand table
  operand_t                     operand_wr;

  always_comb begin
    operand_wr.op = trk_amo_alloc_req.amo_op;
    operand_wr.size = trk_amo_alloc_req.amo_size;
    operand_wr.offset = trk_amo_alloc_req.addr[LineOffW-1:2];
    operand_wr.data = trk_amo_alloc_req.amo_data;
    operand_wr.compare = trk_amo_alloc_req.amo_compare;
    operand_wr.src = trk_amo_alloc_req.src;
    operand_wr.txn = trk_amo_alloc_req.txn;
    operand_wr.gen = trk_amo_alloc_gen;
  end

  lhn_ram_1r1w #(
      .Depth(NumTrk),
      .Width(OperandW)
  ) u_operand_ram (
      .clk    (clk),
      .wr_en  (trk_amo_alloc_valid),
      .wr_addr(trk_amo_alloc_trk),
      .wr_data(operand_wr),
      .wr_mask('1),
      .rd_en  (mem_amo_rdat_valid),
      .rd_addr(mem_amo_rdat_trk),
      .rd_data(operand_s1)
  );

  // s0 to s1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= mem_amo_rdat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_amo_rdat_valid) begin
      trk_s1_q  <= mem_amo_rdat_trk;
      beat_s1_q <= mem_amo_rdat_beat;
      data_s1_q <= mem_amo_rdat_data;
    end
  end

  // s1 operand extract, only the beat that holds the operand goes on
  assign match_s1  = valid_s1_q && (beat_s1_q == operand_s1.offset[OffsetW-1]);
  assign signed_s1 = (operand_s1.op != AMO_MINU) && (operand_s1.op != AMO_MAXU);

  always_comb begin
    logic [WordsPerBeat-1:0][WordW-1:0] words;
    logic [DwordsPerBeat-1:0][AmoDataW-1:0] dwords;
    words  = data_s1_q;
    dwords = data_s1_q;
    if (operand_s1.size == AMO_SIZE_D) begin
      old_raw_s1 = dwords[operand_s1.offset[OffsetW-2:1]];
    end else begin
      old_raw_s1 = AmoDataW'(words[operand_s1.offset[OffsetW-2:0]]);
    end
  end

  // a word operation runs on 64-bit values extended from its low words
  function automatic logic [AmoDataW-1:0] extend(input amo_size_e size, input logic sign,
                                                 input logic [AmoDataW-1:0] value);
    if (size == AMO_SIZE_D) begin
      return value;
    end
    return {{WordW{sign && value[WordW-1]}}, value[WordW-1:0]};
  endfunction

  // s1 to s2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= match_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (match_s1) begin
      trk_s2_q <= trk_s1_q;
      info_s2_q.op <= operand_s1.op;
      info_s2_q.size <= operand_s1.size;
      info_s2_q.offset <= operand_s1.offset;
      info_s2_q.src <= operand_s1.src;
      info_s2_q.txn <= operand_s1.txn;
      info_s2_q.gen <= operand_s1.gen;
      old_s2_q <= extend(operand_s1.size, signed_s1, old_raw_s1);
      arg_s2_q <= extend(operand_s1.size, signed_s1, operand_s1.data);
      cmp_s2_q <= extend(operand_s1.size, signed_s1, operand_s1.compare);
    end
  end

  // s2 low half add and compares
  assign sum_low_s2 = {1'b0, old_s2_q[WordW-1:0]} + {1'b0, arg_s2_q[WordW-1:0]};
  assign low_less_s2 = (old_s2_q[WordW-1:0] < arg_s2_q[WordW-1:0]);
  assign high_less_u_s2 = (old_s2_q[AmoDataW-1:WordW] < arg_s2_q[AmoDataW-1:WordW]);
  assign high_less_s_s2 = ($signed(
      old_s2_q[AmoDataW-1:WordW]
  ) < $signed(
      arg_s2_q[AmoDataW-1:WordW]
  ));
  assign high_equal_s2 = (old_s2_q[AmoDataW-1:WordW] == arg_s2_q[AmoDataW-1:WordW]);
  assign cas_equal_s2 = (old_s2_q == cmp_s2_q);

  // s2 to s3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      trk_s3_q <= trk_s2_q;
      info_s3_q <= info_s2_q;
      old_s3_q <= old_s2_q;
      arg_s3_q <= arg_s2_q;
      sum_low_s3_q <= sum_low_s2;
      low_less_s3_q <= low_less_s2;
      high_less_u_s3_q <= high_less_u_s2;
      high_less_s_s3_q <= high_less_s_s2;
      high_equal_s3_q <= high_equal_s2;
      cas_equal_s3_q <= cas_equal_s2;
    end
  end

  // s3 high half add and select
  assign sum_high_s3 = old_s3_q[AmoDataW-1:WordW] + arg_s3_q[AmoDataW-1:WordW] +
      WordW'(sum_low_s3_q[WordW]);

  always_comb begin
    logic high_less;
    high_less = ((info_s3_q.op == AMO_MIN) || (info_s3_q.op == AMO_MAX)) ?
        high_less_s_s3_q : high_less_u_s3_q;
    less_s3 = high_less || (high_equal_s3_q && low_less_s3_q);
  end

  always_comb begin
    case (info_s3_q.op)
      AMO_SWAP: new_s3 = arg_s3_q;
      AMO_ADD: new_s3 = {sum_high_s3, sum_low_s3_q[WordW-1:0]};
      AMO_XOR: new_s3 = old_s3_q ^ arg_s3_q;
      AMO_AND: new_s3 = old_s3_q & arg_s3_q;
      AMO_OR: new_s3 = old_s3_q | arg_s3_q;
      AMO_MIN, AMO_MINU: new_s3 = less_s3 ? old_s3_q : arg_s3_q;
      AMO_MAX, AMO_MAXU: new_s3 = less_s3 ? arg_s3_q : old_s3_q;
      AMO_CAS: new_s3 = cas_equal_s3_q ? arg_s3_q : old_s3_q;
      default: new_s3 = old_s3_q;
    endcase
  end

  // a word result is the old word sign-extended, whatever the operation
  assign result_s3 = (info_s3_q.size == AMO_SIZE_D) ? old_s3_q :
      {{WordW{old_s3_q[WordW-1]}}, old_s3_q[WordW-1:0]};

  always_comb begin
    fill_s3 = '0;
    fill_s3.slot = trk_amo_slot[trk_s3_q];
    fill_s3.beat = info_s3_q.offset[OffsetW-1];
    if (info_s3_q.size == AMO_SIZE_D) begin
      fill_s3.data = {DwordsPerBeat{new_s3}};
      fill_s3.strb = BeatStrbW'(8'hff) << (info_s3_q.offset[OffsetW-2:1] * 8);
    end else begin
      fill_s3.data = {WordsPerBeat{new_s3[WordW-1:0]}};
      fill_s3.strb = BeatStrbW'(4'hf) << (info_s3_q.offset[OffsetW-2:0] * 4);
    end
  end

  // s3 to s4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      result_wr_q  <= 1'b0;
    end else begin
      fill_valid_q <= valid_s3_q;
      result_wr_q  <= valid_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      fill_q <= fill_s3;
      result_trk_q <= trk_s3_q;
      result_q.old <= result_s3;
      result_q.src <= info_s3_q.src;
      result_q.txn <= info_s3_q.txn;
      result_q.gen <= info_s3_q.gen;
    end
  end

  assign amo_mem_wdb_fill_valid = fill_valid_q;
  assign amo_mem_wdb_fill = fill_q;

  // result table
  lhn_ram_1r1w #(
      .Depth(NumTrk),
      .Width(ResultW)
  ) u_result_ram (
      .clk    (clk),
      .wr_en  (result_wr_q),
      .wr_addr(result_trk_q),
      .wr_data(result_q),
      .wr_mask('1),
      .rd_en  (send_pick),
      .rd_addr(send_trk),
      .rd_data(read_row)
  );

  // results wait for the tracker's acks, then leave one per cycle
  assign send_req = pending_q & trk_amo_send_ok;

  lhn_rr_arb #(
      .Width(NumTrk)
  ) u_send_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (send_req),
      .advance(send_pick),
      .grant  (send_grant)
  );

  // a read in flight holds its queue entry
  assign send_pick = (send_req != '0) &&
      ((ResultCountW'(queue_count) + ResultCountW'(read_valid_q)) < ResultCountW'(ResultDepth));
  assign send_trk = trk_index(send_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      read_valid_q <= 1'b0;
      read_trk_q <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (send_pick && send_grant[t]) begin
          pending_q[t] <= 1'b0;
        end
        if (result_wr_q && (result_trk_q == TrkW'(t))) begin
          pending_q[t] <= 1'b1;
        end
      end
      read_valid_q <= send_pick;
      if (send_pick) begin
        read_trk_q <= send_trk;
      end
    end
  end

  always_comb begin
    read_flit = '0;
    read_flit.op = DAT_AMO_RESULT;
    read_flit.dst = read_row.src;
    read_flit.txn = read_row.txn;
    read_flit.htag = {read_row.gen, read_trk_q};
    read_flit.data = BeatW'(read_row.old);
  end

  lhn_fifo #(
      .Width($bits(dat_flit_t)),
      .Depth(ResultDepth)
  ) u_result_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_valid_q),
      .push_data (read_flit),
      .push_ready(queue_push_ready),
      .pop_valid (amo_out_dat_valid),
      .pop_data  (amo_out_dat_flit),
      .pop_ready (out_amo_dat_ready),
      .count     (queue_count)
  );

  // push_ready is guaranteed by the pick rule and watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_push_ready;
  assign unused_push_ready  = queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign amo_trk_done_valid = amo_out_dat_valid && out_amo_dat_ready;
  assign amo_trk_done_trk   = amo_out_dat_flit.htag[TrkW-1:0];

endmodule
