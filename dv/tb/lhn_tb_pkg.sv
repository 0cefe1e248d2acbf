// models take whole flits and ports and use only the fields they act on
/* verilator lint_off UNUSEDSIGNAL */
package lhn_tb_pkg;
  import lhn_pkg::*;

  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned LatencyLimit = 2000;

  typedef logic [LaW-1:0] line_t;
  typedef logic [LineW-1:0] line_data_t;

  // cache states as reported to the global checker
  typedef enum int {
    ST_I = 0,
    ST_S = 1,
    ST_E = 2,
    ST_M = 3,
    ST_O = 4
  } core_state_e;

  // channels seen by the mesh, for delivery and hold rules
  typedef enum int {
    CH_REQ  = 0,
    CH_SNP  = 1,
    CH_RSPI = 2,
    CH_RSPO = 3,
    CH_DATI = 4,
    CH_DATO = 5,
    CH_FWD  = 6
  } chan_e;

  typedef struct {
    chan_e      chan;
    req_flit_t  req;
    snp_flit_t  snp;
    rspi_flit_t rspi;
    rspo_flit_t rspo;
    dat_flit_t  dat;
    longint     due;
    int         core;
    int         bcast;
    line_t      line;
    bit         deferred;
    longint     sent;
    int         origin;
  } msg_t;

  typedef struct {
    chan_e chan;
    int    op;
    int    core;
    bit    any_line;
    line_t line;
  } hold_rule_t;

  // a broadcast flit as the mesh saw it, for tests
  typedef struct {
    snp_flit_t flit;
    longint    sent;
    longint    done;
  } bcast_rec_t;

  // per-core traffic settings, written by tests
  typedef struct {
    bit          random_on;
    bit          stream;
    int unsigned rate_permil;
    int unsigned write_pct;
    int unsigned evict_permil;
    int unsigned capacity;
    int unsigned max_outstanding;
    line_t       base;
    int unsigned lines;
  } core_cfg_t;

  // mesh settings
  typedef struct {
    int unsigned delay_min;
    int unsigned delay_max;
    int unsigned credit_bp_pct;
    int unsigned out_credits;
  } mesh_cfg_t;

  localparam int unsigned OutCreditsDefault = 16;

  // order of the memory model's read data beats: a whole burst at a time, or the beats of
  // different ids interleaved, first beats first or at random
  typedef enum int {
    R_WHOLE_BURST,
    R_FIRST_BEATS,
    R_RANDOM
  } r_order_e;

  longint cyc;
  core_cfg_t core_cfg[NumCores];
  mesh_cfg_t mesh_cfg = '{
      delay_min: 1,
      delay_max: 4,
      credit_bp_pct: 0,
      out_credits: OutCreditsDefault
  };
  int core_busy[NumCores];
  int core_issued[NumCores];
  int core_done[NumCores];
  int core_retries[NumCores];
  longint latency_sum;
  longint latency_count;
  int tb_errors;
  bit in_reset;

  // network storage
  msg_t inbox[NumCores][$];
  msg_t home_req_q[$];
  msg_t home_rsp_q[$];
  msg_t home_dat_q[$];
  hold_rule_t hold_rules[$];
  int bcast_left[int];
  int bcast_next;
  bit bslot_busy[NumBcastSlots];
  bcast_rec_t bcast_log[$];
  int unsigned flits_out[int];
  // cycles at which a copy was taken, each owing the home one credit
  longint snp_credit_owed[$];
  longint rsp_credit_owed[$];
  longint dat_credit_owed[$];

  // pools and credit counters of the slice, written by the probes bound into its units
  typedef enum int {
    PROBE_SNOOP_CREDITS,
    PROBE_BCAST_SLOTS,
    PROBE_RSP_CREDITS,
    PROBE_DAT_CREDITS,
    PROBE_TRACKERS,
    PROBE_SPARE_VALID,
    PROBE_SPARE_TRACKER,
    PROBE_COMPLETIONS,
    PROBE_GRANT_BUFFER,
    PROBE_WDB_FREE,
    PROBE_WRITES_LIVE,
    PROBE_READ_SPILL,
    PROBE_READ_OUT,
    PROBE_READS_WAITING,
    PROBE_IO_WRITE_OPS,
    PROBE_IO_READ_OPS,
    PROBE_IO_READ_BURSTS,
    NumProbes
  } probe_e;

  localparam int unsigned ProbeW = 128;

  logic [ProbeW-1:0] probe_value[NumProbes];
  int unsigned probe_width[NumProbes];
  int unsigned probe_count[NumProbes];

  // A random source of its own for every model and every per-core driver. Each clocked step
  // points random_now at its own source and back at the test source before it ends, and no
  // step waits, so a draw never depends on the order in which the simulator runs the
  // processes of one time step.
  class tb_random;
    local logic [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = {32'(seed), 32'(stream)};
      state = mix(state);
    endfunction

    // splitmix64
    static function logic [63:0] mix(logic [63:0] value);
      logic [63:0] z;
      z = value + 64'h9e37_79b9_7f4a_7c15;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function logic [31:0] word();
      state = state + 64'h9e37_79b9_7f4a_7c15;
      return 32'(mix(state) >> 32);
    endfunction

    // bounds in either order, as $urandom_range takes them
    function int unsigned range(int unsigned max, int unsigned min = 0);
      longint unsigned low;
      longint unsigned span;
      low  = 64'(max < min ? max : min);
      span = 64'(max < min ? min : max) - low + 1;
      return 32'(low + longint'(word()) % span);
    endfunction
  endclass

  // source numbers
  localparam int unsigned RandomTest = 0;
  localparam int unsigned RandomMesh = 1;
  localparam int unsigned RandomMem = 2;
  localparam int unsigned RandomIo = 3;
  localparam int unsigned RandomLoad = 4;
  localparam int unsigned RandomCore = 64;
  localparam int unsigned RandomDriver = 128;

  tb_random random_now;
  tb_random random_test;
  tb_random random_mesh;
  tb_random random_mem;
  tb_random random_io;
  tb_random random_load;
  tb_random random_core[NumCores];
  tb_random random_driver[NumCores];

  // every source from the test seed and its own number
  function automatic void random_start(int unsigned seed);
    random_test = new(seed, RandomTest);
    random_mesh = new(seed, RandomMesh);
    random_mem  = new(seed, RandomMem);
    random_io   = new(seed, RandomIo);
    random_load = new(seed, RandomLoad);
    for (int c = 0; c < NumCores; c++) begin
      random_core[c]   = new(seed, RandomCore + c);
      random_driver[c] = new(seed, RandomDriver + c);
    end
    random_now = random_test;
  endfunction

  function automatic logic [31:0] rand_word();
    return random_now.word();
  endfunction

  function automatic int unsigned rand_range(int unsigned max, int unsigned min = 0);
    return random_now.range(max, min);
  endfunction

  // two draws in sequence, because the order of two draws in one expression is the compiler's
  function automatic logic [63:0] rand_long();
    logic [63:0] value;
    value[63:32] = random_now.word();
    value[31:0]  = random_now.word();
    return value;
  endfunction

  // Messages sent in one cycle by different processes are taken in the order of their
  // senders, not in the order the simulator ran them. The mesh sends as origin -1 and a core
  // or a test acting for it as the core's number.
  function automatic bit sent_before(msg_t a, msg_t b);
    return a.sent < b.sent || (a.sent == b.sent && a.origin < b.origin);
  endfunction

  function automatic void tb_error(string text);
    tb_errors++;
    $display("[%0d] TB ERROR: %s", cyc, text);
  endfunction

  function automatic line_t line_of(logic [PaW-1:0] addr);
    return addr[PaW-1:LineOffW];
  endfunction

  // deterministic initial memory contents, shared by the memory model and tests
  function automatic line_data_t init_line(line_t line);
    line_data_t data;
    logic [63:0] word;
    for (int i = 0; i < 8; i++) begin
      word = {22'h2a5a5, line} * 64'h9e37_79b9_7f4a_7c15 + 64'(i) * 64'h0123_4567_89ab_cdef;
      data[i*64+:64] = word ^ {32'(i), 32'hc0de_0000};
    end
    return data;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int i = 0; i < 16; i++) data[i*32+:32] = rand_word();
    return data;
  endfunction

  function automatic longint delay();
    return longint'(rand_range(mesh_cfg.delay_max, mesh_cfg.delay_min));
  endfunction

  function automatic bit held(chan_e chan, int op, int core, line_t line);
    foreach (hold_rules[i]) begin
      if (hold_rules[i].chan == chan && (hold_rules[i].op < 0 || hold_rules[i].op == op) &&
          (hold_rules[i].core < 0 || hold_rules[i].core == core) &&
          (hold_rules[i].any_line || hold_rules[i].line == line))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // hold every message of a channel and opcode (-1 any) to or from a core (-1 any)
  function automatic void hold(chan_e chan, int op, int core);
    hold_rules.push_back('{chan: chan, op: op, core: core, any_line: 1'b1, line: '0});
  endfunction

  // the same for one line only
  function automatic void hold_line(chan_e chan, int op, int core, line_t line);
    hold_rules.push_back('{chan: chan, op: op, core: core, any_line: 1'b0, line: line});
  endfunction

  function automatic void release_hold(chan_e chan, int op, int core);
    for (int i = hold_rules.size() - 1; i >= 0; i--) begin
      if (hold_rules[i].chan == chan && hold_rules[i].op == op && hold_rules[i].core == core &&
          hold_rules[i].any_line)
        hold_rules.delete(i);
    end
  endfunction

  function automatic void release_hold_line(chan_e chan, int op, int core, line_t line);
    for (int i = hold_rules.size() - 1; i >= 0; i--) begin
      if (hold_rules[i].chan == chan && hold_rules[i].op == op && hold_rules[i].core == core &&
          !hold_rules[i].any_line && hold_rules[i].line == line)
        hold_rules.delete(i);
    end
  endfunction

  // line of a message, for hold rules; a delivery report has none
  function automatic line_t msg_line(msg_t m);
    case (m.chan)
      CH_REQ:  return line_of(m.req.addr);
      CH_SNP:  return m.snp.line;
      CH_RSPO: return m.rspo.line;
      default: return m.line;
    endcase
  endfunction

  function automatic int msg_op(msg_t m);
    case (m.chan)
      CH_REQ:  return int'(m.req.op);
      CH_SNP:  return int'(m.snp.op);
      CH_RSPI: return int'(m.rspi.op);
      CH_RSPO: return int'(m.rspo.op);
      default: return int'(m.dat.op);
    endcase
  endfunction

  // flits the slice has sent, by channel and opcode
  function automatic int unsigned flits_seen(chan_e chan, int op);
    int key;
    key = int'(chan) * 16 + op;
    return flits_out.exists(key) ? flits_out[key] : 0;
  endfunction

  function automatic void count_flit(chan_e chan, int op);
    flits_out[int'(chan)*16+op] = flits_seen(chan, op) + 1;
  endfunction

  // broadcasts of a line so far, latest last
  function automatic int bcasts_of(line_t line);
    int n;
    n = 0;
    foreach (bcast_log[i]) if (bcast_log[i].flit.line == line) n++;
    return n;
  endfunction

  // copies of a broadcast not yet taken, -1 once its delivery report is sent
  function automatic int bcast_pending(int index);
    return bcast_left.exists(index) ? bcast_left[index] : -1;
  endfunction

  function automatic void release_all();
    hold_rules.delete();
  endfunction

  // core to home
  function automatic void send_req(req_flit_t flit);
    msg_t m;
    m.chan  = CH_REQ;
    m.req   = flit;
    m.core  = int'(flit.src);
    m.due   = cyc + delay();
    m.bcast = -1;
    m.line  = line_of(flit.addr);
    m.sent  = cyc;
    m.origin = int'(flit.src);
    home_req_q.push_back(m);
  endfunction

  function automatic void send_rspi(rspi_flit_t flit, line_t line = '1);
    msg_t m;
    m.chan  = CH_RSPI;
    m.rspi  = flit;
    m.core  = int'(flit.src);
    m.due   = cyc + delay();
    m.bcast = -1;
    m.line  = line;
    m.sent  = cyc;
    m.origin = int'(flit.src);
    home_rsp_q.push_back(m);
  endfunction

  function automatic void send_dat_home(dat_flit_t flit, line_t line = '1);
    msg_t m;
    m.chan  = CH_DATI;
    m.dat   = flit;
    m.core  = int'(flit.src);
    m.due   = cyc + delay();
    m.bcast = -1;
    m.line  = line;
    m.sent  = cyc;
    m.origin = int'(flit.src);
    home_dat_q.push_back(m);
  endfunction

  // owner to requester, never seen by the home
  function automatic void send_fwd(dat_flit_t flit, line_t line = '1);
    msg_t m;
    m.chan  = CH_FWD;
    m.dat   = flit;
    m.core  = int'(flit.dst);
    m.due   = cyc + delay();
    m.bcast = -1;
    m.line  = line;
    m.sent  = cyc;
    m.origin = int'(flit.src);
    inbox[flit.dst].push_back(m);
  endfunction

  // home to cores, called by the mesh
  function automatic void deliver(msg_t m, int core);
    m.core   = core;
    m.due    = cyc + delay();
    m.sent   = cyc;
    m.origin = -1;
    inbox[core].push_back(m);
  endfunction

  // core side: the messages that are due and not held, in any order
  function automatic bit ready(int core, int i);
    msg_t m;
    m = inbox[core][i];
    return m.due <= cyc && !held(m.chan, msg_op(m), core, msg_line(m));
  endfunction

  function automatic msg_t take_at(int core, int i);
    msg_t m;
    m = inbox[core][i];
    inbox[core].delete(i);
    consumed(m);
    return m;
  endfunction

  // credits and broadcast delivery reports once a copy is taken
  function automatic void consumed(msg_t m);
    rspi_flit_t done;
    case (m.chan)
      CH_RSPO: rsp_credit_owed.push_back(cyc);
      CH_DATO: dat_credit_owed.push_back(cyc);
      CH_SNP: begin
        if (m.bcast < 0) begin
          snp_credit_owed.push_back(cyc);
        end else if (bcast_left.exists(m.bcast)) begin
          bcast_left[m.bcast]--;
          if (bcast_left[m.bcast] == 0) begin
            snp_credit_owed.push_back(cyc);
            if (m.snp.form == DEST_BROADCAST) begin
              done = '0;
              done.op = RSPI_BCAST_DONE;
              done.bslot = m.snp.bslot;
              send_rspi(done, m.snp.line);
              foreach (bcast_log[i])
              if (bcast_log[i].flit.bslot == m.snp.bslot && bcast_log[i].done < 0)
                bcast_log[i].done = cyc;
            end
            bcast_left.delete(m.bcast);
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic int network_count();
    int n;
    n = home_req_q.size() + home_rsp_q.size() + home_dat_q.size();
    /*verilator unroll_disable*/
    for (int i = 0; i < NumCores; i++) n += inbox[i].size();
    return n;
  endfunction

  function automatic void network_reset();
    foreach (inbox[i]) inbox[i].delete();
    home_req_q.delete();
    home_rsp_q.delete();
    home_dat_q.delete();
    bcast_left.delete();
    bslot_busy = '{default: 1'b0};
    bcast_log.delete();
    flits_out.delete();
    snp_credit_owed.delete();
    rsp_credit_owed.delete();
    dat_credit_owed.delete();
  endfunction

endpackage
