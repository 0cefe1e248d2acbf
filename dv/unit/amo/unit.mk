AMO_FILES := rtl/lhn_pkg.sv rtl/lhn_fifo.sv rtl/lhn_rr_pick.sv rtl/lhn_rr_arb.sv rtl/lhn_ram_1r1w.sv rtl/lhn_amo.sv \
	rtl/lhn_amo_chk.sv dv/unit/amo/tb_amo.sv

# every operation at both sizes, edge values, back-to-back beats with result backpressure
TESTS += amo_alu
amo_alu_TOP   := tb_amo
amo_alu_BUILD := amo
amo_alu_FILES := $(AMO_FILES)
amo_alu_ARGS  := +seed=1 +name=amo_alu

TESTS += amo_alu_s2
amo_alu_s2_TOP   := tb_amo
amo_alu_s2_BUILD := amo
amo_alu_s2_FILES := $(AMO_FILES)
amo_alu_s2_ARGS  := +seed=2 +name=amo_alu_s2

# atomic and i/o phases of one tracker, every flow of the home action tables
TESTS += trk_home
trk_home_TOP   := tb_trk_home
trk_home_FILES := rtl/lhn_pkg.sv rtl/lhn_rr_pick.sv rtl/lhn_rr_arb.sv rtl/lhn_trk_home.sv rtl/lhn_trk_home_chk.sv \
	dv/unit/amo/tb_trk_home.sv
trk_home_ARGS  := +seed=1 +name=trk_home

# atomic results beside saturated and scarce-credit read data on data-out
TESTS += out_amo
out_amo_TOP   := tb_out_amo
out_amo_BUILD := out_amo
out_amo_FILES := rtl/lhn_pkg.sv rtl/lhn_rr_pick.sv rtl/lhn_rr_arb.sv rtl/lhn_out_arb.sv rtl/lhn_out_arb_chk.sv \
	dv/unit/amo/tb_out_amo.sv
out_amo_ARGS  := +seed=1 +name=out_amo

# results back to back while data-out credits return one at a time
TESTS += out_amo_starve
out_amo_starve_TOP   := tb_out_amo
out_amo_starve_BUILD := out_amo
out_amo_starve_FILES := $(out_amo_FILES)
out_amo_starve_ARGS  := +seed=2 +name=out_amo_starve +starve
