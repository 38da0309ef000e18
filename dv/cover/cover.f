rcz_tb_cover_builder.sv
rcz_tb_cover_commands.sv
rcz_tb_cover_csr.sv
rcz_tb_cover_dma_rd.sv
rcz_tb_cover_fence.sv
rcz_tb_cover_pool.sv
rcz_tb_cover_pool_rnr.sv
rcz_tb_cover_psn_responder.sv
rcz_tb_cover_psn_segmenter.sv
rcz_tb_cover_psn_tracker.sv
rcz_tb_cover_receive.sv
rcz_tb_cover_responder.sv
rcz_tb_cover_slice.sv
rcz_tb_cover_tracker.sv
