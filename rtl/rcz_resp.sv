// Responder

module rcz_resp
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int BANKS = 4,
    parameter int RING_DEPTH = 8,
    parameter int FETCH_IDS = 16,
    parameter int OUT_DEPTH = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              resp_qpc_init_done,
    input  logic                              rx_resp_req_valid,
    output logic                              resp_rx_req_ready,
    input  rx_req_hdr_t                       rx_resp_req,
    output logic                              resp_rx_disp_valid,
    input  logic                              rx_resp_disp_ready,
    output disposition_t                      resp_rx_disp,
    input  tag_t                              rx_resp_drain_next,
    input  tag_t                              rx_resp_arrival_next,
    input  logic                              csr_resp_rq_db_valid,
    output logic                              resp_csr_rq_db_ready,
    input  doorbell_t                         csr_resp_rq_db,
    input  logic                              qpc_resp_cfg_valid,
    output logic                              resp_qpc_cfg_ready,
    input  qp_cfg_t                           qpc_resp_cfg,
    output logic                              resp_build_cfg_busy,
    output logic           [  ACK_OWED_W-1:0] resp_build_ack_owed,
    input  logic                              qpc_resp_mr_valid,
    output logic                              resp_qpc_mr_ready,
    input  logic           [    MR_IDX_W-1:0] qpc_resp_mr_index,
    input  mr_entry_t                         qpc_resp_mr_entry,
    output logic                              resp_qpc_err_valid,
    input  logic                              qpc_resp_err_ready,
    output qp_err_t                           resp_qpc_err,
    output logic                              resp_build_ack_valid,
    input  logic                              build_resp_ack_ready,
    output tx_ack_desc_t                      resp_build_ack,
    output logic                              resp_rresp_job_valid,
    input  logic                              rresp_resp_job_ready,
    output read_job_t                         resp_rresp_job,
    output logic                              resp_rresp_job_aged,
    output logic                              resp_rresp_job_reset,
    input  logic                              rresp_resp_done_valid,
    output logic                              resp_rresp_done_ready,
    input  read_job_done_t                    rresp_resp_done,
    output logic                              resp_cq_cmp_valid,
    input  logic                              cq_resp_cmp_ready,
    output completion_t                       resp_cq_cmp,
    output logic                              resp_cq_cmp_aged,
    output logic                              resp_dma_rd_req_valid,
    input  logic                              dma_rd_resp_req_ready,
    output dma_rd_req_t                       resp_dma_rd_req,
    input  logic                              dma_rd_resp_beat_valid,
    output logic                              resp_dma_rd_beat_ready,
    input  dma_rd_beat_t                      dma_rd_resp_beat,
    output logic           [NUM_COUNTERS-1:0] resp_csr_count
);

  localparam int RowWidth = $bits(resp_row_t);
  localparam int KindWidth = $bits(op_kind_e);
  localparam int CountWidth = $clog2(OUT_DEPTH + 1);
  localparam int QpIndexWidth = $clog2(NUM_QP);

  // Check parameters
  if (NUM_QP < NUM_QP_MIN || NUM_QP > NUM_QP_MAX || (NUM_QP & (NUM_QP - 1)) != 0) begin : g_bad_num_qp
    $error("NUM_QP must be a power of two from 64 to 4096");
  end
  if (OUT_DEPTH < 8) begin : g_bad_out_depth
    $error("OUT_DEPTH below 8 leaves no room beside the ops in flight");
  end
  if (OUT_DEPTH >= (1 << (ACK_OWED_W - 1))) begin : g_bad_owed_width
    $error("OUT_DEPTH must stay below half the range of the owed ACK count");
  end

  // One ACK queue entry
  typedef struct packed {
    qpn_t qpn;
    tag_t tag;
  } ack_entry_t;

  // Initialization
  logic                                     slice_init_done;
  logic                                     decode_init_done;
  logic                                     init_done;

  // Request ring and decode
  logic                                     ring_decode_valid;
  logic           [       RING_INDEX_W-1:0] ring_decode_slot;
  logic                                     decode_ring_valid;
  logic           [       RING_INDEX_W-1:0] decode_ring_slot;
  req_info_t                                decode_ring_info;
  logic                                     ring_issue_valid;
  qpn_t                                     ring_issue_qpn;
  logic           [       RING_INDEX_W-1:0] ring_issue_slot;
  logic                                     ring_epoch;
  req_info_t                                ring_load_info;
  logic                                     ring_commit_valid;
  tag_t                                     ring_commit_tag;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     ring_stalled;
  /* verilator lint_on UNUSEDSIGNAL */

  // Context broadcast held until its op has run
  logic                                     cfg_busy_q;
  logic                                     cfg_waiting_q;
  logic           [         CountWidth-1:0] ack_owed_q;
  qp_cfg_t                                  cfg_q;
  logic                                     cfg_take;
  logic                                     cfg_applied;
  logic                                     ack_pop;

  // Queues of QPNs
  logic                                     ack_queue_valid;
  ack_entry_t                               ack_queue_push;
  ack_entry_t                               ack_queue_head;
  logic           [         QpIndexWidth:0] ack_queue_count;
  // Read only by the bound checker, or not at all where a queue cannot fill
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     ack_queue_push_ready;
  logic                                     disp_push_ready;
  logic                                     cmp_push_ready;
  logic                                     job_push_ready;
  logic                                     ack_push_ready;
  logic                                     err_push_ready;
  logic                                     flush_queue_push_ready;
  logic           [         QpIndexWidth:0] flush_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     ack_head_old;
  logic                                     ack_head_passed;
  tag_t                                     drain_next_q;
  tag_t                                     drain_span_q;
  logic                                     flush_queue_valid;
  qpn_t                                     flush_queue_head;
  logic                                     flush_queue_pop;
  logic                                     flush_active_q;
  logic                                     flush_busy_q;
  qpn_t                                     flush_qpn_q;
  tag_t                                     flush_tag_q;
  // Only the flush tag is read from the row beside the modify stage
  /* verilator lint_off UNUSEDSIGNAL */
  resp_row_t                                row_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t                                     flush_newest_q;
  logic                                     flush_newest_passed_q;
  logic                                     flush_newest_passed;
  logic                                     flush_newest_load;
  logic                                     flush_tag_change;
  logic                                     flush_gate_q;
  logic                                     cfg_held_q;
  logic                                     cfg_tag_passed_q;
  logic                                     cfg_tag_passed;
  tag_t                                     frontier_q;
  tag_t                                     arrival_q;
  tag_t                                     taken_last;

  // Fetch
  logic                                     fetch_op_valid;
  resp_op_t                                 fetch_op;
  logic           [$clog2(OUT_DEPTH+1)-1:0] fetch_cmd_count;
  logic                                     modify_fetch_row_reset;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [          FETCH_IDS-1:0] fetch_ids_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output queues
  logic                                     job_reset_offer;
  logic                                     job_reset_held;
  logic           [         CountWidth-1:0] disp_count;
  logic           [         CountWidth-1:0] cmp_count;
  logic           [         CountWidth-1:0] job_count;
  logic           [         CountWidth-1:0] ack_count;
  logic           [         CountWidth-1:0] err_count;

  // Registered inputs
  logic                                     doorbell_push_ready;
  logic                                     doorbell_valid;
  doorbell_t                                doorbell;
  logic                                     done_push_ready;
  logic                                     doorbell_pop;
  logic                                     done_valid;
  read_job_done_t                           done;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [                    1:0] doorbell_count;
  logic           [                    1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Op choice
  logic           [                    1:0] inflight;
  logic                                     room_disp;
  logic                                     room_cmp;
  logic                                     room_job;
  logic                                     room_ack;
  logic                                     room_err;
  logic                                     room_fetch;
  logic                                     doorbell_in_range;
  logic                                     want_cfg;
  logic                                     want_fetch;
  logic                                     want_done;
  logic                                     want_doorbell;
  logic                                     want_ack;
  logic                                     want_request;
  logic                                     want_flush;
  logic                                     pick_valid;
  resp_op_t                                 pick_op;
  logic                                     op_ready;
  logic                                     op_fire;
  logic                                     take_cfg;
  logic                                     take_fetch;
  logic                                     take_done;
  logic                                     take_doorbell;
  logic                                     take_ack;
  logic                                     take_request;
  logic                                     take_flush;

  // Slice pipeline
  logic                                     valid_s1_q;
  resp_op_t                                 op_s1_q;
  logic                                     valid_s2_q;
  resp_op_t                                 op_s2_q;
  req_info_t                                info_s2_q;
  // Compared with the shadow pipeline by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     mod_valid;
  qpn_t                                     mod_qpn;
  logic           [          KindWidth-1:0] mod_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [           RowWidth-1:0] mod_row;
  resp_row_t                                modify_row_new;
  logic                                     modify_write;
  resp_fx_t                                 modify_fx;
  logic                                     modify_ring_commit;
  logic                                     modify_ring_squash;
  logic                                     modify_flush_continue;
  logic                                     modify_ring_wake;
  logic                                     valid_s3_q;
  resp_fx_t                                 fx_s3_q;


  assign init_done = slice_init_done && decode_init_done;
  assign resp_qpc_init_done = init_done;

  // Decode and check requests beside the ring
  rcz_resp_ring #(
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ring_enable           (init_done),
      .rx_resp_req_valid     (rx_resp_req_valid),
      .resp_rx_req_ready     (resp_rx_req_ready),
      .rx_resp_req_qpn       (rx_resp_req.qpn),
      .rx_resp_req_tag       (rx_resp_req.tag),
      .ring_decode_valid     (ring_decode_valid),
      .ring_decode_slot      (ring_decode_slot),
      .decode_ring_valid     (decode_ring_valid),
      .decode_ring_slot      (decode_ring_slot),
      .decode_ring_info      (decode_ring_info),
      .ring_issue_valid      (ring_issue_valid),
      .ring_issue_qpn        (ring_issue_qpn),
      .ring_issue_slot       (ring_issue_slot),
      .ring_epoch            (ring_epoch),
      .issue_ring_take       (take_request),
      .load_ring_slot        (op_s1_q.slot),
      .ring_load_info        (ring_load_info),
      .modify_ring_commit    (modify_ring_commit),
      .ring_commit_valid     (ring_commit_valid),
      .ring_commit_tag       (ring_commit_tag),
      .modify_ring_squash    (modify_ring_squash),
      .modify_ring_squash_qpn(op_s2_q.qpn),
      .modify_ring_wake      (modify_ring_wake),
      .modify_ring_wake_qpn  (op_s2_q.qpn),
      .ring_stalled          (ring_stalled)
  );

  rcz_resp_decode u_decode (
      .clk              (clk),
      .rst_n            (rst_n),
      .decode_init_done (decode_init_done),
      .qpc_resp_mr_valid(qpc_resp_mr_valid),
      .resp_qpc_mr_ready(resp_qpc_mr_ready),
      .qpc_resp_mr_index(qpc_resp_mr_index),
      .qpc_resp_mr_entry(qpc_resp_mr_entry),
      .ring_decode_valid(ring_decode_valid),
      .ring_decode_hdr  (rx_resp_req),
      .ring_decode_slot (ring_decode_slot),
      .decode_ring_valid(decode_ring_valid),
      .decode_ring_slot (decode_ring_slot),
      .decode_ring_info (decode_ring_info)
  );

  // Fetch receive WQEs and turn their returns into ops
  // The generation comes round after 256 row resets, and a WQE read can be held longer than
  // those take, so each row reset marks the QP's fetches that it finds in the fetch unit.
  assign modify_fetch_row_reset = valid_s2_q && op_s2_q.kind == KIND_CONFIG &&
      cfg_q.kind == CFG_ROW_RESET;

  rcz_resp_fetch #(
      .IDS      (FETCH_IDS),
      .CMD_DEPTH(OUT_DEPTH)
  ) u_fetch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pipe_fetch_cmd_valid      (valid_s3_q && fx_s3_q.fetch_valid),
      .pipe_fetch_cmd            (fx_s3_q.fetch),
      .modify_fetch_row_reset    (modify_fetch_row_reset),
      .modify_fetch_row_reset_qpn(op_s2_q.qpn),
      .fetch_cmd_count           (fetch_cmd_count),
      .resp_dma_rd_req_valid     (resp_dma_rd_req_valid),
      .dma_rd_resp_req_ready     (dma_rd_resp_req_ready),
      .resp_dma_rd_req           (resp_dma_rd_req),
      .dma_rd_resp_beat_valid    (dma_rd_resp_beat_valid),
      .resp_dma_rd_beat_ready    (resp_dma_rd_beat_ready),
      .dma_rd_resp_beat          (dma_rd_resp_beat),
      .fetch_op_valid            (fetch_op_valid),
      .fetch_op                  (fetch_op),
      .fetch_op_take             (take_fetch),
      .fetch_ids_busy            (fetch_ids_busy)
  );

  // Register doorbells and done reports, so no ready depends on another input
  rcz_fifo #(
      .WIDTH($bits(doorbell_t)),
      .DEPTH(2)
  ) u_doorbell_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(csr_resp_rq_db_valid && init_done),
      .push_ready(doorbell_push_ready),
      .push_data (csr_resp_rq_db),
      .pop_valid (doorbell_valid),
      .pop_ready (doorbell_pop),
      .pop_data  (doorbell),
      .count     (doorbell_count)
  );

  assign resp_csr_rq_db_ready = doorbell_push_ready && init_done;

  rcz_fifo #(
      .WIDTH($bits(read_job_done_t)),
      .DEPTH(2)
  ) u_done_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rresp_resp_done_valid && init_done),
      .push_ready(done_push_ready),
      .push_data (rresp_resp_done),
      .pop_valid (done_valid),
      .pop_ready (take_done),
      .pop_data  (done),
      .count     (done_count)
  );

  assign resp_rresp_done_ready = done_push_ready && init_done;

  // Hold one broadcast until its op has passed the modify stage, whatever the room at the
  // outputs
  // The builder is offered a broadcast only once this hold has ended, and counts the responses
  // still owed to it among the frames it waits for. Responses made after the op see the new
  // state, so none of a QP that a command stopped can follow them.
  assign resp_qpc_cfg_ready = init_done && !cfg_busy_q;
  assign cfg_take = qpc_resp_cfg_valid && resp_qpc_cfg_ready;
  assign cfg_applied = valid_s2_q && op_s2_q.kind == KIND_CONFIG;
  assign ack_pop = resp_build_ack_valid && build_resp_ack_ready;
  assign resp_build_cfg_busy = cfg_busy_q;
  assign resp_build_ack_owed = ACK_OWED_W'(ack_owed_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_busy_q <= 1'b0;
    end else if (cfg_take) begin
      cfg_busy_q <= 1'b1;
    end else if (cfg_applied) begin
      cfg_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_waiting_q <= 1'b0;
    end else if (cfg_take) begin
      cfg_waiting_q <= 1'b1;
    end else if (take_cfg) begin
      cfg_waiting_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_take) begin
      cfg_q <= qpc_resp_cfg;
    end
  end

  // Count down the responses queued ahead of the op as the builder takes them
  // The modify stage pushes a response in the cycle it builds it, and the op itself builds none,
  // so the queue holds every response made before the op when the op is in that stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_owed_q <= '0;
    end else if (cfg_applied) begin
      ack_owed_q <= ack_count - CountWidth'(ack_pop);
    end else if (ack_pop && ack_owed_q != '0) begin
      ack_owed_q <= ack_owed_q - 1'b1;
    end
  end

  // Queue QPNs with a response to send, each at most once
  // A QP queued again after its entry aged, or once its last read job is done, waits for every
  // request committed before its op, which the frontier has passed by the time it is queued
  assign ack_queue_push = '{
          qpn: fx_s3_q.qpn,
          tag: fx_s3_q.ackq_stamp ? taken_last : fx_s3_q.ackq_tag
      };

  rcz_fifo #(
      .WIDTH($bits(ack_entry_t)),
      .DEPTH(NUM_QP)
  ) u_ack_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s3_q && fx_s3_q.ackq_valid),
      .push_ready(ack_queue_push_ready),
      .push_data (ack_queue_push),
      .pop_valid (ack_queue_valid),
      .pop_ready (take_ack),
      .pop_data  (ack_queue_head),
      .count     (ack_queue_count)
  );

  // Register the drain pointer and its distance to the arrival pointer. A cycle-old pair only
  // delays the decision, because every queued tag arrived before the registered arrival pointer
  // was taken. The distance is taken before the register to keep the ack pick short.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_next_q <= '0;
      drain_span_q <= '0;
    end else begin
      drain_next_q <= rx_resp_drain_next;
      drain_span_q <= tag_t'(rx_resp_arrival_next - rx_resp_drain_next);
    end
  end

  // The queue keeps each QP's entry until its ACK op issues, which can take any number of frames
  // while the builder stalls, so a head that has waited longer than any tag stays in flight
  // counts as passed whatever its tag's number names by now
  rcz_tag_age #(
      .DEPTH(NUM_QP)
  ) u_ack_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .arrival_next(rx_resp_arrival_next),
      .count       (ack_queue_count),
      .pop         (take_ack),
      .head_old    (ack_head_old)
  );

  assign ack_head_passed = ack_head_old ||
      tag_t'(ack_queue_head.tag - drain_next_q) >= drain_span_q;

  // Queue QPNs whose receive queue flushes, each at most once
  rcz_fifo #(
      .WIDTH(QPN_W),
      .DEPTH(NUM_QP)
  ) u_flush_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s3_q && fx_s3_q.flushq_valid),
      .push_ready(flush_queue_push_ready),
      .push_data (fx_s3_q.qpn),
      .pop_valid (flush_queue_valid),
      .pop_ready (flush_queue_pop),
      .pop_data  (flush_queue_head),
      .count     (flush_queue_count)
  );

  // Flush one QP at a time, one WQE per op
  assign flush_queue_pop = flush_queue_valid && !flush_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active_q <= 1'b0;
    end else if (flush_queue_pop) begin
      flush_active_q <= 1'b1;
    end else if (valid_s2_q && op_s2_q.kind == KIND_FLUSH && !modify_flush_continue) begin
      flush_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy_q <= 1'b0;
    end else if (take_flush) begin
      flush_busy_q <= 1'b1;
    end else if (valid_s2_q && op_s2_q.kind == KIND_FLUSH) begin
      flush_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_queue_pop) begin
      flush_qpn_q <= flush_queue_head;
    end
  end

  // A flush op issues only once every request up to the newest flush tag taken has committed,
  // which covers the tag of every QP in ERR, and its completion carries the newest tag committed
  // before the op, so the completion writer holds it until the drain passes the QP's flush tag
  // but never waits on a request still to commit. A broadcast can wait at the input, and the
  // newest tag in its register, while any number of frames arrive, and after 65,536 of them the
  // number names a new frame. Each is therefore compared in every cycle and marked once it lies
  // before the frontier, a broadcast from its second cycle, when the registered arrival tag is
  // known to follow its flush tag. The op completes nothing if the row holds another tag and is
  // tried again with the row's tag; the first tag tried is the newest one taken.
  assign flush_newest_load = cfg_take && qpc_resp_cfg.kind == CFG_STATE &&
      qpc_resp_cfg.state == QPS_ERR;
  assign cfg_tag_passed = cfg_tag_passed_q || (cfg_held_q && tag_passed(
      qpc_resp_cfg.flush_tag, frontier_q, arrival_q
  ));
  assign flush_newest_passed = flush_newest_passed_q || tag_passed(
      flush_newest_q, frontier_q, arrival_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_newest_q <= '0;
      flush_newest_passed_q <= 1'b1;
      cfg_held_q <= 1'b0;
      cfg_tag_passed_q <= 1'b0;
    end else begin
      if (flush_newest_load) begin
        flush_newest_q <= qpc_resp_cfg.flush_tag;
        flush_newest_passed_q <= cfg_tag_passed;
      end else begin
        flush_newest_passed_q <= flush_newest_passed;
      end
      cfg_held_q <= qpc_resp_cfg_valid && !cfg_take;
      cfg_tag_passed_q <= qpc_resp_cfg_valid && !cfg_take && cfg_tag_passed;
    end
  end

  assign row_s2 = resp_row_t'(mod_row);
  assign flush_tag_change = flush_queue_pop || (valid_s2_q && op_s2_q.kind == KIND_FLUSH &&
                                                row_s2.flush_tag != flush_tag_q);

  always_ff @(posedge clk) begin
    if (flush_queue_pop) begin
      flush_tag_q <= flush_newest_q;
    end else if (valid_s2_q && op_s2_q.kind == KIND_FLUSH) begin
      flush_tag_q <= row_s2.flush_tag;
    end
  end

  // Sample the oldest request not committed, or the next tag to arrive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_q <= '0;
      arrival_q <= '0;
      flush_gate_q <= 1'b0;
    end else begin
      frontier_q <= ring_commit_valid ? ring_commit_tag :
          (rx_resp_req_valid ? rx_resp_req.tag : rx_resp_arrival_next);
      arrival_q <= rx_resp_arrival_next;
      flush_gate_q <= !flush_tag_change && !flush_newest_load && flush_newest_passed;
    end
  end

  // Newest tag committed, for flush completions and queued responses
  assign taken_last = frontier_q - 1'b1;

  // Leave room in every output queue for the ops already in flight
  assign inflight = 2'(valid_s1_q) + 2'(valid_s2_q) + 2'(valid_s3_q);
  assign room_disp = (CountWidth + 1)'(disp_count) + (CountWidth + 1)'(inflight) <
      (CountWidth + 1)'(OUT_DEPTH);
  assign room_cmp = (CountWidth + 1)'(cmp_count) + (CountWidth + 1)'(inflight) <
      (CountWidth + 1)'(OUT_DEPTH);
  assign room_job = (CountWidth + 1)'(job_count) + (CountWidth + 1)'(inflight) <
      (CountWidth + 1)'(OUT_DEPTH);
  assign room_ack = (CountWidth + 1)'(ack_count) + (CountWidth + 1)'(inflight) <
      (CountWidth + 1)'(OUT_DEPTH);
  assign room_err = (CountWidth + 1)'(err_count) + (CountWidth + 1)'(inflight) <
      (CountWidth + 1)'(OUT_DEPTH);
  assign room_fetch = (CountWidth + 1)'(fetch_cmd_count) + (CountWidth + 1)'(inflight) <
      (CountWidth + 1)'(OUT_DEPTH);

  // Offer each source's op
  assign doorbell_in_range = (QPN_W + 1)'(doorbell.qpn) < (QPN_W + 1)'(NUM_QP);
  assign want_cfg = init_done && cfg_waiting_q;
  assign want_fetch = init_done && fetch_op_valid && room_err;
  assign want_done = init_done && done_valid;
  assign want_doorbell = init_done && doorbell_valid && doorbell_in_range && room_fetch;
  assign want_ack = init_done && ack_queue_valid && ack_head_passed && room_ack;
  assign want_request = init_done && ring_issue_valid && room_disp && room_cmp && room_job &&
      room_fetch && room_err;
  assign want_flush = init_done && flush_active_q && !flush_busy_q && room_cmp && flush_gate_q;

  // Pick by fixed priority, without looking at the slice's ready
  always_comb begin
    pick_valid = 1'b1;
    pick_op = '0;
    if (want_cfg) begin
      pick_op.kind = KIND_CONFIG;
      pick_op.qpn  = cfg_q.qpn;
    end else if (want_fetch) begin
      pick_op = fetch_op;
    end else if (want_done) begin
      pick_op.kind = KIND_READ_DONE;
      pick_op.qpn  = done.qpn;
      pick_op.gen  = done.gen;
    end else if (want_doorbell) begin
      pick_op.kind = KIND_DOORBELL;
      pick_op.qpn = doorbell.qpn;
      pick_op.wqe_idx = doorbell.producer_index;
    end else if (want_ack) begin
      pick_op.kind = KIND_ACK;
      pick_op.qpn  = ack_queue_head.qpn;
      pick_op.aged = ack_head_old;
    end else if (want_request) begin
      pick_op.kind  = KIND_REQUEST;
      pick_op.qpn   = ring_issue_qpn;
      pick_op.slot  = ring_issue_slot;
      pick_op.epoch = ring_epoch;
    end else if (want_flush) begin
      pick_op.kind = KIND_FLUSH;
      pick_op.qpn = flush_qpn_q;
      pick_op.tag = flush_tag_q;
      pick_op.flush_stamp = taken_last;
    end else begin
      pick_valid = 1'b0;
    end
  end

  assign op_fire = pick_valid && op_ready;
  assign take_cfg = op_fire && want_cfg;
  assign take_fetch = op_fire && !want_cfg && want_fetch;
  assign take_done = op_fire && !want_cfg && !want_fetch && want_done;
  assign take_doorbell = op_fire && !want_cfg && !want_fetch && !want_done && want_doorbell;
  assign take_ack = op_fire && !want_cfg && !want_fetch && !want_done && !want_doorbell && want_ack;
  assign take_request = op_fire && !want_cfg && !want_fetch && !want_done && !want_doorbell &&
      !want_ack && want_request;
  assign take_flush = op_fire && !want_cfg && !want_fetch && !want_done && !want_doorbell &&
      !want_ack && !want_request && want_flush;

  // Out-of-range doorbells are taken and ignored
  assign doorbell_pop = take_doorbell || (doorbell_valid && !doorbell_in_range);

  // Run every op through the slice
  rcz_qpc_slice #(
      .ROW_W (RowWidth),
      .NUM_QP(NUM_QP),
      .BANKS (BANKS),
      .TAG_W (KindWidth)
  ) u_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_row   ('0),
      .init_done  (slice_init_done),
      .op_valid   (pick_valid),
      .op_ready   (op_ready),
      .op_qpn     (pick_op.qpn),
      .op_tag     (pick_op.kind),
      .mod_valid  (mod_valid),
      .mod_qpn    (mod_qpn),
      .mod_tag    (mod_tag),
      .mod_row    (mod_row),
      .mod_write  (modify_write),
      .mod_row_new(modify_row_new)
  );

  // Shadow the slice pipeline with the op fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= op_fire;
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_fire) begin
      op_s1_q <= pick_op;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      op_s2_q   <= op_s1_q;
      info_s2_q <= ring_load_info;
    end
  end

  // Modify the row
  rcz_resp_modify u_modify (
      .modify_valid         (valid_s2_q),
      .modify_op            (op_s2_q),
      .modify_row           (resp_row_t'(mod_row)),
      .modify_info          (info_s2_q),
      .modify_cfg           (cfg_q),
      .ring_epoch           (ring_epoch),
      .modify_row_new       (modify_row_new),
      .modify_write         (modify_write),
      .modify_fx            (modify_fx),
      .modify_ring_commit   (modify_ring_commit),
      .modify_ring_squash   (modify_ring_squash),
      .modify_flush_continue(modify_flush_continue)
  );

  // Wake stalled requests on any op that may fill the waiting QP's cache or read ring
  assign modify_ring_wake = valid_s2_q && (op_s2_q.kind == KIND_FETCH ||
      op_s2_q.kind == KIND_READ_DONE || op_s2_q.kind == KIND_CONFIG);

  // Register the effects
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= modify_fx.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (modify_fx.valid) begin
      fx_s3_q <= modify_fx;
    end
  end

  // Row resets offered or on their way to the modify stage
  assign job_reset_offer = qpc_resp_cfg_valid && qpc_resp_cfg.kind == CFG_ROW_RESET;
  assign job_reset_held  = cfg_busy_q && cfg_q.kind == CFG_ROW_RESET;

  // Build the output events and queue them
  rcz_resp_out #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fx_s2               (modify_fx),
      .valid_s3            (valid_s3_q),
      .fx_s3               (fx_s3_q),
      .rx_resp_arrival_next(rx_resp_arrival_next),
      .job_reset_offer     (job_reset_offer),
      .job_reset_offer_qpn (qpc_resp_cfg.qpn),
      .job_reset_held      (job_reset_held),
      .job_reset_held_qpn  (cfg_q.qpn),
      .disp_count          (disp_count),
      .cmp_count           (cmp_count),
      .job_count           (job_count),
      .ack_count           (ack_count),
      .err_count           (err_count),
      .disp_push_ready     (disp_push_ready),
      .cmp_push_ready      (cmp_push_ready),
      .job_push_ready      (job_push_ready),
      .ack_push_ready      (ack_push_ready),
      .err_push_ready      (err_push_ready),
      .resp_rx_disp_valid  (resp_rx_disp_valid),
      .rx_resp_disp_ready  (rx_resp_disp_ready),
      .resp_rx_disp        (resp_rx_disp),
      .resp_qpc_err_valid  (resp_qpc_err_valid),
      .qpc_resp_err_ready  (qpc_resp_err_ready),
      .resp_qpc_err        (resp_qpc_err),
      .resp_build_ack_valid(resp_build_ack_valid),
      .build_resp_ack_ready(build_resp_ack_ready),
      .resp_build_ack      (resp_build_ack),
      .resp_rresp_job_valid(resp_rresp_job_valid),
      .rresp_resp_job_ready(rresp_resp_job_ready),
      .resp_rresp_job      (resp_rresp_job),
      .resp_rresp_job_aged (resp_rresp_job_aged),
      .resp_rresp_job_reset(resp_rresp_job_reset),
      .resp_cq_cmp_valid   (resp_cq_cmp_valid),
      .cq_resp_cmp_ready   (cq_resp_cmp_ready),
      .resp_cq_cmp         (resp_cq_cmp),
      .resp_cq_cmp_aged    (resp_cq_cmp_aged),
      .resp_csr_count      (resp_csr_count)
  );

endmodule
