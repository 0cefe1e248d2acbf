# tracker pool, 8 trackers with reserves of 2 core, 1 I/O and 2 eviction and the last eviction
# tracker kept from back-invalidations; the keep tasks keep the last two of an eviction reserve
# of three, so that a spare behind one eviction tracker lies beyond the keep rule at the
# reserve quota
# prove: unbounded, k-induction of depth 1
# cover: a full pool, the spare offered with no tracker left, a spare taken, held and given
# back at the eviction reserve, the spare taken beside notices that hold the quota less one,
# and the spare taken beyond a lowered quota, within depth 12
[tasks]
prove
cover
prove_keep
cover_keep

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
prove_keep: mode prove
prove_keep: depth 1
cover_keep: mode cover
cover_keep: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang lhn_pkg.sv lhn_trk_pool.sv lhn_trk_pool_fv.sv --top lhn_trk_pool_fv
cover: read_slang lhn_pkg.sv lhn_trk_pool.sv lhn_trk_pool_fv.sv --top lhn_trk_pool_fv
prove_keep: read_slang lhn_pkg.sv lhn_trk_pool.sv lhn_trk_pool_fv.sv --top lhn_trk_pool_fv -G EvictReserve=3 -G EvictKeep=2
cover_keep: read_slang lhn_pkg.sv lhn_trk_pool.sv lhn_trk_pool_fv.sv --top lhn_trk_pool_fv -G EvictReserve=3 -G EvictKeep=2
prep -flatten -top lhn_trk_pool_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_trk_pool.sv
lhn_trk_pool_fv.sv
