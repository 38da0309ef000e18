// Send scheduler flush hand-over, give-back request and WQE started output

module rcz_sq_flush
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               modify_flush_push_valid,
    input  flush_job_t         modify_flush_push,
    output logic               flush_sched_space,
    input  logic               modify_flush_request_valid,
    input  give_back_request_t modify_flush_request,
    output logic               flush_modify_request_free,
    input  logic               emit_flush_start_valid,
    output logic               flush_emit_start_ready,
    input  wqe_start_t         emit_flush_start,
    output logic               sched_retx_start_valid,
    input  logic               retx_sched_start_ready,
    output wqe_start_t         sched_retx_start,
    input  logic               sched_flush_reset_valid,
    input  qpn_t               sched_flush_reset_qpn,
    output logic               flush_sched_idle
);

  localparam int JobDepth = 4;
  localparam int JobPointerWidth = $clog2(JobDepth);
  localparam int JobCountWidth = $clog2(JobDepth + 1);

  // Job queue with a reset mark per job
  flush_job_t jobs[JobDepth];
  logic [JobDepth-1:0] job_marks_q;
  logic [JobDepth-1:0] job_reset_hits;
  logic [JobPointerWidth-1:0] job_write_q;
  logic [JobPointerWidth-1:0] job_read_q;
  logic [JobCountWidth-1:0] job_count;
  logic job_push_ready;
  logic job_push_fire;
  logic job_pop_valid;
  logic job_pop_ready;
  logic job_pop_fire;
  flush_job_t job_pop;
  logic job_drop;

  // Hand-over in progress
  logic active_q;
  flush_job_t job_q;
  wqe_idx_t remaining;
  logic job_more;
  wqe_idx_t error_distance;
  logic error_ahead;
  logic at_error;
  logic [START_W-1:0] group;
  wqe_start_t flush_event;
  logic job_reset;

  // Give-back request waiting for the output register
  logic request_valid_q;
  give_back_request_t request_q;
  wqe_start_t request_event;
  logic request_reset;

  // Output register
  logic out_valid_q;
  wqe_start_t out_q;
  logic out_free;
  logic take_emit;
  logic take_request;
  logic take_flush;

  // Space is reserved for every op in flight before it issues
  assign job_push_ready = job_count != JobCountWidth'(JobDepth);
  assign job_push_fire = modify_flush_push_valid && job_push_ready;
  assign job_pop_valid = job_count != '0;
  assign job_pop_fire = job_pop_valid && job_pop_ready;
  assign job_pop = jobs[job_read_q];
  assign flush_sched_space = job_count <= JobCountWidth'(JobDepth - 3);

  // Count jobs and step the ring pointers, which wrap at the power-of-two depth
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_count   <= '0;
      job_write_q <= '0;
      job_read_q  <= '0;
    end else begin
      if (job_push_fire && !job_pop_fire) begin
        job_count <= job_count + 1'b1;
      end else if (job_pop_fire && !job_push_fire) begin
        job_count <= job_count - 1'b1;
      end
      if (job_push_fire) begin
        job_write_q <= job_write_q + 1'b1;
      end
      if (job_pop_fire) begin
        job_read_q <= job_read_q + 1'b1;
      end
    end
  end

  // Store the push word in the free slot on every cycle with room
  always_ff @(posedge clk) begin
    if (job_push_ready) begin
      jobs[job_write_q] <= modify_flush_push;
    end
  end

  // Mark every queued job of a QP whose row is reset, because a job can wait here behind
  // another QP's hand-over while its generation comes round. A job pushed in the cycle the
  // reset is seen was made after it, so the free slot's mark is cleared instead.
  always_comb begin
    for (int slot = 0; slot < JobDepth; slot++) begin
      job_reset_hits[slot] = sched_flush_reset_valid && sched_flush_reset_qpn == jobs[slot].qpn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_marks_q <= '0;
    end else begin
      for (int slot = 0; slot < JobDepth; slot++) begin
        if (job_push_ready && job_write_q == JobPointerWidth'(slot)) begin
          job_marks_q[slot] <= 1'b0;
        end else if (job_reset_hits[slot]) begin
          job_marks_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Drop a marked job as it leaves
  assign job_drop = job_marks_q[job_read_q] || job_reset_hits[job_read_q];

  // Group the next WQEs, the errored WQE alone with its own status
  assign remaining = job_q.to - job_q.from;
  assign job_more = remaining != '0;
  assign error_distance = job_q.err_wqe - job_q.from;
  assign error_ahead = job_q.err_valid && (error_distance < remaining);
  assign at_error = error_ahead && (error_distance == '0);

  always_comb begin
    group = START_W'(WQE_PER_START);
    if (at_error) begin
      group = START_W'(1);
    end else if (error_ahead && error_distance < wqe_idx_t'(WQE_PER_START)) begin
      group = START_W'(error_distance);
    end else if (remaining < wqe_idx_t'(WQE_PER_START)) begin
      group = START_W'(remaining);
    end
  end

  always_comb begin
    flush_event = '0;
    flush_event.qpn = job_q.qpn;
    flush_event.gen = job_q.gen;
    flush_event.bind_epoch = job_q.bind_epoch;
    flush_event.flush = 1'b1;
    flush_event.flush_status = at_error ? job_q.err_status : WC_WR_FLUSH_ERR;
    flush_event.count = group;
    for (int index = 0; index < WQE_PER_START; index++) begin
      if (START_W'(index) < group) begin
        flush_event.entries[index].wqe_idx = job_q.from + wqe_idx_t'(index);
        flush_event.entries[index].opcode  = WQE_OP_WRITE;
      end
    end
  end

  // A give-back request is one event without WQEs
  always_comb begin
    request_event = '0;
    request_event.qpn = request_q.qpn;
    request_event.gen = request_q.gen;
    request_event.bind_epoch = request_q.bind_epoch;
    request_event.give_back = 1'b1;
  end

  // Started events of the segmenter go first, then a give-back request, then the hand-over's
  // groups. A request waits only for the output register, never behind a hand-over, so it
  // reaches the tracker before its QP can take more than a few releases.
  assign out_free = !out_valid_q || retx_sched_start_ready;
  assign take_emit = out_free && emit_flush_start_valid;
  assign take_request = out_free && !emit_flush_start_valid && request_valid_q;
  assign take_flush = out_free && !emit_flush_start_valid && !request_valid_q && active_q &&
      job_more;
  assign flush_emit_start_ready = out_free;
  assign job_pop_ready = !active_q;
  assign flush_modify_request_free = !request_valid_q;

  // Drop the request and end the hand-over of a QP whose row is reset, because either can wait
  // here for the tracker longer than the generation lasts
  assign request_reset = sched_flush_reset_valid && sched_flush_reset_qpn == request_q.qpn;
  assign job_reset = sched_flush_reset_valid && sched_flush_reset_qpn == job_q.qpn && active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      out_valid_q <= 1'b0;
      request_valid_q <= 1'b0;
    end else begin
      if (!active_q) begin
        active_q <= job_pop_valid && !job_drop;
      end else if (!job_more) begin
        active_q <= 1'b0;
      end
      if (take_emit || take_request || take_flush) begin
        out_valid_q <= 1'b1;
      end else if (retx_sched_start_ready) begin
        out_valid_q <= 1'b0;
      end
      if (modify_flush_request_valid) begin
        request_valid_q <= 1'b1;
      end else if (take_request || request_reset) begin
        request_valid_q <= 1'b0;
      end
    end
  end

  // Load the request word while the register is free, so the late push decides only the valid
  always_ff @(posedge clk) begin
    if (!request_valid_q) begin
      request_q <= modify_flush_request;
    end
  end

  always_ff @(posedge clk) begin
    if (!active_q && job_pop_valid) begin
      job_q <= job_pop;
    end else if (job_reset) begin
      job_q.from <= job_q.to;
    end else if (take_flush) begin
      job_q.from <= job_q.from + wqe_idx_t'(group);
    end
    if (take_emit) begin
      out_q <= emit_flush_start;
    end else if (take_request) begin
      out_q <= request_event;
    end else if (take_flush) begin
      out_q <= flush_event;
    end
  end

  assign sched_retx_start_valid = out_valid_q;
  assign sched_retx_start = out_q;
  assign flush_sched_idle = !active_q && !job_pop_valid && !request_valid_q;

endmodule
