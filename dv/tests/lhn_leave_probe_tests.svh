// domain leaves against queued snoops and unused grants, selected by +test=<name>

localparam logic [63:0] ProbeBase = 64'h8003_0000;
localparam int ProbeLeaver = 37;
localparam int ProbeSnoopCredits = 4;

function automatic logic [63:0] probe_addr(int index);
  return ProbeBase + 64'(index) * 64'h400;
endfunction

function automatic line_t probe_line(int index);
  return line_of(probe_addr(index)[PaW-1:0]);
endfunction

function automatic bit mask_bit_set(logic [ApbDataW-1:0] mask_hi, int c);
  return mask_hi[c-32];
endfunction

task automatic wait_flits(chan_e chan, int op, int unsigned count, int limit, string what);
  int n;
  n = 0;
  while (flits_seen(chan, op) < count && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (flits_seen(chan, op) < count)
    tb_error($sformatf("%s: %0d of %0d flits seen after %0d cycles", what, flits_seen(chan, op),
                       count, limit));
endtask

// The mesh gets only four snoop credits, and SnpCopy flits of five I/O reads are held at their
// owners, so the slice is left with a snoop that it cannot send. The leaving core gets its line from a read that
// is still in a completion entry when the leave is written, so the leave scan finds the line
// named by the core and its SnpToHome can only wait inside the slice.
task automatic test_leave_snoop_queued();
  logic [63:0] line_x;
  logic [ApbDataW-1:0] data;
  int reads[$];
  int unsigned home_snoops;
  int unsigned reads_sent;
  int unsigned copies;
  int n;
  bit done_seen;
  line_x = probe_addr(0);
  mesh_cfg.out_credits = ProbeSnoopCredits;
  begin_directed(400000);
  io.timeout = 100000;
  flush_core(ProbeLeaver);
  for (int i = 0; i <= ProbeSnoopCredits; i++) core_steps::store(10 + i, probe_addr(1 + i));
  wait_quiet();

  // the leaving core's read stays in a completion entry while its data is held
  reads_sent = flits_seen(CH_DATO, int'(DAT_READ));
  hold(CH_DATO, int'(DAT_READ), ProbeLeaver);
  core_steps::rd_shared_nb(ProbeLeaver, line_x);
  wait_flits(CH_DATO, int'(DAT_READ), reads_sent + 2, 2000, "read data of the leaving core");

  // one more SnpCopy than the mesh has credits, each held at its owner, so that the slice is
  // left with snoops it cannot send
  for (int i = 0; i <= ProbeSnoopCredits; i++) hold(CH_SNP, -1, 10 + i);
  for (int i = 0; i <= ProbeSnoopCredits; i++)
    reads.push_back(io.axi_rd_start(.id(i), .addr(probe_addr(1 + i)), .len(1)));
  wait_flits(CH_SNP, int'(SNP_COPY), 1, 2000, "first held SnpCopy");
  copies = 0;
  n = 0;
  while (n < 300) begin
    @(posedge clk);
    n = flits_seen(CH_SNP, int'(SNP_COPY)) == copies ? n + 1 : 0;
    copies = flits_seen(CH_SNP, int'(SNP_COPY));
  end
  $display("leave probe: %0d of %0d SnpCopy flits sent with %0d snoop credits", copies,
           ProbeSnoopCredits + 1, ProbeSnoopCredits);
  if (copies > ProbeSnoopCredits) tb_error("more SnpCopy flits sent than the mesh gave credits");
  if (copies == ProbeSnoopCredits + 1) tb_error("no SnpCopy left inside the slice");
  home_snoops = flits_seen(CH_SNP, int'(SNP_TO_HOME));

  write_reg(DOMAIN_CTL, {24'd0, OP_LEAVE, 6'(ProbeLeaver)}, "leave with a read in a completion entry");
  repeat (20) @(posedge clk);
  release_hold(CH_DATO, int'(DAT_READ), ProbeLeaver);
  core_steps::wait_line(ProbeLeaver, line_x);
  expect_state(ProbeLeaver, ST_E, core[ProbeLeaver].state_of(line_x), "read of the leaving core");

  // The scan passes every set long before the polls end. A slice that keeps a credit back for
  // the scan's snoops may finish the leave, but only after that snoop has been answered;
  // otherwise the snoop must still be inside the slice, with the mask bit set.
  apb.poll_bits(DOMAIN_STS, 32'h1, 32'h1, 12000, done_seen);
  read_reg(DOMAIN_MASK_HI, data);
  $display("leave probe: DOMAIN_STS done %0d, mask %h, %0d SnpToHome sent, line at the core in state %0d",
           done_seen, data, flits_seen(CH_SNP, int'(SNP_TO_HOME)) - home_snoops,
           core_h[ProbeLeaver].state_now(line_of(line_x[PaW-1:0])));
  if (done_seen) begin
    core_h[ProbeLeaver].no_snoop = 1'b1;
    if (flits_seen(CH_SNP, int'(SNP_TO_HOME)) == home_snoops ||
        core_h[ProbeLeaver].state_now(line_of(line_x[PaW-1:0])) != ST_I)
      tb_error("leave DONE while a named snoop to the core was unsent or unanswered");
    if (mask_bit_set(data, ProbeLeaver)) tb_error("mask bit still set after DONE");
  end else begin
    if (flits_seen(CH_SNP, int'(SNP_TO_HOME)) != home_snoops)
      tb_error("the scan's SnpToHome was sent and answered, but the leave did not finish");
    if (!mask_bit_set(data, ProbeLeaver))
      tb_error("mask bit cleared while a named snoop to the core was still inside the slice");
  end

  // credits back, the scan's snoop reaches the core and the leave finishes
  for (int i = 0; i <= ProbeSnoopCredits; i++) release_hold(CH_SNP, -1, 10 + i);
  if (!done_seen) wait_done(DOMAIN_STS, PollLong, "leave after the snoop credits return");
  core_h[ProbeLeaver].no_snoop = 1'b1;
  core_h[ProbeLeaver].refuse_ok = 1'b1;
  if (flits_seen(CH_SNP, int'(SNP_TO_HOME)) != home_snoops + 1)
    tb_error($sformatf("%0d SnpToHome flits for the leaving core's line, expected one",
                       flits_seen(CH_SNP, int'(SNP_TO_HOME)) - home_snoops));
  expect_state(ProbeLeaver, ST_I, core[ProbeLeaver].state_of(line_x), "leaving core after DONE");
  read_reg(DOMAIN_MASK_HI, data);
  if (mask_bit_set(data, ProbeLeaver)) tb_error("mask bit still set after DONE");
  foreach (reads[i]) begin
    io.wait_done(reads[i]);
    expect_io_read(reads[i], probe_line(1 + i),
                   core_h[10 + i].cache[probe_line(1 + i)].data, "SnpCopy read");
  end
  if (dir_peek(line_of(line_x[PaW-1:0])).found)
    tb_error($sformatf("entry of the leaving core's line left: %s", dir_show(line_of(line_x[PaW-1:0]))));
  expect_refused(ProbeLeaver, probe_addr(8));
  finish_test();
endtask

// a core forgets retried requests, as a stopped core may, and ignores the grants that follow
function automatic void abandon_retried(int c);
  foreach (core_h[c].retry_q[i]) begin
    core_h[c].pend.delete(core_h[c].txn_line[core_h[c].retry_q[i]]);
    core_h[c].txn_used[core_h[c].retry_q[i]] = 1'b0;
  end
  core_h[c].retry_q.delete();
endfunction

// core trackers held at the reserve by reads whose forwards wait at the owner, core 10
task automatic probe_fill_trackers(int first_line, string what);
  int unsigned forwards;
  forwards = flits_seen(CH_SNP, int'(SNP_FWD_SHARED));
  hold(CH_SNP, int'(SNP_FWD_SHARED), 10);
  for (int c = 0; c < int'(ReserveCore); c++) core_steps::rd_shared_nb(c, probe_addr(first_line + c));
  wait_flits(CH_SNP, int'(SNP_FWD_SHARED), forwards + int'(ReserveCore), 2000, what);
endtask

// Sixteen requests of four cores are retried and get grants, which the cores never use; the
// four cores then leave. Afterwards sixteen other cores are retried in the same way, and must
// get as many grants as the four cores did.
task automatic test_leave_grant_unused();
  int unsigned grants;
  int unsigned retries;
  int unsigned last;
  int unsigned first_grants;
  int leavers[$];
  int unused;
  int n;
  bit seen;
  leavers = '{37, 38, 39, 40};
  last = 0;
  begin_directed(600000);
  for (int i = 0; i < 2 * int'(ReserveCore); i++) core_steps::store(10, probe_addr(16 + i));
  write_reg(TRK_QUOTA, {22'd0, CORE_CLASS, 8'(ReserveCore)}, "core quota at its reserve");

  probe_fill_trackers(16, "forwards that fill the core quota");
  grants = flits_seen(CH_RSPO, int'(RSPO_CREDIT_GRANT));
  retries = flits_seen(CH_RSPO, int'(RSPO_RETRY));
  foreach (leavers[k]) hold(CH_RSPO, int'(RSPO_CREDIT_GRANT), leavers[k]);
  foreach (leavers[k])
  for (int i = 0; i < int'(MaxOutstanding); i++)
    core_steps::rd_shared_nb(leavers[k], probe_addr(64 + 4 * k + i));

  // the home may keep a request at its queue head instead of retrying it, so the test waits
  // until no more retries or grants come
  n = 0;
  while (n < 200) begin
    @(posedge clk);
    n = flits_seen(CH_RSPO, int'(RSPO_RETRY)) + flits_seen(CH_RSPO, int'(RSPO_CREDIT_GRANT)) ==
        last ? n + 1 : 0;
    last = flits_seen(CH_RSPO, int'(RSPO_RETRY)) + flits_seen(CH_RSPO, int'(RSPO_CREDIT_GRANT));
  end
  retries = flits_seen(CH_RSPO, int'(RSPO_RETRY)) - retries;
  grants = flits_seen(CH_RSPO, int'(RSPO_CREDIT_GRANT)) - grants;
  $display("leave probe: %0d retries and %0d grants to the four cores for %0d requests", retries,
           grants, 4 * MaxOutstanding);
  if (grants == 0) tb_error("no grant to the leaving cores, so the probe has nothing to leave behind");

  // the cores drop their retried requests, take the grants and never resend
  foreach (leavers[k]) abandon_retried(leavers[k]);
  foreach (leavers[k]) release_hold(CH_RSPO, int'(RSPO_CREDIT_GRANT), leavers[k]);
  repeat (100) @(posedge clk);
  unused = 0;
  foreach (leavers[k]) begin
    unused += core_h[leavers[k]].grant_credits;
    core_h[leavers[k]].grant_credits = 0;
  end
  if (unused != int'(grants)) tb_error($sformatf("%0d grants taken by the cores, %0d sent", unused, grants));
  release_hold(CH_SNP, int'(SNP_FWD_SHARED), 10);
  for (int c = 0; c < int'(ReserveCore); c++) core_steps::wait_line(c, probe_addr(16 + c));

  // a leave whose core holds unused grants must still finish
  foreach (leavers[k]) begin
    flush_core(leavers[k]);
    write_reg(DOMAIN_CTL, {24'd0, OP_LEAVE, 6'(leavers[k])}, "leave of a core with unused grants");
    apb.poll_bits(DOMAIN_STS, 32'h3, 32'h1, 20000, seen);
    if (!seen) begin
      fail_test($sformatf("leave of core %0d, which holds unused grants, not done in 40,000 cycles",
                          leavers[k]));
      return;
    end
    core_h[leavers[k]].no_snoop = 1'b1;
    core_h[leavers[k]].refuse_ok = 1'b1;
  end

  // the other cores get as many grants as the leaving cores did under the same load
  probe_fill_trackers(24, "forwards that fill the core quota again");
  first_grants = grants;
  grants = flits_seen(CH_RSPO, int'(RSPO_CREDIT_GRANT));
  for (int c = 16; c < 32; c++) core_steps::rd_shared_nb(c, probe_addr(128 + c));
  n = 0;
  while (n < 200) begin
    @(posedge clk);
    n = flits_seen(CH_RSPO, int'(RSPO_CREDIT_GRANT)) == last ? n + 1 : 0;
    last = flits_seen(CH_RSPO, int'(RSPO_CREDIT_GRANT));
  end
  grants = flits_seen(CH_RSPO, int'(RSPO_CREDIT_GRANT)) - grants;
  $display("leave probe: %0d grants to 16 retried cores after the leaves, %0d before them", grants,
           first_grants);
  if (grants < first_grants)
    tb_error($sformatf("%0d grants with the trackers full after the leaves, %0d before them", grants,
                       first_grants));
  release_hold(CH_SNP, int'(SNP_FWD_SHARED), 10);
  for (int c = 16; c < 32; c++) core_steps::wait_line(c, probe_addr(128 + c));
  write_reg(TRK_QUOTA, {22'd0, CORE_CLASS, 8'(QuotaCoreDefault)}, "core quota restored");
  foreach (leavers[k]) expect_refused(leavers[k], probe_addr(200 + k));
  finish_test();
endtask

task automatic run_leave_probe_test();
  case (test_name)
    "leave_snoop_queued": fork test_leave_snoop_queued(); join
    "leave_grant_unused": fork test_leave_grant_unused(); join
    default: ;
  endcase
endtask

initial begin
  @(posedge clk);
  run_leave_probe_test();
end
