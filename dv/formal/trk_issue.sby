# re-issue wait of the tracker issue unit
# starve: cover, depth 30, a loop in which a waiting re-issue is never staged
[tasks]
starve

[options]
starve: mode cover
starve: depth 30
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
starve: read_slang lhn_pkg.sv lhn_rr_pick.sv lhn_rr_arb.sv lhn_trk_issue.sv lhn_trk_issue_fv.sv --top lhn_trk_issue_fv -G CheckBound=0 -G CoverStarve=1
prep -flatten -top lhn_trk_issue_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_rr_pick.sv
../../rtl/lhn_rr_arb.sv
../../rtl/lhn_trk_issue.sv
lhn_trk_issue_fv.sv
