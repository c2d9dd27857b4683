[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 19
cover: mode cover
cover: depth 24
timeout 1500

[engines]
bmc: abc bmc3
cover: btor btormc

[script]
read_slang -D FORMAL -I rtl -G OPEN_MAX=2 -G OUTSTANDING=4 rtl/pcp_pkg.sv rtl/dma/pcp_dma_pkg.sv rtl/common/pcp_fifo.sv rtl/common/pcp_ram_1r1w.sv rtl/dma/pcp_dma_buf.sv rtl/dma/pcp_dma_sg.sv rtl/dma/pcp_dma_split.sv rtl/dma/pcp_dma_rr.sv rtl/dma/pcp_dma_rd_ch.sv rtl/dma/pcp_dma_rd.sv rtl/dma/pcp_dma_wr_ch.sv rtl/dma/pcp_dma_wr.sv rtl/dma/pcp_dma.sv pcp_dma_props.sv --top pcp_dma_props
prep -top pcp_dma_props
flatten
# the channels of every client but the combining ones (read 3, write 1), and the data buffers of
# those two, become free inputs
select -assert-min 1 pcp_dma_props/c:*u_dma.u_rd.g_client?[01245]?.g_present.u_ch.*
cutpoint pcp_dma_props/c:*u_dma.u_rd.g_client?[01245]?.g_present.u_ch.*
select -assert-min 1 pcp_dma_props/c:*u_dma.u_wr.g_client?[023]?.g_present.u_ch.*
cutpoint pcp_dma_props/c:*u_dma.u_wr.g_client?[023]?.g_present.u_ch.*
select -assert-min 1 pcp_dma_props/c:*u_dma.u_rd.g_client?3?.g_present.u_ch.u_buf.*
cutpoint pcp_dma_props/c:*u_dma.u_rd.g_client?3?.g_present.u_ch.u_buf.*
select -assert-min 1 pcp_dma_props/c:*u_dma.u_wr.g_client?1?.g_present.u_ch.u_buf.*
cutpoint pcp_dma_props/c:*u_dma.u_wr.g_client?1?.g_present.u_ch.u_buf.*
opt_clean

[files]
rtl
formal/pcp_dma_props.sv
