package tb_dir_pkg;
  import lhn_pkg::*;

  localparam int unsigned RefCheckW = 7;
  localparam int unsigned RefMaxDataW = 34;
  localparam int unsigned RefMaxCodeW = RefMaxDataW + RefCheckW;

  // reference SECDED, table driven: a parity-check matrix and a table from
  // syndrome to the codeword bit it locates
  typedef struct {
    int unsigned data_width;
    logic [RefCheckW-1:0] column[RefMaxCodeW];
    int locate[128];
  } ref_code_t;

  function automatic ref_code_t ref_code_build(input int unsigned data_width);
    ref_code_t   code;
    int unsigned used;
    code.data_width = data_width;
    used = 0;
    for (int value = 7; value < 128 && used < data_width; value++) begin
      int ones;
      ones = 0;
      for (int b = 0; b < 7; b++) ones += (value >> b) & 1;
      if (ones == 3) begin
        code.column[used] = value[6:0];
        used++;
      end
    end
    for (int b = 0; b < 7; b++) code.column[data_width+b] = 7'(1 << b);
    for (int s = 0; s < 128; s++) code.locate[s] = -1;
    for (int p = 0; p < int'(data_width) + 7; p++) code.locate[code.column[p]] = p;
    return code;
  endfunction

  // codeword bits: data at [data_width-1:0], check bits above
  function automatic logic [RefCheckW-1:0] ref_check(input ref_code_t code,
                                                     input logic [RefMaxDataW-1:0] data);
    logic [RefCheckW-1:0] check;
    check = '0;
    for (int i = 0; i < int'(code.data_width); i++) begin
      if (data[i]) check ^= code.column[i];
    end
    return check;
  endfunction

  function automatic logic [RefCheckW-1:0] ref_syndrome(input ref_code_t code,
                                                        input logic [RefMaxCodeW-1:0] word);
    logic [RefCheckW-1:0] syndrome;
    syndrome = '0;
    for (int p = 0; p < int'(code.data_width) + 7; p++) begin
      if (word[p]) syndrome ^= code.column[p];
    end
    return syndrome;
  endfunction

  // 0 clean, 1 corrected, 2 uncorrectable
  function automatic int ref_decode(input ref_code_t code, input logic [RefMaxCodeW-1:0] word,
                                    output logic [RefMaxCodeW-1:0] fixed);
    logic [RefCheckW-1:0] syndrome;
    syndrome = ref_syndrome(code, word);
    fixed = word;
    if (syndrome == 0) return 0;
    if (code.locate[syndrome] >= 0) begin
      fixed[code.locate[syndrome]] = ~fixed[code.locate[syndrome]];
      return 1;
    end
    return 2;
  endfunction

  // directory entry helpers
  function automatic dir_code_t ref_encode_entry(
      input ref_code_t tag_code, input ref_code_t shr_code, input dir_entry_t entry);
    dir_code_t code;
    code.tag_word.data  = entry.tag;
    code.tag_word.check = ref_check(tag_code, RefMaxDataW'(entry.tag));
    code.shr_word.data  = entry.shr;
    code.shr_word.check = ref_check(shr_code, RefMaxDataW'(entry.shr));
    return code;
  endfunction

  function automatic int ref_holders(input dir_shr_t shr);
    case (shr.mode)
      MODE_POINTER: return int'(shr.count);
      MODE_COUNTED: return int'(shr.count) + 1 + ((shr.state != DST_S) ? 1 : 0);
      default: return 64;
    endcase
  endfunction

  // victim reference: scan from the round-robin start, free ways first,
  // then the evictable way with the fewest holders
  function automatic int ref_victim(
      input logic [DirWays-1:0] valid, input logic [DirWays-1:0] locked,
      input logic [DirWays-1:0] retired, input int holders[DirWays], input int start);
    int best;
    int best_holders;
    for (int k = 0; k < int'(DirWays); k++) begin
      int w;
      w = (start + k) % DirWays;
      if (!valid[w] && !retired[w]) return w;
    end
    best = -1;
    best_holders = 1000;
    for (int k = 0; k < int'(DirWays); k++) begin
      int w;
      w = (start + k) % DirWays;
      if (valid[w] && !locked[w] && !retired[w] && holders[w] < best_holders) begin
        best = w;
        best_holders = holders[w];
      end
    end
    return best;
  endfunction

  // sharer encoder outputs
  typedef struct packed {
    logic                          entry_write;
    logic                          entry_keep;
    logic                          alloc;
    dir_shr_t                      shr_next;
    logic                          snp_valid;
    snp_disp_t                     snp;
    logic                          mem_read;
    logic                          mem_defer;
    mem_rd_disp_t                  mem_rd;
    logic [AckW-1:0]               acks;
    logic                          need_slot;
    ans_e                          answer;
    grant_e                        state;
    logic                          comp_follows;
    bcast_e                        bcast;
    logic                          owner_valid;
    logic [CoreW-1:0]              owner;
    logic [NumPtrs-1:0]            inv_valid;
    logic [NumPtrs-1:0][CoreW-1:0] inv_core;
  } enc_out_t;

  // requester fields of the snoop record, by the snoop table of the interface
  function automatic snp_disp_t double_requester(input dir_issue_t issue, input snp_disp_t snp);
    snp.req_kind = SREQ_CORE;
    snp.req_core = issue.req_core;
    snp.req_txn  = issue.req_txn;
    if (issue.op inside {OP_IO_READ, OP_IO_WRITE}) begin
      snp.req_kind = SREQ_IO;
      snp.req_txn  = '0;
    end else if (issue.op == OP_BACK_INV) begin
      snp.req_kind = SREQ_HOME;
      snp.req_core = '0;
      snp.req_txn  = '0;
    end
    return snp;
  endfunction

  // Stand-in for the sharer encoder, used by the directory pipeline
  // testbench only. It follows the home actions loosely and drives every
  // output with values that the pipeline checker accepts, so that the
  // pipeline's carrying of each field is checked; it is not a model of the
  // real encoder. An I/O read that hits marks the entry unknown, so that
  // unknown entries take part in victim choice.
  function automatic enc_out_t enc_double(input dir_issue_t issue, input logic hit,
                                          input dir_shr_t shr, input logic unknown_tag,
                                          input logic [WdbW-1:0] slot);
    enc_out_t out;
    logic [NumCores-1:0] holders;
    logic listed;
    logic owned;
    int count;
    out = '0;
    if (hit && shr.mode != MODE_POINTER) return enc_double_untracked(issue, shr, slot);
    out.snp.htag = {issue.gen, issue.trk};
    out.snp.line = issue.line;
    out.snp = double_requester(issue, out.snp);
    out.mem_rd.trk = issue.trk;
    out.mem_rd.htag = {issue.gen, issue.trk};
    out.mem_rd.line = issue.line;
    out.mem_rd.req_core = issue.req_core;
    out.mem_rd.req_txn = issue.req_txn;
    holders = '0;
    count = hit ? int'(shr.count) : 0;
    if (count > 4) count = 4;
    for (int p = 0; p < count; p++) holders[shr.ptr[p]] = 1'b1;
    listed = hit && holders[issue.req_core];
    owned  = hit && (shr.state != DST_S) && count > 0;
    case (issue.op)
      OP_READ_SHARED, OP_READ_UNIQUE: begin
        if (!hit) begin
          out.alloc = 1'b1;
          out.entry_write = 1'b1;
          out.entry_keep = 1'b1;
          out.shr_next.state = DST_EM;
          out.shr_next.count = 1;
          out.shr_next.ptr[0] = issue.req_core;
          out.mem_read = 1'b1;
          out.mem_rd.state = GRANT_E;
          out.state = GRANT_E;
        end else if (issue.op == OP_READ_SHARED) begin
          out.entry_write = 1'b1;
          out.entry_keep = 1'b1;
          out.shr_next = shr;
          out.state = GRANT_S;
          if (owned) begin
            out.snp_valid = 1'b1;
            out.snp.fwd_valid = 1'b1;
            out.snp.fwd_op = SNP_FWD_SHARED;
            out.snp.fwd_core = shr.ptr[0];
            out.acks = 1;
            out.shr_next.state = DST_O;
          end else begin
            out.mem_read = 1'b1;
            out.mem_rd.state = GRANT_S;
          end
          if (count < 4) begin
            out.shr_next.ptr[count] = issue.req_core;
            out.shr_next.count = CountW'(count + 1);
          end else begin
            out.shr_next.mode = MODE_COUNTED;
            out.shr_next.count = owned ? 3 : 4;
            out.shr_next.ptr = '0;
            out.shr_next.ptr[0] = owned ? shr.ptr[0] : '0;
          end
        end else begin
          out.entry_write = 1'b1;
          out.entry_keep = 1'b1;
          out.shr_next.state = DST_EM;
          out.shr_next.count = 1;
          out.shr_next.ptr[0] = issue.req_core;
          out.state = GRANT_M;
          for (int p = 0; p < count; p++) begin
            if (shr.ptr[p] != issue.req_core) begin
              out.snp_valid = 1'b1;
              out.acks = out.acks + 1'b1;
              out.inv_valid[p] = 1'b1;
              out.inv_core[p] = shr.ptr[p];
              if (p == 0 && owned) begin
                out.snp.fwd_valid = 1'b1;
                out.snp.fwd_op = SNP_FWD_UNIQUE;
                out.snp.fwd_core = shr.ptr[0];
              end else begin
                out.snp.inv_mask[shr.ptr[p]] = 1'b1;
              end
            end
          end
          if (listed) begin
            out.answer = ANS_GRANT;
          end else if (!out.snp.fwd_valid) begin
            out.mem_read = 1'b1;
            out.mem_rd.state = GRANT_E;
            out.mem_rd.comp_follows = (out.acks != 0);
            out.comp_follows = (out.acks != 0);
            if (out.acks != 0) out.answer = ANS_COMP;
          end
        end
      end
      OP_AMO, OP_IO_WRITE, OP_IO_READ: begin
        if (!hit) begin
          out.mem_read = 1'b1;
        end else if (issue.op == OP_IO_READ) begin
          out.entry_write = 1'b1;
          out.entry_keep = 1'b1;
          out.shr_next = shr;
          out.shr_next.mode = MODE_UNKNOWN;
          if (owned) begin
            out.snp_valid = 1'b1;
            out.snp.fwd_valid = 1'b1;
            out.snp.fwd_op = SNP_COPY;
            out.snp.fwd_core = shr.ptr[0];
            out.snp.slot = slot;
            out.acks = 1;
            out.need_slot = 1'b1;
          end else begin
            out.mem_read = 1'b1;
          end
        end else begin
          out.entry_write = 1'b1;
          out.entry_keep = 1'b0;
          out.answer = ANS_COMP;
          for (int p = 0; p < count; p++) begin
            out.snp_valid = 1'b1;
            out.acks = out.acks + 1'b1;
            if (p == 0 && owned) begin
              out.snp.fwd_valid = 1'b1;
              out.snp.fwd_op = SNP_TO_HOME;
              out.snp.fwd_core = shr.ptr[0];
              out.snp.slot = slot;
              out.need_slot = 1'b1;
            end else begin
              out.snp.inv_mask[shr.ptr[p]] = 1'b1;
            end
          end
        end
      end
      OP_EVICT, OP_WRITEBACK: begin
        out.answer = (issue.op == OP_WRITEBACK) ? ANS_WB_DONE : ANS_EVICT_ACK;
        if (issue.op == OP_WRITEBACK && !hit && unknown_tag) begin
          out.answer = ANS_WB_PULL;
          out.need_slot = 1'b1;
        end
        if (listed) begin
          int kept;
          out.entry_write = 1'b1;
          out.shr_next = shr;
          out.shr_next.ptr = '0;
          kept = 0;
          for (int p = 0; p < count; p++) begin
            if (shr.ptr[p] != issue.req_core) begin
              out.shr_next.ptr[kept] = shr.ptr[p];
              kept++;
            end
          end
          out.shr_next.count = CountW'(kept);
          if (owned && shr.ptr[0] == issue.req_core) begin
            out.shr_next.state = DST_S;
            if (issue.op == OP_WRITEBACK) begin
              out.answer = ANS_WB_PULL;
              out.need_slot = 1'b1;
            end
          end
          out.entry_keep = (kept != 0);
        end
      end
      OP_BACK_INV: begin
        out.entry_write = 1'b1;
        out.entry_keep  = 1'b0;
        for (int p = 0; p < count; p++) begin
          out.snp_valid = 1'b1;
          out.acks = out.acks + 1'b1;
          out.inv_valid[p] = 1'b1;
          out.inv_core[p] = shr.ptr[p];
          if (p == 0 && owned) begin
            out.snp.fwd_valid = 1'b1;
            out.snp.fwd_op = SNP_TO_HOME;
            out.snp.fwd_core = shr.ptr[0];
          end else begin
            out.snp.inv_mask[shr.ptr[p]] = 1'b1;
          end
        end
        if ((shr.state != DST_S) || (shr.mode == MODE_UNKNOWN)) begin
          out.need_slot = 1'b1;
          out.snp.slot  = slot;
        end
      end
      default: begin
      end
    endcase
    return out;
  endfunction

  // counted and unknown hits for the stand-in
  function automatic enc_out_t enc_double_untracked(input dir_issue_t issue, input dir_shr_t shr,
                                                    input logic [WdbW-1:0] slot);
    enc_out_t out;
    logic counted;
    logic owned;
    out = '0;
    out.snp.htag = {issue.gen, issue.trk};
    out.snp.line = issue.line;
    out.snp = double_requester(issue, out.snp);
    out.snp.slot = slot;
    out.mem_rd.trk = issue.trk;
    out.mem_rd.htag = {issue.gen, issue.trk};
    out.mem_rd.line = issue.line;
    out.mem_rd.req_core = issue.req_core;
    out.mem_rd.req_txn = issue.req_txn;
    counted = (shr.mode == MODE_COUNTED);
    owned = counted && (shr.state != DST_S);
    case (issue.op)
      OP_READ_SHARED, OP_READ_UNIQUE, OP_BACK_INV: begin
        if (counted && issue.op == OP_READ_SHARED) begin
          out.entry_write = 1'b1;
          out.entry_keep = 1'b1;
          out.shr_next = shr;
          out.shr_next.count = (shr.count == '1) ? shr.count : shr.count + 1'b1;
          out.state = GRANT_S;
          out.snp_valid = owned;
          out.snp.fwd_valid = owned;
          out.snp.fwd_op = SNP_FWD_SHARED;
          out.snp.fwd_core = shr.ptr[0];
          out.acks = AckW'(owned);
          out.mem_read = !owned;
          out.mem_rd.state = GRANT_S;
          return out;
        end
        out.snp_valid = 1'b1;
        out.bcast = counted ? BC_COUNTED : BC_FULL;
        out.entry_write = (issue.op != OP_BACK_INV);
        out.entry_keep = (issue.op != OP_BACK_INV);
        out.shr_next.state = DST_EM;
        out.shr_next.count = 1;
        out.shr_next.ptr[0] = issue.req_core;
        out.state = GRANT_M;
        if (counted) begin
          out.acks = AckW'(shr.count) + 1'b1;
          out.owner_valid = owned;
          out.owner = owned ? shr.ptr[0] : '0;
          out.snp.bcast_excl_valid = owned;
          out.snp.bcast_excl = out.owner;
          out.mem_defer = !owned && (issue.op != OP_BACK_INV);
          if (owned && (issue.op == OP_BACK_INV || issue.req_core != shr.ptr[0])) begin
            out.acks = out.acks + 1'b1;
            out.inv_valid[0] = 1'b1;
            out.inv_core[0] = shr.ptr[0];
            out.snp.fwd_valid = 1'b1;
            out.snp.fwd_op = (issue.op == OP_BACK_INV) ? SNP_TO_HOME : SNP_FWD_UNIQUE;
            out.snp.fwd_core = shr.ptr[0];
            out.need_slot = (issue.op == OP_BACK_INV);
            out.comp_follows = (issue.op != OP_BACK_INV);
            out.snp.comp_follows = out.comp_follows;
            out.answer = out.comp_follows ? ANS_COMP : ANS_NONE;
          end
        end else begin
          out.need_slot = 1'b1;
          out.mem_defer = (issue.op != OP_BACK_INV);
          out.state = (issue.op == OP_READ_SHARED) ? GRANT_E : GRANT_M;
        end
      end
      OP_EVICT: begin
        out.answer = ANS_EVICT_ACK;
        if (counted) begin
          out.entry_write = 1'b1;
          out.entry_keep = (shr.count != 0) || owned;
          out.shr_next = shr;
          out.shr_next.ptr = '0;
          out.shr_next.ptr[0] = owned ? shr.ptr[0] : '0;
          if (shr.count != 0) begin
            out.shr_next.count = shr.count - 1'b1;
          end else begin
            out.shr_next.mode  = MODE_POINTER;
            out.shr_next.count = 1;
          end
        end
      end
      OP_WRITEBACK: begin
        out.answer = ANS_WB_PULL;
        out.need_slot = 1'b1;
      end
      // an unknown entry is broadcast to with full acks and left invalid
      OP_AMO, OP_IO_WRITE, OP_IO_READ: begin
        if (!counted) begin
          out.snp_valid = 1'b1;
          out.bcast = BC_FULL;
          out.snp.fwd_op = (issue.op == OP_IO_READ) ? SNP_COPY : SNP_TO_HOME;
          out.need_slot = 1'b1;
          out.mem_defer = (issue.op != OP_IO_WRITE);
          out.entry_write = 1'b1;
          out.entry_keep = 1'b0;
        end
      end
      default: begin
      end
    endcase
    out.snp.bcast = out.bcast;
    out.mem_rd.state = out.state;
    out.mem_rd.comp_follows = out.comp_follows;
    return out;
  endfunction

endpackage
