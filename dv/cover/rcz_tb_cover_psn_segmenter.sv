// Segmenter PSN wrap cover point

module rcz_tb_cover_psn_segmenter
  import rcz_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           new_fire,
    input tx_req_desc_t   new_desc
);

  // Send a middle or last packet at PSN zero
  cover_psn_wrap_segmenter :
  cover property (@(posedge clk) disable iff (!rst_n)
    new_fire && new_desc.psn == '0 &&
    new_desc.opcode inside {OP_SEND_MIDDLE, OP_SEND_LAST, OP_WRITE_MIDDLE, OP_WRITE_LAST});

endmodule

bind rcz_sq_sched rcz_tb_cover_psn_segmenter u_tb_cover_psn (
    .clk     (clk),
    .rst_n   (rst_n),
    .new_fire(sched_build_new_valid && build_sched_new_ready),
    .new_desc(sched_build_new_desc)
);
