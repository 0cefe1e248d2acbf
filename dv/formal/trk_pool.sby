# tracker pool, 32 trackers
# unbounded: k-induction of depth 2
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang lhn_pkg.sv lhn_trk_pool.sv lhn_trk_pool_fv.sv --top lhn_trk_pool_fv
prep -top lhn_trk_pool_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_trk_pool.sv
lhn_trk_pool_fv.sv
