// Transmit frame builder

module rcz_tx_build
  import rcz_pkg::*;
  import rcz_tx_pkg::*;
  import rcz_crc32_table_pkg::CRC32_W;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               resp_build_ack_valid,
    output logic                                               build_resp_ack_ready,
    input  tx_ack_desc_t                                       resp_build_ack,
    input  logic          [ ACK_OWED_W-1:0]                    resp_build_ack_owed,
    input  logic                                               sched_build_retx_valid,
    output logic                                               build_sched_retx_ready,
    input  tx_req_desc_t                                       sched_build_retx,
    input  logic                                               sched_build_retx_stale,
    input  logic                                               sched_build_retx_reset,
    input  logic                                               sched_build_req_valid,
    output logic                                               build_sched_req_ready,
    input  tx_req_desc_t                                       sched_build_req,
    input  logic                                               sched_build_req_stale,
    input  logic                                               sched_build_req_reset,
    input  logic                                               rresp_build_rsp_valid,
    output logic                                               build_rresp_rsp_ready,
    input  tx_rsp_desc_t                                       rresp_build_rsp,
    input  logic                                               sched_build_epoch_valid,
    input  epoch_update_t                                      sched_build_epoch,
    input  logic                                               qpc_build_cfg_valid,
    output logic                                               build_qpc_cfg_ready,
    input  qp_cfg_t                                            qpc_build_cfg,
    output logic                                               build_qpc_tx_busy,
    output logic                                               build_qpc_hdr_read,
    output qpn_t                                               build_qpc_hdr_qpn,
    input  tx_hdr_t                                            qpc_build_hdr,
    input  global_cfg_t                                        csr_build_cfg,
    input  logic          [PAY_CLIENTS-1:0]                    dma_build_beat_valid,
    output logic          [PAY_CLIENTS-1:0]                    build_dma_beat_ready,
    input  dma_rd_beat_t  [PAY_CLIENTS-1:0]                    dma_build_beat,
    input  logic          [PAY_CLIENTS-1:0][READY_BEATS_W-1:0] dma_build_ready_beats,
    output logic                                               mac_tx_tvalid,
    input  logic                                               mac_tx_tready,
    output data_t                                              mac_tx_tdata,
    output keep_t                                              mac_tx_tkeep,
    output logic                                               mac_tx_tlast,
    output logic                                               mac_tx_tuser,
    output logic                                               build_rresp_done_valid,
    output qpn_t                                               build_rresp_done_qpn,
    output gen_t                                               build_rresp_done_gen,
    output job_t                                               build_rresp_done_job,
    output logic                                               build_rresp_done_replay,
    output wire_psn_t                                          build_rresp_done_psn,
    output logic                                               build_rresp_error_valid,
    output qpn_t                                               build_rresp_error_qpn,
    output gen_t                                               build_rresp_error_gen,
    output logic                                               build_rresp_error_hold,
    output logic                                               build_retx_error_valid,
    output host_error_t                                        build_retx_error,
    output logic                                               build_csr_tx_frame,
    output logic                                               build_csr_tx_abort,
    output logic                                               build_csr_tx_stale_drop,
    output logic                                               build_init_busy
);

  // Selection
  logic                               epoch_busy;
  logic                               epoch_reset_valid;
  logic                               arb_seq_valid;
  tx_job_t                            arb_seq_job;
  data_t                              arb_seq_inline;
  logic                               arb_seq_marked;
  logic                               arb_seq_reset;
  logic                               seq_arb_free;
  logic                               seq_arb_underrun;
  logic                               former_arb_clean;
  logic                               out_credit;

  // Payload
  logic        [PAY_CLIENTS-1:0]      pay_seq_valid;
  data_t       [PAY_CLIENTS-1:0]      pay_seq_data;
  logic        [PAY_CLIENTS-1:0]      pay_seq_error;
  logic        [PAY_CLIENTS-1:0]      pay_arb_idle;
  logic        [PAY_CLIENTS-1:0][1:0] pay_arb_held;
  logic                               pay_arb_draining;
  logic        [PAY_CLIENTS-1:0]      seq_pay_pop;
  logic        [PAY_CLIENTS-1:0]      seq_pay_active;
  logic                               seq_pay_discard_valid;
  pay_client_e                        seq_pay_discard_client;
  logic        [SRC_BEATS_W-1:0]      seq_pay_discard_beats;
  logic                               seq_pay_discard_arm;
  host_error_t                        seq_pay_discard_fault;
  job_t                               seq_pay_discard_job;
  logic                               seq_pay_fault_valid;
  pay_client_e                        seq_pay_fault_client;
  host_error_t                        seq_pay_fault;
  logic        [PAY_CLIENTS-1:0]      seq_pay_fault_hold;
  logic        [PAY_CLIENTS-1:0]      pay_out_report_valid;
  host_error_t [PAY_CLIENTS-1:0]      pay_out_report;
  job_t        [PAY_CLIENTS-1:0]      pay_out_report_job;
  logic        [PAY_CLIENTS-1:0]      out_pay_report_take;

  // Sequencer to former
  logic                               epoch_stale;
  logic                               epoch_fresh;
  logic                               seq_former_valid;
  tx_step_t                           seq_former_step;
  data_t                              seq_former_data;
  tx_job_t                            seq_former_job;

  // Former to output
  logic                               former_out_valid;
  tx_beat_t                           former_out_beat;
  data_t                              former_out_data;
  logic        [            2:0]      former_inflight;
  logic                               former_out_icrc_valid;
  logic        [    CRC32_W-1:0]      former_out_icrc;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               arb_raised;
  logic                               fence_stop;
  logic        [PAY_CLIENTS-1:0]      pay_seq_last;
  logic        [PAY_CLIENTS-1:0]      pay_discard_pop;
  tx_beat_t                           out_head;
  logic                               out_icrc_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the send epoch of request frames as they start
  assign build_init_busy = epoch_busy;

  rcz_tx_epoch #(
      .NUM_QP(NUM_QP)
  ) u_epoch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_build_epoch_valid(sched_build_epoch_valid),
      .sched_build_epoch      (sched_build_epoch),
      .seq_epoch_check        (arb_seq_valid && arb_seq_job.check_epoch),
      .seq_epoch_qpn          (arb_seq_job.qpn),
      .seq_epoch_epoch        (arb_seq_job.epoch),
      .seq_epoch_marked       (arb_seq_marked || arb_seq_reset),
      .epoch_stale            (epoch_stale),
      .epoch_fresh            (epoch_fresh),
      .epoch_busy             (epoch_busy)
  );

  assign build_csr_tx_stale_drop = epoch_stale;

  // Tell the frames and discards that a row reset has made old
  assign epoch_reset_valid = sched_build_epoch_valid && sched_build_epoch.row_reset;

  // Take every broadcast as it is offered, and report when the frames started before a
  // command's change that stops a QP have left
  // Ready follows the offer, because the command engine sees this ready but not the gate that
  // holds the offer until the scheduler and the responder have taken the broadcast.
  assign build_qpc_cfg_ready = qpc_build_cfg_valid && !epoch_busy;

  rcz_tx_fence u_fence (
      .clk                (clk),
      .rst_n              (rst_n),
      .qpc_build_cfg_valid(build_qpc_cfg_ready),
      .qpc_build_cfg      (qpc_build_cfg),
      .arb_fence_start    (arb_seq_valid && !arb_seq_job.check_epoch),
      .ack_fence_take     (resp_build_ack_valid && build_resp_ack_ready),
      .ack_fence_owed     (resp_build_ack_owed),
      .ack_fence_start    (arb_seq_valid && arb_seq_job.port == PORT_ACK),
      .epoch_fence_start  (epoch_fresh),
      .out_fence_end      (mac_tx_tvalid && mac_tx_tready && mac_tx_tlast),
      .fence_stop         (fence_stop),
      .fence_busy         (build_qpc_tx_busy)
  );

  // Read the header row as a frame starts
  assign build_qpc_hdr_read = arb_seq_valid;
  assign build_qpc_hdr_qpn  = arb_seq_job.qpn;

  // Queue descriptors and pick the next frame
  rcz_tx_arbiter u_arbiter (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .epoch_arb_busy        (epoch_busy),
      .resp_build_ack_valid  (resp_build_ack_valid),
      .build_resp_ack_ready  (build_resp_ack_ready),
      .resp_build_ack        (resp_build_ack),
      .sched_build_retx_valid(sched_build_retx_valid),
      .build_sched_retx_ready(build_sched_retx_ready),
      .sched_build_retx      (sched_build_retx),
      .sched_build_retx_stale(sched_build_retx_stale),
      .sched_build_retx_reset(sched_build_retx_reset),
      .sched_build_req_valid (sched_build_req_valid),
      .build_sched_req_ready (build_sched_req_ready),
      .sched_build_req       (sched_build_req),
      .sched_build_req_stale (sched_build_req_stale),
      .sched_build_req_reset (sched_build_req_reset),
      .rresp_build_rsp_valid (rresp_build_rsp_valid),
      .build_rresp_rsp_ready (build_rresp_rsp_ready),
      .rresp_build_rsp       (rresp_build_rsp),
      .sched_arb_epoch_valid (sched_build_epoch_valid),
      .sched_arb_epoch       (sched_build_epoch),
      .csr_arb_start_beats   (csr_build_cfg.tx_start_beats),
      .pay_arb_idle          (pay_arb_idle),
      .pay_arb_held          (pay_arb_held),
      .pay_arb_draining      (pay_arb_draining),
      .dma_arb_ready_beats   (dma_build_ready_beats),
      .seq_arb_free          (seq_arb_free),
      .out_arb_credit        (out_credit),
      .seq_arb_underrun      (seq_arb_underrun),
      .former_arb_clean      (former_arb_clean),
      .arb_seq_valid         (arb_seq_valid),
      .arb_seq_job           (arb_seq_job),
      .arb_seq_inline        (arb_seq_inline),
      .arb_seq_marked        (arb_seq_marked),
      .arb_seq_reset         (arb_seq_reset),
      .arb_raised            (arb_raised)
  );

  // Buffer payload beats and drop unwanted ones
  rcz_tx_payload u_payload (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .epoch_pay_busy        (epoch_busy),
      .sched_pay_reset_valid (epoch_reset_valid),
      .sched_pay_reset_qpn   (sched_build_epoch.qpn),
      .dma_build_beat_valid  (dma_build_beat_valid),
      .build_dma_beat_ready  (build_dma_beat_ready),
      .dma_build_beat        (dma_build_beat),
      .seq_pay_pop           (seq_pay_pop),
      .seq_pay_active        (seq_pay_active),
      .seq_pay_discard_valid (seq_pay_discard_valid),
      .seq_pay_discard_client(seq_pay_discard_client),
      .seq_pay_discard_beats (seq_pay_discard_beats),
      .seq_pay_discard_arm   (seq_pay_discard_arm),
      .seq_pay_discard_fault (seq_pay_discard_fault),
      .seq_pay_discard_job   (seq_pay_discard_job),
      .seq_pay_fault_valid   (seq_pay_fault_valid),
      .seq_pay_fault_client  (seq_pay_fault_client),
      .seq_pay_fault         (seq_pay_fault),
      .seq_pay_fault_hold    (seq_pay_fault_hold),
      .out_pay_report_take   (out_pay_report_take),
      .pay_out_report_valid  (pay_out_report_valid),
      .pay_out_report        (pay_out_report),
      .pay_out_report_job    (pay_out_report_job),
      .build_rresp_error_hold(build_rresp_error_hold),
      .pay_seq_valid         (pay_seq_valid),
      .pay_seq_data          (pay_seq_data),
      .pay_seq_error         (pay_seq_error),
      .pay_seq_last          (pay_seq_last),
      .pay_arb_idle          (pay_arb_idle),
      .pay_arb_held          (pay_arb_held),
      .pay_arb_draining      (pay_arb_draining),
      .pay_discard_pop       (pay_discard_pop)
  );

  // Walk each frame beat by beat
  rcz_tx_sequencer u_sequencer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .arb_seq_valid         (arb_seq_valid),
      .arb_seq_job           (arb_seq_job),
      .arb_seq_inline        (arb_seq_inline),
      .arb_seq_reset         (arb_seq_reset),
      .sched_seq_reset_valid (epoch_reset_valid),
      .sched_seq_reset_qpn   (sched_build_epoch.qpn),
      .seq_arb_free          (seq_arb_free),
      .out_seq_credit        (out_credit),
      .pay_seq_valid         (pay_seq_valid),
      .pay_seq_data          (pay_seq_data),
      .pay_seq_error         (pay_seq_error),
      .seq_pay_pop           (seq_pay_pop),
      .seq_pay_active        (seq_pay_active),
      .seq_pay_discard_valid (seq_pay_discard_valid),
      .seq_pay_discard_client(seq_pay_discard_client),
      .seq_pay_discard_beats (seq_pay_discard_beats),
      .seq_pay_discard_arm   (seq_pay_discard_arm),
      .seq_pay_discard_fault (seq_pay_discard_fault),
      .seq_pay_discard_job   (seq_pay_discard_job),
      .seq_pay_fault_valid   (seq_pay_fault_valid),
      .seq_pay_fault_client  (seq_pay_fault_client),
      .seq_pay_fault         (seq_pay_fault),
      .seq_pay_fault_hold    (seq_pay_fault_hold),
      .epoch_seq_stale       (epoch_stale),
      .seq_arb_underrun      (seq_arb_underrun),
      .seq_former_valid      (seq_former_valid),
      .seq_former_step       (seq_former_step),
      .seq_former_data       (seq_former_data),
      .seq_former_job        (seq_former_job)
  );

  // Merge headers and payload, compute checksum and ICRC
  rcz_tx_former u_former (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_former_valid     (seq_former_valid),
      .seq_former_step      (seq_former_step),
      .seq_former_data      (seq_former_data),
      .seq_former_job       (seq_former_job),
      .qpc_build_hdr        (qpc_build_hdr),
      .csr_build_cfg        (csr_build_cfg),
      .epoch_former_stale   (epoch_stale),
      .former_arb_clean     (former_arb_clean),
      .former_out_valid     (former_out_valid),
      .former_out_beat      (former_out_beat),
      .former_out_data      (former_out_data),
      .former_inflight      (former_inflight),
      .former_out_icrc_valid(former_out_icrc_valid),
      .former_out_icrc      (former_out_icrc)
  );

  // Queue the beats for the MAC and insert the ICRC
  rcz_tx_output u_output (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .former_out_valid       (former_out_valid),
      .former_out_beat        (former_out_beat),
      .former_out_data        (former_out_data),
      .former_inflight        (former_inflight),
      .former_out_icrc_valid  (former_out_icrc_valid),
      .former_out_icrc        (former_out_icrc),
      .pay_out_report_valid   (pay_out_report_valid),
      .pay_out_report         (pay_out_report),
      .pay_out_report_job     (pay_out_report_job),
      .out_pay_report_take    (out_pay_report_take),
      .out_credit             (out_credit),
      .mac_tx_tvalid          (mac_tx_tvalid),
      .mac_tx_tready          (mac_tx_tready),
      .mac_tx_tdata           (mac_tx_tdata),
      .mac_tx_tkeep           (mac_tx_tkeep),
      .mac_tx_tlast           (mac_tx_tlast),
      .mac_tx_tuser           (mac_tx_tuser),
      .out_head               (out_head),
      .out_icrc_ready         (out_icrc_ready),
      .build_csr_tx_frame     (build_csr_tx_frame),
      .build_csr_tx_abort     (build_csr_tx_abort),
      .build_rresp_done_valid (build_rresp_done_valid),
      .build_rresp_done_qpn   (build_rresp_done_qpn),
      .build_rresp_done_gen   (build_rresp_done_gen),
      .build_rresp_done_job   (build_rresp_done_job),
      .build_rresp_done_replay(build_rresp_done_replay),
      .build_rresp_done_psn   (build_rresp_done_psn),
      .build_rresp_error_valid(build_rresp_error_valid),
      .build_rresp_error_qpn  (build_rresp_error_qpn),
      .build_rresp_error_gen  (build_rresp_error_gen),
      .build_retx_error_valid (build_retx_error_valid),
      .build_retx_error       (build_retx_error)
  );

endmodule
