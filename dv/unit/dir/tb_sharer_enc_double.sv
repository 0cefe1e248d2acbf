module lhn_sharer_enc
  import lhn_pkg::*;
(
    input  dir_issue_t              issue,
    input  logic                    hit,
    input  dir_shr_t                shr,
    input  logic         [WdbW-1:0] slot,
    output logic                    entry_write,
    output logic                    entry_keep,
    output logic                    alloc,
    output dir_shr_t                shr_next,
    output logic                    snp_valid,
    output snp_disp_t               snp,
    output logic                    mem_read,
    output mem_rd_disp_t            mem_rd,
    output logic         [AckW-1:0] acks,
    output logic                    need_slot,
    output ans_e                    answer,
    output grant_e                  state,
    output logic                    comp_follows
);

  tb_dir_pkg::enc_out_t out;

  assign out = tb_dir_pkg::enc_double(issue, hit, shr, slot);
  assign entry_write = out.entry_write;
  assign entry_keep = out.entry_keep;
  assign alloc = out.alloc;
  assign shr_next = out.shr_next;
  assign snp_valid = out.snp_valid;
  assign snp = out.snp;
  assign mem_read = out.mem_read;
  assign mem_rd = out.mem_rd;
  assign acks = out.acks;
  assign need_slot = out.need_slot;
  assign answer = out.answer;
  assign state = out.state;
  assign comp_follows = out.comp_follows;

endmodule
