// Command cover points

module rcz_tb_cover_commands
  import rcz_pkg::*;
#(
    parameter int NUM_QP = 1024
) (
    input logic     clk,
    input logic     rst_n,
    input logic     cmd_fire,
    input cmd_req_t cmd,
    input logic     rsp_valid,
    input cmd_rsp_t rsp
);

  cmd_req_t          cmd_q;
  logic              destroyed_q[NUM_QP];
  logic              modify_ok;
  logic              modify_refused;
  logic              reused;

  // Hold the command until its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (cmd_fire) begin
      cmd_q <= cmd;
    end
  end

  // Remember destroyed QPNs to see them come back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qpn = 0; qpn < NUM_QP; qpn++) destroyed_q[qpn] <= 1'b0;
    end else if (rsp_valid && rsp.status == CMD_OK) begin
      if (cmd_q.op == CMD_DESTROY) destroyed_q[32'(cmd_q.qpn)%NUM_QP] <= 1'b1;
      if (cmd_q.op == CMD_CREATE) destroyed_q[32'(rsp.qpn)%NUM_QP] <= 1'b0;
    end
  end

  assign modify_ok = rsp_valid && cmd_q.op == CMD_MODIFY && rsp.status == CMD_OK;
  assign modify_refused = rsp_valid && cmd_q.op == CMD_MODIFY && rsp.status == CMD_ERR_BAD_STATE;
  assign reused = rsp_valid && cmd_q.op == CMD_CREATE && rsp.status == CMD_OK &&
      destroyed_q[32'(rsp.qpn)%NUM_QP];

  // Complete each command
  cover_cmd_create_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && cmd_q.op == CMD_CREATE && rsp.status == CMD_OK);

  cover_cmd_query_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && cmd_q.op == CMD_QUERY && rsp.status == CMD_OK);

  cover_cmd_destroy_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && cmd_q.op == CMD_DESTROY && rsp.status == CMD_OK);

  // Take each legal transition, by target state
  cover_cmd_modify_to_rst :
  cover property (@(posedge clk) disable iff (!rst_n) modify_ok && cmd_q.target_state == QPS_RST);

  cover_cmd_modify_to_init :
  cover property (@(posedge clk) disable iff (!rst_n) modify_ok && cmd_q.target_state == QPS_INIT);

  cover_cmd_modify_to_rtr :
  cover property (@(posedge clk) disable iff (!rst_n) modify_ok && cmd_q.target_state == QPS_RTR);

  cover_cmd_modify_to_rts :
  cover property (@(posedge clk) disable iff (!rst_n) modify_ok && cmd_q.target_state == QPS_RTS);

  cover_cmd_modify_to_sqd :
  cover property (@(posedge clk) disable iff (!rst_n) modify_ok && cmd_q.target_state == QPS_SQD);

  cover_cmd_modify_to_err :
  cover property (@(posedge clk) disable iff (!rst_n) modify_ok && cmd_q.target_state == QPS_ERR);

  // Refuse a transition
  cover_cmd_modify_refused :
  cover property (@(posedge clk) disable iff (!rst_n) modify_refused);

  cover_cmd_bad_qpn :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.status == CMD_ERR_BAD_QPN);

  cover_cmd_bad_attr :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.status == CMD_ERR_BAD_ATTR);

  cover_cmd_no_qpn :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.status == CMD_ERR_NO_QPN);

  // Destroy a QP and hand its QPN out again
  cover_cmd_qpn_reused :
  cover property (@(posedge clk) disable iff (!rst_n) reused);

endmodule

bind rcz_qpc rcz_tb_cover_commands #(
    .NUM_QP(NUM_QP)
) u_tb_cover_commands (
    .clk      (clk),
    .rst_n    (rst_n),
    .cmd_fire (csr_qpc_cmd_valid && qpc_csr_cmd_ready),
    .cmd      (csr_qpc_cmd),
    .rsp_valid(qpc_csr_rsp_valid),
    .rsp      (qpc_csr_rsp)
);
