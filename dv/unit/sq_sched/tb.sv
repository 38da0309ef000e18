// Send scheduler unit testbench

module tb
  import rcz_pkg::*;
#(
    parameter int NUM_QP = 1024,
    parameter int WQE_INFLIGHT = 16
);

  localparam int MaxErrors = 20;
  // Started event after a WQE's first packet at the builder, with neither port waiting
  localparam int StartLagMax = 4;
  localparam longint PsnMask = (64'd1 << PSN_W) - 1;
  localparam int PoolSlots = POOL_SLOTS;

  // ---------------------------------------------------------------------------
  // Model types
  // ---------------------------------------------------------------------------

  // One posted WQE as the host wrote it
  typedef struct {
    int opcode;
    bit inline_flag;
    longint length;
    longint local_addr;
    longint remote_addr;
    int rkey;
    logic [511:0] inline_data;
    int packets;
    int first_psn;
    bit host_error;
    int expect_status;
  } wqe_t;

  // One WQE in the tracker model's ring
  typedef struct {
    int idx;
    int first_psn;
    int packets;
    int opcode;
    int slot;
    bit bound;
  } entry_t;

  // A request packet on the modelled link
  typedef struct {
    int qpn;
    int gen;
    int psn;
    int count;
    bit message_end;
    bit is_send;
    bit first_of_send;
    longint due;
  } packet_t;

  // An acknowledgement on its way back
  typedef struct {
    int qpn;
    int gen;
    int kind;
    int psn;
    int msn;
    int credits;
    longint due;
  } ack_t;

  // A WQE read the host model owes
  typedef struct {
    logic [63:0] addr;
    int beats;
    int sent;
    int tag;
    int error_from;
    longint error_line;
    longint due;
  } wqe_read_t;

  localparam int AckPlain = 0;
  localparam int AckSeqNak = 1;
  localparam int AckRnrNak = 2;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  global_cfg_t global_cfg;
  logic init_done;
  logic qpc_sched_cfg_valid;
  logic sched_qpc_cfg_ready;
  qp_cfg_t qpc_sched_cfg;
  logic csr_sched_db_valid;
  logic sched_csr_db_ready;
  doorbell_t csr_sched_db;
  logic sched_csr_db_refused;
  logic sched_csr_stale_event;
  logic sched_csr_event_valid;
  logic csr_sched_event_ready;
  async_event_t sched_csr_event;
  logic sched_qpc_err_valid;
  logic qpc_sched_err_ready;
  qp_err_t sched_qpc_err;
  logic sched_dma_wqe_req_valid;
  logic dma_sched_wqe_req_ready;
  dma_rd_req_t sched_dma_wqe_req;
  logic dma_sched_wqe_beat_valid;
  logic sched_dma_wqe_beat_ready;
  dma_rd_beat_t dma_sched_wqe_beat;
  logic sched_dma_pay_req_valid;
  logic dma_sched_pay_req_ready;
  dma_rd_req_t sched_dma_pay_req;
  logic sched_dma_retx_pay_req_valid;
  logic dma_sched_retx_pay_req_ready;
  dma_rd_req_t sched_dma_retx_pay_req;
  logic sched_build_new_valid;
  logic build_sched_new_ready;
  tx_req_desc_t sched_build_new_desc;
  logic sched_build_new_stale;
  logic sched_build_new_reset;
  logic sched_build_retx_valid;
  logic build_sched_retx_ready;
  tx_req_desc_t sched_build_retx_desc;
  logic sched_build_retx_stale;
  logic sched_build_retx_reset;
  logic sched_build_epoch_valid;
  epoch_update_t sched_build_epoch;
  logic sched_retx_start_valid;
  logic retx_sched_start_ready;
  wqe_start_t sched_retx_start;
  logic sched_retx_sqd_valid;
  qpn_t sched_retx_sqd_qpn;
  wqe_idx_t sched_retx_sqd_end;
  logic retx_sched_rewind_valid;
  logic sched_retx_rewind_ready;
  rewind_t retx_sched_rewind;
  logic retx_sched_progress_valid;
  logic sched_retx_progress_ready;
  progress_t retx_sched_progress;
  logic retx_sched_flushed_valid;
  logic sched_retx_flushed_ready;
  qpn_t retx_sched_flushed_qpn;
  gen_t retx_sched_flushed_gen;

  rcz_sq_sched #(
      .NUM_QP(NUM_QP),
      .WQE_INFLIGHT(WQE_INFLIGHT)
  ) dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .global_cfg                  (global_cfg),
      .init_done                   (init_done),
      .qpc_sched_cfg_valid         (qpc_sched_cfg_valid),
      .sched_qpc_cfg_ready         (sched_qpc_cfg_ready),
      .qpc_sched_cfg               (qpc_sched_cfg),
      .csr_sched_db_valid          (csr_sched_db_valid),
      .sched_csr_db_ready          (sched_csr_db_ready),
      .csr_sched_db                (csr_sched_db),
      .sched_csr_db_refused        (sched_csr_db_refused),
      .sched_csr_stale_event       (sched_csr_stale_event),
      .sched_csr_event_valid       (sched_csr_event_valid),
      .csr_sched_event_ready       (csr_sched_event_ready),
      .sched_csr_event             (sched_csr_event),
      .sched_qpc_err_valid         (sched_qpc_err_valid),
      .qpc_sched_err_ready         (qpc_sched_err_ready),
      .sched_qpc_err               (sched_qpc_err),
      .sched_dma_wqe_req_valid     (sched_dma_wqe_req_valid),
      .dma_sched_wqe_req_ready     (dma_sched_wqe_req_ready),
      .sched_dma_wqe_req           (sched_dma_wqe_req),
      .dma_sched_wqe_beat_valid    (dma_sched_wqe_beat_valid),
      .sched_dma_wqe_beat_ready    (sched_dma_wqe_beat_ready),
      .dma_sched_wqe_beat          (dma_sched_wqe_beat),
      .sched_dma_pay_req_valid     (sched_dma_pay_req_valid),
      .dma_sched_pay_req_ready     (dma_sched_pay_req_ready),
      .sched_dma_pay_req           (sched_dma_pay_req),
      .sched_dma_retx_pay_req_valid(sched_dma_retx_pay_req_valid),
      .dma_sched_retx_pay_req_ready(dma_sched_retx_pay_req_ready),
      .sched_dma_retx_pay_req      (sched_dma_retx_pay_req),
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

  // ---------------------------------------------------------------------------
  // Knobs of the running phase
  // ---------------------------------------------------------------------------

  string phase_name;
  int errors;
  longint cycle;
  bit model_on;
  int sink_ready_percent;
  bit sink_paced;
  int sink_pace_cycles;
  int pay_ready_percent;
  int start_ready_percent;
  logic start_ready_draw;
  bit start_hold_on;
  int start_hold_qpn;
  bit start_hold_give_back;
  logic start_hold_match;
  int wqe_req_ready_percent;
  int wqe_beat_gap_percent;
  int wqe_latency_min;
  int wqe_latency_max;
  int link_delay;
  int ack_delay;
  int drop_permille;
  int rnr_permille;
  int rnr_wait_cycles;
  int timeout_cycles;
  int host_error_permille;
  bit host_error_once;
  int host_error_slow;
  int credits_initial;
  int credit_period;
  int sqd_since[NUM_QP];
  bit sink_hold;
  bit ack_hold;
  int acks_allowed;
  int ack_hold_qpn;
  // QPs whose peers have stopped answering
  bit ack_stop[NUM_QP];
  bit ack_stop_any;
  bit rewind_hold;
  // Fail on a freed slot that the tracker model still holds bound
  bit check_bound_frees;

  // A QP moved to ERR or RST sends nothing current from quiet_from on
  bit quiet[NUM_QP];
  longint quiet_from[NUM_QP];

  // Per-QP model state
  bit qp_live[NUM_QP];
  int qp_state[NUM_QP];
  int qp_gen[NUM_QP];
  int qp_pmtu[NUM_QP];
  int qp_max_rd[NUM_QP];
  longint qp_sq_base[NUM_QP];
  int qp_log_size[NUM_QP];
  int qp_sq_psn[NUM_QP];
  int posted[NUM_QP];
  int doorbell_pi[NUM_QP];
  int next_first_psn[NUM_QP];

  // Host memory
  wqe_t wqes[longint];
  logic [511:0] host_mem[longint];
  bit host_error_lines[longint];
  bit host_error_fired[longint];
  int error_refetches;
  wqe_read_t wqe_reads[$];

  // Tracker model
  entry_t ring[NUM_QP][$];
  int next_start[NUM_QP];
  // Started end reported with the last change into SQD, until the QP's next change
  bit sqd_end_due[NUM_QP];
  int sqd_end[NUM_QP];
  int completed[NUM_QP];
  int una[NUM_QP];
  int hi_psn[NUM_QP];
  int lsn[NUM_QP];
  int reads_out[NUM_QP];
  bit rnr_wait[NUM_QP];
  longint rnr_until[NUM_QP];
  int rnr_psn[NUM_QP];
  longint last_progress[NUM_QP];
  bit flushing[NUM_QP];
  int bind_epoch[NUM_QP];
  bit reopening[NUM_QP];
  bit flushed_sent[NUM_QP];
  int flush_next[NUM_QP];
  int late_flush_starts;
  int comp_status[longint];
  bit progress_pending[NUM_QP];
  int progress_reads[NUM_QP];
  int progress_queue[$];
  rewind_t rewind_queue[$];
  progress_t stale_progress_queue[$];
  longint stale_strobes;
  int flushed_queue[$];
  int una_sent[NUM_QP];
  int oi_sent[NUM_QP];
  int told_end[NUM_QP];
  longint told_complete[longint];
  int lsn_sent[NUM_QP];
  int reads_done_sent[NUM_QP];
  int reads_started[NUM_QP];
  int give_back_requests;
  int give_backs_taken;
  // Releases of each QP so far, and the count when a QP's give-back lag is watched from
  int releases[NUM_QP];
  int lag_qpn;
  int lag_from;
  int lag_seen;
  // Flush entries of a watched QP that reach the tracker with its current generation
  int watch_flush_qpn;
  int watch_flushes;

  // Peer model
  packet_t link_queue[$];
  ack_t ack_queue[$];
  int epsn[NUM_QP];
  int peer_msn[NUM_QP];
  int peer_credits[NUM_QP];
  bit peer_silent[NUM_QP];

  // Wire checks
  int exp_psn[NUM_QP];
  bit exp_known[NUM_QP];
  int sink_epoch[NUM_QP];
  bit epoch_moved[NUM_QP];
  typedef struct {
    int psn;
    longint sent;
  } recent_t;
  recent_t recent_rewinds[NUM_QP][$];
  int wire_hi[NUM_QP];
  tx_req_desc_t new_descs[$];
  tx_req_desc_t retx_descs[$];
  bit new_marks[$];
  bit retx_marks[$];
  dma_rd_req_t new_pays[$];
  dma_rd_req_t retx_pays[$];
  int sink_gap;

  // Request order at the builder, for the round-robin checks
  bit order_on;
  int order_qpn[$];
  bit order_current[$];
  int order_retx_qpn[$];
  int run_qpn;
  int run_length;
  int run_count;
  int drr_left[NUM_QP][$];

  // Counts
  longint packets_sent;
  longint packets_stale;
  longint marked_new;
  longint marked_retx;
  longint starts_seen;
  longint rebinds_seen;
  longint stale_rebinds;
  longint stale_starts;
  longint flushes_seen;
  longint rewinds_sent;
  longint events_seen;
  longint refused_strobes;
  longint err_events_seen;
  longint qp_descs[NUM_QP];
  longint qp_current[NUM_QP];
  longint qp_wqe_reads[NUM_QP];
  int expected_events;
  qp_err_t err_reports[$];
  int live_qpns[$];
  longint address_checks;

  // Throughput window
  longint window_start;
  longint window_end;
  longint window_packets;
  longint latency_sum;
  longint latency_count;
  longint latency_max;
  longint ring_block_progress[NUM_QP];
  bit measure_latency;

  // Cycle of each WQE's first packet at the builder, against its started event
  bit measure_start_lag;
  longint first_packet_cycle[longint];
  longint start_lag_max;
  longint start_lag_count;

  // The tracker's start port, held while the chosen event waits at its head, as the tracker
  // holds it while its outputs are full
  assign start_hold_match = start_hold_on && sched_retx_start_valid &&
      int'(sched_retx_start.qpn) == start_hold_qpn &&
      sched_retx_start.give_back == start_hold_give_back;
  assign retx_sched_start_ready = start_ready_draw && !start_hold_match;

  // Test steps
  //
  // The steps are methods of one class because Verilator inlines a module task or function at
  // each of its calls, and the nested checking and phase tasks grew the coverage build into one
  // process of hundreds of thousands of lines. A method is compiled once.

  class tb_steps;

    // ---------------------------------------------------------------------------
    // Helpers
    // ---------------------------------------------------------------------------

    task automatic fail(input string message);
      errors++;
      $display("[%0d] %s: ERROR %s", cycle, phase_name, message);
      if (errors >= MaxErrors) begin
        $fatal(1, "FAIL sq_sched: stopped after %0d errors", errors);
        $finish;
      end
    endtask

    function automatic int pmask(input longint value);
      return int'(value & PsnMask);
    endfunction

    // a strictly before b in PSN order
    function automatic bit psn_before(input int a, input int b);
      return (((a - b) & PsnMask) >> (PSN_W - 1)) != 0;
    endfunction

    function automatic int pdiff(input int a, input int b);
      return pmask(longint'(a) - longint'(b));
    endfunction

    // WQEs and completions of one QP generation
    function automatic longint key(input int qpn, input int idx);
      return (longint'(qp_gen[qpn]) << 40) | (longint'(qpn) << 24) | longint'(idx & 24'hFFFFFF);
    endfunction

    function automatic int pmtu_bytes(input int qpn);
      return 1 << (qp_pmtu[qpn] + 7);
    endfunction

    // Packets of a message, computed without the RTL's shifts
    function automatic int packets_of(input longint length, input int pmtu);
      if (length == 0) return 1;
      return int'((length + pmtu - 1) / pmtu);
    endfunction

    function automatic int psn_count(input wqe_t w, input int offset);
      return (w.opcode == int'(WQE_OP_READ)) ? w.packets - offset : 1;
    endfunction

    // ---------------------------------------------------------------------------
    // Command port and doorbells
    // ---------------------------------------------------------------------------

    task automatic send_cfg(input int qpn, input cfg_kind_e kind, input qp_state_e state);
      qp_cfg_t cfg;
      cfg = '0;
      cfg.kind = kind;
      cfg.qpn = qpn_t'(qpn);
      cfg.gen = gen_t'(qp_gen[qpn]);
      cfg.state = state;
      cfg.attr.pmtu = pmtu_e'(qp_pmtu[qpn]);
      cfg.attr.max_rd_atomic = 5'(qp_max_rd[qpn]);
      cfg.attr.sq_psn = wire_psn_t'(qp_sq_psn[qpn]);
      cfg.queues.sq_base = addr_t'(qp_sq_base[qpn]);
      cfg.queues.sq_log_size = 4'(qp_log_size[qpn]);
      // Every started event from before the change into SQD has reached the tracker by now
      if (sqd_end_due[qpn] && (next_start[qpn] & 16'hFFFF) != sqd_end[qpn]) begin
        fail($sformatf("QP %0d reported started end %0d with SQD, started %0d", qpn,
                       sqd_end[qpn], next_start[qpn] & 16'hFFFF));
      end
      sqd_end_due[qpn] = 1'b0;
      @(posedge clk);
      qpc_sched_cfg_valid <= 1'b1;
      qpc_sched_cfg <= cfg;
      do @(posedge clk); while (!sched_qpc_cfg_ready);
      qpc_sched_cfg_valid <= 1'b0;
      if (kind == CFG_STATE && state == QPS_SQD) begin
        if (!sched_retx_sqd_valid || int'(sched_retx_sqd_qpn) != qpn) begin
          fail($sformatf("QP %0d change into SQD taken without its started end", qpn));
        end
        sqd_end_due[qpn] = 1'b1;
        sqd_end[qpn] = int'(sched_retx_sqd_end);
      end else if (sched_retx_sqd_valid) begin
        fail($sformatf("QP %0d started end reported with another change", qpn));
      end
      if (kind != CFG_ATTR) qp_state[qpn] = int'(state);
      // The epoch update reaches the sink a cycle after the command completes
      if (kind == CFG_STATE) begin
        quiet[qpn] = state == QPS_ERR || state == QPS_RST;
        quiet_from[qpn] = cycle + 2;
      end else if (kind == CFG_ROW_RESET) begin
        quiet[qpn] = 1'b0;
      end
      sqd_since[qpn] = int'(cycle);
      if (state == QPS_ERR && kind == CFG_STATE) begin
        flushing[qpn] = 1'b1;
      end
    endtask

    task automatic ring_doorbell(input int qpn, input int pi);
      @(posedge clk);
      csr_sched_db_valid <= 1'b1;
      csr_sched_db <= '{qpn: qpn_t'(qpn), producer_index: wqe_idx_t'(pi)};
      do @(posedge clk); while (!sched_csr_db_ready);
      csr_sched_db_valid <= 1'b0;
    endtask

    // Create a QP and bring it to RTS
    task automatic open_qp(input int qpn, input int pmtu, input int max_rd, input int log_size,
                           input bit hold_rtr = 1'b0);
      if (!qp_live[qpn]) live_qpns.push_back(qpn);
      // A QP created again ignores its old traffic until the row reset is applied
      reopening[qpn] = 1'b1;
      qp_gen[qpn] = (qp_gen[qpn] + 1) & 8'hFF;
      qp_pmtu[qpn] = pmtu;
      qp_max_rd[qpn] = max_rd;
      qp_log_size[qpn] = log_size;
      qp_sq_base[qpn] = (longint'(qpn) << 24) | (64'h1 << 40) |
          (longint'($urandom_range(0, 7)) << 7);
      qp_sq_psn[qpn] = $urandom_range(0, 1) ? pmask($urandom) :
          pmask(PsnMask - $urandom_range(0, 40));
      send_cfg(qpn, CFG_ROW_RESET, QPS_RST);
      // The epoch update follows the command by a cycle; until the sink has it, old descriptors
      // of the QP would look current
      repeat (2) @(posedge clk);
      reopening[qpn] = 1'b0;
      qp_live[qpn] = 1'b1;
      posted[qpn] = 0;
      doorbell_pi[qpn] = 0;
      next_first_psn[qpn] = qp_sq_psn[qpn];
      ring[qpn].delete();
      next_start[qpn] = 0;
      completed[qpn] = 0;
      una[qpn] = qp_sq_psn[qpn];
      hi_psn[qpn] = qp_sq_psn[qpn];
      lsn[qpn] = credits_initial;
      reads_out[qpn] = 0;
      rnr_wait[qpn] = 1'b0;
      last_progress[qpn] = cycle;
      bind_epoch[qpn] = 0;
      releases[qpn] = 0;
      flushing[qpn] = 1'b0;
      flushed_sent[qpn] = 1'b0;
      flush_next[qpn] = 0;
      progress_pending[qpn] = 1'b0;
      progress_reads[qpn] = 0;
      una_sent[qpn] = qp_sq_psn[qpn];
      oi_sent[qpn] = 0;
      told_end[qpn] = 0;
      lsn_sent[qpn] = 0;
      reads_done_sent[qpn] = 0;
      reads_started[qpn] = 0;
      epsn[qpn] = qp_sq_psn[qpn];
      peer_msn[qpn] = 0;
      peer_credits[qpn] = credits_initial;
      peer_silent[qpn] = 1'b0;
      exp_psn[qpn] = qp_sq_psn[qpn];
      exp_known[qpn] = 1'b1;
      epoch_moved[qpn] = 1'b0;
      recent_rewinds[qpn].delete();
      wire_hi[qpn] = qp_sq_psn[qpn];
      send_cfg(qpn, CFG_ATTR, QPS_RST);
      send_cfg(qpn, CFG_STATE, QPS_INIT);
      send_cfg(qpn, CFG_STATE, QPS_RTR);
      send_cfg(qpn, CFG_ATTR, QPS_RTR);
      if (!hold_rtr) send_cfg(qpn, CFG_STATE, QPS_RTS);
    endtask

    // Write one WQE into the host SQ
    task automatic post_wqe(input int qpn, input int opcode, input longint length, input bit inl,
                            input bit host_error);
      wqe_t w;
      longint addr;
      sq_wqe_ctrl_t ctrl;
      int idx;
      idx = posted[qpn];
      w.opcode = opcode;
      w.inline_flag = inl;
      w.length = length;
      w.local_addr = {$urandom, $urandom} & 64'h0000_7FFF_FFFF_FFFF;
      w.remote_addr = {$urandom, $urandom};
      w.rkey = $urandom;
      w.inline_data = {16{$urandom}};
      w.host_error = host_error;
      w.packets = packets_of(length, pmtu_bytes(qpn));
      w.expect_status = int'(WC_SUCCESS);
      if (opcode != int'(WQE_OP_WRITE) && opcode != int'(WQE_OP_SEND) &&
          opcode != int'(WQE_OP_READ)) begin
        w.expect_status = int'(WC_LOC_QP_OP_ERR);
      end else if (length > 64'h8000_0000 || w.packets > (1 << (PSN_W - 2)) ||
                   (inl && opcode != int'(WQE_OP_READ) && length > 64)) begin
        w.expect_status = int'(WC_LOC_LEN_ERR);
      end else if (opcode == int'(WQE_OP_READ) && qp_max_rd[qpn] == 0) begin
        w.expect_status = int'(WC_LOC_QP_OP_ERR);
      end
      if (host_error) w.expect_status = int'(WC_HOST_ERR);
      w.first_psn = next_first_psn[qpn];
      if (w.expect_status == int'(WC_SUCCESS)) begin
        next_first_psn[qpn] = pmask(next_first_psn[qpn] + w.packets);
      end
      wqes[key(qpn, idx)] = w;
      ctrl = '0;
      ctrl.opcode = 8'(opcode);
      ctrl.flags = {7'd0, inl};
      ctrl.length = len_t'(length);
      ctrl.local_addr = addr_t'(w.local_addr);
      ctrl.remote_addr = addr_t'(w.remote_addr);
      ctrl.rkey = w.rkey;
      addr = qp_sq_base[qpn] + longint'(idx % (1 << qp_log_size[qpn])) * 128;
      host_mem[addr>>6] = ctrl;
      host_mem[(addr>>6)+1] = w.inline_data;
      if (host_error_lines.exists(addr >> 6)) host_error_lines.delete(addr >> 6);
      if (host_error_fired.exists(addr >> 6)) host_error_fired.delete(addr >> 6);
      if (host_error) host_error_lines[addr>>6] = 1'b1;
      posted[qpn]++;
    endtask

    // Pick a WQE from the phase's mix
    task automatic post_random(input int qpn, input int mix);
      int pick;
      int opcode;
      longint length;
      bit inl;
      pick = $urandom_range(0, 99);
      opcode = (pick < 35) ? int'(WQE_OP_WRITE) : (pick < 70) ? int'(WQE_OP_SEND) : int'(WQE_OP_READ);
      if (mix == 1) opcode = int'(WQE_OP_WRITE);
      if (qp_max_rd[qpn] == 0 && opcode == int'(WQE_OP_READ)) opcode = int'(WQE_OP_SEND);
      pick = $urandom_range(0, 99);
      if (pick < 10) length = 0;
      else if (pick < 45) length = $urandom_range(1, 64);
      else if (pick < 60) length = pmtu_bytes(qpn) * $urandom_range(1, 3);
      else if (pick < 90) length = $urandom_range(65, 3 * pmtu_bytes(qpn) + 17);
      else length = $urandom_range(1, 40000);
      inl = (length <= 64) && ($urandom_range(0, 1) == 1) && opcode != int'(WQE_OP_READ);
      if (mix == 1) begin
        length = 64;
        inl = 1'b1;
      end
      post_wqe(qpn, opcode, length, inl, host_error_permille != 0 && $urandom_range(0, 999
               ) < host_error_permille);
    endtask

    // ---------------------------------------------------------------------------
    // Tracker model
    // ---------------------------------------------------------------------------

    // Remember the newest state and send it once the port is free
    task automatic queue_progress(input int qpn);
      if (!progress_pending[qpn]) begin
        progress_pending[qpn] = 1'b1;
        progress_queue.push_back(qpn);
      end
    endtask

    // Complete ring entries whose last PSN is acknowledged
    task automatic complete_acked(input int qpn);
      while (ring[qpn].size() != 0) begin
        entry_t head;
        int last_psn;
        head = ring[qpn][0];
        last_psn = pmask(head.first_psn + head.packets - 1);
        if (!psn_before(last_psn, una[qpn])) break;
        void'(ring[qpn].pop_front());
        if (comp_status.exists(key(qpn, head.idx))) begin
          fail($sformatf("QP %0d WQE %0d completed twice", qpn, head.idx));
        end
        comp_status[key(qpn, head.idx)] = int'(WC_SUCCESS);
        completed[qpn] = head.idx + 1;
        if (head.opcode == int'(WQE_OP_READ)) begin
          reads_out[qpn]--;
          progress_reads[qpn]++;
        end
      end
    endtask

    function automatic int find_entry(input int qpn, input int psn);
      for (int index = 0; index < ring[qpn].size(); index++) begin
        if (!psn_before(
                psn, ring[qpn][index].first_psn
            ) && psn_before(
                psn, pmask(ring[qpn][index].first_psn + ring[qpn][index].packets)
            )) begin
          return index;
        end
      end
      return -1;
    endfunction

    // Send a rewind to psn, and mark slots the scheduler gives back
    task automatic rewind_to(input int qpn, input int psn, input rewind_reason_e reason);
      int index;
      rewind_t rw;
      index = find_entry(qpn, psn);
      if (index < 0) return;
      rw = '0;
      if (reason == REWIND_TIMEOUT || reason == REWIND_RNR || !ring[qpn][index].bound) begin
        for (int later = index; later < ring[qpn].size(); later++) ring[qpn][later].bound = 1'b0;
        bind_epoch[qpn]  = (bind_epoch[qpn] + 1) % 16;
        releases[qpn]++;
        rw.release_slots = 1'b1;
      end
      rw.bind_epoch = epoch_t'(bind_epoch[qpn]);
      rw.qpn = qpn_t'(qpn);
      rw.gen = gen_t'(qp_gen[qpn]);
      rw.reason = reason;
      rw.wqe_idx = wqe_idx_t'(ring[qpn][index].idx);
      rw.slot = slot_t'(ring[qpn][index].slot);
      rw.psn = wire_psn_t'(psn);
      rw.packet_offset = 24'(pdiff(psn, ring[qpn][index].first_psn));
      rewind_queue.push_back(rw);
      rewinds_sent++;
      recent_rewinds[qpn].push_back('{psn: psn, sent: cycle});
      last_progress[qpn] = cycle;
    endtask

    // The PSN after the newest WQE the tracker has seen start
    function automatic int started_next(input int qpn);
      if (ring[qpn].size() == 0) return una[qpn];
      return pmask(ring[qpn][$].first_psn + ring[qpn][$].packets);
    endfunction

    // An ACK or NAK reaches the tracker. One past the PSNs of the started WQEs, which a slow start
    // port lets happen, only updates the LSN, as the tracker does.
    task automatic tracker_ack(input ack_t ack);
      int qpn;
      qpn = ack.qpn;
      if (!qp_live[qpn] || flushing[qpn] || ack.gen != qp_gen[qpn]) return;
      if (!psn_before(ack.psn, started_next(qpn))) begin
        lsn[qpn] = pmask(ack.msn + ack.credits);
        queue_progress(qpn);
        return;
      end
      lsn[qpn] = pmask(ack.msn + ack.credits);
      if (ack.kind == AckPlain) begin
        if (!psn_before(ack.psn, una[qpn]) && psn_before(ack.psn, hi_psn[qpn])) begin
          una[qpn] = pmask(ack.psn + 1);
          last_progress[qpn] = cycle;
        end
        complete_acked(qpn);
        queue_progress(qpn);
      end else if (!psn_before(
              ack.psn, una[qpn]
          ) && psn_before(
              ack.psn, hi_psn[qpn]
          ) && !rnr_wait[qpn]) begin
        if (ack.psn != una[qpn]) last_progress[qpn] = cycle;
        una[qpn] = ack.psn;
        complete_acked(qpn);
        if (ack.kind == AckRnrNak) begin
          rnr_wait[qpn]  = 1'b1;
          rnr_until[qpn] = cycle + rnr_wait_cycles;
          rnr_psn[qpn]   = ack.psn;
          for (int index = 0; index < ring[qpn].size(); index++) ring[qpn][index].bound = 1'b0;
          bind_epoch[qpn] = (bind_epoch[qpn] + 1) % 16;
          releases[qpn]++;
          queue_progress(qpn);
        end else begin
          queue_progress(qpn);
          rewind_to(qpn, ack.psn, REWIND_SEQ_NAK);
        end
      end
    endtask

    // Timers: the RNR wait and the ACK timeout
    task automatic tracker_timers();
      foreach (live_qpns[index]) begin
        int qpn;
        qpn = live_qpns[index];
        if (flushing[qpn] || reopening[qpn]) continue;
        if (credit_period != 0 && cycle % credit_period == 0) peer_credits[qpn]++;
        if (rnr_wait[qpn]) begin
          if (cycle >= rnr_until[qpn]) begin
            rnr_wait[qpn] = 1'b0;
            queue_progress(qpn);
            rewind_to(qpn, rnr_psn[qpn], REWIND_RNR);
          end
        end else if (timeout_cycles != 0 && una[qpn] != hi_psn[qpn] &&
                     cycle - last_progress[qpn] > timeout_cycles) begin
          rewind_to(qpn, una[qpn], REWIND_TIMEOUT);
        end
      end
    endtask

    // A give-back request of the current bind epoch unbinds every entry, and the release goes
    // back through the rewind queue ("WQE pool" in the architecture)
    task automatic tracker_give_back(input wqe_start_t event_in);
      int qpn;
      rewind_t rw;
      qpn = int'(event_in.qpn);
      give_back_requests++;
      // Count the releases of a watched QP since the request was sent
      if (qpn == lag_qpn) begin
        lag_seen++;
        $display("[%0d] %s: give-back request of QP %0d reaches the tracker %0d releases after it was sent",
                 cycle, phase_name, qpn, (lag_from < 0) ? 0 : releases[qpn] - lag_from);
        if (lag_from >= 0 && releases[qpn] - lag_from >= 8) begin
          fail($sformatf(
               "QP %0d give-back request reaches the tracker %0d releases after it was sent",
               qpn,
               releases[qpn] - lag_from
               ));
        end
      end
      if (event_in.count != 0 || event_in.flush || event_in.rebind) begin
        fail($sformatf("QP %0d give-back request with WQEs or another kind", qpn));
      end
      if (int'(event_in.gen) != qp_gen[qpn] || int'(event_in.bind_epoch) != bind_epoch[qpn] ||
          rnr_wait[qpn] || flushing[qpn] ||
          !(qp_state[qpn] == int'(QPS_RTS) || qp_state[qpn] == int'(QPS_SQD))) begin
        return;
      end
      for (int index = 0; index < ring[qpn].size(); index++) ring[qpn][index].bound = 1'b0;
      bind_epoch[qpn] = (bind_epoch[qpn] + 1) % 16;
      releases[qpn]++;
      rw = '0;
      rw.qpn = qpn_t'(qpn);
      rw.gen = gen_t'(qp_gen[qpn]);
      rw.release_slots = 1'b1;
      rw.give_back = 1'b1;
      rw.bind_epoch = epoch_t'(bind_epoch[qpn]);
      rewind_queue.push_back(rw);
      give_backs_taken++;
    endtask

    // Started, rebound and flushed WQEs reach the tracker
    task automatic tracker_start(input wqe_start_t event_in);
      int qpn;
      qpn = int'(event_in.qpn);
      if (qpn == watch_flush_qpn && event_in.flush && int'(event_in.gen) == qp_gen[qpn]) begin
        watch_flushes++;
      end
      if (reopening[qpn]) return;
      if (event_in.give_back) begin
        tracker_give_back(event_in);
        return;
      end
      for (int index = 0; index < int'(event_in.count); index++) begin
        wqe_start_entry_t e;
        wqe_t w;
        e = event_in.entries[index];
        if (event_in.flush) begin
          int status;
          flushes_seen++;
          if (!flushing[qpn]) fail($sformatf("QP %0d flush entry outside a flush", qpn));
          // No release follows the change into ERR, so the hand-over carries the last one
          if (int'(event_in.bind_epoch) != bind_epoch[qpn]) begin
            fail($sformatf(
                 "QP %0d flush of WQE %0d with bind epoch %0d, expected %0d",
                 qpn,
                 e.wqe_idx,
                 event_in.bind_epoch,
                 bind_epoch[qpn]
                 ));
          end
          if (int'(e.wqe_idx) != (flush_next[qpn] & 16'hFFFF)) begin
            fail($sformatf("QP %0d flush of WQE %0d, expected %0d", qpn, e.wqe_idx, flush_next[qpn]
                 ));
          end
          w = wqes[key(qpn, flush_next[qpn])];
          status = (w.expect_status != int'(WC_SUCCESS) && flush_next[qpn] == next_start[qpn]) ?
              w.expect_status : int'(WC_WR_FLUSH_ERR);
          if (int'(event_in.flush_status) != status) begin
            fail($sformatf(
                 "QP %0d WQE %0d flush status %0d, expected %0d",
                 qpn,
                 e.wqe_idx,
                 event_in.flush_status,
                 status
                 ));
          end
          if (comp_status.exists(key(qpn, flush_next[qpn]))) begin
            fail($sformatf("QP %0d WQE %0d flushed after completing", qpn, flush_next[qpn]));
          end
          comp_status[key(qpn, flush_next[qpn])] = int'(event_in.flush_status);
          flush_next[qpn]++;
          continue;
        end
        if (event_in.rebind) begin
          int found;
          rebinds_seen++;
          // A rebind sent before the scheduler took the last release is ignored
          if (int'(event_in.bind_epoch) != bind_epoch[qpn]) begin
            stale_rebinds++;
            continue;
          end
          found = 0;
          for (int pos = 0; pos < ring[qpn].size(); pos++) begin
            if ((ring[qpn][pos].idx & 16'hFFFF) == int'(e.wqe_idx)) begin
              ring[qpn][pos].slot = int'(e.slot);
              ring[qpn][pos].bound = 1'b1;
              found = 1;
            end
          end
          if (found == 0 && !psn_before(int'(e.wqe_idx), completed[qpn] & 16'hFFFF)) begin
            fail($sformatf("QP %0d rebind of WQE %0d not in the ring", qpn, e.wqe_idx));
          end
          continue;
        end
        starts_seen++;
        if (qp_state[qpn] == int'(QPS_SQD) && cycle > sqd_since[qpn]) begin
          fail($sformatf("QP %0d started WQE %0d in SQD", qpn, e.wqe_idx));
        end
        if (int'(e.wqe_idx) != (next_start[qpn] & 16'hFFFF)) begin
          fail($sformatf("QP %0d started WQE %0d, expected %0d", qpn, e.wqe_idx, next_start[qpn]));
          continue;
        end
        w = wqes[key(qpn, next_start[qpn])];
        if (w.expect_status != int'(WC_SUCCESS)) begin
          fail($sformatf("QP %0d started bad WQE %0d", qpn, next_start[qpn]));
        end
        if (int'(e.first_psn) != w.first_psn || int'(e.packets) != w.packets ||
            int'(e.opcode) != w.opcode || longint'(e.length) != w.length) begin
          fail($sformatf(
               "QP %0d WQE %0d start fields psn %0h/%0h packets %0d/%0d",
               qpn,
               next_start[qpn],
               e.first_psn,
               w.first_psn,
               e.packets,
               w.packets
               ));
        end
        // The tracker keeps a Read's local address from its start
        address_checks++;
        if (e.local_addr != addr_t'(w.local_addr)) begin
          fail($sformatf(
               "QP %0d WQE %0d started with local address %0h, expected %0h",
               qpn,
               next_start[qpn],
               e.local_addr,
               w.local_addr
               ));
        end
        // Limits as the tracker last reported them
        if (ring[qpn].size() >= WQE_INFLIGHT) begin
          fail($sformatf(
               "QP %0d started WQE %0d with %0d in flight", qpn, next_start[qpn], ring[qpn].size()
               ));
        end
        if (w.opcode == int'(WQE_OP_SEND) && psn_before(
                lsn_sent[qpn], pmask(next_start[qpn] + 1)
            ) && oi_sent[qpn] != next_start[qpn]) begin
          fail($sformatf(
               "QP %0d Send SSN %0d past LSN %0d while WQE %0d incomplete",
               qpn,
               next_start[qpn] + 1,
               lsn_sent[qpn],
               oi_sent[qpn]
               ));
        end
        if (w.opcode == int'(WQE_OP_READ)) begin
          if (reads_started[qpn] - reads_done_sent[qpn] >= qp_max_rd[qpn]) begin
            fail($sformatf(
                 "QP %0d Read started with %0d outstanding",
                 qpn,
                 reads_started[qpn] - reads_done_sent[qpn]
                 ));
          end
          reads_started[qpn]++;
          reads_out[qpn]++;
        end
        // A start that waited at the port past the ring's flush flushes at once, ahead of the
        // hand-over
        if (flushing[qpn] && flushed_sent[qpn]) begin
          if (comp_status.exists(key(qpn, next_start[qpn]))) begin
            fail($sformatf("QP %0d WQE %0d started after completing", qpn, next_start[qpn]));
          end
          comp_status[key(qpn, next_start[qpn])] = int'(WC_WR_FLUSH_ERR);
          late_flush_starts++;
          next_start[qpn]++;
          flush_next[qpn] = next_start[qpn];
          continue;
        end
        // A start that crossed a releasing rewind carries a slot given back since
        ring[qpn].push_back('{idx: next_start[qpn], first_psn: w.first_psn, packets: w.packets,
                            opcode: w.opcode, slot: int'(e.slot),
                            bound: int'(event_in.bind_epoch) == bind_epoch[qpn]});
        if (int'(event_in.bind_epoch) != bind_epoch[qpn]) stale_starts++;
        next_start[qpn]++;
      end
    endtask

    // Flush the ring in ERR, then report it flushed
    task automatic tracker_flush();
      foreach (live_qpns[index]) begin
        int qpn;
        qpn = live_qpns[index];
        if (!flushing[qpn] || flushed_sent[qpn] || reopening[qpn]) continue;
        while (ring[qpn].size() != 0) begin
          entry_t head;
          head = ring[qpn].pop_front();
          if (!comp_status.exists(key(qpn, head.idx))) begin
            comp_status[key(qpn, head.idx)] = int'(WC_WR_FLUSH_ERR);
          end
        end
        flush_next[qpn]   = next_start[qpn];
        flushed_sent[qpn] = 1'b1;
        flushed_queue.push_back(qpn);
      end
    endtask

    // ---------------------------------------------------------------------------
    // Peer model
    // ---------------------------------------------------------------------------

    task automatic peer_packet(input packet_t packet);
      int   qpn;
      ack_t ack;
      qpn = packet.qpn;
      if (packet.gen != qp_gen[qpn] || !qp_live[qpn]) return;
      ack.qpn = qpn;
      ack.gen = packet.gen;
      ack.due = cycle + ack_delay;
      if (packet.psn == epsn[qpn]) begin
        if (packet.first_of_send && rnr_permille != 0 && $urandom_range(
                0, 999
            ) < rnr_permille) begin
          if (!peer_silent[qpn]) begin
            ack.kind = AckRnrNak;
            ack.psn = packet.psn;
            ack.msn = peer_msn[qpn];
            ack.credits = peer_credits[qpn];
            ack_queue.push_back(ack);
            peer_silent[qpn] = 1'b1;
          end
          return;
        end
        epsn[qpn] = pmask(epsn[qpn] + packet.count);
        peer_silent[qpn] = 1'b0;
        if (packet.message_end) peer_msn[qpn] = pmask(peer_msn[qpn] + 1);
        if (packet.message_end && packet.is_send && peer_credits[qpn] > 0) peer_credits[qpn]--;
        ack.kind = AckPlain;
        ack.psn  = pmask(epsn[qpn] - 1);
      end else if (psn_before(packet.psn, epsn[qpn])) begin
        ack.kind = AckPlain;
        ack.psn  = pmask(epsn[qpn] - 1);
      end else begin
        if (peer_silent[qpn]) return;
        peer_silent[qpn] = 1'b1;
        ack.kind = AckSeqNak;
        ack.psn = epsn[qpn];
      end
      ack.msn = peer_msn[qpn];
      ack.credits = peer_credits[qpn];
      ack_queue.push_back(ack);
    endtask

    // ---------------------------------------------------------------------------
    // Builder sink: every descriptor against an independent segmentation
    // ---------------------------------------------------------------------------

    // The lowest PSN a rewind may restart from: a recent rewind's PSN, or the oldest
    // unacknowledged PSN
    function automatic int rewind_floor(input int qpn);
      int floor_psn;
      while (recent_rewinds[qpn].size() != 0 && cycle - recent_rewinds[qpn][0].sent > 4000) begin
        void'(recent_rewinds[qpn].pop_front());
      end
      floor_psn = una_sent[qpn];
      foreach (recent_rewinds[qpn][index]) begin
        if (psn_before(recent_rewinds[qpn][index].psn, floor_psn))
          floor_psn = recent_rewinds[qpn][index].psn;
      end
      return floor_psn;
    endfunction

    // Fail a host read of an SQ entry whose newest WQE completed, once the scheduler has known it
    // for ReadGrace cycles. A fetch issued before the progress arrived may still leave its queue.
    localparam int ReadGrace = 32;
    task automatic check_sq_read(input logic [63:0] addr, input int length);
      int qpn;
      int size;
      qpn = int'(addr[24+:QPN_W]);
      if (qpn >= NUM_QP || !qp_live[qpn] || reopening[qpn]) return;
      size = 1 << qp_log_size[qpn];
      for (int line = 0; line < length / 128; line++) begin
        int position;
        int idx;
        position = int'(((longint'(addr) + longint'(line) * 128 - qp_sq_base[qpn]) >> 7) % size);
        if (posted[qpn] <= position) continue;
        idx = position + ((posted[qpn] - 1 - position) / size) * size;
        if (told_complete.exists(
                key(qpn, idx)
            ) && cycle - told_complete[key(
                qpn, idx
            )] > ReadGrace) begin
          fail($sformatf(
               "QP %0d SQ entry of WQE %0d read %0d cycles after its completion",
               qpn,
               idx,
               cycle - told_complete[key(
                   qpn, idx
               )]
               ));
        end
      end
    endtask

    // Find the WQE and packet offset holding psn, searching from the oldest incomplete WQE
    task automatic locate(input int qpn, input int psn, output int idx, output int offset,
                          output bit found);
      found = 1'b0;
      idx = 0;
      offset = 0;
      for (
          int candidate = completed[qpn] > 64 ? completed[qpn] - 64 : 0;
          candidate < posted[qpn];
          candidate++
      ) begin
        wqe_t w;
        w = wqes[key(qpn, candidate)];
        if (w.expect_status != int'(WC_SUCCESS) || psn_before(psn, w.first_psn)) break;
        if (psn_before(psn, pmask(w.first_psn + w.packets))) begin
          idx = candidate;
          offset = pdiff(psn, w.first_psn);
          found = 1'b1;
          return;
        end
      end
    endtask

    task automatic check_descriptor(input tx_req_desc_t desc, input bit retx, input bit marked);
      int qpn;
      int psn;
      int idx;
      int offset;
      bit found;
      wqe_t w;
      int pmtu;
      int count;
      logic [7:0] opcode;
      longint byte_offset;
      longint payload;
      bit first;
      bit last;
      qpn = int'(desc.qpn);
      psn = int'(desc.psn);
      qp_descs[qpn]++;
      // A marked descriptor saw its epoch move in the scheduler's queue, whatever it carries now
      if (marked || int'(desc.epoch) != sink_epoch[qpn] || reopening[qpn]) begin
        packets_stale++;
        if (marked && retx) marked_retx++;
        if (marked && !retx) marked_new++;
        return;
      end
      if (quiet[qpn] && cycle >= quiet_from[qpn]) begin
        fail($sformatf(
             "QP %0d PSN %0h sent with the current epoch in state %0d", qpn, psn, qp_state[qpn]));
      end
      packets_sent++;
      qp_current[qpn]++;
      if (int'(desc.gen) != qp_gen[qpn]) begin
        fail(
            $sformatf(
            "QP %0d PSN %0h sent with generation %0d, expected %0d", qpn, psn, desc.gen, qp_gen[qpn]
            ));
      end
      if (cycle >= window_start && cycle < window_end) window_packets++;
      if (measure_latency && ring_block_progress[qpn] >= 0) begin
        longint latency;
        latency = cycle - ring_block_progress[qpn];
        latency_sum += latency;
        latency_count++;
        if (latency > latency_max) latency_max = latency;
        if (latency > 11)
          $display("[%0d] slow: progress at %0d, PSN %0h", cycle, ring_block_progress[qpn], psn);
        ring_block_progress[qpn] = -1;
      end
      locate(qpn, psn, idx, offset, found);
      if (!found) begin
        fail($sformatf("QP %0d descriptor PSN %0h belongs to no posted WQE", qpn, psn));
        return;
      end
      w = wqes[key(qpn, idx)];
      pmtu = pmtu_bytes(qpn);
      count = psn_count(w, offset);

      // PSN order on the wire
      if (psn != exp_psn[qpn]) begin
        bit ok;
        ok = 1'b0;
        if (epoch_moved[qpn] && !psn_before(
                exp_psn[qpn], psn
            ) && !psn_before(
                psn, rewind_floor(qpn)
            )) begin
          ok = 1'b1;
        end
        if (psn_before(exp_psn[qpn], psn) && !psn_before(una_sent[qpn], psn)) ok = 1'b1;
        if (!ok) begin
          fail($sformatf(
               "QP %0d PSN %0h, expected %0h (una %0h)", qpn, psn, exp_psn[qpn], una_sent[qpn]));
        end
      end
      epoch_moved[qpn] = 1'b0;
      exp_psn[qpn] = pmask(psn + count);
      if (psn_before(psn, wire_hi[qpn]) && !retx) begin
        fail($sformatf("QP %0d re-sent PSN %0h on the new-request port", qpn, psn));
      end
      if (psn_before(wire_hi[qpn], pmask(psn + count))) wire_hi[qpn] = pmask(psn + count);

      // Window as the tracker last reported it
      if (!psn_before(psn, una_sent[qpn]) && pdiff(psn, una_sent[qpn]) >= WINDOW_PKTS) begin
        fail($sformatf("QP %0d PSN %0h beyond the window from %0h", qpn, psn, una_sent[qpn]));
      end

      // Fields from the segmentation of the WQE
      byte_offset = longint'(offset) * pmtu;
      first = offset == 0;
      last = (w.opcode == int'(WQE_OP_READ)) || (offset == w.packets - 1);
      if (w.opcode == int'(WQE_OP_READ)) opcode = OP_READ_REQUEST;
      else if (w.opcode == int'(WQE_OP_SEND))
        opcode = (first && last) ? OP_SEND_ONLY : first ? OP_SEND_FIRST : last ? OP_SEND_LAST :
            OP_SEND_MIDDLE;
      else
        opcode = (first && last) ? OP_WRITE_ONLY : first ? OP_WRITE_FIRST : last ? OP_WRITE_LAST :
            OP_WRITE_MIDDLE;
      payload = (w.opcode == int'(WQE_OP_READ)) ? 0 : last ? w.length - byte_offset : pmtu;
      if (desc.opcode != opcode) begin
        fail($sformatf("QP %0d PSN %0h opcode %0h, expected %0h", qpn, psn, desc.opcode, opcode));
      end
      if (desc.ack_req != (last || w.opcode == int'(WQE_OP_READ) || (psn % 16) == 15)) begin
        fail($sformatf("QP %0d PSN %0h AckReq %0d", qpn, psn, desc.ack_req));
      end
      if (longint'(desc.payload_length) != payload) begin
        fail($sformatf(
             "QP %0d PSN %0h payload %0d, expected %0d", qpn, psn, desc.payload_length, payload));
      end
      if (w.opcode == int'(WQE_OP_READ)) begin
        if (desc.reth_va != addr_t'(w.remote_addr + byte_offset) || desc.reth_rkey != w.rkey ||
            longint'(desc.reth_length) != w.length - byte_offset) begin
          fail($sformatf(
               "QP %0d PSN %0h Read RETH %0h/%0d", qpn, psn, desc.reth_va, desc.reth_length));
        end
      end else if (w.opcode == int'(WQE_OP_WRITE) && first) begin
        if (desc.reth_va != addr_t'(w.remote_addr) || desc.reth_rkey != w.rkey ||
            longint'(desc.reth_length) != w.length) begin
          fail($sformatf("QP %0d PSN %0h Write RETH", qpn, psn));
        end
      end else if (desc.reth_va != '0 || desc.reth_length != '0) begin
        fail($sformatf("QP %0d PSN %0h RETH on a packet without one", qpn, psn));
      end
      if (w.inline_flag && w.opcode != int'(WQE_OP_READ)) begin
        if (!desc.payload_inline || desc.inline_data != w.inline_data) begin
          fail($sformatf("QP %0d PSN %0h inline data", qpn, psn));
        end
      end else if (desc.payload_inline) begin
        fail($sformatf("QP %0d PSN %0h marked inline", qpn, psn));
      end else if (payload != 0 && desc.payload_offset != 6'(w.local_addr + byte_offset)) begin
        fail($sformatf("QP %0d PSN %0h payload offset", qpn, psn));
      end

      // Hand the packet to the link, which may lose it
      if (psn_before(hi_psn[qpn], pmask(psn + count))) hi_psn[qpn] = pmask(psn + count);
      if (drop_permille != 0 && $urandom_range(0, 999) < drop_permille) return;
      link_queue.push_back('{qpn: qpn, gen: qp_gen[qpn], psn: psn, count: count,
                           message_end: last, is_send: w.opcode == int'(WQE_OP_SEND),
                           first_of_send: w.opcode == int'(WQE_OP_SEND) && first,
                           due: cycle + link_delay});
    endtask

    // Note a new request in the order stream and follow the current run of one QP
    task automatic record_request(input int qpn, input int epoch, input bit marked);
      order_qpn.push_back(qpn);
      order_current.push_back(epoch == sink_epoch[qpn] && !reopening[qpn] && !marked);
      if (qpn == run_qpn) begin
        run_length++;
      end else begin
        run_qpn = qpn;
        run_length = 1;
        run_count++;
      end
    endtask

    // Pair each descriptor with its payload read on the same client
    task automatic pair_payloads(ref tx_req_desc_t descs[$], ref bit marks[$],
                                 ref dma_rd_req_t pays[$], input string port);
      while (descs.size() != 0) begin
        tx_req_desc_t desc;
        desc = descs[0];
        if (desc.payload_inline || desc.payload_length == '0) begin
          void'(descs.pop_front());
          void'(marks.pop_front());
          continue;
        end
        if (pays.size() == 0) break;
        if (pays[0].length != desc.payload_length || pays[0].addr[5:0] != desc.payload_offset) begin
          fail($sformatf(
               "%s payload read %0h/%0d for PSN %0h of QP %0d",
               port,
               pays[0].addr,
               pays[0].length,
               desc.psn,
               desc.qpn
               ));
        end else if (int'(desc.epoch) == sink_epoch[int'(desc.qpn)] && !marks[0]) begin
          int idx;
          int offset;
          bit found;
          locate(int'(desc.qpn), int'(desc.psn), idx, offset, found);
          if (found && pays[0].addr != addr_t'(wqes[key(
                  int'(desc.qpn), idx
              )].local_addr + longint'(offset) * pmtu_bytes(
                  int'(desc.qpn)
              ))) begin
            fail($sformatf("%s payload address %0h for PSN %0h", port, pays[0].addr, desc.psn));
          end
        end
        void'(descs.pop_front());
        void'(marks.pop_front());
        void'(pays.pop_front());
      end
    endtask

    // ---------------------------------------------------------------------------
    // Phase control
    // ---------------------------------------------------------------------------

    // A doorbell may wait at the port from the first cycle after reset
    task automatic reset_all(input bit early_access = 1'b0);
      model_on = 1'b0;
      rst_n <= 1'b0;
      qpc_sched_cfg_valid <= 1'b0;
      csr_sched_db_valid <= 1'b0;
      qpc_sched_cfg <= '0;
      csr_sched_db <= '0;
      repeat (3) @(posedge clk);
      for (int qpn = 0; qpn < NUM_QP; qpn++) begin
        qp_live[qpn]   = 1'b0;
        reopening[qpn] = 1'b0;
        qp_state[qpn]  = int'(QPS_RST);
        ring[qpn].delete();
        sink_epoch[qpn] = 0;
        progress_pending[qpn] = 1'b0;
        flushing[qpn] = 1'b0;
        ring_block_progress[qpn] = -1;
        quiet[qpn] = 1'b0;
        sqd_end_due[qpn] = 1'b0;
      end
      wqes.delete();
      host_mem.delete();
      host_error_lines.delete();
      host_error_fired.delete();
      wqe_reads.delete();
      comp_status.delete();
      progress_queue.delete();
      rewind_queue.delete();
      stale_progress_queue.delete();
      flushed_queue.delete();
      link_queue.delete();
      ack_queue.delete();
      new_descs.delete();
      retx_descs.delete();
      new_marks.delete();
      retx_marks.delete();
      new_pays.delete();
      retx_pays.delete();
      err_reports.delete();
      live_qpns.delete();
      sink_gap = 0;
      order_on = 1'b0;
      order_qpn.delete();
      order_current.delete();
      order_retx_qpn.delete();
      run_qpn = -1;
      run_length = 0;
      run_count = 0;
      rst_n <= 1'b1;
      if (early_access) begin
        csr_sched_db_valid <= 1'b1;
        csr_sched_db <= '{qpn: qpn_t'(0), producer_index: wqe_idx_t'(7)};
      end
      @(posedge clk);
      while (!init_done) begin
        if (sched_csr_db_ready || sched_qpc_cfg_ready || sched_retx_progress_ready ||
            sched_retx_rewind_ready) begin
          fail("a port accepted a transfer during the init sweep");
        end
        @(posedge clk);
      end
      model_on = 1'b1;
      if (early_access) begin
        while (!sched_csr_db_ready) @(posedge clk);
        csr_sched_db_valid <= 1'b0;
      end
    endtask

    // Default knobs: moderate backpressure, no faults
    task automatic default_knobs();
      sink_ready_percent = 70;
      sink_paced = 1'b0;
      sink_pace_cycles = 4;
      pay_ready_percent = 80;
      start_ready_percent = 80;
      start_hold_on = 1'b0;
      wqe_req_ready_percent = 80;
      wqe_beat_gap_percent = 20;
      wqe_latency_min = 5;
      wqe_latency_max = 60;
      link_delay = 10;
      ack_delay = 10;
      drop_permille = 0;
      rnr_permille = 0;
      rnr_wait_cycles = 300;
      timeout_cycles = 0;
      host_error_permille = 0;
      host_error_once = 1'b0;
      host_error_slow = 0;
      credits_initial = 1 << 20;
      credit_period = 0;
      global_cfg = '0;
      global_cfg.drr_quantum = 16'd4096;
      window_start = 0;
      window_end = 0;
      window_packets = 0;
      sink_hold = 1'b0;
      ack_hold = 1'b0;
      acks_allowed = 0;
      ack_hold_qpn = -1;
      ack_stop_any = 1'b0;
      for (int qpn = 0; qpn < NUM_QP; qpn++) ack_stop[qpn] = 1'b0;
      lag_qpn = -1;
      lag_from = -1;
      lag_seen = 0;
      watch_flush_qpn = -1;
      watch_flushes = 0;
      rewind_hold = 1'b0;
      check_bound_frees = 1'b0;
    endtask

    function automatic bit all_done();
      for (int qpn = 0; qpn < NUM_QP; qpn++) begin
        if (!qp_live[qpn]) continue;
        if (flushing[qpn]) begin
          if (!flushed_sent[qpn] || flush_next[qpn] != posted[qpn]) return 1'b0;
        end else if (completed[qpn] != posted[qpn]) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Run until every posted WQE completed or was flushed
    task automatic drain(input longint limit);
      longint start;
      start = cycle;
      while (!all_done() && cycle - start < limit) begin
        // Act as the command engine: a QP error moves the QP to ERR
        if (err_reports.size() != 0) begin
          qp_err_t report_in;
          report_in = err_reports.pop_front();
          check_error_report(report_in);
          if (qp_live[int'(report_in.qpn)] && qp_state[int'(report_in.qpn)] != int'(QPS_ERR)) begin
            send_cfg(int'(report_in.qpn), CFG_STATE, QPS_ERR);
          end
        end else begin
          @(posedge clk);
        end
      end
      if (!all_done()) begin
        for (int qpn = 0; qpn < NUM_QP; qpn++) begin
          if (qp_live[qpn] && completed[qpn] != posted[qpn] && !flushing[qpn]) begin
            fail($sformatf(
                 "QP %0d hangs: posted %0d started %0d completed %0d una %0h hi %0h",
                 qpn,
                 posted[qpn],
                 next_start[qpn],
                 completed[qpn],
                 una[qpn],
                 hi_psn[qpn]
                 ));
            $display(
                "  loader %0d/%0d segmenter %0d/%0d ending %0d visits %0d/%0d rewinds %0d list %0d",
                dut.loader_valid, dut.loader_qpn, dut.emit_active, dut.emit_qpn,
                dut.u_emit.ending_q, dut.visit_pop_valid, dut.visit_pop_qpn, dut.rewind_pop_valid,
                dut.active_count);
            // Later phases would only wait out their own limits behind a hang
            $fatal(1, "FAIL sq_sched: stopped at a hang after %0d errors", errors);
          end
        end
      end
    endtask

    // Every slot is back in the free list once traffic stops
    task automatic check_pool_empty();
      int free_slots;
      repeat (300) @(posedge clk);
      free_slots = int'(dut.u_pool.free_count) + int'(dut.u_pool.ring_count_q);
      if (free_slots != PoolSlots) begin
        fail($sformatf("pool holds %0d slots after traffic", PoolSlots - free_slots));
      end
    endtask

    task automatic report(input string name);
      $display(
          "[%0d] %s: %0d packets, %0d stale, %0d starts (%0d stale), %0d rebinds (%0d stale), %0d flushed, %0d rewinds, %0d address checks",
          cycle, name, packets_sent, packets_stale, starts_seen, stale_starts, rebinds_seen,
          stale_rebinds, flushes_seen, rewinds_sent, address_checks);
    endtask

    // Post n WQEs per QP in doorbell batches of up to batch
    task automatic post_and_ring(input int qpns[$], input int count, input int batch,
                                 input int mix);
      int left[$];
      longint start;
      start = cycle;
      foreach (qpns[index]) left.push_back(count);
      while (cycle - start < 400000) begin
        bit any;
        any = 1'b0;
        foreach (qpns[index]) begin
          int qpn;
          int now;
          qpn = qpns[index];
          if (left[index] == 0) continue;
          any = 1'b1;
          // Keep the SQ within its size
          if (posted[qpn] - completed[qpn] + batch > (1 << qp_log_size[qpn])) continue;
          now = (left[index] < batch) ? left[index] : $urandom_range(1, batch);
          for (int k = 0; k < now; k++) post_random(qpn, mix);
          left[index] -= now;
          doorbell_pi[qpn] = posted[qpn];
          ring_doorbell(qpn, posted[qpn] & 16'hFFFF);
        end
        if (!any) break;
        @(posedge clk);
      end
    endtask

    // ---------------------------------------------------------------------------
    // Phases
    // ---------------------------------------------------------------------------

    // The QP error names the cause of the first bad WQE
    task automatic check_error_report(input qp_err_t report_in);
      int   qpn;
      int   idx;
      wqe_t w;
      qpn = int'(report_in.qpn);
      if (int'(report_in.gen) != qp_gen[qpn]) fail($sformatf("QP %0d error with old gen", qpn));
      // The report may pass the started events, so look from the oldest WQE not started
      idx = next_start[qpn];
      while (idx < posted[qpn] && wqes[key(qpn, idx)].expect_status == int'(WC_SUCCESS)) idx++;
      if (idx == posted[qpn]) begin
        fail($sformatf("QP %0d error report with no bad WQE", qpn));
        return;
      end
      w = wqes[key(qpn, idx)];
      if ((w.expect_status == int'(WC_HOST_ERR)) != (report_in.cause == ERR_CAUSE_HOST_READ)) begin
        fail($sformatf(
             "QP %0d error cause %0d for status %0d", qpn, report_in.cause, w.expect_status));
      end
    endtask

    // QPNs spread over the table
    function automatic void pick_qpns(input int qps, ref int qpns[$]);
      int stride;
      qpns.delete();
      if (qps > NUM_QP - 2) qps = NUM_QP - 2;
      stride = (NUM_QP - 2) / qps;
      for (int index = 0; index < qps; index++) qpns.push_back(2 + index * stride);
    endfunction

    task automatic open_all(input int qpns[$], input int log_size);
      foreach (qpns[index]) begin
        open_qp(qpns[index], $urandom_range(1, 5), $urandom_range(1, 16), log_size);
      end
    endtask

    task automatic finish_phase(input string name);
      check_pool_empty();
      report(name);
    endtask

    task automatic phase_basic(input int qps, input int count, input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      reset_all();
      pick_qpns(qps, qpns);
      open_all(qpns, 10);
      post_and_ring(qpns, count, 12, 0);
      drain(400000);
      finish_phase(name);
    endtask

    // Many QPs, small rings that wrap, small quanta, heavy backpressure
    task automatic phase_many(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      sink_ready_percent = 40;
      pay_ready_percent = 50;
      start_ready_percent = 50;
      wqe_latency_max = 300;
      global_cfg.drr_quantum = 16'($urandom_range(64, 3000));
      reset_all();
      pick_qpns(48, qpns);
      open_all(qpns, 5);
      post_and_ring(qpns, 70, 10, 0);
      drain(800000);
      finish_phase(name);
    endtask

    // Window, ring, Read and LSN limits under slow acknowledgements
    task automatic phase_limits(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      ack_delay = 250;
      sink_ready_percent = 90;
      reset_all();
      pick_qpns(4, qpns);
      // Long Writes at PMTU 256 fill the window
      open_qp(qpns[0], 1, 4, 10);
      for (int k = 0; k < 6; k++) post_wqe(qpns[0], int'(WQE_OP_WRITE), 256 * 100 + k, 1'b0, 1'b0);
      ring_doorbell(qpns[0], posted[qpns[0]]);
      // Empty Sends fill the ring
      open_qp(qpns[1], 3, 4, 10);
      for (int k = 0; k < 60; k++) post_wqe(qpns[1], int'(WQE_OP_SEND), 0, 1'b0, 1'b0);
      ring_doorbell(qpns[1], posted[qpns[1]]);
      // Reads with one outstanding at a time
      open_qp(qpns[2], 2, 1, 10);
      for (int k = 0; k < 20; k++)
        post_wqe(qpns[2], int'(WQE_OP_READ), $urandom_range(0, 3000), 1'b0, 1'b0);
      ring_doorbell(qpns[2], posted[qpns[2]]);
      // Sends without credits go one at a time as credit probes, Writes are not held
      credits_initial = 0;
      open_qp(qpns[3], 3, 2, 10);
      for (int k = 0; k < 30; k++) begin
        post_wqe(qpns[3], (k % 3 == 2) ? int'(WQE_OP_WRITE) : int'(WQE_OP_SEND), $urandom_range(
                 0, 2000), 1'b0, 1'b0);
      end
      ring_doorbell(qpns[3], posted[qpns[3]]);
      drain(400000);
      finish_phase(name);
    endtask

    // Credits that arrive over time release Sends held at LSN
    task automatic phase_credits(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      credits_initial = 1;
      credit_period = 150;
      ack_delay = 40;
      reset_all();
      pick_qpns(6, qpns);
      open_all(qpns, 8);
      post_and_ring(qpns, 50, 16, 0);
      drain(800000);
      finish_phase(name);
    endtask

    // A Send held at LSN gives back the slots behind it, among them a WQE whose read failed once.
    // Read again, that WQE arrives whole, yet it must still complete with HOST_ERR.
    task automatic phase_fetch_error_once(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      credits_initial = 1;
      credit_period = 400;
      ack_delay = 40;
      host_error_once = 1'b1;
      reset_all();
      error_refetches = 0;
      pick_qpns(4, qpns);
      open_all(qpns, 8);
      foreach (qpns[index]) begin
        int victim;
        victim = $urandom_range(2, 5);
        for (int k = 0; k < 10; k++) begin
          post_wqe(qpns[index], int'(WQE_OP_SEND), $urandom_range(1, 2 * pmtu_bytes(qpns[index])),
                   1'b0, k == victim);
        end
        ring_doorbell(qpns[index], posted[qpns[index]]);
      end
      drain(400000);
      $display("[%0d] %s: %0d reads of a failed WQE line answered without error", cycle, name,
               error_refetches);
      if (error_refetches == 0) fail("no WQE read in error was fetched again");
      finish_phase(name);
    endtask

    // A timeout gives back the slot of a WQE whose read fails while that read is still on its way,
    // and the second read of the WQE succeeds and lands first. The WQE must still end in HOST_ERR.
    task automatic phase_fetch_error_giveback(input string name);
      int qpns[$];
      int qpn;
      longint start;
      longint rewinds_before;
      phase_name = name;
      default_knobs();
      host_error_once = 1'b1;
      host_error_slow = 3000;
      timeout_cycles  = 300;
      drop_permille   = 1000;
      reset_all();
      error_refetches = 0;
      pick_qpns(1, qpns);
      qpn = qpns[0];
      open_qp(qpn, 1, 4, 8);
      post_wqe(qpn, int'(WQE_OP_WRITE), 600, 1'b0, 1'b0);
      ring_doorbell(qpn, posted[qpn]);
      start = cycle;
      while (next_start[qpn] == 0 && cycle - start < 10000) @(posedge clk);
      if (next_start[qpn] == 0) fail("the first WQE never started");
      post_wqe(qpn, int'(WQE_OP_WRITE), 300, 1'b0, 1'b1);
      post_wqe(qpn, int'(WQE_OP_WRITE), 300, 1'b0, 1'b0);
      ring_doorbell(qpn, posted[qpn]);
      rewinds_before = rewinds_sent;
      start = cycle;
      while (rewinds_sent == rewinds_before && cycle - start < 10000) @(posedge clk);
      $display("[%0d] %s: timeout rewind with the failing read on its way", cycle, name);
      if (rewinds_sent == rewinds_before) fail("no timeout rewind");
      drop_permille = 0;
      drain(400000);
      $display("[%0d] %s: %0d reads of the failed WQE line answered without error", cycle, name,
               error_refetches);
      finish_phase(name);
    endtask

    // Lost packets, sequence NAKs, timeouts and RNR waits
    task automatic phase_faults(input string name, input int drops, input int rnr, input int qps);
      int qpns[$];
      phase_name = name;
      default_knobs();
      drop_permille = drops;
      rnr_permille = rnr;
      rnr_wait_cycles = $urandom_range(100, 600);
      timeout_cycles = 600;
      link_delay = $urandom_range(2, 30);
      ack_delay = $urandom_range(2, 30);
      wqe_latency_max = 200;
      reset_all();
      pick_qpns(qps, qpns);
      open_all(qpns, 9);
      post_and_ring(qpns, 60, 12, 0);
      drain(400000);
      finish_phase(name);
    endtask

    // Timeouts while the tracker takes starts slowly: starts and rebinds sent before the scheduler
    // took a release reach the tracker after it, carry the old bind epoch and must bind nothing
    task automatic phase_stale_binds(input string name);
      int qpns[$];
      longint stale_before;
      phase_name = name;
      default_knobs();
      drop_permille = 60;
      timeout_cycles = 120;
      start_ready_percent = 8;
      link_delay = 5;
      ack_delay = 5;
      wqe_latency_max = 30;
      reset_all();
      stale_before = stale_rebinds + stale_starts;
      pick_qpns(6, qpns);
      open_all(qpns, 9);
      post_and_ring(qpns, 100, 12, 0);
      drain(400000);
      $display("[%0d] %s: %0d starts and rebinds of an old bind epoch", cycle, name,
               stale_rebinds + stale_starts - stale_before);
      if (stale_rebinds + stale_starts == stale_before) begin
        fail("no start or rebind of an old bind epoch reached the tracker");
      end
      finish_phase(name);
    endtask

    // SQD stops new WQEs, RTS resumes them
    task automatic phase_sqd(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      drop_permille  = 10;
      timeout_cycles = 800;
      reset_all();
      pick_qpns(6, qpns);
      open_all(qpns, 10);
      fork
        post_and_ring(qpns, 80, 16, 0);
      join_none
      repeat ($urandom_range(200, 600)) @(posedge clk);
      foreach (qpns[index]) if (index % 2 == 0) send_cfg(qpns[index], CFG_STATE, QPS_SQD);
      repeat (2000) @(posedge clk);
      foreach (qpns[index]) begin
        if (index % 2 == 0) begin
          if (completed[qpns[index]] != next_start[qpns[index]]) begin
            fail($sformatf("QP %0d has started WQEs left in SQD", qpns[index]));
          end
          send_cfg(qpns[index], CFG_STATE, QPS_RTS);
        end
      end
      wait fork;
      drain(1000000);
      finish_phase(name);
    endtask

    // More QPs than the pool holds, behind a slow SQ read port: QPs wait for slots and their slot
    // wakes fetch while the fetch request queue is full, which must hold them back, not drop the
    // request (a lost request leaves its QP waiting for the batch and its slots fetching forever)
    task automatic phase_pool_pressure(input string name);
      int qpns[$];
      int request_full;
      bit finished;
      phase_name = name;
      default_knobs();
      wqe_req_ready_percent = 3;
      wqe_latency_min = 100;
      wqe_latency_max = 400;
      reset_all();
      pick_qpns(40, qpns);
      open_all(qpns, 8);
      request_full = 0;
      finished = 1'b0;
      fork
        begin
          post_and_ring(qpns, 48, 16, 0);
          drain(2000000);
          finished = 1'b1;
        end
        begin
          // Count the cycles a slot waiter sees a full ring beside a nearly full request queue
          while (!finished) begin
            @(posedge clk);
            if (dut.slot_wait_pop_valid && int'(dut.ring_count) == rcz_sq_pkg::RING_SLOTS &&
                int'(dut.u_fetch.request_count) >= 2) begin
              request_full++;
            end
          end
        end
      join
      $display("[%0d] %s: %0d cycles of slot waiters beside a full fetch request queue", cycle,
               name, request_full);
      if (request_full == 0) fail("no slot waiter met a full fetch request queue");
      finish_phase(name);
    endtask

    // Modify to ERR flushes every remaining WQE in order
    task automatic phase_flush(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      ack_delay = 60;
      wqe_latency_max = 400;
      reset_all();
      pick_qpns(8, qpns);
      open_all(qpns, 9);
      fork
        post_and_ring(qpns, 90, 16, 0);
      join_none
      repeat ($urandom_range(100, 1500)) @(posedge clk);
      foreach (qpns[index]) begin
        if (index % 2 == 1) begin
          send_cfg(qpns[index], CFG_STATE, QPS_ERR);
          repeat ($urandom_range(0, 40)) @(posedge clk);
        end
      end
      wait fork;
      drain(1000000);
      finish_phase(name);
    endtask

    // QPs that lost packets and timed out go to ERR: the flush hand-over of their unstarted WQEs
    // carries the bind epoch of their last release
    task automatic phase_err_after_release(input string name);
      int qpns[$];
      int released;
      longint start;
      longint flushes_before;
      phase_name = name;
      default_knobs();
      drop_permille   = 250;
      timeout_cycles  = 200;
      wqe_latency_max = 100;
      reset_all();
      pick_qpns(4, qpns);
      open_all(qpns, 9);
      fork
        post_and_ring(qpns, 200, 16, 0);
      join_none
      start = cycle;
      released = 0;
      while (released < qpns.size() && cycle - start < 100000) begin
        @(posedge clk);
        released = 0;
        foreach (qpns[index]) if (bind_epoch[qpns[index]] != 0) released++;
      end
      $display("[%0d] %s: %0d of %0d QPs released slots before ERR", cycle, name, released,
               qpns.size());
      if (released == 0) fail("no QP released slots before ERR");
      flushes_before = flushes_seen;
      foreach (qpns[index]) begin
        send_cfg(qpns[index], CFG_STATE, QPS_ERR);
        repeat ($urandom_range(0, 40)) @(posedge clk);
      end
      wait fork;
      drain(1000000);
      if (flushes_seen == flushes_before) fail("no WQE flushed after a release");
      finish_phase(name);
    endtask

    // Two QPs that hold most of the pool go to ERR: their slots come back without a Modify to RST,
    // so a third QP that loses packets still fetches again after its timeouts
    task automatic phase_err_release(input string name);
      int qpns[$];
      int held;
      int free_slots;
      phase_name = name;
      default_knobs();
      // The peer answers nothing while the two QPs fill the pool
      drop_permille   = 1000;
      wqe_latency_max = 20;
      reset_all();
      pick_qpns(3, qpns);
      open_qp(qpns[0], 3, 4, 9);
      open_qp(qpns[1], 3, 4, 9);
      for (int index = 0; index < 2; index++) begin
        for (int k = 0; k < 300; k++) post_wqe(qpns[index], int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
        ring_doorbell(qpns[index], posted[qpns[index]]);
      end
      repeat (3000) @(posedge clk);
      held = PoolSlots - int'(dut.u_pool.free_count) - int'(dut.u_pool.ring_count_q);
      send_cfg(qpns[0], CFG_STATE, QPS_ERR);
      send_cfg(qpns[1], CFG_STATE, QPS_ERR);
      drain(200000);
      repeat (300) @(posedge clk);
      free_slots = int'(dut.u_pool.free_count) + int'(dut.u_pool.ring_count_q);
      $display("[%0d] %s: two QPs held %0d slots, %0d of %0d free after their flush in ERR", cycle,
               name, held, free_slots, PoolSlots);
      if (free_slots != PoolSlots) begin
        fail($sformatf("QPs in ERR still hold %0d slots", PoolSlots - free_slots));
      end
      drop_permille  = 20;
      timeout_cycles = 600;
      open_qp(qpns[2], 3, 4, 9);
      post_and_ring(qpns[2:2], 120, 12, 0);
      drain(1000000);
      $display("[%0d] %s: QP %0d completed %0d of %0d in state %0d", cycle, name, qpns[2],
               completed[qpns[2]], posted[qpns[2]], qp_state[qpns[2]]);
      if (completed[qpns[2]] != posted[qpns[2]]) fail($sformatf("QP %0d did not finish", qpns[2]));
      finish_phase(name);
    endtask

    // Bad WQEs and host read errors complete with their status and move the QP to ERR
    task automatic phase_bad(input string name);
      int qpns  [$];
      int kinds;
      phase_name = name;
      default_knobs();
      reset_all();
      pick_qpns(7, qpns);
      open_all(qpns, 9);
      qp_max_rd[qpns[4]] = 0;
      send_cfg(qpns[4], CFG_ATTR, QPS_RTS);
      // A message of more than 2^(PSN_W-2) packets at PMTU 256; a new PMTU counts for WQEs
      // fetched after it
      qp_pmtu[qpns[5]] = 1;
      send_cfg(qpns[5], CFG_ATTR, QPS_RTS);
      foreach (qpns[index]) begin
        int qpn;
        qpn = qpns[index];
        for (int k = 0; k < 8; k++) post_random(qpn, 0);
        case (index)
          0: post_wqe(qpn, 7, 100, 1'b0, 1'b0);
          1: post_wqe(qpn, int'(WQE_OP_SEND), 65, 1'b1, 1'b0);
          2: post_wqe(qpn, int'(WQE_OP_WRITE), 64'h8000_0001, 1'b0, 1'b0);
          3: post_wqe(qpn, int'(WQE_OP_WRITE), 500, 1'b0, 1'b1);
          4: post_wqe(qpn, int'(WQE_OP_READ), 500, 1'b0, 1'b0);
          5: post_wqe(qpn, int'(WQE_OP_READ), (64'd1 << (PSN_W + 6)) + 1, 1'b0, 1'b0);
          default: post_wqe(qpn, int'(WQE_OP_SEND), 10, 1'b0, 1'b1);
        endcase
        for (int k = 0; k < 8; k++) post_random(qpn, 0);
        ring_doorbell(qpn, posted[qpn]);
      end
      drain(400000);
      kinds = 0;
      foreach (qpns[index]) if (qp_state[qpns[index]] == int'(QPS_ERR)) kinds++;
      if (kinds != qpns.size()) fail($sformatf("%0d of %0d QPs reached ERR", kinds, qpns.size()));
      finish_phase(name);
    endtask

    // A doorbell and tracker progress that land while a visit sends from the QP: the visit's
    // write-back must keep the new producer index, window, LSN and completed counts
    task automatic visit_merge_one(input int qpn, input int opcode);
      longint start;
      longint descs_at_ring;
      longint descs_before;
      bit mid_visit;
      descs_before = qp_descs[qpn];
      for (int k = 0; k < 16; k++) post_wqe(qpn, opcode, 64, 1'b1, 1'b0);
      ring_doorbell(qpn, posted[qpn]);
      start = cycle;
      post_wqe(qpn, opcode, 64, 1'b1, 1'b0);
      while (qp_descs[qpn] == descs_before && cycle - start < 20000) @(posedge clk);
      descs_at_ring = qp_descs[qpn] - descs_before;
      @(posedge clk);
      csr_sched_db_valid <= 1'b1;
      csr_sched_db <= '{qpn: qpn_t'(qpn), producer_index: wqe_idx_t'(posted[qpn])};
      do @(posedge clk); while (!sched_csr_db_ready);
      csr_sched_db_valid <= 1'b0;
      // Precondition only: the segmenter still held the QP when the doorbell was taken
      mid_visit = dut.emit_active && int'(dut.emit_qpn) == qpn;
      if (!mid_visit) fail($sformatf("QP %0d doorbell did not land in mid-visit", qpn));
      drain(200000);
      $display("[%0d] %s: QP %0d doorbell after %0d packets, mid-visit %0d, completed %0d of %0d",
               cycle, phase_name, qpn, descs_at_ring, mid_visit, completed[qpn], posted[qpn]);
      if (completed[qpn] != posted[qpn]) begin
        fail($sformatf("QP %0d completed %0d of %0d", qpn, completed[qpn], posted[qpn]));
      end
    endtask

    task automatic phase_visit_merge(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      sink_ready_percent = 100;
      pay_ready_percent = 100;
      start_ready_percent = 100;
      wqe_req_ready_percent = 100;
      wqe_beat_gap_percent = 0;
      wqe_latency_min = 5;
      wqe_latency_max = 10;
      link_delay = 4;
      ack_delay = 4;
      credits_initial = 12;
      credit_period = 20;
      reset_all();
      pick_qpns(2, qpns);
      open_all(qpns, 8);
      visit_merge_one(qpns[0], int'(WQE_OP_WRITE));
      // Sends at few credits: LSN progress lands in mid-visit too, once a first Send has taught the
      // QP its credits
      post_wqe(qpns[1], int'(WQE_OP_SEND), 64, 1'b1, 1'b0);
      ring_doorbell(qpns[1], posted[qpns[1]]);
      drain(20000);
      visit_merge_one(qpns[1], int'(WQE_OP_SEND));
      finish_phase(name);
    endtask

    // Doorbells outside RTS and SQD, or for QPNs outside the table, are refused
    task automatic phase_doorbells(input string name);
      int qpns[$];
      int refused;
      longint events_before;
      longint strobes_before;
      phase_name = name;
      default_knobs();
      events_before  = events_seen;
      strobes_before = refused_strobes;
      // The first access after reset: a doorbell for QP 0, held until the init sweep ends
      reset_all(1'b1);
      refused = 1;
      ring_doorbell(0, 5);
      refused++;
      ring_doorbell(1, 5);
      refused++;
      if (NUM_QP < 4096) begin
        ring_doorbell(NUM_QP, 3);
        refused++;
        ring_doorbell(4095, 3);
        refused++;
      end
      pick_qpns(3, qpns);
      // Never created, in RST
      ring_doorbell(qpns[0], 4);
      refused++;
      // Created, in INIT and RTR
      qp_live[qpns[1]] = 1'b0;
      qp_gen[qpns[1]] = (qp_gen[qpns[1]] + 1) & 8'hFF;
      qp_pmtu[qpns[1]] = 3;
      qp_max_rd[qpns[1]] = 4;
      qp_log_size[qpns[1]] = 6;
      qp_sq_base[qpns[1]] = 64'h10_0000_0000;
      send_cfg(qpns[1], CFG_ROW_RESET, QPS_RST);
      ring_doorbell(qpns[1], 2);
      refused++;
      send_cfg(qpns[1], CFG_STATE, QPS_INIT);
      ring_doorbell(qpns[1], 2);
      refused++;
      send_cfg(qpns[1], CFG_STATE, QPS_RTR);
      ring_doorbell(qpns[1], 2);
      refused++;
      // Refused in RTR, then RTS: the refused producer index must not send or fetch anything
      begin
        int qpn;
        longint reads_before;
        longint descs_before;
        int errs_before;
        qpn = qpns[0];
        open_qp(qpn, 3, 4, 8, 1'b1);
        reads_before = qp_wqe_reads[qpn];
        descs_before = qp_descs[qpn];
        errs_before  = err_reports.size();
        ring_doorbell(qpn, 3);
        refused++;
        send_cfg(qpn, CFG_STATE, QPS_RTS);
        repeat (3000) @(posedge clk);
        if (qp_wqe_reads[qpn] != reads_before || qp_descs[qpn] != descs_before ||
            err_reports.size() != errs_before) begin
          fail($sformatf(
               "QP %0d refused doorbell moved the SQ: %0d WQE reads, %0d descriptors, %0d errors",
               qpn,
               qp_wqe_reads[qpn] - reads_before,
               qp_descs[qpn] - descs_before,
               err_reports.size() - errs_before
               ));
        end
        // The QP still sends what is posted and rung in RTS
        for (int k = 0; k < 3; k++) post_random(qpn, 0);
        ring_doorbell(qpn, posted[qpn]);
        drain(100000);
        if (completed[qpn] != posted[qpn]) begin
          fail($sformatf("QP %0d completed %0d of %0d after RTS", qpn, completed[qpn], posted[qpn]
               ));
        end
      end
      // ERR after some traffic, then RST
      open_qp(qpns[2], 3, 4, 8);
      for (int k = 0; k < 5; k++) post_random(qpns[2], 0);
      ring_doorbell(qpns[2], posted[qpns[2]]);
      drain(100000);
      send_cfg(qpns[2], CFG_STATE, QPS_ERR);
      ring_doorbell(qpns[2], posted[qpns[2]] + 3);
      refused++;
      drain(100000);
      repeat (50) @(posedge clk);
      if (events_seen - events_before != refused || refused_strobes - strobes_before != refused) begin
        fail($sformatf(
             "%0d events and %0d counts for %0d refused doorbells",
             events_seen - events_before,
             refused_strobes - strobes_before,
             refused
             ));
      end
      finish_phase(name);
    endtask

    // Progress and a rewind of the QP's previous generation change nothing and are counted
    task automatic inject_stale(input int qpn);
      progress_t p;
      rewind_t rw;
      longint stale_before;
      stale_before = stale_strobes;
      p = '0;
      p.qpn = qpn_t'(qpn);
      p.gen = gen_t'(qp_gen[qpn] - 1);
      p.oldest_unacked_psn = wire_psn_t'(qp_sq_psn[qpn] + 1000);
      p.oldest_incomplete = wqe_idx_t'(500);
      p.rnr_wait = 1'b1;
      stale_progress_queue.push_back(p);
      rw = '0;
      rw.qpn = qpn_t'(qpn);
      rw.gen = gen_t'(qp_gen[qpn] - 1);
      rw.reason = REWIND_TIMEOUT;
      rw.psn = wire_psn_t'(qp_sq_psn[qpn]);
      rewind_queue.push_back(rw);
      repeat (20) @(posedge clk);
      if (stale_strobes - stale_before != 2) begin
        fail($sformatf("QP %0d: %0d stale events counted of 2", qpn, stale_strobes - stale_before));
      end
    endtask

    // A timeout rewind of a QP's old generation that names slots a Modify to RST released, after
    // another QP's fetches refilled them, must free nothing
    task automatic phase_stale_rewind(input string name);
      int qpns[$];
      entry_t old_entries[$];
      int old_gen;
      int refilled;
      longint stale_before;
      phase_name = name;
      default_knobs();
      ack_delay = 600;
      reset_all();
      pick_qpns(2, qpns);
      open_all(qpns, 8);
      for (int k = 0; k < 24; k++) post_wqe(qpns[0], int'(WQE_OP_WRITE), 300, 1'b0, 1'b0);
      ring_doorbell(qpns[0], posted[qpns[0]]);
      repeat (400) @(posedge clk);
      old_entries = ring[qpns[0]];
      old_gen = qp_gen[qpns[0]];
      if (old_entries.size() == 0) fail("no WQE of the first QP started before its reset");
      open_qp(qpns[0], 3, 4, 8);
      // Let the other QP fetch into the released slots; the free list hands them out last
      ack_delay = 10;
      fork
        post_and_ring(qpns[1:1], 400, 16, 1);
      join_none
      refilled = 0;
      begin
        longint start;
        start = cycle;
        while (refilled == 0 && cycle - start < 200000) begin
          @(posedge clk);
          foreach (ring[qpns[1]][index]) begin
            foreach (old_entries[old]) begin
              if (old_entries[old].slot == ring[qpns[1]][index].slot) refilled++;
            end
          end
        end
      end
      stale_before = stale_strobes;
      foreach (old_entries[old]) begin
        rewind_t rw;
        rw = '0;
        rw.qpn = qpn_t'(qpns[0]);
        rw.gen = gen_t'(old_gen);
        rw.reason = REWIND_TIMEOUT;
        rw.wqe_idx = wqe_idx_t'(old_entries[old].idx);
        rw.slot = slot_t'(old_entries[old].slot);
        rw.psn = wire_psn_t'(old_entries[old].first_psn);
        rewind_queue.push_back(rw);
      end
      repeat (50) @(posedge clk);
      wait fork;
      if (stale_strobes - stale_before != longint'(old_entries.size())) begin
        fail($sformatf(
             "%0d stale events counted of %0d", stale_strobes - stale_before, old_entries.size()));
      end
      drain(400000);
      $display("[%0d] %s: %0d stale rewinds named old slots, %0d of them refilled by QP %0d",
               cycle, name, old_entries.size(), refilled, qpns[1]);
      if (refilled == 0) fail("no released slot was refilled before the stale rewinds");
      finish_phase(name);
    endtask

    // A releasing timeout rewind that reaches the scheduler after progress has passed its PSN must
    // still give back the slots, so the entries it unbound are bound again without another timeout.
    // The ACKs let past it end inside the rewind's WQE or past it.
    task automatic phase_late_release(input string name, input int acks_past);
      int qpns[$];
      int qpn;
      int rewind_psn;
      int unbound;
      longint start;
      phase_name = name;
      default_knobs();
      ack_hold = 1'b1;
      reset_all();
      pick_qpns(1, qpns);
      qpn = qpns[0];
      open_qp(qpn, 3, 4, 8);
      for (int k = 0; k < 6; k++) post_wqe(qpn, int'(WQE_OP_WRITE), 4 * 1024, 1'b0, 1'b0);
      ring_doorbell(qpn, posted[qpn]);

      // Wait for started WQEs and acknowledgements held back at the tracker
      start = cycle;
      while ((ring[qpn].size() < 3 || ack_queue.size() <= acks_past) && cycle - start < 20000) begin
        @(posedge clk);
      end
      if (ring[qpn].size() < 3 || ack_queue.size() <= acks_past) begin
        fail("no WQE in flight before the rewind");
      end

      // Time out at the oldest PSN, and hold the rewind while ACKs move past it
      rewind_hold = 1'b1;
      rewind_psn  = una[qpn];
      rewind_to(qpn, rewind_psn, REWIND_TIMEOUT);
      acks_allowed = acks_past;
      start = cycle;
      while ((una_sent[qpn] == rewind_psn || progress_queue.size() != 0) && cycle - start < 5000) begin
        @(posedge clk);
      end
      if (una_sent[qpn] == rewind_psn)
        fail("no progress past the rewind PSN reached the scheduler");
      repeat (20) @(posedge clk);
      rewind_hold = 1'b0;

      // Every entry left in the ring must be bound again
      repeat (3000) @(posedge clk);
      unbound = 0;
      foreach (ring[qpn][index]) if (!ring[qpn][index].bound) unbound++;
      $display("[%0d] %s: rewind to %0h after progress to %0h, %0d of %0d entries unbound", cycle,
               name, rewind_psn, una_sent[qpn], unbound, ring[qpn].size());
      if (ring[qpn].size() == 0) fail("the ring emptied before the check");
      if (unbound != 0)
        fail($sformatf("QP %0d keeps %0d entries unbound after the rewind", qpn, unbound));

      // Let the rest complete
      ack_hold = 1'b0;
      drain(400000);
      finish_phase(name);
    endtask

    // A timeout rewind of WQE k and a late ACK that completes k cross: the ACK's progress frees
    // k's slot and another QP refills it before the held rewind is taken. The rewind must free
    // only the QP's own slots and must not fetch k again.
    task automatic phase_late_complete(input string name);
      int qpns[$];
      int qpn;
      int other;
      int rewind_psn;
      int unbound;
      int first_packets;
      longint start;
      longint other_reads;
      phase_name = name;
      default_knobs();
      reset_all();
      pick_qpns(2, qpns);
      qpn   = qpns[0];
      other = qpns[1];
      open_qp(qpn, 3, 4, 8);
      open_qp(other, 3, 4, 8);
      ack_hold_qpn = qpn;
      acks_allowed = 0;
      for (int k = 0; k < 4; k++) post_wqe(qpn, int'(WQE_OP_WRITE), 3 * 1024, 1'b0, 1'b0);
      ring_doorbell(qpn, posted[qpn]);
      first_packets = wqes[key(qpn, 0)].packets;

      // Wait for both WQEs in flight and the ACKs of the first one held back
      start = cycle;
      while ((ring[qpn].size() < 2 || !ring[qpn][1].bound || hi_psn[qpn] == ring[qpn][1].first_psn ||
              ack_queue.size() < first_packets) && cycle - start < 20000) begin
        @(posedge clk);
      end
      if (ring[qpn].size() < 2) fail("fewer than two WQEs in flight before the rewind");

      // Time out at WQE k's first PSN and hold the rewind while k completes
      rewind_hold = 1'b1;
      rewind_psn  = una[qpn];
      rewind_to(qpn, rewind_psn, REWIND_TIMEOUT);
      acks_allowed = first_packets;
      start = cycle;
      while ((completed[qpn] == 0 || progress_queue.size() != 0) && cycle - start < 5000) begin
        @(posedge clk);
      end
      if (completed[qpn] == 0) fail("the late ACK did not complete the rewind's WQE");

      // Another QP fetches into the freed slot meanwhile
      other_reads = qp_wqe_reads[other];
      fork
        post_and_ring(qpns[1:1], 60, 8, 1);
      join_none
      start = cycle;
      while (qp_wqe_reads[other] == other_reads && cycle - start < 5000) @(posedge clk);
      repeat (200) @(posedge clk);
      rewind_hold = 1'b0;

      // Every entry left in the ring must be bound again
      repeat (3000) @(posedge clk);
      unbound = 0;
      foreach (ring[qpn][index]) if (!ring[qpn][index].bound) unbound++;
      $display("[%0d] %s: rewind to %0h after WQE 0 completed, una %0h, %0d of %0d entries unbound",
               cycle, name, rewind_psn, una_sent[qpn], unbound, ring[qpn].size());
      if (unbound != 0)
        fail($sformatf("QP %0d keeps %0d entries unbound after the rewind", qpn, unbound));
      acks_allowed = 1 << 20;
      wait fork;
      drain(400000);
      finish_phase(name);
    endtask

    // A delayed RNR NAK at the PSN a held timeout rewind names: the RNR entry's progress, with a
    // newer bind epoch, reaches the scheduler first. The QP must send nothing until the rewind
    // after the RNR timer.
    task automatic phase_rnr_overtake(input string name);
      int qpns[$];
      int qpn;
      int rewind_psn;
      longint sent_before;
      longint stale_before;
      longint start;
      ack_t nak;
      phase_name = name;
      default_knobs();
      rnr_wait_cycles = 1500;
      reset_all();
      pick_qpns(2, qpns);
      qpn = qpns[0];
      open_qp(qpn, 3, 4, 8);
      open_qp(qpns[1], 3, 4, 8);
      // The first ACK brings the LSN that lets the later Sends start
      ack_hold_qpn = qpn;
      acks_allowed = 1;
      for (int k = 0; k < 6; k++) post_wqe(qpn, int'(WQE_OP_SEND), 64, 1'b0, 1'b0);
      ring_doorbell(qpn, posted[qpn]);
      fork
        post_and_ring(qpns[1:1], 80, 8, 1);
      join_none

      // Wait for the Sends in flight with their ACKs held back
      start = cycle;
      while ((ring[qpn].size() < 3 || !ring[qpn][0].bound) && cycle - start < 20000) @(posedge clk);
      if (ring[qpn].size() < 3) fail("fewer than three Sends in flight before the timeout");

      // Time out at the oldest PSN and hold the rewind
      rewind_hold = 1'b1;
      rewind_psn  = una[qpn];
      rewind_to(qpn, rewind_psn, REWIND_TIMEOUT);
      repeat (3) @(posedge clk);

      // The peer's RNR NAK for the same PSN arrives late and enters RNR wait
      nak.qpn = qpn;
      nak.gen = qp_gen[qpn];
      nak.kind = AckRnrNak;
      nak.psn = rewind_psn;
      nak.msn = peer_msn[qpn];
      nak.credits = peer_credits[qpn];
      nak.due = cycle;
      tracker_ack(nak);
      if (!rnr_wait[qpn]) fail("the RNR NAK did not enter RNR wait");
      start = cycle;
      while (progress_pending[qpn] && cycle - start < 2000) @(posedge clk);
      repeat (10) @(posedge clk);

      // Now the old rewind; nothing of the QP may go out until the RNR timer
      sent_before  = qp_current[qpn];
      stale_before = stale_strobes;
      rewind_hold  = 1'b0;
      while (rnr_wait[qpn]) @(posedge clk);
      $display("[%0d] %s: %0d packets of QP %0d in RNR wait after the old rewind, %0d stale events",
               cycle, name, qp_current[qpn] - sent_before, qpn, stale_strobes - stale_before);
      if (qp_current[qpn] != sent_before) begin
        fail($sformatf(
             "QP %0d sent %0d packets in RNR wait after an overtaken timeout rewind",
             qpn,
             qp_current[qpn] - sent_before
             ));
      end
      acks_allowed = 1 << 20;
      wait fork;
      drain(400000);
      finish_phase(name);
    endtask

    // Modify to RST in mid-traffic, then the QP starts afresh
    task automatic phase_row_reset(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      wqe_latency_min = 100;
      wqe_latency_max = 500;
      ack_delay = 40;
      reset_all();
      pick_qpns(6, qpns);
      open_all(qpns, 9);
      fork
        post_and_ring(qpns, 40, 16, 0);
      join_none
      repeat ($urandom_range(300, 900)) @(posedge clk);
      disable fork;
      foreach (qpns[index]) begin
        if (index % 2 == 0) begin
          int qpn;
          qpn = qpns[index];
          open_qp(qpn, $urandom_range(1, 5), $urandom_range(1, 16), 9);
          inject_stale(qpn);
          for (int k = 0; k < 30; k++) post_random(qpn, 0);
          ring_doorbell(qpn, posted[qpn]);
        end
      end
      foreach (qpns[index]) begin
        if (index % 2 == 1) begin
          for (int k = 0; k < 10; k++) post_random(qpns[index], 0);
          ring_doorbell(qpns[index], posted[qpns[index]]);
        end
      end
      drain(1000000);
      finish_phase(name);
    endtask

    // Wait for a descriptor at the retransmit or the new-request port of the held builder
    task automatic wait_port(input bit retx);
      longint start;
      start = cycle;
      while (!(retx ? sched_build_retx_valid : sched_build_new_valid) && cycle - start < 5000) begin
        @(posedge clk);
      end
      if (!(retx ? sched_build_retx_valid : sched_build_new_valid)) begin
        fail($sformatf("test setup: no descriptor waits at the %s port", retx ? "retransmit" :
                       "new-request"));
      end
    endtask

    // Descriptors wait in the segmenter's queues while the builder takes none and 16 Creates
    // bring the 4-bit send epochs of their QPs round: new Writes of one QP at the new-request
    // port, and Writes of another that a timeout rewind sends again at the retransmit port. Each
    // must reach the builder marked stale, although it carries the current epoch again.
    task automatic phase_epoch_wrap(input string name);
      int qpns[$];
      longint new_before;
      longint retx_before;
      phase_name = name;
      default_knobs();
      sink_ready_percent = 100;
      reset_all();
      pick_qpns(2, qpns);
      open_all(qpns, 8);

      // Send the second QP's Writes unanswered, then hold the builder and rewind them. The first
      // QP's Writes follow once the re-sent ones wait, because its visit then waits for room at
      // the new-request port and holds the segmenter.
      ack_stop_any = 1'b1;
      ack_stop[qpns[1]] = 1'b1;
      for (int k = 0; k < 4; k++) post_wqe(qpns[1], int'(WQE_OP_WRITE), 200, 1'b0, 1'b0);
      ring_doorbell(qpns[1], posted[qpns[1]]);
      repeat (400) @(posedge clk);
      sink_hold = 1'b1;
      rewind_to(qpns[1], una[qpns[1]], REWIND_TIMEOUT);
      wait_port(1'b1);
      for (int k = 0; k < 4; k++) post_wqe(qpns[0], int'(WQE_OP_WRITE), 200, 1'b0, 1'b0);
      ring_doorbell(qpns[0], posted[qpns[0]]);
      wait_port(1'b0);

      // Bring both send epochs round
      for (int n = 0; n < 16; n++) begin
        foreach (qpns[index]) open_qp(qpns[index], qp_pmtu[qpns[index]], qp_max_rd[qpns[index]], 8);
      end
      repeat (4) @(posedge clk);
      if (int'(sched_build_new_desc.epoch) != sink_epoch[qpns[0]] ||
          int'(sched_build_retx_desc.epoch) != sink_epoch[qpns[1]]) begin
        fail($sformatf(
             "test setup: waiting epochs %0d and %0d, current %0d and %0d",
             sched_build_new_desc.epoch,
             sched_build_retx_desc.epoch,
             sink_epoch[qpns[0]],
             sink_epoch[qpns[1]]
             ));
      end
      new_before = marked_new;
      retx_before = marked_retx;
      ack_stop[qpns[1]] = 1'b0;
      ack_stop_any = 1'b0;
      sink_hold = 1'b0;
      repeat (200) @(posedge clk);
      $display("[%0d] %s: %0d new and %0d re-sent descriptors marked stale after the wrap", cycle,
               name, marked_new - new_before, marked_retx - retx_before);
      if (marked_new == new_before || marked_retx == retx_before) begin
        fail("a descriptor that waited while its epoch came round reached the builder unmarked");
      end

      // Both QPs work in their new lives
      post_and_ring(qpns, 20, 8, 0);
      drain(400000);
      finish_phase(name);
    endtask

    // Reset of the whole unit in mid-traffic
    task automatic phase_reset(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      reset_all();
      pick_qpns(6, qpns);
      open_all(qpns, 9);
      fork
        post_and_ring(qpns, 40, 16, 0);
      join_none
      repeat ($urandom_range(100, 1500)) @(posedge clk);
      disable fork;
      reset_all();
      pick_qpns(3, qpns);
      open_all(qpns, 9);
      post_and_ring(qpns, 30, 16, 0);
      drain(400000);
      finish_phase(name);
    endtask

    // 64-byte inline Writes: one packet per 4 cycles on one QP and across many
    task automatic phase_perf(input string name, input int qps, input longint cycles,
                              input bit paced = 1'b1);
      int qpns[$];
      longint start;
      real rate;
      real target;
      int ahead;
      phase_name = name;
      default_knobs();
      sink_paced = paced;
      sink_ready_percent = 100;
      pay_ready_percent = 100;
      start_ready_percent = 100;
      wqe_req_ready_percent = 100;
      wqe_beat_gap_percent = 0;
      wqe_latency_min = 400;
      wqe_latency_max = 400;
      // Descriptor at the builder to progress at the scheduler: 49 cycles of the 64-cycle loop
      link_delay = 24;
      ack_delay = 23;
      reset_all();
      pick_qpns(qps, qpns);
      foreach (qpns[index]) open_qp(qpns[index], 5, 16, 12);
      // One QP needs its fetches far ahead; many QPs need only a doorbell's worth each
      ahead = (qps == 1) ? 256 : 48;
      start = cycle;
      window_start = start + 2000;
      window_end = window_start + cycles;
      fork
        begin
          while (cycle < window_end) begin
            foreach (qpns[index]) begin
              int qpn;
              qpn = qpns[index];
              if (posted[qpn] - completed[qpn] <= ahead - 16) begin
                for (int k = 0; k < 16; k++) post_random(qpn, 1);
                ring_doorbell(qpn, posted[qpn]);
              end
            end
            @(posedge clk);
          end
        end
      join
      // One packet per 4 cycles is specified with 16 WQEs in flight; fewer allow one ring of WQEs
      // per 64-cycle round trip
      rate   = real'(window_packets) / real'(cycles);
      target = (qps > 1 || WQE_INFLIGHT >= 16) ? 0.25 : real'(WQE_INFLIGHT) / 64.0;
      if (!paced) target = 0.25;
      $display("[%0d] %s: %0d packets in %0d cycles, %0.3f packets per cycle (target %0.3f)",
               cycle, name, window_packets, cycles, rate, target);
      if (rate < target * 0.98) begin
        fail($sformatf("rate %0.3f below the target %0.3f", rate, target));
      end
      drain(400000);
      finish_phase(name);
    endtask

    // Progress accepted to the next descriptor at the builder, one QP held by its ring
    task automatic phase_latency(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      sink_ready_percent = 100;
      pay_ready_percent = 100;
      start_ready_percent = 100;
      link_delay = 40;
      ack_delay = 40;
      latency_sum = 0;
      latency_count = 0;
      latency_max = 0;
      reset_all();
      pick_qpns(1, qpns);
      open_qp(qpns[0], 5, 16, 10);
      // Fewer WQEs than a QP may fetch ahead, fetched quickly, so only the ring holds the QP
      wqe_latency_min = 20;
      wqe_latency_max = 20;
      for (int k = 0; k < 120; k++) post_random(qpns[0], 1);
      ring_doorbell(qpns[0], posted[qpns[0]]);
      measure_latency = 1'b1;
      drain(400000);
      measure_latency = 1'b0;
      $display(
          "[%0d] %s: progress to descriptor at the builder %0.1f cycles on average, %0d at most, over %0d (PSN assigned one cycle earlier)",
          cycle, name, real'(latency_sum) / real'(latency_count), latency_max, latency_count);
      if ((latency_count == 0 && WQE_INFLIGHT == 16) || latency_max > 11) begin
        fail($sformatf("progress to PSN over 10 cycles (%0d to the builder)", latency_max));
      end
      finish_phase(name);
    endtask

    // Measure how long a new WQE's first packet at the builder precedes its started event
    task automatic check_start_lag(input wqe_start_t event_in);
      if (event_in.flush || event_in.rebind) return;
      for (int index = 0; index < int'(event_in.count); index++) begin
        longint packet_key;
        longint lag;
        packet_key = key(int'(event_in.qpn), int'(event_in.entries[index].first_psn));
        if (!first_packet_cycle.exists(packet_key)) continue;
        lag = cycle - first_packet_cycle[packet_key];
        start_lag_count++;
        if (lag > start_lag_max) start_lag_max = lag;
      end
    endtask

    // Long Writes at the builder's pace with small ones between them: the tracker must learn of
    // each WQE within a few cycles of its first packet, because the ACK of that packet can come
    // back while the segmenter still sends the rest of the WQE
    task automatic phase_start_lag(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      sink_paced = 1'b1;
      sink_ready_percent = 100;
      pay_ready_percent = 100;
      start_ready_percent = 100;
      global_cfg.drr_quantum = 16'hFFFF;
      reset_all();
      pick_qpns(1, qpns);
      open_qp(qpns[0], 1, 16, 10);
      for (int k = 0; k < 6; k++) begin
        post_wqe(qpns[0], int'(WQE_OP_WRITE), 40 * 256, 1'b0, 1'b0);
        post_wqe(qpns[0], int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
        post_wqe(qpns[0], int'(WQE_OP_SEND), 300, 1'b0, 1'b0);
      end
      first_packet_cycle.delete();
      start_lag_max = 0;
      start_lag_count = 0;
      measure_start_lag = 1'b1;
      ring_doorbell(qpns[0], posted[qpns[0]]);
      drain(400000);
      measure_start_lag = 1'b0;
      $display("[%0d] %s: started event %0d cycles at most after the first packet, over %0d WQEs",
               cycle, name, start_lag_max, start_lag_count);
      if (start_lag_count == 0) fail("no started event followed its first packet");
      if (start_lag_max > StartLagMax) begin
        fail(
            $sformatf(
            "started event %0d cycles after the first packet, limit %0d", start_lag_max, StartLagMax
            ));
      end
      finish_phase(name);
    endtask

    // ---------------------------------------------------------------------------
    // Round-robin order
    // ---------------------------------------------------------------------------

    // Payload bytes of each packet of a QP's posted Writes and Sends, in SQ order
    function automatic void packet_sizes(input int qpn, output int sizes[$]);
      sizes.delete();
      for (int idx = 0; idx < posted[qpn]; idx++) begin
        wqe_t w;
        w = wqes[key(qpn, idx)];
        for (int index = 0; index < w.packets; index++) begin
          int size;
          size = (index == w.packets - 1) ? int'(w.length - longint'(index) * pmtu_bytes(qpn)) :
              pmtu_bytes(qpn);
          sizes.push_back(size);
        end
      end
    endfunction

    // A visit sends packets while its payload, the next packet included, stays within the
    // quantum, and always at least one; a QP with packets left goes back to the tail
    task automatic drr_expect(input int rotation_in[$], input int quantum, output int expected[$]);
      int rotation[$];
      rotation = rotation_in;
      expected.delete();
      foreach (rotation[index]) begin
        int sizes[$];
        packet_sizes(rotation[index], sizes);
        drr_left[rotation[index]] = sizes;
      end
      while (rotation.size() != 0) begin
        int qpn;
        int bytes;
        int sent;
        qpn   = rotation.pop_front();
        bytes = 0;
        sent  = 0;
        while (drr_left[qpn].size() != 0 && (sent == 0 || bytes + drr_left[qpn][0] <= quantum)) begin
          bytes += drr_left[qpn].pop_front();
          sent++;
          expected.push_back(qpn);
        end
        if (drr_left[qpn].size() != 0) rotation.push_back(qpn);
      end
    endtask

    // Runs of one QP as QPN*count
    function automatic string runs_text(input int stream[$]);
      string text;
      int index;
      text  = "";
      index = 0;
      while (index < stream.size()) begin
        int length;
        length = 1;
        while (index + length < stream.size() && stream[index+length] == stream[index]) length++;
        text = {text, $sformatf(" %0d*%0d", stream[index], length)};
        index += length;
      end
      return text;
    endfunction

    // Hold the builder until every QP's WQEs are fetched and every QP waits in the round, so the
    // first request starts a full round
    task automatic start_ordered(input int qpns[$]);
      sink_hold = 1'b1;
      order_on  = 1'b1;
      foreach (qpns[index]) ring_doorbell(qpns[index], posted[qpns[index]]);
      repeat (600) @(posedge clk);
      sink_hold = 1'b0;
    endtask

    // Compare the requests of the given QPs with the model, the round starting in the order in
    // which the QPs first appear
    task automatic check_drr(input int qpns[$]);
      int observed[$];
      int rotation[$];
      int expected[$];
      int limit;
      string seen;
      foreach (order_qpn[index]) begin
        int qpn;
        qpn = order_qpn[index];
        if (!(qpn inside {qpns})) continue;
        if (!order_current[index]) fail($sformatf("QP %0d request %0d is stale", qpn, index));
        observed.push_back(qpn);
        if (!(qpn inside {rotation})) rotation.push_back(qpn);
      end
      foreach (order_retx_qpn[index]) begin
        if (order_retx_qpn[index] inside {qpns}) begin
          fail($sformatf("QP %0d sent retransmits without a rewind", order_retx_qpn[index]));
        end
      end
      if (rotation.size() != qpns.size()) begin
        fail($sformatf("%0d of %0d QPs sent requests", rotation.size(), qpns.size()));
        return;
      end
      drr_expect(rotation, int'(global_cfg.drr_quantum), expected);
      seen = runs_text(observed);
      $display("[%0d] %s: quantum %0d, runs%s", cycle, phase_name, global_cfg.drr_quantum, seen);
      limit = (observed.size() < expected.size()) ? observed.size() : expected.size();
      for (int index = 0; index < limit; index++) begin
        if (observed[index] != expected[index]) begin
          string wanted;
          wanted = runs_text(expected);
          fail($sformatf(
               "request %0d is from QP %0d, expected QP %0d; expected runs%s",
               index,
               observed[index],
               expected[index],
               wanted
               ));
          return;
        end
      end
      if (observed.size() != expected.size()) begin
        fail($sformatf("%0d requests, expected %0d", observed.size(), expected.size()));
      end
    endtask

    // Wait until one of the QPs given is two to four packets into a run that began after run
    // number after_run; QP unacked, unless -1, must also have packets in flight
    task automatic wait_mid_visit(input int runners[$], input int after_run, input int unacked,
                                  output bit found);
      longint start;
      found = 1'b0;
      start = cycle;
      while (cycle - start < 20000) begin
        @(posedge clk);
        if (run_qpn inside {runners} && run_count > after_run && run_length >= 2 &&
            run_length <= 4 && (unacked < 0 || (ring[unacked].size() != 0 &&
                                                una[unacked] != hi_psn[unacked]))) begin
          found = 1'b1;
          return;
        end
      end
    endtask

    // Visits that fill the quantum exactly: four 1,024-byte packets, a short last packet that
    // completes 4,096 bytes, and visits that cross WQEs of uneven length
    task automatic phase_quantum(input string name);
      int qpns[$];
      phase_name = name;
      default_knobs();
      link_delay = 5;
      ack_delay  = 5;
      reset_all();
      pick_qpns(3, qpns);
      open_qp(qpns[0], 3, 4, 6);
      open_qp(qpns[1], 3, 4, 6);
      open_qp(qpns[2], 2, 4, 6);
      post_wqe(qpns[0], int'(WQE_OP_WRITE), 16384, 1'b0, 1'b0);
      post_wqe(qpns[1], int'(WQE_OP_WRITE), 1500, 1'b0, 1'b0);
      post_wqe(qpns[1], int'(WQE_OP_WRITE), 8192, 1'b0, 1'b0);
      post_wqe(qpns[1], int'(WQE_OP_WRITE), 3000, 1'b0, 1'b0);
      post_wqe(qpns[2], int'(WQE_OP_WRITE), 3000, 1'b0, 1'b0);
      post_wqe(qpns[2], int'(WQE_OP_WRITE), 1096, 1'b0, 1'b0);
      post_wqe(qpns[2], int'(WQE_OP_WRITE), 12288, 1'b0, 1'b0);
      start_ordered(qpns);
      drain(200000);
      check_drr(qpns);
      finish_phase(name);
    endtask

    // Report how far a QP got before its Modify to ERR
    task automatic report_stop(input int qpn);
      int sent;
      int total;
      sent  = pdiff(wire_hi[qpn], qp_sq_psn[qpn]);
      total = pdiff(next_first_psn[qpn], qp_sq_psn[qpn]);
      $display("[%0d] %s: QP %0d in ERR with %0d of %0d PSNs sent", cycle, phase_name, qpn, sent,
               total);
    endtask

    // Rewinds and Modifies to ERR aimed at one QP leave the visits of the others whole: a rewind of
    // QP A and a Modify of A to ERR while B or C is in the middle of its visit, and a Modify of E
    // to ERR in the middle of E's own visit, with the next visit waiting in the segmenter
    task automatic phase_abort_other(input string name);
      int qpns[$];
      int others[$];
      int qpn_a;
      int qpn_e;
      int last_run;
      bit found;
      phase_name = name;
      default_knobs();
      link_delay = 5;
      ack_delay  = 60;
      reset_all();
      pick_qpns(4, qpns);
      foreach (qpns[index]) open_qp(qpns[index], 1, 4, 6);
      qpn_a  = qpns[0];
      qpn_e  = qpns[1];
      others = qpns[2:3];
      for (int k = 0; k < 2; k++) begin
        post_wqe(qpn_a, int'(WQE_OP_WRITE), 12288, 1'b0, 1'b0);
        post_wqe(qpn_e, int'(WQE_OP_WRITE), 12288, 1'b0, 1'b0);
      end
      foreach (others[index]) begin
        post_wqe(others[index], int'(WQE_OP_WRITE), 6000, 1'b0, 1'b0);
        post_wqe(others[index], int'(WQE_OP_WRITE), 6288, 1'b0, 1'b0);
        post_wqe(others[index], int'(WQE_OP_WRITE), 12288, 1'b0, 1'b0);
      end
      start_ordered(qpns);

      // Rewind A in the middle of another QP's visit
      wait_mid_visit(others, 0, qpn_a, found);
      if (!found) begin
        fail($sformatf("QP %0d had no packets in flight during another QP's visit", qpn_a));
      end else begin
        $display("[%0d] %s: rewind of QP %0d while QP %0d is %0d packets into its visit", cycle,
                 name, qpn_a, run_qpn, run_length);
        rewind_to(qpn_a, una[qpn_a], REWIND_SEQ_NAK);
      end

      // Stop E in the middle of its own visit
      last_run = run_count;
      wait_mid_visit('{qpn_e}, last_run, -1, found);
      if (!found) begin
        fail($sformatf("no visit of QP %0d after the rewind", qpn_e));
      end else begin
        $display("[%0d] %s: Modify of QP %0d to ERR %0d packets into its own visit", cycle, name,
                 qpn_e, run_length);
        send_cfg(qpn_e, CFG_STATE, QPS_ERR);
        report_stop(qpn_e);
      end

      // Stop A in the middle of another QP's visit
      last_run = run_count;
      wait_mid_visit(others, last_run, -1, found);
      if (!found) begin
        fail("no visit of another QP after the first Modify");
      end else begin
        $display("[%0d] %s: Modify of QP %0d to ERR while QP %0d is %0d packets into its visit",
                 cycle, name, qpn_a, run_qpn, run_length);
        send_cfg(qpn_a, CFG_STATE, QPS_ERR);
        report_stop(qpn_a);
      end

      drain(200000);
      check_drr(others);
      finish_phase(name);
    endtask

    // Count the packets of other QPs between two packets of each QP whose WQEs came in one read.
    // With one packet per visit, a QP that sees another QP send twice has lost its turn.
    task automatic check_turns(input int qpns[$], input longint reads_before[int]);
      int last_index[int];
      bit reported  [int];
      int pairs;
      int worst;
      int worst_qpn;
      pairs = 0;
      worst = 0;
      worst_qpn = -1;
      foreach (order_qpn[index]) begin
        int qpn;
        qpn = order_qpn[index];
        if (!(qpn inside {qpns})) continue;
        if (!order_current[index]) fail($sformatf("QP %0d request %0d is stale", qpn, index));
        if (last_index.exists(qpn) && qp_wqe_reads[qpn] - reads_before[qpn] == 1) begin
          int others  [int];
          int between;
          between = index - last_index[qpn] - 1;
          for (int other = last_index[qpn] + 1; other < index; other++) others[order_qpn[other]]++;
          pairs++;
          if (between > worst) begin
            worst = between;
            worst_qpn = qpn;
          end
          foreach (others[other]) begin
            if (others[other] > 1 && !reported.exists(qpn)) begin
              reported[qpn] = 1'b1;
              fail($sformatf(
                   "QP %0d waited with fetched work between requests %0d and %0d while QP %0d sent %0d packets and %0d packets of others left",
                   qpn,
                   last_index[qpn],
                   index,
                   other,
                   others[other],
                   between
                   ));
            end
          end
        end
        last_index[qpn] = index;
      end
      $display(
          "[%0d] %s: %0d pairs of packets checked, at most %0d packets of others between two of QP %0d",
          cycle, phase_name, pairs, worst, worst_qpn);
      if (pairs == 0) fail("no QP had its WQEs fetched in one read");
    endtask

    // Sixty QPs post four Writes of one PMTU each, which are fetched in one read, at a quantum of
    // one PMTU and at the builder's pace. The segmenter sends one packet per visit and the visit
    // list stays full, yet every QP with fetched work must get its turn in each round.
    task automatic phase_visit_turns(input string name);
      int qpns[$];
      longint reads_before[int];
      phase_name = name;
      default_knobs();
      sink_paced = 1'b1;
      // A 4,170-byte frame takes 66 beats
      sink_pace_cycles = 66;
      sink_ready_percent = 100;
      pay_ready_percent = 100;
      start_ready_percent = 100;
      wqe_req_ready_percent = 100;
      wqe_beat_gap_percent = 0;
      wqe_latency_min = 400;
      wqe_latency_max = 400;
      global_cfg.drr_quantum = 16'd4096;
      reset_all();
      pick_qpns(60, qpns);
      foreach (qpns[index]) begin
        open_qp(qpns[index], 5, 16, 6);
        reads_before[qpns[index]] = qp_wqe_reads[qpns[index]];
      end
      order_on = 1'b1;
      foreach (qpns[index]) begin
        for (int k = 0; k < 4; k++) post_wqe(qpns[index], int'(WQE_OP_WRITE), 4096, 1'b0, 1'b0);
        ring_doorbell(qpns[index], posted[qpns[index]]);
      end
      drain(200000);
      check_turns(qpns, reads_before);
      finish_phase(name);
    endtask

    // Send count inline 64-byte Sends on one QP and wait for their completions
    task automatic run_sends(input int qpn, input int count, output longint cycles);
      longint start;
      for (int k = 0; k < count; k++) post_wqe(qpn, int'(WQE_OP_SEND), 64, 1'b1, 1'b0);
      start = cycle;
      ring_doorbell(qpn, posted[qpn]);
      while (completed[qpn] != posted[qpn] && cycle - start < 400000) @(posedge clk);
      cycles = cycle - start;
    endtask

    // Sends on a QP whose peer keeps exactly one ring of receive credits, so the LSN and the ring
    // limit open on the same ACK, against the same Sends with credits to spare. The LSN never
    // blocks longer than the ring here, so both must run at about the same rate.
    task automatic phase_hold_credits(input string name);
      int qpns[$];
      int tight;
      int ample;
      longint reads_tight;
      longint reads_ample;
      longint cycles_tight;
      longint cycles_ample;
      bit done;
      phase_name = name;
      default_knobs();
      wqe_latency_min = 400;
      wqe_latency_max = 400;
      reset_all();
      pick_qpns(2, qpns);
      tight = qpns[0];
      ample = qpns[1];
      credits_initial = WQE_INFLIGHT;
      open_qp(tight, 3, 4, 10);
      credits_initial = 1 << 20;
      open_qp(ample, 3, 4, 10);

      // The peer reposts each receive at once; ACKs carry one ring of credits
      done = 1'b0;
      fork
        while (!done) begin
          peer_credits[tight] = WQE_INFLIGHT + 1;
          @(posedge clk);
        end
      join_none
      reads_tight = qp_wqe_reads[tight];
      run_sends(tight, 300, cycles_tight);
      reads_tight = qp_wqe_reads[tight] - reads_tight;
      done = 1'b1;
      reads_ample = qp_wqe_reads[ample];
      run_sends(ample, 300, cycles_ample);
      reads_ample = qp_wqe_reads[ample] - reads_ample;
      $display(
          "[%0d] %s: 300 Sends took %0d cycles and %0d SQ reads at one ring of credits, %0d cycles and %0d SQ reads with credits to spare",
          cycle, name, cycles_tight, reads_tight, cycles_ample, reads_ample);
      if (cycles_tight * 4 > cycles_ample * 5) begin
        fail($sformatf(
             "Sends at one ring of credits took %0d cycles against %0d", cycles_tight, cycles_ample
             ));
      end
      drain(100000);
      finish_phase(name);
    endtask

    // Four Writes of a QP go out and their ACKs wait. A timeout gives their slots back and the
    // scheduler reads the four WQEs again, and that read of WQE 2 fails. The ACKs then complete
    // all four, so nothing may be sent from the new read and its error must change nothing. Ten
    // more Writes must complete.
    task automatic phase_late_ack_read_error(input string name);
      int qpns[$];
      int qpn;
      longint line;
      longint reads;
      longint start;
      phase_name = name;
      default_knobs();
      host_error_once = 1'b1;
      wqe_latency_max = 20;
      reset_all();
      pick_qpns(1, qpns);
      qpn = qpns[0];
      open_qp(qpn, 3, 4, 8);

      // Four Writes whose ACKs wait
      ack_hold_qpn = qpn;
      acks_allowed = 0;
      for (int k = 0; k < 4; k++) post_wqe(qpn, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn, posted[qpn]);
      start = cycle;
      while (next_start[qpn] != 4 && cycle - start < 5000) @(posedge clk);
      repeat (200) @(posedge clk);

      // Time out, with the new read of WQE 2 failing after the ACKs
      line = (qp_sq_base[qpn] + 2 * 128) >> 6;
      host_error_lines[line] = 1'b1;
      wqe_latency_min = 400;
      wqe_latency_max = 400;
      reads = qp_wqe_reads[qpn];
      timeout_cycles = 200;
      start = cycle;
      while (qp_wqe_reads[qpn] == reads && cycle - start < 5000) @(posedge clk);
      timeout_cycles = 0;
      acks_allowed   = 1 << 20;
      $display("[%0d] %s: QP %0d read its WQEs again after %0d rewinds", cycle, name, qpn,
               rewinds_sent);
      repeat (1000) @(posedge clk);
      if (host_error_lines.exists(line)) fail("the new read of WQE 2 was not answered in error");

      // More Writes
      wqe_latency_min = 5;
      wqe_latency_max = 20;
      for (int k = 0; k < 10; k++) post_wqe(qpn, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn, posted[qpn]);
      drain(100000);
      $display("[%0d] %s: QP %0d completed %0d of %0d WQEs, state %0d", cycle, name, qpn,
               completed[qpn], posted[qpn], qp_state[qpn]);
      if (completed[qpn] != posted[qpn] || qp_state[qpn] != int'(QPS_RTS)) begin
        fail($sformatf("QP %0d left RTS after a failed read of a WQE an ACK had completed", qpn));
      end
      finish_phase(name);
    endtask

    // Writes 0 to 3 of 16 packets fill the window with 4 to 7 fetched behind them, and their ACKs
    // wait. A timeout gives back all eight, and their new read, answered late, fails on WQE 2 and,
    // if second is 4 to 7, on WQE second. The ACKs complete 0 to 3 while it is on its way. With a
    // second error the QP also goes to SQD during the read and back to RTS once it has landed.
    // Only WQE second may fail, with HOST_ERR when it would start, and nothing may start or fail
    // in SQD.
    task automatic phase_reread_errors(input string name, input int second);
      bit second_error;
      int qpns[$];
      int qpn;
      int packets;
      longint reads;
      longint start;
      longint errors_before;
      longint lines[$];
      phase_name   = name;
      second_error = second >= 4;
      default_knobs();
      host_error_once = 1'b1;
      wqe_latency_max = 20;
      reset_all();
      pick_qpns(1, qpns);
      qpn = qpns[0];
      open_qp(qpn, 1, 4, 8);
      packets = WINDOW_PKTS / 4;

      // Eight Writes, and the ACKs of the first four wait
      ack_hold_qpn = qpn;
      acks_allowed = 0;
      for (int k = 0; k < 8; k++)
        post_wqe(qpn, int'(WQE_OP_WRITE), packets * pmtu_bytes(qpn), 1'b0, 1'b0);
      ring_doorbell(qpn, posted[qpn]);
      start = cycle;
      while (next_start[qpn] != 4 && cycle - start < 5000) @(posedge clk);
      repeat (200) @(posedge clk);
      $display("[%0d] %s: QP %0d started %0d WQEs, %0d WQE reads", cycle, name, qpn, next_start[qpn],
               qp_wqe_reads[qpn]);
      if (next_start[qpn] != 4) fail("the first four Writes did not fill the window");

      // Time out, with the new read failing and answered late
      lines.push_back((qp_sq_base[qpn] + 2 * 128) >> 6);
      if (second_error) begin
        lines.push_back((qp_sq_base[qpn] + longint'(second) * 128) >> 6);
        wqes[key(qpn, second)].host_error = 1'b1;
        wqes[key(qpn, second)].expect_status = int'(WC_HOST_ERR);
      end
      foreach (lines[index]) host_error_lines[lines[index]] = 1'b1;
      host_error_slow = 1500;
      reads = qp_wqe_reads[qpn];
      timeout_cycles = 200;
      start = cycle;
      while (qp_wqe_reads[qpn] == reads && cycle - start < 5000) @(posedge clk);
      timeout_cycles  = 0;
      host_error_slow = 0;
      if (qp_wqe_reads[qpn] == reads) fail("no WQE read after the timeout");
      errors_before = err_events_seen;
      if (second_error) send_cfg(qpn, CFG_STATE, QPS_SQD);

      // The ACKs complete 0 to 3 before the read lands
      acks_allowed = 1 << 20;
      start = cycle;
      while (completed[qpn] != 4 && cycle - start < 1000) @(posedge clk);
      $display("[%0d] %s: QP %0d completed %0d WQEs with the read on its way", cycle, name, qpn,
               completed[qpn]);
      if (completed[qpn] != 4 || wqe_reads.size() == 0) fail("the ACKs did not pass the read");
      start = cycle;
      while (wqe_reads.size() != 0 && cycle - start < 5000) @(posedge clk);
      repeat (500) @(posedge clk);
      foreach (lines[index]) begin
        if (host_error_lines.exists(lines[index])) fail("a WQE line was not answered in error");
      end

      // Nothing starts or fails in SQD, then back to RTS
      if (second_error) begin
        if (next_start[qpn] != 4 || err_events_seen != errors_before) begin
          fail($sformatf(
               "QP %0d in SQD started %0d WQEs and reported %0d errors",
               qpn,
               next_start[qpn] - 4,
               err_events_seen - errors_before
               ));
        end
        send_cfg(qpn, CFG_STATE, QPS_RTS);
      end
      drain(100000);
      $display("[%0d] %s: QP %0d completed %0d of %0d WQEs, state %0d", cycle, name, qpn,
               completed[qpn], posted[qpn], qp_state[qpn]);
      // The WQE before the failed one may also flush, if its ACK comes after the QP went to ERR
      for (int k = 0; k < 8; k++) begin
        int expected;
        int status;
        expected = int'(WC_SUCCESS);
        if (second_error && k == second) expected = int'(WC_HOST_ERR);
        if (second_error && k > second) expected = int'(WC_WR_FLUSH_ERR);
        status = comp_status.exists(key(qpn, k)) ? comp_status[key(qpn, k)] : -1;
        if (status != expected && !(second_error && k == second - 1 && k >= 4 &&
                                    status == int'(WC_WR_FLUSH_ERR))) begin
          fail($sformatf(
               "QP %0d WQE %0d ended with status %0d, expected %0d", qpn, k, status, expected));
        end
      end
      if (qp_state[qpn] != int'(second_error ? QPS_ERR : QPS_RTS)) begin
        fail($sformatf("QP %0d ended in state %0d", qpn, qp_state[qpn]));
      end
      finish_phase(name);
    endtask


    // Wait up to 5,000 cycles for the segmenter to hold a QP at its full ring, and say whether
    // it did
    task automatic wait_ring_hold(input int qpn, output bit held);
      longint start;
      start = cycle;
      held  = 1'b0;
      while (!held && cycle - start < 5000) begin
        @(posedge clk);
        held = dut.u_emit.ring_wait_q && int'(dut.u_emit.qpn_q) == qpn;
      end
      // Let the started events of the ring reach the tracker model
      repeat (300) @(posedge clk);
      $display("[%0d] %s: QP %0d %s at its full ring, %0d WQEs started", cycle, phase_name, qpn,
               held ? "held" : "not held", next_start[qpn]);
    endtask

    // Post inline 32-byte Writes, so a quantum of 4,096 bytes covers 128 of them
    task automatic post_writes(input int qpn, input int count);
      for (int k = 0; k < count; k++) post_wqe(qpn, int'(WQE_OP_WRITE), 32, 1'b1, 1'b0);
      ring_doorbell(qpn, posted[qpn] & 16'hFFFF);
    endtask

    // A QP whose ACKs stop while the segmenter holds it at its full ring gets, in turn, a Modify to
    // SQD, ACK timeouts, a Modify to ERR and a reset of its row. SQD must start no new WQE, the
    // timeouts must give back and bind again every slot, ERR must flush every WQE in order, and
    // the new QP on the row must complete all its WQEs.
    task automatic phase_hold_abort(input string name);
      int qpns[$];
      int qpn;
      int started;
      bit held;
      phase_name = name;
      default_knobs();
      wqe_latency_max = 20;
      reset_all();
      pick_qpns(1, qpns);
      qpn = qpns[0];
      open_qp(qpn, 3, 4, 9);
      ack_hold_qpn = qpn;
      acks_allowed = 0;
      post_writes(qpn, 200);

      // Modify to SQD in the hold
      wait_ring_hold(qpn, held);
      started = next_start[qpn];
      send_cfg(qpn, CFG_STATE, QPS_SQD);
      acks_allowed = 1 << 20;
      repeat (3000) @(posedge clk);
      if (next_start[qpn] != started || completed[qpn] != started) begin
        fail($sformatf(
             "QP %0d in SQD: %0d WQEs started and %0d completed, %0d before the Modify",
             qpn,
             next_start[qpn],
             completed[qpn],
             started
             ));
      end

      // ACK timeouts in the hold
      acks_allowed = 0;
      send_cfg(qpn, CFG_STATE, QPS_RTS);
      post_writes(qpn, 150);
      wait_ring_hold(qpn, held);
      timeout_cycles = 300;
      repeat (1500) @(posedge clk);
      acks_allowed = 1 << 20;
      repeat (2000) @(posedge clk);
      timeout_cycles = 0;
      $display("[%0d] %s: %0d rewinds and %0d rebinds so far", cycle, name, rewinds_sent,
               rebinds_seen);

      // Modify to ERR in the hold
      acks_allowed = 0;
      post_writes(qpn, 150);
      wait_ring_hold(qpn, held);
      send_cfg(qpn, CFG_STATE, QPS_ERR);
      acks_allowed = 1 << 20;
      drain(200000);

      // Modify to RST and a new QP on the row in the hold
      open_qp(qpn, 3, 4, 9);
      acks_allowed = 0;
      post_writes(qpn, 150);
      wait_ring_hold(qpn, held);
      open_qp(qpn, 3, 4, 9);
      acks_allowed = 1 << 20;
      post_writes(qpn, 50);
      drain(200000);
      finish_phase(name);
    endtask

    // Free slots of the pool, in the free list and in the fetch ring
    function automatic int pool_free();
      return int'(dut.u_pool.free_count) + int'(dut.u_pool.ring_count_q);
    endfunction

    // QP A sends 16-byte inline Writes until it has completed 200 and at most one fetch batch of
    // the pool is free, or for 30,000 cycles, and then its ACKs stop with its ACK timer off, as
    // when its peer is gone. QP B posts eight Writes after that. A waits at its ring limit, and B
    // must still get slots and complete.
    task automatic phase_hold_pool(input string name);
      int qpns[$];
      int qpn_a;
      int qpn_b;
      int held;
      int done_a;
      longint start;
      phase_name = name;
      default_knobs();
      ack_delay = 600;
      wqe_latency_max = 20;
      reset_all();
      pick_qpns(2, qpns);
      qpn_a = qpns[0];
      qpn_b = qpns[1];
      open_qp(qpn_a, 3, 4, 10);
      open_qp(qpn_b, 3, 4, 8);
      for (int k = 0; k < 900; k++) post_wqe(qpn_a, int'(WQE_OP_WRITE), 16, 1'b1, 1'b0);
      ring_doorbell(qpn_a, posted[qpn_a]);

      // Stop A's ACKs
      start = cycle;
      while ((pool_free() > 16 || completed[qpn_a] < 200) && cycle - start < 30000) begin
        @(posedge clk);
      end
      ack_hold_qpn = qpn_a;
      acks_allowed = 0;
      repeat (1000) @(posedge clk);
      held   = PoolSlots - pool_free();
      done_a = completed[qpn_a];
      $display("[%0d] %s: QP %0d stopped after %0d of %0d WQEs, holding %0d of %0d slots", cycle,
               name, qpn_a, done_a, posted[qpn_a], held, PoolSlots);

      // B posts and must complete while A waits
      for (int k = 0; k < 8; k++) post_wqe(qpn_b, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn_b, posted[qpn_b]);
      start = cycle;
      while (completed[qpn_b] != posted[qpn_b] && cycle - start < 20000) @(posedge clk);
      $display("[%0d] %s: QP %0d completed %0d of %0d in %0d cycles beside the stopped QP %0d",
               cycle, name, qpn_b, completed[qpn_b], posted[qpn_b], cycle - start, qpn_a);
      if (completed[qpn_b] != posted[qpn_b]) begin
        fail($sformatf(
             "QP %0d got no slot while QP %0d waited at its ring limit with %0d slots",
             qpn_b,
             qpn_a,
             held
             ));
      end

      // Let A finish
      acks_allowed = 1 << 20;
      drain(400000);
      finish_phase(name);
    endtask

    // A freed slot that a live QP's tracker entry still holds bound
    task automatic check_free(input int slot);
      foreach (live_qpns[index]) begin
        int qpn;
        qpn = live_qpns[index];
        if (flushing[qpn] || reopening[qpn] ||
            !(qp_state[qpn] == int'(QPS_RTS) || qp_state[qpn] == int'(QPS_SQD))) begin
          continue;
        end
        for (int pos = 0; pos < ring[qpn].size(); pos++) begin
          if (ring[qpn][pos].bound && ring[qpn][pos].slot == slot) begin
            fail($sformatf(
                 "QP %0d WQE %0d slot %0d freed while its tracker entry is bound",
                 qpn,
                 ring[qpn][pos].idx,
                 slot
                 ));
          end
        end
      end
    endtask

    // Slots a QP holds, from the checker's owners of slots neither free nor in the fetch ring
    function automatic int held_by(input int qpn);
      int held;
      bit in_ring;
      held = 0;
      for (int slot = 0; slot < PoolSlots; slot++) begin
        if (dut.u_chk.in_free_q[slot]) continue;
        in_ring = 1'b0;
        for (int index = 0; index < int'(dut.ring_count); index++) begin
          if (int'(dut.ring_slots[index]) == slot) in_ring = 1'b1;
        end
        if (!in_ring && int'(dut.u_chk.owner_q[slot]) == qpn) held++;
      end
      return held;
    endfunction

    // Post one WQE of a stuck QP's kind: a 64-byte inline Write, a Write that stops the window
    // inside its fifth packet, a Read, or a 64-byte inline Send
    task automatic post_stuck(input int qpn, input string kind, input bit host_error);
      if (kind == "window")
        post_wqe(qpn, int'(WQE_OP_WRITE), 5 * pmtu_bytes(qpn), 1'b0, host_error);
      else if (kind == "reads") post_wqe(qpn, int'(WQE_OP_READ), 64, 1'b0, host_error);
      else if (kind == "send") post_wqe(qpn, int'(WQE_OP_SEND), 64, 1'b1, host_error);
      else post_wqe(qpn, int'(WQE_OP_WRITE), 64, 1'b1, host_error);
    endtask

    // QPs A and B, whose peers have stopped answering and whose ACK timeouts are off, stop at a
    // limit of their own kind: the full ring, the full window inside a WQE, or the Read limit.
    // A posts 300 WQEs while no QP waits for slots, and B 300 once A has fetched, which fill the
    // pool. QP C then posts 64 Writes and must complete, and A and B, which cannot send, must
    // then hold no more slots than their started WQEs and one fetch batch each. B then goes to
    // ERR and must flush in order, and A's peer answers again, so A must send every WQE it gave
    // back. In the ring case the first read of A's WQE 100, which is fetched ahead and given
    // back, fails, so WQE 100 must end with HOST_ERR, the WQEs after it flush, and of those
    // before it only the ones still in flight when it would start may flush.
    task automatic phase_give_back(input string name, input string kind);
      localparam int FirstWqes = 300;
      localparam int SecondWqes = 300;
      localparam int HealthyWqes = 64;
      localparam int ErrorWqe = 100;
      int qpns[$];
      int qpn_a;
      int qpn_b;
      int qpn_c;
      int held;
      int started;
      int flushed;
      bit host_error;
      longint start;
      phase_name = name;
      default_knobs();
      host_error_once = 1'b1;
      wqe_latency_max = 20;
      reset_all();
      pick_qpns(3, qpns);
      qpn_a = qpns[0];
      qpn_b = qpns[1];
      qpn_c = qpns[2];
      open_qp(qpn_a, 1, 2, 9);
      open_qp(qpn_b, 1, 2, 9);
      open_qp(qpn_c, 3, 4, 8);
      ack_stop_any = 1'b1;
      ack_stop[qpn_a] = 1'b1;
      ack_stop[qpn_b] = 1'b1;
      host_error = kind == "ring";

      // A fetches with no QP waiting for slots
      for (int k = 0; k < FirstWqes; k++) post_stuck(qpn_a, kind, host_error && k == ErrorWqe);
      ring_doorbell(qpn_a, posted[qpn_a]);
      start = cycle;
      while (pool_free() > 16 && cycle - start < 10000) @(posedge clk);
      repeat (2000) @(posedge clk);
      $display("[%0d] %s: QP %0d started %0d of %0d WQEs and holds %0d slots", cycle, name, qpn_a,
               next_start[qpn_a], posted[qpn_a], PoolSlots - pool_free());

      // B takes the rest of the pool
      for (int k = 0; k < SecondWqes; k++) post_stuck(qpn_b, kind, 1'b0);
      ring_doorbell(qpn_b, posted[qpn_b]);
      repeat (3000) @(posedge clk);
      $display("[%0d] %s: QPs %0d and %0d started %0d and %0d WQEs, %0d slots held", cycle, name,
               qpn_a, qpn_b, next_start[qpn_a], next_start[qpn_b], PoolSlots - pool_free());

      // C must get slots and complete while A and B wait
      for (int k = 0; k < HealthyWqes; k++) post_wqe(qpn_c, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn_c, posted[qpn_c]);
      start = cycle;
      while (completed[qpn_c] != posted[qpn_c] && cycle - start < 10000) @(posedge clk);
      $display("[%0d] %s: QP %0d completed %0d of %0d Writes in %0d cycles", cycle, name, qpn_c,
               completed[qpn_c], posted[qpn_c], cycle - start);
      if (completed[qpn_c] != posted[qpn_c]) begin
        fail($sformatf(
             "QP %0d got no slots beside QPs %0d and %0d stopped at their %s limits",
             qpn_c,
             qpn_a,
             qpn_b,
             kind
             ));
      end
      repeat (1000) @(posedge clk);
      held = PoolSlots - pool_free();
      started = next_start[qpn_a] + next_start[qpn_b];
      $display("[%0d] %s: QPs %0d and %0d hold %0d slots for %0d started WQEs", cycle, name, qpn_a,
               qpn_b, held, started);
      if (held > started + 2 * rcz_sq_pkg::FETCH_BATCH) begin
        fail($sformatf(
             "QPs %0d and %0d hold %0d slots beyond their %0d started WQEs and a batch each",
             qpn_a,
             qpn_b,
             held - started - 2 * rcz_sq_pkg::FETCH_BATCH,
             started
             ));
      end

      // B flushes, and A's peer answers again
      send_cfg(qpn_b, CFG_STATE, QPS_ERR);
      ack_stop[qpn_a] = 1'b0;
      ack_stop[qpn_b] = 1'b0;
      drain(400000);
      $display("[%0d] %s: QP %0d completed %0d of %0d WQEs, state %0d", cycle, name, qpn_a,
               completed[qpn_a], posted[qpn_a], qp_state[qpn_a]);
      flushed = 0;
      for (int k = 0; k < FirstWqes; k++) begin
        int expected;
        int status;
        status   = comp_status.exists(key(qpn_a, k)) ? comp_status[key(qpn_a, k)] : -1;
        expected = int'(WC_SUCCESS);
        if (host_error && k == ErrorWqe) expected = int'(WC_HOST_ERR);
        if (host_error && k > ErrorWqe) expected = int'(WC_WR_FLUSH_ERR);
        if (host_error && k < ErrorWqe && (flushed != 0 || k >= ErrorWqe - WQE_INFLIGHT) &&
            status == int'(WC_WR_FLUSH_ERR)) begin
          expected = status;
          flushed++;
        end
        if (status != expected) begin
          fail($sformatf(
               "QP %0d WQE %0d ended with status %0d, expected %0d", qpn_a, k, status, expected));
        end
      end
      for (int k = 0; k < SecondWqes; k++) begin
        if (!comp_status.exists(key(qpn_b, k))) begin
          fail($sformatf("QP %0d WQE %0d never completed or flushed", qpn_b, k));
        end
      end
      finish_phase(name);
    endtask

    // Silent QPs, whose ACK timeouts are off, stop at a limit of one kind (the full ring, the
    // full window inside a WQE, or the Read limit) with their started WQEs and one batch each,
    // and together fill the pool. In the idle kind they start every WQE they post, fewer than
    // WQE_INFLIGHT, and stop at no limit, and in the LSN kind a Send behind those Writes waits
    // for the LSN, which the silent peer never moves. The waiting kind fills the pool exactly
    // with idle QPs, each of which then posts one more Write and waits for a slot. As many QPs whose peers answer then post Writes in rounds,
    // more than the pool holds, so some of them wait for slots throughout, and each round must
    // complete. While they wait, every silent QP must end up holding no slot at all ("WQE pool"
    // in the interface specification). The silent peers then answer again and every WQE must
    // complete, the ones given back after they started included. No slot may be freed while
    // the tracker still holds it bound.
    task automatic phase_give_back_all(input string name, input string kind);
      localparam int Rounds = 8;
      localparam int RoundWrites = 40;
      localparam int RoundLimit = 40000;
      int qpns[$];
      int silent[$];
      int healthy[$];
      int started;
      int per_qp;
      int fill;
      int count;
      int holding;
      int round;
      bit done;
      longint start;
      phase_name = name;
      default_knobs();
      wqe_latency_max = 20;
      check_bound_frees = 1'b1;
      give_back_requests = 0;
      give_backs_taken = 0;
      reset_all();
      if (kind == "window") started = (WQE_INFLIGHT < 13) ? WQE_INFLIGHT : 13;
      else if (kind == "reads") started = 2;
      else if (kind == "idle" || kind == "lsn" || kind == "waiting")
        started = (WQE_INFLIGHT < 16) ? WQE_INFLIGHT - 1 : 15;
      else started = WQE_INFLIGHT;
      per_qp = started + rcz_sq_pkg::FETCH_BATCH;
      if (kind == "idle" || kind == "lsn" || kind == "waiting") per_qp = started;
      count = (PoolSlots + per_qp - 1) / per_qp;
      pick_qpns(2 * count, qpns);
      ack_stop_any = 1'b1;

      // The silent QPs fetch and start one after another, with no QP waiting for slots
      for (int i = 0; i < count; i++) begin
        silent.push_back(qpns[2*i]);
        healthy.push_back(qpns[2*i+1]);
        open_qp(silent[i], 1, 2, 7);
        open_qp(healthy[i], 3, 4, 8);
        ack_stop[silent[i]] = 1'b1;
        fill = (kind == "waiting" && i == count - 1) ? PoolSlots - (count - 1) * per_qp : per_qp;
        for (int k = 0; k < fill; k++) post_stuck(silent[i], kind, 1'b0);
        if (kind == "lsn") post_stuck(silent[i], "send", 1'b0);
        ring_doorbell(silent[i], posted[silent[i]]);
        repeat (400) @(posedge clk);
      end
      repeat (3000) @(posedge clk);
      $display("[%0d] %s: %0d silent QPs started %0d WQEs each and hold %0d of %0d slots", cycle,
               name, count, started, PoolSlots - pool_free(), PoolSlots);

      // Each silent QP of the waiting kind posts one more Write, for which no slot is free
      if (kind == "waiting") begin
        foreach (silent[i]) begin
          post_stuck(silent[i], kind, 1'b0);
          ring_doorbell(silent[i], posted[silent[i]]);
        end
        repeat (3000) @(posedge clk);
      end

      // The healthy QPs wait for slots round after round until no silent QP holds one
      round = 0;
      holding = count;
      while (holding != 0 && round < Rounds) begin
        foreach (healthy[i]) begin
          for (int k = 0; k < RoundWrites; k++) begin
            post_wqe(healthy[i], int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
          end
          ring_doorbell(healthy[i], posted[healthy[i]]);
        end
        start = cycle;
        done  = 1'b0;
        while (!done && cycle - start < RoundLimit) begin
          @(posedge clk);
          done = 1'b1;
          foreach (healthy[i]) if (completed[healthy[i]] != posted[healthy[i]]) done = 1'b0;
        end
        if (!done) begin
          fail($sformatf("healthy QPs did not complete round %0d in %0d cycles", round, RoundLimit
               ));
          break;
        end
        holding = 0;
        foreach (silent[i]) if (held_by(silent[i]) != 0) holding++;
        $display("[%0d] %s: round %0d done in %0d cycles, %0d silent QPs hold slots", cycle, name,
                 round, cycle - start, holding);
        round++;
      end
      foreach (silent[i]) begin
        if (held_by(silent[i]) != 0) begin
          fail($sformatf(
               "silent QP %0d still holds %0d slots after %0d rounds",
               silent[i],
               held_by(silent[i]),
               round
               ));
        end
      end
      $display("[%0d] %s: %0d give-back requests, %0d taken", cycle, name, give_back_requests,
               give_backs_taken);

      // The silent peers answer again
      foreach (silent[i]) ack_stop[silent[i]] = 1'b0;
      drain(400000);
      foreach (silent[i]) begin
        for (int k = 0; k < posted[silent[i]]; k++) begin
          int status;
          status = comp_status.exists(key(silent[i], k)) ? comp_status[key(silent[i], k)] : -1;
          if (status != int'(WC_SUCCESS)) begin
            fail($sformatf("QP %0d WQE %0d ended with status %0d", silent[i], k, status));
          end
        end
      end
      finish_phase(name);
    endtask

    // The give-back list's head must not hold up the QPs behind it. Silent QP W stops at its
    // ring holding 120 slots and is listed, then silent QP A does the same behind it, and the
    // pool is nearly full. W's peer then answers and W posts more Writes, so W leaves its ring
    // and waits for slots to fetch further ahead, the only QP that waits. A, which holds more
    // than one batch of WQEs it has not started, must then give them back ("WQE pool" in the
    // interface specification).
    task automatic phase_give_back_head(input string name);
      localparam int FirstWqes = 120;
      localparam int MoreWqes = 600;
      int qpns[$];
      int qpn_a;
      int qpn_w;
      int limit;
      longint start;
      phase_name = name;
      default_knobs();
      wqe_latency_max = 20;
      reset_all();
      pick_qpns(2, qpns);
      qpn_w = qpns[0];
      qpn_a = qpns[1];
      open_qp(qpn_w, 3, 4, 10);
      open_qp(qpn_a, 3, 4, 10);
      ack_stop_any = 1'b1;
      ack_stop[qpn_w] = 1'b1;
      ack_stop[qpn_a] = 1'b1;
      for (int k = 0; k < FirstWqes; k++) post_wqe(qpn_w, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn_w, posted[qpn_w]);
      repeat (2000) @(posedge clk);
      for (int k = 0; k < FirstWqes; k++) post_wqe(qpn_a, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn_a, posted[qpn_a]);
      repeat (2000) @(posedge clk);
      $display("[%0d] %s: QPs %0d and %0d hold %0d and %0d slots", cycle, name, qpn_w, qpn_a,
               held_by(qpn_w), held_by(qpn_a));

      // W goes on and waits for slots alone
      ack_stop[qpn_w] = 1'b0;
      for (int k = 0; k < MoreWqes; k++) post_wqe(qpn_w, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn_w, posted[qpn_w]);
      limit = next_start[qpn_a] + rcz_sq_pkg::FETCH_BATCH;
      start = cycle;
      while (held_by(qpn_a) > limit && cycle - start < 5000) @(posedge clk);
      $display("[%0d] %s: QP %0d holds %0d slots for %0d started WQEs while QP %0d waits", cycle,
               name, qpn_a, held_by(qpn_a), next_start[qpn_a], qpn_w);
      if (held_by(qpn_a) > limit) begin
        fail($sformatf(
             "QP %0d keeps %0d slots beyond its started WQEs and a batch behind QP %0d",
             qpn_a,
             held_by(qpn_a) - limit,
             qpn_w
             ));
      end
      ack_stop[qpn_a] = 1'b0;
      drain(400000);
      finish_phase(name);
    endtask

    // Hold the tracker's start port once a start or give-back request of a QP is at its head.
    // A tracker with full outputs takes no response either, so the ACKs wait too, or the tracker
    // model would drop the ACKs of WQEs whose starts it has not seen.
    task automatic hold_start(input int qpn, input bit give_back, input string what);
      longint start;
      // Change the port's hold away from the sampling edge
      @(negedge clk);
      start_hold_qpn = qpn;
      start_hold_give_back = give_back;
      start_hold_on = 1'b1;
      ack_hold = 1'b1;
      acks_allowed = 0;
      start = cycle;
      while (!start_hold_match && cycle - start < 30000) @(posedge clk);
      if (!start_hold_match) begin
        fail($sformatf("test setup: no %s of QP %0d reached the tracker's start port", what, qpn));
      end else begin
        $display("[%0d] %s: %s of QP %0d held at the tracker's start port", cycle, phase_name,
                 what, qpn);
      end
      repeat (200) @(posedge clk);
    endtask

    // A change into ERR must be taken within a bound while the start port stays held
    task automatic bounded_err(input int qpn, input int limit);
      bit taken;
      longint start;
      taken = 1'b0;
      start = cycle;
      fork
        begin
          send_cfg(qpn, CFG_STATE, QPS_ERR);
          taken = 1'b1;
        end
      join_none
      while (!taken && cycle - start < limit) @(posedge clk);
      if (taken) begin
        $display("[%0d] %s: change of QP %0d into ERR taken in %0d cycles, start port held", cycle,
                 phase_name, qpn, cycle - start);
      end else begin
        fail($sformatf("change of QP %0d into ERR not taken in %0d cycles while the start port is held",
                       qpn, limit));
      end
      @(negedge clk);
      start_hold_on = 1'b0;
      ack_hold = 1'b0;
      wait (taken);
    endtask

    // The tracker holds its start port while a start of QP A, and in a second round a give-back
    // request of silent QP B, waits at its head, as it does while its outputs are full. "Command
    // engine" in the architecture lets no owner hold a change into ERR for room at its outputs,
    // so each change into ERR must be taken within 64 cycles while the port is held. Every WQE of
    // both QPs must then complete or flush once, in order.
    task automatic phase_bcast_hold(input string name);
      localparam int SenderWqes = 200;
      localparam int StuckWqes = 300;
      localparam int WaiterWqes = 2000;
      localparam int TakeLimit = 64;
      int qpns[$];
      int qpn_a;
      int qpn_b;
      int qpn_w;
      longint start;
      phase_name = name;
      default_knobs();
      wqe_latency_max = 20;
      late_flush_starts = 0;
      reset_all();
      pick_qpns(3, qpns);
      qpn_a = qpns[0];
      qpn_b = qpns[1];
      qpn_w = qpns[2];

      // A's start waits at the port
      open_qp(qpn_a, 3, 4, 9);
      for (int k = 0; k < SenderWqes; k++) post_wqe(qpn_a, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn_a, posted[qpn_a]);
      hold_start(qpn_a, 1'b0, "start");
      bounded_err(qpn_a, TakeLimit);
      drain(400000);

      // Silent B fills the pool while no QP waits, then W waits for slots
      open_qp(qpn_b, 1, 2, 9);
      open_qp(qpn_w, 3, 4, 12);
      ack_stop_any = 1'b1;
      ack_stop[qpn_b] = 1'b1;
      for (int k = 0; k < StuckWqes; k++) post_stuck(qpn_b, "ring", 1'b0);
      ring_doorbell(qpn_b, posted[qpn_b]);
      start = cycle;
      while (pool_free() > 16 && cycle - start < 10000) @(posedge clk);
      repeat (1000) @(posedge clk);
      $display("[%0d] %s: QP %0d started %0d WQEs and holds %0d slots", cycle, name, qpn_b,
               next_start[qpn_b], held_by(qpn_b));
      for (int k = 0; k < WaiterWqes; k++) post_wqe(qpn_w, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn_w, posted[qpn_w]);

      // B's give-back request waits at the port
      hold_start(qpn_b, 1'b1, "give-back request");
      bounded_err(qpn_b, TakeLimit);
      ack_stop[qpn_b] = 1'b0;
      drain(400000);
      $display("[%0d] %s: %0d starts flushed after the ring", cycle, name, late_flush_starts);
      finish_phase(name);
    endtask

    // The tracker holds its start port at a group of QP A's flush hand-over, and QP B's
    // hand-over waits in the flush unit's job queue behind it. B is then created again 256 times,
    // so its generation comes round to the one its queued job carries. "Generations and stale
    // events" in the architecture has the row reset mark the queued job, so no flush entry of B's
    // old life may reach the tracker once the port is free, and B's new WQEs must complete.
    task automatic phase_flush_queue_wrap(input string name);
      localparam int HandoverWqes = 200;
      localparam int Resets = 256;
      localparam int NewWqes = 20;
      int qpns[$];
      int qpn_a;
      int qpn_b;
      int queued_gen;
      longint start;
      bit queued;
      phase_name = name;
      default_knobs();
      reset_all();
      pick_qpns(2, qpns);
      qpn_a = qpns[0];
      qpn_b = qpns[1];
      open_qp(qpn_a, 3, 4, 9);
      open_qp(qpn_b, 3, 4, 9);

      // Post in SQD, where nothing starts
      send_cfg(qpn_a, CFG_STATE, QPS_SQD);
      send_cfg(qpn_b, CFG_STATE, QPS_SQD);
      for (int k = 0; k < HandoverWqes; k++) begin
        post_wqe(qpn_a, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
        post_wqe(qpn_b, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      end
      ring_doorbell(qpn_a, posted[qpn_a]);
      ring_doorbell(qpn_b, posted[qpn_b]);

      // Stop A's hand-over at the port
      send_cfg(qpn_a, CFG_STATE, QPS_ERR);
      hold_start(qpn_a, 1'b0, "flush hand-over group");

      // Queue B's hand-over behind it
      send_cfg(qpn_b, CFG_STATE, QPS_ERR);
      start = cycle;
      queued = 1'b0;
      while (!queued && cycle - start < 5000) begin
        @(posedge clk);
        queued = dut.u_flush.active_q && int'(dut.u_flush.job_q.qpn) == qpn_a &&
            dut.u_flush.job_pop_valid && int'(dut.u_flush.job_pop.qpn) == qpn_b;
      end
      if (!queued) begin
        fail($sformatf("test setup: no hand-over of QP %0d waits behind QP %0d's", qpn_b, qpn_a));
      end
      queued_gen = int'(dut.u_flush.job_pop.gen);
      $display("[%0d] %s: hand-over of QP %0d, generation %0d, queued behind QP %0d's", cycle,
               name, qpn_b, queued_gen, qpn_a);

      // Bring B's generation round while the port stays held
      for (int n = 0; n < Resets; n++) open_qp(qpn_b, 3, 4, 9);
      queued = dut.u_flush.job_pop_valid && int'(dut.u_flush.job_pop.qpn) == qpn_b &&
          int'(dut.u_flush.job_pop.gen) == qp_gen[qpn_b];
      if (!queued || !start_hold_match) begin
        fail($sformatf("test setup: QP %0d's old hand-over no longer waits with generation %0d",
                       qpn_b, qp_gen[qpn_b]));
      end
      $display("[%0d] %s: QP %0d created %0d times, generation %0d again", cycle, name, qpn_b,
               Resets, qp_gen[qpn_b]);

      // Free the port, then B's new life posts
      watch_flush_qpn = qpn_b;
      @(negedge clk);
      start_hold_on = 1'b0;
      ack_hold = 1'b0;
      for (int k = 0; k < NewWqes; k++) post_wqe(qpn_b, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn_b, posted[qpn_b]);
      drain(400000);
      $display("[%0d] %s: %0d flush entries of QP %0d reached the tracker as current", cycle, name,
               watch_flushes, qpn_b);
      if (watch_flushes != 0) begin
        fail($sformatf("%0d flush entries of QP %0d's old life reached the tracker as current",
                       watch_flushes, qpn_b));
      end
      for (int k = 0; k < NewWqes; k++) begin
        if (!comp_status.exists(key(qpn_b, k)) || comp_status[key(qpn_b, k)] != int'(WC_SUCCESS)) begin
          fail($sformatf("QP %0d WQE %0d of the new life did not complete with SUCCESS", qpn_b, k));
        end
      end
      finish_phase(name);
    endtask

    // A give-back request must reach the tracker within a few releases of its QP, whatever the
    // flush hand-overs ahead of it. QPs Y and Z, each with 16,384 WQEs posted in SQD, move to
    // ERR, and their hand-overs then hold the tracker's start port for thousands of cycles. Silent
    // QP A, stopped at its ring while W waits for slots, gives back its unstarted WQEs and then
    // asks the tracker for a give-back of its started ones. Once that request is due, A's ACK
    // timer gives back A's slots every 500 cycles, and the request must reach the tracker fewer
    // than 8 releases after it was sent ("WQE pool" in the architecture).
    task automatic phase_give_back_lag(input string name);
      localparam int StuckWqes = 300;
      localparam int FlushWqes = 16384;
      localparam int WaiterWqes = 2000;
      localparam int Timeout = 500;
      int qpns[$];
      int qpn_a;
      int qpn_w;
      int qpn_y;
      int qpn_z;
      longint start;
      phase_name = name;
      default_knobs();
      wqe_latency_max = 20;
      give_back_requests = 0;
      give_backs_taken = 0;
      reset_all();
      pick_qpns(4, qpns);
      qpn_a = qpns[0];
      qpn_w = qpns[1];
      qpn_y = qpns[2];
      qpn_z = qpns[3];
      open_qp(qpn_a, 1, 2, 9);
      open_qp(qpn_w, 3, 4, 12);
      open_qp(qpn_y, 3, 4, 15);
      open_qp(qpn_z, 3, 4, 15);
      ack_stop_any = 1'b1;
      ack_stop[qpn_a] = 1'b1;

      // A fills the pool while no QP waits
      for (int k = 0; k < StuckWqes; k++) post_stuck(qpn_a, "ring", 1'b0);
      ring_doorbell(qpn_a, posted[qpn_a]);
      start = cycle;
      while (pool_free() > 16 && cycle - start < 10000) @(posedge clk);
      repeat (1000) @(posedge clk);
      $display("[%0d] %s: QP %0d started %0d WQEs and holds %0d slots", cycle, name, qpn_a,
               next_start[qpn_a], held_by(qpn_a));

      // Y and Z post in SQD, where nothing starts
      send_cfg(qpn_y, CFG_STATE, QPS_SQD);
      send_cfg(qpn_z, CFG_STATE, QPS_SQD);
      for (int k = 0; k < FlushWqes; k++) begin
        post_wqe(qpn_y, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
        post_wqe(qpn_z, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      end
      ring_doorbell(qpn_y, posted[qpn_y]);
      ring_doorbell(qpn_z, posted[qpn_z]);

      // W waits for slots, so A gives back, and Y and Z hand their WQEs over
      lag_qpn = qpn_a;
      for (int k = 0; k < WaiterWqes; k++) post_wqe(qpn_w, int'(WQE_OP_WRITE), 64, 1'b1, 1'b0);
      ring_doorbell(qpn_w, posted[qpn_w]);
      send_cfg(qpn_y, CFG_STATE, QPS_ERR);
      send_cfg(qpn_z, CFG_STATE, QPS_ERR);
      start = cycle;
      while (held_by(qpn_a) > WQE_INFLIGHT + rcz_sq_pkg::FETCH_BATCH && cycle - start < 10000) begin
        @(posedge clk);
      end
      $display("[%0d] %s: QP %0d gave back its unstarted WQEs and holds %0d slots", cycle, name,
               qpn_a, held_by(qpn_a));
      if (held_by(qpn_a) > WQE_INFLIGHT + rcz_sq_pkg::FETCH_BATCH) begin
        fail($sformatf("QP %0d gave nothing back while QP %0d waited", qpn_a, qpn_w));
      end

      // The second give-back is due 4 ticks later, and A's timer then releases
      repeat (2500) @(posedge clk);
      lag_from = releases[qpn_a];
      timeout_cycles = Timeout;
      start = cycle;
      while (lag_seen == 0 && cycle - start < 100000) @(posedge clk);
      $display("[%0d] %s: QP %0d took %0d releases, %0d give-back requests reached the tracker",
               cycle, name, qpn_a, releases[qpn_a], lag_seen);
      if (lag_seen == 0) fail($sformatf("QP %0d sent no give-back request", qpn_a));

      // A's peer answers again and everything ends
      timeout_cycles = 0;
      ack_stop[qpn_a] = 1'b0;
      drain(1000000);
      for (int k = 0; k < StuckWqes; k++) begin
        if (!comp_status.exists(key(qpn_a, k)) || comp_status[key(qpn_a, k)] != int'(WC_SUCCESS)) begin
          fail($sformatf("QP %0d WQE %0d did not complete with SUCCESS", qpn_a, k));
        end
      end
      finish_phase(name);
    endtask

  endclass

  tb_steps steps;

  // Make the steps in the clock's process, which draws no random numbers, so that every other
  // process keeps the draws it made when the steps were module tasks
  initial begin
    steps = new();
    clk   = 1'b0;
  end
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Cycle model
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Optional trace of one QP for debugging: +trace=QPN
  int trace_qpn;
  initial if (!$value$plusargs("trace=%d", trace_qpn)) trace_qpn = -1;
  always @(posedge clk) begin
    if (trace_qpn >= 0 && rst_n) begin
      if (dut.mod_valid && int'(dut.stage_s2_q.op.qpn) == trace_qpn) begin
        $display(
            "[%0d] trace op %s sched %0d park %0d send %0d/%0d psn %0h fetch %0d pi %0d start %0d oi %0d una %0h epoch %0d slotv %0d",
            cycle, dut.stage_s2_q.op.kind.name(), dut.mod_row_new.sched, dut.mod_row_new.park,
            dut.mod_row_new.send_wqe, dut.mod_row_new.send_offset, dut.mod_row_new.next_psn,
            dut.mod_row_new.fetch_idx, dut.mod_row_new.pi, dut.mod_row_new.started_end,
            dut.mod_row_new.oldest_incomplete, dut.mod_row_new.una, dut.mod_row_new.epoch,
            dut.mod_row_new.send_slot_valid);
        $display(
            "[%0d] trace pushes active %0d visit %0d load %0d rewind %0d slot_wait %0d walk %0d/%0d+%0d %0d/%0d+%0d head %0d/%0d known %0d busy %0d slot %0d tail %0d",
            cycle, dut.active_push, dut.visit_push, dut.load_valid, dut.rewind_push,
            dut.slot_wait_push, dut.walk_push.first.valid, dut.walk_push.first.start,
            dut.walk_push.first.count, dut.walk_push.second.valid, dut.walk_push.second.start,
            dut.walk_push.second.count, dut.mod_row_new.head_wqe, dut.mod_row_new.head_slot,
            dut.mod_row_new.head_known, dut.mod_row_new.walk_busy, dut.mod_row_new.send_slot,
            dut.mod_row_new.tail_slot);
      end
      if (sched_build_new_valid && build_sched_new_ready && int'(sched_build_new_desc.qpn) == trace_qpn)
        $display(
            "[%0d] trace new psn %0h epoch %0d op %0h",
            cycle,
            sched_build_new_desc.psn,
            sched_build_new_desc.epoch,
            sched_build_new_desc.opcode
        );
      if (sched_build_retx_valid && build_sched_retx_ready && int'(sched_build_retx_desc.qpn) == trace_qpn)
        $display(
            "[%0d] trace retx psn %0h epoch %0d op %0h",
            cycle,
            sched_build_retx_desc.psn,
            sched_build_retx_desc.epoch,
            sched_build_retx_desc.opcode
        );
      if (sched_build_epoch_valid && int'(sched_build_epoch.qpn) == trace_qpn)
        $display("[%0d] trace epoch %0d", cycle, sched_build_epoch.epoch);
      if (retx_sched_rewind_valid && sched_retx_rewind_ready && int'(retx_sched_rewind.qpn) == trace_qpn)
        $display(
            "[%0d] trace rewind %s wqe %0d psn %0h offset %0d slot %0d",
            cycle,
            retx_sched_rewind.reason.name(),
            retx_sched_rewind.wqe_idx,
            retx_sched_rewind.psn,
            retx_sched_rewind.packet_offset,
            retx_sched_rewind.slot
        );
      if (retx_sched_progress_valid && sched_retx_progress_ready && int'(retx_sched_progress.qpn) == trace_qpn)
        $display(
            "[%0d] trace progress una %0h oi %0d rnr %0d lsn %0h",
            cycle,
            retx_sched_progress.oldest_unacked_psn,
            retx_sched_progress.oldest_incomplete,
            retx_sched_progress.rnr_wait,
            retx_sched_progress.lsn
        );
      if (dut.u_emit.take && int'(dut.u_emit.ld_q.qpn) == trace_qpn)
        $display(
            "[%0d] trace take rewind %0d halt %0d",
            cycle,
            dut.u_emit.ld_q.rewind_visit,
            dut.u_emit.ld_q.halt
        );
      if (dut.u_emit.action == 1 && int'(dut.u_emit.qpn_q) == trace_qpn)
        $display(
            "[%0d] trace end %s slot %0d valid %0d state %0d data %0d wqe %0d fetch %0d",
            cycle,
            dut.u_emit.end_reason.name(),
            dut.u_emit.ctx_q.send_slot,
            dut.u_emit.ctx_q.send_slot_valid,
            dut.u_emit.pool_emit_state,
            dut.u_emit.data_valid_q,
            dut.u_emit.ctx_q.send_wqe,
            dut.u_emit.ctx_q.fetch_idx
        );
      if (sched_retx_start_valid && retx_sched_start_ready && int'(sched_retx_start.qpn) == trace_qpn)
        $display(
            "[%0d] trace start count %0d first %0d rebind %0d flush %0d",
            cycle,
            sched_retx_start.count,
            sched_retx_start.entries[0].wqe_idx,
            sched_retx_start.rebind,
            sched_retx_start.flush
        );
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !model_on) begin
      build_sched_new_ready <= 1'b0;
      build_sched_retx_ready <= 1'b0;
      dma_sched_pay_req_ready <= 1'b0;
      dma_sched_retx_pay_req_ready <= 1'b0;
      start_ready_draw <= 1'b0;
      dma_sched_wqe_req_ready <= 1'b0;
      dma_sched_wqe_beat_valid <= 1'b0;
      retx_sched_progress_valid <= 1'b0;
      retx_sched_rewind_valid <= 1'b0;
      retx_sched_flushed_valid <= 1'b0;
      csr_sched_event_ready <= 1'b1;
      qpc_sched_err_ready <= 1'b1;
    end else begin
      // Epoch updates first, so a descriptor of the new epoch counts
      if (sched_build_epoch_valid) begin
        sink_epoch[int'(sched_build_epoch.qpn)]  = int'(sched_build_epoch.epoch);
        epoch_moved[int'(sched_build_epoch.qpn)] = 1'b1;
      end

      // Builder sink
      if (sched_build_retx_valid && build_sched_retx_ready) begin
        if (order_on) order_retx_qpn.push_back(int'(sched_build_retx_desc.qpn));
        steps.check_descriptor(sched_build_retx_desc, 1'b1, sched_build_retx_stale);
        retx_descs.push_back(sched_build_retx_desc);
        retx_marks.push_back(sched_build_retx_stale);
      end
      if (sched_build_new_valid && build_sched_new_ready) begin
        if (order_on)
          steps.record_request(int'(sched_build_new_desc.qpn), int'(sched_build_new_desc.epoch),
                               sched_build_new_stale);
        steps.check_descriptor(sched_build_new_desc, 1'b0, sched_build_new_stale);
        new_descs.push_back(sched_build_new_desc);
        new_marks.push_back(sched_build_new_stale);
        if (measure_start_lag) begin
          longint packet_key;
          packet_key = steps.key(int'(sched_build_new_desc.qpn), int'(sched_build_new_desc.psn));
          if (!first_packet_cycle.exists(packet_key)) first_packet_cycle[packet_key] = cycle;
        end
      end
      if (sched_dma_pay_req_valid && dma_sched_pay_req_ready) new_pays.push_back(sched_dma_pay_req);
      if (sched_dma_retx_pay_req_valid && dma_sched_retx_pay_req_ready) begin
        retx_pays.push_back(sched_dma_retx_pay_req);
      end
      steps.pair_payloads(new_descs, new_marks, new_pays, "request payload");
      steps.pair_payloads(retx_descs, retx_marks, retx_pays, "retransmit payload");

      // A slot the scheduler frees must not be bound in the tracker, which may still read it
      if (check_bound_frees && dut.walk_pool_valid && dut.pool_walk_ready) begin
        steps.check_free(int'(dut.walk_pool_slot));
      end

      // Tracker inputs
      if (sched_retx_start_valid && retx_sched_start_ready) begin
        if (measure_start_lag) steps.check_start_lag(sched_retx_start);
        steps.tracker_start(sched_retx_start);
      end
      if (retx_sched_progress_valid && sched_retx_progress_ready &&
          int'(retx_sched_progress.gen) == qp_gen[int'(retx_sched_progress.qpn)]) begin
        int qpn;
        qpn = int'(retx_sched_progress.qpn);
        // Only a QP that waits for nothing but its ring counts, so no WQE read may be pending
        if (((next_start[qpn] - oi_sent[qpn]) & 16'hFFFF) >= WQE_INFLIGHT && wqe_reads.size() == 0 &&
            int'(retx_sched_progress.oldest_incomplete) != oi_sent[qpn]) begin
          ring_block_progress[qpn] = cycle;
        end
        una_sent[qpn] = int'(retx_sched_progress.oldest_unacked_psn);
        oi_sent[qpn]  = int'(retx_sched_progress.oldest_incomplete);
        while ((told_end[qpn] & 16'hFFFF) != oi_sent[qpn] && told_end[qpn] < next_start[qpn]) begin
          told_complete[steps.key(qpn, told_end[qpn])] = cycle;
          told_end[qpn]++;
        end
        lsn_sent[qpn] = int'(retx_sched_progress.lsn);
        reads_done_sent[qpn] += int'(retx_sched_progress.completed_reads);
      end
      if (sched_csr_event_valid && csr_sched_event_ready) begin
        events_seen++;
        if (sched_csr_event.event_type != EV_SQ_DB_REFUSED) steps.fail("unexpected event type");
      end
      if (sched_csr_db_refused) refused_strobes++;
      if (sched_csr_stale_event) stale_strobes++;
      if (sched_qpc_err_valid && qpc_sched_err_ready) begin
        err_events_seen++;
        err_reports.push_back(sched_qpc_err);
      end

      // Handshakes of the tracker outputs
      if (retx_sched_progress_valid && sched_retx_progress_ready) retx_sched_progress_valid <= 1'b0;
      if (retx_sched_rewind_valid && sched_retx_rewind_ready) retx_sched_rewind_valid <= 1'b0;
      if (retx_sched_flushed_valid && sched_retx_flushed_ready) retx_sched_flushed_valid <= 1'b0;

      // Link and peer
      while (link_queue.size() != 0 && link_queue[0].due <= cycle) begin
        steps.peer_packet(link_queue.pop_front());
      end
      if (ack_hold_qpn >= 0 || ack_stop_any) begin
        // Hold back one QP's acknowledgements, and keep those of stopped peers
        for (int index = 0; index < ack_queue.size(); index++) begin
          ack_t ack;
          ack = ack_queue[index];
          if (ack.due > cycle) break;
          // A hold of every QP's acknowledgements
          if (ack_hold && ack_hold_qpn < 0) break;
          if (ack_stop[ack.qpn]) continue;
          if (ack.qpn == ack_hold_qpn) begin
            if (acks_allowed == 0) continue;
            acks_allowed--;
          end
          ack_queue.delete(index);
          index--;
          steps.tracker_ack(ack);
        end
      end else begin
        while (ack_queue.size() != 0 && ack_queue[0].due <= cycle && (!ack_hold || acks_allowed > 0))
        begin
          if (ack_hold) acks_allowed--;
          steps.tracker_ack(ack_queue.pop_front());
        end
      end
      steps.tracker_timers();
      steps.tracker_flush();

      // Tracker outputs
      if (!(retx_sched_progress_valid && !sched_retx_progress_ready) &&
          stale_progress_queue.size() != 0) begin
        retx_sched_progress <= stale_progress_queue.pop_front();
        retx_sched_progress_valid <= 1'b1;
      end else if (!(retx_sched_progress_valid && !sched_retx_progress_ready) && progress_queue.size() != 0)
      begin
        int qpn;
        progress_t p;
        qpn = progress_queue.pop_front();
        progress_pending[qpn] = 1'b0;
        p = '0;
        p.qpn = qpn_t'(qpn);
        p.gen = gen_t'(qp_gen[qpn]);
        p.oldest_unacked_psn = wire_psn_t'(una[qpn]);
        p.oldest_incomplete = wqe_idx_t'(completed[qpn]);
        p.oldest_packet_offset = (ring[qpn].size() != 0) ?
            24'(steps.pdiff(una[qpn], ring[qpn][0].first_psn)) : '0;
        p.completed_reads = 7'(progress_reads[qpn]);
        p.lsn = msn_t'(lsn[qpn]);
        p.rnr_wait = rnr_wait[qpn];
        p.bind_epoch = epoch_t'(bind_epoch[qpn]);
        p.idle = ring[qpn].size() == 0;
        progress_reads[qpn] = 0;
        // Drop the old life's state, which would carry the new generation
        if (!reopening[qpn]) begin
          retx_sched_progress <= p;
          retx_sched_progress_valid <= 1'b1;
        end
      end
      if (!(retx_sched_rewind_valid && !sched_retx_rewind_ready) && rewind_queue.size() != 0 &&
          !rewind_hold) begin
        retx_sched_rewind <= rewind_queue.pop_front();
        retx_sched_rewind_valid <= 1'b1;
      end
      if (!(retx_sched_flushed_valid && !sched_retx_flushed_ready) && flushed_queue.size() != 0)
      begin
        int qpn;
        qpn = flushed_queue.pop_front();
        retx_sched_flushed_qpn   <= qpn_t'(qpn);
        retx_sched_flushed_gen   <= gen_t'(qp_gen[qpn]);
        retx_sched_flushed_valid <= !reopening[qpn];
      end

      // Backpressure
      if (sink_hold) begin
        build_sched_new_ready  <= 1'b0;
        build_sched_retx_ready <= 1'b0;
      end else if (sink_paced) begin
        if ((sched_build_new_valid && build_sched_new_ready) ||
            (sched_build_retx_valid && build_sched_retx_ready)) begin
          sink_gap = sink_pace_cycles - 1;
        end else if (sink_gap != 0) begin
          sink_gap--;
        end
        build_sched_new_ready <= sink_gap == 0 && !((sched_build_new_valid && build_sched_new_ready) ||
                                                    (sched_build_retx_valid && build_sched_retx_ready));
        build_sched_retx_ready <= sink_gap == 0 &&
            !((sched_build_new_valid && build_sched_new_ready) ||
              (sched_build_retx_valid && build_sched_retx_ready));
      end else begin
        build_sched_new_ready  <= $urandom_range(0, 99) < sink_ready_percent;
        build_sched_retx_ready <= $urandom_range(0, 99) < sink_ready_percent;
      end
      dma_sched_pay_req_ready <= $urandom_range(0, 99) < pay_ready_percent;
      dma_sched_retx_pay_req_ready <= $urandom_range(0, 99) < pay_ready_percent;
      start_ready_draw <= $urandom_range(0, 99) < start_ready_percent;
      csr_sched_event_ready <= $urandom_range(0, 3) != 0;
      qpc_sched_err_ready <= $urandom_range(0, 3) != 0;

      // Host SQ reads
      if (sched_dma_wqe_req_valid && dma_sched_wqe_req_ready) begin
        wqe_read_t r;
        r.addr = sched_dma_wqe_req.addr;
        r.beats = int'(sched_dma_wqe_req.length) / 64;
        r.sent = 0;
        r.tag = int'(sched_dma_wqe_req.tag);
        r.error_from = -1;
        r.error_line = -1;
        r.due = cycle + $urandom_range(wqe_latency_min, wqe_latency_max);
        // A slow one-shot error belongs to the first read of its line, answered late
        if (host_error_slow != 0) begin
          for (int beat = 0; beat < r.beats; beat++) begin
            longint line;
            line = longint'(r.addr >> 6) + beat;
            if (r.error_line < 0 && host_error_lines.exists(line)) begin
              r.error_line = line;
              r.due += host_error_slow;
              host_error_lines.delete(line);
              host_error_fired[line] = 1'b1;
            end
          end
        end
        qp_wqe_reads[int'(sched_dma_wqe_req.addr[24+:QPN_W])]++;
        steps.check_sq_read(sched_dma_wqe_req.addr, int'(sched_dma_wqe_req.length));
        if (sched_dma_wqe_req.addr[6:0] != 7'd0 || sched_dma_wqe_req.length == '0 ||
            sched_dma_wqe_req.length > 13'd2048 || sched_dma_wqe_req.length[6:0] != 7'd0) begin
          steps.fail($sformatf(
                     "bad WQE read %0h/%0d", sched_dma_wqe_req.addr, sched_dma_wqe_req.length));
        end
        wqe_reads.push_back(r);
      end
      dma_sched_wqe_req_ready <= $urandom_range(0, 99) < wqe_req_ready_percent;
      if (!(dma_sched_wqe_beat_valid && !sched_dma_wqe_beat_ready)) begin
        int ready_reads[$];
        ready_reads.delete();
        dma_sched_wqe_beat_valid <= 1'b0;
        for (int index = 0; index < wqe_reads.size(); index++) begin
          if (wqe_reads[index].due <= cycle) ready_reads.push_back(index);
        end
        if (ready_reads.size() != 0 && $urandom_range(0, 99) >= wqe_beat_gap_percent) begin
          int pick;
          dma_rd_beat_t beat;
          longint line;
          pick = ready_reads[$urandom_range(0, ready_reads.size()-1)];
          line = longint'(wqe_reads[pick].addr >> 6) + wqe_reads[pick].sent;
          beat.data = host_mem.exists(line) ? host_mem[line] : {16{32'hDEADBEEF}};
          beat.tag = 16'(wqe_reads[pick].tag);
          beat.beat = 6'(wqe_reads[pick].sent);
          beat.last = wqe_reads[pick].sent == wqe_reads[pick].beats - 1;
          beat.error = 1'b0;
          // A one-shot error answers only the first read of its line. As in the read DMA, a
          // beat carries only its own error.
          if (line == wqe_reads[pick].error_line) begin
            wqe_reads[pick].error_from = wqe_reads[pick].sent;
            beat.error = 1'b1;
          end else if (host_error_lines.exists(line)) begin
            wqe_reads[pick].error_from = wqe_reads[pick].sent;
            beat.error = 1'b1;
            if (host_error_once) begin
              host_error_lines.delete(line);
              host_error_fired[line] = 1'b1;
            end
          end else if (host_error_fired.exists(line) && wqe_reads[pick].error_from < 0) begin
            error_refetches++;
          end
          dma_sched_wqe_beat <= beat;
          dma_sched_wqe_beat_valid <= 1'b1;
          wqe_reads[pick].sent++;
          if (wqe_reads[pick].sent == wqe_reads[pick].beats) wqe_reads.delete(pick);
        end
      end
    end
  end

  initial begin
    int qps_perf;
    string only;
    errors = 0;
    cycle = 0;
    model_on = 1'b0;
    rst_n = 1'b0;
    packets_sent = 0;
    packets_stale = 0;
    marked_new = 0;
    marked_retx = 0;
    starts_seen = 0;
    rebinds_seen = 0;
    stale_rebinds = 0;
    stale_starts = 0;
    flushes_seen = 0;
    rewinds_sent = 0;
    give_back_requests = 0;
    give_backs_taken = 0;
    events_seen = 0;
    refused_strobes = 0;
    stale_strobes = 0;
    address_checks = 0;
    measure_latency = 1'b0;
    measure_start_lag = 1'b0;
    for (int qpn = 0; qpn < NUM_QP; qpn++) qp_gen[qpn] = 0;
    steps.default_knobs();
    qps_perf = (NUM_QP - 2 < 256) ? NUM_QP - 2 : 256;
    if (!$value$plusargs("phase=%s", only)) only = "all";
    if (only == "all" || only == "basic") begin
      steps.phase_basic(1, 40, "basic_one_qp");
      steps.phase_basic(8, 60, "basic_8qp");
    end
    if (only == "all" || only == "many") steps.phase_many("many_qps");
    if (only == "all" || only == "limits") steps.phase_limits("limits");
    if (only == "all" || only == "credits") steps.phase_credits("credits");
    if (only == "all" || only == "fetch_error_once")
      steps.phase_fetch_error_once("fetch_error_once");
    // Run alone by dv/unit/sq_fetch_giveback
    if (only == "fetch_error_giveback") steps.phase_fetch_error_giveback("fetch_error_giveback");
    if (only == "all" || only == "faults") begin
      steps.phase_faults("seq_naks", 20, 0, 6);
      steps.phase_faults("rnr_timeouts", 15, 60, 6);
    end
    if (only == "all" || only == "stale_binds") steps.phase_stale_binds("stale_binds");
    if (only == "all" || only == "sqd") steps.phase_sqd("sqd");
    if (only == "all" || only == "pool") steps.phase_pool_pressure("pool_pressure");
    if (only == "all" || only == "flush") steps.phase_flush("err_flush");
    if (only == "all" || only == "err_release") steps.phase_err_release("err_release");
    if (only == "all" || only == "err_after_release")
      steps.phase_err_after_release("err_after_release");
    if (only == "all" || only == "bad") steps.phase_bad("bad_wqe");
    if (only == "all" || only == "doorbells") steps.phase_doorbells("doorbells");
    if (only == "all" || only == "visit_merge") steps.phase_visit_merge("visit_merge");
    if (only == "all" || only == "row_reset") steps.phase_row_reset("row_reset");
    if (only == "all" || only == "epoch_wrap") steps.phase_epoch_wrap("epoch_wrap");
    if (only == "all" || only == "stale_rewind") steps.phase_stale_rewind("stale_rewind");
    if (only == "all" || only == "late_release") begin
      steps.phase_late_release("late_release_in_wqe", 1);
      steps.phase_late_release("late_release_past_wqe", 6);
    end
    if (only == "all" || only == "late_complete") steps.phase_late_complete("late_complete");
    if (only == "all" || only == "rnr_overtake") steps.phase_rnr_overtake("rnr_overtake");
    if (only == "all" || only == "reset") steps.phase_reset("unit_reset");
    if (only == "all" || only == "latency") steps.phase_latency("latency_one_qp");
    if (only == "all" || only == "start_lag") steps.phase_start_lag("start_lag");
    if (only == "all" || only == "perf") begin
      steps.phase_perf("perf_one_qp", 1, 6000);
      steps.phase_perf("perf_many_qps", qps_perf, 20000);
      // Without the builder's pace, as a measure of headroom
      steps.phase_perf("perf_many_qps_unpaced", qps_perf, 4000, 1'b0);
    end
    if (only == "all" || only == "drr") begin
      steps.phase_quantum("drr_quantum");
      steps.phase_abort_other("drr_abort_other");
    end
    if (only == "all" || only == "visit_turns") steps.phase_visit_turns("visit_turns");
    // Run only by name, from the dv/unit/sq_review_* folders
    if (only == "hold_pool") steps.phase_hold_pool("hold_pool");
    if (only == "give_back") begin
      steps.phase_give_back("give_back_ring", "ring");
      steps.phase_give_back("give_back_window", "window");
      steps.phase_give_back("give_back_reads", "reads");
    end
    if (only == "give_back_all") begin
      steps.phase_give_back_all("give_back_all_ring", "ring");
      steps.phase_give_back_all("give_back_all_window", "window");
      steps.phase_give_back_all("give_back_all_reads", "reads");
      steps.phase_give_back_all("give_back_all_idle", "idle");
      steps.phase_give_back_all("give_back_all_lsn", "lsn");
    end
    // Run alone by dv/unit/sq_give_back_waiting
    if (only == "give_back_waiting") steps.phase_give_back_all("give_back_waiting", "waiting");
    if (only == "give_back_order") begin
      steps.phase_give_back_head("give_back_head");
      steps.phase_give_back_lag("give_back_lag");
    end
    if (only == "hold_abort") steps.phase_hold_abort("hold_abort");
    if (only == "bcast_hold") steps.phase_bcast_hold("bcast_hold");
    if (only == "flush_queue_wrap") steps.phase_flush_queue_wrap("flush_queue_wrap");
    if (only == "late_ack_read_error") steps.phase_late_ack_read_error("late_ack_read_error");
    if (only == "hold_credits") steps.phase_hold_credits("hold_credits");
    if (only == "reread_errors") begin
      steps.phase_reread_errors("reread_error", -1);
      steps.phase_reread_errors("two_read_errors", 6);
      steps.phase_reread_errors("two_read_errors_next", 4);
    end
    if (errors == 0) $display("PASS sq_sched");
    else $fatal(1, "FAIL sq_sched: %0d errors", errors);
    $finish;
  end

endmodule
