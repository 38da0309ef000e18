// Receive drain in arrival order

module rcz_rx_drain
  import rcz_pkg::*;
  import rcz_rx_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             classify_drain_record_valid_s5,
    input  rx_frame_record_t classify_drain_record_s5,
    output tag_t             drain_disp_issue_tag,
    output logic             drain_disp_issue,
    input  logic             disp_drain_valid,
    input  disp_kind_e       disp_drain_kind,
    input  rx_disp_target_t  disp_drain_target,
    input  exc_count_t       exc_drain_done_count,
    output logic             rx_dma_wr_req_valid,
    input  logic             dma_wr_rx_req_ready,
    output dma_wr_req_t      rx_dma_wr_req,
    output logic             rx_dma_wr_beat_valid,
    input  logic             dma_wr_rx_beat_ready,
    output dma_wr_beat_t     rx_dma_wr_beat,
    output logic             drain_buffer_read_en,
    input  logic             buffer_drain_read_grant,
    output buf_addr_t        drain_buffer_read_addr,
    input  data_t            buffer_read_data,
    output logic             drain_ingress_free_valid,
    output frame_beats_t     drain_ingress_free_beats,
    output tag_t             drain_all_drain_next
);

  localparam int JobDepth = 4;
  localparam int JobCountW = $clog2(JobDepth + 1);
  localparam int BeatDepth = 4;
  localparam int BeatCountW = $clog2(BeatDepth + 1);

  logic                                        record_valid;
  rx_frame_record_t                            record;

  tag_t                                        issue_tag_q;
  tag_t                                        drain_next_q;
  exc_count_t                                  exc_seen_q;
  logic                                        exc_ready;
  logic                                        candidate_ready;
  logic                                        candidate_write;
  logic                                        drain_fire;
  logic                                        can_load;
  logic                                        job_room;
  logic                                        drain_valid_q;
  logic                                        drain_write_q;
  dma_wr_req_t                                 request_q;
  rx_drain_job_t                               drain_job_q;

  logic                                        job_push;
  rx_drain_job_t                               job_push_data;
  logic                                        job_valid;
  rx_drain_job_t                               job;
  logic                                        job_pop;
  logic             [           JobCountW-1:0] job_count;

  frame_beats_t                                read_count_q;
  logic                                        job_reads;
  logic                                        read_last;
  logic                                        read_now;
  logic                                        land_valid_q;
  logic                                        land_last_q;
  logic                                        free_valid_q;
  frame_beats_t                                free_beats_q;
  dma_wr_beat_t                                beat_push;
  logic             [          BeatCountW-1:0] beat_count;

  // verilator lint_off UNUSEDSIGNAL
  // The bound checker reads the FIFO levels.
  logic                                        job_push_ready;
  logic                                        record_push_ready;
  logic             [$clog2(DISP_SLOTS+1)-1:0] record_count;
  logic                                        beat_push_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Keep frame records in tag order
  rcz_fifo #(
      .WIDTH($bits(rx_frame_record_t)),
      .DEPTH(DISP_SLOTS)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(classify_drain_record_valid_s5),
      .push_ready(record_push_ready),
      .push_data (classify_drain_record_s5),
      .pop_valid (record_valid),
      .pop_ready (drain_disp_issue),
      .pop_data  (record),
      .count     (record_count)
  );

  // Decide the frame at the issue tag
  // A frame for firmware waits until its copy has been read out of the buffer.
  assign exc_ready = !record.exc_copy || (exc_drain_done_count != exc_seen_q);
  assign candidate_ready = record_valid && disp_drain_valid && exc_ready;
  assign candidate_write = (disp_drain_kind == DISP_WRITE) && (record.payload_beats != '0);

  // Every frame passes one drain register, so writes and other frames drain one per cycle in
  // any mix. A write leaves it when the write queue takes the request, any other frame at once.
  assign drain_fire = drain_valid_q && (!drain_write_q || dma_wr_rx_req_ready);
  assign can_load = !drain_valid_q || drain_fire;
  assign job_room = {1'b0, job_count} + (JobCountW + 1)'(drain_fire) < (JobCountW + 1)'(JobDepth);
  assign drain_disp_issue = candidate_ready && can_load && job_room;
  assign drain_disp_issue_tag = issue_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_tag_q   <= '0;
      drain_next_q  <= '0;
      exc_seen_q    <= '0;
      drain_valid_q <= 1'b0;
      drain_write_q <= 1'b0;
    end else begin
      if (drain_disp_issue) begin
        issue_tag_q <= issue_tag_q + 1'b1;
      end
      if (drain_fire) begin
        drain_next_q <= drain_next_q + 1'b1;
      end
      if (drain_disp_issue && record.exc_copy) begin
        exc_seen_q <= exc_seen_q + 1'b1;
      end
      if (drain_disp_issue) begin
        drain_valid_q <= 1'b1;
        drain_write_q <= candidate_write;
      end else if (drain_fire) begin
        drain_valid_q <= 1'b0;
      end
    end
  end

  assign drain_all_drain_next = drain_next_q;

  // Hold the frame and its write request
  // A write's tag drains when the write queue takes the request, before its beats.
  always_ff @(posedge clk) begin
    if (drain_disp_issue) begin
      request_q.kind          <= WR_KIND_PAYLOAD;
      request_q.qpn           <= disp_drain_target.qpn;
      request_q.gen           <= disp_drain_target.gen;
      request_q.addr          <= disp_drain_target.addr;
      request_q.length        <= record.payload_length;
      request_q.source_offset <= record.payload_offset;
      drain_job_q.read_start  <= record.start + buf_addr_t'(record.payload_beat);
      drain_job_q.read_beats  <= candidate_write ? record.payload_beats : '0;
      drain_job_q.free_beats  <= record.beats;
    end
  end

  assign rx_dma_wr_req_valid = drain_valid_q && drain_write_q;
  assign rx_dma_wr_req = request_q;

  // Queue buffer work in drain order
  assign job_push = drain_fire;
  assign job_push_data = drain_job_q;

  rcz_fifo #(
      .WIDTH($bits(rx_drain_job_t)),
      .DEPTH(JobDepth)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_push),
      .push_ready(job_push_ready),
      .push_data (job_push_data),
      .pop_valid (job_valid),
      .pop_ready (job_pop),
      .pop_data  (job),
      .count     (job_count)
  );

  // Read payload beats, then free the whole frame
  assign job_reads = job.read_beats != '0;
  assign read_last = read_count_q + 1'b1 == job.read_beats;
  assign drain_buffer_read_en = job_valid && job_reads &&
      ({1'b0, beat_count} + (BeatCountW + 1)'(land_valid_q) < (BeatCountW + 1)'(BeatDepth));
  assign drain_buffer_read_addr = job.read_start + buf_addr_t'(read_count_q);
  assign read_now = drain_buffer_read_en && buffer_drain_read_grant;
  assign job_pop = job_valid && (!job_reads || (read_now && read_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q <= '0;
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= read_now;
      if (job_pop) begin
        read_count_q <= '0;
      end else if (read_now) begin
        read_count_q <= read_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      land_last_q <= read_last;
    end
  end

  // Free the frame a cycle later, which keeps the buffer read arbitration off the tready path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= job_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      free_beats_q <= job.free_beats;
    end
  end

  assign drain_ingress_free_valid = free_valid_q;
  assign drain_ingress_free_beats = free_beats_q;

  // Buffer payload beats for the write queue
  assign beat_push = '{data: buffer_read_data, last: land_last_q};

  rcz_fifo #(
      .WIDTH($bits(dma_wr_beat_t)),
      .DEPTH(BeatDepth)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(land_valid_q),
      .push_ready(beat_push_ready),
      .push_data (beat_push),
      .pop_valid (rx_dma_wr_beat_valid),
      .pop_ready (dma_wr_rx_beat_ready),
      .pop_data  (rx_dma_wr_beat),
      .count     (beat_count)
  );

endmodule
