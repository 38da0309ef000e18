// QP context store checker

module rcz_qpc_chk
  import rcz_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int NUM_CFG_PORTS = 5,
    parameter int NUM_ERR_PORTS = 4,
    parameter int WRITE_COUNT_W = 16
) (
    input logic                                clk,
    // verilator lint_off SYNCASYNCNET
    // The design resets asynchronously on rst_n and the properties only use it to disable.
    input logic                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                                csr_qpc_cmd_valid,
    input logic                                qpc_csr_cmd_ready,
    // The properties read only some fields of the command and the response
    // verilator lint_off UNUSEDSIGNAL
    input cmd_req_t                            csr_qpc_cmd,
    input logic                                qpc_csr_rsp_valid,
    input cmd_rsp_t                            qpc_csr_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                qpc_csr_init_busy,
    input logic                                qpc_csr_stale_event,
    input logic                                qpc_csr_event_valid,
    input logic                                csr_qpc_event_ready,
    input async_event_t                        qpc_csr_event,
    input logic         [   NUM_CFG_PORTS-1:0] qpc_owner_cfg_valid,
    input logic         [   NUM_CFG_PORTS-1:0] owner_qpc_cfg_ready,
    input qp_cfg_t                             qpc_owner_cfg,
    input logic         [   NUM_CFG_PORTS-1:0] owner_qpc_init_done,
    input logic         [   NUM_ERR_PORTS-1:0] unit_qpc_err_valid,
    input logic         [   NUM_ERR_PORTS-1:0] qpc_unit_err_ready,
    input logic                                retx_qpc_drained_valid,
    input logic                                qpc_retx_drained_ready,
    input logic                                qpc_resp_mr_valid,
    input logic                                resp_qpc_mr_ready,
    input logic         [        MR_IDX_W-1:0] qpc_resp_mr_index,
    input mr_entry_t                           qpc_resp_mr_entry,
    input tag_t                                arrival_next,
    input tag_t                                drain_next,
    input logic         [   WRITE_COUNT_W-1:0] write_issued,
    input logic         [   WRITE_COUNT_W-1:0] write_responded,
    input logic                                list_fill_active,
    input logic         [$clog2(NUM_QP+1)-1:0] list_count,
    input logic                                list_pop,
    input logic                                list_push,
    input logic                                pend_take,
    input logic                                pend_update,
    input logic                                pend_stale_owed,
    input logic         [                 1:0] pend_stale_count
);

  localparam int ErrSources = NUM_ERR_PORTS + 1;
  localparam int ErrWaitMax = 4 * ErrSources;

  logic                     flush_cfg;
  logic                     flush_pending_q;
  tag_t                     flush_tag_q;
  logic                     flush_passed_q;
  logic [WRITE_COUNT_W-1:0] flush_fence_q;
  logic [WRITE_COUNT_W-1:0] fence_distance;

  // Remember a Modify into ERR or RST and when its drain and fence conditions first held
  assign flush_cfg = qpc_owner_cfg_valid != '0 && csr_qpc_cmd_valid &&
      csr_qpc_cmd.op == CMD_MODIFY && csr_qpc_cmd.mask[MASK_STATE] &&
      csr_qpc_cmd.qpn == qpc_owner_cfg.qpn && csr_qpc_cmd.target_state == qpc_owner_cfg.state &&
      (qpc_owner_cfg.kind == CFG_ROW_RESET ||
      (qpc_owner_cfg.kind == CFG_STATE && qpc_owner_cfg.state == QPS_ERR));
  assign fence_distance = write_responded - flush_fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending_q <= 1'b0;
      flush_passed_q  <= 1'b0;
    end else if (qpc_csr_rsp_valid) begin
      flush_pending_q <= 1'b0;
      flush_passed_q  <= 1'b0;
    end else if (flush_cfg) begin
      flush_pending_q <= 1'b1;
      flush_passed_q  <= 1'b0;
    end else if (flush_pending_q && !flush_passed_q && tag_passed(
            flush_tag_q, drain_next, arrival_next
        )) begin
      flush_passed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_cfg) begin
      flush_tag_q <= qpc_owner_cfg.flush_tag;
    end
    if (flush_pending_q && !flush_passed_q && tag_passed(
            flush_tag_q, drain_next, arrival_next
        )) begin
      flush_fence_q <= write_issued;
    end
  end

  flush_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_csr_rsp_valid && flush_pending_q |-> flush_passed_q &&
        !fence_distance[WRITE_COUNT_W-1]);

  // Command handshake completes with the response
  cmd_ready_rsp_a :
  assert property (@(posedge clk) disable iff (!rst_n) qpc_csr_cmd_ready == qpc_csr_rsp_valid);

  rsp_cmd_a :
  assert property (@(posedge clk) disable iff (!rst_n) qpc_csr_rsp_valid |-> csr_qpc_cmd_valid);

  create_qpn_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_csr_rsp_valid && csr_qpc_cmd.op == CMD_CREATE && qpc_csr_rsp.status == CMD_OK |->
        qpc_csr_rsp.qpn >= QPN_W'(2) && int'(qpc_csr_rsp.qpn) < NUM_QP);

  // Broadcast held per owner until taken
  for (genvar port = 0; port < NUM_CFG_PORTS; port++) begin : g_cfg
    cfg_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      qpc_owner_cfg_valid[port] && !owner_qpc_cfg_ready[port] |=>
          qpc_owner_cfg_valid[port] && $stable(
        qpc_owner_cfg
    ));
  end

  cfg_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_owner_cfg_valid != '0 |-> qpc_owner_cfg.state != QPS_SQE &&
        qpc_owner_cfg.state <= QPS_ERR && int'(qpc_owner_cfg.qpn) >= 2 &&
        int'(qpc_owner_cfg.qpn) < NUM_QP);

  cfg_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_owner_cfg_valid != '0 && qpc_owner_cfg.kind == CFG_ROW_RESET |->
        qpc_owner_cfg.state == QPS_RST);

  // Nothing leaves before the init sweep ends
  init_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_csr_init_busy |-> qpc_owner_cfg_valid == '0 && !qpc_csr_event_valid &&
        !qpc_resp_mr_valid && !qpc_csr_rsp_valid && qpc_unit_err_ready == '0);

  init_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) !qpc_csr_init_busy |=> !qpc_csr_init_busy);

  init_owners_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_csr_init_busy ##1 !qpc_csr_init_busy |-> $past(
      owner_qpc_init_done
  ) == '1 && !$past(
      list_fill_active
  ));

  // Events and MR writes held until taken
  event_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_csr_event_valid && !csr_qpc_event_ready |=> qpc_csr_event_valid && $stable(
      qpc_csr_event
  ));

  mr_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_resp_mr_valid && !resp_qpc_mr_ready |=> qpc_resp_mr_valid && $stable(
      {qpc_resp_mr_index, qpc_resp_mr_entry}
  ));

  // Inputs taken only when offered
  err_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      qpc_unit_err_ready
  ) && (qpc_unit_err_ready & ~unit_qpc_err_valid) == '0);

  drained_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_retx_drained_ready |-> retx_qpc_drained_valid);

  // Every error event and drained notice is taken within a few cycles, also during a broadcast
  logic [ErrSources-1:0] source_valid;
  logic [ErrSources-1:0] source_ready;
  int                    source_wait_q[ErrSources];

  assign source_valid = {retx_qpc_drained_valid, unit_qpc_err_valid};
  assign source_ready = {qpc_retx_drained_ready, qpc_unit_err_ready};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < ErrSources; source++) source_wait_q[source] <= 0;
    end else begin
      for (int source = 0; source < ErrSources; source++) begin
        source_wait_q[source] <= (source_valid[source] && !source_ready[source] &&
            !qpc_csr_init_busy) ? source_wait_q[source] + 1 : 0;
      end
    end
  end

  for (genvar source = 0; source < ErrSources; source++) begin : g_source
    source_wait_a :
    assert property (@(posedge clk) disable iff (!rst_n) source_wait_q[source] < ErrWaitMax);
  end

  // The engine takes a pending row only in a cycle without a table write of its own
  pend_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(pend_take && pend_update));

  // A second discarded event of one cycle is counted in the next, which has no other
  stale_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n) pend_stale_owed |-> pend_stale_count == '0);

  // Free list bounds
  list_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(list_count) <= NUM_QP - 2);

  list_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n) list_pop |-> list_count != '0);

  list_push_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_push && !list_fill_active |-> int'(list_count) < NUM_QP - 2 || list_pop);

  // Known control outputs
  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        qpc_csr_cmd_ready,
        qpc_csr_rsp_valid,
        qpc_csr_init_busy,
        qpc_csr_stale_event,
        qpc_csr_event_valid,
        qpc_owner_cfg_valid,
        qpc_unit_err_ready,
        qpc_retx_drained_ready,
        qpc_resp_mr_valid
      }
  ));

endmodule
