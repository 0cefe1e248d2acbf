# the slice at the package's reduced tracker and ingress counts, which the layouts of the whole
# tracker and the whole ingress use, on a build of its own
REDUCED_DEFINE := -DLHN_LAYOUT_REDUCED

# private, so that the define never reaches a prerequisite such as the shared runtime
$(BUILD)/sim/reduced/sim: private VFLAGS += $(REDUCED_DEFINE)
$(BUILD)/sim/reduced/sim: $(wildcard dv/tests/*.svh dv/tb/*.svh) dv/tb/lhn_tb_slice_probe.sv \
	dv/tb/lhn_tb_wdb_race_probe.sv

# compiled as the full-size top build is, its test processes at -O0
SIM_OPT_BUILDS += reduced
SPLIT_OPT_BUILDS += reduced

define top_reduced
TESTS += top_reduced_$(1)
top_reduced_$(1)_TOP   := tb_top
top_reduced_$(1)_BUILD := reduced
top_reduced_$(1)_FILES = $$(TB_FILES)
top_reduced_$(1)_ARGS  := $(2) +trackers=8 +name=top_reduced_$(1)
endef

$(eval $(call top_reduced,smoke,+test=smoke))
$(eval $(call top_reduced,random_1,+test=random +seed=1 +wait_rule_only))
$(eval $(call top_reduced,amo_io_mix_1,+test=amo_io_mix +seed=1 +wait_rule_only))
$(eval $(call top_reduced,evict_quota,+test=evict_quota_reserve))
$(eval $(call top_reduced,review_marker_notice_reserve,+test=review_marker_notice_reserve))
$(eval $(call top_reduced,review_marker_notice_default,+test=review_marker_notice_default))
$(eval $(call top_reduced,notice_spare,+test=reduced_notice_spare))
$(eval $(call top_reduced,notice_spare_random_1,+test=reduced_notice_spare_random +seed=1))
$(foreach t,victim sweep leave notices,\
	$(eval $(call top_reduced,evict_reserve_$(t),+test=evict_reserve_$(t))))
$(eval $(call top_reduced,quota_step_all,+test=quota_step +rate=1))
$(eval $(call top_reduced,random_evict_reserve_1,+test=random +seed=1 +wait_rule_only +evict_quota_reserve))
$(eval $(call top_reduced,amo_io_mix_evict_reserve_1,+test=amo_io_mix +seed=1 +wait_rule_only +evict_quota_reserve))
$(foreach t,shared lower_held lower_mid,\
	$(eval $(call top_reduced,notice_pool_$(t),+test=notice_pool_$(t))))
