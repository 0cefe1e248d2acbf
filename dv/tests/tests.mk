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
	dv/tb/lhn_tb_core_pkg.sv \
	dv/tb/lhn_tb_core.sv \
	dv/tb/lhn_tb_mesh.sv \
	dv/tb/lhn_tb_axi_mem.sv \
	dv/tb/lhn_tb_io.sv \
	dv/tb/lhn_tb_apb.sv \
	$(REF_MODEL) \
	dv/ref/lhn_tb_wait_chk.sv \
	$(REF_TESTS) \
	dv/tb/tb_top.sv

$(BUILD)/sim/top/sim: dv/tests/lhn_top_tests.svh dv/tests/lhn_counted_tests.svh \
	dv/tests/lhn_mix_tests.svh dv/tests/lhn_hot_set_tests.svh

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

# counted broadcast, full-ack mode and their races
TOP_DIRECTED := cnt_cross_before cnt_cross_during cnt_cross_after cnt_cross_upgrade \
	cnt_cross_owned full_cross_before full_cross_during full_cross_after full_cross_wb \
	full_cross_own cnt_fallback cnt_backinv notice_s2 owner_wb owner_wb_late requester_wb \
	requester_wb_upgrade late_bcast unk_rs_s unk_rs_m unk_rs_o unk_ru_s unk_ru_m unk_ru_o \
	unk_evict_s unk_evict_e unk_evict_o unk_wb_m unk_wb_o cex_shortcut_counted \
	cex_shortcut_unknown

define top_directed
TESTS += top_$(1)
top_$(1)_TOP   := tb_top
top_$(1)_BUILD := top
top_$(1)_FILES = $$(TB_FILES)
top_$(1)_ARGS  := +test=$(1) +seed=1 +name=top_$(1)
endef

$(foreach t,$(TOP_DIRECTED),$(eval $(call top_directed,$(t))))

# workload mix on fixed seeds, with mesh reordering and memory backpressure
define top_mix
TESTS += top_mix_$(1)
top_mix_$(1)_TOP   := tb_top
top_mix_$(1)_BUILD := top
top_mix_$(1)_FILES = $$(TB_FILES)
top_mix_$(1)_ARGS  := +test=mix +seed=$(1) +name=top_mix_$(1)
endef

$(foreach k,1 2 3 4,$(eval $(call top_mix,$(k))))

# the mix generator with its write steering driven by broadcasts seen at the port only, which
# piles ReadUniques onto one wide line on these seeds, beyond the workload mix, so the line is
# held to the wait rule of a line instead of the 2,000-cycle bound
define top_hot_line
TESTS += top_hot_line_$(1)
top_hot_line_$(1)_TOP   := tb_top
top_hot_line_$(1)_BUILD := top
top_hot_line_$(1)_FILES = $$(TB_FILES)
top_hot_line_$(1)_ARGS  := +test=mix +seed=$(1) +steer_seen +wait_rule_only +name=top_hot_line_$(1)
endef

$(foreach k,1 4,$(eval $(call top_hot_line,$(k))))

# many cores on the lines of one directory set beside random traffic, on two seeds
define top_hot_set
TESTS += top_hot_set$(2)
top_hot_set$(2)_TOP   := tb_top
top_hot_set$(2)_BUILD := top
top_hot_set$(2)_FILES = $$(TB_FILES)
top_hot_set$(2)_ARGS  := +test=hot_set +seed=$(1) +name=top_hot_set$(2)
endef

$(eval $(call top_hot_set,1,))
$(eval $(call top_hot_set,2,_2))

# way-retirement sweep and leave scan under random traffic, started through the APB port
$(BUILD)/sim/top/sim: dv/tests/lhn_walk_tests.svh

TESTS += top_walk_sweep
top_walk_sweep_TOP   := tb_top
top_walk_sweep_BUILD := top
top_walk_sweep_FILES = $(TB_FILES)
top_walk_sweep_ARGS  := +test=walk_sweep +seed=1 +name=top_walk_sweep

TESTS += top_walk_scan
top_walk_scan_TOP   := tb_top
top_walk_scan_BUILD := top
top_walk_scan_FILES = $(TB_FILES)
top_walk_scan_ARGS  := +test=walk_scan +seed=1 +name=top_walk_scan

# directed protocol tests on the same build
include dv/ref/ref_tests.mk

# reconfiguration, load and directory error tests
$(BUILD)/sim/top/sim: dv/tests/lhn_reconf_tests.svh dv/tests/lhn_load_tests.svh \
	dv/tests/lhn_ecc_tests.svh

TOP_RECONF := reconf_ref_selftest reconf_regs reconf_leave_bcast reconf_leave_chain \
	reconf_join_counted reconf_join_full reconf_retire_traffic reconf_retire_multi \
	reconf_walks_together reconf_quota reconf_reset_sweep reconf_reset_leave load_saturation \
	load_undisturbed load_sweep load_leave ecc_corr ecc_uncorr_shr ecc_uncorr_tag ecc_reset

$(foreach t,$(TOP_RECONF),$(eval $(call top_directed,$(t))))

define top_seeded
TESTS += top_$(1)_$(2)
top_$(1)_$(2)_TOP   := tb_top
top_$(1)_$(2)_BUILD := top
top_$(1)_$(2)_FILES = $$(TB_FILES)
top_$(1)_$(2)_ARGS  := +test=$(1) +seed=$(2) +name=top_$(1)_$(2)
endef

$(foreach k,1 2 3,$(eval $(call top_seeded,random_load,$(k))))
$(foreach k,1 2 3,$(eval $(call top_seeded,load_changes,$(k))))
$(foreach k,1 2 3,$(eval $(call top_seeded,ecc_random,$(k))))

# misses in a directory set with an unknown-tag marker
$(BUILD)/sim/top/sim: dv/tests/lhn_marker_tests.svh

$(foreach t,marker_tag_way5 marker_tag_way0 marker_writeback marker_io_write marker_io_partial \
	marker_amo marker_full_set marker_full_set_unique marker_lost_full,$(eval $(call top_directed,$(t))))

# atomics and the I/O slave port, on the same build
$(BUILD)/sim/top/sim: dv/tests/lhn_amo_tests.svh dv/tests/lhn_io_tests.svh

define top_vhome_test
TESTS += top_$(1)
top_$(1)_TOP   := tb_top
top_$(1)_BUILD := top
top_$(1)_FILES = $$(TB_FILES)
top_$(1)_ARGS  := +test=$(1) +name=top_$(1) $(2)
endef

$(foreach t,amo_owner_o amo_states amo_ops amo_refused,$(eval $(call top_vhome_test,$(t))))
$(foreach t,io_same_id io_quota io_partial io_full io_read io_bursts io_backpressure io_reset,\
	$(eval $(call top_vhome_test,$(t))))

# the mixed random test on eight seeds, whose hot lines are held to the wait rule of a line
# instead of the 2,000-cycle bound
define top_amo_io_mix
TESTS += top_amo_io_mix_$(1)
top_amo_io_mix_$(1)_TOP   := tb_top
top_amo_io_mix_$(1)_BUILD := top
top_amo_io_mix_$(1)_FILES = $$(TB_FILES)
top_amo_io_mix_$(1)_ARGS  := +test=amo_io_mix +seed=$(1) +wait_rule_only +name=top_amo_io_mix_$(1)
endef

$(foreach k,1 2 3 4 5 6 7 8,$(eval $(call top_amo_io_mix,$(k))))

# seeds on which an I/O snoop was once bound to an AMO waiting on the same line, or a request
# waited over 2,000 cycles on a hot line
$(foreach k,102 103 104 105 106 108 109,$(eval $(call top_amo_io_mix,$(k))))

# the same mix spread over 256 lines in 16 directory sets
define top_amo_io_wide
TESTS += top_amo_io_wide_$(1)
top_amo_io_wide_$(1)_TOP   := tb_top
top_amo_io_wide_$(1)_BUILD := top
top_amo_io_wide_$(1)_FILES = $$(TB_FILES)
top_amo_io_wide_$(1)_ARGS  := +test=amo_io_mix +seed=$(1) +mix_lines=256 +name=top_amo_io_wide_$(1)
endef

$(foreach k,1 2 3,$(eval $(call top_amo_io_wide,$(k))))

# atomics on recalled data, I/O order, limits, refusals, quotas and reset, leave probes, and the
# hot set beside the workload mix at 60% load
$(BUILD)/sim/top/sim: dv/tests/lhn_amo_owned_tests.svh dv/tests/lhn_io_order_tests.svh \
	dv/tests/lhn_leave_probe_tests.svh dv/tests/lhn_hot_load_tests.svh

$(foreach t,amo_ops_owned io_reset_held io_pass io_resp_hold io_refused io_quota_live io_stream \
	leave_snoop_queued leave_grant_unused,$(eval $(call top_vhome_test,$(t))))
$(foreach k,1 2,$(eval $(call top_seeded,hot_load,$(k))))

# cover-point bins that no other test reaches
$(BUILD)/sim/top/sim: dv/tests/lhn_cov_tests.svh

TESTS += top_cov_sweep_modes
top_cov_sweep_modes_TOP   := tb_top
top_cov_sweep_modes_BUILD := top
top_cov_sweep_modes_FILES = $(TB_FILES)
top_cov_sweep_modes_ARGS  := +test=cov_sweep_modes +name=top_cov_sweep_modes

$(foreach t,cov_victim_unknown cov_sweep_held_unknown cov_notice_first_full,$(eval $(call top_vhome_test,$(t))))

# leaves written while the leaving core's last request is between the port and a tracker
$(BUILD)/sim/top/sim: dv/tests/lhn_leave_transit_tests.svh

$(foreach t,leave_transit leave_transit_new,$(eval $(call top_vhome_test,$(t))))

# atomics and I/O racing each other, core writes, evictions, a leave and a sweep, with data
# checked against the test's own model and the global checker
$(BUILD)/sim/top/sim: dv/tests/lhn_amo_io_data_tests.svh

$(foreach t,amo_io_bytes amo_cas_race amo_evict_cross io_read_amo io_same_id_evict io_burst_cross io_read_evict \
	amo_io_leave_sweep,$(eval $(call top_vhome_test,$(t))))

# reset with AMOs and I/O bursts in flight, on more seeds, and the races on two more seeds
$(foreach k,2 3 4 5,$(eval $(call top_seeded,io_reset,$(k))))
$(foreach t,amo_io_bytes amo_cas_race amo_evict_cross io_burst_cross,\
	$(foreach k,2 3,$(eval $(call top_seeded,$(t),$(k)))))

# an I/O write woken ahead of a ReadUnique of core 0 txn 0 on one counted line
$(BUILD)/sim/top/sim: dv/tests/lhn_chain_order_tests.svh

$(foreach t,chain_io_core0,$(eval $(call top_vhome_test,$(t))))

# probes of the slice's pools for the end-of-test check, bound by module name
$(BUILD)/sim/top/sim: dv/tb/lhn_tb_slice_probe.sv

# atomics and I/O against setting changes, owners' write-backs in flight, backpressure, a full
# write data buffer and same-line write streams, a counted conflict victim, and the mix on 256
# lines run three times as long on new seeds
$(BUILD)/sim/top/sim: dv/tests/lhn_amo_io_corner_tests.svh

$(foreach t,io_owner_wb io_wdb_full io_same_line cov_victim_counted,$(eval $(call top_vhome_test,$(t))))
$(foreach k,1 2,$(eval $(call top_seeded,amo_io_settings,$(k))))
$(foreach k,1 2,$(eval $(call top_seeded,amo_io_backpressure,$(k))))

# seeds on which an I/O snoop was once bound to an AMO waiting on the same line
$(foreach k,102 103 108,$(eval $(call top_seeded,amo_io_settings,$(k))))

define top_amo_io_long
TESTS += top_amo_io_long_$(1)
top_amo_io_long_$(1)_TOP   := tb_top
top_amo_io_long_$(1)_BUILD := top
top_amo_io_long_$(1)_FILES = $$(TB_FILES)
top_amo_io_long_$(1)_ARGS  := +test=amo_io_mix +seed=$(1) +mix_lines=256 +cycles=60000 +name=top_amo_io_long_$(1)
endef

$(foreach k,11 12,$(eval $(call top_amo_io_long,$(k))))

# mesh data and I/O write data meeting in one write data buffer line, counted by a probe bound
# to the buffer's ports
$(BUILD)/sim/top/sim: dv/tests/lhn_wdb_race_tests.svh dv/tb/lhn_tb_wdb_race_probe.sv

$(foreach t,wdb_race_partial wdb_race_writeback wdb_race_two_ids,$(eval $(call top_vhome_test,$(t))))

# snoop credits withheld by the mesh, memory read data interleaved by beat, and the eviction
# quota at its reserve
$(BUILD)/sim/top/sim: dv/tests/lhn_credit_order_tests.svh

$(foreach t,snoop_credit_hold rdata_interleave rdata_interleave_amo evict_quota_reserve,\
	$(eval $(call top_vhome_test,$(t))))
$(eval $(call top_seeded,snoop_credit_random,1))

# conflict victims under a raised eviction quota while the mesh holds every snoop
$(BUILD)/sim/top/sim: dv/tests/lhn_bi_queue_tests.svh

$(foreach t,bi_queue_held,$(eval $(call top_vhome_test,$(t))))

# the reduced tracker and ingress counts of the layouts, on a build of their own
include dv/tests/reduced.mk

# notices of a lost line behind a miss that waits for the back-invalidation spare
$(BUILD)/sim/top/sim: dv/tests/lhn_review_probe_tests.svh

$(foreach t,review_marker_notice_reserve review_marker_notice_default,\
	$(eval $(call top_vhome_test,$(t))))

# notices of a lost line behind its waiting miss with the pool oversubscribed, with the eviction
# quota lowered under them, and in the recovery flush of the logged set
$(BUILD)/sim/top/sim: dv/tests/lhn_notice_pool_tests.svh

$(foreach t,notice_pool_shared notice_pool_lower_held notice_pool_lower_mid \
	notice_pool_recovery_reserve notice_pool_recovery_mid notice_pool_recovery_default,\
	$(eval $(call top_vhome_test,$(t))))
$(foreach k,1 2 3,$(eval $(call top_seeded,notice_pool_recovery_random,$(k))))

# the lost-line case at every accepted eviction quota, the notices at chosen and random offsets
$(BUILD)/sim/top/sim: dv/tests/lhn_notice_spare_tests.svh

$(foreach t,notice_spare_low notice_spare_high notice_spare_large,\
	$(eval $(call top_vhome_test,$(t))))
$(eval $(call top_seeded,notice_spare_random,1))

# conflict victims, a way sweep, a leave scan and notices with the eviction quota at its reserve
$(BUILD)/sim/top/sim: dv/tests/lhn_evict_reserve_tests.svh

$(foreach t,victim sweep leave notices,$(eval $(call top_vhome_test,evict_reserve_$(t))))

# the eviction quota stepped through every accepted value, in parts of the range, with a sweep
# and a leave scan at every quota
$(BUILD)/sim/top/sim: dv/tests/lhn_quota_step_tests.svh

define top_quota_step
TESTS += top_quota_step_$(1)
top_quota_step_$(1)_TOP   := tb_top
top_quota_step_$(1)_BUILD := top
top_quota_step_$(1)_FILES = $$(TB_FILES)
top_quota_step_$(1)_ARGS  := +test=quota_step +quota_from=$(2) +quota_to=$(3) +walk_stride=$(4) +name=top_quota_step_$(1)
endef

$(eval $(call top_quota_step,1,8,22,1))
$(eval $(call top_quota_step,2,23,37,1))
$(eval $(call top_quota_step,3,38,52,1))
$(eval $(call top_quota_step,4,53,67,1))
$(eval $(call top_quota_step,5,68,82,1))
$(eval $(call top_quota_step,6,83,96,1))

# random traffic with the eviction quota at its reserve for the whole run
TESTS += top_random_evict_reserve_1
top_random_evict_reserve_1_TOP   := tb_top
top_random_evict_reserve_1_BUILD := top
top_random_evict_reserve_1_FILES = $(TB_FILES)
top_random_evict_reserve_1_ARGS  := +test=random +seed=1 +evict_quota_reserve +name=top_random_evict_reserve_1
