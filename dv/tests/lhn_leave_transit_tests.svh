// domain leaves written while the leaving core's last request is between the port and a tracker,
// selected by +test=<name>

localparam logic [63:0] TransitBase = 64'h4000_0000;
localparam logic [63:0] TransitStep = 64'h20_0000;
localparam int TransitLeaver = 44;
localparam int TransitFirstCore = 45;
localparam int TransitHolder = 10;

// Offsets of the leave's write edge from the request's arrival edge. The request is allocated a
// tracker one edge after its arrival, so 0 and below find it on the mesh or at the port and 1 and
// above find it at issue, in D1 to D6 or active.
localparam int TransitOffsets[15] = '{-3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 14, 30};

int     transit_core = -1;
longint transit_arrival_edge = -1;
longint transit_resend_edge = -1;
longint transit_write_edge = -1;

// every line of the test maps to directory set 0, the first that a leave scan visits
function automatic logic [63:0] transit_addr(int index);
  return TransitBase + 64'(index) * TransitStep;
endfunction

always @(posedge clk)
  if (rst_n && transit_core >= 0) begin
    if (mesh_hn_req_valid && int'(mesh_hn_req_flit.src) == transit_core &&
        mesh_hn_req_flit.op == REQ_READ_SHARED) begin
      if (transit_arrival_edge < 0) transit_arrival_edge = cyc;
      if (mesh_hn_req_flit.granted && transit_resend_edge < 0) transit_resend_edge = cyc;
    end
    if (apb_hn_psel && apb_hn_penable && hn_apb_pready && apb_hn_pwrite &&
        apb_hn_paddr == DOMAIN_CTL && transit_write_edge < 0)
      transit_write_edge = cyc;
  end

function automatic void transit_arm(int c);
  transit_core = c;
  transit_arrival_edge = -1;
  transit_resend_edge = -1;
  transit_write_edge = -1;
endfunction

// A ReadShared of core c is held on the mesh and released so that it arrives at the port the
// given number of edges before the leave of c is accepted. Both are driven from a falling edge,
// so the write ends its access cycle on the second rising edge and the request arrives on the
// second rising edge after its release.
task automatic transit_leave(int c, int offset, int index);
  logic [63:0] addr;
  line_t line;
  dir_peek_t peek;
  int unsigned refused_before;
  bit served;
  addr = transit_addr(index);
  line = line_of(addr[PaW-1:0]);
  refused_before = core_h[c].refused;
  core_h[c].refuse_ok = 1'b1;
  transit_arm(c);

  hold(CH_REQ, -1, c);
  core_steps::rd_shared_nb(c, addr);
  repeat (8) @(posedge clk);
  @(negedge clk);
  fork
    begin
      repeat (offset > 0 ? 0 : -offset) @(negedge clk);
      release_hold(CH_REQ, -1, c);
    end
    begin
      repeat (offset > 0 ? offset : 0) @(negedge clk);
      write_reg(DOMAIN_CTL, {24'd0, OP_LEAVE, 6'(c)}, "leave with a request in transit");
    end
  join
  wait_done(DOMAIN_STS, PollLong, "leave with a request in transit");
  core_steps::wait_line(c, addr);
  core_h[c].no_snoop = 1'b1;

  // outcome as the refusal rules give it: a request allocated before the refusal is served
  served = (transit_write_edge - transit_arrival_edge) >= 1;
  $display("leave transit: core %0d, write %0d edges after the arrival, %0d refused", c,
           transit_write_edge - transit_arrival_edge, core_h[c].refused - refused_before);
  if (transit_write_edge - transit_arrival_edge != longint'(offset))
    tb_error($sformatf("core %0d: write %0d edges after the arrival, %0d intended", c,
                       transit_write_edge - transit_arrival_edge, offset));
  if (served && core_h[c].refused != refused_before)
    tb_error($sformatf("core %0d: request allocated before the refusal answered RSPO_ERROR", c));
  if (!served && core_h[c].refused != refused_before + 1)
    tb_error($sformatf("core %0d: request at the head after the refusal not answered RSPO_ERROR",
                       c));

  // the leave finished only after the scan could see the line, so nothing names the core
  if (state_at(c, addr) != ST_I)
    tb_error($sformatf("core %0d holds line %h after its leave", c, line));
  peek = dir_peek(line);
  if (peek.found) tb_error($sformatf("core %0d left: %s", c, dir_show(line)));
  transit_core = -1;
endtask

// The leaving core's resend waits in the granted-request buffer, because reads whose forwards
// are held at their owner keep the core quota full, when the leave is written.
task automatic transit_leave_buffered(int c, int index);
  logic [63:0] addr;
  int unsigned refused_before;
  int n;
  addr = transit_addr(index);
  refused_before = core_h[c].refused;
  core_h[c].refuse_ok = 1'b1;
  for (int i = 0; i < int'(ReserveCore); i++)
    core_steps::store(TransitHolder, transit_addr(index + 1 + i));
  write_reg(TRK_QUOTA, {22'd0, CORE_CLASS, 8'(ReserveCore)}, "core quota at its reserve");
  hold(CH_SNP, int'(SNP_FWD_SHARED), TransitHolder);
  for (int i = 0; i < int'(ReserveCore); i++)
    core_steps::rd_shared_nb(i, transit_addr(index + 1 + i));
  wait_flits(CH_SNP, int'(SNP_FWD_SHARED), flits_seen(CH_SNP, int'(SNP_FWD_SHARED)) +
             int'(ReserveCore), 2000, "forwards that fill the core quota");
  repeat (20) @(posedge clk);

  transit_arm(c);
  core_steps::rd_shared_nb(c, addr);
  n = 0;
  while (transit_resend_edge < 0 && n < 2000) begin
    @(posedge clk);
    n++;
  end
  if (transit_resend_edge < 0) begin
    fail_test($sformatf("core %0d: no granted resend with the core quota full", c));
    return;
  end
  repeat (10) @(posedge clk);
  write_reg(DOMAIN_CTL, {24'd0, OP_LEAVE, 6'(c)}, "leave with a resend in the buffer");

  // the held forwards go once the resend has been answered, so that the reads they hold stay
  // within the core models' limit on a request's wait
  n = 0;
  while (core_h[c].pend.num() != 0 && n < 1000) begin
    @(posedge clk);
    n++;
  end
  $display("leave transit: core %0d, resend buffered %0d edges before the write, %0d refused", c,
           transit_write_edge - transit_resend_edge, core_h[c].refused - refused_before);
  if (core_h[c].refused != refused_before + 1)
    tb_error($sformatf("core %0d: buffered resend not answered RSPO_ERROR after the refusal", c));
  release_hold(CH_SNP, int'(SNP_FWD_SHARED), TransitHolder);
  wait_done(DOMAIN_STS, PollLong, "leave with a resend in the buffer");
  core_steps::wait_line(c, addr);
  core_h[c].no_snoop = 1'b1;
  if (state_at(c, addr) != ST_I) tb_error($sformatf("core %0d holds a line after its leave", c));

  for (int i = 0; i < int'(ReserveCore); i++)
    core_steps::wait_line(i, transit_addr(index + 1 + i));
  write_reg(TRK_QUOTA, {22'd0, CORE_CLASS, 8'(QuotaCoreDefault)}, "core quota restored");
  transit_core = -1;
endtask

// One core leaves and joins again for every offset, so that the query core stays the same and
// the sequencer samples the busy signals from the first cycle after the write.
task automatic test_leave_transit();
  begin_directed(1500000);
  leave_core(TransitLeaver);
  join_core(TransitLeaver);
  foreach (TransitOffsets[k]) begin
    transit_leave(TransitLeaver, TransitOffsets[k], k);
    join_core(TransitLeaver);
  end
  transit_leave_buffered(TransitLeaver, 64);
  finish_test();
endtask

// A new core for every offset, so that every leave changes the query core.
task automatic test_leave_transit_new();
  begin_directed(1500000);
  foreach (TransitOffsets[k]) transit_leave(TransitFirstCore + k, TransitOffsets[k], k);
  finish_test();
endtask

task automatic run_leave_transit_test();
  case (test_name)
    "leave_transit": fork test_leave_transit(); join
    "leave_transit_new": fork test_leave_transit_new(); join
    default: ;
  endcase
endtask

initial begin
  @(posedge clk);
  run_leave_transit_test();
end
