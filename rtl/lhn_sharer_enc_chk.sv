// the encoder's other outputs are checked in the pipeline checker
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_sharer_enc_chk
  import lhn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       valid,
    input dir_issue_t issue,
    input logic       hit,
    input dir_shr_t   shr,
    input logic       entry_write,
    input logic       entry_keep,
    input logic       alloc,
    input dir_shr_t   shr_next
);

  localparam int unsigned HeldW = CountW + 1;

  function automatic logic well_formed(input dir_shr_t entry);
    logic distinct;
    distinct = 1'b1;
    for (int i = 0; i < NumPtrs; i++) begin
      for (int j = i + 1; j < NumPtrs; j++) begin
        if ((CountW'(j) < entry.count) && (entry.ptr[i] == entry.ptr[j])) begin
          distinct = 1'b0;
        end
      end
    end
    case (entry.mode)
      MODE_POINTER:
      return distinct && (entry.count != '0) && (entry.count <= CountW'(NumPtrs)) &&
          (entry.state != dir_state_e'(2'd3)) &&
          ((entry.state != DST_EM) || (entry.count == CountW'(1)));
      MODE_COUNTED: return (entry.state == DST_S) || (entry.state == DST_O);
      default: return 1'b0;
    endcase
  endfunction

  // cores holding the line: the pointers, or the counted sharers, the owner and one more
  function automatic logic [HeldW-1:0] holders(input dir_shr_t entry);
    if (entry.mode == MODE_POINTER) begin
      return HeldW'(entry.count);
    end
    return HeldW'(entry.count) + HeldW'(entry.state != DST_S) + 1'b1;
  endfunction

  logic             checked;
  logic             kept;
  logic             listed;
  logic [HeldW-1:0] held;
  logic [HeldW-1:0] held_next;
  logic             notice;

  assign checked = valid && (!hit || well_formed(shr));
  assign kept = (entry_write || alloc) && (alloc || entry_keep);
  assign held = hit ? holders(shr) : '0;
  assign held_next = holders(shr_next);
  assign notice = (issue.op == OP_EVICT) || (issue.op == OP_WRITEBACK);

  always_comb begin
    listed = 1'b0;
    for (int i = 0; i < NumPtrs; i++) begin
      if (hit && (shr.mode == MODE_POINTER) && (CountW'(i) < shr.count) &&
          (shr.ptr[i] == issue.req_core)) begin
        listed = 1'b1;
      end
    end
  end

  // every entry written is well formed, so no entry has two owners
  entry_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n) checked && kept |-> well_formed(shr_next));

  // the count moves with the holders
  read_shared_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked && kept && (issue.op == OP_READ_SHARED) && (shr.count != '1) |->
        held_next == held - HeldW'(listed) + 1'b1);

  read_unique_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked && kept && (issue.op == OP_READ_UNIQUE) |->
        (held_next == HeldW'(1)) && (shr_next.state == DST_EM) && (shr_next.ptr[0] == issue.req_core));

  notice_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked && entry_write && notice |-> (entry_keep ? held_next : '0) == held - 1'b1);

  // a reader joins beside the owner
  read_shared_keeps_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked && kept && (issue.op == OP_READ_SHARED) && hit && (shr.state != DST_S) &&
        (shr.ptr[0] != issue.req_core) |->
        (shr_next.state == DST_O) && (shr_next.ptr[0] == shr.ptr[0]));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

// An operation that replays for a set hazard read a row that an operation ahead of it may
// still change, so its encoding is left unchecked.
bind lhn_dir_resolve lhn_sharer_enc_chk u_sharer_enc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid      (valid_d4 && !hazard_d4),
    .issue      (enc_issue_d4),
    .hit        (enc_hit_d4),
    .shr        (enc_shr_d4),
    .entry_write(op_entry_write_d4),
    .entry_keep (op_entry_keep_d4),
    .alloc      (op_alloc_d4),
    .shr_next   (op_shr_next_d4)
);
