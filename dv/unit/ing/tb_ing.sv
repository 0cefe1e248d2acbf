module tb_ing;
  import lhn_pkg::*;

  localparam int unsigned NumTxn = 1 << TxnW;
  localparam int unsigned DrainLimit = 100000;
  localparam int unsigned ResetHold = 3;
  // answer queue and response queue of the specification's ingress
  localparam int unsigned AnswerQueueDepth = 4;
  localparam int unsigned RspQueueDepth = 2;
  // core responses that may pass a claimed answer while both kinds wait
  localparam int unsigned AnswerPassLimit = AnswerQueueDepth + RspQueueDepth + 1;

  typedef enum int {
    TXN_IDLE,
    TXN_SENT,
    TXN_RETRIED,
    TXN_GRANTED,
    TXN_RESENT,
    TXN_REFUSED,
    TXN_BAD_RESENT,
    TXN_STALE
  } txn_state_e;

  typedef enum int {
    NOTICE_IDLE,
    NOTICE_OPEN,
    NOTICE_CLAIMED,
    NOTICE_TAKEN
  } notice_state_e;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  mesh_hn_req_valid;
  req_flit_t                             mesh_hn_req_flit;
  logic          [         1:0]          hn_mesh_req_credit;
  logic                                  dir_ing_init_done;
  logic                                  ing_trk_core_valid;
  req_flit_t                             ing_trk_core_req;
  logic                                  trk_ing_core_ready;
  logic          [  QuotaW-1:0]          trk_ing_core_free;
  logic                                  trk_ing_blocked_set_valid;
  logic          [    SetW-1:0]          trk_ing_blocked_set;
  logic                                  ing_trk_evict_valid;
  req_flit_t                             ing_trk_evict_req;
  logic                                  trk_ing_evict_ready;
  logic          [NumCores-1:0]          ing_trk_evq_valid;
  logic          [NumCores-1:0][LaW-1:0] ing_trk_evq_line;
  logic          [NumCores-1:0]          ing_trk_evq_wb;
  logic                                  trk_ing_claim_valid;
  notice_claim_t                         trk_ing_claim;
  logic                                  ing_trk_claim_ready;
  logic                                  ing_out_rsp_valid;
  rspo_flit_t                            ing_out_rsp_flit;
  logic                                  out_ing_rsp_ready;
  logic          [NumCores-1:0]          ctrl_ing_refuse;
  logic          [   CoreW-1:0]          ctrl_query_core;
  logic                                  ing_ctrl_core_busy;

  lhn_ingress u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mesh_hn_req_valid        (mesh_hn_req_valid),
      .mesh_hn_req_flit         (mesh_hn_req_flit),
      .hn_mesh_req_credit       (hn_mesh_req_credit),
      .dir_ing_init_done        (dir_ing_init_done),
      .ctrl_ing_refuse          (ctrl_ing_refuse),
      .ctrl_query_core          (ctrl_query_core),
      .ing_ctrl_core_busy       (ing_ctrl_core_busy),
      .ing_trk_core_valid       (ing_trk_core_valid),
      .ing_trk_core_req         (ing_trk_core_req),
      .trk_ing_core_ready       (trk_ing_core_ready),
      .trk_ing_core_free        (trk_ing_core_free),
      .trk_ing_blocked_set_valid(trk_ing_blocked_set_valid),
      .trk_ing_blocked_set      (trk_ing_blocked_set),
      .ing_trk_evict_valid      (ing_trk_evict_valid),
      .ing_trk_evict_req        (ing_trk_evict_req),
      .trk_ing_evict_ready      (trk_ing_evict_ready),
      .ing_trk_evq_valid        (ing_trk_evq_valid),
      .ing_trk_evq_line         (ing_trk_evq_line),
      .ing_trk_evq_wb           (ing_trk_evq_wb),
      .trk_ing_claim_valid      (trk_ing_claim_valid),
      .trk_ing_claim            (trk_ing_claim),
      .ing_trk_claim_ready      (ing_trk_claim_ready),
      .ing_out_rsp_valid        (ing_out_rsp_valid),
      .ing_out_rsp_flit         (ing_out_rsp_flit),
      .out_ing_rsp_ready        (out_ing_rsp_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // settings
  string                    name;
  int unsigned              seed;
  int unsigned              trackers;
  int unsigned              accept_pct;
  int unsigned              release_pct;
  int unsigned              rsp_ready_pct;
  int unsigned              evict_ready_pct;
  int unsigned              claim_pct;
  int unsigned              race_pct;
  int unsigned              oldest_pct;
  int unsigned              load_pct;
  int unsigned              evict_pct;
  int unsigned              amo_pct;
  int unsigned              amo_bad_pct;
  int unsigned              bad_resend_permil;
  int unsigned              need_amo;
  int unsigned              traffic_cycles;
  int unsigned              reset_at;
  int unsigned              no_retry;
  int unsigned              need_buffer;
  int unsigned              need_open;
  int unsigned              need_mix;
  int unsigned              check_latency;
  int unsigned              hot_sets;
  int unsigned              block_pct;
  int unsigned              block_len;
  int unsigned              need_skip;
  int unsigned              need_blocked_retry;
  int unsigned              need_pass;
  int unsigned              leave_permil;
  int unsigned              need_refused;
  int unsigned              leave_hold;
  int unsigned              abandon_pct;
  int unsigned              resend_delay;
  int unsigned              stale_join;
  int unsigned              need_stale;
  int unsigned              first_pct;
  int unsigned              need_first;

  // domain leave: refused cores and the busy query
  bit                       refused               [NumCores];
  longint                   refused_at            [NumCores];
  int                       refused_count;
  bit                       busy_hist             [       2];
  bit                       rsp_hist              [       2];
  longint                   query_since;
  int                       refused_new_count;

  // refusals timed to the first cycle of a request in the presented register
  req_flit_t                present_prev;
  bit                       taken_prev;
  int                       first_head_count;
  int                       first_buffer_count;

  // atomics: issued new and from the buffer, retried, refused for their operands
  int                       amo_new_count;
  int                       amo_resend_count;
  int                       amo_retry_count;
  int                       amo_misaligned_count;
  int                       amo_undefined_count;
  int                       amo_refused_count;
  int                       bad_resend_count;
  int                       bad_resend_phase;
  int                       refused_resend_count;
  int                       dropped_count;
  int                       dropped_phase;
  int                       refused_resend_phase;
  int                       join_count;
  int                       busy_low_seen;

  // set blocked by the tracker model, this cycle and the one before
  bit                       block_valid;
  logic          [SetW-1:0] block_set;
  int                       block_left;
  bit                       block_prev_valid;
  logic          [SetW-1:0] block_prev_set;
  longint                   resend_wait_max;
  int                       skip_cycles;

  // new requests in arrival order, and reads retried at the head for a blocked set
  int                       new_queue             [       $];
  bit                       blocked_head          [NumCores] [NumTxn];
  bit                       behind_valid;
  logic          [SetW-1:0] behind_set;
  int                       blocked_retry_count;
  int                       pass_count;

  // core models
  txn_state_e               txn_state             [NumCores] [NumTxn];
  req_flit_t                txn_req               [NumCores] [NumTxn];
  longint                   txn_sent              [NumCores] [NumTxn];
  int                       retried               [NumCores] [     $];
  int                       resend_queue          [       $];
  longint                   txn_granted_at        [NumCores] [NumTxn];

  // grants pushed and not yet used, given back when the core is refused
  int                       model_granted         [NumCores];
  int                       stale_count;
  int                       stale_phase;
  int                       abandoned_count;
  int                       abandoned_phase;
  int                       stale_after_join;
  int                       outstanding;
  int                       core_credits;
  int                       evict_credits;
  bit                       init_seen;
  bit                       init_prev;
  longint                   init_cycle;
  int                       initial_credits;
  int                       initial_evict_credits;

  // notice model, one notice per core
  notice_state_e            notice_state          [NumCores];
  logic          [ LaW-1:0] notice_line           [NumCores];
  bit                       notice_wb             [NumCores];
  longint                   notice_seq            [NumCores];
  longint                   notice_free_at        [NumCores];
  notice_claim_t            notice_claim          [NumCores];
  int                       notice_passed         [NumCores];
  longint                   seq_next;

  // expected offer, round robin over cores
  bit                       offer_valid_model;
  int                       offer_core_model;
  int                       offer_last;

  // grant order reference
  int                       model_pending         [NumCores];
  int                       model_list            [       $];

  // tracker model
  int                       busy;
  int                       free_now;
  bit                       claim_drive;
  notice_claim_t            claim_drive_value;

  // resends granted and not yet issued, as seen at the ports
  int                       promised;
  int                       buffer_peak;
  int                       buffer_cycles;

  // first access after a reset
  bit                       probe_armed;
  bit                       probe_wait;
  bit                       probe_blocked;
  longint                   probe_cycle;
  req_flit_t                probe_req;

  longint                   cycle;
  longint                   watchdog;
  int                       new_count;
  int                       issued_count;
  int                       resend_count;
  int                       retry_count;
  int                       grant_count;
  int                       error_count;
  int                       notice_count;
  int                       claim_count;
  int                       claims_lost;
  int                       race_count;
  int                       take_count;
  int                       answer_count;
  int                       reset_count;
  int                       open_peak;
  int                       mixed_cycles;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string reason);
    $display("RESULT %s FAIL %s (cycle %0d, seed %0d)", name, reason, cycle, seed);
    $fatal(1, reason);
  endtask

  function automatic int arg_or(string pattern, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs(pattern, value)) begin
      return value;
    end
    return fallback;
  endfunction

  function automatic rspo_op_e answer_op(ans_e answer);
    case (answer)
      ANS_WB_PULL: return RSPO_WB_PULL;
      ANS_WB_DONE: return RSPO_WB_DONE;
      default:     return RSPO_EVICT_ACK;
    endcase
  endfunction

  // a line address, drawn from a few sets when the test asks for hot sets
  function automatic logic [PaW-1:0] random_addr();
    logic [LaW-1:0] line = LaW'({$urandom, $urandom});
    if (hot_sets != 0) begin
      line[SetW+3:4] = SetW'(($urandom % hot_sets) * 37);
    end
    return {line, LineOffW'(0)};
  endfunction

  // naturally aligned for its size, with one of the ten defined operations
  function automatic bit amo_aligned(req_flit_t req);
    int unsigned bytes = (req.amo_size == AMO_SIZE_D) ? 8 : 4;
    return (int'(req.addr[LineOffW-1:0]) % bytes) == 0;
  endfunction

  function automatic bit amo_defined(req_flit_t req);
    return int'(req.amo_op) <= int'(AMO_CAS);
  endfunction

  function automatic bit amo_illegal(req_flit_t req);
    return req.op == REQ_AMO && !(amo_aligned(req) && amo_defined(req));
  endfunction

  // an atomic of random size, operation and offset, some of them misaligned or undefined
  function automatic req_flit_t random_amo(req_flit_t flit);
    int unsigned bytes;
    flit.op = REQ_AMO;
    flit.amo_size = chance(50) ? AMO_SIZE_D : AMO_SIZE_W;
    bytes = (flit.amo_size == AMO_SIZE_D) ? 8 : 4;
    if (chance(amo_bad_pct)) begin
      flit.amo_op = amo_op_e'(10 + ($urandom % 6));
    end else begin
      flit.amo_op = amo_op_e'($urandom % 10);
    end
    flit.addr[LineOffW-1:0] = LineOffW'(($urandom % (64 / bytes)) * bytes);
    if (chance(amo_bad_pct)) begin
      flit.addr[LineOffW-1:0] = flit.addr[LineOffW-1:0] + LineOffW'(1 + ($urandom % (bytes - 1)));
    end
    flit.amo_data = {$urandom, $urandom};
    flit.amo_compare = {$urandom, $urandom};
    return flit;
  endfunction

  function automatic bit set_blocked(logic [PaW-1:0] addr, bit valid, logic [SetW-1:0] set);
    return valid && (la_set(addr[PaW-1:LineOffW]) == set);
  endfunction

  // a buffered resend of a core refused two cycles ago or earlier is answered, not presented
  function automatic bit resend_refused(int c);
    return refused[c] && refused_at[c] < cycle - 1;
  endfunction

  // the resend the buffer must present: the oldest in the buffer whose set was not
  // blocked in the previous cycle or whose core is refused, as key core * NumTxn + txn,
  // or -1; pick_refused is set when that oldest one is to be answered with an error
  function automatic int expected_resend(output int oldest_any, output bit pick_refused);
    int key = -1;
    longint best = -1;
    longint best_any = -1;
    oldest_any   = -1;
    pick_refused = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      for (int t = 0; t < NumTxn; t++) begin
        if (txn_state[c][t] == TXN_RESENT && txn_sent[c][t] < cycle) begin
          if (best_any < 0 || txn_sent[c][t] < best_any) begin
            best_any   = txn_sent[c][t];
            oldest_any = c * NumTxn + t;
          end
          if ((resend_refused(
                  c
              ) || !set_blocked(
                  txn_req[c][t].addr, block_prev_valid, block_prev_set
              )) && (best < 0 || txn_sent[c][t] < best)) begin
            best = txn_sent[c][t];
            key = c * NumTxn + t;
            pick_refused = resend_refused(c);
          end
        end
      end
    end
    return key;
  endfunction

  function automatic bit core_in_list(int c);
    foreach (model_list[i]) begin
      if (model_list[i] == c) return 1'b1;
    end
    return 1'b0;
  endfunction

  // work of a core that the ingress must report busy
  // a grant counts until its resend arrives, except while the core is refused
  function automatic bit model_core_busy(int c);
    if (model_granted[c] != 0 && !refused[c]) return 1'b1;
    for (int t = 0; t < NumTxn; t++) begin
      if (txn_state[c][t] != TXN_IDLE && txn_state[c][t] != TXN_REFUSED &&
          txn_state[c][t] != TXN_GRANTED)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic clear_model();
    for (int c = 0; c < NumCores; c++) begin
      for (int t = 0; t < NumTxn; t++) begin
        txn_state[c][t] = TXN_IDLE;
        blocked_head[c][t] = 1'b0;
      end
      retried[c].delete();
      model_pending[c] = 0;
      model_granted[c] = 0;
      refused[c] = 1'b0;
      if (notice_state[c] == NOTICE_CLAIMED) begin
        claims_lost++;
      end
      notice_state[c]   = NOTICE_IDLE;
      notice_free_at[c] = 0;
    end
    resend_queue.delete();
    new_queue.delete();
    behind_valid = 1'b0;
    model_list.delete();
    outstanding = 0;
    core_credits = 0;
    evict_credits = 0;
    busy = 0;
    init_seen = 1'b0;
    init_prev = 1'b0;
    initial_credits = 0;
    initial_evict_credits = 0;
    retry_count = 0;
    grant_count = 0;
    resend_count = 0;
    promised = 0;
    offer_valid_model = 1'b0;
    offer_last = -1;
    block_valid = 1'b0;
    block_set = '0;
    block_left = 0;
    block_prev_valid = 1'b0;
    block_prev_set = '0;
    refused_count = 0;
    dropped_phase = 0;
    stale_phase = 0;
    abandoned_phase = 0;
    refused_resend_phase = 0;
    bad_resend_phase = 0;
    busy_hist = '{1'b0, 1'b0};
    rsp_hist = '{1'b1, 1'b1};
    busy_low_seen = 0;
    ctrl_ing_refuse = '0;
  endtask

  function automatic int notices_busy();
    int count = 0;
    for (int c = 0; c < NumCores; c++) begin
      if (notice_state[c] != NOTICE_IDLE) count++;
    end
    return count;
  endfunction

  function automatic int notices_open();
    int count = 0;
    for (int c = 0; c < NumCores; c++) begin
      if (notice_state[c] == NOTICE_OPEN) count++;
    end
    return count;
  endfunction

  // resends that reached the slice in an earlier cycle and are not yet issued
  function automatic int resends_waiting();
    int waiting = 0;
    for (int c = 0; c < NumCores; c++) begin
      for (int t = 0; t < NumTxn; t++) begin
        if (txn_state[c][t] == TXN_RESENT && txn_sent[c][t] < cycle) waiting++;
      end
    end
    return waiting;
  endfunction

  function automatic bit core_resends(int c);
    foreach (resend_queue[i]) begin
      if (resend_queue[i] / NumTxn == c) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic leave_new_queue(int c, int t);
    foreach (new_queue[i]) begin
      if (new_queue[i] == c * NumTxn + t) begin
        new_queue.delete(i);
        return;
      end
    end
    fail($sformatf("core %0d txn %0d left the core queue twice", c, t));
  endtask

  // a notice from a core that has none outstanding
  task automatic send_notice();
    req_flit_t flit;
    int c = $urandom % NumCores;
    for (int i = 0; i < NumCores; i++) begin
      int k = (c + i) % NumCores;
      if (notice_state[k] == NOTICE_IDLE && notice_free_at[k] <= cycle) begin
        flit = '0;
        flit.op = chance(50) ? REQ_EVICT : REQ_WRITEBACK;
        flit.src = CoreW'(k);
        flit.addr = random_addr();
        evict_credits--;
        notice_count++;
        mesh_hn_req_valid = 1'b1;
        mesh_hn_req_flit  = flit;
        return;
      end
    end
  endtask

  // new flits and resends
  task automatic drive_mesh(bit generate_new);
    req_flit_t flit;
    mesh_hn_req_valid = 1'b0;
    mesh_hn_req_flit  = '0;

    if ((resend_queue.size() != 0) && (core_credits > 0) &&
        (txn_granted_at[resend_queue[0]/NumTxn][resend_queue[0]%NumTxn] + longint'(resend_delay) <=
         cycle)) begin
      int key = resend_queue.pop_front();
      int c = key / NumTxn;
      int t = key % NumTxn;
      flit = txn_req[c][t];
      flit.granted = 1'b1;
      txn_state[c][t] = TXN_RESENT;
      // A resend whose operands fail the check is refused at the queue head, and its grant
      // is retired there.
      if (($urandom % 1000) < bad_resend_permil) begin
        flit = random_amo(flit);
        flit.amo_op = amo_op_e'(int'(AMO_CAS) + 1);
        txn_state[c][t] = TXN_BAD_RESENT;
        new_queue.push_back(c * NumTxn + t);
      end
      txn_req[c][t]  = flit;
      txn_sent[c][t] = cycle;
      core_credits--;
      mesh_hn_req_valid = 1'b1;
      mesh_hn_req_flit  = flit;
      return;
    end

    if (!(generate_new && (chance(load_pct) || (probe_armed && core_credits > 0)))) begin
      return;
    end

    if (!probe_armed && chance(evict_pct)) begin
      if (evict_credits > 0) begin
        send_notice();
      end
      return;
    end

    if (core_credits > 0) begin
      int c = $urandom % NumCores;
      int t = $urandom % NumTxn;
      if (txn_state[c][t] != TXN_IDLE) begin
        return;
      end
      flit = '0;
      flit.src = CoreW'(c);
      flit.txn = TxnW'(t);
      flit.granted = 1'b0;
      flit.addr = random_addr();
      if (!probe_armed && chance(amo_pct)) begin
        flit = random_amo(flit);
      end else begin
        flit.op = chance(50) ? REQ_READ_SHARED : REQ_READ_UNIQUE;
      end
      txn_req[c][t] = flit;
      txn_state[c][t] = TXN_SENT;
      txn_sent[c][t] = cycle;
      blocked_head[c][t] = 1'b0;
      new_queue.push_back(c * NumTxn + t);
      outstanding++;
      new_count++;
      core_credits--;
      mesh_hn_req_valid = 1'b1;
      mesh_hn_req_flit  = flit;
      if (probe_armed) begin
        probe_armed = 1'b0;
        probe_wait  = 1'b1;
        probe_cycle = cycle;
        probe_req   = flit;
      end
    end
  endtask

  // tracker side of the eviction queue: claims in and out of order, some on the offer
  task automatic drive_notice_side();
    int pick = -1;
    trk_ing_claim_valid = 1'b0;
    trk_ing_claim = '0;
    trk_ing_evict_ready = ing_trk_evict_valid && chance(evict_ready_pct);
    if (!chance(claim_pct) || notices_open() == 0) begin
      return;
    end
    if (offer_valid_model && chance(race_pct)) begin
      pick = offer_core_model;
    end else if (chance(oldest_pct)) begin
      longint oldest = -1;
      for (int c = 0; c < NumCores; c++) begin
        if (notice_state[c] == NOTICE_OPEN && (oldest < 0 || notice_seq[c] < oldest)) begin
          oldest = notice_seq[c];
          pick   = c;
        end
      end
    end else begin
      int start = $urandom % NumCores;
      for (int i = 0; i < NumCores; i++) begin
        int k = (start + i) % NumCores;
        if (notice_state[k] == NOTICE_OPEN) begin
          pick = k;
          break;
        end
      end
    end
    trk_ing_claim_valid = 1'b1;
    trk_ing_claim.core  = CoreW'(pick);
    if (notice_wb[pick]) begin
      trk_ing_claim.answer = chance(50) ? ANS_WB_PULL : ANS_WB_DONE;
    end else begin
      trk_ing_claim.answer = ANS_EVICT_ACK;
    end
    trk_ing_claim.htag = HtagW'($urandom);
    trk_ing_claim.slot = WdbW'($urandom);
    // a claimed offer is not also taken
    if (offer_valid_model && pick == offer_core_model) begin
      trk_ing_evict_ready = 1'b0;
    end
  endtask

  // eviction queue contents and offer against the model, before this cycle's events
  task automatic check_notice_ports();
    for (int c = 0; c < NumCores; c++) begin
      bit open = (notice_state[c] == NOTICE_OPEN);
      if (ing_trk_evq_valid[c] != open) begin
        fail($sformatf("eviction entry %0d valid %0d, model says %0d", c, ing_trk_evq_valid[c], open
             ));
      end
      if (open && (ing_trk_evq_line[c] != notice_line[c] || ing_trk_evq_wb[c] != notice_wb[c])) begin
        fail($sformatf("eviction entry %0d contents differ", c));
      end
    end
    if (ing_trk_evict_valid != offer_valid_model) begin
      fail($sformatf(
           "notice offer valid %0d, model says %0d", ing_trk_evict_valid, offer_valid_model));
    end
    if (offer_valid_model) begin
      req_flit_t want = '0;
      want.op   = notice_wb[offer_core_model] ? REQ_WRITEBACK : REQ_EVICT;
      want.src  = CoreW'(offer_core_model);
      want.addr = {notice_line[offer_core_model], LineOffW'(0)};
      if (ing_trk_evict_req != want) begin
        fail($sformatf(
             "notice offer names core %0d, model says core %0d",
             ing_trk_evict_req.src,
             offer_core_model
             ));
      end
    end
    if (ing_trk_claim_ready !== 1'b1 && ing_trk_claim_ready !== 1'b0) begin
      fail("claim ready unknown");
    end
  endtask

  // notice events of this cycle, then the next offer
  task automatic observe_notices();
    bit reload;
    bit claim_fire = trk_ing_claim_valid && ing_trk_claim_ready;
    bit take_fire = ing_trk_evict_valid && trk_ing_evict_ready;
    int claimed_core = int'(trk_ing_claim.core);

    if (claim_fire && take_fire && claimed_core == offer_core_model) begin
      fail("testbench claimed and took one notice");
    end
    reload = !offer_valid_model || take_fire || (claim_fire && claimed_core == offer_core_model);

    if (take_fire) begin
      int c = offer_core_model;
      notice_state[c]   = NOTICE_TAKEN;
      notice_free_at[c] = cycle + 1 + longint'($urandom % 40);
      take_count++;
    end
    if (claim_fire) begin
      if (notice_state[claimed_core] != NOTICE_OPEN) begin
        fail("testbench claimed a notice that is not open");
      end
      notice_state[claimed_core]  = NOTICE_CLAIMED;
      notice_claim[claimed_core]  = trk_ing_claim;
      notice_passed[claimed_core] = 0;
      claim_count++;
      if (offer_valid_model && claimed_core == offer_core_model) begin
        race_count++;
      end
    end

    // the tracker answers a taken notice on its own path
    for (int c = 0; c < NumCores; c++) begin
      if (notice_state[c] == NOTICE_TAKEN && notice_free_at[c] <= cycle) begin
        notice_state[c] = NOTICE_IDLE;
      end
    end

    if (mesh_hn_req_valid &&
        (mesh_hn_req_flit.op == REQ_EVICT || mesh_hn_req_flit.op == REQ_WRITEBACK)) begin
      int c = int'(mesh_hn_req_flit.src);
      notice_state[c] = NOTICE_OPEN;
      notice_line[c] = mesh_hn_req_flit.addr[PaW-1:LineOffW];
      notice_wb[c] = (mesh_hn_req_flit.op == REQ_WRITEBACK);
      notice_seq[c] = seq_next++;
    end

    if (reload) begin
      int pick = -1;
      for (int i = 1; i <= NumCores; i++) begin
        int k = (offer_last + i + NumCores) % NumCores;
        if (offer_last < 0) k = i - 1;
        if (notice_state[k] == NOTICE_OPEN) begin
          pick = k;
          break;
        end
      end
      offer_valid_model = (pick >= 0);
      if (pick >= 0) begin
        offer_core_model = pick;
        offer_last = pick;
      end
    end

    if (notices_open() > open_peak) begin
      open_peak = notices_open();
    end
  endtask

  // observe the handshakes of one cycle
  task automatic observe();
    bit notice_answer;

    // A resend whose core is refused or holds no grant is stale. It waits in the core
    // queue for its error, and its grant was already given back.
    if (mesh_hn_req_valid && mesh_hn_req_flit.granted) begin
      int c = int'(mesh_hn_req_flit.src);
      int t = int'(mesh_hn_req_flit.txn);
      if (ctrl_ing_refuse[c] || model_granted[c] == 0) begin
        if (txn_state[c][t] == TXN_RESENT) begin
          new_queue.push_back(c * NumTxn + t);
        end
        if (!ctrl_ing_refuse[c]) begin
          stale_after_join++;
        end
        txn_state[c][t] = TXN_STALE;
      end else begin
        model_granted[c]--;
      end
    end

    // link credits
    if (hn_mesh_req_credit != '0 && !init_prev) begin
      fail("credit returned before directory init");
    end
    if (hn_mesh_req_credit[0]) begin
      core_credits++;
      if (initial_credits < int'(CoreQueueDepth)) begin
        initial_credits++;
      end
    end
    if (hn_mesh_req_credit[1]) begin
      evict_credits++;
      if (initial_evict_credits < int'(EvictQueueDepth)) begin
        initial_evict_credits++;
      end
    end
    if (core_credits > int'(CoreQueueDepth) || evict_credits > int'(EvictQueueDepth)) begin
      fail("more credits than queue entries");
    end
    // an open notice holds its credit, and other notices return theirs at freedom
    if (evict_credits + notices_open() > int'(EvictQueueDepth)) begin
      fail($sformatf("%0d eviction credits with %0d notices open", evict_credits, notices_open()));
    end
    if (init_seen && initial_credits < int'(CoreQueueDepth) &&
        cycle > init_cycle + CoreQueueDepth + 2) begin
      fail("initial core credits late");
    end
    if (init_seen && initial_evict_credits < int'(EvictQueueDepth) &&
        cycle > init_cycle + EvictQueueDepth + 2) begin
      fail("initial eviction credits late");
    end

    // First access after reset is presented in the next cycle, unless the trackers blocked
    // its set in its arrival cycle, when it must be held back for a retry.
    if (probe_wait && cycle == probe_cycle + 1) begin
      bit probe_presented;
      probe_wait = 1'b0;
      probe_presented = ing_trk_core_valid && ing_trk_core_req.src == probe_req.src &&
          ing_trk_core_req.txn == probe_req.txn && ing_trk_core_req.addr == probe_req.addr;
      if (probe_blocked && probe_presented) begin
        fail("first request after reset presented while its set is blocked");
      end else if (!probe_blocked && !probe_presented) begin
        fail("first request after reset not presented in the next cycle");
      end
    end

    check_notice_ports();

    // nothing of a refused core is presented, from the first cycle of its refusal
    if (ing_trk_core_valid && refused[int'(ing_trk_core_req.src)]) begin
      fail($sformatf(
           "request of core %0d presented %0d cycles into its refusal",
           ing_trk_core_req.src,
           cycle - refused_at[int'(ing_trk_core_req.src)]
           ));
    end

    // granted resends: oldest unblocked first, new requests only behind blocked ones
    // A resend whose core was refused in this cycle or the one before is still the buffer's
    // pick, but is held back, and so is everything behind it.
    begin
      int oldest_any;
      bit pick_refused;
      int want = expected_resend(oldest_any, pick_refused);
      if (want >= 0 && !pick_refused && refused[want/NumTxn]) begin
        if (ing_trk_core_valid) begin
          fail($sformatf(
               "request core %0d txn %0d presented while resend %0d of a newly refused core is the pick",
               ing_trk_core_req.src,
               ing_trk_core_req.txn,
               want
               ));
        end
      end else if (want >= 0 && pick_refused) begin
        if (ing_trk_core_valid) begin
          fail($sformatf(
               "request core %0d txn %0d granted %0d presented while refused resend %0d is the oldest candidate, refused at %0d",
               ing_trk_core_req.src,
               ing_trk_core_req.txn,
               ing_trk_core_req.granted,
               want,
               refused_at[want/NumTxn]
               ));
        end
      end else if (want >= 0) begin
        int c = want / NumTxn;
        int t = want % NumTxn;
        if (!ing_trk_core_valid || !ing_trk_core_req.granted ||
            int'(ing_trk_core_req.src) != c || int'(ing_trk_core_req.txn) != t) begin
          fail($sformatf("core %0d txn %0d is the oldest unblocked resend and not presented", c, t
               ));
        end
        if (want != oldest_any) begin
          skip_cycles++;
        end
      end else if (ing_trk_core_valid && ing_trk_core_req.granted) begin
        fail("resend presented while every buffered resend is blocked");
      end
    end

    // A new request of the set blocked in the previous cycle is never presented. The
    // oldest is marked and normally retried, but it can still issue once the block ends
    // if the response path was busy. The model queue lags the ingress by the responses
    // in flight, so a marked entry may already have been retried.
    if (!block_prev_valid || (behind_valid && behind_set != block_prev_set)) begin
      behind_valid = 1'b0;
    end
    if (new_queue.size() != 0) begin
      int c = new_queue[0] / NumTxn;
      int t = new_queue[0] % NumTxn;
      if (txn_sent[c][t] < cycle && !amo_illegal(
              txn_req[c][t]
          ) && set_blocked(
              txn_req[c][t].addr, block_prev_valid, block_prev_set
          )) begin
        blocked_head[c][t] = 1'b1;
        behind_valid = 1'b1;
        behind_set = block_prev_set;
      end
    end
    if (ing_trk_core_valid && !ing_trk_core_req.granted && set_blocked(
            ing_trk_core_req.addr, block_prev_valid, block_prev_set
        )) begin
      fail("new request of the blocked set presented");
    end

    // A refused resend leaves the buffer when its error enters the response queue, which
    // is seen inside the ingress because the error reaches the port later.
    if (u_dut.buf_answer_go) begin
      int c = int'(u_dut.grant_buf_head.src);
      int t = int'(u_dut.grant_buf_head.txn);
      int oldest_any;
      bit pick_refused;
      int want = expected_resend(oldest_any, pick_refused);
      if (txn_state[c][t] != TXN_RESENT || !resend_refused(c) || want != c * NumTxn + t) begin
        fail($sformatf("core %0d txn %0d answered from the buffer out of turn", c, t));
      end
      txn_state[c][t] = TXN_REFUSED;
    end

    // core request issued to a tracker
    if (ing_trk_core_valid && trk_ing_core_ready) begin
      req_flit_t got = ing_trk_core_req;
      int c = int'(got.src);
      int t = int'(got.txn);
      txn_state_e want = got.granted ? TXN_RESENT : TXN_SENT;
      if (txn_state[c][t] != want) begin
        fail($sformatf("core %0d txn %0d issued in state %s", c, t, txn_state[c][t].name()));
      end
      if (got != txn_req[c][t]) begin
        fail("issued request differs from the one sent");
      end
      if (got.op != REQ_READ_SHARED && got.op != REQ_READ_UNIQUE && got.op != REQ_AMO) begin
        fail("request other than a read or an atomic issued");
      end
      if (amo_illegal(got)) begin
        fail("misaligned or undefined atomic issued");
      end
      if (got.op == REQ_AMO) begin
        if (got.granted) begin
          amo_resend_count++;
        end else begin
          amo_new_count++;
        end
      end
      if (!got.granted && resends_waiting() != 0 && !block_prev_valid) begin
        fail($sformatf("new request issued ahead of %0d buffered resends", resends_waiting()));
      end
      if (refused[c]) begin
        fail($sformatf("request of refused core %0d issued", c));
      end
      if (set_blocked(got.addr, block_valid, block_set)) begin
        fail("testbench took a request of its blocked set");
      end
      if (!got.granted) begin
        if (behind_valid) begin
          pass_count++;
        end
        leave_new_queue(c, t);
      end
      if (got.granted && cycle - txn_sent[c][t] > resend_wait_max) begin
        resend_wait_max = cycle - txn_sent[c][t];
      end
      if (check_latency != 0 && !got.granted && cycle != txn_sent[c][t] + 1) begin
        fail($sformatf("idle request issued %0d cycles after arrival", cycle - txn_sent[c][t]));
      end
      txn_state[c][t] = TXN_IDLE;
      outstanding--;
      issued_count++;
      if (got.granted) begin
        resend_count++;
        promised--;
      end
      busy++;
    end

    // responses
    notice_answer = 1'b0;
    if (ing_out_rsp_valid && out_ing_rsp_ready) begin
      rspo_flit_t rsp = ing_out_rsp_flit;
      int c = int'(rsp.dst);
      int t = int'(rsp.txn);
      case (rsp.op)
        RSPO_RETRY: begin
          if (txn_state[c][t] != TXN_SENT) begin
            fail($sformatf("retry for core %0d txn %0d in state %s", c, t, txn_state[c][t].name()));
          end
          if (amo_illegal(txn_req[c][t])) begin
            fail("misaligned or undefined atomic retried");
          end
          if (txn_req[c][t].op == REQ_AMO) begin
            amo_retry_count++;
          end
          if (rsp.line != txn_req[c][t].addr[PaW-1:LineOffW]) begin
            fail("retry line wrong");
          end
          if (no_retry != 0) begin
            fail("retry while trackers were free");
          end
          if (refused[c]) begin
            fail($sformatf("retry to refused core %0d", c));
          end
          if (blocked_head[c][t]) begin
            blocked_retry_count++;
          end
          leave_new_queue(c, t);
          txn_state[c][t] = TXN_RETRIED;
          retried[c].push_back(t);
          if (!core_in_list(c)) begin
            model_list.push_back(c);
          end
          model_pending[c]++;
          retry_count++;
        end
        RSPO_CREDIT_GRANT: begin
          int expected_core;
          int t_resend;
          if (refused[c]) begin
            fail($sformatf("credit grant to refused core %0d", c));
          end
          // the entry of a core whose retries were dropped is passed over
          while (model_list.size() != 0 && model_pending[model_list[0]] == 0) begin
            void'(model_list.pop_front());
          end
          if (model_list.size() == 0) begin
            fail("credit grant with no core waiting");
          end
          expected_core = model_list.pop_front();
          if (c != expected_core) begin
            fail($sformatf("credit grant to core %0d, core %0d waits longest", c, expected_core));
          end
          model_pending[c]--;
          if (model_pending[c] != 0) begin
            model_list.push_back(c);
          end
          t_resend = retried[c].pop_front();
          txn_state[c][t_resend] = TXN_GRANTED;
          txn_granted_at[c][t_resend] = cycle;
          resend_queue.push_back(c * NumTxn + t_resend);
          grant_count++;
          promised++;
        end
        RSPO_ERROR: begin
          if (!((txn_state[c][t] == TXN_SENT && (amo_illegal(
                  txn_req[c][t]
              ) || refused[c])) || (txn_state[c][t] == TXN_REFUSED) ||
                  (txn_state[c][t] == TXN_BAD_RESENT) || (txn_state[c][t] == TXN_STALE))) begin
            fail($sformatf(
                 "error response to core %0d txn %0d in state %s, not a bad atomic or refused",
                 c,
                 t,
                 txn_state[c][t].name()
                 ));
          end
          if (rsp.line != txn_req[c][t].addr[PaW-1:LineOffW]) begin
            fail("error line wrong");
          end
          if (txn_state[c][t] == TXN_STALE) begin
            leave_new_queue(c, t);
            stale_count++;
            stale_phase++;
          end else if (txn_state[c][t] == TXN_REFUSED) begin
            promised--;
            refused_resend_count++;
            refused_resend_phase++;
          end else if (txn_state[c][t] == TXN_BAD_RESENT) begin
            leave_new_queue(c, t);
            promised--;
            bad_resend_count++;
            bad_resend_phase++;
          end else begin
            leave_new_queue(c, t);
            if (!amo_aligned(txn_req[c][t]) && txn_req[c][t].op == REQ_AMO) begin
              amo_misaligned_count++;
            end
            if (!amo_defined(txn_req[c][t]) && txn_req[c][t].op == REQ_AMO) begin
              amo_undefined_count++;
            end
            if (!amo_illegal(txn_req[c][t])) begin
              refused_new_count++;
              if (txn_req[c][t].op == REQ_AMO) begin
                amo_refused_count++;
              end
            end
          end
          txn_state[c][t] = TXN_IDLE;
          outstanding--;
          error_count++;
        end
        RSPO_EVICT_ACK, RSPO_WB_PULL, RSPO_WB_DONE: begin
          notice_claim_t claim = notice_claim[c];
          if (notice_state[c] != NOTICE_CLAIMED) begin
            fail($sformatf("%s to core %0d, whose notice is not claimed", rsp.op.name(), c));
          end
          if (rsp.op != answer_op(
                  claim.answer
              ) || rsp.htag != claim.htag || rsp.slot != claim.slot || rsp.line != notice_line[c] ||
                  rsp.txn != '0 || rsp.state != GRANT_S) begin
            fail($sformatf("answer to core %0d differs from its claim", c));
          end
          notice_state[c] = NOTICE_IDLE;
          answer_count++;
          notice_answer = 1'b1;
        end
        default: fail($sformatf("unexpected response %s", rsp.op.name()));
      endcase

      // a claimed answer is passed by a bounded number of core responses
      if (!notice_answer) begin
        for (int k = 0; k < NumCores; k++) begin
          if (notice_state[k] == NOTICE_CLAIMED) begin
            notice_passed[k]++;
            if (notice_passed[k] > int'(AnswerPassLimit)) begin
              fail($sformatf("answer to core %0d passed by %0d core responses", k, notice_passed[k]
                   ));
            end
          end
        end
      end
    end

    observe_notices();

    // granted buffer use and answer mixing, for coverage only
    if (u_dut.grant_buf_count != '0) begin
      buffer_cycles++;
    end
    if (int'(u_dut.grant_buf_count) > buffer_peak) begin
      buffer_peak = int'(u_dut.grant_buf_count);
    end
    if (u_dut.answer_valid && (u_dut.grant_go || u_dut.head_answer_go)) begin
      mixed_cycles++;
    end

    // tracker model frees at random
    if (busy > 0 && chance(release_pct)) begin
      busy--;
    end
    if (busy > 0 && chance(release_pct / 2)) begin
      busy--;
    end

    // busy query against the model two cycles earlier, with a response queued in that
    // window allowed to be an error that the ingress has already counted out
    if (cycle > query_since + 2) begin
      if (ing_ctrl_core_busy && !busy_hist[1]) begin
        fail($sformatf("core %0d reported busy with no request of it held", ctrl_query_core));
      end
      if (!ing_ctrl_core_busy && busy_hist[1] && !rsp_hist[0] && !rsp_hist[1] &&
          !ing_out_rsp_valid) begin
        fail($sformatf("core %0d reported idle with a request held", ctrl_query_core));
      end
    end
    // the ingress skips a dropped entry as soon as it reaches the head of its list
    while (model_list.size() != 0 && model_pending[model_list[0]] == 0) begin
      void'(model_list.pop_front());
    end

    busy_hist[1] = busy_hist[0];
    busy_hist[0] = model_core_busy(int'(ctrl_query_core));
    rsp_hist[1]  = rsp_hist[0];
    rsp_hist[0]  = ing_out_rsp_valid;

    // grants count from the cycle they enter the response queue, as in the ingress
    if (u_dut.grant_go) begin
      model_granted[int'(u_dut.retry_list_head)]++;
    end

    present_prev = u_dut.present_q;
    taken_prev = ing_trk_core_valid && trk_ing_core_ready;
    init_prev = dir_ing_init_done;
    block_prev_valid = block_valid;
    block_prev_set = block_set;
  endtask

  // refuse core c from this cycle, with the model's grants and retries of c given back
  task automatic refuse_core(int c);
    refused[c] = 1'b1;
    refused_at[c] = cycle;
    refused_count++;
    ctrl_ing_refuse[c] = 1'b1;
    ctrl_query_core = CoreW'(c);
    query_since = cycle;
    busy_low_seen = 0;
    model_pending[c] = 0;
    promised -= model_granted[c];
    model_granted[c] = 0;
    // a stopped core may never use the grants it holds
    for (int i = resend_queue.size() - 1; i >= 0; i--) begin
      int key = resend_queue[i];
      if (key / NumTxn == c && chance(abandon_pct)) begin
        resend_queue.delete(i);
        txn_state[c][key%NumTxn] = TXN_IDLE;
        outstanding--;
        abandoned_count++;
        abandoned_phase++;
      end
    end
    while (retried[c].size() != 0) begin
      int t = retried[c].pop_front();
      txn_state[c][t] = TXN_IDLE;
      outstanding--;
      dropped_count++;
      dropped_phase++;
    end
  endtask

  // domain leave: a core is refused while the response queue is empty, so that every
  // response still to come was pushed under the refusal, and joins again once the
  // ingress has reported it idle for a few cycles
  task automatic drive_refuse();
    if ((leave_permil == 0 && first_pct == 0) || !init_seen || probe_armed || probe_wait) begin
      return;
    end
    if (refused_count < 2 && !ing_out_rsp_valid && first_pct != 0) begin
      req_flit_t held = u_dut.present_q;
      int c = int'(held.src);
      bit fresh = taken_prev || (held != present_prev);
      bit buffer_open = u_dut.grant_buf_valid;
      bit head_open = u_dut.head_open_q && !u_dut.grant_buf_any &&
          (int'(trk_ing_core_free) > int'(u_dut.grant_buf_count));
      if (fresh && (buffer_open || head_open) && !refused[c] && chance(first_pct)) begin
        if (buffer_open) begin
          first_buffer_count++;
        end else begin
          first_head_count++;
        end
        refuse_core(c);
        return;
      end
    end
    if (refused_count < 2 && !ing_out_rsp_valid && first_pct == 0 &&
        ($urandom % 1000) < leave_permil) begin
      int c = $urandom % NumCores;
      // with unused grants under test, mostly refuse a core that holds grants
      if (abandon_pct != 0 && resend_queue.size() != 0 && chance(80)) begin
        c = resend_queue[$urandom%resend_queue.size()] / NumTxn;
      end
      if (!refused[c]) begin
        refuse_core(c);
        return;
      end
    end
    if (refused[int'(ctrl_query_core)] && cycle > refused_at[int'(ctrl_query_core)] + 2) begin
      int c = int'(ctrl_query_core);
      busy_low_seen = ing_ctrl_core_busy ? 0 : busy_low_seen + 1;
      // The busy report is checked against the model every cycle, so a join needs only the
      // report. A request sent in the last two cycles is served normally after the join.
      if (busy_low_seen >= 4 && cycle > refused_at[c] + longint'(leave_hold) &&
          !ing_out_rsp_valid && (resend_queue.size() == 0 || stale_join != 0 ||
                                 (abandon_pct != 0 && !core_resends(
              c
          ))) && !core_in_list(
              c
          ) && !busy_hist[1]) begin
        refused[c] = 1'b0;
        refused_count--;
        ctrl_ing_refuse[c] = 1'b0;
        join_count++;
        busy_low_seen = 0;
        for (int k = 0; k < NumCores; k++) begin
          if (refused[k]) begin
            ctrl_query_core = CoreW'(k);
            query_since = cycle;
          end
        end
      end
    end
  endtask

  // the tracker model blocks a hot set for a while, as a staged re-issue does
  task automatic drive_block();
    if (block_left > 0) begin
      block_left--;
    end else begin
      block_valid = 1'b0;
      if (chance(block_pct)) begin
        block_valid = 1'b1;
        block_set   = (hot_sets != 0) ? SetW'(($urandom % hot_sets) * 37) : SetW'($urandom);
        block_left  = 1 + ($urandom % block_len);
      end
    end
    trk_ing_blocked_set_valid = block_valid;
    trk_ing_blocked_set = block_set;
  endtask

  // one clock cycle
  task automatic step(bit generate_new);
    @(posedge clk);
    cycle++;
    if (cycle > watchdog) begin
      fail("cycle watchdog");
    end
    #1;
    free_now = int'(trackers) - busy;
    trk_ing_core_free = QuotaW'(free_now);
    drive_mesh(generate_new && init_seen);
    drive_block();
    // the ingress compares the head with the block registered in the probe's arrival cycle
    if (probe_wait && cycle == probe_cycle) begin
      probe_blocked = set_blocked(probe_req.addr, block_valid, block_set);
    end
    drive_refuse();
    #2;
    trk_ing_core_ready = ing_trk_core_valid && (trackers > busy) && chance(accept_pct) &&
        !set_blocked(ing_trk_core_req.addr, block_valid, block_set);
    out_ing_rsp_ready = ing_out_rsp_valid && chance(rsp_ready_pct);
    drive_notice_side();
    #1;
    observe();
  endtask

  // reset and directory init
  task automatic reset_phase(bit mid_traffic);
    int init_delay;
    #1;
    rst_n = 1'b0;
    dir_ing_init_done = 1'b0;
    mesh_hn_req_valid = 1'b0;
    trk_ing_core_ready = 1'b0;
    trk_ing_evict_ready = 1'b0;
    trk_ing_claim_valid = 1'b0;
    out_ing_rsp_ready = 1'b0;
    clear_model();
    trk_ing_blocked_set_valid = 1'b0;
    trk_ing_blocked_set = '0;
    #1;
    if (ing_trk_core_valid || ing_trk_evict_valid || ing_out_rsp_valid ||
        hn_mesh_req_credit != '0 || ing_trk_evq_valid != '0) begin
      fail("output valid during reset");
    end
    repeat (ResetHold) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_count++;
    init_delay = 16 + ($urandom % 200);
    for (int i = 0; i < init_delay; i++) begin
      step(1'b0);
      if (ing_trk_core_valid || ing_trk_evict_valid || ing_out_rsp_valid ||
          ing_trk_evq_valid != '0) begin
        fail("output valid before directory init");
      end
    end
    #1;
    dir_ing_init_done = 1'b1;
    init_prev = 1'b1;
    init_seen = 1'b1;
    init_cycle = cycle;
    probe_armed = mid_traffic || (reset_count == 1);
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) begin
      name = "ing";
    end
    seed = arg_or("seed=%d", 1);
    trackers = arg_or("trackers=%d", 24);
    accept_pct = arg_or("accept=%d", 70);
    release_pct = arg_or("release=%d", 20);
    rsp_ready_pct = arg_or("rsp_ready=%d", 70);
    evict_ready_pct = arg_or("evict_ready=%d", 40);
    claim_pct = arg_or("claim=%d", 30);
    race_pct = arg_or("race=%d", 20);
    oldest_pct = arg_or("oldest=%d", 30);
    load_pct = arg_or("load=%d", 90);
    evict_pct = arg_or("evict=%d", 30);
    amo_pct = arg_or("amo=%d", 5);
    amo_bad_pct = arg_or("amo_bad=%d", 15);
    bad_resend_permil = arg_or("bad_resend=%d", 0);
    need_amo = arg_or("need_amo=%d", 0);
    traffic_cycles = arg_or("cycles=%d", 20000);
    reset_at = arg_or("reset_at=%d", 0);
    no_retry = arg_or("no_retry=%d", 0);
    check_latency = arg_or("latency=%d", 0);
    need_buffer = arg_or("need_buffer=%d", 0);
    need_open = arg_or("need_open=%d", 0);
    need_mix = arg_or("need_mix=%d", 0);
    hot_sets = arg_or("hot_sets=%d", 0);
    block_pct = arg_or("block=%d", 0);
    block_len = arg_or("block_len=%d", 8);
    need_skip = arg_or("need_skip=%d", 0);
    need_blocked_retry = arg_or("need_blocked_retry=%d", 0);
    need_pass = arg_or("need_pass=%d", 0);
    leave_permil = arg_or("leave=%d", 0);
    need_refused = arg_or("need_refused=%d", 0);
    leave_hold = arg_or("leave_hold=%d", 200);
    abandon_pct = arg_or("abandon=%d", 0);
    resend_delay = arg_or("resend_delay=%d", 0);
    stale_join = arg_or("stale_join=%d", 0);
    need_stale = arg_or("need_stale=%d", 0);
    first_pct = arg_or("first=%d", 0);
    need_first = arg_or("need_first=%d", 0);
    first_head_count = 0;
    first_buffer_count = 0;
    present_prev = '0;
    taken_prev = 1'b0;
    stale_count = 0;
    abandoned_count = 0;
    stale_after_join = 0;
    refused_new_count = 0;
    amo_new_count = 0;
    amo_resend_count = 0;
    amo_retry_count = 0;
    amo_misaligned_count = 0;
    amo_undefined_count = 0;
    amo_refused_count = 0;
    bad_resend_count = 0;
    refused_resend_count = 0;
    dropped_count = 0;
    join_count = 0;
    query_since = 0;
    blocked_retry_count = 0;
    pass_count = 0;
    resend_wait_max = 0;
    skip_cycles = 0;
    buffer_peak = 0;
    buffer_cycles = 0;
    open_peak = 0;
    mixed_cycles = 0;
    seq_next = 0;
    claims_lost = 0;
    watchdog = longint'(traffic_cycles) + DrainLimit + 2000;
    void'($urandom(seed));
    $display("%s: seed %0d trackers %0d accept %0d release %0d load %0d claim %0d race %0d", name,
             seed, trackers, accept_pct, release_pct, load_pct, claim_pct, race_pct);

    cycle = 0;
    probe_armed = 1'b0;
    probe_wait = 1'b0;
    probe_blocked = 1'b0;
    trk_ing_core_free = '0;
    trk_ing_evict_ready = 1'b0;
    trk_ing_claim_valid = 1'b0;
    trk_ing_claim = '0;
    trk_ing_blocked_set_valid = 1'b0;
    trk_ing_blocked_set = '0;
    ctrl_ing_refuse = '0;
    ctrl_query_core = '0;
    rst_n = 1'b1;
    reset_phase(1'b0);

    // traffic
    for (int i = 0; i < int'(traffic_cycles); i++) begin
      step(1'b1);
      if (reset_at != 0 && i == int'(reset_at)) begin
        reset_phase(1'b1);
      end
    end

    // drain
    for (int i = 0; i <= int'(DrainLimit); i++) begin
      if (outstanding == 0 && notices_busy() == 0 && resend_queue.size() == 0 &&
          core_credits == int'(CoreQueueDepth) && evict_credits == int'(EvictQueueDepth)) begin
        break;
      end
      if (i == int'(DrainLimit)) begin
        fail($sformatf(
             "watchdog: %0d requests and %0d notices never finished, %0d eviction credits",
             outstanding,
             notices_busy(),
             evict_credits
             ));
      end
      step(1'b0);
    end
    repeat (20) begin
      step(1'b0);
      if (ing_trk_core_valid || ing_trk_evict_valid || ing_out_rsp_valid ||
          hn_mesh_req_credit != 0 || ing_trk_evq_valid != '0) begin
        fail("activity after drain");
      end
    end
    if (model_list.size() != 0) begin
      fail("cores still waiting for a credit grant");
    end
    if (retry_count != grant_count + dropped_phase ||
        grant_count != resend_count + refused_resend_phase + bad_resend_phase + stale_phase +
            abandoned_phase) begin
      fail($sformatf(
           "retries %0d (%0d dropped), grants %0d, resends issued %0d (%0d refused, %0d bad, %0d stale, %0d never sent)",
           retry_count,
           dropped_phase,
           grant_count,
           resend_count,
           refused_resend_phase,
           bad_resend_phase,
           stale_phase,
           abandoned_phase
           ));
    end
    if (claim_count != answer_count + claims_lost) begin
      fail($sformatf(
           "%0d claims, %0d answers, %0d lost in a reset", claim_count, answer_count, claims_lost));
    end
    if (new_count == 0 || issued_count == 0) begin
      fail("no traffic");
    end
    $display("%s: %0d requests, %0d issued, %0d retried, %0d granted, %0d errors", name, new_count,
             issued_count, retry_count, grant_count, error_count);
    $display("%s: %0d notices, %0d taken, %0d claimed (%0d on the offer), %0d answered", name,
             notice_count, take_count, claim_count, race_count, answer_count);
    $display("%s: granted buffer held resends in %0d cycles, peak %0d", name, buffer_cycles,
             buffer_peak);
    $display("%s: open notices peak %0d, answers waiting beside core responses in %0d cycles",
             name, open_peak, mixed_cycles);
    $display("%s: resend wait peak %0d cycles, oldest resend passed over in %0d cycles", name,
             resend_wait_max, skip_cycles);
    $display(
        "%s: %0d reads retried at the head for a blocked set, %0d new requests issued past one",
        name, blocked_retry_count, pass_count);
    $display("%s: %0d new and %0d granted requests refused, %0d retries dropped, %0d joins", name,
             refused_new_count, refused_resend_count, dropped_count, join_count);
    $display(
        "%s: atomics %0d issued new, %0d from the buffer, %0d retried, %0d misaligned, %0d undefined, %0d refused with their core, %0d bad resends",
        name, amo_new_count, amo_resend_count, amo_retry_count, amo_misaligned_count,
        amo_undefined_count, amo_refused_count, bad_resend_count);
    if (need_amo != 0 && (amo_new_count < int'(need_amo) || amo_resend_count < int'(need_amo) ||
                          amo_retry_count < int'(need_amo) ||
                          amo_misaligned_count < int'(need_amo) ||
                          amo_undefined_count < int'(need_amo) ||
                          (bad_resend_permil != 0 && bad_resend_count == 0) ||
                          (leave_permil != 0 && amo_refused_count == 0))) begin
      fail($sformatf("atomic coverage short of %0d", need_amo));
    end
    if (need_refused != 0 && (refused_new_count < int'(need_refused) ||
                              refused_resend_count == 0 || dropped_count == 0 || join_count < 2)) begin
      fail($sformatf("refusal coverage short of %0d", need_refused));
    end
    $display("%s: %0d queue heads and %0d buffered resends refused in their first presented cycle",
             name, first_head_count, first_buffer_count);
    if (first_pct != 0 && (first_head_count < int'(need_first) ||
                           first_buffer_count < int'(need_first))) begin
      fail($sformatf("first-cycle refusals short of %0d", need_first));
    end
    $display("%s: %0d grants never used, %0d stale resends answered (%0d after a join)", name,
             abandoned_count, stale_count, stale_after_join);
    if (need_stale != 0 && (stale_count < int'(need_stale) || abandoned_count < int'(need_stale) ||
                            (stale_join != 0 && stale_after_join == 0))) begin
      fail($sformatf("void grant coverage short of %0d", need_stale));
    end
    if (blocked_retry_count < int'(need_blocked_retry)) begin
      fail($sformatf(
           "%0d blocked-set retries, test needs %0d", blocked_retry_count, need_blocked_retry));
    end
    if (pass_count < int'(need_pass)) begin
      fail($sformatf(
           "%0d new requests issued past a blocked head, test needs %0d", pass_count, need_pass));
    end
    if (resend_wait_max > 2000) begin
      fail($sformatf("a resend waited %0d cycles", resend_wait_max));
    end
    if (skip_cycles < int'(need_skip)) begin
      fail($sformatf(
           "oldest resend passed over in %0d cycles, test needs %0d", skip_cycles, need_skip));
    end
    if (buffer_peak < int'(need_buffer)) begin
      fail($sformatf("granted buffer peak %0d, test needs %0d", buffer_peak, need_buffer));
    end
    if (open_peak < int'(need_open)) begin
      fail($sformatf("open notices peak %0d, test needs %0d", open_peak, need_open));
    end
    if (mixed_cycles < int'(need_mix)) begin
      fail($sformatf(
           "answers met core responses in %0d cycles, test needs %0d", mixed_cycles, need_mix));
    end
    $display("RESULT %s PASS", name);
    $finish;
  end

endmodule
