CTRL_FILES := rtl/lhn_pkg.sv rtl/lhn_fifo.sv rtl/lhn_ctrl_seq.sv rtl/lhn_ctrl.sv \
	rtl/lhn_ctrl_chk.sv rtl/lhn_ctrl_seq_chk.sv dv/unit/ctrl/tb_ctrl.sv

# reset values, access rules and every write refusal, an access in the first cycle after reset
TESTS += ctrl_regs
ctrl_regs_TOP := tb_ctrl
ctrl_regs_BUILD := ctrl_tb
ctrl_regs_FILES := $(CTRL_FILES)
ctrl_regs_ARGS := +name=ctrl_regs +test=regs +seed=1

# leaves and joins against lagging busy signals, named snoops and broadcasts in flight,
# every core but the last leaving, reset in the middle of a leave
TESTS += ctrl_domain
ctrl_domain_TOP := tb_ctrl
ctrl_domain_BUILD := ctrl_tb
ctrl_domain_FILES := $(CTRL_FILES)
ctrl_domain_ARGS := +name=ctrl_domain +test=domain +seed=2

# walks in the order their writes were accepted, writes during the directory clear,
# way retirement during a sweep, reset during a sweep
TESTS += ctrl_walk
ctrl_walk_TOP := tb_ctrl
ctrl_walk_BUILD := ctrl_tb
ctrl_walk_FILES := $(CTRL_FILES)
ctrl_walk_ARGS := +name=ctrl_walk +test=walk +seed=3

# error counters and log, clears in the cycle of an error, injection, interrupt timing
TESTS += ctrl_ecc
ctrl_ecc_TOP := tb_ctrl
ctrl_ecc_BUILD := ctrl_tb
ctrl_ecc_FILES := $(CTRL_FILES)
ctrl_ecc_ARGS := +name=ctrl_ecc +test=ecc +seed=4

# random accesses, error reports, injection reports and walk ends against a model of the map
TESTS += ctrl_random
ctrl_random_TOP := tb_ctrl
ctrl_random_BUILD := ctrl_tb
ctrl_random_FILES := $(CTRL_FILES)
ctrl_random_ARGS := +name=ctrl_random +test=random +seed=5

# the control block with the real snoop issue: cores leave and join while named snoops and
# broadcasts are in flight
TESTS += ctrl_snp
ctrl_snp_TOP := tb_ctrl_snp
ctrl_snp_FILES := rtl/lhn_pkg.sv rtl/lhn_fifo.sv rtl/lhn_rr_pick.sv rtl/lhn_rr_arb.sv rtl/lhn_ctrl_seq.sv \
	rtl/lhn_ctrl.sv rtl/lhn_snoop_issue.sv rtl/lhn_ctrl_chk.sv rtl/lhn_ctrl_seq_chk.sv \
	rtl/lhn_snoop_issue_chk.sv dv/unit/ctrl/tb_ctrl_snp.sv
ctrl_snp_ARGS := +name=ctrl_snp +seed=6
