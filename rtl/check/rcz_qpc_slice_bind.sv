// Context slice checker binding

bind rcz_qpc_slice rcz_qpc_slice_chk #(
    .ROW_W (ROW_W),
    .NUM_QP(NUM_QP),
    .BANKS (BANKS),
    .TAG_W (TAG_W)
) u_rcz_qpc_slice_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_row        (init_row),
    .init_done       (init_done),
    .op_valid        (op_valid),
    .op_ready        (op_ready),
    .op_qpn          (op_qpn),
    .op_tag          (op_tag),
    .mod_valid       (mod_valid),
    .mod_qpn         (mod_qpn),
    .mod_tag         (mod_tag),
    .mod_row         (mod_row),
    .mod_write       (mod_write),
    .mod_row_new     (mod_row_new),
    .op_needs_read   (op_needs_read),
    .bank_buffer_full(bank_buffer_full)
);
