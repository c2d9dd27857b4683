+incdir+rtl
rtl/pcp_pkg.sv
rtl/common/pcp_fifo.sv
rtl/common/pcp_reset_sync.sv
-f rtl/regs/regs.f
dv/queue/pcp_queue_tb.sv
