module lhn_top
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // mesh request, in
    input  logic            mesh_hn_req_valid,
    input  req_flit_t       mesh_hn_req_flit,
    output logic      [1:0] hn_mesh_req_credit,

    // mesh snoop, out
    output logic      hn_mesh_snp_valid,
    output snp_flit_t hn_mesh_snp_flit,
    input  logic      mesh_hn_snp_credit,

    // mesh response, in
    input  logic       mesh_hn_rsp_valid,
    input  rspi_flit_t mesh_hn_rsp_flit,
    output logic       hn_mesh_rsp_credit,

    // mesh response, out
    output logic       hn_mesh_rsp_valid,
    output rspo_flit_t hn_mesh_rsp_flit,
    input  logic       mesh_hn_rsp_credit,

    // mesh data, in
    input  logic      mesh_hn_dat_valid,
    input  dat_flit_t mesh_hn_dat_flit,
    output logic      hn_mesh_dat_credit,

    // mesh data, out
    output logic      hn_mesh_dat_valid,
    output dat_flit_t hn_mesh_dat_flit,
    input  logic      mesh_hn_dat_credit,

    // memory master, write address
    output logic                hn_mem_awvalid,
    output logic [  MemIdW-1:0] hn_mem_awid,
    output logic [AxiAddrW-1:0] hn_mem_awaddr,
    output logic [         7:0] hn_mem_awlen,
    output logic [         2:0] hn_mem_awsize,
    output logic [         1:0] hn_mem_awburst,
    input  logic                mem_hn_awready,

    // memory master, write data
    output logic                hn_mem_wvalid,
    output logic [AxiDataW-1:0] hn_mem_wdata,
    output logic [AxiStrbW-1:0] hn_mem_wstrb,
    output logic                hn_mem_wlast,
    input  logic                mem_hn_wready,

    // memory master, write response
    input  logic              mem_hn_bvalid,
    input  logic [MemIdW-1:0] mem_hn_bid,
    input  logic [       1:0] mem_hn_bresp,
    output logic              hn_mem_bready,

    // memory master, read address
    output logic                hn_mem_arvalid,
    output logic [  MemIdW-1:0] hn_mem_arid,
    output logic [AxiAddrW-1:0] hn_mem_araddr,
    output logic [         7:0] hn_mem_arlen,
    output logic [         2:0] hn_mem_arsize,
    output logic [         1:0] hn_mem_arburst,
    input  logic                mem_hn_arready,

    // memory master, read data
    input  logic                mem_hn_rvalid,
    input  logic [  MemIdW-1:0] mem_hn_rid,
    input  logic [AxiDataW-1:0] mem_hn_rdata,
    input  logic [         1:0] mem_hn_rresp,
    input  logic                mem_hn_rlast,
    output logic                hn_mem_rready,

    // i/o slave, write address
    input  logic                io_hn_awvalid,
    input  logic [   IoIdW-1:0] io_hn_awid,
    input  logic [AxiAddrW-1:0] io_hn_awaddr,
    input  logic [         7:0] io_hn_awlen,
    input  logic [         2:0] io_hn_awsize,
    input  logic [         1:0] io_hn_awburst,
    output logic                hn_io_awready,

    // i/o slave, write data
    input  logic                io_hn_wvalid,
    input  logic [AxiDataW-1:0] io_hn_wdata,
    input  logic [AxiStrbW-1:0] io_hn_wstrb,
    input  logic                io_hn_wlast,
    output logic                hn_io_wready,

    // i/o slave, write response
    output logic             hn_io_bvalid,
    output logic [IoIdW-1:0] hn_io_bid,
    output logic [      1:0] hn_io_bresp,
    input  logic             io_hn_bready,

    // i/o slave, read address
    input  logic                io_hn_arvalid,
    input  logic [   IoIdW-1:0] io_hn_arid,
    input  logic [AxiAddrW-1:0] io_hn_araddr,
    input  logic [         7:0] io_hn_arlen,
    input  logic [         2:0] io_hn_arsize,
    input  logic [         1:0] io_hn_arburst,
    output logic                hn_io_arready,

    // i/o slave, read data
    output logic                hn_io_rvalid,
    output logic [   IoIdW-1:0] hn_io_rid,
    output logic [AxiDataW-1:0] hn_io_rdata,
    output logic [         1:0] hn_io_rresp,
    output logic                hn_io_rlast,
    input  logic                io_hn_rready,

    // apb
    input  logic                apb_hn_psel,
    input  logic                apb_hn_penable,
    input  logic                apb_hn_pwrite,
    input  logic [ApbAddrW-1:0] apb_hn_paddr,
    input  logic [ApbDataW-1:0] apb_hn_pwdata,
    output logic [ApbDataW-1:0] hn_apb_prdata,
    output logic                hn_apb_pready,
    output logic                hn_apb_pslverr,

    output logic hn_irq
);

  logic                                     rst_sync_n;

  // ingress to trackers
  logic                                     ing_trk_core_valid;
  req_flit_t                                ing_trk_core_req;
  logic                                     trk_ing_core_ready;
  logic                                     ing_trk_evict_valid;
  req_flit_t                                ing_trk_evict_req;
  logic                                     trk_ing_evict_ready;
  logic          [    QuotaW-1:0]           trk_ing_core_free;

  // eviction queue entries and claims
  logic          [  NumCores-1:0]           ing_trk_evq_valid;
  logic          [  NumCores-1:0][ LaW-1:0] ing_trk_evq_line;
  logic          [  NumCores-1:0]           ing_trk_evq_wb;
  logic                                     trk_ing_claim_valid;
  notice_claim_t                            trk_ing_claim;
  logic                                     ing_trk_claim_ready;
  logic                                     trk_ing_blocked_set_valid;
  logic          [      SetW-1:0]           trk_ing_blocked_set;

  // ingress and trackers to response out
  logic                                     ing_out_rsp_valid;
  rspo_flit_t                               ing_out_rsp_flit;
  logic                                     out_ing_rsp_ready;
  logic                                     trk_out_rsp_valid;
  rspo_flit_t                               trk_out_rsp_flit;
  logic                                     out_trk_rsp_ready;

  // trackers to directory pipeline
  logic                                     trk_dir_issue_valid_d1;
  dir_issue_t                               trk_dir_issue_d1;
  logic          [   DirWays-1:0]           trk_dir_locked_ways_d2;
  logic          [   DirWays-1:0]           trk_dir_held_ways_d2;
  logic                                     trk_dir_lock_held_d5;
  logic                                     trk_dir_bi_avail;
  logic          [     HtagW-1:0]           trk_dir_bi_htag;

  // directory pipeline to trackers
  logic                                     dir_init_done;
  logic                                     dir_trk_hazard_d5;
  logic                                     dir_trk_bi_claim_d5;
  logic                                     dir_trk_bi_queue_d5;
  logic          [       LaW-1:0]           dir_trk_bi_line_d5;
  logic          [      WayW-1:0]           dir_trk_bi_way_d5;
  logic                                     dir_trk_disp_valid_d6;
  dir_trk_disp_t                            dir_trk_disp_d6;
  logic          [      SetW-1:0]           dir_trk_way_set_d5;
  logic          [      WayW-1:0]           dir_trk_way_d5;
  logic                                     dir_trk_way_line_d5;
  logic                                     dir_trk_bi_valid_d6;
  dir_trk_disp_t                            dir_trk_bi_d6;

  // directory pipeline dispatch
  logic                                     dir_snp_valid_d6;
  snp_disp_t                                dir_snp_disp_d6;
  logic                                     dir_bi_valid_d6;
  snp_disp_t                                dir_bi_snp_d6;
  logic                                     dir_mem_rd_valid_d6;
  mem_rd_disp_t                             dir_mem_rd_d6;
  logic                                     dir_mem_wdb_take_d6;
  logic          [NumClasses-1:0]           mem_dir_wdb_avail;
  logic          [      WdbW-1:0]           mem_dir_wdb_slot;

  // walk passes
  logic                                     bi_trk_walk_valid;
  dir_issue_t                               bi_trk_walk;
  logic                                     trk_bi_walk_ready;
  logic                                     trk_dir_pass_valid_d1;
  logic          [   DirWays-1:0]           trk_dir_walk_ways_d2;
  logic                                     trk_dir_walk_room;
  logic                                     trk_bi_walk_room;
  logic          [    QuotaW-1:0]           trk_bi_walk_held;
  logic                                     trk_bi_walk_busy;
  logic                                     dir_bi_walk_valid_d5;
  logic                                     dir_bi_walk_replay_d5;
  logic          [      SetW-1:0]           dir_bi_walk_set_d5;
  logic          [        WayW:0]           dir_bi_walk_left_d5;

  // back-invalidation engine to snoop issue
  logic                                     bi_snp_valid;
  snp_disp_t                                bi_snp_disp;
  logic                                     snp_bi_ready;

  // downstream slack for issue
  logic                                     snp_trk_ready;

  // broadcasts sent and delivered
  logic                                     snp_trk_bcast_valid;
  logic          [     HtagW-1:0]           snp_trk_bcast_htag;
  logic          [      AckW-1:0]           snp_trk_bcast_acks;
  logic                                     snp_trk_bdone_valid;
  logic          [     HtagW-1:0]           snp_trk_bdone_htag;
  logic                                     rsp_snp_bdone_valid;
  logic          [    BslotW-1:0]           rsp_snp_bdone_slot;
  logic          [  NumCores-1:0]           snp_ctrl_bcast_pending;
  logic          [  NumCores-1:0]           snp_ctrl_named_pending;
  logic                                     snp_ctrl_bcast_idle;

  // response collection
  logic                                     rsp_trk_ack_valid;
  snp_ack_t                                 rsp_trk_ack;
  logic                                     rsp_trk_compack_valid;
  logic          [     HtagW-1:0]           rsp_trk_compack_htag;
  logic                                     rsp_trk_data_valid;
  logic          [     HtagW-1:0]           rsp_trk_data_htag;
  logic                                     rsp_trk_data_beat;
  logic                                     rsp_mem_wdb_valid;
  wdb_fill_t                                rsp_mem_wdb_fill;
  logic                                     rsp_snp_ack_valid;
  logic          [     CoreW-1:0]           rsp_snp_ack_src;
  logic          [     HtagW-1:0]           rsp_snp_ack_htag;

  // memory interface
  logic                                     mem_trk_sent_valid;
  logic          [      TrkW-1:0]           mem_trk_sent_trk;
  logic                                     trk_mem_wr_valid;
  mem_wr_req_t                              trk_mem_wr_req;
  logic                                     mem_trk_wr_ready;
  logic                                     trk_mem_rd_valid;
  mem_rd_disp_t                             trk_mem_rd;
  logic                                     mem_trk_rd_ready;
  logic                                     mem_out_dat_valid;
  dat_flit_t                                mem_out_dat_flit;
  logic                                     out_mem_dat_ready;
  logic                                     trk_mem_fetch_valid;
  mem_fetch_t                               trk_mem_fetch;
  logic                                     mem_trk_fetch_ready;

  // i/o bridge to trackers
  logic                                     io_trk_req_valid;
  io_req_t                                  io_trk_req;
  logic                                     trk_io_req_ready;
  logic                                     trk_io_ready_valid;
  logic          [    IoTagW-1:0]           trk_io_ready_tag;
  logic                                     io_trk_go_valid;
  logic          [    IoTagW-1:0]           io_trk_go_tag;
  logic                                     trk_io_done_valid;
  logic          [    IoTagW-1:0]           trk_io_done_tag;

  // i/o bridge to the memory interface
  logic                                     mem_io_rdat_valid;
  io_rdat_t                                 mem_io_rdat;
  logic                                     mem_io_wdb_avail;
  logic          [      WdbW-1:0]           mem_io_wdb_slot;
  logic                                     io_mem_wdb_take;
  logic                                     io_mem_wdb_fill_valid;
  wdb_fill_t                                io_mem_wdb_fill;
  logic                                     mem_io_wdb_fill_ready;
  cls_e                                     dir_mem_wdb_take_cls_d6;

  // atomic unit
  logic                                     trk_amo_alloc_valid;
  logic          [      TrkW-1:0]           trk_amo_alloc_trk;
  logic                                     trk_amo_alloc_gen;
  req_flit_t                                trk_amo_alloc_req;
  logic          [    NumTrk-1:0][WdbW-1:0] trk_amo_slot;
  logic          [    NumTrk-1:0]           trk_amo_send_ok;
  logic                                     amo_trk_done_valid;
  logic          [      TrkW-1:0]           amo_trk_done_trk;
  logic                                     mem_amo_rdat_valid;
  logic          [      TrkW-1:0]           mem_amo_rdat_trk;
  logic                                     mem_amo_rdat_beat;
  logic          [     BeatW-1:0]           mem_amo_rdat_data;
  logic                                     amo_mem_wdb_fill_valid;
  wdb_fill_t                                amo_mem_wdb_fill;
  logic                                     amo_out_dat_valid;
  dat_flit_t                                amo_out_dat_flit;
  logic                                     out_amo_dat_ready;

  // control block
  quota_t                                   ctrl_trk_quota;
  logic          [   DirWays-1:0]           ctrl_dir_retired_ways;
  logic          [  NumCores-1:0]           ctrl_snp_domain_mask;
  logic                                     ctrl_snp_bcast_hold;
  logic                                     ing_ctrl_core_busy;
  logic                                     trk_ctrl_core_busy;
  quota_t                                   trk_ctrl_usage;
  logic                                     bi_ctrl_walk_ready;
  logic                                     bi_ctrl_walk_done;
  logic                                     dir_ctrl_ecc_valid;
  ecc_report_t                              dir_ctrl_ecc;
  logic                                     dir_ctrl_inject_done;
  logic          [  NumCores-1:0]           ctrl_ing_refuse;
  logic          [     CoreW-1:0]           ctrl_query_core;
  logic                                     ctrl_bi_walk_valid;
  walk_cmd_t                                ctrl_bi_walk;
  logic                                     ctrl_dir_inject_valid;
  ecc_inject_t                              ctrl_dir_inject;

  lhn_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  lhn_ingress u_ingress (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .mesh_hn_req_valid        (mesh_hn_req_valid),
      .mesh_hn_req_flit         (mesh_hn_req_flit),
      .hn_mesh_req_credit       (hn_mesh_req_credit),
      .dir_ing_init_done        (dir_init_done),
      .ctrl_ing_refuse          (ctrl_ing_refuse),
      .ctrl_query_core          (ctrl_query_core),
      .ing_ctrl_core_busy       (ing_ctrl_core_busy),
      .ing_trk_core_valid       (ing_trk_core_valid),
      .ing_trk_core_req         (ing_trk_core_req),
      .trk_ing_core_ready       (trk_ing_core_ready),
      .trk_ing_core_free        (trk_ing_core_free),
      .ing_trk_evict_valid      (ing_trk_evict_valid),
      .ing_trk_evict_req        (ing_trk_evict_req),
      .trk_ing_evict_ready      (trk_ing_evict_ready),
      .ing_trk_evq_valid        (ing_trk_evq_valid),
      .ing_trk_evq_line         (ing_trk_evq_line),
      .ing_trk_evq_wb           (ing_trk_evq_wb),
      .trk_ing_claim_valid      (trk_ing_claim_valid),
      .trk_ing_claim            (trk_ing_claim),
      .ing_trk_claim_ready      (ing_trk_claim_ready),
      .trk_ing_blocked_set_valid(trk_ing_blocked_set_valid),
      .trk_ing_blocked_set      (trk_ing_blocked_set),
      .ing_out_rsp_valid        (ing_out_rsp_valid),
      .ing_out_rsp_flit         (ing_out_rsp_flit),
      .out_ing_rsp_ready        (out_ing_rsp_ready)
  );

  // held lines by way, trackers to directory pipeline
  logic [DirWays-1:0][TagW-1:0] trk_dir_held_tags_d2;

  lhn_tracker u_tracker (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .dir_trk_init_done        (dir_init_done),
      .ctrl_trk_quota           (ctrl_trk_quota),
      .trk_ctrl_usage           (trk_ctrl_usage),
      .ctrl_query_core          (ctrl_query_core),
      .trk_ctrl_core_busy       (trk_ctrl_core_busy),
      .ing_trk_core_valid       (ing_trk_core_valid),
      .ing_trk_core_req         (ing_trk_core_req),
      .trk_ing_core_ready       (trk_ing_core_ready),
      .trk_ing_core_free        (trk_ing_core_free),
      .ing_trk_evict_valid      (ing_trk_evict_valid),
      .ing_trk_evict_req        (ing_trk_evict_req),
      .trk_ing_evict_ready      (trk_ing_evict_ready),
      .io_trk_req_valid         (io_trk_req_valid),
      .io_trk_req               (io_trk_req),
      .trk_io_req_ready         (trk_io_req_ready),
      .trk_io_ready_valid       (trk_io_ready_valid),
      .trk_io_ready_tag         (trk_io_ready_tag),
      .io_trk_go_valid          (io_trk_go_valid),
      .io_trk_go_tag            (io_trk_go_tag),
      .trk_io_done_valid        (trk_io_done_valid),
      .trk_io_done_tag          (trk_io_done_tag),
      .trk_amo_alloc_valid      (trk_amo_alloc_valid),
      .trk_amo_alloc_trk        (trk_amo_alloc_trk),
      .trk_amo_alloc_gen        (trk_amo_alloc_gen),
      .trk_amo_alloc_req        (trk_amo_alloc_req),
      .trk_amo_slot             (trk_amo_slot),
      .trk_amo_send_ok          (trk_amo_send_ok),
      .amo_trk_done_valid       (amo_trk_done_valid),
      .amo_trk_done_trk         (amo_trk_done_trk),
      .ing_trk_evq_valid        (ing_trk_evq_valid),
      .ing_trk_evq_line         (ing_trk_evq_line),
      .ing_trk_evq_wb           (ing_trk_evq_wb),
      .trk_ing_claim_valid      (trk_ing_claim_valid),
      .trk_ing_claim            (trk_ing_claim),
      .ing_trk_claim_ready      (ing_trk_claim_ready),
      .trk_ing_blocked_set_valid(trk_ing_blocked_set_valid),
      .trk_ing_blocked_set      (trk_ing_blocked_set),
      .snp_trk_ready            (snp_trk_ready),
      .snp_trk_bcast_valid      (snp_trk_bcast_valid),
      .snp_trk_bcast_htag       (snp_trk_bcast_htag),
      .snp_trk_bcast_acks       (snp_trk_bcast_acks),
      .snp_trk_bdone_valid      (snp_trk_bdone_valid),
      .snp_trk_bdone_htag       (snp_trk_bdone_htag),
      .trk_dir_issue_valid_d1   (trk_dir_issue_valid_d1),
      .trk_dir_issue_d1         (trk_dir_issue_d1),
      .trk_dir_locked_ways_d2   (trk_dir_locked_ways_d2),
      .trk_dir_held_ways_d2     (trk_dir_held_ways_d2),
      .trk_dir_held_tags_d2     (trk_dir_held_tags_d2),
      .trk_dir_lock_held_d5     (trk_dir_lock_held_d5),
      .trk_dir_bi_avail         (trk_dir_bi_avail),
      .trk_dir_bi_htag          (trk_dir_bi_htag),
      .dir_trk_hazard_d5        (dir_trk_hazard_d5),
      .dir_trk_bi_claim_d5      (dir_trk_bi_claim_d5),
      .dir_trk_bi_queue_d5      (dir_trk_bi_queue_d5),
      .dir_trk_bi_line_d5       (dir_trk_bi_line_d5),
      .dir_trk_bi_way_d5        (dir_trk_bi_way_d5),
      .bi_trk_walk_valid        (bi_trk_walk_valid),
      .bi_trk_walk              (bi_trk_walk),
      .trk_bi_walk_ready        (trk_bi_walk_ready),
      .trk_dir_pass_valid_d1    (trk_dir_pass_valid_d1),
      .trk_dir_walk_ways_d2     (trk_dir_walk_ways_d2),
      .trk_dir_walk_room        (trk_dir_walk_room),
      .trk_bi_walk_room         (trk_bi_walk_room),
      .trk_bi_walk_held         (trk_bi_walk_held),
      .trk_bi_walk_busy         (trk_bi_walk_busy),
      .dir_trk_disp_valid_d6    (dir_trk_disp_valid_d6),
      .dir_trk_disp_d6          (dir_trk_disp_d6),
      .dir_trk_way_set_d5       (dir_trk_way_set_d5),
      .dir_trk_way_d5           (dir_trk_way_d5),
      .dir_trk_way_line_d5      (dir_trk_way_line_d5),
      .dir_trk_bi_valid_d6      (dir_trk_bi_valid_d6),
      .dir_trk_bi_d6            (dir_trk_bi_d6),
      .dir_bi_valid_d6          (dir_bi_valid_d6),
      .bi_snp_valid             (bi_snp_valid),
      .snp_bi_ready             (snp_bi_ready),
      .rsp_trk_ack_valid        (rsp_trk_ack_valid),
      .rsp_trk_ack              (rsp_trk_ack),
      .rsp_trk_compack_valid    (rsp_trk_compack_valid),
      .rsp_trk_compack_htag     (rsp_trk_compack_htag),
      .rsp_trk_data_valid       (rsp_trk_data_valid),
      .rsp_trk_data_htag        (rsp_trk_data_htag),
      .rsp_trk_data_beat        (rsp_trk_data_beat),
      .mem_trk_sent_valid       (mem_trk_sent_valid),
      .mem_trk_sent_trk         (mem_trk_sent_trk),
      .trk_mem_wr_valid         (trk_mem_wr_valid),
      .trk_mem_wr_req           (trk_mem_wr_req),
      .mem_trk_wr_ready         (mem_trk_wr_ready),
      .trk_mem_rd_valid         (trk_mem_rd_valid),
      .trk_mem_rd               (trk_mem_rd),
      .mem_trk_rd_ready         (mem_trk_rd_ready),
      .trk_mem_fetch_valid      (trk_mem_fetch_valid),
      .trk_mem_fetch            (trk_mem_fetch),
      .mem_trk_fetch_ready      (mem_trk_fetch_ready),
      .trk_out_rsp_valid        (trk_out_rsp_valid),
      .trk_out_rsp_flit         (trk_out_rsp_flit),
      .out_trk_rsp_ready        (out_trk_rsp_ready)
  );

  lhn_dir_pipe u_dir_pipe (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .dir_init_done          (dir_init_done),
      .ctrl_dir_retired_ways  (ctrl_dir_retired_ways),
      .trk_dir_issue_valid_d1 (trk_dir_issue_valid_d1),
      .trk_dir_issue_d1       (trk_dir_issue_d1),
      .trk_dir_locked_ways_d2 (trk_dir_locked_ways_d2),
      .trk_dir_held_ways_d2   (trk_dir_held_ways_d2),
      .trk_dir_held_tags_d2   (trk_dir_held_tags_d2),
      .trk_dir_lock_held_d5   (trk_dir_lock_held_d5),
      .trk_dir_bi_avail       (trk_dir_bi_avail),
      .trk_dir_bi_htag        (trk_dir_bi_htag),
      .trk_dir_pass_valid_d1  (trk_dir_pass_valid_d1),
      .trk_dir_walk_ways_d2   (trk_dir_walk_ways_d2),
      .trk_dir_walk_room      (trk_dir_walk_room),
      .mem_dir_wdb_avail      (mem_dir_wdb_avail),
      .mem_dir_wdb_slot       (mem_dir_wdb_slot),
      .dir_trk_hazard_d5      (dir_trk_hazard_d5),
      .dir_trk_bi_claim_d5    (dir_trk_bi_claim_d5),
      .dir_trk_bi_queue_d5    (dir_trk_bi_queue_d5),
      .dir_trk_bi_line_d5     (dir_trk_bi_line_d5),
      .dir_trk_bi_way_d5      (dir_trk_bi_way_d5),
      .dir_trk_disp_valid_d6  (dir_trk_disp_valid_d6),
      .dir_trk_disp_d6        (dir_trk_disp_d6),
      .dir_trk_way_set_d5     (dir_trk_way_set_d5),
      .dir_trk_way_d5         (dir_trk_way_d5),
      .dir_trk_way_line_d5    (dir_trk_way_line_d5),
      .dir_trk_bi_valid_d6    (dir_trk_bi_valid_d6),
      .dir_trk_bi_d6          (dir_trk_bi_d6),
      .dir_snp_valid_d6       (dir_snp_valid_d6),
      .dir_snp_disp_d6        (dir_snp_disp_d6),
      .dir_bi_valid_d6        (dir_bi_valid_d6),
      .dir_bi_snp_d6          (dir_bi_snp_d6),
      .dir_mem_rd_valid_d6    (dir_mem_rd_valid_d6),
      .dir_mem_rd_d6          (dir_mem_rd_d6),
      .dir_mem_wdb_take_d6    (dir_mem_wdb_take_d6),
      .dir_mem_wdb_take_cls_d6(dir_mem_wdb_take_cls_d6),
      .dir_bi_walk_valid_d5   (dir_bi_walk_valid_d5),
      .dir_bi_walk_replay_d5  (dir_bi_walk_replay_d5),
      .dir_bi_walk_set_d5     (dir_bi_walk_set_d5),
      .dir_bi_walk_left_d5    (dir_bi_walk_left_d5),
      .dir_ctrl_ecc_valid     (dir_ctrl_ecc_valid),
      .dir_ctrl_ecc           (dir_ctrl_ecc),
      .ctrl_dir_inject_valid  (ctrl_dir_inject_valid),
      .ctrl_dir_inject        (ctrl_dir_inject),
      .dir_ctrl_inject_done   (dir_ctrl_inject_done)
  );

  lhn_bi_engine u_bi_engine (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .dir_bi_valid_d6      (dir_bi_valid_d6),
      .dir_bi_snp_d6        (dir_bi_snp_d6),
      .bi_snp_valid         (bi_snp_valid),
      .bi_snp_disp          (bi_snp_disp),
      .snp_bi_ready         (snp_bi_ready),
      .ctrl_bi_walk_valid   (ctrl_bi_walk_valid),
      .ctrl_bi_walk         (ctrl_bi_walk),
      .bi_ctrl_walk_ready   (bi_ctrl_walk_ready),
      .bi_ctrl_walk_done    (bi_ctrl_walk_done),
      .bi_trk_walk_valid    (bi_trk_walk_valid),
      .bi_trk_walk          (bi_trk_walk),
      .trk_bi_walk_ready    (trk_bi_walk_ready),
      .dir_bi_walk_valid_d5 (dir_bi_walk_valid_d5),
      .dir_bi_walk_replay_d5(dir_bi_walk_replay_d5),
      .dir_bi_walk_set_d5   (dir_bi_walk_set_d5),
      .dir_bi_walk_left_d5  (dir_bi_walk_left_d5),
      .trk_bi_walk_room     (trk_bi_walk_room),
      .trk_bi_walk_held     (trk_bi_walk_held),
      .trk_bi_walk_busy     (trk_bi_walk_busy),
      .mesh_hn_rsp_valid    (mesh_hn_rsp_valid)
  );

  lhn_snoop_issue u_snoop_issue (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .dir_snp_valid_d6      (dir_snp_valid_d6),
      .dir_snp_disp_d6       (dir_snp_disp_d6),
      .snp_trk_ready         (snp_trk_ready),
      .bi_snp_valid          (bi_snp_valid),
      .bi_snp_disp           (bi_snp_disp),
      .snp_bi_ready          (snp_bi_ready),
      .rsp_snp_ack_valid     (rsp_snp_ack_valid),
      .rsp_snp_ack_src       (rsp_snp_ack_src),
      .rsp_snp_ack_htag      (rsp_snp_ack_htag),
      .ctrl_snp_domain_mask  (ctrl_snp_domain_mask),
      .ctrl_snp_bcast_hold   (ctrl_snp_bcast_hold),
      .snp_ctrl_bcast_idle   (snp_ctrl_bcast_idle),
      .rsp_snp_bdone_valid   (rsp_snp_bdone_valid),
      .rsp_snp_bdone_slot    (rsp_snp_bdone_slot),
      .snp_trk_bcast_valid   (snp_trk_bcast_valid),
      .snp_trk_bcast_htag    (snp_trk_bcast_htag),
      .snp_trk_bcast_acks    (snp_trk_bcast_acks),
      .snp_trk_bdone_valid   (snp_trk_bdone_valid),
      .snp_trk_bdone_htag    (snp_trk_bdone_htag),
      .snp_ctrl_bcast_pending(snp_ctrl_bcast_pending),
      .snp_ctrl_named_pending(snp_ctrl_named_pending),
      .hn_mesh_snp_valid     (hn_mesh_snp_valid),
      .hn_mesh_snp_flit      (hn_mesh_snp_flit),
      .mesh_hn_snp_credit    (mesh_hn_snp_credit)
  );

  lhn_rsp_collect u_rsp_collect (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .dir_rsp_init_done    (dir_init_done),
      .mesh_hn_rsp_valid    (mesh_hn_rsp_valid),
      .mesh_hn_rsp_flit     (mesh_hn_rsp_flit),
      .hn_mesh_rsp_credit   (hn_mesh_rsp_credit),
      .mesh_hn_dat_valid    (mesh_hn_dat_valid),
      .mesh_hn_dat_flit     (mesh_hn_dat_flit),
      .hn_mesh_dat_credit   (hn_mesh_dat_credit),
      .rsp_trk_ack_valid    (rsp_trk_ack_valid),
      .rsp_trk_ack          (rsp_trk_ack),
      .rsp_trk_compack_valid(rsp_trk_compack_valid),
      .rsp_trk_compack_htag (rsp_trk_compack_htag),
      .rsp_trk_data_valid   (rsp_trk_data_valid),
      .rsp_trk_data_htag    (rsp_trk_data_htag),
      .rsp_trk_data_beat    (rsp_trk_data_beat),
      .rsp_mem_wdb_valid    (rsp_mem_wdb_valid),
      .rsp_mem_wdb_fill     (rsp_mem_wdb_fill),
      .rsp_snp_ack_valid    (rsp_snp_ack_valid),
      .rsp_snp_ack_src      (rsp_snp_ack_src),
      .rsp_snp_ack_htag     (rsp_snp_ack_htag),
      .rsp_snp_bdone_valid  (rsp_snp_bdone_valid),
      .rsp_snp_bdone_slot   (rsp_snp_bdone_slot)
  );

  lhn_mem_if u_mem_if (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .dir_mem_rd_valid_d6    (dir_mem_rd_valid_d6),
      .dir_mem_rd_d6          (dir_mem_rd_d6),
      .dir_mem_wdb_take_d6    (dir_mem_wdb_take_d6),
      .dir_mem_wdb_take_cls_d6(dir_mem_wdb_take_cls_d6),
      .mem_dir_wdb_avail      (mem_dir_wdb_avail),
      .mem_dir_wdb_slot       (mem_dir_wdb_slot),
      .rsp_mem_wdb_valid      (rsp_mem_wdb_valid),
      .rsp_mem_wdb_fill       (rsp_mem_wdb_fill),
      .mem_io_wdb_avail       (mem_io_wdb_avail),
      .mem_io_wdb_slot        (mem_io_wdb_slot),
      .io_mem_wdb_take        (io_mem_wdb_take),
      .io_mem_wdb_fill_valid  (io_mem_wdb_fill_valid),
      .io_mem_wdb_fill        (io_mem_wdb_fill),
      .mem_io_wdb_fill_ready  (mem_io_wdb_fill_ready),
      .mem_io_rdat_valid      (mem_io_rdat_valid),
      .mem_io_rdat            (mem_io_rdat),
      .amo_mem_wdb_fill_valid (amo_mem_wdb_fill_valid),
      .amo_mem_wdb_fill       (amo_mem_wdb_fill),
      .mem_amo_rdat_valid     (mem_amo_rdat_valid),
      .mem_amo_rdat_trk       (mem_amo_rdat_trk),
      .mem_amo_rdat_beat      (mem_amo_rdat_beat),
      .mem_amo_rdat_data      (mem_amo_rdat_data),
      .trk_mem_wr_valid       (trk_mem_wr_valid),
      .trk_mem_wr_req         (trk_mem_wr_req),
      .mem_trk_wr_ready       (mem_trk_wr_ready),
      .trk_mem_rd_valid       (trk_mem_rd_valid),
      .trk_mem_rd             (trk_mem_rd),
      .mem_trk_rd_ready       (mem_trk_rd_ready),
      .mem_trk_sent_valid     (mem_trk_sent_valid),
      .mem_trk_sent_trk       (mem_trk_sent_trk),
      .trk_mem_fetch_valid    (trk_mem_fetch_valid),
      .trk_mem_fetch          (trk_mem_fetch),
      .mem_trk_fetch_ready    (mem_trk_fetch_ready),
      .mem_out_dat_valid      (mem_out_dat_valid),
      .mem_out_dat_flit       (mem_out_dat_flit),
      .out_mem_dat_ready      (out_mem_dat_ready),
      .hn_mem_awvalid         (hn_mem_awvalid),
      .hn_mem_awid            (hn_mem_awid),
      .hn_mem_awaddr          (hn_mem_awaddr),
      .hn_mem_awlen           (hn_mem_awlen),
      .hn_mem_awsize          (hn_mem_awsize),
      .hn_mem_awburst         (hn_mem_awburst),
      .mem_hn_awready         (mem_hn_awready),
      .hn_mem_wvalid          (hn_mem_wvalid),
      .hn_mem_wdata           (hn_mem_wdata),
      .hn_mem_wstrb           (hn_mem_wstrb),
      .hn_mem_wlast           (hn_mem_wlast),
      .mem_hn_wready          (mem_hn_wready),
      .mem_hn_bvalid          (mem_hn_bvalid),
      .mem_hn_bid             (mem_hn_bid),
      .mem_hn_bresp           (mem_hn_bresp),
      .hn_mem_bready          (hn_mem_bready),
      .hn_mem_arvalid         (hn_mem_arvalid),
      .hn_mem_arid            (hn_mem_arid),
      .hn_mem_araddr          (hn_mem_araddr),
      .hn_mem_arlen           (hn_mem_arlen),
      .hn_mem_arsize          (hn_mem_arsize),
      .hn_mem_arburst         (hn_mem_arburst),
      .mem_hn_arready         (mem_hn_arready),
      .mem_hn_rvalid          (mem_hn_rvalid),
      .mem_hn_rid             (mem_hn_rid),
      .mem_hn_rdata           (mem_hn_rdata),
      .mem_hn_rresp           (mem_hn_rresp),
      .mem_hn_rlast           (mem_hn_rlast),
      .hn_mem_rready          (hn_mem_rready)
  );

  lhn_out_arb u_out_arb (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ing_out_rsp_valid (ing_out_rsp_valid),
      .ing_out_rsp_flit  (ing_out_rsp_flit),
      .out_ing_rsp_ready (out_ing_rsp_ready),
      .trk_out_rsp_valid (trk_out_rsp_valid),
      .trk_out_rsp_flit  (trk_out_rsp_flit),
      .out_trk_rsp_ready (out_trk_rsp_ready),
      .hn_mesh_rsp_valid (hn_mesh_rsp_valid),
      .hn_mesh_rsp_flit  (hn_mesh_rsp_flit),
      .mesh_hn_rsp_credit(mesh_hn_rsp_credit),
      .mem_out_dat_valid (mem_out_dat_valid),
      .mem_out_dat_flit  (mem_out_dat_flit),
      .out_mem_dat_ready (out_mem_dat_ready),
      .amo_out_dat_valid (amo_out_dat_valid),
      .amo_out_dat_flit  (amo_out_dat_flit),
      .out_amo_dat_ready (out_amo_dat_ready),
      .hn_mesh_dat_valid (hn_mesh_dat_valid),
      .hn_mesh_dat_flit  (hn_mesh_dat_flit),
      .mesh_hn_dat_credit(mesh_hn_dat_credit)
  );

  lhn_amo u_amo (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .trk_amo_alloc_valid   (trk_amo_alloc_valid),
      .trk_amo_alloc_trk     (trk_amo_alloc_trk),
      .trk_amo_alloc_gen     (trk_amo_alloc_gen),
      .trk_amo_alloc_req     (trk_amo_alloc_req),
      .trk_amo_slot          (trk_amo_slot),
      .trk_amo_send_ok       (trk_amo_send_ok),
      .mem_amo_rdat_valid    (mem_amo_rdat_valid),
      .mem_amo_rdat_trk      (mem_amo_rdat_trk),
      .mem_amo_rdat_beat     (mem_amo_rdat_beat),
      .mem_amo_rdat_data     (mem_amo_rdat_data),
      .amo_mem_wdb_fill_valid(amo_mem_wdb_fill_valid),
      .amo_mem_wdb_fill      (amo_mem_wdb_fill),
      .amo_out_dat_valid     (amo_out_dat_valid),
      .amo_out_dat_flit      (amo_out_dat_flit),
      .out_amo_dat_ready     (out_amo_dat_ready),
      .amo_trk_done_valid    (amo_trk_done_valid),
      .amo_trk_done_trk      (amo_trk_done_trk)
  );

  lhn_io_bridge u_io_bridge (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .io_hn_awvalid        (io_hn_awvalid),
      .io_hn_awid           (io_hn_awid),
      .io_hn_awaddr         (io_hn_awaddr),
      .io_hn_awlen          (io_hn_awlen),
      .io_hn_awsize         (io_hn_awsize),
      .io_hn_awburst        (io_hn_awburst),
      .hn_io_awready        (hn_io_awready),
      .io_hn_wvalid         (io_hn_wvalid),
      .io_hn_wdata          (io_hn_wdata),
      .io_hn_wstrb          (io_hn_wstrb),
      .io_hn_wlast          (io_hn_wlast),
      .hn_io_wready         (hn_io_wready),
      .hn_io_bvalid         (hn_io_bvalid),
      .hn_io_bid            (hn_io_bid),
      .hn_io_bresp          (hn_io_bresp),
      .io_hn_bready         (io_hn_bready),
      .io_hn_arvalid        (io_hn_arvalid),
      .io_hn_arid           (io_hn_arid),
      .io_hn_araddr         (io_hn_araddr),
      .io_hn_arlen          (io_hn_arlen),
      .io_hn_arsize         (io_hn_arsize),
      .io_hn_arburst        (io_hn_arburst),
      .hn_io_arready        (hn_io_arready),
      .hn_io_rvalid         (hn_io_rvalid),
      .hn_io_rid            (hn_io_rid),
      .hn_io_rdata          (hn_io_rdata),
      .hn_io_rresp          (hn_io_rresp),
      .hn_io_rlast          (hn_io_rlast),
      .io_hn_rready         (io_hn_rready),
      .io_trk_req_valid     (io_trk_req_valid),
      .io_trk_req           (io_trk_req),
      .trk_io_req_ready     (trk_io_req_ready),
      .trk_io_ready_valid   (trk_io_ready_valid),
      .trk_io_ready_tag     (trk_io_ready_tag),
      .io_trk_go_valid      (io_trk_go_valid),
      .io_trk_go_tag        (io_trk_go_tag),
      .trk_io_done_valid    (trk_io_done_valid),
      .trk_io_done_tag      (trk_io_done_tag),
      .mem_io_rdat_valid    (mem_io_rdat_valid),
      .mem_io_rdat          (mem_io_rdat),
      .mem_io_wdb_avail     (mem_io_wdb_avail),
      .mem_io_wdb_slot      (mem_io_wdb_slot),
      .io_mem_wdb_take      (io_mem_wdb_take),
      .io_mem_wdb_fill_valid(io_mem_wdb_fill_valid),
      .io_mem_wdb_fill      (io_mem_wdb_fill),
      .mem_io_wdb_fill_ready(mem_io_wdb_fill_ready)
  );

  lhn_ctrl u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .apb_hn_psel           (apb_hn_psel),
      .apb_hn_penable        (apb_hn_penable),
      .apb_hn_pwrite         (apb_hn_pwrite),
      .apb_hn_paddr          (apb_hn_paddr),
      .apb_hn_pwdata         (apb_hn_pwdata),
      .hn_apb_prdata         (hn_apb_prdata),
      .hn_apb_pready         (hn_apb_pready),
      .hn_apb_pslverr        (hn_apb_pslverr),
      .ctrl_irq              (hn_irq),
      .dir_init_done         (dir_init_done),
      .ctrl_dir_retired_ways (ctrl_dir_retired_ways),
      .dir_ctrl_ecc_valid    (dir_ctrl_ecc_valid),
      .dir_ctrl_ecc          (dir_ctrl_ecc),
      .ctrl_dir_inject_valid (ctrl_dir_inject_valid),
      .ctrl_dir_inject       (ctrl_dir_inject),
      .dir_ctrl_inject_done  (dir_ctrl_inject_done),
      .ctrl_trk_quota        (ctrl_trk_quota),
      .trk_ctrl_usage        (trk_ctrl_usage),
      .ctrl_ing_refuse       (ctrl_ing_refuse),
      .ctrl_query_core       (ctrl_query_core),
      .ing_ctrl_core_busy    (ing_ctrl_core_busy),
      .trk_ctrl_core_busy    (trk_ctrl_core_busy),
      .ctrl_snp_domain_mask  (ctrl_snp_domain_mask),
      .ctrl_snp_bcast_hold   (ctrl_snp_bcast_hold),
      .snp_ctrl_bcast_idle   (snp_ctrl_bcast_idle),
      .snp_ctrl_named_pending(snp_ctrl_named_pending),
      .snp_ctrl_bcast_pending(snp_ctrl_bcast_pending),
      .ctrl_bi_walk_valid    (ctrl_bi_walk_valid),
      .ctrl_bi_walk          (ctrl_bi_walk),
      .bi_ctrl_walk_ready    (bi_ctrl_walk_ready),
      .bi_ctrl_walk_done     (bi_ctrl_walk_done)
  );

endmodule
