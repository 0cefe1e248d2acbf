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
    S_ACTIVE,
    S_RESOLVED
  } mstate_e;

  // part a core plays in the transaction of its line
  typedef enum int {
    P_NONE,
    P_NAMED,
    P_INV,
    P_COUNTED,
    P_FULL
  } part_e;

  // broadcast outcome chosen for the next transaction
  typedef struct {
    bit     on;
    bcast_e bc;
    int     named;
    int     inv_n;
    int     inv_core[NumPtrs];
    bit     own_v;
    int     own_c;
    int     counted;
    int     full_n;
    ans_e   ans;
    grant_e grant;
    bit     defer;
    bit     cap;
  } plan_t;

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
    bcast_e           bc;
    bit               bc_rep;
    bit               bdone;
    int               full_n;
    bit               own_v;
    int               own_c;
    bit               req_v;
    int               inv_n;
    int               inv_c[NumPtrs];
    bit               ep[NumPtrs];
    longint           ep_cyc[NumPtrs];
    bit               arr[NumPtrs];
    bit               defer;
    bit               rd_seen;
    ans_e             exp_ans;
    logic [HtagW-1:0] exp_htag;
    int               exp_slot;
    int               park_head;
    int               park_ptr;
    bit               manual_bcast;
    bit               needs_victim;
  } op_t;

  typedef enum int {
    E_ACK,
    E_COMPACK,
    E_DATA,
    E_SENT,
    E_BCAST,
    E_BDONE,
    E_NOTICE
  } ev_kind_e;

  typedef struct {
    longint   due;
    ev_kind_e kind;
    int       id;
    bit       flag;
    int       core;
    bit       ep;
    bit       offer;
    int       li;
  } ev_t;

  // dut ports
  logic                                  clk;
  logic                                  rst_n;
  logic                                  dir_trk_init_done;
  quota_t                                ctrl_trk_quota;
  quota_t                                trk_ctrl_usage;
  logic          [   CoreW-1:0]          ctrl_query_core;
  logic                                  trk_ctrl_core_busy;
  logic                                  ing_trk_core_valid;
  req_flit_t                             ing_trk_core_req;
  logic                                  trk_ing_core_ready;
  logic          [  QuotaW-1:0]          trk_ing_core_free;
  logic                                  ing_trk_evict_valid;
  req_flit_t                             ing_trk_evict_req;
  logic                                  trk_ing_evict_ready;
  logic                                  snp_trk_ready;
  logic                                  trk_dir_issue_valid_d1;
  dir_issue_t                            trk_dir_issue_d1;
  logic          [ DirWays-1:0]          trk_dir_locked_ways_d2;
  logic                                  trk_dir_lock_held_d5;
  logic                                  trk_dir_bi_avail;
  logic          [   HtagW-1:0]          trk_dir_bi_htag;
  logic                                  dir_trk_hazard_d5;
  logic                                  dir_trk_bi_claim_d5;
  logic          [    SetW-1:0]          dir_trk_way_set_d5;
  logic          [    WayW-1:0]          dir_trk_way_d5;

  // no walk runs in this testbench, so its outputs are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  trk_bi_walk_ready;
  logic                                  trk_dir_pass_valid_d1;
  logic          [ DirWays-1:0]          trk_dir_walk_ways_d2;
  logic                                  trk_dir_walk_room;
  logic                                  trk_bi_walk_room;
  logic          [  QuotaW-1:0]          trk_bi_walk_held;
  logic                                  trk_bi_walk_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     LaW-1:0]          dir_trk_bi_line_d5;
  logic                                  dir_trk_disp_valid_d6;
  dir_trk_disp_t                         dir_trk_disp_d6;
  logic                                  dir_trk_bi_valid_d6;
  dir_trk_disp_t                         dir_trk_bi_d6;
  logic                                  dir_bi_valid_d6;
  logic                                  bi_snp_valid;
  logic                                  snp_bi_ready;
  logic                                  rsp_trk_ack_valid;
  snp_ack_t                              rsp_trk_ack;
  logic                                  rsp_trk_compack_valid;
  logic          [   HtagW-1:0]          rsp_trk_compack_htag;
  logic                                  rsp_trk_data_valid;
  logic          [   HtagW-1:0]          rsp_trk_data_htag;
  logic                                  rsp_trk_data_beat;
  logic                                  mem_trk_sent_valid;
  logic          [    TrkW-1:0]          mem_trk_sent_trk;
  logic                                  trk_mem_wr_valid;
  mem_wr_req_t                           trk_mem_wr_req;
  logic                                  mem_trk_wr_ready;
  logic                                  trk_out_rsp_valid;
  rspo_flit_t                            trk_out_rsp_flit;
  logic                                  out_trk_rsp_ready;
  logic          [NumCores-1:0]          ing_trk_evq_valid;
  logic          [NumCores-1:0][LaW-1:0] ing_trk_evq_line;
  logic          [NumCores-1:0]          ing_trk_evq_wb;
  logic                                  trk_ing_claim_valid;
  notice_claim_t                         trk_ing_claim;
  logic                                  ing_trk_claim_ready;
  logic                                  snp_trk_bcast_valid;
  logic          [   HtagW-1:0]          snp_trk_bcast_htag;
  logic          [    AckW-1:0]          snp_trk_bcast_acks;
  logic                                  snp_trk_bdone_valid;
  logic          [   HtagW-1:0]          snp_trk_bdone_htag;
  logic                                  trk_mem_rd_valid;
  mem_rd_disp_t                          trk_mem_rd;
  logic                                  mem_trk_rd_ready;

  lhn_tracker u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dir_trk_init_done     (dir_trk_init_done),
      .ctrl_trk_quota        (ctrl_trk_quota),
      .trk_ctrl_usage        (trk_ctrl_usage),
      .ctrl_query_core       (ctrl_query_core),
      .trk_ctrl_core_busy    (trk_ctrl_core_busy),
      .ing_trk_core_valid    (ing_trk_core_valid),
      .ing_trk_core_req      (ing_trk_core_req),
      .trk_ing_core_ready    (trk_ing_core_ready),
      .trk_ing_core_free     (trk_ing_core_free),
      .ing_trk_evict_valid   (ing_trk_evict_valid),
      .ing_trk_evict_req     (ing_trk_evict_req),
      .trk_ing_evict_ready   (trk_ing_evict_ready),
      .io_trk_req_valid      (1'b0),
      .io_trk_req            ('0),
      .io_trk_go_valid       (1'b0),
      .io_trk_go_tag         ('0),
      .amo_trk_done_valid    (1'b0),
      .amo_trk_done_trk      ('0),
      .mem_trk_fetch_ready   (1'b0),
      .ing_trk_evq_valid     (ing_trk_evq_valid),
      .ing_trk_evq_line      (ing_trk_evq_line),
      .ing_trk_evq_wb        (ing_trk_evq_wb),
      .trk_ing_claim_valid   (trk_ing_claim_valid),
      .trk_ing_claim         (trk_ing_claim),
      .ing_trk_claim_ready   (ing_trk_claim_ready),
      .snp_trk_bcast_valid   (snp_trk_bcast_valid),
      .snp_trk_bcast_htag    (snp_trk_bcast_htag),
      .snp_trk_bcast_acks    (snp_trk_bcast_acks),
      .snp_trk_bdone_valid   (snp_trk_bdone_valid),
      .snp_trk_bdone_htag    (snp_trk_bdone_htag),
      .trk_mem_rd_valid      (trk_mem_rd_valid),
      .trk_mem_rd            (trk_mem_rd),
      .mem_trk_rd_ready      (mem_trk_rd_ready),
      .snp_trk_ready         (snp_trk_ready),
      .trk_dir_issue_valid_d1(trk_dir_issue_valid_d1),
      .trk_dir_issue_d1      (trk_dir_issue_d1),
      .trk_dir_locked_ways_d2(trk_dir_locked_ways_d2),
      .trk_dir_lock_held_d5  (trk_dir_lock_held_d5),
      .trk_dir_bi_avail      (trk_dir_bi_avail),
      .trk_dir_bi_htag       (trk_dir_bi_htag),
      .dir_trk_hazard_d5     (dir_trk_hazard_d5),
      .dir_trk_bi_claim_d5   (dir_trk_bi_claim_d5),
      .dir_trk_bi_line_d5    (dir_trk_bi_line_d5),
      .dir_trk_bi_queue_d5   (1'b0),
      .dir_trk_bi_way_d5     ('0),
      .bi_trk_walk_valid     (1'b0),
      .bi_trk_walk           ('0),
      .trk_bi_walk_ready     (trk_bi_walk_ready),
      .trk_dir_pass_valid_d1 (trk_dir_pass_valid_d1),
      .trk_dir_walk_ways_d2  (trk_dir_walk_ways_d2),
      .trk_dir_walk_room     (trk_dir_walk_room),
      .trk_bi_walk_room      (trk_bi_walk_room),
      .trk_bi_walk_held      (trk_bi_walk_held),
      .trk_bi_walk_busy      (trk_bi_walk_busy),
      .dir_trk_disp_valid_d6 (dir_trk_disp_valid_d6),
      .dir_trk_disp_d6       (dir_trk_disp_d6),
      .dir_trk_way_set_d5    (dir_trk_way_set_d5),
      .dir_trk_way_d5        (dir_trk_way_d5),
      .dir_trk_way_line_d5   (1'b0),
      .dir_trk_bi_valid_d6   (dir_trk_bi_valid_d6),
      .dir_trk_bi_d6         (dir_trk_bi_d6),
      .dir_bi_valid_d6       (dir_bi_valid_d6),
      .bi_snp_valid          (bi_snp_valid),
      .snp_bi_ready          (snp_bi_ready),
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
  op_t                     ops               [int];
  int                      next_id;
  int                      htag_id           [     256];
  int                      chain             [NumLines] [$];
  ev_t                     events            [       $];
  req_flit_t               core_q            [       $];
  req_flit_t               evict_q           [       $];
  int                      activated         [       $];
  logic       [NumTrk-1:0] last_gen;
  logic       [ HtagW-1:0] spare_htag_seen;
  bit                      spare_seen;
  logic       [QuotaW-1:0] spare_quota_evict;
  bit                      spare_lowered;
  int                      lowered_steps;
  int                      spare_returns;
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
  bit                      victim_sticky;
  int                      force_bi_acks;
  int                      victim_q           [$];
  int                      victim_push_id;
  bit                      victim_hold;
  int                      trigger_stage;
  int                      trigger_id;
  int                      trigger_line;
  int                      trigger_count;

  // per-core eviction queue, broadcasts and notices
  bit                      nmode;
  bit                      evq_v             [NumCores];
  int                      evq_li            [NumCores];
  bit                      evq_wb            [NumCores];
  longint                  evq_off_at        [NumCores];
  int                      offer_core;
  int                      offer_rr;
  bit                      nt_busy           [NumCores];
  bit                      req_busy          [NumCores];
  int                      part_op           [NumCores];
  part_e                   part_kind         [NumCores];
  bit                      part_note         [NumCores];
  bit                      part_wb           [NumCores];
  bit                      part_data         [NumCores];
  bit                      part_answered     [NumCores];
  plan_t                   next_plan;
  plan_t                   next_bi_plan;
  int                      claim_pct;
  int                      rd_ready_pct;
  int                      note_pct;
  int                      claims;
  int                      resolves;
  int                      notice_replays;
  int                      deferred_reads;
  int                      own_notices;

  // pipeline model
  logic                    p_valid           [     2:6];
  dir_issue_t              p_issue           [     2:6];
  logic                    p_haz             [     2:6];
  logic                    p_vic             [     2:6];
  logic                    p_rep             [     2:6];
  int                      p_vline           [     2:6];
  int                      p_id              [     2:6];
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
    o.bc = BC_NONE;
    o.bc_rep = 0;
    o.bdone = 0;
    o.full_n = 0;
    o.own_v = 0;
    o.own_c = 0;
    o.req_v = 0;
    o.inv_n = 0;
    for (int i = 0; i < NumPtrs; i++) begin
      o.inv_c[i] = 0;
      o.ep[i] = 0;
      o.ep_cyc[i] = 0;
      o.arr[i] = 0;
    end
    o.defer = 0;
    o.rd_seen = 0;
    o.exp_ans = ANS_NONE;
    o.exp_htag = '0;
    o.exp_slot = 0;
    o.park_head = -1;
    o.park_ptr = 0;
    o.manual_bcast = 0;
    o.needs_victim = 0;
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

  // every notice acked with evict_pending has arrived
  function automatic bit notices_in(int id);
    for (int i = 0; i < ops[id].inv_n; i++) begin
      if (ops[id].ep[i] && !ops[id].arr[i]) return 0;
    end
    return 1;
  endfunction

  function automatic bit acks_in(int id);
    return (ops[id].acks_sent == ops[id].acks_exp) && (ops[id].bc == BC_NONE || ops[id].bc_rep);
  endfunction

  function automatic bit trk_done(int id);
    op_t o;
    o = ops[id];
    if (o.st == S_RESOLVED) return o.ans_seen;
    if (o.st != S_ACTIVE) return 0;
    if (!acks_in(id)) return 0;
    if (!notices_in(id)) return 0;
    if (o.ans != ANS_NONE && !o.ans_seen) return 0;
    if (o.defer && !o.rd_seen) return 0;
    if (o.mem_read && !o.mem_sent) return 0;
    if (o.cap && !o.wr_seen) return 0;
    return 1;
  endfunction

  function automatic bit op_done(int id);
    return trk_done(id) && (!ops[id].needs_compack || ops[id].compack_sent) &&
        (ops[id].bc == BC_NONE || ops[id].bdone);
  endfunction

  function automatic bit core_busy(int c);
    return nt_busy[c] || req_busy[c] || (part_op[c] >= 0);
  endfunction

  function automatic void mark_done(int id);
    if (ops[id].done_at < 0 && op_done(id)) begin
      ops[id].done_at = cycle;
      for (int c = 0; c < NumCores; c++) begin
        if (part_op[c] == id) part_op[c] = -1;
      end
      if (nmode && (ops[id].kind == K_RS || ops[id].kind == K_RU)) req_busy[ops[id].core] = 0;
    end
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

  // back-invalidations in flight, each from a spare that a claim took
  function automatic int live_bi();
    int n = 0;
    foreach (ops[id]) if (ops[id].kind == K_BI && !trk_done(id)) n++;
    return n;
  endfunction

  // The spare is a tracker of the eviction class, held or owed, unless a claim in this cycle
  // has already made it a back-invalidation. The classes hold at least their reserves, the
  // I/O class being idle here. The model counts only unfinished operations, so it never
  // counts more than the pool holds.
  function automatic bit pool_room_kept(bit core_issue, bit evict_issue, bit claim);
    int core_side = live_class(0) + int'(core_issue);
    int evict_side = live_class(1) + int'(evict_issue) + (claim ? 0 : 1);
    if (core_side < int'(ReserveCore)) core_side = int'(ReserveCore);
    if (evict_side < int'(ReserveEvict)) evict_side = int'(ReserveEvict);
    return core_side + int'(ReserveIo) + evict_side <= NumTrk;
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
    e.due   = due;
    e.kind  = kind;
    e.id    = id;
    e.flag  = flag;
    e.core  = 0;
    e.ep    = 0;
    e.offer = 1;
    e.li    = 0;
    events.push_back(e);
  endfunction

  function automatic void add_core_event(longint due, ev_kind_e kind, int id, bit flag, int core,
                                         bit ep, bit offer);
    ev_t e;
    e.due   = due;
    e.kind  = kind;
    e.id    = id;
    e.flag  = flag;
    e.core  = core;
    e.ep    = ep;
    e.offer = offer;
    e.li    = (id >= 0 && ops.exists(id)) ? ops[id].line_idx : 0;
    events.push_back(e);
  endfunction

  // transaction outcome chosen for an operation that becomes active
  task automatic make_active(int id, output dir_trk_disp_t d);
    op_t o;
    longint base;
    o = ops[id];
    if (o.st == S_ACTIVE) fail($sformatf("op %0d htag %0h became active twice", id, o.htag));
    if (nmode && (o.kind == K_RS || o.kind == K_RU || o.kind == K_BI)) begin
      make_plan_active(id, d);
      return;
    end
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
        if (force_bi_acks >= 0) begin
          d.acks = AckW'(force_bi_acks);
          d.data_capture = 0;
        end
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

  function automatic int pick_free(int not_core);
    int start = urand(0, NumCores - 1);
    for (int k = 0; k < NumCores; k++) begin
      int c = (start + k) % NumCores;
      if (c != not_core && !core_busy(c)) return c;
    end
    return -1;
  endfunction

  // random broadcast outcome, from the home action tables
  function automatic plan_t empty_plan();
    plan_t pl;
    pl.on = 0;
    pl.bc = BC_NONE;
    pl.named = 0;
    pl.inv_n = 0;
    for (int i = 0; i < NumPtrs; i++) pl.inv_core[i] = 0;
    pl.own_v = 0;
    pl.own_c = 0;
    pl.counted = 0;
    pl.full_n = 0;
    pl.ans = ANS_NONE;
    pl.grant = GRANT_S;
    pl.defer = 0;
    pl.cap = 0;
    return pl;
  endfunction

  // a notice from a core outside the next transaction's plan is still on its way for
  // this line, so that transaction must not broadcast
  function automatic bit line_notice_pending(int li);
    for (int c = 0; c < NumCores; c++) if (evq_v[c] && evq_li[c] == li) return 1;
    // a notice taken from the queue in the last cycle has left evq_v but is not an op yet
    if (alloc_pend && alloc_pend_cls == CLS_EVICT &&
        idx_of(alloc_pend_req.addr[PaW-1:LineOffW]) == li)
      return 1;
    foreach (ops[k]) begin
      if ((ops[k].kind == K_EVICT || ops[k].kind == K_WB) && ops[k].line_idx == li && !op_done(k))
        return 1;
    end
    foreach (events[i]) if (events[i].kind == E_NOTICE && events[i].li == li) return 1;
    return 0;
  endfunction

  function automatic plan_t random_plan(kind_e kind, int req, int li);
    plan_t pl;
    int form = urand(0, 2);
    pl = empty_plan();
    if (line_notice_pending(li)) form = 0;
    pl.on = 1;
    pl.bc = BC_NONE;
    pl.ans = ANS_NONE;
    pl.grant = GRANT_S;
    if (kind == K_RS && form == 1) form = 0;
    if (directed) form = 0;
    case (form)
      0: begin
        if (kind == K_RS) begin
          pl.named = directed ? 0 : urand(0, 1);
          pl.grant = (pl.named != 0) ? GRANT_S : GRANT_E;
          pl.ans   = ANS_NONE;
        end else begin
          pl.inv_n = directed ? 0 : urand(0, 3);
          pl.ans   = (kind == K_BI) ? ANS_NONE : ((urand(0, 1) == 0) ? ANS_GRANT : ANS_NONE);
          pl.grant = GRANT_E;
          pl.cap   = (kind == K_BI) && (pl.inv_n != 0);
        end
      end
      1: begin
        int sub = urand(0, 2);
        pl.bc = BC_COUNTED;
        pl.counted = urand(1, 5);
        pl.grant = GRANT_M;
        if (kind == K_BI) begin
          if (sub != 0) begin
            pl.own_v = 1;
            pl.inv_n = 1;
            pl.cap   = 1;
          end
        end else if (sub == 0) begin
          pl.defer = 1;
        end else if (sub == 1) begin
          pl.own_v = 1;
          pl.own_c = req;
          pl.ans   = ANS_GRANT;
        end else begin
          pl.own_v = 1;
          pl.inv_n = 1;
          pl.ans   = ANS_COMP;
        end
      end
      default: begin
        pl.bc = BC_FULL;
        pl.full_n = urand(1, 5);
        pl.cap = 1;
        pl.defer = (kind != K_BI);
        pl.grant = (kind == K_RS) ? GRANT_E : GRANT_M;
      end
    endcase
    return pl;
  endfunction

  // a transaction with named snoops and broadcasts; every participant is a core that
  // has no other notice outstanding
  task automatic make_plan_active(int id, output dir_trk_disp_t d);
    op_t    o;
    plan_t  pl;
    longint base;
    int     req;
    bit     dirty_taken;
    bit     given;
    o = ops[id];
    given = (o.kind == K_BI) ? next_bi_plan.on : next_plan.on;
    req = (o.kind == K_BI) ? -1 : int'(o.core);
    if (o.kind == K_BI && next_bi_plan.on) begin
      pl = next_bi_plan;
    end else if (o.kind != K_BI && next_plan.on) begin
      pl = next_plan;
      next_plan.on = 0;
    end else begin
      pl = random_plan(o.kind, req, o.line_idx);
    end
    o.st = S_ACTIVE;
    o.req_v = (o.kind != K_BI);
    o.bc = pl.bc;
    o.needs_compack = (o.kind == K_RS) || (o.kind == K_RU);
    o.manual_bcast = given;
    base = (o.hold || given) ? Never : cycle;

    // inv cores and the owner
    o.inv_n = 0;
    for (int i = 0; i < pl.inv_n; i++) begin
      int c = given ? pl.inv_core[i] : pick_free(req);
      if (c < 0) break;
      part_op[c] = id;
      o.inv_c[o.inv_n] = c;
      o.inv_n++;
    end
    o.own_v = pl.own_v;
    o.own_c = pl.own_c;
    if (!given && pl.own_v && pl.own_c != req && o.inv_n != 0) o.own_c = o.inv_c[0];
    if (!given && pl.own_v && pl.own_c != req && o.inv_n == 0) o.own_v = 0;

    d = '0;
    d.trk = o.htag[TrkW-1:0];
    d.disp = DISP_ACTIVE;
    d.set = la_set(line_of(o.line_idx));
    d.way = WayW'(o.line_idx % LineTags);
    d.slot = WdbW'($urandom);
    d.state = pl.grant;
    d.answer = pl.ans;
    d.bcast = pl.bc;
    d.mem_defer = pl.defer;
    d.mem_read = !pl.defer && (pl.ans == ANS_NONE) && (o.kind != K_BI) && (pl.named == 0);
    d.data_capture = pl.cap;
    d.owner_valid = o.own_v;
    d.owner = CoreW'(o.own_c);
    for (int i = 0; i < o.inv_n; i++) begin
      d.inv_valid[i] = 1'b1;
      d.inv_core[i]  = CoreW'(o.inv_c[i]);
    end
    o.acks_exp = pl.named + o.inv_n;
    o.full_n = 0;
    o.ans = pl.ans;
    o.grant = pl.grant;
    o.slot = int'(d.slot);
    o.mem_read = d.mem_read || pl.defer;
    o.defer = pl.defer;
    o.cap = pl.cap;

    // named snoops that do not invalidate
    for (int k = 0; k < pl.named; k++) begin
      int c = pick_free(req);
      bit ep = (c >= 0) && (urand(1, 100) <= note_pct);
      if (c < 0) c = urand(0, NumCores - 1);
      add_core_event(base + urand(2, delay_max), E_ACK, id, 0, c, ep, 1);
    end

    // invalidating named snoops, with or without a crossing notice
    dirty_taken = 0;
    for (int i = 0; i < o.inv_n; i++) begin
      int c = o.inv_c[i];
      bit owner = o.own_v && (o.own_c == c);
      bit data = !given && o.cap && owner && !dirty_taken && (urand(0, 1) == 0);
      part_op[c]   = id;
      part_kind[c] = P_INV;
      part_data[c] = 0;
      part_note[c] = !given && (urand(1, 100) <= note_pct);
      part_wb[c]   = part_note[c] && owner && (urand(0, 1) == 0);
      if (data) begin
        dirty_taken = 1;
        o.cap_data  = 1;
        add_event(base + urand(2, delay_max), E_DATA, id, 0);
        add_event(base + urand(2, delay_max), E_DATA, id, 1);
      end
      if (!given) begin
        add_core_event(base + urand(2, delay_max), E_ACK, id, data, c, part_note[c], 1);
        if (part_note[c]) begin
          add_core_event(base + urand(0, delay_max), E_NOTICE, id, part_wb[c], c, 0, urand(0, 1));
        end
      end
    end
    if (o.inv_n < pl.inv_n) o.acks_exp = pl.named + o.inv_n;

    // counted sharers and full-ack cores
    if (pl.bc == BC_COUNTED) begin
      int n = 0;
      for (int k = 0; k < pl.counted; k++) begin
        int c = given ? -1 : pick_free(req);
        if (c < 0) break;
        part_op[c]   = id;
        part_kind[c] = P_COUNTED;
        part_note[c] = (urand(1, 100) <= note_pct);
        part_wb[c]   = 0;
        part_data[c] = 0;
        n++;
        if (part_note[c])
          add_core_event(base + urand(0, delay_max), E_NOTICE, id, 0, c, 0, urand(0, 1));
      end
      if (!given) o.acks_exp += n;
      else o.acks_exp += pl.counted;
    end
    if (pl.bc == BC_FULL) begin
      for (int k = 0; k < pl.full_n; k++) begin
        int c = given ? -1 : pick_free(req);
        if (c < 0) break;
        part_op[c] = id;
        part_kind[c] = P_FULL;
        part_note[c] = (urand(1, 100) <= note_pct);
        part_wb[c] = part_note[c] && !dirty_taken && (urand(0, 1) == 0);
        part_data[c] = !part_note[c] && !dirty_taken && (urand(0, 3) == 0);
        part_answered[c] = 0;
        if (part_wb[c] || part_data[c]) begin
          dirty_taken = 1;
          o.cap_data  = 1;
        end
        o.full_n++;
        if (part_note[c]) begin
          add_core_event(base + urand(0, delay_max), E_NOTICE, id, part_wb[c], c, 0, urand(0, 1));
        end
      end
      if (given) o.full_n = pl.full_n;
    end
    d.acks = AckW'(o.acks_exp);

    if (pl.bc != BC_NONE && !given) add_event(base + urand(1, delay_max), E_BCAST, id, 0);
    if (d.mem_read) add_event(base + urand(3, delay_max), E_SENT, id, 0);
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
  assign ing_trk_evict_valid = !in_reset && (nmode ? (offer_core >= 0) : (evict_q.size() != 0));
  assign ing_trk_evict_req = nmode ? ((offer_core >= 0) ? notice_flit(
      offer_core
  ) : '0) : ((evict_q.size() != 0) ? evict_q[0] : '0);

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      ing_trk_evq_valid[c] = !in_reset && nmode && evq_v[c];
      ing_trk_evq_line[c]  = line_of(evq_li[c]);
      ing_trk_evq_wb[c]    = evq_wb[c];
    end
  end

  function automatic req_flit_t notice_flit(int c);
    req_flit_t r;
    r = '0;
    r.op = evq_wb[c] ? REQ_WRITEBACK : REQ_EVICT;
    r.src = CoreW'(c);
    r.addr = {line_of(evq_li[c]), 6'd0};
    return r;
  endfunction

  // how the head of a line takes a notice, from the notice resolution rules
  typedef struct {
    bit   take;
    ans_e ans;
    int   arrive;
    bit   dec;
    bit   pull;
    bit   park;
  } verdict_t;

  function automatic verdict_t judge_model(int h, int c, bit wb, longint snap);
    verdict_t v;
    bit awaited = 0;
    bit own;
    bit owner;
    op_t o;
    o = ops[h];
    v.take = 0;
    v.ans = ANS_NONE;
    v.arrive = -1;
    v.dec = 0;
    v.pull = 0;
    v.park = 0;
    for (int i = 0; i < o.inv_n; i++) begin
      if (o.inv_c[i] == c) begin
        v.arrive = i;
        awaited  = o.ep[i] && (o.ep_cyc[i] <= snap) && !o.arr[i];
      end
    end
    own   = o.req_v && (int'(o.core) == c);
    owner = o.own_v && (o.own_c == c);
    if (v.arrive >= 0) begin
      v.take = 1;
      v.ans  = wb ? ANS_WB_DONE : ANS_EVICT_ACK;
      v.park = !awaited;
    end else if (!own && o.bc == BC_FULL) begin
      v.take = 1;
      v.ans  = wb ? ANS_WB_PULL : ANS_EVICT_ACK;
      v.pull = wb;
    end else if (!own && !owner && !wb && o.bc == BC_COUNTED) begin
      v.take = 1;
      v.ans  = ANS_EVICT_ACK;
      v.dec  = 1;
    end
    return v;
  endfunction

  // the head's part of taking a notice
  task automatic take_effect(int h, verdict_t v);
    if (v.dec) begin
      if (ops[h].acks_exp <= ops[h].acks_sent) fail("counted notice absorbed below zero");
      ops[h].acks_exp--;
    end
    if (v.pull && !ops[h].cap) fail("write-back pulled by a head without a capture slot");
  endtask

  // a core gets the answer to its notice
  task automatic notice_answered(int c, rspo_op_e op, logic [HtagW-1:0] htag, int slot);
    int h;
    nt_busy[c] = 0;
    if (op == RSPO_WB_PULL) begin
      h = htag_id[htag];
      if (h < 0) fail("write-back pulled to an unknown tag");
      if (WdbW'(ops[h].slot) != WdbW'(slot)) fail("write-back pulled to another slot");
      add_event(cycle + urand(2, delay_max), E_DATA, h, 0);
      add_event(cycle + urand(2, delay_max), E_DATA, h, 1);
    end
    h = part_op[c];
    if (h >= 0 && ops.exists(
            h
        ) && part_kind[c] == P_FULL && part_note[c] && !part_answered[c]) begin
      part_answered[c] = 1;
      if (ops[h].bc_rep && !ops[h].manual_bcast) begin
        add_core_event(cycle + urand(2, delay_max), E_ACK, h, 0, c, 0, 1);
      end
    end
  endtask

  function automatic rspo_op_e rsp_of(ans_e a);
    case (a)
      ANS_COMP:      return RSPO_COMP;
      ANS_GRANT:     return RSPO_GRANT;
      ANS_EVICT_ACK: return RSPO_EVICT_ACK;
      ANS_WB_PULL:   return RSPO_WB_PULL;
      default:       return RSPO_WB_DONE;
    endcase
  endfunction

  function automatic int find_notice_op(rspo_flit_t f);
    foreach (ops[k]) begin
      if ((ops[k].kind == K_EVICT || ops[k].kind == K_WB) && ops[k].core == f.dst && line_of(
              ops[k].line_idx
          ) == f.line && !ops[k].ans_seen &&
              (ops[k].st == S_ACTIVE || ops[k].st == S_RESOLVED)) begin
        return k;
      end
    end
    return -1;
  endfunction

  // the requester evicts the line it was just granted, before its delivery report
  task automatic own_notice(int id);
    int r = int'(ops[id].core);
    if (!nmode || ops[id].manual_bcast || nt_busy[r] || urand(1, 100) > note_pct) return;
    nt_busy[r] = 1;
    own_notices++;
    add_core_event(cycle + urand(1, delay_max), E_NOTICE, id, urand(0, 1), r, 0, urand(0, 1));
  endtask

  // offer the next unclaimed notice for issue, round robin
  task automatic pick_offer();
    offer_core = -1;
    for (int k = 1; k <= NumCores; k++) begin
      int c = (offer_rr + k) % NumCores;
      if (evq_v[c] && evq_off_at[c] <= cycle) begin
        offer_core = c;
        offer_rr   = c;
        break;
      end
    end
  endtask
  assign dir_trk_hazard_d5 = p_valid[5] && p_haz[5];
  assign dir_trk_bi_claim_d5 = p_valid[5] && !p_haz[5] && p_vic[5] && !p_rep[5] && trk_dir_bi_avail &&
      (p_issue[5].lock_owned || !trk_dir_lock_held_d5);
  assign dir_trk_bi_line_d5 = line_of(p_vline[5]);
  // the way recorded with the lock result is the one that the dispositions name
  assign dir_trk_way_set_d5 = la_set(p_issue[5].line);
  assign dir_trk_way_d5 = WayW'(idx_of(p_issue[5].line) % LineTags);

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
      bit notice = (f.op == RSPO_EVICT_ACK) || (f.op == RSPO_WB_PULL) || (f.op == RSPO_WB_DONE);
      id = notice ? find_notice_op(f) : htag_id[f.htag];
      if (id < 0) fail($sformatf("answer for unknown htag %0h", f.htag));
      if (ops[id].st == S_RESOLVED) begin
        if (f.op != rsp_of(
                ops[id].exp_ans
            ) || f.htag != ops[id].exp_htag || (f.op == RSPO_WB_PULL && f.slot !=
                                                WdbW'(ops[id].exp_slot)) || ops[id].ans_seen) begin
          fail($sformatf(
               "notice answered for its head: op %0d htag %0h, expected %0d htag %0h",
               f.op,
               f.htag,
               ops[id].exp_ans,
               ops[id].exp_htag
               ));
        end
        if (f.dst != ops[id].core || f.line != line_of(ops[id].line_idx)) fail("answer fields");
        if (ops[id].park_head >= 0 && ops.exists(
                ops[id].park_head
            ) && !ops[ops[id].park_head].ep[ops[id].park_ptr]) begin
          fail("awaited notice answered before its evict_pending ack");
        end
        ops[id].ans_seen = 1;
        notice_answered(int'(f.dst), f.op, f.htag, int'(f.slot));
        mark_done(id);
      end else begin
        if (ops[id].st != S_ACTIVE || ops[id].ans == ANS_NONE || ops[id].ans_seen)
          fail("unexpected answer");
        if (f.htag != ops[id].htag) fail("answer tag");
        if (f.dst != ops[id].core || f.txn != ops[id].txn || f.line != line_of(ops[id].line_idx))
          fail("answer fields");
        case (ops[id].ans)
          ANS_GRANT: if (f.op != RSPO_GRANT || f.state != ops[id].grant) fail("grant answer");
          ANS_COMP: if (f.op != RSPO_COMP) fail("comp answer");
          ANS_EVICT_ACK: if (f.op != RSPO_EVICT_ACK) fail("evict ack answer");
          ANS_WB_DONE: if (f.op != RSPO_WB_DONE) fail("wb done answer");
          default:
          if (f.op != RSPO_WB_PULL || f.slot != WdbW'(ops[id].slot)) fail("wb pull answer");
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
        if (nmode && notice) nt_busy[ops[id].core] = 0;
        if (nmode && !notice && ops[id].bc != BC_NONE && ops[id].req_v) own_notice(id);
        mark_done(id);
      end
    end

    // claims of queued notices
    if (trk_ing_claim_valid && ing_trk_claim_ready) begin
      int c = int'(trk_ing_claim.core);
      int h;
      verdict_t v;
      if (!nmode || !evq_v[c]) fail("claim of an empty queue entry");
      if (trk_ing_evict_ready && offer_core == c) fail("entry claimed and issued together");
      h = (chain[evq_li[c]].size() != 0) ? chain[evq_li[c]][0] : -1;
      if (h < 0 || ops[h].st != S_ACTIVE) fail("claim for a line without an active head");
      v = judge_model(h, c, evq_wb[c], cycle);
      if (!v.take || v.park || trk_ing_claim.answer != v.ans || trk_ing_claim.htag != ops[h].htag ||
          trk_ing_claim.slot != WdbW'(ops[h].slot)) begin
        fail($sformatf(
             "claim of core %0d: answer %0d htag %0h, expected take %0d answer %0d htag %0h",
             c,
             trk_ing_claim.answer,
             trk_ing_claim.htag,
             v.take,
             v.ans,
             ops[h].htag
             ));
      end
      if (v.arrive >= 0) ops[h].arr[v.arrive] = 1;
      take_effect(h, v);
      evq_v[c] = 0;
      claims++;
      notice_answered(c, rsp_of(v.ans), ops[h].htag, ops[h].slot);
      mark_done(h);
    end

    // deferred memory reads
    if (trk_mem_rd_valid && mem_trk_rd_ready) begin
      mem_rd_disp_t r = trk_mem_rd;
      id = htag_id[r.htag];
      if (id < 0) fail("deferred read for an unknown tag");
      if (!ops[id].defer || ops[id].rd_seen) fail("deferred read not expected");
      if (!acks_in(id) || !notices_in(id) || (ops[id].cap && !ops[id].wr_seen)) begin
        fail("deferred read before every ack, notice and write");
      end
      if (r.trk != ops[id].htag[TrkW-1:0] || r.line != line_of(
              ops[id].line_idx
          ) || r.req_core != ops[id].core || r.req_txn != ops[id].txn || r.state != ops[id].grant ||
              r.comp_follows) begin
        fail("deferred read fields");
      end
      ops[id].rd_seen = 1;
      deferred_reads++;
      add_event(cycle + urand(3, delay_max), E_SENT, id, 0);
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
      if (trk_mem_wr_req.write != (ops[hit].beats_sent == 2)) begin
        fail($sformatf(
             "memory write flag %0d for op %0d kind %0d bc %0d beats %0d",
             trk_mem_wr_req.write,
             hit,
             ops[hit].kind,
             ops[hit].bc,
             ops[hit].beats_sent
             ));
      end
      if (!trk_mem_wr_req.write && (ops[hit].cap_data || !acks_in(hit))) begin
        fail("slot released while data may come");
      end
      ops[hit].wr_seen = 1;
      mark_done(hit);
    end

    // Back-invalidations, the spare counted, never take the last EvictKeepFromBi trackers of
    // the eviction quota, and the spare goes beyond the quota only while the class holds no
    // back-invalidation. Notices do not count against the keep.
    // The spare shows one cycle after it is reserved, so it is checked against the quota of
    // that earlier cycle. A lowered quota can take back a spare that no claim has taken,
    // including one reserved just before the write and never shown. The generation of such a
    // spare is read from the port in the two cycles after the write.
    if (ctrl_trk_quota.evict < spare_quota_evict) begin
      spare_lowered = 1;
      lowered_steps = 2;
    end
    if (spare_seen && !trk_dir_bi_avail && htag_id[spare_htag_seen] < 0) begin
      if (!spare_lowered) fail("spare given back without a lowered quota");
      spare_seen = 0;
      spare_returns++;
    end
    if (lowered_steps > 0) begin
      if (!trk_dir_bi_avail) last_gen[int'(trk_dir_bi_htag[TrkW-1:0])] = trk_dir_bi_htag[TrkW];
      lowered_steps--;
    end
    if (trk_dir_bi_avail && (!spare_seen || trk_dir_bi_htag != spare_htag_seen)) begin
      int t = int'(trk_dir_bi_htag[TrkW-1:0]);
      if (spare_seen && htag_id[spare_htag_seen] < 0 && trk_dir_bi_htag != spare_htag_seen) begin
        // the previous spare was never claimed, so it cannot change
        fail("spare changed without a claim");
      end
      if (live_bi() + 1 + int'(EvictKeepFromBi) > int'(spare_quota_evict))
        fail("spare takes a kept tracker");
      if (live_class(1) >= int'(spare_quota_evict) && live_bi() != 0)
        fail("spare taken beyond the quota while a back-invalidation is held");
      if (last_gen[t] == trk_dir_bi_htag[TrkW]) fail("spare generation did not toggle");
      last_gen[t] = trk_dir_bi_htag[TrkW];
      spare_seen = 1;
      spare_htag_seen = trk_dir_bi_htag;
      spare_lowered = 0;
    end
    spare_quota_evict = ctrl_trk_quota.evict;

    // victim queue of the back-invalidation engine, which pops one victim a cycle unless held;
    // a victim claimed while the queue is held gets its acks only once it has left
    if (bi_snp_valid && snp_bi_ready) begin
      id = victim_q.pop_front();
      if (ops[id].hold) release_hold(id);
    end
    if (dir_bi_valid_d6) begin
      if (victim_q.size() >= int'(VictimQueueDepth)) fail("victim pushed into a full queue");
      victim_q.push_back(victim_push_id);
    end
    bi_snp_valid <= (victim_q.size() != 0);
    snp_bi_ready <= (victim_q.size() != 0) && !victim_hold;

    // d6 back to the pipeline outputs of last cycle are replaced below
    dir_trk_disp_valid_d6 <= 1'b0;
    dir_trk_bi_valid_d6   <= 1'b0;
    dir_bi_valid_d6       <= 1'b0;

    // d5 outcome
    claim = dir_trk_bi_claim_d5;
    if (p_valid[5]) begin
      dir_issue_t is = p_issue[5];
      int li = idx_of(is.line);
      id = p_id[5];
      d = '0;
      d.trk = is.trk;
      d.set = la_set(is.line);
      if (p_haz[5]) begin
        d.disp = DISP_REPLAY;
        if (ops[id].st == S_ISSUED && is.lock_owned) fail("owned flag on unlocked op");
      end else if (is.lock_owned) begin
        if (trk_dir_lock_held_d5) fail("held reported for an owned op");
        if (ops[id].st != S_HEAD || chain[li][0] != id) fail("owned op is not the head");
        if (p_rep[5] || (p_vic[5] && !trk_dir_bi_avail)) d.disp = DISP_REPLAY;
        else make_active(id, d);
      end else if (trk_dir_lock_held_d5) begin
        if (chain[li].size() == 0) fail("held reported for a free line");
        d.disp = DISP_CHAINED;
        // A notice meeting a head that is not yet active replays. Behind a head that is
        // releasing, the woken follower can already be the head, so the unit decides.
        if ((ops[id].kind == K_EVICT || ops[id].kind == K_WB) && ((ops[chain[li][0]].st == S_HEAD) ||
            (op_done(
                chain[li][0]
            ) && (chain[li].size() > 1) && u_dut.lock_replay_d5))) begin
          if (!u_dut.lock_replay_d5) fail("notice chained behind a head not yet active");
          notice_replays++;
        end else if (u_dut.lock_replay_d5) begin
          fail("notice replayed behind an active head");
        end else if (nmode && (ops[id].kind == K_EVICT || ops[id].kind == K_WB) &&
                     ops[chain[li][0]].st == S_ACTIVE) begin
          // a notice whose head takes it is answered for that head instead of waiting
          int h = chain[li][0];
          verdict_t v = judge_model(h, int'(ops[id].core), ops[id].kind == K_WB, cycle - 3);
          if (v.arrive >= 0) ops[h].arr[v.arrive] = 1;
          if (v.take) begin
            take_effect(h, v);
            ops[id].st = S_RESOLVED;
            ops[id].exp_ans = v.ans;
            ops[id].exp_htag = ops[h].htag;
            ops[id].exp_slot = ops[h].slot;
            if (v.park) begin
              ops[id].park_head = h;
              ops[id].park_ptr  = v.arrive;
            end
            resolves++;
          end
          mark_done(h);
        end
        if (ops[id].st != S_RESOLVED && !u_dut.lock_replay_d5) begin
          ops[id].st = S_CHAINED;
          ops[id].chained_once = 1;
          if (ops[id].kind == K_EVICT || ops[id].kind == K_WB) begin
            ops[id].flex = op_done(chain[li][0]) && (chain[li].size() > 1);
            chain[li].insert(1, id);
          end else begin
            chain[li].push_back(id);
          end
        end
      end else begin
        drop_done(li, -1);
        chain[li].push_back(id);
        ops[id].st = S_HEAD;
        if (p_rep[5] || (p_vic[5] && !trk_dir_bi_avail)) d.disp = DISP_REPLAY;
        else make_active(id, d);
      end
      if (d.disp == DISP_REPLAY) d.way = WayW'(li % LineTags);
      dir_trk_disp_valid_d6 <= 1'b1;
      dir_trk_disp_d6 <= d;
    end

    // back-invalidation claim
    if (claim) begin
      int  vi = p_vline[5];
      op_t o;
      if (!line_free_long(vi)) fail("victim line still locked");
      drop_done(vi, -1);
      o = blank_op();
      o.line_idx = vi;
      o.kind = K_BI;
      o.htag = trk_dir_bi_htag;
      o.st = S_HEAD;
      o.hold = victim_hold;
      o.born = cycle;
      o.done_at = -1;
      id = next_id++;
      ops[id] = o;
      htag_id[o.htag] = id;
      chain[vi].push_back(id);
      make_active(id, dbi);
      dbi.trk = o.htag[TrkW-1:0];
      dir_trk_bi_valid_d6 <= 1'b1;
      dir_trk_bi_d6 <= dbi;
      dir_bi_valid_d6 <= 1'b1;
      victim_push_id = id;
      spare_seen = 0;
    end

    // pipeline shift
    for (int s = 6; s > 2; s--) begin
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
      if (!pool_room_kept(1, 0, claim)) begin
        fail("core allocation takes a reserve or the spare's tracker");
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
      alloc_pend_req <= ing_trk_evict_req;
      // A notice leaves the spare the last tracker of the quota, whether the spare is held or
      // not. A spare claimed in this cycle is already counted as its back-invalidation.
      if (live_class(1) + (claim ? 0 : 1) >= int'(ctrl_trk_quota.evict))
        fail("notice takes the last tracker of the eviction quota");
      if (!pool_room_kept(0, 1, claim)) fail("notice takes a reserve or the spare's tracker");
      if (nmode) begin
        if (!evq_v[offer_core]) fail("issue of an empty queue entry");
        evq_v[offer_core] = 0;
      end else begin
        void'(evict_q.pop_front());
      end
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
    quota_and_busy();
    if (nmode) begin
      pick_offer();
      ing_trk_claim_ready <= (urand(1, 100) <= claim_pct);
      mem_trk_rd_ready <= (urand(1, 100) <= rd_ready_pct);
    end

    out_trk_rsp_ready <= (urand(1, 100) <= ready_pct);
    mem_trk_wr_ready  <= (urand(1, 100) <= ready_pct);

    // bound on every transaction
    foreach (ops[k]) begin
      if (ops[k].done_at < 0 && !ops[k].hold && cycle - ops[k].born > OpBound) begin
        $display(
            "dut: valid %0d head %0d lkvalid %0d rq %0d stage %0d %0h finished %0d used %0d %0d free %0d spare %0d",
            u_dut.u_pool.trk_valid_q[ops[k].htag[6:0]], u_dut.u_lock.lk_head_q[ops[k].htag[6:0]],
            u_dut.u_lock.lk_valid_q[ops[k].htag[6:0]], u_dut.u_pool.trk_reissue_q[ops[k].htag[6:0]],
            u_dut.u_issue.stage_valid_q, u_dut.u_issue.stage_issue_q.trk, u_dut.state_finished[ops[k].htag[6:0]],
            u_dut.u_pool.used_core_q, u_dut.u_pool.used_evict_q, u_dut.u_pool.free_count_q, u_dut.u_pool.spare_valid_q);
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
    // an operation that missed in a full set needs a victim on every pass until it is served
    if ((force_victim || ops[id].needs_victim || !directed) && !haz &&
        (force_victim || ops[id].needs_victim || urand(1, 100) <= victim_pct)) begin
      int base = (li / LineTags) * LineTags;
      for (int k = ReqTags; k < LineTags; k++) begin
        if (line_free_long(base + k)) vi = base + k;
      end
    end
    if (vi >= 0 && force_victim && victim_sticky) ops[id].needs_victim = 1;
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
    bit bc_done = 0;
    bit bd_done = 0;
    rsp_trk_ack_valid <= 1'b0;
    rsp_trk_compack_valid <= 1'b0;
    rsp_trk_data_valid <= 1'b0;
    mem_trk_sent_valid <= 1'b0;
    snp_trk_bcast_valid <= 1'b0;
    snp_trk_bdone_valid <= 1'b0;
    for (int i = 0; i < events.size(); i++) begin
      ev_t e = events[i];
      bit  take = 0;
      if (e.due > cycle) continue;
      if (e.kind == E_NOTICE && (e.id < 0 || !ops.exists(e.id) || op_done(e.id))) begin
        // the requester's own notice comes only while its transaction holds the line
        nt_busy[e.core] = 0;
        events.delete(i);
        i--;
        continue;
      end
      if (e.kind == E_NOTICE) begin
        if (evq_v[e.core]) fail("second notice queued for one core");
        evq_v[e.core] = 1;
        evq_li[e.core] = e.li;
        evq_wb[e.core] = e.flag;
        evq_off_at[e.core] = e.offer ? cycle : (directed ? Never : cycle + 400);
        nt_busy[e.core] = 1;
        events.delete(i);
        i--;
        continue;
      end
      if (!ops.exists(e.id)) continue;
      case (e.kind)
        E_ACK:
        if (!ack_done) begin
          snp_ack_t a;
          a = '0;
          a.htag = ops[e.id].htag;
          a.src = CoreW'(e.core);
          a.held = 1'b1;
          a.evict_pending = e.ep;
          a.data_follows = e.flag;
          rsp_trk_ack_valid <= 1'b1;
          rsp_trk_ack <= a;
          ops[e.id].acks_sent++;
          if (ops[e.id].acks_sent > ops[e.id].acks_exp && !(ops[e.id].bc == BC_FULL && !ops[e.id].bc_rep)) begin
            fail("testbench sent an ack beyond the expected count");
          end
          if (e.ep) begin
            for (int k = 0; k < ops[e.id].inv_n; k++) begin
              if (ops[e.id].inv_c[k] == e.core) begin
                ops[e.id].ep[k] = 1;
                ops[e.id].ep_cyc[k] = cycle;
                // a notice chained before the head was active counts as arrived
                foreach (chain[ops[e.id].line_idx][n]) begin
                  int w = chain[ops[e.id].line_idx][n];
                  if (w != e.id && ops[w].st == S_CHAINED && int'(ops[w].core) == e.core &&
                      (ops[w].kind == K_EVICT || ops[w].kind == K_WB)) begin
                    ops[e.id].arr[k] = 1;
                  end
                end
              end
            end
          end
          ack_done = 1;
          take = 1;
        end
        E_BCAST:
        if (!bc_done) begin
          int h = e.id;
          snp_trk_bcast_valid <= 1'b1;
          snp_trk_bcast_htag  <= ops[h].htag;
          snp_trk_bcast_acks  <= (ops[h].bc == BC_FULL) ? AckW'(ops[h].full_n) : '0;
          if (ops[h].bc == BC_FULL) ops[h].acks_exp += ops[h].full_n;
          ops[h].bc_rep = 1;
          if (!ops[h].manual_bcast) begin
            for (int c = 0; c < NumCores; c++) begin
              if (part_op[c] == h && (part_kind[c] == P_COUNTED || part_kind[c] == P_FULL) &&
                  (!part_note[c] || (part_kind[c] == P_FULL && part_answered[c]))) begin
                if (part_data[c]) begin
                  add_event(cycle + urand(2, delay_max), E_DATA, h, 0);
                  add_event(cycle + urand(2, delay_max), E_DATA, h, 1);
                end
                add_core_event(cycle + urand(2, delay_max), E_ACK, h, part_data[c], c, 0, 1);
              end
            end
            add_event(cycle + urand(1, 2 * delay_max), E_BDONE, h, 0);
          end
          bc_done = 1;
          take = 1;
        end
        E_BDONE:
        if (!bd_done) begin
          snp_trk_bdone_valid <= 1'b1;
          snp_trk_bdone_htag  <= ops[e.id].htag;
          ops[e.id].bdone = 1;
          bd_done = 1;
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
          if (ops[e.id].defer && ops[e.id].req_v) own_notice(e.id);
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

  // live quotas and the busy report of one core
  // A quota is changed only while the core class holds every tracker its quota allows,
  // in both directions. The busy report is compared with the model once the model has
  // been steady for BusySteady cycles, which covers the register stages on both sides.
  localparam int BusySteady = 6;
  int quota_up_full;
  int quota_down_full;
  int busy_checks_high;
  int busy_checks_low;
  int busy_steady;
  bit busy_model_prev;

  function automatic bit model_core_busy(int c);
    foreach (ops[id]) begin
      if ((ops[id].kind == K_RS || ops[id].kind == K_RU) && int'(ops[id].core) == c && !op_done(
              id
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic quota_and_busy();
    bit now_busy;
    if (mode != "quota_live") return;
    if (reqs_made < num_reqs && live_class(
            0
        ) >= int'(ctrl_trk_quota.core) && urand(
            1, 40
        ) == 1) begin
      logic [QuotaW-1:0] choices[5] = '{7'd12, 7'd24, 7'd40, 7'd64, 7'd80};
      logic [QuotaW-1:0] pick = choices[urand(0, 4)];
      if (pick > ctrl_trk_quota.core) quota_up_full++;
      if (pick < ctrl_trk_quota.core) quota_down_full++;
      ctrl_trk_quota.core <= pick;
    end
    if (urand(1, 200) == 1) begin
      ctrl_query_core <= CoreW'(urand(0, NumCores - 1));
      busy_steady = 0;
    end else begin
      now_busy = model_core_busy(int'(ctrl_query_core));
      busy_steady = (now_busy == busy_model_prev) ? busy_steady + 1 : 0;
      busy_model_prev = now_busy;
      if (busy_steady >= BusySteady) begin
        if (trk_ctrl_core_busy != now_busy) begin
          fail($sformatf(
               "core %0d busy %0d, model says %0d", ctrl_query_core, trk_ctrl_core_busy, now_busy));
        end
        if (now_busy) busy_checks_high++;
        else busy_checks_low++;
      end
    end
  endtask

  // random traffic
  task automatic traffic();
    if (directed || reqs_made >= num_reqs) return;
    if (nmode) begin
      if (core_q.size() < 4 && urand(1, 100) <= 40) begin
        int r = pick_free(-1);
        if (r >= 0) begin
          int li = (urand(0, NumSets - 1) * LineTags) + urand(0, ReqTags - 2);
          req_busy[r] = 1;
          push_core(li, (urand(0, 1) == 0) ? K_RS : K_RU, r);
          reqs_made++;
        end
      end
      if (urand(1, 100) <= 8) begin
        int c = pick_free(-1);
        if (c >= 0 && !evq_v[c]) begin
          evq_v[c] = 1;
          evq_li[c] = (urand(0, NumSets - 1) * LineTags) + ReqTags - 1;
          evq_wb[c] = urand(0, 1);
          evq_off_at[c] = cycle;
          nt_busy[c] = 1;
          reqs_made++;
        end
      end
      return;
    end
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
    for (int c = 0; c < NumCores; c++) if (evq_v[c] || nt_busy[c]) return 0;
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
    if (u_dut.u_pool.trk_valid_q != (NumTrk'(1) << u_dut.u_pool.spare_trk_q)) fail("trackers left after drain");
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

  // release of a completion entry in d1 to d4 of a follower on the same line
  task automatic dir_release_race();
    int a, b;
    for (int v = 0; v < 4; v++) begin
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
      if (ops[b].chained_once != (v == 3)) begin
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

  // Notices fill the eviction quota beside the spare. While its claim is in flight the class
  // is full and holds a back-invalidation, so no spare is taken, and once the
  // back-invalidation ends the spare is taken beside the held notices.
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
    victim_hold = 1;
    force_bi_acks = 1;
    force_victim = 1;
    set_force(0, ANS_GRANT, 0);
    manual_next = 0;
    push_core(15 * LineTags + 4, K_RS, 30);
    wait_state(15 * LineTags + 4, S_ACTIVE, a);
    wait_cycles(200);
    if (trk_dir_bi_avail) fail("spare taken beyond the quota while a back-invalidation is held");
    victim_hold = 0;
    for (int w = 0; w < 300 && !trk_dir_bi_avail; w++) @(posedge clk);
    if (!trk_dir_bi_avail) fail("spare not taken once the back-invalidation ended");
    expect_evict_used(int'(QuotaEvictDefault), 1, "spare beside the held notices");
    force_bi_acks = -1;
    foreach (held_ops[k]) begin
      release_hold(held_ops[k]);
      wait_cycles(30);
    end
    hold_next = 0;
    settle();
    if (!trk_dir_bi_avail) fail("spare not refilled");
  endtask

  function automatic int notices_taken(int from_id);
    int n = 0;
    foreach (ops[k]) if (k >= from_id && (ops[k].kind == K_EVICT || ops[k].kind == K_WB)) n++;
    return n;
  endfunction

  task automatic wait_notices(int from_id, int want, string what);
    for (int w = 0; w < 300 && notices_taken(from_id) < want; w++) @(posedge clk);
    wait_cycles(20);
    if (notices_taken(from_id) != want) begin
      fail($sformatf("%0d of %0d %s got a tracker", notices_taken(from_id), want, what));
    end
  endtask

  task automatic expect_evict_used(int want, bit spare, string what);
    if (int'(trk_ctrl_usage.evict) != want || trk_dir_bi_avail != spare) begin
      fail($sformatf(
           "%s: eviction usage %0d spare %0d, expected %0d and %0d",
           what,
           trk_ctrl_usage.evict,
           trk_dir_bi_avail,
           want,
           spare
           ));
    end
  endtask

  // Back-invalidations count against the eviction quota from the cycle the spare is chosen,
  // and notices do not. A quota lowered to the eviction reserve leaves the notices every
  // tracker of it but the spare's. A spare chosen behind held back-invalidations has a later
  // place, which the reserve quota puts among the kept trackers, so it is given back.
  task automatic dir_spare_quota();
    int first;
    int held;
    manual_next = 0;
    for (int w = 0; w < 100 && !trk_dir_bi_avail; w++) @(posedge clk);
    expect_evict_used(1, 1, "idle after reset");

    // idle spare, an Evict, then notices up to the reserve
    ctrl_trk_quota.evict <= ReserveEvict;
    wait_cycles(3);
    first = next_id;
    push_notice(2, K_EVICT, 0);
    for (int w = 0; w < 300 && !(ops.exists(first) && op_done(first)); w++) @(posedge clk);
    if (!ops.exists(first)) fail("Evict got no tracker under the quota at its reserve");
    if (!op_done(first)) fail("Evict not answered under the quota at its reserve");
    wait_cycles(20);
    expect_evict_used(1, 1, "quota lowered to the reserve with the spare idle");
    hold_next = 1;
    first = next_id;
    for (int k = 0; k < int'(ReserveEvict); k++) push_notice(k * LineTags + 2, K_WB, k);
    wait_notices(first, int'(ReserveEvict) - 1, "notices under the reserve quota");
    expect_evict_used(int'(ReserveEvict), 1, "notices at the reserve quota");
    hold_next = 0;
    foreach (ops[k]) if (k >= first && ops[k].hold) release_hold(k);
    settle();
    if (notices_taken(first) != int'(ReserveEvict)) fail("last notice not served");
    ctrl_trk_quota.evict <= QuotaEvictDefault;
    for (int w = 0; w < 100 && !trk_dir_bi_avail; w++) @(posedge clk);
    expect_evict_used(1, 1, "default quota restored");

    // a spare chosen behind held back-invalidations, one place beyond the keep rule at the
    // reserve quota
    held = int'(ReserveEvict) - int'(EvictKeepFromBi);
    if (held + 1 + int'(EvictKeepFromBi) > int'(QuotaEvictDefault)) begin
      fail("default eviction quota leaves no spare behind the held back-invalidations");
    end
    victim_hold = 1;
    force_bi_acks = 1;
    set_force(0, ANS_GRANT, 0);
    for (int k = 0; k < held; k++) begin
      int a;
      for (int w = 0; w < 100 && !trk_dir_bi_avail; w++) @(posedge clk);
      force_victim = 1;
      push_core(k * LineTags + 4, K_RS, 30 + k);
      wait_state(k * LineTags + 4, S_ACTIVE, a);
      if (force_victim) fail("no victim taken for a held back-invalidation");
    end
    for (int w = 0; w < 100 && !trk_dir_bi_avail; w++) @(posedge clk);
    wait_cycles(20);
    expect_evict_used(held + 1, 1, "spare chosen behind the held back-invalidations");
    ctrl_trk_quota.evict <= ReserveEvict;
    wait_cycles(3);
    expect_evict_used(held, 0, "spare given back at the reserve quota");

    // while no spare is held, notices leave the last tracker of the quota
    hold_next = 1;
    first = next_id;
    for (int k = 0; k < int'(ReserveEvict); k++) push_notice(k * LineTags + 2, K_WB, k);
    wait_notices(first, int'(EvictKeepFromBi) - 1, "notices beside the held back-invalidations");
    expect_evict_used(int'(ReserveEvict) - 1, 0, "notices leave the spare a tracker");
    victim_hold = 0;
    wait_notices(first, int'(ReserveEvict) - 1, "notices after the back-invalidations");
    for (int w = 0; w < 100 && !trk_dir_bi_avail; w++) @(posedge clk);
    expect_evict_used(int'(ReserveEvict), 1, "spare beside the notices at the reserve quota");
    hold_next = 0;
    force_bi_acks = -1;
    foreach (ops[k]) if (k >= first && ops[k].hold) release_hold(k);
    settle();
    if (notices_taken(first) != int'(ReserveEvict)) fail("last notice not served");
    ctrl_trk_quota.evict <= QuotaEvictDefault;
    for (int w = 0; w < 100 && !trk_dir_bi_avail; w++) @(posedge clk);
    expect_evict_used(1, 1, "default quota restored after the held notices");
    if (spare_returns != 1) fail($sformatf("%0d spares given back, expected 1", spare_returns));
  endtask

  // At the eviction reserve the spare is taken after reset and notices fill the rest of the
  // quota. After a claim the spare is taken again once its back-invalidation ends, ahead of
  // the notice still waiting, which gets a tracker only when a held notice leaves.
  task automatic dir_spare_reserve();
    int first;
    int bi;
    int a;
    int left;
    int ids[$];
    manual_next = 0;
    expect_evict_used(1, 1, "idle at the reserve quota after reset");

    // a burst of one notice more than the quota holds besides the spare
    hold_next = 1;
    first = next_id;
    for (int k = 0; k < int'(ReserveEvict); k++) push_notice(k * LineTags + 2, K_WB, k);
    wait_notices(first, int'(ReserveEvict) - 1, "notices beside the spare");
    expect_evict_used(int'(ReserveEvict), 1, "notice burst at the reserve quota");

    // the spare is claimed, and taken again when its back-invalidation ends
    force_victim = 1;
    set_force(0, ANS_GRANT, 0);
    push_core(15 * LineTags + 4, K_RS, 30);
    wait_state(15 * LineTags + 4, S_ACTIVE, a);
    release_hold(a);
    for (int w = 0; w < 100 && force_victim; w++) @(posedge clk);
    if (force_victim) fail("spare not claimed at the reserve quota");
    bi = -1;
    foreach (ops[k]) if (ops[k].kind == K_BI) bi = k;
    if (bi < 0) fail("no back-invalidation after the claim");
    for (int w = 0; w < 300 && ops.exists(bi) && !op_done(bi); w++) @(posedge clk);
    if (ops.exists(bi) && !op_done(bi)) fail("back-invalidation did not finish");
    for (int w = 0; w < 100 && !trk_dir_bi_avail; w++) @(posedge clk);
    wait_cycles(40);
    if (notices_taken(first) != int'(ReserveEvict) - 1) begin
      fail("waiting notice took the spare's tracker");
    end
    expect_evict_used(int'(ReserveEvict), 1, "spare taken again beside the held notices");

    // the waiting notice takes the tracker of the first held notice to leave, and the spare stays
    hold_next = 0;
    foreach (ops[k]) if (ops[k].kind == K_WB && ops[k].hold) ids.push_back(k);
    if (ids.size() != int'(ReserveEvict) - 1) fail($sformatf("%0d notices held", ids.size()));
    left = ids.size();
    foreach (ids[i]) begin
      release_hold(ids[i]);
      for (int w = 0; w < 300 && !op_done(ids[i]); w++) @(posedge clk);
      if (!op_done(ids[i])) fail("released notice not answered");
      wait_cycles(40);
      left--;
      expect_evict_used(left + 1, 1, $sformatf("%0d notices left", left));
    end
    if (notices_taken(first) != int'(ReserveEvict)) fail("waiting notice not served");
    settle();
    expect_evict_used(1, 1, "idle at the reserve quota");
  endtask

  // with the victim queue held, the spare stays reserved but is offered only while the queue
  // has an entry for another claim, so exactly as many victims are claimed as the queue holds
  task automatic dir_victim_room();
    int bis;
    int a;
    ctrl_trk_quota.evict <= 7'd40;
    wait_cycles(10);
    victim_hold = 1;
    set_force(0, ANS_GRANT, 0);
    for (int k = 0; k < int'(VictimQueueDepth) + 4; k++) begin
      int li = (k % NumSets) * LineTags + 1 + k / NumSets;
      force_victim = 1;
      push_core(li, K_RS, k);
      wait_state(li, S_ACTIVE, a);
      wait_cycles(20);
    end
    bis = 0;
    foreach (ops[k]) if (ops[k].kind == K_BI) bis++;
    if (bis != int'(VictimQueueDepth))
      fail($sformatf("%0d victims claimed with the victim queue held, expected %0d", bis,
                     VictimQueueDepth));
    if (victim_q.size() != int'(VictimQueueDepth)) fail("victim queue not full");
    if (trk_dir_bi_avail) fail("spare offered with the victim queue full");
    if (!u_dut.u_pool.spare_valid_q) fail("spare not reserved while the victim queue is full");
    victim_hold = 0;
    wait_cycles(40);
    if (!trk_dir_bi_avail) fail("spare not offered after the victim queue drained");
    force_victim = 1;
    push_core(10 * LineTags + 3, K_RS, 40);
    wait_state(10 * LineTags + 3, S_ACTIVE, a);
    for (int w = 0; w < 100 && force_victim; w++) @(posedge clk);
    wait_cycles(20);
    bis = 0;
    foreach (ops[k]) if (ops[k].kind == K_BI) bis++;
    if (bis != int'(VictimQueueDepth) + 1) fail("no victim claimed after the queue drained");
    settle();
    ctrl_trk_quota.evict <= QuotaEvictDefault;
    force_on = 0;
    settle();
  endtask

  // knobs of the spare tests, from plusargs
  int quota_evict_arg;
  int quota_lowered_arg;
  int notices_arg;
  int quota_core_arg;

  task automatic wait_spare(int bound, string what);
    for (int w = 0; w < bound && !trk_dir_bi_avail; w++) @(posedge clk);
    if (!trk_dir_bi_avail) fail(what);
  endtask

  // one held back-invalidation, from a request with a victim that claims the spare
  task automatic hold_bi(int li, int core);
    int a;
    int bis = live_bi();
    wait_spare(100, "no spare for a held back-invalidation");
    force_victim = 1;
    push_core(li, K_RS, core);
    wait_state(li, S_ACTIVE, a);
    if (force_victim || live_bi() != bis + 1) fail("no back-invalidation for the request");
  endtask

  // an operation is active, or finished and already dropped from its line
  function automatic bit served(int id);
    return !ops.exists(id) || ops[id].st == S_ACTIVE;
  endfunction

  // a request that needs a victim, replaying with its line locked for want of the spare
  task automatic stuck_request(int li, int core, output int id);
    victim_sticky = 1;
    force_victim = 1;
    push_core(li, K_RS, core);
    id = -1;
    for (int w = 0; w < 200 && id < 0; w++) begin
      @(posedge clk);
      #1;
      id = find_line_op(li, S_HEAD, mark_id);
    end
    if (id < 0) fail("request with a victim never held its line");
  endtask

  // Back-invalidations hold the quota less the keep, so no spare is taken, while a request
  // that needs a victim replays with its line locked and notices of that line wait behind it.
  // The notices leave the last tracker of the quota, and once the back-invalidations end the
  // spare is taken, the request is served and every notice is answered.
  task automatic dir_notice_spare();
    int quota = quota_evict_arg;
    int bis = quota - int'(EvictKeepFromBi);
    int notices = quota - int'(EvictKeepFromBi);
    int li = 15 * LineTags + 2;
    int request;
    int other;
    int first;
    int taken;
    int evict_used;
    bit spare_held;
    if (bis > 15 || notices > 24) fail("eviction quota too large for the test");
    manual_next = 0;
    ctrl_trk_quota.evict <= QuotaW'(quota);
    wait_spare(100, "no spare after reset");

    // back-invalidations in flight, their snoops held in the victim queue
    victim_hold = 1;
    force_bi_acks = 1;
    set_force(0, ANS_GRANT, 0);
    for (int k = 0; k < bis; k++) hold_bi(k * LineTags + 1, k);
    wait_cycles(40);
    expect_evict_used(bis, 0, "back-invalidations at the quota less the keep");

    // The request replays for want of the spare, and the notices of its line wait behind it.
    // New notices of a set wait while a re-issue of that set is staged, so a request of
    // another set replays as well and leaves them turns.
    stuck_request(14 * LineTags + 2, 13, other);
    stuck_request(li, 14, request);
    first = next_id;
    for (int k = 0; k < notices; k++) push_notice(li, (k % 2 == 0) ? K_WB : K_EVICT, 40 + k);
    wait_cycles(2500);
    taken = notices_taken(first);
    evict_used = int'(trk_ctrl_usage.evict);
    spare_held = trk_dir_bi_avail;
    $display("%s beside %0d back-invalidations %0d notices took trackers, %0d replays", test_name,
             bis, taken, notice_replays);
    if (ops[request].st != S_HEAD || ops[other].st != S_HEAD) begin
      fail("request served without the spare");
    end

    // the back-invalidations end, and the spare must be taken for the request
    victim_hold = 0;
    for (int w = 0; w < 1000 && !(served(request) && served(other)); w++) @(posedge clk);
    if (!served(request) || !served(other)) begin
      fail("spare not taken after the back-invalidations ended");
    end
    victim_sticky = 0;
    force_bi_acks = -1;
    settle();

    // while no spare was held, the notices left the last tracker of the quota
    if (taken != int'(EvictKeepFromBi) - 1 || evict_used != quota - 1 || spare_held) begin
      fail($sformatf(
           "beside the back-invalidations %0d notices, usage %0d spare %0d, expected %0d, %0d, 0",
           taken,
           evict_used,
           spare_held,
           int'(EvictKeepFromBi) - 1,
           quota - 1
           ));
    end
    ctrl_trk_quota.evict <= QuotaEvictDefault;
    wait_spare(100, "no spare at the default quota");
  endtask

  // A quota lowered below the notices held leaves them above it. Once the class holds no
  // back-invalidation the spare is taken beyond the quota, and a request that needs it is served.
  task automatic dir_spare_lowered();
    int quota = quota_evict_arg;
    int lowered = quota_lowered_arg;
    int notices = notices_arg;
    int li = 15 * LineTags + 2;
    int first;
    int a;
    if (notices + 1 > quota || notices <= lowered || lowered < int'(ReserveEvict)) begin
      fail("notices must fit the quota and exceed the lowered one");
    end
    manual_next = 0;
    ctrl_trk_quota.evict <= QuotaW'(quota);
    wait_spare(100, "no spare after reset");

    // notices held beside the spare, then the quota lowered below them
    hold_next = 1;
    first = next_id;
    for (int k = 0; k < notices; k++) push_notice((k % 14) * LineTags + 3 + k / 14, K_WB, k);
    wait_notices(first, notices, "held notices");
    hold_next = 0;
    expect_evict_used(notices + 1, 1, "notices beside the spare");
    ctrl_trk_quota.evict <= QuotaW'(lowered);
    wait_cycles(10);
    expect_evict_used(notices + 1, 1, "spare kept at the lowered quota");

    // the spare is claimed, and no spare is taken while its back-invalidation is held
    victim_hold = 1;
    force_bi_acks = 1;
    set_force(0, ANS_GRANT, 0);
    hold_bi(14 * LineTags + 1, 30);
    wait_cycles(100);
    expect_evict_used(notices + 1, 0, "back-invalidation held above the lowered quota");

    // with no back-invalidation left the spare is taken beyond the quota
    victim_hold = 0;
    wait_spare(300, "spare not taken beyond the lowered quota");
    expect_evict_used(notices + 1, 1, "spare beyond the lowered quota");

    // a request that needs it is served while the notices are still held
    victim_sticky = 1;
    force_victim = 1;
    push_core(li, K_RS, 31);
    wait_state(li, S_ACTIVE, a);
    victim_sticky = 0;
    force_bi_acks = -1;
    foreach (ops[k]) if (k >= first && ops[k].hold) release_hold(k);
    settle();
    ctrl_trk_quota.evict <= QuotaEvictDefault;
    wait_spare(100, "no spare at the default quota");
  endtask

  // While no spare is held, a core class whose quota covers the pool leaves the spare a
  // tracker beyond the I/O reserve, so the spare is taken as soon as the eviction class has
  // room, though core requests still wait.
  task automatic dir_spare_pool_room();
    int quota = int'(QuotaEvictDefault);
    int first;
    int requests = quota_core_arg + 4;
    int stable;
    int core_used;
    manual_next = 0;
    wait_spare(100, "no spare after reset");

    // notices fill the quota beside the spare, whose claim then leaves the class full
    hold_next = 1;
    first = next_id;
    for (int k = 0; k < quota - 1; k++) push_notice((k % 14) * LineTags + 3 + k / 14, K_WB, k);
    wait_notices(first, quota - 1, "held notices");
    hold_next = 0;
    victim_hold = 1;
    force_bi_acks = 1;
    set_force(0, ANS_GRANT, 0);
    hold_bi(14 * LineTags + 1, 30);
    wait_cycles(40);
    expect_evict_used(quota, 0, "class full with the back-invalidation held");

    // held core requests fill the pool
    ctrl_trk_quota.core <= QuotaW'(quota_core_arg);
    hold_next = 1;
    set_force(1, ANS_GRANT, 0);
    for (int k = 0; k < requests; k++) begin
      push_core((k % 12) * LineTags + (k / 12) % int'(ReqTags), K_RS, k % NumCores);
    end
    stable = 0;
    core_used = -1;
    for (int w = 0; w < 3000 && stable < 200; w++) begin
      @(posedge clk);
      stable = (int'(trk_ctrl_usage.core) == core_used) ? stable + 1 : 0;
      core_used = int'(trk_ctrl_usage.core);
    end
    if (core_q.size() == 0) fail("core requests did not outnumber the pool");
    if (core_used != NumTrk - quota - int'(ReserveIo) - 1) begin
      fail($sformatf("core class holds %0d trackers, expected %0d", core_used,
                     NumTrk - quota - int'(ReserveIo) - 1));
    end

    // the back-invalidation ends and the spare is taken while core requests wait
    victim_hold = 0;
    wait_spare(300, "spare not taken while core requests wait");
    if (core_q.size() == 0) fail("core requests no longer wait");
    hold_next = 0;
    force_bi_acks = -1;
    foreach (ops[k]) if (ops[k].hold) release_hold(k);
    settle();
    ctrl_trk_quota.core <= QuotaCoreDefault;
    wait_spare(100, "no spare at the default quotas");
  endtask

  // directed steps drive every event of a scripted transaction by hand
  task automatic n_ack(int id, int c, bit ep, bit data);
    add_core_event(cycle, E_ACK, id, data, c, ep, 1);
    wait_cycles(2);
  endtask

  task automatic n_report(int id);
    add_event(cycle, E_BCAST, id, 0);
    wait_cycles(2);
  endtask

  task automatic n_bdone(int id);
    add_event(cycle, E_BDONE, id, 0);
    wait_cycles(2);
  endtask

  task automatic n_compack(int id);
    add_event(cycle, E_COMPACK, id, 0);
    wait_cycles(2);
  endtask

  task automatic n_notice(int id, int c, bit wb, bit offer);
    add_core_event(cycle, E_NOTICE, id, wb, c, 0, offer);
    wait_cycles(2);
  endtask

  task automatic n_offer(int c);
    evq_off_at[c] = cycle;
  endtask

  task automatic n_part(int id, int c, part_e kind, bit note, bit wb);
    part_op[c] = id;
    part_kind[c] = kind;
    part_note[c] = note;
    part_wb[c] = wb;
    part_data[c] = 0;
    part_answered[c] = 0;
  endtask

  task automatic wait_answered(int c, string what);
    for (int w = 0; w < 300 && nt_busy[c]; w++) @(posedge clk);
    if (nt_busy[c]) fail($sformatf("%s: notice of core %0d not answered", what, c));
    wait_cycles(2);
  endtask

  task automatic expect_waiting(int c, int n, string what);
    wait_cycles(n);
    if (!nt_busy[c]) fail($sformatf("%s: notice of core %0d answered too early", what, c));
  endtask

  task automatic expect_no_read(int id, string what);
    if (ops[id].rd_seen) fail($sformatf("%s: deferred read issued too early", what));
  endtask

  task automatic wait_read(int id, string what);
    for (int w = 0; w < 300 && !ops[id].mem_sent; w++) @(posedge clk);
    if (!ops[id].mem_sent) fail($sformatf("%s: deferred read not issued", what));
    wait_cycles(2);
  endtask

  task automatic wait_answer(int id, string what);
    for (int w = 0; w < 300 && !ops[id].ans_seen; w++) @(posedge clk);
    if (!ops[id].ans_seen) fail($sformatf("%s: no answer", what));
    wait_cycles(2);
  endtask

  // a request queued behind the scripted transaction, which must stay chained
  task automatic follower(int li, int core, output int f);
    push_core(li, K_RS, core);
    f = -1;
    for (int w = 0; w < 100 && f < 0; w++) begin
      @(posedge clk);
      #1;
      foreach (ops[k]) begin
        if (ops[k].line_idx == li && ops[k].kind == K_RS && int'(ops[k].core) == core &&
            ops[k].st == S_CHAINED) begin
          f = k;
        end
      end
    end
    if (f < 0) fail("follower not chained");
  endtask

  task automatic expect_chained(int f, int n, string what);
    wait_cycles(n);
    if (ops[f].st != S_CHAINED) fail($sformatf("%s: line released too early", what));
  endtask

  task automatic start_scripted(int li, kind_e kind, int core, plan_t pl, output int id);
    pl.on = 1;
    next_plan = pl;
    manual_next = 1;
    req_busy[core] = 1;
    push_core(li, kind, core);
    wait_state(li, S_ACTIVE, id);
    manual_next = 0;
    if (next_plan.on) fail("plan not used");
  endtask

  // counted broadcast: sharer notices before the broadcast is sent, between acks and
  // after the last other ack; the read waits for all of them
  task automatic dir_counted_notices();
    plan_t pl;
    int id, f;
    int li = 1 * LineTags;
    pl = empty_plan();
    pl.bc = BC_COUNTED;
    pl.counted = 5;
    pl.defer = 1;
    pl.grant = GRANT_M;
    start_scripted(li, K_RU, 1, pl, id);
    for (int c = 10; c <= 14; c++) n_part(id, c, P_COUNTED, (c % 2) == 0, 0);
    n_notice(id, 10, 0, 0);
    wait_answered(10, "counted notice before the broadcast is sent");
    n_report(id);
    n_ack(id, 11, 0, 0);
    n_notice(id, 12, 0, 1);
    wait_answered(12, "counted notice issued between acks");
    n_ack(id, 13, 0, 0);
    wait_cycles(30);
    expect_no_read(id, "one counted notice missing");
    n_notice(id, 14, 0, 0);
    wait_answered(14, "counted notice after the last other ack");
    wait_read(id, "counted ReadUnique");
    follower(li, 2, f);
    n_bdone(id);
    expect_chained(f, 30, "delivery report in, CompAck missing");
    n_compack(id);
    settle();
  endtask

  // full-ack broadcast with an Evict and a WriteBack held back
  task automatic dir_full_held();
    plan_t pl;
    int id, f;
    int li = 2 * LineTags;
    pl = empty_plan();
    pl.bc = BC_FULL;
    pl.full_n = 4;
    pl.cap = 1;
    pl.defer = 1;
    pl.grant = GRANT_E;
    start_scripted(li, K_RS, 3, pl, id);
    n_part(id, 20, P_FULL, 1, 0);
    n_part(id, 21, P_FULL, 1, 1);
    n_part(id, 22, P_FULL, 0, 0);
    n_part(id, 23, P_FULL, 0, 0);
    ops[id].cap_data = 1;
    n_notice(id, 20, 0, 0);
    n_notice(id, 21, 1, 1);
    wait_cycles(10);
    n_report(id);
    n_ack(id, 22, 0, 0);
    n_ack(id, 23, 0, 0);
    wait_answered(20, "full-ack Evict held back");
    wait_answered(21, "full-ack WriteBack held back");
    wait_cycles(30);
    expect_no_read(id, "held acks missing");
    n_ack(id, 20, 0, 0);
    n_ack(id, 21, 0, 0);
    wait_read(id, "full-ack ReadShared");
    if (!ops[id].wr_seen) fail("pulled data not written before the read");
    follower(li, 24, f);
    n_compack(id);
    expect_chained(f, 30, "CompAck in, delivery report missing");
    n_bdone(id);
    settle();
  endtask

  // named invalidations answered with evict_pending, before and after the notice
  task automatic dir_named_inv();
    plan_t pl;
    int id;
    int li = 3 * LineTags;
    pl = empty_plan();
    pl.inv_n = 3;
    pl.inv_core[0] = 30;
    pl.inv_core[1] = 31;
    pl.inv_core[2] = 32;
    pl.ans = ANS_GRANT;
    pl.grant = GRANT_E;
    start_scripted(li, K_RU, 4, pl, id);
    n_ack(id, 30, 1, 0);
    wait_cycles(4);
    n_notice(id, 30, 0, 0);
    wait_answered(30, "notice after its evict_pending ack");
    n_notice(id, 31, 0, 0);
    expect_waiting(31, 40, "queued notice before its evict_pending ack");
    n_ack(id, 31, 1, 0);
    wait_answered(31, "queued notice awaited");
    n_notice(id, 32, 0, 1);
    expect_waiting(32, 30, "tracked notice before its evict_pending ack");
    if (ops[id].ans_seen) fail("grant before the last ack");
    n_ack(id, 32, 1, 0);
    wait_answer(id, "named invalidation grant");
    wait_answered(32, "tracked notice parked until its evict_pending ack");
    n_compack(id);
    settle();

    // the owner's WriteBack crossing its forward, answered WB_DONE once awaited
    pl = empty_plan();
    pl.inv_n = 1;
    pl.inv_core[0] = 33;
    pl.own_v = 1;
    pl.own_c = 33;
    pl.ans = ANS_COMP;
    pl.grant = GRANT_M;
    start_scripted(li + 1, K_RU, 5, pl, id);
    n_notice(id, 33, 1, 0);
    expect_waiting(33, 30, "owner WriteBack before its evict_pending ack");
    n_ack(id, 33, 1, 0);
    wait_answered(33, "owner WriteBack awaited");
    wait_answer(id, "forward comp");
    n_compack(id);
    settle();
  endtask

  // the requester's and the owner's own notices are never absorbed
  task automatic dir_own_notices();
    plan_t pl;
    int id;
    int li = 4 * LineTags;
    pl = empty_plan();
    pl.bc = BC_COUNTED;
    pl.counted = 2;
    pl.own_v = 1;
    pl.own_c = 6;
    pl.ans = ANS_GRANT;
    pl.grant = GRANT_M;
    start_scripted(li, K_RU, 6, pl, id);
    n_part(id, 40, P_COUNTED, 0, 0);
    n_part(id, 41, P_COUNTED, 0, 0);
    n_report(id);
    n_ack(id, 40, 0, 0);
    n_ack(id, 41, 0, 0);
    wait_answer(id, "counted grant");
    n_notice(id, 6, 1, 1);
    expect_waiting(6, 40, "requester WriteBack during its counted broadcast");
    n_compack(id);
    expect_waiting(6, 30, "requester WriteBack before the delivery report");
    n_bdone(id);
    wait_answered(6, "requester WriteBack after release");
    settle();

    pl = empty_plan();
    pl.bc = BC_FULL;
    pl.full_n = 2;
    pl.cap = 1;
    pl.defer = 1;
    pl.grant = GRANT_M;
    start_scripted(li + 1, K_RU, 7, pl, id);
    n_part(id, 42, P_FULL, 0, 0);
    n_part(id, 43, P_FULL, 0, 0);
    n_report(id);
    n_ack(id, 42, 0, 0);
    n_ack(id, 43, 0, 0);
    wait_read(id, "full-ack ReadUnique");
    n_notice(id, 7, 0, 0);
    expect_waiting(7, 40, "requester Evict during its full-ack broadcast");
    n_compack(id);
    n_bdone(id);
    n_offer(7);
    wait_answered(7, "requester Evict after release");
    settle();

    // a requester's Evict during its own counted broadcast is never counted
    pl = empty_plan();
    pl.bc = BC_COUNTED;
    pl.counted = 2;
    pl.defer = 1;
    pl.grant = GRANT_M;
    start_scripted(li + 3, K_RU, 12, pl, id);
    n_part(id, 46, P_COUNTED, 0, 0);
    n_part(id, 47, P_COUNTED, 0, 0);
    n_notice(id, 12, 0, 0);
    n_report(id);
    expect_waiting(12, 40, "requester Evict during its counted broadcast");
    n_ack(id, 46, 0, 0);
    n_ack(id, 47, 0, 0);
    wait_read(id, "counted ReadUnique of a shared line");
    n_compack(id);
    n_bdone(id);
    n_offer(12);
    wait_answered(12, "requester Evict after release");
    settle();

    // an owner that no named snoop removed keeps its notice out of the count
    pl = empty_plan();
    pl.bc = BC_COUNTED;
    pl.counted = 1;
    pl.own_v = 1;
    pl.own_c = 44;
    pl.ans = ANS_COMP;
    pl.grant = GRANT_M;
    start_scripted(li + 2, K_RU, 8, pl, id);
    ops[id].own_c = 44;
    ops[id].own_v = 1;
    n_part(id, 45, P_COUNTED, 0, 0);
    n_notice(id, 44, 0, 0);
    n_report(id);
    expect_waiting(44, 40, "owner Evict during a counted broadcast");
    n_ack(id, 45, 0, 0);
    wait_answer(id, "counted comp");
    n_compack(id);
    n_bdone(id);
    n_offer(44);
    wait_answered(44, "owner Evict after release");
    settle();
  endtask

  // CompAck and delivery report in either order, before and after the tracker finishes
  task automatic dir_report_order();
    plan_t pl;
    int id, f;
    for (int v = 0; v < 3; v++) begin
      int li = 5 * LineTags + v;
      pl = empty_plan();
      pl.bc = BC_COUNTED;
      pl.counted = 1;
      pl.own_v = 1;
      pl.own_c = 9 + v;
      pl.ans = ANS_GRANT;
      pl.grant = GRANT_M;
      start_scripted(li, K_RU, 9 + v, pl, id);
      n_part(id, 46 + v, P_COUNTED, 0, 0);
      n_report(id);
      if (v == 2) n_bdone(id);
      follower(li, 49 + v, f);
      n_ack(id, 46 + v, 0, 0);
      wait_answer(id, "grant");
      if (v == 0) begin
        n_compack(id);
        expect_chained(f, 30, "CompAck in, tracker finished, report missing");
        if (u_dut.u_lock.cmp_valid_q == '0)
          fail("finished tracker without its report kept no completion entry");
        n_bdone(id);
      end else if (v == 1) begin
        n_bdone(id);
        expect_chained(f, 30, "report in, CompAck missing");
        n_compack(id);
      end else begin
        expect_chained(f, 30, "early report in, CompAck missing");
        n_compack(id);
      end
      settle();
    end
  endtask

  // counted back-invalidations fill the eviction class while their notices are claimed
  task automatic dir_bi_headroom();
    int bis[$];
    int held[$];
    int waiting;
    plan_t pl;
    pl = empty_plan();
    pl.on = 1;
    pl.bc = BC_COUNTED;
    pl.counted = 1;
    next_bi_plan = pl;
    for (int k = 0; k < 12; k++) begin
      int a;
      force_victim = 1;
      push_core(k * LineTags + 1, K_RS, 2);
      wait_state(k * LineTags + 1, S_ACTIVE, a);
      for (int w = 0; w < 100 && force_victim; w++) @(posedge clk);
      if (force_victim) fail("no victim taken");
      wait_cycles(20);
    end
    next_bi_plan.on = 0;
    foreach (ops[k]) if (ops[k].kind == K_BI && !op_done(k)) bis.push_back(k);
    if (bis.size() != 12) fail($sformatf("%0d back-invalidations hold trackers", bis.size()));
    if (trk_dir_bi_avail) fail("back-invalidation took a kept tracker");
    hold_next = 1;
    for (int k = 0; k < 4; k++) begin
      evq_v[k] = 1;
      evq_li[k] = k * LineTags + ReqTags - 1;
      evq_wb[k] = 1;
      evq_off_at[k] = cycle;
      nt_busy[k] = 1;
      wait_cycles(10);
    end
    wait_cycles(30);
    foreach (ops[k]) if (ops[k].kind == K_WB && ops[k].hold) held.push_back(k);

    // no spare is held, so the notices leave it the last tracker of the quota
    if (held.size() != int'(QuotaEvictDefault) - 12 - 1) begin
      fail($sformatf("%0d notices beside the back-invalidations", held.size()));
    end
    waiting = 0;
    for (int k = 0; k < 4; k++) waiting += int'(evq_v[k]);
    if (waiting != 4 - held.size()) fail("notice took the last tracker of the quota");
    hold_next = 0;
    for (int k = 4; k < 8; k++) begin
      evq_v[k] = 1;
      evq_li[k] = k * LineTags + ReqTags - 1;
      evq_wb[k] = 0;
      evq_off_at[k] = cycle;
      nt_busy[k] = 1;
    end
    foreach (bis[i]) begin
      n_part(bis[i], 20 + i, P_COUNTED, 1, 0);
      n_notice(bis[i], 20 + i, 0, i % 2);
    end
    foreach (bis[i]) wait_answered(20 + i, "notice of a counted back-invalidation");
    for (int k = 4; k < 8; k++) begin
      if (!evq_v[k]) fail("idle notice issued while the class was full");
    end
    foreach (bis[i]) begin
      n_report(bis[i]);
      n_bdone(bis[i]);
    end
    wait_cycles(40);
    if (!trk_dir_bi_avail) fail("back-invalidations did not free their trackers");
    foreach (held[k]) release_hold(held[k]);
    settle();
  endtask

  // An Evict from a full-ack sharer is sent around the release of the head ahead, so that
  // it reaches d4 before, while and after the woken head turns active. The sharer holds
  // its ack until the Evict is answered.
  task automatic dir_woken_head();
    plan_t pl;
    int a, h;
    for (int v = 0; v < 12; v++) begin
      int li = 6 * LineTags + v;
      pl = empty_plan();
      pl.ans = ANS_GRANT;
      pl.grant = GRANT_E;
      start_scripted(li, K_RU, 2, pl, a);
      wait_answer(a, "head ahead of the woken one");

      manual_next  = 1;
      req_busy[30] = 1;
      push_core(li, K_RU, 30);
      h = -1;
      for (int w = 0; w < 100 && h < 0; w++) begin
        @(posedge clk);
        #1;
        foreach (ops[k]) begin
          if (ops[k].line_idx == li && ops[k].kind == K_RU && int'(ops[k].core) == 30 &&
              ops[k].st == S_CHAINED) begin
            h = k;
          end
        end
      end
      manual_next = 0;
      if (h < 0) fail("woken head not chained");

      pl = empty_plan();
      pl.on = 1;
      pl.bc = BC_FULL;
      pl.full_n = 2;
      pl.cap = 1;
      pl.defer = 1;
      pl.grant = GRANT_M;
      next_plan = pl;
      n_part(h, 25, P_FULL, 1, 0);
      n_part(h, 26, P_FULL, 0, 0);
      add_core_event(cycle + v, E_NOTICE, h, 0, 25, 0, 1);
      n_compack(a);
      for (int w = 0; w < 100 && ops[h].st != S_ACTIVE; w++) @(posedge clk);
      if (ops[h].st != S_ACTIVE) fail("woken head not active");
      if (next_plan.on) fail("plan not used");
      n_report(h);
      n_ack(h, 26, 0, 0);
      wait_answered(25, "Evict around the wake of its head");
      n_ack(h, 25, 0, 0);
      wait_read(h, "full-ack ReadUnique of a woken head");
      n_compack(h);
      n_bdone(h);
      settle();
    end
  endtask

  task automatic run_notice_directed();
    delay_max = 10;
    note_pct  = 0;
    claim_pct = 100;
    dir_counted_notices();
    dir_full_held();
    dir_named_inv();
    dir_own_notices();
    dir_report_order();
    dir_bi_headroom();
    dir_woken_head();
    drain();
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
    directed = (mode == "lock") || (mode == "notice") || (mode == "spare_quota") ||
        (mode == "spare_reserve") || (mode == "victim") || (mode == "notice_spare") ||
        (mode == "spare_lowered") || (mode == "spare_pool_room");
    quota_evict_arg = int'(QuotaEvictDefault);
    quota_lowered_arg = int'(ReserveEvict);
    notices_arg = 0;
    quota_core_arg = NumTrk;
    void'($value$plusargs("quota=%d", quota_evict_arg));
    void'($value$plusargs("lowered=%d", quota_lowered_arg));
    void'($value$plusargs("notices=%d", notices_arg));
    void'($value$plusargs("core_quota=%d", quota_core_arg));
    nmode = (mode == "bcast") || (mode == "notice");
    claim_pct = 70;
    rd_ready_pct = 70;
    note_pct = 35;
    void'($value$plusargs("notes=%d", note_pct));
    offer_core = -1;
    offer_rr   = 0;
    for (int c = 0; c < NumCores; c++) begin
      evq_v[c] = 0;
      evq_li[c] = 0;
      evq_wb[c] = 0;
      evq_off_at[c] = 0;
      nt_busy[c] = 0;
      req_busy[c] = 0;
      part_op[c] = -1;
      part_kind[c] = P_NONE;
      part_note[c] = 0;
      part_wb[c] = 0;
      part_data[c] = 0;
      part_answered[c] = 0;
    end
    next_plan = empty_plan();
    next_bi_plan = empty_plan();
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
    ctrl_trk_quota.evict = (mode == "spare_reserve") ? ReserveEvict : QuotaEvictDefault;
    spare_quota_evict = ctrl_trk_quota.evict;
    spare_lowered = 0;
    lowered_steps = 0;
    spare_returns = 0;
    ctrl_query_core = '0;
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
    snp_trk_bcast_valid = 0;
    snp_trk_bcast_htag = '0;
    snp_trk_bcast_acks = '0;
    snp_trk_bdone_valid = 0;
    snp_trk_bdone_htag = '0;
    ing_trk_claim_ready = 0;
    mem_trk_rd_ready = 0;
    dir_trk_disp_valid_d6 = 0;
    dir_trk_disp_d6 = '0;
    dir_trk_bi_valid_d6 = 0;
    dir_trk_bi_d6 = '0;
    dir_bi_valid_d6 = 0;
    bi_snp_valid = 0;
    snp_bi_ready = 0;
    victim_hold = 0;
    victim_sticky = 0;
    force_bi_acks = -1;
    alloc_pend = 0;
    for (int s = 2; s <= 6; s++) begin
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
    if (mode == "notice") begin
      run_notice_directed();
    end else if (mode == "spare_quota") begin
      delay_max = 10;
      dir_spare_quota();
      drain();
    end else if (mode == "spare_reserve") begin
      delay_max = 10;
      dir_spare_reserve();
      drain();
    end else if (mode == "victim") begin
      delay_max = 10;
      dir_victim_room();
      drain();
    end else if (mode == "notice_spare") begin
      delay_max = 10;
      dir_notice_spare();
      drain();
    end else if (mode == "spare_lowered") begin
      delay_max = 10;
      dir_spare_lowered();
      drain();
    end else if (mode == "spare_pool_room") begin
      delay_max = 10;
      dir_spare_pool_room();
      drain();
    end else if (directed) begin
      run_directed();
    end else begin
      for (int w = 0; w < max_cycles && reqs_made < num_reqs; w++) begin
        @(posedge clk);
        if (mode == "quota" || mode == "quota_live") snp_trk_ready <= (urand(0, 9) != 0);
      end
      snp_trk_ready <= 1;
      ctrl_trk_quota.core <= QuotaCoreDefault;
      ctrl_trk_quota.evict <= QuotaEvictDefault;
      drain();
      if (trk_ing_core_free != QuotaCoreDefault) fail("core free count after drain");
      if (mode == "quota_live") begin
        $display("%s quota raised %0d and lowered %0d times with the class full", test_name,
                 quota_up_full, quota_down_full);
        $display("%s busy report checked %0d cycles busy and %0d idle", test_name,
                 busy_checks_high, busy_checks_low);
        if (quota_up_full < 10 || quota_down_full < 10 || busy_checks_high < 1000 ||
            busy_checks_low < 1000) begin
          fail("live quota run too short");
        end
        if (trk_ctrl_usage != '{core: '0, io: '0, evict: 7'd1}) fail("usage after drain");
      end
      if (!trk_dir_bi_avail) fail("no spare after drain");
    end
    $display("%s allocations %0d activations %0d cycles %0d spares given back %0d", test_name,
             allocs, actives, cycle, spare_returns);
    if (nmode) begin
      $display("%s claims %0d resolved at d4 %0d replayed %0d deferred reads %0d own notices %0d",
               test_name, claims, resolves, notice_replays, deferred_reads, own_notices);
      if (mode == "bcast" && (claims == 0 || resolves == 0 || deferred_reads == 0 || own_notices == 0)) begin
        fail("random run did not reach every notice path");
      end
    end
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
