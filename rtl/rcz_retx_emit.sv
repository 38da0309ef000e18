// Tracker output stages and queues

module rcz_retx_emit
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int QUEUE_DEPTH = 16,
    parameter int EVENT_DEPTH = 8,
    parameter int INFLIGHT_W = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             result_valid_s4,
    input  track_result_t                    result_s4,
    input  logic          [  INFLIGHT_W-1:0] inflight,
    output logic                             emit_front_open,
    output logic                             emit_front_drain_open,
    output logic                             emit_front_cfg_open,
    input  deadline_t                        timer_emit_tick,
    output logic                             emit_timer_write,
    output qpn_t                             emit_timer_qpn,
    output timer_entry_t                     emit_timer_entry,
    output logic                             emit_address_read,
    output ordinal_t                         emit_address_ordinal,
    input  addr_t                            address_emit_data,
    output logic                             drain_front_valid,
    input  logic                             front_drain_ready,
    output drain_op_t                        drain_front_op,
    output logic                             flush_front_valid,
    input  logic                             front_flush_ready,
    output qpn_t                             flush_front_qpn,
    output logic                             emit_compl_group_valid,
    output cpl_group_t                       emit_compl_group,
    input  logic                             group_open,
    output logic                             retx_sched_progress_valid,
    input  logic                             sched_retx_progress_ready,
    output progress_t                        retx_sched_progress,
    output logic                             retx_sched_rewind_valid,
    input  logic                             sched_retx_rewind_ready,
    output rewind_t                          retx_sched_rewind,
    output logic                             retx_sched_flushed_valid,
    input  logic                             sched_retx_flushed_ready,
    output qpn_t                             retx_sched_flushed_qpn,
    output gen_t                             retx_sched_flushed_gen,
    output logic                             retx_rx_disp_valid,
    input  logic                             rx_retx_disp_ready,
    output disposition_t                     retx_rx_disp,
    output logic                             retx_qpc_err_valid,
    input  logic                             qpc_retx_err_ready,
    output qp_err_t                          retx_qpc_err,
    output logic                             retx_qpc_drained_valid,
    input  logic                             qpc_retx_drained_ready,
    output qpn_t                             retx_qpc_drained_qpn,
    output gen_t                             retx_qpc_drained_gen,
    output logic          [NUM_COUNTERS-1:0] retx_csr_count
);

  localparam int QueueCountW = $clog2(QUEUE_DEPTH + 1);
  localparam int EventCountW = $clog2(EVENT_DEPTH + 1);
  localparam int FlushCountW = $clog2(NUM_QP + 1);

  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
  } qp_ref_t;

  // Queue fill levels
  logic         [QueueCountW-1:0] progress_count;
  logic         [QueueCountW-1:0] disp_count;
  logic         [EventCountW-1:0] rewind_count;
  logic         [EventCountW-1:0] err_count;
  logic         [EventCountW-1:0] drained_count;
  logic         [EventCountW-1:0] flushed_count;
  logic         [EventCountW-1:0] drain_count;
  logic                           queues_open;
  // Read only by the bound checker, which asserts that no push finds its queue full
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [            7:0] queue_push_ready;
  logic         [FlushCountW-1:0] flush_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage s4 records
  progress_t                      progress_s4;
  rewind_t                        rewind_s4;
  qp_err_t                        err_s4;
  drain_op_t                      drain_s4;
  qp_ref_t                        event_s4;
  deadline_t                      timer_ticks_s4;
  qp_ref_t                        drained_pop;
  qp_ref_t                        flushed_pop;

  // Stage s5 disposition
  logic                           disp_valid_s5;
  logic                           disp_read_s5;
  disposition_t                   disp_s5;
  psn_t                           disp_offset_s5;
  pmtu_e                          disp_pmtu_s5;
  addr_t                          disp_bytes_s5;
  disposition_t                   disp_push;

  // Admit an op only if every queue it may push into has room for all ops in flight
  assign queues_open = 32'(progress_count) + 32'(inflight) < QUEUE_DEPTH &&
      32'(disp_count) + 32'(inflight) < QUEUE_DEPTH &&
      32'(rewind_count) + 32'(inflight) < EVENT_DEPTH &&
      32'(err_count) + 32'(inflight) < EVENT_DEPTH &&
      32'(drained_count) + 32'(inflight) < EVENT_DEPTH &&
      32'(flushed_count) + 32'(inflight) < EVENT_DEPTH && group_open;
  assign emit_front_open = queues_open && 32'(drain_count) + 32'(inflight) < EVENT_DEPTH;

  // A drain op frees its own queue entry as it issues
  assign emit_front_drain_open = queues_open && 32'(drain_count) + 32'(inflight) <= EVENT_DEPTH;

  // A broadcast can push only a drained report, besides the flush queue that never fills
  assign emit_front_cfg_open = 32'(drained_count) + 32'(inflight) < EVENT_DEPTH;

  // Progress
  assign progress_s4 = '{
          qpn: result_s4.qpn,
          gen: result_s4.gen,
          oldest_unacked_psn: wire_psn_t'(result_s4.una),
          oldest_incomplete: result_s4.oldest_wqe,
          oldest_packet_offset:
          result_s4.oldest_valid
          ?
          24'(psn_diff(result_s4.una, result_s4.oldest_first))
          : '0,
          completed_wqes: 7'(result_s4.done_count),
          completed_reads: 7'(result_s4.done_reads),
          lsn: result_s4.lsn,
          rnr_wait: result_s4.rnr_wait,
          bind_epoch: result_s4.bind_epoch,
          idle: result_s4.idle
      };

  rcz_fifo #(
      .WIDTH($bits(progress_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_progress_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_valid_s4 && result_s4.progress_valid),
      .push_ready(queue_push_ready[0]),
      .push_data (progress_s4),
      .pop_valid (retx_sched_progress_valid),
      .pop_ready (sched_retx_progress_ready),
      .pop_data  (retx_sched_progress),
      .count     (progress_count)
  );

  // Rewinds
  assign rewind_s4 = '{
          qpn: result_s4.qpn,
          gen: result_s4.gen,
          release_slots: result_s4.rewind_release,
          give_back: result_s4.rewind_give_back,
          bind_epoch: result_s4.bind_epoch,
          reason: result_s4.rewind_reason,
          wqe_idx: result_s4.rewind_wqe,
          slot: result_s4.rewind_slot,
          psn: wire_psn_t'(result_s4.rewind_psn),
          packet_offset: 24'(psn_diff(result_s4.rewind_psn, result_s4.rewind_first))
      };

  rcz_fifo #(
      .WIDTH($bits(rewind_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_rewind_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_valid_s4 && result_s4.rewind_valid),
      .push_ready(queue_push_ready[1]),
      .push_data (rewind_s4),
      .pop_valid (retx_sched_rewind_valid),
      .pop_ready (sched_retx_rewind_ready),
      .pop_data  (retx_sched_rewind),
      .count     (rewind_count)
  );

  // QP errors
  assign err_s4 = '{qpn: result_s4.qpn, gen: result_s4.gen, cause: result_s4.err_cause};

  rcz_fifo #(
      .WIDTH($bits(qp_err_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_err_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_valid_s4 && result_s4.err_valid),
      .push_ready(queue_push_ready[2]),
      .push_data (err_s4),
      .pop_valid (retx_qpc_err_valid),
      .pop_ready (qpc_retx_err_ready),
      .pop_data  (retx_qpc_err),
      .count     (err_count)
  );

  // Drain ops back to the front
  assign drain_s4 = '{qpn: result_s4.qpn, gen: result_s4.gen, psn: result_s4.drain_psn};

  rcz_fifo #(
      .WIDTH($bits(drain_op_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_drain_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_valid_s4 && result_s4.drain_valid),
      .push_ready(queue_push_ready[3]),
      .push_data (drain_s4),
      .pop_valid (drain_front_valid),
      .pop_ready (front_drain_ready),
      .pop_data  (drain_front_op),
      .count     (drain_count)
  );

  // Flushes waiting for the response input. A QP waits at most once, so the queue never fills.
  rcz_fifo #(
      .WIDTH(QPN_W),
      .DEPTH(NUM_QP)
  ) u_flush_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_valid_s4 && result_s4.flushq_valid),
      .push_ready(queue_push_ready[7]),
      .push_data (result_s4.qpn),
      .pop_valid (flush_front_valid),
      .pop_ready (front_flush_ready),
      .pop_data  (flush_front_qpn),
      .count     (flush_count)
  );

  // SQ drained and ring flushed events
  assign event_s4 = '{qpn: result_s4.qpn, gen: result_s4.gen};

  rcz_fifo #(
      .WIDTH($bits(qp_ref_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_drained_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_valid_s4 && result_s4.drained_valid),
      .push_ready(queue_push_ready[4]),
      .push_data (event_s4),
      .pop_valid (retx_qpc_drained_valid),
      .pop_ready (qpc_retx_drained_ready),
      .pop_data  (drained_pop),
      .count     (drained_count)
  );

  assign retx_qpc_drained_qpn = drained_pop.qpn;
  assign retx_qpc_drained_gen = drained_pop.gen;

  rcz_fifo #(
      .WIDTH($bits(qp_ref_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_flushed_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_valid_s4 && result_s4.flushed_valid),
      .push_ready(queue_push_ready[5]),
      .push_data (event_s4),
      .pop_valid (retx_sched_flushed_valid),
      .pop_ready (sched_retx_flushed_ready),
      .pop_data  (flushed_pop),
      .count     (flushed_count)
  );

  assign retx_sched_flushed_qpn = flushed_pop.qpn;
  assign retx_sched_flushed_gen = flushed_pop.gen;

  // Completions
  assign emit_compl_group_valid = result_valid_s4 && result_s4.group_valid;
  assign emit_compl_group = result_s4.group;

  // Timer table update: the deadline is the tick count plus the wait plus one
  assign timer_ticks_s4 = result_s4.timer_rnr ? rnr_timer_ticks(
      result_s4.timer_code
  ) : ack_timeout_ticks(
      result_s4.timer_code
  );
  assign emit_timer_write = result_valid_s4 && result_s4.timer_write;
  assign emit_timer_qpn = result_s4.qpn;
  assign emit_timer_entry = '{
          armed: result_s4.timer_armed,
          rnr: result_s4.timer_rnr,
          seq: result_s4.timer_seq,
          deadline: deadline_t'(timer_emit_tick + timer_ticks_s4 + 1'b1)
      };

  // Counter strobes
  always_comb begin
    retx_csr_count = '0;
    if (result_valid_s4) begin
      retx_csr_count[CNT_RETRANSMITS] = result_s4.count_retransmit;
      retx_csr_count[CNT_TIMEOUTS] = result_s4.count_timeout;
      retx_csr_count[CNT_RNR_NAKS_RCVD] = result_s4.count_rnr_nak;
      retx_csr_count[CNT_SEQ_NAKS_RCVD] = result_s4.count_seq_nak;
      retx_csr_count[CNT_STALE_EVENTS] = result_s4.count_stale;
    end
  end

  // Read the Read's local address from the tracker's own table
  assign emit_address_read = result_valid_s4 && result_s4.disp_valid && result_s4.disp_read;
  assign emit_address_ordinal = result_s4.disp_ordinal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_s5 <= 1'b0;
    end else begin
      disp_valid_s5 <= result_valid_s4 && result_s4.disp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid_s4 && result_s4.disp_valid) begin
      disp_s5 <= '{
          tag: result_s4.disp_tag,
          kind: result_s4.disp_kind,
          qpn: result_s4.qpn,
          gen: result_s4.disp_gen,
          addr: '0
      };
      disp_read_s5 <= result_s4.disp_read;
      disp_offset_s5 <= psn_diff(result_s4.disp_psn, result_s4.disp_first);
      disp_pmtu_s5 <= result_s4.pmtu;
    end
  end

  // Add the packet offset in bytes to the local address
  assign disp_bytes_s5 = addr_t'(disp_offset_s5) << pmtu_log2(disp_pmtu_s5);

  always_comb begin
    disp_push = disp_s5;
    if (disp_read_s5) begin
      disp_push.addr = address_emit_data + disp_bytes_s5;
    end
  end

  rcz_fifo #(
      .WIDTH($bits(disposition_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_disp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(disp_valid_s5),
      .push_ready(queue_push_ready[6]),
      .push_data (disp_push),
      .pop_valid (retx_rx_disp_valid),
      .pop_ready (rx_retx_disp_ready),
      .pop_data  (retx_rx_disp),
      .count     (disp_count)
  );

endmodule
