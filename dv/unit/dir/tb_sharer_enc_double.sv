module lhn_sharer_enc
  import lhn_pkg::*;
(
    input  dir_issue_t                            issue,
    input  logic                                  hit,
    input  dir_shr_t                              shr,
    input  logic                                  unknown_tag,
    input  logic         [   WdbW-1:0]            slot,
    output logic                                  entry_write,
    output logic                                  entry_keep,
    output logic                                  alloc,
    output dir_shr_t                              shr_next,
    output logic                                  snp_valid,
    output snp_disp_t                             snp,
    output logic                                  mem_read,
    output logic                                  mem_defer,
    output mem_rd_disp_t                          mem_rd,
    output logic         [   AckW-1:0]            acks,
    output logic                                  need_slot,
    output ans_e                                  answer,
    output grant_e                                state,
    output logic                                  comp_follows,
    output bcast_e                                bcast,
    output logic                                  owner_valid,
    output logic         [  CoreW-1:0]            owner,
    output logic         [NumPtrs-1:0]            inv_valid,
    output logic         [NumPtrs-1:0][CoreW-1:0] inv_core
);

  tb_dir_pkg::enc_out_t out;

  assign out = tb_dir_pkg::enc_double(issue, hit, shr, unknown_tag, slot);
  assign entry_write = out.entry_write;
  assign entry_keep = out.entry_keep;
  assign alloc = out.alloc;
  assign shr_next = out.shr_next;
  assign snp_valid = out.snp_valid;
  assign snp = out.snp;
  assign mem_read = out.mem_read;
  assign mem_defer = out.mem_defer;
  assign mem_rd = out.mem_rd;
  assign acks = out.acks;
  assign need_slot = out.need_slot;
  assign answer = out.answer;
  assign state = out.state;
  assign comp_follows = out.comp_follows;
  assign bcast = out.bcast;
  assign owner_valid = out.owner_valid;
  assign owner = out.owner;
  assign inv_valid = out.inv_valid;
  assign inv_core = out.inv_core;

endmodule
