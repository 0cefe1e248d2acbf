# atomic unit arithmetic
# alu: unbounded, k-induction of depth 6, from the operand stage to the fill and result row
# unit: unbounded, k-induction of depth 6, from allocation to the fill and the result beat
# cover: a result of each size is reached
[tasks]
alu
unit
cover

[options]
alu: mode prove
alu: depth 6
unit: mode prove
unit: depth 6
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
alu: read_slang lhn_pkg.sv lhn_fifo.sv lhn_ram_1r1w.sv lhn_rr_pick.sv lhn_rr_arb.sv lhn_amo.sv lhn_amo_fv.sv --top lhn_amo_fv -G CheckUnit=0
~alu: read_slang lhn_pkg.sv lhn_fifo.sv lhn_ram_1r1w.sv lhn_rr_pick.sv lhn_rr_arb.sv lhn_amo.sv lhn_amo_fv.sv --top lhn_amo_fv -G CheckAlu=0
prep -flatten -top lhn_amo_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_fifo.sv
../../rtl/lhn_ram_1r1w.sv
../../rtl/lhn_rr_pick.sv
../../rtl/lhn_rr_arb.sv
../../rtl/lhn_amo.sv
lhn_amo_fv.sv
