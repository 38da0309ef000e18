// Receive path assertions

module rcz_rx_chk
  import rcz_pkg::*;
  import rcz_rx_pkg::*;
(
    input logic               clk,
    // verilator lint_off SYNCASYNCNET
    // The reset clears the shadow state asynchronously and only disables the properties.
    input logic               rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic               mac_rx_tvalid,
    input logic               mac_rx_tready,
    input logic               mac_rx_tlast,
    input logic               qpc_rx_init_busy,
    input logic               rx_qpc_state_read,
    input logic               rx_resp_req_valid,
    input logic               resp_rx_req_ready,
    input rx_req_hdr_t        rx_resp_req,
    input logic               rx_retx_hdr_valid,
    input logic               retx_rx_hdr_ready,
    input rx_rsp_hdr_t        rx_retx_hdr,
    input logic               resp_rx_disp_valid,
    input logic               rx_resp_disp_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag and the kind of a disposition are checked here.
    input disposition_t       resp_rx_disp,
    // verilator lint_on UNUSEDSIGNAL
    input logic               retx_rx_disp_valid,
    input logic               rx_retx_disp_ready,
    // verilator lint_off UNUSEDSIGNAL
    input disposition_t       retx_rx_disp,
    // verilator lint_on UNUSEDSIGNAL
    input logic               rx_dma_wr_req_valid,
    input logic               dma_wr_rx_req_ready,
    input dma_wr_req_t        rx_dma_wr_req,
    input logic               rx_dma_wr_beat_valid,
    input logic               dma_wr_rx_beat_ready,
    input dma_wr_beat_t       rx_dma_wr_beat,
    input logic               exc_tvalid,
    input logic               exc_tready,
    input data_t              exc_tdata,
    input keep_t              exc_tkeep,
    input logic               exc_tlast,
    input logic         [3:0] exc_tuser,
    input tag_t               rx_all_arrival_next,
    input tag_t               rx_all_drain_next,
    input logic               release_valid,
    input tag_t               release_tag,
    input logic               self_valid,
    input tag_t               self_tag,
    input logic               req_queue_push,
    input logic               req_queue_ready,
    input logic               rsp_queue_push,
    input logic               rsp_queue_ready,
    input logic               record_push,
    input logic               record_ready,
    input logic               exc_queue_push,
    input logic               exc_queue_ready,
    input logic               exc_beat_push,
    input logic               exc_beat_ready,
    input logic               drain_job_push,
    input logic               drain_job_ready,
    input logic               drain_beat_push,
    input logic               drain_beat_ready,
    input logic         [6:0] exc_committed,
    input logic               exc_read_en,
    input logic               drain_read_en,
    input logic               drain_read_grant,
    input logic         [8:0] ingress_used
);

  typedef logic [DISP_INDEX_W-1:0] index_t;

  logic   [DISP_SLOTS-1:0] released_q;
  logic   [DISP_SLOTS-1:0] disposed_q;
  logic   [DISP_SLOTS-1:0] write_kind_q;
  logic                    resp_fire;
  logic                    retx_fire;
  logic                    started_q;
  tag_t                    drain_prev_q;
  logic                    drain_step;
  index_t                  drain_index;
  logic                    exc_in_frame_q;
  logic                    exc_keep_good;
  logic   [           3:0] exc_reason_q;

  assign resp_fire = resp_rx_disp_valid && rx_resp_disp_ready;
  assign retx_fire = retx_rx_disp_valid && rx_retx_disp_ready;
  // Remember the drain tag of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q    <= 1'b0;
      drain_prev_q <= '0;
    end else begin
      started_q    <= 1'b1;
      drain_prev_q <= rx_all_drain_next;
    end
  end

  assign drain_step  = started_q && (rx_all_drain_next != drain_prev_q);
  assign drain_index = index_t'(drain_prev_q);

  // Return true if a tag is released and not yet drained
  function automatic logic tag_pending(input tag_t tag);
    return tag_t'(tag - rx_all_drain_next) < tag_t'(rx_all_arrival_next - rx_all_drain_next);
  endfunction

  // Check controls are known
  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mac_rx_tready,
        rx_resp_req_valid,
        rx_retx_hdr_valid,
        rx_resp_disp_ready,
        rx_retx_disp_ready,
        rx_dma_wr_req_valid,
        rx_dma_wr_beat_valid,
        exc_tvalid,
        rx_qpc_state_read
      }
  ))
  else $error("rcz_rx: an output control is unknown");

  assert_tready_init :
  assert property (@(posedge clk) disable iff (!rst_n) qpc_rx_init_busy |=> !mac_rx_tready)
  else $error("rcz_rx: mac_rx_tready high during the init sweep");

  // Check output handshakes hold
  assert_resp_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_resp_req_valid && !resp_rx_req_ready |=>
                   rx_resp_req_valid && $stable(
      rx_resp_req
  ))
  else $error("rcz_rx: request header withdrawn or changed before ready");

  assert_retx_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_retx_hdr_valid && !retx_rx_hdr_ready |=>
                   rx_retx_hdr_valid && $stable(
      rx_retx_hdr
  ))
  else $error("rcz_rx: response header withdrawn or changed before ready");

  assert_dma_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_dma_wr_req_valid && !dma_wr_rx_req_ready |=>
                   rx_dma_wr_req_valid && $stable(
      rx_dma_wr_req
  ))
  else $error("rcz_rx: write request withdrawn or changed before ready");

  assert_dma_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_dma_wr_beat_valid && !dma_wr_rx_beat_ready |=>
                   rx_dma_wr_beat_valid && $stable(
      rx_dma_wr_beat
  ))
  else $error("rcz_rx: write beat withdrawn or changed before ready");

  assert_exc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exc_tvalid && !exc_tready |=>
                   exc_tvalid && $stable(
      {exc_tdata, exc_tkeep, exc_tlast, exc_tuser}
  ))
  else $error("rcz_rx: exception beat withdrawn or changed before ready");

  // Check exception frames stay whole
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_in_frame_q <= 1'b0;
      exc_reason_q   <= '0;
    end else if (exc_tvalid && exc_tready) begin
      exc_in_frame_q <= !exc_tlast;
      exc_reason_q   <= exc_tuser;
    end
  end

  assert_exc_continuous :
  assert property (@(posedge clk) disable iff (!rst_n) exc_in_frame_q |-> exc_tvalid)
  else $error("rcz_rx: exc_tvalid fell inside a frame");

  assert_exc_reason_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exc_in_frame_q && exc_tvalid |-> exc_tuser == exc_reason_q)
  else $error("rcz_rx: exception reason changed inside a frame");

  assign exc_keep_good = exc_tlast ? exc_tkeep[0] && ((exc_tkeep & (exc_tkeep + 1'b1)) == '0) :
      &exc_tkeep;

  assert_exc_keep :
  assert property (@(posedge clk) disable iff (!rst_n) exc_tvalid |-> exc_keep_good)
  else $error("rcz_rx: exception keep is not contiguous or an inner beat is partial");

  assert_exc_reason_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exc_tvalid |-> exc_tuser >= 4'(EXC_NOT_IPV4) && exc_tuser <= 4'(EXC_UNKNOWN_QP))
  else $error("rcz_rx: exception reason %0d is not a reason code", exc_tuser);

  // Check no queue overflows, which the buffer size rules out
  assert_req_queue :
  assert property (@(posedge clk) disable iff (!rst_n) req_queue_push |-> req_queue_ready)
  else $error("rcz_rx: request header queue overflow");

  assert_rsp_queue :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_queue_push |-> rsp_queue_ready)
  else $error("rcz_rx: response header queue overflow");

  assert_record_queue :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> record_ready)
  else $error("rcz_rx: frame record queue overflow");

  assert_exc_queue :
  assert property (@(posedge clk) disable iff (!rst_n) exc_queue_push |-> exc_queue_ready)
  else $error("rcz_rx: exception frame queue overflow");

  assert_exc_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) exc_beat_push |-> exc_beat_ready)
  else $error("rcz_rx: exception FIFO overflow");

  assert_drain_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) drain_job_push |-> drain_job_ready)
  else $error("rcz_rx: drain job queue overflow");

  assert_drain_beats :
  assert property (@(posedge clk) disable iff (!rst_n) drain_beat_push |-> drain_beat_ready)
  else $error("rcz_rx: drain beat FIFO overflow");

  assert_exc_committed :
  assert property (@(posedge clk) disable iff (!rst_n) exc_committed <= 7'(EXC_FIFO_BEATS))
  else $error("rcz_rx: %0d exception beats committed", exc_committed);

  assert_buffer_space :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_used <= 9'(RX_BUF_BEATS))
  else $error("rcz_rx: receive buffer overrun");

  assert_read_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_read_en && drain_read_grant |-> !exc_read_en)
  else $error("rcz_rx: two reads of the buffer in one cycle");

  // Check tags: in flight tags fit the table, and the drain moves one tag at a time
  assert_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tag_t'(rx_all_arrival_next - rx_all_drain_next) <= tag_t'(DISP_SLOTS))
  else $error("rcz_rx: more tags in flight than table entries");

  assert_release_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |-> release_tag == rx_all_arrival_next)
  else $error("rcz_rx: a frame released out of tag order");

  assert_arrival_step :
  assert property (@(posedge clk) disable iff (!rst_n) rx_all_arrival_next == tag_t'($past(
      rx_all_arrival_next
  ) + $past(
      release_valid
  )))
  else $error("rcz_rx: arrival tag moved without a release");

  assert_drain_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   started_q |-> tag_t'(rx_all_drain_next - drain_prev_q) <= 1)
  else $error("rcz_rx: drain tag jumped");

  // Check every released tag gets exactly one disposition before it drains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q   <= '0;
      disposed_q   <= '0;
      write_kind_q <= '0;
    end else begin
      if (drain_step) begin
        assert (disposed_q[drain_index])
        else $error("rcz_rx: tag %0d drained without a disposition", drain_prev_q);
        released_q[drain_index] <= 1'b0;
        disposed_q[drain_index] <= 1'b0;
      end
      if (release_valid) begin
        assert (!released_q[index_t'(release_tag)])
        else $error("rcz_rx: tag %0d released twice", release_tag);
        released_q[index_t'(release_tag)] <= 1'b1;
      end
      if (self_valid) begin
        assert (release_valid && self_tag == release_tag)
        else $error("rcz_rx: own disposition for tag %0d outside its release", self_tag);
        disposed_q[index_t'(self_tag)]   <= 1'b1;
        write_kind_q[index_t'(self_tag)] <= 1'b0;
      end
      if (resp_fire) begin
        assert (tag_pending(resp_rx_disp.tag) && !disposed_q[index_t'(resp_rx_disp.tag)])
        else
          $error(
              "rcz_rx: responder disposition for tag %0d not pending or repeated", resp_rx_disp.tag
          );
        disposed_q[index_t'(resp_rx_disp.tag)]   <= 1'b1;
        write_kind_q[index_t'(resp_rx_disp.tag)] <= resp_rx_disp.kind == DISP_WRITE;
      end
      if (retx_fire) begin
        assert (tag_pending(
            retx_rx_disp.tag
        ) && !disposed_q[index_t'(retx_rx_disp.tag)] &&
            !(resp_fire && resp_rx_disp.tag == retx_rx_disp.tag))
        else
          $error(
              "rcz_rx: tracker disposition for tag %0d not pending or repeated", retx_rx_disp.tag
          );
        disposed_q[index_t'(retx_rx_disp.tag)]   <= 1'b1;
        write_kind_q[index_t'(retx_rx_disp.tag)] <= retx_rx_disp.kind == DISP_WRITE;
      end
    end
  end

  assert_write_drains_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_dma_wr_req_valid && dma_wr_rx_req_ready |->
                   disposed_q[index_t'(rx_all_drain_next)] &&
                   write_kind_q[index_t'(rx_all_drain_next)] ##1
                   rx_all_drain_next == tag_t'($past(
      rx_all_drain_next
  ) + 1'b1))
  else $error("rcz_rx: write request not for the tag at the drain");

  // Cover corners
  cover_back_to_back_frames :
  cover property (@(posedge clk) disable iff (!rst_n)
                  release_valid ##1 release_valid ##1 release_valid);

  cover_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) mac_rx_tvalid && !mac_rx_tready &&
                                                      !qpc_rx_init_busy);

  cover_disposition_collision :
  cover property (@(posedge clk) disable iff (!rst_n)
                  resp_fire && retx_fire && resp_rx_disp.kind == DISP_WRITE &&
                  retx_rx_disp.kind == DISP_WRITE);

  cover_exception_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) exc_committed == 7'(EXC_FIFO_BEATS));

  cover_frame_end :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mac_rx_tvalid && mac_rx_tready && mac_rx_tlast);

endmodule
