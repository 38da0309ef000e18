// Tracker state update: acknowledgement, go-back-N, timers and completions

module rcz_retx_track
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int WQE_INFLIGHT = WQE_INFLIGHT_DEFAULT,
    parameter int ROW_W = $bits(track_state_t) + WQE_INFLIGHT * $bits(track_entry_t)
) (
    input  logic                             state_mod_valid,
    input  logic          [       ROW_W-1:0] state_mod_row,
    output logic                             track_state_mod_write,
    output logic          [       ROW_W-1:0] track_state_mod_row_new,
    // The op record also carries fields only the earlier stages read
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                              op_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pos_t                             tail_s3,
    input  pos_t                             tail_new_s3,
    input  psn_t                             next_psn_s3,
    input  psn_t          [WQE_INFLIGHT-1:0] first_s3,
    input  logic          [WQE_INFLIGHT-1:0] cover_s3,
    input  logic          [WQE_INFLIGHT-1:0] contain_s3,
    input  logic          [WQE_INFLIGHT-1:0] last_s3,
    input  logic          [WQE_INFLIGHT-1:0] first_eq_s3,
    input  logic                             below_next_s3,
    input  logic                             at_next_s3,
    output track_result_t                    result_s3,
    output group_mask_t                      track_address_write,
    output ordinals_t                        track_address_ordinal
);

  localparam int Depth = WQE_INFLIGHT;
  localparam int IndexW = $clog2(Depth);
  localparam int EntryW = $clog2(GROUP_WQES);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [EntryW-1:0] entry_t;

  typedef struct packed {
    track_state_t             state;
    track_entry_t [Depth-1:0] entries;
  } track_row_t;

  // Where the oldest unacknowledged PSN moves
  typedef enum logic [1:0] {
    UNA_KEEP = 2'd0,
    UNA_X    = 2'd1,
    UNA_READ = 2'd2,
    UNA_NEXT = 2'd3
  } una_source_e;

  // Which PSN a rewind or error names
  typedef enum logic [1:0] {
    CAUSE_X      = 2'd0,
    CAUSE_READ   = 2'd1,
    CAUSE_UNA    = 2'd2,
    CAUSE_REWIND = 2'd3
  } cause_source_e;

  track_row_t                 row;
  track_row_t                 row_new;
  track_state_t               st;
  track_state_t               st_new;
  track_entry_t   [Depth-1:0] entries_new;

  // Ring geometry
  pos_t                       live_count;
  index_t                     head_index;
  index_t                     rel                [Depth];
  logic           [Depth-1:0] live;
  logic           [Depth-1:0] is_read;

  // Classification of the op
  logic                       stale;
  logic                       in_send;
  logic                       before_una;
  logic                       below_next;
  logic                       in_window;
  index_t                     read_index;
  logic                       read_cover;
  logic                       read_contain;
  logic                       read_first;
  logic                       read_last;
  logic                       capped;
  logic           [Depth-1:0] contain_live;
  logic                       contain_any;
  index_t                     contain_index;
  logic                       timer_match;

  // Parallel compares against the row
  logic                       rewind_before_x;
  logic                       rewind_before_read;
  logic                       rewind_before_next;
  logic                       rewind_is_x;
  logic                       rewind_is_read;
  logic                       rewind_is_una;
  logic                       x_moves;
  logic                       read_moves;
  logic                       next_moves;
  logic                       read_at_next;
  logic                       x_next_at_next;
  logic                       una_at_next;
  logic                       psn_before_read;
  logic                       psn_is_read;
  logic                       lsn_forward;
  logic                       length_ok;
  logic                       opcode_ok;

  // Plan of the op
  una_source_e                una_source;
  logic                       use_cover;
  logic                       read_done;
  logic                       cause_valid;
  cause_source_e              cause_source;
  rewind_reason_e             cause_reason;
  index_t                     cause_index;
  logic                       cause_retry;
  logic                       give_back_take;
  logic                       fail_valid;
  wc_status_e                 fail_status;
  err_cause_e                 fail_cause;
  index_t                     fail_index;
  logic                       rnr_enter;
  index_t                     rnr_index;
  logic                       rnr_exit;
  logic                       timeout_fire;
  logic                       lsn_apply;
  logic                       disp_valid;
  disp_kind_e                 disp_kind;
  logic                       disp_read;
  timer_action_e              timer_plan;
  logic                       timer_defer;
  logic                       enter_rts;
  logic                       enter_sqd;
  logic                       enter_err;
  logic                       flush_ops;
  logic                       count_rnr_nak;
  logic                       count_seq_nak;

  // Resolved effects
  psn_t                       una_new;
  logic                       una_moved;
  logic                       una_done;
  psn_t                       cause_psn;
  logic                       cause_is_rewind;
  logic                       pending_kept;
  logic                       suppressed;
  logic           [      2:0] retry_base;
  logic           [      2:0] rnr_base;
  logic                       retry_out;
  logic                       rewind_now;
  logic                       rnr_out;
  logic                       fail_now;
  wc_status_e                 fail_status_now;
  err_cause_e                 fail_cause_now;
  index_t                     fail_index_now;
  logic                       unbind_valid;
  index_t                     unbind_index;
  logic                       rnr_moves;
  logic                       progress_sent;
  logic                       start_current;
  logic                       rebind_take;
  logic                       fail_found;
  index_t                     fail_entry;
  timer_action_e              timer_action;

  // Read pointer after the op
  logic           [Depth-1:0] read_after;
  logic                       next_read_found;
  index_t                     next_read_rel;
  logic                       append_read_found;
  entry_t                     append_read_entry;
  wqe_idx_t                   append_last_wqe;
  logic                       append;
  ordinal_t                   append_reads;

  // Completion step
  group_count_t               done_count;
  group_count_t               done_reads;
  logic                       drain_spawn;
  pos_t                       live_after;
  index_t                     oldest_index;
  cpl_group_t                 group;
  logic                       group_valid;
  logic                       row_written;
  logic                       sqd_drained;

  assign row = track_row_t'(state_mod_row);
  assign st = row.state;

  // Ring geometry after this op's appends
  assign live_count = pos_t'(tail_new_s3 - st.head);
  assign head_index = st.head[IndexW-1:0];

  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      rel[index] = index_t'(index_t'(index) - head_index);
      live[index] = pos_t'(rel[index]) < live_count;
      is_read[index] = row.entries[index].opcode == RING_READ;
    end
  end

  // Classify the op against the row
  assign stale = op_s3.kind inside {OP_RSP, OP_START, OP_DRAIN, OP_HOST_ERR} && op_s3.gen != st.gen;
  assign in_send = st.state == QPS_RTS || st.state == QPS_SQD;
  assign before_una = psn_lt(op_s3.psn, st.una);
  assign below_next = (op_s3.rsp == RSP_ACK) ? (below_next_s3 || at_next_s3) : below_next_s3;
  assign in_window = !before_una && below_next;

  assign read_index = st.read_pos[IndexW-1:0];
  assign read_cover = cover_s3[read_index];
  assign read_contain = contain_s3[read_index];
  assign read_first = first_eq_s3[read_index];
  assign read_last = last_s3[read_index];
  assign capped = st.read_valid && (read_cover || (read_contain && !read_first));

  assign contain_live = contain_s3 & live;
  assign contain_any = |contain_live;

  always_comb begin
    contain_index = '0;
    for (int index = 0; index < Depth; index++) begin
      if (contain_live[index]) contain_index |= index_t'(index);
    end
  end

  // Find the live entry of a fail event's WQE
  always_comb begin
    fail_found = 1'b0;
    fail_entry = '0;
    for (int index = 0; index < Depth; index++) begin
      if (live[index] && row.entries[index].wqe_idx == op_s3.start_entries[0].wqe_idx) begin
        fail_found = 1'b1;
        fail_entry = index_t'(index);
      end
    end
  end

  assign timer_match = st.timer_armed && st.timer_seq == op_s3.timer_seq &&
      st.timer_rnr == op_s3.timer_rnr;

  assign rewind_before_x = psn_lt(st.rewind_psn, op_s3.x);
  assign rewind_before_read = psn_lt(st.rewind_psn, st.read_psn);
  assign rewind_before_next = psn_lt(st.rewind_psn, op_s3.x_next);
  assign rewind_is_x = st.rewind_psn == op_s3.x;
  assign rewind_is_read = st.rewind_psn == st.read_psn;
  assign rewind_is_una = st.rewind_psn == st.una;
  assign x_moves = op_s3.x != st.una;
  assign read_moves = st.read_psn != st.una;
  assign next_moves = op_s3.x_next != st.una;
  assign read_at_next = st.read_psn == next_psn_s3;
  assign x_next_at_next = op_s3.x_next == next_psn_s3;
  assign una_at_next = st.una == next_psn_s3;
  assign psn_before_read = psn_lt(op_s3.psn, st.read_psn);
  assign psn_is_read = op_s3.psn == st.read_psn;
  assign lsn_forward = op_s3.lsn_valid && msn_lt(st.lsn, op_s3.lsn_candidate);

  // Check a Read response against its position in the message. A Read re-requested from an
  // offset gets responses that start again with First, so First is taken at any offset but
  // the last, and Only at the last.
  always_comb begin
    if (read_first && read_last) begin
      opcode_ok = op_s3.opcode == OP_READ_RESP_ONLY;
    end else if (read_first) begin
      opcode_ok = op_s3.opcode == OP_READ_RESP_FIRST;
    end else if (read_last) begin
      opcode_ok = op_s3.opcode == OP_READ_RESP_LAST || op_s3.opcode == OP_READ_RESP_ONLY;
    end else begin
      opcode_ok = op_s3.opcode == OP_READ_RESP_FIRST || op_s3.opcode == OP_READ_RESP_MIDDLE;
    end
  end

  assign length_ok = op_s3.payload_length == (read_last ? last_packet_bytes(
      row.entries[read_index].length, st.pmtu
  ) : pmtu_bytes(
      st.pmtu
  ));

  // Decide what the op does
  always_comb begin
    una_source = UNA_KEEP;
    use_cover = 1'b0;
    read_done = 1'b0;
    cause_valid = 1'b0;
    cause_source = CAUSE_X;
    cause_reason = REWIND_SEQ_NAK;
    cause_index = '0;
    cause_retry = 1'b1;
    give_back_take = 1'b0;
    fail_valid = 1'b0;
    fail_status = WC_BAD_RESP_ERR;
    fail_cause = ERR_CAUSE_BAD_RESP;
    fail_index = '0;
    rnr_enter = 1'b0;
    rnr_index = '0;
    rnr_exit = 1'b0;
    timeout_fire = 1'b0;
    lsn_apply = 1'b0;
    disp_valid = 1'b0;
    disp_kind = DISP_DROP;
    disp_read = 1'b0;
    timer_plan = TIMER_KEEP;
    timer_defer = 1'b0;
    enter_rts = 1'b0;
    enter_sqd = 1'b0;
    enter_err = 1'b0;
    flush_ops = 1'b0;
    count_rnr_nak = 1'b0;
    count_seq_nak = 1'b0;

    case (op_s3.kind)
      OP_RSP: begin
        disp_valid = 1'b1;
        count_seq_nak = !stale && in_send && op_s3.rsp == RSP_NAK_SEQ;
        count_rnr_nak = !stale && in_send && op_s3.rsp == RSP_NAK_RNR;
        if (!stale && in_send && !st.failed) begin
          case (op_s3.rsp)
            RSP_ACK: begin
              if (below_next) begin
                lsn_apply = 1'b1;
                if (!before_una) begin
                  disp_kind  = DISP_NO_PAYLOAD;
                  use_cover  = 1'b1;
                  una_source = capped ? UNA_READ : UNA_X;
                  if (st.read_valid && read_cover) begin
                    cause_valid  = 1'b1;
                    cause_source = CAUSE_READ;
                    cause_reason = REWIND_READ;
                    cause_index  = read_index;
                  end
                end
              end
            end
            RSP_NAK_SEQ, RSP_NAK_RNR, RSP_NAK_ERR: begin
              if (in_window) begin
                disp_kind = DISP_NO_PAYLOAD;
                if (!(st.rnr_wait && op_s3.rsp != RSP_NAK_ERR)) begin
                  use_cover  = 1'b1;
                  una_source = capped ? UNA_READ : UNA_X;
                  if (op_s3.rsp == RSP_NAK_SEQ) begin
                    cause_valid  = 1'b1;
                    cause_source = capped ? CAUSE_READ : CAUSE_X;
                    cause_reason = REWIND_SEQ_NAK;
                    cause_index  = capped ? read_index : contain_index;
                  end else if (op_s3.rsp == RSP_NAK_RNR) begin
                    rnr_enter = 1'b1;
                    rnr_index = capped ? read_index : contain_index;
                  end else begin
                    fail_valid  = 1'b1;
                    fail_status = op_s3.nak_status;
                    fail_cause  = op_s3.nak_cause;
                    fail_index  = capped ? read_index : contain_index;
                  end
                end
              end
            end
            RSP_ACK_DATA, RSP_OTHER: begin
              if (in_window) begin
                fail_valid = 1'b1;
                fail_index = contain_index;
              end
            end
            default: begin
              // Read response, checked against the oldest outstanding Read
              if (in_window && contain_any) begin
                if (!is_read[contain_index]) begin
                  fail_valid = 1'b1;
                  fail_index = contain_index;
                end else if (st.read_valid && !psn_before_read) begin
                  if (!psn_is_read) begin
                    use_cover = 1'b1;
                    una_source = UNA_READ;
                    cause_valid = 1'b1;
                    cause_source = CAUSE_READ;
                    cause_reason = REWIND_READ;
                    cause_index = read_index;
                  end else if (!opcode_ok || !length_ok) begin
                    fail_valid = 1'b1;
                    fail_index = read_index;
                  end else begin
                    // Taken bound or not, because the address is the tracker's own
                    disp_kind  = (op_s3.payload_length == '0) ? DISP_NO_PAYLOAD : DISP_WRITE;
                    disp_read  = op_s3.payload_length != '0;
                    lsn_apply  = 1'b1;
                    use_cover  = 1'b1;
                    read_done  = read_last;
                    una_source = UNA_NEXT;
                  end
                end
              end
            end
          endcase
        end
      end
      OP_TIMER: begin
        if (timer_match) begin
          if (!in_send || st.failed) begin
            timer_plan = TIMER_STOP;
          end else if (st.drain_queued) begin
            // Completions still pending: the scan fires again next tick
            timer_defer = 1'b1;
          end else if (st.timer_rnr) begin
            rnr_exit = 1'b1;
            cause_valid = 1'b1;
            cause_source = CAUSE_REWIND;
            cause_reason = REWIND_RNR;
            cause_index = head_index;
            cause_retry = 1'b0;
          end else if (una_at_next) begin
            timer_plan = TIMER_STOP;
          end else begin
            timeout_fire = 1'b1;
            cause_valid  = 1'b1;
            cause_source = CAUSE_UNA;
            cause_reason = REWIND_TIMEOUT;
            cause_index  = head_index;
          end
        end
      end
      OP_DRAIN: begin
        use_cover = !stale;
      end
      OP_FLUSH: begin
        flush_ops = st.flush_wait;
      end
      OP_HOST_ERR: begin
        // A payload read failed for a packet still unacknowledged: its WQE fails
        if (!stale && in_send && !st.failed && in_window && contain_any) begin
          fail_valid  = 1'b1;
          fail_status = WC_HOST_ERR;
          fail_cause  = ERR_CAUSE_HOST_READ;
          fail_index  = contain_index;
        end
      end
      OP_START: begin
        if (!stale && op_s3.start_give_back) begin
          // Release every slot of a QP stopped for its peer while another QP waits. A request
          // not taken needs no answer, because its reason brings a release of its own.
          give_back_take = in_send && !st.failed && !st.rnr_wait && start_current;
        end else if (!stale && op_s3.start_fail) begin
          // A started WQE read in error fails when the segmenter reaches it again, unless an
          // ACK has completed it since
          if (in_send && !st.failed && fail_found) begin
            fail_valid  = 1'b1;
            fail_status = WC_HOST_ERR;
            fail_cause  = ERR_CAUSE_HOST_READ;
            fail_index  = fail_entry;
          end
        end else if (!stale && !op_s3.start_flush && !op_s3.start_rebind) begin
          flush_ops = 1'b1;
          if (!st.timer_armed && in_send && !st.rnr_wait && !st.failed) begin
            timer_plan = TIMER_ARM_ACK;
          end
        end
      end
      default: begin
        // Context broadcast
        if (op_s3.cfg_kind == CFG_STATE) begin
          enter_rts = op_s3.cfg_state == QPS_RTS && st.state == QPS_RTR;
          enter_sqd = op_s3.cfg_state == QPS_SQD && st.state != QPS_SQD;
          enter_err = op_s3.cfg_state == QPS_ERR && st.state != QPS_ERR;
          if (enter_err) begin
            timer_plan = TIMER_STOP;
            flush_ops  = op_s3.flush_open;
          end
        end else if (op_s3.cfg_kind == CFG_ROW_RESET) begin
          timer_plan = TIMER_STOP;
        end
      end
    endcase
  end

  // Move the oldest unacknowledged PSN
  always_comb begin
    case (una_source)
      UNA_X: begin
        una_new   = op_s3.x;
        una_moved = x_moves;
        una_done  = at_next_s3;
      end
      UNA_READ: begin
        una_new   = st.read_psn;
        una_moved = read_moves;
        una_done  = read_at_next;
      end
      UNA_NEXT: begin
        una_new   = op_s3.x_next;
        una_moved = next_moves;
        una_done  = x_next_at_next;
      end
      default: begin
        una_new   = st.una;
        una_moved = 1'b0;
        una_done  = una_at_next;
      end
    endcase
  end

  // An acknowledged or answered rewind PSN, or a timer, ends the rewind
  always_comb begin
    case (una_source)
      UNA_X: pending_kept = !rewind_before_x;
      UNA_READ: pending_kept = !rewind_before_read;
      UNA_NEXT: pending_kept = !rewind_before_next;
      default: pending_kept = 1'b1;
    endcase
    pending_kept = pending_kept && st.rewind_pending && !timeout_fire;
  end

  // Resolve a rewind cause against the pending rewind and the retry counter
  always_comb begin
    case (cause_source)
      CAUSE_READ: begin
        cause_psn = st.read_psn;
        cause_is_rewind = rewind_is_read;
      end
      CAUSE_UNA: begin
        cause_psn = st.una;
        cause_is_rewind = rewind_is_una;
      end
      CAUSE_REWIND: begin
        cause_psn = st.rewind_psn;
        cause_is_rewind = 1'b0;
      end
      default: begin
        cause_psn = op_s3.x;
        cause_is_rewind = rewind_is_x;
      end
    endcase
  end

  assign retry_base = una_moved ? st.retry_cnt : st.retry_left;
  assign rnr_base = una_moved ? st.rnr_retry : st.rnr_left;
  assign suppressed = cause_valid && pending_kept && cause_is_rewind;
  assign retry_out = cause_valid && !suppressed && cause_retry && retry_base == '0;
  assign rewind_now = cause_valid && !suppressed && !retry_out;
  assign rnr_out = rnr_enter && st.rnr_retry != 3'd7 && rnr_base == '0;

  // Pick the error that ends the QP, if any
  always_comb begin
    fail_now = 1'b0;
    fail_status_now = fail_status;
    fail_cause_now = fail_cause;
    fail_index_now = fail_index;
    if (fail_valid) begin
      fail_now = 1'b1;
    end else if (retry_out) begin
      fail_now = 1'b1;
      fail_status_now = WC_RETRY_EXC_ERR;
      fail_cause_now = ERR_CAUSE_RETRY_EXC;
      fail_index_now = cause_index;
    end else if (rnr_out) begin
      fail_now = 1'b1;
      fail_status_now = WC_RNR_RETRY_EXC_ERR;
      fail_cause_now = ERR_CAUSE_RNR_EXC;
      fail_index_now = rnr_index;
    end
  end

  // Release slots from the rewind point onward on RNR wait, on a timeout or RNR rewind, and on a
  // rewind into a WQE that is not bound again yet. Everything before that point completes in the
  // same op, so no entry before it waits for a rebind.
  assign unbind_valid = (rnr_enter && !rnr_out) || give_back_take || (rewind_now && (
      cause_reason == REWIND_TIMEOUT || cause_reason == REWIND_RNR ||
      !row.entries[cause_index].bound));
  assign unbind_index = rnr_enter ? rnr_index : (give_back_take ? head_index : cause_index);

  // Each release moves the bind epoch on, and the scheduler stamps its starts and rebinds with
  // the epoch of the last release it took. One sent before the scheduler saw a release carries
  // slots that went back with it: such a start enters unbound and such a rebind is ignored.
  assign start_current = op_s3.start_epoch == st.bind_epoch;
  assign rebind_take = op_s3.kind == OP_START && !stale && op_s3.start_rebind && start_current;

  // Choose the timer action
  always_comb begin
    if (fail_now) begin
      timer_action = TIMER_STOP;
    end else if (rnr_enter) begin
      timer_action = TIMER_ARM_RNR;
    end else if (st.rnr_wait && !rnr_exit) begin
      timer_action = timer_plan;
    end else if (rewind_now) begin
      timer_action = TIMER_ARM_ACK;
    end else if (una_moved) begin
      timer_action = una_done ? TIMER_STOP : TIMER_ARM_ACK;
    end else begin
      timer_action = timer_plan;
    end
    if (timer_action == TIMER_ARM_ACK && st.timeout == '0) begin
      timer_action = TIMER_STOP;
    end
  end

  // Update ring entries: appends, rebinds and slot releases
  always_comb begin
    entries_new = row.entries;
    if (rebind_take) begin
      for (int index = 0; index < Depth; index++) begin
        for (int entry = 0; entry < GROUP_WQES; entry++) begin
          if (live[index] && group_count_t'(entry) < op_s3.start_count &&
              row.entries[index].wqe_idx == op_s3.start_entries[entry].wqe_idx) begin
            entries_new[index].slot  = op_s3.start_entries[entry].slot;
            entries_new[index].bound = 1'b1;
          end
        end
      end
    end
    if (append) begin
      for (int entry = 0; entry < GROUP_WQES; entry++) begin
        if (group_count_t'(entry) < op_s3.start_count) begin
          entries_new[index_t'(tail_s3+pos_t'(entry))] = '{
              slot: op_s3.start_entries[entry].slot,
              bound: start_current,
              opcode: op_s3.start_entries[entry].opcode,
              wqe_idx: op_s3.start_entries[entry].wqe_idx,
              length: op_s3.start_entries[entry].length
          };
        end
      end
    end
    if (unbind_valid) begin
      for (int index = 0; index < Depth; index++) begin
        if (live[index] && rel[index] >= rel[unbind_index]) begin
          entries_new[index].bound = 1'b0;
        end
      end
    end
  end

  // Find the next Read after the one whose last response arrived
  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      read_after[index] = live[index] && is_read[index] && rel[index] > rel[read_index];
    end
    next_read_found = 1'b0;
    next_read_rel   = '0;
    for (int step = Depth - 1; step >= 0; step--) begin
      if (read_after[index_t'(head_index+index_t'(step))]) begin
        next_read_found = 1'b1;
        next_read_rel   = index_t'(step);
      end
    end
    append_read_found = 1'b0;
    append_read_entry = '0;
    for (int entry = GROUP_WQES - 1; entry >= 0; entry--) begin
      if (group_count_t'(entry) < op_s3.start_count &&
          op_s3.start_entries[entry].opcode == RING_READ) begin
        append_read_found = 1'b1;
        append_read_entry = entry_t'(entry);
      end
    end
  end

  // Number the appended Reads and write their local addresses
  assign append = flush_ops && op_s3.kind == OP_START;

  always_comb begin
    append_reads = '0;
    for (int entry = 0; entry < GROUP_WQES; entry++) begin
      track_address_write[entry] = state_mod_valid && append &&
          group_count_t'(entry) < op_s3.start_count &&
          op_s3.start_entries[entry].opcode == RING_READ;
      track_address_ordinal[entry] = st.read_next_ordinal + append_reads;
      append_reads = append_reads + ordinal_t'(track_address_write[entry]);
    end
  end

  // Newest appended WQE
  always_comb begin
    append_last_wqe = '0;
    for (int entry = 0; entry < GROUP_WQES; entry++) begin
      if (group_count_t'(entry + 1) == op_s3.start_count) begin
        append_last_wqe = op_s3.start_entries[entry].wqe_idx;
      end
    end
  end

  // Complete WQEs from the head: acknowledged ones, then flushes in ERR
  rcz_retx_step #(
      .WQE_INFLIGHT(WQE_INFLIGHT)
  ) u_step (
      .op_s3       (op_s3),
      .stale       (stale),
      .flush_ops   (flush_ops),
      .use_cover   (use_cover),
      .read_done   (read_done),
      .read_index  (read_index),
      .live_count  (live_count),
      .cover_s3    (cover_s3),
      .state       (st),
      .state_new   (st_new),
      .entries_new (entries_new),
      .done_count  (done_count),
      .done_reads  (done_reads),
      .group       (group),
      .live_after  (live_after),
      .oldest_index(oldest_index),
      .drain_spawn (drain_spawn)
  );

  assign group_valid = group.count != '0;

  // Progress to the scheduler, which clears its give-back mark as a rewind does. Only ops
  // other than commands send it, and of their updates only RNR entry and exit move rnr_wait.
  assign rnr_moves = (rnr_enter && !rnr_out) ? !st.rnr_wait : (rnr_exit && st.rnr_wait);
  assign progress_sent = !stale && op_s3.kind != OP_CFG &&
      (done_count != '0 || una_moved || (lsn_apply && lsn_forward) || rnr_moves);

  // Build the new state
  always_comb begin
    st_new = st;

    // Commands
    if (op_s3.kind == OP_CFG) begin
      st_new.state = op_s3.cfg_state;
      st_new.timeout = op_s3.cfg_timeout;
      st_new.retry_cnt = op_s3.cfg_retry_cnt;
      st_new.rnr_retry = op_s3.cfg_rnr_retry;
      st_new.pmtu = op_s3.cfg_pmtu;
      st_new.sq_log_size = op_s3.cfg_sq_log_size;
      if (op_s3.cfg_kind == CFG_ROW_RESET || enter_rts) begin
        st_new.una = op_s3.cfg_sq_psn;
        st_new.retry_left = op_s3.cfg_retry_cnt;
        st_new.rnr_left = op_s3.cfg_rnr_retry;
        st_new.lsn = '0;
        st_new.rewind_pending = 1'b0;
        st_new.rnr_wait = 1'b0;
        st_new.read_valid = 1'b0;
        st_new.failed = 1'b0;
        st_new.flush_reported = 1'b0;
      end
      if (op_s3.cfg_kind == CFG_ROW_RESET) begin
        st_new.gen = op_s3.gen;
        st_new.head = '0;
        st_new.next_wqe = '0;
        st_new.drain_queued = 1'b0;
        st_new.bind_epoch = '0;
        st_new.flush_wait = 1'b0;
        st_new.read_ordinal = '0;
        st_new.read_next_ordinal = '0;
        st_new.sqd_wait = 1'b0;
      end
      if (enter_sqd) begin
        st_new.sqd_wait = 1'b1;
        st_new.sqd_end  = op_s3.cfg_started_end;
      end
      if (enter_err) begin
        st_new.rnr_wait = 1'b0;
        if (!op_s3.flush_open) begin
          st_new.flush_wait   = 1'b1;
          st_new.flush_queued = 1'b1;
        end
      end
    end

    // Flush start. The queue entry of a QP reset since it waited serves its next wait.
    if (op_s3.kind == OP_FLUSH) begin
      st_new.flush_wait   = 1'b0;
      st_new.flush_queued = 1'b0;
    end

    // Acknowledgement and counters
    if (una_source != UNA_KEEP) begin
      st_new.una = una_new;
    end
    if (una_moved) begin
      st_new.retry_left = st.retry_cnt;
      st_new.rnr_left   = st.rnr_retry;
    end
    if (lsn_apply && lsn_forward) begin
      st_new.lsn = op_s3.lsn_candidate;
    end
    st_new.rewind_pending = pending_kept;
    if (rewind_now) begin
      st_new.rewind_pending = 1'b1;
      st_new.rewind_psn = cause_psn;
      if (cause_retry) st_new.retry_left = retry_base - 1'b1;
    end

    if (rnr_enter && !rnr_out) begin
      st_new.rnr_wait = 1'b1;
      st_new.rewind_pending = 1'b0;
      st_new.rewind_psn = una_new;
      st_new.rnr_left = (st.rnr_retry == 3'd7) ? rnr_base : rnr_base - 1'b1;
    end
    if (rnr_exit) begin
      st_new.rnr_wait = 1'b0;
    end

    // Start a new bind epoch with each release
    if (unbind_valid) begin
      st_new.bind_epoch = st.bind_epoch + 1'b1;
    end

    // Error that ends the QP
    if (fail_now) begin
      st_new.failed = 1'b1;
      st_new.fail_pos = st.head + pos_t'(index_t'(fail_index_now - head_index));
      st_new.fail_status = fail_status_now;
    end

    // Oldest outstanding Read
    if (read_done) begin
      st_new.read_valid   = next_read_found;
      st_new.read_pos     = st.head + pos_t'(next_read_rel);
      st_new.read_psn     = first_s3[index_t'(head_index+next_read_rel)];
      st_new.read_ordinal = st.read_ordinal + 1'b1;
    end else if (una_source == UNA_NEXT) begin
      st_new.read_psn = op_s3.x_next;
    end
    if (append) begin
      st_new.next_wqe = wqe_idx_t'(append_last_wqe + 1'b1);
      st_new.read_next_ordinal = st.read_next_ordinal + append_reads;
      if (!st.read_valid && append_read_found) begin
        st_new.read_valid   = 1'b1;
        st_new.read_pos     = tail_s3 + pos_t'(append_read_entry);
        st_new.read_psn     = op_s3.start_entries[append_read_entry].first_psn;
        st_new.read_ordinal = st.read_next_ordinal;
      end
    end

    // Timer
    if (timer_action != TIMER_KEEP) begin
      st_new.timer_armed = timer_action != TIMER_STOP;
      st_new.timer_rnr   = timer_action == TIMER_ARM_RNR;
      st_new.timer_seq   = st.timer_seq + 1'b1;
    end
  end

  // Report the SQ drained once per entry into SQD, when the ring is empty and every WQE that
  // the scheduler had started when it took the change has reached the ring. Its started events
  // can still wait for the start port when this tracker takes the change.
  assign row_written = !(stale || (op_s3.kind == OP_TIMER && !timer_match));
  assign sqd_drained = row_written && st_new.sqd_wait && st_new.state == QPS_SQD &&
      live_after == '0 && st_new.next_wqe == st_new.sqd_end;

  // Apply completions after the state they depend on
  always_comb begin
    row_new = row;
    row_new.entries = entries_new;
    row_new.state = st_new;
    row_new.state.head = st_new.head + pos_t'(done_count);
    if (sqd_drained) begin
      row_new.state.sqd_wait = 1'b0;
    end
    if (op_s3.kind == OP_DRAIN) begin
      row_new.state.drain_queued = drain_spawn;
    end else if (drain_spawn) begin
      row_new.state.drain_queued = 1'b1;
    end
    if (st_new.state == QPS_ERR && !st_new.flush_wait && live_after == '0 && !stale &&
        op_s3.kind != OP_RSP && op_s3.kind != OP_TIMER) begin
      row_new.state.flush_reported = 1'b1;
    end
  end

  assign track_state_mod_write   = state_mod_valid && row_written;
  assign track_state_mod_row_new = ROW_W'(row_new);

  // Report the decisions to the output stages
  always_comb begin
    result_s3 = '0;
    result_s3.qpn = op_s3.qpn;
    result_s3.gen = st.gen;
    result_s3.pmtu = st.pmtu;

    result_s3.disp_valid = disp_valid;
    result_s3.disp_kind = disp_kind;
    result_s3.disp_gen = op_s3.gen;
    result_s3.disp_tag = op_s3.tag;
    result_s3.disp_read = disp_read;
    result_s3.disp_ordinal = st.read_ordinal;
    result_s3.disp_psn = op_s3.psn;
    result_s3.disp_first = first_s3[read_index];

    result_s3.progress_valid = progress_sent;
    if (op_s3.kind == OP_CFG && done_count != '0) result_s3.progress_valid = 1'b1;
    result_s3.una = st_new.una;
    result_s3.oldest_valid = live_after != '0;
    result_s3.oldest_wqe = (live_after != '0) ? entries_new[oldest_index].wqe_idx : st_new.next_wqe;
    result_s3.oldest_first = first_s3[oldest_index];
    result_s3.done_count = done_count;
    result_s3.done_reads = done_reads;
    result_s3.lsn = st_new.lsn;
    result_s3.rnr_wait = st_new.rnr_wait;
    result_s3.bind_epoch = st_new.bind_epoch;
    result_s3.idle = live_after == '0;

    result_s3.rewind_valid = rewind_now || give_back_take;
    result_s3.rewind_release = unbind_valid;
    result_s3.rewind_give_back = give_back_take;
    result_s3.rewind_reason = cause_reason;
    result_s3.rewind_wqe = entries_new[cause_index].wqe_idx;
    result_s3.rewind_slot = entries_new[cause_index].slot;
    result_s3.rewind_psn = cause_psn;
    result_s3.rewind_first = first_s3[cause_index];

    result_s3.group_valid = group_valid;
    result_s3.group = group;

    result_s3.err_valid = fail_now;
    result_s3.err_cause = fail_cause_now;

    result_s3.drain_valid = drain_spawn;
    result_s3.drain_psn = st_new.una;

    result_s3.timer_write = timer_action != TIMER_KEEP && !timer_defer;
    result_s3.timer_armed = timer_action != TIMER_STOP;
    result_s3.timer_rnr = timer_action == TIMER_ARM_RNR;
    result_s3.timer_seq = st_new.timer_seq;
    result_s3.timer_code = (timer_action == TIMER_ARM_RNR) ? op_s3.syndrome[4:0] : st.timeout;

    result_s3.drained_valid = sqd_drained;
    result_s3.flushed_valid = st_new.state == QPS_ERR && !st_new.flush_wait &&
        live_after == '0 && !stale && !st.flush_reported && op_s3.kind != OP_RSP &&
        op_s3.kind != OP_TIMER;
    result_s3.flushq_valid = enter_err && !op_s3.flush_open && !st.flush_queued;

    result_s3.count_retransmit = rewind_now;
    result_s3.count_timeout = timeout_fire;
    result_s3.count_rnr_nak = count_rnr_nak;
    result_s3.count_seq_nak = count_seq_nak;
    result_s3.count_stale = stale && op_s3.kind != OP_DRAIN;
  end

endmodule
