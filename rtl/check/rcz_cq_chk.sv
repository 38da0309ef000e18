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
    input logic        out_push_valid,
    input logic        out_push_ready,
    input logic        quiet,
    input logic        op_fire,
    input logic        op_config,
    input logic        mod_valid,
    input logic        busy_s2
);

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

  // A row reset is taken only with no CQE left on its way to the write DMA
  reset_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_cq_cfg_valid && cq_qpc_cfg_ready && qpc_cq_cfg.kind == CFG_ROW_RESET |-> quiet && op_fire &&
        op_config);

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
      {cq_retx_cmp_ready, cq_resp_cmp_ready, cq_qpc_cfg_ready, cq_dma_wr_req_valid}
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
