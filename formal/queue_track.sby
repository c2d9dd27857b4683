[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
timeout 120

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl rtl/pcp_pkg.sv rtl/regs/pcp_queue_track.sv pcp_queue_track_props.sv --top pcp_queue_track_props
prep -top pcp_queue_track_props

[files]
rtl
formal/pcp_queue_track_props.sv
