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

  // Job queue
  logic job_pop_valid;
  logic job_pop_ready;
  flush_job_t job_pop;
  logic [$clog2(JobDepth+1)-1:0] job_count;

  // Space is reserved for every op in flight before it issues
  /* verilator lint_off UNUSEDSIGNAL */
  logic job_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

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

  rcz_fifo #(
      .WIDTH($bits(flush_job_t)),
      .DEPTH(JobDepth)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(modify_flush_push_valid),
      .push_ready(job_push_ready),
      .push_data (modify_flush_push),
      .pop_valid (job_pop_valid),
      .pop_ready (job_pop_ready),
      .pop_data  (job_pop),
      .count     (job_count)
  );

  assign flush_sched_space = job_count <= ($clog2(JobDepth + 1))'(JobDepth - 3);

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
        active_q <= job_pop_valid;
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
