module lhn_sharer_enc_fv
  import lhn_pkg::*;
#(
    parameter int unsigned Cores = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input dir_issue_t            issue,
    input logic                  unknown_tag,
    input logic       [WdbW-1:0] slot
);

  localparam int unsigned PopW = $clog2(Cores + 1);

  // one directory entry, and the cores that hold its line
  logic                                   valid_q;
  dir_shr_t                               entry_q;
  logic         [NumCores-1:0]            holders_q;
  logic                                   owner_valid_q;
  logic         [   CoreW-1:0]            owner_q;

  logic                                   entry_write;
  logic                                   entry_keep;
  logic                                   alloc;
  dir_shr_t                               shr_next;
  logic                                   snp_valid;
  snp_disp_t                              snp;
  logic                                   mem_read;
  logic                                   mem_defer;
  mem_rd_disp_t                           mem_rd;
  logic         [    AckW-1:0]            acks;
  logic                                   need_slot;
  ans_e                                   answer;
  grant_e                                 state;
  logic                                   comp_follows;
  bcast_e                                 bcast;
  logic                                   owner_valid;
  logic         [   CoreW-1:0]            owner;
  logic         [ NumPtrs-1:0]            inv_valid;
  logic         [ NumPtrs-1:0][CoreW-1:0] inv_core;

  lhn_sharer_enc u_dut (
      .issue       (issue),
      .hit         (valid_q),
      .shr         (entry_q),
      .unknown_tag (unknown_tag),
      .slot        (slot),
      .entry_write (entry_write),
      .entry_keep  (entry_keep),
      .alloc       (alloc),
      .shr_next    (shr_next),
      .snp_valid   (snp_valid),
      .snp         (snp),
      .mem_read    (mem_read),
      .mem_defer   (mem_defer),
      .mem_rd      (mem_rd),
      .acks        (acks),
      .need_slot   (need_slot),
      .answer      (answer),
      .state       (state),
      .comp_follows(comp_follows),
      .bcast       (bcast),
      .owner_valid (owner_valid),
      .owner       (owner),
      .inv_valid   (inv_valid),
      .inv_core    (inv_core)
  );

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // entry decode
  logic                pointer;
  logic                counted;
  logic                owned;
  logic                req_holds;
  logic                req_owns;
  logic [    PopW-1:0] held;
  logic [ NumPtrs-1:0] listed;
  logic [NumCores-1:0] listed_mask;

  assign pointer = valid_q && (entry_q.mode == MODE_POINTER);
  assign counted = valid_q && (entry_q.mode == MODE_COUNTED);
  assign owned = valid_q && (entry_q.state != DST_S);
  assign req_holds = holders_q[issue.req_core];
  assign req_owns = owned && (entry_q.ptr[0] == issue.req_core);

  always_comb begin
    held = '0;
    for (int c = 0; c < Cores; c++) begin
      held = held + PopW'(holders_q[c]);
    end
    listed_mask = '0;
    for (int i = 0; i < NumPtrs; i++) begin
      listed[i] = (CountW'(i) < entry_q.count);
      if (listed[i]) begin
        listed_mask[entry_q.ptr[i]] = 1'b1;
      end
    end
  end

  // Operations as the protocol allows them: a reader holds no copy, a clean notice comes from
  // a holder that is not a dirty owner, and a write-back from the owner. A notice from a core
  // that no longer holds the line is allowed while the entry names its holders.
  logic core_op;
  logic legal;

  assign core_op = (issue.op == OP_READ_SHARED) || (issue.op == OP_READ_UNIQUE) ||
      (issue.op == OP_EVICT) || (issue.op == OP_WRITEBACK) || (issue.op == OP_AMO);

  always_comb begin
    case (issue.op)
      OP_READ_SHARED: legal = !req_holds;
      OP_READ_UNIQUE, OP_AMO, OP_BACK_INV, OP_IO_READ, OP_IO_WRITE: legal = 1'b1;
      OP_EVICT: legal = req_holds ? !(req_owns && (entry_q.state == DST_O)) : !counted;
      OP_WRITEBACK: legal = req_holds ? req_owns : !counted;
      default: legal = 1'b0;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      assume (legal);
      assume (!core_op || (issue.req_core < CoreW'(Cores)));
    end
  end

  // cores that lose their copy to the snoops
  logic [NumCores-1:0] dropped;
  logic [NumCores-1:0] gained;
  logic [NumCores-1:0] holders_next;
  logic                owner_valid_next;
  logic [   CoreW-1:0] owner_next;

  always_comb begin
    dropped = '0;
    if (bcast == BC_FULL) begin
      dropped = '1;
    end else if (bcast == BC_COUNTED) begin
      dropped = '1;
      if (owner_valid) begin
        dropped[owner] = 1'b0;
      end
    end
    for (int i = 0; i < NumPtrs; i++) begin
      if (inv_valid[i]) begin
        dropped[inv_core[i]] = 1'b1;
      end
    end
    if ((issue.op == OP_EVICT) || (issue.op == OP_WRITEBACK)) begin
      dropped[issue.req_core] = 1'b1;
    end
    gained = '0;
    if ((issue.op == OP_READ_SHARED) || (issue.op == OP_READ_UNIQUE)) begin
      gained[issue.req_core] = 1'b1;
    end
    holders_next = (holders_q & ~dropped) | gained;

    // a reader alone and a ReadUnique take ownership, and the owner keeps it until it drops
    owner_valid_next = owner_valid_q && !dropped[owner_q];
    owner_next = owner_q;
    if ((issue.op == OP_READ_UNIQUE) ||
        ((issue.op == OP_READ_SHARED) && ((holders_q & ~dropped) == '0))) begin
      owner_valid_next = 1'b1;
      owner_next = issue.req_core;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      entry_q <= '0;
      holders_q <= '0;
      owner_valid_q <= 1'b0;
      owner_q <= '0;
    end else begin
      holders_q <= holders_next;
      owner_valid_q <= owner_valid_next;
      owner_q <= owner_next;
      if (entry_write || alloc) begin
        valid_q <= alloc || entry_keep;
        entry_q <= shr_next;
      end else if (!entry_keep) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // holders are the cores of the proof
      assert ((holders_q >> Cores) == '0);

      // an entry dropped leaves no holder behind
      assert (valid_q || (holders_q == '0));
      assert (!valid_q || pointer || counted);

      // pointer mode lists every holder once
      if (pointer) begin
        assert ((entry_q.count != '0) && (entry_q.count <= CountW'(NumPtrs)));
        assert (listed_mask == holders_q);
        assert ((CountW + 1)'(held) == (CountW + 1)'(entry_q.count));
      end

      // counted mode counts the sharers beside the owner, less one
      if (counted) begin
        assert (entry_q.state != DST_EM);
        assert ((CountW + 1)'(held) == (CountW + 1)'(entry_q.count) + (CountW + 1)'(owned) + 1'b1);
      end

      // one owner: the entry names the owner first, and the owner alone while exclusive
      assert (owned == owner_valid_q);
      if (owned) begin
        assert (entry_q.ptr[0] == owner_q);
        assert (holders_q[owner_q]);
      end
      if (valid_q && (entry_q.state == DST_EM)) begin
        assert (held == PopW'(1));
      end
    end
  end

endmodule
