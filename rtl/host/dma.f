rtl/host/msl_dma_pkg.sv
rtl/host/msl_dma_split.sv
rtl/host/msl_dma_req_arb.sv
rtl/host/msl_dma_rd_track.sv
rtl/host/msl_dma_rd_align.sv
rtl/host/msl_dma_rd_out.sv
rtl/host/msl_dma_rd.sv
rtl/host/msl_dma_wr_align.sv
rtl/host/msl_dma_wr_resp.sv
rtl/host/msl_dma_wr.sv
rtl/host/msl_dma.sv
rtl/host/msl_entropy.sv
