// Scheduler stand-in, lossy link and responder for the tracker testbench
package tb_retx_peer_pkg;
  import rcz_pkg::*;

  localparam int PsnMask = (1 << 24) - 1;
  localparam int PsnHalf = 1 << 23;
  localparam int Slots = POOL_SLOTS;

  // A posted or started WQE as the scheduler knows it
  class p_wqe;
    int     wqe_idx;
    int     opcode;  // 0 Send, 1 Write, 2 Read
    longint length;
    int     packets;
    int     first;
    int     slot;
    longint local_addr;
    bit     announced;

    function int last();
      return (first + packets - 1) & PsnMask;
    endfunction
  endclass

  // A request packet on the wire
  typedef struct {
    longint due;
    int     psn;
    int     opcode;      // 0 Send, 1 Write, 2 Read
    bit     msg_first;
    bit     msg_last;
    int     read_last;
    int     wqe_first;
    longint wqe_length;
  } req_pkt_t;

  typedef struct {
    longint      due;
    rx_rsp_hdr_t hdr;
  } rsp_pkt_t;

  class peer_qp;
    int qpn;
    int gen;
    int pmtu_code;
    int sq_log_size;
    int depth;

    // Workload
    int to_post;
    int mix_read;
    int mix_send;
    int max_packets;
    p_wqe posted[$];
    p_wqe ring[$];
    int next_psn;
    int next_idx;
    int send_psn;
    int rebinds_waiting;
    bit stopped;
    // In SQD the scheduler starts no new WQE
    bit sqd;
    int completed_ok;
    int completed_err;
    int started;
    int flush_handed;
    bit host_err_once;
    int bind_epoch;
    // Give-back requests per 10,000 cycles, as a scheduler sends them for a stopped QP
    int give_back_rate;
    int give_backs;

    // Responder
    int epsn;
    bit silent;
    int msn;
    int credit_code;
    int rnr_give;
    int rnr_code;
    bit responder_dead;
    int err_nak_psn;
    int err_nak_code;
    bit ack_pending;
    int ack_every;
    int since_ack;

    // Link
    req_pkt_t req_link[$];
    rsp_pkt_t rsp_link[$];
    longint req_tail;
    longint rsp_tail;
    int link_delay;

    // Losses: one-shot drops by PSN, plus random rates in percent
    int drop_req[int];
    int drop_read_rsp[int];
    int drop_ack[int];
    bit drop_all_req;
    int loss_req;
    int loss_rsp;

    function int pmtu_bytes();
      return 1 << (pmtu_code + 7);
    endfunction
  endclass

  class peer;
    peer_qp qps[int];
    wqe_start_t start_out[$];
    int start_qpn[$];
    rx_rsp_hdr_t rsp_out[$];
    qp_cfg_t cfg_out[$];
    longint slot_addr[Slots];
    bit slot_busy[Slots];
    int slots_free;
    int errors;
    int seed;

    function new();
      foreach (slot_busy[i]) slot_busy[i] = 0;
      slots_free = Slots;
    endfunction

    static function int pm(longint value);
      return int'(value & PsnMask);
    endfunction

    static function bit psn_before(int a, int b);
      return pm(a - b) >= PsnHalf;
    endfunction

    function void fail(string text);
      errors++;
      $display("PEER ERROR: %s", text);
    endfunction

    function int alloc_slot();
      for (int i = 0; i < Slots; i++) begin
        int s;
        s = (i + $urandom_range(0, Slots - 1)) % Slots;
        if (!slot_busy[s]) begin
          slot_busy[s] = 1;
          slots_free--;
          slot_addr[s] = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_FFC0;
          return s;
        end
      end
      fail("pool slots exhausted");
      return 0;
    endfunction

    // Bind a slot to a WQE's buffer
    function int bind_slot(longint local_addr);
      int s;
      s = alloc_slot();
      slot_addr[s] = local_addr;
      return s;
    endfunction

    function peer_qp add_qp(int qpn, int gen, int sq_psn, int pmtu_code, int sq_log_size,
                            int depth);
      peer_qp p = new();
      p.qpn = qpn;
      p.gen = gen;
      p.pmtu_code = pmtu_code;
      p.sq_log_size = sq_log_size;
      p.depth = depth;
      p.next_psn = sq_psn;
      p.send_psn = sq_psn;
      p.epsn = sq_psn;
      p.msn = 0;
      p.credit_code = 16;
      p.ack_every = 1;
      p.link_delay = 4;
      p.err_nak_psn = -1;
      p.max_packets = 4;
      qps[qpn] = p;
      return p;
    endfunction

    // Post count WQEs of random kinds
    function void post(peer_qp p, int count);
      for (int i = 0; i < count; i++) begin
        p_wqe w = new();
        int   kind;
        int   packets;
        kind = $urandom_range(0, 99);
        w.opcode = (kind < p.mix_read) ? 2 : (kind < p.mix_read + p.mix_send) ? 0 : 1;
        packets = $urandom_range(1, p.max_packets);
        w.length = longint'(packets - 1) * p.pmtu_bytes() + $urandom_range(1, p.pmtu_bytes());
        if ($urandom_range(0, 19) == 0) w.length = 0;
        w.packets = (w.length == 0) ? 1 : int'((w.length + p.pmtu_bytes() - 1) / p.pmtu_bytes());
        w.local_addr = {$urandom, $urandom} & 64'h0000_7FFF_FFFF_F000;
        w.wqe_idx = p.next_idx;
        p.next_idx = (p.next_idx + 1) & 16'hffff;
        p.posted.push_back(w);
      end
    endfunction

    // Post one WQE of a given kind and length
    function p_wqe post_one(peer_qp p, int opcode, longint length);
      p_wqe w = new();
      w.opcode = opcode;
      w.length = length;
      w.packets = (length == 0) ? 1 : int'((length + p.pmtu_bytes() - 1) / p.pmtu_bytes());
      w.local_addr = {$urandom, $urandom} & 64'h0000_7FFF_FFFF_F000;
      w.wqe_idx = p.next_idx;
      p.next_idx = (p.next_idx + 1) & 16'hffff;
      p.posted.push_back(w);
      return w;
    endfunction

    // Start up to four posted WQEs while the ring has room, with at most 16 Reads started and
    // not complete, as max_rd_atomic allows
    function void start_some(peer_qp p, int limit);
      wqe_start_t s;
      int room;
      int count;
      int reads;
      reads = 0;
      foreach (p.ring[i]) if (p.ring[i].opcode == 2) reads++;
      room  = p.depth - p.ring.size();
      count = $urandom_range(1, 4);
      if (count > limit) count = limit;
      if (count > room) count = room;
      if (count > p.posted.size()) count = p.posted.size();
      // Keep a reserve for the re-binds after RNR waits and timeouts
      if (count > slots_free - 64) count = slots_free - 64;
      for (int e = 0; e < count; e++) begin
        if (p.posted[e].opcode == 2) reads++;
        if (reads > 16) count = e;
      end
      if (count <= 0) return;
      s = '0;
      s.qpn = p.qpn;
      s.gen = p.gen;
      s.bind_epoch = epoch_t'(p.bind_epoch);
      s.count = 3'(count);
      for (int e = 0; e < count; e++) begin
        p_wqe w;
        w = p.posted.pop_front();
        w.first = p.next_psn;
        p.next_psn = pm(p.next_psn + w.packets);
        w.slot = bind_slot(w.local_addr);
        s.entries[e].slot = slot_t'(w.slot);
        s.entries[e].wqe_idx = wqe_idx_t'(w.wqe_idx);
        s.entries[e].first_psn = wire_psn_t'(w.first);
        s.entries[e].packets = 24'(w.packets);
        s.entries[e].opcode = (w.opcode == 2) ? WQE_OP_READ : (w.opcode == 0) ? WQE_OP_SEND :
            WQE_OP_WRITE;
        s.entries[e].length = len_t'(w.length);
        s.entries[e].local_addr = addr_t'(w.local_addr);
        p.ring.push_back(w);
        p.started++;
      end
      start_out.push_back(s);
      start_qpn.push_back(p.qpn);
    endfunction

    // The tracker took a start, flush or rebind event
    function void on_start_taken(wqe_start_t s);
      peer_qp p;
      if (!qps.exists(int'(s.qpn))) return;
      p = qps[int'(s.qpn)];
      if (s.gen != p.gen) return;
      if (s.rebind) begin
        if (p.rebinds_waiting > 0) p.rebinds_waiting--;
        return;
      end
      if (s.flush) return;
      for (int e = 0; e < int'(s.count); e++) begin
        foreach (p.ring[i]) begin
          if (p.ring[i].wqe_idx == int'(s.entries[e].wqe_idx)) p.ring[i].announced = 1;
        end
      end
    endfunction

    // WQE holding a PSN in the scheduler's ring mirror
    function int holding(peer_qp p, int psn);
      foreach (p.ring[i]) begin
        if (!psn_before(psn, p.ring[i].first) && !psn_before(p.ring[i].last(), psn)) return i;
      end
      return -1;
    endfunction

    // Send one request packet of the QP
    function void transmit(peer_qp p, longint cycle);
      int w;
      req_pkt_t k;
      bit drop;
      if (p.send_psn == p.next_psn || p.rebinds_waiting > 0 || p.stopped) return;
      w = holding(p, p.send_psn);
      if (w < 0) begin
        // A rewind that completions overtook: the send position jumps forward, past the newest
        // WQE once every started WQE has completed
        if (p.ring.size() == 0 && psn_before(p.send_psn, p.next_psn)) begin
          p.send_psn = p.next_psn;
          return;
        end
        if (p.ring.size() == 0 || !psn_before(p.send_psn, p.ring[0].first)) begin
          fail($sformatf("qp %0d send position %0h outside the ring", p.qpn, p.send_psn));
          p.send_psn = p.next_psn;
          return;
        end
        p.send_psn = p.ring[0].first;
        w = 0;
      end
      if (!p.ring[w].announced) return;
      k.psn = p.send_psn;
      k.opcode = p.ring[w].opcode;
      k.msg_first = p.send_psn == p.ring[w].first;
      k.msg_last = p.send_psn == p.ring[w].last();
      k.read_last = p.ring[w].last();
      k.wqe_first = p.ring[w].first;
      k.wqe_length = p.ring[w].length;
      if (k.opcode == 2) begin
        p.send_psn = pm(p.ring[w].last() + 1);
      end else begin
        p.send_psn = pm(p.send_psn + 1);
      end
      drop = p.drop_all_req || (p.loss_req > 0 && $urandom_range(0, 99) < p.loss_req);
      if (p.drop_req.exists(k.psn) && p.drop_req[k.psn] > 0) begin
        p.drop_req[k.psn]--;
        drop = 1;
      end
      if (drop) return;
      p.req_tail = (p.req_tail > cycle + p.link_delay) ? p.req_tail : cycle + p.link_delay;
      k.due = p.req_tail + $urandom_range(0, 2);
      p.req_tail = k.due;
      p.req_link.push_back(k);
    endfunction

    // Queue a response towards the tracker
    function void respond(peer_qp p, rx_rsp_hdr_t h, longint cycle);
      rsp_pkt_t r;
      p.rsp_tail = (p.rsp_tail > cycle + p.link_delay) ? p.rsp_tail : cycle + p.link_delay;
      r.due = p.rsp_tail + $urandom_range(0, 2);
      p.rsp_tail = r.due;
      r.hdr = h;
      p.rsp_link.push_back(r);
    endfunction

    function rx_rsp_hdr_t base_hdr(peer_qp p);
      rx_rsp_hdr_t h;
      h = '0;
      h.qpn = p.qpn;
      h.gen = p.gen;
      h.msn = msn_t'(p.msn);
      return h;
    endfunction

    function void send_ack(peer_qp p, longint cycle);
      rx_rsp_hdr_t h;
      int psn;
      psn = pm(p.epsn - 1);
      p.ack_pending = 0;
      p.since_ack = 0;
      if (p.drop_ack.exists(psn) && p.drop_ack[psn] > 0) begin
        p.drop_ack[psn]--;
        return;
      end
      if (p.loss_rsp > 0 && $urandom_range(0, 99) < p.loss_rsp) return;
      h = base_hdr(p);
      h.opcode = OP_ACKNOWLEDGE;
      h.psn = wire_psn_t'(psn);
      h.syndrome = {AETH_ACK, 5'(p.credit_code)};
      respond(p, h, cycle);
    endfunction

    function void send_nak(peer_qp p, logic [7:0] syndrome, int psn, longint cycle);
      rx_rsp_hdr_t h;
      h = base_hdr(p);
      h.opcode = OP_ACKNOWLEDGE;
      h.psn = wire_psn_t'(psn);
      h.syndrome = syndrome;
      respond(p, h, cycle);
    endfunction

    // Read responses from psn to the Read's last PSN
    function void read_responses(peer_qp p, req_pkt_t k, longint cycle);
      int count;
      count = pm(k.read_last - k.psn) + 1;
      for (int i = 0; i < count; i++) begin
        rx_rsp_hdr_t h;
        int psn;
        longint rest;
        psn = pm(k.psn + i);
        h = base_hdr(p);
        h.psn = wire_psn_t'(psn);
        if (count == 1) h.opcode = OP_READ_RESP_ONLY;
        else if (i == 0) h.opcode = OP_READ_RESP_FIRST;
        else if (i == count - 1) h.opcode = OP_READ_RESP_LAST;
        else h.opcode = OP_READ_RESP_MIDDLE;
        rest = k.wqe_length - longint'(pm(psn - k.wqe_first)) * p.pmtu_bytes();
        h.payload_length = pkt_len_t'((i == count - 1) ? rest : p.pmtu_bytes());
        if (opcode_has_aeth(h.opcode)) begin
          h.syndrome = {AETH_ACK, 5'(p.credit_code)};
        end else begin
          h.msn = '0;
        end
        if (p.drop_read_rsp.exists(psn) && p.drop_read_rsp[psn] > 0) begin
          p.drop_read_rsp[psn]--;
          continue;
        end
        if (p.loss_rsp > 0 && $urandom_range(0, 99) < p.loss_rsp) continue;
        respond(p, h, cycle);
      end
    endfunction

    // RC responder: PSN check, one NAK per gap, RNR, duplicate Read replay
    function void responder(peer_qp p, req_pkt_t k, longint cycle);
      if (p.responder_dead) return;
      if (k.psn == p.epsn) begin
        p.silent = 0;
        if (k.psn == p.err_nak_psn) begin
          if (p.ack_pending) send_ack(p, cycle);
          send_nak(p, {AETH_NAK, 5'(p.err_nak_code)}, k.psn, cycle);
          p.responder_dead = 1;
          return;
        end
        if (k.opcode == 0 && k.msg_first && p.rnr_give > 0) begin
          p.rnr_give--;
          if (p.ack_pending) send_ack(p, cycle);
          send_nak(p, {AETH_RNR_NAK, 5'(p.rnr_code)}, k.psn, cycle);
          p.silent = 1;
          return;
        end
        if (k.opcode == 2) begin
          if (p.ack_pending) send_ack(p, cycle);
          p.msn++;
          p.epsn = pm(k.read_last + 1);
          read_responses(p, k, cycle);
          return;
        end
        p.epsn = pm(p.epsn + 1);
        if (k.msg_last) p.msn++;
        p.ack_pending = 1;
        p.since_ack++;
        if (p.since_ack >= p.ack_every) send_ack(p, cycle);
      end else if (psn_before(k.psn, p.epsn)) begin
        if (k.opcode == 2) begin
          if (p.ack_pending) send_ack(p, cycle);
          read_responses(p, k, cycle);
        end else begin
          p.ack_pending = 1;
          send_ack(p, cycle);
        end
      end else if (!p.silent) begin
        if (p.ack_pending) send_ack(p, cycle);
        send_nak(p, {AETH_NAK, 5'(NAK_PSN_SEQ_ERR)}, p.epsn, cycle);
        p.silent = 1;
      end
    endfunction

    // One cycle of every QP
    function void step(longint cycle, int start_budget);
      foreach (qps[qpn]) begin
        peer_qp p;
        p = qps[qpn];
        if (p.to_post > 0 && p.posted.size() < 8) begin
          post(p, 1);
          p.to_post--;
        end
        if (!p.stopped && !p.sqd && p.rebinds_waiting == 0 && p.posted.size() != 0 &&
            p.ring.size() < p.depth && start_out.size() < start_budget) begin
          start_some(p, 4);
        end
        if (!p.stopped && p.give_back_rate > 0 && p.ring.size() != 0 &&
            $urandom_range(0, 9999) < p.give_back_rate) begin
          wqe_start_t s;
          s = '0;
          s.qpn = p.qpn;
          s.gen = p.gen;
          s.bind_epoch = epoch_t'(p.bind_epoch);
          s.give_back = 1;
          start_out.push_back(s);
          start_qpn.push_back(p.qpn);
          p.give_backs++;
        end
        transmit(p, cycle);
        while (p.req_link.size() != 0 && p.req_link[0].due <= cycle) begin
          req_pkt_t k;
          k = p.req_link.pop_front();
          responder(p, k, cycle);
        end
        if (p.ack_pending && $urandom_range(0, 7) == 0) send_ack(p, cycle);
        while (p.rsp_link.size() != 0 && p.rsp_link[0].due <= cycle) begin
          rsp_pkt_t r;
          r = p.rsp_link.pop_front();
          rsp_out.push_back(r.hdr);
        end
      end
    endfunction

    function void free_slot(int slot);
      if (slot_busy[slot]) slots_free++;
      slot_busy[slot] = 0;
    endfunction

    // Tracker completion
    function void on_completion(completion_t c);
      peer_qp p;
      if (!qps.exists(int'(c.qpn))) return;
      p = qps[int'(c.qpn)];
      if (c.gen != p.gen) return;
      if (p.ring.size() != 0 &&
          (p.ring[0].wqe_idx & ((1 << p.sq_log_size) - 1)) == int'(c.wqe_idx)) begin
        free_slot(p.ring[0].slot);
        void'(p.ring.pop_front());
      end else begin
        p.flush_handed--;
      end
      if (c.status == WC_SUCCESS) p.completed_ok++;
      else begin
        p.completed_err++;
        p.stopped = 1;
      end
    endfunction

    // Tracker rewind: resend from the PSN; after RNR wait or a timeout re-bind the slots
    function void on_rewind(rewind_t r);
      peer_qp p;
      int from;
      if (!qps.exists(int'(r.qpn))) return;
      p = qps[int'(r.qpn)];
      if (r.gen != p.gen) return;
      if (!r.give_back) p.send_psn = int'(r.psn);
      p.bind_epoch = int'(r.bind_epoch);
      if (r.release_slots) begin
        from = -1;
        foreach (p.ring[i]) if (p.ring[i].wqe_idx == int'(r.wqe_idx)) from = i;
        // The named WQE may have completed since; every later one still lost its slot. A
        // give-back takes every slot, and this stand-in fetches the WQEs again at once.
        if (from < 0 || r.give_back) from = 0;
        for (int i = from; i < p.ring.size(); i += 4) begin
          wqe_start_t s;
          s = '0;
          s.qpn = p.qpn;
          s.gen = p.gen;
          s.bind_epoch = epoch_t'(p.bind_epoch);
          s.rebind = 1;
          for (int e = 0; e < 4 && i + e < p.ring.size(); e++) begin
            free_slot(p.ring[i+e].slot);
            p.ring[i+e].slot = bind_slot(p.ring[i+e].local_addr);
            s.entries[e].slot = slot_t'(p.ring[i+e].slot);
            s.entries[e].wqe_idx = wqe_idx_t'(p.ring[i+e].wqe_idx);
            s.count = 3'(e + 1);
          end
          start_out.push_back(s);
          start_qpn.push_back(p.qpn);
          p.rebinds_waiting++;
        end
      end
    endfunction

    // Ring flushed: hand over every WQE that never started
    function void on_flushed(int qpn, int gen);
      peer_qp p;
      if (!qps.exists(qpn)) return;
      p = qps[qpn];
      if (gen != p.gen) return;
      p.stopped = 1;
      p.to_post = 0;
      while (p.posted.size() != 0) begin
        wqe_start_t s;
        s = '0;
        s.qpn = p.qpn;
        s.gen = p.gen;
        s.bind_epoch = epoch_t'(p.bind_epoch);
        s.flush = 1;
        s.flush_status = WC_WR_FLUSH_ERR;
        if (p.host_err_once) begin
          s.flush_status  = WC_HOST_ERR;
          p.host_err_once = 0;
        end
        for (int e = 0; e < 4 && p.posted.size() != 0; e++) begin
          p_wqe w;
          w = p.posted.pop_front();
          s.entries[e].wqe_idx = wqe_idx_t'(w.wqe_idx);
          s.count = 3'(e + 1);
          p.flush_handed++;
          if (s.flush_status == WC_HOST_ERR) break;
        end
        start_out.push_back(s);
        start_qpn.push_back(p.qpn);
      end
    endfunction

    function bit idle();
      if (start_out.size() != 0 || rsp_out.size() != 0) return 0;
      foreach (qps[qpn]) begin
        if (qps[qpn].req_link.size() != 0 || qps[qpn].rsp_link.size() != 0) return 0;
      end
      return 1;
    endfunction

  endclass

endpackage
