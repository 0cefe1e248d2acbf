// one pool or counter of a unit of the slice, bound by module name so that the end-of-test check
// does not depend on instance paths
module lhn_tb_slice_probe
  import lhn_tb_pkg::*;
#(
    parameter probe_e      Kind  = PROBE_SNOOP_CREDITS,
    parameter int unsigned Width = 1
) (
    input logic [Width-1:0] value
);

  initial begin
    probe_width[Kind] = Width;
    probe_count[Kind]++;
  end

  always_comb probe_value[Kind] = ProbeW'(value);

endmodule

bind lhn_snoop_issue lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_SNOOP_CREDITS),
    .Width($bits(credit_q))
) u_probe_snoop_credits (
    .value(credit_q)
);

bind lhn_snoop_issue lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_BCAST_SLOTS),
    .Width($bits(bslot_busy_q))
) u_probe_bcast_slots (
    .value(bslot_busy_q)
);

bind lhn_out_arb lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_RSP_CREDITS),
    .Width($bits(rsp_credit_q))
) u_probe_rsp_credits (
    .value(rsp_credit_q)
);

bind lhn_out_arb lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_DAT_CREDITS),
    .Width($bits(dat_credit_q))
) u_probe_dat_credits (
    .value(dat_credit_q)
);

bind lhn_trk_pool lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_TRACKERS),
    .Width($bits(trk_valid_q))
) u_probe_trackers (
    .value(trk_valid_q)
);

bind lhn_trk_pool lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_SPARE_VALID),
    .Width($bits(spare_valid_q))
) u_probe_spare_valid (
    .value(spare_valid_q)
);

bind lhn_trk_pool lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_SPARE_TRACKER),
    .Width($bits(spare_trk_q))
) u_probe_spare_tracker (
    .value(spare_trk_q)
);

bind lhn_trk_lock lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_COMPLETIONS),
    .Width($bits(cmp_valid_q))
) u_probe_completions (
    .value(cmp_valid_q)
);

bind lhn_ing_grant_buf lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_GRANT_BUFFER),
    .Width($bits(count_q))
) u_probe_grant_buffer (
    .value(count_q)
);

bind lhn_mem_wr_alloc lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_WDB_FREE),
    .Width($bits(free_q))
) u_probe_wdb_free (
    .value(free_q)
);

bind lhn_mem_wr_order lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_WRITES_LIVE),
    .Width($bits(live_q))
) u_probe_writes_live (
    .value(live_q)
);

bind lhn_mem_rd lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_READ_SPILL),
    .Width($bits(spill_count))
) u_probe_read_spill (
    .value(spill_count)
);

bind lhn_mem_rd lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_READ_OUT),
    .Width($bits(out_count))
) u_probe_read_out (
    .value(out_count)
);

bind lhn_mem_rd lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_READS_WAITING),
    .Width($bits(wait_valid_q))
) u_probe_reads_waiting (
    .value(wait_valid_q)
);

bind lhn_io_wr lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_IO_WRITE_OPS),
    .Width($bits(op_valid_q))
) u_probe_io_write_ops (
    .value(op_valid_q)
);

bind lhn_io_rd lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_IO_READ_OPS),
    .Width($bits(op_busy_q))
) u_probe_io_read_ops (
    .value(op_busy_q)
);

bind lhn_io_rd lhn_tb_slice_probe #(
    .Kind (lhn_tb_pkg::PROBE_IO_READ_BURSTS),
    .Width($bits(valid_q))
) u_probe_io_read_bursts (
    .value(valid_q)
);
