// Responder checker

module rcz_resp_chk
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int FETCH_IDS = 16,
    parameter int OUT_DEPTH = 8
) (
    input logic                                   clk,
    // The design resets asynchronously on rst_n and the properties only use it to disable.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // A checker reads only the fields its properties need
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                   init_done,
    input logic                                   rx_resp_req_valid,
    input logic                                   resp_rx_req_ready,
    input rx_req_hdr_t                            rx_resp_req,
    input tag_t                                   rx_resp_arrival_next,
    input logic                                   resp_rx_disp_valid,
    input logic                                   rx_resp_disp_ready,
    input disposition_t                           resp_rx_disp,
    input logic                                   csr_resp_rq_db_valid,
    input logic                                   resp_csr_rq_db_ready,
    input doorbell_t                              csr_resp_rq_db,
    input logic                                   qpc_resp_cfg_valid,
    input logic                                   resp_qpc_cfg_ready,
    input qp_cfg_t                                qpc_resp_cfg,
    input logic                                   resp_build_cfg_busy,
    input logic         [         ACK_OWED_W-1:0] resp_build_ack_owed,
    input logic         [$clog2(OUT_DEPTH+1)-1:0] ack_count,
    input logic                                   resp_qpc_err_valid,
    input logic                                   qpc_resp_err_ready,
    input qp_err_t                                resp_qpc_err,
    input logic                                   resp_build_ack_valid,
    input logic                                   build_resp_ack_ready,
    input tx_ack_desc_t                           resp_build_ack,
    input logic                                   resp_rresp_job_valid,
    input logic                                   rresp_resp_job_ready,
    input read_job_t                              resp_rresp_job,
    input logic                                   resp_rresp_job_aged,
    input logic                                   resp_rresp_job_reset,
    input logic                                   rresp_resp_done_valid,
    input logic                                   resp_rresp_done_ready,
    input logic                                   resp_cq_cmp_valid,
    input logic                                   cq_resp_cmp_ready,
    input completion_t                            resp_cq_cmp,
    input logic                                   resp_cq_cmp_aged,
    input logic                                   resp_dma_rd_req_valid,
    input logic                                   dma_rd_resp_req_ready,
    input dma_rd_req_t                            resp_dma_rd_req,
    input logic                                   dma_rd_resp_beat_valid,
    input logic                                   resp_dma_rd_beat_ready,
    input dma_rd_beat_t                           dma_rd_resp_beat,
    input logic         [          FETCH_IDS-1:0] fetch_ids_busy,
    input logic                                   fetch_cmd_pop,
    input logic                                   fetch_issue,
    input logic         [  $clog2(FETCH_IDS)-1:0] fetch_issue_id,
    input logic         [  $clog2(FETCH_IDS)-1:0] fetch_return_id,
    input logic                                   take_fetch,
    input qp_cfg_t                                cfg_s2,
    input logic                                   pick_valid,
    input logic                                   op_fire,
    input logic                                   take_request,
    input logic                                   ring_stalled,
    input logic                                   valid_s2,
    input resp_op_t                               op_s2,
    input req_info_t                              info_s2,
    input logic                                   mod_valid,
    input qpn_t                                   mod_qpn,
    input logic         [                    2:0] mod_tag,
    input resp_row_t                              row_s2,
    input resp_row_t                              row_new_s2,
    input logic                                   row_write_s2,
    input logic                                   ring_commit,
    input logic                                   ring_squash,
    input logic                                   valid_s3,
    input resp_fx_t                               fx_s3,
    input resp_fx_t                               fx_s2,
    input logic                                   disp_push_ready,
    input logic                                   cmp_push_ready,
    input logic                                   job_push_ready,
    input logic                                   ack_push_ready,
    input logic                                   err_push_ready,
    input logic                                   fetch_push_ready,
    input logic                                   ack_queue_push_ready,
    input logic                                   flush_queue_push_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int IdWidth = $clog2(FETCH_IDS);
  localparam int CfgHoldLimit = 16;

  // Tags accepted and not yet given a disposition, oldest first
  tag_t pending_tags[$];

  // Tags accepted and not yet committed, oldest first
  tag_t uncommitted_tags[$];
  tag_t frontier;
  tag_t arrival_prev_q;
  longint arrivals_q;
  longint arrivals_now;
  longint cmp_arrivals_q[$];
  localparam int QpIndexWidth = $clog2(NUM_QP);

  logic [WQE_IDX_W-1:0] next_cmp_idx[NUM_QP];
  gen_t next_cmp_gen[NUM_QP];
  logic next_cmp_known[NUM_QP];
  logic [QpIndexWidth-1:0] cmp_qp;
  logic cmp_wraps;

  // Reference expected PSN per QP, written only by configuration and commits
  psn_t ref_epsn[NUM_QP];
  pmtu_e ref_pmtu[NUM_QP];
  logic [QpIndexWidth-1:0] ref_qp_s2;
  psn_t ref_epsn_s2;
  psn_t ref_step_s2;
  psn_t ref_epsn_next_s2;
  logic commit_s2;

  // Row resets per QP, as the fetch commands and WQE reads of the QP saw them
  int unsigned resets_q[NUM_QP];
  int unsigned fetch_cmd_resets[$];
  int unsigned fetch_id_resets[FETCH_IDS];
  int unsigned fetch_resets_s1_q;
  int unsigned fetch_resets_s2_q;
  logic row_reset_s2;

  // Row resets offered per QP, and the row resets applied when each queued read job was built
  int unsigned offers_q[NUM_QP];
  int unsigned job_resets[$];
  logic cfg_offered_q;
  logic reset_offer_new;
  logic [QpIndexWidth-1:0] offer_qp;
  logic [QpIndexWidth-1:0] job_qp;
  logic job_reset_expected;

  // Output handshakes hold their data
  disp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_rx_disp_valid && !rx_resp_disp_ready |=> resp_rx_disp_valid && $stable(
      resp_rx_disp
  ));
  ack_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_build_ack_valid && !build_resp_ack_ready |=> resp_build_ack_valid &&
        $stable(
      resp_build_ack
  ));
  job_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_rresp_job_valid && !rresp_resp_job_ready |=> resp_rresp_job_valid &&
        $stable(
      resp_rresp_job
  ));
  job_aged_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_rresp_job_valid && !rresp_resp_job_ready && resp_rresp_job_aged |=> resp_rresp_job_aged);
  cmp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_cq_cmp_valid && !cq_resp_cmp_ready |=> resp_cq_cmp_valid && $stable(
      resp_cq_cmp
  ));
  err_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_qpc_err_valid && !qpc_resp_err_ready |=> resp_qpc_err_valid && $stable(
      resp_qpc_err
  ));
  fetch_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_dma_rd_req_valid && !dma_rd_resp_req_ready |=> resp_dma_rd_req_valid &&
        $stable(
      resp_dma_rd_req
  ));

  // Input handshakes hold their data
  req_in_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_resp_req_valid && !resp_rx_req_ready |=> rx_resp_req_valid && $stable(
      rx_resp_req
  ));
  db_in_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_resp_rq_db_valid && !resp_csr_rq_db_ready |=> csr_resp_rq_db_valid &&
        $stable(
      csr_resp_rq_db
  ));

  // Nothing is accepted before the sweeps end
  no_accept_in_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> !resp_rx_req_ready && !resp_qpc_cfg_ready && !op_fire);

  // Every fetch reads one WQE, and every beat answers an outstanding read
  fetch_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_dma_rd_req_valid |-> resp_dma_rd_req.length == pkt_len_t'(RQ_WQE_BYTES) &&
        resp_dma_rd_req.addr[3:0] == '0 && resp_dma_rd_req.tag < RD_TAG_W'(FETCH_IDS));
  beat_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_rd_resp_beat_valid |-> fetch_ids_busy[dma_rd_resp_beat.tag[IdWidth-1:0]] &&
        dma_rd_resp_beat.last && dma_rd_resp_beat.beat == '0);

  // The shadow pipeline matches the slice
  shadow_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) mod_valid == valid_s2);
  shadow_fields_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    mod_valid |-> mod_qpn == op_s2.qpn && mod_tag == op_s2.kind);

  // No request op issues while one waits
  stall_holds_requests_a :
  assert property (@(posedge clk) disable iff (!rst_n) ring_stalled |-> !take_request);
  squash_only_requests_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_squash || ring_commit |-> valid_s2 && op_s2.kind == KIND_REQUEST);

  // Credits keep every output queue from overflowing
  disp_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && fx_s3.disp_valid |->
      disp_push_ready);
  cmp_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && fx_s3.cmp_valid |->
      cmp_push_ready);
  job_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && fx_s3.job_valid |->
      job_push_ready);
  ack_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 && fx_s2.ack_valid |->
      ack_push_ready);
  err_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && fx_s3.err_valid |->
      err_push_ready);
  fetch_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && fx_s3.fetch_valid |->
      fetch_push_ready);

  // A QP sits in the ACK or flush queue at most once, so those queues never fill
  ack_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && fx_s3.ackq_valid |->
      ack_queue_push_ready);
  flush_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && fx_s3.flushq_valid |->
      flush_queue_push_ready);

  // The expected PSN moves only for an executed request at the expected PSN
  epsn_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 && row_write_s2 && op_s2.kind != KIND_CONFIG && row_new_s2.epsn != row_s2.epsn |->
        op_s2.kind == KIND_REQUEST && info_s2.psn == row_s2.epsn && info_s2.gen == row_s2.gen);

  // A commit is a request accepted as the expected one
  assign commit_s2 = valid_s2 && op_s2.kind == KIND_REQUEST && fx_s2.disp_valid &&
      fx_s2.disp_kind != DISP_DROP && !fx_s2.count_dup_read && !fx_s2.count_dup_request;
  assign ref_qp_s2 = op_s2.qpn[QpIndexWidth-1:0];
  assign ref_epsn_s2 = ref_epsn[ref_qp_s2];
  assign ref_epsn_next_s2 = psn_add(ref_epsn_s2, ref_step_s2);

  // Step a Read by its packet count at the QP's path MTU, anything else by one
  always_comb begin
    ref_step_s2 = PSN_W'(1);
    if (info_s2.is_read) begin
      ref_step_s2 = '0;
      for (int code = 0; code < PMTU_CODES; code++) begin
        if (ref_pmtu[ref_qp_s2] == pmtu_e'(code + 1)) begin
          ref_step_s2 = psn_diff(info_s2.psn_next[code], info_s2.psn);
        end
      end
    end
  end

  // Take the expected PSN a configuration writes, and advance it on each commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        ref_epsn[qp] <= '0;
        ref_pmtu[qp] <= pmtu_e'(0);
      end
    end else if (valid_s2 && op_s2.kind == KIND_CONFIG) begin
      ref_epsn[ref_qp_s2] <= row_new_s2.epsn;
      ref_pmtu[ref_qp_s2] <= row_new_s2.pmtu;
    end else if (commit_s2) begin
      ref_epsn[ref_qp_s2] <= ref_epsn_next_s2;
    end
  end

  // Every op sees the reference expected PSN of its QP
  epsn_reference_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |-> row_s2.epsn == ref_epsn_s2);

  // Each commit takes the expected PSN once and in order, and moves past it
  epsn_commit_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_s2 |-> info_s2.psn == ref_epsn_s2 && ref_step_s2 != '0 && row_write_s2 &&
        row_new_s2.epsn == ref_epsn_next_s2 && ring_commit && !ring_squash);

  // Nothing but a configuration or a commit moves the expected PSN
  epsn_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 && row_write_s2 && op_s2.kind != KIND_CONFIG && !commit_s2 |->
        row_new_s2.epsn == row_s2.epsn);

  // The MSN moves by one at most, and only for a request
  msn_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 && row_write_s2 && op_s2.kind != KIND_CONFIG && row_new_s2.msn != row_s2.msn |->
        op_s2.kind == KIND_REQUEST && row_new_s2.msn == msn_t'(row_s2.msn + 1'b1));

  // Count each QP's row resets, and note the count that every fetch command and read was made at
  assign row_reset_s2 = valid_s2 && op_s2.kind == KIND_CONFIG && cfg_s2.kind == CFG_ROW_RESET;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        resets_q[qp] <= 0;
      end
      fetch_cmd_resets.delete();
      fetch_resets_s1_q <= 0;
      fetch_resets_s2_q <= 0;
    end else begin
      if (row_reset_s2) begin
        resets_q[ref_qp_s2] <= resets_q[ref_qp_s2] + 1;
      end
      if (fetch_issue) begin
        if (fetch_cmd_resets.size() == 0) begin
          $error("WQE read issued without a fetch command");
        end else begin
          fetch_id_resets[fetch_issue_id] <= fetch_cmd_resets[0];
        end
      end
      if (fetch_cmd_pop && fetch_cmd_resets.size() != 0) void'(fetch_cmd_resets.pop_front());
      if (valid_s3 && fx_s3.fetch_valid) begin
        fetch_cmd_resets.push_back(resets_q[fx_s3.qpn[QpIndexWidth-1:0]]);
      end
      if (op_fire) begin
        fetch_resets_s1_q <= take_fetch ? fetch_id_resets[fetch_return_id] : 0;
      end
      fetch_resets_s2_q <= fetch_resets_s1_q;
    end
  end

  // A WQE return fills the row only if no row reset of its QP came after its fetch command, and
  // it is kept if none came, whatever the generation has come round to
  fetch_after_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 && op_s2.kind == KIND_FETCH && row_write_s2 |->
        fetch_resets_s2_q == resets_q[ref_qp_s2])
  else
    $error(
        "QP %0d WQE return of a fetch made before a row reset changed the row", $sampled(op_s2.qpn)
    );
  fetch_current_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 && op_s2.kind == KIND_FETCH && fetch_resets_s2_q == resets_q[ref_qp_s2] |->
        !fx_s2.count_stale)
  else
    $error(
        "QP %0d WQE return dropped as stale with no row reset since its fetch", $sampled(op_s2.qpn)
    );

  // Count each QP's row resets from the first cycle they are offered, and note the row resets
  // applied when every read job was queued
  assign reset_offer_new = qpc_resp_cfg_valid && !cfg_offered_q &&
      qpc_resp_cfg.kind == CFG_ROW_RESET;
  assign offer_qp = qpc_resp_cfg.qpn[QpIndexWidth-1:0];
  assign job_qp = resp_rresp_job.qpn[QpIndexWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        offers_q[qp] <= 0;
      end
      job_resets.delete();
      cfg_offered_q <= 1'b0;
    end else begin
      cfg_offered_q <= qpc_resp_cfg_valid && !resp_qpc_cfg_ready;
      if (reset_offer_new) begin
        offers_q[offer_qp] <= offers_q[offer_qp] + 1;
      end
      if (resp_rresp_job_valid && rresp_resp_job_ready) begin
        if (job_resets.size() == 0) begin
          $error("read job QP %0d leaves without one queued", resp_rresp_job.qpn);
        end else begin
          void'(job_resets.pop_front());
        end
      end
      if (valid_s3 && fx_s3.job_valid && job_push_ready) begin
        job_resets.push_back(resets_q[fx_s3.qpn[QpIndexWidth-1:0]]);
      end
    end
  end

  // A read job leaves marked exactly if a row reset of its QP that its op came ahead of was
  // offered before this cycle. rcz_rresp marks a job that enters in the first cycle of the offer.
  always_comb begin
    job_reset_expected = 1'b0;
    if (job_resets.size() != 0) job_reset_expected = offers_q[job_qp] > job_resets[0];
  end

  job_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_rresp_job_valid && rresp_resp_job_ready |-> resp_rresp_job_reset == job_reset_expected)
  else
    $error(
        "QP %0d read job leaves with reset mark %0d",
        $sampled(
            resp_rresp_job.qpn
        ),
        $sampled(
            resp_rresp_job_reset
        )
    );

  // Read job counts stay inside the ring
  read_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 |-> READ_PTR_W'(row_s2.read_issued - row_s2.read_done) <= READ_PTR_W'(READ_RING) &&
        READ_PTR_W'(row_s2.read_new_count) <=
        READ_PTR_W'(row_s2.read_issued - row_s2.read_done));

  // The consumer index never passes the producer index
  rq_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 && row_s2.state != QPS_RST |->
        wqe_idx_t'(row_s2.rq_pi - row_s2.rq_ci) <= wqe_idx_t'(1 << row_s2.rq_log_size));

  // Responses carry a legal syndrome
  ack_syndrome_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_build_ack_valid |-> resp_build_ack.syndrome[7:5] inside {AETH_ACK, AETH_RNR_NAK, AETH_NAK});

  // Dispositions leave in arrival order, one per tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_tags.delete();
    end else begin
      if (resp_rx_disp_valid && rx_resp_disp_ready) begin
        if (pending_tags.size() == 0) begin
          $error("disposition for tag %0d without a pending request", resp_rx_disp.tag);
        end else begin
          if (pending_tags[0] != resp_rx_disp.tag) begin
            $error("disposition for tag %0d, oldest pending tag %0d", resp_rx_disp.tag,
                   pending_tags[0]);
          end
          void'(pending_tags.pop_front());
        end
      end
      if (rx_resp_req_valid && resp_rx_req_ready) begin
        pending_tags.push_back(rx_resp_req.tag);
      end
    end
  end


  // Requests commit in the order they were accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncommitted_tags.delete();
    end else begin
      if (ring_commit) begin
        if (uncommitted_tags.size() == 0 || uncommitted_tags[0] != info_s2.tag) begin
          $error("commit of tag %0d out of acceptance order", info_s2.tag);
        end
        if (uncommitted_tags.size() != 0) void'(uncommitted_tags.pop_front());
      end
      if (rx_resp_req_valid && resp_rx_req_ready) begin
        uncommitted_tags.push_back(rx_resp_req.tag);
      end
    end
  end

  // A completion names a committed request, so the completion writer releases it once the
  // drain reaches the oldest request not committed
  always_comb begin
    if (uncommitted_tags.size() != 0) begin
      frontier = uncommitted_tags[0];
    end else begin
      frontier = rx_resp_req_valid ? rx_resp_req.tag : rx_resp_arrival_next;
    end
  end

  // One marked aged has waited longer than any tag stays in flight, counted in arrivals since
  // it was queued
  assign arrivals_now = arrivals_q + longint'(tag_t'(rx_resp_arrival_next - arrival_prev_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_prev_q <= '0;
      arrivals_q <= 0;
      cmp_arrivals_q.delete();
    end else begin
      arrival_prev_q <= rx_resp_arrival_next;
      arrivals_q <= arrivals_now;
      if (resp_cq_cmp_valid && cq_resp_cmp_ready) void'(cmp_arrivals_q.pop_front());
      if (valid_s3 && fx_s3.cmp_valid) cmp_arrivals_q.push_back(arrivals_now);
    end
  end

  cmp_aged_a :
  assert property (@(posedge clk) disable iff (!rst_n) resp_cq_cmp_valid && resp_cq_cmp_aged |->
      cmp_arrivals_q.size() != 0 && arrivals_now - cmp_arrivals_q[0] > longint'(TAG_SPAN))
  else
    $error(
        "QP %0d completion of WQE %0d marked aged too early",
        $sampled(
            resp_cq_cmp.qpn
        ),
        $sampled(
            resp_cq_cmp.wqe_idx
        )
    );

  cmp_committed_a :
  assert property (@(posedge clk) disable iff (!rst_n) resp_cq_cmp_valid && !resp_cq_cmp_aged |->
      tag_passed(
      resp_cq_cmp.tag, frontier, rx_resp_arrival_next
  ))
  else
    $error(
        "QP %0d completion of WQE %0d names tag %0d, not committed before tag %0d",
        $sampled(
            resp_cq_cmp.qpn
        ),
        $sampled(
            resp_cq_cmp.wqe_idx
        ),
        $sampled(
            resp_cq_cmp.tag
        ),
        $sampled(
            frontier
        )
    );

  // Receive completions of one QP generation name consecutive ring entries
  assign cmp_qp = resp_cq_cmp.qpn[QpIndexWidth-1:0];

  // A ring of 2^n entries wraps to entry 0 after entry 2^n - 1
  assign cmp_wraps = (next_cmp_idx[cmp_qp] & (next_cmp_idx[cmp_qp] - 1'b1)) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        next_cmp_known[qp] <= 1'b0;
      end
    end else if (resp_cq_cmp_valid && cq_resp_cmp_ready) begin
      if (next_cmp_known[cmp_qp] && next_cmp_gen[cmp_qp] == resp_cq_cmp.gen &&
          next_cmp_idx[cmp_qp] != resp_cq_cmp.wqe_idx && !(resp_cq_cmp.wqe_idx == '0 && cmp_wraps)) begin
        $error("QP %0d completion for WQE %0d, expected WQE %0d", resp_cq_cmp.qpn,
               resp_cq_cmp.wqe_idx, next_cmp_idx[cmp_qp]);
      end
      next_cmp_known[cmp_qp] <= 1'b1;
      next_cmp_gen[cmp_qp]   <= resp_cq_cmp.gen;
      next_cmp_idx[cmp_qp]   <= resp_cq_cmp.wqe_idx + 1'b1;
    end
  end

  // Done reports and configuration wait for their handshake
  done_in_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_resp_done_valid && !resp_rresp_done_ready |=> rresp_resp_done_valid);
  cfg_one_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_resp_cfg_valid && resp_qpc_cfg_ready |=> !resp_qpc_cfg_ready);

  // A broadcast reaches the builder a few cycles after its take, whatever the room at the
  // outputs, and owes it no more responses than wait at its port
  cfg_hold_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_resp_cfg_valid && resp_qpc_cfg_ready |-> ##[1:CfgHoldLimit] !resp_build_cfg_busy);
  ack_owed_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_build_ack_owed <= ACK_OWED_W'(ack_count));

  // An op is offered only when the slice can see it
  op_fire_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire |-> pick_valid);

endmodule
