check/rcz_fifo_chk.sv
check/rcz_fifo_bind.sv
check/rcz_tx_mark_fifo_chk.sv
check/rcz_tx_mark_fifo_bind.sv
check/rcz_qpc_slice_chk.sv
check/rcz_qpc_slice_bind.sv
check/rcz_icrc_chk.sv
check/rcz_icrc_bind.sv
check/rcz_dma_rd_chk.sv
check/rcz_dma_rd_bind.sv
check/rcz_tx_build_chk.sv
check/rcz_tx_build_bind.sv
check/rcz_dma_wr_chk.sv
check/rcz_dma_wr_bind.sv
check/rcz_cq_chk.sv
check/rcz_cq_bind.sv
check/rcz_rresp_chk.sv
check/rcz_rresp_bind.sv
check/rcz_rx_chk.sv
check/rcz_rx_bind.sv
check/rcz_resp_chk.sv
check/rcz_resp_bind.sv
check/rcz_csr_chk.sv
check/rcz_csr_bind.sv
check/rcz_qpc_chk.sv
check/rcz_qpc_bind.sv
check/rcz_retx_chk.sv
check/rcz_retx_bind.sv
check/rcz_retx_compl_chk.sv
check/rcz_retx_compl_bind.sv
check/rcz_sq_sched_chk.sv
check/rcz_sq_sched_bind.sv
check/rcz_sq_flush_bind.sv
