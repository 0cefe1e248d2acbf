// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_trk_issue_chk
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic snp_trk_ready,
    input logic trk_dir_issue_valid_d1,
    input logic dir_trk_disp_valid_d6,
    input logic op_valid_d6,
    input logic stage_open,
    input logic stage_load,
    input logic [NumTrk-1:0] pool_issue_reissue,
    input logic [NumTrk-1:0] reissue_grant
);

  // waiting cycles that make a re-issue overdue, as in the unit
  localparam int unsigned OverdueLimit = 255;
  localparam int unsigned StageBound = OverdueLimit + NumTrk - 1;

  int unsigned passed_q[NumTrk];

  // an issue is made only while snoop issue has room for it
  issue_with_snoop_room :
  assert property (@(posedge clk) disable iff (!rst_n) trk_dir_issue_valid_d1 |-> $past(
      snp_trk_ready
  ));

  // dispositions agree with the operation the unit tracks in d6
  disposition_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_disp_valid_d6 == op_valid_d6);

  // cycles of an open stage that pass over each waiting re-issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NumTrk; t++) passed_q[t] <= 0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (!pool_issue_reissue[t] || (stage_load && reissue_grant[t])) begin
          passed_q[t] <= 0;
        end else if (stage_open) begin
          passed_q[t] <= passed_q[t] + 1;
        end
      end
    end
  end

  // a re-issue is staged within the overdue limit and one pass of the overdue arbiter
  for (genvar t = 0; t < NumTrk; t++) begin : g_bound
    reissue_staged_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[t] <= StageBound);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_trk_issue lhn_trk_issue_chk u_trk_issue_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .snp_trk_ready         (snp_trk_ready),
    .trk_dir_issue_valid_d1(trk_dir_issue_valid_d1),
    .dir_trk_disp_valid_d6 (dir_trk_disp_valid_d6),
    .op_valid_d6           (op_valid_d6_q),
    .stage_open            (stage_open),
    .stage_load            (stage_load),
    .pool_issue_reissue    (pool_issue_reissue),
    .reissue_grant         (reissue_grant)
);
