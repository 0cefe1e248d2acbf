# directory entry updates against the cores that hold the line, six cores
# unbounded: k-induction of depth 2
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang lhn_pkg.sv lhn_sharer_enc.sv lhn_sharer_enc_fv.sv --top lhn_sharer_enc_fv
prep -top lhn_sharer_enc_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_sharer_enc.sv
lhn_sharer_enc_fv.sv
