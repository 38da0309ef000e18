// Receive exception stream

module rcz_rx_exc
  import rcz_pkg::*;
  import rcz_rx_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                classify_exc_candidate_valid_s4,
    input  buf_addr_t           classify_exc_candidate_start_s4,
    input  logic                classify_exc_frame_valid_s5,
    input  rx_exc_frame_t       classify_exc_frame_s5,
    output logic                exc_classify_fit_s5,
    output logic                exc_buffer_read_en,
    output buf_addr_t           exc_buffer_read_addr,
    input  data_t               buffer_read_data,
    output logic                exc_tvalid,
    input  logic                exc_tready,
    output data_t               exc_tdata,
    output keep_t               exc_tkeep,
    output logic                exc_tlast,
    output logic          [3:0] exc_tuser,
    output exc_count_t          exc_drain_done_count,
    output logic                exc_csr_frame,
    output logic                exc_csr_drop
);

  localparam int CommitW = $clog2(EXC_FIFO_BEATS + 1);
  localparam int FreeW = CommitW + 1;

  typedef struct packed {
    data_t data;
    keep_t keep;
    logic last;
    exc_reason_e reason;
  } exc_beat_t;

  typedef struct packed {
    keep_t keep;
    logic last;
    exc_reason_e reason;
  } beat_info_t;

  logic          [                 CommitW-1:0] committed_q;
  logic                                         pop_fire;
  logic          [                   FreeW-1:0] free_stay;
  logic                                         fit_stay;
  logic                                         fit_pop;
  logic                                         fit;
  rx_exc_frame_t                                frame;

  logic                                         queue_push;
  logic                                         queue_valid;
  logic                                         queue_pop;
  rx_exc_frame_t                                queue_head;

  logic                                         active_q;
  buf_addr_t                                    active_ptr_q;
  frame_beats_t                                 active_left_q;
  beat_count_t                                  active_last_bytes_q;
  exc_reason_e                                  active_reason_q;
  logic                                         prefetch_q;
  logic                                         idle;
  logic                                         start_prefetched;
  logic                                         start_direct;
  logic                                         start_queue;
  logic                                         read_now;
  buf_addr_t                                    read_ptr;
  frame_beats_t                                 read_left;
  beat_count_t                                  read_last_bytes;
  exc_reason_e                                  read_reason;
  logic                                         prefetch_issue;
  logic                                         frame_done;
  exc_count_t                                   done_count_q;

  logic                                         land_valid_q;
  beat_info_t                                   land_info_q;
  beat_info_t                                   push_info;
  logic                                         push_valid;
  exc_beat_t                                    push_beat;
  exc_beat_t                                    pop_beat;

  // verilator lint_off UNUSEDSIGNAL
  // The bound checker reads the FIFO levels.
  logic                                         queue_push_ready;
  logic          [$clog2(EXC_FIFO_BEATS+1)-1:0] queue_count;
  logic                                         push_ready;
  logic          [$clog2(EXC_FIFO_BEATS+1)-1:0] beat_count;
  // verilator lint_on UNUSEDSIGNAL

  function automatic beat_info_t info_of(input logic last, input beat_count_t last_bytes,
                                         input exc_reason_e reason);
    beat_info_t info;
    info.keep   = last ? keep_through(BEAT_OFFSET_W'(last_bytes - 1'b1)) : '1;
    info.last   = last;
    info.reason = reason;
    return info;
  endfunction

  // Judge fit
  // A beat that leaves this cycle counts as free. Both results come from registers, so the
  // late exc_tready only selects one.
  assign frame = classify_exc_frame_s5;
  assign pop_fire = exc_tvalid && exc_tready;
  assign free_stay = FreeW'(EXC_FIFO_BEATS) - FreeW'(committed_q);
  assign fit_stay = FreeW'(frame.beats) <= free_stay;
  assign fit_pop = FreeW'(frame.beats) <= free_stay + 1'b1;
  assign fit = classify_exc_frame_valid_s5 && (pop_fire ? fit_pop : fit_stay);
  assign exc_classify_fit_s5 = fit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
    end else if (fit || pop_fire) begin
      committed_q <= committed_q + (fit ? CommitW'(frame.beats) : '0) - CommitW'(pop_fire);
    end
  end

  // Choose the beat to copy
  // Beat 0 is read while the frame is judged, so the frame reaches the port the cycle after
  // its verdict. Back-to-back largest frames then fit while exc_tready is high.
  assign idle = !active_q && !queue_valid;
  assign start_prefetched = fit && prefetch_q && (frame.beats != FRAME_BEATS_W'(1));
  assign start_direct = fit && !prefetch_q && idle;
  assign queue_push = fit && !idle;
  assign start_queue = !active_q && queue_valid;
  assign queue_pop = start_queue;
  assign read_now = active_q || start_prefetched || start_direct || start_queue;
  assign prefetch_issue = classify_exc_candidate_valid_s4 && idle && !read_now && !queue_push;

  always_comb begin
    read_ptr = active_ptr_q;
    read_left = active_left_q;
    read_last_bytes = active_last_bytes_q;
    read_reason = active_reason_q;
    if (!active_q) begin
      if (start_queue) begin
        read_ptr = queue_head.start;
        read_left = queue_head.beats;
        read_last_bytes = queue_head.last_bytes;
        read_reason = queue_head.reason;
      end else begin
        read_ptr = start_prefetched ? frame.start + 1'b1 : frame.start;
        read_left = start_prefetched ? frame.beats - 1'b1 : frame.beats;
        read_last_bytes = frame.last_bytes;
        read_reason = frame.reason;
      end
    end
  end

  assign exc_buffer_read_en   = read_now || prefetch_issue;
  assign exc_buffer_read_addr = read_now ? read_ptr : classify_exc_candidate_start_s4;

  // Queue frames that wait for the copier
  rcz_fifo #(
      .WIDTH($bits(rx_exc_frame_t)),
      .DEPTH(EXC_FIFO_BEATS)
  ) u_frame_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (frame),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // Step through the frame being copied
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      prefetch_q <= 1'b0;
    end else begin
      prefetch_q <= prefetch_issue;
      if (read_now) begin
        active_q <= read_left != FRAME_BEATS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      active_ptr_q        <= read_ptr + 1'b1;
      active_left_q       <= read_left - 1'b1;
      active_last_bytes_q <= read_last_bytes;
      active_reason_q     <= read_reason;
    end
  end

  // Count frames whose beats have all been read
  assign frame_done = (read_now && (read_left == FRAME_BEATS_W'(1))) ||
      (fit && prefetch_q && (frame.beats == FRAME_BEATS_W'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q <= '0;
    end else if (frame_done) begin
      done_count_q <= done_count_q + 1'b1;
    end
  end

  assign exc_drain_done_count = done_count_q;

  // Land read beats in the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= read_now;
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      land_info_q <= info_of(read_left == FRAME_BEATS_W'(1), read_last_bytes, read_reason);
    end
  end

  assign push_valid = land_valid_q || (fit && prefetch_q);
  assign push_info = land_valid_q ? land_info_q : info_of(
      frame.beats == FRAME_BEATS_W'(1), frame.last_bytes, frame.reason
  );
  assign push_beat = '{
          data: buffer_read_data,
          keep: push_info.keep,
          last: push_info.last,
          reason: push_info.reason
      };

  rcz_fifo #(
      .WIDTH($bits(exc_beat_t)),
      .DEPTH(EXC_FIFO_BEATS)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_beat),
      .pop_valid (exc_tvalid),
      .pop_ready (exc_tready),
      .pop_data  (pop_beat),
      .count     (beat_count)
  );

  assign exc_tdata = pop_beat.data;
  assign exc_tkeep = pop_beat.keep;
  assign exc_tlast = pop_beat.last;
  assign exc_tuser = pop_beat.reason;

  // Count frames sent and dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_csr_frame <= 1'b0;
      exc_csr_drop  <= 1'b0;
    end else begin
      exc_csr_frame <= pop_fire && pop_beat.last;
      exc_csr_drop  <= classify_exc_frame_valid_s5 && !fit;
    end
  end

endmodule
