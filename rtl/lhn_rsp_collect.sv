module lhn_rsp_collect
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dir_rsp_init_done,

    // mesh response and data in
    input  logic       mesh_hn_rsp_valid,
    input  rspi_flit_t mesh_hn_rsp_flit,
    output logic       hn_mesh_rsp_credit,
    input  logic       mesh_hn_dat_valid,
    input  dat_flit_t  mesh_hn_dat_flit,
    output logic       hn_mesh_dat_credit,

    // trackers
    output logic                 rsp_trk_ack_valid,
    output snp_ack_t             rsp_trk_ack,
    output logic                 rsp_trk_compack_valid,
    output logic     [HtagW-1:0] rsp_trk_compack_htag,
    output logic                 rsp_trk_data_valid,
    output logic     [HtagW-1:0] rsp_trk_data_htag,
    output logic                 rsp_trk_data_beat,

    // write data buffer
    output logic      rsp_mem_wdb_valid,
    output wdb_fill_t rsp_mem_wdb_fill,

    // snoop issue
    output logic              rsp_snp_ack_valid,
    output logic [ CoreW-1:0] rsp_snp_ack_src,
    output logic [ HtagW-1:0] rsp_snp_ack_htag,
    output logic              rsp_snp_bdone_valid,
    output logic [BslotW-1:0] rsp_snp_bdone_slot
);

  logic                     init_seen_q;
  logic                     init_start;
  logic                     rsp_valid_r1;
  logic                     dat_valid_r1;

  rspi_flit_t               rsp_flit_r1;
  // data for the home needs only its slot, beat, tag and payload
  /* verilator lint_off UNUSEDSIGNAL */
  dat_flit_t                dat_flit_r1;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                     dat_to_home;
  logic       [CreditW-1:0] rsp_owed_q;
  logic       [CreditW-1:0] rsp_owed_sum;
  logic                     rsp_credit_q;
  logic       [CreditW-1:0] dat_owed_q;
  logic       [CreditW-1:0] dat_owed_sum;
  logic                     dat_credit_q;

  // input registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_r1 <= 1'b0;
      dat_valid_r1 <= 1'b0;
    end else begin
      rsp_valid_r1 <= mesh_hn_rsp_valid;
      dat_valid_r1 <= mesh_hn_dat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mesh_hn_rsp_valid) begin
      rsp_flit_r1 <= mesh_hn_rsp_flit;
    end
    if (mesh_hn_dat_valid) begin
      dat_flit_r1 <= mesh_hn_dat_flit;
    end
  end

  // response routing
  assign rsp_trk_ack_valid = rsp_valid_r1 && (rsp_flit_r1.op == RSPI_SNP_ACK);
  assign rsp_trk_ack.htag = rsp_flit_r1.htag;
  assign rsp_trk_ack.src = rsp_flit_r1.src;
  assign rsp_trk_ack.held = rsp_flit_r1.held;
  assign rsp_trk_ack.evict_pending = rsp_flit_r1.evict_pending;
  assign rsp_trk_ack.data_follows = rsp_flit_r1.data_follows;
  assign rsp_snp_ack_valid = rsp_trk_ack_valid;
  assign rsp_snp_ack_src = rsp_flit_r1.src;
  assign rsp_snp_ack_htag = rsp_flit_r1.htag;
  assign rsp_snp_bdone_valid = rsp_valid_r1 && (rsp_flit_r1.op == RSPI_BCAST_DONE);
  assign rsp_snp_bdone_slot = rsp_flit_r1.bslot;
  assign rsp_trk_compack_valid = rsp_valid_r1 && (rsp_flit_r1.op == RSPI_COMP_ACK);
  assign rsp_trk_compack_htag = rsp_flit_r1.htag;

  // data routing
  assign dat_to_home = (dat_flit_r1.op == DAT_SNOOP) || (dat_flit_r1.op == DAT_WRITEBACK);
  assign rsp_mem_wdb_valid = dat_valid_r1 && dat_to_home;
  assign rsp_mem_wdb_fill.slot = dat_flit_r1.slot;
  assign rsp_mem_wdb_fill.beat = dat_flit_r1.beat;
  assign rsp_mem_wdb_fill.strb = '1;
  assign rsp_mem_wdb_fill.data = dat_flit_r1.data;
  assign rsp_trk_data_valid = rsp_mem_wdb_valid;
  assign rsp_trk_data_htag = dat_flit_r1.htag;
  assign rsp_trk_data_beat = dat_flit_r1.beat;

  // credits: initial ones after directory init, then one per flit sunk
  assign init_start = dir_rsp_init_done && !init_seen_q;
  assign rsp_owed_sum = rsp_owed_q + CreditW'(mesh_hn_rsp_valid) +
      (init_start ? CreditW'(RspInCredits) : '0);
  assign dat_owed_sum = dat_owed_q + CreditW'(mesh_hn_dat_valid) +
      (init_start ? CreditW'(DatInCredits) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q  <= 1'b0;
      rsp_owed_q   <= '0;
      rsp_credit_q <= 1'b0;
      dat_owed_q   <= '0;
      dat_credit_q <= 1'b0;
    end else begin
      if (init_start) begin
        init_seen_q <= 1'b1;
      end
      rsp_credit_q <= (rsp_owed_sum != '0);
      rsp_owed_q   <= rsp_owed_sum - CreditW'(rsp_owed_sum != '0);
      dat_credit_q <= (dat_owed_sum != '0);
      dat_owed_q   <= dat_owed_sum - CreditW'(dat_owed_sum != '0);
    end
  end

  assign hn_mesh_rsp_credit = rsp_credit_q;
  assign hn_mesh_dat_credit = dat_credit_q;

endmodule
