-f rtl/common/common.f
rtl/chx_pkg.sv
rtl/chx_axi_bresp.sv
rtl/chx_axi_order_list.sv
rtl/chx_axi_port.sv
rtl/chx_axi_pull.sv
rtl/chx_axi_rdb.sv
rtl/chx_axi_split.sv
rtl/chx_axi_offer.sv
rtl/chx_axi_wdb.sv
rtl/chx_axi_wdb_arb.sv
rtl/chx_ctrl.sv
rtl/chx_ctrl_drain.sv
rtl/chx_ctrl_regs.sv
rtl/chx_ctrl_stats.sv
rtl/chx_ctrl_vlog.sv
rtl/chx_ctrl_walk.sv
rtl/chx_data_array.sv
rtl/chx_evict_engine.sv
rtl/chx_evict_engine_send.sv
rtl/chx_host_if.sv
rtl/chx_host_if_age.sv
rtl/chx_host_if_d2h.sv
rtl/chx_host_if_d2h_credit.sv
rtl/chx_host_if_h2d.sv
rtl/chx_host_if_vio_queue.sv
rtl/chx_snoop_engine.sv
rtl/chx_snoop_engine_dispatch.sv
rtl/chx_snoop_engine_rsp.sv
rtl/chx_snoop_engine_rules.sv
rtl/chx_tag_pipe.sv
rtl/chx_tag_pipe_arb.sv
rtl/chx_tag_pipe_resolve.sv
rtl/chx_tag_pipe_snoop.sv
rtl/chx_tag_pipe_snoop_queue.sv
rtl/chx_tag_pipe_state.sv
rtl/chx_tag_pipe_tagq.sv
rtl/chx_tag_pipe_victim.sv
rtl/chx_tracker.sv
rtl/chx_tracker_cam.sv
rtl/chx_tracker_drain.sv
rtl/chx_tracker_entry.sv
rtl/chx_tracker_host.sv
rtl/chx_tracker_issue.sv
rtl/chx_tracker_snoop_list.sv
rtl/chx_tracker_tokens.sv
rtl/chx_tracker_vio.sv
rtl/chx_dcoh.sv
