// Tracker completion order checker binding

bind rcz_retx rcz_retx_compl_chk #(
    .NUM_QP(NUM_QP)
) u_compl_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_valid  (qpc_retx_cfg_valid),
    .cfg_ready  (retx_qpc_cfg_ready),
    .cfg        (qpc_retx_cfg),
    .start_valid(sched_retx_start_valid),
    .start_ready(retx_sched_start_ready),
    .start      (sched_retx_start),
    .hdr_valid  (rx_retx_hdr_valid),
    .hdr_ready  (retx_rx_hdr_ready),
    .hdr        (rx_retx_hdr),
    .cpl_valid  (retx_cq_cpl_valid),
    .cpl_ready  (cq_retx_cpl_ready),
    .cpl        (retx_cq_cpl)
);
