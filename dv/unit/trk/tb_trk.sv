module tb_trk;
  import lhn_pkg::*;

  localparam int NumSets = 16;
  localparam int ReqTags = 6;
  localparam int LineTags = 8;
  localparam int NumLines = NumSets * LineTags;
  localparam longint Never = 64'd1 << 40;
  localparam int ReleaseSlack = 24;
  localparam int OpBound = 6000;

  typedef enum int {
    K_RS,
    K_RU,
    K_EVICT,
    K_WB,
    K_BI
  } kind_e;

  typedef enum int {
    S_ISSUED,
    S_CHAINED,
    S_HEAD,
    S_ACTIVE
  } mstate_e;

  typedef struct {
    int               line_idx;
    kind_e            kind;
    logic [CoreW-1:0] core;
    logic [TxnW-1:0]  txn;
    logic [HtagW-1:0] htag;
    mstate_e          st;
    bit               flex;
    bit               chained_once;
    int               acks_exp;
    int               acks_sent;
    ans_e             ans;
    grant_e           grant;
    int               slot;
    bit               mem_read;
    bit               mem_sent;
    bit               cap;
    bit               cap_data;
    int               beats_sent;
    bit               wr_seen;
    bit               ans_seen;
    bit               needs_compack;
    bit               compack_sent;
    bit               manual_compack;
    bit               hold;
    longint           born;
    longint           done_at;
  } op_t;

  typedef enum int {
    E_ACK,
    E_COMPACK,
    E_DATA,
    E_SENT
  } ev_kind_e;

  typedef struct {
    longint   due;
    ev_kind_e kind;
    int       id;
    bit       flag;
  } ev_t;

  // dut ports
  logic                        clk;
  logic                        rst_n;
  logic                        dir_trk_init_done;
  quota_t                      ctrl_trk_quota;
  logic                        ing_trk_core_valid;
  req_flit_t                   ing_trk_core_req;
  logic                        trk_ing_core_ready;
  logic          [ QuotaW-1:0] trk_ing_core_free;
  logic                        ing_trk_evict_valid;
  req_flit_t                   ing_trk_evict_req;
  logic                        trk_ing_evict_ready;
  logic                        snp_trk_ready;
  logic                        trk_dir_issue_valid_d1;
  dir_issue_t                  trk_dir_issue_d1;
  logic          [DirWays-1:0] trk_dir_locked_ways_d2;
  logic                        trk_dir_lock_held_d4;
  logic                        trk_dir_bi_avail;
  logic          [  HtagW-1:0] trk_dir_bi_htag;
  logic                        dir_trk_hazard_d4;
  logic                        dir_trk_bi_claim_d4;
  logic          [    LaW-1:0] dir_trk_bi_line_d4;
  logic                        dir_trk_disp_valid_d5;
  dir_trk_disp_t               dir_trk_disp_d5;
  logic                        dir_trk_bi_valid_d5;
  dir_trk_disp_t               dir_trk_bi_d5;
  logic                        rsp_trk_ack_valid;
  snp_ack_t                    rsp_trk_ack;
  logic                        rsp_trk_compack_valid;
  logic          [  HtagW-1:0] rsp_trk_compack_htag;
  logic                        rsp_trk_data_valid;
  logic          [  HtagW-1:0] rsp_trk_data_htag;
  logic                        rsp_trk_data_beat;
  logic                        mem_trk_sent_valid;
  logic          [   TrkW-1:0] mem_trk_sent_trk;
  logic                        trk_mem_wr_valid;
  mem_wr_req_t                 trk_mem_wr_req;
  logic                        mem_trk_wr_ready;
  logic                        trk_out_rsp_valid;
  rspo_flit_t                  trk_out_rsp_flit;
  logic                        out_trk_rsp_ready;

  lhn_tracker u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dir_trk_init_done     (dir_trk_init_done),
      .ctrl_trk_quota        (ctrl_trk_quota),
      .ing_trk_core_valid    (ing_trk_core_valid),
      .ing_trk_core_req      (ing_trk_core_req),
      .trk_ing_core_ready    (trk_ing_core_ready),
      .trk_ing_core_free     (trk_ing_core_free),
      .ing_trk_evict_valid   (ing_trk_evict_valid),
      .ing_trk_evict_req     (ing_trk_evict_req),
      .trk_ing_evict_ready   (trk_ing_evict_ready),
      .snp_trk_ready         (snp_trk_ready),
      .trk_dir_issue_valid_d1(trk_dir_issue_valid_d1),
      .trk_dir_issue_d1      (trk_dir_issue_d1),
      .trk_dir_locked_ways_d2(trk_dir_locked_ways_d2),
      .trk_dir_lock_held_d4  (trk_dir_lock_held_d4),
      .trk_dir_bi_avail      (trk_dir_bi_avail),
      .trk_dir_bi_htag       (trk_dir_bi_htag),
      .dir_trk_hazard_d4     (dir_trk_hazard_d4),
      .dir_trk_bi_claim_d4   (dir_trk_bi_claim_d4),
      .dir_trk_bi_line_d4    (dir_trk_bi_line_d4),
      .dir_trk_disp_valid_d5 (dir_trk_disp_valid_d5),
      .dir_trk_disp_d5       (dir_trk_disp_d5),
      .dir_trk_bi_valid_d5   (dir_trk_bi_valid_d5),
      .dir_trk_bi_d5         (dir_trk_bi_d5),
      .rsp_trk_ack_valid     (rsp_trk_ack_valid),
      .rsp_trk_ack           (rsp_trk_ack),
      .rsp_trk_compack_valid (rsp_trk_compack_valid),
      .rsp_trk_compack_htag  (rsp_trk_compack_htag),
      .rsp_trk_data_valid    (rsp_trk_data_valid),
      .rsp_trk_data_htag     (rsp_trk_data_htag),
      .rsp_trk_data_beat     (rsp_trk_data_beat),
      .mem_trk_sent_valid    (mem_trk_sent_valid),
      .mem_trk_sent_trk      (mem_trk_sent_trk),
      .trk_mem_wr_valid      (trk_mem_wr_valid),
      .trk_mem_wr_req        (trk_mem_wr_req),
      .mem_trk_wr_ready      (mem_trk_wr_ready),
      .trk_out_rsp_valid     (trk_out_rsp_valid),
      .trk_out_rsp_flit      (trk_out_rsp_flit),
      .out_trk_rsp_ready     (out_trk_rsp_ready)
  );

  // test settings
  string                   test_name;
  string                   mode;
  int                      seed;
  int                      num_reqs;
  int                      max_cycles;
  int                      replay_pct;
  int                      victim_pct;
  int                      ready_pct;
  int                      delay_max;
  bit                      directed;

  // model
  op_t                     ops              [int];
  int                      next_id;
  int                      htag_id          [     256];
  int                      chain            [NumLines] [$];
  ev_t                     events           [       $];
  req_flit_t               core_q           [       $];
  req_flit_t               evict_q          [       $];
  int                      activated        [       $];
  logic       [NumTrk-1:0] last_gen;
  logic       [ HtagW-1:0] spare_htag_seen;
  bit                      spare_seen;
  longint                  cycle;
  int                      reqs_made;
  int                      errors;
  int                      allocs;
  int                      actives;
  int                      core_fire_count;
  bit                      in_reset;
  bit                      hold_next;
  int                      mark_id;
  logic       [   LaW-1:0] core_q_head_line;
  bit                      manual_next;
  bit                      force_on;
  int                      force_acks;
  ans_e                    force_ans;
  bit                      force_mem;
  bit                      force_victim;
  int                      trigger_stage;
  int                      trigger_id;
  int                      trigger_line;
  int                      trigger_count;

  // pipeline model
  logic                    p_valid          [     2:5];
  dir_issue_t              p_issue          [     2:5];
  logic                    p_haz            [     2:5];
  logic                    p_vic            [     2:5];
  logic                    p_rep            [     2:5];
  int                      p_vline          [     2:5];
  int                      p_id             [     2:5];
  logic                    alloc_pend;
  cls_e                    alloc_pend_cls;
  req_flit_t               alloc_pend_req;

  function automatic logic [LaW-1:0] line_of(int idx);
    logic [SetW-1:0] set;
    logic [TagW-1:0] tag;
    set = SetW'((idx / LineTags) * 37 + 3);
    tag = TagW'(idx % LineTags) | (TagW'(idx % LineTags) << 9);
    return la_from(tag, set);
  endfunction

  function automatic int idx_of(logic [LaW-1:0] line);
    for (int i = 0; i < NumLines; i++) begin
      if (line_of(i) == line) return i;
    end
    return -1;
  endfunction

  function automatic op_t blank_op();
    op_t o;
    o.line_idx = 0;
    o.kind = K_RS;
    o.core = '0;
    o.txn = '0;
    o.htag = '0;
    o.st = S_ISSUED;
    o.flex = 0;
    o.chained_once = 0;
    o.acks_exp = 0;
    o.acks_sent = 0;
    o.ans = ANS_NONE;
    o.grant = GRANT_S;
    o.slot = 0;
    o.mem_read = 0;
    o.mem_sent = 0;
    o.cap = 0;
    o.cap_data = 0;
    o.beats_sent = 0;
    o.wr_seen = 0;
    o.ans_seen = 0;
    o.needs_compack = 0;
    o.compack_sent = 0;
    o.manual_compack = 0;
    o.hold = 0;
    o.born = 0;
    o.done_at = -1;
    return o;
  endfunction

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  task automatic fail(string why);
    errors++;
    $display("RESULT %s FAIL %s (cycle %0d)", test_name, why, cycle);
    $fatal(1, why);
  endtask

  function automatic bit trk_done(int id);
    op_t o;
    o = ops[id];
    if (o.st != S_ACTIVE) return 0;
    if (o.acks_sent != o.acks_exp) return 0;
    if (o.ans != ANS_NONE && !o.ans_seen) return 0;
    if (o.mem_read && !o.mem_sent) return 0;
    if (o.cap && !o.wr_seen) return 0;
    return 1;
  endfunction

  function automatic bit op_done(int id);
    return trk_done(id) && (!ops[id].needs_compack || ops[id].compack_sent);
  endfunction

  function automatic void mark_done(int id);
    if (ops[id].done_at < 0 && op_done(id)) ops[id].done_at = cycle;
  endfunction

  function automatic int live_class(bit evict_class);
    int n = 0;
    foreach (ops[id]) begin
      if (((ops[id].kind == K_EVICT) || (ops[id].kind == K_WB) || (ops[id].kind == K_BI)) == evict_class &&
          !trk_done(
              id
          )) begin
        n++;
      end
    end
    return n;
  endfunction

  // drop finished predecessors that the tracker must already have released
  task automatic drop_done(int li, int count);
    if (count < 0) count = chain[li].size();
    repeat (count) begin
      int h = chain[li][0];
      if (!op_done(h)) begin
        $display(
            "op %0d kind %0d htag %0h st %0d acks %0d/%0d ans %0d seen %0d mem %0d/%0d cap %0d wr %0d ck %0d/%0d chain %p",
            h, ops[h].kind, ops[h].htag, ops[h].st, ops[h].acks_sent, ops[h].acks_exp, ops[h].ans,
            ops[h].ans_seen, ops[h].mem_read, ops[h].mem_sent, ops[h].cap, ops[h].wr_seen,
            ops[h].needs_compack, ops[h].compack_sent, chain[li]);
        fail($sformatf("line %0d released while op %0d unfinished", li, h));
      end
      chain[li].pop_front();
      if (htag_id[ops[h].htag] == h) htag_id[ops[h].htag] = -1;
      ops.delete(h);
    end
  endtask

  function automatic bit line_free_long(int li);
    foreach (chain[li][k]) begin
      int id = chain[li][k];
      if (ops[id].done_at < 0 || cycle - ops[id].done_at < ReleaseSlack) return 0;
    end
    return 1;
  endfunction

  function automatic void add_event(longint due, ev_kind_e kind, int id, bit flag);
    ev_t e;
    e.due  = due;
    e.kind = kind;
    e.id   = id;
    e.flag = flag;
    events.push_back(e);
  endfunction

  // transaction outcome chosen for an operation that becomes active
  task automatic make_active(int id, output dir_trk_disp_t d);
    op_t o;
    longint base;
    o = ops[id];
    if (o.st == S_ACTIVE) fail($sformatf("op %0d htag %0h became active twice", id, o.htag));
    d = '0;
    d.trk = o.htag[TrkW-1:0];
    d.disp = DISP_ACTIVE;
    d.set = la_set(line_of(o.line_idx));
    d.way = WayW'(o.line_idx % LineTags);
    d.slot = WdbW'($urandom);
    d.state = grant_e'($urandom % 4);
    case (o.kind)
      K_RS, K_RU: begin
        int pick = urand(0, 3);
        d.acks = AckW'(urand(0, 3));
        if (pick == 0) begin
          d.mem_read = 1;
          d.answer   = ANS_NONE;
        end else if (pick == 1 && d.acks != 0) begin
          d.mem_read = 1;
          d.answer   = ANS_COMP;
        end else if (pick == 2 && d.acks != 0) begin
          d.answer = ANS_NONE;
        end else begin
          d.answer = ANS_GRANT;
        end
        d.data_capture = (urand(0, 9) == 0) && (d.acks != 0);
        if (force_on) begin
          d.acks = AckW'(force_acks);
          d.answer = force_ans;
          d.mem_read = force_mem;
          d.data_capture = 0;
        end
      end
      K_EVICT: begin
        d.answer = (urand(0, 1) == 0) ? ANS_EVICT_ACK : ANS_WB_DONE;
      end
      K_WB: begin
        d.answer = ANS_WB_PULL;
        d.data_capture = 1;
      end
      default: begin
        d.acks = AckW'(urand(0, 4));
        d.answer = ANS_NONE;
        d.data_capture = (d.acks != 0) && (urand(0, 1) == 0);
      end
    endcase
    o.st = S_ACTIVE;
    o.acks_exp = int'(d.acks);
    o.ans = d.answer;
    o.grant = d.state;
    o.slot = int'(d.slot);
    o.mem_read = d.mem_read;
    o.cap = d.data_capture;
    o.needs_compack = (o.kind == K_RS) || (o.kind == K_RU);
    base = o.hold ? Never : cycle;
    for (int a = 0; a < o.acks_exp; a++) begin
      bit follows = o.cap && (o.ans != ANS_WB_PULL) && (a == 0) && (urand(0, 2) != 0);
      if (follows) begin
        o.cap_data = 1;
        add_event(base + urand(2, delay_max), E_DATA, id, 0);
        add_event(base + urand(2, delay_max), E_DATA, id, 1);
      end
      add_event(base + urand(2, delay_max), E_ACK, id, follows);
    end
    if (o.mem_read) add_event(base + urand(3, delay_max), E_SENT, id, 0);
    if (o.needs_compack && !o.manual_compack && o.ans == ANS_NONE && !o.mem_read) begin
      add_event(base + urand(1, delay_max), E_COMPACK, id, 0);
    end
    ops[id] = o;
    actives++;
    activated.push_back(id);
    mark_done(id);
  endtask

  task automatic release_hold(int id);
    ops[id].hold = 0;
    foreach (events[i]) begin
      if (events[i].id == id && events[i].due >= Never) events[i].due = cycle + longint'(i % 3);
    end
  endtask

  // ingress requests
  task automatic push_core(int li, kind_e kind, int core);
    req_flit_t r;
    r = '0;
    r.op = (kind == K_RU) ? REQ_READ_UNIQUE : REQ_READ_SHARED;
    r.src = CoreW'(core);
    r.txn = TxnW'($urandom);
    r.addr = {line_of(li), 6'd0};
    core_q.push_back(r);
    mark_id = next_id;
  endtask

  task automatic push_notice(int li, kind_e kind, int core);
    req_flit_t r;
    r = '0;
    r.op = (kind == K_WB) ? REQ_WRITEBACK : REQ_EVICT;
    r.src = CoreW'(core);
    r.addr = {line_of(li), 6'd0};
    evict_q.push_back(r);
  endtask

  function automatic int find_line_op(int li, mstate_e st, int min_id);
    foreach (ops[id]) begin
      if (id >= min_id && ops[id].line_idx == li && ops[id].st == st) return id;
    end
    return -1;
  endfunction

  // ingress and pipeline inputs
  assign ing_trk_core_valid = !in_reset && (core_q.size() != 0);
  assign ing_trk_core_req = (core_q.size() != 0) ? core_q[0] : '0;
  assign ing_trk_evict_valid = !in_reset && (evict_q.size() != 0);
  assign ing_trk_evict_req = (evict_q.size() != 0) ? evict_q[0] : '0;
  assign dir_trk_hazard_d4 = p_valid[4] && p_haz[4];
  assign dir_trk_bi_claim_d4 = p_valid[4] && !p_haz[4] && p_vic[4] && !p_rep[4] && trk_dir_bi_avail &&
      (p_issue[4].lock_owned || !trk_dir_lock_held_d4);
  assign dir_trk_bi_line_d4 = line_of(p_vline[4]);

  initial begin
    clk = 0;
    forever #5 clk = !clk;
  end

  // per-cycle model
  always @(posedge clk) begin
    if (!in_reset) begin
      cycle++;
      step();
    end
  end

  task automatic step();
    int id;
    dir_trk_disp_t d;
    dir_trk_disp_t dbi;
    bit claim;

    // answers
    if (trk_out_rsp_valid && out_trk_rsp_ready) begin
      rspo_flit_t f = trk_out_rsp_flit;
      id = htag_id[f.htag];
      if (id < 0) fail($sformatf("answer for unknown htag %0h", f.htag));
      if (ops[id].st != S_ACTIVE || ops[id].ans == ANS_NONE || ops[id].ans_seen)
        fail("unexpected answer");
      if (f.dst != ops[id].core || f.txn != ops[id].txn || f.line != line_of(ops[id].line_idx))
        fail("answer fields");
      case (ops[id].ans)
        ANS_GRANT: if (f.op != RSPO_GRANT || f.state != ops[id].grant) fail("grant answer");
        ANS_COMP: if (f.op != RSPO_COMP) fail("comp answer");
        ANS_EVICT_ACK: if (f.op != RSPO_EVICT_ACK) fail("evict ack answer");
        ANS_WB_DONE: if (f.op != RSPO_WB_DONE) fail("wb done answer");
        default: if (f.op != RSPO_WB_PULL || f.slot != WdbW'(ops[id].slot)) fail("wb pull answer");
      endcase
      if ((ops[id].ans == ANS_GRANT || ops[id].ans == ANS_COMP) && ops[id].acks_sent != ops[id].acks_exp) begin
        fail("grant or comp before the last ack");
      end
      ops[id].ans_seen = 1;
      if (ops[id].ans == ANS_WB_PULL) begin
        longint base = ops[id].hold ? Never : cycle;
        add_event(base + urand(2, delay_max), E_DATA, id, 0);
        add_event(base + urand(2, delay_max), E_DATA, id, 1);
      end
      if (ops[id].needs_compack && !ops[id].manual_compack)
        add_event(cycle + urand(1, 20), E_COMPACK, id, 0);
      mark_done(id);
    end

    // memory writes
    if (trk_mem_wr_valid && mem_trk_wr_ready) begin
      int hit = -1;
      foreach (ops[k]) begin
        if (ops[k].cap && !ops[k].wr_seen && ops[k].st == S_ACTIVE && WdbW'(ops[k].slot) == trk_mem_wr_req.slot &&
            line_of(
                ops[k].line_idx
            ) == trk_mem_wr_req.line) begin
          hit = k;
        end
      end
      if (hit < 0) fail("memory write with no capture");
      if (trk_mem_wr_req.write != (ops[hit].beats_sent == 2)) fail("memory write flag");
      if (!trk_mem_wr_req.write && (ops[hit].cap_data || ops[hit].acks_sent != ops[hit].acks_exp)) begin
        fail("slot released while data may come");
      end
      ops[hit].wr_seen = 1;
      mark_done(hit);
    end

    // spare reservation never takes the last eviction-class trackers
    if (trk_dir_bi_avail && (!spare_seen || trk_dir_bi_htag != spare_htag_seen)) begin
      int t = int'(trk_dir_bi_htag[TrkW-1:0]);
      if (spare_seen && htag_id[spare_htag_seen] < 0 && trk_dir_bi_htag != spare_htag_seen) begin
        // the previous spare was never claimed, so it cannot change
        fail("spare changed without a claim");
      end
      if (live_class(1) + 1 > int'(ctrl_trk_quota.evict) - int'(EvictKeepFromBi))
        fail("spare takes a kept tracker");
      if (last_gen[t] == trk_dir_bi_htag[TrkW]) fail("spare generation did not toggle");
      last_gen[t] = trk_dir_bi_htag[TrkW];
      spare_seen = 1;
      spare_htag_seen = trk_dir_bi_htag;
    end

    // d5 back to the pipeline outputs of last cycle are replaced below
    dir_trk_disp_valid_d5 <= 1'b0;
    dir_trk_bi_valid_d5   <= 1'b0;

    // d4 outcome
    claim = dir_trk_bi_claim_d4;
    if (p_valid[4]) begin
      dir_issue_t is = p_issue[4];
      int li = idx_of(is.line);
      id = p_id[4];
      d = '0;
      d.trk = is.trk;
      d.set = la_set(is.line);
      if (p_haz[4]) begin
        d.disp = DISP_REPLAY;
        if (ops[id].st == S_ISSUED && is.lock_owned) fail("owned flag on unlocked op");
      end else if (is.lock_owned) begin
        if (trk_dir_lock_held_d4) fail("held reported for an owned op");
        if (ops[id].st != S_HEAD || chain[li][0] != id) fail("owned op is not the head");
        if (p_rep[4] || (p_vic[4] && !trk_dir_bi_avail)) d.disp = DISP_REPLAY;
        else make_active(id, d);
      end else if (trk_dir_lock_held_d4) begin
        if (chain[li].size() == 0) fail("held reported for a free line");
        d.disp = DISP_CHAINED;
        ops[id].st = S_CHAINED;
        ops[id].chained_once = 1;
        if (ops[id].kind == K_EVICT || ops[id].kind == K_WB) begin
          ops[id].flex = op_done(chain[li][0]) && (chain[li].size() > 1);
          chain[li].insert(1, id);
        end else begin
          chain[li].push_back(id);
        end
      end else begin
        drop_done(li, -1);
        chain[li].push_back(id);
        ops[id].st = S_HEAD;
        if (p_rep[4] || (p_vic[4] && !trk_dir_bi_avail)) d.disp = DISP_REPLAY;
        else make_active(id, d);
      end
      if (d.disp == DISP_REPLAY) d.way = WayW'(li % LineTags);
      dir_trk_disp_valid_d5 <= 1'b1;
      dir_trk_disp_d5 <= d;
    end

    // back-invalidation claim
    if (claim) begin
      int  vi = p_vline[4];
      op_t o;
      if (!line_free_long(vi)) fail("victim line still locked");
      drop_done(vi, -1);
      o = blank_op();
      o.line_idx = vi;
      o.kind = K_BI;
      o.htag = trk_dir_bi_htag;
      o.st = S_HEAD;
      o.born = cycle;
      o.done_at = -1;
      id = next_id++;
      ops[id] = o;
      htag_id[o.htag] = id;
      chain[vi].push_back(id);
      make_active(id, dbi);
      dbi.trk = o.htag[TrkW-1:0];
      dir_trk_bi_valid_d5 <= 1'b1;
      dir_trk_bi_d5 <= dbi;
      spare_seen = 0;
    end

    // pipeline shift
    for (int s = 5; s > 2; s--) begin
      p_valid[s] <= p_valid[s-1];
      p_issue[s] <= p_issue[s-1];
      p_haz[s] <= p_haz[s-1];
      p_vic[s] <= p_vic[s-1];
      p_rep[s] <= p_rep[s-1];
      p_vline[s] <= p_vline[s-1];
      p_id[s] <= p_id[s-1];
    end
    p_valid[2] <= trk_dir_issue_valid_d1;
    if (trk_dir_issue_valid_d1) issue_seen();

    // ingress handshakes
    alloc_pend <= 1'b0;
    if (trk_ing_core_ready) begin
      if (!ing_trk_core_valid) fail("core ready without valid");
      alloc_pend <= 1'b1;
      alloc_pend_cls <= CLS_CORE;
      alloc_pend_req <= core_q[0];
      if (live_class(0) >= int'(ctrl_trk_quota.core)) fail("core quota exceeded");
      if (live_class(
              0
          ) + 1 + int'(ReserveIo) + ((live_class(
              1
          ) > int'(ReserveEvict)) ? live_class(
              1
          ) : int'(ReserveEvict)) > NumTrk) begin
        fail("core allocation takes a reserve");
      end
      core_q_head_line = core_q[0].addr[PaW-1:LineOffW];
      void'(core_q.pop_front());
      core_fire_count++;
    end
    if (trk_ing_evict_ready) begin
      if (!ing_trk_evict_valid) fail("evict ready without valid");
      if (trk_ing_core_ready) fail("two allocations in one cycle");
      alloc_pend <= 1'b1;
      alloc_pend_cls <= CLS_EVICT;
      alloc_pend_req <= evict_q[0];
      if (live_class(1) + (trk_dir_bi_avail ? 1 : 0) >= int'(ctrl_trk_quota.evict))
        fail("evict quota exceeded");
      void'(evict_q.pop_front());
    end

    if (trigger_count > 0) begin
      trigger_count--;
      if (trigger_count == 0) begin
        deliver_now(E_COMPACK, trigger_id, 0);
        trigger_id = -1;
        trigger_stage = -1;
      end
    end
    if (trk_ing_core_ready && trigger_stage == 0 && idx_of(core_q_head_line) == trigger_line) begin
      deliver_now(E_COMPACK, trigger_id, 0);
      trigger_id = -1;
      trigger_stage = -1;
    end
    deliver();
    traffic();

    out_trk_rsp_ready <= (urand(1, 100) <= ready_pct);
    mem_trk_wr_ready  <= (urand(1, 100) <= ready_pct);

    // bound on every transaction
    foreach (ops[k]) begin
      if (ops[k].done_at < 0 && !ops[k].hold && cycle - ops[k].born > OpBound) begin
        $display(
            "dut: valid %0d head %0d lkvalid %0d rq %0d stage %0d %0h finished %0d used %0d %0d free %0d spare %0d",
            u_dut.trk_valid_q[ops[k].htag[6:0]], u_dut.u_lock.lk_head_q[ops[k].htag[6:0]],
            u_dut.u_lock.lk_valid_q[ops[k].htag[6:0]], u_dut.trk_reissue_q[ops[k].htag[6:0]],
            u_dut.stage_valid_q, u_dut.stage_issue_q.trk, u_dut.state_finished[ops[k].htag[6:0]],
            u_dut.used_core_q, u_dut.used_evict_q, u_dut.free_count_q, u_dut.spare_valid_q);
        fail($sformatf(
             "op %0d htag %0h line %0d stuck in state %0d",
             k,
             ops[k].htag,
             ops[k].line_idx,
             ops[k].st
             ));
      end
    end
  endtask

  // operation seen in d1
  task automatic issue_seen();
    dir_issue_t is = trk_dir_issue_d1;
    int li = idx_of(is.line);
    int id;
    int vi = -1;
    bit haz = 0;
    if (li < 0) fail("issue of an unknown line");
    if (alloc_pend) begin
      op_t o;
      int  t = int'(is.trk);
      if (is.lock_owned) fail("new allocation issued as owned");
      if (is.line != alloc_pend_req.addr[PaW-1:LineOffW] || is.req_core != alloc_pend_req.src ||
          is.req_txn != alloc_pend_req.txn || is.cls != alloc_pend_cls) begin
        fail("issue does not match the accepted request");
      end
      if (last_gen[t] == is.gen) fail("generation did not toggle");
      last_gen[t] = is.gen;
      if (htag_id[{is.gen, is.trk}] >= 0 && !op_done(htag_id[{is.gen, is.trk}]))
        fail("htag still in use");
      o = blank_op();
      o.line_idx = li;
      o.core = is.req_core;
      o.txn = is.req_txn;
      o.htag = {is.gen, is.trk};
      case (alloc_pend_req.op)
        REQ_READ_UNIQUE: o.kind = K_RU;
        REQ_EVICT: o.kind = K_EVICT;
        REQ_WRITEBACK: o.kind = K_WB;
        default: o.kind = K_RS;
      endcase
      if (o.kind == K_RS && is.op != OP_READ_SHARED) fail("op map");
      if (o.kind == K_RU && is.op != OP_READ_UNIQUE) fail("op map");
      if (o.kind == K_EVICT && is.op != OP_EVICT) fail("op map");
      if (o.kind == K_WB && is.op != OP_WRITEBACK) fail("op map");
      o.st = S_ISSUED;
      o.born = cycle;
      o.done_at = -1;
      o.manual_compack = directed && manual_next;
      o.hold = directed && hold_next;
      id = next_id++;
      ops[id] = o;
      if (htag_id[o.htag] >= 0) begin
        int old = htag_id[o.htag];
        if (!op_done(old)) fail("htag reused");
      end
      htag_id[o.htag] = id;
      allocs++;
    end else begin
      id = htag_id[{is.gen, is.trk}];
      if (id < 0) fail("re-issue of an unknown htag");
      case (ops[id].st)
        S_ISSUED: if (is.lock_owned) fail("replayed op without lock issued as owned");
        S_HEAD:   if (!is.lock_owned) fail("head re-issued without lock");
        S_CHAINED: begin
          int pos;
          if (!is.lock_owned) fail("woken op issued without lock");
          pos = -1;
          foreach (chain[li][k]) if (chain[li][k] == id) pos = k;
          if (pos < 0) fail("woken op not in its chain");
          // notices that entered while the head released sit behind the woken op
          while (pos > 1 && ops[chain[li][pos-1]].flex) begin
            int n = chain[li][pos-1];
            chain[li].delete(pos - 1);
            chain[li].insert(pos, n);
            ops[n].flex = 0;
            pos--;
          end
          drop_done(li, pos);
          if (chain[li][0] != id) fail("woken out of chain order");
          ops[id].st   = S_HEAD;
          ops[id].flex = 0;
        end
        default:  fail("active op issued again");
      endcase
    end

    // set hazard and victim
    for (int s = 2; s <= 5; s++) begin
      if (p_valid[s] && la_set(p_issue[s].line) == la_set(is.line)) haz = 1;
    end
    if (!directed && urand(1, 100) <= replay_pct) haz = 1;
    if ((force_victim || !directed) && !haz && (force_victim || urand(1, 100) <= victim_pct)) begin
      int base = (li / LineTags) * LineTags;
      for (int k = ReqTags; k < LineTags; k++) begin
        if (line_free_long(base + k)) vi = base + k;
      end
    end
    if (vi >= 0) force_victim = 0;
    if (trigger_stage >= 1 && li == trigger_line && trigger_id >= 0) begin
      trigger_count = trigger_stage;
    end
    p_issue[2] <= is;
    p_haz[2] <= haz;
    p_vic[2] <= (vi >= 0);
    p_vline[2] <= (vi >= 0) ? vi : 0;
    p_rep[2] <= !directed && (urand(1, 100) <= replay_pct);
    p_id[2] <= id;
  endtask

  // response-side events, one per port per cycle
  task automatic deliver();
    bit ack_done = 0;
    bit ck_done = 0;
    bit dat_done = 0;
    bit sent_done = 0;
    rsp_trk_ack_valid <= 1'b0;
    rsp_trk_compack_valid <= 1'b0;
    rsp_trk_data_valid <= 1'b0;
    mem_trk_sent_valid <= 1'b0;
    for (int i = 0; i < events.size(); i++) begin
      ev_t e = events[i];
      bit  take = 0;
      if (e.due > cycle || !ops.exists(e.id)) continue;
      case (e.kind)
        E_ACK:
        if (!ack_done) begin
          snp_ack_t a;
          a = '0;
          a.htag = ops[e.id].htag;
          a.held = 1'b1;
          a.data_follows = e.flag;
          rsp_trk_ack_valid <= 1'b1;
          rsp_trk_ack <= a;
          ops[e.id].acks_sent++;
          ack_done = 1;
          take = 1;
        end
        E_COMPACK:
        if (!ck_done) begin
          rsp_trk_compack_valid <= 1'b1;
          rsp_trk_compack_htag  <= ops[e.id].htag;
          ops[e.id].compack_sent = 1;
          ck_done = 1;
          take = 1;
        end
        E_DATA:
        if (!dat_done) begin
          rsp_trk_data_valid <= 1'b1;
          rsp_trk_data_htag  <= ops[e.id].htag;
          rsp_trk_data_beat  <= e.flag;
          ops[e.id].beats_sent++;
          dat_done = 1;
          take = 1;
        end
        default:
        if (!sent_done) begin
          mem_trk_sent_valid <= 1'b1;
          mem_trk_sent_trk   <= ops[e.id].htag[TrkW-1:0];
          ops[e.id].mem_sent = 1;
          if (ops[e.id].needs_compack && !ops[e.id].manual_compack && ops[e.id].ans == ANS_NONE) begin
            add_event(cycle + urand(2, 20), E_COMPACK, e.id, 0);
          end
          sent_done = 1;
          take = 1;
        end
      endcase
      if (take) begin
        mark_done(e.id);
        events.delete(i);
        i--;
      end
    end
  endtask

  task automatic deliver_now(ev_kind_e kind, int id, bit flag);
    add_event(cycle, kind, id, flag);
  endtask

  // random traffic
  task automatic traffic();
    if (directed || reqs_made >= num_reqs) return;
    if (core_q.size() < 4 && urand(1, 100) <= 60) begin
      int li = (urand(0, NumSets - 1) * LineTags) + urand(0, ReqTags - 1);
      push_core(li, (urand(0, 1) == 0) ? K_RS : K_RU, urand(0, NumCores - 1));
      reqs_made++;
    end
    if (evict_q.size() < 4 && urand(1, 100) <= 30) begin
      int li = (urand(0, NumSets - 1) * LineTags) + urand(0, ReqTags - 1);
      push_notice(li, (urand(0, 1) == 0) ? K_EVICT : K_WB, urand(0, NumCores - 1));
      reqs_made++;
    end
    if (mode == "quota" && urand(1, 400) == 1) begin
      logic [QuotaW-1:0] choices[3] = '{7'd64, 7'd24, 7'd80};
      logic [QuotaW-1:0] evict_choices[3] = '{7'd16, 7'd10, 7'd24};
      ctrl_trk_quota.core  <= choices[urand(0, 2)];
      ctrl_trk_quota.evict <= evict_choices[urand(0, 2)];
    end
  endtask

  function automatic bit model_empty();
    foreach (ops[k]) if (!op_done(k)) return 0;
    return (core_q.size() == 0) && (evict_q.size() == 0);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_state(int li, mstate_e st, output int id);
    int min_id = mark_id;
    id = -1;
    for (int w = 0; w < 2000 && id < 0; w++) begin
      @(posedge clk);
      #1;
      id = find_line_op(li, st, min_id);
    end
    if (id < 0) fail($sformatf("line %0d never reached state %0d", li, st));
  endtask

  task automatic drain();
    for (int w = 0; w < max_cycles && !model_empty(); w++) @(posedge clk);
    if (!model_empty()) fail("traffic did not drain");
    wait_cycles(60);
    if (u_dut.trk_valid_q != (NumTrk'(1) << u_dut.spare_trk_q)) fail("trackers left after drain");
    if (u_dut.u_lock.cmp_valid_q != '0) fail("completion entries left after drain");
  endtask

  task automatic settle();
    for (int w = 0; w < 5000 && !model_empty(); w++) @(posedge clk);
    if (!model_empty()) begin
      foreach (ops[k])
      if (!op_done(k))
        $display(
            "open op %0d kind %0d htag %0h st %0d acks %0d/%0d ans %0d seen %0d mem %0d/%0d cap %0d wr %0d ck %0d/%0d hold %0d",
            k,
            ops[k].kind,
            ops[k].htag,
            ops[k].st,
            ops[k].acks_sent,
            ops[k].acks_exp,
            ops[k].ans,
            ops[k].ans_seen,
            ops[k].mem_read,
            ops[k].mem_sent,
            ops[k].cap,
            ops[k].wr_seen,
            ops[k].needs_compack,
            ops[k].compack_sent,
            ops[k].hold
        );
      fail("directed step did not finish");
    end
    wait_cycles(40);
  endtask

  task automatic set_force(int acks, ans_e ans, bit mem);
    force_on   = 1;
    force_acks = acks;
    force_ans  = ans;
    force_mem  = mem;
  endtask

  // release of a completion entry in d1 to d3 of a follower on the same line
  task automatic dir_release_race();
    int a, b;
    for (int v = 0; v < 3; v++) begin
      int li = v * LineTags;
      manual_next = 1;
      set_force(0, ANS_NONE, 1);
      push_core(li, K_RS, 1);
      wait_state(li, S_ACTIVE, a);
      for (int w = 0; w < 200 && u_dut.u_lock.cmp_valid_q == '0; w++) @(posedge clk);
      if (u_dut.u_lock.cmp_valid_q == '0) fail("no completion entry taken");
      wait_cycles(5);
      trigger_id = a;
      trigger_line = li;
      trigger_stage = v;
      set_force(0, ANS_GRANT, 0);
      manual_next = 0;
      push_core(li, K_RU, 2);
      wait_state(li, S_ACTIVE, b);
      if (ops[b].chained_once != (v == 2)) begin
        fail($sformatf("release in stage d%0d: follower chained %0d", v + 1, ops[b].chained_once));
      end
      settle();
    end
  endtask

  // compack ahead of the last snoop ack frees without a completion entry
  task automatic dir_compack_first();
    int a, b;
    bit used_cmp;
    int li = 3 * LineTags + 1;
    manual_next = 1;
    hold_next   = 1;
    set_force(2, ANS_NONE, 0);
    push_core(li, K_RS, 7);
    wait_state(li, S_ACTIVE, a);
    hold_next = 0;
    deliver_now(E_COMPACK, a, 0);
    wait_cycles(4);
    release_hold(a);
    used_cmp = 0;
    for (int w = 0; w < 60; w++) begin
      @(posedge clk);
      if (u_dut.u_lock.cmp_valid_q != '0) used_cmp = 1;
    end
    if (used_cmp) fail("completion entry taken although the compack was in");
    manual_next = 0;
    set_force(1, ANS_GRANT, 0);
    push_core(li, K_RU, 8);
    wait_state(li, S_ACTIVE, b);
    if (ops[b].chained_once) fail("follower chained behind a released line");
    settle();
  endtask

  // notices run ahead of the requests queued behind the head
  task automatic dir_notice_order();
    int a, b, c, n1, n2;
    int start;
    int got[$];
    int li = 5 * LineTags + 2;
    manual_next = 0;
    hold_next   = 1;
    set_force(1, ANS_GRANT, 0);
    push_core(li, K_RU, 1);
    wait_state(li, S_ACTIVE, a);
    hold_next = 0;
    set_force(0, ANS_NONE, 1);
    push_core(li, K_RS, 2);
    wait_state(li, S_CHAINED, b);
    push_core(li, K_RS, 3);
    for (int w = 0; w < 100; w++) @(posedge clk);
    push_notice(li, K_EVICT, 4);
    wait_cycles(20);
    push_notice(li, K_WB, 5);
    wait_cycles(20);
    c  = -1;
    n1 = -1;
    n2 = -1;
    foreach (ops[k]) begin
      if (ops[k].line_idx == li && ops[k].kind == K_RS && k != b) c = k;
      if (ops[k].line_idx == li && ops[k].kind == K_EVICT) n1 = k;
      if (ops[k].line_idx == li && ops[k].kind == K_WB) n2 = k;
    end
    if (c < 0 || n1 < 0 || n2 < 0) fail("notice order setup");
    start = activated.size();
    release_hold(a);
    settle();
    for (int k = start; k < activated.size(); k++) got.push_back(activated[k]);
    if (got.size() != 4 || got[0] != n2 || got[1] != n1 || got[2] != b || got[3] != c) begin
      fail($sformatf("activation order %p, expected %0d %0d %0d %0d", got, n2, n1, b, c));
    end
  endtask

  // a tracker is not reallocated while a completion entry holds its next htag
  task automatic dir_htag_block();
    int o1, o2, o3, o4;
    logic [HtagW-1:0] h1;
    manual_next = 1;
    set_force(0, ANS_NONE, 1);
    push_core(7 * LineTags, K_RS, 1);
    wait_state(7 * LineTags, S_ACTIVE, o1);
    h1 = ops[o1].htag;
    wait_cycles(60);
    push_core(8 * LineTags, K_RS, 2);
    wait_state(8 * LineTags, S_ACTIVE, o2);
    if (ops[o2].htag[TrkW-1:0] != h1[TrkW-1:0] || ops[o2].htag[TrkW] == h1[TrkW]) begin
      fail("lowest tracker not reused with the other generation");
    end
    wait_cycles(60);
    push_core(9 * LineTags, K_RS, 3);
    wait_state(9 * LineTags, S_ACTIVE, o3);
    if (ops[o3].htag[TrkW-1:0] == h1[TrkW-1:0])
      fail("tracker allocated onto an htag held by a completion entry");
    deliver_now(E_COMPACK, o1, 0);
    wait_cycles(60);
    push_core(10 * LineTags, K_RS, 4);
    wait_state(10 * LineTags, S_ACTIVE, o4);
    if (ops[o4].htag != h1) fail("freed htag not reused");
    wait_cycles(60);
    deliver_now(E_COMPACK, o2, 0);
    wait_cycles(2);
    deliver_now(E_COMPACK, o3, 0);
    wait_cycles(2);
    deliver_now(E_COMPACK, o4, 0);
    settle();
  endtask

  // the spare never takes the last eviction-class trackers
  task automatic dir_spare_limit();
    int held_ops [$];
    int accepted;
    int a;
    manual_next = 0;
    hold_next   = 1;
    for (int k = 0; k < 18; k++) push_notice((k % NumSets) * LineTags + 3 + (k / NumSets), K_WB, k);
    wait_cycles(300);
    foreach (ops[k]) if (ops[k].kind == K_WB) held_ops.push_back(k);
    accepted = held_ops.size();
    if (accepted != int'(QuotaEvictDefault) - 1) fail($sformatf("%0d notices accepted", accepted));
    if (!trk_dir_bi_avail) fail("spare lost while notices fill the class");
    hold_next = 0;
    force_victim = 1;
    set_force(0, ANS_GRANT, 0);
    manual_next = 0;
    push_core(15 * LineTags + 4, K_RS, 30);
    wait_state(15 * LineTags + 4, S_ACTIVE, a);
    wait_cycles(200);
    if (trk_dir_bi_avail) fail("spare refilled into the kept trackers");
    foreach (held_ops[k]) begin
      release_hold(held_ops[k]);
      wait_cycles(30);
    end
    hold_next = 0;
    settle();
    if (!trk_dir_bi_avail) fail("spare not refilled");
  endtask

  task automatic run_directed();
    trigger_stage = -1;
    trigger_id = -1;
    delay_max = 10;
    dir_release_race();
    dir_compack_first();
    dir_notice_order();
    dir_htag_block();
    dir_spare_limit();
    drain();
  endtask

  initial begin
    test_name = "trk";
    mode = "rand";
    seed = 1;
    num_reqs = 3000;
    max_cycles = 200000;
    replay_pct = 8;
    victim_pct = 15;
    ready_pct = 70;
    delay_max = 40;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("reqs=%d", num_reqs));
    void'($value$plusargs("delay=%d", delay_max));
    $display("%s seed %0d mode %s", test_name, seed, mode);
    void'($urandom(seed));
    directed = (mode == "lock");
    trigger_stage = -1;
    trigger_id = -1;
    trigger_line = -1;
    if (directed) ready_pct = 100;
    for (int i = 0; i < 256; i++) htag_id[i] = -1;
    last_gen = '0;
    in_reset = 1;
    rst_n = 0;
    dir_trk_init_done = 0;
    ctrl_trk_quota.core = QuotaCoreDefault;
    ctrl_trk_quota.io = QuotaIoDefault;
    ctrl_trk_quota.evict = QuotaEvictDefault;
    snp_trk_ready = 1;
    out_trk_rsp_ready = 1;
    mem_trk_wr_ready = 1;
    rsp_trk_ack_valid = 0;
    rsp_trk_ack = '0;
    rsp_trk_compack_valid = 0;
    rsp_trk_compack_htag = '0;
    rsp_trk_data_valid = 0;
    rsp_trk_data_htag = '0;
    rsp_trk_data_beat = 0;
    mem_trk_sent_valid = 0;
    mem_trk_sent_trk = '0;
    dir_trk_disp_valid_d5 = 0;
    dir_trk_disp_d5 = '0;
    dir_trk_bi_valid_d5 = 0;
    dir_trk_bi_d5 = '0;
    alloc_pend = 0;
    for (int s = 2; s <= 5; s++) begin
      p_valid[s] = 0;
      p_issue[s] = '0;
      p_haz[s] = 0;
      p_vic[s] = 0;
      p_rep[s] = 0;
      p_vline[s] = 0;
      p_id[s] = 0;
    end
    wait_cycles(3);
    rst_n = 1;
    wait_cycles(2);
    in_reset = 0;
    wait_cycles(5);
    dir_trk_init_done <= 1;
    if (directed) begin
      run_directed();
    end else begin
      for (int w = 0; w < max_cycles && reqs_made < num_reqs; w++) begin
        @(posedge clk);
        if (mode == "quota") snp_trk_ready <= (urand(0, 9) != 0);
      end
      snp_trk_ready <= 1;
      ctrl_trk_quota.core <= QuotaCoreDefault;
      ctrl_trk_quota.evict <= QuotaEvictDefault;
      drain();
      if (trk_ing_core_free != QuotaCoreDefault) fail("core free count after drain");
      if (!trk_dir_bi_avail) fail("no spare after drain");
    end
    $display("%s allocations %0d activations %0d cycles %0d", test_name, allocs, actives, cycle);
    $display("RESULT %s PASS", test_name);
    $finish;
  end

  // watchdog
  initial begin
    int limit;
    limit = 400000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $display("RESULT %s FAIL watchdog", test_name);
    $fatal(1, "watchdog");
  end

endmodule
