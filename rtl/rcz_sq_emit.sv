// Send scheduler segmenter

module rcz_sq_emit
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
#(
    parameter int WQE_INFLIGHT = 16,
    parameter int RETX_DEPTH   = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic         [15:0] cfg_emit_quantum,
    input  logic                modify_emit_load_valid,
    input  visit_load_t         modify_emit_load,
    input  logic                modify_emit_fetch_valid,
    input  qpn_t                modify_emit_fetch_qpn,
    input  wqe_idx_t            modify_emit_fetch_idx,
    input  logic                sched_emit_slot_others,
    input  logic                sched_emit_progress_valid,
    // The completed count, idle flag, RNR wait and bind epoch of progress are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  progress_t           sched_emit_progress,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                emit_modify_load_free,
    output logic                emit_sched_loader_valid,
    output qpn_t                emit_sched_loader_qpn,
    output logic                emit_sched_active,
    output qpn_t                emit_sched_active_qpn,
    output wqe_idx_t            emit_sched_started_end,
    input  logic                sched_emit_abort_valid,
    input  qpn_t                sched_emit_abort_qpn,
    input  logic                modify_emit_abort_valid,
    input  qpn_t                modify_emit_abort_qpn,
    output slot_t               emit_pool_read_slot,
    input  slot_state_e         pool_emit_read_state,
    input  wqe_summary_t        pool_emit_summary,
    input  data_t               pool_emit_inline,
    output slot_t               emit_pool_slot,
    input  slot_state_e         pool_emit_state,
    input  slot_t               pool_emit_link,
    input  logic                pool_emit_error,
    output logic                emit_sched_wb_valid,
    input  logic                sched_emit_wb_ready,
    output qpn_t                emit_sched_wb_qpn,
    output visit_wb_t           emit_sched_wb,
    output logic                sched_build_new_valid,
    input  logic                build_sched_new_ready,
    output tx_req_desc_t        sched_build_new_desc,
    output logic                sched_build_new_stale,
    output logic                sched_build_new_reset,
    output logic                sched_build_retx_valid,
    input  logic                build_sched_retx_ready,
    output tx_req_desc_t        sched_build_retx_desc,
    output logic                sched_build_retx_stale,
    output logic                sched_build_retx_reset,
    input  logic                sched_emit_epoch_valid,
    input  qpn_t                sched_emit_epoch_qpn,
    input  epoch_t              sched_emit_epoch,
    input  logic                sched_emit_epoch_reset,
    output logic                sched_dma_pay_req_valid,
    input  logic                dma_sched_pay_req_ready,
    output dma_rd_req_t         sched_dma_pay_req,
    output logic                sched_dma_retx_pay_req_valid,
    input  logic                dma_sched_retx_pay_req_ready,
    output dma_rd_req_t         sched_dma_retx_pay_req,
    output logic                emit_flush_start_valid,
    input  logic                flush_emit_start_ready,
    output wqe_start_t          emit_flush_start,
    output logic                emit_sched_emit_fire
);

  localparam int NewDepth = 2;
  localparam int PayDepth = 4;
  localparam int DescWidth = $bits(tx_req_desc_t);
  localparam int PayWidth = $bits(dma_rd_req_t);

  typedef enum logic [2:0] {
    ACT_IDLE = 3'd0,
    ACT_END  = 3'd1,
    ACT_WAIT = 3'd2,
    ACT_SKIP = 3'd3,
    ACT_EMIT = 3'd4
  } action_e;

  // Loader
  logic ld_valid_q;
  visit_load_t ld_q;
  logic take;

  // Visit in progress; the snapshot is kept whole and synthesis drops the fields not read
  logic active_q;
  logic ending_q;
  logic wb_done_q;
  qpn_t qpn_q;
  logic rewind_visit_q;
  logic abort_q;
  /* verilator lint_off UNUSEDSIGNAL */
  sq_row_t ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic data_valid_q;
  logic ring_wait_q;
  logic ld_progress;
  logic progress_hit;
  reads_t progress_reads;
  bytes_t bytes_q;
  logic any_sent_q;
  visit_end_e reason_q;
  wc_status_e err_status_q;

  // Packet decision
  wqe_summary_t summary;
  logic abort_now;
  logic fetched;
  logic new_start;
  logic is_read;
  logic is_send;
  logic is_write;
  logic [3:0] shift;
  psn_t remaining;
  logic behind;
  psn_t gap;
  logic skip_whole;
  logic overtaken;
  psn_t oldest_first_psn;
  logic fetch_error;
  logic bad;
  wc_status_e bad_status;
  logic ring_full;
  logic ring_hold;
  logic ring_release_q;
  logic ring_wait;
  logic window_full;
  logic reads_full;
  logic lsn_block;
  logic first;
  logic last;
  pkt_len_t pmtu_bytes;
  pkt_len_t payload_length;
  bytes_t bytes_next;
  logic budget_over;
  logic route_retx;
  logic needs_payload;
  logic rebind_entry;
  logic has_entry;
  logic outputs_ready;
  action_e action;
  visit_end_e end_reason;
  wc_status_e end_status;
  logic advance;
  psn_t psn_count;
  psn_t next_psn_after;
  len_t byte_offset;
  addr_t payload_addr;
  tx_req_desc_t desc;
  dma_rd_req_t payload_request;
  wqe_start_entry_t entry;
  logic [7:0] opcode;

  // Output queues
  logic new_push_ready;
  logic retx_push_ready;
  logic new_pay_push_ready;
  logic retx_pay_push_ready;
  logic [$clog2(RETX_DEPTH+1)-1:0] retx_count;
  logic push_new;
  logic push_retx;
  logic push_new_pay;
  logic push_retx_pay;

  // Start accumulator
  logic acc_valid_q;
  logic acc_rebind_q;
  logic acc_switch_q;
  logic acc_added_q;
  logic acc_own_q;
  logic [3:0] acc_wait_q;
  logic [START_W-1:0] acc_count_q;
  wqe_start_t acc_q;
  logic acc_send;
  logic acc_accepted;
  logic acc_room;
  logic acc_reset;
  logic add_entry;
  logic add_fail;
  logic finish;

  // Take a loaded snapshot once the previous visit has finished
  assign take = ld_valid_q && !active_q;
  assign emit_modify_load_free = !ld_valid_q || take;
  assign emit_sched_loader_valid = ld_valid_q;
  assign emit_sched_loader_qpn = ld_q.qpn;
  assign emit_sched_active = active_q;
  assign emit_sched_active_qpn = qpn_q;
  assign emit_sched_started_end = ctx_q.started_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_q <= 1'b0;
    end else if (modify_emit_load_valid) begin
      ld_valid_q <= 1'b1;
    end else if (take) begin
      ld_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (modify_emit_load_valid) begin
      ld_q <= modify_emit_load;
    end else begin
      if ((sched_emit_abort_valid && sched_emit_abort_qpn == ld_q.qpn) ||
          (modify_emit_abort_valid && modify_emit_abort_qpn == ld_q.qpn)) begin
        ld_q.halt <= 1'b1;
      end
      if (modify_emit_fetch_valid && modify_emit_fetch_qpn == ld_q.qpn) begin
        ld_q.row.fetch_idx <= modify_emit_fetch_idx;
      end
      if (ld_progress) begin
        ld_q.row.una <= psn_t'(sched_emit_progress.oldest_unacked_psn);
        ld_q.row.una_offset <= psn_t'(sched_emit_progress.oldest_packet_offset);
        ld_q.row.oldest_incomplete <= sched_emit_progress.oldest_incomplete;
        ld_q.row.reads_completed <= ld_q.row.reads_completed + progress_reads;
        ld_q.row.lsn <= sched_emit_progress.lsn;
      end
    end
  end

  // Follow the tracker's progress on the QP in the loader and in the visit, as the slice
  // applies it to the row, so every limit and the skip of completed WQEs see the newest values
  assign ld_progress = sched_emit_progress_valid && sched_emit_progress.qpn == ld_q.qpn &&
      sched_emit_progress.gen == ld_q.row.gen;
  assign progress_hit = sched_emit_progress_valid && sched_emit_progress.qpn == qpn_q &&
      sched_emit_progress.gen == ctx_q.gen;
  assign progress_reads = reads_t'(sched_emit_progress.completed_reads);

  // Classify the packet at the send position
  assign summary = pool_emit_summary;
  assign abort_now = abort_q || (sched_emit_abort_valid && sched_emit_abort_qpn == qpn_q) ||
      (modify_emit_abort_valid && modify_emit_abort_qpn == qpn_q);
  assign fetched = ctx_q.send_slot_valid && idx_before(ctx_q.send_wqe, ctx_q.fetch_idx);
  assign new_start = ctx_q.send_wqe == ctx_q.started_end;
  assign is_read = summary.opcode == WQE_OP_READ;
  assign is_send = summary.opcode == WQE_OP_SEND;
  assign is_write = summary.opcode == WQE_OP_WRITE;
  assign shift = pmtu_shift(ctx_q.pmtu);
  assign remaining = psn_t'(summary.packets - ctx_q.send_offset);
  assign behind = !new_start && psn_lt(ctx_q.next_psn, ctx_q.una);
  assign gap = psn_diff(ctx_q.una, ctx_q.next_psn);
  // A WQE progress has completed is skipped whole, before its slot's read error counts,
  // because its data may be from a failed read and nothing is sent from it
  assign overtaken = !new_start && idx_before(ctx_q.send_wqe, ctx_q.oldest_incomplete);
  assign oldest_first_psn = psn_t'(ctx_q.una - ctx_q.una_offset);
  assign skip_whole = overtaken || (gap >= remaining);
  assign fetch_error = pool_emit_error ||
      (ctx_q.fetch_err_valid && ctx_q.send_wqe == ctx_q.fetch_err_wqe) ||
      (ctx_q.fetch_err_started_valid && ctx_q.send_wqe == ctx_q.fetch_err_started_wqe);
  assign bad = fetch_error ||
      (new_start && (summary.status != WC_SUCCESS || (is_read && ctx_q.max_rd_atomic == '0)));
  assign bad_status = fetch_error ? WC_HOST_ERR :
      ((summary.status != WC_SUCCESS) ? summary.status : WC_LOC_QP_OP_ERR);
  assign ring_full = wqe_idx_t'(ctx_q.started_end - ctx_q.oldest_incomplete) >=
      wqe_idx_t'(WQE_INFLIGHT);

  // Hold a full ring while no other visit waits in the loader and the quantum lasts, so the
  // next progress event lets the QP send at once instead of after a write-back and a new visit.
  // A spent quantum ends the visit at the ring, whose write-back lets the slice free slots.
  // Another QP waiting for slots ends it too while the QP holds more than a batch of WQEs not
  // started, so the write-back can list the QP to give them back.
  assign ring_hold = !ld_valid_q && !ring_release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_release_q <= 1'b0;
    end else begin
      ring_release_q <= sched_emit_slot_others &&
          wqe_idx_t'(ctx_q.fetch_idx - ctx_q.started_end) > wqe_idx_t'(FETCH_BATCH);
    end
  end
  assign window_full = window_used(ctx_q.next_psn, ctx_q.una) >= psn_t'(WINDOW_PKTS);
  assign reads_full = reads_t'(ctx_q.reads_started - ctx_q.reads_completed) >=
      reads_t'(ctx_q.max_rd_atomic);
  assign lsn_block = is_send && !lsn_allows(
      ctx_q.ssn, ctx_q.lsn, ctx_q.started_end, ctx_q.oldest_incomplete
  );
  assign first = ctx_q.send_offset == '0;
  assign last = is_read || (ctx_q.send_offset == psn_t'(summary.packets - 1'b1));
  assign pmtu_bytes = pkt_len_t'(1) << shift;
  assign payload_length = is_read ? '0 : (last ? summary.last_length : pmtu_bytes);
  assign bytes_next = bytes_q + bytes_t'(payload_length);
  assign budget_over = any_sent_q && (bytes_next > bytes_t'(cfg_emit_quantum));
  assign route_retx = psn_lt(
      ctx_q.next_psn, ctx_q.psn_high
  ) || (ctx_q.retx_last && (retx_count != '0));
  assign needs_payload = !summary.payload_inline && (payload_length != '0);
  // Each WQE whose slot was given back is bound again once, at its first packet
  assign rebind_entry = !new_start && ctx_q.rebind_valid && idx_before(
      ctx_q.send_wqe, ctx_q.rebind_end
  ) && !idx_before(
      ctx_q.send_wqe, ctx_q.rebind_next
  );
  assign has_entry = new_start || rebind_entry;

  // Room in the accumulator: empty, leaving now, or this visit's group of the same kind with
  // space. A finished visit's group can still wait there for the tracker.
  assign acc_room = !acc_valid_q || acc_accepted ||
      (acc_own_q && acc_rebind_q == rebind_entry && acc_count_q != START_W'(WQE_PER_START));
  assign outputs_ready = (route_retx ? retx_push_ready : new_push_ready) &&
      (!needs_payload || (route_retx ? retx_pay_push_ready : new_pay_push_ready)) &&
      (!has_entry || acc_room);

  // Decide this cycle's step
  always_comb begin
    action = ACT_IDLE;
    end_reason = END_BUDGET;
    end_status = WC_SUCCESS;
    ring_wait = 1'b0;
    if (active_q && !ending_q) begin
      if (abort_now) begin
        action = ACT_END;
        end_reason = END_ABORT;
      end else if (!fetched) begin
        action = ACT_END;
        end_reason = END_FETCH;
      end else if (!data_valid_q) begin
        if (pool_emit_state == SLOT_FILLED) begin
          action = ACT_WAIT;
        end else begin
          action = ACT_END;
          end_reason = END_FETCH;
        end
      end else if (overtaken) begin
        action = ACT_SKIP;
      end else if (bad && !new_start && acc_valid_q && !acc_accepted) begin
        // Send the collected WQEs ahead of the fail event of a started WQE
        action = ACT_WAIT;
      end else if (bad && !(new_start && ctx_q.state != QPS_RTS)) begin
        // A new WQE in SQD neither starts nor fails, because its error takes effect at its start
        action = ACT_END;
        end_reason = END_ERROR;
        end_status = bad_status;
      end else if (behind) begin
        action = ACT_SKIP;
      end else if (new_start && ctx_q.state != QPS_RTS) begin
        action = ACT_END;
        end_reason = END_SQD;
      end else if (new_start && ring_full && ring_hold && !budget_over) begin
        action = ACT_WAIT;
        ring_wait = 1'b1;
      end else if (new_start && ring_full) begin
        action = ACT_END;
        end_reason = END_RING;
      end else if (new_start && lsn_block) begin
        action = ACT_END;
        end_reason = END_LSN;
      end else if (new_start && is_read && reads_full) begin
        action = ACT_END;
        end_reason = END_READ;
      end else if (window_full) begin
        action = ACT_END;
        end_reason = END_WINDOW;
      end else if (budget_over) begin
        action = ACT_END;
        end_reason = END_BUDGET;
      end else if (!outputs_ready) begin
        action = ACT_WAIT;
      end else begin
        action = ACT_EMIT;
      end

      // End a wait behind a group that has not left for 15 cycles once a broadcast waits for the
      // visit loaded behind, because the tracker's start port can stay held as long as the host
      // holds its writes
      if (action == ACT_WAIT && acc_wait_q == '1 && ld_valid_q && ld_q.halt) begin
        action = ACT_END;
        end_reason = END_BUDGET;
      end
    end
  end

  // Move to the next WQE after its last packet, or past a WQE progress has overtaken
  assign advance = (action == ACT_EMIT && last) || (action == ACT_SKIP && skip_whole);
  assign psn_count = is_read ? remaining : psn_t'(1);
  assign next_psn_after = psn_add(ctx_q.next_psn, psn_count);

  // Read the WQE the segmenter looks at next
  always_comb begin
    if (take) begin
      emit_pool_read_slot = ld_q.row.send_slot;
    end else if (advance) begin
      emit_pool_read_slot = pool_emit_link;
    end else begin
      emit_pool_read_slot = ctx_q.send_slot;
    end
  end
  assign emit_pool_slot = ctx_q.send_slot;

  // Build the descriptor
  assign byte_offset = len_t'(ctx_q.send_offset) << shift;
  assign payload_addr = summary.local_addr + addr_t'(byte_offset);

  always_comb begin
    if (is_read) begin
      opcode = OP_READ_REQUEST;
    end else if (is_send) begin
      opcode = (first && last) ? OP_SEND_ONLY : first ? OP_SEND_FIRST :
          last ? OP_SEND_LAST : OP_SEND_MIDDLE;
    end else begin
      opcode = (first && last) ? OP_WRITE_ONLY : first ? OP_WRITE_FIRST :
          last ? OP_WRITE_LAST : OP_WRITE_MIDDLE;
    end
  end

  always_comb begin
    desc = '0;
    desc.qpn = qpn_q;
    desc.gen = ctx_q.gen;
    desc.epoch = ctx_q.epoch;
    desc.opcode = opcode;
    desc.psn = wire_psn_t'(ctx_q.next_psn);
    desc.ack_req = last || is_read || (ctx_q.next_psn[3:0] == 4'hF);
    if (is_read) begin
      desc.reth_va = summary.remote_addr + addr_t'(byte_offset);
      desc.reth_rkey = summary.rkey;
      desc.reth_length = summary.length - byte_offset;
    end else if (is_write && first) begin
      desc.reth_va = summary.remote_addr;
      desc.reth_rkey = summary.rkey;
      desc.reth_length = summary.length;
    end
    desc.payload_length = payload_length;
    desc.payload_inline = summary.payload_inline;
    if (summary.payload_inline) begin
      desc.inline_data = pool_emit_inline;
    end else begin
      desc.payload_offset = payload_addr[5:0];
    end
  end

  assign payload_request = '{addr: payload_addr, length: payload_length, tag: RD_TAG_W'(qpn_q)};

  assign entry = '{
          slot: ctx_q.send_slot,
          wqe_idx: ctx_q.send_wqe,
          first_psn: wire_psn_t'(psn_t'(ctx_q.next_psn - ctx_q.send_offset)),
          packets: 24'(summary.packets),
          opcode: summary.opcode,
          length: summary.length,
          local_addr: summary.local_addr
      };

  // Queue descriptors and payload reads
  assign push_new = (action == ACT_EMIT) && !route_retx;
  assign push_retx = (action == ACT_EMIT) && route_retx;
  assign push_new_pay = push_new && needs_payload;
  assign push_retx_pay = push_retx && needs_payload;
  assign emit_sched_emit_fire = action == ACT_EMIT;

  // Unused counts of the queues
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(NewDepth+1)-1:0] new_count;
  logic [$clog2(PayDepth+1)-1:0] new_pay_count;
  logic [$clog2(PayDepth+1)-1:0] retx_pay_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Mark queued descriptors on each epoch update of their QP, because a descriptor can wait
  // here behind a held payload read until its 4-bit epoch has come round
  epoch_update_t epoch_update;

  assign epoch_update = '{
          qpn: sched_emit_epoch_qpn,
          epoch: sched_emit_epoch,
          row_reset: sched_emit_epoch_reset
      };

  rcz_tx_mark_fifo #(
      .WIDTH(DescWidth),
      .DEPTH(NewDepth)
  ) u_new (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_new),
      .push_ready  (new_push_ready),
      .push_data   (desc),
      .push_qpn    (desc.qpn),
      .push_epoch  (desc.epoch),
      .push_stale  (1'b0),
      .push_reset  (1'b0),
      .pop_valid   (sched_build_new_valid),
      .pop_ready   (build_sched_new_ready),
      .pop_data    (sched_build_new_desc),
      .pop_stale   (sched_build_new_stale),
      .pop_reset   (sched_build_new_reset),
      .count       (new_count),
      .update_valid(sched_emit_epoch_valid),
      .update      (epoch_update)
  );

  rcz_tx_mark_fifo #(
      .WIDTH(DescWidth),
      .DEPTH(RETX_DEPTH)
  ) u_retx (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_retx),
      .push_ready  (retx_push_ready),
      .push_data   (desc),
      .push_qpn    (desc.qpn),
      .push_epoch  (desc.epoch),
      .push_stale  (1'b0),
      .push_reset  (1'b0),
      .pop_valid   (sched_build_retx_valid),
      .pop_ready   (build_sched_retx_ready),
      .pop_data    (sched_build_retx_desc),
      .pop_stale   (sched_build_retx_stale),
      .pop_reset   (sched_build_retx_reset),
      .count       (retx_count),
      .update_valid(sched_emit_epoch_valid),
      .update      (epoch_update)
  );

  rcz_fifo #(
      .WIDTH(PayWidth),
      .DEPTH(PayDepth)
  ) u_new_pay (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_new_pay),
      .push_ready(new_pay_push_ready),
      .push_data (payload_request),
      .pop_valid (sched_dma_pay_req_valid),
      .pop_ready (dma_sched_pay_req_ready),
      .pop_data  (sched_dma_pay_req),
      .count     (new_pay_count)
  );

  rcz_fifo #(
      .WIDTH(PayWidth),
      .DEPTH(PayDepth)
  ) u_retx_pay (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_retx_pay),
      .push_ready(retx_pay_push_ready),
      .push_data (payload_request),
      .pop_valid (sched_dma_retx_pay_req_valid),
      .pop_ready (dma_sched_retx_pay_req_ready),
      .pop_data  (sched_dma_retx_pay_req),
      .count     (retx_pay_count)
  );

  // Collect started and rebound WQEs, four per event; a change of kind sends the group first.
  // A group that no WQE joined in the last cycle leaves at once, so the tracker knows a PSN
  // before the response to it can arrive, also in a long visit.
  assign acc_send = acc_valid_q && (acc_count_q == START_W'(WQE_PER_START) || ending_q ||
      acc_switch_q || ring_wait_q || !acc_added_q);
  assign acc_accepted = acc_send && flush_emit_start_ready;
  assign add_entry = (action == ACT_EMIT) && has_entry;
  assign add_fail = (action == ACT_END) && (end_reason == END_ERROR) && !new_start;
  assign emit_flush_start_valid = acc_send;
  assign emit_flush_start = acc_q;

  // Drop a group whose QP's row is reset, as it can wait longer than the generation lasts
  assign acc_reset = sched_emit_epoch_valid && sched_emit_epoch_reset &&
      sched_emit_epoch_qpn == acc_q.qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q  <= 1'b0;
      acc_switch_q <= 1'b0;
      acc_added_q  <= 1'b0;
      acc_own_q    <= 1'b0;
      acc_wait_q   <= '0;
      ring_wait_q  <= 1'b0;
    end else begin
      acc_added_q <= add_entry;
      if (add_entry || add_fail) begin
        acc_valid_q <= 1'b1;
      end else if (acc_accepted || acc_reset) begin
        acc_valid_q <= 1'b0;
      end
      if (add_entry || add_fail) begin
        acc_own_q <= 1'b1;
      end else if (take) begin
        acc_own_q <= 1'b0;
      end
      if (!acc_valid_q || acc_accepted) begin
        acc_wait_q <= '0;
      end else if (acc_wait_q != '1) begin
        acc_wait_q <= acc_wait_q + 1'b1;
      end
      ring_wait_q <= ring_wait;
      if (acc_accepted) begin
        acc_switch_q <= 1'b0;
      end else if (action == ACT_WAIT && has_entry && acc_valid_q &&
                   acc_rebind_q != rebind_entry) begin
        acc_switch_q <= 1'b1;
      end
    end
  end

  // A started WQE read in error goes to the tracker alone, which fails it
  always_ff @(posedge clk) begin
    if (add_fail) begin
      acc_q <= '0;
      acc_q.qpn <= qpn_q;
      acc_q.gen <= ctx_q.gen;
      acc_q.bind_epoch <= ctx_q.bind_epoch;
      acc_q.fail <= 1'b1;
      acc_q.count <= START_W'(1);
      acc_q.entries[0] <= entry;
      acc_count_q <= START_W'(1);
    end else if (add_entry) begin
      if (!acc_valid_q || acc_accepted) begin
        acc_q <= '0;
        acc_q.qpn <= qpn_q;
        acc_q.gen <= ctx_q.gen;
        acc_q.bind_epoch <= ctx_q.bind_epoch;
        acc_q.rebind <= rebind_entry;
        acc_q.count <= START_W'(1);
        acc_q.entries[0] <= entry;
        acc_rebind_q <= rebind_entry;
        acc_count_q <= START_W'(1);
      end else begin
        acc_q.count <= acc_count_q + 1'b1;
        acc_q.entries[acc_count_q[$clog2(WQE_PER_START)-1:0]] <= entry;
        acc_count_q <= acc_count_q + 1'b1;
      end
    end
  end

  // Hand the visit back once its write-back issued. Its last group may still wait for the
  // tracker, and the next visit adds to a group of its own only.
  assign emit_sched_wb_valid = ending_q && !wb_done_q;
  assign emit_sched_wb_qpn = qpn_q;
  assign finish = ending_q && (wb_done_q || sched_emit_wb_ready);

  always_comb begin
    emit_sched_wb = '0;
    emit_sched_wb.rewind_visit = rewind_visit_q;
    emit_sched_wb.gen = ctx_q.gen;
    emit_sched_wb.epoch = ctx_q.epoch;
    emit_sched_wb.send_wqe = ctx_q.send_wqe;
    emit_sched_wb.send_slot = ctx_q.send_slot;
    emit_sched_wb.send_slot_valid = ctx_q.send_slot_valid;
    emit_sched_wb.prev_slot = ctx_q.prev_slot;
    emit_sched_wb.send_offset = ctx_q.send_offset;
    emit_sched_wb.next_psn = ctx_q.next_psn;
    emit_sched_wb.psn_high = ctx_q.psn_high;
    emit_sched_wb.started_end = ctx_q.started_end;
    emit_sched_wb.ssn = ctx_q.ssn;
    emit_sched_wb.reads_started = ctx_q.reads_started;
    emit_sched_wb.retx_last = ctx_q.retx_last;
    emit_sched_wb.rebind_next = ctx_q.rebind_next;
    emit_sched_wb.reason = reason_q;
    emit_sched_wb.err_status = err_status_q;
  end

  // Visit state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      ending_q  <= 1'b0;
      wb_done_q <= 1'b0;
    end else begin
      if (take) begin
        active_q <= 1'b1;
      end else if (finish) begin
        active_q <= 1'b0;
      end
      if (action == ACT_END) begin
        ending_q <= 1'b1;
      end else if (finish) begin
        ending_q <= 1'b0;
      end
      if (finish) begin
        wb_done_q <= 1'b0;
      end else if (emit_sched_wb_valid && sched_emit_wb_ready) begin
        wb_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    data_valid_q <= pool_emit_read_state == SLOT_FILLED;
    if (take) begin
      qpn_q <= ld_q.qpn;
      rewind_visit_q <= ld_q.rewind_visit;
      // An abort in the cycle the snapshot is taken still applies to it
      abort_q <= ld_q.halt || (sched_emit_abort_valid && sched_emit_abort_qpn == ld_q.qpn) ||
          (modify_emit_abort_valid && modify_emit_abort_qpn == ld_q.qpn);
      ctx_q <= ld_q.row;
      if (ld_progress) begin
        ctx_q.una <= psn_t'(sched_emit_progress.oldest_unacked_psn);
        ctx_q.una_offset <= psn_t'(sched_emit_progress.oldest_packet_offset);
        ctx_q.oldest_incomplete <= sched_emit_progress.oldest_incomplete;
        ctx_q.reads_completed <= ld_q.row.reads_completed + progress_reads;
        ctx_q.lsn <= sched_emit_progress.lsn;
      end
      bytes_q <= '0;
      any_sent_q <= 1'b0;
    end else begin
      if (progress_hit) begin
        ctx_q.una <= psn_t'(sched_emit_progress.oldest_unacked_psn);
        ctx_q.una_offset <= psn_t'(sched_emit_progress.oldest_packet_offset);
        ctx_q.oldest_incomplete <= sched_emit_progress.oldest_incomplete;
        ctx_q.reads_completed <= ctx_q.reads_completed + progress_reads;
        ctx_q.lsn <= sched_emit_progress.lsn;
      end
      if ((sched_emit_abort_valid && sched_emit_abort_qpn == qpn_q) ||
          (modify_emit_abort_valid && modify_emit_abort_qpn == qpn_q)) begin
        abort_q <= 1'b1;
      end
      if (action == ACT_END) begin
        reason_q <= end_reason;
        err_status_q <= end_status;
      end
      if (action == ACT_EMIT) begin
        ctx_q.next_psn <= next_psn_after;
        if (psn_lt(ctx_q.psn_high, next_psn_after)) begin
          ctx_q.psn_high <= next_psn_after;
        end
        ctx_q.retx_last <= route_retx;
        if (rebind_entry) begin
          ctx_q.rebind_next <= ctx_q.send_wqe + 1'b1;
        end
        if (new_start) begin
          ctx_q.started_end <= ctx_q.started_end + 1'b1;
          ctx_q.ssn <= ctx_q.ssn + 1'b1;
          ctx_q.reads_started <= ctx_q.reads_started + reads_t'(is_read);
        end
        bytes_q <= (bytes_next > bytes_q) ? bytes_next : bytes_q;
        any_sent_q <= 1'b1;
        if (!last) begin
          ctx_q.send_offset <= ctx_q.send_offset + 1'b1;
        end
      end
      if (action == ACT_SKIP && !skip_whole) begin
        ctx_q.send_offset <= psn_add(ctx_q.send_offset, gap);
        ctx_q.next_psn <= ctx_q.una;
      end
      if (action == ACT_SKIP && skip_whole) begin
        ctx_q.next_psn <= overtaken ? oldest_first_psn : psn_add(ctx_q.next_psn, remaining);
      end
      // A visit extended the chain the segmenter walks
      if (modify_emit_fetch_valid && modify_emit_fetch_qpn == qpn_q) begin
        ctx_q.fetch_idx <= modify_emit_fetch_idx;
      end
      if (advance) begin
        ctx_q.send_wqe <= ctx_q.send_wqe + 1'b1;
        ctx_q.send_offset <= '0;
        ctx_q.prev_slot <= ctx_q.send_slot;
        ctx_q.send_slot <= pool_emit_link;
        ctx_q.send_slot_valid <= idx_before(ctx_q.send_wqe + 1'b1, ctx_q.fetch_idx);
      end
    end
  end

endmodule
