[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D PCP_N_MAX_LOG2=6 -D PCP_LANES=16 -I rtl rtl/pcp_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/fe/pcp_chan_mem.sv rtl/fe/pcp_comb_wb.sv rtl/fe/pcp_llr_rank.sv rtl/fe/pcp_llr_split.sv rtl/fe/pcp_llr_place.sv rtl/fe/pcp_llr_fe.sv pcp_llr_fe_props.sv --top pcp_llr_fe_props
prep -top pcp_llr_fe_props

[files]
rtl
formal/pcp_llr_fe_props.sv
