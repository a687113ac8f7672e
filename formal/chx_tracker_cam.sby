[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top chx_tracker_cam_props -G ENTRIES=4 -G TAG_W=2 chx_pkg.sv chx_tracker_cam.sv chx_tracker_cam_props.sv
prep -top chx_tracker_cam_props

[files]
../rtl/chx_pkg.sv
../rtl/chx_tracker_cam.sv
chx_tracker_cam_props.sv
