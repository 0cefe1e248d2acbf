DIR_SECDED_RTL := rtl/lhn_pkg.sv rtl/lhn_secded_enc.sv rtl/lhn_secded_dec.sv
DIR_PIPE_RTL := rtl/lhn_pkg.sv rtl/lhn_ram_sp.sv rtl/lhn_secded_enc.sv rtl/lhn_secded_dec.sv \
	rtl/lhn_dir_ecc.sv rtl/lhn_dir_ecc_log.sv rtl/lhn_dir_bank.sv rtl/lhn_dir_victim.sv \
	rtl/lhn_bi_walk_match.sv rtl/lhn_dir_row.sv rtl/lhn_dir_disp.sv rtl/lhn_dir_lookup.sv \
	rtl/lhn_dir_resolve.sv rtl/lhn_dir_pipe.sv rtl/lhn_dir_lookup_chk.sv rtl/lhn_dir_resolve_chk.sv \
	rtl/lhn_dir_pipe_chk.sv rtl/lhn_bi_walk_pipe_chk.sv

TESTS += dir_secded
dir_secded_TOP   := tb_dir_secded
dir_secded_FILES := $(DIR_SECDED_RTL) dv/unit/dir/tb_dir_pkg.sv dv/unit/dir/tb_dir_secded.sv
dir_secded_ARGS  := +seed=1

TESTS += dir_victim
dir_victim_TOP   := tb_dir_victim
dir_victim_FILES := rtl/lhn_pkg.sv rtl/lhn_dir_victim.sv dv/unit/dir/tb_dir_pkg.sv \
	dv/unit/dir/tb_dir_victim.sv
dir_victim_ARGS  := +seed=1

TESTS += dir_pipe
dir_pipe_TOP   := tb_dir_pipe
dir_pipe_FILES := $(filter-out rtl/lhn_dir_pipe.sv rtl/lhn_dir_pipe_chk.sv rtl/lhn_bi_walk_pipe_chk.sv,$(DIR_PIPE_RTL)) \
	dv/unit/dir/tb_dir_pkg.sv dv/unit/dir/tb_sharer_enc_double.sv rtl/lhn_dir_pipe.sv \
	rtl/lhn_dir_pipe_chk.sv rtl/lhn_bi_walk_pipe_chk.sv dv/unit/dir/tb_dir_pipe.sv
dir_pipe_ARGS  := +seed=1 +mode=spread

TESTS += dir_pipe_bank
dir_pipe_bank_TOP   := tb_dir_pipe
dir_pipe_bank_FILES := $(dir_pipe_FILES)
dir_pipe_bank_ARGS  := +seed=2 +mode=bank
dir_pipe_bank_BUILD := dir_pipe

TESTS += dir_ecc
dir_ecc_TOP   := tb_dir_ecc
dir_ecc_FILES := $(filter-out rtl/lhn_dir_pipe.sv rtl/lhn_dir_pipe_chk.sv,$(DIR_PIPE_RTL)) \
	rtl/lhn_sharer_enc.sv dv/unit/dir/tb_dir_pkg.sv rtl/lhn_dir_pipe.sv rtl/lhn_dir_pipe_chk.sv \
	dv/unit/dir/tb_dir_ecc.sv
dir_ecc_ARGS  := +seed=1

# the slot offer of a class may also drop in the cycle of a take
TESTS += dir_pipe_take_class
dir_pipe_take_class_TOP   := tb_dir_pipe
dir_pipe_take_class_FILES := $(dir_pipe_FILES)
dir_pipe_take_class_ARGS  := +seed=1 +mode=spread +refuse_on_take +name=dir_pipe_take_class
dir_pipe_take_class_BUILD := dir_pipe

# a sweep pass claims a way while the conflict victim choice, unused, names a marker
TESTS += dir_pipe_marker_claim
dir_pipe_marker_claim_TOP   := tb_dir_pipe
dir_pipe_marker_claim_FILES := $(dir_pipe_FILES)
dir_pipe_marker_claim_ARGS  := +seed=3 +mode=spread +name=dir_pipe_marker_claim
dir_pipe_marker_claim_BUILD := dir_pipe
