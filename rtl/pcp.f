+incdir+rtl
rtl/pcp_pkg.sv
rtl/common/pcp_fifo.sv
rtl/common/pcp_ram_1rw.sv
rtl/common/pcp_ram_1r1w.sv
rtl/common/pcp_reset_sync.sv
rtl/common/pcp_crc_par.sv
-f rtl/regs/regs.f
-f rtl/dma/dma.f
-f rtl/prof/prof.f
-f rtl/fe/fe.f
-f rtl/core/core.f
-f rtl/select/select.f
-f rtl/enc/enc.f
rtl/pcp_top.sv
