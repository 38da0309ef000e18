// Responder slice modify stage

module rcz_resp_modify
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
(
    input  logic      modify_valid,
    input  resp_op_t  modify_op,
    input  resp_row_t modify_row,
    input  req_info_t modify_info,
    // The broadcast QPN is the op's own
    /* verilator lint_off UNUSEDSIGNAL */
    input  qp_cfg_t   modify_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      ring_epoch,
    output resp_row_t modify_row_new,
    output logic      modify_write,
    output resp_fx_t  modify_fx,
    output logic      modify_ring_commit,
    output logic      modify_ring_squash,
    output logic      modify_flush_continue
);

  // Outcome of a request op
  typedef enum logic [3:0] {
    OUT_DROP      = 4'd0,
    OUT_ACCEPT    = 4'd1,
    OUT_INVALID   = 4'd2,
    OUT_LENGTH    = 4'd3,
    OUT_ACCESS    = 4'd4,
    OUT_RNR       = 4'd5,
    OUT_HOST_DROP = 4'd6,
    OUT_STALL     = 4'd7,
    OUT_DUP_READ  = 4'd8,
    OUT_DUP_ACK   = 4'd9,
    OUT_SEQ       = 4'd10,
    OUT_STALE     = 4'd11
  } outcome_e;

  // The ring slot of an op and the Send flag of a request are implied elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  resp_op_t                   op;
  req_info_t                  info;
  /* verilator lint_on UNUSEDSIGNAL */
  resp_row_t                  row;
  logic      [PMTU_CODES-1:0] pmtu_hot;
  logic                       pay_full;
  logic                       pay_fits;
  logic                       reth_above;
  psn_t                       psn_next;
  logic                       payload_rule;
  logic                       serving;
  logic                       expected;
  logic                       duplicate;
  logic                       reads_busy;
  logic                       read_ring_full;
  logic                       head_index;
  rq_slot_t                   head;
  logic                       posted_zero;
  wqe_idx_t                   posted;
  len_t                       payload;
  logic                       head_fits;
  logic      [       LEN_W:0] remaining_after;
  logic                       remaining_fits;
  logic                       remaining_more;
  logic                       remaining_exact;
  len_t                       offset_next;
  msn_t                       msn_next;
  logic                       region_write_ok;
  logic                       region_read_ok;
  outcome_e                   outcome;
  logic                       live;
  logic                       fetch_in_window;
  wqe_idx_t                   posted_doorbell;
  logic                       need_head;
  logic                       need_next;
  logic                       last_read;
  logic                       fatal_nak;
  logic                       snap_fatal;
  logic                       snap_cancelled;
  wqe_idx_t                   ring_mask;

  assign op   = modify_op;
  assign row  = modify_row;
  assign info = modify_info;

  // Select the per-MTU answers of the request
  always_comb begin
    pay_full   = 1'b0;
    pay_fits   = 1'b0;
    reth_above = 1'b0;
    psn_next   = '0;
    for (int code = 0; code < PMTU_CODES; code++) begin
      pmtu_hot[code] = row.pmtu == pmtu_e'(code + 1);
      pay_full = pay_full | (pmtu_hot[code] & info.pay_full[code]);
      pay_fits = pay_fits | (pmtu_hot[code] & info.pay_fits[code]);
      reth_above = reth_above | (pmtu_hot[code] & info.reth_above[code]);
      psn_next = psn_next | (pmtu_hot[code] ? info.psn_next[code] : '0);
    end
  end

  // First and Middle carry exactly one MTU, Last at least one byte
  always_comb begin
    case ({
      info.first, info.last
    })
      2'b10, 2'b00: payload_rule = pay_full;
      2'b01: payload_rule = pay_fits && !info.pay_zero;
      default: payload_rule = pay_fits;
    endcase
  end

  // Compare with the row
  assign serving = (row.state == QPS_RTR || row.state == QPS_RTS || row.state == QPS_SQD) &&
      !row.fatal;
  assign expected = info.psn == row.epsn;
  assign duplicate = psn_classify(info.psn, row.epsn) == PSN_DUPLICATE;
  assign reads_busy = row.read_issued != row.read_done;
  assign read_ring_full = (row.read_issued[READ_PTR_W-2:0] == row.read_done[READ_PTR_W-2:0]) &&
      (row.read_issued[READ_PTR_W-1] != row.read_done[READ_PTR_W-1]);

  assign head_index = row.rq_ci[0];
  assign head = row.slots[head_index];
  assign posted_zero = row.rq_pi == row.rq_ci;
  assign posted = row.rq_pi - row.rq_ci;

  assign payload = LEN_W'(info.payload_length);
  assign head_fits = payload <= head.length;
  assign remaining_after = {1'b0, row.remaining} - {1'b0, payload};
  assign remaining_fits = !remaining_after[LEN_W];
  assign remaining_more = remaining_fits && remaining_after[LEN_W-1:0] != '0;
  assign remaining_exact = row.remaining == payload;
  assign offset_next = row.cursor_offset + payload;
  assign msn_next = row.msn + 1'b1;

  assign region_write_ok = info.mr_ok && info.mr_pd == row.pd && info.mr_access.remote_write;
  assign region_read_ok = info.mr_ok && info.mr_pd == row.pd && info.mr_access.remote_read;

  // Decide what a request does
  always_comb begin
    outcome = OUT_DROP;
    if (info.gen != row.gen) begin
      outcome = OUT_STALE;
    end else if (!serving) begin
      outcome = OUT_DROP;
    end else if (expected) begin
      if (info.is_bad) begin
        outcome = OUT_INVALID;
      end else if (info.is_read) begin
        if (row.msg != MSG_NONE || !info.pay_zero || !row.access.remote_read ||
            info.read_too_long || row.read_new_count >= row.max_dest_rd_atomic) begin
          outcome = OUT_INVALID;
        end else if (!info.reth_zero && !region_read_ok) begin
          outcome = OUT_ACCESS;
        end else if (read_ring_full) begin
          outcome = OUT_STALL;
        end else begin
          outcome = OUT_ACCEPT;
        end
      end else if (info.is_write) begin
        if (info.first) begin
          if (row.msg != MSG_NONE || !payload_rule ||
              !(info.last ? info.reth_equal_pay : reth_above) || !row.access.remote_write) begin
            outcome = OUT_INVALID;
          end else if (!info.reth_zero && !region_write_ok) begin
            outcome = OUT_ACCESS;
          end else begin
            outcome = OUT_ACCEPT;
          end
        end else if (row.msg != MSG_WRITE || !payload_rule ||
                     !(info.last ? remaining_exact : remaining_more)) begin
          outcome = OUT_INVALID;
        end else begin
          outcome = OUT_ACCEPT;
        end
      end else if (info.first) begin
        if (row.msg != MSG_NONE || !payload_rule) begin
          outcome = OUT_INVALID;
        end else if (posted_zero) begin
          outcome = OUT_RNR;
        end else if (head.state == SLOT_ERROR) begin
          outcome = OUT_HOST_DROP;
        end else if (head.state != SLOT_FULL) begin
          outcome = OUT_STALL;
        end else if (!head_fits) begin
          outcome = OUT_LENGTH;
        end else begin
          outcome = OUT_ACCEPT;
        end
      end else if (row.msg != MSG_SEND || !payload_rule) begin
        outcome = OUT_INVALID;
      end else if (!remaining_fits) begin
        outcome = OUT_LENGTH;
      end else begin
        outcome = OUT_ACCEPT;
      end
    end else if (duplicate) begin
      if (info.is_read) begin
        if (!row.access.remote_read || info.read_too_long) begin
          outcome = OUT_INVALID;
        end else if (!info.reth_zero && !region_read_ok) begin
          outcome = OUT_ACCESS;
        end else if (read_ring_full) begin
          outcome = OUT_STALL;
        end else begin
          outcome = OUT_DUP_READ;
        end
      end else begin
        outcome = OUT_DUP_ACK;
      end
    end else if (!row.silent) begin
      outcome = OUT_SEQ;
    end
  end

  // Work out per-kind helpers
  assign ring_mask = ~(wqe_idx_t'('1) << row.rq_log_size);
  assign live = op.epoch == ring_epoch;
  assign fetch_in_window = op.wqe_idx == row.rq_ci || op.wqe_idx == wqe_idx_t'(row.rq_ci + 1'b1);
  assign posted_doorbell = op.wqe_idx - row.rq_ci;
  assign need_head = posted_doorbell != '0 && row.slots[head_index].state == SLOT_EMPTY;
  assign need_next = posted_doorbell > wqe_idx_t'(1) && row.slots[!head_index].state == SLOT_EMPTY;
  assign last_read = READ_PTR_W'(row.read_done + 1'b1) == row.read_issued;
  assign fatal_nak = row.nak == PEND_INVALID || row.nak == PEND_ACCESS;
  assign snap_fatal = row.snap_nak == PEND_INVALID || row.snap_nak == PEND_ACCESS;

  // An executed packet since the snapshot cancels a sequence or RNR NAK in it
  assign snap_cancelled = (row.snap_nak == PEND_SEQ || row.snap_nak == PEND_RNR) &&
      (row.nak == PEND_NONE || row.epsn != row.snap_epsn);

  // Apply the op to the row
  always_comb begin
    modify_row_new = row;
    modify_write = modify_valid;
    modify_fx = '0;
    modify_fx.valid = modify_valid;
    modify_fx.kind = op.kind;
    modify_fx.qpn = op.qpn;
    modify_fx.gen = row.gen;
    modify_fx.fetch.qpn = op.qpn;
    modify_fx.fetch.gen = row.gen;
    modify_fx.fetch.rq_base = row.rq_base;
    modify_fx.fetch.rq_log_size = row.rq_log_size;
    modify_ring_commit = 1'b0;
    modify_ring_squash = 1'b0;
    modify_flush_continue = 1'b0;

    if (modify_valid) begin
      case (op.kind)
        KIND_REQUEST: begin
          if (!live) begin
            modify_write = 1'b0;
          end else if (outcome == OUT_STALL) begin
            modify_write = 1'b0;
            modify_ring_squash = 1'b1;
          end else begin
            modify_ring_commit = 1'b1;
            modify_fx.disp_valid = 1'b1;
            modify_fx.disp_tag = info.tag;
            modify_fx.disp_kind = DISP_DROP;
            modify_fx.cmp_tag = info.tag;
            modify_fx.job_tag = info.tag;
            modify_fx.job_psn = info.psn;
            modify_fx.job_addr = info.host_addr;
            modify_fx.job_length = info.reth_length;
            modify_fx.job_pmtu = row.pmtu;
            modify_fx.job_rq_free = posted;

            // Mark the QP for a response
            if (outcome inside {OUT_ACCEPT, OUT_INVALID, OUT_LENGTH, OUT_ACCESS, OUT_RNR,
                                OUT_DUP_ACK, OUT_SEQ} && !(outcome == OUT_ACCEPT && info.is_read)) begin
              modify_row_new.ack_tag = info.tag;
              if (!row.ack_queued && !reads_busy) begin
                modify_fx.ackq_valid = 1'b1;
                modify_fx.ackq_tag = info.tag;
                modify_row_new.ack_queued = 1'b1;
              end
            end

            case (outcome)
              OUT_STALE: begin
                modify_write = 1'b0;
                modify_fx.count_stale = 1'b1;
              end
              OUT_DROP: begin
                modify_write = 1'b0;
              end
              OUT_ACCEPT: begin
                modify_row_new.epsn = psn_next;
                modify_row_new.silent = 1'b0;
                modify_row_new.nak = PEND_NONE;
                if (info.is_read) begin
                  modify_row_new.msn = msn_next;
                  modify_row_new.read_new[row.read_issued[READ_PTR_W-2:0]] = 1'b1;
                  modify_row_new.read_issued = row.read_issued + 1'b1;
                  modify_row_new.read_new_count = row.read_new_count + 1'b1;
                  modify_fx.job_valid = 1'b1;
                  modify_fx.job_msn = msn_next;
                  modify_fx.disp_kind = DISP_NO_PAYLOAD;
                end else if (info.is_write) begin
                  modify_row_new.ack_pending = 1'b1;
                  modify_row_new.ack_fresh   = 1'b1;
                  if (info.first) begin
                    modify_fx.disp_kind = info.pay_zero ? DISP_NO_PAYLOAD : DISP_WRITE;
                    modify_fx.disp_base = info.host_addr;
                    if (!info.last) begin
                      modify_row_new.msg = MSG_WRITE;
                      modify_row_new.cursor_base = info.host_addr;
                      modify_row_new.cursor_offset = payload;
                      modify_row_new.remaining = info.reth_after_first;
                    end
                  end else begin
                    modify_fx.disp_kind = DISP_WRITE;
                    modify_fx.disp_base = row.cursor_base;
                    modify_fx.disp_offset = row.cursor_offset;
                    modify_row_new.cursor_offset = offset_next;
                    modify_row_new.remaining = remaining_after[LEN_W-1:0];
                    if (info.last) begin
                      modify_row_new.msg = MSG_NONE;
                    end
                  end
                  if (info.last) begin
                    modify_row_new.msn = msn_next;
                  end
                end else begin
                  modify_row_new.ack_pending = 1'b1;
                  modify_row_new.ack_fresh   = 1'b1;
                  if (info.first) begin
                    modify_fx.disp_kind = info.pay_zero ? DISP_NO_PAYLOAD : DISP_WRITE;
                    modify_fx.disp_base = head.addr;

                    // Consume the head and refetch its entry for the WQE two ahead
                    modify_row_new.slots[head_index].state = SLOT_EMPTY;
                    modify_row_new.rq_ci = row.rq_ci + 1'b1;
                    if (posted > wqe_idx_t'(2)) begin
                      modify_row_new.slots[head_index].state = SLOT_FETCHING;
                      modify_fx.fetch_valid = 1'b1;
                      modify_fx.fetch.first = row.rq_ci + wqe_idx_t'(2);
                    end
                    if (info.last) begin
                      modify_row_new.msn = msn_next;
                      modify_fx.cmp_valid = 1'b1;
                      modify_fx.cmp_wqe_idx = row.rq_ci;
                      modify_fx.cmp_status = WC_SUCCESS;
                      modify_fx.cmp_byte_len = payload;
                    end else begin
                      modify_row_new.msg = MSG_SEND;
                      modify_row_new.cursor_base = head.addr;
                      modify_row_new.cursor_offset = payload;
                      modify_row_new.remaining = head.length - payload;
                    end
                  end else begin
                    modify_fx.disp_kind = DISP_WRITE;
                    modify_fx.disp_base = row.cursor_base;
                    modify_fx.disp_offset = row.cursor_offset;
                    modify_row_new.cursor_offset = offset_next;
                    modify_row_new.remaining = remaining_after[LEN_W-1:0];
                    if (info.last) begin
                      modify_row_new.msg = MSG_NONE;
                      modify_row_new.msn = msn_next;
                      modify_fx.cmp_valid = 1'b1;
                      modify_fx.cmp_wqe_idx = row.rq_ci - 1'b1;
                      modify_fx.cmp_status = WC_SUCCESS;
                      modify_fx.cmp_byte_len = offset_next;
                    end
                  end
                end
              end
              OUT_INVALID, OUT_LENGTH: begin
                modify_row_new.fatal = 1'b1;
                modify_row_new.nak = PEND_INVALID;
                modify_row_new.nak_fresh = 1'b1;
                modify_fx.err_valid = 1'b1;
                modify_fx.err_cause = ERR_CAUSE_LOC_INV_REQ;
                if (outcome == OUT_LENGTH) begin
                  modify_fx.cmp_valid  = 1'b1;
                  modify_fx.cmp_status = WC_LOC_LEN_ERR;
                  if (info.first) begin
                    modify_fx.cmp_wqe_idx = row.rq_ci;
                    modify_row_new.slots[head_index].state = SLOT_EMPTY;
                    modify_row_new.rq_ci = row.rq_ci + 1'b1;
                  end else begin
                    modify_fx.cmp_wqe_idx = row.rq_ci - 1'b1;
                    modify_row_new.msg = MSG_NONE;
                  end
                end
              end
              OUT_ACCESS: begin
                modify_row_new.fatal = 1'b1;
                modify_row_new.nak = PEND_ACCESS;
                modify_row_new.nak_fresh = 1'b1;
                modify_fx.err_valid = 1'b1;
                modify_fx.err_cause = ERR_CAUSE_LOC_ACCESS;
              end
              OUT_RNR: begin
                modify_row_new.nak = PEND_RNR;
                modify_row_new.nak_fresh = 1'b1;
                modify_row_new.silent = 1'b1;
              end
              OUT_HOST_DROP: begin
                modify_row_new.fatal = 1'b1;
              end
              OUT_DUP_READ: begin
                modify_row_new.read_new[row.read_issued[READ_PTR_W-2:0]] = 1'b0;
                modify_row_new.read_issued = row.read_issued + 1'b1;
                modify_fx.job_valid = 1'b1;
                modify_fx.job_msn = row.msn;
                modify_fx.disp_kind = DISP_NO_PAYLOAD;
                modify_fx.count_dup_read = 1'b1;
              end
              OUT_DUP_ACK: begin
                modify_row_new.ack_pending = 1'b1;
                modify_row_new.ack_fresh = 1'b1;
                modify_fx.disp_kind = DISP_NO_PAYLOAD;
                modify_fx.count_dup_request = 1'b1;
              end
              OUT_SEQ: begin
                modify_row_new.nak = PEND_SEQ;
                modify_row_new.nak_fresh = 1'b1;
                modify_row_new.silent = 1'b1;
              end
              default: begin
              end
            endcase
          end
        end

        KIND_FETCH: begin
          if (op.gen != row.gen || op.reset_marked) begin
            modify_write = 1'b0;
            modify_fx.count_stale = 1'b1;
          end else if (row.slots[op.wqe_idx[0]].state == SLOT_FETCHING && fetch_in_window) begin
            if (op.error) begin
              modify_row_new.slots[op.wqe_idx[0]].state = SLOT_ERROR;
              modify_row_new.fatal = 1'b1;
              if (!row.fatal && row.state != QPS_RST && row.state != QPS_ERR) begin
                modify_fx.err_valid = 1'b1;
                modify_fx.err_cause = ERR_CAUSE_HOST_READ;
              end
            end else begin
              modify_row_new.slots[op.wqe_idx[0]] = '{
                  state: SLOT_FULL,
                  addr: op.wqe_addr,
                  length: op.wqe_length
              };
            end
          end else begin
            modify_write = 1'b0;
          end
        end

        KIND_READ_DONE: begin
          if (op.gen != row.gen) begin
            modify_write = 1'b0;
            modify_fx.count_stale = 1'b1;
          end else if (reads_busy) begin
            modify_row_new.read_done = row.read_done + 1'b1;
            if (row.read_new[row.read_done[READ_PTR_W-2:0]]) begin
              modify_row_new.read_new_count = row.read_new_count - 1'b1;
            end

            // Release the held response once the last job is done
            if (last_read && (row.ack_pending || row.nak != PEND_NONE) && !row.ack_queued) begin
              modify_fx.ackq_valid = 1'b1;
              modify_fx.ackq_stamp = 1'b1;
              modify_row_new.ack_queued = 1'b1;
            end
          end else begin
            modify_write = 1'b0;
          end
        end

        KIND_DOORBELL: begin
          if (row.state == QPS_RST) begin
            modify_write = 1'b0;
          end else begin
            modify_row_new.rq_pi = op.wqe_idx;
            if (row.state == QPS_ERR) begin
              if (!row.flush_queued) begin
                modify_fx.flushq_valid = 1'b1;
                modify_row_new.flush_queued = 1'b1;
              end
            end else if (!row.fatal && (need_head || need_next)) begin
              modify_fx.fetch_valid = 1'b1;
              modify_fx.fetch.first = need_head ? row.rq_ci : wqe_idx_t'(row.rq_ci + 1'b1);
              modify_fx.fetch.two   = need_head && need_next;
              if (need_head) begin
                modify_row_new.slots[head_index].state = SLOT_FETCHING;
              end
              if (need_next) begin
                modify_row_new.slots[!head_index].state = SLOT_FETCHING;
              end
            end
          end
        end

        KIND_CONFIG: begin
          if (modify_cfg.kind == CFG_ROW_RESET) begin
            modify_row_new = '0;
            modify_row_new.epsn = psn_t'(modify_cfg.attr.rq_psn);
            modify_row_new.ack_queued = row.ack_queued;
            modify_row_new.flush_queued = row.flush_queued;
          end else begin
            if (row.state == QPS_INIT && modify_cfg.state == QPS_RTR) begin
              modify_row_new.epsn = psn_t'(modify_cfg.attr.rq_psn);
              modify_row_new.msn  = '0;
            end
            // Cancel every response still owed when software stops the QP
            // Only an error NAK outlives a change into ERR, and only one an error event made.
            if ((modify_cfg.state == QPS_ERR && (row.state == QPS_ERR || modify_cfg.by_command)) ||
                modify_cfg.state == QPS_RST) begin
              modify_row_new.ack_pending = 1'b0;
              modify_row_new.nak = PEND_NONE;
              modify_row_new.snap_valid = 1'b0;
            end
            if (row.state != QPS_ERR && modify_cfg.state == QPS_ERR) begin
              modify_row_new.flush_tag = modify_cfg.flush_tag;
              if (!row.flush_queued) begin
                modify_fx.flushq_valid = 1'b1;
                modify_row_new.flush_queued = 1'b1;
              end
            end
          end
          modify_row_new.gen = modify_cfg.gen;
          modify_row_new.state = modify_cfg.state;
          modify_row_new.access = modify_cfg.attr.access;
          modify_row_new.pmtu = modify_cfg.attr.pmtu;
          modify_row_new.min_rnr_timer = modify_cfg.attr.min_rnr_timer;
          modify_row_new.max_dest_rd_atomic = modify_cfg.attr.max_dest_rd_atomic;
          modify_row_new.pd = modify_cfg.queues.pd;
          modify_row_new.rq_base = modify_cfg.queues.rq_base;
          modify_row_new.rq_log_size = modify_cfg.queues.rq_log_size;
          if (modify_cfg.kind == CFG_ROW_RESET) begin
            modify_row_new.flush_tag = modify_cfg.flush_tag;
          end
        end

        KIND_ACK: begin
          if (!row.ack_queued) begin
            modify_write = 1'b0;
          end else if (!(row.ack_pending || row.nak != PEND_NONE) || reads_busy) begin
            modify_row_new.ack_queued = 1'b0;
          end else if (!row.ack_fresh && !row.nak_fresh) begin
            // The drain has passed every frame the response covers
            modify_row_new.ack_pending = 1'b0;
            modify_row_new.nak = PEND_NONE;
            modify_row_new.ack_queued = 1'b0;
            if (fatal_nak || serving) begin
              modify_fx.ack_valid = 1'b1;
              modify_fx.ack_nak   = row.nak;
              modify_fx.ack_epsn  = row.epsn;
              modify_fx.ack_msn   = row.msn;
            end
          end else begin
            // Send the state recorded with the drained frame and queue the newer frames again.
            // The newest mark came after the entry was queued, so its tag is young unless the
            // entry aged in the queue.
            modify_fx.ackq_valid = 1'b1;
            modify_fx.ackq_tag   = row.ack_tag;
            modify_fx.ackq_stamp = op.aged;
            // Keep pending only what came after the snapshot
            if (!row.nak_fresh) begin
              modify_row_new.nak = PEND_NONE;
            end
            if (!row.ack_fresh) begin
              modify_row_new.ack_pending = 1'b0;
            end
            // A row reset leaves the queue entry of the old generation without a snapshot
            if (row.snap_valid && (snap_fatal || serving) && !snap_cancelled) begin
              modify_fx.ack_valid = 1'b1;
              modify_fx.ack_nak   = row.snap_nak;
              modify_fx.ack_epsn  = row.snap_epsn;
              modify_fx.ack_msn   = row.snap_msn;
            end
          end
          modify_fx.ack_rq_pi = row.rq_pi;
          modify_fx.ack_rq_ci = row.rq_ci;
          modify_fx.ack_rnr_timer = row.min_rnr_timer;
          modify_fx.count_seq_nak = modify_fx.ack_valid && modify_fx.ack_nak == PEND_SEQ;
          modify_fx.count_rnr_nak = modify_fx.ack_valid && modify_fx.ack_nak == PEND_RNR;
          modify_fx.count_ack = modify_fx.ack_valid && modify_fx.ack_nak == PEND_NONE;
        end

        KIND_FLUSH: begin
          modify_fx.cmp_tag = op.flush_stamp;
          if (row.state == QPS_ERR && (row.msg == MSG_SEND || !posted_zero) &&
              op.tag != row.flush_tag) begin
            // Let through for another tag: the flush waits for the row's tag instead
            modify_write = 1'b0;
            modify_flush_continue = 1'b1;
          end else if (row.state == QPS_ERR && row.msg == MSG_SEND) begin
            modify_row_new.msg = MSG_NONE;
            modify_fx.cmp_valid = 1'b1;
            modify_fx.cmp_wqe_idx = row.rq_ci - 1'b1;
            modify_fx.cmp_status = WC_WR_FLUSH_ERR;
            modify_flush_continue = 1'b1;
          end else if (row.state == QPS_ERR && !posted_zero) begin
            modify_row_new.slots[head_index].state = SLOT_EMPTY;
            modify_row_new.rq_ci = row.rq_ci + 1'b1;
            modify_fx.cmp_valid = 1'b1;
            modify_fx.cmp_wqe_idx = row.rq_ci;
            modify_fx.cmp_status = head.state == SLOT_ERROR ? WC_HOST_ERR : WC_WR_FLUSH_ERR;
            modify_flush_continue = 1'b1;
          end else begin
            modify_row_new.flush_queued = 1'b0;
          end
        end

        default: begin
          modify_write = 1'b0;
        end
      endcase

      // Name the completed WQE by its ring index
      modify_fx.cmp_wqe_idx = modify_fx.cmp_wqe_idx & ring_mask;

      // Record what a response for this queue entry carries, and mark later flags fresh
      if (modify_fx.ackq_valid) begin
        modify_row_new.nak_fresh  = 1'b0;
        modify_row_new.ack_fresh  = 1'b0;
        modify_row_new.snap_valid = 1'b1;
        modify_row_new.snap_nak   = modify_row_new.nak;
        modify_row_new.snap_epsn  = modify_row_new.epsn;
        modify_row_new.snap_msn   = modify_row_new.msn;
      end
    end
  end

endmodule
