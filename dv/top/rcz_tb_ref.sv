// Transaction-level reference model of two connected engines

// The file is named for the model class, not for its package
/* verilator lint_off DECLFILENAME */
package rcz_tb_ref_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;

  // Members are set and read through handles that the lint cannot follow
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  typedef enum int {
    RX_MAC_BAD,
    RX_BUF_DROP,
    RX_CSUM_DROP,
    RX_ICRC_DROP,
    RX_EXCEPTION,
    RX_TO_QP,
    RX_OUTCOMES
  } rx_outcome_e;

  typedef class rcz_ref_qp;
  typedef class rcz_ref_engine;

  // Memory region as the last MR write left it
  class rcz_ref_mr;
    int index;
    bit [7:0] key;
    bit [15:0] pd;
    bit [1:0] access;
    longint unsigned va;
    longint unsigned length;
    longint unsigned host;
    bit valid;
  endclass

  // Receive WQE
  class rcz_ref_rwqe;
    rcz_ref_qp qp;
    int unsigned count;
    longint unsigned address;
    int unsigned length;
    int unsigned posted_cycle;
    bit completed;
    bit [7:0] status;
    int unsigned byte_len;
    int unsigned cqe_cycle;
    bit matched;
    bit [7:0] predicted_status;
    int unsigned predicted_length;
    bit optional;
  endclass

  // Send WQE with its predicted packets and outcome
  class rcz_ref_wqe;
    rcz_ref_qp qp;
    int unsigned count;
    int unsigned ssn;
    bit [7:0] opcode;
    bit [7:0] flags;
    int unsigned length;
    longint unsigned local_address;
    longint unsigned remote_address;
    bit [31:0] rkey;
    byte_q_t data;
    bit [23:0] first_psn;
    int unsigned packets;
    int unsigned posted_cycle;
    bit [7:0] predicted_status;
    longint unsigned target_host;
    rcz_ref_rwqe receive;
    bit completed;
    bit [7:0] status;
    int unsigned byte_len;
    int unsigned cqe_cycle;
    int unsigned requests_seen;
    int unsigned first_request_cycle;
    int unsigned responses_seen;
    int unsigned rx_response_next;
    bit reopened;
    bit response_job_open;
    bit response_last_sent;
    bit response_missing[int];
    int unsigned response_wire_cycle[int];
    bit must_succeed;

    function bit [7:0] completion_opcode();
      case (opcode)
        WQE_OP_WRITE: return CQE_OP_WRITE;
        WQE_OP_SEND: return CQE_OP_SEND;
        WQE_OP_READ: return CQE_OP_READ;
        default: return 8'd0;
      endcase
    endfunction

    function string text();
      return $sformatf(
          "%s qpn %0d wqe %0d (ssn %0d, %s %0d bytes, psn 0x%06x+%0d)",
          qp.engine.name,
          qp.qpn,
          count,
          ssn,
          opcode == WQE_OP_WRITE ? "Write" : opcode == WQE_OP_SEND ? "Send" :
              opcode == WQE_OP_READ ? "Read" : $sformatf(
              "op%0d", opcode
          ),
          length,
          first_psn,
          packets
      );
    endfunction
  endclass

  // One incarnation of a QP, from its Create or its last reset
  class rcz_ref_qp;
    rcz_ref_engine engine;
    int qpn;
    int incarnation;
    qp_state_e state;
    int unsigned quiet_since;
    bit quiet;

    // Queues
    int unsigned sq_log;
    int unsigned rq_log;
    longint unsigned sq_base;
    longint unsigned rq_base;
    longint unsigned scq_base;
    longint unsigned rcq_base;
    bit [15:0] pd;

    // Attributes
    bit [1:0] access;
    bit [47:0] dmac;
    bit [31:0] dip;
    bit [15:0] sport;
    bit [2:0] pmtu_value;
    int unsigned pmtu;
    int dest_qpn;
    bit [23:0] rq_psn;
    bit [23:0] sq_psn;
    bit [4:0] timeout;
    int unsigned retry_cnt;
    int unsigned rnr_retry;
    bit [4:0] min_rnr_timer;
    int unsigned max_rd_atomic;
    int unsigned max_dest_rd_atomic;

    rcz_ref_qp peer;

    // Work
    rcz_ref_wqe wqes[$];
    rcz_ref_wqe sends[$];
    rcz_ref_rwqe receives[$];
    int unsigned sends_matched;
    int unsigned send_cqes;
    int unsigned receive_cqes;
    bit [23:0] next_psn;
    int unsigned next_ssn;
    int psn_owner[int];

    // Outcome policy, set by the tests
    bit flush_allowed;
    bit [7:0] allowed_errors[$];
    bit flushing;
    bit receive_flushing;
    bit errored;
    bit error_event;

    // Wire view
    bit wire_started;
    bit [23:0] wire_next;
    bit acked_valid;
    bit [23:0] acked_psn;
    int unsigned wire_requests;
    int unsigned wire_rewinds;
    int unsigned wire_read_requests;
    int unsigned wire_read_responses;
    bit error_nak_sent;
    bit [23:0] error_nak_psn;

    // Rewinds the model predicts: each cause allows one return to a PSN from lo to hi
    bit [23:0] rewind_lo[$];
    bit [23:0] rewind_hi[$];
    string rewind_cause[$];
    // The cause came while hi was unacknowledged, so later progress may move the landing point
    bit rewind_open[$];
    rcz_ref_wqe open_reads[$];
    bit rewound_valid;
    bit [23:0] rewound_psn;
    bit timer_idle = 1'b1;
    int unsigned progress_cycle[$];
    bit [23:0] progress_psn[$];
    int unsigned rewinds_by_cause[string];
    int unsigned timeout_rewind_cycles[$];

    function new(rcz_ref_engine owner, int number, int generation);
      engine = owner;
      qpn = number;
      incarnation = generation;
      state = QPS_RST;
      next_ssn = 1;
    endfunction

    function string text();
      return $sformatf("%s qpn %0d (incarnation %0d)", engine.name, qpn, incarnation);
    endfunction

    function int unsigned sq_entries();
      return 32'd1 << sq_log;
    endfunction

    function int unsigned rq_entries();
      return 32'd1 << rq_log;
    endfunction

    function bit error_allowed(bit [7:0] status);
      foreach (allowed_errors[i]) if (allowed_errors[i] == status) return 1'b1;
      return 1'b0;
    endfunction

    // WQE holding a PSN, or null
    function rcz_ref_wqe wqe_of_psn(bit [23:0] psn);
      if (!psn_owner.exists(int'(psn))) return null;
      return wqes[psn_owner[int'(psn)]];
    endfunction
  endclass

  typedef struct {
    longint unsigned address;
    longint unsigned length;
  } range_t;

  // One engine: its registers as software set them, its QPs, MRs and predicted memory
  class rcz_ref_engine;
    int side;
    string name;
    bit [47:0] mac;
    bit [31:0] ip;
    bit [15:0] pkey = 16'hffff;
    bit [7:0] ttl = 8'd64;
    bit [7:0] tos = 8'd0;

    rcz_ref_mr mrs[int];
    rcz_ref_qp qps[int];
    rcz_ref_qp retired[$];
    rcz_ref_qp by_dest[int];
    rcz_tb_host_memory shadow;
    bit [63:0] unknown[bit [57:0]];
    range_t targets[$];

    // Events and wire counts
    int expected_events[string];
    int optional_events[string];
    int observed_events[string];
    int unsigned wire_frames;
    int unsigned wire_aborts;
    int unsigned wire_acks;
    int unsigned wire_seq_naks;
    int unsigned wire_rnr_naks;
    int unsigned wire_error_naks;
    int unsigned wire_requests;
    int unsigned wire_responses;
    int unsigned wire_payload_bytes;
    int unsigned sq_db_refused;
    string error_naks[$];
    read_error_t read_errors[$];

    // Receive side as the classification rules predict it
    int unsigned rx_outcomes[RX_OUTCOMES];
    rcz_tb_frame exc_expected[$];
    exc_reason_e exc_reasons[$];
    int unsigned exc_matched;
    int unsigned exc_missing;

    function new(int index, string engine_name);
      side   = index;
      name   = engine_name;
      shadow = new();
    endfunction

    // Bytes whose final value the model cannot know
    function void mark_unknown(longint unsigned address, longint unsigned length);
      bit [57:0] line;
      for (longint unsigned offset = 0; offset < length; offset++) begin
        line = 58'((address + offset) >> 6);
        if (!unknown.exists(line)) unknown[line] = '0;
        unknown[line][6'(address+offset)] = 1'b1;
      end
    endfunction

    function void add_target(longint unsigned address, longint unsigned length);
      range_t target;
      if (length == 0) return;
      target.address = address;
      target.length  = length;
      targets.push_back(target);
    endfunction
  endclass

  // The model

  class rcz_tb_ref;
    rcz_ref_engine engines[2];
    int unsigned num_qp = 1024;
    bit check_overlap = 1'b1;
    bit check_wire = 1'b1;
    int unsigned errors;
    int unsigned frames_checked;
    int unsigned bytes_compared;
    int unsigned cqes_checked;
    int unsigned max_reports = 30;
    bit verbose;

    // Ranges of host memory that posted work touches, for the overlap check
    range_t touched[2][$];
    rcz_ref_qp touched_owner[2][$];

    function new();
      engines[0] = new(0, "A");
      engines[1] = new(1, "B");
      verbose = verbose_default();
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= max_reports) tb_fail({"model: ", message});
    endfunction

    function void note(string message);
      if (verbose) tb_note({"model: ", message});
    endfunction

    // Configuration from software

    function void set_local(int side, bit [47:0] mac, bit [31:0] ip);
      engines[side].mac = mac;
      engines[side].ip  = ip;
    endfunction

    function void set_ip_fields(int side, bit [7:0] ttl, bit [7:0] tos);
      engines[side].ttl = ttl;
      engines[side].tos = tos;
    endfunction

    function void set_pkey(int side, bit [15:0] pkey);
      engines[side].pkey = pkey;
    endfunction

    function void mr_write(int side, int index, bit [7:0] key, bit [15:0] pd, bit [1:0] access,
                           longint unsigned va, longint unsigned length, longint unsigned host);
      rcz_ref_mr mr = new();
      mr.index = index;
      mr.key = key;
      mr.pd = pd;
      mr.access = access;
      mr.va = va;
      mr.length = length;
      mr.host = host;
      mr.valid = 1'b1;
      engines[side].mrs[index] = mr;
    endfunction

    function void mr_invalidate(int side, int index);
      if (engines[side].mrs.exists(index)) engines[side].mrs[index].valid = 1'b0;
    endfunction

    function void memory_write(int side, longint unsigned address, byte_q_t data);
      engines[side].shadow.write_bytes(address, data);
    endfunction

    function void memory_write_line(int side, bit [57:0] line, bit [511:0] data);
      engines[side].shadow.write_line(line, data, '1);
    endfunction

    function rcz_ref_qp qp(int side, int qpn);
      if (!engines[side].qps.exists(qpn)) return null;
      return engines[side].qps[qpn];
    endfunction

    function void qp_create(int side, int qpn, int unsigned sq_log, int unsigned rq_log,
                            longint unsigned sq_base, longint unsigned rq_base,
                            longint unsigned scq_base, longint unsigned rcq_base, bit [15:0] pd);
      rcz_ref_qp entry = new(engines[side], qpn, 0);
      if (engines[side].qps.exists(qpn))
        fail($sformatf("%s: Create returned qpn %0d, which is allocated", engines[side].name, qpn));
      entry.sq_log = sq_log;
      entry.rq_log = rq_log;
      entry.sq_base = sq_base;
      entry.rq_base = rq_base;
      entry.scq_base = scq_base;
      entry.rcq_base = rcq_base;
      entry.pd = pd;
      engines[side].qps[qpn] = entry;
    endfunction

    function void qp_destroy(int side, int qpn);
      if (!engines[side].qps.exists(qpn)) return;
      engines[side].retired.push_back(engines[side].qps[qpn]);
      engines[side].qps.delete(qpn);
    endfunction

    // Attributes that a Modify took
    function void qp_attributes(
        int side, int qpn, bit [12:0] mask, bit [1:0] access, bit [47:0] dmac, bit [31:0] dip,
        bit [15:0] sport, bit [2:0] pmtu, int dest_qpn, bit [23:0] rq_psn, bit [23:0] sq_psn,
        bit [4:0] timeout, int unsigned retry_cnt, int unsigned rnr_retry, bit [4:0] min_rnr_timer,
        int unsigned max_rd_atomic, int unsigned max_dest_rd_atomic);
      rcz_ref_qp entry = qp(side, qpn);
      if (entry == null) return;
      if ((mask & MASK_ACCESS) != 0) entry.access = access;
      if ((mask & MASK_PATH) != 0) begin
        entry.dmac  = dmac;
        entry.dip   = dip;
        entry.sport = sport;
      end
      if ((mask & MASK_PMTU) != 0) begin
        entry.pmtu_value = pmtu;
        entry.pmtu = pmtu_bytes(pmtu);
      end
      if ((mask & MASK_DEST_QPN) != 0) entry.dest_qpn = dest_qpn;
      if ((mask & MASK_RQ_PSN) != 0) entry.rq_psn = rq_psn;
      if ((mask & MASK_SQ_PSN) != 0) entry.sq_psn = sq_psn;
      if ((mask & MASK_TIMEOUT) != 0) entry.timeout = timeout;
      if ((mask & MASK_RETRY_CNT) != 0) entry.retry_cnt = retry_cnt;
      if ((mask & MASK_RNR_RETRY) != 0) entry.rnr_retry = rnr_retry;
      if ((mask & MASK_MIN_RNR_TIMER) != 0) entry.min_rnr_timer = min_rnr_timer;
      if ((mask & MASK_MAX_RD_ATOMIC) != 0) entry.max_rd_atomic = max_rd_atomic;
      if ((mask & MASK_MAX_DEST_RD_ATOMIC) != 0) entry.max_dest_rd_atomic = max_dest_rd_atomic;
    endfunction

    // A Modify completed with OK
    function void qp_state(int side, int qpn, qp_state_e target, int unsigned done_cycle);
      rcz_ref_qp entry = qp(side, qpn);
      rcz_ref_qp fresh;
      if (entry == null) return;

      // Into RST: the QP restarts as a new incarnation with the same queues
      if (target == QPS_RST) begin
        expect_event(side, EV_CMD_DONE, qpn);
        fresh = new(engines[side], qpn, entry.incarnation + 1);
        fresh.sq_log = entry.sq_log;
        fresh.rq_log = entry.rq_log;
        fresh.sq_base = entry.sq_base;
        fresh.rq_base = entry.rq_base;
        fresh.scq_base = entry.scq_base;
        fresh.rcq_base = entry.rcq_base;
        fresh.pd = entry.pd;
        fresh.access = entry.access;
        fresh.dmac = entry.dmac;
        fresh.dip = entry.dip;
        fresh.sport = entry.sport;
        fresh.pmtu_value = entry.pmtu_value;
        fresh.pmtu = entry.pmtu;
        fresh.dest_qpn = entry.dest_qpn;
        fresh.rq_psn = entry.rq_psn;
        fresh.sq_psn = entry.sq_psn;
        fresh.timeout = entry.timeout;
        fresh.retry_cnt = entry.retry_cnt;
        fresh.rnr_retry = entry.rnr_retry;
        fresh.min_rnr_timer = entry.min_rnr_timer;
        fresh.max_rd_atomic = entry.max_rd_atomic;
        fresh.max_dest_rd_atomic = entry.max_dest_rd_atomic;
        entry.state = QPS_RST;
        entry.quiet = 1'b1;
        entry.quiet_since = done_cycle;
        retire_incomplete(entry);
        engines[side].retired.push_back(entry);
        engines[side].qps[qpn] = fresh;
        return;
      end

      if (target == QPS_ERR) begin
        expect_event(side, EV_CMD_DONE, qpn);
        entry.flush_allowed = 1'b1;
        entry.quiet = 1'b1;
        entry.quiet_since = done_cycle;
      end

      // Into RTR the QP answers on its path; into RTS its PSNs start
      if (target == QPS_RTR && entry.state == QPS_INIT) begin
        entry.quiet = 1'b0;
        engines[side].by_dest[entry.dest_qpn] = entry;
      end
      if (target == QPS_RTS && entry.state == QPS_RTR) begin
        entry.next_psn = entry.sq_psn;
        entry.next_ssn = 1;
      end
      entry.state = target;
    endfunction

    // Pair the two ends of a connection
    function void connect(int side, int qpn, int peer_qpn);
      rcz_ref_qp local_qp = qp(side, qpn);
      rcz_ref_qp remote_qp = qp(1 - side, peer_qpn);
      if (local_qp == null || remote_qp == null) begin
        fail($sformatf("connect: qpn %0d or peer %0d unknown", qpn, peer_qpn));
        return;
      end
      local_qp.peer  = remote_qp;
      remote_qp.peer = local_qp;
    endfunction

    // Test policy: the QP may be flushed, or may end with these errors
    function void allow_flush(int side, int qpn);
      rcz_ref_qp entry = qp(side, qpn);
      if (entry != null) entry.flush_allowed = 1'b1;
    endfunction

    function void allow_error(int side, int qpn, bit [7:0] status);
      rcz_ref_qp entry = qp(side, qpn);
      if (entry != null) entry.allowed_errors.push_back(status);
    endfunction

    // The datapath moved a QP to ERR; an error found in ERR or RST raises no further event
    function void qp_error(int side, int qpn, event_e kind);
      rcz_ref_qp entry = qp(side, qpn);
      if (entry == null || entry.state inside {QPS_ERR, QPS_RST}) return;
      entry.state = QPS_ERR;
      entry.error_event = 1'b1;
      expect_event(side, kind, qpn);
      note($sformatf("%s to ERR with %s", entry.text(), kind.name()));
    endfunction

    // A WQE at or after this one ends in an error, so earlier ones may flush
    function bit error_ahead(rcz_ref_qp entry, int unsigned index);
      if (entry.allowed_errors.size() > 0 || entry.state == QPS_ERR || peer_fails(entry))
        return 1'b1;
      for (int unsigned i = index; i < entry.wqes.size(); i++)
      if (entry.wqes[i].predicted_status != WC_SUCCESS) return 1'b1;
      return 1'b0;
    endfunction

    // The peer's requests will draw an error NAK, which moves this QP to ERR
    function bit peer_fails(rcz_ref_qp entry);
      if (entry.peer == null) return 1'b0;
      foreach (entry.peer.wqes[i])
      if (entry.peer.wqes[i].predicted_status inside {WC_REM_INV_REQ_ERR, WC_REM_ACCESS_ERR})
        return 1'b1;
      return 1'b0;
    endfunction

    // Expected status of a Modify by the command table; the first failing check decides
    function cmd_status_e modify_status(int side, int qpn, bit [12:0] mask, bit [2:0] target,
                                        bit [2:0] pmtu, bit [4:0] max_rd_atomic,
                                        bit [4:0] max_dest_rd_atomic, int unsigned pmtu_max);
      rcz_ref_qp entry = qp(side, qpn);
      qp_state_e from;
      qp_state_e to;
      bit [12:0] required;
      bit [12:0] optional;
      bit legal;
      if (qpn < 2 || qpn >= int'(num_qp) || entry == null) return CMD_BAD_QPN;
      from = entry.state;
      to   = mask[0] ? qp_state_e'(target) : from;
      if (target == 3'd7 && mask[0]) return CMD_BAD_STATE;
      required = '0;
      optional = '0;
      legal = 1'b1;
      if (to == QPS_RST || to == QPS_ERR) begin
        legal = mask[0] || from == to;
      end else begin
        case ({
          from, to
        })
          {QPS_RST, QPS_INIT} : required = MASK_ACCESS;
          {QPS_INIT, QPS_INIT} : optional = MASK_ACCESS;
          {
            QPS_INIT, QPS_RTR
          } : begin
            required = MASK_PATH | MASK_PMTU | MASK_DEST_QPN | MASK_RQ_PSN |
                MASK_MAX_DEST_RD_ATOMIC | MASK_MIN_RNR_TIMER;
            optional = MASK_ACCESS;
          end
          {
            QPS_RTR, QPS_RTS
          } : begin
            required = MASK_SQ_PSN | MASK_TIMEOUT | MASK_RETRY_CNT | MASK_RNR_RETRY |
                MASK_MAX_RD_ATOMIC;
            optional = MASK_ACCESS | MASK_MIN_RNR_TIMER;
          end
          {QPS_RTS, QPS_RTS} : optional = MASK_ACCESS | MASK_MIN_RNR_TIMER;
          {QPS_RTS, QPS_SQD} : ;
          {QPS_SQD, QPS_RTS} : optional = MASK_ACCESS | MASK_MIN_RNR_TIMER;
          {
            QPS_SQD, QPS_SQD
          } :
          optional = MASK_ACCESS | MASK_PATH | MASK_TIMEOUT | MASK_RETRY_CNT | MASK_RNR_RETRY |
              MASK_MAX_RD_ATOMIC | MASK_MAX_DEST_RD_ATOMIC | MASK_MIN_RNR_TIMER;
          default: legal = 1'b0;
        endcase
        if (to == QPS_SQE || (from == to && !(from inside {QPS_INIT, QPS_RTS, QPS_SQD})))
          legal = 1'b0;
      end
      if (!legal) return CMD_BAD_STATE;
      if ((mask & required) != required || (mask & ~(required | optional | MASK_STATE)) != 0)
        return CMD_BAD_ATTR;
      if ((mask & MASK_PMTU) != 0 && (pmtu < 3'd1 || pmtu > 3'd5 || pmtu > pmtu_code(pmtu_max)))
        return CMD_BAD_ATTR;
      if ((mask & MASK_MAX_RD_ATOMIC) != 0 && max_rd_atomic > 5'd16) return CMD_BAD_ATTR;
      if ((mask & MASK_MAX_DEST_RD_ATOMIC) != 0 && max_dest_rd_atomic > 5'd16) return CMD_BAD_ATTR;
      return CMD_OK;
    endfunction

    // Events

    function string event_key(event_e kind, int qpn);
      return $sformatf("%s qpn %0d", kind.name(), qpn);
    endfunction

    function void expect_event(int side, event_e kind, int qpn);
      string key = event_key(kind, qpn);
      if (!engines[side].expected_events.exists(key)) engines[side].expected_events[key] = 0;
      engines[side].expected_events[key]++;
    endfunction

    // An event that timing may or may not raise
    function void allow_event(int side, event_e kind, int qpn);
      string key = event_key(kind, qpn);
      if (!engines[side].optional_events.exists(key)) engines[side].optional_events[key] = 0;
      engines[side].optional_events[key]++;
    endfunction

    function void observe_event(int side, event_e kind, int qpn);
      string key = event_key(kind, qpn);
      if (!engines[side].observed_events.exists(key)) engines[side].observed_events[key] = 0;
      engines[side].observed_events[key]++;
      note($sformatf("%s: event %s", engines[side].name, key));
    endfunction

    function void sq_doorbell_refused(int side, int qpn);
      engines[side].sq_db_refused++;
      expect_event(side, EV_SQ_DB_REFUSED, qpn);
    endfunction

    // Work posted

    // Resolve a remote address through the peer's MR table; an empty result fails the check
    function bit resolve(rcz_ref_engine target, rcz_ref_qp target_qp, longint unsigned va,
                         int unsigned length, bit [31:0] rkey, bit [1:0] need,
                         output longint unsigned host);
      int index = int'(rkey >> 8);
      rcz_ref_mr mr;
      host = 0;
      if (length == 0) return 1'b1;
      if (rkey[31:18] != 0) return 1'b0;
      if (!target.mrs.exists(index)) return 1'b0;
      mr = target.mrs[index];
      if (!mr.valid || mr.key != rkey[7:0] || mr.pd != target_qp.pd) return 1'b0;
      if ((mr.access & need) != need) return 1'b0;
      if (va < mr.va || va + longint'(length) > mr.va + mr.length) return 1'b0;
      host = mr.host + (va - mr.va);
      return 1'b1;
    endfunction

    // Refuse a test whose buffers overlap across QPs, since that order is free
    function void claim(int side, rcz_ref_qp owner, longint unsigned address,
                        longint unsigned length);
      range_t range;
      if (!check_overlap || length == 0) return;
      for (int i = 0; i < touched[side].size(); i++) begin
        if (touched_owner[side][i] != owner &&
            address < touched[side][i].address + touched[side][i].length &&
            touched[side][i].address < address + length) begin
          fail($sformatf(
               "test error: %s bytes 0x%0h+%0d used by %s and %s",
               engines[side].name,
               address,
               length,
               owner.text(),
               touched_owner[side][i].text()
               ));
          return;
        end
      end
      range.address = address;
      range.length  = length;
      touched[side].push_back(range);
      touched_owner[side].push_back(owner);
    endfunction

    // Send WQEs behind an accepted doorbell, in SQ order
    function rcz_ref_wqe post_send(int side, int qpn, int unsigned count, bit [7:0] opcode,
                                   bit [7:0] flags, int unsigned length,
                                   longint unsigned local_address, longint unsigned remote_address,
                                   bit [31:0] rkey, byte_q_t inline_data, int unsigned cycle);
      rcz_ref_qp entry = qp(side, qpn);
      rcz_ref_engine local_engine = engines[side];
      rcz_ref_engine remote_engine = engines[1-side];
      rcz_ref_wqe wqe = new();
      longint unsigned host;
      bit inline_used;

      if (entry == null) begin
        fail($sformatf("post_send: %s qpn %0d unknown", local_engine.name, qpn));
        return null;
      end
      wqe.qp = entry;
      wqe.count = count;
      wqe.opcode = opcode;
      wqe.flags = flags;
      wqe.length = length;
      wqe.local_address = local_address;
      wqe.remote_address = remote_address;
      wqe.rkey = rkey;
      wqe.posted_cycle = cycle;
      wqe.predicted_status = WC_SUCCESS;
      inline_used = flags[0] && opcode != WQE_OP_READ;

      // Checks made when the WQE starts
      if (!(opcode inside {WQE_OP_WRITE, WQE_OP_SEND, WQE_OP_READ}))
        wqe.predicted_status = WC_LOC_QP_OP_ERR;
      else if (opcode == WQE_OP_READ && entry.max_rd_atomic == 0)
        wqe.predicted_status = WC_LOC_QP_OP_ERR;
      else if (inline_used && length > INLINE_MAX_BYTES) wqe.predicted_status = WC_LOC_LEN_ERR;
      else if (longint'(length) > 64'h8000_0000 || message_packets(
              longint'(length), entry.pmtu
          ) > (1 << 22))
        wqe.predicted_status = WC_LOC_LEN_ERR;

      // PSNs and SSN of a WQE that starts
      wqe.ssn = entry.next_ssn;
      entry.next_ssn++;
      if (wqe.predicted_status == WC_SUCCESS) begin
        wqe.first_psn = entry.next_psn;
        wqe.packets   = message_packets(longint'(length), entry.pmtu);
        for (int unsigned i = 0; i < wqe.packets; i++)
        entry.psn_owner[int'(psn_add(wqe.first_psn, int'(i)))] = entry.wqes.size();
        entry.next_psn = psn_add(entry.next_psn, int'(wqe.packets));
      end
      entry.wqes.push_back(wqe);

      if (wqe.predicted_status != WC_SUCCESS) begin
        note($sformatf("post %s, predicted %s", wqe.text(), status_name(wqe.predicted_status)));
        return wqe;
      end

      // Payload and its effect on the predicted memories
      case (opcode)
        WQE_OP_WRITE, WQE_OP_SEND: begin
          if (inline_used) begin
            for (int unsigned i = 0; i < length; i++) wqe.data.push_back(inline_data[i]);
          end else begin
            wqe.data = local_engine.shadow.read_bytes(local_address, length);
            claim(side, entry, local_address, longint'(length));
          end
        end
        default: ;
      endcase

      if (entry.peer == null) begin
        fail($sformatf("post_send: %s has no peer", entry.text()));
        return wqe;
      end

      if (opcode == WQE_OP_WRITE) begin
        if (!resolve(
                remote_engine, entry.peer, remote_address, length, rkey, ACCESS_REMOTE_WRITE, host
            ) || (length > 0 && !entry.peer.access[0])) begin
          wqe.predicted_status = length > 0 && !entry.peer.access[0] ? WC_REM_INV_REQ_ERR :
              WC_REM_ACCESS_ERR;
        end else if (length > 0) begin
          wqe.target_host = host;
          claim(1 - side, entry, host, longint'(length));
          remote_engine.shadow.write_bytes(host, wqe.data);
          remote_engine.add_target(host, longint'(length));
        end
      end else if (opcode == WQE_OP_READ) begin
        if (!resolve(
                remote_engine, entry.peer, remote_address, length, rkey, ACCESS_REMOTE_READ, host
            ) || (length > 0 && !entry.peer.access[1])) begin
          wqe.predicted_status = length > 0 && !entry.peer.access[1] ? WC_REM_INV_REQ_ERR :
              WC_REM_ACCESS_ERR;
        end else if (length > 0) begin
          wqe.target_host = host;
          claim(1 - side, entry, host, longint'(length));
          claim(side, entry, local_address, longint'(length));
          wqe.data = remote_engine.shadow.read_bytes(host, length);
          local_engine.shadow.write_bytes(local_address, wqe.data);
          local_engine.add_target(local_address, longint'(length));
        end
        entry.open_reads.push_back(wqe);
      end else begin
        entry.sends.push_back(wqe);
        match_receives(entry);
      end
      note($sformatf("post %s", wqe.text()));
      return wqe;
    endfunction

    function void post_receive(int side, int qpn, int unsigned count, longint unsigned address,
                               int unsigned length, int unsigned cycle);
      rcz_ref_qp   entry = qp(side, qpn);
      rcz_ref_rwqe receive = new();
      if (entry == null) begin
        fail($sformatf("post_receive: %s qpn %0d unknown", engines[side].name, qpn));
        return;
      end
      receive.qp = entry;
      receive.count = count;
      receive.address = address;
      receive.length = length;
      receive.posted_cycle = cycle;
      receive.predicted_status = WC_SUCCESS;
      entry.receives.push_back(receive);
      if (entry.peer != null) match_receives(entry.peer);
    endfunction

    // Pair the sender's Sends with the receiver's RQ WQEs in order
    function void match_receives(rcz_ref_qp sender);
      rcz_ref_qp   receiver = sender.peer;
      rcz_ref_wqe  send;
      rcz_ref_rwqe receive;
      if (receiver == null) return;
      while (sender.sends_matched < sender.sends.size() &&
             sender.sends_matched < receiver.receives.size()) begin
        send = sender.sends[sender.sends_matched];
        receive = receiver.receives[sender.sends_matched];
        sender.sends_matched++;
        send.receive = receive;
        receive.matched = 1'b1;
        receive.predicted_length = send.length;
        if (send.length > receive.length) begin
          send.predicted_status = WC_REM_INV_REQ_ERR;
          receive.predicted_status = WC_LOC_LEN_ERR;
        end else if (send.length > 0) begin
          claim(receiver.engine.side, sender, receive.address, longint'(send.length));
          receiver.engine.shadow.write_bytes(receive.address, send.data);
          receiver.engine.add_target(receive.address, longint'(receive.length));
        end
      end
    endfunction

    // Completions seen by software

    function void mark_wqe_unknown(rcz_ref_wqe wqe);
      if (wqe.opcode == WQE_OP_WRITE && wqe.length > 0 && wqe.target_host != 0 &&
          wqe.qp.peer != null)
        wqe.qp.peer.engine.mark_unknown(wqe.target_host, longint'(wqe.length));
      if (wqe.opcode == WQE_OP_READ && wqe.length > 0)
        wqe.qp.engine.mark_unknown(wqe.local_address, longint'(wqe.length));
      if (wqe.opcode == WQE_OP_SEND && wqe.receive != null && wqe.qp.peer != null)
        wqe.qp.peer.engine.mark_unknown(wqe.receive.address, longint'(wqe.receive.length));
    endfunction

    function void mark_receive_unknown(rcz_ref_rwqe receive);
      receive.qp.engine.mark_unknown(receive.address, longint'(receive.length));
    endfunction

    // A reset drops the completions still owed; their effects are unknown
    function void retire_incomplete(rcz_ref_qp entry);
      foreach (entry.wqes[i]) if (!entry.wqes[i].completed) mark_wqe_unknown(entry.wqes[i]);
      foreach (entry.receives[i])
      if (!entry.receives[i].completed) mark_receive_unknown(entry.receives[i]);
    endfunction

    // Match a CQE against the oldest WQE that lacks one
    function void observe_cqe(int side, int qpn, bit receive_queue, cqe_t cqe, int unsigned cycle,
                              rcz_ref_qp entry = null);
      string where;
      if (entry == null) entry = qp(side, qpn);
      cqes_checked++;
      if (entry == null) begin
        fail($sformatf("%s: CQE for unknown qpn %0d: %s", engines[side].name, qpn, cqe_text(cqe)));
        return;
      end
      where = $sformatf("%s %s CQE", entry.text(), receive_queue ? "receive" : "send");
      if (int'(cqe.qpn) != qpn)
        fail($sformatf("%s: qpn field %0d: %s", where, cqe.qpn, cqe_text(cqe)));
      if (cqe.flags[7:1] != 0 || cqe.reserved_7 != 0 || cqe.reserved_12 != 0)
        fail($sformatf("%s: reserved bits set: %s", where, cqe_text(cqe)));
      if (cqe.status != WC_SUCCESS && cqe.byte_len != 0)
        fail($sformatf("%s: error CQE with byte_len %0d", where, cqe.byte_len));
      if (receive_queue) observe_receive_cqe(entry, cqe, cycle, where);
      else observe_send_cqe(entry, cqe, cycle, where);
    endfunction

    function void observe_send_cqe(rcz_ref_qp entry, cqe_t cqe, int unsigned cycle, string where);
      rcz_ref_wqe wqe;
      bit [7:0] expected_opcode;
      if (entry.send_cqes >= entry.wqes.size()) begin
        fail($sformatf(
             "%s for no posted WQE (%0d CQEs, %0d WQEs): %s",
             where,
             entry.send_cqes,
             entry.wqes.size(),
             cqe_text(
                 cqe
             )
             ));
        return;
      end
      wqe = entry.wqes[entry.send_cqes];
      entry.send_cqes++;
      wqe.completed = 1'b1;
      wqe.status = cqe.status;
      wqe.byte_len = cqe.byte_len;
      wqe.cqe_cycle = cycle;
      if (cqe.wqe_index != 16'(wqe.count % entry.sq_entries()))
        fail($sformatf(
             "%s: wqe_index %0d, expected %0d for %s",
             where,
             cqe.wqe_index,
             wqe.count % entry.sq_entries(),
             wqe.text()
             ));
      expected_opcode = cqe.status == WC_SUCCESS ? wqe.completion_opcode() : CQE_OP_SEND;
      if (cqe.opcode != expected_opcode)
        fail($sformatf(
             "%s: opcode %0d, expected %0d for %s", where, cqe.opcode, expected_opcode, wqe.text()
             ));
      if (cqe.status == WC_SUCCESS && cqe.byte_len != wqe.length)
        fail($sformatf(
             "%s: byte_len %0d, expected %0d for %s", where, cqe.byte_len, wqe.length, wqe.text()));

      // Status: a success prefix, at most one error, then flushes
      if (cqe.status == WC_SUCCESS) begin
        if (entry.flushing)
          fail($sformatf("%s: SUCCESS after a flush or error for %s", where, wqe.text()));
        else if (wqe.predicted_status != WC_SUCCESS)
          fail($sformatf(
               "%s: SUCCESS, expected %s for %s",
               where,
               status_name(
                   wqe.predicted_status
               ),
               wqe.text()
               ));
        else if (wqe.opcode != WQE_OP_READ && !acknowledged(
                entry, psn_add(wqe.first_psn, int'(wqe.packets) - 1)
            ))
          fail($sformatf(
               "%s: SUCCESS before a response covering PSN 0x%06x reached the engine for %s",
               where,
               psn_add(
                   wqe.first_psn, int'(wqe.packets) - 1
               ),
               wqe.text()
               ));
      end else begin
        mark_wqe_unknown(wqe);
        if (wqe.must_succeed)
          fail($sformatf(
               "%s: %s for %s, which the error NAK or a response before it covered",
               where,
               status_name(
                   cqe.status
               ),
               wqe.text()
               ));
        if (cqe.status == WC_WR_FLUSH_ERR) begin
          if (!entry.flushing && !entry.flush_allowed && !error_ahead(entry, entry.send_cqes - 1))
            fail($sformatf("%s: unexpected WR_FLUSH_ERR for %s", where, wqe.text()));
          else if (wqe.predicted_status != WC_SUCCESS && !entry.errored && !entry.flush_allowed &&
                   !entry.error_event)
            fail($sformatf(
                 "%s: WR_FLUSH_ERR, expected %s for %s",
                 where,
                 status_name(
                     wqe.predicted_status
                 ),
                 wqe.text()
                 ));
        end else if (entry.errored) begin
          fail($sformatf(
               "%s: %s after the QP's error, expected WR_FLUSH_ERR for %s",
               where,
               status_name(
                   cqe.status
               ),
               wqe.text()
               ));
        end else if (cqe.status != wqe.predicted_status && !entry.error_allowed(cqe.status)) begin
          fail($sformatf(
               "%s: %s, expected %s for %s",
               where,
               status_name(
                   cqe.status
               ),
               status_name(
                   wqe.predicted_status
               ),
               wqe.text()
               ));
        end
        if (cqe.status != WC_WR_FLUSH_ERR && !entry.errored) send_error(entry, cqe.status);
        if (cqe.status != WC_WR_FLUSH_ERR) entry.errored = 1'b1;
        entry.flushing = 1'b1;

        // The peer never finishes a Send that failed or flushed here, except a length error
        if (wqe.receive != null && !wqe.receive.completed && cqe.status != WC_REM_INV_REQ_ERR)
          wqe.receive.optional = 1'b1;
      end
      note($sformatf("%s %s: %s", where, status_name(cqe.status), wqe.text()));
    endfunction

    // An error completion moves the QP to ERR; a remote error NAK did the same to the peer
    function void send_error(rcz_ref_qp entry, bit [7:0] status);
      int side = entry.engine.side;
      rcz_ref_qp peer = entry.peer;
      if (qp(side, entry.qpn) == entry)
        qp_error(side, entry.qpn, status == WC_HOST_ERR ? EV_QP_FATAL : EV_QP_ERR);
      if (peer == null || qp(1 - side, peer.qpn) != peer) return;
      if (status == WC_REM_INV_REQ_ERR) qp_error(1 - side, peer.qpn, EV_QP_REQ_ERR);
      if (status == WC_REM_ACCESS_ERR) qp_error(1 - side, peer.qpn, EV_QP_ACCESS_ERR);
    endfunction

    function void observe_receive_cqe(rcz_ref_qp entry, cqe_t cqe, int unsigned cycle,
                                      string where);
      rcz_ref_rwqe receive;
      if (entry.receive_cqes >= entry.receives.size()) begin
        fail($sformatf("%s for no posted receive WQE: %s", where, cqe_text(cqe)));
        return;
      end
      receive = entry.receives[entry.receive_cqes];
      entry.receive_cqes++;
      receive.completed = 1'b1;
      receive.status = cqe.status;
      receive.byte_len = cqe.byte_len;
      receive.cqe_cycle = cycle;
      if (cqe.wqe_index != 16'(receive.count % entry.rq_entries()))
        fail($sformatf(
             "%s: wqe_index %0d, expected %0d",
             where,
             cqe.wqe_index,
             receive.count % entry.rq_entries()
             ));
      if (cqe.opcode != CQE_OP_RECV)
        fail($sformatf("%s: opcode %0d, expected RECV", where, cqe.opcode));
      if (cqe.status == WC_SUCCESS) begin
        if (entry.receive_flushing) fail($sformatf("%s: SUCCESS after a flush", where));
        else if (!receive.matched)
          fail($sformatf("%s: SUCCESS but no Send was posted for it", where));
        else if (receive.predicted_status != WC_SUCCESS)
          fail($sformatf("%s: SUCCESS, expected %s", where, status_name(receive.predicted_status)));
        else if (cqe.byte_len != receive.predicted_length)
          fail($sformatf(
               "%s: byte_len %0d, expected %0d", where, cqe.byte_len, receive.predicted_length));
      end else begin
        mark_receive_unknown(receive);
        if (cqe.status == WC_WR_FLUSH_ERR) begin
          if (!entry.receive_flushing && !entry.flush_allowed && !entry.errored &&
              entry.state != QPS_ERR && !peer_fails(
                  entry
              ))
            fail($sformatf("%s: unexpected WR_FLUSH_ERR", where));
        end else if (cqe.status != receive.predicted_status && !entry.error_allowed(
                cqe.status
            )) begin
          fail($sformatf(
               "%s: %s, expected %s",
               where,
               status_name(
                   cqe.status
               ),
               status_name(
                   receive.predicted_status
               )
               ));
        end
        entry.receive_flushing = 1'b1;
      end
      note($sformatf("%s %s: count %0d", where, status_name(cqe.status), receive.count));
    endfunction

    // Completions still owed to software
    function int unsigned pending(int side);
      int unsigned count = 0;
      rcz_ref_qp   entry;
      foreach (engines[side].qps[qpn]) begin
        entry = engines[side].qps[qpn];
        count += entry.wqes.size() - entry.send_cqes;
        foreach (entry.receives[i]) begin
          if (!entry.receives[i].completed && ((entry.receives[i].matched &&
                                                !entry.receives[i].optional) ||
                                               entry.state == QPS_ERR))
            count++;
        end
      end
      return count;
    endfunction

    function string pending_text(int side);
      string text = "";
      rcz_ref_qp entry;
      int unsigned shown = 0;
      foreach (engines[side].qps[qpn]) begin
        entry = engines[side].qps[qpn];
        if (entry.wqes.size() > entry.send_cqes && shown < 8) begin
          text = {
            text,
            $sformatf(
                " [%s: %0d of %0d send CQEs, next %s]",
                entry.text(),
                entry.send_cqes,
                entry.wqes.size(),
                entry.wqes[entry.send_cqes].text()
            )
          };
          shown++;
        end
      end
      return text;
    endfunction

    // Wire checks

    function void check_header(rcz_ref_engine engine, rcz_ref_qp entry, rcz_tb_frame frame,
                               string where);
      frame_info_t info = frame.info;
      byte_q_t bytes = frame.bytes;
      int unsigned ip_end = 14 + int'(info.ip_total_length);
      int unsigned expected_length = ip_end < MIN_FRAME_BYTES ? MIN_FRAME_BYTES : ip_end;
      if (info.dst_mac != entry.dmac)
        fail($sformatf("%s: destination MAC %012h, expected %012h", where, info.dst_mac, entry.dmac
             ));
      if (info.src_mac != engine.mac)
        fail($sformatf("%s: source MAC %012h, expected %012h", where, info.src_mac, engine.mac));
      if (info.src_ip != engine.ip || info.dst_ip != entry.dip)
        fail($sformatf(
             "%s: IP %08h -> %08h, expected %08h -> %08h",
             where,
             info.src_ip,
             info.dst_ip,
             engine.ip,
             entry.dip
             ));
      if (!info.ip_checksum_ok) fail($sformatf("%s: bad IPv4 header checksum", where));
      if (bytes[14] != 8'h45 || bytes[15] != engine.tos || bytes[22] != engine.ttl)
        fail($sformatf(
             "%s: IPv4 version/IHL 0x%02x, tos 0x%02x, ttl %0d",
             where,
             bytes[14],
             bytes[15],
             bytes[22]
             ));
      if ({bytes[18], bytes[19]} != 16'h0000 || {bytes[20], bytes[21]} != 16'h4000)
        fail($sformatf(
             "%s: IPv4 identification or flags 0x%02x%02x 0x%02x%02x",
             where,
             bytes[18],
             bytes[19],
             bytes[20],
             bytes[21]
             ));
      if (info.udp_src_port != entry.sport || info.udp_dst_port != 16'd4791)
        fail($sformatf(
             "%s: UDP ports %0d -> %0d, expected %0d -> 4791",
             where,
             info.udp_src_port,
             info.udp_dst_port,
             entry.sport
             ));
      if ({bytes[38], bytes[39]} != 16'(info.ip_total_length - 20) ||
          {bytes[40], bytes[41]} != 16'h0000)
        fail($sformatf("%s: UDP length or checksum", where));
      if (bytes[43][7] != 1'b0 || bytes[43][6] != 1'b1 || bytes[43][3:0] != 4'd0)
        fail($sformatf(
             "%s: BTH flags byte 0x%02x, expected SE 0, MigReq 1, version 0", where, bytes[43]));
      if (info.pad_count != 2'((4 - info.payload_length % 4) % 4))
        fail($sformatf(
             "%s: pad count %0d for %0d payload bytes", where, info.pad_count, info.payload_length
             ));
      if (info.pkey != engine.pkey)
        fail($sformatf("%s: PKey 0x%04x, expected 0x%04x", where, info.pkey, engine.pkey));
      if (bytes[46] != 8'd0 || bytes[50][6:0] != 7'd0)
        fail($sformatf("%s: BTH reserved bits set", where));
      if (info.dqpn != 24'(entry.dest_qpn))
        fail($sformatf("%s: destination QP %0d, expected %0d", where, info.dqpn, entry.dest_qpn));
      if (!info.icrc_ok) fail($sformatf("%s: bad ICRC", where));
      if (info.has_aeth && info.aeth_syndrome[7]) fail($sformatf("%s: AETH bit 7 set", where));
      if (bytes.size() != expected_length)
        fail($sformatf("%s: frame of %0d bytes, expected %0d", where, bytes.size(), expected_length
             ));
      for (int unsigned i = ip_end; i < bytes.size(); i++) begin
        if (bytes[i] != 8'd0) begin
          fail($sformatf("%s: padding byte %0d is 0x%02x", where, i, bytes[i]));
          break;
        end
      end
    endfunction

    function bit payload_matches(rcz_tb_frame frame, byte_q_t data, int unsigned offset,
                                 int unsigned length);
      if (frame.info.payload_length != length) return 1'b0;
      for (int unsigned i = 0; i < length; i++)
      if (frame.bytes[frame.info.payload_offset+i] != data[offset+i]) return 1'b0;
      return 1'b1;
    endfunction

    function bit [7:0] request_opcode(rcz_ref_wqe wqe, int unsigned offset);
      bit is_send = wqe.opcode == WQE_OP_SEND;
      if (wqe.opcode == WQE_OP_READ) return OPC_READ_REQUEST;
      if (wqe.packets == 1) return is_send ? OPC_SEND_ONLY : OPC_WRITE_ONLY;
      if (offset == 0) return is_send ? OPC_SEND_FIRST : OPC_WRITE_FIRST;
      if (offset == wqe.packets - 1) return is_send ? OPC_SEND_LAST : OPC_WRITE_LAST;
      return is_send ? OPC_SEND_MIDDLE : OPC_WRITE_MIDDLE;
    endfunction

    // A request packet must be the packet its PSN stands for
    function void check_request(rcz_ref_engine engine, rcz_ref_qp entry, rcz_tb_frame frame,
                                string where);
      frame_info_t info = frame.info;
      rcz_ref_wqe wqe = entry.wqe_of_psn(info.psn);
      int unsigned offset;
      int unsigned payload_length;
      bit last;
      bit [7:0] expected;

      engine.wire_requests++;
      entry.wire_requests++;
      if (!(entry.state inside {QPS_RTS, QPS_SQD, QPS_ERR}) || (entry.quiet && frame.first_cycle > entry.quiet_since)) begin
        fail($sformatf("%s: request sent while the QP is %s", where, entry.state.name()));
        return;
      end
      if (wqe == null) begin
        fail($sformatf("%s: PSN 0x%06x belongs to no posted WQE", where, info.psn));
        return;
      end
      offset = psn_distance(wqe.first_psn, info.psn);
      expected = request_opcode(wqe, offset);
      where = {where, " for ", wqe.text()};

      // Order on the wire: next PSN, or a rewind to an earlier one
      if (entry.wire_started && info.psn != entry.wire_next) begin
        if (psn_before(info.psn, entry.wire_next)) begin
          entry.wire_rewinds++;
          check_rewind(entry, info.psn, frame.first_cycle, where);
        end else if (acknowledged(entry, psn_add(info.psn, -1))) begin
          entry.wire_rewinds++;
        end else begin
          fail($sformatf("%s: PSN 0x%06x skips ahead of 0x%06x", where, info.psn, entry.wire_next));
        end
      end
      note_wire_start(entry, frame.first_cycle);
      entry.wire_started = 1'b1;
      entry.wire_next = wqe.opcode == WQE_OP_READ ? psn_add(wqe.first_psn, int'(wqe.packets)) :
          psn_add(info.psn, 1);
      if (wqe.requests_seen == 0) wqe.first_request_cycle = frame.first_cycle;
      wqe.requests_seen++;

      if (info.opcode != expected)
        fail($sformatf(
             "%s: opcode %s at offset %0d, expected %s",
             where,
             opcode_name(
                 info.opcode
             ),
             offset,
             opcode_name(
                 expected
             )
             ));
      last = wqe.opcode == WQE_OP_READ || offset == wqe.packets - 1;
      if (info.ack_request != (last || info.psn[3:0] == 4'hf))
        fail($sformatf("%s: AckReq %0d", where, info.ack_request));

      // RETH of Write First or Only, and of every Read Request
      if (wqe.opcode == WQE_OP_READ) begin
        entry.wire_read_requests++;
        reopen_read(entry, wqe, offset);
        if (info.reth_va != wqe.remote_address + longint'(offset) * longint'(entry.pmtu) ||
            info.reth_rkey != wqe.rkey ||
            info.reth_dma_length != 32'(wqe.length - offset * entry.pmtu))
          fail($sformatf(
               "%s: Read RETH va 0x%0h rkey 0x%08h len %0d at offset %0d",
               where,
               info.reth_va,
               info.reth_rkey,
               info.reth_dma_length,
               offset
               ));
        if (info.payload_length != 0) fail($sformatf("%s: Read Request with payload", where));
        return;
      end
      if (opcode_has_reth(
              info.opcode
          ) && (info.reth_va != wqe.remote_address || info.reth_rkey != wqe.rkey ||
                info.reth_dma_length != wqe.length))
        fail($sformatf(
             "%s: Write RETH va 0x%0h rkey 0x%08h len %0d",
             where,
             info.reth_va,
             info.reth_rkey,
             info.reth_dma_length
             ));
      payload_length = wqe.length - offset * entry.pmtu;
      if (payload_length > entry.pmtu) payload_length = entry.pmtu;
      if (wqe.length == 0) payload_length = 0;
      engine.wire_payload_bytes += payload_length;
      if (!payload_matches(frame, wqe.data, offset * entry.pmtu, payload_length))
        fail($sformatf(
             "%s: payload of packet %0d (%0d bytes sent, %0d expected) differs",
             where,
             offset,
             info.payload_length,
             payload_length
             ));
    endfunction

    // A Read response must carry the Read's data at its PSN
    function void check_read_response(rcz_ref_engine engine, rcz_ref_qp entry, rcz_tb_frame frame,
                                      string where);
      frame_info_t info = frame.info;
      rcz_ref_qp requester = entry.peer;
      rcz_ref_wqe wqe;
      int unsigned offset;
      int unsigned payload_length;
      bit opcode_ok;

      engine.wire_responses++;
      if (requester == null) begin
        fail($sformatf("%s: Read response for a QP without a peer", where));
        return;
      end
      wqe = requester.wqe_of_psn(info.psn);
      if (wqe == null || wqe.opcode != WQE_OP_READ) begin
        fail($sformatf(
             "%s: Read response PSN 0x%06x is not a Read of %s", where, info.psn, requester.text()
             ));
        return;
      end
      where  = {where, " for ", wqe.text()};
      offset = psn_distance(wqe.first_psn, info.psn);
      requester.wire_read_responses++;
      wqe.responses_seen++;
      note_read_job(wqe, info, 1'b0, frame.last_cycle);

      // A replay from a rewound request starts with First or Only at its own offset
      if (wqe.packets == 1) opcode_ok = info.opcode == OPC_READ_RESPONSE_ONLY;
      else if (offset == 0) opcode_ok = info.opcode == OPC_READ_RESPONSE_FIRST;
      else if (offset == wqe.packets - 1)
        opcode_ok = info.opcode inside {OPC_READ_RESPONSE_LAST, OPC_READ_RESPONSE_ONLY};
      else opcode_ok = info.opcode inside {OPC_READ_RESPONSE_MIDDLE, OPC_READ_RESPONSE_FIRST};
      if (!opcode_ok)
        fail($sformatf(
             "%s: %s at offset %0d of %0d", where, opcode_name(info.opcode), offset, wqe.packets));
      if (info.ack_request) fail($sformatf("%s: AckReq set on a response", where));
      if (info.has_aeth && info.aeth_syndrome[6:5] != AETH_TYPE_ACK)
        fail($sformatf("%s: Read response syndrome 0x%02x", where, info.aeth_syndrome));
      payload_length = wqe.length - offset * requester.pmtu;
      if (payload_length > requester.pmtu) payload_length = requester.pmtu;
      if (wqe.length == 0) payload_length = 0;
      engine.wire_payload_bytes += payload_length;
      if (!payload_matches(frame, wqe.data, offset * requester.pmtu, payload_length))
        fail($sformatf(
             "%s: payload at offset %0d (%0d bytes, %0d expected) differs",
             where,
             offset,
             info.payload_length,
             payload_length
             ));
    endfunction

    // A read job sends First or Only first and is outstanding until its last response frame
    // has been sent and every frame of it that was aborted for a missing beat has been sent
    // again whole. A frame cut by a host read error counts as sent (interface, "Responder
    // errors").
    function void note_read_job(rcz_ref_wqe wqe, frame_info_t info, bit aborted,
                                int unsigned cycle);
      int offset = int'(psn_distance(wqe.first_psn, info.psn));
      wqe.response_wire_cycle[offset] = cycle;
      if (info.opcode inside {OPC_READ_RESPONSE_FIRST, OPC_READ_RESPONSE_ONLY}) begin
        if (!wqe.response_job_open) wqe.response_last_sent = 1'b0;
        wqe.response_job_open = 1'b1;
      end
      if (aborted) wqe.response_missing[offset] = 1'b1;
      else begin
        if (wqe.response_missing.exists(offset)) wqe.response_missing.delete(offset);
        if (info.psn == psn_add(wqe.first_psn, int'(wqe.packets) - 1))
          wqe.response_last_sent = 1'b1;
      end
      if (wqe.response_last_sent && wqe.response_missing.num() == 0)
        wqe.response_job_open = 1'b0;
    endfunction

    // An aborted Read response leaves its packet of the job unsent
    function void track_aborted_response(rcz_ref_engine engine, rcz_tb_frame frame);
      frame_info_t info = frame.info;
      rcz_ref_qp   entry;
      rcz_ref_wqe  wqe;
      if (!check_wire || !info.is_roce || info.opcode < OPC_READ_RESPONSE_FIRST ||
          info.opcode > OPC_READ_RESPONSE_ONLY || !engine.by_dest.exists(
              int'(info.dqpn)
          ))
        return;
      entry = engine.by_dest[int'(info.dqpn)];
      if (entry.quiet && frame.last_cycle > entry.quiet_since)
        fail($sformatf(
             "%s aborted Read response PSN 0x%06x of %s ends at cycle %0d, after its Modify into %s completed at cycle %0d",
             engine.name,
             info.psn,
             entry.text(),
             frame.last_cycle,
             entry.state.name(),
             entry.quiet_since
             ));
      if (entry.peer == null) return;
      wqe = entry.peer.wqe_of_psn(info.psn);
      if (wqe != null && wqe.opcode == WQE_OP_READ)
        note_read_job(wqe, info, !read_error_cut(engine, wqe, frame), frame.last_cycle);
    endfunction

    // Host read errors of one side, for the Read response frames they cut
    function void host_read_error(int side, read_error_t returned);
      engines[side].read_errors.push_back(returned);
      note($sformatf(
           "%s: host read error on line 0x%0h, read at cycle %0d, returned at cycle %0d",
           engines[side].name,
           returned.address,
           returned.accept_cycle,
           returned.return_cycle
           ));
    endfunction

    // The wire does not show why a frame was aborted. A host read error cut the frame if an
    // error beat of its data returned by the frame's end, from a read made after the packet's
    // previous frame ended. An error in the discarded rest of a frame cut for a missing beat
    // returns after that frame, and its read is older than the frame sent again, so neither
    // frame counts as cut by it. Each error cuts one frame.
    function bit read_error_cut(rcz_ref_engine engine, rcz_ref_wqe wqe, rcz_tb_frame frame);
      int offset = int'(psn_distance(wqe.first_psn, frame.info.psn));
      longint unsigned first = wqe.target_host + longint'(offset) * longint'(wqe.qp.pmtu);
      longint unsigned length = longint'(wqe.length) - longint'(offset) * longint'(wqe.qp.pmtu);
      int unsigned previous = 0;
      if (wqe.response_wire_cycle.exists(offset)) previous = wqe.response_wire_cycle[offset];
      if (wqe.length == 0 || wqe.target_host == 0) return 1'b0;
      if (length > longint'(wqe.qp.pmtu)) length = longint'(wqe.qp.pmtu);
      foreach (engine.read_errors[i]) begin
        if (engine.read_errors[i].address >= first + length ||
            engine.read_errors[i].address + 64 <= first)
          continue;
        if (engine.read_errors[i].return_cycle > frame.last_cycle ||
            engine.read_errors[i].accept_cycle <= previous)
          continue;
        note($sformatf(
             "%s: Read response PSN 0x%06x of %s cut by the host read error on line 0x%0h",
             engine.name,
             frame.info.psn,
             wqe.text(),
             engine.read_errors[i].address
             ));
        engine.read_errors.delete(i);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void check_acknowledge(rcz_ref_engine engine, rcz_ref_qp entry, rcz_tb_frame frame,
                                    string where);
      frame_info_t info = frame.info;
      if (info.payload_length != 0) fail($sformatf("%s: Acknowledge with payload", where));
      if (info.ack_request) fail($sformatf("%s: AckReq set on an Acknowledge", where));
      case (info.aeth_syndrome[6:5])
        AETH_TYPE_ACK: engine.wire_acks++;
        AETH_TYPE_RNR: engine.wire_rnr_naks++;
        AETH_TYPE_NAK: begin
          if (info.aeth_syndrome[4:0] == NAK_PSN_SEQUENCE) engine.wire_seq_naks++;
          else if (info.aeth_syndrome[4:0] inside {NAK_INVALID_REQUEST, NAK_REMOTE_ACCESS}) begin
            engine.wire_error_naks++;
            check_error_nak(engine, entry, frame, where);
          end else
            fail($sformatf("%s: NAK code %0d is never sent", where, info.aeth_syndrome[4:0]));
        end
        default: fail($sformatf("%s: reserved syndrome type", where));
      endcase
    endfunction

    // An error NAK must name a PSN of the requester's WQE that the model predicts fails with it
    function void check_error_nak(rcz_ref_engine engine, rcz_ref_qp entry, rcz_tb_frame frame,
                                  string where);
      frame_info_t info = frame.info;
      rcz_ref_wqe wqe = entry.peer == null ? null : entry.peer.wqe_of_psn(info.psn);
      bit [7:0] expected;
      engine.error_naks.push_back($sformatf(
                                  "%0d %0d %0d", info.dqpn, info.psn, info.aeth_syndrome[4:0]));
      entry.error_nak_sent = 1'b1;
      entry.error_nak_psn  = info.psn;

      // The NAK waits for the last response of every read job before its PSN that has started
      if (entry.peer != null) begin
        foreach (entry.peer.wqes[i]) begin
          if (entry.peer.wqes[i].response_job_open && psn_before(
                  entry.peer.wqes[i].first_psn, info.psn
              ))
            fail($sformatf(
                 "%s: error NAK with PSN 0x%06x before the last response of %s",
                 where,
                 info.psn,
                 entry.peer.wqes[i].text()
                 ));
        end
      end
      if (wqe == null) begin
        fail($sformatf("%s: error NAK for PSN 0x%06x, which holds no WQE", where, info.psn));
        return;
      end
      expected = info.aeth_syndrome[4:0] == NAK_INVALID_REQUEST ? WC_REM_INV_REQ_ERR :
          WC_REM_ACCESS_ERR;
      if (wqe.predicted_status != expected && !entry.peer.error_allowed(expected))
        fail($sformatf(
             "%s: NAK code %0d for %s, predicted %s",
             where,
             info.aeth_syndrome[4:0],
             wqe.text(),
             status_name(
                 wqe.predicted_status
             )
             ));
    endfunction

    // After its error NAK a QP answers no request. Only an ACK made before the NAK was due, with
    // a PSN before the NAK's, may still leave (interface, "Responder errors" and
    // "Acknowledgements").
    function void check_after_error_nak(rcz_ref_qp entry, rcz_tb_frame frame, string where);
      frame_info_t info = frame.info;
      if (info.opcode >= OPC_READ_RESPONSE_FIRST && info.opcode <= OPC_READ_RESPONSE_ONLY)
        fail($sformatf(
             "%s: Read response after the QP's error NAK with PSN 0x%06x", where, entry.error_nak_psn
             ));
      else if (info.opcode == OPC_ACKNOWLEDGE && (info.aeth_syndrome[6:5] != AETH_TYPE_ACK ||
                                                  !psn_before(
                                                      info.psn, entry.error_nak_psn
                                                  )))
        fail($sformatf(
             "%s: acknowledge after the QP's error NAK with PSN 0x%06x", where, entry.error_nak_psn
             ));
    endfunction

    // True when a response the QP received covered the PSN
    function bit acknowledged(rcz_ref_qp entry, bit [23:0] psn);
      return entry.acked_valid && !psn_before(entry.acked_psn, psn);
    endfunction

    // Note how far a response that reaches the requester acknowledges its PSNs
    function void note_acknowledge(rcz_ref_qp entry, frame_info_t info);
      bit [23:0] covered;
      bit [23:0] expected;
      rcz_ref_wqe wqe;
      rcz_ref_wqe read;
      if (info.opcode == OPC_ACKNOWLEDGE) begin
        if (!info.has_aeth) return;
        covered = info.aeth_syndrome[6:5] == AETH_TYPE_ACK ? info.psn : psn_add(info.psn, -1);
      end else begin
        wqe = entry.wqe_of_psn(info.psn);
        if (wqe == null) return;
        covered = wqe.opcode == WQE_OP_READ && wqe.rx_response_next > 0 ?
            psn_add(wqe.first_psn, int'(wqe.rx_response_next) - 1) : psn_add(wqe.first_psn, -1);
      end

      // While a Read is incomplete, nothing from its expected response PSN on is acknowledged
      read = held_read(entry);
      if (read != null) begin
        expected = psn_add(read.first_psn, int'(read.rx_response_next));
        if (!psn_before(covered, expected)) covered = psn_add(expected, -1);
      end
      if (!entry.acked_valid || psn_before(entry.acked_psn, covered)) begin
        entry.acked_psn   = covered;
        entry.acked_valid = 1'b1;
      end
    endfunction

    // An error NAK with PSN p acknowledges every PSN before p, or before the expected response
    // PSN x of the oldest incomplete Read if x comes first, and a Read whose last response
    // arrived in order before the NAK was processed before the QP entered ERR. Those WQEs must
    // complete with SUCCESS (interface, "Acknowledgement and completion" and "QP states"). The
    // rule is kept to QPs whose requests were never rewound, where arrival order is the
    // processing order and the NAK's PSN lies below the next PSN.
    function void note_error_nak(rcz_ref_qp entry, frame_info_t info);
      rcz_ref_wqe wqe;
      rcz_ref_wqe read;
      bit [23:0] limit = info.psn;
      bit [23:0] expected;
      if (entry == null || !check_wire || info.opcode != OPC_ACKNOWLEDGE || !info.has_aeth) return;
      if (info.aeth_syndrome[6:5] inside {AETH_TYPE_ACK, AETH_TYPE_RNR}) return;
      if (info.aeth_syndrome[6:5] == AETH_TYPE_NAK && info.aeth_syndrome[4:0] == NAK_PSN_SEQUENCE)
        return;
      if (!(entry.state inside {QPS_RTS, QPS_SQD}) || entry.flush_allowed ||
          entry.allowed_errors.size() > 0 || entry.wire_rewinds > 0)
        return;
      read = open_read(entry);
      if (read != null) begin
        expected = psn_add(read.first_psn, int'(read.rx_response_next));
        if (psn_before(expected, limit)) limit = expected;
      end
      foreach (entry.wqes[i]) begin
        wqe = entry.wqes[i];
        if (wqe.completed || wqe.packets == 0) continue;
        if (wqe.opcode == WQE_OP_READ ? wqe.rx_response_next >= wqe.packets && psn_before(
                wqe.first_psn, info.psn
            ) : psn_before(
                psn_add(wqe.first_psn, int'(wqe.packets) - 1), limit
            ))
          wqe.must_succeed = 1'b1;
      end
    endfunction

    // Rewind prediction

    // The oldest Read whose responses have not all arrived, or null
    function rcz_ref_wqe open_read(rcz_ref_qp entry);
      while (entry.open_reads.size() > 0 &&
             (entry.open_reads[0].rx_response_next >= entry.open_reads[0].packets ||
              entry.open_reads[0].completed))
        void'(entry.open_reads.pop_front());
      return entry.open_reads.size() > 0 ? entry.open_reads[0] : null;
    endfunction

    // The oldest incomplete Read that has not been reopened, or null
    function rcz_ref_wqe held_read(rcz_ref_qp entry);
      void'(open_read(entry));
      foreach (entry.open_reads[i])
      if (!entry.open_reads[i].reopened && !entry.open_reads[i].completed &&
          entry.open_reads[i].rx_response_next < entry.open_reads[i].packets)
        return entry.open_reads[i];
      return null;
    endfunction

    // A Read Request at offset o brings the Read's responses again from o (interface,
    // "Go-back-N"), so they predict rewinds again. Responses counted past o arrived before the
    // request left and may have been taken after it was built, so a reopened Read holds back no
    // acknowledgement.
    function void reopen_read(rcz_ref_qp entry, rcz_ref_wqe read, int unsigned offset);
      int position = entry.open_reads.size();
      if (read.completed || offset >= read.rx_response_next) return;
      read.rx_response_next = offset;
      read.reopened = 1'b1;
      foreach (entry.open_reads[i]) begin
        if (entry.open_reads[i] == read) return;
        if (entry.open_reads[i].count > read.count && position > i) position = i;
      end
      entry.open_reads.insert(position, read);
    endfunction

    // Lowest PSN a rewind for a cause at PSN p may return to: an incomplete Read before p moves it
    function bit [23:0] rewind_floor(rcz_ref_qp entry, bit [23:0] psn);
      rcz_ref_wqe read = open_read(entry);
      if (read != null && psn_before(read.first_psn, psn)) return read.first_psn;
      return psn;
    endfunction

    function void allow_rewind(rcz_ref_qp entry, bit [23:0] lo, bit [23:0] hi, string cause,
                               bit once = 1'b1);
      // A sequence error for the PSN of the last rewind is ignored until u moves past it
      if (entry.rewound_valid && acknowledged(entry, entry.rewound_psn)) entry.rewound_valid = 1'b0;
      if (once && entry.rewound_valid &&
          psn_distance(lo, entry.rewound_psn) <= psn_distance(lo, hi))
        return;
      foreach (entry.rewind_lo[i])
      if (entry.rewind_lo[i] == lo && entry.rewind_hi[i] == hi) return;
      if (entry.rewind_lo.size() >= 64) begin
        void'(entry.rewind_lo.pop_front());
        void'(entry.rewind_hi.pop_front());
        void'(entry.rewind_cause.pop_front());
        void'(entry.rewind_open.pop_front());
      end
      entry.rewind_lo.push_back(lo);
      entry.rewind_hi.push_back(hi);
      entry.rewind_cause.push_back(cause);
      entry.rewind_open.push_back(!acknowledged(entry, hi));
    endfunction

    // Responses reaching a requester that make it rewind (interface, "Acknowledgement and completion")
    function void note_rewind_causes(rcz_ref_qp entry, frame_info_t info);
      rcz_ref_wqe wqe;
      rcz_ref_wqe read;
      bit reopened;
      int unsigned offset;
      bit [23:0] last_read_psn;
      if (entry == null || !check_wire) return;
      if (info.opcode == OPC_ACKNOWLEDGE) begin
        if (!info.has_aeth) return;
        read = open_read(entry);
        case (info.aeth_syndrome[6:5])
          AETH_TYPE_ACK: begin
            // A reopened Read may be complete in the engine, so the next Read counts as well
            for (int pass = 0; pass < 2 && read != null; pass++) begin
              last_read_psn = psn_add(read.first_psn, int'(read.packets) - 1);
              if (!psn_before(info.psn, last_read_psn))
                allow_rewind(entry, read.first_psn, last_read_psn, "ACK past a Read");
              read = read.reopened ? held_read(entry) : null;
            end
          end
          AETH_TYPE_RNR:
          allow_rewind(entry, rewind_floor(entry, info.psn), psn_before(
                       info.psn, entry.wire_next) ? psn_add(entry.wire_next, -1) : info.psn,
                       "RNR NAK", 1'b0);
          AETH_TYPE_NAK:
          if (info.aeth_syndrome[4:0] == NAK_PSN_SEQUENCE)
            allow_rewind(entry, rewind_floor(entry, info.psn), info.psn, "sequence NAK");
          default: ;
        endcase
        return;
      end

      // Read responses against the expected response PSN x of the oldest incomplete Read: at x,
      // before it (a duplicate), or past it. A reopened Read may be complete in the engine, so
      // the next Read takes the response too.
      wqe = entry.wqe_of_psn(info.psn);
      if (wqe == null || wqe.opcode != WQE_OP_READ) return;
      read = open_read(entry);
      if (read == null) return;
      for (int pass = 0; pass < 2 && read != null; pass++) begin
        reopened = read.reopened;
        offset = psn_distance(read.first_psn, info.psn);
        if (offset == read.rx_response_next) begin
          read.rx_response_next++;
          if (read.rx_response_next >= read.packets) read.reopened = 1'b0;
        end else if (!psn_before(info.psn, psn_add(read.first_psn, int'(read.rx_response_next))))
          allow_rewind(entry, read.first_psn, psn_add(info.psn, -1), "Read response gap");
        read = reopened ? held_read(entry) : null;
      end
    endfunction

    // Restarts of the ACK timer seen from the ports: a new PSN acknowledged, or a send after idle
    function void add_progress(rcz_ref_qp entry, int unsigned cycle, bit [23:0] psn);
      if (entry.progress_cycle.size() >= 16) begin
        void'(entry.progress_cycle.pop_front());
        void'(entry.progress_psn.pop_front());
      end
      entry.progress_cycle.push_back(cycle);
      entry.progress_psn.push_back(psn);
    endfunction

    function void note_progress(rcz_ref_qp entry, int unsigned cycle);
      bit [23:0] next_unacked;
      if (entry == null || !entry.acked_valid || entry.timer_idle) return;
      next_unacked = psn_add(entry.acked_psn, 1);
      if (next_unacked != entry.progress_psn[$]) add_progress(entry, cycle, next_unacked);
      if (entry.wire_started && !psn_before(entry.acked_psn, psn_add(entry.wire_next, -1)) &&
          open_read(entry) == null)
        entry.timer_idle = 1'b1;
    endfunction

    function void note_wire_start(rcz_ref_qp entry, int unsigned cycle);
      if (!entry.timer_idle) return;
      entry.timer_idle = 1'b0;
      add_progress(entry, cycle, entry.acked_valid ? psn_add(entry.acked_psn, 1) : entry.sq_psn);
    endfunction

    // A request PSN on the wire moved back: a predicted cause, or an ACK timeout, must allow it
    function void check_rewind(rcz_ref_qp entry, bit [23:0] psn, int unsigned cycle, string where);
      longint unsigned run_min;
      bit [23:0] floor_psn;
      bit [23:0] reach_psn;
      bit [23:0] una_psn;
      rcz_ref_wqe read;
      int last;
      int unsigned span_end;
      if (!check_wire) return;
      entry.rewound_valid = 1'b1;
      entry.rewound_psn   = psn;
      // A response that acknowledges PSNs while the rewind is under way moves its landing point
      // up to the oldest unacknowledged PSN (interface, "Segmentation and PSNs"). The packet can
      // be built before the newest of them is processed, so PSNs below u stay allowed when u
      // has reached the next PSN.
      una_psn = psn_add(entry.acked_psn, 1);
      foreach (entry.rewind_lo[i]) begin
        reach_psn = entry.rewind_hi[i];
        if (entry.rewind_open[i] && entry.acked_valid && psn_before(reach_psn, una_psn) &&
            !psn_before(entry.wire_next, una_psn))
          reach_psn = una_psn;
        if (psn_distance(entry.rewind_lo[i], psn) <= psn_distance(
                entry.rewind_lo[i], reach_psn
            )) begin
          if (!entry.rewinds_by_cause.exists(entry.rewind_cause[i]))
            entry.rewinds_by_cause[entry.rewind_cause[i]] = 0;
          entry.rewinds_by_cause[entry.rewind_cause[i]]++;
          entry.rewind_lo.delete(i);
          entry.rewind_hi.delete(i);
          entry.rewind_cause.delete(i);
          entry.rewind_open.delete(i);
          return;
        end
      end

      // An ACK timeout: before the frame started, the timer ran at least T ticks (less one
      // tick for a timer started before the first packet reached the port) in a span without
      // progress that ended at most 16,384 cycles before the frame, and the rewind goes to
      // that span's oldest unacknowledged PSN or later. The rewind can land later than that
      // PSN, because progress that arrives while the rewind is under way moves it forward.
      if (entry.timeout != 0 && entry.progress_cycle.size() > 0) begin
        run_min = timeout_ticks(entry.timeout) * 1024 - 1024;
        read = open_read(entry);
        last = entry.progress_cycle.size() - 1;
        while (last > 0 && entry.progress_cycle[last] > cycle) last--;
        for (int span = last; span >= 0; span--) begin
          span_end = span == last ? cycle : entry.progress_cycle[span+1];
          if (span_end + 16384 < cycle) break;
          floor_psn = entry.progress_psn[span];
          if (read != null && psn_before(read.first_psn, floor_psn)) floor_psn = read.first_psn;
          if (span_end >= entry.progress_cycle[span] &&
              longint'(span_end - entry.progress_cycle[span]) >= run_min &&
              !psn_before(psn, floor_psn)) begin
            if (!entry.rewinds_by_cause.exists("ACK timeout")) entry.rewinds_by_cause["ACK timeout"] = 0;
            entry.rewinds_by_cause["ACK timeout"]++;
            entry.timeout_rewind_cycles.push_back(cycle);
            return;
          end
        end
      end
      fail($sformatf(
           "%s: request PSN moves back to 0x%06x (next 0x%06x) without a predicted rewind; last ACK timer restart at cycle %0d",
           where,
           psn,
           entry.wire_next,
           entry.progress_cycle.size() > 0 ? entry.progress_cycle[$] : 0
           ));
    endfunction

    // An aborted request still used its PSN; its headers come before the missing payload
    function void track_aborted(rcz_ref_engine engine, rcz_tb_frame frame);
      frame_info_t info = frame.info;
      rcz_ref_qp   entry;
      rcz_ref_wqe  wqe;
      if (!check_wire || !info.is_roce || info.opcode > OPC_READ_REQUEST || !engine.by_dest.exists(
              int'(info.dqpn)
          ))
        return;
      entry = engine.by_dest[int'(info.dqpn)];
      if (entry.quiet && frame.last_cycle > entry.quiet_since)
        fail($sformatf(
             "%s aborted request PSN 0x%06x of %s ends at cycle %0d, after its Modify into %s completed at cycle %0d",
             engine.name,
             info.psn,
             entry.text(),
             frame.last_cycle,
             entry.state.name(),
             entry.quiet_since
             ));
      wqe = entry.wqe_of_psn(info.psn);
      if (wqe == null) return;
      if (entry.wire_started && info.psn != entry.wire_next) begin
        if (psn_before(info.psn, entry.wire_next)) begin
          entry.wire_rewinds++;
          check_rewind(entry, info.psn, frame.first_cycle, $sformatf(
                       "%s aborted tx frame %0d (%s) at cycle %0d from %s",
                       engine.name,
                       frame.index,
                       frame_summary(
                           info
                       ),
                       frame.first_cycle,
                       entry.text()
                       ));
        end else if (acknowledged(entry, psn_add(info.psn, -1))) begin
          entry.wire_rewinds++;
        end
      end
      if (wqe.opcode == WQE_OP_READ) reopen_read(entry, wqe, psn_distance(wqe.first_psn, info.psn));
      note_wire_start(entry, frame.first_cycle);
      entry.wire_started = 1'b1;
      entry.wire_next = wqe.opcode == WQE_OP_READ ? psn_add(wqe.first_psn, int'(wqe.packets)) :
          psn_add(info.psn, 1);
    endfunction

    // Every frame an engine sends, aborted ones aside
    function void observe_tx(int side, rcz_tb_frame frame);
      rcz_ref_engine engine = engines[side];
      frame_info_t info = frame.info;
      rcz_ref_qp entry;
      string where;

      engine.wire_frames++;
      if (frame.user[0]) begin
        engine.wire_aborts++;
        track_aborted(engine, frame);
        track_aborted_response(engine, frame);
        return;
      end
      if (!check_wire) return;
      frames_checked++;
      where = $sformatf(
          "%s tx frame %0d (%s) at cycle %0d",
          engine.name,
          frame.index,
          frame_summary(
              info
          ),
          frame.first_cycle
      );
      if (!info.is_roce) begin
        fail($sformatf("%s: not a RoCEv2 frame", where));
        return;
      end
      if (!engine.by_dest.exists(int'(info.dqpn))) begin
        fail($sformatf("%s: no QP of %s sends to QP %0d", where, engine.name, info.dqpn));
        return;
      end
      entry = engine.by_dest[int'(info.dqpn)];
      where = {where, " from ", entry.text()};
      if (entry.error_nak_sent) check_after_error_nak(entry, frame, where);
      if (info.opcode == OPC_ACKNOWLEDGE) check_acknowledge(engine, entry, frame, where);
      if (entry.quiet && frame.last_cycle > entry.quiet_since) begin
        fail($sformatf(
             "%s: frame ending at cycle %0d, after the QP's Modify into %s completed at cycle %0d",
             where,
             frame.last_cycle,
             entry.state.name(),
             entry.quiet_since
             ));
        return;
      end
      check_header(engine, entry, frame, where);
      if (info.opcode <= OPC_READ_REQUEST) begin
        if (info.opcode inside {OPC_SEND_LAST_IMM, OPC_SEND_ONLY_IMM, OPC_WRITE_LAST_IMM,
                                OPC_WRITE_ONLY_IMM})
          fail($sformatf("%s: opcode with immediate", where));
        else check_request(engine, entry, frame, where);
      end else if (info.opcode <= OPC_READ_RESPONSE_ONLY) begin
        check_read_response(engine, entry, frame, where);
      end else if (info.opcode != OPC_ACKNOWLEDGE) begin
        fail($sformatf("%s: opcode 0x%02x is never sent", where, info.opcode));
      end
    endfunction

    // Receive classification

    // Decide a received frame by the specification's rules in order
    function rx_outcome_e classify(int side, rcz_tb_frame frame, output exc_reason_e reason);
      rcz_ref_engine engine = engines[side];
      byte_q_t bytes = frame.bytes;
      int unsigned length = bytes.size();
      int unsigned total;
      int unsigned extension;
      int unsigned payload;
      bit [7:0] opcode;
      bit [15:0] pkey;
      int dqpn;
      bit [23:0] dqpn_field;
      reason = EXC_NOT_IPV4;
      if (frame.user[0]) return RX_MAC_BAD;
      if (length > MAX_FRAME_BYTES) return RX_BUF_DROP;
      if (length < 14 || {bytes[12], bytes[13]} != 16'h0800) return RX_EXCEPTION;
      reason = EXC_IP_HEADER;
      if (length < 22 || bytes[14] != 8'h45 || bytes[20][5] || {bytes[20][4:0], bytes[21]} != 0)
        return RX_EXCEPTION;
      reason = EXC_MALFORMED;
      total  = length >= 18 ? int'({bytes[16], bytes[17]}) : 0;
      if (length < 34 || total < 20 || length < 14 + total) return RX_EXCEPTION;
      if (ipv4_checksum(bytes, 14, 20) != {bytes[24], bytes[25]}) return RX_CSUM_DROP;
      reason = EXC_NOT_ROCE;
      if (bytes[23] != 8'd17 || length < 42 || {bytes[36], bytes[37]} != 16'd4791)
        return RX_EXCEPTION;
      reason = EXC_NOT_LOCAL;
      if ({bytes[30], bytes[31], bytes[32], bytes[33]} != engine.ip) return RX_EXCEPTION;
      reason = EXC_MALFORMED;
      if (int'({bytes[38], bytes[39]}) != total - 20 || total < 20 + 8 + 12 + 4)
        return RX_EXCEPTION;
      opcode = bytes[42];
      extension = 0;
      if (opcode inside {OPC_WRITE_FIRST, OPC_WRITE_ONLY, OPC_READ_REQUEST}) extension = 16;
      if (opcode inside {OPC_READ_RESPONSE_FIRST, OPC_READ_RESPONSE_LAST, OPC_READ_RESPONSE_ONLY,
                         OPC_ACKNOWLEDGE})
        extension = 4;
      if (total < 20 + 8 + 12 + extension + 4) return RX_EXCEPTION;
      payload = total - (20 + 8 + 12 + extension + 4);
      if (int'(bytes[43][5:4]) > payload) return RX_EXCEPTION;
      if (!frame.info.icrc_ok) return RX_ICRC_DROP;
      dqpn_field = {bytes[47], bytes[48], bytes[49]};
      dqpn = int'(dqpn_field);
      reason = dqpn == 0 ? EXC_QP0 : EXC_QP1;
      if (dqpn <= 1) return RX_EXCEPTION;
      reason = EXC_BTH;
      pkey   = {bytes[44], bytes[45]};
      if (bytes[43][3:0] != 0 || pkey[14:0] != engine.pkey[14:0] || !(pkey[15] || engine.pkey[15]))
        return RX_EXCEPTION;
      reason = EXC_OPCODE;
      if (opcode > 8'h12) return RX_EXCEPTION;
      reason = EXC_UNKNOWN_QP;
      if (dqpn >= int'(num_qp) || !engine.qps.exists(dqpn)) return RX_EXCEPTION;
      return RX_TO_QP;
    endfunction

    // Every frame an engine receives; true when the model keeps the frame
    function bit observe_rx(int side, rcz_tb_frame frame);
      rcz_ref_engine engine = engines[side];
      exc_reason_e   reason;
      rx_outcome_e   outcome = classify(side, frame, reason);
      engine.rx_outcomes[outcome]++;
      if (outcome == RX_TO_QP && frame.info.opcode >= OPC_READ_RESPONSE_FIRST &&
          frame.info.opcode <= OPC_ACKNOWLEDGE) begin
        note_rewind_causes(engine.qps[int'(frame.info.dqpn)], frame.info);
        note_error_nak(engine.qps[int'(frame.info.dqpn)], frame.info);
        note_acknowledge(engine.qps[int'(frame.info.dqpn)], frame.info);
        note_progress(engine.qps[int'(frame.info.dqpn)], frame.last_cycle);
      end
      if (outcome == RX_EXCEPTION) begin
        engine.exc_expected.push_back(frame);
        engine.exc_reasons.push_back(reason);
      end
      return outcome == RX_EXCEPTION;
    endfunction

    // Exception frames arrive in order; with drops allowed, some may be missing
    function void observe_exception(int side, rcz_tb_frame frame, bit drops_allowed);
      rcz_ref_engine engine = engines[side];
      rcz_tb_frame   expected;
      exc_reason_e   reason;
      while (engine.exc_expected.size() > 0) begin
        expected = engine.exc_expected.pop_front();
        reason   = engine.exc_reasons.pop_front();
        if (frames_equal(expected.bytes, frame.bytes)) begin
          if (frame.user != 4'(reason))
            fail($sformatf(
                 "%s exception frame (%s): reason %0d, expected %0d (%s)",
                 engine.name,
                 frame_summary(
                     frame.info
                 ),
                 frame.user,
                 reason,
                 reason.name()
                 ));
          engine.exc_matched++;
          return;
        end
        engine.exc_missing++;
        if (!drops_allowed) begin
          fail($sformatf(
               "%s exception stream: expected %s (reason %s), got %s (reason %0d)",
               engine.name,
               frame_summary(
                   expected.info
               ),
               reason.name(),
               frame_summary(
                   frame.info
               ),
               frame.user
               ));
          return;
        end
      end
      fail($sformatf(
           "%s exception stream: unexpected frame %s (reason %0d)",
           engine.name,
           frame_summary(
               frame.info
           ),
           frame.user
           ));
    endfunction

    // Final checks

    // Compare one host memory with its prediction on every target and a guard band around it
    function void compare_memory(int side, rcz_tb_host_memory actual, longint unsigned guard = 16);
      rcz_ref_engine engine = engines[side];
      bit [511:0] want;
      bit [511:0] have;
      bit [63:0] mask;
      bit [57:0] line;
      longint unsigned first;
      longint unsigned last;
      int unsigned reported = 0;
      bit checked[bit [57:0]];
      bit [63:0] checked_mask[bit [57:0]];
      foreach (engine.targets[t]) begin
        first = engine.targets[t].address >= guard ? engine.targets[t].address - guard : 0;
        last  = engine.targets[t].address + engine.targets[t].length + guard - 1;
        for (
            longint unsigned line_address = first & ~64'd63;
            line_address <= last;
            line_address += 64
        ) begin
          line = 58'(line_address >> 6);
          mask = '1;
          if (line_address < first) mask &= ~((64'd1 << (first - line_address)) - 1);
          if (line_address + 63 > last) mask &= (64'd1 << (last - line_address + 1)) - 1;
          if (engine.unknown.exists(line)) mask &= ~engine.unknown[line];
          if (checked_mask.exists(line)) begin
            mask &= ~checked_mask[line];
            checked_mask[line] |= mask;
          end else checked_mask[line] = mask;
          if (mask == 0) continue;
          want = engine.shadow.read_line(line);
          have = actual.read_line(line);
          for (int i = 0; i < 64; i++) begin
            if (!mask[i]) continue;
            bytes_compared++;
            if (want[8*i+:8] != have[8*i+:8]) begin
              reported++;
              if (reported <= 8)
                fail($sformatf(
                     "%s memory 0x%0h is 0x%02x, expected 0x%02x (target 0x%0h+%0d)",
                     engine.name,
                     line_address + longint'(i),
                     have[8*i+:8],
                     want[8*i+:8],
                     engine.targets[t].address,
                     engine.targets[t].length
                     ));
            end
          end
        end
      end
      if (reported > 8)
        fail($sformatf("%s memory: %0d bytes differ in all", engine.name, reported));
    endfunction

    function void check_qp_final(rcz_ref_qp entry, bit retired);
      // A reset QP owes nothing more; a live one owes every CQE
      if (!retired) begin
        if (entry.send_cqes != entry.wqes.size())
          fail(
              $sformatf(
              "%s: %0d of %0d send WQEs completed", entry.text(), entry.send_cqes, entry.wqes.size()
              ));
        foreach (entry.receives[i]) begin
          if (!entry.receives[i].completed && ((entry.receives[i].matched &&
                                                !entry.receives[i].optional) ||
                                               entry.state == QPS_ERR))
            fail($sformatf(
                 "%s: receive WQE %0d never completed", entry.text(), entry.receives[i].count));
        end
      end

      // A Send that succeeded was executed whole by the peer
      foreach (entry.sends[i]) begin
        if (entry.sends[i].completed && entry.sends[i].status == WC_SUCCESS &&
            entry.sends[i].receive != null && entry.sends[i].receive.completed &&
            entry.sends[i].receive.status != WC_SUCCESS)
          fail($sformatf(
               "%s: Send succeeded but its receive WQE completed with %s",
               entry.sends[i].text(),
               status_name(
                   entry.sends[i].receive.status
               )
               ));
      end
    endfunction

    function void check_events(int side);
      rcz_ref_engine engine = engines[side];
      int expected;
      int optional;
      foreach (engine.observed_events[key]) begin
        expected = engine.expected_events.exists(key) ? engine.expected_events[key] : 0;
        optional = engine.optional_events.exists(key) ? engine.optional_events[key] : 0;
        if (engine.observed_events[key] > expected + optional)
          fail($sformatf(
               "%s: event %s seen %0d times, expected %0d",
               engine.name,
               key,
               engine.observed_events[key],
               expected
               ));
      end
      foreach (engine.expected_events[key]) begin
        if (!engine.observed_events.exists(
                key
            ) || engine.observed_events[key] < engine.expected_events[key])
          fail($sformatf(
               "%s: event %s expected %0d times, seen %0d",
               engine.name,
               key,
               engine.expected_events[key],
               engine.observed_events.exists(
                   key
               ) ? engine.observed_events[key] : 0
               ));
      end
    endfunction

    // Counters that the wire decides exactly
    function void check_counters(int side, bit [31:0] counters[NUM_COUNTERS]);
      rcz_ref_engine engine = engines[side];
      if (counters[CNT_TX_FRAMES] != engine.wire_frames)
        fail($sformatf(
             "%s: TX_FRAMES %0d, %0d frames on mac_tx",
             engine.name,
             counters[CNT_TX_FRAMES],
             engine.wire_frames
             ));
      if (counters[CNT_TX_ABORTS] != engine.wire_aborts)
        fail($sformatf(
             "%s: TX_ABORTS %0d, %0d aborted frames on mac_tx",
             engine.name,
             counters[CNT_TX_ABORTS],
             engine.wire_aborts
             ));
      if (counters[CNT_RX_MAC_BAD] != engine.rx_outcomes[RX_MAC_BAD])
        fail($sformatf(
             "%s: RX_MAC_BAD %0d, %0d frames marked bad on mac_rx",
             engine.name,
             counters[CNT_RX_MAC_BAD],
             engine.rx_outcomes[RX_MAC_BAD]
             ));
      if (counters[CNT_RX_BUF_DROPS] != engine.rx_outcomes[RX_BUF_DROP])
        fail($sformatf(
             "%s: RX_BUF_DROPS %0d, %0d frames over 4,224 bytes",
             engine.name,
             counters[CNT_RX_BUF_DROPS],
             engine.rx_outcomes[RX_BUF_DROP]
             ));
      if (counters[CNT_RX_CSUM_DROPS] != engine.rx_outcomes[RX_CSUM_DROP])
        fail($sformatf(
             "%s: RX_CSUM_DROPS %0d, %0d frames with a bad IPv4 checksum",
             engine.name,
             counters[CNT_RX_CSUM_DROPS],
             engine.rx_outcomes[RX_CSUM_DROP]
             ));
      if (counters[CNT_RX_ICRC_DROPS] != engine.rx_outcomes[RX_ICRC_DROP])
        fail($sformatf(
             "%s: RX_ICRC_DROPS %0d, %0d frames with a bad ICRC",
             engine.name,
             counters[CNT_RX_ICRC_DROPS],
             engine.rx_outcomes[RX_ICRC_DROP]
             ));
      if (counters[CNT_EXC_FRAMES] + counters[CNT_EXC_DROPS] != engine.rx_outcomes[RX_EXCEPTION])
        fail($sformatf(
             "%s: EXC_FRAMES %0d and EXC_DROPS %0d, %0d frames classified as exceptions",
             engine.name,
             counters[CNT_EXC_FRAMES],
             counters[CNT_EXC_DROPS],
             engine.rx_outcomes[RX_EXCEPTION]
             ));
      if (counters[CNT_EXC_FRAMES] != engine.exc_matched)
        fail($sformatf(
             "%s: EXC_FRAMES %0d, %0d exception frames received",
             engine.name,
             counters[CNT_EXC_FRAMES],
             engine.exc_matched
             ));
      if (!check_wire) return;
      if (counters[CNT_ACKS_SENT] != engine.wire_acks)
        fail($sformatf(
             "%s: ACKS_SENT %0d, %0d ACK frames on mac_tx",
             engine.name,
             counters[CNT_ACKS_SENT],
             engine.wire_acks
             ));
      if (counters[CNT_SEQ_NAKS_SENT] != engine.wire_seq_naks)
        fail($sformatf(
             "%s: SEQ_NAKS_SENT %0d, %0d on mac_tx",
             engine.name,
             counters[CNT_SEQ_NAKS_SENT],
             engine.wire_seq_naks
             ));
      if (counters[CNT_RNR_NAKS_SENT] != engine.wire_rnr_naks)
        fail($sformatf(
             "%s: RNR_NAKS_SENT %0d, %0d on mac_tx",
             engine.name,
             counters[CNT_RNR_NAKS_SENT],
             engine.wire_rnr_naks
             ));
      if (counters[CNT_SQ_DB_REFUSED] != engine.sq_db_refused)
        fail($sformatf(
             "%s: SQ_DB_REFUSED %0d, %0d refused doorbells",
             engine.name,
             counters[CNT_SQ_DB_REFUSED],
             engine.sq_db_refused
             ));
    endfunction

    // A reset of a whole engine: every QP and MR is gone, counters and events restart
    function void engine_reset(int side);
      rcz_ref_engine engine = engines[side];
      int numbers[$];
      foreach (engine.qps[qpn]) numbers.push_back(qpn);
      foreach (numbers[i]) begin
        rcz_ref_qp entry = engine.qps[numbers[i]];
        entry.state = QPS_RST;
        entry.quiet = 1'b1;
        entry.quiet_since = 0;
        retire_incomplete(entry);
        engine.retired.push_back(entry);
        engine.qps.delete(numbers[i]);
      end
      engine.mrs.delete();
      engine.by_dest.delete();
      engine.mac  = '0;
      engine.ip   = '0;
      engine.pkey = 16'hffff;
      engine.ttl  = 8'd64;
      engine.tos  = 8'd0;
      engine.expected_events.delete();
      engine.optional_events.delete();
      engine.observed_events.delete();
      engine.wire_frames = 0;
      engine.wire_aborts = 0;
      engine.wire_acks = 0;
      engine.wire_seq_naks = 0;
      engine.wire_rnr_naks = 0;
      engine.wire_error_naks = 0;
      engine.sq_db_refused = 0;
      foreach (engine.rx_outcomes[i]) engine.rx_outcomes[i] = 0;
      engine.exc_expected.delete();
      engine.exc_reasons.delete();
      engine.exc_matched = 0;
      engine.exc_missing = 0;
      engine.read_errors.delete();
    endfunction

    // Host ranges of one side that a QP's incomplete work could still write
    function void open_ranges(int side, int qpn, ref range_t ranges[$]);
      rcz_ref_qp entry = qp(side, qpn);
      range_t range;
      if (entry == null) return;
      foreach (entry.wqes[i]) begin
        if (entry.wqes[i].completed || entry.wqes[i].opcode != WQE_OP_READ) continue;
        range.address = entry.wqes[i].local_address;
        range.length  = longint'(entry.wqes[i].length);
        ranges.push_back(range);
      end
      foreach (entry.receives[i]) begin
        if (entry.receives[i].completed) continue;
        range.address = entry.receives[i].address;
        range.length  = longint'(entry.receives[i].length);
        ranges.push_back(range);
      end
      if (entry.peer == null) return;
      foreach (entry.peer.wqes[i]) begin
        if (entry.peer.wqes[i].completed || entry.peer.wqes[i].opcode != WQE_OP_WRITE ||
            entry.peer.wqes[i].target_host == 0)
          continue;
        range.address = entry.peer.wqes[i].target_host;
        range.length  = longint'(entry.peer.wqes[i].length);
        ranges.push_back(range);
      end
    endfunction

    // Rewinds the wire showed for the QPs of one engine
    function int unsigned wire_rewinds(int side);
      int unsigned count = 0;
      foreach (engines[side].qps[qpn]) count += engines[side].qps[qpn].wire_rewinds;
      foreach (engines[side].retired[i]) count += engines[side].retired[i].wire_rewinds;
      return count;
    endfunction

    function string rewind_causes_text(int side);
      int unsigned totals[string];
      rcz_ref_qp entries[$];
      string text = "";
      foreach (engines[side].qps[qpn]) entries.push_back(engines[side].qps[qpn]);
      foreach (engines[side].retired[i]) entries.push_back(engines[side].retired[i]);
      foreach (entries[e])
      foreach (entries[e].rewinds_by_cause[cause]) begin
        if (!totals.exists(cause)) totals[cause] = 0;
        totals[cause] += entries[e].rewinds_by_cause[cause];
      end
      foreach (totals[cause]) text = {text, $sformatf(" %s %0d", cause, totals[cause])};
      return text == "" ? " none" : text;
    endfunction

    function void final_check(int side, rcz_tb_host_memory actual);
      foreach (engines[side].qps[qpn]) check_qp_final(engines[side].qps[qpn], 1'b0);
      foreach (engines[side].retired[i]) check_qp_final(engines[side].retired[i], 1'b1);
      compare_memory(side, actual);
      check_events(side);
    endfunction

    function void summary(int side);
      rcz_ref_engine engine = engines[side];
      int unsigned wqes = 0;
      int unsigned receives = 0;
      int unsigned statuses[string];
      rcz_ref_qp entries[$];
      foreach (engine.qps[qpn]) entries.push_back(engine.qps[qpn]);
      foreach (engine.retired[i]) entries.push_back(engine.retired[i]);
      foreach (entries[e]) begin
        wqes += entries[e].wqes.size();
        receives += entries[e].receives.size();
        foreach (entries[e].wqes[i]) begin
          string key = entries[e].wqes[i].completed ? status_name(
              entries[e].wqes[i].status
          ) : "none";
          if (!statuses.exists(key)) statuses[key] = 0;
          statuses[key]++;
        end
      end
      tb_note($sformatf(
              "scoreboard %s: %0d QPs, %0d send WQEs, %0d receive WQEs, %0d frames sent (%0d aborted), %0d requests, %0d Read responses, %0d ACKs, %0d sequence NAKs, %0d RNR NAKs, %0d error NAKs, %0d rewinds",
              engine.name,
              entries.size(),
              wqes,
              receives,
              engine.wire_frames,
              engine.wire_aborts,
              engine.wire_requests,
              engine.wire_responses,
              engine.wire_acks,
              engine.wire_seq_naks,
              engine.wire_rnr_naks,
              engine.wire_error_naks,
              wire_rewinds(
                  side
              )
              ));
      foreach (statuses[key])
      tb_note($sformatf("scoreboard %s: send completions %s: %0d", engine.name, key, statuses[key]
              ));
      tb_note($sformatf("scoreboard %s: rewinds by cause:%s", engine.name, rewind_causes_text(side)));
    endfunction
  endclass

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
