rtl/lhn_ingress_chk.sv
rtl/lhn_out_arb_chk.sv
rtl/lhn_dir_pipe_chk.sv
rtl/lhn_bi_engine_chk.sv
rtl/lhn_snoop_issue_chk.sv
rtl/lhn_tracker_chk.sv
rtl/lhn_rsp_collect_chk.sv
rtl/lhn_mem_if_chk.sv
rtl/lhn_io_bridge_chk.sv
