rtl/chk/msl_dma_chk.sv
rtl/chk/msl_dma_split_chk.sv
rtl/chk/msl_dma_req_arb_chk.sv
rtl/chk/msl_dma_rd_track_chk.sv
rtl/chk/msl_dma_rd_out_chk.sv
rtl/chk/msl_dma_wr_chk.sv
rtl/chk/msl_dma_wr_resp_chk.sv
rtl/chk/msl_entropy_chk.sv
