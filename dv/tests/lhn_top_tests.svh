// top-level performance, reset and APB tests, selected by +test=<name>

localparam logic [63:0] SmokeAddr = 64'h8000_1240;

// outputs that must stay low while the slice is in reset
function automatic bit outputs_quiet();
  return !hn_mesh_snp_valid && !hn_mesh_rsp_valid && !hn_mesh_dat_valid &&
      hn_mesh_req_credit == 0 && !hn_mesh_rsp_credit && !hn_mesh_dat_credit && !hn_mem_awvalid &&
      !hn_mem_wvalid && !hn_mem_arvalid && !hn_mem_bready && !hn_mem_rready && !hn_io_awready &&
      !hn_io_wready && !hn_io_arready && !hn_io_bvalid && !hn_io_rvalid && !hn_irq;
endfunction

always @(posedge clk)
  if (!rst_n && cyc > 1 && !outputs_quiet())
    tb_error("an output is active during reset");

// no AXI request before the directory is initialized
always @(posedge clk)
  if (rst_n && u_mesh.first_credit_cycle < 0 && (hn_mem_arvalid || hn_mem_awvalid || hn_mem_wvalid))
    tb_error("AXI request before the directory initialization finished");

function automatic void expect_state(int core_index, int state, int actual, string what);
  if (actual != state)
    tb_error($sformatf("%s: core %0d in state %0d, expected %0d", what, core_index, actual, state));
endfunction

function automatic void expect_data(line_data_t actual, line_data_t expected, string what);
  if (actual !== expected) tb_error($sformatf("%s: data %h, expected %h", what, actual, expected));
endfunction

task automatic start_traffic();
  apply_reset();
  wait_credits();
  repeat (10) @(posedge clk);
endtask

function automatic void random_setup(line_t base, int unsigned lines, int unsigned rate);
  for (int c = 0; c < NumCores; c++) begin
    core_cfg[c].random_on = 1'b1;
    core_cfg[c].stream = 1'b0;
    core_cfg[c].rate_permil = rate;
    core_cfg[c].write_pct = 33;
    core_cfg[c].evict_permil = 4;
    core_cfg[c].capacity = 8;
    core_cfg[c].max_outstanding = MaxOutstanding;
    core_cfg[c].base = base;
    core_cfg[c].lines = lines;
  end
endfunction

function automatic void stress_setup();
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 12;
  mesh_cfg.credit_bp_pct = 10;
  mesh_cfg.out_credits = 8;
  u_mem.latency_min = 60;
  u_mem.latency_max = 180;
  u_mem.ready_bp_pct = 10;
  u_mem.valid_bp_pct = 10;
endfunction

// the example sequence of the specification, with data and states checked
task automatic test_smoke();
  line_t line;
  line_data_t stored;
  line = line_of(SmokeAddr[PaW-1:0]);
  start_traffic();

  core[12].rd_shared(SmokeAddr);
  expect_state(12, ST_E, core[12].state_of(SmokeAddr), "read miss");
  expect_data(core[12].data_of(SmokeAddr), init_line(line), "read miss");

  core[40].rd_unique(SmokeAddr);
  expect_state(12, ST_I, core[12].state_of(SmokeAddr), "unique from an owner");
  expect_state(40, ST_E, core[40].state_of(SmokeAddr), "unique from an owner");
  expect_data(core[40].data_of(SmokeAddr), init_line(line), "unique from an owner");

  core[40].store(SmokeAddr);
  stored = core[40].data_of(SmokeAddr);
  expect_state(40, ST_M, core[40].state_of(SmokeAddr), "store");

  core[12].rd_shared(SmokeAddr);
  expect_state(40, ST_O, core[40].state_of(SmokeAddr), "shared from a dirty owner");
  expect_state(12, ST_S, core[12].state_of(SmokeAddr), "shared from a dirty owner");
  expect_data(core[12].data_of(SmokeAddr), stored, "shared from a dirty owner");

  core[7].rd_shared(SmokeAddr);
  expect_state(7, ST_S, core[7].state_of(SmokeAddr), "second sharer");
  expect_data(core[7].data_of(SmokeAddr), stored, "second sharer");

  core[12].rd_unique(SmokeAddr);
  expect_state(12, ST_M, core[12].state_of(SmokeAddr), "upgrade of a sharer");
  expect_state(40, ST_I, core[40].state_of(SmokeAddr), "upgrade of a sharer");
  expect_state(7, ST_I, core[7].state_of(SmokeAddr), "upgrade of a sharer");
  expect_data(core[12].data_of(SmokeAddr), stored, "upgrade of a sharer");

  core[12].evict(SmokeAddr);
  wait_quiet();
  expect_data(u_mem.read_line(line), stored, "memory after the write-back");

  core[5].rd_shared(SmokeAddr);
  expect_state(5, ST_E, core[5].state_of(SmokeAddr), "read after the write-back");
  expect_data(core[5].data_of(SmokeAddr), stored, "read after the write-back");
  core[5].evict(SmokeAddr);
  finish_test();
endtask

// pointer-mode traffic with the workload mix, random delays and backpressure
task automatic test_random();
  int unsigned cycles;
  int unsigned rate;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("rate=%d", rate)) rate = 6;
  stress_setup();
  u_wait.arm(mesh_cfg.delay_max, u_mem.latency_max);

  // +wait_rule_only holds requests to the wait rule of a line in place of the 2,000-cycle
  // bound, because the same traffic overloads the reduced slice
  if ($test$plusargs("wait_rule_only")) lhn_tb_core_pkg::core_model::wait_unchecked = 1'b1;
  start_traffic();
  evict_quota_option();
  random_setup(line_t'(42'h2_0000), 512, rate);
  repeat (cycles) @(posedge clk);
  $display("random: %0d requests issued, %0d retried", sum(core_issued), sum(core_retries));
  stop_random();
  wait_quiet(40000);
  u_wait.report();
  lhn_tb_core_pkg::core_model::wait_unchecked = 1'b0;
  finish_test(40000);
endtask

// +evict_quota_reserve sets the eviction quota to its reserve before the traffic starts and
// leaves it there
task automatic evict_quota_option();
  if (!$test$plusargs("evict_quota_reserve")) return;
  write_reg(TRK_QUOTA, {22'd0, EVICT_CLASS, 8'(ReserveEvict)}, "eviction quota at its reserve");
  apb.expect_rd(TRK_QUOTA_STS, 32'hFF_0000, 32'(ReserveEvict) << 16, 1'b0,
                "eviction quota at its reserve");
  $display("[%0d] eviction quota at its reserve of %0d", cyc, ReserveEvict);
endtask

function automatic int sum(int values[NumCores]);
  int total;
  total = 0;
  foreach (values[i]) total += values[i];
  return total;
endfunction

// request accepted to first snoop or ARVALID on an idle slice
task automatic arm_latency();
  wait_quiet();
  repeat (20) @(posedge clk);
  lat_req_cycle = -1;
  lat_out_cycle = -1;
endtask

task automatic test_idle_latency();
  longint miss;
  longint snoop;
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 1;
  start_traffic();

  arm_latency();
  core[1].rd_shared(SmokeAddr);
  miss = lat_out_cycle < 0 ? -1 : lat_out_cycle - lat_req_cycle;
  $display("idle latency: %0d cycles (read miss)", miss);

  arm_latency();
  core[2].rd_shared(SmokeAddr);
  snoop = lat_out_cycle < 0 ? -1 : lat_out_cycle - lat_req_cycle;
  $display("idle latency: %0d cycles (snoop)", snoop);

  if (miss < 0 || snoop < 0) tb_error("no snoop or ARVALID seen after a request");
  if (miss > 8) tb_error($sformatf("read miss idle latency %0d over 8", miss));
  if (snoop > 8) tb_error($sformatf("snoop idle latency %0d over 8", snoop));
  core[1].evict(SmokeAddr);
  core[2].evict(SmokeAddr);
  finish_test();
endtask

// read misses from every core to its own lines, more requests than trackers
task automatic test_read_bw();
  int unsigned warmup;
  int unsigned window;
  int unsigned outstanding;
  int unsigned start_beats;
  int unsigned beats;
  real lines_per_cycle;
  if (!$value$plusargs("warmup=%d", warmup)) warmup = 3000;
  if (!$value$plusargs("window=%d", window)) window = 5000;
  if (!$value$plusargs("outstanding=%d", outstanding)) outstanding = 2;
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 3;
  mesh_cfg.credit_bp_pct = 0;
  mesh_cfg.out_credits = 32;
  u_mem.latency_min = 120;
  u_mem.latency_max = 120;
  start_traffic();
  for (int c = 0; c < NumCores; c++) begin
    core_cfg[c].random_on = 1'b1;
    core_cfg[c].stream = 1'b1;
    core_cfg[c].rate_permil = 1000;
    core_cfg[c].evict_permil = 0;
    core_cfg[c].capacity = 2;
    core_cfg[c].max_outstanding = outstanding;
    core_cfg[c].base = line_t'(42'h10_0000);
    core_cfg[c].lines = 4096;
  end
  repeat (warmup) @(posedge clk);
  start_beats   = u_mesh.dat_out_beats;
  latency_sum   = 0;
  latency_count = 0;
  repeat (window) @(posedge clk);
  beats = u_mesh.dat_out_beats - start_beats;
  lines_per_cycle = real'(beats) / 2.0 / real'(window);
  $display("read bandwidth: %0.3f lines/cycle (%0d beats in %0d cycles, %0d retries, %0d per core)",
           lines_per_cycle, beats, window, sum(core_retries), outstanding);
  $display("average request latency: %0d cycles over %0d requests",
           latency_count == 0 ? 0 : latency_sum / latency_count, latency_count);
  if (lines_per_cycle < 0.45)
    tb_error($sformatf("read bandwidth %0.3f below 0.45 lines/cycle", lines_per_cycle));
  finish_test(40000);
endtask

// reset in mid-traffic, then an access on every input in the first cycle after reset
task automatic test_reset();
  bit io_ok;
  bit io_rd_ok;
  logic [ApbDataW-1:0] rdata;
  longint credit_wait;
  stress_setup();
  start_traffic();
  random_setup(line_t'(42'h3_0000), 256, 6);
  repeat (3000) @(posedge clk);
  if (busy_cores() == 0) tb_error("no traffic in flight at the reset");

  stop_random();
  apply_reset(4);
  io.timeout = 3000;
  fork
    core[3].rd_shared(64'h9000_0040);
    begin
      apb.rd(12'h008, rdata);
      if (apb.last_error || apb.last_wait > 3 || rdata != 32'hFFFF_FFFF)
        tb_error($sformatf("APB read of DOMAIN_MASK_LO in the first cycle after reset: pslverr %0d, %0d wait cycles, data %h",
                           apb.last_error, apb.last_wait, rdata));
    end
    begin
      int wr_handle;
      int rd_handle;
      wr_handle = io.axi_wr_start(.id(1), .addr(64'h9000_0080), .len(1));
      rd_handle = io.axi_rd_start(.id(2), .addr(64'h9000_00c0), .len(1));
      repeat (io.timeout) @(posedge clk);
      io_ok = io.done(wr_handle);
      io_rd_ok = io.done(rd_handle);
      io.abandon();
    end
  join
  if (!io_ok || !io_rd_ok) tb_error("I/O transfer started in the first cycle after reset did not complete");
  credit_wait = u_mesh.first_credit_cycle - u_mesh.reset_end_cycle;
  $display("first request credit %0d cycles after reset", credit_wait);
  if (credit_wait < 256) tb_error("request credit returned before directory initialization");
  expect_state(3, ST_E, core[3].state_of(64'h9000_0040), "first request after reset");
  expect_data(core[3].data_of(64'h9000_0040), u_mem.read_line(line_of(48'h9000_0040)),
              "first request after reset");
  core[3].evict(64'h9000_0040);

  // a fresh address range, because lines dirty at the reset were lost
  random_setup(line_t'(42'h4_0000), 256, 6);
  repeat (3000) @(posedge clk);
  finish_test(40000);
endtask

// every access completes in its first access cycle, and an address outside the map is refused
// with zero read data; writes go only to unmapped offsets, so that no setting changes
task automatic test_apb();
  logic [ApbDataW-1:0] rdata;
  logic [ApbAddrW-1:0] addr;
  bit mapped;
  int bad;
  apply_reset();
  bad = 0;
  for (int n = 0; n < 64; n++) begin
    if (n == 16) wait_credits();
    addr = ApbAddrW'(rand_range(1023) * 4);
    if (n % 8 == 7) addr = addr + ApbAddrW'(rand_range(3, 1));
    mapped = (addr[1:0] == 0) && ((addr <= 12'h014) || (addr >= 12'h020 && addr <= 12'h028) ||
                                  (addr >= 12'h030 && addr <= 12'h044));
    if (n[0] && !mapped) apb.wr(addr, rand_word());
    else apb.rd(addr, rdata);
    // the first access starts in the first cycle after reset, while the reset synchronizer
    // still holds the slice, so it may take the two synchronizer cycles longer
    if (apb.last_error == mapped || apb.last_wait > (n == 0 ? 3 : 1) ||
        (!mapped && !(n[0]) && rdata != 0)) begin
      bad++;
      tb_error($sformatf(
               "APB %s of %h: pslverr %0d, %0d wait cycles, prdata %h",
               n[0] && !mapped ? "write" : "read",
               addr,
               apb.last_error,
               apb.last_wait,
               rdata
               ));
    end
  end
  $display("apb: %0d accesses, %0d with a wrong outcome", apb.accesses, bad);
  finish_test();
endtask

// each test runs in a fork branch of its own, which Verilator builds as a separate C++
// function, so that the tests are not all inlined into one function that compiles for minutes
task automatic run_top_test();
  case (test_name)
    "smoke": begin
      claim_test();
      max_cycles = 20000;
      fork test_smoke(); join
    end
    "random": begin
      claim_test();
      max_cycles = 100000;
      fork test_random(); join
    end
    "idle_latency": begin
      claim_test();
      max_cycles = 20000;
      fork test_idle_latency(); join
    end
    "read_bw": begin
      claim_test();
      max_cycles = 60000;
      fork test_read_bw(); join
    end
    "reset": begin
      claim_test();
      max_cycles = 60000;
      fork test_reset(); join
    end
    "apb": begin
      claim_test();
      max_cycles = 20000;
      fork test_apb(); join
    end
    default: begin
      run_counted_test();
      run_mix_test();
      run_hot_set_test();
      run_walk_test();
    end
  endcase
endtask

`include "tests/lhn_counted_tests.svh"
`include "tests/lhn_mix_tests.svh"
`include "tests/lhn_hot_set_tests.svh"
