// Send scheduler internal types
package rcz_sq_pkg;
  import rcz_pkg::*;

  // Pool, fetch and walk sizes
  localparam int FETCH_BATCH = 16;
  localparam int FETCH_ENTRIES = 16;
  localparam int FETCH_TAG_W = $clog2(FETCH_ENTRIES);
  localparam int RING_SLOTS = 16;
  localparam int RING_PTR_W = $clog2(RING_SLOTS);
  localparam int CHAIN_MAX = POOL_SLOTS - FETCH_BATCH;
  localparam int COUNT_W = SLOT_W + 1;
  localparam int BATCH_W = $clog2(FETCH_BATCH + 1);
  localparam int READS_W = 5;
  localparam int WQE_BEATS = SQ_WQE_BYTES / BEAT_BYTES;
  localparam int START_W = $clog2(WQE_PER_START + 1);
  localparam int BYTES_W = 17;
  localparam longint MESSAGE_PACKETS_MAX = 64'd1 << (PSN_W - 2);
  localparam longint MESSAGE_BYTES_MAX = 64'd1 << 31;

  // Give-back marks age in ticks of 256 cycles; a mark 4 ticks old allows the second give-back.
  // The stamp must not wrap between two pops of one QP, which come at most 32 cycles times
  // NUM_QP apart (512 ticks at 4,096 QPs).
  localparam int GIVE_BACK_TICK_W = 10;
  localparam int GIVE_BACK_CYCLE_W = 8;
  localparam int GIVE_BACK_GAP = 16;

  typedef logic [COUNT_W-1:0] slot_count_t;
  // A fetch limit saturated above the largest batch, for short compares
  typedef logic [BATCH_W:0] batch_sat_t;
  typedef logic [BATCH_W-1:0] batch_count_t;
  typedef logic [READS_W-1:0] reads_t;
  typedef logic [FETCH_TAG_W-1:0] fetch_tag_t;
  typedef logic [BYTES_W-1:0] bytes_t;
  typedef logic [GIVE_BACK_TICK_W-1:0] give_back_tick_t;

  typedef enum logic [1:0] {
    SLOT_FREE      = 2'd0,
    SLOT_FETCHING  = 2'd1,
    SLOT_FILLED    = 2'd2,
    SLOT_CANCELLED = 2'd3
  } slot_state_e;

  // Why a QP left the scheduling loop
  typedef enum logic [2:0] {
    PARK_NONE   = 3'd0,
    PARK_FETCH  = 3'd1,
    PARK_SLOT   = 3'd2,
    PARK_RING   = 3'd3,
    PARK_WINDOW = 3'd4,
    PARK_LSN    = 3'd5,
    PARK_READ   = 3'd6
  } park_e;

  // Why the segmenter ended a visit
  typedef enum logic [3:0] {
    END_BUDGET = 4'd0,
    END_FETCH  = 4'd1,
    END_RING   = 4'd2,
    END_WINDOW = 4'd3,
    END_LSN    = 4'd4,
    END_READ   = 4'd5,
    END_SQD    = 4'd6,
    END_ERROR  = 4'd7,
    END_ABORT  = 4'd8
  } visit_end_e;

  // SQ slice row
  typedef struct packed {
    gen_t gen;
    qp_state_e state;
    pmtu_e pmtu;
    logic [4:0] max_rd_atomic;
    logic [ADDR_W-8:0] sq_base;
    logic [3:0] sq_log_size;
    wqe_idx_t pi;
    wqe_idx_t fetch_idx;
    wqe_idx_t head_wqe;
    slot_t head_slot;
    logic head_known;
    slot_t tail_slot;
    wqe_idx_t send_wqe;
    slot_t send_slot;
    logic send_slot_valid;
    slot_t prev_slot;
    psn_t send_offset;
    psn_t next_psn;
    psn_t psn_high;
    wqe_idx_t started_end;
    msn_t ssn;
    reads_t reads_started;
    logic retx_last;
    logic rebind_valid;
    wqe_idx_t rebind_next;
    wqe_idx_t rebind_end;
    psn_t una;
    psn_t una_offset;
    wqe_idx_t oldest_incomplete;
    reads_t reads_completed;
    msn_t lsn;
    logic rnr_wait;
    epoch_t epoch;
    epoch_t bind_epoch;
    logic sched;
    logic rewind_queued;
    logic slot_wait;
    logic give_back_wait;
    logic give_back_marked;
    give_back_tick_t give_back_stamp;
    logic given_back;
    park_e park;
    logic walk_busy;
    logic release_pending;
    logic release_slot_known;
    slot_t release_slot;
    slot_count_t release_count;
    logic err_valid;
    logic err_reported;
    wqe_idx_t err_wqe;
    wc_status_e err_status;
    logic flush_done;
    logic handover_due;
    logic handover_wait;
    logic fetch_err_valid;
    wqe_idx_t fetch_err_wqe;
    logic fetch_err_started_valid;
    wqe_idx_t fetch_err_started_wqe;
  } sq_row_t;

  // WQE fields kept per pool slot, decoded when the control beat lands
  typedef struct packed {
    wqe_opcode_e opcode;
    logic payload_inline;
    wc_status_e status;
    psn_t packets;
    pkt_len_t last_length;
    len_t length;
    addr_t local_addr;
    addr_t remote_addr;
    logic [31:0] rkey;
  } wqe_summary_t;

  // A decoded control segment whose packet count still lacks its round-up
  typedef struct packed {
    wqe_summary_t summary;
    logic round_up;
  } wqe_decode_t;

  // Segmenter state handed back at the end of a visit
  typedef struct packed {
    logic rewind_visit;
    gen_t gen;
    epoch_t epoch;
    wqe_idx_t send_wqe;
    slot_t send_slot;
    logic send_slot_valid;
    slot_t prev_slot;
    psn_t send_offset;
    psn_t next_psn;
    psn_t psn_high;
    wqe_idx_t started_end;
    msn_t ssn;
    reads_t reads_started;
    logic retx_last;
    wqe_idx_t rebind_next;
    visit_end_e reason;
    wc_status_e err_status;
  } visit_wb_t;

  // A row snapshot waiting for the segmenter
  typedef struct packed {
    qpn_t qpn;
    logic rewind_visit;
    logic halt;
    sq_row_t row;
  } visit_load_t;

  typedef enum logic [3:0] {
    OPK_CFG       = 4'd0,
    OPK_DOORBELL  = 4'd1,
    OPK_PROGRESS  = 4'd2,
    OPK_REWIND    = 4'd3,
    OPK_FLUSHED   = 4'd4,
    OPK_WAKE      = 4'd5,
    OPK_WALK_DONE = 4'd6,
    OPK_VISIT     = 4'd7,
    OPK_LOAD      = 4'd8,
    OPK_WRITEBACK = 4'd9,
    OPK_GIVE_BACK = 4'd10,
    OPK_HANDOVER  = 4'd11
  } op_kind_e;

  typedef enum logic {
    WAKE_FETCH = 1'b0,
    WAKE_SLOT  = 1'b1
  } wake_e;

  // WQEs of a landed batch whose read had an error: the first of those started before the
  // issue, and the first of the others
  typedef struct packed {
    logic valid;
    gen_t gen;
    logic started;
    wqe_idx_t started_wqe;
    logic unstarted;
    wqe_idx_t unstarted_wqe;
  } fetch_error_t;

  // Wake payload, the reason in the lowest bit. A fetch wake with an error names the fetch
  // entry it holds.
  typedef struct packed {
    fetch_tag_t tag;
    fetch_error_t error;
    wake_e reason;
  } wake_op_t;

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // Every op kind's payload fits in the data field
  localparam int OP_DATA_W = max_int(
      $bits(visit_wb_t), max_int($bits(progress_t), max_int($bits(rewind_t), $bits(doorbell_t)))
  );

  typedef struct packed {
    op_kind_e kind;
    qpn_t qpn;
    logic [OP_DATA_W-1:0] data;
  } sq_op_t;

  // Slot walk: free count slots along the links from start
  typedef struct packed {
    logic valid;
    logic report;
    qpn_t qpn;
    slot_t start;
    slot_count_t count;
  } walk_job_t;

  typedef struct packed {
    walk_job_t first;
    walk_job_t second;
  } walk_pair_t;

  // Flush hand-over of the WQEs from..to-1
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    epoch_t bind_epoch;
    wqe_idx_t from;
    wqe_idx_t to;
    logic err_valid;
    wqe_idx_t err_wqe;
    wc_status_e err_status;
  } flush_job_t;

  // Give-back request, with the bind epoch of the QP's row when it was queued
  typedef struct packed {
    qpn_t   qpn;
    gen_t   gen;
    epoch_t bind_epoch;
  } give_back_request_t;

  // Fetch of count WQEs into the first count slots of the prefetch ring
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    wqe_idx_t first;
    pmtu_e pmtu;
    batch_count_t count;
    addr_t addr;
    wqe_idx_t started_end;
  } fetch_issue_t;

  // A row with the slot walk its op launches, and whether its chain is then below CHAIN_MAX
  typedef struct packed {
    sq_row_t   row;
    walk_job_t job;
    logic      chain_short;
  } row_walk_t;

  // Chain fields a fetch changes
  typedef struct packed {
    slot_t head_slot;
    logic head_known;
    slot_t tail_slot;
    slot_t send_slot;
    logic send_slot_valid;
    slot_t prev_slot;
    wqe_idx_t fetch_idx;
  } chain_t;

  // ---------------------------------------------------------------------------
  // Index and limit arithmetic
  // ---------------------------------------------------------------------------

  // a strictly before b, modulo the WQE index space
  function automatic logic idx_before(input wqe_idx_t a, input wqe_idx_t b);
    wqe_idx_t distance;
    distance = wqe_idx_t'(a - b);
    return distance[WQE_IDX_W-1];
  endfunction

  // Bind epoch a is b or later; a rewind can reach the scheduler after a later RNR entry
  // Saturate a WQE count above the largest batch
  function automatic batch_sat_t sat_batch(input wqe_idx_t count);
    return (count > wqe_idx_t'(batch_sat_t'('1))) ? '1 : batch_sat_t'(count);
  endfunction

  function automatic logic epoch_current(input epoch_t a, input epoch_t b);
    epoch_t distance;
    distance = epoch_t'(a - b);
    return !distance[EPOCH_W-1];
  endfunction

  // PSNs between the oldest unacknowledged PSN and the next PSN, none while behind it
  function automatic psn_t window_used(input psn_t next_psn, input psn_t una);
    if (psn_lt(next_psn, una)) begin
      return '0;
    end
    return psn_diff(next_psn, una);
  endfunction

  // A Send with this SSN may start: not after LSN, or nothing started is incomplete
  function automatic logic lsn_allows(input msn_t ssn, input msn_t lsn, input wqe_idx_t started_end,
                                      input wqe_idx_t oldest_incomplete);
    msn_t distance;
    distance = msn_t'(ssn - lsn);
    return (distance == '0) || distance[MSN_W-1] || (started_end == oldest_incomplete);
  endfunction

  // No new Read may start. Never at max_rd_atomic 0, where the segmenter fails the Read
  // instead, because the limit would hold it forever.
  function automatic logic reads_full(input reads_t started, input reads_t completed,
                                      input logic [4:0] max_rd_atomic);
    return (max_rd_atomic != '0) && (reads_t'(started - completed) >= reads_t'(max_rd_atomic));
  endfunction

  function automatic logic [3:0] pmtu_shift(input pmtu_e pmtu);
    return 4'(pmtu) + 4'd7;
  endfunction

  // Decode the control segment of a WQE for a QP with this PMTU; reserved fields are not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wqe_decode_t decode_wqe(input sq_wqe_ctrl_t ctrl, input pmtu_e pmtu);
    wqe_decode_t decode;
    wqe_summary_t summary;
    logic [3:0] shift;
    logic [LEN_W:0] whole;
    len_t remainder;
    len_t mask;
    logic known_opcode;
    logic too_long;
    logic round_up;
    logic packets_over;

    shift = pmtu_shift(pmtu);
    mask = (len_t'(1) << shift) - len_t'(1);
    whole = {1'b0, ctrl.length} >> shift;
    remainder = ctrl.length & mask;
    known_opcode = (ctrl.opcode == WQE_OP_WRITE) || (ctrl.opcode == WQE_OP_SEND) ||
        (ctrl.opcode == WQE_OP_READ);

    summary.opcode = wqe_opcode_e'(ctrl.opcode);
    summary.payload_inline = ctrl.flags[WQE_FLAG_INLINE] && (ctrl.opcode != WQE_OP_READ);
    summary.length = ctrl.length;
    summary.local_addr = ctrl.local_addr;
    summary.remote_addr = ctrl.remote_addr;
    summary.rkey = ctrl.rkey;

    // Count whole packets; a zero-length message is one packet. The length check compares the
    // whole packets before the round-up, so no increment sits in front of the compare.
    round_up = (ctrl.length != '0) && (remainder != '0);
    if (ctrl.length == '0) begin
      summary.packets = psn_t'(1);
      summary.last_length = '0;
      packets_over = 1'b0;
    end else begin
      summary.packets = psn_t'(whole);
      summary.last_length = round_up ? pkt_len_t'(remainder) : pkt_len_t'(len_t'(1) << shift);
      packets_over = round_up ? (64'(whole) >= MESSAGE_PACKETS_MAX) :
          (64'(whole) > MESSAGE_PACKETS_MAX);
    end

    too_long = (64'(ctrl.length) > MESSAGE_BYTES_MAX) || packets_over ||
        (summary.payload_inline && ctrl.length > len_t'(INLINE_MAX_BYTES));
    if (!known_opcode) begin
      summary.status = WC_LOC_QP_OP_ERR;
    end else if (too_long) begin
      summary.status = WC_LOC_LEN_ERR;
    end else begin
      summary.status = WC_SUCCESS;
    end
    decode.summary  = summary;
    decode.round_up = round_up;
    return decode;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Round the packet count of a decoded control segment up
  function automatic wqe_summary_t summarize(input wqe_decode_t decode);
    wqe_summary_t summary;
    summary = decode.summary;
    summary.packets = decode.summary.packets + psn_t'(decode.round_up);
    return summary;
  endfunction

  // ---------------------------------------------------------------------------
  // Row rules of the SQ slice
  // ---------------------------------------------------------------------------

  // Each rule reads a few fields of the whole row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic may_send(input sq_row_t r);
    return ((r.state == QPS_RTS) || (r.state == QPS_SQD)) && !r.rnr_wait && !r.release_pending &&
        !r.err_valid;
  endfunction

  // A packet waits at the send position; in SQD only started WQEs go on
  function automatic logic has_work(input sq_row_t r);
    if (r.state == QPS_SQD && r.send_wqe == r.started_end) begin
      return 1'b0;
    end
    return (r.send_wqe != r.pi) || (r.send_offset != '0);
  endfunction

  // Progress passed the fetch index, which only a release leaves behind: the WQEs up to the
  // oldest incomplete one completed and their SQ entries must not be read again
  function automatic logic skip_due(input sq_row_t r);
    return (r.state == QPS_RTS || r.state == QPS_SQD) && !r.release_pending &&
        idx_before(r.fetch_idx, r.oldest_incomplete);
  endfunction

  // The limit a parked QP waits for still holds. The compare of the send WQE with the fetch
  // index comes in, so an op that has just moved the fetch index can give its own.
  function automatic logic park_holds(input sq_row_t r, input slot_state_e send_state,
                                      input int inflight, input logic send_before_fetch);
    case (r.park)
      PARK_RING: return wqe_idx_t'(r.started_end - r.oldest_incomplete) >= wqe_idx_t'(inflight);
      PARK_WINDOW: return window_used(r.next_psn, r.una) >= psn_t'(WINDOW_PKTS);
      PARK_LSN: return !lsn_allows(r.ssn, r.lsn, r.started_end, r.oldest_incomplete);
      PARK_READ: return reads_full(r.reads_started, r.reads_completed, r.max_rd_atomic);
      PARK_FETCH: return r.send_slot_valid && send_before_fetch && (send_state != SLOT_FILLED);
      // A QP waiting to fetch ahead also goes on once its next WQE has landed
      PARK_SLOT: return !(r.send_slot_valid && send_before_fetch && (send_state == SLOT_FILLED));
      default: return 1'b0;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // A parked QP goes back on the active list
  function automatic logic wakes_at(input sq_row_t r, input slot_state_e send_state,
                                    input int inflight, input logic send_before_fetch);
    return !r.sched && may_send(r) && has_work(r) &&
        !park_holds(r, send_state, inflight, send_before_fetch);
  endfunction

  function automatic logic wakes(input sq_row_t r, input slot_state_e send_state,
                                 input int inflight);
    return wakes_at(r, send_state, inflight, idx_before(r.send_wqe, r.fetch_idx));
  endfunction

  // Give back every slot of the chain; a walk already running for the QP leaves it pending
  function automatic row_walk_t release_chain(input sq_row_t row_in, input qpn_t qpn,
                                              input wqe_idx_t base);
    row_walk_t   result;
    slot_count_t count;
    result.row = row_in;
    result.job = '0;
    result.chain_short = 1'b1;
    count = slot_count_t'(wqe_idx_t'(row_in.fetch_idx - row_in.head_wqe));
    if (count != '0) begin
      if (!row_in.walk_busy) begin
        result.job = '{
            valid: 1'b1,
            report: 1'b1,
            qpn: qpn,
            start: row_in.head_slot,
            count: count
        };
        result.row.walk_busy = 1'b1;
      end else begin
        result.row.release_pending = 1'b1;
        result.row.release_slot_known = row_in.head_known;
        result.row.release_slot = row_in.head_slot;
        result.row.release_count = count;
      end
    end
    result.row.head_wqe = base;
    result.row.fetch_idx = base;
    result.row.head_known = 1'b1;
    result.row.send_slot_valid = 1'b0;
    return result;
  endfunction

  // A park that only tracker progress lifts, so a silent peer can make it last forever
  function automatic logic peer_park(input park_e park);
    return (park == PARK_RING) || (park == PARK_WINDOW) || (park == PARK_READ) ||
        (park == PARK_LSN);
  endfunction

  // Give back the fetched WQEs that have not started, if they are more than one batch, from
  // the send position or from the WQE after the newest started one, and roll the fetch index
  // back to the first of them. The walk reports nothing, because the head of the chain stays.
  function automatic row_walk_t give_back_unstarted(input sq_row_t r, input qpn_t qpn,
                                                    input slot_t send_link);
    row_walk_t result;
    wqe_idx_t  unstarted;
    logic      at_new;
    result.row = r;
    result.job = '0;
    result.chain_short = 1'b1;
    unstarted = wqe_idx_t'(r.fetch_idx - r.started_end);
    at_new = r.send_wqe == r.started_end;
    if (!unstarted[WQE_IDX_W-1] && unstarted > wqe_idx_t'(FETCH_BATCH) && r.send_slot_valid &&
        (at_new || wqe_idx_t'(r.send_wqe + 1'b1) == r.started_end)) begin
      result.job = '{
          valid: 1'b1,
          report: 1'b0,
          qpn: qpn,
          start: at_new ? r.send_slot : send_link,
          count: slot_count_t'(unstarted)
      };
      result.row.tail_slot = at_new ? r.prev_slot : r.send_slot;
      result.row.fetch_idx = r.started_end;
      result.row.send_slot_valid = !at_new;
      if (at_new && r.send_wqe == r.head_wqe) begin
        result.row.head_known = 1'b1;
      end
    end
    return result;
  endfunction

  // Give back the whole chain of a parked QP and keep its send position. A WQE the window
  // stopped it inside is fetched again and rebound at its next packet.
  function automatic row_walk_t give_back_all(input sq_row_t r, input qpn_t qpn);
    row_walk_t result;
    result = release_chain(r, qpn, r.send_wqe);
    result.row.given_back = 1'b1;
    if (idx_before(r.send_wqe, r.started_end)) begin
      result.row.rebind_valid = 1'b1;
      result.row.rebind_next  = r.send_wqe;
      result.row.rebind_end   = r.started_end;
    end
    return result;
  endfunction

  // The chain holds a WQE that has started, so the tracker must unbind it before its slot goes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic chain_started(input sq_row_t r);
    return (r.head_wqe != r.fetch_idx) && idx_before(r.head_wqe, r.started_end);
  endfunction

  // Out of the round with nothing to send, so only progress frees its started WQEs
  function automatic logic idle_holds(input sq_row_t r);
    return !r.sched && !r.rewind_queued && may_send(r) && !has_work(r) && chain_started(r);
  endfunction

  // Parked for its peer or idle, and so due to give back while others wait
  function automatic logic peer_wait(input sq_row_t r);
    return !r.sched && !r.rewind_queued && may_send(r) && (peer_park(r.park) || !has_work(r));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A give-back mark is old enough for the second give-back
  function automatic logic give_back_aged(input give_back_tick_t stamp, input give_back_tick_t now);
    return give_back_tick_t'(now - stamp) >= give_back_tick_t'(4);
  endfunction

  // Give back the completed chain and resume at the oldest unacknowledged PSN
  function automatic row_walk_t skip_completed(input sq_row_t r, input qpn_t qpn);
    row_walk_t result;
    result = release_chain(r, qpn, r.oldest_incomplete);
    result.row.send_wqe = r.oldest_incomplete;
    result.row.send_offset = r.una_offset;
    result.row.next_psn = r.una;
    return result;
  endfunction

  // A chain of this many slots is below CHAIN_MAX
  function automatic logic chain_below_max(input slot_count_t length);
    return length < slot_count_t'(CHAIN_MAX);
  endfunction

  // Index a comes before index b on the way from base, as (a - base) < (b - base) modulo the
  // index width, worked out from three compares side by side rather than from the distances
  function automatic logic nearer(input wqe_idx_t a, input wqe_idx_t b, input wqe_idx_t base);
    logic a_wraps;
    logic b_wraps;
    a_wraps = a < base;
    b_wraps = b < base;
    return (a_wraps == b_wraps) ? (a < b) : b_wraps;
  endfunction

  // Free the completed WQEs behind the send position, oldest first
  function automatic row_walk_t free_completed(input sq_row_t r, input qpn_t qpn);
    row_walk_t   result;
    slot_count_t chain;
    slot_count_t to_oldest;
    slot_count_t to_send;
    logic        oldest_behind;
    logic        send_behind;
    logic        send_first;
    logic        chain_first;
    slot_count_t target;
    wqe_idx_t    target_end;
    logic        target_some;
    logic        target_known;
    logic        target_short;
    result.row = r;
    result.job = '0;
    chain = slot_count_t'(wqe_idx_t'(r.fetch_idx - r.head_wqe));
    oldest_behind = idx_before(r.oldest_incomplete, r.head_wqe);
    send_behind = idx_before(r.send_wqe, r.head_wqe);
    to_oldest = oldest_behind ? '0 : slot_count_t'(wqe_idx_t'(r.oldest_incomplete - r.head_wqe));
    to_send = send_behind ? '0 : slot_count_t'(wqe_idx_t'(r.send_wqe - r.head_wqe));

    // Take the nearest of the three limits. The limits are compared in pairs from the indices
    // themselves, and the chain each choice leaves is compared beside them, so no compare waits
    // for a distance or a choice.
    send_first = !oldest_behind && (send_behind ? (r.oldest_incomplete != r.head_wqe) :
                                    nearer(r.send_wqe, r.oldest_incomplete, r.head_wqe));
    if (send_first) begin
      chain_first = !send_behind && nearer(r.fetch_idx, r.send_wqe, r.head_wqe);
    end else begin
      chain_first = !oldest_behind && nearer(r.fetch_idx, r.oldest_incomplete, r.head_wqe);
    end
    if (chain_first) begin
      target = chain;
      target_end = r.fetch_idx;
      target_some = r.fetch_idx != r.head_wqe;
      target_known = 1'b1;
      target_short = 1'b1;
    end else if (send_first) begin
      target = to_send;
      target_end = r.send_wqe;
      target_some = !send_behind && (r.send_wqe != r.head_wqe);
      target_known = send_behind ? (r.fetch_idx == r.head_wqe) : (r.send_wqe == r.fetch_idx);
      target_short = chain_below_max(slot_count_t'(wqe_idx_t'(r.fetch_idx - r.send_wqe)));
    end else begin
      target = to_oldest;
      target_end = oldest_behind ? r.head_wqe : r.oldest_incomplete;
      target_some = !oldest_behind && (r.oldest_incomplete != r.head_wqe);
      target_known = oldest_behind ? (r.fetch_idx == r.head_wqe) :
          (r.oldest_incomplete == r.fetch_idx);
      target_short = oldest_behind ? chain_below_max(chain) :
          chain_below_max(slot_count_t'(wqe_idx_t'(r.fetch_idx - r.oldest_incomplete)));
    end

    result.chain_short = chain_below_max(chain);
    if (!r.walk_busy && !r.release_pending && target_some) begin
      result.job = '{valid: 1'b1, report: 1'b1, qpn: qpn, start: r.head_slot, count: target};
      result.row.walk_busy = 1'b1;
      // Take the new head from the limit that set the target, to keep the add off the loop
      result.row.head_wqe = target_end;
      result.row.head_known = target_known;
      result.chain_short = target_short;
    end
    return result;
  endfunction

  function automatic err_cause_e error_cause(input wc_status_e status);
    return (status == WC_HOST_ERR) ? ERR_CAUSE_HOST_READ : ERR_CAUSE_LOC_QP_OP;
  endfunction

  function automatic park_e park_of(input visit_end_e reason);
    case (reason)
      END_FETCH: return PARK_FETCH;
      END_RING: return PARK_RING;
      END_WINDOW: return PARK_WINDOW;
      END_LSN: return PARK_LSN;
      END_READ: return PARK_READ;
      default: return PARK_NONE;
    endcase
  endfunction

endpackage
