// Read DMA cover points

module rcz_tb_cover_dma_rd
  import rcz_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic         [          RD_IDS-1:0] id_free,
    input logic                                rob_empty,
    input logic         [      RD_CLIENTS-1:0] beat_valid,
    input logic         [      RD_CLIENTS-1:0] beat_ready,
    input dma_rd_beat_t [      RD_CLIENTS-1:0] beat
);

  // Keep every read ID in flight
  cover_dma_all_ids_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) id_free == '0);

  // Allocate the whole reorder buffer
  cover_dma_rob_full :
  cover property (@(posedge clk) disable iff (!rst_n) rob_empty);

  // Deliver an error to each client
  cover_dma_error_sq_wqe :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid[RD_CLIENT_SQ_WQE] && beat_ready[RD_CLIENT_SQ_WQE] && beat[RD_CLIENT_SQ_WQE].error);

  cover_dma_error_rq_wqe :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid[RD_CLIENT_RQ_WQE] && beat_ready[RD_CLIENT_RQ_WQE] && beat[RD_CLIENT_RQ_WQE].error);

  cover_dma_error_request_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid[RD_CLIENT_REQ_PAY] && beat_ready[RD_CLIENT_REQ_PAY] && beat[RD_CLIENT_REQ_PAY].error);

  cover_dma_error_retransmit_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid[RD_CLIENT_RETX_PAY] && beat_ready[RD_CLIENT_RETX_PAY] && beat[RD_CLIENT_RETX_PAY].error);

  cover_dma_error_response_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid[RD_CLIENT_RSP_PAY] && beat_ready[RD_CLIENT_RSP_PAY] && beat[RD_CLIENT_RSP_PAY].error);

endmodule

bind rcz_dma_rd rcz_tb_cover_dma_rd u_tb_cover_dma_rd (
    .clk       (clk),
    .rst_n     (rst_n),
    .id_free   (u_issue.id_free_q),
    .rob_empty (issue_rob_free == '0),
    .beat_valid(dma_rd_client_beat_valid),
    .beat_ready(client_dma_rd_beat_ready),
    .beat      (dma_rd_client_beat)
);
