module lhn_sharer_enc
  import lhn_pkg::*;
(
    // class and lock_owned do not change the encoding
    /* verilator lint_off UNUSEDSIGNAL */
    input  dir_issue_t              issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    hit,
    input  dir_shr_t                shr,
    input  logic         [WdbW-1:0] slot,
    output logic                    entry_write,
    output logic                    entry_keep,
    output logic                    alloc,
    output dir_shr_t                shr_next,
    output logic                    snp_valid,
    output snp_disp_t               snp,
    output logic                    mem_read,
    output mem_rd_disp_t            mem_rd,
    output logic         [AckW-1:0] acks,
    output logic                    need_slot,
    output ans_e                    answer,
    output grant_e                  state,
    output logic                    comp_follows
);

  localparam int unsigned HolderW = $clog2(NumPtrs + 1);
  localparam int unsigned PtrIdxW = $clog2(NumPtrs);
  localparam logic [HolderW-1:0] FullHolders = HolderW'(NumPtrs);

  // operation decode
  logic op_read_shared;
  logic op_read_unique;
  logic op_evict;
  logic op_writeback;
  logic op_back_inv;

  assign op_read_shared = (issue.op == OP_READ_SHARED);
  assign op_read_unique = (issue.op == OP_READ_UNIQUE);
  assign op_evict = (issue.op == OP_EVICT);
  assign op_writeback = (issue.op == OP_WRITEBACK);
  assign op_back_inv = (issue.op == OP_BACK_INV);

  // entry decode
  logic               pointer_hit;
  logic               other_hit;
  logic [HolderW-1:0] holders;
  logic [NumPtrs-1:0] ptr_valid;
  logic [NumPtrs-1:0] ptr_match;
  logic               owned;
  logic               state_em;
  logic               req_listed;
  logic               req_owner;
  logic               upgrade;

  assign pointer_hit = hit && (shr.mode == MODE_POINTER);
  assign other_hit = hit && (shr.mode != MODE_POINTER);

  // a count above the pointer capacity reads as full
  assign holders = !pointer_hit ? '0 : (shr.count > CountW'(NumPtrs)) ? FullHolders :
      HolderW'(shr.count);

  always_comb begin
    for (int i = 0; i < NumPtrs; i++) begin
      ptr_valid[i] = (holders > HolderW'(i));
      ptr_match[i] = ptr_valid[i] && (shr.ptr[i] == issue.req_core);
    end
  end

  assign owned = ptr_valid[0] && (shr.state != DST_S);
  assign state_em = (shr.state == DST_EM);
  assign req_listed = |ptr_match;
  assign req_owner = owned && ptr_match[0];
  assign upgrade = req_listed && !state_em;

  // requester removed from the pointers
  logic     [HolderW-1:0] base_count;
  logic     [PtrIdxW-1:0] last_index;
  logic                   base_owned;
  dir_shr_t               removed;

  assign base_count = holders - HolderW'(req_listed);
  assign last_index = PtrIdxW'(holders - 1'b1);
  assign base_owned = owned && !req_owner;

  always_comb begin
    removed = shr;
    removed.mode = MODE_POINTER;
    removed.count = CountW'(base_count);
    if (req_owner) begin
      removed.state = DST_S;
    end
    for (int i = 0; i < NumPtrs; i++) begin
      if (ptr_match[i]) begin
        removed.ptr[i] = shr.ptr[last_index];
      end
      if (base_count <= HolderW'(i)) begin
        removed.ptr[i] = '0;
      end
    end
  end

  // pointer added for a reader
  logic     [PtrIdxW-1:0] add_index;
  logic     [HolderW-1:0] add_count;
  dir_shr_t               added;

  assign add_index = (base_count >= FullHolders) ? PtrIdxW'(NumPtrs - 1) : PtrIdxW'(base_count);
  assign add_count = (base_count >= FullHolders) ? FullHolders : base_count + 1'b1;

  always_comb begin
    added = removed;
    added.count = CountW'(add_count);
    added.ptr[add_index] = issue.req_core;
    if (base_count == '0) begin
      added.state = DST_EM;
    end else if (base_owned) begin
      added.state = DST_O;
    end else begin
      added.state = DST_S;
    end
  end

  // exclusive entry for the requester
  dir_shr_t owner_entry;

  always_comb begin
    owner_entry = '0;
    owner_entry.state = DST_EM;
    owner_entry.mode = MODE_POINTER;
    owner_entry.count = CountW'(1);
    owner_entry.ptr[0] = issue.req_core;
  end

  // snoop targets
  logic                  fwd_valid;
  snp_op_e               fwd_op;
  logic    [NumPtrs-1:0] inv_sel;
  logic                  inv_all;
  logic                  read_memory;

  always_comb begin
    fwd_valid = 1'b0;
    fwd_op = SNP_FWD_SHARED;
    inv_sel = '0;
    inv_all = 1'b0;
    read_memory = 1'b0;
    if (op_read_shared) begin
      fwd_valid = base_owned;
      fwd_op = SNP_FWD_SHARED;
      inv_sel[NumPtrs-1] = (base_count == FullHolders);
      read_memory = !base_owned && !other_hit;
    end else if (op_read_unique) begin
      fwd_valid = base_owned && !upgrade;
      fwd_op = SNP_FWD_UNIQUE;
      inv_sel = ptr_valid & ~ptr_match & ~{{(NumPtrs - 1) {1'b0}}, fwd_valid};
      read_memory = !base_owned && !upgrade && !other_hit;
    end else if (op_back_inv) begin
      fwd_valid = other_hit ? (hit && (shr.state != DST_S)) : owned;
      fwd_op = SNP_TO_HOME;
      inv_sel = ptr_valid & ~{{(NumPtrs - 1) {1'b0}}, owned};
      inv_all = other_hit;
    end
  end

  // expected acks
  logic [HolderW-1:0] inv_count;

  always_comb begin
    inv_count = '0;
    for (int i = 0; i < NumPtrs; i++) begin
      inv_count = inv_count + HolderW'(inv_sel[i]);
    end
  end

  assign acks = inv_all ? AckW'(NumCores) : AckW'(inv_count) + AckW'(fwd_valid);

  // destination mask
  logic [NumCores-1:0] inv_mask;
  logic [CoreW-1:0]    owner_core;

  assign owner_core = shr.ptr[0];

  always_comb begin
    inv_mask = '0;
    for (int i = 0; i < NumPtrs; i++) begin
      if (inv_sel[i]) begin
        inv_mask[shr.ptr[i]] = 1'b1;
      end
    end
    if (inv_all) begin
      inv_mask = '1;
      if (fwd_valid) begin
        inv_mask[owner_core] = 1'b0;
      end
    end
  end

  // answer to the requester
  always_comb begin
    answer = ANS_NONE;
    state = GRANT_S;
    comp_follows = 1'b0;
    if (op_read_shared) begin
      state = (base_count == '0) ? GRANT_E : GRANT_S;
    end else if (op_read_unique) begin
      if (upgrade) begin
        answer = ANS_GRANT;
        state  = (shr.state == DST_S) ? GRANT_E : GRANT_M;
      end else begin
        state = (base_owned && !state_em) ? GRANT_M : GRANT_E;
        comp_follows = (inv_sel != '0);
        answer = comp_follows ? ANS_COMP : ANS_NONE;
      end
    end else if (op_evict) begin
      answer = ANS_EVICT_ACK;
    end else if (op_writeback) begin
      answer = (req_owner || other_hit) ? ANS_WB_PULL : ANS_WB_DONE;
    end
    if (other_hit && (op_read_shared || op_read_unique)) begin
      answer = ANS_NONE;
      comp_follows = 1'b0;
    end
  end

  // directory update
  always_comb begin
    entry_write = 1'b0;
    entry_keep = 1'b1;
    alloc = 1'b0;
    shr_next = shr;
    if (op_read_shared && !other_hit) begin
      entry_write = 1'b1;
      alloc = !hit;
      shr_next = added;
    end else if (op_read_unique && !other_hit) begin
      entry_write = 1'b1;
      alloc = !hit;
      shr_next = owner_entry;
    end else if ((op_evict && req_listed) || (op_writeback && req_owner)) begin
      entry_write = 1'b1;
      entry_keep = (base_count != '0);
      shr_next = removed;
    end else if (op_back_inv) begin
      entry_keep = 1'b0;
    end
  end

  assign need_slot = (op_writeback && (req_owner || other_hit)) || (op_back_inv && fwd_valid);

  // dispatch records
  assign snp_valid = fwd_valid || (inv_sel != '0) || inv_all;
  assign mem_read  = read_memory;

  always_comb begin
    snp = '0;
    snp.htag = {issue.gen, issue.trk};
    snp.line = issue.line;
    snp.fwd_valid = fwd_valid;
    snp.fwd_op = fwd_op;
    snp.fwd_core = owner_core;
    snp.inv_mask = inv_mask;
    snp.req_core = issue.req_core;
    snp.req_txn = issue.req_txn;
    snp.comp_follows = comp_follows;
    snp.slot = slot;
  end

  always_comb begin
    mem_rd = '0;
    mem_rd.trk = issue.trk;
    mem_rd.htag = {issue.gen, issue.trk};
    mem_rd.line = issue.line;
    mem_rd.req_core = issue.req_core;
    mem_rd.req_txn = issue.req_txn;
    mem_rd.state = state;
    mem_rd.comp_follows = comp_follows;
  end

endmodule
