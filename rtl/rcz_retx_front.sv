// Tracker op arbitration and decode

module rcz_retx_front
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         issue_open,
    input  logic         drain_issue_open,
    input  logic         cfg_issue_open,
    input  logic         qpc_retx_cfg_valid,
    output logic         retx_qpc_cfg_ready,
    // The tracker handles a change into ERR alike, whatever made it
    /* verilator lint_off UNUSEDSIGNAL */
    input  qp_cfg_t      qpc_retx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         sched_retx_start_valid,
    output logic         retx_sched_start_ready,
    input  wqe_start_t   sched_retx_start,
    input  logic         sched_retx_sqd_valid,
    input  qpn_t         sched_retx_sqd_qpn,
    input  wqe_idx_t     sched_retx_sqd_end,
    input  logic         rx_retx_hdr_valid,
    output logic         retx_rx_hdr_ready,
    // The receive drain keeps the payload offset of its frames itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_rsp_hdr_t  rx_retx_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_t         rx_retx_arrival_next,
    input  logic         drain_front_valid,
    output logic         front_drain_ready,
    input  drain_op_t    drain_front_op,
    input  logic         flush_front_valid,
    output logic         front_flush_ready,
    input  qpn_t         flush_front_qpn,
    input  logic         timer_front_valid,
    output logic         front_timer_ready,
    input  timer_event_t timer_front_event,
    input  logic         host_error_valid,
    output logic         front_host_error_ready,
    input  host_error_t  host_error,
    output logic         front_psn_op_valid,
    input  logic         psn_front_op_ready,
    output qpn_t         front_psn_op_qpn,
    output logic         front_state_op_valid,
    input  logic         state_front_op_ready,
    output qpn_t         front_state_op_qpn,
    output logic         front_accept,
    output logic         op_valid_s2,
    output op_t          op_s2
);

  // Source choice
  logic pick_cfg;
  logic pick_drain;
  logic pick_flush;
  logic pick_timer;
  logic pick_host_error;
  logic pick_rsp;
  logic pick_start;
  logic rsp_turn_q;
  logic pick_valid;
  op_t pick_op;

  // Handshake with the state slice, one op behind the PSN slice
  logic state_pending_q;
  qpn_t state_qpn_q;
  logic state_take;

  // Stages s1 and s2
  logic op_valid_s1;
  op_t op_s1;
  logic open_s1;
  op_t decoded_s1;

  // Oldest header not taken, or the next tag to arrive, and the newest flush tag taken
  tag_t frontier_q;
  tag_t arrival_q;
  tag_t flush_newest_q;
  logic flush_newest_passed_q;
  logic flush_newest_passed;
  logic flush_gate_q;
  logic cfg_err_take;
  logic cfg_held_q;
  logic cfg_tag_passed_q;
  logic cfg_tag_passed;

  // Start at the port that a row reset of its QP passed: its QPN and generation, and the newest
  // generation it passed
  logic start_reset_q;
  qpn_t start_reset_qpn_q;
  gen_t start_reset_old_q;
  gen_t start_reset_gen_q;
  logic start_reset_hit;

  // Started end that the scheduler reported with its change into SQD
  logic sqd_mark_q;
  qpn_t sqd_mark_qpn_q;
  wqe_idx_t sqd_mark_end_q;
  logic cfg_sqd;
  logic cfg_marked;

  // Choose a source: commands first, then drains, flush starts, host errors and timers,
  // responses and starts in turn. Only a drain may issue while the drain queue is full, so
  // admission is part of the choice. The command engine waits for every owner, so a command
  // needs room only for a drained report. One that issues without room for the rest leaves its
  // flush to a flush op. A change into SQD issues only with the scheduler's started end.
  always_comb begin
    pick_cfg = qpc_retx_cfg_valid && cfg_issue_open && cfg_marked;
    pick_drain = !pick_cfg && drain_front_valid && drain_issue_open;
    pick_flush = !pick_cfg && !pick_drain && flush_front_valid && flush_gate_q && issue_open;
    pick_host_error = !pick_cfg && !pick_drain && !pick_flush && host_error_valid && issue_open;
    pick_timer = !pick_cfg && !pick_drain && !pick_flush && !pick_host_error &&
        timer_front_valid && issue_open;
    pick_rsp = !pick_cfg && !pick_drain && !pick_flush && !pick_host_error && !pick_timer &&
        rx_retx_hdr_valid && issue_open && (rsp_turn_q || !sched_retx_start_valid);
    pick_start = !pick_cfg && !pick_drain && !pick_flush && !pick_host_error && !pick_timer &&
        !pick_rsp && sched_retx_start_valid && issue_open;
  end

  assign pick_valid = pick_cfg || pick_drain || pick_flush || pick_host_error || pick_timer ||
      pick_rsp || pick_start;

  // Issue to the PSN slice once the state slice takes the op ahead of it
  assign state_take = state_pending_q && state_front_op_ready;
  assign front_psn_op_valid = pick_valid && (!state_pending_q || state_take);
  assign front_psn_op_qpn = pick_op.qpn;
  assign front_accept = front_psn_op_valid && psn_front_op_ready;

  assign retx_qpc_cfg_ready = front_accept && pick_cfg;
  assign front_drain_ready = front_accept && pick_drain;
  assign front_flush_ready = front_accept && pick_flush;
  assign front_timer_ready = front_accept && pick_timer;
  assign front_host_error_ready = front_accept && pick_host_error;
  assign retx_rx_hdr_ready = front_accept && pick_rsp;
  assign retx_sched_start_ready = front_accept && pick_start;

  // A flush starts only once every header up to its flush tag has been taken, and its
  // completions carry the newest tag taken before their op, so the completion writer holds them
  // until the drain passes the flush tag but never waits on a header this front has not taken.
  // Waiting flushes start once the newest flush tag taken is passed, which covers the older
  // ones. The gate stays shut in the cycle after a change into ERR is taken, before its tag is in
  // the register.
  assign cfg_err_take = retx_qpc_cfg_ready && qpc_retx_cfg.kind == CFG_STATE &&
      qpc_retx_cfg.state == QPS_ERR;

  // A flush tag can wait in the register while any number of frames arrive, and after 65,536 of
  // them the number names a new frame. It is therefore compared in every cycle and marked once it
  // lies before the frontier. A broadcast held at the input is compared the same way from its
  // second cycle, when the registered arrival tag is known to follow its flush tag.
  assign cfg_tag_passed = cfg_tag_passed_q || (cfg_held_q && tag_passed(
      qpc_retx_cfg.flush_tag, frontier_q, arrival_q
  ));
  assign flush_newest_passed = flush_newest_passed_q || tag_passed(
      flush_newest_q, frontier_q, arrival_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_q <= '0;
      arrival_q <= '0;
      flush_newest_q <= '0;
      flush_newest_passed_q <= 1'b1;
      flush_gate_q <= 1'b0;
      cfg_held_q <= 1'b0;
      cfg_tag_passed_q <= 1'b0;
    end else begin
      frontier_q <= rx_retx_hdr_valid ? rx_retx_hdr.tag : rx_retx_arrival_next;
      arrival_q  <= rx_retx_arrival_next;
      if (cfg_err_take) begin
        flush_newest_q <= qpc_retx_cfg.flush_tag;
        flush_newest_passed_q <= cfg_tag_passed;
      end else begin
        flush_newest_passed_q <= flush_newest_passed;
      end
      flush_gate_q <= !cfg_err_take && flush_newest_passed;
      cfg_held_q <= qpc_retx_cfg_valid && !retx_qpc_cfg_ready;
      cfg_tag_passed_q <= qpc_retx_cfg_valid && !retx_qpc_cfg_ready && cfg_tag_passed;
    end
  end

  // Mark the start at the port when a row reset of its QP to another generation is taken. A
  // command needs no room for a start, so the start can wait there while its QP is reset any
  // number of times. The mark names the start by QPN and generation.
  assign start_reset_hit = start_reset_q && sched_retx_start.qpn == start_reset_qpn_q &&
      sched_retx_start.gen == start_reset_old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_reset_q <= 1'b0;
      start_reset_qpn_q <= '0;
      start_reset_old_q <= '0;
      start_reset_gen_q <= '0;
    end else if (retx_sched_start_ready) begin
      start_reset_q <= 1'b0;
    end else if (retx_qpc_cfg_ready && qpc_retx_cfg.kind == CFG_ROW_RESET) begin
      if (start_reset_q && qpc_retx_cfg.qpn == start_reset_qpn_q) begin
        start_reset_gen_q <= qpc_retx_cfg.gen;
      end else if (sched_retx_start_valid && sched_retx_start.qpn == qpc_retx_cfg.qpn &&
                   sched_retx_start.gen != qpc_retx_cfg.gen) begin
        start_reset_q <= 1'b1;
        start_reset_qpn_q <= sched_retx_start.qpn;
        start_reset_old_q <= sched_retx_start.gen;
        start_reset_gen_q <= qpc_retx_cfg.gen;
      end
    end
  end

  // Hold the scheduler's started end until its change into SQD issues. The scheduler reports it
  // in the cycle it takes the change, and the command engine offers no further broadcast before
  // this tracker has taken the change too, so one register serves.
  assign cfg_sqd = qpc_retx_cfg.kind == CFG_STATE && qpc_retx_cfg.state == QPS_SQD;
  assign cfg_marked = !cfg_sqd || (sqd_mark_q && sqd_mark_qpn_q == qpc_retx_cfg.qpn);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqd_mark_q <= 1'b0;
      sqd_mark_qpn_q <= '0;
      sqd_mark_end_q <= '0;
    end else if (sched_retx_sqd_valid) begin
      sqd_mark_q <= 1'b1;
      sqd_mark_qpn_q <= sched_retx_sqd_qpn;
      sqd_mark_end_q <= sched_retx_sqd_end;
    end else if (retx_qpc_cfg_ready && cfg_sqd) begin
      sqd_mark_q <= 1'b0;
    end
  end

  // Alternate responses and starts when both wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_turn_q <= 1'b1;
    end else if (front_accept && (pick_rsp || pick_start)) begin
      rsp_turn_q <= pick_start;
    end
  end

  // Build the op from the chosen source. An idle cycle gives QPN 0, because the PSN slice
  // decodes its bank from the QPN and a port's data may be unknown while its valid is low.
  always_comb begin
    pick_op = '0;
    if (pick_cfg) begin
      pick_op.kind = OP_CFG;
      pick_op.qpn = qpc_retx_cfg.qpn;
      pick_op.gen = qpc_retx_cfg.gen;
      pick_op.tag = qpc_retx_cfg.flush_tag;
      pick_op.flush_open = cfg_tag_passed_q;
      pick_op.cfg_kind = qpc_retx_cfg.kind;
      pick_op.cfg_state = qpc_retx_cfg.state;
      pick_op.cfg_timeout = qpc_retx_cfg.attr.timeout;
      pick_op.cfg_retry_cnt = qpc_retx_cfg.attr.retry_cnt;
      pick_op.cfg_rnr_retry = qpc_retx_cfg.attr.rnr_retry;
      pick_op.cfg_pmtu = qpc_retx_cfg.attr.pmtu;
      pick_op.cfg_sq_log_size = qpc_retx_cfg.queues.sq_log_size;
      pick_op.cfg_sq_psn = psn_t'(qpc_retx_cfg.attr.sq_psn);
      pick_op.cfg_started_end = sqd_mark_end_q;
    end else if (pick_drain) begin
      pick_op.kind = OP_DRAIN;
      pick_op.qpn  = drain_front_op.qpn;
      pick_op.gen  = drain_front_op.gen;
      pick_op.psn  = drain_front_op.psn;
    end else if (pick_flush) begin
      pick_op.kind = OP_FLUSH;
      pick_op.qpn  = flush_front_qpn;
    end else if (pick_host_error) begin
      pick_op.kind = OP_HOST_ERR;
      pick_op.qpn  = host_error.qpn;
      pick_op.gen  = host_error.gen;
      pick_op.psn  = psn_t'(host_error.psn);
    end else if (pick_timer) begin
      pick_op.kind = OP_TIMER;
      pick_op.qpn = timer_front_event.qpn;
      pick_op.timer_seq = timer_front_event.seq;
      pick_op.timer_rnr = timer_front_event.rnr;
    end else if (pick_rsp) begin
      pick_op.kind = OP_RSP;
      pick_op.qpn = rx_retx_hdr.qpn;
      pick_op.gen = rx_retx_hdr.gen;
      pick_op.tag = rx_retx_hdr.tag;
      pick_op.psn = psn_t'(rx_retx_hdr.psn);
      pick_op.opcode = rx_retx_hdr.opcode;
      pick_op.syndrome = rx_retx_hdr.syndrome;
      pick_op.msn = rx_retx_hdr.msn;
      pick_op.payload_length = rx_retx_hdr.payload_length;
    end else if (pick_start) begin
      pick_op.kind = OP_START;
      pick_op.qpn = sched_retx_start.qpn;
      // A marked start takes a generation other than its QP's newest, so it issues as stale
      // even after the 8-bit generation has come round
      pick_op.gen = start_reset_hit ? start_reset_gen_q + 1'b1 : sched_retx_start.gen;
      pick_op.start_flush = sched_retx_start.flush;
      pick_op.start_rebind = sched_retx_start.rebind;
      pick_op.start_give_back = sched_retx_start.give_back;
      pick_op.start_fail = sched_retx_start.fail;
      pick_op.start_epoch = sched_retx_start.bind_epoch;
      pick_op.flush_status = sched_retx_start.flush_status;
      pick_op.start_count = group_count_t'(sched_retx_start.count);
      for (int entry = 0; entry < GROUP_WQES; entry++) begin
        pick_op.start_entries[entry].slot = sched_retx_start.entries[entry].slot;
        pick_op.start_entries[entry].wqe_idx = sched_retx_start.entries[entry].wqe_idx;
        pick_op.start_entries[entry].first_psn = psn_t'(sched_retx_start.entries[entry].first_psn);
        pick_op.start_entries[entry].length = sched_retx_start.entries[entry].length;
        pick_op.start_entries[entry].local_addr = sched_retx_start.entries[entry].local_addr;
        case (sched_retx_start.entries[entry].opcode)
          WQE_OP_READ: pick_op.start_entries[entry].opcode = RING_READ;
          WQE_OP_SEND: pick_op.start_entries[entry].opcode = RING_SEND;
          default: pick_op.start_entries[entry].opcode = RING_WRITE;
        endcase
        if (32'(entry + 1) == 32'(sched_retx_start.count)) begin
          pick_op.start_last_packets = psn_t'(sched_retx_start.entries[entry].packets);
        end
      end
    end
  end

  // Track the op the state slice has not taken yet
  // The QPN is reset too, because the slice decodes its bank from it even while idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_pending_q <= 1'b0;
      state_qpn_q <= '0;
    end else begin
      if (front_accept || state_take) begin
        state_pending_q <= front_accept;
      end
      if (front_accept) begin
        state_qpn_q <= pick_op.qpn;
      end
    end
  end

  assign front_state_op_valid = state_pending_q;
  assign front_state_op_qpn   = state_qpn_q;

  // Register the accepted op
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_valid_s2 <= 1'b0;
    end else begin
      op_valid_s1 <= front_accept;
      op_valid_s2 <= op_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (front_accept) begin
      op_s1   <= pick_op;
      open_s1 <= issue_open;
    end
  end

  // Decode the response and prepare the compare points
  always_comb begin
    logic [2:0] syndrome_type;
    logic [4:0] syndrome_code;
    decoded_s1 = op_s1;
    syndrome_type = op_s1.syndrome[7:5];
    syndrome_code = op_s1.syndrome[4:0];

    decoded_s1.rsp = RSP_OTHER;
    decoded_s1.nak_status = WC_BAD_RESP_ERR;
    decoded_s1.nak_cause = ERR_CAUSE_BAD_RESP;
    if (op_s1.opcode == OP_ACKNOWLEDGE) begin
      if (syndrome_type == AETH_ACK) begin
        decoded_s1.rsp = (op_s1.payload_length == '0) ? RSP_ACK : RSP_ACK_DATA;
      end else if (syndrome_type == AETH_RNR_NAK) begin
        decoded_s1.rsp = RSP_NAK_RNR;
      end else if (syndrome_type == AETH_NAK && syndrome_code == NAK_PSN_SEQ_ERR) begin
        decoded_s1.rsp = RSP_NAK_SEQ;
      end else begin
        decoded_s1.rsp = RSP_NAK_ERR;
        if (syndrome_type == AETH_NAK) begin
          case (syndrome_code)
            NAK_INVALID_REQ: begin
              decoded_s1.nak_status = WC_REM_INV_REQ_ERR;
              decoded_s1.nak_cause  = ERR_CAUSE_REM_INV_REQ;
            end
            NAK_REMOTE_ACCESS: begin
              decoded_s1.nak_status = WC_REM_ACCESS_ERR;
              decoded_s1.nak_cause  = ERR_CAUSE_REM_ACCESS;
            end
            NAK_REMOTE_OP_ERR: begin
              decoded_s1.nak_status = WC_REM_OP_ERR;
              decoded_s1.nak_cause  = ERR_CAUSE_REM_OP;
            end
            default: begin
              decoded_s1.nak_status = WC_BAD_RESP_ERR;
              decoded_s1.nak_cause  = ERR_CAUSE_BAD_RESP;
            end
          endcase
        end
      end
    end else if (op_s1.opcode == OP_READ_RESP_FIRST || op_s1.opcode == OP_READ_RESP_MIDDLE ||
                 op_s1.opcode == OP_READ_RESP_LAST || op_s1.opcode == OP_READ_RESP_ONLY) begin
      decoded_s1.rsp = RSP_READ;
    end

    // A change into ERR flushes at once if every header up to its tag was taken before it and
    // its op issued with room for what a flush pushes
    decoded_s1.flush_open = open_s1 &&
        (op_s1.flush_open || tag_passed(op_s1.tag, frontier_q, arrival_q));

    // Last tag before the oldest header not taken, for flush completions
    decoded_s1.flush_stamp = frontier_q - 1'b1;

    // A drain op completes WQEs of a response taken earlier, so its own tag is the last one taken
    if (op_s1.kind == OP_DRAIN) begin
      decoded_s1.tag = frontier_q - 1'b1;
    end

    // An ACK covers its own PSN, so compare one past it
    decoded_s1.x = op_s1.psn;
    if (op_s1.kind == OP_RSP && decoded_s1.rsp == RSP_ACK) begin
      decoded_s1.x = psn_add(op_s1.psn, psn_t'(1));
    end
    decoded_s1.x_next = psn_add(decoded_s1.x, psn_t'(1));

    // Credits from an ACK or a Read response AETH
    decoded_s1.lsn_candidate = msn_t'(op_s1.msn + msn_t'(credit_decode(syndrome_code)));
    decoded_s1.lsn_valid = op_s1.kind == OP_RSP && syndrome_type == AETH_ACK &&
        syndrome_code != CREDIT_INVALID &&
        (decoded_s1.rsp == RSP_ACK ||
         (decoded_s1.rsp == RSP_READ && opcode_has_aeth(op_s1.opcode)));

    // Next PSN after the newest started WQE
    decoded_s1.start_next_psn = op_s1.start_last_packets;
    for (int entry = 0; entry < GROUP_WQES; entry++) begin
      if (32'(entry + 1) == 32'(op_s1.start_count)) begin
        decoded_s1.start_next_psn =
            psn_add(op_s1.start_entries[entry].first_psn, op_s1.start_last_packets);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s1) begin
      op_s2 <= decoded_s1;
    end
  end

endmodule
