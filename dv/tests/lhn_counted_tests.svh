// directed tests of counted broadcast, full-ack mode and their races, selected by +test=<name>

typedef int int_q_t[$];

localparam int Helper = 63;
localparam logic [NumCores-1:0] DomainMask = '1;

// per-core commands, so that loops and tables can address any core
typedef enum int {
  TC_READ_SHARED,
  TC_READ_UNIQUE,
  TC_READ_SHARED_NB,
  TC_READ_UNIQUE_NB,
  TC_EVICT,
  TC_EVICT_NB,
  TC_STORE,
  TC_WAIT_LINE
} tcmd_e;

bit          tcmd_go  [NumCores];
tcmd_e       tcmd_op  [NumCores];
logic [63:0] tcmd_addr[NumCores];

for (genvar g = 0; g < NumCores; g++) begin : g_tcmd
  initial begin
    forever begin
      @(posedge clk);
      if (tcmd_go[g]) begin
        case (tcmd_op[g])
          TC_READ_SHARED: core_steps::rd_shared(g, tcmd_addr[g]);
          TC_READ_UNIQUE: core_steps::rd_unique(g, tcmd_addr[g]);
          TC_READ_SHARED_NB: core_steps::rd_shared_nb(g, tcmd_addr[g]);
          TC_READ_UNIQUE_NB: core_steps::rd_unique_nb(g, tcmd_addr[g]);
          TC_EVICT: core_steps::evict(g, tcmd_addr[g]);
          TC_EVICT_NB: core_steps::evict_nb(g, tcmd_addr[g]);
          TC_STORE: core_steps::store(g, tcmd_addr[g]);
          default: core_steps::wait_line(g, tcmd_addr[g]);
        endcase
        tcmd_go[g] = 1'b0;
      end
    end
  end
end

task automatic tc_start(int c, tcmd_e op, logic [63:0] addr);
  while (tcmd_go[c]) @(posedge clk);
  tcmd_op[c]   = op;
  tcmd_addr[c] = addr;
  tcmd_go[c]   = 1'b1;
endtask

task automatic tc(int c, tcmd_e op, logic [63:0] addr);
  tc_start(c, op, addr);
  while (tcmd_go[c]) @(posedge clk);
endtask

// port log
typedef enum int {
  PE_REQ,
  PE_SNP,
  PE_ACK,
  PE_BDONE,
  PE_COMPACK,
  PE_RSPO,
  PE_DATO,
  PE_DATI
} port_ev_e;

typedef struct {
  longint              cycle;
  port_ev_e            kind;
  int                  op;
  int                  core;
  line_t               line;
  int                  txn;
  logic [HtagW-1:0]    htag;
  logic [NumCores-1:0] dest;
  int                  snp_op;
  int                  bslot;
  bit                  held;
  bit                  evict_pending;
} port_ev_t;

port_ev_t plog[$];
bit plog_on;

function automatic port_ev_t pev_new(port_ev_e kind, int op, int who);
  port_ev_t e;
  e = '{cycle: cyc, kind: kind, op: op, core: who, line: '1, txn: -1, htag: '0, dest: '0,
        snp_op: -1, bslot: -1, held: 1'b0, evict_pending: 1'b0};
  return e;
endfunction

// an ack names no line, so it takes the line of the snoop it answers
function automatic void pev_ack(rspi_flit_t rsp);
  port_ev_t e;
  e = pev_new(PE_ACK, int'(rsp.op), int'(rsp.src));
  e.htag = rsp.htag;
  e.held = rsp.held;
  e.evict_pending = rsp.evict_pending;
  for (int i = plog.size() - 1; i >= 0; i--) begin
    if (plog[i].kind == PE_SNP && plog[i].htag == rsp.htag && plog[i].dest[rsp.src]) begin
      e.line   = plog[i].line;
      e.snp_op = plog[i].op;
      break;
    end
  end
  plog.push_back(e);
endfunction

function automatic void pev_bdone(rspi_flit_t rsp);
  port_ev_t e;
  e = pev_new(PE_BDONE, int'(rsp.op), -1);
  e.bslot = int'(rsp.bslot);
  for (int i = plog.size() - 1; i >= 0; i--) begin
    if (plog[i].kind == PE_SNP && plog[i].bslot == int'(rsp.bslot) &&
        (plog[i].op == int'(SNP_BCAST_COUNTED) || plog[i].op == int'(SNP_BCAST_FULL))) begin
      e.line   = plog[i].line;
      e.snp_op = plog[i].op;
      break;
    end
  end
  plog.push_back(e);
endfunction

// read data names only the requester's transaction, so it takes the line of that request
function automatic void pev_dato(dat_flit_t dat);
  port_ev_t e;
  e = pev_new(PE_DATO, int'(dat.op), int'(dat.dst));
  e.txn  = int'(dat.txn);
  e.htag = dat.htag;
  for (int i = plog.size() - 1; i >= 0; i--) begin
    if (plog[i].kind == PE_REQ && plog[i].core == int'(dat.dst) && plog[i].txn == int'(dat.txn) &&
        (plog[i].op == int'(REQ_READ_SHARED) || plog[i].op == int'(REQ_READ_UNIQUE))) begin
      e.line = plog[i].line;
      break;
    end
  end
  plog.push_back(e);
endfunction

always @(negedge clk) begin
  port_ev_t e;
  if (rst_n && plog_on) begin
    if (mesh_hn_req_valid) begin
      e = pev_new(PE_REQ, int'(mesh_hn_req_flit.op), int'(mesh_hn_req_flit.src));
      e.line = line_of(mesh_hn_req_flit.addr);
      e.txn = int'(mesh_hn_req_flit.txn);
      e.held = mesh_hn_req_flit.granted;
      plog.push_back(e);
    end
    if (hn_mesh_snp_valid) begin
      e = pev_new(PE_SNP, int'(hn_mesh_snp_flit.op), int'(hn_mesh_snp_flit.req_core));
      e.line = hn_mesh_snp_flit.line;
      e.txn = int'(hn_mesh_snp_flit.req_txn);
      e.htag = hn_mesh_snp_flit.htag;
      e.dest = hn_mesh_snp_flit.dest;
      e.bslot = hn_mesh_snp_flit.form == DEST_BROADCAST ? int'(hn_mesh_snp_flit.bslot) : -1;
      e.held = hn_mesh_snp_flit.comp_follows;
      plog.push_back(e);
    end
    if (mesh_hn_rsp_valid) begin
      case (mesh_hn_rsp_flit.op)
        RSPI_SNP_ACK: pev_ack(mesh_hn_rsp_flit);
        RSPI_BCAST_DONE: pev_bdone(mesh_hn_rsp_flit);
        default: begin
          e = pev_new(PE_COMPACK, int'(mesh_hn_rsp_flit.op), int'(mesh_hn_rsp_flit.src));
          e.htag = mesh_hn_rsp_flit.htag;
          plog.push_back(e);
        end
      endcase
    end
    if (hn_mesh_rsp_valid) begin
      e = pev_new(PE_RSPO, int'(hn_mesh_rsp_flit.op), int'(hn_mesh_rsp_flit.dst));
      e.line = hn_mesh_rsp_flit.line;
      e.txn = int'(hn_mesh_rsp_flit.txn);
      e.htag = hn_mesh_rsp_flit.htag;
      plog.push_back(e);
    end
    if (hn_mesh_dat_valid && hn_mesh_dat_flit.beat == 1'b0) pev_dato(hn_mesh_dat_flit);
    if (mesh_hn_dat_valid && mesh_hn_dat_flit.beat == 1'b0) begin
      e = pev_new(PE_DATI, int'(mesh_hn_dat_flit.op), int'(mesh_hn_dat_flit.src));
      e.htag = mesh_hn_dat_flit.htag;
      plog.push_back(e);
    end
  end
end

// log queries, op and core -1 for any
function automatic bit pev_match(port_ev_t e, port_ev_e kind, int op, int who, line_t line);
  return e.kind == kind && (op < 0 || e.op == op) && (who < 0 || e.core == who) &&
      e.line == line;
endfunction

function automatic longint pev_first(port_ev_e kind, int op, int who, line_t line,
                                     longint after = 0);
  foreach (plog[i]) if (plog[i].cycle >= after && pev_match(plog[i], kind, op, who, line))
    return plog[i].cycle;
  return -1;
endfunction

function automatic longint pev_last(port_ev_e kind, int op, int who, line_t line,
                                    longint after = 0);
  for (int i = plog.size() - 1; i >= 0; i--)
    if (plog[i].cycle >= after && pev_match(plog[i], kind, op, who, line)) return plog[i].cycle;
  return -1;
endfunction

function automatic int pev_count(port_ev_e kind, int op, int who, line_t line,
                                 longint after = 0);
  int n;
  n = 0;
  foreach (plog[i]) if (plog[i].cycle >= after && pev_match(plog[i], kind, op, who, line)) n++;
  return n;
endfunction

// the first broadcast of a line after a cycle, for its mask
function automatic int pev_find(port_ev_e kind, int op, int who, line_t line, longint after = 0);
  foreach (plog[i]) if (plog[i].cycle >= after && pev_match(plog[i], kind, op, who, line))
    return i;
  return -1;
endfunction

// acks to one broadcast or named snoop form, from cores of a mask
function automatic int acks_from(line_t line, int snp_op, logic [NumCores-1:0] cores,
                                 longint after = 0);
  int n;
  n = 0;
  foreach (plog[i])
    if (plog[i].cycle >= after && plog[i].kind == PE_ACK && plog[i].line == line &&
        plog[i].snp_op == snp_op && cores[plog[i].core])
      n++;
  return n;
endfunction

task automatic wait_event(port_ev_e kind, int op, int who, line_t line, longint after,
                          int limit, string what, output longint at);
  int n;
  n  = 0;
  at = pev_first(kind, op, who, line, after);
  while (at < 0 && n < limit) begin
    @(posedge clk);
    n++;
    at = pev_first(kind, op, who, line, after);
  end
  if (at < 0) tb_error($sformatf("%s not seen within %0d cycles", what, limit));
endtask

task automatic wait_acks(line_t line, int snp_op, logic [NumCores-1:0] cores, longint after,
                         int limit, string what);
  int n;
  n = 0;
  while (acks_from(line, snp_op, cores, after) < $countones(cores) && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (acks_from(line, snp_op, cores, after) < $countones(cores))
    tb_error($sformatf("%s: %0d of %0d acks within %0d cycles", what,
                       acks_from(line, snp_op, cores, after), $countones(cores), limit));
endtask

// waits for a core to finish its request or notice on a line, with a limit
task automatic wait_core_line(int c, logic [63:0] addr, int limit, string what);
  int n;
  n = 0;
  tc_start(c, TC_WAIT_LINE, addr);
  while (tcmd_go[c] && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (tcmd_go[c]) begin
    tb_error($sformatf("%s: core %0d still busy on line %h after %0d cycles", what, c,
                       line_of(addr[PaW-1:0]), limit));
    while (tcmd_go[c]) @(posedge clk);
  end
endtask

// helpers
function automatic int_q_t span(int first, int count);
  int_q_t q;
  for (int i = 0; i < count; i++) q.push_back(first + i);
  return q;
endfunction

function automatic logic [NumCores-1:0] mask_of_cores(int_q_t cores);
  logic [NumCores-1:0] m;
  m = '0;
  foreach (cores[i]) m[cores[i]] = 1'b1;
  return m;
endfunction

function automatic logic [63:0] addr_at(line_t line);
  return 64'({line, 6'd0});
endfunction

// lines of one directory set differ only above bit 14
function automatic logic [63:0] set_line_addr(int unsigned set, int unsigned index);
  return addr_at(((line_t'(index) + line_t'(8)) << 15) | (line_t'(set) << 4));
endfunction

function automatic int cstate(int c, logic [63:0] addr);
  return lhn_tb_chk_pkg::cache_state(c, line_of(addr[PaW-1:0]));
endfunction

function automatic void expect_cstate(int c, logic [63:0] addr, int want, string what);
  int seen;
  seen = cstate(c, addr);
  if (seen != want)
    tb_error($sformatf("%s: core %0d line %h in state %0d, expected %0d", what, c,
                       line_of(addr[PaW-1:0]), seen, want));
endfunction

function automatic void expect_memory_latest(logic [63:0] addr, string what);
  line_t line;
  line = line_of(addr[PaW-1:0]);
  expect_data(u_mem.read_line(line), lhn_tb_chk_pkg::latest_value(line), what);
endfunction

task automatic release_acks(int_q_t cores);
  foreach (cores[i]) release_hold(CH_RSPI, int'(RSPI_SNP_ACK), cores[i]);
endtask

task automatic hold_acks(int_q_t cores);
  foreach (cores[i]) hold(CH_RSPI, int'(RSPI_SNP_ACK), cores[i]);
endtask

task automatic hold_notice(int c, bit wb);
  hold(CH_REQ, wb ? int'(REQ_WRITEBACK) : int'(REQ_EVICT), c);
endtask

task automatic release_notice(int c, bit wb);
  release_hold(CH_REQ, wb ? int'(REQ_WRITEBACK) : int'(REQ_EVICT), c);
endtask

task automatic begin_directed(longint limit);
  claim_test();
  max_cycles = limit;
  mesh_cfg.delay_min = 1;
  mesh_cfg.delay_max = 4;
  start_traffic();
  plog.delete();
  plog_on = 1'b1;
endtask

// the entry of a line marked unknown through the testbench backdoor
task automatic mark_unknown(logic [63:0] addr);
  dir_set_unknown(line_of(addr[PaW-1:0]));
endtask

// an entry marked unknown while a transaction still holds its line, as an error striking the
// stored entry would; the set must see no pipeline pass meanwhile, so the test keeps it quiet
task automatic mark_unknown_held(logic [63:0] addr);
  repeat (40) @(posedge clk);
  if (dir_write_unknown(line_of(addr[PaW-1:0]))) u_ref.model.backdoor_unknown(line_of(addr[PaW-1:0]));
endtask

// line held in S by the given cores, entry DST_S and counted from the fifth sharer
task automatic build_shared(logic [63:0] addr, int_q_t cores);
  tc(Helper, TC_READ_SHARED, addr);
  tc(cores[0], TC_READ_SHARED, addr);
  tc(Helper, TC_EVICT, addr);
  for (int i = 1; i < cores.size(); i++) tc(cores[i], TC_READ_SHARED, addr);
  foreach (cores[i]) expect_cstate(cores[i], addr, ST_S, "shared line setup");
  expect_cstate(Helper, addr, ST_I, "shared line setup");
endtask

// line dirty at an owner in O with the given sharers
task automatic build_owned(logic [63:0] addr, int owner, int_q_t sharers);
  tc(owner, TC_STORE, addr);
  foreach (sharers[i]) tc(sharers[i], TC_READ_SHARED, addr);
  expect_cstate(owner, addr, sharers.size() == 0 ? ST_M : ST_O, "owned line setup");
  foreach (sharers[i]) expect_cstate(sharers[i], addr, ST_S, "owned line setup");
endtask

// a broadcast seen at the port, with its form and mask checked
task automatic expect_broadcast(logic [63:0] addr, snp_op_e op, longint after,
                                logic [NumCores-1:0] mask, string what, output longint at);
  int index;
  wait_event(PE_SNP, int'(op), -1, line_of(addr[PaW-1:0]), after, 2000, what, at);
  index = pev_find(PE_SNP, int'(op), -1, line_of(addr[PaW-1:0]), after);
  if (index >= 0 && plog[index].dest != mask)
    tb_error($sformatf("%s: mask %h, expected %h", what, plog[index].dest, mask));
endtask

function automatic void expect_no_broadcast(logic [63:0] addr, longint after, string what);
  line_t line;
  line = line_of(addr[PaW-1:0]);
  if (pev_count(PE_SNP, int'(SNP_BCAST_COUNTED), -1, line, after) +
      pev_count(PE_SNP, int'(SNP_BCAST_FULL), -1, line, after) != 0)
    tb_error($sformatf("%s: broadcast for line %h", what, line));
endfunction

// a pointer-mode read after the entry was rebuilt: one named forward and no broadcast
task automatic expect_healed(logic [63:0] addr, int owner, int reader, string what);
  longint from;
  longint at;
  int index;
  from = cyc;
  tc(reader, TC_READ_SHARED, addr);
  expect_no_broadcast(addr, from, what);
  wait_event(PE_SNP, int'(SNP_FWD_SHARED), reader, line_of(addr[PaW-1:0]), from, 10, what, at);
  index = pev_find(PE_SNP, int'(SNP_FWD_SHARED), reader, line_of(addr[PaW-1:0]), from);
  if (index >= 0 && plog[index].dest != (64'd1 << owner))
    tb_error($sformatf("%s: forward to %h, expected core %0d", what, plog[index].dest, owner));
  expect_cstate(owner, addr, ST_O, what);
  expect_cstate(reader, addr, ST_S, what);
endtask

// an Evict crossing a counted broadcast, the notice reaching the home before, during or after
// the acks of the other sharers; upgrade and owned change the requester and the entry
task automatic test_cnt_cross(string variant);
  logic [63:0] a;
  line_t line;
  int_q_t sharers;
  int_q_t acking;
  int_q_t first_half;
  int_q_t second_half;
  int requester;
  int crossing;
  int owner;
  longint start;
  longint bcast_at;
  longint notice_at;
  longint answer_at;
  longint first_ack;
  longint last_ack;
  logic [NumCores-1:0] mask;
  begin_directed(60000);
  a = addr_at(42'h6_0100);
  line = line_of(a[PaW-1:0]);
  requester = variant == "upgrade" ? 2 : 20;
  crossing = 4;
  owner = -1;
  if (variant == "owned") begin
    owner   = 1;
    sharers = span(2, 6);
    build_owned(a, owner, sharers);
  end else begin
    sharers = span(1, 6);
    build_shared(a, sharers);
  end
  foreach (sharers[i])
    if (sharers[i] != crossing && sharers[i] != requester) acking.push_back(sharers[i]);
  foreach (acking[i]) if (i < acking.size() / 2) first_half.push_back(acking[i]);
  else second_half.push_back(acking[i]);

  hold_notice(crossing, 1'b0);
  tc(crossing, TC_EVICT_NB, a);
  hold_acks(acking);
  start = cyc;
  tc(requester, TC_READ_UNIQUE_NB, a);
  mask = DomainMask;
  if (owner >= 0) mask[owner] = 1'b0;
  expect_broadcast(a, SNP_BCAST_COUNTED, start, mask, "counted broadcast", bcast_at);
  repeat (30) @(posedge clk);

  case (variant)
    "after": begin
      release_acks(acking);
      wait_acks(line, int'(SNP_BCAST_COUNTED), mask_of_cores(acking), bcast_at, 2000,
                "acks ahead of the notice");
      repeat (40) @(posedge clk);
      if (pev_count(PE_DATO, -1, requester, line, bcast_at) +
          pev_count(PE_RSPO, int'(RSPO_COMP), requester, line, bcast_at) +
          pev_count(PE_RSPO, int'(RSPO_GRANT), requester, line, bcast_at) != 0)
        tb_error("requester answered before the crossing notice arrived");
      release_notice(crossing, 1'b0);
      wait_event(PE_RSPO, int'(RSPO_EVICT_ACK), crossing, line, bcast_at, 2000,
                 "answer to the crossing notice", answer_at);
    end
    "before": begin
      release_notice(crossing, 1'b0);
      wait_event(PE_RSPO, int'(RSPO_EVICT_ACK), crossing, line, bcast_at, 2000,
                 "answer to the crossing notice", answer_at);
      release_acks(acking);
    end
    default: begin
      release_acks(first_half);
      wait_acks(line, int'(SNP_BCAST_COUNTED), mask_of_cores(first_half), bcast_at, 2000,
                "first acks");
      release_notice(crossing, 1'b0);
      wait_event(PE_RSPO, int'(RSPO_EVICT_ACK), crossing, line, bcast_at, 2000,
                 "answer to the crossing notice", answer_at);
      release_acks(second_half);
    end
  endcase
  wait_core_line(requester, a, 4000, "requester");
  wait_core_line(crossing, a, 4000, "crossing core");

  // the intended order must have happened
  notice_at = pev_first(PE_REQ, int'(REQ_EVICT), crossing, line, start);
  first_ack = -1;
  last_ack  = -1;
  foreach (plog[i])
    if (plog[i].kind == PE_ACK && plog[i].line == line && plog[i].cycle >= bcast_at &&
        plog[i].core != requester && plog[i].snp_op == int'(SNP_BCAST_COUNTED)) begin
      if (first_ack < 0) first_ack = plog[i].cycle;
      last_ack = plog[i].cycle;
    end
  $display("%s: broadcast %0d, notice %0d, acks %0d to %0d, answer %0d", variant, bcast_at,
           notice_at, first_ack, last_ack, answer_at);
  if (notice_at < bcast_at) tb_error("the notice reached the home before the broadcast");
  case (variant)
    "before": if (notice_at > first_ack) tb_error("notice not ahead of the acks");
    "after": if (notice_at < last_ack) tb_error("notice not behind the acks");
    default: if (notice_at < first_ack || notice_at > last_ack) tb_error("notice not among the acks");
  endcase
  if (acks_from(line, int'(SNP_BCAST_COUNTED), 64'd1 << crossing, bcast_at) != 0)
    tb_error("the evicting core acked the counted broadcast");

  expect_cstate(requester, a, ST_M, "requester after the broadcast");
  foreach (sharers[i])
    if (sharers[i] != requester) expect_cstate(sharers[i], a, ST_I, "sharer after the broadcast");
  if (owner >= 0) expect_cstate(owner, a, ST_I, "owner after the broadcast");
  expect_healed(a, requester, 30, "read after the broadcast");
  finish_test();
endtask

// an eviction crossing a full-ack broadcast; own is the requester's notice after its grant
task automatic test_full_cross(string variant);
  logic [63:0] a;
  line_t line;
  int_q_t sharers;
  int_q_t others;
  int_q_t first_half;
  int_q_t second_half;
  int requester;
  int crossing;
  bit wb;
  longint start;
  longint bcast_at;
  longint notice_at;
  longint answer_at;
  longint ack_at;
  longint done_at;
  rspo_op_e answer;
  begin_directed(80000);
  a = addr_at(42'h6_0200);
  line = line_of(a[PaW-1:0]);
  requester = 20;
  crossing = variant == "own" ? requester : variant == "wb" ? 3 : 4;
  wb = variant == "wb" || variant == "own";
  answer = wb ? RSPO_WB_PULL : RSPO_EVICT_ACK;
  if (variant == "wb") begin
    tc(3, TC_STORE, a);
    sharers.push_back(3);
  end else begin
    sharers = span(1, 6);
    build_shared(a, sharers);
  end
  mark_unknown(a);

  if (variant == "own") begin
    hold(CH_RSPI, int'(RSPI_BCAST_DONE), -1);
    start = cyc;
    tc(requester, TC_READ_UNIQUE, a);
    expect_broadcast(a, SNP_BCAST_FULL, start, DomainMask, "full-ack broadcast", bcast_at);
    expect_cstate(requester, a, ST_M, "requester granted by the full-ack broadcast");
    tc(requester, TC_STORE, a);
    tc(requester, TC_EVICT_NB, a);
    repeat (300) @(posedge clk);
    if (pev_count(PE_RSPO, -1, requester, line, bcast_at) != 0)
      tb_error("requester's notice answered before the delivery report");
    release_hold(CH_RSPI, int'(RSPI_BCAST_DONE), -1);
    wait_event(PE_RSPO, int'(RSPO_WB_PULL), requester, line, bcast_at, 2000,
               "answer to the requester's notice", answer_at);
    done_at = pev_first(PE_BDONE, -1, -1, line, bcast_at);
    if (done_at < 0 || done_at > answer_at)
      tb_error("requester's notice answered ahead of the delivery report");
    wait_quiet();
    expect_memory_latest(a, "requester's write-back after its own broadcast");
    finish_test();
    return;
  end

  for (int c = 0; c < NumCores; c++) if (c != crossing) others.push_back(c);
  foreach (others[i]) if (others[i] >= 32) first_half.push_back(others[i]);
  else second_half.push_back(others[i]);

  hold_notice(crossing, wb);
  tc(crossing, TC_EVICT_NB, a);
  hold_acks(others);
  start = cyc;
  if (variant == "wb") tc(requester, TC_READ_SHARED_NB, a);
  else tc(requester, TC_READ_UNIQUE_NB, a);
  expect_broadcast(a, SNP_BCAST_FULL, start, DomainMask, "full-ack broadcast", bcast_at);
  repeat (30) @(posedge clk);

  case (variant)
    "after": begin
      release_acks(others);
      wait_acks(line, int'(SNP_BCAST_FULL), mask_of_cores(others), bcast_at, 4000,
                "acks ahead of the notice");
      repeat (40) @(posedge clk);
      if (pev_count(PE_DATO, -1, requester, line, bcast_at) != 0)
        tb_error("requester answered before the crossing notice arrived");
      release_notice(crossing, wb);
      wait_event(PE_RSPO, int'(answer), crossing, line, bcast_at, 2000,
                 "answer to the crossing notice", answer_at);
    end
    "during": begin
      release_acks(first_half);
      wait_acks(line, int'(SNP_BCAST_FULL), mask_of_cores(first_half), bcast_at, 4000,
                "first acks");
      release_notice(crossing, wb);
      wait_event(PE_RSPO, int'(answer), crossing, line, bcast_at, 2000,
                 "answer to the crossing notice", answer_at);
      release_acks(second_half);
    end
    default: begin
      release_notice(crossing, wb);
      wait_event(PE_RSPO, int'(answer), crossing, line, bcast_at, 2000,
                 "answer to the crossing notice", answer_at);
      release_acks(others);
    end
  endcase
  wait_core_line(requester, a, 4000, "requester");
  wait_core_line(crossing, a, 4000, "crossing core");

  notice_at = pev_first(PE_REQ, wb ? int'(REQ_WRITEBACK) : int'(REQ_EVICT), crossing, line, start);
  ack_at = pev_first(PE_ACK, -1, crossing, line, bcast_at);
  $display("%s: broadcast %0d, notice %0d, answer %0d, evicting core's ack %0d", variant,
           bcast_at, notice_at, answer_at, ack_at);
  if (notice_at < bcast_at) tb_error("the notice reached the home before the broadcast");
  if (acks_from(line, int'(SNP_BCAST_FULL), DomainMask, bcast_at) != NumCores)
    tb_error($sformatf("full-ack broadcast answered by %0d cores",
                       acks_from(line, int'(SNP_BCAST_FULL), DomainMask, bcast_at)));
  if (ack_at >= 0 && ack_at < answer_at) tb_error("evicting core acked before its notice was answered");

  expect_cstate(requester, a, variant == "wb" ? ST_E : ST_M, "requester after the broadcast");
  foreach (sharers[i]) expect_cstate(sharers[i], a, ST_I, "holder after the broadcast");
  expect_healed(a, requester, 30, "read after the full-ack broadcast");
  if (variant == "wb") begin
    wait_quiet();
    expect_memory_latest(a, "pulled write-back");
  end
  finish_test();
endtask

// counted sharers fall to four, then a second counted entry falls to none
task automatic test_cnt_fallback();
  logic [63:0] a;
  logic [63:0] b;
  line_t line;
  longint start;
  longint at;
  int index;
  begin_directed(80000);
  a = addr_at(42'h6_0300);
  b = addr_at(42'h6_0301);
  line = line_of(a[PaW-1:0]);

  // six sharers, two leave: four counted sharers, the pointer capacity
  build_shared(a, span(1, 6));
  tc(1, TC_EVICT, a);
  tc(2, TC_EVICT, a);
  start = cyc;
  tc(20, TC_READ_UNIQUE, a);
  expect_broadcast(a, SNP_BCAST_COUNTED, start, DomainMask, "broadcast at four counted sharers",
                   at);
  if (pev_count(PE_SNP, int'(SNP_INV), -1, line, start) != 0)
    tb_error("named invalidation sent to a counted entry");
  wait_acks(line, int'(SNP_BCAST_COUNTED), mask_of_cores(span(3, 4)), at, 2000,
            "acks of four counted sharers");
  if (acks_from(line, int'(SNP_BCAST_COUNTED), DomainMask, at) != 4)
    tb_error($sformatf("%0d acks to the broadcast, expected 4",
                       acks_from(line, int'(SNP_BCAST_COUNTED), DomainMask, at)));
  expect_cstate(20, a, ST_M, "unique at four counted sharers");
  for (int c = 1; c <= 6; c++) expect_cstate(c, a, ST_I, "unique at four counted sharers");

  // owner 20 with five counted sharers, every sharer leaves: pointer mode, owner only
  for (int c = 7; c <= 11; c++) tc(c, TC_READ_SHARED, a);
  expect_cstate(20, a, ST_O, "owner with five sharers");
  for (int c = 7; c <= 11; c++) tc(c, TC_EVICT, a);
  start = cyc;
  tc(30, TC_READ_UNIQUE, a);
  expect_no_broadcast(a, start, "unique after the count fell to zero");
  wait_event(PE_SNP, int'(SNP_FWD_UNIQUE), 30, line, start, 10, "forward to the owner", at);
  index = pev_find(PE_SNP, int'(SNP_FWD_UNIQUE), 30, line, start);
  if (index >= 0 && (plog[index].dest != (64'd1 << 20) || plog[index].held))
    tb_error("forward after the count fell to zero is not a plain forward to the owner");
  expect_cstate(30, a, ST_M, "unique after the count fell to zero");
  expect_cstate(20, a, ST_I, "unique after the count fell to zero");

  // a shared counted entry whose sharers all leave becomes invalid
  build_shared(b, span(40, 5));
  for (int c = 40; c <= 44; c++) tc(c, TC_EVICT, b);
  start = cyc;
  tc(31, TC_READ_UNIQUE, b);
  if (pev_count(PE_SNP, -1, -1, line_of(b[PaW-1:0]), start) != 0)
    tb_error("snoop for a line whose counted sharers all left");
  expect_cstate(31, b, ST_E, "unique after every counted sharer left");
  finish_test();
endtask

// a counted victim back-invalidated while misses and a read of the victim wait in its set
task automatic test_cnt_backinv();
  localparam int unsigned Set = 32'h2d1;
  logic [63:0] victim;
  line_t vline;
  longint start;
  longint at;
  int index;
  int held_lines;
  bit any;
  logic [NumCores-1:0] mask;
  begin_directed(120000);
  u_mem.latency_min = 20;
  u_mem.latency_max = 20;
  victim = set_line_addr(Set, 0);
  vline = line_of(victim[PaW-1:0]);

  // the victim: owner 1 with one counted sharer left, two holders
  build_owned(victim, 1, span(2, 5));
  for (int c = 2; c <= 5; c++) tc(c, TC_EVICT, victim);

  // fifteen lines of three holders each fill the set
  for (int k = 1; k < int'(DirWays); k++)
    for (int j = 0; j < 3; j++) tc(7 + 3 * (k - 1) + j, TC_READ_SHARED, set_line_addr(Set, k));

  hold(CH_RSPI, int'(RSPI_SNP_ACK), 6);
  start = cyc;
  tc(52, TC_READ_SHARED_NB, set_line_addr(Set, 16));
  tc(53, TC_READ_SHARED_NB, set_line_addr(Set, 17));
  tc(54, TC_READ_UNIQUE_NB, set_line_addr(Set, 18));
  tc(55, TC_READ_SHARED_NB, victim);
  mask = DomainMask;
  mask[1] = 1'b0;
  expect_broadcast(victim, SNP_BCAST_COUNTED, start, mask, "back-invalidation broadcast", at);
  wait_event(PE_SNP, int'(SNP_TO_HOME), -1, vline, start, 100, "SnpToHome to the owner", at);
  index = pev_find(PE_SNP, int'(SNP_TO_HOME), -1, vline, start);
  if (index >= 0 && plog[index].dest != (64'd1 << 1)) tb_error("SnpToHome not to the owner");
  repeat (200) @(posedge clk);
  if (cstate(55, victim) != ST_I) tb_error("victim read served while its back-invalidation waits");
  release_hold(CH_RSPI, int'(RSPI_SNP_ACK), 6);
  for (int c = 52; c <= 55; c++) wait_core_line(c, c == 55 ? victim : set_line_addr(Set, c - 36),
                                                6000, "request to the set");
  wait_quiet();

  expect_cstate(1, victim, ST_I, "victim owner");
  expect_cstate(6, victim, ST_I, "victim sharer");
  if (cstate(55, victim) == ST_I) tb_error("victim line not read again");
  held_lines = 0;
  for (int k = 0; k <= int'(DirWays) + 2; k++) begin
    any = 1'b0;
    for (int c = 0; c < NumCores; c++) if (cstate(c, set_line_addr(Set, k)) != ST_I) any = 1'b1;
    if (any) held_lines++;
  end
  if (held_lines != int'(DirWays))
    tb_error($sformatf("%0d lines of the set held, expected %0d", held_lines, DirWays));
  finish_test(40000);
endtask

function automatic line_t s2_line(int index);
  int offset;
  offset = index * 16;
  return 42'h6_1000 + line_t'(offset);
endfunction

function automatic line_t s2_other_line(int c);
  int offset;
  offset = (c - 32) * 16;
  return 42'h6_2000 + line_t'(offset);
endfunction

// sixteen ReadUniques await notices while the eviction-class trackers are all busy
task automatic test_notice_s2();
  int busy_pulls;
  int n;
  bit done;
  begin_directed(150000);

  // lines for the awaited notices: E at cores 0 to 7, M at cores 8 to 15
  for (int i = 0; i < 16; i++)
    tc(i, i < 8 ? TC_READ_SHARED : TC_STORE, addr_at(s2_line(i)));
  // dirty lines of cores 32 to 63 whose write-backs hold the eviction class
  for (int c = 32; c < 64; c++) tc(c, TC_STORE, addr_at(s2_other_line(c)));

  for (int c = 32; c < 64; c++) hold(CH_DATI, int'(DAT_WRITEBACK), c);
  for (int c = 32; c < 64; c++) tc(c, TC_EVICT_NB, addr_at(s2_other_line(c)));
  repeat (300) @(posedge clk);
  busy_pulls = 0;
  for (int c = 32; c < 64; c++)
    if (pev_count(PE_RSPO, int'(RSPO_WB_PULL), c, s2_other_line(c)) != 0)
      busy_pulls++;
  $display("s2: %0d of 32 write-backs pulled and waiting for data", busy_pulls);

  for (int i = 0; i < 16; i++) begin
    hold_notice(i, i >= 8);
    tc(i, TC_EVICT_NB, addr_at(s2_line(i)));
  end
  for (int i = 0; i < 16; i++) tc(16 + i, TC_READ_UNIQUE_NB, addr_at(s2_line(i)));
  for (int i = 0; i < 16; i++)
    wait_core_line(16 + i, addr_at(s2_line(i)), 4000, "unique with a crossing notice");
  for (int i = 0; i < 16; i++) release_notice(i, i >= 8);
  for (int i = 0; i < 16; i++) tc(32 + i, TC_READ_SHARED_NB, addr_at(s2_line(i)));

  // the awaited notices and the later reads must finish while the write-back data is held
  n = 0;
  done = 1'b0;
  while (!done && n < 4000) begin
    @(posedge clk);
    n++;
    done = 1'b1;
    for (int i = 0; i < 16; i++) begin
      if (lhn_tb_chk_pkg::notice_in_flight(i, s2_line(i))) done = 1'b0;
      if (cstate(32 + i, addr_at(s2_line(i))) != ST_S) done = 1'b0;
    end
  end
  if (!done) begin
    for (int i = 0; i < 16; i++)
      $display("s2: line %h notice %0d, reader state %0d", s2_line(i),
               lhn_tb_chk_pkg::notice_in_flight(i, s2_line(i)),
               cstate(32 + i, addr_at(s2_line(i))));
    tb_error("awaited notices or later reads stuck behind the busy eviction class");
  end
  for (int c = 32; c < 64; c++) release_hold(CH_DATI, int'(DAT_WRITEBACK), c);
  wait_quiet(40000);
  for (int i = 0; i < 16; i++) begin
    expect_cstate(i, addr_at(s2_line(i)), ST_I, "evicting holder");
    expect_cstate(16 + i, addr_at(s2_line(i)), ST_O, "unique requester");
  end
  for (int c = 32; c < 64; c++)
    expect_memory_latest(addr_at(s2_other_line(c)), "held write-back");
  finish_test(40000);
endtask

// an owner with counted sharers writes back while a ReadUnique broadcasts; late delays the
// named snoop to the owner until its notice is at the home
task automatic test_owner_wb(bit late);
  logic [63:0] a;
  line_t line;
  int_q_t sharers;
  logic [NumCores-1:0] mask;
  longint start;
  longint bcast_at;
  longint answer_at;
  longint notice_at;
  longint fwd_ack_at;
  begin_directed(60000);
  a = addr_at(42'h6_0400);
  line = line_of(a[PaW-1:0]);
  sharers = span(2, 6);
  build_owned(a, 1, sharers);

  hold_notice(1, 1'b1);
  tc(1, TC_EVICT_NB, a);
  hold_acks(sharers);
  if (late) hold(CH_SNP, int'(SNP_FWD_UNIQUE), 1);
  start = cyc;
  tc(20, TC_READ_UNIQUE_NB, a);
  mask = DomainMask;
  mask[1] = 1'b0;
  expect_broadcast(a, SNP_BCAST_COUNTED, start, mask, "counted broadcast less the owner", bcast_at);
  if (!late) wait_event(PE_ACK, -1, 1, line, start, 2000, "owner's forward ack", fwd_ack_at);
  release_notice(1, 1'b1);
  wait_event(PE_REQ, int'(REQ_WRITEBACK), 1, line, start, 2000, "owner's WriteBack", notice_at);
  repeat (100) @(posedge clk);
  if (late) begin
    if (pev_count(PE_RSPO, -1, 1, line, start) != 0)
      tb_error("owner's WriteBack answered before its named snoop was served");
    release_hold(CH_SNP, int'(SNP_FWD_UNIQUE), 1);
  end
  wait_event(PE_RSPO, int'(RSPO_WB_DONE), 1, line, start, 2000, "WritebackDone to the owner",
             answer_at);
  if (pev_count(PE_RSPO, int'(RSPO_COMP), 20, line, start) != 0)
    tb_error("Comp sent while counted acks are held");
  release_acks(sharers);
  wait_core_line(20, a, 4000, "requester");
  wait_acks(line, int'(SNP_BCAST_COUNTED), mask_of_cores(sharers), bcast_at, 100, "sharer acks");
  if (pev_first(PE_RSPO, int'(RSPO_COMP), 20, line, start) <
      pev_last(PE_ACK, -1, -1, line, bcast_at))
    tb_error("Comp ahead of the last counted ack");
  $display("owner write-back: broadcast %0d, notice %0d, answer %0d", bcast_at, notice_at,
           answer_at);
  expect_cstate(20, a, ST_M, "requester after the owner's write-back");
  expect_cstate(1, a, ST_I, "owner after its write-back");
  foreach (sharers[i]) expect_cstate(sharers[i], a, ST_I, "sharer after the broadcast");
  finish_test();
endtask

// a requester granted M by a counted ReadUnique writes back before the delivery report
task automatic test_requester_wb(bit upgrade);
  logic [63:0] a;
  line_t line;
  int requester;
  longint start;
  longint bcast_at;
  longint answer_at;
  longint done_at;
  begin_directed(60000);
  a = addr_at(42'h6_0500);
  line = line_of(a[PaW-1:0]);
  requester = upgrade ? 2 : 20;
  build_shared(a, span(1, 6));

  hold(CH_RSPI, int'(RSPI_BCAST_DONE), -1);
  start = cyc;
  tc(requester, TC_STORE, a);
  wait_event(PE_SNP, int'(SNP_BCAST_COUNTED), -1, line, start, 100, "counted broadcast", bcast_at);
  tc(requester, TC_EVICT_NB, a);
  repeat (300) @(posedge clk);
  if (pev_count(PE_RSPO, -1, requester, line, bcast_at) != 0)
    tb_error("requester's WriteBack answered before the delivery report");
  release_hold(CH_RSPI, int'(RSPI_BCAST_DONE), -1);
  wait_event(PE_RSPO, int'(RSPO_WB_PULL), requester, line, bcast_at, 2000,
             "WritebackPull to the requester", answer_at);
  done_at = pev_first(PE_BDONE, -1, -1, line, bcast_at);
  if (done_at < 0 || done_at > answer_at)
    tb_error("requester's WriteBack answered ahead of the delivery report");
  wait_quiet();
  expect_memory_latest(a, "requester's write-back");
  for (int c = 1; c <= 6; c++) expect_cstate(c, a, ST_I, "sharer after the broadcast");
  finish_test();
endtask

// a counted broadcast copy held at a non-holder until after the acks, then that core reads
task automatic test_late_bcast();
  logic [63:0] a;
  line_t line;
  longint start;
  longint bcast_at;
  longint read_at;
  longint done_at;
  longint fwd_at;
  begin_directed(60000);
  a = addr_at(42'h6_0600);
  line = line_of(a[PaW-1:0]);
  build_shared(a, span(1, 6));

  hold(CH_SNP, int'(SNP_BCAST_COUNTED), 40);
  start = cyc;
  tc(20, TC_READ_UNIQUE, a);
  wait_event(PE_SNP, int'(SNP_BCAST_COUNTED), -1, line, start, 10, "counted broadcast", bcast_at);
  expect_cstate(20, a, ST_M, "requester with a broadcast copy outstanding");
  if (pev_count(PE_BDONE, -1, -1, line, bcast_at) != 0)
    tb_error("delivery report while a copy is held");

  read_at = cyc;
  tc(40, TC_READ_SHARED_NB, a);
  repeat (300) @(posedge clk);
  if (cstate(40, a) != ST_I) tb_error("read served before the broadcast was delivered");
  if (pev_count(PE_SNP, -1, -1, line, read_at) != 0)
    tb_error("snoop for the read before the broadcast was delivered");
  release_hold(CH_SNP, int'(SNP_BCAST_COUNTED), 40);
  wait_core_line(40, a, 4000, "late reader");
  done_at = pev_first(PE_BDONE, -1, -1, line, bcast_at);
  fwd_at  = pev_first(PE_SNP, int'(SNP_FWD_SHARED), 40, line, read_at);
  if (done_at < 0 || fwd_at < done_at) tb_error("read served ahead of the delivery report");
  expect_cstate(20, a, ST_O, "owner after the late read");
  expect_cstate(40, a, ST_S, "late reader");
  finish_test();
endtask

// requests and notices on an entry marked unknown, with the line in S, M, O or E
task automatic test_unknown(string op, string holders);
  logic [63:0] a;
  line_t line;
  int_q_t held_by;
  int owner;
  int reader;
  longint start;
  longint at;
  begin_directed(60000);
  a = addr_at(42'h6_0700);
  line = line_of(a[PaW-1:0]);
  owner = -1;
  case (holders)
    "s": begin
      held_by = span(1, 3);
      build_shared(a, held_by);
    end
    "m": begin
      owner = 1;
      tc(1, TC_STORE, a);
    end
    "e": begin
      owner = 1;
      tc(1, TC_READ_SHARED, a);
    end
    default: begin
      owner   = 1;
      held_by = span(2, 2);
      build_owned(a, 1, held_by);
    end
  endcase
  if (owner >= 0) held_by.push_back(owner);
  mark_unknown(a);
  start = cyc;
  reader = 20;

  case (op)
    "rs", "ru": begin
      if (op == "rs") tc(reader, TC_READ_SHARED, a);
      else tc(reader, TC_READ_UNIQUE, a);
      expect_broadcast(a, SNP_BCAST_FULL, start, DomainMask, "full-ack broadcast", at);
      if (acks_from(line, int'(SNP_BCAST_FULL), DomainMask, at) != NumCores)
        tb_error($sformatf("full-ack broadcast answered by %0d cores",
                           acks_from(line, int'(SNP_BCAST_FULL), DomainMask, at)));
      expect_cstate(reader, a, op == "rs" ? ST_E : ST_M, "requester on an unknown entry");
      foreach (held_by[i]) expect_cstate(held_by[i], a, ST_I, "holder after the full-ack broadcast");
    end
    default: begin
      // a notice leaves the entry unknown, so the next read still broadcasts
      if (op == "evict" && holders == "o") begin
        tc(2, TC_EVICT, a);
        wait_event(PE_RSPO, int'(RSPO_EVICT_ACK), 2, line, start, 10, "EvictAck", at);
      end else begin
        tc(owner >= 0 ? owner : 1, TC_EVICT, a);
        wait_event(PE_RSPO, op == "wb" ? int'(RSPO_WB_PULL) : int'(RSPO_EVICT_ACK),
                   owner >= 0 ? owner : 1, line, start, 10,
                   op == "wb" ? "WritebackPull on an unknown entry" : "EvictAck", at);
      end
      if (op == "wb") begin
        wait_quiet();
        expect_memory_latest(a, "write-back pulled from an unknown entry");
      end
      start = cyc;
      tc(reader, TC_READ_SHARED, a);
      expect_broadcast(a, SNP_BCAST_FULL, start, DomainMask, "full-ack broadcast after the notice",
                       at);
      expect_cstate(reader, a, ST_E, "read after the notice");
    end
  endcase
  expect_healed(a, reader, 30, "entry rebuilt by the full-ack broadcast");
  finish_test();
endtask

// protocol model trace: a notice crossing SnpFwdUnique must be awaited before counted sharers
// join, or the stale notice later lowers their count
task automatic test_cex_shortcut_counted();
  logic [63:0] a;
  line_t line;
  longint start;
  longint at;
  begin_directed(60000);
  a = addr_at(42'h6_0800);
  line = line_of(a[PaW-1:0]);
  tc(1, TC_READ_SHARED, a);
  hold_notice(1, 1'b0);
  tc(1, TC_EVICT_NB, a);
  start = cyc;
  tc(0, TC_READ_UNIQUE, a);
  wait_event(PE_ACK, -1, 1, line, start, 100, "ack with evict_pending", at);
  for (int c = 2; c <= 6; c++) tc(c, TC_READ_SHARED_NB, a);
  repeat (200) @(posedge clk);
  for (int c = 2; c <= 6; c++)
    if (cstate(c, a) != ST_I) tb_error("read served while the crossing notice is awaited");
  release_notice(1, 1'b0);
  for (int c = 2; c <= 6; c++) wait_core_line(c, a, 4000, "reader after the awaited notice");
  wait_core_line(1, a, 4000, "evicting core");
  expect_cstate(0, a, ST_O, "owner with counted sharers");
  start = cyc;
  tc(7, TC_READ_UNIQUE, a);
  expect_broadcast(a, SNP_BCAST_COUNTED, start, DomainMask & ~64'd1, "counted broadcast", at);
  for (int c = 0; c <= 6; c++) expect_cstate(c, a, ST_I, "after the counted broadcast");
  expect_cstate(7, a, ST_M, "after the counted broadcast");
  finish_test();
endtask

// protocol model trace: a WriteBack crossing SnpFwdUnique on an entry that then turns unknown
task automatic test_cex_shortcut_unknown();
  logic [63:0] a;
  line_t line;
  longint start;
  longint at;
  begin_directed(60000);
  a = addr_at(42'h6_0900);
  line = line_of(a[PaW-1:0]);
  tc(2, TC_STORE, a);
  hold_notice(2, 1'b1);
  tc(2, TC_EVICT_NB, a);
  start = cyc;
  tc(0, TC_READ_UNIQUE, a);
  wait_event(PE_ACK, -1, 2, line, start, 100, "ack with evict_pending", at);
  mark_unknown_held(a);
  tc(1, TC_READ_SHARED_NB, a);
  repeat (200) @(posedge clk);
  if (cstate(1, a) != ST_I) tb_error("read served while the crossing WriteBack is awaited");
  release_notice(2, 1'b1);
  wait_event(PE_RSPO, int'(RSPO_WB_DONE), 2, line, start, 2000, "WritebackDone", at);
  wait_core_line(1, a, 4000, "reader of the unknown entry");
  expect_broadcast(a, SNP_BCAST_FULL, at, DomainMask, "full-ack broadcast", at);
  expect_cstate(1, a, ST_E, "reader of the unknown entry");
  expect_cstate(0, a, ST_I, "owner after the full-ack broadcast");
  wait_quiet();
  expect_memory_latest(a, "dirty data taken by the full-ack broadcast");
  finish_test();
endtask

// one fork branch per test, as in run_top_test
task automatic run_counted_test();
  case (test_name)
    "cnt_cross_before": fork test_cnt_cross("before"); join
    "cnt_cross_during": fork test_cnt_cross("during"); join
    "cnt_cross_after": fork test_cnt_cross("after"); join
    "cnt_cross_upgrade": fork test_cnt_cross("upgrade"); join
    "cnt_cross_owned": fork test_cnt_cross("owned"); join
    "full_cross_before": fork test_full_cross("before"); join
    "full_cross_during": fork test_full_cross("during"); join
    "full_cross_after": fork test_full_cross("after"); join
    "full_cross_wb": fork test_full_cross("wb"); join
    "full_cross_own": fork test_full_cross("own"); join
    "cnt_fallback": fork test_cnt_fallback(); join
    "cnt_backinv": fork test_cnt_backinv(); join
    "notice_s2": fork test_notice_s2(); join
    "owner_wb": fork test_owner_wb(1'b0); join
    "owner_wb_late": fork test_owner_wb(1'b1); join
    "requester_wb": fork test_requester_wb(1'b0); join
    "requester_wb_upgrade": fork test_requester_wb(1'b1); join
    "late_bcast": fork test_late_bcast(); join
    "unk_rs_s": fork test_unknown("rs", "s"); join
    "unk_rs_m": fork test_unknown("rs", "m"); join
    "unk_rs_o": fork test_unknown("rs", "o"); join
    "unk_ru_s": fork test_unknown("ru", "s"); join
    "unk_ru_m": fork test_unknown("ru", "m"); join
    "unk_ru_o": fork test_unknown("ru", "o"); join
    "unk_evict_s": fork test_unknown("evict", "s"); join
    "unk_evict_e": fork test_unknown("evict", "e"); join
    "unk_evict_o": fork test_unknown("evict", "o"); join
    "unk_wb_m": fork test_unknown("wb", "m"); join
    "unk_wb_o": fork test_unknown("wb", "o"); join
    "cex_shortcut_counted": fork test_cex_shortcut_counted(); join
    "cex_shortcut_unknown": fork test_cex_shortcut_unknown(); join
    default: ;
  endcase
endtask
