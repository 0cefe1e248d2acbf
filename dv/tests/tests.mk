# top-level tests, all on one tb_top build
RTL_LIST ?= rtl/lhn.f
CHK_LIST ?= rtl/lhn_chk.f
REF_CHK_PKG ?= dv/ref/lhn_tb_chk_pkg.sv
REF_MODEL ?= dv/ref/lhn_ref_model.sv
REF_TESTS ?= dv/ref/lhn_directed_tests.sv

TB_FILES = $(shell sed -e 's/\#.*//' $(RTL_LIST) 2>/dev/null) \
	$(shell sed -e 's/\#.*//' $(CHK_LIST) 2>/dev/null) \
	dv/tb/lhn_tb_pkg.sv \
	$(REF_CHK_PKG) \
	dv/tb/lhn_tb_core.sv \
	dv/tb/lhn_tb_mesh.sv \
	dv/tb/lhn_tb_axi_mem.sv \
	dv/tb/lhn_tb_io.sv \
	dv/tb/lhn_tb_apb.sv \
	$(REF_MODEL) \
	$(REF_TESTS) \
	dv/tb/tb_top.sv

$(BUILD)/sim/top/sim: dv/tests/lhn_top_tests.svh

TESTS += top_smoke
top_smoke_TOP   := tb_top
top_smoke_BUILD := top
top_smoke_FILES = $(TB_FILES)
top_smoke_ARGS  := +test=smoke +name=top_smoke

TESTS += top_random_1
top_random_1_TOP   := tb_top
top_random_1_BUILD := top
top_random_1_FILES = $(TB_FILES)
top_random_1_ARGS  := +test=random +seed=1 +name=top_random_1

TESTS += top_random_2
top_random_2_TOP   := tb_top
top_random_2_BUILD := top
top_random_2_FILES = $(TB_FILES)
top_random_2_ARGS  := +test=random +seed=2 +name=top_random_2

TESTS += top_random_3
top_random_3_TOP   := tb_top
top_random_3_BUILD := top
top_random_3_FILES = $(TB_FILES)
top_random_3_ARGS  := +test=random +seed=3 +name=top_random_3

TESTS += top_idle_latency
top_idle_latency_TOP   := tb_top
top_idle_latency_BUILD := top
top_idle_latency_FILES = $(TB_FILES)
top_idle_latency_ARGS  := +test=idle_latency +name=top_idle_latency

TESTS += top_read_bw
top_read_bw_TOP   := tb_top
top_read_bw_BUILD := top
top_read_bw_FILES = $(TB_FILES)
top_read_bw_ARGS  := +test=read_bw +name=top_read_bw

TESTS += top_reset
top_reset_TOP   := tb_top
top_reset_BUILD := top
top_reset_FILES = $(TB_FILES)
top_reset_ARGS  := +test=reset +seed=1 +name=top_reset

TESTS += top_apb
top_apb_TOP   := tb_top
top_apb_BUILD := top
top_apb_FILES = $(TB_FILES)
top_apb_ARGS  := +test=apb +name=top_apb

# directed protocol tests on the same build
-include dv/ref/ref_tests.mk
