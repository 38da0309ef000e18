rcz_tb_cover_slice.sv
rcz_tb_cover_psn.sv
rcz_tb_cover_pool.sv
rcz_tb_cover_builder.sv
rcz_tb_cover_receive.sv
rcz_tb_cover_responder.sv
rcz_tb_cover_tracker.sv
rcz_tb_cover_dma.sv
rcz_tb_cover_commands.sv
