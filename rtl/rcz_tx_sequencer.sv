// Transmit beat sequencer

module rcz_tx_sequencer
  import rcz_pkg::*;
  import rcz_tx_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          arb_seq_valid,
    input  tx_job_t                       arb_seq_job,
    input  data_t                         arb_seq_inline,
    input  logic                          arb_seq_reset,
    input  logic                          sched_seq_reset_valid,
    input  qpn_t                          sched_seq_reset_qpn,
    output logic                          seq_arb_free,
    input  logic                          out_seq_credit,
    input  logic        [PAY_CLIENTS-1:0] pay_seq_valid,
    input  data_t       [PAY_CLIENTS-1:0] pay_seq_data,
    input  logic        [PAY_CLIENTS-1:0] pay_seq_error,
    output logic        [PAY_CLIENTS-1:0] seq_pay_pop,
    output logic        [PAY_CLIENTS-1:0] seq_pay_active,
    output logic                          seq_pay_discard_valid,
    output pay_client_e                   seq_pay_discard_client,
    output logic        [SRC_BEATS_W-1:0] seq_pay_discard_beats,
    output logic                          seq_pay_discard_arm,
    output host_error_t                   seq_pay_discard_fault,
    output job_t                          seq_pay_discard_job,
    output logic                          seq_pay_fault_valid,
    output pay_client_e                   seq_pay_fault_client,
    output host_error_t                   seq_pay_fault,
    output logic        [PAY_CLIENTS-1:0] seq_pay_fault_hold,
    input  logic                          epoch_seq_stale,
    output logic                          seq_arb_underrun,
    output logic                          seq_former_valid,
    output tx_step_t                      seq_former_step,
    output data_t                         seq_former_data,
    output tx_job_t                       seq_former_job
);

  // Current frame
  logic                       active_q;
  tx_job_t                    job_q;
  data_t                      inline_q;
  logic     [SRC_BEATS_W-1:0] index_q;
  logic     [SRC_BEATS_W-1:0] pops_left_q;
  pos_t                       header_rel_q;
  pos_t                       payload_rel_q;
  pos_t                       data_rel_q;
  pos_t                       frame_rel_q;
  logic                       kill_q;
  logic                       pre_fault_q;
  logic                       start_fault_q;
  logic                       reset_q;

  // This cycle's step
  logic                       start;
  // Each step reads only the placement fields of the frame
  /* verilator lint_off UNUSEDSIGNAL */
  tx_job_t                    job;
  /* verilator lint_on UNUSEDSIGNAL */
  data_t                      inline_data;
  logic     [SRC_BEATS_W-1:0] index;
  logic     [SRC_BEATS_W-1:0] pops_left;
  pos_t                       header_rel;
  pos_t                       payload_rel;
  pos_t                       data_rel;
  pos_t                       frame_rel;
  logic                       terminate;
  logic                       pre_step;
  logic                       beat_step;
  logic                       need_pop;
  logic                       source_valid;
  data_t                      source_data;
  logic                       source_error;
  logic                       taken;
  logic                       underrun;
  logic                       source_fault;
  logic                       aborted;
  logic                       popped;
  logic                       frame_done;
  logic                       reset_hit;
  logic                       frame_reset;
  logic                       kept_reset;
  logic                       last_beat;
  logic                       active_next;
  pos_t                       icrc_pos;
  tx_step_t                   step;
  data_t                      step_data;

  // View the current frame, or the one granted this cycle
  assign start = !active_q && arb_seq_valid;
  assign job = active_q ? job_q : arb_seq_job;
  assign inline_data = active_q ? inline_q : arb_seq_inline;
  assign index = active_q ? index_q : '0;
  assign pops_left = active_q ? pops_left_q : arb_seq_job.src_beats;
  assign header_rel = active_q ? header_rel_q : pos_t'(arb_seq_job.header_bytes);
  assign payload_rel = active_q ? payload_rel_q : arb_seq_job.payload_end;
  assign data_rel = active_q ? data_rel_q : arb_seq_job.data_end;
  assign frame_rel = active_q ? frame_rel_q : arb_seq_job.frame_end;
  assign seq_arb_free = !active_q;

  // Pick the step: end a stale frame, take the first beat of a payload that starts before its
  // header ends, or send a beat
  assign terminate = active_q && kill_q;
  assign pre_step = start && arb_seq_job.pre_pop;
  assign beat_step = (active_q && !kill_q && out_seq_credit) || (start && !arb_seq_job.pre_pop);

  // Take the next source beat
  assign need_pop = beat_step && (index >= SRC_BEATS_W'(job.late_pop)) && pops_left != '0;
  always_comb begin
    case (job.client)
      PAY_RETX: begin
        source_valid = pay_seq_valid[PAY_RETX];
        source_data  = pay_seq_data[PAY_RETX];
        source_error = pay_seq_error[PAY_RETX];
      end
      PAY_RSP: begin
        source_valid = pay_seq_valid[PAY_RSP];
        source_data  = pay_seq_data[PAY_RSP];
        source_error = pay_seq_error[PAY_RSP];
      end
      default: begin
        source_valid = pay_seq_valid[PAY_REQ];
        source_data  = pay_seq_data[PAY_REQ];
        source_error = pay_seq_error[PAY_REQ];
      end
    endcase
  end
  assign taken = need_pop && job.host && source_valid;
  assign underrun = need_pop && job.host && !source_valid;

  // The error of a beat taken before the header ends aborts the first step
  assign source_fault = (taken && source_error) || (beat_step && pre_fault_q);
  assign aborted = underrun || source_fault;
  assign popped = pre_step || (need_pop && !underrun);

  always_comb begin
    for (int client = 0; client < PAY_CLIENTS; client++) begin
      seq_pay_pop[client] = job.client == pay_client_e'(client) && job.host &&
          (pre_step || (need_pop && source_valid));
    end
  end

  // Finish the frame on its last beat or an abort
  assign last_beat  = !frame_rel[POS_W-1] && frame_rel <= pos_t'(LANES);
  assign frame_done = beat_step && (aborted || last_beat);
  always_comb begin
    active_next = active_q;
    if (terminate) begin
      active_next = 1'b0;
    end else if (pre_step) begin
      active_next = 1'b1;
    end else if (beat_step) begin
      active_next = !frame_done;
    end
  end

  // Name the client whose payload the running frame takes
  always_comb begin
    for (int client = 0; client < PAY_CLIENTS; client++) begin
      seq_pay_active[client] = active_q && job_q.host && job_q.client == pay_client_e'(client);
    end
  end

  // Note a row reset of the frame's QP since its descriptor was built, from the mark of a
  // request or an update while the frame starts or runs. The frame's WQE or read job is gone
  // then, so no read error of its discarded payload is reported.
  assign reset_hit   = sched_seq_reset_valid && sched_seq_reset_qpn == job.qpn;
  assign frame_reset = (active_q ? reset_q : arb_seq_reset) || reset_hit;

  // The last frame started, also one that ended in its first step
  assign kept_reset  = reset_q || (sched_seq_reset_valid && sched_seq_reset_qpn == job_q.qpn);

  // Hand the rest of a cut payload to the discard
  always_comb begin
    seq_pay_discard_valid  = 1'b0;
    seq_pay_discard_client = job_q.client;
    seq_pay_discard_beats  = pops_left_q;
    seq_pay_discard_arm    = job_q.check_epoch && !pre_fault_q && !kept_reset;
    if (terminate) begin
      seq_pay_discard_valid = job_q.host && pops_left_q != '0;
    end else if (beat_step && aborted) begin
      seq_pay_discard_client = job.client;
      seq_pay_discard_beats  = pops_left - SRC_BEATS_W'(taken);
      seq_pay_discard_valid  = seq_pay_discard_beats != '0;
      seq_pay_discard_arm    = !source_fault && !frame_reset;
    end
  end

  // A frame that reports no read error lets the discard report the first one it drops
  assign seq_pay_discard_fault = '{qpn: job.qpn, gen: job.gen, psn: job.psn};
  assign seq_pay_discard_job = job.job;

  // Report a read error taken by a request frame that is found stale, which never leaves
  assign seq_pay_fault_valid = epoch_seq_stale && !kept_reset &&
      (start_fault_q || (active_q && taken && source_error));
  assign seq_pay_fault_client = job_q.client;
  assign seq_pay_fault = '{qpn: job_q.qpn, gen: job_q.gen, psn: job_q.psn};

  // Start no frame of the client in the cycle such a report may come, before it is held
  always_comb begin
    for (int client = 0; client < PAY_CLIENTS; client++) begin
      seq_pay_fault_hold[client] = start_fault_q && job_q.client == pay_client_e'(client);
    end
  end

  // An underrun of a frame found stale this cycle does not raise the threshold
  assign seq_arb_underrun = underrun && !epoch_seq_stale;

  // Describe the step for the former
  assign icrc_pos = data_rel + pos_t'(ICRC_POS_BIAS);

  always_comb begin
    step = '0;
    step.start = start;
    step.beat = beat_step;
    step.first = beat_step && index == '0;
    step.pop = popped;
    step.fine = job.host ? job.shift[STEP_W-1:0] : '0;
    step.shift = job.shift;
    step.header_lanes = clamp_lanes(header_rel);
    step.payload_lanes = clamp_lanes(payload_rel);
    step.feed = !aborted && !data_rel[POS_W-1] && data_rel != '0;
    step.feed_lanes = clamp_lanes(data_rel);
    step.feed_last = data_rel <= pos_t'(LANES);
    step.keep_lanes = aborted ? lanes_t'(LANES) : clamp_lanes(frame_rel);
    step.last = aborted || last_beat;
    step.aborted = aborted;
    step.icrc_here = !aborted && !icrc_pos[POS_W-1] && icrc_pos < pos_t'(LANES + ICRC_POS_BIAS);
    step.icrc_pos = (LANE_W + 1)'(icrc_pos);
    step.count_clean = job.host && last_beat && !aborted;
    step.report = job.port == PORT_RSP && (aborted || last_beat);
    step.fault = source_fault;
    if (job.host) begin
      step_data = rotate_coarse(source_data, job.shift[SHIFT_W-1-:STEP_W]);
    end else begin
      step_data = inline_data;
    end
  end

  // Register the step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_former_valid <= 1'b0;
    end else begin
      seq_former_valid <= pre_step || beat_step;
    end
  end

  always_ff @(posedge clk) begin
    if (pre_step || beat_step) begin
      seq_former_step <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (popped) begin
      seq_former_data <= step_data;
    end
  end

  // Advance the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      kill_q        <= 1'b0;
      pre_fault_q   <= 1'b0;
      start_fault_q <= 1'b0;
      reset_q       <= 1'b0;
    end else begin
      active_q <= active_next;
      if (start || active_q) begin
        reset_q <= frame_reset;
      end
      kill_q <= epoch_seq_stale && active_q && active_next;
      start_fault_q <= start && job.host && source_error && (pre_step || taken);
      if (pre_step || beat_step || terminate) begin
        pre_fault_q <= pre_step && source_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      job_q    <= arb_seq_job;
      inline_q <= arb_seq_inline;
    end
  end

  always_ff @(posedge clk) begin
    if (pre_step || beat_step) begin
      index_q       <= pre_step ? '0 : index + 1'b1;
      pops_left_q   <= pops_left - SRC_BEATS_W'(popped);
      header_rel_q  <= pre_step ? header_rel : header_rel - pos_t'(LANES);
      payload_rel_q <= pre_step ? payload_rel : payload_rel - pos_t'(LANES);
      data_rel_q    <= pre_step ? data_rel : data_rel - pos_t'(LANES);
      frame_rel_q   <= pre_step ? frame_rel : frame_rel - pos_t'(LANES);
    end
  end

  // Frame state for the former, which works one cycle behind
  assign seq_former_job = job_q;

endmodule
