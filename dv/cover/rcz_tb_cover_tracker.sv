// Retransmission tracker cover points

module rcz_tb_cover_tracker
  import rcz_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    rewind_fire,
    input rewind_t rewind,
    input logic    mod_valid,
    input logic    suppressed,
    input logic    rnr_enter,
    input logic    rnr_exit,
    input logic    retry_out,
    input logic    rnr_out,
    input logic    ghost_ack
);

  // Rewind for each reason
  cover_retx_rewind_seq_nak :
  cover property (@(posedge clk) disable iff (!rst_n) rewind_fire && rewind.reason == REWIND_SEQ_NAK);

  cover_retx_rewind_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rewind_fire && rewind.reason == REWIND_TIMEOUT);

  cover_retx_rewind_rnr :
  cover property (@(posedge clk) disable iff (!rst_n) rewind_fire && rewind.reason == REWIND_RNR);

  cover_retx_rewind_read :
  cover property (@(posedge clk) disable iff (!rst_n) rewind_fire && rewind.reason == REWIND_READ);

  // Hold back a second rewind while one is pending
  cover_retx_rewind_suppressed :
  cover property (@(posedge clk) disable iff (!rst_n) mod_valid && suppressed);

  // Enter and leave RNR wait
  cover_retx_rnr_wait_entered :
  cover property (@(posedge clk) disable iff (!rst_n) mod_valid && rnr_enter && !rnr_out);

  cover_retx_rnr_wait_left :
  cover property (@(posedge clk) disable iff (!rst_n) mod_valid && rnr_exit);

  // Run out of retries and of RNR retries
  cover_retx_retry_count_zero :
  cover property (@(posedge clk) disable iff (!rst_n) mod_valid && retry_out);

  cover_retx_rnr_count_zero :
  cover property (@(posedge clk) disable iff (!rst_n) mod_valid && rnr_out);

  // Take an ACK older than the oldest unacknowledged PSN
  cover_retx_ghost_ack :
  cover property (@(posedge clk) disable iff (!rst_n) mod_valid && ghost_ack);

endmodule

bind rcz_retx rcz_tb_cover_tracker u_tb_cover_tracker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rewind_fire(retx_sched_rewind_valid && sched_retx_rewind_ready),
    .rewind     (retx_sched_rewind),
    .mod_valid  (state_mod_valid),
    .suppressed (u_track.suppressed),
    .rnr_enter  (u_track.rnr_enter),
    .rnr_exit   (u_track.rnr_exit),
    .retry_out  (u_track.retry_out),
    .rnr_out    (u_track.rnr_out),
    .ghost_ack  (op_s3.kind == rcz_retx_pkg::OP_RSP && !u_track.stale && op_s3.rsp == rcz_retx_pkg::RSP_ACK &&
                 u_track.in_send && !u_track.st.failed && u_track.below_next && u_track.before_una)
);
