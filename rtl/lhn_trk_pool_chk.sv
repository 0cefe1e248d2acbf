// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_trk_pool_chk
  import lhn_pkg::*;
#(
    parameter int unsigned Trackers = NumTrk
) (
    input logic                  clk,
    input logic                  rst_n,
    input quota_t                ctrl_trk_quota,
    input quota_t                trk_ctrl_usage,
    input logic   [  QuotaW-1:0] trk_ing_core_free,
    input logic                  issue_pool_core,
    input logic   [Trackers-1:0] trk_valid,
    input cls_e   [Trackers-1:0] trk_cls,
    input logic   [  QuotaW-1:0] used_core,
    input logic   [  QuotaW-1:0] used_io,
    input logic   [  QuotaW-1:0] used_evict,
    input logic   [  QuotaW-1:0] free_count
);

  logic [QuotaW-1:0] count_core;
  logic [QuotaW-1:0] count_io;
  logic [QuotaW-1:0] count_evict;
  logic [QuotaW-1:0] count_valid;

  // usage counters against the pool
  always_comb begin
    count_core  = '0;
    count_io    = '0;
    count_evict = '0;
    count_valid = '0;
    for (int t = 0; t < Trackers; t++) begin
      count_valid = count_valid + QuotaW'(trk_valid[t]);
      count_core  = count_core + QuotaW'(trk_valid[t] && (trk_cls[t] == CLS_CORE));
      count_io    = count_io + QuotaW'(trk_valid[t] && (trk_cls[t] == CLS_IO));
      count_evict = count_evict + QuotaW'(trk_valid[t] && (trk_cls[t] == CLS_EVICT));
    end
  end

  usage_core_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_core == used_core);

  usage_io_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_io == used_io);

  usage_evict_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_evict == used_evict);

  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) (count_valid + free_count) == QuotaW'(Trackers));

  usage_port_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_ctrl_usage.core == used_core && trk_ctrl_usage.io == used_io &&
        trk_ctrl_usage.evict == used_evict);

  // a class grows only while under its quota, so a lowered quota only drains
  core_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) (used_core > $past(
      used_core
  )) |-> ($past(
      used_core
  ) < $past(
      ctrl_trk_quota.core
  )));

  io_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) (used_io > $past(
      used_io
  )) |-> ($past(
      used_io
  ) < $past(
      ctrl_trk_quota.io
  )));

  evict_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n) (used_evict > $past(
      used_evict
  )) |-> ($past(
      used_evict
  ) < $past(
      ctrl_trk_quota.evict
  )));

  reserves_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((used_core > ReserveCore) ? used_core : ReserveCore) + ((used_io > ReserveIo) ? used_io : ReserveIo) +
        ((used_evict > ReserveEvict) ? used_evict : ReserveEvict) <= QuotaW'(Trackers));

  // the free count that the ingress sees never exceeds the quota room or the pool
  core_free_in_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(trk_ing_core_free) + 32'(used_core) <= ((used_core < ctrl_trk_quota.core) ?
        32'(ctrl_trk_quota.core) : 32'(used_core)) && trk_ing_core_free <= free_count);

  core_alloc_within_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_pool_core |-> trk_ing_core_free != '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_trk_pool lhn_trk_pool_chk #(
    .Trackers(Trackers)
) u_trk_pool_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_trk_quota   (ctrl_trk_quota),
    .trk_ctrl_usage   (trk_ctrl_usage),
    .trk_ing_core_free(trk_ing_core_free),
    .issue_pool_core  (issue_pool_core),
    .trk_valid        (trk_valid_q),
    .trk_cls          (trk_cls_q),
    .used_core        (used_core_q),
    .used_io          (used_io_q),
    .used_evict       (used_evict_q),
    .free_count       (free_count_q)
);
