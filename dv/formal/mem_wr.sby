# write data buffer lines
# bounded: depth 10
[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang lhn_pkg.sv lhn_fifo.sv lhn_ram_1r1w.sv lhn_mem_wr.sv lhn_mem_wr_fv.sv --top lhn_mem_wr_fv
prep -top lhn_mem_wr_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_fifo.sv
../../rtl/lhn_ram_1r1w.sv
../../rtl/lhn_mem_wr.sv
lhn_mem_wr_fv.sv
