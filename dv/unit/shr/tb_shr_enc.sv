module tb_shr_enc;
  import lhn_pkg::*;

  localparam int unsigned Draws = 24;

  dir_issue_t              issue;
  logic                    hit;
  dir_shr_t                shr;
  logic         [WdbW-1:0] slot;
  logic                    entry_write;
  logic                    entry_keep;
  logic                    alloc;
  dir_shr_t                shr_next;
  logic                    snp_valid;
  snp_disp_t               snp;
  logic                    mem_read;
  mem_rd_disp_t            mem_rd;
  logic         [AckW-1:0] acks;
  logic                    need_slot;
  ans_e                    answer;
  grant_e                  state;
  logic                    comp_follows;

  lhn_sharer_enc u_dut (
      .issue       (issue),
      .hit         (hit),
      .shr         (shr),
      .slot        (slot),
      .entry_write (entry_write),
      .entry_keep  (entry_keep),
      .alloc       (alloc),
      .shr_next    (shr_next),
      .snp_valid   (snp_valid),
      .snp         (snp),
      .mem_read    (mem_read),
      .mem_rd      (mem_rd),
      .acks        (acks),
      .need_slot   (need_slot),
      .answer      (answer),
      .state       (state),
      .comp_follows(comp_follows)
  );

  // expected outcome of one lookup
  typedef struct {
    bit                write;
    bit                keep;
    bit                alloc;
    dir_state_e        dstate;
    int                count;
    bit [NumCores-1:0] holders;
    int                owner;
    int                ptr3;
    bit                fwd;
    snp_op_e           fwd_op;
    int                fwd_core;
    bit [NumCores-1:0] inv;
    bit                mem;
    int                acks;
    bit                slot;
    ans_e              answer;
    grant_e            grant;
    bit                comp;
  } expect_t;

  int unsigned seed;
  int          errors;
  int          vectors;

  // model written from the pointer-mode table of the interface chapter
  function automatic expect_t model(input dir_op_e op, input bit is_hit, input dir_shr_t entry,
                                    input int req);
    expect_t e;
    int      list     [$];
    int      others   [$];
    int      n;
    bit      owned;
    bit      listed;
    bit      is_owner;
    bit      pointer;
    e.write = 0;
    e.alloc = 0;
    e.dstate = DST_S;
    e.count = 0;
    e.holders = '0;
    e.fwd = 0;
    e.fwd_core = 0;
    e.inv = '0;
    e.mem = 0;
    e.acks = 0;
    e.slot = 0;
    e.comp = 0;
    e.keep = 1;
    e.owner = -1;
    e.ptr3 = -1;
    e.answer = ANS_NONE;
    e.grant = GRANT_S;
    e.fwd_op = SNP_FWD_SHARED;
    pointer = !is_hit || (entry.mode == MODE_POINTER);
    n = 0;
    if (is_hit && pointer) begin
      n = (entry.count > 4) ? 4 : int'(entry.count);
    end
    for (int i = 0; i < n; i++) list.push_back(int'(entry.ptr[i]));
    owned  = (n > 0) && (entry.state != DST_S);
    listed = 0;
    foreach (list[i]) if (list[i] == req) listed = 1;
    is_owner = owned && (list[0] == req);
    foreach (list[i]) if (list[i] != req) others.push_back(list[i]);

    if (!pointer) begin
      // counted and unknown entries: only notices and back-invalidations are served
      case (op)
        OP_EVICT: e.answer = ANS_EVICT_ACK;
        OP_WRITEBACK: begin
          e.answer = ANS_WB_PULL;
          e.slot   = 1;
        end
        OP_BACK_INV: begin
          e.keep = 0;
          e.inv  = '1;
          if (entry.state != DST_S) begin
            e.fwd = 1;
            e.fwd_op = SNP_TO_HOME;
            e.fwd_core = int'(entry.ptr[0]);
            e.inv[entry.ptr[0]] = 0;
            e.slot = 1;
          end
          e.acks = NumCores;
        end
        default:  ;
      endcase
      if (op == OP_READ_SHARED) e.grant = GRANT_E;
      return e;
    end

    case (op)
      OP_READ_SHARED: begin
        // a listed requester is served as if it were not listed
        bit o = owned && !is_owner;
        int m = others.size();
        e.write   = 1;
        e.alloc   = !is_hit;
        e.holders = '0;
        foreach (others[i]) e.holders[others[i]] = 1;
        if (m == 0) begin
          e.mem = 1;
          e.grant = GRANT_E;
          e.dstate = DST_EM;
          e.owner = req;
        end else begin
          e.grant  = GRANT_S;
          e.dstate = o ? DST_O : DST_S;
          if (o) begin
            e.fwd = 1;
            e.fwd_op = SNP_FWD_SHARED;
            e.fwd_core = others[0];
            e.owner = others[0];
          end else begin
            e.mem = 1;
          end
          if (m == 4) begin
            e.inv[others[3]] = 1;
            e.holders[others[3]] = 0;
            e.ptr3 = req;
          end
        end
        e.holders[req] = 1;
        e.count = (m == 4) ? 4 : m + 1;
      end
      OP_READ_UNIQUE: begin
        bit upgrade = listed && (entry.state != DST_EM);
        e.write = 1;
        e.alloc = !is_hit;
        e.dstate = DST_EM;
        e.count = 1;
        e.holders = '0;
        e.holders[req] = 1;
        e.owner = req;
        if (upgrade) begin
          foreach (others[i]) e.inv[others[i]] = 1;
          e.answer = ANS_GRANT;
          e.grant  = (entry.state == DST_S) ? GRANT_E : GRANT_M;
        end else if (others.size() == 0) begin
          e.mem   = 1;
          e.grant = GRANT_E;
        end else if (!owned || is_owner) begin
          foreach (others[i]) e.inv[others[i]] = 1;
          e.mem = 1;
          e.grant = GRANT_E;
          e.comp = 1;
          e.answer = ANS_COMP;
        end else begin
          e.fwd = 1;
          e.fwd_op = SNP_FWD_UNIQUE;
          e.fwd_core = list[0];
          foreach (others[i]) if (others[i] != list[0]) e.inv[others[i]] = 1;
          e.comp   = (e.inv != '0);
          e.answer = e.comp ? ANS_COMP : ANS_NONE;
          e.grant  = (entry.state == DST_EM) ? GRANT_E : GRANT_M;
        end
      end
      OP_EVICT, OP_WRITEBACK: begin
        bit remove = (op == OP_EVICT) ? listed : is_owner;
        if (op == OP_EVICT) e.answer = ANS_EVICT_ACK;
        else e.answer = is_owner ? ANS_WB_PULL : ANS_WB_DONE;
        e.slot = (op == OP_WRITEBACK) && is_owner;
        if (remove) begin
          e.write = 1;
          e.count = others.size();
          e.keep = (others.size() != 0);
          e.holders = '0;
          foreach (others[i]) e.holders[others[i]] = 1;
          e.dstate = (owned && !is_owner) ? entry.state : DST_S;
          if (owned && !is_owner) e.owner = list[0];
        end
      end
      OP_BACK_INV: begin
        e.keep = 0;
        if (owned) begin
          e.fwd = 1;
          e.fwd_op = SNP_TO_HOME;
          e.fwd_core = list[0];
          e.slot = 1;
        end
        foreach (list[i]) if (!(owned && i == 0)) e.inv[list[i]] = 1;
        e.acks = n;
      end
      default: ;
    endcase
    if (op != OP_BACK_INV) e.acks = $countones(e.inv) + int'(e.fwd);
    return e;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("mismatch %s: op=%s hit=%0d mode=%s state=%s count=%0d ptr=%p req=%0d", what,
               issue.op.name(), hit, shr.mode.name(), shr.state.name(), shr.count, shr.ptr,
               issue.req_core);
    end
  endtask

  task automatic check(input expect_t e);
    bit [NumCores-1:0] set;
    vectors++;
    if (entry_write !== e.write) fail("entry_write");
    if (alloc !== e.alloc) fail("alloc");
    if (entry_keep !== e.keep) fail("entry_keep");
    if (snp_valid !== (e.fwd || (e.inv != '0))) fail("snp_valid");
    if (snp_valid) begin
      if (snp.fwd_valid !== e.fwd) fail("fwd_valid");
      if (e.fwd && (snp.fwd_op !== e.fwd_op || snp.fwd_core !== CoreW'(e.fwd_core))) fail("fwd");
      if (snp.inv_mask !== e.inv) fail("inv_mask");
      if (snp.htag !== {issue.gen, issue.trk} || snp.line !== issue.line) fail("snp tag");
      if (snp.req_core !== issue.req_core || snp.req_txn !== issue.req_txn) fail("snp req");
      if (snp.comp_follows !== e.comp) fail("snp comp");
      if (snp.slot !== slot) fail("snp slot");
    end
    if (mem_read !== e.mem) fail("mem_read");
    if (mem_read) begin
      if (mem_rd.trk !== issue.trk || mem_rd.htag !== {issue.gen, issue.trk}) fail("mem tag");
      if (mem_rd.line !== issue.line || mem_rd.req_core !== issue.req_core ||
          mem_rd.req_txn !== issue.req_txn)
        fail("mem req");
      if (mem_rd.state !== e.grant || mem_rd.comp_follows !== e.comp) fail("mem grant");
    end
    if (acks !== AckW'(e.acks)) fail("acks");
    if (need_slot !== e.slot) fail("need_slot");
    if (answer !== e.answer) fail("answer");
    if (comp_follows !== e.comp) fail("comp_follows");
    if ((e.answer == ANS_GRANT || e.mem || e.fwd) && issue.op != OP_BACK_INV && state !== e.grant)
      fail("state");
    if (e.write && e.keep) begin
      if (shr_next.mode !== MODE_POINTER) fail("next mode");
      if (shr_next.state !== e.dstate) fail("next state");
      if (shr_next.count !== CountW'(e.count)) fail("next count");
      set = '0;
      for (int i = 0; i < NumPtrs; i++) begin
        if (i < e.count) set[shr_next.ptr[i]] = 1;
        else if (shr_next.ptr[i] !== '0) fail("next unused pointer");
      end
      if (set !== e.holders) fail("next holders");
      if (e.owner >= 0 && shr_next.ptr[0] !== CoreW'(e.owner)) fail("next owner");
      if (e.ptr3 >= 0 && shr_next.ptr[3] !== CoreW'(e.ptr3)) fail("next pointer 3");
    end
  endtask

  // distinct random cores, excluding one
  function automatic void draw_pointers(output logic [NumPtrs-1:0][CoreW-1:0] ptr, input int avoid);
    bit [NumCores-1:0] used;
    used = '0;
    if (avoid >= 0) used[avoid] = 1;
    for (int i = 0; i < NumPtrs; i++) begin
      int c;
      do c = $urandom_range(NumCores - 1); while (used[c]);
      used[c] = 1;
      ptr[i]  = CoreW'(c);
    end
  endfunction

  dir_op_e ops[8] = '{
      OP_READ_SHARED,
      OP_READ_UNIQUE,
      OP_AMO,
      OP_EVICT,
      OP_WRITEBACK,
      OP_IO_READ,
      OP_IO_WRITE,
      OP_BACK_INV
  };
  dir_mode_e modes[3] = '{MODE_POINTER, MODE_COUNTED, MODE_UNKNOWN};
  dir_state_e states[3] = '{DST_S, DST_EM, DST_O};

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    void'($urandom(seed));
    errors  = 0;
    vectors = 0;
    foreach (ops[o]) begin
      for (int h = 0; h < 2; h++) begin
        foreach (modes[m]) begin
          foreach (states[s]) begin
            for (int c = 0; c <= 7; c++) begin
              for (int rpos = -1; rpos < int'(NumPtrs); rpos++) begin
                for (int d = 0; d < Draws; d++) begin
                  int req;
                  req = $urandom_range(NumCores - 1);
                  issue = '0;
                  issue.op = ops[o];
                  issue.trk = TrkW'($urandom);
                  issue.gen = 1'($urandom);
                  issue.cls = CLS_CORE;
                  issue.line = LaW'({$urandom, $urandom});
                  issue.req_core = CoreW'(req);
                  issue.req_txn = TxnW'($urandom);
                  hit = (ops[o] == OP_BACK_INV) ? 1'b1 : 1'(h);
                  slot = WdbW'($urandom);
                  shr = '0;
                  shr.mode = modes[m];
                  shr.state = states[s];
                  shr.count = CountW'(c);
                  draw_pointers(shr.ptr, req);
                  if (rpos >= 0) shr.ptr[rpos] = CoreW'(req);
                  // pointers past the count are left random on purpose
                  #1;
                  check(model(ops[o], hit, shr, req));
                end
              end
            end
          end
        end
      end
    end
    $display("%0d vectors, %0d mismatches", vectors, errors);
    if (vectors == 0) begin
      $display("RESULT shr_enc FAIL no vectors applied");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("RESULT shr_enc FAIL %0d mismatches", errors);
      $fatal(1);
    end
    $display("RESULT shr_enc PASS");
    $finish;
  end

  // watchdog
  initial begin
    #10000000;
    $display("RESULT shr_enc FAIL watchdog");
    $fatal(1);
  end

endmodule
