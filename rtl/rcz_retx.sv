// Retransmission tracker

module rcz_retx
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int WQE_INFLIGHT = WQE_INFLIGHT_DEFAULT,
    parameter int BANKS = 8
) (
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            retx_qpc_init_done,
    input  logic                            qpc_retx_cfg_valid,
    output logic                            retx_qpc_cfg_ready,
    input  qp_cfg_t                         qpc_retx_cfg,
    input  logic                            sched_retx_start_valid,
    output logic                            retx_sched_start_ready,
    input  wqe_start_t                      sched_retx_start,
    input  logic                            sched_retx_sqd_valid,
    input  qpn_t                            sched_retx_sqd_qpn,
    input  wqe_idx_t                        sched_retx_sqd_end,
    input  logic                            rx_retx_hdr_valid,
    output logic                            retx_rx_hdr_ready,
    input  rx_rsp_hdr_t                     rx_retx_hdr,
    input  tag_t                            rx_retx_arrival_next,
    input  logic                            build_retx_error_valid,
    input  host_error_t                     build_retx_error,
    output logic                            retx_rx_disp_valid,
    input  logic                            rx_retx_disp_ready,
    output disposition_t                    retx_rx_disp,
    output logic                            retx_sched_progress_valid,
    input  logic                            sched_retx_progress_ready,
    output progress_t                       retx_sched_progress,
    output logic                            retx_sched_rewind_valid,
    input  logic                            sched_retx_rewind_ready,
    output rewind_t                         retx_sched_rewind,
    output logic                            retx_sched_flushed_valid,
    input  logic                            sched_retx_flushed_ready,
    output qpn_t                            retx_sched_flushed_qpn,
    output gen_t                            retx_sched_flushed_gen,
    output logic                            retx_cq_cpl_valid,
    input  logic                            cq_retx_cpl_ready,
    output completion_t                     retx_cq_cpl,
    output logic                            retx_cq_cpl_aged,
    output logic                            retx_qpc_err_valid,
    input  logic                            qpc_retx_err_ready,
    output qp_err_t                         retx_qpc_err,
    output logic                            retx_qpc_drained_valid,
    input  logic                            qpc_retx_drained_ready,
    output qpn_t                            retx_qpc_drained_qpn,
    output gen_t                            retx_qpc_drained_gen,
    output logic         [NUM_COUNTERS-1:0] retx_csr_count
);

  localparam int Depth = WQE_INFLIGHT;
  localparam int PsnRowW = $bits(psn_state_t) + Depth * PSN_W;
  localparam int StateRowW = $bits(track_state_t) + Depth * $bits(track_entry_t);
  localparam int InflightW = 4;

  // Check parameters
  if (WQE_INFLIGHT < WQE_INFLIGHT_MIN || WQE_INFLIGHT > WQE_INFLIGHT_MAX ||
      (WQE_INFLIGHT & (WQE_INFLIGHT - 1)) != 0) begin : g_bad_inflight
    $error("WQE_INFLIGHT must be a power of two from 4 to 64");
  end
  if (NUM_QP < NUM_QP_MIN || NUM_QP > NUM_QP_MAX || (NUM_QP & (NUM_QP - 1)) != 0) begin : g_bad_qp
    $error("NUM_QP must be a power of two from 64 to 4096");
  end

  // Init
  logic                          psn_init_done;
  logic                          state_init_done;
  logic                          timer_init_done;
  logic                          issue_open;
  logic                          drain_issue_open;
  logic                          cfg_issue_open;
  logic                          emit_front_open;
  logic                          emit_front_drain_open;
  logic                          emit_front_cfg_open;
  logic                          group_open;

  // Front to the slices
  logic                          front_psn_op_valid;
  logic                          psn_front_op_ready;
  qpn_t                          front_psn_op_qpn;
  logic                          front_state_op_valid;
  logic                          state_front_op_ready;
  qpn_t                          front_state_op_qpn;
  logic                          front_accept;
  op_t                           op_s2;
  // Compared with the PSN slice's modify valid by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          op_valid_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // PSN slice modify stage
  logic                          psn_mod_valid;
  logic          [  PsnRowW-1:0] psn_mod_row;
  logic                          ring_psn_mod_write;
  logic          [  PsnRowW-1:0] ring_psn_mod_row_new;

  // Compare results held for the state slice
  op_t                           op_s3;
  pos_t                          tail_s3;
  pos_t                          tail_new_s3;
  psn_t                          next_psn_s3;
  psn_t          [    Depth-1:0] first_s3;
  logic          [    Depth-1:0] cover_s3;
  logic          [    Depth-1:0] contain_s3;
  logic          [    Depth-1:0] last_s3;
  logic          [    Depth-1:0] first_eq_s3;
  logic                          below_next_s3;
  logic                          at_next_s3;

  // State slice modify stage
  logic                          state_mod_valid;
  logic          [StateRowW-1:0] state_mod_row;
  logic                          track_state_mod_write;
  logic          [StateRowW-1:0] track_state_mod_row_new;
  track_result_t                 result_s3;

  // Read address table
  group_mask_t                   track_address_write;
  ordinals_t                     track_address_ordinal;
  addresses_t                    track_address_data;
  logic                          emit_address_read;
  ordinal_t                      emit_address_ordinal;
  addr_t                         address_emit_data;

  // Slice outputs compared with the op record by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  qpn_t                          psn_mod_qpn;
  logic                          psn_mod_tag;
  qpn_t                          state_mod_qpn;
  logic                          state_mod_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output stages
  logic                          result_valid_s4;
  track_result_t                 result_s4;
  logic                          result_valid_s5;
  logic          [InflightW-1:0] inflight_q;

  // Loops back to the front
  logic                          drain_front_valid;
  logic                          front_drain_ready;
  drain_op_t                     drain_front_op;
  logic                          timer_front_valid;
  logic                          front_timer_ready;
  timer_event_t                  timer_front_event;
  logic                          flush_front_valid;
  logic                          front_flush_ready;
  qpn_t                          flush_front_qpn;

  // Host read errors of request frames, reported without backpressure
  logic                          host_error_push_ready;
  logic                          host_error_valid;
  logic                          front_host_error_ready;
  host_error_t                   host_error;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [          3:0] host_error_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Timer table updates
  deadline_t                     timer_emit_tick;
  logic                          emit_timer_write;
  qpn_t                          emit_timer_qpn;
  timer_entry_t                  emit_timer_entry;

  // Completions
  logic                          emit_compl_group_valid;
  cpl_group_t                    emit_compl_group;

  assign retx_qpc_init_done = psn_init_done && state_init_done && timer_init_done;
  assign issue_open = retx_qpc_init_done && emit_front_open;
  assign drain_issue_open = retx_qpc_init_done && emit_front_drain_open;
  assign cfg_issue_open = retx_qpc_init_done && emit_front_cfg_open;

  // The front takes these ahead of everything but commands and drains, so a few entries cover
  // the rate at which frames can end
  rcz_fifo #(
      .WIDTH($bits(host_error_t)),
      .DEPTH(8)
  ) u_host_error_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(build_retx_error_valid),
      .push_ready(host_error_push_ready),
      .push_data (build_retx_error),
      .pop_valid (host_error_valid),
      .pop_ready (front_host_error_ready),
      .pop_data  (host_error),
      .count     (host_error_count)
  );

  rcz_retx_front u_front (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .issue_open            (issue_open),
      .drain_issue_open      (drain_issue_open),
      .cfg_issue_open        (cfg_issue_open),
      .qpc_retx_cfg_valid    (qpc_retx_cfg_valid),
      .retx_qpc_cfg_ready    (retx_qpc_cfg_ready),
      .qpc_retx_cfg          (qpc_retx_cfg),
      .sched_retx_start_valid(sched_retx_start_valid),
      .retx_sched_start_ready(retx_sched_start_ready),
      .sched_retx_start      (sched_retx_start),
      .sched_retx_sqd_valid  (sched_retx_sqd_valid),
      .sched_retx_sqd_qpn    (sched_retx_sqd_qpn),
      .sched_retx_sqd_end    (sched_retx_sqd_end),
      .rx_retx_hdr_valid     (rx_retx_hdr_valid),
      .retx_rx_hdr_ready     (retx_rx_hdr_ready),
      .rx_retx_hdr           (rx_retx_hdr),
      .rx_retx_arrival_next  (rx_retx_arrival_next),
      .drain_front_valid     (drain_front_valid),
      .front_drain_ready     (front_drain_ready),
      .drain_front_op        (drain_front_op),
      .flush_front_valid     (flush_front_valid),
      .front_flush_ready     (front_flush_ready),
      .flush_front_qpn       (flush_front_qpn),
      .timer_front_valid     (timer_front_valid),
      .front_timer_ready     (front_timer_ready),
      .timer_front_event     (timer_front_event),
      .host_error_valid      (host_error_valid),
      .front_host_error_ready(front_host_error_ready),
      .host_error            (host_error),
      .front_psn_op_valid    (front_psn_op_valid),
      .psn_front_op_ready    (psn_front_op_ready),
      .front_psn_op_qpn      (front_psn_op_qpn),
      .front_state_op_valid  (front_state_op_valid),
      .state_front_op_ready  (state_front_op_ready),
      .front_state_op_qpn    (front_state_op_qpn),
      .front_accept          (front_accept),
      .op_valid_s2           (op_valid_s2),
      .op_s2                 (op_s2)
  );

  // First PSNs of the ring, read one cycle ahead of the state
  rcz_qpc_slice #(
      .ROW_W (PsnRowW),
      .NUM_QP(NUM_QP),
      .BANKS (BANKS),
      .TAG_W (1)
  ) u_psn_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_row   ('0),
      .init_done  (psn_init_done),
      .op_valid   (front_psn_op_valid),
      .op_ready   (psn_front_op_ready),
      .op_qpn     (front_psn_op_qpn),
      .op_tag     (1'b0),
      .mod_valid  (psn_mod_valid),
      .mod_qpn    (psn_mod_qpn),
      .mod_tag    (psn_mod_tag),
      .mod_row    (psn_mod_row),
      .mod_write  (ring_psn_mod_write),
      .mod_row_new(ring_psn_mod_row_new)
  );

  rcz_retx_ring #(
      .WQE_INFLIGHT(WQE_INFLIGHT),
      .ROW_W       (PsnRowW)
  ) u_ring (
      .clk                 (clk),
      .psn_mod_valid       (psn_mod_valid),
      .psn_mod_row         (psn_mod_row),
      .ring_psn_mod_write  (ring_psn_mod_write),
      .ring_psn_mod_row_new(ring_psn_mod_row_new),
      .op_s2               (op_s2),
      .op_s3               (op_s3),
      .tail_s3             (tail_s3),
      .tail_new_s3         (tail_new_s3),
      .next_psn_s3         (next_psn_s3),
      .first_s3            (first_s3),
      .cover_s3            (cover_s3),
      .contain_s3          (contain_s3),
      .last_s3             (last_s3),
      .first_eq_s3         (first_eq_s3),
      .below_next_s3       (below_next_s3),
      .at_next_s3          (at_next_s3)
  );

  // Ring entries and QP state
  rcz_qpc_slice #(
      .ROW_W (StateRowW),
      .NUM_QP(NUM_QP),
      .BANKS (BANKS),
      .TAG_W (1)
  ) u_state_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_row   ('0),
      .init_done  (state_init_done),
      .op_valid   (front_state_op_valid),
      .op_ready   (state_front_op_ready),
      .op_qpn     (front_state_op_qpn),
      .op_tag     (1'b0),
      .mod_valid  (state_mod_valid),
      .mod_qpn    (state_mod_qpn),
      .mod_tag    (state_mod_tag),
      .mod_row    (state_mod_row),
      .mod_write  (track_state_mod_write),
      .mod_row_new(track_state_mod_row_new)
  );

  rcz_retx_track #(
      .WQE_INFLIGHT(WQE_INFLIGHT),
      .ROW_W       (StateRowW)
  ) u_track (
      .state_mod_valid        (state_mod_valid),
      .state_mod_row          (state_mod_row),
      .track_state_mod_write  (track_state_mod_write),
      .track_state_mod_row_new(track_state_mod_row_new),
      .op_s3                  (op_s3),
      .tail_s3                (tail_s3),
      .tail_new_s3            (tail_new_s3),
      .next_psn_s3            (next_psn_s3),
      .first_s3               (first_s3),
      .cover_s3               (cover_s3),
      .contain_s3             (contain_s3),
      .last_s3                (last_s3),
      .first_eq_s3            (first_eq_s3),
      .below_next_s3          (below_next_s3),
      .at_next_s3             (at_next_s3),
      .result_s3              (result_s3),
      .track_address_write    (track_address_write),
      .track_address_ordinal  (track_address_ordinal)
  );

  // Local addresses of the outstanding Reads
  always_comb begin
    for (int entry = 0; entry < GROUP_WQES; entry++) begin
      track_address_data[entry] = op_s3.start_entries[entry].local_addr;
    end
  end

  rcz_retx_address #(
      .NUM_QP      (NUM_QP),
      .WQE_INFLIGHT(WQE_INFLIGHT)
  ) u_address (
      .clk                  (clk),
      .rst_n                (rst_n),
      .track_address_write  (track_address_write),
      .track_address_ordinal(track_address_ordinal),
      .track_address_qpn    (op_s3.qpn),
      .track_address_data   (track_address_data),
      .emit_address_read    (emit_address_read),
      .emit_address_qpn     (result_s4.qpn),
      .emit_address_ordinal (emit_address_ordinal),
      .address_emit_data    (address_emit_data)
  );

  // Register the decisions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s4 <= 1'b0;
      result_valid_s5 <= 1'b0;
    end else begin
      result_valid_s4 <= state_mod_valid;
      result_valid_s5 <= result_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (state_mod_valid) begin
      result_s4 <= result_s3;
    end
  end

  // Count ops from issue until their last output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (front_accept != result_valid_s5) begin
      inflight_q <= front_accept ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  rcz_retx_emit #(
      .NUM_QP    (NUM_QP),
      .INFLIGHT_W(InflightW)
  ) u_emit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .result_valid_s4          (result_valid_s4),
      .result_s4                (result_s4),
      .inflight                 (inflight_q),
      .emit_front_open          (emit_front_open),
      .emit_front_drain_open    (emit_front_drain_open),
      .emit_front_cfg_open      (emit_front_cfg_open),
      .timer_emit_tick          (timer_emit_tick),
      .emit_timer_write         (emit_timer_write),
      .emit_timer_qpn           (emit_timer_qpn),
      .emit_timer_entry         (emit_timer_entry),
      .emit_address_read        (emit_address_read),
      .emit_address_ordinal     (emit_address_ordinal),
      .address_emit_data        (address_emit_data),
      .drain_front_valid        (drain_front_valid),
      .front_drain_ready        (front_drain_ready),
      .drain_front_op           (drain_front_op),
      .flush_front_valid        (flush_front_valid),
      .front_flush_ready        (front_flush_ready),
      .flush_front_qpn          (flush_front_qpn),
      .emit_compl_group_valid   (emit_compl_group_valid),
      .emit_compl_group         (emit_compl_group),
      .group_open               (group_open),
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
      .retx_rx_disp_valid       (retx_rx_disp_valid),
      .rx_retx_disp_ready       (rx_retx_disp_ready),
      .retx_rx_disp             (retx_rx_disp),
      .retx_qpc_err_valid       (retx_qpc_err_valid),
      .qpc_retx_err_ready       (qpc_retx_err_ready),
      .retx_qpc_err             (retx_qpc_err),
      .retx_qpc_drained_valid   (retx_qpc_drained_valid),
      .qpc_retx_drained_ready   (qpc_retx_drained_ready),
      .retx_qpc_drained_qpn     (retx_qpc_drained_qpn),
      .retx_qpc_drained_gen     (retx_qpc_drained_gen),
      .retx_csr_count           (retx_csr_count)
  );

  rcz_retx_compl #(
      .INFLIGHT_W(InflightW)
  ) u_compl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .emit_compl_group_valid(emit_compl_group_valid),
      .emit_compl_group      (emit_compl_group),
      .inflight              (inflight_q),
      .rx_retx_arrival_next  (rx_retx_arrival_next),
      .group_open            (group_open),
      .retx_cq_cpl_valid     (retx_cq_cpl_valid),
      .cq_retx_cpl_ready     (cq_retx_cpl_ready),
      .retx_cq_cpl           (retx_cq_cpl),
      .retx_cq_cpl_aged      (retx_cq_cpl_aged)
  );

  rcz_retx_timer #(
      .NUM_QP(NUM_QP)
  ) u_timer (
      .clk              (clk),
      .rst_n            (rst_n),
      .timer_init_done  (timer_init_done),
      .timer_emit_tick  (timer_emit_tick),
      .emit_timer_write (emit_timer_write),
      .emit_timer_qpn   (emit_timer_qpn),
      .emit_timer_entry (emit_timer_entry),
      .timer_front_valid(timer_front_valid),
      .front_timer_ready(front_timer_ready),
      .timer_front_event(timer_front_event)
  );

endmodule
