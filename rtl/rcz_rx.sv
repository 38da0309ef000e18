// Receive path

module rcz_rx
  import rcz_pkg::*;
  import rcz_rx_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            mac_rx_tvalid,
    output logic                            mac_rx_tready,
    input  data_t                           mac_rx_tdata,
    input  keep_t                           mac_rx_tkeep,
    input  logic                            mac_rx_tlast,
    input  logic                            mac_rx_tuser,
    input  global_cfg_t                     csr_all_cfg,
    input  logic                            qpc_rx_init_busy,
    output logic                            rx_qpc_state_read,
    output qpn_t                            rx_qpc_state_qpn,
    input  rx_state_t                       qpc_rx_state,
    output logic                            rx_resp_req_valid,
    input  logic                            resp_rx_req_ready,
    output rx_req_hdr_t                     rx_resp_req,
    output logic                            rx_retx_hdr_valid,
    input  logic                            retx_rx_hdr_ready,
    output rx_rsp_hdr_t                     rx_retx_hdr,
    input  logic                            resp_rx_disp_valid,
    output logic                            rx_resp_disp_ready,
    input  disposition_t                    resp_rx_disp,
    input  logic                            retx_rx_disp_valid,
    output logic                            rx_retx_disp_ready,
    input  disposition_t                    retx_rx_disp,
    output logic                            rx_dma_wr_req_valid,
    input  logic                            dma_wr_rx_req_ready,
    output dma_wr_req_t                     rx_dma_wr_req,
    output logic                            rx_dma_wr_beat_valid,
    input  logic                            dma_wr_rx_beat_ready,
    output dma_wr_beat_t                    rx_dma_wr_beat,
    output logic                            exc_tvalid,
    input  logic                            exc_tready,
    output data_t                           exc_tdata,
    output keep_t                           exc_tkeep,
    output logic                            exc_tlast,
    output logic         [             3:0] exc_tuser,
    output tag_t                            rx_all_arrival_next,
    output tag_t                            rx_all_drain_next,
    output logic         [NUM_COUNTERS-1:0] rx_csr_count
);

  logic                            buffer_write_en;
  buf_addr_t                       buffer_write_addr;
  data_t                           buffer_write_data;
  logic                            buffer_read_en;
  buf_addr_t                       buffer_read_addr;
  data_t                           buffer_read_data;

  logic                            end_valid_s1;
  rx_frame_end_t                   end_s1;
  logic             [HEADER_W-1:0] header_s1;
  logic                            icrc_match;

  logic                            exc_candidate_valid_s4;
  buf_addr_t                       exc_candidate_start_s4;
  logic                            exc_frame_valid_s5;
  rx_exc_frame_t                   exc_frame_s5;
  logic                            exc_fit_s5;
  logic                            self_valid_s5;
  tag_t                            self_tag_s5;
  logic                            record_valid_s5;
  rx_frame_record_t                record_s5;

  tag_t                            issue_tag;
  logic                            issue;
  logic                            disp_valid;
  disp_kind_e                      disp_kind;
  rx_disp_target_t                 disp_target;
  exc_count_t                      exc_done_count;

  logic                            exc_read_en;
  buf_addr_t                       exc_read_addr;
  logic                            drain_read_en;
  buf_addr_t                       drain_read_addr;
  logic                            free_valid;
  frame_beats_t                    free_beats;

  logic                            count_mac_bad;
  logic                            count_buf_drop;
  logic                            count_csum_drop;
  logic                            count_icrc_drop;
  logic                            count_state_drop;
  logic                            count_exc_frame;
  logic                            count_exc_drop;

  // Check that no more tags can be in flight than the span that marks waiting items passed
  if (DISP_SLOTS > TAG_SPAN) begin : g_bad_tag_span
    $error("%0d tags can be in flight, more than the span of %0d", DISP_SLOTS, TAG_SPAN);
  end

  rcz_rx_ingress u_ingress (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .mac_rx_tvalid                (mac_rx_tvalid),
      .mac_rx_tready                (mac_rx_tready),
      .mac_rx_tdata                 (mac_rx_tdata),
      .mac_rx_tkeep                 (mac_rx_tkeep),
      .mac_rx_tlast                 (mac_rx_tlast),
      .mac_rx_tuser                 (mac_rx_tuser),
      .qpc_rx_init_busy             (qpc_rx_init_busy),
      .drain_ingress_free_valid     (free_valid),
      .drain_ingress_free_beats     (free_beats),
      .ingress_buffer_write_en      (buffer_write_en),
      .ingress_buffer_write_addr    (buffer_write_addr),
      .ingress_buffer_write_data    (buffer_write_data),
      .ingress_classify_end_valid_s1(end_valid_s1),
      .ingress_classify_end_s1      (end_s1),
      .ingress_classify_header_s1   (header_s1),
      .ingress_classify_icrc_match  (icrc_match)
  );

  rcz_rx_classify #(
      .NUM_QP(NUM_QP)
  ) u_classify (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .csr_all_cfg                    (csr_all_cfg),
      .ingress_classify_end_valid_s1  (end_valid_s1),
      .ingress_classify_end_s1        (end_s1),
      .ingress_classify_header_s1     (header_s1),
      .ingress_classify_icrc_match    (icrc_match),
      .rx_qpc_state_read              (rx_qpc_state_read),
      .rx_qpc_state_qpn               (rx_qpc_state_qpn),
      .qpc_rx_state                   (qpc_rx_state),
      .classify_exc_candidate_valid_s4(exc_candidate_valid_s4),
      .classify_exc_candidate_start_s4(exc_candidate_start_s4),
      .classify_exc_frame_valid_s5    (exc_frame_valid_s5),
      .classify_exc_frame_s5          (exc_frame_s5),
      .exc_classify_fit_s5            (exc_fit_s5),
      .classify_disp_self_valid_s5    (self_valid_s5),
      .classify_disp_self_tag_s5      (self_tag_s5),
      .classify_drain_record_valid_s5 (record_valid_s5),
      .classify_drain_record_s5       (record_s5),
      .rx_resp_req_valid              (rx_resp_req_valid),
      .resp_rx_req_ready              (resp_rx_req_ready),
      .rx_resp_req                    (rx_resp_req),
      .rx_retx_hdr_valid              (rx_retx_hdr_valid),
      .retx_rx_hdr_ready              (retx_rx_hdr_ready),
      .rx_retx_hdr                    (rx_retx_hdr),
      .classify_all_arrival_next      (rx_all_arrival_next),
      .classify_csr_mac_bad           (count_mac_bad),
      .classify_csr_buf_drop          (count_buf_drop),
      .classify_csr_csum_drop         (count_csum_drop),
      .classify_csr_icrc_drop         (count_icrc_drop),
      .classify_csr_state_drop        (count_state_drop)
  );

  rcz_rx_exc u_exc (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .classify_exc_candidate_valid_s4(exc_candidate_valid_s4),
      .classify_exc_candidate_start_s4(exc_candidate_start_s4),
      .classify_exc_frame_valid_s5    (exc_frame_valid_s5),
      .classify_exc_frame_s5          (exc_frame_s5),
      .exc_classify_fit_s5            (exc_fit_s5),
      .exc_buffer_read_en             (exc_read_en),
      .exc_buffer_read_addr           (exc_read_addr),
      .buffer_read_data               (buffer_read_data),
      .exc_tvalid                     (exc_tvalid),
      .exc_tready                     (exc_tready),
      .exc_tdata                      (exc_tdata),
      .exc_tkeep                      (exc_tkeep),
      .exc_tlast                      (exc_tlast),
      .exc_tuser                      (exc_tuser),
      .exc_drain_done_count           (exc_done_count),
      .exc_csr_frame                  (count_exc_frame),
      .exc_csr_drop                   (count_exc_drop)
  );

  rcz_rx_disp u_disp (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .resp_rx_disp_valid         (resp_rx_disp_valid),
      .rx_resp_disp_ready         (rx_resp_disp_ready),
      .resp_rx_disp               (resp_rx_disp),
      .retx_rx_disp_valid         (retx_rx_disp_valid),
      .rx_retx_disp_ready         (rx_retx_disp_ready),
      .retx_rx_disp               (retx_rx_disp),
      .classify_disp_self_valid_s5(self_valid_s5),
      .classify_disp_self_tag_s5  (self_tag_s5),
      .drain_disp_issue_tag       (issue_tag),
      .drain_disp_issue           (issue),
      .disp_drain_valid           (disp_valid),
      .disp_drain_kind            (disp_kind),
      .disp_drain_target          (disp_target)
  );

  rcz_rx_drain u_drain (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .classify_drain_record_valid_s5(record_valid_s5),
      .classify_drain_record_s5      (record_s5),
      .drain_disp_issue_tag          (issue_tag),
      .drain_disp_issue              (issue),
      .disp_drain_valid              (disp_valid),
      .disp_drain_kind               (disp_kind),
      .disp_drain_target             (disp_target),
      .exc_drain_done_count          (exc_done_count),
      .rx_dma_wr_req_valid           (rx_dma_wr_req_valid),
      .dma_wr_rx_req_ready           (dma_wr_rx_req_ready),
      .rx_dma_wr_req                 (rx_dma_wr_req),
      .rx_dma_wr_beat_valid          (rx_dma_wr_beat_valid),
      .dma_wr_rx_beat_ready          (dma_wr_rx_beat_ready),
      .rx_dma_wr_beat                (rx_dma_wr_beat),
      .drain_buffer_read_en          (drain_read_en),
      .buffer_drain_read_grant       (!exc_read_en),
      .drain_buffer_read_addr        (drain_read_addr),
      .buffer_read_data              (buffer_read_data),
      .drain_ingress_free_valid      (free_valid),
      .drain_ingress_free_beats      (free_beats),
      .drain_all_drain_next          (rx_all_drain_next)
  );

  // Share the buffer read port, the exception copy first
  assign buffer_read_en   = exc_read_en || drain_read_en;
  assign buffer_read_addr = exc_read_en ? exc_read_addr : drain_read_addr;

  rcz_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RX_BUF_BEATS),
      .HOLD (1'b0)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (buffer_read_en),
      .rd_addr(buffer_read_addr),
      .rd_data(buffer_read_data),
      .wr_en  (buffer_write_en),
      .wr_addr(buffer_write_addr),
      .wr_data(buffer_write_data)
  );

  // Collect counter strobes
  always_comb begin
    rx_csr_count                     = '0;
    rx_csr_count[CNT_RX_FRAMES]      = end_valid_s1;
    rx_csr_count[CNT_RX_ICRC_DROPS]  = count_icrc_drop;
    rx_csr_count[CNT_RX_CSUM_DROPS]  = count_csum_drop;
    rx_csr_count[CNT_RX_MAC_BAD]     = count_mac_bad;
    rx_csr_count[CNT_RX_STATE_DROPS] = count_state_drop;
    rx_csr_count[CNT_EXC_FRAMES]     = count_exc_frame;
    rx_csr_count[CNT_EXC_DROPS]      = count_exc_drop;
    rx_csr_count[CNT_RX_BUF_DROPS]   = count_buf_drop;
  end

endmodule
