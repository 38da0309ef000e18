// Retransmission tracker checker

module rcz_retx_chk
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int WQE_INFLIGHT = WQE_INFLIGHT_DEFAULT
) (
    input logic                clk,
    // verilator lint_off SYNCASYNCNET
    // The design resets asynchronously on rst_n and the properties only use it to disable.
    input logic                rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                init_done,
    input logic                cfg_valid,
    input logic                cfg_ready,
    input qp_cfg_t             cfg,
    input logic                start_valid,
    input logic                start_ready,
    input wqe_start_t          start,
    input logic                sqd_valid,
    input qpn_t                sqd_qpn,
    input logic                sqd_mark,
    input logic                hdr_valid,
    input logic                hdr_ready,
    input rx_rsp_hdr_t         hdr,
    input tag_t                arrival_next,
    input logic                host_error_valid,
    input logic                host_error_room,
    input logic                disp_valid,
    input logic                disp_ready,
    input disposition_t        disp,
    input logic                progress_valid,
    input logic                progress_ready,
    input progress_t           progress,
    input logic                rewind_valid,
    input logic                rewind_ready,
    input rewind_t             rewind,
    input logic                flushed_valid,
    input logic                flushed_ready,
    input qpn_t                flushed_qpn,
    input logic                cpl_valid,
    input logic                cpl_ready,
    input completion_t         cpl,
    input logic                cpl_aged,
    input logic                group_push,
    input logic                group_pop,
    input logic                err_valid,
    input logic                err_ready,
    input qp_err_t             err,
    input logic                drained_valid,
    input logic                drained_ready,
    input qpn_t                drained_qpn,
    input logic                front_accept,
    input logic                op_valid_s2,
    input qpn_t                op_s2_qpn,
    input logic                psn_mod_valid,
    input qpn_t                psn_mod_qpn,
    input logic                state_mod_valid,
    input qpn_t                state_mod_qpn,
    // The checker reads only some fields of the op and result records
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                 op_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [3:0] inflight,
    input logic                result_valid_s4,
    /* verilator lint_off UNUSEDSIGNAL */
    input track_result_t       result_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [7:0] queue_push_ready,
    input logic                disp_push_valid,
    input logic                group_push_ready,
    input logic                track_stale,
    input pos_t                live_count,
    /* verilator lint_off UNUSEDSIGNAL */
    input track_state_t        track_state,
    input logic                read_unbound,
    input group_mask_t         address_write,
    input logic                start_current,
    /* verilator lint_on UNUSEDSIGNAL */
    input group_count_t        done_count
);

  logic         ring_ahead_q;
  int           disp_owed_q;
  logic   [7:0] queue_push_valid;
  tag_t         frontier;
  tag_t         arrival_prev_q;
  longint       arrivals_q;
  longint       arrivals_now;
  longint       group_arrivals_q [$];

  // Track ops taken by the PSN slice but not yet by the state stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_ahead_q <= 1'b0;
    end else if (psn_mod_valid != state_mod_valid) begin
      ring_ahead_q <= psn_mod_valid;
    end
  end

  // Count dispositions owed to accepted response headers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_owed_q <= 0;
    end else begin
      disp_owed_q <= disp_owed_q + int'(hdr_valid && hdr_ready) - int'(disp_push_valid);
    end
  end

  // Bind epoch of each QP as the tracker last wrote it
  localparam int EpochLagMax = 8;
  epoch_t epoch_seen_q[2**QPN_W];
  gen_t epoch_gen_q[2**QPN_W];
  logic [2**QPN_W-1:0] epoch_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_known_q <= '0;
    end else if (result_valid_s4) begin
      epoch_known_q[result_s4.qpn] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid_s4) begin
      epoch_seen_q[result_s4.qpn] <= result_s4.bind_epoch;
      epoch_gen_q[result_s4.qpn]  <= result_s4.gen;
    end
  end

  // A waiting start trails the tracker by fewer than half the bind epoch range, so a stale
  // one can never look current after the 4-bit epoch wraps. The ops still in the pipeline
  // add at most three releases. Flush hand-overs carry the epoch too and are held to it.
  start_epoch_lag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid && epoch_known_q[start.qpn] && start.gen == epoch_gen_q[start.qpn] |->
      epoch_t'(epoch_seen_q[start.qpn] - start.bind_epoch) < epoch_t'(EpochLagMax))
  else
    $error(
        "QP %0d start of bind epoch %0d waits at tracker epoch %0d",
        $sampled(
            start.qpn
        ),
        $sampled(
            start.bind_epoch
        ),
        $sampled(
            epoch_seen_q[start.qpn]
        )
    );

  // Producer rules on the inputs
  cfg_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && !cfg_ready |=> cfg_valid && $stable(
      cfg
  ));
  start_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start
  ));
  hdr_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid && !hdr_ready |=> hdr_valid && $stable(
      hdr
  ));
  start_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> 32'(start.count) <= WQE_PER_START);

  // The scheduler's started end comes with the change into SQD still offered here, and never
  // while an earlier one waits
  sqd_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqd_valid |-> cfg_valid && cfg.kind == CFG_STATE && cfg.state == QPS_SQD &&
      cfg.qpn == sqd_qpn && !sqd_mark);

  // Nothing is taken before the init sweeps end
  init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !cfg_ready && !start_ready && !hdr_ready);

  // Output handshakes hold until taken
  disp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && !disp_ready |=> disp_valid && $stable(
      disp
  ));
  progress_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      progress_valid && !progress_ready |=> progress_valid && $stable(
      progress
  ));
  rewind_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewind_valid && !rewind_ready |=> rewind_valid && $stable(
      rewind
  ));
  flushed_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flushed_valid && !flushed_ready |=> flushed_valid && $stable(
      flushed_qpn
  ));
  cpl_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl
  ));
  err_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !err_ready |=> err_valid && $stable(
      err
  ));
  drained_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained_valid && !drained_ready |=> drained_valid && $stable(
      drained_qpn
  ));

  // A completion names a frame the tracker has taken, so the completion writer releases it
  // once the drain reaches the oldest header not taken. One marked aged has waited at the
  // tracker longer than any tag stays in flight, counted in arrivals since its group was queued.
  assign frontier = hdr_valid ? hdr.tag : arrival_next;

  assign arrivals_now = arrivals_q + longint'(tag_t'(arrival_next - arrival_prev_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_prev_q <= '0;
      arrivals_q <= 0;
      group_arrivals_q.delete();
    end else begin
      arrival_prev_q <= arrival_next;
      arrivals_q <= arrivals_now;
      if (group_pop) void'(group_arrivals_q.pop_front());
      if (group_push) group_arrivals_q.push_back(arrivals_now);
    end
  end

  cpl_aged_a :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl_aged |->
      group_arrivals_q.size() != 0 && arrivals_now - group_arrivals_q[0] > longint'(TAG_SPAN))
  else
    $error(
        "QP %0d completion of WQE %0d marked aged too early",
        $sampled(
            cpl.qpn
        ),
        $sampled(
            cpl.wqe_idx
        )
    );

  cpl_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_aged |-> tag_passed(
      cpl.tag, frontier, arrival_next
  ))
  else
    $error(
        "QP %0d completion of WQE %0d names tag %0d, not taken before tag %0d",
        $sampled(
            cpl.qpn
        ),
        $sampled(
            cpl.wqe_idx
        ),
        $sampled(
            cpl.tag
        ),
        $sampled(
            frontier
        )
    );

  // A failed completion carries no opcode and no length
  cpl_error_fields_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl.status != WC_SUCCESS |-> cpl.opcode == '0 && cpl.byte_len == '0);
  cpl_send_side_a :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> !cpl.receive_side);

  // The op record stays aligned with both slices
  ring_align_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s2 == psn_mod_valid && (psn_mod_valid -> psn_mod_qpn == op_s2_qpn));
  state_align_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_mod_valid |-> state_mod_qpn == op_s3.qpn);
  state_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_mod_valid |-> ring_ahead_q || psn_mod_valid);
  ring_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      psn_mod_valid |-> !ring_ahead_q || state_mod_valid);

  // Every queue push finds room, because issue counts the ops in flight and a QP waits for
  // its flush at most once
  assign queue_push_valid = {
    result_valid_s4 && result_s4.flushq_valid,
    disp_push_valid,
    result_valid_s4 && result_s4.flushed_valid,
    result_valid_s4 && result_s4.drained_valid,
    result_valid_s4 && result_s4.drain_valid,
    result_valid_s4 && result_s4.err_valid,
    result_valid_s4 && result_s4.rewind_valid,
    result_valid_s4 && result_s4.progress_valid
  };

  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_push_valid & ~queue_push_ready) == '0);
  group_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid_s4 && result_s4.group_valid |-> group_push_ready);
  group_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid_s4 && result_s4.group_valid |->
      result_s4.group.count != '0 && 32'(result_s4.group.count) <= GROUP_WQES);
  inflight_a :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= 4'd8);

  // A broadcast issues with room for a drained report alone, so unless it flushes at once it
  // pushes only that report or a waiting flush
  cfg_pushes_a :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid_s4 && $past(
      op_s3.kind, 1
  ) == OP_CFG && !$past(
      op_s3.flush_open, 1
  ) |-> !result_s4.group_valid && !result_s4.progress_valid && !result_s4.rewind_valid &&
      !result_s4.err_valid && !result_s4.drain_valid && !result_s4.flushed_valid &&
      !result_s4.disp_valid);

  // Host error reports have no backpressure, so their queue never overflows
  host_error_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) host_error_valid |-> host_error_room);

  // Exactly one disposition per response header
  disp_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n) disp_owed_q >= 0 && disp_owed_q <= 8);
  disp_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid_s4 |-> result_s4.disp_valid == ($past(
      op_s3.kind, 1
  ) == OP_RSP));

  // Ring invariants seen by the state stage
  ring_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_mod_valid && !track_stale && op_s3.kind != OP_CFG |->
      32'(live_count) <= WQE_INFLIGHT);
  read_live_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_mod_valid && !track_stale && op_s3.kind inside {OP_RSP, OP_DRAIN} &&
      track_state.read_valid && track_state.state != QPS_ERR |->
      pos_t'(track_state.read_pos - track_state.head) < live_count);
  flush_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_mod_valid && !track_stale && op_s3.kind == OP_START && op_s3.start_flush |->
      live_count == '0 && track_state.state == QPS_ERR && !track_state.flush_wait);
  done_live_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_mod_valid && op_s3.kind != OP_CFG && !(op_s3.kind == OP_START && op_s3.start_flush) |->
      pos_t'(done_count) <= live_count);

  // A give-back release re-enters nothing, counts no retry and gives every slot back. A
  // give-back request appends no entry.
  give_back_release_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid_s4 && result_s4.rewind_give_back |->
      result_s4.rewind_valid && result_s4.rewind_release && !result_s4.count_retransmit);
  give_back_append_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && start.give_back |-> start.count == '0 && !start.flush && !start.rebind);

  // The Read address table holds every outstanding Read of a sending QP, the oldest at its
  // Read ordinal
  localparam int ReadsHeld = (WQE_INFLIGHT < READS_MAX) ? WQE_INFLIGHT : READS_MAX;
  reads_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_mod_valid && !track_stale && track_state.read_valid && !track_state.failed &&
      (track_state.state == QPS_RTS || track_state.state == QPS_SQD) |->
      ordinal_t'(track_state.read_next_ordinal - track_state.read_ordinal) != '0 &&
      32'(ordinal_t'(track_state.read_next_ordinal - track_state.read_ordinal)) <= ReadsHeld);
  reads_appended_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_mod_valid && !track_stale && track_state.read_valid && !track_state.failed &&
      (track_state.state == QPS_RTS || track_state.state == QPS_SQD) && address_write != '0 |->
      32'(ordinal_t'(track_state.read_next_ordinal - track_state.read_ordinal)) +
      $countones(
      address_write
  ) <= ReadsHeld);

  // Known control outputs
  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        init_done,
        cfg_ready,
        start_ready,
        hdr_ready,
        disp_valid,
        progress_valid,
        rewind_valid,
        flushed_valid,
        cpl_valid,
        err_valid,
        drained_valid,
        front_accept
      }
  ));

  // Cover the paths the unit test must reach
  cover_flush_c :
  cover property (@(posedge clk) result_valid_s4 && result_s4.flushed_valid);
  cover_flush_wait_c :
  cover property (@(posedge clk) result_valid_s4 && result_s4.flushq_valid);
  cover_drain_c :
  cover property (@(posedge clk) result_valid_s4 && result_s4.drain_valid);
  cover_hold_c :
  cover property (@(posedge clk) ring_ahead_q && !state_mod_valid && !psn_mod_valid);
  cover_stale_start_c :
  cover property (@(posedge clk)
      state_mod_valid && !track_stale && op_s3.kind == OP_START && !op_s3.start_flush &&
      !op_s3.start_rebind && !start_current);
  cover_stale_rebind_c :
  cover property (@(posedge clk)
      state_mod_valid && !track_stale && op_s3.kind == OP_START && op_s3.start_rebind &&
      !start_current);
  cover_timeout_c :
  cover property (@(posedge clk)
      result_valid_s4 && result_s4.rewind_valid && result_s4.rewind_reason == REWIND_TIMEOUT);
  cover_give_back_c :
  cover property (@(posedge clk)
      result_valid_s4 && result_s4.rewind_give_back && result_s4.rewind_release);
  cover_read_unbound_c :
  cover property (@(posedge clk) state_mod_valid && read_unbound);
  cover_four_reads_c :
  cover property (@(posedge clk) address_write == '1);

endmodule
