TRK_FILES := rtl/lhn_pkg.sv rtl/lhn_rr_pick.sv rtl/lhn_rr_arb.sv rtl/lhn_trk_notice.sv rtl/lhn_trk_lock_search.sv rtl/lhn_trk_lock_pick.sv rtl/lhn_trk_lock.sv rtl/lhn_trk_home.sv rtl/lhn_trk_send.sv \
	rtl/lhn_trk_state.sv rtl/lhn_trk_walk.sv rtl/lhn_trk_busy.sv rtl/lhn_trk_pool.sv rtl/lhn_trk_reissue.sv rtl/lhn_trk_issue.sv \
	rtl/lhn_tracker.sv rtl/lhn_tracker_chk.sv rtl/lhn_trk_pool_chk.sv rtl/lhn_trk_issue_chk.sv rtl/lhn_trk_lock_chk.sv \
	rtl/lhn_trk_walk_chk.sv dv/unit/trk/tb_trk.sv

TESTS += trk_rand
trk_rand_TOP   := tb_trk
trk_rand_BUILD := trk
trk_rand_FILES := $(TRK_FILES)
trk_rand_ARGS  := +test=trk_rand +mode=rand +seed=1 +reqs=3000

TESTS += trk_rand_s2
trk_rand_s2_TOP   := tb_trk
trk_rand_s2_BUILD := trk
trk_rand_s2_FILES := $(TRK_FILES)
trk_rand_s2_ARGS  := +test=trk_rand_s2 +mode=rand +seed=2 +reqs=3000 +delay=120

TESTS += trk_lock
trk_lock_TOP   := tb_trk
trk_lock_BUILD := trk
trk_lock_FILES := $(TRK_FILES)
trk_lock_ARGS  := +test=trk_lock +mode=lock +seed=1

TESTS += trk_quota
trk_quota_TOP   := tb_trk
trk_quota_BUILD := trk
trk_quota_FILES := $(TRK_FILES)
trk_quota_ARGS  := +test=trk_quota +mode=quota +seed=3 +reqs=4000 +delay=300

TESTS += trk_bcast
trk_bcast_TOP   := tb_trk
trk_bcast_BUILD := trk
trk_bcast_FILES := $(TRK_FILES)
trk_bcast_ARGS  := +test=trk_bcast +mode=bcast +seed=1 +reqs=3000

TESTS += trk_bcast_s2
trk_bcast_s2_TOP   := tb_trk
trk_bcast_s2_BUILD := trk
trk_bcast_s2_FILES := $(TRK_FILES)
trk_bcast_s2_ARGS  := +test=trk_bcast_s2 +mode=bcast +seed=2 +reqs=3000 +delay=120 +notes=60

TESTS += trk_notice
trk_notice_TOP   := tb_trk
trk_notice_BUILD := trk
trk_notice_FILES := $(TRK_FILES)
trk_notice_ARGS  := +test=trk_notice +mode=notice +seed=1

# core quota raised and lowered while the class is full, busy report of one core
TESTS += trk_quota_live
trk_quota_live_TOP   := tb_trk
trk_quota_live_BUILD := trk
trk_quota_live_FILES := $(TRK_FILES)
trk_quota_live_ARGS  := +test=trk_quota_live +mode=quota_live +seed=4 +reqs=9000 +delay=300

# eviction quota lowered to its reserve with the back-invalidation spare held
TESTS += trk_spare_quota
trk_spare_quota_TOP   := tb_trk
trk_spare_quota_BUILD := trk
trk_spare_quota_FILES := $(TRK_FILES)
trk_spare_quota_ARGS  := +test=trk_spare_quota +mode=spare_quota +seed=1

# the same at the package's reduced tracker counts, on a build of its own
$(BUILD)/sim/trk_reduced/sim: private VFLAGS += -DLHN_LAYOUT_REDUCED

TESTS += trk_reduced_spare_quota
trk_reduced_spare_quota_TOP   := tb_trk
trk_reduced_spare_quota_BUILD := trk_reduced
trk_reduced_spare_quota_FILES := $(TRK_FILES)
trk_reduced_spare_quota_ARGS  := +test=trk_reduced_spare_quota +mode=spare_quota +seed=1

# the spare taken, filled around and taken again with the eviction quota at its reserve
TESTS += trk_spare_at_reserve
trk_spare_at_reserve_TOP   := tb_trk
trk_spare_at_reserve_BUILD := trk
trk_spare_at_reserve_FILES := $(TRK_FILES)
trk_spare_at_reserve_ARGS  := +test=trk_spare_at_reserve +mode=spare_reserve +seed=1

TESTS += trk_reduced_spare_at_reserve
trk_reduced_spare_at_reserve_TOP   := tb_trk
trk_reduced_spare_at_reserve_BUILD := trk_reduced
trk_reduced_spare_at_reserve_FILES := $(TRK_FILES)
trk_reduced_spare_at_reserve_ARGS  := +test=trk_reduced_spare_at_reserve +mode=spare_reserve +seed=1

# the spare offered only while the victim queue has an entry for another claim
TESTS += trk_victim_room
trk_victim_room_TOP   := tb_trk
trk_victim_room_BUILD := trk
trk_victim_room_FILES := $(TRK_FILES)
trk_victim_room_ARGS  := +test=trk_victim_room +mode=victim +seed=1

# notices of a line wait behind a request that needs the spare while back-invalidations hold
# the eviction quota less the keep
TESTS += trk_notice_spare
trk_notice_spare_TOP   := tb_trk
trk_notice_spare_BUILD := trk
trk_notice_spare_FILES := $(TRK_FILES)
trk_notice_spare_ARGS  := +test=trk_notice_spare +mode=notice_spare +seed=1 +quota=8

TESTS += trk_notice_spare_q16
trk_notice_spare_q16_TOP   := tb_trk
trk_notice_spare_q16_BUILD := trk
trk_notice_spare_q16_FILES := $(TRK_FILES)
trk_notice_spare_q16_ARGS  := +test=trk_notice_spare_q16 +mode=notice_spare +seed=1 +quota=16

TESTS += trk_reduced_notice_spare
trk_reduced_notice_spare_TOP   := tb_trk
trk_reduced_notice_spare_BUILD := trk_reduced
trk_reduced_notice_spare_FILES := $(TRK_FILES)
trk_reduced_notice_spare_ARGS  := +test=trk_reduced_notice_spare +mode=notice_spare +seed=1 +quota=2

TESTS += trk_reduced_notice_spare_q3
trk_reduced_notice_spare_q3_TOP   := tb_trk
trk_reduced_notice_spare_q3_BUILD := trk_reduced
trk_reduced_notice_spare_q3_FILES := $(TRK_FILES)
trk_reduced_notice_spare_q3_ARGS  := +test=trk_reduced_notice_spare_q3 +mode=notice_spare +seed=1 +quota=3

# the spare taken beyond an eviction quota lowered below the notices held
TESTS += trk_spare_lowered
trk_spare_lowered_TOP   := tb_trk
trk_spare_lowered_BUILD := trk
trk_spare_lowered_FILES := $(TRK_FILES)
trk_spare_lowered_ARGS  := +test=trk_spare_lowered +mode=spare_lowered +seed=1 +quota=16 +lowered=8 +notices=10

TESTS += trk_reduced_spare_lowered
trk_reduced_spare_lowered_TOP   := tb_trk
trk_reduced_spare_lowered_BUILD := trk_reduced
trk_reduced_spare_lowered_FILES := $(TRK_FILES)
trk_reduced_spare_lowered_ARGS  := +test=trk_reduced_spare_lowered +mode=spare_lowered +seed=1 +quota=5 +lowered=2 +notices=3

# a core quota that covers the pool leaves the spare a tracker while none is held
TESTS += trk_spare_pool_room
trk_spare_pool_room_TOP   := tb_trk
trk_spare_pool_room_BUILD := trk
trk_spare_pool_room_FILES := $(TRK_FILES)
trk_spare_pool_room_ARGS  := +test=trk_spare_pool_room +mode=spare_pool_room +seed=1 +core_quota=96

TESTS += trk_reduced_spare_pool_room
trk_reduced_spare_pool_room_TOP   := tb_trk
trk_reduced_spare_pool_room_BUILD := trk_reduced
trk_reduced_spare_pool_room_FILES := $(TRK_FILES)
trk_reduced_spare_pool_room_ARGS  := +test=trk_reduced_spare_pool_room +mode=spare_pool_room +seed=1 +core_quota=8
