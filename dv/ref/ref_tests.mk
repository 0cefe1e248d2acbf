# directed protocol tests on the shared tb_top build
REF_DIRECTED := example fwd_e fwd_m fwd_o upgrade_s upgrade_o upgrade_s_of_o \
	evict_cross_fwd evict_cross_fwd_unique compack_early wb_order evict_cross_inv wb_race_fwd \
	conflict_sharers conflict_dirty fifth_sharer counted_upgrade unknown_read checker_selftest

define ref_directed
TESTS += top_ref_$(1)
top_ref_$(1)_TOP   := tb_top
top_ref_$(1)_BUILD := top
top_ref_$(1)_FILES = $$(TB_FILES)
top_ref_$(1)_ARGS  := +test=ref_$(1) +seed=1 +name=top_ref_$(1)
endef

$(foreach t,$(REF_DIRECTED),$(eval $(call ref_directed,$(t))))

# completion entry freed while the next read arrives, CompAck released 0 to 8 cycles late
define ref_cmp_race
TESTS += top_ref_cmp_race_$(1)
top_ref_cmp_race_$(1)_TOP   := tb_top
top_ref_cmp_race_$(1)_BUILD := top
top_ref_cmp_race_$(1)_FILES = $$(TB_FILES)
top_ref_cmp_race_$(1)_ARGS  := +test=ref_cmp_race +offset=$(1) +seed=1 +name=top_ref_cmp_race_$(1)
endef

$(foreach k,0 1 2 3 4 5 6 7 8,$(eval $(call ref_cmp_race,$(k))))
