// models take whole flits and ports and use only the fields they act on
/* verilator lint_off UNUSEDSIGNAL */
// models keep behavioural state updated in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
module lhn_tb_apb
  import lhn_pkg::*;
  import lhn_tb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    output logic                apb_hn_psel,
    output logic                apb_hn_penable,
    output logic                apb_hn_pwrite,
    output logic [ApbAddrW-1:0] apb_hn_paddr,
    output logic [ApbDataW-1:0] apb_hn_pwdata,
    input  logic [ApbDataW-1:0] hn_apb_prdata,
    input  logic                hn_apb_pready,
    input  logic                hn_apb_pslverr
);

  localparam int ReadyLimit = 64;

  bit          last_error;
  int unsigned last_wait;
  int unsigned accesses;

  initial begin
    apb_hn_psel = 1'b0;
    apb_hn_penable = 1'b0;
    apb_hn_pwrite = 1'b0;
    apb_hn_paddr = '0;
    apb_hn_pwdata = '0;
  end

  // The bus is driven a tenth of a nanosecond after a rising edge, when every flop of the
  // slave has taken that edge, and the slave's outputs are read at the falling edge inside
  // the access cycle, where the reference model samples too. Driving in the time step of the
  // edge itself raced the slave's flops.
  localparam realtime DriveDelay = 0.1ns;

  task automatic access (bit write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata,
                         output logic [ApbDataW-1:0] rdata);
    logic ready;
    if (clk) #(DriveDelay);
    apb_hn_psel = 1'b1;
    apb_hn_penable = 1'b0;
    apb_hn_pwrite = write;
    apb_hn_paddr = addr;
    apb_hn_pwdata = wdata;
    @(posedge clk);
    #(DriveDelay);
    apb_hn_penable = 1'b1;
    last_wait = 0;
    do begin
      @(negedge clk);
      ready = hn_apb_pready;
      rdata = hn_apb_prdata;
      last_error = hn_apb_pslverr;
      @(posedge clk);
      last_wait++;
      if (!ready && last_wait > ReadyLimit) begin
        tb_error($sformatf("APB access to %h got no PREADY in %0d cycles", addr, ReadyLimit));
        break;
      end
    end while (!ready);
    accesses++;
    #(DriveDelay);
    apb_hn_psel = 1'b0;
    apb_hn_penable = 1'b0;
  endtask

  task automatic wr(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
    logic [ApbDataW-1:0] unused;
    access (1'b1, addr, data, unused);
  endtask

  task automatic rd(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    access (1'b0, addr, '0, data);
  endtask

  task automatic poll(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] value, int limit = 100000);
    bit seen;
    poll_bits(addr, '1, value, limit, seen);
    if (!seen) tb_error($sformatf("APB poll of %h never read %h", addr, value));
  endtask

  // poll until the masked bits read the value, and say whether they did within the limit
  task automatic poll_bits(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] mask,
                           logic [ApbDataW-1:0] value, int limit, output bit seen);
    logic [ApbDataW-1:0] data;
    seen = 1'b0;
    for (int n = 0; n < limit && !seen; n++) begin
      rd(addr, data);
      seen = (data & mask) == value && !last_error;
    end
  endtask

  // one access with its expected outcome; a refused access must read zero
  task automatic expect_wr(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data, bit refused,
                           string what);
    logic [ApbDataW-1:0] rdata;
    access (1'b1, addr, data, rdata);
    if (last_error != refused)
      tb_error($sformatf("APB write %s: %h to %h, PSLVERR %0d, expected %0d", what, data, addr,
                         last_error, refused));
    if (rdata != 0) tb_error($sformatf("APB write %s: PRDATA %h, expected zero", what, rdata));
  endtask

  task automatic expect_rd(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] mask,
                           logic [ApbDataW-1:0] value, bit refused, string what);
    logic [ApbDataW-1:0] rdata;
    access (1'b0, addr, '0, rdata);
    if (last_error != refused)
      tb_error($sformatf("APB read %s of %h: PSLVERR %0d, expected %0d", what, addr, last_error,
                         refused));
    if (refused && rdata != 0)
      tb_error($sformatf("APB read %s of %h: refused with PRDATA %h", what, addr, rdata));
    if (!refused && (rdata & mask) != (value & mask))
      tb_error($sformatf("APB read %s of %h: %h, expected %h under mask %h", what, addr, rdata,
                         value, mask));
  endtask

endmodule
