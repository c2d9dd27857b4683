rtl/enc/pcp_enc_pkg.sv
rtl/enc/pcp_enc_jobs.sv
rtl/enc/pcp_enc_rd.sv
rtl/enc/pcp_enc_crc.sv
rtl/enc/pcp_enc_align.sv
rtl/enc/pcp_enc_place.sv
rtl/enc/pcp_enc_stage.sv
rtl/enc/pcp_enc_pass.sv
rtl/enc/pcp_enc_xform.sv
rtl/enc/pcp_enc_pack.sv
rtl/enc/pcp_enc_wr.sv
rtl/enc/pcp_enc.sv
