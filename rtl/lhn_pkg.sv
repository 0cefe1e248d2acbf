package lhn_pkg;

  // constants are shared by every unit and not each unit uses each one
  /* verilator lint_off UNUSEDPARAM */

  // system geometry
  localparam int unsigned NumCores = 64;
  localparam int unsigned CoreW = 6;
  localparam int unsigned PaW = 48;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned LaW = PaW - LineOffW;
  localparam int unsigned TxnW = 4;

  // directory geometry
  localparam int unsigned DirSets = 2048;
  localparam int unsigned SetW = 11;
  localparam int unsigned DirWays = 16;
  localparam int unsigned WayW = 4;
  localparam int unsigned DirBanks = 8;
  localparam int unsigned BankW = 3;
  localparam int unsigned DirRows = 256;
  localparam int unsigned RowW = 8;
  localparam int unsigned TagW = 31;
  localparam int unsigned NumPtrs = 4;
  localparam int unsigned CountW = 6;

  // codewords of one directory entry
  localparam int unsigned TagDataW = 32;
  localparam int unsigned TagCheckW = 7;
  localparam int unsigned TagWordW = TagDataW + TagCheckW;
  localparam int unsigned ShrDataW = 34;
  localparam int unsigned ShrCheckW = 7;
  localparam int unsigned ShrWordW = ShrDataW + ShrCheckW;
  localparam int unsigned EntryW = TagWordW + ShrWordW;
  localparam int unsigned DirRowW = DirWays * EntryW;

  // trackers and completion entries
  // LHN_LAYOUT_REDUCED is set only by the layout of the whole tracker and ingress, which are
  // too large to lay out at full size. Counts shrink there, and every width stays.
`ifdef LHN_LAYOUT_REDUCED
  localparam int unsigned NumTrk = 8;
  localparam int unsigned NumCmp = 4;
`else
  localparam int unsigned NumTrk = 96;
  localparam int unsigned NumCmp = 32;
`endif
  localparam int unsigned TrkW = 7;
  localparam int unsigned CmpW = 5;
  localparam int unsigned NumLock = NumTrk + NumCmp;
  localparam int unsigned LockW = 7;
  localparam int unsigned HtagW = TrkW + 1;
  localparam int unsigned AckW = 7;
  localparam int unsigned NumClasses = 3;
  localparam int unsigned QuotaW = 7;

  // default quotas and fixed reserves
`ifdef LHN_LAYOUT_REDUCED
  localparam logic [QuotaW-1:0] QuotaCoreDefault = 7'd3;
  localparam logic [QuotaW-1:0] QuotaIoDefault = 7'd2;
  localparam logic [QuotaW-1:0] QuotaEvictDefault = 7'd3;
  localparam logic [QuotaW-1:0] ReserveCore = 7'd1;
  localparam logic [QuotaW-1:0] ReserveIo = 7'd1;
  localparam logic [QuotaW-1:0] ReserveEvict = 7'd2;
  localparam logic [QuotaW-1:0] EvictKeepFromBi = 7'd1;
`else
  localparam logic [QuotaW-1:0] QuotaCoreDefault = 7'd64;
  localparam logic [QuotaW-1:0] QuotaIoDefault = 7'd16;
  localparam logic [QuotaW-1:0] QuotaEvictDefault = 7'd16;
  localparam logic [QuotaW-1:0] ReserveCore = 7'd8;
  localparam logic [QuotaW-1:0] ReserveIo = 7'd2;
  localparam logic [QuotaW-1:0] ReserveEvict = 7'd8;
  localparam logic [QuotaW-1:0] EvictKeepFromBi = 7'd4;
`endif

  // Every eviction quota that TRK_QUOTA accepts is at least ReserveEvict. Notices keep the last
  // EvictKeepFromBi trackers of the quota, so the back-invalidation spare has a tracker at every
  // accepted quota only while the keep is below the reserve, and way sweeps and leave scans,
  // which hold at most half the quota, then have at least one.
  function automatic bit evict_sizes_ok();
    if (EvictKeepFromBi == 0 || EvictKeepFromBi >= ReserveEvict) begin
      $fatal(1, "eviction keep is zero or leaves the back-invalidation spare no tracker");
    end
    return 1'b1;
  endfunction

  localparam bit EvictSizesOk = evict_sizes_ok();

  // ingress queues and credits
  // a core has at most one notice outstanding, so the eviction queue has an entry per core
  localparam int unsigned NoticesPerCore = 1;
`ifdef LHN_LAYOUT_REDUCED
  localparam int unsigned CoreQueueDepth = 2;
  localparam int unsigned GrantBufDepth = 2;
`else
  localparam int unsigned CoreQueueDepth = 16;
  localparam int unsigned GrantBufDepth = 16;
`endif
  localparam int unsigned EvictQueueDepth = NumCores * NoticesPerCore;
  localparam int unsigned RspInCredits = 8;
  localparam int unsigned DatInCredits = 8;
  localparam int unsigned CreditW = 7;

`ifdef LHN_LAYOUT_REDUCED
  // reduced sizes must keep every class and fit the widths
  function automatic bit layout_sizes_ok();
    if (NumTrk < 2 || NumTrk > 2 ** TrkW || NumCmp < 1 || NumCmp > 2 ** CmpW ||
        NumLock > 2 ** LockW) begin
      $fatal(1, "reduced tracker or completion count does not fit its width");
    end
    if (int'(QuotaCoreDefault) + int'(QuotaIoDefault) + int'(QuotaEvictDefault) != NumTrk) begin
      $fatal(1, "reduced default quotas do not add up to the tracker count");
    end
    if (ReserveCore == 0 || ReserveIo == 0 || ReserveEvict == 0 ||
        ReserveCore > QuotaCoreDefault || ReserveIo > QuotaIoDefault ||
        ReserveEvict > QuotaEvictDefault) begin
      $fatal(1, "a reduced reserve is zero or above its default quota");
    end
    if (CoreQueueDepth < 2 || GrantBufDepth < 1) begin
      $fatal(1, "reduced ingress queue depths are out of range");
    end
    return 1'b1;
  endfunction

  localparam bit LayoutSizesOk = layout_sizes_ok();
`endif

  // data buffers
  localparam int unsigned LineW = 512;
  localparam int unsigned BeatW = 256;
  localparam int unsigned BeatStrbW = BeatW / 8;
  localparam int unsigned BeatsPerLine = 2;
  localparam int unsigned NumWdb = 32;
  localparam int unsigned WdbW = 5;
  localparam int unsigned NumBcastSlots = 8;
  localparam int unsigned VictimQueueDepth = 16;
  localparam int unsigned VictimQueueCountW = $clog2(VictimQueueDepth + 1);
  localparam int unsigned BslotW = 3;

  // axi
  localparam int unsigned AxiAddrW = PaW;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned MemIdW = 7;
  localparam int unsigned IoIdW = 4;

  // apb
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // amo
  localparam int unsigned AmoDataW = 64;

  // i/o bridge line operations in flight, half of them reads and half writes, each tag the
  // direction bit (set for a write) above an operation number
  localparam int unsigned NumIoOps = 32;
  localparam int unsigned IoTagW = 5;
  localparam int unsigned IoDirOps = NumIoOps / 2;
  localparam int unsigned IoOpW = IoTagW - 1;

  // directory error counts of one pass, up to two codewords in each of 16 ways
  localparam int unsigned EccPassW = 6;
  localparam int unsigned EntryBitW = 7;

  // directory pipeline stages of an operation, from its issue choice to its dispatch
  localparam int unsigned IssueStage = 0;
  localparam int unsigned DispatchStage = 6;
  localparam int unsigned CountLag = 1;

  // A queue fed in the dispatch stage owes an entry to every operation issued from the cycle
  // after its registered count was taken up to the issue of the current cycle.
  localparam int unsigned PipeSlack = DispatchStage - IssueStage + CountLag;

  // request classes
  typedef enum logic [1:0] {
    CLS_CORE  = 2'd0,
    CLS_IO    = 2'd1,
    CLS_EVICT = 2'd2
  } cls_e;

  // request channel opcodes
  typedef enum logic [2:0] {
    REQ_READ_SHARED = 3'd0,
    REQ_READ_UNIQUE = 3'd1,
    REQ_AMO         = 3'd2,
    REQ_EVICT       = 3'd4,
    REQ_WRITEBACK   = 3'd5
  } req_op_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8,
    AMO_CAS  = 4'd9
  } amo_op_e;

  typedef enum logic {
    AMO_SIZE_W = 1'b0,
    AMO_SIZE_D = 1'b1
  } amo_size_e;

  typedef struct packed {
    req_op_e             op;
    logic [CoreW-1:0]    src;
    logic [TxnW-1:0]     txn;
    logic                granted;
    logic [PaW-1:0]      addr;
    amo_op_e             amo_op;
    amo_size_e           amo_size;
    logic [AmoDataW-1:0] amo_data;
    logic [AmoDataW-1:0] amo_compare;
  } req_flit_t;

  // snoop channel
  typedef enum logic [2:0] {
    SNP_INV           = 3'd0,
    SNP_FWD_SHARED    = 3'd1,
    SNP_FWD_UNIQUE    = 3'd2,
    SNP_TO_HOME       = 3'd3,
    SNP_COPY          = 3'd4,
    SNP_BCAST_COUNTED = 3'd5,
    SNP_BCAST_FULL    = 3'd6
  } snp_op_e;

  typedef enum logic [1:0] {
    DEST_UNICAST   = 2'd0,
    DEST_MULTICAST = 2'd1,
    DEST_BROADCAST = 2'd2
  } dest_form_e;

  // whom a snoop serves
  typedef enum logic [1:0] {
    SREQ_CORE = 2'd0,
    SREQ_IO   = 2'd1,
    SREQ_HOME = 2'd2
  } snp_req_e;

  typedef struct packed {
    snp_op_e             op;
    dest_form_e          form;
    logic [NumCores-1:0] dest;
    logic [LaW-1:0]      line;
    logic [HtagW-1:0]    htag;
    snp_req_e            req_kind;
    logic [CoreW-1:0]    req_core;
    logic [TxnW-1:0]     req_txn;
    logic                comp_follows;
    logic [WdbW-1:0]     slot;
    logic [BslotW-1:0]   bslot;
  } snp_flit_t;

  // response channel, core to home
  typedef enum logic [1:0] {
    RSPI_SNP_ACK    = 2'd0,
    RSPI_COMP_ACK   = 2'd1,
    RSPI_BCAST_DONE = 2'd2
  } rspi_op_e;

  typedef struct packed {
    rspi_op_e          op;
    logic [CoreW-1:0]  src;
    logic [HtagW-1:0]  htag;
    logic              held;
    logic              evict_pending;
    logic              data_follows;
    logic [BslotW-1:0] bslot;
  } rspi_flit_t;

  // response channel, home to core
  typedef enum logic [2:0] {
    RSPO_COMP         = 3'd0,
    RSPO_GRANT        = 3'd1,
    RSPO_RETRY        = 3'd2,
    RSPO_CREDIT_GRANT = 3'd3,
    RSPO_EVICT_ACK    = 3'd4,
    RSPO_WB_PULL      = 3'd5,
    RSPO_WB_DONE      = 3'd6,
    RSPO_ERROR        = 3'd7
  } rspo_op_e;

  // state granted to a core
  typedef enum logic [1:0] {
    GRANT_S = 2'd0,
    GRANT_E = 2'd1,
    GRANT_M = 2'd2,
    GRANT_O = 2'd3
  } grant_e;

  typedef struct packed {
    rspo_op_e         op;
    logic [CoreW-1:0] dst;
    logic [TxnW-1:0]  txn;
    logic [HtagW-1:0] htag;
    grant_e           state;
    logic [WdbW-1:0]  slot;
    logic [LaW-1:0]   line;
  } rspo_flit_t;

  // data channel, both directions
  typedef enum logic [2:0] {
    DAT_READ       = 3'd0,
    DAT_FWD        = 3'd1,
    DAT_AMO_RESULT = 3'd2,
    DAT_SNOOP      = 3'd3,
    DAT_WRITEBACK  = 3'd4
  } dat_op_e;

  typedef struct packed {
    dat_op_e          op;
    logic [CoreW-1:0] src;
    logic [CoreW-1:0] dst;
    logic [TxnW-1:0]  txn;
    logic [HtagW-1:0] htag;
    logic [WdbW-1:0]  slot;
    grant_e           state;
    logic             comp_follows;
    logic             beat;
    logic [BeatW-1:0] data;
  } dat_flit_t;

  // directory entry
  typedef enum logic [1:0] {
    DST_S  = 2'd0,
    DST_EM = 2'd1,
    DST_O  = 2'd2
  } dir_state_e;

  typedef enum logic [1:0] {
    MODE_POINTER = 2'd0,
    MODE_COUNTED = 2'd1,
    MODE_UNKNOWN = 2'd2
  } dir_mode_e;

  typedef struct packed {
    logic            valid;
    logic [TagW-1:0] tag;
  } dir_tag_t;

  typedef struct packed {
    dir_state_e                    state;
    dir_mode_e                     mode;
    logic [CountW-1:0]             count;
    logic [NumPtrs-1:0][CoreW-1:0] ptr;
  } dir_shr_t;

  typedef struct packed {
    dir_tag_t tag;
    dir_shr_t shr;
  } dir_entry_t;

  typedef struct packed {
    logic [TagCheckW-1:0] check;
    dir_tag_t             data;
  } dir_tag_word_t;

  typedef struct packed {
    logic [ShrCheckW-1:0] check;
    dir_shr_t             data;
  } dir_shr_word_t;

  typedef struct packed {
    dir_tag_word_t tag_word;
    dir_shr_word_t shr_word;
  } dir_code_t;

  typedef logic [DirWays-1:0][EntryW-1:0] dir_row_t;

  // each helper uses only its own field of the address it is given
  /* verilator lint_off UNUSEDSIGNAL */

  // line address split
  function automatic logic [SetW-1:0] la_set(input logic [LaW-1:0] la);
    return la[SetW+3:4];
  endfunction

  function automatic logic [TagW-1:0] la_tag(input logic [LaW-1:0] la);
    return {la[LaW-1:SetW+4], la[3:0]};
  endfunction

  function automatic logic [LaW-1:0] la_from(input logic [TagW-1:0] tag,
                                             input logic [SetW-1:0] set);
    return {tag[TagW-1:4], set, tag[3:0]};
  endfunction

  function automatic logic [BankW-1:0] set_bank(input logic [SetW-1:0] set);
    return set[BankW-1:0];
  endfunction

  function automatic logic [RowW-1:0] set_row(input logic [SetW-1:0] set);
    return set[SetW-1:BankW];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // an unknown-tag marker is an invalid way whose sharer word reads unknown
  function automatic logic entry_is_marker(input dir_entry_t entry);
    return !entry.tag.valid && (entry.shr.mode == MODE_UNKNOWN);
  endfunction

  // tracker number of a one-hot tracker vector
  function automatic logic [TrkW-1:0] trk_index(input logic [NumTrk-1:0] onehot);
    logic [TrkW-1:0] index;
    index = '0;
    for (int i = 0; i < NumTrk; i++) begin
      if (onehot[i]) begin
        index = index | TrkW'(i);
      end
    end
    return index;
  endfunction

  // operations carried by the directory pipeline
  typedef enum logic [3:0] {
    OP_READ_SHARED = 4'd0,
    OP_READ_UNIQUE = 4'd1,
    OP_AMO         = 4'd2,
    OP_EVICT       = 4'd3,
    OP_WRITEBACK   = 4'd4,
    OP_IO_READ     = 4'd5,
    OP_IO_WRITE    = 4'd6,
    OP_BACK_INV    = 4'd7,
    OP_SWEEP       = 4'd8,
    OP_SCAN        = 4'd9,
    OP_MARK_CLEAR  = 4'd10
  } dir_op_e;

  typedef struct packed {
    logic [TrkW-1:0]  trk;
    logic             gen;
    cls_e             cls;
    dir_op_e          op;
    logic [LaW-1:0]   line;
    logic [CoreW-1:0] req_core;
    logic [TxnW-1:0]  req_txn;
    logic             lock_owned;
    logic             slot_valid;
    logic [WdbW-1:0]  slot;
    logic             full;
  } dir_issue_t;

  // broadcast form of the invalidation part of a dispatch
  typedef enum logic [1:0] {
    BC_NONE    = 2'd0,
    BC_COUNTED = 2'd1,
    BC_FULL    = 2'd2
  } bcast_e;

  // outcome of one pass, reported to the trackers from d5
  typedef enum logic [1:0] {
    DISP_ACTIVE  = 2'd0,
    DISP_CHAINED = 2'd1,
    DISP_REPLAY  = 2'd2
  } disp_e;

  typedef enum logic [2:0] {
    ANS_NONE      = 3'd0,
    ANS_COMP      = 3'd1,
    ANS_GRANT     = 3'd2,
    ANS_EVICT_ACK = 3'd3,
    ANS_WB_PULL   = 3'd4,
    ANS_WB_DONE   = 3'd5
  } ans_e;

  typedef struct packed {
    logic [TrkW-1:0]               trk;
    disp_e                         disp;
    logic [SetW-1:0]               set;
    logic [WayW-1:0]               way;
    logic [AckW-1:0]               acks;
    logic                          mem_read;
    logic                          data_capture;
    logic [WdbW-1:0]               slot;
    ans_e                          answer;
    grant_e                        state;
    logic                          comp_follows;
    bcast_e                        bcast;
    logic                          mem_defer;
    logic                          owner_valid;
    logic [CoreW-1:0]              owner;
    logic [NumPtrs-1:0]            inv_valid;
    logic [NumPtrs-1:0][CoreW-1:0] inv_core;
  } dir_trk_disp_t;

  // snoop dispatch to snoop issue
  typedef struct packed {
    logic [HtagW-1:0]    htag;
    logic [LaW-1:0]      line;
    bcast_e              bcast;
    logic                bcast_excl_valid;
    logic [CoreW-1:0]    bcast_excl;
    logic                fwd_valid;
    snp_op_e             fwd_op;
    logic [CoreW-1:0]    fwd_core;
    logic [NumCores-1:0] inv_mask;
    snp_req_e            req_kind;
    logic [CoreW-1:0]    req_core;
    logic [TxnW-1:0]     req_txn;
    logic                comp_follows;
    logic [WdbW-1:0]     slot;
  } snp_disp_t;

  // where read data goes
  typedef enum logic [1:0] {
    RD_DEST_MESH = 2'd0,
    RD_DEST_AMO  = 2'd1,
    RD_DEST_IO   = 2'd2
  } rd_dest_e;

  // memory read dispatch
  typedef struct packed {
    rd_dest_e          dest;
    logic [IoTagW-1:0] io_tag;
    logic [TrkW-1:0]   trk;
    logic [HtagW-1:0]  htag;
    logic [LaW-1:0]    line;
    logic [CoreW-1:0]  req_core;
    logic [TxnW-1:0]   req_txn;
    grant_e            state;
    logic              comp_follows;
  } mem_rd_disp_t;

  // d5 registers of a pass, from the resolve stage to the dispatch stage
  typedef struct packed {
    dir_issue_t      issue;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic            row_write;
    logic            op_way_write;
    logic            hit_any;
    logic            alloc;
    logic            victim_found;
    logic [WayW-1:0] victim_way;
    logic            needs_bi;
    logic            victim_slot;
    logic            victim_owner;
    logic [LaW-1:0]  victim_line;
    dir_shr_t        victim_shr;
    logic            pass_found;
    logic [WayW-1:0] pass_way;
    logic            pass_locked;
    logic [WayW:0]   pass_left;
    logic            snp_valid;
    snp_disp_t       snp;
    mem_rd_disp_t    mem_rd;
    dir_trk_disp_t   op_disp;
  } dir_resolve_t;

  // a write data buffer line read out to the atomic unit or the i/o bridge
  typedef struct packed {
    logic [WdbW-1:0]   slot;
    logic [TrkW-1:0]   trk;
    rd_dest_e          dest;
    logic [IoTagW-1:0] io_tag;
    logic              release_slot;
  } mem_fetch_t;

  // memory write request from a tracker
  typedef struct packed {
    logic [WdbW-1:0] slot;
    logic [LaW-1:0]  line;
    logic            write;
  } mem_wr_req_t;

  // write data buffer fill
  typedef struct packed {
    logic [WdbW-1:0]      slot;
    logic                 beat;
    logic [BeatStrbW-1:0] strb;
    logic [BeatW-1:0]     data;
  } wdb_fill_t;

  // response-in events for the trackers
  typedef struct packed {
    logic [HtagW-1:0] htag;
    logic [CoreW-1:0] src;
    logic             held;
    logic             evict_pending;
    logic             data_follows;
  } snp_ack_t;

  // a queued notice answered without a tracker of its own
  typedef struct packed {
    logic [CoreW-1:0] core;
    ans_e             answer;
    logic [HtagW-1:0] htag;
    logic [WdbW-1:0]  slot;
  } notice_claim_t;

  // tracker quotas from the control block
  typedef struct packed {
    logic [QuotaW-1:0] evict;
    logic [QuotaW-1:0] io;
    logic [QuotaW-1:0] core;
  } quota_t;

  // walks of the back-invalidation engine, started by the control block
  typedef enum logic [1:0] {
    WALK_SWEEP = 2'd0,
    WALK_SCAN  = 2'd1,
    WALK_CLEAR = 2'd2
  } walk_e;

  typedef struct packed {
    walk_e            kind;
    logic [CoreW-1:0] core;
    logic [SetW-1:0]  set;
  } walk_cmd_t;

  // directory errors found by one pass that writes its row
  typedef enum logic {
    ECC_WORD_TAG = 1'b0,
    ECC_WORD_SHR = 1'b1
  } ecc_word_e;

  typedef struct packed {
    logic [EccPassW-1:0]  corr;
    logic [EccPassW-1:0]  uncorr;
    logic                 log_valid;
    logic [SetW-1:0]      set;
    logic [WayW-1:0]      way;
    ecc_word_e            word;
    logic                 marker;
    logic [TagCheckW-1:0] syndrome;
  } ecc_report_t;

  // error injection into the next row written
  typedef struct packed {
    logic [WayW-1:0]      way;
    logic                 two;
    logic [EntryBitW-1:0] bit1;
    logic [EntryBitW-1:0] bit0;
  } ecc_inject_t;

  // i/o bridge line operation to the trackers
  typedef struct packed {
    logic              write;
    logic [LaW-1:0]    line;
    logic              full;
    logic [WdbW-1:0]   slot;
    logic [IoTagW-1:0] tag;
  } io_req_t;

  // read data to the i/o bridge
  typedef struct packed {
    logic [IoTagW-1:0] tag;
    logic              beat;
    logic [BeatW-1:0]  data;
  } io_rdat_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
