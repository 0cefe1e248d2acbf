// sampled state is kept in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
module lhn_cov_dir_op
  import lhn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       valid_d4,
    input logic       hazard_d4,
    input logic       pass_d4,
    input dir_issue_t enc_issue_d4,
    input logic       enc_hit_d4,
    input dir_shr_t   enc_shr_d4,
    input dir_shr_t   op_shr_next_d4,
    input logic       op_entry_keep_d4
);

  dir_mode_e mode;
  dir_op_e   op;
  int        waiters;

  // directory mode of a hit against the operation
  covergroup cg_mode_op;
    cp_mode: coverpoint mode {
      bins pointer = {MODE_POINTER}; bins counted = {MODE_COUNTED}; bins unknown = {MODE_UNKNOWN};
    }
    cp_op: coverpoint op {
      bins read_shared = {OP_READ_SHARED};
      bins read_unique = {OP_READ_UNIQUE};
      bins amo = {OP_AMO};
      bins evict = {OP_EVICT};
      bins writeback = {OP_WRITEBACK};
      bins io_read = {OP_IO_READ};
      bins io_write = {OP_IO_WRITE};
      bins back_inv = {OP_BACK_INV};
    }
    mode_x_op: cross cp_mode, cp_op;
  endgroup

  // a counted entry that a notice leaves with no more sharers than pointers
  covergroup cg_fallback;
    cp_op: coverpoint op {bins evict = {OP_EVICT}; bins writeback = {OP_WRITEBACK};}
  endgroup

  // back-invalidation of a hit entry, with or without requests waiting on its set
  covergroup cg_back_inv;
    cp_mode: coverpoint mode {
      bins pointer = {MODE_POINTER}; bins counted = {MODE_COUNTED}; bins unknown = {MODE_UNKNOWN};
    }
    cp_waiters: coverpoint waiters {bins none = {0}; bins some = {[1 : $]};}
    mode_x_waiters: cross cp_mode, cp_waiters;
  endgroup

  cg_mode_op  mode_op_cg = new();
  cg_fallback fallback_cg = new();
  cg_back_inv back_inv_cg = new();

  function automatic int waits_on(lhn_tb_chk_pkg::ref_txn txn, logic [LaW-1:0] line);
    if (txn.line == line || la_set(txn.line) != la_set(line)) return 0;
    return (txn.kind inside {lhn_tb_chk_pkg::TK_RS, lhn_tb_chk_pkg::TK_RU, lhn_tb_chk_pkg::TK_AMO,
                             lhn_tb_chk_pkg::TK_IOR, lhn_tb_chk_pkg::TK_IOW}) ? 1 : 0;
  endfunction

  // requests of the reference model that wait on the set of a line, other than the line's own
  function automatic int set_waiters(logic [LaW-1:0] line);
    int count;
    count = 0;
    foreach (tb_top.u_ref.model.pend[i]) count += waits_on(tb_top.u_ref.model.pend[i], line);
    foreach (tb_top.u_ref.model.act[i]) count += waits_on(tb_top.u_ref.model.act[i], line);
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n && valid_d4 && !hazard_d4 && !pass_d4 && enc_hit_d4) begin
      mode = enc_shr_d4.mode;
      op   = enc_issue_d4.op;
      mode_op_cg.sample();
      if (enc_shr_d4.mode == MODE_COUNTED && op_entry_keep_d4 &&
          op_shr_next_d4.mode == MODE_POINTER)
        fallback_cg.sample();
      if (enc_issue_d4.op == OP_BACK_INV) begin
        waiters = set_waiters(enc_issue_d4.line);
        back_inv_cg.sample();
      end
    end
  end

endmodule
