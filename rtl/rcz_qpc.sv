// QP context store and command engine

module rcz_qpc
  import rcz_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int PMTU_MAX = PMTU_MAX_DEFAULT,
    parameter int NUM_CFG_PORTS = 5,
    parameter int NUM_ERR_PORTS = 4,
    parameter int WRITE_COUNT_W = 16
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             csr_qpc_cmd_valid,
    output logic                             qpc_csr_cmd_ready,
    input  cmd_req_t                         csr_qpc_cmd,
    output logic                             qpc_csr_rsp_valid,
    output cmd_rsp_t                         qpc_csr_rsp,
    output logic                             qpc_csr_init_busy,
    output logic                             qpc_csr_stale_event,
    output logic                             qpc_csr_event_valid,
    input  logic                             csr_qpc_event_ready,
    output async_event_t                     qpc_csr_event,
    output logic         [NUM_CFG_PORTS-1:0] qpc_owner_cfg_valid,
    input  logic         [NUM_CFG_PORTS-1:0] owner_qpc_cfg_ready,
    output qp_cfg_t                          qpc_owner_cfg,
    input  logic         [NUM_CFG_PORTS-1:0] owner_qpc_init_done,
    input  logic         [NUM_ERR_PORTS-1:0] unit_qpc_err_valid,
    output logic         [NUM_ERR_PORTS-1:0] qpc_unit_err_ready,
    input  qp_err_t      [NUM_ERR_PORTS-1:0] unit_qpc_err,
    input  logic                             retx_qpc_drained_valid,
    output logic                             qpc_retx_drained_ready,
    input  qpn_t                             retx_qpc_drained_qpn,
    input  gen_t                             retx_qpc_drained_gen,
    output logic                             qpc_resp_mr_valid,
    input  logic                             resp_qpc_mr_ready,
    output logic         [     MR_IDX_W-1:0] qpc_resp_mr_index,
    output mr_entry_t                        qpc_resp_mr_entry,
    input  tag_t                             rx_qpc_arrival_next,
    input  tag_t                             rx_qpc_drain_next,
    input  logic         [WRITE_COUNT_W-1:0] dma_wr_qpc_issued,
    input  logic         [WRITE_COUNT_W-1:0] dma_wr_qpc_responded,
    input  logic                             build_qpc_tx_busy,
    input  logic                             rresp_qpc_tx_busy,
    input  logic                             cq_qpc_cqe_busy,
    input  logic                             build_qpc_hdr_read,
    // The builder reads only QPNs below NUM_QP, so the upper bits go unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  qpn_t                             build_qpc_hdr_qpn,
    /* verilator lint_on UNUSEDSIGNAL */
    output tx_hdr_t                          qpc_build_hdr,
    input  logic                             rx_qpc_state_read,
    input  qpn_t                             rx_qpc_state_qpn,
    output rx_state_t                        qpc_rx_state
);

  localparam int IndexW = $clog2(NUM_QP);

  // Check parameters
  localparam bit NumQpBad = NUM_QP < NUM_QP_MIN || NUM_QP > NUM_QP_MAX ||
      (NUM_QP & (NUM_QP - 1)) != 0;

  if (NumQpBad) begin : g_bad_num_qp
    $error("NUM_QP must be a power of two from 64 to 4096");
  end
  if (NUM_CFG_PORTS < 1 || NUM_ERR_PORTS < 1) begin : g_bad_ports
    $error("NUM_CFG_PORTS and NUM_ERR_PORTS must be at least 1");
  end
  if (WRITE_COUNT_W < 2) begin : g_bad_count
    $error("WRITE_COUNT_W must be at least 2");
  end

  tag_t                           arrival_next_q;
  tag_t                           drain_next_q;
  logic       [WRITE_COUNT_W-1:0] write_issued_q;
  logic       [WRITE_COUNT_W-1:0] write_responded_q;
  logic                           tx_busy_q;
  logic                           cqe_busy_q;
  logic                           pend_engine_next_valid;
  logic       [       IndexW-1:0] pend_engine_next_qpn;
  logic       [       IndexW-1:0] engine_pend_probe_qpn;
  logic                           pend_engine_probe_hit;
  logic                           engine_pend_take;
  logic       [       IndexW-1:0] engine_pend_take_qpn;
  logic                           pend_engine_err;
  err_cause_e                     pend_engine_cause;
  logic                           pend_engine_drained;
  logic                           engine_rx_closed;
  logic                           list_engine_init_done;
  logic                           list_engine_empty;
  logic                           engine_list_pop;
  qpn_t                           list_engine_pop_qpn;
  logic                           engine_list_push;
  logic       [       IndexW-1:0] engine_list_push_qpn;
  logic                           engine_hdr_write;
  logic       [       IndexW-1:0] engine_hdr_addr;
  tx_hdr_t                        engine_hdr_data;
  logic                           engine_rx_write;
  logic       [       IndexW-1:0] engine_rx_addr;
  rx_state_t                      engine_rx_data;
  rx_state_t                      rx_table_data;
  logic                           rx_in_range_q;

  // Register the flush inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_next_q <= '0;
      drain_next_q <= '0;
      write_issued_q <= '0;
      write_responded_q <= '0;
      tx_busy_q <= 1'b0;
      cqe_busy_q <= 1'b0;
    end else begin
      arrival_next_q <= rx_qpc_arrival_next;
      drain_next_q <= rx_qpc_drain_next;
      write_issued_q <= dma_wr_qpc_issued;
      write_responded_q <= dma_wr_qpc_responded;
      tx_busy_q <= build_qpc_tx_busy || rresp_qpc_tx_busy;
      cqe_busy_q <= cq_qpc_cqe_busy;
    end
  end

  rcz_qpc_engine #(
      .NUM_QP       (NUM_QP),
      .PMTU_MAX     (PMTU_MAX),
      .NUM_CFG_PORTS(NUM_CFG_PORTS),
      .WRITE_COUNT_W(WRITE_COUNT_W)
  ) u_engine (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_qpc_cmd_valid      (csr_qpc_cmd_valid),
      .qpc_csr_cmd_ready      (qpc_csr_cmd_ready),
      .csr_qpc_cmd            (csr_qpc_cmd),
      .qpc_csr_rsp_valid      (qpc_csr_rsp_valid),
      .qpc_csr_rsp            (qpc_csr_rsp),
      .qpc_csr_init_busy      (qpc_csr_init_busy),
      .qpc_csr_event_valid    (qpc_csr_event_valid),
      .csr_qpc_event_ready    (csr_qpc_event_ready),
      .qpc_csr_event          (qpc_csr_event),
      .pend_engine_next_valid (pend_engine_next_valid),
      .pend_engine_next_qpn   (pend_engine_next_qpn),
      .engine_pend_probe_qpn  (engine_pend_probe_qpn),
      .pend_engine_probe_hit  (pend_engine_probe_hit),
      .engine_pend_take       (engine_pend_take),
      .engine_pend_take_qpn   (engine_pend_take_qpn),
      .pend_engine_err        (pend_engine_err),
      .pend_engine_cause      (pend_engine_cause),
      .pend_engine_drained    (pend_engine_drained),
      .qpc_owner_cfg_valid    (qpc_owner_cfg_valid),
      .owner_qpc_cfg_ready    (owner_qpc_cfg_ready),
      .qpc_owner_cfg          (qpc_owner_cfg),
      .owners_engine_init_done(&owner_qpc_init_done),
      .qpc_resp_mr_valid      (qpc_resp_mr_valid),
      .resp_qpc_mr_ready      (resp_qpc_mr_ready),
      .qpc_resp_mr_index      (qpc_resp_mr_index),
      .qpc_resp_mr_entry      (qpc_resp_mr_entry),
      .arrival_next           (arrival_next_q),
      .drain_next             (drain_next_q),
      .write_issued           (write_issued_q),
      .write_responded        (write_responded_q),
      .tx_busy                (tx_busy_q),
      .cqe_busy               (cqe_busy_q),
      .list_engine_init_done  (list_engine_init_done),
      .list_engine_empty      (list_engine_empty),
      .engine_list_pop        (engine_list_pop),
      .list_engine_pop_qpn    (list_engine_pop_qpn),
      .engine_list_push       (engine_list_push),
      .engine_list_push_qpn   (engine_list_push_qpn),
      .engine_hdr_write       (engine_hdr_write),
      .engine_hdr_addr        (engine_hdr_addr),
      .engine_hdr_data        (engine_hdr_data),
      .engine_rx_write        (engine_rx_write),
      .engine_rx_addr         (engine_rx_addr),
      .engine_rx_data         (engine_rx_data)
  );

  assign engine_rx_closed = engine_rx_data.state == QPS_ERR || engine_rx_data.state == QPS_RST;

  // Error events and drained notices wait here, one row per QP, so no event waits on the engine
  rcz_qpc_pending #(
      .NUM_QP       (NUM_QP),
      .NUM_ERR_PORTS(NUM_ERR_PORTS)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .init_busy(qpc_csr_init_busy),
      .unit_qpc_err_valid(unit_qpc_err_valid),
      .qpc_unit_err_ready(qpc_unit_err_ready),
      .unit_qpc_err(unit_qpc_err),
      .retx_qpc_drained_valid(retx_qpc_drained_valid),
      .qpc_retx_drained_ready(qpc_retx_drained_ready),
      .retx_qpc_drained_qpn(retx_qpc_drained_qpn),
      .retx_qpc_drained_gen(retx_qpc_drained_gen),
      .engine_pend_update(engine_rx_write),
      .engine_pend_update_qpn(engine_rx_addr),
      .engine_pend_update_allocated(engine_rx_data.allocated),
      .engine_pend_update_closed   (engine_rx_closed),
      .engine_pend_update_gen(engine_rx_data.gen),
      .engine_pend_take(engine_pend_take),
      .engine_pend_take_qpn(engine_pend_take_qpn),
      .pend_engine_err(pend_engine_err),
      .pend_engine_cause(pend_engine_cause),
      .pend_engine_drained(pend_engine_drained),
      .pend_engine_next_valid(pend_engine_next_valid),
      .pend_engine_next_qpn(pend_engine_next_qpn),
      .engine_pend_probe_qpn(engine_pend_probe_qpn),
      .pend_engine_probe_hit(pend_engine_probe_hit),
      .pend_csr_stale_event(qpc_csr_stale_event)
  );

  rcz_qpc_freelist #(
      .NUM_QP(NUM_QP)
  ) u_freelist (
      .clk                  (clk),
      .rst_n                (rst_n),
      .list_engine_init_done(list_engine_init_done),
      .list_engine_empty    (list_engine_empty),
      .engine_list_pop      (engine_list_pop),
      .list_engine_pop_qpn  (list_engine_pop_qpn),
      .engine_list_push     (engine_list_push),
      .engine_list_push_qpn (engine_list_push_qpn)
  );

  // TX header table, read by the builder
  rcz_ram_1r1w #(
      .WIDTH($bits(tx_hdr_t)),
      .DEPTH(NUM_QP)
  ) u_hdr_ram (
      .clk    (clk),
      .rd_en  (build_qpc_hdr_read),
      .rd_addr(build_qpc_hdr_qpn[IndexW-1:0]),
      .rd_data(qpc_build_hdr),
      .wr_en  (engine_hdr_write),
      .wr_addr(engine_hdr_addr),
      .wr_data(engine_hdr_data)
  );

  // RX state table, read by the receive classifier
  rcz_ram_1r1w #(
      .WIDTH($bits(rx_state_t)),
      .DEPTH(NUM_QP)
  ) u_rx_ram (
      .clk    (clk),
      .rd_en  (rx_qpc_state_read),
      .rd_addr(rx_qpc_state_qpn[IndexW-1:0]),
      .rd_data(rx_table_data),
      .wr_en  (engine_rx_write),
      .wr_addr(engine_rx_addr),
      .wr_data(engine_rx_data)
  );

  // A QPN beyond the table reads as not allocated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_in_range_q <= 1'b0;
    end else if (rx_qpc_state_read) begin
      rx_in_range_q <= int'(rx_qpc_state_qpn) < NUM_QP;
    end
  end

  assign qpc_rx_state = rx_in_range_q ? rx_table_data : '0;

endmodule
