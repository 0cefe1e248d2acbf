// sampled state is kept in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
module lhn_cov_dir_victim
  import lhn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               active_d5,
    input logic               needs_bi_d5,
    input logic               pass_claim_d5,
    input dir_shr_t           victim_shr_d5,
    input logic     [LaW-1:0] victim_line_d5
);

  dir_mode_e mode;
  int        waiters;

  // a conflict victim claimed for back-invalidation by the miss that allocates its way, against
  // the requests to other lines of its set, the allocating miss among them
  covergroup cg_victim;
    cp_mode: coverpoint mode {
      bins pointer = {MODE_POINTER}; bins counted = {MODE_COUNTED}; bins unknown = {MODE_UNKNOWN};
    }
    cp_waiters: coverpoint waiters {bins one = {1}; bins several = {[2 : $]};}
    mode_x_waiters: cross cp_mode, cp_waiters;
  endgroup

  // A sweep or scan pass that claims an entry no transaction holds dispatches its
  // back-invalidation here, without passing the encoder, so it is sampled here as well as at
  // the encoder, where a back-invalidation queued behind a held line is seen.
  covergroup cg_back_inv;
    cp_mode: coverpoint mode {
      bins pointer = {MODE_POINTER}; bins counted = {MODE_COUNTED}; bins unknown = {MODE_UNKNOWN};
    }
    cp_waiters: coverpoint waiters {bins none = {0}; bins some = {[1 : $]};}
    mode_x_waiters: cross cp_mode, cp_waiters;
  endgroup

  cg_victim   victim_cg = new();
  cg_back_inv back_inv_cg = new();

  function automatic int waits_on(lhn_tb_chk_pkg::ref_txn txn, logic [LaW-1:0] line);
    if (txn.line == line || la_set(txn.line) != la_set(line)) return 0;
    return (txn.kind inside {lhn_tb_chk_pkg::TK_RS, lhn_tb_chk_pkg::TK_RU, lhn_tb_chk_pkg::TK_AMO,
                             lhn_tb_chk_pkg::TK_IOR, lhn_tb_chk_pkg::TK_IOW}) ? 1 : 0;
  endfunction

  function automatic int set_waiters(logic [LaW-1:0] line);
    int count;
    count = 0;
    foreach (tb_top.u_ref.model.pend[i]) count += waits_on(tb_top.u_ref.model.pend[i], line);
    foreach (tb_top.u_ref.model.act[i]) count += waits_on(tb_top.u_ref.model.act[i], line);
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n && active_d5 && needs_bi_d5) begin
      mode    = victim_shr_d5.mode;
      waiters = set_waiters(victim_line_d5);
      victim_cg.sample();
    end
    if (rst_n && pass_claim_d5) begin
      mode    = victim_shr_d5.mode;
      waiters = set_waiters(victim_line_d5);
      back_inv_cg.sample();
    end
  end

endmodule
