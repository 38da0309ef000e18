// Tests of the WQE pool give-back review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_pool_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // Helpers of the give-back review tests
  class rcz_tb_give_back_test extends rcz_tb_review_test;
    localparam int unsigned PoolSlots = 256;
    localparam int unsigned Batch = 16;
    localparam int unsigned ReadLatency = 10;

    function new(string test_name);
      super.new(test_name);
    endfunction

    // A QP whose peer is in ERR and whose ACK timeout is off
    task silent_pair(int unsigned sq_log, output pair_t pair);
      qp_attr_t attr = attributes(3'd1, random_psn());
      attr.timeout = 5'd0;
      setup_pair(attr, attributes(3'd1, random_psn()), sq_log, 5, pair);
      to_state(1, pair.qpn[1], QPS_ERR);
    endtask

    // Start watching the first line of each of a QP's SQ entries
    function void watch_sq(pair_t pair, int unsigned count);
      for (int unsigned n = 0; n < count; n++) env.mem_watch_read(0, sq_slot(0, pair, n));
    endfunction

    // Reads of one watched SQ entry since its watch began
    function int unsigned reads_of(pair_t pair, int unsigned index);
      int unsigned n = 0;
      while (env.mem_read_cycle(0, sq_slot(0, pair, index), n + 1) != 0) n++;
      return n;
    endfunction

    // Watched SQ entries read at least once, and reads of them beyond the first
    function void sq_reads(pair_t pair, int unsigned posted, output int unsigned entries,
                           output int unsigned again);
      int unsigned n;
      entries = 0;
      again   = 0;
      for (int unsigned k = 0; k < posted; k++) begin
        n = reads_of(pair, k);
        if (n > 0) entries++;
        if (n > 1) again += n - 1;
      end
    endfunction

    // WQEs read a second time, with the cycles of the first and the last such read
    function void note_second_reads(pair_t pair, int unsigned posted);
      int first_wqe = -1;
      int last_wqe = -1;
      int unsigned earliest = 0;
      int unsigned latest = 0;
      int unsigned at;
      for (int unsigned k = 0; k < posted; k++) begin
        at = env.mem_read_cycle(0, sq_slot(0, pair, k), 2);
        if (at == 0) continue;
        if (first_wqe < 0) first_wqe = int'(k);
        last_wqe = int'(k);
        if (earliest == 0 || at < earliest) earliest = at;
        if (at > latest) latest = at;
      end
      if (first_wqe >= 0)
        tb_note($sformatf(
                "%s: qpn %0d WQEs %0d to %0d read a second time, from cycle %0d to %0d",
                name,
                pair.qpn[0],
                first_wqe,
                last_wqe,
                earliest,
                latest
                ));
    endfunction

    function void note_reads(pair_t pair, string who, int unsigned posted);
      int unsigned entries;
      int unsigned again;
      sq_reads(pair, posted, entries, again);
      tb_note($sformatf(
              "%s: QP %s (qpn %0d) at cycle %0d: %0d of %0d WQEs read, %0d reads again, %0d request frames",
              name,
              who,
              pair.qpn[0],
              env.cycle(),
              entries,
              posted,
              again,
              requests_sent(
                  0, pair
              )
              ));
    endfunction

    // Post 64-byte inline Writes and ring
    task post_writes(pair_t pair, int unsigned count);
      for (int unsigned n = 0; n < count; n++) post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      ring(0, pair);
    endtask

    function int unsigned sq_log_for(int unsigned count);
      int unsigned log_size = 4;
      while ((1 << log_size) < count) log_size++;
      return log_size;
    endfunction
  endclass

  // Silent QPs whose ACK timeouts are off each post WQE_INFLIGHT + 16 Writes, so each parks at
  // its ring holding its started WQEs and one batch ahead, which it keeps ("WQE pool" in the
  // interface specification). ceil(256 / (WQE_INFLIGHT + 16)) of them, 8 at the default, hold
  // the whole pool. Another QP, whose peer answers, then posts eight Writes and must complete
  // ("Ordering", every posted WQE completes exactly once). +silent_qps=N sets the count.
  class test_give_back_silent_fill extends rcz_tb_give_back_test;
    localparam int unsigned HealthyWrites = 8;
    localparam int unsigned HealthyLimit = 5000;
    localparam int unsigned SettleWait = 3000;
    pair_t silent[$];

    function new();
      super.new("give_back_silent_fill");
    endfunction

    virtual task run();
      int unsigned per_qp = env.wqe_inflight + Batch;
      int unsigned count = (PoolSlots + per_qp - 1) / per_qp;
      qp_attr_t attr_healthy = attributes(3'd1, random_psn());
      pair_t pair;
      pair_t healthy;
      int indices[$];
      int unsigned took;
      int value;
      if ($value$plusargs("silent_qps=%d", value)) count = value;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      tb_note($sformatf(
              "%s: %0d silent QPs with %0d Writes each, %0d slots at most",
              name,
              count,
              per_qp,
              count * per_qp
              ));

      // The silent QPs fetch and start one after another, with no QP waiting for slots
      for (int unsigned i = 0; i < count; i++) begin
        silent_pair(sq_log_for(per_qp), pair);
        silent.push_back(pair);
        watch_sq(pair, per_qp);
      end
      attr_healthy.timeout = 5'd3;
      setup_pair(attr_healthy, attributes(3'd1, random_psn()), 5, 5, healthy);
      foreach (silent[i]) begin
        post_writes(silent[i], per_qp);
        env.wait_cycles(400);
      end
      env.wait_cycles(SettleWait);
      foreach (silent[i]) note_reads(silent[i], $sformatf("S%0d", i), per_qp);

      // The healthy QP must get slots
      tb_note($sformatf(
              "%s: QP C (qpn %0d) posts %0d Writes at cycle %0d, limit %0d cycles",
              name,
              healthy.qpn[0],
              HealthyWrites,
              env.cycle(),
              HealthyLimit
              ));
      post_writes(healthy, HealthyWrites);
      indices.push_back(count);
      wait_pairs({name, " QP C"}, 0, indices, HealthyLimit, took);
      foreach (silent[i]) note_reads(silent[i], $sformatf("S%0d", i), per_qp);

      // The silent QPs flush, which frees the pool in any case
      tb_note($sformatf("%s: silent QPs to ERR at cycle %0d", name, env.cycle()));
      foreach (silent[i]) to_state(0, silent[i].qpn[0], QPS_ERR);
      wait_complete(name);
      foreach (silent[i]) expect_status(0, silent[i], $sformatf("S%0d", i), 0, per_qp,
                                        WC_WR_FLUSH_ERR);
      expect_status(0, healthy, "C", 0, HealthyWrites, WC_SUCCESS);
    endtask
  endclass

  // A silent QP with its ACK timeout off fetches 240 of 250 Writes with no QP waiting. QP C,
  // whose peer answers, then posts Writes in rounds of 48, more than the pool has free, so C
  // waits for slots and A gives back its WQEs not started. "WQE pool" in the interface
  // specification lets A read at most 16 of them again while its limit holds, which it does
  // here for good, so at most one batch of A's SQ entries may be read a second time.
  class test_give_back_reread_parked extends rcz_tb_give_back_test;
    localparam int unsigned FirstWrites = 250;
    localparam int unsigned RoundWrites = 48;
    localparam int unsigned Rounds = 4;
    localparam int unsigned RoundLimit = 10000;
    localparam int unsigned RoundGap = 2000;

    function new();
      super.new("give_back_reread_parked");
    endfunction

    virtual task run();
      qp_attr_t attr_healthy = attributes(3'd1, random_psn());
      pair_t first;
      pair_t healthy;
      int indices[$];
      int unsigned took;
      int unsigned entries;
      int unsigned again;
      int unsigned again_before;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      silent_pair(8, first);
      attr_healthy.timeout = 5'd3;
      setup_pair(attr_healthy, attributes(3'd1, random_psn()), 6, 5, healthy);
      note_pair(first);
      note_pair(healthy);
      watch_sq(first, FirstWrites);

      // A fetches alone
      post_writes(first, FirstWrites);
      env.wait_cycles(3000);
      note_reads(first, "A", FirstWrites);

      // Rounds of C, each after A has had time to fetch again
      indices.push_back(1);
      for (int unsigned round = 0; round < Rounds; round++) begin
        sq_reads(first, FirstWrites, entries, again_before);
        tb_note($sformatf("%s: round %0d: C posts %0d Writes at cycle %0d", name, round,
                          RoundWrites, env.cycle()));
        post_writes(healthy, RoundWrites);
        wait_pairs($sformatf("%s round %0d QP C", name, round), 0, indices, RoundLimit, took);
        env.wait_cycles(RoundGap);
        sq_reads(first, FirstWrites, entries, again);
        tb_note($sformatf(
                "%s: round %0d: A's SQ read again %0d times in the round, %0d in all",
                name,
                round,
                again - again_before,
                again
                ));
      end
      note_reads(first, "A", FirstWrites);
      note_second_reads(first, FirstWrites);
      sq_reads(first, FirstWrites, entries, again);
      tb_check(again <= Batch, $sformatf(
               "%s: %0d reads of A's SQ entries again while A's ring limit never lifted, at most %0d allowed",
               name,
               again,
               Batch
               ));
      to_state(0, first.qpn[0], QPS_ERR);
      wait_complete(name);
      expect_status(0, first, "A", 0, FirstWrites, WC_WR_FLUSH_ERR);
      expect_status(0, healthy, "C", 0, Rounds * RoundWrites, WC_SUCCESS);
    endtask
  endclass

  // QP A, whose peer is silent and whose ACK timeout is off, parks at its full ring and goes on
  // the give-back list, with no QP ever waiting for slots, so the list is never popped. A is
  // then moved into RST and connected again, over and over, more times than the list has
  // entries (NUM_QP). The list holds each QP at most once, so it must never overflow. At the
  // end two QPs fill the pool and a third one waits, so the list is popped.
  class test_give_back_reset_list extends rcz_tb_give_back_test;
    localparam int unsigned HealthyLimit = 5000;
    int unsigned rounds;

    function new();
      super.new("give_back_reset_list");
    endfunction

    // A from RST back to RTS towards its silent peer
    task reconnect(pair_t pair, qp_attr_t attr);
      qp_attr_t local_attr = attr;
      local_attr.dmac = env.sw[1].mac;
      local_attr.dip = env.sw[1].ip;
      local_attr.dest_qpn = pair.qpn[1];
      local_attr.rq_psn = random_psn();
      local_attr.sq_psn = random_psn();
      env.model.connect(0, pair.qpn[0], pair.qpn[1]);
      bring_to_rtr(env.sw[0], pair.qpn[0], local_attr);
      env.sw[0].modify_ok(pair.qpn[0], RTS_MASK, QPS_RTS, local_attr);
    endtask

    virtual task run();
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      qp_attr_t attr_healthy = attributes(3'd1, random_psn());
      pair_t a;
      pair_t healthy;
      pair_t first;
      pair_t second;
      int indices[$];
      int unsigned took;
      int value;
      rounds = env.num_qp + 8;
      if ($value$plusargs("reset_rounds=%d", value)) rounds = value;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_a.timeout = 5'd0;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 6, 5, a);
      to_state(1, a.qpn[1], QPS_ERR);
      attr_healthy.timeout = 5'd3;
      setup_pair(attr_healthy, attributes(3'd1, random_psn()), 6, 5, healthy);
      note_pair(a);
      note_pair(healthy);
      indices.push_back(1);
      tb_note($sformatf("%s: %0d rounds through RST", name, rounds));

      for (int unsigned round = 0; round < rounds; round++) begin
        // A fills its ring, and a Write of C ends the segmenter's hold so A parks
        post_writes(a, env.wqe_inflight + 1);
        env.wait_cycles(200);
        post_writes(healthy, 1);
        wait_pairs($sformatf("%s round %0d QP C", name, round), 0, indices, HealthyLimit, took);
        env.wait_cycles(50);
        to_state(0, a.qpn[0], QPS_RST);
        reconnect(a, attr_a);
        if (round % 16 == 15) env.sw[0].drain_events();
        if (round % 64 == 63)
          tb_note($sformatf("%s: %0d rounds done at cycle %0d", name, round + 1, env.cycle()));
      end

      // Two silent QPs fill the pool and C waits, so the list is popped
      silent_pair(8, first);
      silent_pair(6, second);
      post_writes(first, 250);
      env.wait_cycles(3000);
      post_writes(second, 32);
      env.wait_cycles(3000);
      post_writes(healthy, 8);
      wait_pairs({name, " QP C after the rounds"}, 0, indices, HealthyLimit, took);
      to_state(0, a.qpn[0], QPS_ERR);
      to_state(0, first.qpn[0], QPS_ERR);
      to_state(0, second.qpn[0], QPS_ERR);
      wait_complete(name);
    endtask
  endclass

  // QP A, whose ACK timeout is off, has its requests held on the link, so it parks at its ring
  // after fetching WQEs 0 to 239 with no QP waiting. The read of the batch holding WQE 226 is
  // held by the host for 3,000 cycles and returns SLVERR on that WQE. QP C then waits for
  // slots, so A gives back its WQEs not started, that batch in flight included. Once the read
  // has landed the link lets A's requests through and A goes on. "Host errors" makes the
  // failed read of 226 take effect when 226 would start, whatever a second read returns: 226
  // completes with HOST_ERR, the WQEs after it flush, and those before it succeed unless
  // they were still in flight when 226 failed.
  class test_give_back_fetch_error extends rcz_tb_give_back_test;
    localparam int unsigned Writes = 250;
    localparam int unsigned Victim = 226;
    localparam int unsigned HoldCycles = 3000;
    localparam int unsigned HealthyWrites = 32;
    localparam int unsigned HealthyLimit = 5000;
    int arm;
    int read_hold;

    function new();
      super.new("give_back_fetch_error");
    endfunction

    virtual task run();
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      qp_attr_t attr_healthy = attributes(3'd1, random_psn());
      pair_t a;
      pair_t healthy;
      int link_hold;
      int indices[$];
      int unsigned took;
      int unsigned held_cycle;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_a.timeout = 5'd0;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 8, 5, a);
      attr_healthy.timeout = 5'd3;
      setup_pair(attr_healthy, attributes(3'd1, random_psn()), 6, 5, healthy);
      note_pair(a);
      note_pair(healthy);
      watch_sq(a, Writes);

      // A's requests wait on the link, and the first read of WQE 226 is held and fails
      link_hold = env.link_hold_rule(0, -1, a.qpn[1], -1, 1, -1);
      arm = env.mem_arm_read_beats(0, sq_slot(0, a, Victim), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      read_hold = env.mem_arm_read_hold(0, sq_slot(0, a, Victim), 1, HoldCycles);
      post_writes(a, Writes);
      predict(0, a, Victim, WC_HOST_ERR);
      env.wait_cycles(1500);
      held_cycle = env.mem_read_hold_fired(0, read_hold);
      note_reads(a, "A", Writes);
      if (held_cycle == 0) begin
        tb_fail($sformatf("%s: test setup: the read of WQE %0d was not issued", name, Victim));
        env.link_release(0, link_hold, 1'b0);
        return;
      end
      tb_note($sformatf("%s: read of WQE %0d held from cycle %0d", name, Victim, held_cycle));

      // C waits for slots while that read is in flight
      post_writes(healthy, HealthyWrites);
      indices.push_back(1);
      wait_pairs({name, " QP C"}, 0, indices, HealthyLimit, took);
      note_reads(a, "A", Writes);
      tb_check(env.cycle() < held_cycle + HoldCycles, $sformatf(
               "%s: test setup: C completed only after the held read landed", name));

      // A goes on once the read has landed
      while (env.cycle() < held_cycle + HoldCycles + 200) env.wait_cycles(16);
      tb_note($sformatf("%s: A's requests released at cycle %0d", name, env.cycle()));
      env.link_release(0, link_hold, 1'b0);
      wait_complete(name);
      note_reads(a, "A", Writes);
      note_second_reads(a, Writes);
      tb_check(reads_of(a, Victim) >= 2, $sformatf(
               "%s: test setup: WQE %0d was not read again after the give-back", name, Victim));

      // The ring holds at most WQE_INFLIGHT WQEs started and not completed when 226 fails,
      // and "QP states" flushes those
      expect_status(0, a, "A", 0, Victim - env.wqe_inflight, WC_SUCCESS);
      for (int unsigned n = Victim - env.wqe_inflight; n < Victim; n++) begin
        rcz_ref_wqe wqe = model_wqe(0, a, n);
        tb_check(wqe != null && wqe.completed && wqe.status inside {WC_SUCCESS, WC_WR_FLUSH_ERR},
                 $sformatf("%s: A WQE %0d did not end with SUCCESS or WR_FLUSH_ERR", name, n));
      end
      expect_status(0, a, "A", Victim, 1, WC_HOST_ERR);
      expect_status(0, a, "A", Victim + 1, Writes - Victim - 1, WC_WR_FLUSH_ERR);
      expect_status(0, healthy, "C", 0, HealthyWrites, WC_SUCCESS);
      expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
    endtask

    virtual function void check_final();
      tb_check(env.mem_error_fired(0, arm), $sformatf(
               "%s: the read error of WQE %0d never fired", name, Victim));
    endfunction
  endclass

  // QP A sends 64-byte inline Writes as in the one-QP figure (host read latency 400, its peer
  // answering) and has fetched far ahead with no QP waiting. After 150 of A's Writes have
  // completed, QP C posts 48 Writes, more than the pool has free, and waits for slots. The
  // architecture's "WQE pool" says that a QP parking at its ring in normal traffic gives
  // nothing back and reads none of its WQEs again. The test reports A's Write frames per
  // 1,000 cycles and counts A's SQ entries read a second time.
  class test_give_back_busy_qp extends rcz_tb_give_back_test;
    localparam int unsigned BusyWrites = 1200;
    localparam int unsigned HealthyWrites = 48;
    localparam int unsigned HostLatency = 400;
    localparam int unsigned Window = 1000;

    function new();
      super.new("give_back_busy_qp");
    endfunction

    // A's Write frames that started in a span of cycles
    function int unsigned writes_in(pair_t pair, int unsigned from_cycle, int unsigned to_cycle);
      frame_q_t frames = frames_to(0, 1'b1, pair.qpn[1]);
      int unsigned count = 0;
      foreach (frames[i])
      if (frames[i].info.opcode <= OPC_READ_REQUEST && frames[i].first_cycle >= from_cycle &&
          frames[i].first_cycle < to_cycle)
        count++;
      return count;
    endfunction

    virtual task run();
      pair_t busy;
      pair_t healthy;
      int indices[$];
      int unsigned took;
      int unsigned start;
      int unsigned c_cycle;
      int unsigned end_cycle;
      int unsigned entries;
      int unsigned again;
      string rates = "";
      for (int side = 0; side < 2; side++) env.mem_fixed(side, HostLatency, 20);
      setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 11, 5, busy);
      setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 6, 5, healthy);
      note_pair(busy);
      note_pair(healthy);
      watch_sq(busy, BusyWrites);
      start = env.cycle();
      post_writes(busy, BusyWrites);
      while (env.model.qp(0, busy.qpn[0]).send_cqes < 150 && env.cycle() - start < 20000)
        env.wait_cycles(4);
      note_reads(busy, "A", BusyWrites);

      // C waits for slots beside the busy QP
      c_cycle = env.cycle();
      tb_note($sformatf("%s: C posts %0d Writes at cycle %0d", name, HealthyWrites, c_cycle));
      post_writes(healthy, HealthyWrites);
      indices.push_back(1);
      wait_pairs({name, " QP C"}, 0, indices, 20000, took);
      indices.delete();
      indices.push_back(0);
      wait_pairs({name, " QP A"}, 0, indices, 40000, took);
      end_cycle = env.cycle();
      for (int unsigned t = start; t < end_cycle; t += Window)
        rates = {rates, $sformatf(" %0d", writes_in(busy, t, t + Window))};
      tb_note($sformatf("%s: A's Write frames per %0d cycles from cycle %0d:%s", name, Window, start,
                        rates));
      note_reads(busy, "A", BusyWrites);
      note_second_reads(busy, BusyWrites);
      sq_reads(busy, BusyWrites, entries, again);
      tb_check(again == 0, $sformatf(
               "%s: %0d of A's SQ entries read again, although A parked at its ring only in normal traffic",
               name,
               again
               ));
      wait_complete(name);
    endtask
  endclass

  // A release of a stopped QP's chain meets its give-back walk. In each round QP A, whose peer
  // is silent, fetches 240 of 250 Writes with no QP waiting, then QP C posts 32 Writes and
  // waits for slots, so A gives back its 224 WQEs not started, one slot per cycle. At a delay
  // swept from 0 to 280 cycles after C's doorbell, A is modified into ERR, RST or SQD and back,
  // or rings its doorbell for four more Writes. In further rounds A's ACK timeout (code 1)
  // expires at a point swept across the walk, and a QP E whose first request the link drops and
  // whose others it holds gets them released at the swept delay, so a sequence NAK rewinds E
  // into its started WQEs while it gives back, and E must then complete all its Writes. Each
  // slot must be freed exactly once ("WQE pool" in the architecture), so after every round QP
  // D sends 64 Writes whose data the reference model checks.
  class test_give_back_release_race extends rcz_tb_give_back_test;
    localparam int unsigned Writes = 250;
    localparam int unsigned HealthyWrites = 32;
    localparam int unsigned CheckWrites = 64;
    localparam int unsigned RoundLimit = 20000;
    localparam int unsigned DelayStep = 40;
    localparam int unsigned DelaySteps = 8;
    pair_t a;
    pair_t healthy;
    pair_t check;
    qp_attr_t attr_a;

    function new();
      super.new("give_back_release_race");
    endfunction

    // A from RST back to RTS towards its silent peer, with an ACK timeout code
    task reconnect(bit [4:0] timeout);
      qp_attr_t local_attr = attr_a;
      local_attr.dmac = env.sw[1].mac;
      local_attr.dip = env.sw[1].ip;
      local_attr.dest_qpn = a.qpn[1];
      local_attr.rq_psn = random_psn();
      local_attr.sq_psn = random_psn();
      local_attr.timeout = timeout;
      local_attr.retry_cnt = 3'd7;
      env.model.connect(0, a.qpn[0], a.qpn[1]);
      bring_to_rtr(env.sw[0], a.qpn[0], local_attr);
      env.sw[0].modify_ok(a.qpn[0], RTS_MASK, QPS_RTS, local_attr);
    endtask

    // C and D complete, then A leaves for RST
    task end_round(string what);
      int indices[$];
      int unsigned took;
      indices.push_back(1);
      wait_pairs({what, " QP C"}, 0, indices, RoundLimit, took);
      post_writes(check, CheckWrites);
      indices.delete();
      indices.push_back(2);
      wait_pairs({what, " QP D"}, 0, indices, RoundLimit, took);
      to_state(0, a.qpn[0], QPS_ERR);
      wait_complete(what, RoundLimit);
      to_state(0, a.qpn[0], QPS_RST);
      env.sw[0].drain_events();
    endtask

    // E's first request is lost and the rest wait on the link until the delay after C's
    // doorbell has passed
    task nak_round(string what, int unsigned delay);
      qp_attr_t attr_e = attributes(3'd1, random_psn());
      pair_t e;
      int hold;
      int indices[$];
      int unsigned took;
      attr_e.timeout = 5'd0;
      setup_pair(attr_e, attributes(3'd1, random_psn()), 8, 5, e);
      void'(env.link_rule(0, LINK_DROP, -1, e.qpn[1], -1, 1, -1));
      hold = env.link_hold_rule(0, -1, e.qpn[1], -1, 2, -1);
      post_writes(e, Writes);
      env.wait_cycles(1500);
      post_writes(healthy, HealthyWrites);
      env.wait_cycles(delay);
      env.link_release(0, hold, 1'b0);
      indices.push_back(pairs.size() - 1);
      wait_pairs({what, " QP E"}, 0, indices, RoundLimit, took);
      indices.delete();
      indices.push_back(1);
      wait_pairs({what, " QP C"}, 0, indices, RoundLimit, took);
      post_writes(check, CheckWrites);
      indices.delete();
      indices.push_back(2);
      wait_pairs({what, " QP D"}, 0, indices, RoundLimit, took);
      expect_status(0, e, "E", 0, Writes, WC_SUCCESS);
    endtask

    virtual task run();
      qp_state_e actions[3] = '{QPS_ERR, QPS_RST, QPS_SQD};
      qp_attr_t attr = default_attributes();
      qp_state_e action;
      string what;
      int unsigned delay;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_a = attributes(3'd1, random_psn());
      attr_a.timeout = 5'd0;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 8, 5, a);
      to_state(1, a.qpn[1], QPS_ERR);
      to_state(0, a.qpn[0], QPS_RST);
      setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 6, 5, healthy);
      setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 7, 5, check);
      note_pair(a);
      note_pair(healthy);
      note_pair(check);

      // Modifies across the walk
      for (int step = 0; step < int'(DelaySteps); step++) begin
        foreach (actions[k]) begin
          action = actions[k];
          delay = step * DelayStep;
          what = $sformatf("%s %s at %0d", name, action.name(), delay);
          reconnect(5'd0);
          post_writes(a, Writes);
          env.wait_cycles(1500);
          post_writes(healthy, HealthyWrites);
          env.wait_cycles(delay);
          if (action == QPS_SQD) begin
            env.sw[0].modify_ok(a.qpn[0], MASK_STATE, QPS_SQD, attr);
            env.wait_cycles(300);
            env.sw[0].modify_ok(a.qpn[0], MASK_STATE, QPS_RTS, attr);
          end else to_state(0, a.qpn[0], action);
          end_round(what);
        end

        // A doorbell of A during the walk
        what = $sformatf("%s doorbell at %0d", name, delay);
        reconnect(5'd0);
        post_writes(a, Writes);
        env.wait_cycles(1500);
        post_writes(healthy, HealthyWrites);
        env.wait_cycles(delay);
        post_writes(a, 4);
        end_round(what);
      end

      // ACK timeouts across the walk: code 1 expires 4,096 to 6,144 cycles after A's first
      // packet, so C's doorbell is swept across that span
      for (int step = 0; step < int'(DelaySteps); step++) begin
        delay = 3900 + step * 320;
        what = $sformatf("%s timeout, C at %0d", name, delay);
        reconnect(5'd1);
        post_writes(a, Writes);
        env.wait_cycles(delay);
        post_writes(healthy, HealthyWrites);
        env.wait_cycles(3000);
        end_round(what);
      end

      // A sequence NAK during the walk
      for (int step = 0; step < int'(DelaySteps); step++) begin
        delay = step * DelayStep;
        nak_round($sformatf("%s NAK at %0d", name, delay), delay);
      end
      tb_note($sformatf("%s: %0d rounds done at cycle %0d", name, 6 * DelaySteps, env.cycle()));
    endtask
  endclass

  // QP A at PMTU 256, with its ACK timeout off and its requests held on the link, posts 40
  // Writes of P packets. With P = 10 the 64-PSN window stops A inside its newest started WQE,
  // WQE 6, and with P = 8 right after the last packet of WQE 7. QPs F and G, whose peers are
  // silent, then post 120 and 240 Writes, so G waits for slots, A and F give back their WQEs
  // not started, and G's fetches take the slots given back. The walk must leave the slot of A's
  // newest started WQE alone ("WQE pool" in the architecture), because once the link lets
  // A's requests through, A sends the rest of that WQE from it. Every Write of A must land
  // with its own data.
  class test_give_back_window_walk extends rcz_tb_give_back_test;
    localparam int unsigned Writes = 40;
    localparam int unsigned FirstFill = 120;
    localparam int unsigned SecondFill = 240;
    localparam int unsigned FillWait = 3000;
    localparam int unsigned RoundLimit = 40000;

    function new();
      super.new("give_back_window_walk");
    endfunction

    task round(int unsigned packets);
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      pair_t a;
      pair_t f;
      pair_t g;
      int hold;
      int indices[$];
      int unsigned took;
      int unsigned entries;
      int unsigned again;
      attr_a.timeout = 5'd0;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 6, 5, a);
      indices.push_back(pairs.size() - 1);
      silent_pair(7, f);
      silent_pair(8, g);
      note_pair(a);
      watch_sq(a, Writes);
      watch_sq(g, SecondFill);
      hold = env.link_hold_rule(0, -1, a.qpn[1], -1, 1, -1);
      for (int unsigned n = 0; n < Writes; n++) post_op(0, a, WQE_OP_WRITE, packets * a.pmtu);
      ring(0, a);
      env.wait_cycles(FillWait);
      tb_note($sformatf(
              "%s: %0d-packet Writes: A has sent %0d request frames at cycle %0d",
              name,
              packets,
              requests_sent(
                  0, a
              ),
              env.cycle()
              ));

      // F and G fill the pool, and G waits
      post_writes(f, FirstFill);
      env.wait_cycles(FillWait);
      post_writes(g, SecondFill);
      env.wait_cycles(FillWait);
      note_reads(a, "A", Writes);
      note_reads(g, "G", SecondFill);
      sq_reads(g, SecondFill, entries, again);
      tb_check(entries > PoolSlots - Writes - FirstFill, $sformatf(
               "%s: test setup: G read only %0d WQEs, so nothing was given back", name, entries));

      // A goes on from its newest started WQE
      env.link_release(0, hold, 1'b0);
      wait_pairs($sformatf("%s %0d-packet Writes QP A", name, packets), 0, indices, RoundLimit,
                 took);
      note_second_reads(a, Writes);
      expect_status(0, a, "A", 0, Writes, WC_SUCCESS);
      to_state(0, f.qpn[0], QPS_ERR);
      to_state(0, g.qpn[0], QPS_ERR);
      wait_complete(name);
    endtask

    virtual task run();
      for (int side = 0; side < 2; side++) begin
        env.mem_fixed(side, ReadLatency, 20);
        env.link_queue_limit(side, 256);
      end
      round(10);
      round(8);
    endtask
  endclass

  // Twelve connections send random Sends, Writes and Reads at PMTU 256 from A, 40 per QP and
  // round, far more than the pool holds, so QPs wait for slots throughout. A's QPs have ACK
  // timeout code 2 and max_rd_atomic 2, and the link drops, duplicates, delays and corrupts a
  // few frames. Every 1,000 to 2,000 cycles the link holds every frame to one of A's QPs for
  // 500 to 3,000 cycles, so QPs park at their ring, window and Read limits, give back and
  // fetch again while ACKs, NAKs, timeouts and the held frames meet them. The reference model
  // checks every completion and the memory contents.
  class test_give_back_stress extends rcz_tb_give_back_test;
    localparam int unsigned Connections = 12;
    localparam int unsigned OpsPerRound = 40;
    localparam int unsigned Rounds = 3;
    bit stop_holds;
    int unsigned holds_made;

    function new();
      super.new("give_back_stress");
    endfunction

    // Hold the frames to one of A's QPs for a while, now and then
    task hold_loop();
      rcz_tb_rand knobs = new(instance_seed({"test.", name, ".holds"}));
      int handle;
      int index;
      while (!stop_holds) begin
        env.wait_cycles(knobs.range(1000, 2000));
        if (stop_holds) break;
        index  = int'(knobs.below(Connections));
        handle = env.link_hold_rule(1, -1, pairs[index].qpn[0], -1, 1, -1);
        holds_made++;
        env.wait_cycles(knobs.range(500, 3000));
        env.link_release(1, handle, 1'b0);
      end
    endtask

    virtual task run();
      pair_t pair;
      qp_attr_t attr[2];
      for (int side = 0; side < 2; side++) begin
        env.mem_random(side, rng.below(100), rng.below(100), rng.range(20, 60), rng.range(100, 300));
        env.link_faults(side, 4, 4, 10, 4);
        env.link_queue_limit(side, 256);
      end
      for (int i = 0; i < int'(Connections); i++) begin
        for (int side = 0; side < 2; side++) attr[side] = attributes(3'd1, random_psn());
        attr[0].timeout = 5'd2;
        attr[0].max_rd_atomic = 5'd2;
        attr[1].max_dest_rd_atomic = 5'd2;
        setup_pair(attr[0], attr[1], 7, 8, pair);
      end
      tb_note($sformatf("%s: %0d connections up at cycle %0d", name, Connections, env.cycle()));
      fork
        hold_loop();
      join_none
      for (int round = 0; round < int'(Rounds); round++) begin
        foreach (pairs[i]) random_ops(0, pairs[i], OpsPerRound, 20 * pairs[i].pmtu);
        wait_complete($sformatf("%s round %0d", name, round), 3000000);
        tb_note($sformatf("%s: round %0d done, %0d holds so far", name, round, holds_made));
      end
      stop_holds = 1'b1;
      for (int side = 0; side < 2; side++) env.link_faults(side, 0, 0, 0, 0);
      env.wait_cycles(10000);
      dump_frames();
    endtask

    // The frames of one of A's QPs at A's ports in a span of cycles, when asked for
    function void dump_frames();
      int qpn;
      int unsigned from_cycle;
      int unsigned to_cycle;
      frame_q_t frames;
      if (!$value$plusargs("dump_qpn=%d", qpn)) return;
      if (!$value$plusargs("dump_from=%d", from_cycle)) from_cycle = 0;
      if (!$value$plusargs("dump_to=%d", to_cycle)) to_cycle = env.cycle();
      for (int tx = 0; tx < 2; tx++) begin
        frames = tx ? env.tx_log(0) : env.rx_log(0);
        foreach (frames[i]) begin
          if (!frames[i].info.is_roce || frames[i].last_cycle < from_cycle ||
              frames[i].first_cycle > to_cycle)
            continue;
          if (tx ? int'(frames[i].info.dqpn) != pairs_peer(qpn) : int'(frames[i].info.dqpn) != qpn)
            continue;
          tb_note($sformatf(
                  "%s: A %s opcode %0d PSN 0x%06x syndrome 0x%02x from cycle %0d to %0d%s",
                  name,
                  tx ? "sent" : "received",
                  frames[i].info.opcode,
                  frames[i].info.psn,
                  frames[i].info.aeth_syndrome,
                  frames[i].first_cycle,
                  frames[i].last_cycle,
                  frames[i].user[0] ? " aborted" : ""
                  ));
        end
      end
    endfunction

    function int pairs_peer(int qpn);
      foreach (pairs[i]) if (pairs[i].qpn[0] == qpn) return pairs[i].qpn[1];
      return -1;
    endfunction
  endclass

  // QPs with their ACK timeouts off each start two Reads of two packets, whose requests the
  // link holds, and fetch 16 more, so together they fill the pool. QP C, whose peer answers,
  // then posts eight Writes and must complete within 5,000 cycles, so the Read QPs must give
  // back their started Reads as well ("WQE pool" in the interface specification). The link
  // then lets the Read requests through, and every Read must complete with its data, the
  // responses to a given-back Read being requested again ("Acknowledgement and completion").
  class test_give_back_read_return extends rcz_tb_give_back_test;
    localparam int unsigned Reads = 18;
    localparam int unsigned ReadBytes = 512;
    localparam int unsigned HealthyWrites = 8;
    localparam int unsigned HealthyLimit = 5000;
    localparam int unsigned ReturnLimit = 40000;

    function new();
      super.new("give_back_read_return");
    endfunction

    virtual task run();
      int unsigned count = (PoolSlots + Reads - 1) / Reads;
      qp_attr_t attr;
      pair_t pair;
      pair_t healthy;
      pair_t readers[$];
      int holds[$];
      int reader_indices[$];
      int healthy_indices[$];
      int unsigned took;
      for (int side = 0; side < 2; side++) begin
        env.mem_fixed(side, ReadLatency, 20);
        env.link_queue_limit(side, 256);
      end
      tb_note($sformatf("%s: %0d QPs with %0d Reads each, two of them started", name, count, Reads
              ));

      // The Read QPs start two Reads each, fetch the rest, and hear nothing back
      for (int unsigned i = 0; i < count; i++) begin
        attr = attributes(3'd1, random_psn());
        attr.timeout = 5'd0;
        attr.max_rd_atomic = 5'd2;
        setup_pair(attr, attributes(3'd1, random_psn()), 5, 5, pair);
        readers.push_back(pair);
        reader_indices.push_back(pairs.size() - 1);
        holds.push_back(env.link_hold_rule(0, -1, pair.qpn[1], -1, 1, -1));
      end
      attr = attributes(3'd1, random_psn());
      attr.timeout = 5'd3;
      setup_pair(attr, attributes(3'd1, random_psn()), 5, 5, healthy);
      healthy_indices.push_back(pairs.size() - 1);
      foreach (readers[i]) begin
        for (int unsigned n = 0; n < Reads; n++) post_op(0, readers[i], WQE_OP_READ, ReadBytes);
        ring(0, readers[i]);
        env.wait_cycles(400);
      end
      env.wait_cycles(3000);

      // C must get slots
      tb_note($sformatf(
              "%s: QP C (qpn %0d) posts %0d Writes at cycle %0d, limit %0d cycles",
              name,
              healthy.qpn[0],
              HealthyWrites,
              env.cycle(),
              HealthyLimit
              ));
      post_writes(healthy, HealthyWrites);
      wait_pairs({name, " QP C"}, 0, healthy_indices, HealthyLimit, took);

      // The peers answer again
      tb_note($sformatf("%s: Read requests let through at cycle %0d", name, env.cycle()));
      foreach (holds[i]) env.link_release(0, holds[i], 1'b0);
      wait_pairs({name, " Read QPs"}, 0, reader_indices, ReturnLimit, took);
      foreach (readers[i]) expect_status(0, readers[i], $sformatf("R%0d", i), 0, Reads, WC_SUCCESS);
      expect_status(0, healthy, "C", 0, HealthyWrites, WC_SUCCESS);
      wait_complete(name);
    endtask
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
