# write data buffer lines
# offers: unbounded, k-induction of depth 4, 32 lines
# aw: bounded, depth 16, 4 lines
[tasks]
offers
aw

[options]
offers: mode prove
offers: depth 4
aw: mode bmc
aw: depth 16

[engines]
offers: smtbmc yices
aw: smtbmc bitwuzla

[script]
offers: read_slang lhn_pkg.sv lhn_fifo.sv lhn_ram_1r1w.sv lhn_mem_wr_alloc.sv lhn_mem_wr_order.sv lhn_mem_wr_buf.sv lhn_mem_wr.sv lhn_mem_wr_fv.sv --top lhn_mem_wr_fv -G CheckAw=0
aw: read_slang lhn_pkg.sv lhn_fifo.sv lhn_ram_1r1w.sv lhn_mem_wr_alloc.sv lhn_mem_wr_order.sv lhn_mem_wr_buf.sv lhn_mem_wr.sv lhn_mem_wr_fv.sv --top lhn_mem_wr_fv -G Lines=4
prep -flatten -top lhn_mem_wr_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_fifo.sv
../../rtl/lhn_ram_1r1w.sv
../../rtl/lhn_mem_wr_alloc.sv
../../rtl/lhn_mem_wr_order.sv
../../rtl/lhn_mem_wr_buf.sv
../../rtl/lhn_mem_wr.sv
lhn_mem_wr_fv.sv
