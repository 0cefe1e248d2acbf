// random traffic with the synthetic workload of the manycore coherence report (Table II,
// benchmark characteristics): 2/3 reads, 1/3 writes, four sharers on average and one write
// request in ten causing an invalidation broadcast

localparam line_t MixBase = 42'h5_0000;
localparam int MixLines = 256;
localparam int MixSetLines = 16;
localparam int MixWideEvery = 8;
localparam int MixWideFill = 10;
localparam int MixNarrowFill = 4;
localparam int MixSample = 8;

localparam real MixReadTarget = 2.0 / 3.0;
localparam real MixWriteTarget = 1.0 / 3.0;
localparam real MixSharerTarget = 4.0;
localparam real MixBcastTarget = 0.1;
localparam real MixTolerance = 0.1;

// floors of broadcasts checked against the expected-ack rule, per seed
localparam int unsigned MixCountedFloor = 500;
localparam int unsigned MixFullFloor = 25;

bit mix_on;
bit mix_measure;
int unsigned mix_rate_permil;
int unsigned mix_evict_per10k;
int mix_frozen_set = -1;
int mix_inflight_reads[MixLines];
bit mix_touch[NumCores];

// issue counts that steer the generator
int unsigned mix_loads_issued;
int unsigned mix_stores_issued;
int unsigned mix_wreq_issued;
int unsigned mix_wreq_bcast_issued;
longint mix_sharers_issued;

// what the home saw
int unsigned mix_rs_seen;
int unsigned mix_ru_seen;
longint mix_sharers_seen;
int unsigned mix_ru_bcast;
int unsigned mix_rs_bcast;
int unsigned mix_counted_seen;
int unsigned mix_full_seen;
int unsigned mix_bcast_unmatched;
int unsigned mix_unknown_marked;
bit mix_open_write[logic [CoreW+LaW-1:0]];
bit mix_open_flag[logic [CoreW+LaW-1:0]];

function automatic line_t mix_line(int index);
  return MixBase + line_t'(index);
endfunction

// two hot lines in every set of the pool, so that freezing one set leaves the rest running
function automatic bit mix_wide(int index);
  return index % MixWideEvery == 0;
endfunction

function automatic int mix_pick(bit wide);
  int index;
  if (wide) return MixWideEvery * $urandom_range(MixLines / MixWideEvery - 1);
  index = $urandom_range(MixLines - 1);
  if (mix_wide(index)) index++;
  return index;
endfunction

function automatic lhn_tb_chk_pkg::core_mask_t mix_notices(line_t line);
  return lhn_tb_chk_pkg::notices.exists(line) ? lhn_tb_chk_pkg::notices[line] : '0;
endfunction

function automatic int mix_others(line_t line, int c);
  lhn_tb_chk_pkg::core_mask_t m;
  m = lhn_tb_chk_pkg::holders(line);
  m[c] = 1'b0;
  return $countones(m);
endfunction

// requests and broadcasts as they cross the port
always @(negedge clk) begin
  logic [CoreW+LaW-1:0] key;
  line_t line;
  if (rst_n && mix_measure) begin
    if (mesh_hn_req_valid && !mesh_hn_req_flit.granted &&
        (mesh_hn_req_flit.op == REQ_READ_SHARED || mesh_hn_req_flit.op == REQ_READ_UNIQUE)) begin
      line = line_of(mesh_hn_req_flit.addr);
      key = {mesh_hn_req_flit.src, line};
      mix_open_write[key] = mesh_hn_req_flit.op == REQ_READ_UNIQUE;
      mix_open_flag[key] = 1'b0;
      if (mesh_hn_req_flit.op == REQ_READ_UNIQUE) begin
        mix_ru_seen++;
        mix_sharers_seen += longint'(mix_others(line, int'(mesh_hn_req_flit.src)));
      end else begin
        mix_rs_seen++;
      end
    end
    if (hn_mesh_snp_valid &&
        (hn_mesh_snp_flit.op == SNP_BCAST_COUNTED || hn_mesh_snp_flit.op == SNP_BCAST_FULL)) begin
      if (hn_mesh_snp_flit.op == SNP_BCAST_COUNTED) mix_counted_seen++;
      else mix_full_seen++;
      key = {hn_mesh_snp_flit.req_core, hn_mesh_snp_flit.line};
      if (mix_open_write.exists(key) && !mix_open_flag[key]) begin
        mix_open_flag[key] = 1'b1;
        if (mix_open_write[key]) mix_ru_bcast++;
        else mix_rs_bcast++;
      end else begin
        mix_bcast_unmatched++;
      end
    end
  end
end

for (genvar g = 0; g < NumCores; g++) begin : g_mix
  line_t out_line[$];
  bit    out_read[$];

  function automatic void retire();
    for (int i = out_line.size() - 1; i >= 0; i--) begin
      if (!core[g].model.pend.exists(out_line[i])) begin
        if (out_read[i]) mix_inflight_reads[int'(out_line[i] - MixBase)]--;
        out_line.delete(i);
        out_read.delete(i);
      end
    end
  endfunction

  function automatic bit usable(int index);
    line_t line;
    line = mix_line(index);
    return index / MixSetLines != mix_frozen_set && core[g].model.can_issue(line) &&
        core[g].model.pend.num() < int'(MaxOutstanding);
  endfunction

  function automatic bit read_miss();
    int index;
    int count;
    line_t line;
    for (int s = 0; s < MixSample; s++) begin
      index = $urandom_range(MixLines - 1);
      line  = mix_line(index);
      if (!usable(index) || core[g].model.state_now(line) != ST_I) continue;
      count = $countones(lhn_tb_chk_pkg::holders(line) | mix_notices(line)) +
          mix_inflight_reads[index];
      if (count >= (mix_wide(index) ? MixWideFill : MixNarrowFill)) continue;
      if (!core[g].model.issue(line, core[g].PEND_READ_SHARED, 1'b0)) continue;
      mix_inflight_reads[index]++;
      out_line.push_back(line);
      out_read.push_back(1'b1);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // a write request to a wide line with more than four holders, or to a narrow line whose
  // other holders keep the running mean at four
  function automatic bit write_miss(bit wide);
    int index;
    int need;
    int others;
    line_t line;
    need = wide ? MixNarrowFill : (mix_sharers_issued < 4 * longint'(mix_wreq_issued) ? 4 : 3);
    for (int s = 0; s < MixSample; s++) begin
      index = mix_pick(wide);
      line  = mix_line(index);
      if (!usable(index)) continue;
      if (core[g].model.state_now(line) == ST_E || core[g].model.state_now(line) == ST_M) continue;
      others = mix_others(line, g);
      if (wide ? $countones(lhn_tb_chk_pkg::holders(line)) <= MixNarrowFill : others < need)
        continue;
      if (!core[g].model.issue(line, core[g].PEND_READ_UNIQUE, 1'b1)) continue;
      out_line.push_back(line);
      out_read.push_back(1'b0);
      mix_wreq_issued++;
      if (wide) mix_wreq_bcast_issued++;
      mix_sharers_issued += longint'(others);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit load_hit();
    line_t line;
    for (int s = 0; s < 4 && core[g].model.held_lines.size() > 0; s++) begin
      line = core[g].model.held_lines[$urandom_range(core[g].model.held_lines.size() - 1)];
      if (core[g].model.pend.exists(line)) continue;
      lhn_tb_chk_pkg::gchk_load(g, line, core[g].model.cache[line].data);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit store_hit();
    line_t line;
    for (int s = 0; s < 4 && core[g].model.held_lines.size() > 0; s++) begin
      line = core[g].model.held_lines[$urandom_range(core[g].model.held_lines.size() - 1)];
      if (core[g].model.pend.exists(line)) continue;
      if (core[g].model.state_now(line) != ST_E && core[g].model.state_now(line) != ST_M) continue;
      core[g].model.do_store(line);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // stores are drawn a little more often while they lag their third of the references
  function automatic void reference();
    int unsigned total;
    int store_permil;
    bit done;
    total = mix_loads_issued + mix_stores_issued;
    store_permil = 333 + 2 * (333 - (total == 0 ? 333 : int'(1000 * mix_stores_issued / total)));
    if (store_permil < 100) store_permil = 100;
    if (store_permil > 600) store_permil = 600;
    if ($urandom_range(999) < store_permil) begin
      done = 1'b0;
      if (mix_wreq_bcast_issued * 10 < mix_wreq_issued + 1) done = write_miss(1'b1);
      if (!done) done = write_miss(1'b0);
      if (!done) done = store_hit();
      if (done) mix_stores_issued++;
    end else begin
      done = read_miss();
      if (!done) done = load_hit();
      if (done) mix_loads_issued++;
    end
  endfunction

  function automatic void random_evict();
    line_t line;
    if (core[g].model.held_lines.size() == 0 || core[g].model.evb.num() != 0) return;
    line = core[g].model.held_lines[$urandom_range(core[g].model.held_lines.size() - 1)];
    if (core[g].model.pend.exists(line)) return;
    void'(core[g].model.evict_line(line));
  endfunction

  always @(posedge clk) begin
    if (rst_n && mix_on) begin
      mix_touch[g] = 1'b0;
      if (mix_frozen_set >= 0)
        for (int i = 0; i < MixSetLines; i++)
          if (core[g].model.pend.exists(mix_line(mix_frozen_set * MixSetLines + i)) ||
              core[g].model.evb.exists(mix_line(mix_frozen_set * MixSetLines + i)))
            mix_touch[g] = 1'b1;
      retire();
      if ($urandom_range(999) < mix_rate_permil) reference();
      if (mix_evict_per10k != 0 && $urandom_range(9999) < mix_evict_per10k) random_evict();
    end
  end
end

// the set of a hot line left alone until no core works on it, then the line marked unknown
task automatic mix_mark_unknown();
  int index;
  int quiet_cycles;
  int n;
  bit touched;
  index = mix_pick(1'b1);
  mix_frozen_set = index / MixSetLines;
  quiet_cycles = 0;
  n = 0;
  while (quiet_cycles < 100 && n < 4000) begin
    @(posedge clk);
    n++;
    touched = 1'b0;
    for (int i = 0; i < MixSetLines; i++)
      if (mix_notices(mix_line(mix_frozen_set * MixSetLines + i)) != 0) touched = 1'b1;
    foreach (mix_touch[c]) if (mix_touch[c]) touched = 1'b1;
    quiet_cycles = touched ? 0 : quiet_cycles + 1;
  end
  if (quiet_cycles >= 100) begin
    mark_unknown(addr_at(mix_line(index)));
    mix_unknown_marked++;
  end
  mix_frozen_set = -1;
endtask

function automatic bit mix_within(string what, real value, real target);
  bit ok;
  ok = value >= target * (1.0 - MixTolerance) && value <= target * (1.0 + MixTolerance);
  $display("mix: %-28s %8.4f target %8.4f %s", what, value, target, ok ? "ok" : "OFF");
  if (!ok) tb_error($sformatf("mix: %s %0.4f is off its target %0.4f by more than a tenth", what,
                              value, target));
  return ok;
endfunction

task automatic test_mix();
  int unsigned cycles;
  int unsigned unknown_every;
  int unsigned loads;
  int unsigned stores;
  int unsigned counted_before;
  int unsigned full_before;
  int unsigned counted_checked;
  int unsigned full_checked;
  longint start;
  real reads;
  real writes;
  real sharers;
  real bcast;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 120000;
  if (!$value$plusargs("rate=%d", mix_rate_permil)) mix_rate_permil = 12;
  if (!$value$plusargs("unknown_every=%d", unknown_every)) unknown_every = 2000;
  mix_evict_per10k = 10;
  mix_frozen_set = -1;
  stress_setup();
  start_traffic();
  for (int c = 0; c < NumCores; c++) core_cfg[c].capacity = 24;
  loads  = lhn_tb_chk_pkg::gchk_loads;
  stores = lhn_tb_chk_pkg::gchk_stores;
  lhn_tb_chk_pkg::bcast_checks(counted_before, full_before);
  mix_measure = 1'b1;
  mix_on = 1'b1;
  start = cyc;
  while (cyc - start < longint'(cycles)) begin
    repeat (unknown_every) @(posedge clk);
    mix_mark_unknown();
  end
  mix_on = 1'b0;
  wait_quiet(40000);
  mix_measure = 1'b0;

  loads  = lhn_tb_chk_pkg::gchk_loads - loads;
  stores = lhn_tb_chk_pkg::gchk_stores - stores;
  reads = loads + stores == 0 ? 0.0 : real'(loads) / real'(loads + stores);
  writes = loads + stores == 0 ? 0.0 : real'(stores) / real'(loads + stores);
  sharers = mix_ru_seen == 0 ? 0.0 : real'(mix_sharers_seen) / real'(mix_ru_seen);
  bcast = mix_ru_seen == 0 ? 0.0 : real'(mix_ru_bcast) / real'(mix_ru_seen);
  $display("mix: %0d loads, %0d stores, %0d ReadShared, %0d ReadUnique, %0d retries", loads,
           stores, mix_rs_seen, mix_ru_seen, sum(core_retries));
  $display("mix: broadcasts %0d counted, %0d full-ack, %0d for writes, %0d for reads, %0d other",
           mix_counted_seen, mix_full_seen, mix_ru_bcast, mix_rs_bcast, mix_bcast_unmatched);
  $display("mix: %0d entries marked unknown", mix_unknown_marked);
  void'(mix_within("read fraction", reads, MixReadTarget));
  void'(mix_within("write fraction", writes, MixWriteTarget));
  void'(mix_within("mean sharers seen by writes", sharers, MixSharerTarget));
  void'(mix_within("broadcast fraction of writes", bcast, MixBcastTarget));

  lhn_tb_chk_pkg::bcast_checks(counted_checked, full_checked);
  counted_checked -= counted_before;
  full_checked -= full_before;
  $display("mix: checker confirmed expected acks of %0d counted and %0d full-ack broadcasts",
           counted_checked, full_checked);
  if (counted_checked < MixCountedFloor)
    tb_error($sformatf("mix: %0d counted broadcasts checked, floor %0d", counted_checked,
                       MixCountedFloor));
  if (full_checked < MixFullFloor)
    tb_error($sformatf("mix: %0d full-ack broadcasts checked, floor %0d", full_checked,
                       MixFullFloor));
  finish_test(40000);
endtask

task automatic run_mix_test();
  if (test_name == "mix") begin
    claim_test();
    max_cycles = 400000;
    test_mix();
  end
endtask
