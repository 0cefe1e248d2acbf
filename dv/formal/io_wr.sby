# same-id write order and write responses of the i/o bridge, 4 operation numbers, 4 bursts, 2 ids
# prove: unbounded, k-induction of depth 3
# cover: a refused burst answered, a go behind a done write of its id, a second B of an id
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang lhn_pkg.sv lhn_fifo.sv lhn_rr_pick.sv lhn_rr_arb.sv lhn_io_wr.sv lhn_io_wr_fv.sv --top lhn_io_wr_fv
prep -flatten -top lhn_io_wr_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_fifo.sv
../../rtl/lhn_rr_pick.sv
../../rtl/lhn_rr_arb.sv
../../rtl/lhn_io_wr.sv
lhn_io_wr_fv.sv
