# credits: unbounded, k-induction of depth 4
# order: unbounded, abc pdr
[tasks]
credits
order

[options]
mode prove
credits: depth 4

[engines]
credits: smtbmc yices
order: abc pdr

[script]
credits: read_slang lhn_pkg.sv lhn_rr_pick.sv lhn_rr_arb.sv lhn_out_arb.sv lhn_out_arb_fv.sv --top lhn_out_arb_fv -G CheckOrder=0
order: read_slang lhn_pkg.sv lhn_rr_pick.sv lhn_rr_arb.sv lhn_out_arb.sv lhn_out_arb_fv.sv --top lhn_out_arb_fv -G CheckCredits=0
prep -top lhn_out_arb_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_rr_pick.sv
../../rtl/lhn_rr_arb.sv
../../rtl/lhn_out_arb.sv
lhn_out_arb_fv.sv
