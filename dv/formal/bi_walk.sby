# pass pacing of the back-invalidation walk
# unbounded: abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang lhn_pkg.sv lhn_fifo.sv lhn_bi_walk.sv lhn_bi_walk_fv.sv --top lhn_bi_walk_fv
prep -top lhn_bi_walk_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_fifo.sv
../../rtl/lhn_bi_walk.sv
lhn_bi_walk_fv.sv
