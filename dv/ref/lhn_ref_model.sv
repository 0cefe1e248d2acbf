module lhn_ref_model
  import lhn_pkg::*;
  import lhn_tb_chk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // mesh request, in
    input logic            mesh_hn_req_valid,
    input req_flit_t       mesh_hn_req_flit,
    input logic      [1:0] hn_mesh_req_credit,

    // mesh snoop, out
    input logic      hn_mesh_snp_valid,
    input snp_flit_t hn_mesh_snp_flit,
    input logic      mesh_hn_snp_credit,

    // mesh response, in
    input logic       mesh_hn_rsp_valid,
    input rspi_flit_t mesh_hn_rsp_flit,
    input logic       hn_mesh_rsp_credit,

    // mesh response, out
    input logic       hn_mesh_rsp_valid,
    input rspo_flit_t hn_mesh_rsp_flit,
    input logic       mesh_hn_rsp_credit,

    // mesh data, in
    input logic      mesh_hn_dat_valid,
    input dat_flit_t mesh_hn_dat_flit,
    input logic      hn_mesh_dat_credit,

    // mesh data, out
    input logic      hn_mesh_dat_valid,
    input dat_flit_t hn_mesh_dat_flit,
    input logic      mesh_hn_dat_credit,

    // memory master, write address
    input logic                hn_mem_awvalid,
    input logic [  MemIdW-1:0] hn_mem_awid,
    input logic [AxiAddrW-1:0] hn_mem_awaddr,
    input logic [         7:0] hn_mem_awlen,
    input logic [         2:0] hn_mem_awsize,
    input logic [         1:0] hn_mem_awburst,
    input logic                mem_hn_awready,

    // memory master, write data
    input logic                hn_mem_wvalid,
    input logic [AxiDataW-1:0] hn_mem_wdata,
    input logic [AxiStrbW-1:0] hn_mem_wstrb,
    input logic                hn_mem_wlast,
    input logic                mem_hn_wready,

    // memory master, write response
    input logic              mem_hn_bvalid,
    input logic [MemIdW-1:0] mem_hn_bid,
    input logic [       1:0] mem_hn_bresp,
    input logic              hn_mem_bready,

    // memory master, read address
    input logic                hn_mem_arvalid,
    input logic [  MemIdW-1:0] hn_mem_arid,
    input logic [AxiAddrW-1:0] hn_mem_araddr,
    input logic [         7:0] hn_mem_arlen,
    input logic [         2:0] hn_mem_arsize,
    input logic [         1:0] hn_mem_arburst,
    input logic                mem_hn_arready,

    // memory master, read data
    input logic                mem_hn_rvalid,
    input logic [  MemIdW-1:0] mem_hn_rid,
    input logic [AxiDataW-1:0] mem_hn_rdata,
    input logic [         1:0] mem_hn_rresp,
    input logic                mem_hn_rlast,
    input logic                hn_mem_rready,

    // i/o slave, write address
    input logic                io_hn_awvalid,
    input logic [   IoIdW-1:0] io_hn_awid,
    input logic [AxiAddrW-1:0] io_hn_awaddr,
    input logic [         7:0] io_hn_awlen,
    input logic [         2:0] io_hn_awsize,
    input logic [         1:0] io_hn_awburst,
    input logic                hn_io_awready,

    // i/o slave, write data
    input logic                io_hn_wvalid,
    input logic [AxiDataW-1:0] io_hn_wdata,
    input logic [AxiStrbW-1:0] io_hn_wstrb,
    input logic                io_hn_wlast,
    input logic                hn_io_wready,

    // i/o slave, write response
    input logic             hn_io_bvalid,
    input logic [IoIdW-1:0] hn_io_bid,
    input logic [      1:0] hn_io_bresp,
    input logic             io_hn_bready,

    // i/o slave, read address
    input logic                io_hn_arvalid,
    input logic [   IoIdW-1:0] io_hn_arid,
    input logic [AxiAddrW-1:0] io_hn_araddr,
    input logic [         7:0] io_hn_arlen,
    input logic [         2:0] io_hn_arsize,
    input logic [         1:0] io_hn_arburst,
    input logic                hn_io_arready,

    // i/o slave, read data
    input logic                hn_io_rvalid,
    input logic [   IoIdW-1:0] hn_io_rid,
    input logic [AxiDataW-1:0] hn_io_rdata,
    input logic [         1:0] hn_io_rresp,
    input logic                hn_io_rlast,
    input logic                io_hn_rready,

    // apb
    input logic                apb_hn_psel,
    input logic                apb_hn_penable,
    input logic                apb_hn_pwrite,
    input logic [ApbAddrW-1:0] apb_hn_paddr,
    input logic [ApbDataW-1:0] apb_hn_pwdata,
    input logic [ApbDataW-1:0] hn_apb_prdata,
    input logic                hn_apb_pready,
    input logic                hn_apb_pslverr,

    input logic hn_irq
);

  // txn is set for an AMO or I/O write, whose line is known only when memory takes it
  typedef struct {
    chk_line_t line;
    chk_data_t data;
    ref_txn    txn;
  } write_t;

  // one burst at the I/O slave port, with a line operation for each line it touches
  localparam int unsigned IoMaxOps = 5;

  typedef struct {
    ref_txn              ops         [IoMaxOps];
    int                  op_count;
    chk_line_t           first_line;
    logic [IoIdW-1:0]    id;
    logic [AxiAddrW-1:0] addr;
    int                  len;
    int                  size;
    logic [1:0]          burst;
    bit                  supported;
    int                  beats;
    int                  burst_no;
  } io_rec_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } io_wbeat_t;

  typedef struct {
    int        id;
    chk_line_t line;
  } addr_t;

  typedef struct {
    chk_line_t line;
    chk_data_t data;
    int        beats;
  } read_t;

  // a memory read that more than one waiting operation of its line could have issued; its ARID
  // is the tracker, which the first output that shows the owner's home tag names
  typedef struct {
    int        seq;
    int        trk;
    chk_line_t line;
    chk_data_t data;
  } loose_read_t;

  typedef struct {
    chk_data_t             data;
    logic [2*AxiStrbW-1:0] strb;
  } wburst_t;

  localparam int unsigned InitCycles = DirRows;
  localparam longint unsigned RecentClose = 16;
  localparam longint unsigned SlowLimit = 5000;

  class ref_state;

  // predicted directory and allocation
  ref_entry        dir               [chk_line_t];
  int              set_count         [int];
  int              victims_owed      [int];
  int              victims_ahead     [int];
  longint unsigned closed_at         [chk_line_t];
  loose_read_t     loose             [         $];
  int              loose_seq;

  // transactions
  ref_txn          pend              [         $];
  ref_txn          act               [         $];
  int              owed_grant        [  NumCores];
  int              grant_avail       [  NumCores];
  int unsigned     next_id;
  longint unsigned cycle;
  longint unsigned reset_cycles;
  bit              been_out_of_reset;
  longint unsigned held_until;

  // memory image
  chk_data_t       mem_img           [chk_line_t];
  int              write_busy        [chk_line_t];
  write_t          write_due         [         $];
  addr_t           aw_q              [         $];
  addr_t           b_q               [         $];
  wburst_t         w_q               [         $];
  wburst_t         w_data;
  int              w_beat;
  read_t           reads             [int];
  ref_txn          visible_owed           [         $];

  // control registers as seen at the APB port: domain, retired ways, quotas, markers
  core_mask_t      dom_mask;
  core_mask_t      dom_maybe;
  core_mask_t      dom_refused;
  core_mask_t      dom_gone;
  int              leave_core;
  int              join_core;
  bit              join_bcast_seen;
  bit              sweep_on;
  logic [DirWays-1:0] retired;
  int              quota            [NumClasses];
  int              marker_count     [int];
  bit              must_refuse      [int unsigned];
  int unsigned     refused_seen;
  int unsigned     walk_bis;
  // i/o slave port, bursts in address order
  io_rec_t         io_wr             [         $];
  io_rec_t         io_rd             [         $];
  io_wbeat_t       io_wbeats         [         $];
  int              io_bursts;

  // outbound credits
  int              snp_credits;
  int              rsp_credits;
  int              dat_credits;

  // event log of one line or one set, with +ref_line=<hex> or +ref_set=<decimal>
  bit              log_line_on;
  chk_line_t       log_line;
  bit              log_set_on;
  int              log_set;

  function automatic void fail(string text);
    ref_errors++;
    chk_error($sformatf("ref cycle %0d: %s", cycle, text));
  endfunction

  function automatic void note(chk_line_t line, string text);
    if ((log_line_on && line == log_line) || (log_set_on && set_of(line) == log_set))
      $display("[ref %0d] line %h set count %0d: %s", cycle, line, count_of(set_of(line)), text);
  endfunction

  function automatic chk_data_t mem_value(chk_line_t line);
    return mem_img.exists(line) ? mem_img[line] : mem_init_line(line);
  endfunction

  function automatic int set_of(chk_line_t line);
    return int'(la_set(line));
  endfunction

  function automatic int count_of(int set);
    return set_count.exists(set) ? set_count[set] : 0;
  endfunction

  function automatic bit is_core_req(ref_txn t);
    return t.kind == TK_RS || t.kind == TK_RU || t.kind == TK_AMO;
  endfunction

  function automatic int first_core(core_mask_t mask);
    for (int c = 0; c < NumCores; c++) if (mask[c]) return c;
    return -1;
  endfunction

  // lookups
  function automatic ref_txn active_on(chk_line_t line);
    foreach (act[i]) if (act[i].line == line && !(act[i].kind == TK_AMO && act[i].amo_error)) return act[i];
    return null;
  endfunction

  function automatic ref_txn find_req(int core, logic [TxnW-1:0] txn, chk_line_t line);
    foreach (act[i])
    if (is_core_req(act[i]) && act[i].core == core && act[i].txn == txn && act[i].line == line)
      return act[i];
    foreach (pend[i])
    if (is_core_req(pend[i]) && pend[i].core == core && pend[i].txn == txn && pend[i].line == line)
      return pend[i];
    return null;
  endfunction

  // a core may reuse a txn number before the home sees its last CompAck
  function automatic ref_txn find_read(int core, logic [TxnW-1:0] txn);
    foreach (act[i])
    if ((act[i].kind == TK_RS || act[i].kind == TK_RU) && act[i].core == core &&
          act[i].txn == txn && act[i].exp_dat && act[i].dat_beats != 2'b11)
      return act[i];
    foreach (pend[i])
    if ((pend[i].kind == TK_RS || pend[i].kind == TK_RU) && pend[i].core == core &&
          pend[i].txn == txn)
      return pend[i];
    foreach (act[i])
    if ((act[i].kind == TK_RS || act[i].kind == TK_RU) && act[i].core == core && act[i].txn == txn)
      return act[i];
    return null;
  endfunction

  function automatic ref_txn find_notice(int core, chk_line_t line);
    foreach (act[i])
    if ((act[i].kind == TK_EVICT || act[i].kind == TK_WB) && act[i].core == core &&
          act[i].line == line)
      return act[i];
    foreach (pend[i])
    if ((pend[i].kind == TK_EVICT || pend[i].kind == TK_WB) && pend[i].core == core &&
          pend[i].line == line)
      return pend[i];
    return null;
  endfunction

  function automatic void drop_pend(ref_txn t);
    foreach (pend[i]) begin
      if (pend[i] == t) begin
        pend.delete(i);
        return;
      end
    end
  endfunction

  function automatic void drop_act(ref_txn t);
    foreach (act[i]) begin
      if (act[i] == t) begin
        act.delete(i);
        return;
      end
    end
  endfunction

  function automatic ref_entry view_of(ref_txn t);
    ref_entry view;
    if (!dir.exists(t.line)) return null;
    view = dir[t.line].copy();
    return view;
  endfunction

  function automatic void expect_read(ref_txn t, grant_e state);
    t.exp_ar = 1'b1;
    t.exp_dat = 1'b1;
    t.exp_state = state;
  endfunction

  function automatic void expect_counted(ref_txn t, ref_entry view);
    t.bc_form = BC_COUNTED;
    t.exp_bdone = 1'b1;
    t.counted_left = view.count;
    t.bc_owner = view.has_owner ? view.owner() : -1;
  endfunction

  function automatic void expect_full(ref_txn t);
    t.bc_form = BC_FULL;
    t.exp_bdone = 1'b1;
    t.mem_defer = 1'b1;
  endfunction

  // prediction from the tables of home actions
  function automatic void predict(ref_txn t);
    ref_entry view;
    t.clear_prediction();
    view = view_of(t);
    case (t.kind)
      TK_RS: begin
        t.exp_compack = 1'b1;
        if (view != null && view.mode == MODE_POINTER) begin
          view.remove(t.core);
          if (view.ptr.size() == 0) view = null;
        end
        if (view == null && marked(t.line)) begin
          expect_full(t);
          expect_read(t, GRANT_E);
        end else if (view == null) begin
          expect_read(t, GRANT_E);
        end else if (view.mode == MODE_UNKNOWN) begin
          expect_full(t);
          expect_read(t, GRANT_E);
        end else if (!view.has_owner) begin
          expect_read(t, GRANT_S);
        end else begin
          t.exp_fwd  = 1'b1;
          t.fwd_op   = SNP_FWD_SHARED;
          t.fwd_core = view.owner();
        end
      end
      TK_RU: begin
        t.exp_compack = 1'b1;
        if (view != null && view.mode == MODE_POINTER && view.has_owner && !view.is_o &&
            view.owner() == t.core) begin
          view.remove(t.core);
          if (view.ptr.size() == 0) view = null;
        end
        if (view == null && marked(t.line)) begin
          expect_full(t);
          expect_read(t, GRANT_M);
        end else if (view == null) begin
          expect_read(t, GRANT_E);
        end else if (view.mode == MODE_UNKNOWN) begin
          expect_full(t);
          expect_read(t, GRANT_M);
        end else if (view.mode == MODE_COUNTED) begin
          expect_counted(t, view);
          if (!view.has_owner) begin
            t.mem_defer = 1'b1;
            expect_read(t, GRANT_M);
          end else if (view.owner() == t.core) begin
            t.exp_grant = 1'b1;
            t.exp_state = GRANT_M;
          end else begin
            t.exp_fwd  = 1'b1;
            t.fwd_op   = SNP_FWD_UNIQUE;
            t.fwd_core = view.owner();
            t.fwd_cf   = 1'b1;
            t.exp_comp = 1'b1;
            t.named_inv[view.owner()] = 1'b1;
          end
        end else if (view.lists(t.core)) begin
          t.inv_left = view.mask();
          t.inv_left[t.core] = 1'b0;
          t.exp_grant = 1'b1;
          t.exp_state = view.has_owner ? GRANT_M : GRANT_E;
        end else if (!view.has_owner) begin
          t.inv_left = view.mask();
          expect_read(t, GRANT_E);
          t.exp_cf = 1'b1;
          t.exp_comp = 1'b1;
        end else begin
          t.exp_fwd  = 1'b1;
          t.fwd_op   = SNP_FWD_UNIQUE;
          t.fwd_core = view.owner();
          t.inv_left = view.sharers();
          t.fwd_cf   = view.sharers() != 0;
          t.exp_comp = t.fwd_cf;
          t.named_inv[view.owner()] = 1'b1;
        end
        t.named_inv |= t.inv_left;
      end
      TK_EVICT: begin
        t.exp_ans = 1'b1;
        t.ans_op  = RSPO_EVICT_ACK;
      end
      TK_WB: begin
        t.exp_ans = 1'b1;
        if ((view == null && marked(t.line)) ||
            (view != null && (view.mode == MODE_UNKNOWN || view.owner() == t.core))) begin
          t.ans_op = RSPO_WB_PULL;
          t.exp_wb = 1'b1;
        end else begin
          t.ans_op = RSPO_WB_DONE;
        end
      end
      TK_BI: begin
        if (view != null) begin
          if (view.mode == MODE_UNKNOWN) begin
            expect_full(t);
            t.mem_defer = 1'b0;
          end else begin
            if (view.has_owner) t.home_left[view.owner()] = 1'b1;
            if (view.mode == MODE_COUNTED) expect_counted(t, view);
            else t.inv_left = view.sharers();
          end
          t.named_inv = t.home_left | t.inv_left;
        end
      end
      TK_AMO: begin
        if (t.amo_error) begin
          t.exp_ans = 1'b1;
          t.ans_op  = RSPO_ERROR;
        end else begin
          t.exp_res = 1'b1;
          t.exp_compack = 1'b1;
          predict_recall(t, marker_view(t, view), 1'b0);
        end
      end
      TK_IOW: predict_recall(t, marker_view(t, view), t.io_mask == '1);
      TK_IOR: predict_io_read(t, marker_view(t, view));
      default: begin
        t.exp_ans = 1'b1;
        t.ans_op  = RSPO_ERROR;
      end
    endcase
  endfunction

  // A miss in a set with an unknown-tag marker is served as an unknown entry. The entry stays
  // out of the table, because an atomic or I/O operation leaves an unknown entry invalid.
  function automatic ref_entry marker_view(ref_txn t, ref_entry view);
    ref_entry unknown;
    if (view != null || !marked(t.line)) return view;
    unknown = new();
    unknown.mode = MODE_UNKNOWN;
    return unknown;
  endfunction

  // an AMO or I/O write: every holder goes, the owner with SnpToHome unless a full-line write
  // makes its data worthless
  function automatic void predict_recall(ref_txn t, ref_entry view, bit full);
    if (view == null) begin
      t.exp_ar = t.kind == TK_AMO;
      return;
    end
    if (view.mode == MODE_UNKNOWN) begin
      expect_full(t);
      t.ar_optional = t.kind == TK_AMO;
      return;
    end
    if (view.has_owner) begin
      if (full) t.inv_left[view.owner()] = 1'b1;
      else t.home_left[view.owner()] = 1'b1;
    end
    if (view.mode == MODE_COUNTED) expect_counted(t, view);
    else t.inv_left |= view.sharers();
    if (t.kind == TK_AMO) begin
      if (view.has_owner) t.ar_optional = 1'b1;
      else t.exp_ar = 1'b1;
    end
    t.named_inv = t.inv_left | t.home_left;
  endfunction

  // an I/O read copies from the owner, else reads memory; an unknown entry is recalled first
  function automatic void predict_io_read(ref_txn t, ref_entry view);
    if (view == null || (view.mode != MODE_UNKNOWN && !view.has_owner)) begin
      t.exp_ar = 1'b1;
      return;
    end
    if (view.mode == MODE_UNKNOWN) begin
      expect_full(t);
      t.exp_ar = 1'b1;
      return;
    end
    t.home_left[view.owner()] = 1'b1;
    t.home_copy = 1'b1;
    t.ar_optional = 1'b1;
  endfunction

  // the answer of a notice taken by the transaction active on its line
  function automatic void predict_absorbed(ref_txn t);
    t.clear_prediction();
    t.exp_ans = 1'b1;
    case (t.absorb_kind)
      ABS_AWAITED: t.ans_op = t.kind == TK_EVICT ? RSPO_EVICT_ACK : RSPO_WB_DONE;
      ABS_FULL: begin
        t.ans_op = t.kind == TK_EVICT ? RSPO_EVICT_ACK : RSPO_WB_PULL;
        t.exp_wb = t.kind == TK_WB;
      end
      default: t.ans_op = RSPO_EVICT_ACK;
    endcase
  endfunction

  function automatic void allocate(ref_txn t);
    int set;
    set = set_of(t.line);
    // during a sweep the count still includes entries of retired ways that the sweep has not
    // reached, so a full set cannot be told apart and every back-invalidation is taken as the
    // sweep's
    if (!sweep_on && count_of(set) >= capacity(set)) begin
      if (victims_ahead.exists(set) && victims_ahead[set] > 0) begin
        victims_ahead[set]--;
        t.alloc_ahead = 1'b1;
      end else begin
        victims_owed[set] = victims_owed.exists(set) ? victims_owed[set] + 1 : 1;
        t.alloc_owed = 1'b1;
      end
    end
    set_count[set] = count_of(set) + 1;
    note(t.line, $sformatf("allocated by %s%s%s", t.name(), t.alloc_owed ? ", victim owed" : "",
                           t.alloc_ahead ? ", victim seen ahead" : ""));
  endfunction

  function automatic void release_entry(chk_line_t line);
    dir.delete(line);
    set_count[set_of(line)] = count_of(set_of(line)) - 1;
    note(line, "entry released");
  endfunction

  function automatic ref_entry exclusive_entry(int core);
    ref_entry e;
    e = new();
    e.mode = MODE_POINTER;
    e.has_owner = 1'b1;
    e.is_o = 1'b0;
    e.count = 0;
    e.ptr.push_back(core);
    return e;
  endfunction

  // the fifth holder turns the entry counted, keeping only the owner
  function automatic void add_sharer(ref_entry e, int core);
    int owner;
    if (e.mode == MODE_COUNTED) begin
      e.count++;
      return;
    end
    e.remove(core);
    if (e.ptr.size() < NumPtrs) begin
      e.ptr.push_back(core);
      return;
    end
    e.mode  = MODE_COUNTED;
    e.count = e.ptr.size() + 1 - (e.has_owner ? 1 : 0);
    owner = e.owner();
    e.ptr.delete();
    if (owner >= 0) e.ptr.push_back(owner);
  endfunction

  // a notice that runs on its own
  function automatic void apply_notice(ref_txn t, ref_entry e);
    if (e == null) return;
    case (e.mode)
      MODE_POINTER: begin
        if (e.lists(t.core) && (t.kind == TK_EVICT || e.owner() == t.core)) begin
          e.remove(t.core);
          if (!e.has_owner) e.is_o = 1'b0;
          if (e.ptr.size() == 0) release_entry(t.line);
        end
      end
      MODE_COUNTED: begin
        if (e.owner() == t.core) begin
          e.has_owner = 1'b0;
          e.is_o = 1'b0;
          e.ptr.delete();
        end else if (t.kind == TK_WB) begin
          fail($sformatf("%s: WriteBack from a counted sharer", t.name()));
        end else if (e.count == 0) begin
          fail($sformatf("%s: counted sharer count below zero", t.name()));
        end else begin
          e.count--;
          if (e.count == 0) begin
            e.mode = MODE_POINTER;
            if (!e.has_owner) release_entry(t.line);
          end
        end
      end
      default: ;
    endcase
  endfunction

  // final directory state, written when the transaction starts
  function automatic void apply(ref_txn t);
    ref_entry e;
    e = dir.exists(t.line) ? dir[t.line] : null;
    case (t.kind)
      TK_RS: begin
        if (e == null) begin
          allocate(t);
          dir[t.line] = exclusive_entry(t.core);
        end else if (e.mode == MODE_UNKNOWN) begin
          dir[t.line] = exclusive_entry(t.core);
        end else begin
          if (e.mode == MODE_POINTER) e.remove(t.core);
          if (e.mode == MODE_POINTER && e.ptr.size() == 0) begin
            dir[t.line] = exclusive_entry(t.core);
          end else begin
            if (e.has_owner) e.is_o = 1'b1;
            add_sharer(e, t.core);
          end
        end
      end
      TK_RU: begin
        if (e == null) allocate(t);
        dir[t.line] = exclusive_entry(t.core);
      end
      TK_EVICT, TK_WB: apply_notice(t, e);
      TK_BI:   if (e != null) release_entry(t.line);
      TK_AMO:  if (!t.amo_error && e != null) release_entry(t.line);
      TK_IOW:  if (e != null) release_entry(t.line);
      TK_IOR:  if (e != null && e.mode == MODE_UNKNOWN) release_entry(t.line);
      default: ;
    endcase
  endfunction

  function automatic void begin_txn(ref_txn t);
    t.had_entry = dir.exists(t.line);
    t.prior = t.had_entry ? dir[t.line].copy() : null;
    t.alloc_owed = 1'b0;
    t.alloc_ahead = 1'b0;
    if (t.absorb_kind != ABS_NONE) begin
      predict_absorbed(t);
    end else begin
      predict(t);
      apply(t);
    end
    t.started = 1'b1;
    t.started_at = cycle;
    drop_pend(t);
    act.push_back(t);
    note(t.line, $sformatf("started %s%s, entry %s", t.name(),
                           t.absorb_kind != ABS_NONE ? $sformatf(" (%s by %s)", t.absorb_kind.name(),
                                                                 t.absorber == null ? "none" : t.absorber.name()) : "",
                           dir.exists(t.line) ? dir[t.line].show() : "none"));
  endfunction

  // tracker named by the output being handled, -1 when it names none, and the loose read that a
  // transaction being started is known to own
  int cur_trk = -1;
  int give_seq = -1;

  // the tracker of a transaction, from the home tag of one of its outputs or from its ARID
  function automatic void learn_trk(ref_txn t, int trk, string what);
    if (t == null) return;
    if (t.trk < 0) t.trk = trk;
    else if (t.trk != trk)
      fail($sformatf("%s: %s names tracker %0d, its earlier outputs tracker %0d", t.name(), what,
                     trk, t.trk));
  endfunction

  // a waiting operation of the line that can take a memory read at once under the entry as it
  // is now, I/O reads first, leaving out one operation
  function automatic ref_txn read_owner(chk_line_t line, ref_txn not_this);
    ref_txn found;
    found = null;
    foreach (pend[i]) begin
      if (pend[i] == not_this || pend[i].line != line) continue;
      if (!(pend[i].kind inside {TK_RS, TK_RU, TK_AMO, TK_IOR})) continue;
      if (pend[i].kind == TK_AMO && pend[i].amo_error) continue;
      if (must_refuse.exists(pend[i].id)) continue;
      predict(pend[i]);
      if (!pend[i].exp_ar || pend[i].mem_defer) continue;
      if (pend[i].kind == TK_IOR) return pend[i];
      if (found == null) found = pend[i];
    end
    return found;
  endfunction

  function automatic int loose_on(chk_line_t line);
    foreach (loose[i]) if (loose[i].line == line) return i;
    return -1;
  endfunction

  function automatic int loose_seq_at(int seq);
    foreach (loose[i]) if (loose[i].seq == seq) return i;
    return -1;
  endfunction

  function automatic void take_read(ref_txn t, loose_read_t r);
    t.ar_seen = 1'b1;
    t.exp_data = r.data;
    learn_trk(t, r.trk, "memory read");
    note(t.line, $sformatf("memory read of tracker %0d given to %s", r.trk, t.name()));
  endfunction

  // A transaction that holds its line from its memory read until the output being handled owns
  // the newest loose read of the line, if that read has its tracker and it needs a read now.
  // Trackers are reused, so an older loose read of the same tracker can be another's.
  function automatic int own_read(ref_txn t, int trk);
    int last;
    if (trk < 0 || !(t.kind inside {TK_RS, TK_RU, TK_AMO, TK_IOR})) return -1;
    last = -1;
    foreach (loose[i]) if (loose[i].line == t.line) last = i;
    if (last < 0 || loose[last].trk != trk) return -1;
    predict(t);
    if (!t.exp_ar || t.mem_defer) return -1;
    return loose[last].seq;
  endfunction

  // Every loose read of the line older than own (all of them when own is -1) was issued earlier
  // in the line's order by an operation that has let the line go. A core request answers its core
  // with its home tag before its line is released, so that operation is an I/O read where one is
  // waiting, and it is started with the read, oldest read first.
  function automatic void settle_loose(chk_line_t line, ref_txn t, int own);
    int i;
    int saved;
    int seq;
    ref_txn owner;
    for (int round = 0; round < 64; round++) begin
      i = -1;
      foreach (loose[k])
        if (i < 0 && loose[k].line == line && (own < 0 || loose[k].seq < own)) i = k;
      if (i < 0) break;
      seq = loose[i].seq;
      owner = read_owner(line, t);
      if (owner == null) begin
        fail($sformatf("line %h: memory read of tracker %0d belongs to no waiting operation",
                       line, loose[i].trk));
      end else begin
        saved = give_seq;
        give_seq = seq;
        start(owner);
        give_seq = saved;
        try_finish(owner);
      end
      i = loose_seq_at(seq);
      if (i >= 0) loose.delete(i);
    end
  endfunction

  // A transaction that takes the line lock settles the older loose reads of its line first, and
  // then takes its own one.
  function automatic void start(ref_txn t);
    ref_txn other;
    bit locks;
    int own;
    int i;
    if (t.started) return;
    if (must_refuse.exists(t.id))
      fail($sformatf("%s: request of a core outside the domain was served", t.name()));
    locks = !(t.kind == TK_AMO && t.amo_error) && !t.absorbed;
    own = -1;
    if (locks) begin
      own = give_seq >= 0 ? give_seq : own_read(t, cur_trk);
      give_seq = -1;
      settle_loose(t.line, t, own);
      other = active_on(t.line);
      if (other != null) begin
        absorb_unanswered(other);
        try_finish(other);
        other = active_on(t.line);
      end
      if (other != null) begin
        fail($sformatf(
             "line %h: %s started while %s was active, waiting for%s",
             t.line,
             t.name(),
             other.name(),
             other.waiting()
             ));
        drop_act(other);
      end
    end
    begin_txn(t);
    start_line_write(t);
    i = own >= 0 ? loose_seq_at(own) : -1;
    if (i < 0) return;
    if (!t.exp_ar || t.mem_defer || t.ar_seen)
      fail($sformatf("%s: memory read of tracker %0d, but it needs none now", t.name(),
                     loose[i].trk));
    else take_read(t, loose[i]);
    loose.delete(i);
  endfunction

  function automatic void try_finish(ref_txn t);
    bit open;
    if (t == null || !t.started || !t.finished()) return;
    open = 1'b0;
    foreach (act[i]) if (act[i] == t) open = 1'b1;
    if (!open) return;
    drop_act(t);
    note(t.line, {"finished ", t.name()});
    ref_txns_done++;
    if (t.kind != TK_AMO) closed_at[t.line] = cycle;
  endfunction

  function automatic bit waits_on(chk_line_t line);
    foreach (pend[i]) if (pend[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // victim choice: a valid, unlocked entry with the fewest holders
  function automatic void check_victim(chk_line_t line);
    int set;
    int best;
    int mine;
    chk_line_t best_line;
    set  = set_of(line);
    mine = dir[line].holders();
    best = NumCores + 1;
    best_line = '0;
    foreach (dir[other]) begin
      if (other == line || set_of(other) != set) continue;
      if (active_on(other) != null) continue;
      if (closed_at.exists(other) && cycle - closed_at[other] < RecentClose) continue;

      // a request not yet seen to start may already hold the line, as a woken successor or a
      // head replayed for a resource, and a locked way is never a victim
      if (waits_on(other)) continue;
      if (dir[other].holders() < best) begin
        best = dir[other].holders();
        best_line = other;
      end
    end
    if (best <= NumCores && mine > best)
      fail($sformatf("line %h: victim has %0d holders, line %h of set %0d has %0d (entry %s)", line,
                     mine, best_line, set, best, dir[best_line].show()));
  endfunction

  // A miss allocates in the pipeline but shows first at its memory read, which waits while a
  // write of its line awaits BRESP, so its victim and later notices of the set can be seen
  // before it. Every waiting read of a line without an entry may therefore have allocated.
  function automatic int unseen_allocations(int set);
    bit lines[chk_line_t];
    foreach (pend[i])
    if ((pend[i].kind == TK_RS || pend[i].kind == TK_RU) && set_of(pend[i].line) == set &&
          !dir.exists(pend[i].line) && !must_refuse.exists(pend[i].id))
      lines[pend[i].line] = 1'b1;
    return lines.num();
  endfunction

  function automatic ref_txn start_bi(chk_line_t line);
    ref_txn t;
    int set;
    bit walk;
    if (!dir.exists(line)) begin
      fail($sformatf("line %h: back-invalidation of a line with no entry", line));
      return null;
    end
    settle_loose(line, null, -1);
    set = set_of(line);
    walk = 1'b0;
    if (victims_owed.exists(set) && victims_owed[set] > 0) begin
      victims_owed[set]--;
    end else if (walk_takes(line)) begin
      walk = 1'b1;
      walk_bis++;
    end else if (count_of(set) + unseen_allocations(set) < capacity(set)) begin
      fail($sformatf("line %h: back-invalidation while set %0d has a free way", line, set));
    end else begin
      victims_ahead[set] = victims_ahead.exists(set) ? victims_ahead[set] + 1 : 1;
    end
    if (!walk && !sweep_on) check_victim(line);
    t = new();
    t.id = next_id++;
    t.kind = TK_BI;
    t.core = -1;
    t.txn = '0;
    t.line = line;
    t.arrived = cycle;
    note(line, $sformatf("back-invalidation, %s", walk ? "walk" : "victim"));
    begin_txn(t);
    return t;
  endfunction

  function automatic bit covers_inv(ref_txn t, core_mask_t dest);
    if (dest == 0) return 1'b0;
    return (dest & ~t.inv_left) == 0;
  endfunction

  function automatic void note_snoop(ref_txn t, snp_flit_t snp);
    learn_trk(t, int'(snp.htag[TrkW-1:0]), snp.op.name());
    for (int c = 0; c < NumCores; c++) begin
      if (snp.dest[c]) begin
        if (t.ack_wait[c]) fail($sformatf("line %h: second snoop to core %0d", snp.line, c));
        t.ack_wait[c] = 1'b1;
        t.snp_htag[c] = snp.htag;
      end
    end
  endfunction

  // a SnpInv copies the comp_follows of its ReadUnique's answer, and is zero for every other
  // operation
  function automatic void take_inv(ref_txn t, snp_flit_t snp);
    bit cf;
    cf = t.kind == TK_RU && (t.exp_cf || t.fwd_cf);
    if (snp.comp_follows != cf)
      fail($sformatf("%s: SnpInv to %h with comp_follows %0d, expected %0d", t.name(), snp.dest,
                     snp.comp_follows, cf));
    t.inv_left &= ~snp.dest;
    note_snoop(t, snp);
  endfunction

  function automatic bit set_needs_victim(chk_line_t line);
    int set;
    set = set_of(line);
    return dir.exists(line) && (count_of(set) + unseen_allocations(set) >= capacity(set) ||
                                (victims_owed.exists(set) && victims_owed[set] > 0));
  endfunction

  function automatic string requester(snp_flit_t snp);
    case (snp.req_kind)
      SREQ_CORE: return $sformatf("core %0d txn %0d", snp.req_core, snp.req_txn);
      SREQ_IO: return $sformatf("I/O operation %0d", snp.req_core);
      SREQ_HOME: return "the home";
      default: return $sformatf("req_kind %0d", snp.req_kind);
    endcase
  endfunction

  // the fields that req_kind leaves unused are zero, and an operation number fits the bridge
  function automatic bit requester_valid(snp_flit_t snp);
    case (snp.req_kind)
      SREQ_CORE: return 1'b1;
      SREQ_IO: begin
        if (snp.req_txn != 0 || int'(snp.req_core) >= int'(NumIoOps))
          fail($sformatf("line %h: %s of I/O operation %0d with req_txn %0d", snp.line,
                         snp.op.name(), snp.req_core, snp.req_txn));
        return 1'b1;
      end
      SREQ_HOME: begin
        if (snp.req_core != 0 || snp.req_txn != 0)
          fail($sformatf("line %h: %s of the home with req_core %0d, req_txn %0d", snp.line,
                         snp.op.name(), snp.req_core, snp.req_txn));
        return 1'b1;
      end
      default: begin
        fail($sformatf("line %h: %s with undefined req_kind %0d", snp.line, snp.op.name(),
                       snp.req_kind));
        return 1'b0;
      end
    endcase
  endfunction

  function automatic bit serves(ref_txn t, snp_flit_t snp);
    case (snp.req_kind)
      SREQ_CORE: return is_core_req(t) && t.core == int'(snp.req_core) && t.txn == snp.req_txn;
      SREQ_IO:
      return t.kind inside {TK_IOR, TK_IOW} &&
          (t.io_number < 0 || t.io_number == int'(snp.req_core));
      SREQ_HOME: return t.kind == TK_BI;
      default: return 1'b0;
    endcase
  endfunction

  // An I/O operation keeps the number of its first snoop. Another operation of the same line
  // counts as in flight with that number only until its last ack, because nothing at the ports
  // shows when the bridge frees a number, and a number may name an operation of another line
  // while the last one's acks are still due.
  function automatic void learn_io_number(ref_txn t, snp_flit_t snp);
    if (snp.req_kind != SREQ_IO || !(t.kind inside {TK_IOR, TK_IOW}) || t.io_number >= 0) return;
    foreach (act[i]) begin
      if (act[i] == t || !(act[i].kind inside {TK_IOR, TK_IOW}) || act[i].line != t.line) continue;
      if (act[i].io_number != int'(snp.req_core)) continue;
      absorb_unanswered(act[i]);
      if (!act[i].acks_in())
        fail($sformatf("%s: %s names I/O operation %0d, which %s still uses, waiting for%s",
                       t.name(), snp.op.name(), snp.req_core, act[i].name(), act[i].waiting()));
    end
    t.io_number = int'(snp.req_core);
  endfunction

  // a waiting I/O operation whose prediction has this snoop, oldest first
  function automatic ref_txn pending_io(snp_flit_t snp);
    bcast_e form;
    bit ok;
    form = snp.op == SNP_BCAST_COUNTED ? BC_COUNTED : snp.op == SNP_BCAST_FULL ? BC_FULL : BC_NONE;
    foreach (pend[i]) begin
      if (pend[i].line != snp.line || !(pend[i].kind inside {TK_IOR, TK_IOW})) continue;
      if (pend[i].kind == TK_IOW && !pend[i].io_data_in) continue;
      predict(pend[i]);
      case (snp.op)
        SNP_TO_HOME: ok = !pend[i].home_copy && (snp.dest & ~pend[i].home_left) == 0;
        SNP_COPY: ok = pend[i].home_copy && snp.dest == pend[i].home_left;
        SNP_INV: ok = covers_inv(pend[i], snp.dest);
        default: ok = form != BC_NONE && pend[i].bc_form == form;
      endcase
      if (ok) return pend[i];
    end
    return null;
  endfunction

  // The transaction that a snoop serves is the one its req_kind names: the active transaction
  // of the line, or else the waiting request or I/O operation, or a new back-invalidation,
  // which is started here.
  function automatic ref_txn bind_snoop(snp_flit_t snp);
    ref_txn t;
    ref_txn other;
    if (!requester_valid(snp)) return null;
    other = active_on(snp.line);
    if (other != null && serves(other, snp)) begin
      learn_io_number(other, snp);
      return other;
    end
    t = null;
    case (snp.req_kind)
      SREQ_CORE: begin
        t = find_req(int'(snp.req_core), snp.req_txn, snp.line);
        if (t == null || (t.kind == TK_AMO && t.amo_error)) begin
          fail($sformatf("line %h: %s to %h names %s, which has no such request on the line",
                         snp.line, snp.op.name(), snp.dest, requester(snp)));
          return null;
        end
      end
      SREQ_IO: begin
        t = pending_io(snp);
        if (t == null) begin
          fail($sformatf("line %h: %s to %h names %s, which matches no I/O operation (entry %s%s)",
                         snp.line, snp.op.name(), snp.dest, requester(snp), entry_show(snp.line),
                         other == null ? "" : {", active ", other.name()}));
          return null;
        end
      end
      default: begin
        if (other != null) begin
          absorb_unanswered(other);
          try_finish(other);
          other = active_on(snp.line);
        end
        if (other != null) begin
          fail($sformatf("line %h: back-invalidation started while %s was active, waiting for%s",
                         snp.line, other.name(), other.waiting()));
          drop_act(other);
        end
        return start_bi(snp.line);
      end
    endcase
    start(t);
    learn_io_number(t, snp);
    return t;
  endfunction

  // a broadcast flit: the transaction it belongs to, its mask, slot and expected acks
  function automatic void on_bcast(snp_flit_t snp);
    ref_txn t;
    bcast_e form;
    core_mask_t want;
    form = snp.op == SNP_BCAST_COUNTED ? BC_COUNTED : BC_FULL;
    t = bind_snoop(snp);
    if (t == null) return;
    if (t.bc_form != form || t.bc_seen) begin
      fail($sformatf("%s: unexpected %s (entry before: %s)", t.name(), snp.op.name(),
                     t.prior == null ? "none" : t.prior.show()));
      return;
    end
    learn_trk(t, int'(snp.htag[TrkW-1:0]), snp.op.name());

    // every snoop of a transaction carries comp_follows set exactly when its requester gets Comp
    if (snp.comp_follows != t.exp_comp)
      fail($sformatf("%s: %s with comp_follows %0d, expected %0d", t.name(), snp.op.name(),
                     snp.comp_follows, t.exp_comp));
    want = dom_mask;
    if (form == BC_COUNTED && t.bc_owner >= 0) want[t.bc_owner] = 1'b0;
    if ((snp.dest & ~dom_maybe) != (want & ~dom_maybe))
      fail($sformatf("%s: %s mask %h, expected %h", t.name(), snp.op.name(), snp.dest, want));
    bcast_domain(t, snp);
    foreach (act[i])
    if (act[i] != t && act[i].bc_seen && !act[i].bdone_seen && act[i].bc_slot == snp.bslot)
      fail($sformatf("%s: broadcast slot %0d still used by %s", t.name(), snp.bslot, act[i].name()));
    t.bc_seen = 1'b1;
    t.bc_htag = snp.htag;
    t.bc_slot = snp.bslot;
    t.bc_dest = snp.dest;
    t.htags.push_back(snp.htag);
    if (form == BC_FULL) begin
      t.snp_slot = snp.slot;
      note_snoop(t, snp);
      // a core in the middle of a leave or a join counts as the flit names it
      gchk_bcast(snp, $countones((dom_mask & ~dom_maybe) | (snp.dest & dom_maybe)), -1);
    end else begin
      gchk_bcast(snp, t.counted_left, t.bc_owner);
    end
  endfunction

  // home outputs
  function automatic void on_snoop(snp_flit_t snp);
    cur_trk = int'(snp.htag[TrkW-1:0]);
    snoop_out(snp);
    cur_trk = -1;
  endfunction

  function automatic void snoop_out(snp_flit_t snp);
    ref_txn t;
    int pop;
    gchk_snoop(snp);
    ref_snoops_seen++;
    if ((snp.dest & dom_gone) != 0)
      fail($sformatf("line %h: %s to cores %h outside the domain", snp.line, snp.op.name(),
                     snp.dest & dom_gone));
    if (snp_credits <= 0) fail("snoop flit sent without a credit");
    else snp_credits--;
    pop = $countones(snp.dest);
    case (snp.form)
      DEST_UNICAST:
      if (pop != 1) fail($sformatf("line %h: unicast snoop to %h", snp.line, snp.dest));
      DEST_MULTICAST:
      if (pop < 2 || pop > int'(NumPtrs))
        fail($sformatf("line %h: multicast snoop to %h", snp.line, snp.dest));
      DEST_BROADCAST:
      if (snp.op != SNP_BCAST_COUNTED && snp.op != SNP_BCAST_FULL)
        fail($sformatf("line %h: %s in the broadcast form", snp.line, snp.op.name()));
      default: fail($sformatf("line %h: snoop form %0d", snp.line, snp.form));
    endcase
    if (snp.form != DEST_BROADCAST && (snp.op == SNP_BCAST_COUNTED || snp.op == SNP_BCAST_FULL)) begin
      fail($sformatf("line %h: %s in a named form", snp.line, snp.op.name()));
      return;
    end
    case (snp.op)
      SNP_FWD_SHARED, SNP_FWD_UNIQUE: begin
        if (snp.req_kind != SREQ_CORE) begin
          fail($sformatf("line %h: %s to %h names %s, not a core", snp.line, snp.op.name(),
                         snp.dest, requester(snp)));
          return;
        end
        t = bind_snoop(snp);
        if (t == null) return;
        if (!t.exp_fwd || t.fwd_seen) begin
          fail($sformatf("%s: unexpected %s to %h", t.name(), snp.op.name(), snp.dest));
        end else begin
          if (snp.op != t.fwd_op)
            fail($sformatf("%s: expected %s, seen %s", t.name(), t.fwd_op.name(), snp.op.name()));
          if (snp.dest != (core_mask_t'(1) << t.fwd_core))
            fail($sformatf(
                 "%s: forward expected to core %0d, seen %h", t.name(), t.fwd_core, snp.dest));
          if (snp.comp_follows != t.fwd_cf)
            fail($sformatf(
                 "%s: forward comp_follows expected %0d, seen %0d",
                 t.name(),
                 t.fwd_cf,
                 snp.comp_follows
                 ));
        end
        t.fwd_seen = 1'b1;
        t.htags.push_back(snp.htag);
        note_snoop(t, snp);
      end
      SNP_TO_HOME: begin
        t = bind_snoop(snp);
        if (t == null) return;
        if (t.home_copy || (snp.dest & ~t.home_left) != 0) begin
          fail($sformatf("%s: unexpected SnpToHome to %h", t.name(), snp.dest));
        end
        if (snp.comp_follows) fail($sformatf("%s: SnpToHome with comp_follows set", t.name()));
        t.home_left &= ~snp.dest;
        t.home_sent |= snp.dest;
        t.snp_slot = snp.slot;
        note_snoop(t, snp);
      end
      SNP_INV: begin
        t = bind_snoop(snp);
        if (t == null) return;
        if (!covers_inv(t, snp.dest))
          fail($sformatf("%s: unexpected SnpInv to %h", t.name(), snp.dest));
        take_inv(t, snp);
      end
      SNP_COPY: begin
        if (snp.req_kind != SREQ_IO) begin
          fail($sformatf("line %h: SnpCopy to %h names %s, not an I/O operation", snp.line,
                         snp.dest, requester(snp)));
          return;
        end
        t = bind_snoop(snp);
        if (t == null) return;
        if (!t.home_copy || snp.dest != t.home_left)
          fail($sformatf("%s: unexpected SnpCopy to %h", t.name(), snp.dest));
        if (snp.comp_follows) fail($sformatf("%s: SnpCopy with comp_follows set", t.name()));
        t.home_left &= ~snp.dest;
        t.home_sent |= snp.dest;
        t.snp_slot = snp.slot;
        note_snoop(t, snp);
      end
      SNP_BCAST_COUNTED, SNP_BCAST_FULL: on_bcast(snp);
      default: fail($sformatf("line %h: %s not expected", snp.line, snp.op.name()));
    endcase
  endfunction

  // A transaction absorbs notices from the cycle it dispatches its full-ack broadcast, and
  // snoop issue may send that broadcast much later, so a notice answered while its line shows no
  // active transaction starts the oldest operation of the line, accepted before the notice, that
  // broadcasts with full acks. The answer carries its home tag, which its later outputs must name.
  function automatic void start_absorber(ref_txn n, logic [HtagW-1:0] htag);
    ref_txn h;
    if (n.absorb_kind != ABS_NONE || n.started || active_on(n.line) != null) return;
    h = null;
    foreach (pend[i]) begin
      if (h != null || pend[i] == n || pend[i].line != n.line || pend[i].arrived > n.arrived)
        continue;
      if (!(pend[i].kind inside {TK_RS, TK_RU, TK_AMO, TK_IOR, TK_IOW})) continue;
      if (pend[i].kind == TK_AMO && pend[i].amo_error) continue;
      if (pend[i].kind == TK_IOW && !pend[i].io_data_in) continue;
      if (is_core_req(pend[i]) && pend[i].core == n.core) continue;
      if (must_refuse.exists(pend[i].id)) continue;
      predict(pend[i]);
      if (pend[i].bc_form == BC_FULL) h = pend[i];
    end
    if (h == null) return;
    note(n.line, $sformatf("%s answered with htag %h, taken as dispatched by %s", n.name(), htag,
                           h.name()));
    start(h);
    learn_trk(h, int'(htag[TrkW-1:0]), "notice answer");
  endfunction

  // which transaction, if any, takes a notice answered while its line is active
  function automatic void classify_notice(ref_txn n);
    ref_txn h;
    if (n.absorb_kind != ABS_NONE || n.started) return;
    h = active_on(n.line);

    if (h == null || h == n) return;
    // a notice that the ack marked awaited never gets here, so this answer came before that ack
    if (h.named_inv[n.core]) begin
      fail($sformatf("%s answered before core %0d's ack with evict_pending to %s", n.name(), n.core,
                     h.name()));
      n.absorb_kind = ABS_AWAITED;
      h.await_done[n.core] = 1'b1;
    end else if (h.bc_form == BC_FULL && n.core != h.core) begin
      n.absorb_kind = ABS_FULL;
    end else if (h.bc_form == BC_COUNTED && n.core != h.core && n.core != h.bc_owner &&
                 n.kind == TK_EVICT) begin
      n.absorb_kind = ABS_COUNTED;
      if (h.counted_left == 0) begin
        fail($sformatf("%s: absorbed by %s, which expects no more acks", n.name(), h.name()));
      end else begin
        h.counted_left--;
        h.absorbed_count++;
      end
    end else begin
      return;
    end
    n.absorbed = 1'b1;
    n.absorber = h;
    note(n.line, $sformatf("%s taken as %s by %s", n.name(), n.absorb_kind.name(), h.name()));
  endfunction

  // the home may lower a counted broadcast's acks for an Evict of a counted sharer before its
  // answer leaves, and the order of that answer and the transaction's outputs is free, so a
  // waiting Evict is absorbed once an output shows the count complete
  function automatic void absorb_unanswered(ref_txn t);
    if (t == null || t.bc_form != BC_COUNTED || !t.bc_seen) return;
    foreach (pend[i]) begin
      if (t.counted_left == 0) return;
      if (pend[i].line != t.line || pend[i].kind != TK_EVICT || pend[i].started ||
          pend[i].absorb_kind != ABS_NONE)
        continue;
      if (pend[i].core == t.core || pend[i].core == t.bc_owner || !t.bc_dest[pend[i].core] ||
          t.bc_acked[pend[i].core])
        continue;
      pend[i].absorb_kind = ABS_COUNTED;
      pend[i].absorbed = 1'b1;
      pend[i].absorber = t;
      t.counted_left--;
      t.absorbed_count++;
    end
  endfunction

  function automatic void on_rspo(rspo_flit_t rsp, bit injected);
    if (rsp.op inside {RSPO_COMP, RSPO_GRANT}) cur_trk = int'(rsp.htag[TrkW-1:0]);
    rspo_out(rsp, injected);
    cur_trk = -1;
  endfunction

  function automatic void rspo_out(rspo_flit_t rsp, bit injected);
    ref_txn t;
    int dst;
    chk_data_t data;
    dst = int'(rsp.dst);
    if (!injected) begin
      if (rsp_credits <= 0) fail("response flit sent without a credit");
      else rsp_credits--;
    end
    case (rsp.op)
      RSPO_RETRY: begin
        t = null;

        // the core may already reuse the txn of a finished read whose CompAck is still on its way
        foreach (pend[i])
        if (t == null && is_core_req(pend[i]) && pend[i].core == dst && pend[i].txn == rsp.txn &&
            pend[i].line == rsp.line)
          t = pend[i];
        if (t == null) t = find_req(dst, rsp.txn, rsp.line);
        if (t == null)
          fail($sformatf(
               "Retry to core %0d txn %0d line %h, no such request", dst, rsp.txn, rsp.line));
        else if (t.started)
          fail($sformatf("%s: Retry after the request started", t.name()));
        else if (must_refuse.exists(t.id))
          fail($sformatf("%s: Retry to a core outside the domain", t.name()));
        else begin
          drop_pend(t);
          owed_grant[dst]++;
        end
      end
      RSPO_CREDIT_GRANT: begin
        if (owed_grant[dst] == 0) fail($sformatf("CreditGrant to core %0d without a Retry", dst));
        else owed_grant[dst]--;
        grant_avail[dst]++;
      end
      RSPO_COMP: begin
        t = find_req(dst, rsp.txn, rsp.line);
        if (t == null || !t.started) begin
          fail($sformatf(
               "Comp to core %0d txn %0d line %h, no such transaction", dst, rsp.txn, rsp.line));
          return;
        end
        learn_trk(t, cur_trk, "Comp");
        absorb_unanswered(t);
        if (!t.exp_comp || t.comp_seen) fail($sformatf("%s: unexpected Comp", t.name()));
        else if (!t.acks_in())
          fail($sformatf("%s: Comp before every ack, waiting for%s", t.name(), t.waiting()));
        t.comp_seen = 1'b1;
        t.htags.push_back(rsp.htag);
        try_finish(t);
      end
      RSPO_GRANT: begin
        t = find_req(dst, rsp.txn, rsp.line);
        if (t == null) begin
          fail($sformatf(
               "Grant to core %0d txn %0d line %h, no such request", dst, rsp.txn, rsp.line));
          return;
        end
        start(t);
        learn_trk(t, cur_trk, "Grant");
        if (!t.exp_grant || t.grant_seen) begin
          fail($sformatf("%s: unexpected Grant", t.name()));
        end else begin
          if (rsp.state != t.exp_state)
            fail($sformatf(
                 "%s: Grant state expected %s, seen %s",
                 t.name(),
                 t.exp_state.name(),
                 rsp.state.name()
                 ));
          absorb_unanswered(t);
          if (!t.acks_in())
            fail($sformatf("%s: Grant before every ack, waiting for%s", t.name(), t.waiting()));
        end
        t.grant_seen = 1'b1;
        t.htags.push_back(rsp.htag);
        try_finish(t);
      end
      RSPO_EVICT_ACK, RSPO_WB_PULL, RSPO_WB_DONE: begin
        t = find_notice(dst, rsp.line);
        if (t == null) begin
          fail($sformatf("%s to core %0d line %h, no such notice", rsp.op.name(), dst, rsp.line));
          return;
        end
        gchk_notice_answered(dst, rsp.line);
        start_absorber(t, rsp.htag);
        classify_notice(t);
        start(t);
        if (!t.exp_ans || t.ans_seen) begin
          fail($sformatf("%s: unexpected %s", t.name(), rsp.op.name()));
        end else if (rsp.op != t.ans_op) begin
          fail($sformatf(
               "%s: expected %s, seen %s (entry before: %s)",
               t.name(),
               t.ans_op.name(),
               rsp.op.name(),
               t.prior == null ? "none" : t.prior.show()
               ));
        end
        t.ans_seen = 1'b1;
        t.exp_wb   = rsp.op == RSPO_WB_PULL;
        t.wb_htag  = rsp.htag;
        t.wb_slot  = rsp.slot;
        if (t.absorb_kind == ABS_FULL && t.exp_wb) begin
          t.absorber.pull_wait[dst] = 1'b1;
          if (t.absorber.bc_seen && (rsp.htag != t.absorber.bc_htag ||
                                     rsp.slot != t.absorber.snp_slot))
            fail($sformatf(
                 "%s: pulled into htag %0d slot %0d, the broadcast of %s has htag %0d slot %0d",
                 t.name(),
                 rsp.htag,
                 rsp.slot,
                 t.absorber.name(),
                 t.absorber.bc_htag,
                 t.absorber.snp_slot
                 ));
        end
        try_finish(t);
      end
      RSPO_ERROR: begin
        t = find_req(dst, rsp.txn, rsp.line);
        if (t != null && t.kind != TK_AMO && (dom_refused[dst] || dst == join_core)) begin
          if (t.started) fail($sformatf("%s: refused after it started", t.name()));
          must_refuse.delete(t.id);
          refused_seen++;
          drop_pend(t);
          return;
        end
        if (t == null || t.kind != TK_AMO) begin
          fail($sformatf(
               "Error response to core %0d txn %0d line %h, no AMO", dst, rsp.txn, rsp.line));
          return;
        end
        if (!t.amo_error) begin
          fail($sformatf("%s: a valid AMO answered RSPO_ERROR", t.name()));
          if (t.started) drop_act(t);
          else drop_pend(t);
          return;
        end
        start(t);
        t.ans_seen = 1'b1;
        try_finish(t);
      end
      default: fail($sformatf("unknown response op %0d", rsp.op));
    endcase
  endfunction

  function automatic void on_dato(dat_flit_t dat);
    cur_trk = int'(dat.htag[TrkW-1:0]);
    dato_out(dat);
    cur_trk = -1;
  endfunction

  function automatic void dato_out(dat_flit_t dat);
    ref_txn t;
    int beat;
    if (dat_credits <= 0) fail("data flit sent without a credit");
    else dat_credits--;
    if (dat.op == DAT_AMO_RESULT) begin
      on_amo_result(dat);
      return;
    end
    if (dat.op != DAT_READ) begin
      fail($sformatf("data out with op %s to core %0d", dat.op.name(), dat.dst));
      return;
    end
    t = find_read(int'(dat.dst), dat.txn);
    if (t == null) begin
      fail($sformatf("read data to core %0d txn %0d, no such request", dat.dst, dat.txn));
      return;
    end
    start(t);
    learn_trk(t, cur_trk, "read data");
    beat = int'(dat.beat);
    if (!t.exp_dat) begin
      fail($sformatf(
           "%s: unexpected read data (entry before: %s)",
           t.name(),
           t.prior == null ? "none" : t.prior.show()
           ));
      return;
    end
    if (t.dat_beats[beat]) fail($sformatf("%s: read data beat %0d twice", t.name(), beat));
    if (dat.state != t.exp_state)
      fail(
          $sformatf(
          "%s: read data state expected %s, seen %s", t.name(), t.exp_state.name(), dat.state.name()
          ));
    if (dat.comp_follows != t.exp_cf)
      fail($sformatf(
           "%s: read data comp_follows expected %0d, seen %0d", t.name(), t.exp_cf, dat.comp_follows
           ));
    if (!t.ar_seen) fail($sformatf("%s: read data before its memory read", t.name()));
    else if (dat.data !== t.exp_data[beat*BeatW+:BeatW])
      fail($sformatf(
           "%s: read data beat %0d expected %h, seen %h",
           t.name(),
           beat,
           t.exp_data[beat*BeatW+:64],
           dat.data[63:0]
           ));
    t.dat_beats[beat] = 1'b1;
    if (t.dat_beats == 2'b11) ref_reads_checked++;
    t.htags.push_back(dat.htag);
    try_finish(t);
  endfunction

  // A memory read belongs to the transaction of tracker ARID. It is bound at once to the active
  // transaction of its line, or to the one waiting operation that needs a read under the entry as
  // it is. Where several wait, it stays loose until an output with the owner's home tag settles
  // it.
  function automatic void on_ar(int id, logic [AxiAddrW-1:0] addr, logic [7:0] len,
                                logic [2:0] size, logic [1:0] burst);
    ref_txn t;
    ref_txn cand;
    int cands;
    int saved;
    bit had_loose;
    chk_line_t line;
    chk_data_t latest_line;
    read_t rd;
    loose_read_t r;
    line = addr[AxiAddrW-1:LineOffW];
    if (addr[LineOffW-1:0] != 0 || len != 8'd1 || size != 3'd5 || burst != 2'd1)
      fail($sformatf(
           "line %h: AR burst addr %h len %0d size %0d burst %0d", line, addr, len, size, burst));
    if ((write_busy.exists(line) && write_busy[line] > 0))
      fail($sformatf("line %h: memory read while a write awaits BRESP", line));
    check_visible_owed(line);
    t = active_on(line);
    foreach (write_due[i])
    if (write_due[i].line == line && (t == null || write_due[i].txn != t))
      fail($sformatf("line %h: memory read ahead of a captured write", line));
    latest_line = latest_value(line);
    rd.line  = line;
    rd.data  = mem_value(line);
    rd.beats = 0;
    if (reads.exists(id)) fail($sformatf("ARID %0d reused before its read data", id));
    reads[id] = rd;

    if (t != null) begin
      if ((!t.exp_ar && !t.ar_optional) || t.ar_seen) begin
        fail($sformatf("%s: unexpected memory read", t.name()));
        return;
      end
      if (t.ar_optional && t.data_core >= 0)
        fail($sformatf("%s: memory read although core %0d sent its data", t.name(), t.data_core));
      if (t.ar_optional && !t.mem_defer && (t.home_left != 0 || (t.ack_wait & t.home_sent) != 0))
        fail($sformatf("%s: memory read before the owner's snoop ack", t.name()));
      if (t.mem_defer) absorb_unanswered(t);
      if (t.mem_defer && !t.defer_done())
        fail($sformatf("%s: deferred memory read issued while waiting for%s", t.name(), t.waiting()));
      learn_trk(t, id, "memory read");
      ref_reads_bound++;
      t.ar_seen  = 1'b1;
      t.exp_data = rd.data;
      if (t.prior == null || t.prior.mode == MODE_UNKNOWN || !t.prior.has_owner || t.ar_optional)
        if (t.exp_data !== latest_line)
          fail($sformatf("%s: memory holds %h, latest store is %h", t.name(), t.exp_data[63:0],
                         latest_line[63:0]));
      try_finish(t);
      return;
    end

    // every candidate needs a read under an entry without an owner, so memory must be current
    if (rd.data !== latest_line)
      fail($sformatf("line %h: memory holds %h, latest store is %h", line, rd.data[63:0],
                     latest_line[63:0]));
    cand  = null;
    cands = 0;
    foreach (pend[i]) begin
      if (pend[i].line != line || !(pend[i].kind inside {TK_RS, TK_RU, TK_AMO, TK_IOR})) continue;
      if (pend[i].kind == TK_AMO && pend[i].amo_error) continue;
      if (must_refuse.exists(pend[i].id)) continue;
      predict(pend[i]);
      if (!pend[i].exp_ar || pend[i].mem_defer) continue;
      cands++;
      if (cand == null) cand = pend[i];
    end
    if (cand == null) begin
      fail($sformatf("line %h: memory read of tracker %0d that no request needs", line, id));
      return;
    end
    had_loose = loose_on(line) >= 0;
    r.seq = loose_seq++;
    r.trk = id;
    r.line = line;
    r.data = rd.data;
    loose.push_back(r);
    if (cands == 1 && !had_loose) begin
      ref_reads_bound++;
      saved = give_seq;
      give_seq = r.seq;
      start(cand);
      give_seq = saved;
      try_finish(cand);
    end else begin
      ref_reads_loose++;
      note(line, $sformatf("memory read of tracker %0d open among %0d operations", id, cands));
    end
  endfunction

  function automatic void on_r(int id, logic [AxiDataW-1:0] data, logic last);
    if (!reads.exists(id)) begin
      fail($sformatf("read data for ARID %0d with no read", id));
      return;
    end
    if (data !== reads[id].data[reads[id].beats*BeatW+:BeatW])
      fail($sformatf(
           "line %h: memory returned %h, model image %h",
           reads[id].line,
           data[63:0],
           reads[id].data[reads[id].beats*BeatW+:64]
           ));
    reads[id].beats++;
    if (last != (reads[id].beats == 2)) fail($sformatf("ARID %0d: RLAST on the wrong beat", id));
    if (reads[id].beats >= 2) reads.delete(id);
  endfunction

  function automatic void pair_writes();
    addr_t aw;
    wburst_t burst;
    chk_data_t data;
    chk_data_t expected;
    int match;
    int first;
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      aw = aw_q.pop_front();
      burst = w_q.pop_front();

      // memory keeps the bytes whose strobes are low
      data = mem_value(aw.line);
      for (int k = 0; k < 2 * AxiStrbW; k++) if (burst.strb[k]) data[k*8+:8] = burst.data[k*8+:8];

      // captured lines first, then AMO and I/O writes, whose values are taken now
      match = -1;
      first = -1;
      foreach (write_due[i]) begin
        if (write_due[i].line != aw.line) continue;
        if (first < 0) first = i;
        if (match < 0 && write_due[i].txn == null && write_due[i].data === data) match = i;
      end
      if (match < 0) match = match_line_write(aw.line, data);
      if (match < 0) begin
        start_quiet_io_write(aw.line);
        match = match_line_write(aw.line, data);
        if (first < 0) foreach (write_due[i]) if (first < 0 && write_due[i].line == aw.line) first = i;
      end
      if (match >= 0) begin
        write_due.delete(match);
      end else if (first >= 0) begin
        expected = write_due[first].txn == null ? write_due[first].data : line_write_value(write_due[first].txn);
        fail($sformatf(
             "line %h: memory line after the write %h, expected %h (strobes %h)",
             aw.line,
             data,
             expected,
             burst.strb
             ));
        write_due.delete(first);
      end else begin
        fail($sformatf("line %h: memory write that no transaction produced", aw.line));
      end
      mem_img[aw.line] = data;
      ref_writes_checked++;
      b_q.push_back(aw);
    end
  endfunction

  function automatic void on_aw(int id, logic [AxiAddrW-1:0] addr, logic [7:0] len,
                                logic [2:0] size, logic [1:0] burst);
    addr_t aw;
    aw.id   = id;
    aw.line = addr[AxiAddrW-1:LineOffW];
    if (addr[LineOffW-1:0] != 0 || len != 8'd1 || size != 3'd5 || burst != 2'd1)
      fail($sformatf(
           "line %h: AW burst addr %h len %0d size %0d burst %0d", aw.line, addr, len, size, burst
           ));
    if (write_busy.exists(aw.line) && write_busy[aw.line] > 0)
      fail($sformatf("line %h: second memory write while one awaits BRESP", aw.line));
    write_busy[aw.line] = write_busy.exists(aw.line) ? write_busy[aw.line] + 1 : 1;
    aw_q.push_back(aw);
    pair_writes();
  endfunction

  function automatic void on_w(logic [AxiDataW-1:0] data, logic [AxiStrbW-1:0] strb, logic last);
    w_data.data[w_beat*BeatW+:BeatW] = data;
    w_data.strb[w_beat*AxiStrbW+:AxiStrbW] = strb;
    w_beat++;
    if (last != (w_beat == 2)) fail("WLAST on the wrong beat");
    if (w_beat >= 2) begin
      w_q.push_back(w_data);
      w_beat = 0;
      pair_writes();
    end
  endfunction

  function automatic void on_b(int id);
    foreach (b_q[i]) begin
      if (b_q[i].id == id) begin
        write_busy[b_q[i].line]--;
        b_q.delete(i);
        return;
      end
    end
    fail($sformatf("BRESP for AWID %0d with no write", id));
  endfunction

  // home inputs
  function automatic void on_req(req_flit_t req);
    ref_txn t;
    ref_txn other;
    t = new();
    t.id = next_id++;
    t.core = int'(req.src);
    t.txn = req.txn;
    t.line = req.addr[PaW-1:LineOffW];
    t.arrived = cycle;
    case (req.op)
      REQ_READ_SHARED: t.kind = TK_RS;
      REQ_READ_UNIQUE: t.kind = TK_RU;
      REQ_AMO: begin
        t.kind = TK_AMO;
        t.amo_op = req.amo_op;
        t.amo_size = req.amo_size;
        t.amo_offset = req.addr[LineOffW-1:0];
        t.amo_data = req.amo_data;
        t.amo_compare = req.amo_compare;
        t.amo_error = !amo_valid(req.amo_op, req.amo_size, req.addr[LineOffW-1:0]);
      end
      REQ_EVICT: t.kind = TK_EVICT;
      REQ_WRITEBACK: t.kind = TK_WB;
      default: begin
        fail($sformatf("request with unknown op %0d", req.op));
        return;
      end
    endcase
    if (is_core_req(t)) begin
      if (req.granted) begin
        if (grant_avail[t.core] == 0)
          fail($sformatf("core %0d resent a request without a CreditGrant", t.core));
        else grant_avail[t.core]--;
      end
      other = find_read(t.core, t.txn);
      if (other != null && !other.started)
        fail($sformatf("core %0d reused txn %0d of %s", t.core, t.txn, other.name()));
      if (dom_refused[t.core] && t.kind != TK_AMO) must_refuse[t.id] = 1'b1;
    end else begin
      other = find_notice(t.core, t.line);
      if (other != null)
        fail($sformatf("core %0d sent a second notice for line %h", t.core, t.line));
      foreach (act[i]) begin
        if (act[i].line == t.line && act[i].notice_wait[t.core]) begin
          act[i].notice_wait[t.core] = 1'b0;
          t.absorbed = 1'b1;
          t.absorb_kind = ABS_AWAITED;
          t.absorber = act[i];
          try_finish(act[i]);
          break;
        end
      end
    end
    pend.push_back(t);
  endfunction

  function automatic bit has_htag(ref_txn t, logic [HtagW-1:0] htag);
    foreach (t.htags[i]) if (t.htags[i] == htag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void on_rspi(rspi_flit_t rsp);
    ref_txn t;
    ref_txn notice;
    int src;
    bit full;
    src = int'(rsp.src);
    case (rsp.op)
      RSPI_SNP_ACK: begin
        t = null;
        foreach (act[i]) begin
          if (act[i].ack_wait[src] && act[i].snp_htag[src] == rsp.htag) begin
            t = act[i];
            break;
          end
        end
        if (t == null) begin
          foreach (act[i]) begin
            if (act[i].bc_form == BC_COUNTED && act[i].bc_seen && act[i].bc_htag == rsp.htag &&
                act[i].bc_dest[src] && !act[i].bc_acked[src]) begin
              t = act[i];
              break;
            end
          end
          if (t != null) begin
            counted_ack(t, rsp);
            return;
          end
        end
        if (t == null) begin
          fail($sformatf("snoop ack from core %0d htag %h matches no snoop", src, rsp.htag));
          return;
        end
        t.ack_wait[src] = 1'b0;
        full = t.bc_form == BC_FULL && t.bc_seen && t.bc_dest[src] && t.bc_htag == rsp.htag;
        note(t.line, $sformatf("ack from core %0d htag %h evict_pending %0d data %0d to %s", src,
                               rsp.htag, rsp.evict_pending, rsp.data_follows, t.name()));

        // a snoop that removed the core waits for its notice and answers it
        if (rsp.evict_pending && full) begin
          fail($sformatf("%s: core %0d acks the full-ack broadcast with a notice pending",
                         t.name(), src));
        end else if (rsp.evict_pending &&
                     !(t.exp_fwd && src == t.fwd_core && t.fwd_op == SNP_FWD_SHARED) &&
                     !(t.home_copy && t.home_sent[src])) begin
          notice = find_notice(src, t.line);
          note(t.line, $sformatf("notice of core %0d: %s, answered before the ack %0d", src,
                                 notice == null ? "none" : notice.name(), t.await_done[src]));
          if (t.await_done[src]) begin
            t.await_done[src] = 1'b0;
          end else if (notice == null || notice.started) begin
            t.notice_wait[src] = 1'b1;
          end else begin
            notice.absorbed = 1'b1;
            notice.absorb_kind = ABS_AWAITED;
            notice.absorber = t;
            note(t.line, $sformatf("%s awaited by %s", notice.name(), t.name()));
          end
        end
        if (rsp.data_follows) begin
          if (!t.home_sent[src] && !full) begin
            fail($sformatf(
                 "%s: core %0d sends data to the home for a snoop that wants none", t.name(), src));
          end else begin
            if (t.data_core >= 0 && t.data_core != src)
              fail($sformatf("%s: cores %0d and %0d both send dirty data", t.name(), t.data_core,
                             src));
            t.data_core = src;
            if (t.snp_beats != 2'b11) t.data_wait[src] = 1'b1;
          end
        end
        try_finish(t);
      end
      RSPI_BCAST_DONE: begin
        t = null;
        foreach (act[i]) begin
          if (act[i].bc_seen && !act[i].bdone_seen && act[i].bc_slot == rsp.bslot) begin
            t = act[i];
            break;
          end
        end
        if (t == null) begin
          fail($sformatf("delivery report for broadcast slot %0d matches no broadcast", rsp.bslot));
          return;
        end
        t.bdone_seen = 1'b1;
        try_finish(t);
      end
      RSPI_COMP_ACK: begin
        t = null;
        foreach (act[i]) begin
          if (act[i].core == src && act[i].exp_compack && !act[i].compack_seen && has_htag(
                  act[i], rsp.htag
              )) begin
            t = act[i];
            break;
          end
        end
        if (t == null) begin
          fail($sformatf("CompAck from core %0d htag %h matches no transaction", src, rsp.htag));
          return;
        end
        t.compack_seen = 1'b1;
        try_finish(t);
      end
      default: fail($sformatf("response op %0d from core %0d", rsp.op, src));
    endcase
  endfunction

  // an ack of a counted broadcast, from a sharer that held the line
  function automatic void counted_ack(ref_txn t, rspi_flit_t rsp);
    int src;
    src = int'(rsp.src);
    t.bc_acked[src] = 1'b1;
    if (!rsp.held || rsp.evict_pending || rsp.data_follows)
      fail($sformatf(
           "%s: counted broadcast ack from core %0d with held %0d evict_pending %0d data %0d",
           t.name(),
           src,
           rsp.held,
           rsp.evict_pending,
           rsp.data_follows
           ));
    if (t.counted_left == 0)
      fail($sformatf("%s: core %0d acks beyond the %0d counted sharers", t.name(), src,
                     t.prior == null ? 0 : t.prior.count));
    else t.counted_left--;
    try_finish(t);
  endfunction

  function automatic void on_dati(dat_flit_t dat);
    ref_txn t;
    int src;
    int beat;
    write_t wr;
    src = int'(dat.src);
    beat = int'(dat.beat);
    t = null;
    foreach (act[i]) begin
      if (dat.op == DAT_WRITEBACK && act[i].kind == TK_WB && act[i].core == src &&
          act[i].exp_wb && act[i].wb_htag == dat.htag) begin
        t = act[i];
        break;
      end
      if (dat.op == DAT_SNOOP && act[i].home_sent[src] && act[i].snp_htag[src] == dat.htag) begin
        t = act[i];
        break;
      end
      if (dat.op == DAT_SNOOP && act[i].bc_form == BC_FULL && act[i].bc_seen &&
          act[i].bc_dest[src] && act[i].bc_htag == dat.htag) begin
        t = act[i];
        break;
      end
    end
    if (t == null) begin
      fail($sformatf("%s from core %0d htag %h matches no transaction", dat.op.name(), src, dat.htag
           ));
      return;
    end
    wr.line = t.line;
    if (dat.op == DAT_WRITEBACK) begin
      if (dat.slot != t.wb_slot)
        fail($sformatf("%s: write-back slot expected %0d, seen %0d", t.name(), t.wb_slot, dat.slot
             ));
      if (t.wb_beats[beat]) fail($sformatf("%s: write-back beat %0d twice", t.name(), beat));
      t.wb_beats[beat] = 1'b1;
      t.wb_data[beat*BeatW+:BeatW] = dat.data;
      if (t.wb_beats == 2'b11) begin
        wr.data = t.wb_data;

        // a write-back pulled into the slot of an AMO or an I/O write is the dirty data that
        // operation recalls, and the slot is written once, by that operation
        if (t.absorb_kind == ABS_FULL && t.absorber.kind inside {TK_AMO, TK_IOW}) begin
          if (t.absorber.data_core >= 0 && t.absorber.data_core != src)
            fail($sformatf("%s: cores %0d and %0d both send dirty data", t.absorber.name(),
                           t.absorber.data_core, src));
          t.absorber.data_core = src;
        end else begin
          write_due.push_back(wr);
        end
        if (t.absorb_kind == ABS_FULL) begin
          t.absorber.pull_wait[src] = 1'b0;
          try_finish(t.absorber);
        end
      end
    end else begin
      if (dat.slot != t.snp_slot)
        fail($sformatf("%s: snoop data slot expected %0d, seen %0d", t.name(), t.snp_slot, dat.slot
             ));
      if (t.snp_beats[beat]) fail($sformatf("%s: snoop data beat %0d twice", t.name(), beat));
      if (t.data_core >= 0 && t.data_core != src)
        fail($sformatf("%s: cores %0d and %0d both send dirty data", t.name(), t.data_core, src));
      t.data_core = src;
      t.snp_beats[beat] = 1'b1;
      t.snp_data[beat*BeatW+:BeatW] = dat.data;
      if (t.snp_beats == 2'b11) begin
        wr.data = t.snp_data;
        if (capture_written(t)) write_due.push_back(wr);
        t.data_wait[src] = 1'b0;
      end
    end
    try_finish(t);
  endfunction

  // atomics and the i/o slave port

  function automatic bit capture_written(ref_txn t);
    return !(t.kind == TK_AMO || t.kind == TK_IOW || (t.kind == TK_IOR && t.home_copy));
  endfunction

  // an AMO or I/O write owes one memory write of its line
  function automatic void start_line_write(ref_txn t);
    write_t wr;
    if (!(t.kind == TK_IOW || (t.kind == TK_AMO && !t.amo_error))) return;
    if (t.kind == TK_IOW && !t.io_data_in)
      fail($sformatf("%s: started before its write data was in", t.name()));
    wr.line = t.line;
    wr.data = '0;
    wr.txn  = t;
    write_due.push_back(wr);
  endfunction

  function automatic void amo_compute(ref_txn t);
    if (t.amo_done) return;
    t.amo_old = gchk_amo(t.line, t.amo_offset, t.amo_size, t.amo_op, t.amo_data, t.amo_compare,
                         t.amo_line);
    t.amo_done = 1'b1;
  endfunction

  // the line an AMO or I/O write leaves in memory, from the latest value before it
  function automatic chk_data_t line_write_value(ref_txn t);
    chk_data_t data;
    if (t.kind == TK_AMO) begin
      if (!t.amo_done) return latest_value(t.line);
      return t.amo_line;
    end
    data = latest_value(t.line);
    for (int k = 0; k < 64; k++) if (t.io_mask[k]) data[k*8+:8] = t.io_bytes[k*8+:8];
    return data;
  endfunction

  function automatic int match_line_write(chk_line_t line, chk_data_t data);
    ref_txn t;
    foreach (write_due[i]) begin
      t = write_due[i].txn;
      if (write_due[i].line != line || t == null) continue;
      absorb_unanswered(t);
      if (t.kind == TK_AMO) begin
        if (!t.data_ready() || !t.acks_in()) continue;
        amo_compute(t);
        if (t.amo_line === data) return i;
      end else if (t.acks_in() && t.data_wait == 0 && line_write_value(t) === data) begin
        check_write_order(t);
        void'(gchk_io_write(line, t.io_mask, t.io_bytes));
        try_finish(t);
        return i;
      end
    end
    return -1;
  endfunction

  // the memory write of an AMO or I/O write that has not been taken yet
  function automatic bit write_owed(ref_txn t);
    if (!t.started) return 1'b1;
    foreach (write_due[i]) if (write_due[i].txn == t) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void owe_visible(ref_txn t);
    foreach (visible_owed[i]) if (visible_owed[i] == t) return;
    visible_owed.push_back(t);
  endfunction

  // A line operation answered on B, or followed to memory by a later operation of its ID, is
  // visible, so no read of its line may reach memory until memory has taken its write. A write
  // that holds its line lock meets this anyway, but one that the bridge had not passed to a
  // tracker would not.
  function automatic void check_visible_owed(chk_line_t line);
    for (int i = visible_owed.size() - 1; i >= 0; i--) begin
      if (!write_owed(visible_owed[i])) begin
        visible_owed.delete(i);
        continue;
      end
      if (visible_owed[i].line == line)
        fail($sformatf("line %h: memory read while %s, visible by its B response or ID order, owes its write",
                       line, visible_owed[i].name()));
    end
  endfunction

  // a line operation reaches memory only once it is visible, and it is visible only after
  // every earlier line operation of its burst and of earlier bursts of its ID, each of which
  // must therefore have invalidated every copy
  function automatic void check_write_order(ref_txn t);
    int id;
    ref_txn e;
    id = -1;
    foreach (io_wr[r]) if (io_wr[r].burst_no == t.io_burst) id = int'(io_wr[r].id);
    if (id < 0) return;
    foreach (io_wr[r]) begin
      if (int'(io_wr[r].id) != id || io_wr[r].burst_no > t.io_burst || !io_wr[r].supported)
        continue;
      for (int k = 0; k < io_wr[r].op_count; k++) begin
        e = io_wr[r].ops[k];
        if (e == t || (io_wr[r].burst_no == t.io_burst && k > t.io_op)) continue;
        if (!e.io_data_in) begin
          fail($sformatf("%s: written to memory before the data of %s, earlier in its ID's order",
                         t.name(), e.name()));
          continue;
        end
        if (e.line == t.line && write_owed(e)) begin
          fail($sformatf("%s: written to memory ahead of %s, earlier in its ID's order on the same line",
                         t.name(), e.name()));
          continue;
        end
        if (!e.started) predict(e);
        if (e.started ? !e.acks_in() :
            (e.inv_left != 0 || e.home_left != 0 || e.bc_form != BC_NONE))
          fail($sformatf("%s: written to memory while %s, earlier in its ID's order, waits for%s",
                         t.name(), e.name(), e.started ? e.waiting() : " its snoops"));
        if (write_owed(e)) owe_visible(e);
      end
    end
  endfunction

  // an I/O write to a line that no core holds has no output before its memory write
  function automatic void start_quiet_io_write(chk_line_t line);
    foreach (pend[i]) begin
      if (pend[i].line != line || pend[i].kind != TK_IOW || !pend[i].io_data_in) continue;
      predict(pend[i]);
      if (pend[i].inv_left != 0 || pend[i].home_left != 0 || pend[i].bc_form != BC_NONE) continue;
      start(pend[i]);
      return;
    end
  endfunction

  function automatic void on_amo_result(dat_flit_t dat);
    ref_txn t;
    t = null;
    foreach (act[i])
    if (t == null && act[i].kind == TK_AMO && act[i].core == int'(dat.dst) &&
          act[i].txn == dat.txn && !act[i].res_seen)
      t = act[i];
    foreach (pend[i])
    if (t == null && pend[i].kind == TK_AMO && pend[i].core == int'(dat.dst) &&
          pend[i].txn == dat.txn)
      t = pend[i];
    if (t == null) begin
      fail($sformatf("AMO result to core %0d txn %0d, no such AMO", dat.dst, dat.txn));
      return;
    end
    start(t);
    learn_trk(t, cur_trk, "AMO result");
    if (!t.exp_res || t.res_seen) begin
      fail($sformatf("%s: unexpected AMO result", t.name()));
      return;
    end
    absorb_unanswered(t);
    if (!t.acks_in())
      fail($sformatf("%s: AMO result before every ack, waiting for%s", t.name(), t.waiting()));
    if (!t.data_ready() || (t.exp_ar && !t.ar_seen))
      fail($sformatf("%s: AMO result before the line's data, waiting for%s", t.name(), t.waiting()));
    amo_compute(t);
    if (dat.data[BeatW-1:AmoDataW] != 0 || dat.state != GRANT_S || dat.slot != 0 ||
        dat.comp_follows || dat.beat)
      fail($sformatf("%s: AMO result with upper data, state, slot, comp_follows or beat set",
                     t.name()));
    if (dat.data[AmoDataW-1:0] !== t.amo_old)
      fail($sformatf("%s: AMO result %h, expected %h", t.name(), dat.data[AmoDataW-1:0],
                     t.amo_old));
    t.res_seen = 1'b1;
    t.htags.push_back(dat.htag);
    try_finish(t);
  endfunction

  function automatic io_rec_t io_rec(int id, logic [AxiAddrW-1:0] addr, logic [7:0] len,
                                     logic [2:0] size, logic [1:0] burst, txn_kind_e kind);
    io_rec_t r;
    logic [AxiAddrW-1:0] last;
    ref_txn t;
    r.id = IoIdW'(id);
    r.addr = addr;
    r.len = int'(len);
    r.size = int'(size);
    r.burst = burst;
    r.beats = 0;
    r.op_count = 0;
    r.burst_no = io_bursts++;
    r.supported = io_supported(addr, len, size, burst);
    r.first_line = addr[AxiAddrW-1:LineOffW];
    if (!r.supported) return r;
    last = addr + AxiAddrW'(32 * r.len);
    r.op_count = int'(last[AxiAddrW-1:LineOffW] - r.first_line) + 1;
    for (int i = 0; i < r.op_count; i++) begin
      t = new();
      t.id = next_id++;
      t.kind = kind;
      t.core = -1;
      t.txn = '0;
      t.line = r.first_line + chk_line_t'(i);
      t.arrived = cycle;
      t.io_mask = '0;
      t.io_bytes = '0;
      t.io_beats_left = 0;
      t.io_burst = r.burst_no;
      t.io_op = i;
      for (int k = 0; k <= r.len; k++)
        if ((addr + AxiAddrW'(32 * k)) >> LineOffW == {6'd0, t.line}) t.io_beats_left++;
      r.ops[i] = t;
      pend.push_back(t);
    end
    return r;
  endfunction

  function automatic void on_io_aw(int id, logic [AxiAddrW-1:0] addr, logic [7:0] len,
                                   logic [2:0] size, logic [1:0] burst);
    io_wr.push_back(io_rec(id, addr, len, size, burst, TK_IOW));
    io_fill();
  endfunction

  function automatic void on_io_w(logic [AxiDataW-1:0] data, logic [AxiStrbW-1:0] strb,
                                  logic last);
    io_wbeats.push_back('{data: data, strb: strb, last: last});
    io_fill();
  endfunction

  // write beats in address order, merged into the line operation of their line
  function automatic void io_fill();
    io_wbeat_t w;
    logic [AxiAddrW-1:0] a;
    ref_txn t;
    for (int r = 0; r < io_wr.size() && io_wbeats.size() > 0; r++) begin
      while (io_wr[r].beats <= io_wr[r].len && io_wbeats.size() > 0) begin
        w = io_wbeats.pop_front();
        if (w.last != (io_wr[r].beats == io_wr[r].len))
          fail($sformatf("I/O write id %0d addr %h: WLAST %0d on beat %0d", io_wr[r].id,
                         io_wr[r].addr, w.last, io_wr[r].beats));
        if (io_wr[r].supported) begin
          a = io_wr[r].addr + AxiAddrW'(32 * io_wr[r].beats);
          t = io_wr[r].ops[int'(a[AxiAddrW-1:LineOffW] - io_wr[r].first_line)];
          for (int k = 0; k < int'(AxiStrbW); k++) begin
            if (!w.strb[k]) continue;
            t.io_bytes[(int'(a[5:0])+k)*8+:8] = w.data[k*8+:8];
            t.io_mask[int'(a[5:0])+k] = 1'b1;
          end
          t.io_beats_left--;
          if (t.io_beats_left == 0) t.io_data_in = 1'b1;
        end
        io_wr[r].beats++;
      end
    end
  endfunction

  function automatic void on_io_b(int id, logic [1:0] resp);
    ref_txn t;
    foreach (io_wr[i]) begin
      if (int'(io_wr[i].id) != id) continue;
      if (io_wr[i].beats <= io_wr[i].len)
        fail($sformatf("I/O write id %0d addr %h: BRESP before its last W beat", id, io_wr[i].addr));
      if (!io_wr[i].supported) begin
        if (resp != 2'b10)
          fail($sformatf("I/O write id %0d addr %h len %0d size %0d burst %0d: BRESP %0d, expected SLVERR",
                         id, io_wr[i].addr, io_wr[i].len, io_wr[i].size, io_wr[i].burst, resp));
      end else begin
        if (resp != 2'b00)
          fail($sformatf("I/O write id %0d addr %h: BRESP %0d, expected OKAY", id, io_wr[i].addr,
                         resp));
        for (int k = 0; k < io_wr[i].op_count; k++) begin
          t = io_wr[i].ops[k];
          if (t.started) absorb_unanswered(t);
          if (t.started && !t.acks_in())
            fail($sformatf("%s: BRESP while waiting for%s", t.name(), t.waiting()));
          if (!t.started && dir.exists(t.line))
            fail($sformatf("%s: BRESP before any snoop, entry %s", t.name(), dir[t.line].show()));
          if (write_owed(t)) owe_visible(t);
        end
      end
      io_wr.delete(i);
      return;
    end
    fail($sformatf("BRESP for I/O id %0d with no write open", id));
  endfunction

  function automatic void on_io_ar(int id, logic [AxiAddrW-1:0] addr, logic [7:0] len,
                                   logic [2:0] size, logic [1:0] burst);
    io_rd.push_back(io_rec(id, addr, len, size, burst, TK_IOR));
  endfunction

  // An I/O read not yet started shows no home tag, so its data at the port takes the first loose
  // read of its line. Every earlier owner of that line answered with its home tag before the
  // I/O read could take the line.
  function automatic void io_read_data(ref_txn t);
    int i;
    if (!t.started) begin
      i = loose_on(t.line);
      give_seq = i >= 0 ? loose[i].seq : -1;
      start(t);
      give_seq = -1;
      if (!t.exp_ar || !t.ar_seen)
        fail($sformatf("%s: read data before the home served the read, waiting for%s", t.name(),
                       t.waiting()));
    end
    try_finish(t);
  endfunction

  function automatic void on_io_r(int id, logic [1:0] resp, logic last);
    ref_txn t;
    foreach (io_rd[i]) begin
      if (int'(io_rd[i].id) != id) continue;
      if (resp != (io_rd[i].supported ? 2'b00 : 2'b10))
        fail($sformatf("I/O read id %0d addr %h len %0d size %0d burst %0d: RRESP %0d", id,
                       io_rd[i].addr, io_rd[i].len, io_rd[i].size, io_rd[i].burst, resp));
      if (io_rd[i].supported) begin
        t = io_rd[i].ops[int'((io_rd[i].addr + AxiAddrW'(32 * io_rd[i].beats)) >> LineOffW) -
                         int'(io_rd[i].first_line)];
        io_read_data(t);
      end
      if (last != (io_rd[i].beats == io_rd[i].len))
        fail($sformatf("I/O read id %0d addr %h: RLAST %0d on beat %0d", id, io_rd[i].addr, last,
                       io_rd[i].beats));
      io_rd[i].beats++;
      if (io_rd[i].beats > io_rd[i].len || last) io_rd.delete(i);
      return;
    end
    fail($sformatf("read data for I/O id %0d with no read open", id));
  endfunction

  // backdoor hooks for the testbench
  function automatic bit set_idle(int set);
    foreach (act[i]) if (set_of(act[i].line) == set) return 1'b0;
    foreach (pend[i]) if (set_of(pend[i].line) == set) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void backdoor_unknown(chk_line_t line);
    ref_entry e;
    if (!dir.exists(line)) begin
      e = new();
      dir[line] = e;
      set_count[set_of(line)] = count_of(set_of(line)) + 1;
    end
    dir[line].mode = MODE_UNKNOWN;
    dir[line].has_owner = 1'b0;
    dir[line].is_o = 1'b0;
    dir[line].count = 0;
    dir[line].ptr.delete();
  endfunction

  // the predicted entry, for test diagnostics
  function automatic string entry_show(chk_line_t line);
    return dir.exists(line) ? dir[line].show() : "none";
  endfunction

  function automatic int entry_count(chk_line_t line);
    if (!dir.exists(line)) return -1;
    return dir[line].mode == MODE_COUNTED ? dir[line].count : dir[line].ptr.size();
  endfunction

  // published state and hang check
  function automatic void publish();
    int unsigned owed;
    int unsigned victims;
    owed = 0;
    victims = 0;
    foreach (owed_grant[c]) owed += owed_grant[c];
    foreach (victims_owed[s]) victims += victims_owed[s];
    ref_open = pend.size() + act.size() + loose.size();
    ref_owed_grants = owed;
    ref_writes_due = write_due.size() + aw_q.size() + w_q.size();
    ref_victims_owed = victims;
    ref_open_desc.delete();
    if (pend.size() + act.size() <= 64) begin
      foreach (act[i]) ref_open_desc[act[i].id] = {act[i].name(), " waiting for", act[i].waiting()};
      foreach (pend[i]) ref_open_desc[pend[i].id] = {pend[i].name(), " not started"};
      foreach (loose[i])
        ref_open_desc[next_id+i] = $sformatf("memory read of tracker %0d, line %h, given to no operation",
                                             loose[i].trk, loose[i].line);
    end
  endfunction

  // A test may hold mesh messages for as long as it likes, so the limit pauses while a hold
  // rule is in force and restarts for every open transaction at the release.
  function automatic longint unsigned open_for(ref_txn t);
    return cycle - (t.arrived > held_until ? t.arrived : held_until);
  endfunction

  function automatic void check_slow();
    if (ref_mesh_held) begin
      held_until = cycle;
      return;
    end
    foreach (act[i]) begin
      if (!act[i].reported_slow && open_for(act[i]) > SlowLimit) begin
        act[i].reported_slow = 1'b1;
        fail($sformatf(
             "%s open for %0d cycles, waiting for%s", act[i].name(), SlowLimit, act[i].waiting()));
      end
    end
    foreach (pend[i]) begin
      if (!pend[i].reported_slow && open_for(pend[i]) > SlowLimit) begin
        pend[i].reported_slow = 1'b1;
        fail($sformatf("%s not started after %0d cycles", pend[i].name(), SlowLimit));
      end
    end
  endfunction

  function automatic void model_reset();
    dir.delete();
    set_count.delete();
    victims_owed.delete();
    victims_ahead.delete();
    closed_at.delete();
    loose.delete();
    cur_trk = -1;
    pend.delete();
    act.delete();
    owed_grant  = '{default: 0};
    grant_avail = '{default: 0};
    write_busy.delete();
    write_due.delete();
    aw_q.delete();
    b_q.delete();
    w_q.delete();
    w_beat = 0;
    reads.delete();
    visible_owed.delete();
    io_wr.delete();
    io_rd.delete();
    io_wbeats.delete();
    io_bursts = 0;
    snp_credits  = 0;
    rsp_credits  = 0;
    dat_credits  = 0;
    reset_cycles = 0;
    control_reset();
  endfunction

  // control registers, domain changes, walks and markers

  function automatic void control_reset();
    dom_mask = '1;
    dom_maybe = '0;
    dom_refused = '0;
    dom_gone = '0;
    leave_core = -1;
    join_core = -1;
    join_bcast_seen = 1'b0;
    sweep_on = 1'b0;
    retired = '0;
    quota[CLS_CORE] = int'(QuotaCoreDefault);
    quota[CLS_IO] = int'(QuotaIoDefault);
    quota[CLS_EVICT] = int'(QuotaEvictDefault);
    marker_count.delete();
    must_refuse.delete();
    domain_mask = '1;
  endfunction

  // ways a set can allocate; set_count includes the markers, so they are not taken off here
  function automatic int capacity(int set);
    return int'(DirWays) - $countones(retired);
  endfunction

  function automatic bit marked(chk_line_t line);
    return marker_count.exists(set_of(line)) && marker_count[set_of(line)] > 0;
  endfunction

  // a back-invalidation that no allocation asked for belongs to a sweep, or to a leave scan
  // when the entry names the leaving core
  function automatic bit walk_takes(chk_line_t line);
    if (sweep_on) return 1'b1;
    return leave_core >= 0 && dir.exists(line) && dir[line].lists(leave_core);
  endfunction

  // the first broadcast to a joining core waits until every older broadcast is delivered,
  // and every later one includes the core
  function automatic void bcast_domain(ref_txn t, snp_flit_t snp);
    if (join_core >= 0) begin
      if (snp.dest[join_core] && !join_bcast_seen) begin
        join_bcast_seen = 1'b1;
        foreach (act[i])
        if (act[i] != t && act[i].bc_seen && !act[i].bdone_seen)
          fail($sformatf("%s: first broadcast to joining core %0d while %s is undelivered",
                         t.name(), join_core, act[i].name()));
      end else if (!snp.dest[join_core] && join_bcast_seen && t.bc_owner != join_core) begin
        fail($sformatf("%s: broadcast leaves out joined core %0d", t.name(), join_core));
      end
    end
  endfunction

  function automatic void leave_done(int c);
    foreach (dir[line])
    if (dir[line].lists(c))
      fail($sformatf("leave of core %0d done, entry of line %h still names it (%s)", c, line,
                     dir[line].show()));
    foreach (act[i])
    if (act[i].bc_seen && !act[i].bdone_seen && act[i].bc_dest[c])
      fail($sformatf("leave of core %0d done while the broadcast of %s to it is undelivered", c,
                     act[i].name()));
    dom_mask[c] = 1'b0;
    dom_maybe[c] = 1'b0;
    dom_gone[c] = 1'b1;
    domain_mask = dom_mask;
    leave_core = -1;
  endfunction

  function automatic void join_done(int c);
    dom_mask[c] = 1'b1;
    dom_maybe[c] = 1'b0;
    dom_refused[c] = 1'b0;
    dom_gone[c] = 1'b0;
    domain_mask = dom_mask;
    join_core = -1;
    join_bcast_seen = 1'b0;
  endfunction

  function automatic bit known_offset(logic [ApbAddrW-1:0] addr);
    case (addr)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h030,
      12'h034, 12'h038, 12'h03C, 12'h040, 12'h044:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit read_only(logic [ApbAddrW-1:0] addr);
    case (addr)
      12'h004, 12'h008, 12'h00C, 12'h014, 12'h024, 12'h028: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // refusals that depend only on the access and on state the model knows
  function automatic bit must_refuse_access(bit write, logic [ApbAddrW-1:0] addr,
                                            logic [ApbDataW-1:0] data);
    int c;
    int q;
    if (addr[1:0] != 0 || !known_offset(addr)) return 1'b1;
    if (!write) return 1'b0;
    if (read_only(addr)) return 1'b1;
    case (addr)
      12'h000: begin
        c = int'(data[5:0]);
        if (data[7:6] == 2'd0 || data[7:6] == 2'd3) return 1'b1;
        if (leave_core >= 0 || join_core >= 0) return 1'b1;
        if (data[7:6] == 2'd1 && dom_mask[c]) return 1'b1;
        if (data[7:6] == 2'd2 && (!dom_mask[c] || $countones(dom_mask) == 1)) return 1'b1;
      end
      12'h010: begin
        if (data[15:0] == 16'hFFFF) return 1'b1;
        if (sweep_on && (data[15:0] & ~retired) != 0) return 1'b1;
      end
      12'h020: begin
        q = int'(data[7:0]);
        if (data[9:8] == 2'd3 || q > int'(NumTrk)) return 1'b1;
        if (data[9:8] == 2'd0 && q < int'(ReserveCore)) return 1'b1;
        if (data[9:8] == 2'd1 && q < int'(ReserveIo)) return 1'b1;
        if (data[9:8] == 2'd2 && q < int'(ReserveEvict)) return 1'b1;
      end
      12'h03C:
      if (data[31] && (data[6:0] >= 7'd80 ||
                       (data[15] && (data[14:8] >= 7'd80 || data[14:8] == data[6:0]))))
        return 1'b1;
      default: ;
    endcase
    return 1'b0;
  endfunction

  // one completed APB access
  function automatic void on_apb(bit write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata,
                                 logic [ApbDataW-1:0] rdata, bit error);
    bit refuse;
    int c;
    logic [ApbDataW-1:0] known;
    refuse = must_refuse_access(write, addr, wdata);
    if (refuse && !error) begin
      fail($sformatf("APB %s of %h (data %h) accepted, the register map refuses it",
                     write ? "write" : "read", addr, wdata));
      return;
    end
    if ((write || error) && rdata != 0)
      fail($sformatf("APB %s of %h returned PRDATA %h", write ? "write" : "read", addr, rdata));
    if (error) return;
    if (write) begin
      case (addr)
        12'h000: begin
          c = int'(wdata[5:0]);
          if (wdata[7:6] == 2'd2) begin
            leave_core = c;
            dom_maybe[c] = 1'b1;
            dom_refused[c] = 1'b1;
            owed_grant[c] = 0;
            grant_avail[c] = 0;
          end else begin
            // the mask bit can be set in any cycle from here to DONE, and a broadcast or a
            // served request may follow it at once, so the core counts as joining, not gone
            join_core = c;
            join_bcast_seen = 1'b0;
            dom_maybe[c] = 1'b1;
            dom_refused[c] = 1'b0;
            dom_gone[c] = 1'b0;
          end
          domain_mask = dom_mask | dom_maybe;
        end
        12'h010: begin
          if ((wdata[15:0] & ~retired) != 0) sweep_on = 1'b1;
          retired = wdata[15:0];
        end
        12'h020: quota[int'(wdata[9:8])] = int'(wdata[7:0]);
        default: ;
      endcase
      return;
    end
    case (addr)
      12'h004: begin
        if (rdata[1:0] == 2'b11) fail($sformatf("DOMAIN_STS reads %h, both DONE and BUSY", rdata));
        if (rdata[0] && leave_core >= 0) leave_done(leave_core);
        if (rdata[0] && join_core >= 0) join_done(join_core);
      end
      12'h008, 12'h00C: begin
        known = addr == 12'h008 ? ApbDataW'(dom_mask) : ApbDataW'(dom_mask >> 32);
        c = addr == 12'h008 ? 0 : 32;
        if ((rdata & ~ApbDataW'(dom_maybe >> c)) != (known & ~ApbDataW'(dom_maybe >> c)))
          fail($sformatf("DOMAIN_MASK at %h reads %h, expected %h", addr, rdata, known));
      end
      12'h010:
      if (rdata != ApbDataW'(retired))
        fail($sformatf("WAY_RETIRE reads %h, expected %h", rdata, retired));
      12'h014: begin
        if (rdata[1:0] == 2'b11) fail($sformatf("WAY_STS reads %h, both SWEPT and BUSY", rdata));
        if (rdata[0]) sweep_on = 1'b0;
      end
      12'h020:
      if (rdata != 0) fail($sformatf("TRK_QUOTA reads %h, expected zero", rdata));
      12'h024: begin
        known = ApbDataW'({8'(quota[CLS_EVICT]), 8'(quota[CLS_IO]), 8'(quota[CLS_CORE])});
        if (rdata != known)
          fail($sformatf("TRK_QUOTA_STS reads %h, expected %h", rdata, known));
      end
      12'h028:
      if (rdata[31:24] != 0 || int'(rdata[7:0]) + int'(rdata[15:8]) + int'(rdata[23:16]) >
          int'(NumTrk))
        fail($sformatf("TRK_USAGE reads %h", rdata));
      default: ;
    endcase
  endfunction

  // hooks for tests that injected a directory error through ECC_INJECT
  function automatic void ecc_marker(chk_line_t line);
    int set;
    set = set_of(line);
    if (dir.exists(line)) dir.delete(line);
    else set_count[set] = count_of(set) + 1;
    marker_count[set] = marker_count.exists(set) ? marker_count[set] + 1 : 1;
  endfunction

  function automatic void ecc_marker_clear(int set);
    if (!marker_count.exists(set)) return;
    set_count[set] = count_of(set) - marker_count[set];
    marker_count.delete(set);
  endfunction

  // dirty lines die with a reset, so the latest value falls back to memory
  function automatic void reset_latest();
    gchk_history_reset();
    latest.delete();
    foreach (mem_img[line]) latest[line] = mem_img[line];
  endfunction

  endclass

  // functions are methods of a class, so that Verilator compiles each once instead of
  // expanding all of them into the one process below
  ref_state model;
  bit trace;

  initial begin
    model = new;
    ref_present = 1'b1;
    trace = $test$plusargs("trace");
    model.log_line_on = $value$plusargs("ref_line=%h", model.log_line);
    model.log_set_on = $value$plusargs("ref_set=%d", model.log_set);
  end

  // memory and i/o port trace, with +trace beside the mesh model's flit trace
  always @(negedge clk)
    if (trace && rst_n) begin
      if (hn_mem_arvalid && mem_hn_arready)
        $display("[%0d] mem  AR id %0d line %h", lhn_tb_pkg::cyc, hn_mem_arid,
                 hn_mem_araddr[AxiAddrW-1:LineOffW]);
      if (mem_hn_rvalid && hn_mem_rready && mem_hn_rlast)
        $display("[%0d] mem  R  id %0d last", lhn_tb_pkg::cyc, mem_hn_rid);
      if (hn_mem_awvalid && mem_hn_awready)
        $display("[%0d] mem  AW id %0d line %h", lhn_tb_pkg::cyc, hn_mem_awid,
                 hn_mem_awaddr[AxiAddrW-1:LineOffW]);
      if (mem_hn_bvalid && hn_mem_bready)
        $display("[%0d] mem  B  id %0d", lhn_tb_pkg::cyc, mem_hn_bid);
      if (io_hn_awvalid && hn_io_awready)
        $display("[%0d] io   AW id %0d addr %h len %0d", lhn_tb_pkg::cyc, io_hn_awid, io_hn_awaddr,
                 io_hn_awlen);
      if (io_hn_arvalid && hn_io_arready)
        $display("[%0d] io   AR id %0d addr %h len %0d", lhn_tb_pkg::cyc, io_hn_arid, io_hn_araddr,
                 io_hn_arlen);
      if (hn_io_rvalid && io_hn_rready)
        $display("[%0d] io   R  id %0d resp %0d last %0d", lhn_tb_pkg::cyc, hn_io_rid, hn_io_rresp,
                 hn_io_rlast);
      if (hn_io_bvalid && io_hn_bready)
        $display("[%0d] io   B  id %0d resp %0d", lhn_tb_pkg::cyc, hn_io_bid, hn_io_bresp);
    end

  // sampled on the falling edge, where inputs and outputs of one transfer are both stable
  always @(negedge clk) begin
    if (!rst_n) begin
      if (model.been_out_of_reset) begin
        model.reset_latest();
        model.been_out_of_reset = 1'b0;
      end
      model.model_reset();
      if (hn_mesh_snp_valid || hn_mesh_rsp_valid || hn_mesh_dat_valid || hn_mem_awvalid ||
          hn_mem_wvalid || hn_mem_arvalid || hn_io_bvalid || hn_io_rvalid)
        model.fail("output valid during reset");
      if (hn_mesh_req_credit != 0 || hn_mesh_rsp_credit || hn_mesh_dat_credit)
        model.fail("credit returned during reset");
      if (hn_mem_bready || hn_mem_rready || hn_io_awready || hn_io_wready || hn_io_arready)
        model.fail("AXI ready during reset");
    end else begin
      model.been_out_of_reset = 1'b1;
      model.cycle++;
      model.reset_cycles++;
      if (model.reset_cycles <= longint'(InitCycles) &&
          (hn_mesh_req_credit != 0 || hn_mesh_rsp_credit || hn_mesh_dat_credit))
        model.fail($sformatf(
             "credit returned %0d cycles after reset, before directory clear", model.reset_cycles));

      // credits from the mesh
      if (mesh_hn_snp_credit) model.snp_credits++;
      if (mesh_hn_rsp_credit) model.rsp_credits++;
      if (mesh_hn_dat_credit) model.dat_credits++;

      // outputs, then inputs of the same cycle
      if (hn_mesh_snp_valid) model.on_snoop(hn_mesh_snp_flit);
      if (hn_mesh_rsp_valid) model.on_rspo(hn_mesh_rsp_flit, 1'b0);
      while (ref_inject_rspo.size() > 0) model.on_rspo(ref_inject_rspo.pop_front(), 1'b1);
      if (hn_mesh_dat_valid) model.on_dato(hn_mesh_dat_flit);
      if (hn_mem_arvalid && mem_hn_arready)
        model.on_ar(int'(hn_mem_arid), hn_mem_araddr, hn_mem_arlen, hn_mem_arsize, hn_mem_arburst);
      if (hn_mem_awvalid && mem_hn_awready)
        model.on_aw(int'(hn_mem_awid), hn_mem_awaddr, hn_mem_awlen, hn_mem_awsize, hn_mem_awburst);
      if (hn_mem_wvalid && mem_hn_wready) model.on_w(hn_mem_wdata, hn_mem_wstrb, hn_mem_wlast);
      if (mem_hn_bvalid && hn_mem_bready) model.on_b(int'(mem_hn_bid));
      if (mem_hn_rvalid && hn_mem_rready) model.on_r(int'(mem_hn_rid), mem_hn_rdata, mem_hn_rlast);
      if (hn_io_bvalid && io_hn_bready) model.on_io_b(int'(hn_io_bid), hn_io_bresp);
      if (hn_io_rvalid && io_hn_rready) model.on_io_r(int'(hn_io_rid), hn_io_rresp, hn_io_rlast);
      if (mesh_hn_req_valid) model.on_req(mesh_hn_req_flit);
      if (io_hn_awvalid && hn_io_awready)
        model.on_io_aw(int'(io_hn_awid), io_hn_awaddr, io_hn_awlen, io_hn_awsize, io_hn_awburst);
      if (io_hn_wvalid && hn_io_wready) model.on_io_w(io_hn_wdata, io_hn_wstrb, io_hn_wlast);
      if (io_hn_arvalid && hn_io_arready)
        model.on_io_ar(int'(io_hn_arid), io_hn_araddr, io_hn_arlen, io_hn_arsize, io_hn_arburst);
      if (mesh_hn_rsp_valid) model.on_rspi(mesh_hn_rsp_flit);
      if (mesh_hn_dat_valid) model.on_dati(mesh_hn_dat_flit);

      // blocks not built in this release
      if (apb_hn_psel && apb_hn_penable && hn_apb_pready)
        model.on_apb(apb_hn_pwrite, apb_hn_paddr, apb_hn_pwdata, hn_apb_prdata, hn_apb_pslverr);

      if ((model.cycle & 255) == 0) model.check_slow();
      model.publish();
    end
  end

endmodule
