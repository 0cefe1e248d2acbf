TESTS += shr_enc
shr_enc_TOP   := tb_shr_enc
shr_enc_FILES := rtl/lhn_pkg.sv rtl/lhn_sharer_enc.sv dv/unit/shr/tb_shr_enc.sv
shr_enc_ARGS  := +seed=1

TESTS += shr_bi
shr_bi_TOP   := tb_shr_bi
shr_bi_FILES := rtl/lhn_pkg.sv rtl/lhn_fifo.sv rtl/lhn_rr_pick.sv rtl/lhn_rr_arb.sv rtl/lhn_bi_walk.sv rtl/lhn_bi_engine.sv \
	rtl/lhn_bi_engine_chk.sv dv/unit/shr/tb_shr_bi.sv
shr_bi_ARGS  := +seed=1

TESTS += shr_snp
shr_snp_TOP   := tb_shr_snp
shr_snp_FILES := rtl/lhn_pkg.sv rtl/lhn_fifo.sv rtl/lhn_rr_pick.sv rtl/lhn_rr_arb.sv rtl/lhn_bi_walk.sv rtl/lhn_bi_engine.sv \
	rtl/lhn_bi_engine_chk.sv rtl/lhn_snoop_issue.sv rtl/lhn_snoop_issue_chk.sv \
	dv/unit/shr/tb_shr_snp.sv
shr_snp_ARGS  := +seed=1
