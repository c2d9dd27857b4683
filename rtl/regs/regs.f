rtl/regs/pcp_regs.sv
rtl/regs/pcp_irq.sv
rtl/regs/pcp_queue_check.sv
rtl/regs/pcp_queue_fetch.sv
rtl/regs/pcp_queue_track.sv
rtl/regs/pcp_queue_cpl.sv
rtl/regs/pcp_queue.sv
