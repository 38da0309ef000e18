rcz_pkg.sv
rcz_reset_sync.sv
rcz_ram_sp.sv
rcz_ram_1r1w.sv
rcz_fifo.sv
rcz_tx_mark_fifo.sv
rcz_tag_age.sv
rcz_qpc_slice.sv
