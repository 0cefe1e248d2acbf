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
    input logic op_valid_d6
);

  // an issue is made only while snoop issue has room for it
  issue_with_snoop_room :
  assert property (@(posedge clk) disable iff (!rst_n) trk_dir_issue_valid_d1 |-> $past(
      snp_trk_ready
  ));

  // dispositions agree with the operation the unit tracks in d6
  disposition_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) dir_trk_disp_valid_d6 == op_valid_d6);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_trk_issue lhn_trk_issue_chk u_trk_issue_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .snp_trk_ready         (snp_trk_ready),
    .trk_dir_issue_valid_d1(trk_dir_issue_valid_d1),
    .dir_trk_disp_valid_d6 (dir_trk_disp_valid_d6),
    .op_valid_d6           (op_valid_d6_q)
);
