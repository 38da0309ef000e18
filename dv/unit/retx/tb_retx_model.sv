// Requester reference model for the tracker testbench
package tb_retx_model_pkg;
  import rcz_pkg::*;

  localparam int PsnMask = (1 << 24) - 1;
  localparam int PsnHalf = 1 << 23;

  // Send-side outputs of one QP, as the specification predicts them
  typedef struct {
    int wqe_idx;
    int opcode;
    int status;
    longint byte_len;
    int tag;
    longint tag_seq;
    int gen;
    bit ring;
    bit opcode_read;
  } exp_cpl_t;

  typedef struct {
    int reason;
    int wqe_idx;
    int slot;
    int psn;
    int offset;
    bit release_slots;
    bit give_back;
    int bind_epoch;
  } exp_rewind_t;

  typedef struct {
    int     kind;
    int     qpn;
    int     gen;
    longint addr;
  } exp_disp_t;

  class m_wqe;
    int     wqe_idx;
    int     opcode;  // 0 Send, 1 Write, 2 Read
    int     first;
    int     packets;
    longint length;
    int     slot;
    bit     bound;
    int     received;
    longint local_addr;

    function int last();
      return (first + packets - 1) & PsnMask;
    endfunction
  endclass

  class m_qp;
    int          qpn;
    int          gen;
    qp_state_e   state;
    int          timeout;
    int          retry_cnt;
    int          rnr_retry;
    int          pmtu;
    int          sq_log_size;
    m_wqe        wq             [$];
    int          next_psn;
    int          una;
    int          lsn;
    int          retry_left;
    int          rnr_left;
    bit          pending;
    int          rewind_psn;
    bit          rnr_wait;
    int          bind_epoch;
    bit          failed;
    int          fail_wqe;
    int          fail_status;
    longint      flush_seq;
    bit          flush_reported;
    bit          armed;
    bit          armed_rnr;
    longint      deadline;
    int          next_wqe;
    bit          sqd_wait;
    int          sqd_end;

    // Expected outputs
    exp_cpl_t    cpls           [$];
    exp_rewind_t rewinds        [$];
    int          errs           [$];
    int          flushed;
    int          drained;

    // Totals for the progress checks
    int          ring_done;
    int          ring_reads;
    int          rewind_total;
    int          timer_fires;
  endclass

  class retx_model;
    m_qp       qps[int];
    exp_disp_t disps[int];
    int        counters       [NUM_COUNTERS];
    int        errors;
    string     last_error;

    // PSN arithmetic modulo 2^24
    static function int pm(longint value);
      return int'(value & PsnMask);
    endfunction

    // a strictly before b
    static function bit psn_before(int a, int b);
      return pm(a - b) >= PsnHalf;
    endfunction

    static function int pmtu_bytes(int code);
      return 1 << (code + 7);
    endfunction

    // Testbench cycle at which the tracker last left reset
    longint cycle_base;

    function longint tick_of(longint cycle);
      return (cycle - cycle_base) / 1024;
    endfunction

    function m_qp get(int qpn);
      if (!qps.exists(qpn)) begin
        qps[qpn] = new();
        qps[qpn].qpn = qpn;
        qps[qpn].state = QPS_RST;
      end
      return qps[qpn];
    endfunction

    function void fail(string text);
      errors++;
      last_error = text;
      $display("MODEL ERROR: %s", text);
    endfunction

    // A completion names its WQE by the SQ ring index, progress by the 16-bit WQE count
    function int ring_index(m_qp q, int count);
      return count & ((1 << q.sq_log_size) - 1);
    endfunction

    // Queue a completion
    function void complete(m_qp q, m_wqe w, int status, int tag, longint tag_seq);
      exp_cpl_t c;
      c.wqe_idx = ring_index(q, w.wqe_idx);
      c.status = status;
      c.opcode = (status == WC_SUCCESS) ? w.opcode : 0;
      c.byte_len = (status == WC_SUCCESS) ? w.length : 0;
      c.tag = tag;
      c.tag_seq = tag_seq;
      c.gen = q.gen;
      c.ring = 1;
      c.opcode_read = w.opcode == 2;
      q.cpls.push_back(c);
      q.ring_done++;
      if (w.opcode == 2) q.ring_reads++;
    endfunction

    // Once per entry into SQD, when the ring is empty and holds every WQE that the scheduler had
    // started when it took the change
    function void note_drained(m_qp q);
      if (q.state == QPS_SQD && q.sqd_wait && q.wq.size() == 0 && q.next_wqe == q.sqd_end) begin
        q.drained++;
        q.sqd_wait = 0;
      end
    endfunction

    // Complete, in order, every WQE whose last PSN lies before psn
    function void ack_before(m_qp q, int psn, int tag, longint seq);
      while (q.wq.size() != 0 && psn_before(
          q.wq[0].last(), psn
      )) begin
        complete(q, q.wq[0], WC_SUCCESS, tag, seq);
        void'(q.wq.pop_front());
      end
      note_drained(q);
    endfunction

    // Oldest Read not yet completed, or -1
    function int oldest_read(m_qp q);
      foreach (q.wq[i]) begin
        if (q.wq[i].opcode == 2) return i;
      end
      return -1;
    endfunction

    function int holding(m_qp q, int psn);
      foreach (q.wq[i]) begin
        if (!psn_before(psn, q.wq[i].first) && !psn_before(q.wq[i].last(), psn)) return i;
      end
      return -1;
    endfunction

    function bit in_window(m_qp q, int psn);
      return pm(psn - q.una) < pm(q.next_psn - q.una);
    endfunction

    // New oldest unacknowledged PSN; both retry counters reload on progress
    function bit move_una(m_qp q, int una, int tag);
      if (una == q.una) return 0;
      q.una = una;
      q.retry_left = q.retry_cnt;
      q.rnr_left = q.rnr_retry;
      if (q.pending && psn_before(q.rewind_psn, una)) q.pending = 0;
      return 1;
    endfunction

    function void timer_restart(m_qp q, longint cycle);
      if (q.timeout == 0) begin
        q.armed = 0;
        return;
      end
      q.armed = 1;
      q.armed_rnr = 0;
      q.deadline = tick_of(cycle) + longint'(ack_timeout_ticks(5'(q.timeout))) + 1;
    endfunction

    function void set_fail(m_qp q, int wqe_pos, int status, int cause);
      q.failed = 1;
      q.fail_wqe = (wqe_pos >= 0) ? q.wq[wqe_pos].wqe_idx : -1;
      q.fail_status = status;
      q.errs.push_back(cause);
      q.armed = 0;
    endfunction

    // Go-back-N to psn, held in WQE wqe_pos; returns 1 if a rewind left
    function bit rewind(m_qp q, int reason, int psn, int wqe_pos, bit counts);
      exp_rewind_t r;
      if (reason != REWIND_RNR && reason != REWIND_TIMEOUT && q.pending &&
          q.rewind_psn == psn) begin
        return 0;
      end
      if (counts && q.retry_left == 0) begin
        set_fail(q, wqe_pos, WC_RETRY_EXC_ERR, ERR_CAUSE_RETRY_EXC);
        return 0;
      end
      if (counts) q.retry_left--;
      r.reason = reason;
      r.wqe_idx = q.wq[wqe_pos].wqe_idx;
      r.slot = q.wq[wqe_pos].slot;
      r.psn = psn;
      r.offset = pm(psn - q.wq[wqe_pos].first);
      r.give_back = 0;
      // Give back the slots from the rewind WQE on after a timeout or RNR wait, or when that WQE
      // is not bound again yet, and start a new bind epoch
      r.release_slots = reason == REWIND_TIMEOUT || reason == REWIND_RNR || !q.wq[wqe_pos].bound;
      if (r.release_slots) begin
        q.bind_epoch = (q.bind_epoch + 1) & 15;
        for (int i = wqe_pos; i < q.wq.size(); i++) q.wq[i].bound = 0;
      end
      r.bind_epoch = q.bind_epoch;
      q.rewinds.push_back(r);
      q.rewind_total++;
      q.pending = 1;
      q.rewind_psn = psn;
      counters[CNT_RETRANSMITS]++;
      return 1;
    endfunction

    // A give-back request: every entry loses its slot and the scheduler hears of it through a
    // rewind event that re-enters nothing ("WQE pool" in the architecture). Outstanding Reads
    // keep nothing back, because the tracker keeps their local addresses.
    function void give_back(m_qp q);
      exp_rewind_t r;
      if (!(q.state == QPS_RTS || q.state == QPS_SQD) || q.failed || q.rnr_wait) return;
      q.bind_epoch = (q.bind_epoch + 1) & 15;
      foreach (q.wq[i]) q.wq[i].bound = 0;
      r = '{reason: 0, wqe_idx: 0, slot: 0, psn: 0, offset: 0, release_slots: 1, give_back: 1,
            bind_epoch: q.bind_epoch};
      q.rewinds.push_back(r);
    endfunction

    // After an acknowledgement: run the timer while anything is unacknowledged
    function void timer_after(m_qp q, bit moved, bit rewound, longint cycle);
      if (q.failed) begin
        q.armed = 0;
      end else if (q.rnr_wait) begin
        return;
      end else if (rewound) begin
        timer_restart(q, cycle);
      end else if (moved) begin
        if (q.una == q.next_psn) q.armed = 0;
        else timer_restart(q, cycle);
      end
    endfunction

    function void update_lsn(m_qp q, int msn, int syndrome);
      int candidate;
      if ((syndrome >> 5) != AETH_ACK || (syndrome & 31) == CREDIT_INVALID) return;
      candidate = (msn + int'(credit_decode(5'(syndrome & 31)))) & PsnMask;
      if (psn_before(q.lsn, candidate)) q.lsn = candidate;
    endfunction

    // Context broadcast; tag_seq is the arrival sequence number of its flush tag, and sqd_end the
    // scheduler's started end that comes with a change into SQD
    function void on_cfg(qp_cfg_t c, longint tag_seq, longint cycle, int sqd_end);
      m_qp q;
      bit  was_sqd;
      q = get(int'(c.qpn));
      q.timeout = c.attr.timeout;
      q.retry_cnt = c.attr.retry_cnt;
      q.rnr_retry = c.attr.rnr_retry;
      q.pmtu = c.attr.pmtu;
      q.sq_log_size = c.queues.sq_log_size;
      if (c.kind == CFG_ROW_RESET || (c.kind == CFG_STATE && c.state == QPS_RTS &&
                                      q.state == QPS_RTR)) begin
        q.una = int'(c.attr.sq_psn);
        q.next_psn = int'(c.attr.sq_psn);
        q.lsn = 0;
        q.retry_left = c.attr.retry_cnt;
        q.rnr_left = c.attr.rnr_retry;
        q.pending = 0;
        q.rnr_wait = 0;
        q.failed = 0;
        q.flush_reported = 0;
      end
      if (c.kind == CFG_ROW_RESET) begin
        q.gen = c.gen;
        q.bind_epoch = 0;
        q.wq.delete();
        q.armed = 0;
        q.next_wqe = 0;
        q.sqd_wait = 0;
      end
      was_sqd = q.state == QPS_SQD;
      if (c.kind == CFG_STATE && c.state == QPS_ERR && q.state != QPS_ERR) begin
        q.state = QPS_ERR;
        q.flush_seq = tag_seq;
        q.armed = 0;
        q.rnr_wait = 0;
        flush_all(q);
      end
      q.state = c.state;
      if (c.kind == CFG_STATE && c.state == QPS_SQD && !was_sqd) begin
        q.sqd_wait = 1;
        q.sqd_end  = sqd_end;
        note_drained(q);
      end
    endfunction

    // Every WQE left completes with flush status, the failed one with its error
    function void flush_all(m_qp q);
      while (q.wq.size() != 0) begin
        complete(q, q.wq[0],
                 (q.failed && q.wq[0].wqe_idx == q.fail_wqe) ? q.fail_status : WC_WR_FLUSH_ERR, 0,
                 q.flush_seq);
        void'(q.wq.pop_front());
      end
      if (!q.flush_reported) begin
        q.flushed++;
        q.flush_reported = 1;
      end
    endfunction

    // The builder ended a request frame on a payload read error: the WQE holding the PSN fails
    // with HOST_ERR if the PSN is still unacknowledged
    function void on_host_error(host_error_t e);
      m_qp q;
      int  pos;
      q = get(int'(e.qpn));
      if (e.gen != q.gen) begin
        counters[CNT_STALE_EVENTS]++;
        return;
      end
      if (!(q.state == QPS_RTS || q.state == QPS_SQD) || q.failed) return;
      if (!in_window(q, int'(e.psn))) return;
      pos = holding(q, int'(e.psn));
      if (pos < 0) return;
      set_fail(q, pos, WC_HOST_ERR, ERR_CAUSE_HOST_READ);
    endfunction

    // WQE started, flush hand-over or rebind
    function void on_start(wqe_start_t s, longint cycle);
      m_qp q;
      q = get(int'(s.qpn));
      if (s.gen != q.gen) begin
        counters[CNT_STALE_EVENTS]++;
        return;
      end
      // A request sent before the scheduler saw the last release is declined
      if (s.give_back) begin
        if (int'(s.bind_epoch) == q.bind_epoch) give_back(q);
        return;
      end
      for (int e = 0; e < int'(s.count); e++) begin
        if (s.flush) begin
          exp_cpl_t c;
          c.wqe_idx = ring_index(q, int'(s.entries[e].wqe_idx));
          c.opcode = 0;
          c.status = s.flush_status;
          c.byte_len = 0;
          c.tag = 0;
          c.tag_seq = q.flush_seq;
          c.gen = q.gen;
          c.ring = 0;
          c.opcode_read = 0;
          q.cpls.push_back(c);
        end else if (s.rebind) begin
          // Ignore a rebind sent before the scheduler saw the last release, its slots went back
          if (int'(s.bind_epoch) != q.bind_epoch) break;
          foreach (q.wq[i]) begin
            if (q.wq[i].wqe_idx == int'(s.entries[e].wqe_idx)) begin
              q.wq[i].slot = s.entries[e].slot;
              q.wq[i].bound = 1;
            end
          end
        end else begin
          m_wqe w = new();
          w.wqe_idx = s.entries[e].wqe_idx;
          w.opcode = (s.entries[e].opcode == WQE_OP_READ) ? 2 :
              (s.entries[e].opcode == WQE_OP_SEND) ? 0 : 1;
          w.first = int'(s.entries[e].first_psn);
          w.packets = int'(s.entries[e].packets);
          w.length = s.entries[e].length;
          w.slot = s.entries[e].slot;
          w.bound = int'(s.bind_epoch) == q.bind_epoch;
          w.local_addr = longint'(s.entries[e].local_addr);
          q.wq.push_back(w);
          q.next_psn = pm(w.first + w.packets);
          q.next_wqe = (w.wqe_idx + 1) & 16'hffff;
        end
      end
      if (!s.flush && !s.rebind && s.count != 0) begin
        if (q.state == QPS_ERR) begin
          flush_all(q);
        end else if (!q.armed && (q.state == QPS_RTS || q.state == QPS_SQD) && !q.rnr_wait &&
                     !q.failed) begin
          timer_restart(q, cycle);
        end
      end
    endfunction

    // Acknowledge part shared by ACK and NAK: returns the PSN the QP resumes from
    function int ack_part(m_qp q, int psn_through, int tag, longint seq, output bit capped,
                          output int read_pos);
      int r;
      r = oldest_read(q);
      capped = 0;
      read_pos = -1;
      if (r >= 0 && psn_before(q.wq[r].first, psn_through)) begin
        // Everything before the Read; the Read's responses decide the rest
        capped = 1;
        ack_before(q, q.wq[r].first, tag, seq);
        read_pos = 0;
        return pm(q.wq[0].first + q.wq[0].received);
      end
      ack_before(q, psn_through, tag, seq);
      return psn_through;
    endfunction

    // Response from the receive unit
    function void on_response(rx_rsp_hdr_t h, longint cycle, longint seq);
      m_qp q;
      exp_disp_t d;
      int psn;
      int stype;
      int code;
      bit moved;
      bit rewound;
      bit capped;
      int read_pos;
      int resume;
      q = get(int'(h.qpn));
      psn = int'(h.psn);
      stype = h.syndrome >> 5;
      code = h.syndrome & 31;
      d.kind = DISP_DROP;
      d.qpn = h.qpn;
      d.gen = h.gen;
      d.addr = 0;
      moved = 0;
      rewound = 0;

      if (h.gen != q.gen) begin
        counters[CNT_STALE_EVENTS]++;
        disps[h.tag] = d;
        return;
      end
      if (q.state == QPS_RTS || q.state == QPS_SQD) begin
        if (h.opcode == OP_ACKNOWLEDGE && stype == AETH_NAK && code == NAK_PSN_SEQ_ERR) begin
          counters[CNT_SEQ_NAKS_RCVD]++;
        end
        if (h.opcode == OP_ACKNOWLEDGE && stype == AETH_RNR_NAK) begin
          counters[CNT_RNR_NAKS_RCVD]++;
        end
      end
      if (!(q.state == QPS_RTS || q.state == QPS_SQD) || q.failed) begin
        disps[h.tag] = d;
        return;
      end

      if (h.opcode == OP_ACKNOWLEDGE && stype == AETH_ACK && h.payload_length == 0) begin
        // ACK: valid from u to n-1, a ghost only updates the LSN, past n it is dropped
        if (in_window(q, psn)) begin
          update_lsn(q, int'(h.msn), h.syndrome);
          d.kind = DISP_NO_PAYLOAD;
          resume = ack_part(q, pm(psn + 1), h.tag, seq, capped, read_pos);
          moved  = move_una(q, resume, h.tag);
          if (capped && !psn_before(psn, q.wq[0].last())) begin
            rewound = rewind(q, REWIND_READ, resume, 0, 1);
          end
        end else if (psn_before(psn, q.una)) begin
          update_lsn(q, int'(h.msn), h.syndrome);
        end
      end else if (h.opcode == OP_ACKNOWLEDGE && stype == AETH_ACK) begin
        // Acknowledge with payload fits no WQE
        if (in_window(q, psn)) begin
          set_fail(q, holding(q, psn), WC_BAD_RESP_ERR, ERR_CAUSE_BAD_RESP);
        end
      end else if (h.opcode == OP_ACKNOWLEDGE) begin
        if (in_window(q, psn)) begin
          d.kind = DISP_NO_PAYLOAD;
          if (!(q.rnr_wait && (stype == AETH_RNR_NAK || (stype == AETH_NAK && code == 0)))) begin
            resume = ack_part(q, psn, h.tag, seq, capped, read_pos);
            moved  = move_una(q, resume, h.tag);
            if (stype == AETH_NAK && code == NAK_PSN_SEQ_ERR) begin
              rewound = rewind(q, REWIND_SEQ_NAK, resume, 0, 1);
            end else if (stype == AETH_RNR_NAK) begin
              if (q.rnr_retry != 7 && q.rnr_left == 0) begin
                set_fail(q, 0, WC_RNR_RETRY_EXC_ERR, ERR_CAUSE_RNR_EXC);
              end else begin
                if (q.rnr_retry != 7) q.rnr_left--;
                q.rnr_wait = 1;
                q.bind_epoch = (q.bind_epoch + 1) & 15;
                q.pending = 0;
                q.rewind_psn = resume;
                q.armed = 1;
                q.armed_rnr = 1;
                q.deadline = tick_of(cycle) + longint'(rnr_timer_ticks(5'(code))) + 1;
                foreach (q.wq[i]) q.wq[i].bound = 0;
              end
            end else begin
              int status;
              int cause;
              status = WC_BAD_RESP_ERR;
              cause  = ERR_CAUSE_BAD_RESP;
              if (stype == AETH_NAK && code == NAK_INVALID_REQ) begin
                status = WC_REM_INV_REQ_ERR;
                cause  = ERR_CAUSE_REM_INV_REQ;
              end else if (stype == AETH_NAK && code == NAK_REMOTE_ACCESS) begin
                status = WC_REM_ACCESS_ERR;
                cause  = ERR_CAUSE_REM_ACCESS;
              end else if (stype == AETH_NAK && code == NAK_REMOTE_OP_ERR) begin
                status = WC_REM_OP_ERR;
                cause  = ERR_CAUSE_REM_OP;
              end
              set_fail(q, 0, status, cause);
            end
          end
        end
      end else if (h.opcode >= OP_READ_RESP_FIRST && h.opcode <= OP_READ_RESP_ONLY) begin
        if (in_window(q, psn)) begin
          int w;
          int r;
          int expected;
          w = holding(q, psn);
          r = oldest_read(q);
          if (q.wq[w].opcode != 2) begin
            set_fail(q, w, WC_BAD_RESP_ERR, ERR_CAUSE_BAD_RESP);
          end else begin
            expected = pm(q.wq[r].first + q.wq[r].received);
            if (psn_before(expected, psn)) begin
              // A response went missing: go back to the expected one
              ack_before(q, q.wq[r].first, h.tag, seq);
              moved   = move_una(q, expected, h.tag);
              rewound = rewind(q, REWIND_READ, expected, 0, 1);
            end else if (psn == expected) begin
              // Taken whether or not the Read has a slot, at the address its start carried
              if (!read_response_fits(q, q.wq[r], psn, h)) begin
                set_fail(q, r, WC_BAD_RESP_ERR, ERR_CAUSE_BAD_RESP);
              end else begin
                longint offset;
                offset = longint'(pm(psn - q.wq[r].first)) * pmtu_bytes(q.pmtu);
                if (h.payload_length != 0) begin
                  d.kind = DISP_WRITE;
                  d.addr = q.wq[r].local_addr + offset;
                end else begin
                  d.kind = DISP_NO_PAYLOAD;
                end
                if (opcode_has_aeth(h.opcode)) update_lsn(q, int'(h.msn), h.syndrome);
                ack_before(q, q.wq[r].first, h.tag, seq);
                q.wq[0].received++;
                moved = move_una(q, pm(psn + 1), h.tag);
                if (psn == q.wq[0].last()) begin
                  complete(q, q.wq[0], WC_SUCCESS, h.tag, seq);
                  void'(q.wq.pop_front());
                  note_drained(q);
                end
              end
            end
          end
        end
      end else begin
        // Any other response opcode fits no WQE
        if (in_window(q, psn)) begin
          set_fail(q, holding(q, psn), WC_BAD_RESP_ERR, ERR_CAUSE_BAD_RESP);
        end
      end
      timer_after(q, moved, rewound, cycle);
      disps[h.tag] = d;
    endfunction

    // Opcode and payload length of a Read response at the expected PSN
    function bit read_response_fits(m_qp q, m_wqe w, int psn, rx_rsp_hdr_t h);
      bit is_first;
      bit is_last;
      longint rest;
      int expected_length;
      is_first = psn == w.first;
      is_last = psn == w.last();
      rest = w.length - longint'(pm(psn - w.first)) * pmtu_bytes(q.pmtu);
      expected_length = is_last ? int'(rest) : pmtu_bytes(q.pmtu);
      if (h.payload_length != expected_length) return 0;
      if (is_first && is_last) return h.opcode == OP_READ_RESP_ONLY;
      if (is_first) return h.opcode == OP_READ_RESP_FIRST;
      if (is_last) return h.opcode == OP_READ_RESP_LAST || h.opcode == OP_READ_RESP_ONLY;
      return h.opcode == OP_READ_RESP_FIRST || h.opcode == OP_READ_RESP_MIDDLE;
    endfunction

    // The timer scan raised an event for the QP; it counts only past its deadline
    function void on_timer(int qpn, bit rnr, longint cycle);
      m_qp q;
      q = get(qpn);
      if (!q.armed || q.armed_rnr != rnr || tick_of(cycle) < q.deadline) return;
      q.timer_fires++;
      if (!(q.state == QPS_RTS || q.state == QPS_SQD) || q.failed) begin
        q.armed = 0;
        return;
      end
      if (!rnr) begin
        if (q.una == q.next_psn) begin
          q.armed = 0;
          return;
        end
        counters[CNT_TIMEOUTS]++;
        q.pending = 0;
        if (rewind(q, REWIND_TIMEOUT, q.una, 0, 1)) begin
          foreach (q.wq[i]) q.wq[i].bound = 0;
          timer_restart(q, cycle);
        end
      end else begin
        q.rnr_wait = 0;
        void'(rewind(q, REWIND_RNR, q.rewind_psn, 0, 0));
        timer_restart(q, cycle);
      end
    endfunction

    // Latest tick by which an armed timer must have fired
    function bit timer_overdue(m_qp q, longint cycle);
      return q.armed && tick_of(cycle) > q.deadline + 3;
    endfunction

  endclass

endpackage
