-f rtl/common/chk/common_chk.f
rtl/chk/chx_axi_bresp_chk.sv
rtl/chk/chx_axi_order_list_chk.sv
rtl/chk/chx_axi_port_chk.sv
rtl/chk/chx_axi_pull_chk.sv
rtl/chk/chx_axi_rdb_chk.sv
rtl/chk/chx_axi_split_chk.sv
rtl/chk/chx_axi_wdb_chk.sv
rtl/chk/chx_axi_wdb_arb_chk.sv
rtl/chk/chx_ctrl_chk.sv
rtl/chk/chx_ctrl_walk_chk.sv
rtl/chk/chx_ctrl_drain_chk.sv
rtl/chk/chx_data_array_chk.sv
rtl/chk/chx_evict_engine_chk.sv
rtl/chk/chx_host_if_chk.sv
rtl/chk/chx_host_if_d2h_chk.sv
rtl/chk/chx_host_if_h2d_chk.sv
rtl/chk/chx_host_if_vio_queue_chk.sv
rtl/chk/chx_snoop_engine_chk.sv
rtl/chk/chx_snoop_engine_rules_chk.sv
rtl/chk/chx_snoop_engine_dispatch_chk.sv
rtl/chk/chx_tag_pipe_chk.sv
rtl/chk/chx_tag_pipe_wdb_chk.sv
rtl/chk/chx_tag_pipe_snoop_queue_chk.sv
rtl/chk/chx_tracker_cam_chk.sv
rtl/chk/chx_tracker_chk.sv
rtl/chk/chx_tracker_entry_chk.sv
rtl/chk/chx_tracker_issue_chk.sv
rtl/chk/chx_tracker_tokens_chk.sv
rtl/chk/chx_tracker_vio_chk.sv
rtl/chk/chx_tracker_drain_chk.sv
rtl/chk/chx_axi_order_list_inv_chk.sv
rtl/chk/chx_axi_bresp_inv_chk.sv
rtl/chk/chx_axi_port_inv_chk.sv
rtl/chk/chx_tag_pipe_inv_chk.sv
rtl/chk/chx_snoop_engine_ref.sv
rtl/chk/chx_snoop_engine_inv_chk.sv
rtl/chk/chx_tracker_inv_chk.sv
rtl/chk/chx_dcoh_snoop_latency_chk.sv
