// sampled state is kept in clocked processes, so blocking assignments are intended
/* verilator lint_off BLKSEQ */
// cover points on the ports of the slice and the checkers' view of the caches, bound into
// lhn_top of the top-level testbench
module lhn_cov_port
  import lhn_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      mesh_hn_req_valid,
    input req_flit_t                 mesh_hn_req_flit,
    input logic                      hn_mesh_snp_valid,
    input snp_flit_t                 hn_mesh_snp_flit,
    input logic                      mesh_hn_rsp_valid,
    input rspi_flit_t                mesh_hn_rsp_flit,
    input logic                      hn_mesh_rsp_valid,
    input rspo_flit_t                hn_mesh_rsp_flit,
    input logic                      io_hn_awvalid,
    input logic       [   IoIdW-1:0] io_hn_awid,
    input logic       [AxiAddrW-1:0] io_hn_awaddr,
    input logic       [         7:0] io_hn_awlen,
    input logic       [         2:0] io_hn_awsize,
    input logic       [         1:0] io_hn_awburst,
    input logic                      hn_io_awready,
    input logic                      hn_io_bvalid,
    input logic       [   IoIdW-1:0] hn_io_bid,
    input logic                      io_hn_bready,
    input logic                      io_hn_arvalid,
    input logic       [AxiAddrW-1:0] io_hn_araddr,
    input logic       [         7:0] io_hn_arlen,
    input logic       [         2:0] io_hn_arsize,
    input logic       [         1:0] io_hn_arburst,
    input logic                      hn_io_arready,
    input logic                      apb_hn_psel,
    input logic                      apb_hn_penable,
    input logic                      apb_hn_pwrite,
    input logic       [ApbAddrW-1:0] apb_hn_paddr,
    input logic       [ApbDataW-1:0] apb_hn_pwdata,
    input logic                      hn_apb_pready
);
  import lhn_tb_chk_pkg::*;

  typedef enum int {
    HOLD_NONE,
    HOLD_S,
    HOLD_EM,
    HOLD_O
  } holder_e;

  typedef enum int {
    BURST_ONE_LINE,
    BURST_LINES,
    BURST_FIXED,
    BURST_WRAP,
    BURST_NARROW,
    BURST_UNALIGNED,
    BURST_LONG,
    BURST_4K
  } burst_kind_e;

  typedef enum int {
    RECONF_JOIN,
    RECONF_LEAVE,
    RECONF_RETIRE,
    RECONF_QUOTA_CORE,
    RECONF_QUOTA_IO,
    RECONF_QUOTA_EVICT
  } reconf_e;

  typedef enum int {
    CROSS_NOTICE_FIRST,
    CROSS_BEFORE_ACKS,
    CROSS_DURING_ACKS,
    CROSS_AFTER_ACKS
  } cross_e;

  typedef enum int {
    LEAVE_OVER_BCAST,
    BCAST_DURING_LEAVE
  } leave_e;

  // one broadcast of a line, from its flit to the last notice that crossed it
  typedef struct {
    logic [HtagW-1:0]    htag;
    snp_op_e             op;
    logic [NumCores-1:0] crossing;
    int                  others;
    int                  acks;
  } bcast_rec_t;

  amo_op_e                    amo_op;
  amo_size_e                  amo_size;
  holder_e                    amo_hold;
  burst_kind_e                burst_kind;
  logic                       burst_write;
  logic                       same_id;
  int                         sharers;
  reconf_e                    reconf_op;
  logic                       busy;
  cross_e                     cross_kind;
  snp_op_e                    cross_form;
  leave_e                     leave_kind;

  bcast_rec_t                 bcasts      [logic      [  LaW-1:0]];
  logic        [NumCores-1:0] at_home     [logic      [  LaW-1:0]];
  logic        [     LaW-1:0] bcast_line  [logic      [HtagW-1:0]];
  int                         io_writes   [1<<IoIdW];

  covergroup cg_amo;
    cp_op: coverpoint amo_op {
      bins swap = {AMO_SWAP};
      bins add = {AMO_ADD};
      bins bit_xor = {AMO_XOR};
      bins bit_and = {AMO_AND};
      bins bit_or = {AMO_OR};
      bins min = {AMO_MIN};
      bins max = {AMO_MAX};
      bins minu = {AMO_MINU};
      bins maxu = {AMO_MAXU};
      bins cas = {AMO_CAS};
    }
    cp_size: coverpoint amo_size {bins word = {AMO_SIZE_W}; bins double = {AMO_SIZE_D};}
    op_x_size: cross cp_op, cp_size;
    cp_hold: coverpoint amo_hold {
      bins uncached = {HOLD_NONE};
      bins shared = {HOLD_S};
      bins exclusive = {HOLD_EM};
      bins owned = {HOLD_O};
    }
  endgroup

  covergroup cg_io_burst;
    cp_kind: coverpoint burst_kind {
      bins one_line = {BURST_ONE_LINE};
      bins lines = {BURST_LINES};
      bins fixed = {BURST_FIXED};
      bins wrap = {BURST_WRAP};
      bins narrow = {BURST_NARROW};
      bins unaligned = {BURST_UNALIGNED};
      bins too_long = {BURST_LONG};
      bins cross_4k = {BURST_4K};
    }
    cp_dir: coverpoint burst_write {bins read = {1'b0}; bins write = {1'b1};}
    kind_x_dir: cross cp_kind, cp_dir;
  endgroup

  // a write burst behind an unanswered one of its ID, against the sharers of its first line
  covergroup cg_io_same_id;
    cp_same_id: coverpoint same_id {bins first = {1'b0}; bins behind = {1'b1};}
    cp_sharers: coverpoint sharers {
      bins none = {0};
      bins pointers = {[1 : 4]};
      bins counted = {[5 : 39]};
      bins forty = {[40 : $]};
    }
    same_id_x_sharers: cross cp_same_id, cp_sharers;
  endgroup

  covergroup cg_reconf;
    cp_op: coverpoint reconf_op {
      bins core_join = {RECONF_JOIN};
      bins core_leave = {RECONF_LEAVE};
      bins retire = {RECONF_RETIRE};
      bins quota_core = {RECONF_QUOTA_CORE};
      bins quota_io = {RECONF_QUOTA_IO};
      bins quota_evict = {RECONF_QUOTA_EVICT};
    }
    cp_traffic: coverpoint busy {bins idle = {1'b0}; bins busy = {1'b1};}
    op_x_traffic: cross cp_op, cp_traffic;
  endgroup

  // a notice of a broadcast destination against the broadcast and its acks
  covergroup cg_notice_cross;
    cp_kind: coverpoint cross_kind {
      bins notice_first = {CROSS_NOTICE_FIRST};
      bins before_acks = {CROSS_BEFORE_ACKS};
      bins during_acks = {CROSS_DURING_ACKS};
      bins after_acks = {CROSS_AFTER_ACKS};
    }
    cp_form: coverpoint cross_form {
      bins counted = {SNP_BCAST_COUNTED}; bins full = {SNP_BCAST_FULL};
    }
    kind_x_form: cross cp_kind, cp_form;
  endgroup

  covergroup cg_leave;
    cp_kind: coverpoint leave_kind {
      bins leave_over_bcast = {LEAVE_OVER_BCAST}; bins bcast_during_leave = {BCAST_DURING_LEAVE};
    }
  endgroup

  cg_amo          amo_cg = new();
  cg_io_burst     io_burst_cg = new();
  cg_io_same_id   io_same_id_cg = new();
  cg_reconf       reconf_cg = new();
  cg_notice_cross notice_cross_cg = new();
  cg_leave        leave_cg = new();

  function automatic holder_e hold_of(logic [LaW-1:0] line);
    if (mask_of(hold_o, line) != 0) return HOLD_O;
    if ((mask_of(hold_e, line) | mask_of(hold_m, line)) != 0) return HOLD_EM;
    if (mask_of(hold_s, line) != 0) return HOLD_S;
    return HOLD_NONE;
  endfunction

  // the first rule of the I/O port that refuses a burst, in the order the specification lists
  function automatic burst_kind_e kind_of(logic [AxiAddrW-1:0] addr, logic [7:0] len,
                                          logic [2:0] size, logic [1:0] burst);
    logic [AxiAddrW-1:0] last;
    last = addr + ((AxiAddrW'(len) + 1) << 5) - 1;
    if (burst == 2'd0) return BURST_FIXED;
    if (burst != 2'd1) return BURST_WRAP;
    if (size != 3'd5) return BURST_NARROW;
    if (addr[4:0] != 0) return BURST_UNALIGNED;
    if (len > 8'd7) return BURST_LONG;
    if (last[AxiAddrW-1:12] != addr[AxiAddrW-1:12]) return BURST_4K;
    return (last[AxiAddrW-1:LineOffW] == addr[AxiAddrW-1:LineOffW]) ? BURST_ONE_LINE : BURST_LINES;
  endfunction

  // a broadcast to the core that the reference model has not seen acked or delivered
  function automatic logic bcast_to(int core);
    foreach (tb_top.u_ref.model.act[i])
    if (tb_top.u_ref.model.act[i].bc_seen && tb_top.u_ref.model.act[i].bc_dest[core] &&
        !tb_top.u_ref.model.act[i].bc_acked[core] && !tb_top.u_ref.model.act[i].bdone_seen)
      return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bcasts.delete();
      bcast_line.delete();
      at_home.delete();
      foreach (io_writes[id]) io_writes[id] = 0;
    end else begin
      // atomics and the caches that hold their line
      if (mesh_hn_req_valid && mesh_hn_req_flit.op == REQ_AMO) begin
        amo_op   = mesh_hn_req_flit.amo_op;
        amo_size = mesh_hn_req_flit.amo_size;
        amo_hold = hold_of(mesh_hn_req_flit.addr[PaW-1:LineOffW]);
        amo_cg.sample();
      end

      // notices reaching the home, and those that crossed a broadcast
      if (mesh_hn_req_valid &&
          (mesh_hn_req_flit.op == REQ_EVICT || mesh_hn_req_flit.op == REQ_WRITEBACK)) begin
        logic [LaW-1:0] line;
        line = mesh_hn_req_flit.addr[PaW-1:LineOffW];
        if (!at_home.exists(line)) at_home[line] = '0;
        at_home[line][mesh_hn_req_flit.src] = 1'b1;
        if (bcasts.exists(line) && bcasts[line].crossing[mesh_hn_req_flit.src]) begin
          cross_form = bcasts[line].op;
          cross_kind = (bcasts[line].acks == 0) ? CROSS_BEFORE_ACKS :
              (bcasts[line].acks < bcasts[line].others) ? CROSS_DURING_ACKS : CROSS_AFTER_ACKS;
          notice_cross_cg.sample();
          bcasts[line].crossing[mesh_hn_req_flit.src] = 1'b0;
        end
      end
      if (hn_mesh_rsp_valid && at_home.exists(
              hn_mesh_rsp_flit.line
          ) && (hn_mesh_rsp_flit.op inside {RSPO_EVICT_ACK, RSPO_WB_PULL, RSPO_WB_DONE}))
        at_home[hn_mesh_rsp_flit.line][hn_mesh_rsp_flit.dst] = 1'b0;

      // broadcasts, their acks and the notices in flight or waiting at the home
      if (hn_mesh_snp_valid && hn_mesh_snp_flit.form == DEST_BROADCAST) begin
        logic [LaW-1:0] line;
        logic [NumCores-1:0] waiting;
        bcast_rec_t rec;
        line = hn_mesh_snp_flit.line;
        waiting = at_home.exists(line) ? at_home[line] & hn_mesh_snp_flit.dest : '0;
        rec.htag = hn_mesh_snp_flit.htag;
        rec.op = hn_mesh_snp_flit.op;
        rec.crossing = mask_of(notices_open, line) & hn_mesh_snp_flit.dest & ~waiting;
        rec.others = (hn_mesh_snp_flit.op == SNP_BCAST_COUNTED) ?
            $countones(mask_of(hold_s, line) & hn_mesh_snp_flit.dest & ~rec.crossing) :
            $countones(hn_mesh_snp_flit.dest & domain_mask & ~rec.crossing & ~waiting);
        rec.acks = 0;
        bcasts[line] = rec;
        bcast_line[rec.htag] = line;
        if (waiting != 0) begin
          cross_form = hn_mesh_snp_flit.op;
          cross_kind = CROSS_NOTICE_FIRST;
          notice_cross_cg.sample();
        end
        if (tb_top.u_ref.model.leave_core >= 0 &&
            hn_mesh_snp_flit.dest[tb_top.u_ref.model.leave_core]) begin
          leave_kind = BCAST_DURING_LEAVE;
          leave_cg.sample();
        end
      end
      if (mesh_hn_rsp_valid && mesh_hn_rsp_flit.op == RSPI_SNP_ACK && bcast_line.exists(
              mesh_hn_rsp_flit.htag
          ) && bcasts[bcast_line[mesh_hn_rsp_flit.htag]].htag == mesh_hn_rsp_flit.htag)
        bcasts[bcast_line[mesh_hn_rsp_flit.htag]].acks++;

      // i/o bursts, and a write behind an earlier one of its ID
      if (io_hn_awvalid && hn_io_awready) begin
        burst_write = 1'b1;
        burst_kind  = kind_of(io_hn_awaddr, io_hn_awlen, io_hn_awsize, io_hn_awburst);
        io_burst_cg.sample();
        same_id = io_writes[io_hn_awid] != 0;
        sharers = $countones(holders(io_hn_awaddr[PaW-1:LineOffW]));
        io_same_id_cg.sample();
        io_writes[io_hn_awid]++;
      end
      if (hn_io_bvalid && io_hn_bready && io_writes[hn_io_bid] > 0) io_writes[hn_io_bid]--;
      if (io_hn_arvalid && hn_io_arready) begin
        burst_write = 1'b0;
        burst_kind  = kind_of(io_hn_araddr, io_hn_arlen, io_hn_arsize, io_hn_arburst);
        io_burst_cg.sample();
      end

      // register writes that reconfigure the slice, with the traffic at that cycle
      if (apb_hn_psel && apb_hn_penable && apb_hn_pwrite && hn_apb_pready) begin
        busy = ref_open != 0;
        case (apb_hn_paddr)
          12'h000: begin
            if (apb_hn_pwdata[7:6] == 2'd1) begin
              reconf_op = RECONF_JOIN;
              reconf_cg.sample();
            end
            if (apb_hn_pwdata[7:6] == 2'd2) begin
              reconf_op = RECONF_LEAVE;
              reconf_cg.sample();
              if (bcast_to(int'(apb_hn_pwdata[5:0]))) begin
                leave_kind = LEAVE_OVER_BCAST;
                leave_cg.sample();
              end
            end
          end
          12'h010: begin
            reconf_op = RECONF_RETIRE;
            reconf_cg.sample();
          end
          12'h020: begin
            if (apb_hn_pwdata[9:8] != 2'd3) begin
              reconf_op = (apb_hn_pwdata[9:8] == 2'd0) ? RECONF_QUOTA_CORE :
                  (apb_hn_pwdata[9:8] == 2'd1) ? RECONF_QUOTA_IO : RECONF_QUOTA_EVICT;
              reconf_cg.sample();
            end
          end
          default: ;
        endcase
      end
    end
  end

endmodule
