// Completion queue checker binding

bind rcz_cq rcz_cq_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .retx_cq_cmp_valid  (retx_cq_cmp_valid),
    .cq_retx_cmp_ready  (cq_retx_cmp_ready),
    .retx_cq_cmp        (retx_cq_cmp),
    .retx_cq_cmp_aged   (retx_cq_cmp_aged),
    .resp_cq_cmp_valid  (resp_cq_cmp_valid),
    .cq_resp_cmp_ready  (cq_resp_cmp_ready),
    .resp_cq_cmp        (resp_cq_cmp),
    .resp_cq_cmp_aged   (resp_cq_cmp_aged),
    .qpc_cq_cfg_valid   (qpc_cq_cfg_valid),
    .cq_qpc_cfg_ready   (cq_qpc_cfg_ready),
    .qpc_cq_cfg         (qpc_cq_cfg),
    .cq_dma_wr_req_valid(cq_dma_wr_req_valid),
    .dma_wr_cq_req_ready(dma_wr_cq_req_ready),
    .cq_dma_wr_req      (cq_dma_wr_req),
    .cq_dma_wr_cqe      (cq_dma_wr_cqe),
    .out_push_valid     (valid_a2_q),
    .out_push_ready     (out_push_ready),
    .quiet              (quiet),
    .op_fire            (op_fire),
    .op_config          (pick_config),
    .mod_valid          (mod_valid),
    .busy_s2            (busy_s2_q)
);
