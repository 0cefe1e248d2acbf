module lhn_amo_fv
  import lhn_pkg::*;
#(
    parameter bit CheckAlu  = 1'b1,
    parameter bit CheckUnit = 1'b1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             trk_amo_alloc_valid,
    input logic      [  TrkW-1:0]           trk_amo_alloc_trk,
    input logic                             trk_amo_alloc_gen,
    input req_flit_t                        trk_amo_alloc_req,
    input logic      [NumTrk-1:0][WdbW-1:0] trk_amo_slot,
    input logic      [NumTrk-1:0]           trk_amo_send_ok,
    input logic                             mem_amo_rdat_valid,
    input logic      [  TrkW-1:0]           mem_amo_rdat_trk,
    input logic                             mem_amo_rdat_beat,
    input logic      [ BeatW-1:0]           mem_amo_rdat_data,
    input logic                             out_amo_dat_ready,
    input logic      [  TrkW-1:0]           watch_trk
);

  localparam int unsigned WordW = 32;
  localparam int unsigned ByteOffW = 5;
  localparam int unsigned OffsetW = LineOffW - 2;

  logic                 amo_mem_wdb_fill_valid;
  wdb_fill_t            amo_mem_wdb_fill;
  logic                 amo_out_dat_valid;
  dat_flit_t            amo_out_dat_flit;
  logic                 amo_trk_done_valid;
  logic      [TrkW-1:0] amo_trk_done_trk;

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

  // reference, written from the RISC-V A extension
  function automatic logic [AmoDataW-1:0] amo_new(
      input amo_op_e op, input amo_size_e size, input logic [AmoDataW-1:0] old,
      input logic [AmoDataW-1:0] operand, input logic [AmoDataW-1:0] compare);
    logic [WordW-1:0] old_word;
    logic [WordW-1:0] operand_word;
    logic [WordW-1:0] word;
    old_word = old[WordW-1:0];
    operand_word = operand[WordW-1:0];
    if (size == AMO_SIZE_W) begin
      case (op)
        AMO_SWAP: word = operand_word;
        AMO_ADD:  word = old_word + operand_word;
        AMO_XOR:  word = old_word ^ operand_word;
        AMO_AND:  word = old_word & operand_word;
        AMO_OR:   word = old_word | operand_word;
        AMO_MIN:  word = ($signed(old_word) < $signed(operand_word)) ? old_word : operand_word;
        AMO_MAX:  word = ($signed(old_word) > $signed(operand_word)) ? old_word : operand_word;
        AMO_MINU: word = (old_word < operand_word) ? old_word : operand_word;
        AMO_MAXU: word = (old_word > operand_word) ? old_word : operand_word;
        default:  word = (old_word == compare[WordW-1:0]) ? operand_word : old_word;
      endcase
      return AmoDataW'(word);
    end
    case (op)
      AMO_SWAP: return operand;
      AMO_ADD:  return old + operand;
      AMO_XOR:  return old ^ operand;
      AMO_AND:  return old & operand;
      AMO_OR:   return old | operand;
      AMO_MIN:  return ($signed(old) < $signed(operand)) ? old : operand;
      AMO_MAX:  return ($signed(old) > $signed(operand)) ? old : operand;
      AMO_MINU: return (old < operand) ? old : operand;
      AMO_MAXU: return (old > operand) ? old : operand;
      default:  return (old == compare) ? operand : old;
    endcase
  endfunction

  // the operand's bytes of the beat, low byte first
  function automatic logic [AmoDataW-1:0] beat_operand(
      input logic [BeatW-1:0] data, input logic [ByteOffW-1:0] byte_offset, input amo_size_e size);
    logic [BeatW-1:0] shifted;
    shifted = data >> (32'(byte_offset) * 8);
    return (size == AMO_SIZE_D) ? shifted[AmoDataW-1:0] : AmoDataW'(shifted[WordW-1:0]);
  endfunction

  function automatic logic [BeatStrbW-1:0] operand_strb(input logic [ByteOffW-1:0] byte_offset,
                                                        input amo_size_e size);
    logic [BeatStrbW-1:0] bytes;
    bytes = (size == AMO_SIZE_D) ? BeatStrbW'(8'hff) : BeatStrbW'(4'hf);
    return bytes << byte_offset;
  endfunction

  // the returned value, a word sign-extended
  function automatic logic [AmoDataW-1:0] amo_result(input amo_size_e size,
                                                     input logic [AmoDataW-1:0] old);
    if (size == AMO_SIZE_D) begin
      return old;
    end
    return {{WordW{old[WordW-1]}}, old[WordW-1:0]};
  endfunction

  // fill of one atomic: its beat, its bytes and the new value in them
  function automatic logic fill_matches(input wdb_fill_t fill, input logic [WdbW-1:0] slot,
                                        input logic beat, input logic [ByteOffW-1:0] byte_offset,
                                        input amo_size_e size, input logic [AmoDataW-1:0] value);
    return (fill.slot == slot) && (fill.beat == beat) &&
        (fill.strb == operand_strb(byte_offset, size)) &&
        (beat_operand(fill.data, byte_offset, size) == value);
  endfunction

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // Every atomic handed to the unit is defined and aligned, because the ingress answers any
  // other with an error before a tracker is allocated.
  always_comb begin
    if (rst_n && trk_amo_alloc_valid) begin
      assume (trk_amo_alloc_req.op == REQ_AMO);
      assume (trk_amo_alloc_req.amo_op <= AMO_CAS);
      assume ((trk_amo_alloc_req.addr[1:0] == '0) &&
              ((trk_amo_alloc_req.amo_size == AMO_SIZE_W) || !trk_amo_alloc_req.addr[2]));
    end
  end

  // alu and stage registers
  // Each atomic that leaves the operand stage is followed by a shadow of its operand row and
  // beat, and checked where it leaves the pipeline. The row is read from the operand stage so
  // that this check needs no history before it, and the unit check covers the row's path.
  typedef struct packed {
    logic [TrkW-1:0]     trk;
    amo_op_e             op;
    amo_size_e           size;
    logic [OffsetW-1:0]  offset;
    logic [AmoDataW-1:0] data;
    logic [AmoDataW-1:0] compare;
    logic [CoreW-1:0]    src;
    logic [TxnW-1:0]     txn;
    logic                gen;
    logic [BeatW-1:0]    beat_data;
  } shadow_t;

  shadow_t            shadow_s1;
  logic               shadow_valid_s2_q;
  logic               shadow_valid_s3_q;
  logic               shadow_valid_s4_q;
  shadow_t            shadow_s2_q;
  shadow_t            shadow_s3_q;
  shadow_t            shadow_s4_q;
  logic    [WdbW-1:0] shadow_slot_s4_q;

  always_comb begin
    shadow_s1.trk = u_dut.trk_s1_q;
    shadow_s1.op = u_dut.operand_s1.op;
    shadow_s1.size = u_dut.operand_s1.size;
    shadow_s1.offset = u_dut.operand_s1.offset;
    shadow_s1.data = u_dut.operand_s1.data;
    shadow_s1.compare = u_dut.operand_s1.compare;
    shadow_s1.src = u_dut.operand_s1.src;
    shadow_s1.txn = u_dut.operand_s1.txn;
    shadow_s1.gen = u_dut.operand_s1.gen;
    shadow_s1.beat_data = u_dut.data_s1_q;
  end

  // Rows are written only by allocations, which carry defined aligned atomics, and a beat
  // comes only for an allocated tracker, named below NumTrk. The row read here is free in the induction, so it is
  // held to what an allocation writes.
  always_comb begin
    if (rst_n && CheckAlu && u_dut.valid_s1_q) begin
      assume (32'(shadow_s1.trk) < NumTrk);
      assume (shadow_s1.op <= AMO_CAS);
      assume ((shadow_s1.size == AMO_SIZE_W) || !shadow_s1.offset[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_s2_q <= 1'b0;
      shadow_valid_s3_q <= 1'b0;
      shadow_valid_s4_q <= 1'b0;
    end else begin
      shadow_valid_s2_q <= u_dut.valid_s1_q && (u_dut.beat_s1_q == shadow_s1.offset[OffsetW-1]);
      shadow_valid_s3_q <= shadow_valid_s2_q;
      shadow_valid_s4_q <= shadow_valid_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    shadow_s2_q <= shadow_s1;
    shadow_s3_q <= shadow_s2_q;
    shadow_s4_q <= shadow_s3_q;
    shadow_slot_s4_q <= trk_amo_slot[shadow_s3_q.trk];
  end

  always_comb begin
    logic [ByteOffW-1:0] byte_offset;
    logic [AmoDataW-1:0] old;
    byte_offset = {shadow_s4_q.offset[OffsetW-2:0], 2'b00};
    old = beat_operand(shadow_s4_q.beat_data, byte_offset, shadow_s4_q.size);
    if (rst_n && CheckAlu) begin
      assert (amo_mem_wdb_fill_valid == shadow_valid_s4_q);
      assert (u_dut.result_wr_q == shadow_valid_s4_q);
      if (shadow_valid_s4_q) begin
        assert (fill_matches(
            amo_mem_wdb_fill,
            shadow_slot_s4_q,
            shadow_s4_q.offset[OffsetW-1],
            byte_offset,
            shadow_s4_q.size,
            amo_new(
                shadow_s4_q.op, shadow_s4_q.size, old, shadow_s4_q.data, shadow_s4_q.compare)
        ));
        assert (u_dut.result_trk_q == shadow_s4_q.trk);
        assert (u_dut.result_q.old == amo_result(shadow_s4_q.size, old));
        assert (u_dut.result_q.src == shadow_s4_q.src);
        assert (u_dut.result_q.txn == shadow_s4_q.txn);
        assert (u_dut.result_q.gen == shadow_s4_q.gen);
      end
    end
  end

  // whole unit
  // One tracker, chosen freely at reset, is watched from its allocation to its result beat,
  // while the other trackers allocate, read and send as they like.
  logic      [    TrkW-1:0] watch_q;
  logic                     watch_live_q;
  req_flit_t                watch_req_q;
  logic                     watch_gen_q;
  logic      [         1:0] watch_beats_q;
  logic                     watch_filled_q;
  logic      [AmoDataW-1:0] watch_old_q;
  logic      [         4:1] watch_fill_due_q;
  logic      [         4:1] watch_other_beat_q;
  logic      [AmoDataW-1:0] watch_new;
  logic                     watch_alloc;
  logic                     watch_beat;
  logic                     watch_operand_beat;
  logic                     watch_done;
  logic      [ByteOffW-1:0] watch_byte_offset;

  assign watch_alloc = trk_amo_alloc_valid && (trk_amo_alloc_trk == watch_q);
  assign watch_beat = mem_amo_rdat_valid && (mem_amo_rdat_trk == watch_q);
  assign watch_operand_beat = watch_beat && (mem_amo_rdat_beat == watch_req_q.addr[LineOffW-1]);
  assign watch_done = amo_trk_done_valid && (amo_trk_done_trk == watch_q);
  assign watch_byte_offset = watch_req_q.addr[ByteOffW-1:0];
  assign watch_new = amo_new(
      watch_req_q.amo_op,
      watch_req_q.amo_size,
      watch_old_q,
      watch_req_q.amo_data,
      watch_req_q.amo_compare
  );

  always_ff @(posedge clk) begin
    if (start_q) begin
      watch_q <= watch_trk;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_live_q <= 1'b0;
      watch_beats_q <= '0;
      watch_filled_q <= 1'b0;
      watch_fill_due_q <= '0;
      watch_other_beat_q <= '0;
    end else begin
      watch_fill_due_q   <= {watch_fill_due_q[3:1], watch_operand_beat};
      watch_other_beat_q <= {watch_other_beat_q[3:1], watch_beat && !watch_operand_beat};
      if (watch_alloc) begin
        watch_live_q   <= 1'b1;
        watch_beats_q  <= '0;
        watch_filled_q <= 1'b0;
      end
      if (watch_beat) begin
        watch_beats_q[mem_amo_rdat_beat] <= 1'b1;
      end
      if (watch_fill_due_q[4]) begin
        watch_filled_q <= 1'b1;
      end
      if (watch_done) begin
        watch_live_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_alloc) begin
      watch_req_q <= trk_amo_alloc_req;
      watch_gen_q <= trk_amo_alloc_gen;
    end
    if (watch_operand_beat) begin
      watch_old_q <= beat_operand(mem_amo_rdat_data, watch_byte_offset, watch_req_q.amo_size);
    end
  end

  // The tracker allocates a tracker only while it is free, and memory or the fetch returns
  // each beat of the line once per atomic. Trackers are numbered below NumTrk, and the slot
  // of the watched tracker stays put while it is allocated.
  always_comb begin
    if (rst_n && CheckUnit) begin
      assume (32'(watch_q) < NumTrk);
      assume (!trk_amo_alloc_valid || (32'(trk_amo_alloc_trk) < NumTrk));
      assume (!mem_amo_rdat_valid || (32'(mem_amo_rdat_trk) < NumTrk));
      assume (!watch_alloc || !watch_live_q);
      assume (!watch_beat || (watch_live_q && !watch_beats_q[mem_amo_rdat_beat]));
    end
  end

  logic [WdbW-1:0] watch_slot_q;

  always_ff @(posedge clk) begin
    watch_slot_q <= trk_amo_slot[watch_q];
  end

  always_comb begin
    if (rst_n && CheckUnit && watch_live_q && !watch_alloc && !start_q) begin
      assume (trk_amo_slot[watch_q] == watch_slot_q);
    end
  end

  // A fill leaves four cycles after the beat that holds the operand, and none after the
  // other beat, as the unit takes one beat a cycle. The result leaves once, after the fill.
  always_comb begin
    if (rst_n && CheckUnit) begin
      if (watch_fill_due_q[4]) begin
        assert (amo_mem_wdb_fill_valid);
        assert (fill_matches(
            amo_mem_wdb_fill,
            trk_amo_slot[watch_q],
            watch_req_q.addr[LineOffW-1],
            watch_byte_offset,
            watch_req_q.amo_size,
            watch_new
        ));
      end
      if (watch_other_beat_q[4]) begin
        assert (!amo_mem_wdb_fill_valid);
      end
      if (amo_out_dat_valid && (amo_out_dat_flit.htag[TrkW-1:0] == watch_q)) begin
        assert (watch_live_q && watch_filled_q);
        assert (amo_out_dat_flit.op == DAT_AMO_RESULT);
        assert (amo_out_dat_flit.src == '0);
        assert (amo_out_dat_flit.dst == watch_req_q.src);
        assert (amo_out_dat_flit.txn == watch_req_q.txn);
        assert (amo_out_dat_flit.htag == {watch_gen_q, watch_q});
        assert (amo_out_dat_flit.slot == '0);
        assert (amo_out_dat_flit.state == grant_e'('0));
        assert (!amo_out_dat_flit.comp_follows);
        assert (!amo_out_dat_flit.beat);
        assert (amo_out_dat_flit.data == BeatW'(amo_result(watch_req_q.amo_size, watch_old_q)));
      end
    end
  end

  // Invariants for the induction, on the unit's own tables: the watched row holds the
  // operands of its allocation, and its result is in at most one place on its way out, with
  // the value and fields it will carry.
  localparam int unsigned RowW = 4 + 1 + OffsetW + 2 * AmoDataW + CoreW + TxnW + 1;
  localparam int unsigned ResultRowW = AmoDataW + CoreW + TxnW + 1;

  logic [RowW-1:0] watch_row;
  logic [ResultRowW-1:0] watch_result_row;
  dat_flit_t watch_flit;
  logic [1:0] watch_in_flight;

  assign watch_row = {
    watch_req_q.amo_op,
    watch_req_q.amo_size,
    watch_req_q.addr[LineOffW-1:2],
    watch_req_q.amo_data,
    watch_req_q.amo_compare,
    watch_req_q.src,
    watch_req_q.txn,
    watch_gen_q
  };
  assign watch_result_row = {
    amo_result(watch_req_q.amo_size, watch_old_q), watch_req_q.src, watch_req_q.txn, watch_gen_q
  };

  always_comb begin
    watch_flit = '0;
    watch_flit.op = DAT_AMO_RESULT;
    watch_flit.dst = watch_req_q.src;
    watch_flit.txn = watch_req_q.txn;
    watch_flit.htag = {watch_gen_q, watch_q};
    watch_flit.data = BeatW'(amo_result(watch_req_q.amo_size, watch_old_q));
  end

  dat_flit_t [1:0] queued;
  logic      [1:0] queued_valid;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      queued[e] = u_dut.u_result_queue.mem_q[1'(u_dut.u_result_queue.rd_ptr_q+1'(e))];
      queued_valid[e] = (32'(u_dut.u_result_queue.count_q) > e) &&
          (queued[e].htag[TrkW-1:0] == watch_q);
    end
  end

  always_comb begin
    watch_in_flight = 2'(u_dut.pending_q[watch_q]) +
        2'(u_dut.read_valid_q && (u_dut.read_trk_q == watch_q));
    watch_in_flight = watch_in_flight + 2'(queued_valid[0]) + 2'(queued_valid[1]);
    if (rst_n && CheckUnit) begin
      assert (u_dut.u_result_queue.wr_ptr_q ==
              1'(u_dut.u_result_queue.rd_ptr_q + u_dut.u_result_queue.count_q));
      assert (u_dut.u_result_queue.count_q <= 2'd2);
      assert (!watch_live_q || (u_dut.u_operand_ram.mem_q[watch_q] == watch_row));
      assert (!watch_live_q || ((watch_req_q.amo_op <= AMO_CAS) && (watch_req_q.addr[1:0] == '0) &&
                                ((watch_req_q.amo_size == AMO_SIZE_W) || !watch_req_q.addr[2])));
      assert ((watch_fill_due_q == '0) || (watch_live_q && !watch_filled_q));
      assert (!watch_live_q || (watch_beats_q[watch_req_q.addr[LineOffW-1]] ==
                                ((watch_fill_due_q != '0) || watch_filled_q)));
      assert (watch_in_flight == 2'(watch_live_q && watch_filled_q));
      if (u_dut.pending_q[watch_q]) begin
        assert (u_dut.u_result_ram.mem_q[watch_q] == watch_result_row);
      end
      if (u_dut.read_valid_q && (u_dut.read_trk_q == watch_q)) begin
        assert (u_dut.read_row == watch_result_row);
      end
      for (int e = 0; e < 2; e++) begin
        if (queued_valid[e]) begin
          assert (queued[e] == watch_flit);
        end
      end
    end
  end

  // reachability of a result of each size
  always_comb begin
    if (rst_n && CheckUnit) begin
      cover (watch_done && (watch_req_q.amo_size == AMO_SIZE_W) && (watch_byte_offset != '0));
      cover (watch_done && (watch_req_q.amo_size == AMO_SIZE_D) && (watch_byte_offset != '0));
    end
  end

endmodule
