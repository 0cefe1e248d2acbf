# snoop credits, broadcast slots, the requester fields of every flit and a dispatch queue
# entry for every operation issued while ready
# unbounded: k-induction of depth 3
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang lhn_pkg.sv lhn_fifo.sv lhn_rr_pick.sv lhn_rr_arb.sv lhn_snoop_issue.sv lhn_snoop_issue_fv.sv --top lhn_snoop_issue_fv
prep -top lhn_snoop_issue_fv

[files]
../../rtl/lhn_pkg.sv
../../rtl/lhn_fifo.sv
../../rtl/lhn_rr_pick.sv
../../rtl/lhn_rr_arb.sv
../../rtl/lhn_snoop_issue.sv
lhn_snoop_issue_fv.sv
