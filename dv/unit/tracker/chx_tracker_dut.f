-f rtl/common/common.f
-f rtl/common/chk/common_chk.f
rtl/chx_pkg.sv
rtl/chx_tracker_entry.sv
rtl/chx_tracker_tokens.sv
rtl/chx_tracker_cam.sv
rtl/chx_tracker_issue.sv
rtl/chx_tracker_snoop_list.sv
rtl/chx_tracker_host.sv
rtl/chx_tracker_vio.sv
rtl/chx_tracker_drain.sv
rtl/chx_tracker.sv
rtl/chk/chx_tracker_chk.sv
rtl/chk/chx_tracker_inv_chk.sv
rtl/chk/chx_tracker_tokens_chk.sv
rtl/chk/chx_tracker_cam_chk.sv
rtl/chk/chx_tracker_issue_chk.sv
rtl/chk/chx_tracker_entry_chk.sv
rtl/chk/chx_tracker_vio_chk.sv
rtl/chk/chx_tracker_drain_chk.sv
+incdir+dv/unit/tracker
