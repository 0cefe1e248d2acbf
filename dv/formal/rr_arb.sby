# unbounded: abc pdr
[tasks]
w4
w5

[options]
mode prove

[engines]
abc pdr

[script]
w4: read_slang lhn_rr_pick.sv lhn_rr_arb.sv lhn_rr_arb_fv.sv --top lhn_rr_arb_fv -G Width=4
w5: read_slang lhn_rr_pick.sv lhn_rr_arb.sv lhn_rr_arb_fv.sv --top lhn_rr_arb_fv -G Width=5
prep -top lhn_rr_arb_fv

[files]
../../rtl/lhn_rr_pick.sv
../../rtl/lhn_rr_arb.sv
lhn_rr_arb_fv.sv
