// a checker reads only some fields, and its assertions are disabled in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lhn_ctrl_chk
  import lhn_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                apb_hn_psel,
    input logic                apb_hn_penable,
    input logic                apb_hn_pwrite,
    input logic [ApbAddrW-1:0] apb_hn_paddr,
    input logic [ApbDataW-1:0] apb_hn_pwdata,
    input logic [ApbDataW-1:0] hn_apb_prdata,
    input logic                hn_apb_pready,
    input logic                hn_apb_pslverr,
    input logic                ctrl_irq,
    input logic [         2:0] irq_sts_q,
    input logic [         2:0] irq_en_q,
    input logic                dir_init_done,
    input logic                ctrl_dir_inject_valid,
    input logic                dir_ctrl_inject_done
);

  logic live_q;
  logic setup_q;
  logic enable_q;
  logic irq_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= 1'b0;
      irq_pending_q <= 1'b0;
    end else begin
      live_q        <= 1'b1;
      irq_pending_q <= ((irq_sts_q & irq_en_q) != '0);
    end
  end

  // the bus is sampled in reset too, because a master may set up an access while the
  // slice is still held by its reset synchronizer
  always_ff @(posedge clk) begin
    setup_q  <= apb_hn_psel && !apb_hn_penable;
    enable_q <= apb_hn_penable;
  end

  // handshake: ready from the second cycle out of reset, one access cycle, quiet outside it
  // ready is checked from the second edge in reset, because flops start at random values
  apb_ready_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !hn_apb_pready);

  apb_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> hn_apb_pready);

  apb_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_hn_penable && !enable_q) |-> (apb_hn_psel && setup_q));

  apb_idle_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(apb_hn_psel && apb_hn_penable) |-> (!hn_apb_pslverr && (hn_apb_prdata == '0)));

  apb_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_hn_psel && apb_hn_penable && apb_hn_pwrite) |-> (hn_apb_prdata == '0));

  apb_refusal_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) hn_apb_pslverr |-> (hn_apb_prdata == '0));

  apb_unaligned_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_hn_psel && apb_hn_penable && (apb_hn_paddr[1:0] != 2'b00)) |-> hn_apb_pslverr);

  // interrupt line from a flop
  irq_from_status :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> (ctrl_irq == irq_pending_q));

  // injection is disarmed by the report unless rewritten
  inject_done_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dir_ctrl_inject_done && !(apb_hn_psel && apb_hn_penable && apb_hn_pwrite)) |=>
      !ctrl_dir_inject_valid);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lhn_ctrl lhn_ctrl_chk u_ctrl_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_hn_psel          (apb_hn_psel),
    .apb_hn_penable       (apb_hn_penable),
    .apb_hn_pwrite        (apb_hn_pwrite),
    .apb_hn_paddr         (apb_hn_paddr),
    .apb_hn_pwdata        (apb_hn_pwdata),
    .hn_apb_prdata        (hn_apb_prdata),
    .hn_apb_pready        (hn_apb_pready),
    .hn_apb_pslverr       (hn_apb_pslverr),
    .ctrl_irq             (ctrl_irq),
    .irq_sts_q            (irq_sts_q),
    .irq_en_q             (irq_en_q),
    .dir_init_done        (dir_init_done),
    .ctrl_dir_inject_valid(ctrl_dir_inject_valid),
    .dir_ctrl_inject_done (dir_ctrl_inject_done)
);
