rtl/select/pcp_sel_extract.sv
rtl/select/pcp_sel_read.sv
rtl/select/pcp_sel_pack.sv
rtl/select/pcp_sel_crc.sv
rtl/select/pcp_sel_path.sv
rtl/select/pcp_sel_line.sv
rtl/select/pcp_sel_wb.sv
rtl/select/pcp_sel_adapt.sv
rtl/select/pcp_select.sv
