// Rochlitz-RDMA transport engine

module rcz_top
  import rcz_pkg::*;
  import rcz_tx_pkg::PAY_CLIENTS;
  import rcz_tx_pkg::READY_BEATS_W;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int PMTU_MAX = PMTU_MAX_DEFAULT,
    parameter int WQE_INFLIGHT = WQE_INFLIGHT_DEFAULT
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         mac_tx_tvalid,
    input  logic         mac_tx_tready,
    output data_t        mac_tx_tdata,
    output keep_t        mac_tx_tkeep,
    output logic         mac_tx_tlast,
    output logic         mac_tx_tuser,
    input  logic         mac_rx_tvalid,
    output logic         mac_rx_tready,
    input  data_t        mac_rx_tdata,
    input  keep_t        mac_rx_tkeep,
    input  logic         mac_rx_tlast,
    input  logic         mac_rx_tuser,
    output logic         exc_tvalid,
    input  logic         exc_tready,
    output data_t        exc_tdata,
    output keep_t        exc_tkeep,
    output logic         exc_tlast,
    output logic  [ 3:0] exc_tuser,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output addr_t        m_axi_awaddr,
    output logic  [ 3:0] m_axi_awid,
    output logic  [ 7:0] m_axi_awlen,
    output logic  [ 2:0] m_axi_awsize,
    output logic  [ 1:0] m_axi_awburst,
    output logic  [ 3:0] m_axi_awcache,
    output logic  [ 2:0] m_axi_awprot,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    output data_t        m_axi_wdata,
    output keep_t        m_axi_wstrb,
    output logic         m_axi_wlast,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    input  logic  [ 3:0] m_axi_bid,
    input  logic  [ 1:0] m_axi_bresp,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    output addr_t        m_axi_araddr,
    output logic  [ 3:0] m_axi_arid,
    output logic  [ 7:0] m_axi_arlen,
    output logic  [ 2:0] m_axi_arsize,
    output logic  [ 1:0] m_axi_arburst,
    output logic  [ 3:0] m_axi_arcache,
    output logic  [ 2:0] m_axi_arprot,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    input  data_t        m_axi_rdata,
    input  logic  [ 3:0] m_axi_rid,
    input  logic  [ 1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         s_axil_awvalid,
    output logic         s_axil_awready,
    input  logic  [15:0] s_axil_awaddr,
    input  logic  [ 2:0] s_axil_awprot,
    input  logic         s_axil_wvalid,
    output logic         s_axil_wready,
    input  logic  [31:0] s_axil_wdata,
    input  logic  [ 3:0] s_axil_wstrb,
    output logic         s_axil_bvalid,
    input  logic         s_axil_bready,
    output logic  [ 1:0] s_axil_bresp,
    input  logic         s_axil_arvalid,
    output logic         s_axil_arready,
    input  logic  [15:0] s_axil_araddr,
    input  logic  [ 2:0] s_axil_arprot,
    output logic         s_axil_rvalid,
    input  logic         s_axil_rready,
    output logic  [31:0] s_axil_rdata,
    output logic  [ 1:0] s_axil_rresp,
    output logic         irq
);

  localparam int WriteCountWidth = 16;

  // Context owners on the command broadcast, in port order
  localparam int CfgSched = 0;
  localparam int CfgRetx = 1;
  localparam int CfgResp = 2;
  localparam int CfgCq = 3;
  localparam int CfgRresp = 4;
  localparam int CfgBuild = 5;
  localparam int CfgPorts = 6;

  // Units that report QP errors, in port order
  localparam int ErrSched = 0;
  localparam int ErrResp = 1;
  localparam int ErrRetx = 2;
  localparam int ErrRresp = 3;
  localparam int ErrDmaWr = 4;
  localparam int ErrPorts = 5;

  // Units that raise async events, in port order
  localparam int EventQpc = 0;
  localparam int EventSched = 1;
  localparam int EventDmaWr = 2;
  localparam int EventPorts = 3;

  // Counter strobe sources
  localparam int CountCommon = 0;
  localparam int CountQpc = 1;
  localparam int CountRx = 2;
  localparam int CountResp = 3;
  localparam int CountRetx = 4;
  localparam int CountCq = 5;
  localparam int CountDmaWr = 6;
  localparam int CountSources = 7;

  // Check parameters
  if (NUM_QP < NUM_QP_MIN || NUM_QP > NUM_QP_MAX || (NUM_QP & (NUM_QP - 1)) != 0) begin : g_bad_qp
    $error("NUM_QP must be a power of two from 64 to 4096");
  end
  if (PMTU_MAX < PMTU_MAX_MIN || PMTU_MAX > PMTU_MAX_MAX || (PMTU_MAX & (PMTU_MAX - 1)) != 0)
  begin : g_bad_pmtu
    $error("PMTU_MAX must be a power of two from 256 to 4096");
  end
  if (WQE_INFLIGHT < WQE_INFLIGHT_MIN || WQE_INFLIGHT > WQE_INFLIGHT_MAX ||
      (WQE_INFLIGHT & (WQE_INFLIGHT - 1)) != 0) begin : g_bad_inflight
    $error("WQE_INFLIGHT must be a power of two from 4 to 64");
  end

  // Reset
  logic rst_sync_n;

  rcz_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  // Register file and command engine
  global_cfg_t                                             csr_all_cfg;
  logic                                                    csr_sched_sq_db_valid;
  logic                                                    sched_csr_sq_db_ready;
  doorbell_t                                               csr_sched_sq_db;
  logic                                                    csr_resp_rq_db_valid;
  logic                                                    resp_csr_rq_db_ready;
  doorbell_t                                               csr_resp_rq_db;
  logic                                                    csr_qpc_cmd_valid;
  logic                                                    qpc_csr_cmd_ready;
  cmd_req_t                                                csr_qpc_cmd;
  logic                                                    qpc_csr_rsp_valid;
  cmd_rsp_t                                                qpc_csr_rsp;
  logic                                                    qpc_csr_init_busy;
  logic                                                    qpc_csr_stale_event;
  logic           [   CountSources-1:0][ NUM_COUNTERS-1:0] unit_csr_count;
  logic           [     EventPorts-1:0]                    unit_csr_event_valid;
  logic           [     EventPorts-1:0]                    csr_unit_event_ready;
  async_event_t   [     EventPorts-1:0]                    unit_csr_event;
  logic           [       CfgPorts-1:0]                    qpc_owner_cfg_valid;
  logic           [       CfgPorts-1:0]                    owner_qpc_cfg_ready;
  qp_cfg_t                                                 qpc_owner_cfg;
  logic           [       CfgPorts-1:0]                    owner_qpc_init_done;
  logic           [       ErrPorts-1:0]                    unit_qpc_err_valid;
  logic           [       ErrPorts-1:0]                    qpc_unit_err_ready;
  qp_err_t        [       ErrPorts-1:0]                    unit_qpc_err;
  logic                                                    retx_qpc_drained_valid;
  logic                                                    qpc_retx_drained_ready;
  qpn_t                                                    retx_qpc_drained_qpn;
  gen_t                                                    retx_qpc_drained_gen;
  logic                                                    qpc_resp_mr_valid;
  logic                                                    resp_qpc_mr_ready;
  logic           [       MR_IDX_W-1:0]                    qpc_resp_mr_index;
  mr_entry_t                                               qpc_resp_mr_entry;
  logic                                                    build_qpc_hdr_read;
  qpn_t                                                    build_qpc_hdr_qpn;
  tx_hdr_t                                                 qpc_build_hdr;
  logic                                                    rx_qpc_state_read;
  qpn_t                                                    rx_qpc_state_qpn;
  rx_state_t                                               qpc_rx_state;
  logic                                                    init_busy;

  // Receive tags and write fence
  tag_t                                                    rx_all_arrival_next;
  tag_t                                                    rx_all_drain_next;
  logic           [WriteCountWidth-1:0]                    dma_wr_fence_issued;
  logic           [WriteCountWidth-1:0]                    dma_wr_fence_responded;

  // Read DMA clients
  logic           [     RD_CLIENTS-1:0]                    client_dma_rd_req_valid;
  logic           [     RD_CLIENTS-1:0]                    dma_rd_client_req_ready;
  dma_rd_req_t    [     RD_CLIENTS-1:0]                    client_dma_rd_req;
  logic           [     RD_CLIENTS-1:0]                    dma_rd_client_beat_valid;
  logic           [     RD_CLIENTS-1:0]                    client_dma_rd_beat_ready;
  dma_rd_beat_t   [     RD_CLIENTS-1:0]                    dma_rd_client_beat;
  logic           [    PAY_CLIENTS-1:0][READY_BEATS_W-1:0] dma_rd_client_ready_beats;
  logic                                                    dma_rd_csr_error;

  // Scheduler
  logic                                                    sched_init_done;
  logic                                                    sched_csr_db_refused;
  logic                                                    sched_csr_stale_event;
  logic                                                    sched_build_new_valid;
  logic                                                    build_sched_new_ready;
  tx_req_desc_t                                            sched_build_new_desc;
  logic                                                    sched_build_new_stale;
  logic                                                    sched_build_new_reset;
  logic                                                    sched_build_retx_valid;
  logic                                                    build_sched_retx_ready;
  tx_req_desc_t                                            sched_build_retx_desc;
  logic                                                    sched_build_retx_stale;
  logic                                                    sched_build_retx_reset;
  logic                                                    sched_build_epoch_valid;
  epoch_update_t                                           sched_build_epoch;
  logic                                                    sched_retx_start_valid;
  logic                                                    retx_sched_start_ready;
  wqe_start_t                                              sched_retx_start;
  logic                                                    sched_retx_sqd_valid;
  qpn_t                                                    sched_retx_sqd_qpn;
  wqe_idx_t                                                sched_retx_sqd_end;
  logic                                                    retx_sched_rewind_valid;
  logic                                                    sched_retx_rewind_ready;
  rewind_t                                                 retx_sched_rewind;
  logic                                                    retx_sched_progress_valid;
  logic                                                    sched_retx_progress_ready;
  progress_t                                               retx_sched_progress;
  logic                                                    retx_sched_flushed_valid;
  logic                                                    sched_retx_flushed_ready;
  qpn_t                                                    retx_sched_flushed_qpn;
  gen_t                                                    retx_sched_flushed_gen;

  // Builder
  logic                                                    resp_build_ack_valid;
  logic                                                    build_resp_ack_ready;
  tx_ack_desc_t                                            resp_build_ack;
  logic                                                    rresp_build_rsp_valid;
  logic                                                    build_rresp_rsp_ready;
  tx_rsp_desc_t                                            rresp_build_rsp;
  logic                                                    build_rresp_done_valid;
  qpn_t                                                    build_rresp_done_qpn;
  gen_t                                                    build_rresp_done_gen;
  job_t                                                    build_rresp_done_job;
  logic                                                    build_rresp_done_replay;
  wire_psn_t                                               build_rresp_done_psn;
  logic                                                    build_rresp_error_valid;
  qpn_t                                                    build_rresp_error_qpn;
  gen_t                                                    build_rresp_error_gen;
  logic                                                    build_rresp_error_hold;
  logic                                                    build_retx_error_valid;
  host_error_t                                             build_retx_error;
  logic                                                    build_csr_tx_frame;
  logic                                                    build_csr_tx_abort;
  logic                                                    build_csr_tx_stale_drop;
  logic                                                    build_init_busy;
  logic                                                    build_cfg_valid;
  logic                                                    build_qpc_tx_busy;
  logic                                                    rresp_qpc_tx_busy;
  logic                                                    cq_qpc_cqe_busy;
  logic                                                    resp_build_cfg_busy;
  logic           [     ACK_OWED_W-1:0]                    resp_build_ack_owed;

  // Receive path
  logic                                                    rx_resp_req_valid;
  logic                                                    resp_rx_req_ready;
  rx_req_hdr_t                                             rx_resp_req;
  logic                                                    rx_retx_hdr_valid;
  logic                                                    retx_rx_hdr_ready;
  rx_rsp_hdr_t                                             rx_retx_hdr;
  logic                                                    resp_rx_disp_valid;
  logic                                                    rx_resp_disp_ready;
  disposition_t                                            resp_rx_disp;
  logic                                                    retx_rx_disp_valid;
  logic                                                    rx_retx_disp_ready;
  disposition_t                                            retx_rx_disp;
  logic                                                    rx_dma_wr_req_valid;
  logic                                                    dma_wr_rx_req_ready;
  dma_wr_req_t                                             rx_dma_wr_req;
  logic                                                    rx_dma_wr_beat_valid;
  logic                                                    dma_wr_rx_beat_ready;
  dma_wr_beat_t                                            rx_dma_wr_beat;
  logic           [   NUM_COUNTERS-1:0]                    rx_csr_count;

  // Responder and read responses
  logic                                                    resp_rresp_job_valid;
  logic                                                    rresp_resp_job_ready;
  read_job_t                                               resp_rresp_job;
  logic                                                    resp_rresp_job_aged;
  logic                                                    resp_rresp_job_reset;
  logic                                                    rresp_resp_done_valid;
  logic                                                    resp_rresp_done_ready;
  read_job_done_t                                          rresp_resp_done;
  logic           [   NUM_COUNTERS-1:0]                    resp_csr_count;

  // Tracker
  logic           [   NUM_COUNTERS-1:0]                    retx_csr_count;

  // Completions and write DMA
  logic                                                    retx_cq_cpl_valid;
  logic                                                    cq_retx_cpl_ready;
  completion_t                                             retx_cq_cpl;
  logic                                                    retx_cq_cpl_aged;
  logic                                                    resp_cq_cmp_valid;
  logic                                                    cq_resp_cmp_ready;
  completion_t                                             resp_cq_cmp;
  logic                                                    resp_cq_cmp_aged;
  logic                                                    cq_dma_wr_req_valid;
  logic                                                    dma_wr_cq_req_ready;
  dma_wr_req_t                                             cq_dma_wr_req;
  cqe_t                                                    cq_dma_wr_cqe;
  logic           [   NUM_COUNTERS-1:0]                    cq_csr_count;
  // Write errors reach the command engine and the register file through their own ports
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                    dma_wr_status_valid;
  dma_wr_status_t                                          dma_wr_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    dma_wr_csr_fatal_set;
  logic           [   NUM_COUNTERS-1:0]                    dma_wr_csr_count;
  logic           [   NUM_COUNTERS-1:0]                    unit_strobe_count;
  logic           [   NUM_COUNTERS-1:0]                    qpc_strobe_count;

  // Gather counter strobes
  always_comb begin
    unit_strobe_count                     = '0;
    unit_strobe_count[CNT_TX_FRAMES]      = build_csr_tx_frame;
    unit_strobe_count[CNT_TX_ABORTS]      = build_csr_tx_abort;
    unit_strobe_count[CNT_TX_STALE_DROPS] = build_csr_tx_stale_drop;
    unit_strobe_count[CNT_SQ_DB_REFUSED]  = sched_csr_db_refused;
    unit_strobe_count[CNT_STALE_EVENTS]   = sched_csr_stale_event;
    unit_strobe_count[CNT_HOST_RD_ERRS]   = dma_rd_csr_error;
  end

  always_comb begin
    qpc_strobe_count                   = '0;
    qpc_strobe_count[CNT_STALE_EVENTS] = qpc_csr_stale_event;
  end

  // Hand each source to the counters on its own, so strobes of one cycle all count
  always_comb begin
    unit_csr_count              = '0;
    unit_csr_count[CountCommon] = unit_strobe_count;
    unit_csr_count[CountQpc]    = qpc_strobe_count;
    unit_csr_count[CountRx]     = rx_csr_count;
    unit_csr_count[CountResp]   = resp_csr_count;
    unit_csr_count[CountRetx]   = retx_csr_count;
    unit_csr_count[CountCq]     = cq_csr_count;
    unit_csr_count[CountDmaWr]  = dma_wr_csr_count;
  end

  // Hold receive and commands until every table has been swept
  assign init_busy = qpc_csr_init_busy || build_init_busy;

  rcz_csr #(
      .NUM_QP           (NUM_QP),
      .PMTU_MAX         (PMTU_MAX),
      .WQE_INFLIGHT     (WQE_INFLIGHT),
      .NUM_EVENT_PORTS  (EventPorts),
      .NUM_COUNT_SOURCES(CountSources)
  ) u_csr (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .csr_all_cfg          (csr_all_cfg),
      .csr_sched_sq_db_valid(csr_sched_sq_db_valid),
      .sched_csr_sq_db_ready(sched_csr_sq_db_ready),
      .csr_sched_sq_db      (csr_sched_sq_db),
      .csr_resp_rq_db_valid (csr_resp_rq_db_valid),
      .resp_csr_rq_db_ready (resp_csr_rq_db_ready),
      .csr_resp_rq_db       (csr_resp_rq_db),
      .csr_qpc_cmd_valid    (csr_qpc_cmd_valid),
      .qpc_csr_cmd_ready    (qpc_csr_cmd_ready),
      .csr_qpc_cmd          (csr_qpc_cmd),
      .qpc_csr_rsp_valid    (qpc_csr_rsp_valid),
      .qpc_csr_rsp          (qpc_csr_rsp),
      .qpc_csr_init_busy    (init_busy),
      .unit_csr_count       (unit_csr_count),
      .unit_csr_event_valid (unit_csr_event_valid),
      .csr_unit_event_ready (csr_unit_event_ready),
      .unit_csr_event       (unit_csr_event),
      .unit_csr_fatal_set   (dma_wr_csr_fatal_set),
      .irq                  (irq)
  );

  rcz_qpc #(
      .NUM_QP       (NUM_QP),
      .PMTU_MAX     (PMTU_MAX),
      .NUM_CFG_PORTS(CfgPorts),
      .NUM_ERR_PORTS(ErrPorts),
      .WRITE_COUNT_W(WriteCountWidth)
  ) u_qpc (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .csr_qpc_cmd_valid     (csr_qpc_cmd_valid),
      .qpc_csr_cmd_ready     (qpc_csr_cmd_ready),
      .csr_qpc_cmd           (csr_qpc_cmd),
      .qpc_csr_rsp_valid     (qpc_csr_rsp_valid),
      .qpc_csr_rsp           (qpc_csr_rsp),
      .qpc_csr_init_busy     (qpc_csr_init_busy),
      .qpc_csr_stale_event   (qpc_csr_stale_event),
      .qpc_csr_event_valid   (unit_csr_event_valid[EventQpc]),
      .csr_qpc_event_ready   (csr_unit_event_ready[EventQpc]),
      .qpc_csr_event         (unit_csr_event[EventQpc]),
      .qpc_owner_cfg_valid   (qpc_owner_cfg_valid),
      .owner_qpc_cfg_ready   (owner_qpc_cfg_ready),
      .qpc_owner_cfg         (qpc_owner_cfg),
      .owner_qpc_init_done   (owner_qpc_init_done),
      .unit_qpc_err_valid    (unit_qpc_err_valid),
      .qpc_unit_err_ready    (qpc_unit_err_ready),
      .unit_qpc_err          (unit_qpc_err),
      .retx_qpc_drained_valid(retx_qpc_drained_valid),
      .qpc_retx_drained_ready(qpc_retx_drained_ready),
      .retx_qpc_drained_qpn  (retx_qpc_drained_qpn),
      .retx_qpc_drained_gen  (retx_qpc_drained_gen),
      .qpc_resp_mr_valid     (qpc_resp_mr_valid),
      .resp_qpc_mr_ready     (resp_qpc_mr_ready),
      .qpc_resp_mr_index     (qpc_resp_mr_index),
      .qpc_resp_mr_entry     (qpc_resp_mr_entry),
      .rx_qpc_arrival_next   (rx_all_arrival_next),
      .rx_qpc_drain_next     (rx_all_drain_next),
      .dma_wr_qpc_issued     (dma_wr_fence_issued),
      .dma_wr_qpc_responded  (dma_wr_fence_responded),
      .build_qpc_tx_busy     (build_qpc_tx_busy),
      .rresp_qpc_tx_busy     (rresp_qpc_tx_busy),
      .cq_qpc_cqe_busy       (cq_qpc_cqe_busy),
      .build_qpc_hdr_read    (build_qpc_hdr_read),
      .build_qpc_hdr_qpn     (build_qpc_hdr_qpn),
      .qpc_build_hdr         (qpc_build_hdr),
      .rx_qpc_state_read     (rx_qpc_state_read),
      .rx_qpc_state_qpn      (rx_qpc_state_qpn),
      .qpc_rx_state          (qpc_rx_state)
  );

  // Send side
  rcz_sq_sched #(
      .NUM_QP      (NUM_QP),
      .WQE_INFLIGHT(WQE_INFLIGHT)
  ) u_sq_sched (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .global_cfg                  (csr_all_cfg),
      .init_done                   (sched_init_done),
      .qpc_sched_cfg_valid         (qpc_owner_cfg_valid[CfgSched]),
      .sched_qpc_cfg_ready         (owner_qpc_cfg_ready[CfgSched]),
      .qpc_sched_cfg               (qpc_owner_cfg),
      .csr_sched_db_valid          (csr_sched_sq_db_valid),
      .sched_csr_db_ready          (sched_csr_sq_db_ready),
      .csr_sched_db                (csr_sched_sq_db),
      .sched_csr_db_refused        (sched_csr_db_refused),
      .sched_csr_stale_event       (sched_csr_stale_event),
      .sched_csr_event_valid       (unit_csr_event_valid[EventSched]),
      .csr_sched_event_ready       (csr_unit_event_ready[EventSched]),
      .sched_csr_event             (unit_csr_event[EventSched]),
      .sched_qpc_err_valid         (unit_qpc_err_valid[ErrSched]),
      .qpc_sched_err_ready         (qpc_unit_err_ready[ErrSched]),
      .sched_qpc_err               (unit_qpc_err[ErrSched]),
      .sched_dma_wqe_req_valid     (client_dma_rd_req_valid[RD_CLIENT_SQ_WQE]),
      .dma_sched_wqe_req_ready     (dma_rd_client_req_ready[RD_CLIENT_SQ_WQE]),
      .sched_dma_wqe_req           (client_dma_rd_req[RD_CLIENT_SQ_WQE]),
      .dma_sched_wqe_beat_valid    (dma_rd_client_beat_valid[RD_CLIENT_SQ_WQE]),
      .sched_dma_wqe_beat_ready    (client_dma_rd_beat_ready[RD_CLIENT_SQ_WQE]),
      .dma_sched_wqe_beat          (dma_rd_client_beat[RD_CLIENT_SQ_WQE]),
      .sched_dma_pay_req_valid     (client_dma_rd_req_valid[RD_CLIENT_REQ_PAY]),
      .dma_sched_pay_req_ready     (dma_rd_client_req_ready[RD_CLIENT_REQ_PAY]),
      .sched_dma_pay_req           (client_dma_rd_req[RD_CLIENT_REQ_PAY]),
      .sched_dma_retx_pay_req_valid(client_dma_rd_req_valid[RD_CLIENT_RETX_PAY]),
      .dma_sched_retx_pay_req_ready(dma_rd_client_req_ready[RD_CLIENT_RETX_PAY]),
      .sched_dma_retx_pay_req      (client_dma_rd_req[RD_CLIENT_RETX_PAY]),
      .sched_build_new_valid       (sched_build_new_valid),
      .build_sched_new_ready       (build_sched_new_ready),
      .sched_build_new_desc        (sched_build_new_desc),
      .sched_build_new_stale       (sched_build_new_stale),
      .sched_build_new_reset       (sched_build_new_reset),
      .sched_build_retx_valid      (sched_build_retx_valid),
      .build_sched_retx_ready      (build_sched_retx_ready),
      .sched_build_retx_desc       (sched_build_retx_desc),
      .sched_build_retx_stale      (sched_build_retx_stale),
      .sched_build_retx_reset      (sched_build_retx_reset),
      .sched_build_epoch_valid     (sched_build_epoch_valid),
      .sched_build_epoch           (sched_build_epoch),
      .sched_retx_start_valid      (sched_retx_start_valid),
      .retx_sched_start_ready      (retx_sched_start_ready),
      .sched_retx_start            (sched_retx_start),
      .sched_retx_sqd_valid        (sched_retx_sqd_valid),
      .sched_retx_sqd_qpn          (sched_retx_sqd_qpn),
      .sched_retx_sqd_end          (sched_retx_sqd_end),
      .retx_sched_rewind_valid     (retx_sched_rewind_valid),
      .sched_retx_rewind_ready     (sched_retx_rewind_ready),
      .retx_sched_rewind           (retx_sched_rewind),
      .retx_sched_progress_valid   (retx_sched_progress_valid),
      .sched_retx_progress_ready   (sched_retx_progress_ready),
      .retx_sched_progress         (retx_sched_progress),
      .retx_sched_flushed_valid    (retx_sched_flushed_valid),
      .sched_retx_flushed_ready    (sched_retx_flushed_ready),
      .retx_sched_flushed_qpn      (retx_sched_flushed_qpn),
      .retx_sched_flushed_gen      (retx_sched_flushed_gen)
  );

  // The payload clients of the read DMA feed the builder in client order
  logic         [PAY_CLIENTS-1:0] dma_build_beat_valid;
  logic         [PAY_CLIENTS-1:0] build_dma_beat_ready;
  dma_rd_beat_t [PAY_CLIENTS-1:0] dma_build_beat;

  always_comb begin
    for (int client = 0; client < PAY_CLIENTS; client++) begin
      dma_build_beat_valid[client] = dma_rd_client_beat_valid[int'(RD_CLIENT_REQ_PAY)+client];
      dma_build_beat[client]       = dma_rd_client_beat[int'(RD_CLIENT_REQ_PAY)+client];
    end
  end

  assign client_dma_rd_beat_ready[RD_CLIENT_REQ_PAY] = build_dma_beat_ready[0];
  assign client_dma_rd_beat_ready[RD_CLIENT_RETX_PAY] = build_dma_beat_ready[1];
  assign client_dma_rd_beat_ready[RD_CLIENT_RSP_PAY] = build_dma_beat_ready[2];

  // Offer the builder a broadcast once the scheduler has taken it and moved the send epoch on,
  // and once the responder's op has passed its modify stage
  assign build_cfg_valid = qpc_owner_cfg_valid[CfgBuild] && !qpc_owner_cfg_valid[CfgSched] &&
      !qpc_owner_cfg_valid[CfgResp] && !resp_build_cfg_busy;

  rcz_tx_build #(
      .NUM_QP(NUM_QP)
  ) u_tx_build (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .resp_build_ack_valid   (resp_build_ack_valid),
      .build_resp_ack_ready   (build_resp_ack_ready),
      .resp_build_ack         (resp_build_ack),
      .resp_build_ack_owed    (resp_build_ack_owed),
      .sched_build_retx_valid (sched_build_retx_valid),
      .build_sched_retx_ready (build_sched_retx_ready),
      .sched_build_retx       (sched_build_retx_desc),
      .sched_build_retx_stale (sched_build_retx_stale),
      .sched_build_retx_reset (sched_build_retx_reset),
      .sched_build_req_valid  (sched_build_new_valid),
      .build_sched_req_ready  (build_sched_new_ready),
      .sched_build_req        (sched_build_new_desc),
      .sched_build_req_stale  (sched_build_new_stale),
      .sched_build_req_reset  (sched_build_new_reset),
      .rresp_build_rsp_valid  (rresp_build_rsp_valid),
      .build_rresp_rsp_ready  (build_rresp_rsp_ready),
      .rresp_build_rsp        (rresp_build_rsp),
      .sched_build_epoch_valid(sched_build_epoch_valid),
      .sched_build_epoch      (sched_build_epoch),
      .qpc_build_cfg_valid    (build_cfg_valid),
      .build_qpc_cfg_ready    (owner_qpc_cfg_ready[CfgBuild]),
      .qpc_build_cfg          (qpc_owner_cfg),
      .build_qpc_tx_busy      (build_qpc_tx_busy),
      .build_qpc_hdr_read     (build_qpc_hdr_read),
      .build_qpc_hdr_qpn      (build_qpc_hdr_qpn),
      .qpc_build_hdr          (qpc_build_hdr),
      .csr_build_cfg          (csr_all_cfg),
      .dma_build_beat_valid   (dma_build_beat_valid),
      .build_dma_beat_ready   (build_dma_beat_ready),
      .dma_build_beat         (dma_build_beat),
      .dma_build_ready_beats  (dma_rd_client_ready_beats),
      .mac_tx_tvalid          (mac_tx_tvalid),
      .mac_tx_tready          (mac_tx_tready),
      .mac_tx_tdata           (mac_tx_tdata),
      .mac_tx_tkeep           (mac_tx_tkeep),
      .mac_tx_tlast           (mac_tx_tlast),
      .mac_tx_tuser           (mac_tx_tuser),
      .build_rresp_done_valid (build_rresp_done_valid),
      .build_rresp_done_qpn   (build_rresp_done_qpn),
      .build_rresp_done_gen   (build_rresp_done_gen),
      .build_rresp_done_job   (build_rresp_done_job),
      .build_rresp_done_replay(build_rresp_done_replay),
      .build_rresp_done_psn   (build_rresp_done_psn),
      .build_rresp_error_valid(build_rresp_error_valid),
      .build_rresp_error_qpn  (build_rresp_error_qpn),
      .build_rresp_error_gen  (build_rresp_error_gen),
      .build_rresp_error_hold (build_rresp_error_hold),
      .build_retx_error_valid (build_retx_error_valid),
      .build_retx_error       (build_retx_error),
      .build_csr_tx_frame     (build_csr_tx_frame),
      .build_csr_tx_abort     (build_csr_tx_abort),
      .build_csr_tx_stale_drop(build_csr_tx_stale_drop),
      .build_init_busy        (build_init_busy)
  );

  rcz_dma_rd u_dma_rd (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .client_dma_rd_req_valid  (client_dma_rd_req_valid),
      .dma_rd_client_req_ready  (dma_rd_client_req_ready),
      .client_dma_rd_req        (client_dma_rd_req),
      .dma_rd_client_beat_valid (dma_rd_client_beat_valid),
      .client_dma_rd_beat_ready (client_dma_rd_beat_ready),
      .dma_rd_client_beat       (dma_rd_client_beat),
      .dma_rd_client_ready_beats(dma_rd_client_ready_beats),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arid               (m_axi_arid),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .dma_rd_csr_error         (dma_rd_csr_error)
  );

  // Receive side
  rcz_rx #(
      .NUM_QP(NUM_QP)
  ) u_rx (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .mac_rx_tvalid       (mac_rx_tvalid),
      .mac_rx_tready       (mac_rx_tready),
      .mac_rx_tdata        (mac_rx_tdata),
      .mac_rx_tkeep        (mac_rx_tkeep),
      .mac_rx_tlast        (mac_rx_tlast),
      .mac_rx_tuser        (mac_rx_tuser),
      .csr_all_cfg         (csr_all_cfg),
      .qpc_rx_init_busy    (init_busy),
      .rx_qpc_state_read   (rx_qpc_state_read),
      .rx_qpc_state_qpn    (rx_qpc_state_qpn),
      .qpc_rx_state        (qpc_rx_state),
      .rx_resp_req_valid   (rx_resp_req_valid),
      .resp_rx_req_ready   (resp_rx_req_ready),
      .rx_resp_req         (rx_resp_req),
      .rx_retx_hdr_valid   (rx_retx_hdr_valid),
      .retx_rx_hdr_ready   (retx_rx_hdr_ready),
      .rx_retx_hdr         (rx_retx_hdr),
      .resp_rx_disp_valid  (resp_rx_disp_valid),
      .rx_resp_disp_ready  (rx_resp_disp_ready),
      .resp_rx_disp        (resp_rx_disp),
      .retx_rx_disp_valid  (retx_rx_disp_valid),
      .rx_retx_disp_ready  (rx_retx_disp_ready),
      .retx_rx_disp        (retx_rx_disp),
      .rx_dma_wr_req_valid (rx_dma_wr_req_valid),
      .dma_wr_rx_req_ready (dma_wr_rx_req_ready),
      .rx_dma_wr_req       (rx_dma_wr_req),
      .rx_dma_wr_beat_valid(rx_dma_wr_beat_valid),
      .dma_wr_rx_beat_ready(dma_wr_rx_beat_ready),
      .rx_dma_wr_beat      (rx_dma_wr_beat),
      .exc_tvalid          (exc_tvalid),
      .exc_tready          (exc_tready),
      .exc_tdata           (exc_tdata),
      .exc_tkeep           (exc_tkeep),
      .exc_tlast           (exc_tlast),
      .exc_tuser           (exc_tuser),
      .rx_all_arrival_next (rx_all_arrival_next),
      .rx_all_drain_next   (rx_all_drain_next),
      .rx_csr_count        (rx_csr_count)
  );

  rcz_resp #(
      .NUM_QP(NUM_QP)
  ) u_resp (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .resp_qpc_init_done    (owner_qpc_init_done[CfgResp]),
      .rx_resp_req_valid     (rx_resp_req_valid),
      .resp_rx_req_ready     (resp_rx_req_ready),
      .rx_resp_req           (rx_resp_req),
      .resp_rx_disp_valid    (resp_rx_disp_valid),
      .rx_resp_disp_ready    (rx_resp_disp_ready),
      .resp_rx_disp          (resp_rx_disp),
      .rx_resp_drain_next    (rx_all_drain_next),
      .rx_resp_arrival_next  (rx_all_arrival_next),
      .csr_resp_rq_db_valid  (csr_resp_rq_db_valid),
      .resp_csr_rq_db_ready  (resp_csr_rq_db_ready),
      .csr_resp_rq_db        (csr_resp_rq_db),
      .qpc_resp_cfg_valid    (qpc_owner_cfg_valid[CfgResp]),
      .resp_qpc_cfg_ready    (owner_qpc_cfg_ready[CfgResp]),
      .qpc_resp_cfg          (qpc_owner_cfg),
      .resp_build_cfg_busy   (resp_build_cfg_busy),
      .resp_build_ack_owed   (resp_build_ack_owed),
      .qpc_resp_mr_valid     (qpc_resp_mr_valid),
      .resp_qpc_mr_ready     (resp_qpc_mr_ready),
      .qpc_resp_mr_index     (qpc_resp_mr_index),
      .qpc_resp_mr_entry     (qpc_resp_mr_entry),
      .resp_qpc_err_valid    (unit_qpc_err_valid[ErrResp]),
      .qpc_resp_err_ready    (qpc_unit_err_ready[ErrResp]),
      .resp_qpc_err          (unit_qpc_err[ErrResp]),
      .resp_build_ack_valid  (resp_build_ack_valid),
      .build_resp_ack_ready  (build_resp_ack_ready),
      .resp_build_ack        (resp_build_ack),
      .resp_rresp_job_valid  (resp_rresp_job_valid),
      .rresp_resp_job_ready  (rresp_resp_job_ready),
      .resp_rresp_job        (resp_rresp_job),
      .resp_rresp_job_aged   (resp_rresp_job_aged),
      .resp_rresp_job_reset  (resp_rresp_job_reset),
      .rresp_resp_done_valid (rresp_resp_done_valid),
      .resp_rresp_done_ready (resp_rresp_done_ready),
      .rresp_resp_done       (rresp_resp_done),
      .resp_cq_cmp_valid     (resp_cq_cmp_valid),
      .cq_resp_cmp_ready     (cq_resp_cmp_ready),
      .resp_cq_cmp           (resp_cq_cmp),
      .resp_cq_cmp_aged      (resp_cq_cmp_aged),
      .resp_dma_rd_req_valid (client_dma_rd_req_valid[RD_CLIENT_RQ_WQE]),
      .dma_rd_resp_req_ready (dma_rd_client_req_ready[RD_CLIENT_RQ_WQE]),
      .resp_dma_rd_req       (client_dma_rd_req[RD_CLIENT_RQ_WQE]),
      .dma_rd_resp_beat_valid(dma_rd_client_beat_valid[RD_CLIENT_RQ_WQE]),
      .resp_dma_rd_beat_ready(client_dma_rd_beat_ready[RD_CLIENT_RQ_WQE]),
      .dma_rd_resp_beat      (dma_rd_client_beat[RD_CLIENT_RQ_WQE]),
      .resp_csr_count        (resp_csr_count)
  );

  rcz_rresp #(
      .NUM_QP       (NUM_QP),
      .WRITE_COUNT_W(WriteCountWidth)
  ) u_rresp (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .rresp_qpc_init_done    (owner_qpc_init_done[CfgRresp]),
      .resp_rresp_job_valid   (resp_rresp_job_valid),
      .rresp_resp_job_ready   (rresp_resp_job_ready),
      .resp_rresp_job         (resp_rresp_job),
      .resp_rresp_job_aged    (resp_rresp_job_aged),
      .resp_rresp_job_reset   (resp_rresp_job_reset),
      .rx_rresp_drain_next    (rx_all_drain_next),
      .rx_rresp_arrival_next  (rx_all_arrival_next),
      .dma_wr_fence_issued    (dma_wr_fence_issued),
      .dma_wr_fence_responded (dma_wr_fence_responded),
      .qpc_rresp_cfg_valid    (qpc_owner_cfg_valid[CfgRresp]),
      .rresp_qpc_cfg_ready    (owner_qpc_cfg_ready[CfgRresp]),
      .rresp_qpc_tx_busy      (rresp_qpc_tx_busy),
      .qpc_rresp_cfg          (qpc_owner_cfg),
      .rresp_dma_rd_req_valid (client_dma_rd_req_valid[RD_CLIENT_RSP_PAY]),
      .dma_rd_rresp_req_ready (dma_rd_client_req_ready[RD_CLIENT_RSP_PAY]),
      .rresp_dma_rd_req       (client_dma_rd_req[RD_CLIENT_RSP_PAY]),
      .rresp_build_rsp_valid  (rresp_build_rsp_valid),
      .build_rresp_rsp_ready  (build_rresp_rsp_ready),
      .rresp_build_rsp        (rresp_build_rsp),
      .build_rresp_done_valid (build_rresp_done_valid),
      .build_rresp_done_qpn   (build_rresp_done_qpn),
      .build_rresp_done_gen   (build_rresp_done_gen),
      .build_rresp_done_job   (build_rresp_done_job),
      .build_rresp_done_replay(build_rresp_done_replay),
      .build_rresp_done_psn   (build_rresp_done_psn),
      .build_rresp_error_valid(build_rresp_error_valid),
      .build_rresp_error_qpn  (build_rresp_error_qpn),
      .build_rresp_error_gen  (build_rresp_error_gen),
      .build_rresp_error_hold (build_rresp_error_hold),
      .rresp_resp_done_valid  (rresp_resp_done_valid),
      .resp_rresp_done_ready  (resp_rresp_done_ready),
      .rresp_resp_done        (rresp_resp_done),
      .rresp_qpc_err_valid    (unit_qpc_err_valid[ErrRresp]),
      .qpc_rresp_err_ready    (qpc_unit_err_ready[ErrRresp]),
      .rresp_qpc_err          (unit_qpc_err[ErrRresp])
  );

  rcz_retx #(
      .NUM_QP      (NUM_QP),
      .WQE_INFLIGHT(WQE_INFLIGHT)
  ) u_retx (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .retx_qpc_init_done       (owner_qpc_init_done[CfgRetx]),
      .qpc_retx_cfg_valid       (qpc_owner_cfg_valid[CfgRetx]),
      .retx_qpc_cfg_ready       (owner_qpc_cfg_ready[CfgRetx]),
      .qpc_retx_cfg             (qpc_owner_cfg),
      .sched_retx_start_valid   (sched_retx_start_valid),
      .retx_sched_start_ready   (retx_sched_start_ready),
      .sched_retx_start         (sched_retx_start),
      .sched_retx_sqd_valid     (sched_retx_sqd_valid),
      .sched_retx_sqd_qpn       (sched_retx_sqd_qpn),
      .sched_retx_sqd_end       (sched_retx_sqd_end),
      .rx_retx_hdr_valid        (rx_retx_hdr_valid),
      .retx_rx_hdr_ready        (retx_rx_hdr_ready),
      .rx_retx_hdr              (rx_retx_hdr),
      .rx_retx_arrival_next     (rx_all_arrival_next),
      .build_retx_error_valid   (build_retx_error_valid),
      .build_retx_error         (build_retx_error),
      .retx_rx_disp_valid       (retx_rx_disp_valid),
      .rx_retx_disp_ready       (rx_retx_disp_ready),
      .retx_rx_disp             (retx_rx_disp),
      .retx_sched_progress_valid(retx_sched_progress_valid),
      .sched_retx_progress_ready(sched_retx_progress_ready),
      .retx_sched_progress      (retx_sched_progress),
      .retx_sched_rewind_valid  (retx_sched_rewind_valid),
      .sched_retx_rewind_ready  (sched_retx_rewind_ready),
      .retx_sched_rewind        (retx_sched_rewind),
      .retx_sched_flushed_valid (retx_sched_flushed_valid),
      .sched_retx_flushed_ready (sched_retx_flushed_ready),
      .retx_sched_flushed_qpn   (retx_sched_flushed_qpn),
      .retx_sched_flushed_gen   (retx_sched_flushed_gen),
      .retx_cq_cpl_valid        (retx_cq_cpl_valid),
      .cq_retx_cpl_ready        (cq_retx_cpl_ready),
      .retx_cq_cpl              (retx_cq_cpl),
      .retx_cq_cpl_aged         (retx_cq_cpl_aged),
      .retx_qpc_err_valid       (unit_qpc_err_valid[ErrRetx]),
      .qpc_retx_err_ready       (qpc_unit_err_ready[ErrRetx]),
      .retx_qpc_err             (unit_qpc_err[ErrRetx]),
      .retx_qpc_drained_valid   (retx_qpc_drained_valid),
      .qpc_retx_drained_ready   (qpc_retx_drained_ready),
      .retx_qpc_drained_qpn     (retx_qpc_drained_qpn),
      .retx_qpc_drained_gen     (retx_qpc_drained_gen),
      .retx_csr_count           (retx_csr_count)
  );

  // Completions and host writes
  rcz_cq #(
      .NUM_QP(NUM_QP)
  ) u_cq (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cq_qpc_init_done   (owner_qpc_init_done[CfgCq]),
      .retx_cq_cmp_valid  (retx_cq_cpl_valid),
      .cq_retx_cmp_ready  (cq_retx_cpl_ready),
      .retx_cq_cmp        (retx_cq_cpl),
      .retx_cq_cmp_aged   (retx_cq_cpl_aged),
      .resp_cq_cmp_valid  (resp_cq_cmp_valid),
      .cq_resp_cmp_ready  (cq_resp_cmp_ready),
      .resp_cq_cmp        (resp_cq_cmp),
      .resp_cq_cmp_aged   (resp_cq_cmp_aged),
      .rx_cq_drain_next   (rx_all_drain_next),
      .rx_cq_arrival_next (rx_all_arrival_next),
      .qpc_cq_cfg_valid   (qpc_owner_cfg_valid[CfgCq]),
      .cq_qpc_cfg_ready   (owner_qpc_cfg_ready[CfgCq]),
      .qpc_cq_cfg         (qpc_owner_cfg),
      .cq_dma_wr_req_valid(cq_dma_wr_req_valid),
      .dma_wr_cq_req_ready(dma_wr_cq_req_ready),
      .cq_dma_wr_req      (cq_dma_wr_req),
      .cq_dma_wr_cqe      (cq_dma_wr_cqe),
      .cq_qpc_cqe_busy    (cq_qpc_cqe_busy),
      .cq_csr_count       (cq_csr_count)
  );

  rcz_dma_wr #(
      .WRITE_COUNT_W(WriteCountWidth)
  ) u_dma_wr (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .rx_dma_wr_req_valid   (rx_dma_wr_req_valid),
      .dma_wr_rx_req_ready   (dma_wr_rx_req_ready),
      .rx_dma_wr_req         (rx_dma_wr_req),
      .rx_dma_wr_beat_valid  (rx_dma_wr_beat_valid),
      .dma_wr_rx_beat_ready  (dma_wr_rx_beat_ready),
      .rx_dma_wr_beat        (rx_dma_wr_beat),
      .cq_dma_wr_req_valid   (cq_dma_wr_req_valid),
      .dma_wr_cq_req_ready   (dma_wr_cq_req_ready),
      .cq_dma_wr_req         (cq_dma_wr_req),
      .cq_dma_wr_cqe         (cq_dma_wr_cqe),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .dma_wr_fence_issued   (dma_wr_fence_issued),
      .dma_wr_fence_responded(dma_wr_fence_responded),
      .dma_wr_status_valid   (dma_wr_status_valid),
      .dma_wr_status         (dma_wr_status),
      .dma_wr_qpc_err_valid  (unit_qpc_err_valid[ErrDmaWr]),
      .qpc_dma_wr_err_ready  (qpc_unit_err_ready[ErrDmaWr]),
      .dma_wr_qpc_err        (unit_qpc_err[ErrDmaWr]),
      .dma_wr_csr_fatal_set  (dma_wr_csr_fatal_set),
      .dma_wr_csr_event_valid(unit_csr_event_valid[EventDmaWr]),
      .csr_dma_wr_event_ready(csr_unit_event_ready[EventDmaWr]),
      .dma_wr_csr_event      (unit_csr_event[EventDmaWr]),
      .dma_wr_csr_count      (dma_wr_csr_count)
  );

  // The builder sweeps its epoch table alongside the scheduler
  assign owner_qpc_init_done[CfgSched] = sched_init_done && !build_init_busy;
  assign owner_qpc_init_done[CfgBuild] = !build_init_busy;

endmodule
