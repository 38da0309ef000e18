// Stale mark FIFO checker binding

bind rcz_tx_mark_fifo rcz_tx_mark_fifo_chk #(
    .DEPTH(DEPTH)
) u_rcz_tx_mark_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .push_ready  (push_ready),
    .push_qpn    (push_qpn),
    .push_epoch  (push_epoch),
    .push_stale  (push_stale),
    .push_reset  (push_reset),
    .pop_valid   (pop_valid),
    .pop_ready   (pop_ready),
    .pop_stale   (pop_stale),
    .pop_reset   (pop_reset),
    .update_valid(update_valid),
    .update      (update)
);
