rtl/fe/pcp_chan_mem.sv
rtl/fe/pcp_comb_wb.sv
rtl/fe/pcp_llr_rank.sv
rtl/fe/pcp_llr_split.sv
rtl/fe/pcp_llr_place.sv
rtl/fe/pcp_llr_fe.sv
