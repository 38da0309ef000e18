// Responder cover points

module rcz_tb_cover_responder
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         request_valid,
    input logic         serving,
    input logic         expected,
    input logic         duplicate,
    input logic         is_send,
    input logic         head_fetching,
    input logic         dup_read,
    input logic         ack_fire,
    input tx_ack_desc_t ack
);

  // Classify a request PSN
  cover_resp_psn_expected :
  cover property (@(posedge clk) disable iff (!rst_n) request_valid && serving && expected);

  cover_resp_psn_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) request_valid && serving && duplicate);

  cover_resp_psn_ahead :
  cover property (@(posedge clk) disable iff (!rst_n)
    request_valid && serving && !expected && !duplicate);

  // Send each NAK code the responder uses; it never sends a remote operational error
  cover_resp_nak_psn_seq :
  cover property (@(posedge clk) disable iff (!rst_n)
    ack_fire && ack.syndrome == {AETH_NAK, NAK_PSN_SEQ_ERR});

  cover_resp_nak_invalid_request :
  cover property (@(posedge clk) disable iff (!rst_n)
    ack_fire && ack.syndrome == {AETH_NAK, NAK_INVALID_REQ});

  cover_resp_nak_remote_access :
  cover property (@(posedge clk) disable iff (!rst_n)
    ack_fire && ack.syndrome == {AETH_NAK, NAK_REMOTE_ACCESS});

  cover_resp_nak_rnr :
  cover property (@(posedge clk) disable iff (!rst_n) ack_fire && ack.syndrome[7:5] == AETH_RNR_NAK);

  // Replay a duplicate Read
  cover_resp_duplicate_read_replay :
  cover property (@(posedge clk) disable iff (!rst_n) dup_read);

  // Meet a Send while its receive WQE is still being fetched
  cover_resp_send_meets_rq_fetch :
  cover property (@(posedge clk) disable iff (!rst_n)
    request_valid && serving && expected && is_send && head_fetching);

endmodule

bind rcz_resp rcz_tb_cover_responder u_tb_cover_responder (
    .clk          (clk),
    .rst_n        (rst_n),
    .request_valid(valid_s2_q && op_s2_q.kind == KIND_REQUEST),
    .serving      (u_modify.serving),
    .expected     (u_modify.expected),
    .duplicate    (u_modify.duplicate),
    .is_send      (info_s2_q.is_send),
    .head_fetching(u_modify.head.state == SLOT_FETCHING),
    .dup_read     (valid_s2_q && u_modify.modify_fx.count_dup_read),
    .ack_fire     (resp_build_ack_valid && build_resp_ack_ready),
    .ack          (resp_build_ack)
);
