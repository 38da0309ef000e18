// PSN wrap cover points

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

module rcz_tb_cover_psn_responder
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      modify_valid,
    input resp_op_t  modify_op,
    input req_info_t modify_info,
    input logic      expected
);

  // Accept a middle or last packet at PSN zero
  cover_psn_wrap_responder :
  cover property (@(posedge clk) disable iff (!rst_n)
    modify_valid && modify_op.kind == KIND_REQUEST && expected && modify_info.psn == '0 &&
    !modify_info.first);

endmodule

module rcz_tb_cover_psn_tracker
  import rcz_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start_fire,
    input wqe_start_t start
);

  logic wraps;

  // Find a started WQE whose packets run past the largest PSN
  always_comb begin
    wraps = 1'b0;
    for (int entry = 0; entry < WQE_PER_START; entry++) begin
      if (entry < int'(start.count) && start.entries[entry].packets > 24'd1 &&
          25'(start.entries[entry].first_psn) + 25'(start.entries[entry].packets) > 25'h100_0000) begin
        wraps = 1'b1;
      end
    end
  end

  cover_psn_wrap_tracker :
  cover property (@(posedge clk) disable iff (!rst_n) start_fire && !start.flush && wraps);

endmodule

bind rcz_sq_sched rcz_tb_cover_psn_segmenter u_tb_cover_psn (
    .clk     (clk),
    .rst_n   (rst_n),
    .new_fire(sched_build_new_valid && build_sched_new_ready),
    .new_desc(sched_build_new_desc)
);

bind rcz_resp rcz_tb_cover_psn_responder u_tb_cover_psn (
    .clk         (clk),
    .rst_n       (rst_n),
    .modify_valid(valid_s2_q),
    .modify_op   (op_s2_q),
    .modify_info (info_s2_q),
    .expected    (u_modify.expected)
);

bind rcz_retx rcz_tb_cover_psn_tracker u_tb_cover_psn (
    .clk       (clk),
    .rst_n     (rst_n),
    .start_fire(sched_retx_start_valid && retx_sched_start_ready),
    .start     (sched_retx_start)
);
