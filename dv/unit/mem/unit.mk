MEM_IF_FILES := rtl/lhn_pkg.sv rtl/lhn_fifo.sv rtl/lhn_ram_1r1w.sv rtl/lhn_mem_rd.sv \
	rtl/lhn_mem_wr_alloc.sv rtl/lhn_mem_wr_order.sv rtl/lhn_mem_wr_buf.sv \
	rtl/lhn_mem_wr.sv rtl/lhn_mem_if.sv rtl/lhn_mem_if_chk.sv rtl/lhn_mem_wr_alloc_chk.sv rtl/lhn_mem_wr_buf_chk.sv dv/unit/mem/mem_axi_model.sv

TESTS += mem_rd
mem_rd_TOP   := tb_mem_rd
mem_rd_FILES := $(MEM_IF_FILES) dv/unit/mem/tb_mem_rd.sv
mem_rd_ARGS  := +seed=1

TESTS += mem_wr
mem_wr_TOP   := tb_mem_wr
mem_wr_FILES := $(MEM_IF_FILES) dv/unit/mem/tb_mem_wr.sv
mem_wr_ARGS  := +seed=1

TESTS += mem_raw
mem_raw_TOP   := tb_mem_wr
mem_raw_FILES := $(MEM_IF_FILES) dv/unit/mem/tb_mem_wr.sv
mem_raw_ARGS  := +seed=2 +raw_only

TESTS += rsp_collect
rsp_collect_TOP   := tb_rsp_collect
rsp_collect_FILES := rtl/lhn_pkg.sv rtl/lhn_rsp_collect.sv rtl/lhn_rsp_collect_chk.sv \
	dv/unit/mem/tb_rsp_collect.sv
rsp_collect_ARGS  := +seed=1

TESTS += mem_wdb
mem_wdb_TOP   := tb_mem_wdb
mem_wdb_FILES := $(MEM_IF_FILES) dv/unit/mem/tb_mem_wdb.sv
mem_wdb_ARGS  := +seed=1

# a pipeline take of an i/o-class line and a bridge take in one cycle, the i/o class one
# line below its reserve and the shared lines full
TESTS += mem_wdb_share
mem_wdb_share_TOP   := tb_mem_wdb_share
mem_wdb_share_FILES := $(MEM_IF_FILES) dv/unit/mem/tb_mem_wdb_share.sv
mem_wdb_share_ARGS  := +seed=1

# the memory interleaves the r beats of different ids wherever it can, from two reads on
# consecutive cycles to random traffic and the sustained rate
TESTS += mem_rd_interleave
mem_rd_interleave_TOP   := tb_mem_rd
mem_rd_interleave_BUILD := mem_rd
mem_rd_interleave_FILES := $(MEM_IF_FILES) dv/unit/mem/tb_mem_rd.sv
mem_rd_interleave_ARGS  := +seed=2 +interleave
