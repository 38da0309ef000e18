// Responder PSN wrap cover point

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

bind rcz_resp rcz_tb_cover_psn_responder u_tb_cover_psn (
    .clk         (clk),
    .rst_n       (rst_n),
    .modify_valid(valid_s2_q),
    .modify_op   (op_s2_q),
    .modify_info (info_s2_q),
    .expected    (u_modify.expected)
);
