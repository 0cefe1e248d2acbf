rtl/lhn_pkg.sv
rtl/lhn_rst_sync.sv
rtl/lhn_fifo.sv
rtl/lhn_rr_arb.sv
rtl/lhn_top.sv
