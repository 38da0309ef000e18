// Receive path cover points

module rcz_tb_cover_receive
  import rcz_pkg::*;
  import rcz_rx_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         classify_valid,
    input rx_outcome_e  outcome,
    input logic         resp_disp_fire,
    input disposition_t resp_disp,
    input logic         retx_disp_fire,
    input disposition_t retx_disp,
    input logic         exc_full
);

  // Classify a frame each way
  cover_rx_drop_mac :
  cover property (@(posedge clk) disable iff (!rst_n) classify_valid && outcome == OUTCOME_DROP_MAC);

  cover_rx_drop_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) classify_valid && outcome == OUTCOME_DROP_BUF);

  cover_rx_drop_checksum :
  cover property (@(posedge clk) disable iff (!rst_n) classify_valid && outcome == OUTCOME_DROP_CSUM);

  cover_rx_drop_state :
  cover property (@(posedge clk) disable iff (!rst_n) classify_valid && outcome == OUTCOME_DROP_STATE);

  cover_rx_exception :
  cover property (@(posedge clk) disable iff (!rst_n) classify_valid && outcome == OUTCOME_EXCEPTION);

  cover_rx_to_responder :
  cover property (@(posedge clk) disable iff (!rst_n) classify_valid && outcome == OUTCOME_RESPONDER);

  cover_rx_to_tracker :
  cover property (@(posedge clk) disable iff (!rst_n) classify_valid && outcome == OUTCOME_TRACKER);

  // Take each disposition kind from the responder and the tracker
  cover_rx_resp_disp_drop :
  cover property (@(posedge clk) disable iff (!rst_n) resp_disp_fire && resp_disp.kind == DISP_DROP);

  cover_rx_resp_disp_write :
  cover property (@(posedge clk) disable iff (!rst_n) resp_disp_fire && resp_disp.kind == DISP_WRITE);

  cover_rx_resp_disp_no_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
    resp_disp_fire && resp_disp.kind == DISP_NO_PAYLOAD);

  cover_rx_retx_disp_drop :
  cover property (@(posedge clk) disable iff (!rst_n) retx_disp_fire && retx_disp.kind == DISP_DROP);

  cover_rx_retx_disp_write :
  cover property (@(posedge clk) disable iff (!rst_n) retx_disp_fire && retx_disp.kind == DISP_WRITE);

  cover_rx_retx_disp_no_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
    retx_disp_fire && retx_disp.kind == DISP_NO_PAYLOAD);

  // Fill the exception FIFO
  cover_rx_exception_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) exc_full);

endmodule

bind rcz_rx rcz_tb_cover_receive u_tb_cover_receive (
    .clk           (clk),
    .rst_n         (rst_n),
    .classify_valid(u_classify.valid_s5),
    .outcome       (u_classify.final_s5.outcome),
    .resp_disp_fire(resp_rx_disp_valid && rx_resp_disp_ready),
    .resp_disp     (resp_rx_disp),
    .retx_disp_fire(retx_rx_disp_valid && rx_retx_disp_ready),
    .retx_disp     (retx_rx_disp),
    .exc_full      (32'(u_exc.committed_q) == rcz_rx_pkg::EXC_FIFO_BEATS)
);
