# tracker pool, 8 trackers with reserves of 2 core, 1 I/O and 2 eviction and the last eviction
# tracker kept from back-invalidations
# prove: unbounded, k-induction of depth 1
# cover: a full pool, and the spare offered with no tracker left, within depth 12
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang lhn_pkg.sv lhn_trk_pool.sv lhn_trk_pool_fv.sv --top lhn_trk_pool_fv
prep -flatten -top lhn_trk_pool_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_trk_pool.sv
lhn_trk_pool_fv.sv
