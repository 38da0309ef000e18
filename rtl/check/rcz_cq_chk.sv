// Completion queue checker

module rcz_cq_chk
  import rcz_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        retx_cq_cmp_valid,
    input logic        cq_retx_cmp_ready,
    input completion_t retx_cq_cmp,
    input logic        retx_cq_cmp_aged,
    input logic        resp_cq_cmp_valid,
    input logic        cq_resp_cmp_ready,
    input completion_t resp_cq_cmp,
    input logic        resp_cq_cmp_aged,
    input logic        qpc_cq_cfg_valid,
    input logic        cq_qpc_cfg_ready,
    input qp_cfg_t     qpc_cq_cfg,
    input logic        cq_dma_wr_req_valid,
    input logic        dma_wr_cq_req_ready,
    input dma_wr_req_t cq_dma_wr_req,
    input cqe_t        cq_dma_wr_cqe,
    input logic        cq_qpc_cqe_busy,
    input logic        out_push_valid,
    input logic        out_push_ready,
    input logic        address_valid,
    input logic        slice_ready,
    input logic        op_fire,
    input logic        op_config,
    input logic        mod_valid,
    input logic        mod_config,
    input logic        busy_s2
);

  logic       reset_take;
  logic       reset_mod;
  logic       out_take;
  logic [7:0] pushed_q;
  logic [7:0] popped_q;
  logic [7:0] mark_q;
  logic       armed_q;
  logic       took_q;

  assign reset_take = qpc_cq_cfg_valid && cq_qpc_cfg_ready && qpc_cq_cfg.kind == CFG_ROW_RESET;
  assign reset_mod  = mod_valid && mod_config;
  assign out_take   = cq_dma_wr_req_valid && dma_wr_cq_req_ready;

  // Mark the last CQE past the modify stage when a row reset reaches it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
      mark_q   <= '0;
      armed_q  <= 1'b0;
      took_q   <= 1'b0;
    end else begin
      took_q   <= reset_take;
      pushed_q <= pushed_q + 8'(out_push_valid);
      popped_q <= popped_q + 8'(out_take);
      if (reset_mod) begin
        mark_q  <= pushed_q + 8'(out_push_valid) + 8'(address_valid);
        armed_q <= 1'b1;
      end else if (armed_q && popped_q == mark_q) begin
        armed_q <= 1'b0;
      end
    end
  end

  // The reset is read as a level by disable iff, not as a clocked input
  /* verilator lint_off SYNCASYNCNET */

  // Producers hold their completions until taken
  retx_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    retx_cq_cmp_valid && !cq_retx_cmp_ready |=> retx_cq_cmp_valid && $stable(
      retx_cq_cmp
  ));

  resp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_cq_cmp_valid && !cq_resp_cmp_ready |=> resp_cq_cmp_valid && $stable(
      resp_cq_cmp
  ));

  // A completion marked aged stays marked until taken
  retx_aged_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    retx_cq_cmp_valid && !cq_retx_cmp_ready && retx_cq_cmp_aged |=> retx_cq_cmp_aged);

  resp_aged_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_cq_cmp_valid && !cq_resp_cmp_ready && resp_cq_cmp_aged |=> resp_cq_cmp_aged);

  retx_side_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    retx_cq_cmp_valid |-> !retx_cq_cmp.receive_side);

  resp_side_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_cq_cmp_valid |-> resp_cq_cmp.receive_side);

  cfg_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_cq_cfg_valid && !cq_qpc_cfg_ready |=> qpc_cq_cfg_valid && $stable(
      qpc_cq_cfg
  ));

  // A row reset is a slice op, taken whenever the slice has room
  reset_op_a :
  assert property (@(posedge clk) disable iff (!rst_n) reset_take |-> op_fire && op_config);

  reset_at_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_cq_cfg_valid && qpc_cq_cfg.kind == CFG_ROW_RESET && slice_ready |-> cq_qpc_cfg_ready);

  // The CQE report stands from the take until the CQEs ahead of the reset have been taken
  report_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) reset_take |=> cq_qpc_cqe_busy);

  report_modify_a :
  assert property (@(posedge clk) disable iff (!rst_n) reset_mod |-> cq_qpc_cqe_busy);

  report_ahead_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed_q && popped_q != mark_q |-> cq_qpc_cqe_busy);

  report_falls_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !armed_q && !reset_mod && !took_q |-> !cq_qpc_cqe_busy);

  cover property (@(posedge clk) disable iff (!rst_n)
    reset_take && cq_dma_wr_req_valid && !dma_wr_cq_req_ready);

  // The slice answers every op two cycles after it takes it
  slice_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) mod_valid == busy_s2);

  // CQE writes
  out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_push_valid |-> out_push_ready);

  out_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_req_valid && !dma_wr_cq_req_ready |=> cq_dma_wr_req_valid && $stable(
      {cq_dma_wr_req, cq_dma_wr_cqe}
  ));

  out_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_req_valid |-> cq_dma_wr_req.kind == WR_KIND_CQE && cq_dma_wr_req.addr[4:0] == '0 &&
        cq_dma_wr_req.length == pkt_len_t'(CQE_BYTES) && cq_dma_wr_req.source_offset == '0 &&
        cq_dma_wr_cqe.flags[7:1] == '0 && cq_dma_wr_cqe.reserved_hi == '0 &&
        cq_dma_wr_cqe.reserved_c == '0 && cq_dma_wr_cqe.reserved_7 == '0 &&
        cq_dma_wr_cqe.qpn[15:QPN_W] == '0);

  failed_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_req_valid && cq_dma_wr_cqe.status != WC_SUCCESS |-> cq_dma_wr_cqe.byte_len == '0 &&
        (cq_dma_wr_cqe.opcode == CQE_OP_SEND || cq_dma_wr_cqe.opcode == CQE_OP_RECV));

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cq_retx_cmp_ready, cq_resp_cmp_ready, cq_qpc_cfg_ready, cq_dma_wr_req_valid, cq_qpc_cqe_busy}
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
