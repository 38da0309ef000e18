// Tests of pool releases, rebinds and send queue wraps

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_cover_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_recovery_pkg::*;

  // Sends to empty RQs with long WQE chains behind them, while the requester's host returns WQE
  // reads slowly. Each RNR NAK then releases a chain whose later WQEs are still being fetched,
  // started or bound again after the previous RNR wait.
  class test_rnr_release_walk extends rcz_tb_recovery_test;
    int unsigned rounds;
    int unsigned naks_per_round;
    int unsigned naks_expected;
    int unsigned naks_seen[int];

    function new();
      super.new("rnr_release_walk");
    endfunction

    // RNR NAKs the responder sent to one requester QP
    function int unsigned rnr_naks(pair_t pair);
      frame_q_t frames = frames_to(1, 1'b1, pair.qpn[0]);
      int unsigned count = 0;
      foreach (frames[i])
      if (!frames[i].user[0] && frames[i].info.opcode == OPC_ACKNOWLEDGE &&
          frames[i].info.aeth_syndrome[6:5] == AETH_TYPE_RNR)
        count++;
      return count;
    endfunction

    // A Send to the empty RQ, then Writes of mixed sizes, rung in a few doorbells
    task post_chain(pair_t pair, int unsigned writes);
      int unsigned length;
      post_op(0, pair, WQE_OP_SEND, rng.range(1, 2 * pair.pmtu));
      ring(0, pair);
      for (int unsigned n = 0; n < writes; n++) begin
        length = rng.permille(500) ? rng.range(1, 64) : rng.range(65, 2 * pair.pmtu);
        post(0, pair, make_wqe(0, WQE_OP_WRITE, length, length <= 64 && rng.permille(500)));
        if (rng.permille(150)) ring(0, pair);
      end
      ring(0, pair);
    endtask

    // A Send to the empty RQ on every connection, then small inline Writes, each rung alone at
    // the connection's own interval, so that WQE fetches land while the first RNR NAK releases
    // the chain. One process posts for all connections, so the order is the same on every run.
    task trickle_chains(int unsigned writes);
      rcz_sw_wqe chains[$];
      int unsigned interval[$];
      int unsigned due[$];
      int unsigned posted[$];
      int unsigned left = 0;
      int next;
      int index;
      rcz_sw_wqe wqe;
      foreach (pairs[i]) begin
        for (int unsigned n = 0; n < writes; n++)
        chains.push_back(make_wqe(0, WQE_OP_WRITE, rng.range(1, 64), 1'b1));
        interval.push_back(rng.range(12, 40));
        posted.push_back(0);
        left += writes;
        post_op(0, pairs[i], WQE_OP_SEND, rng.range(1, 64));
        ring(0, pairs[i]);
        due.push_back(env.cycle() + interval[i]);
      end
      while (left > 0) begin
        next = -1;
        foreach (pairs[i]) if (posted[i] < writes && (next < 0 || due[i] < due[next])) next = i;
        if (due[next] > env.cycle()) env.wait_cycles(due[next] - env.cycle());
        index = next * int'(writes) + int'(posted[next]);
        wqe   = chains[index];
        post(0, pairs[next], wqe);
        ring(0, pairs[next]);
        posted[next]++;
        due[next] += interval[next];
        left--;
      end
    endtask

    // Wait until every connection has drawn its RNR NAKs of the round
    task wait_naks(int unsigned round);
      int unsigned start = env.cycle();
      int unsigned short_of;
      do begin
        env.wait_cycles(256);
        short_of = 0;
        foreach (pairs[i]) if (rnr_naks(pairs[i]) < naks_seen[i] + naks_per_round) short_of++;
      end while (short_of > 0 && env.cycle() - start < 400000);
      tb_check(short_of == 0, $sformatf(
               "rnr_release_walk: round %0d: %0d connections short of %0d RNR NAKs after %0d cycles",
               round,
               short_of,
               naks_per_round,
               env.cycle() - start
               ));
      foreach (pairs[i]) begin
        tb_check(qp_pending(0, pairs[i].qpn[0]) > 0, $sformatf(
                 "rnr_release_walk: qpn %0d completed its Send before a receive was posted",
                 pairs[i].qpn[0]
                 ));
        naks_seen[i] = rnr_naks(pairs[i]);
      end
      tb_note($sformatf(
              "rnr_release_walk: round %0d: %0d RNR NAKs in all by cycle %0d",
              round,
              env.model.engines[1].wire_rnr_naks,
              env.cycle()
              ));
    endtask

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      int unsigned latency;
      int unsigned gap;
      rounds = 6;
      naks_expected = 0;
      env.mem_fixed(1, 100, 20);

      // Unlimited RNR retries and the shortest RNR wait
      for (int i = 0; i < 6; i++) begin
        attr_a = attributes(3'd3, random_psn());
        attr_a.rnr_retry = 3'd7;
        attr_b = attributes(3'd3, random_psn());
        attr_b.min_rnr_timer = 5'd1;
        setup_pair(attr_a, attr_b, 8, 5, pair);
        naks_seen[i] = 0;
      end

      // Even rounds: slow, uneven host reads at the requester, long chains and four RNR NAKs,
      // so the later NAKs meet rebinds. Odd rounds: a fixed host latency, a slow wire out of the
      // requester and doorbells one WQE at a time.
      for (int unsigned round = 0; round < rounds; round++) begin
        naks_per_round = round % 2 == 0 ? 4 : 2;
        naks_expected += naks_per_round * pairs.size();
        if (round % 2 == 0) begin
          latency = rng.range(400, 1200);
          env.mem_random(0, rng.range(50, 300), rng.range(100, 400), 20, latency);
          env.tx_ready_gap(0, 0);
          tb_note($sformatf(
                  "rnr_release_walk: round %0d: chains on %0d QPs, host reads 20 to %0d cycles",
                  round,
                  pairs.size(),
                  latency
                  ));
          foreach (pairs[i]) post_chain(pairs[i], rng.range(20, 40));
        end else begin
          latency = rng.range(60, 400);
          gap = rng.range(500, 900);
          env.mem_fixed(0, latency, 20);
          env.tx_ready_gap(0, gap);
          tb_note($sformatf(
                  "rnr_release_walk: round %0d: Writes one at a time on %0d QPs, host reads %0d cycles, ready gap %0d per mille",
                  round,
                  pairs.size(),
                  latency,
                  gap
                  ));
          trickle_chains(15);
        end
        wait_naks(round);
        env.tx_ready_gap(0, 0);
        foreach (pairs[i]) post_receives(1, pairs[i], 1, 4096);
        wait_complete($sformatf("rnr_release_walk round %0d", round));
      end
      expect_counter(1, CNT_RNR_NAKS_SENT, naks_expected, 100000);
      expect_counter(0, CNT_RNR_NAKS_RCVD, naks_expected, 100000);
    endtask

    // The link is clean, so only a frame aborted on an underrun leaves a gap or a lost last packet
    virtual function void check_final();
      bit [31:0] aborts = env.sw[0].counters[CNT_TX_ABORTS];
      tb_check(env.sw[1].counters[CNT_SEQ_NAKS_SENT] <= aborts, $sformatf(
               "rnr_release_walk: %0d sequence NAKs for %0d aborted frames",
               env.sw[1].counters[CNT_SEQ_NAKS_SENT],
               aborts
               ));
      tb_check(env.sw[0].counters[CNT_TIMEOUTS] <= aborts, $sformatf(
               "rnr_release_walk: %0d ACK timeouts for %0d aborted frames",
               env.sw[0].counters[CNT_TIMEOUTS],
               aborts
               ));
      foreach (pairs[i]) expect_all_success(0, pairs[i].qpn[0]);
    endfunction
  endclass

  // Each SQ and RQ wraps several times, posted in batches and in a stream that waits for space
  class test_sq_wrap extends rcz_tb_recovery_test;
    function new();
      super.new("sq_wrap");
    endfunction

    virtual task run();
      pair_t pair;
      int unsigned entries;
      int unsigned length;
      bit inline_data;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 3, 3, pair);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 6, 6, pair);

      // Half a ring at a time, each batch complete before the next
      entries = 8;
      tb_note($sformatf("sq_wrap: %0d batches on the %0d-entry SQs", 6, entries));
      for (int batch = 0; batch < 6; batch++) begin
        random_ops(0, pairs[0], entries / 2, 2 * pairs[0].pmtu);
        random_ops(1, pairs[0], entries / 2, 2 * pairs[0].pmtu);
        wait_complete($sformatf("sq_wrap batch %0d", batch));
      end

      // Three times the ring, posted as fast as space frees
      entries = 64;
      tb_note($sformatf("sq_wrap: %0d Writes streamed into the %0d-entry SQ", 3 * entries, entries
              ));
      for (int n = 0; n < 3 * int'(entries); n++) begin
        // An inline Write holds at most INLINE_MAX_BYTES
        length = rng.range(1, 256);
        inline_data = rng.permille(500) && length <= INLINE_MAX_BYTES;
        post(0, pairs[1], make_wqe(0, WQE_OP_WRITE, length, inline_data));
        if (n % 8 == 7) ring(0, pairs[1]);
      end
      ring(0, pairs[1]);
      wait_complete("sq_wrap");
      expect_clean_link();
    endtask

    virtual function void check_final();
      foreach (pairs[i]) begin
        expect_all_success(0, pairs[i].qpn[0]);
        expect_all_success(1, pairs[i].qpn[1]);
      end
    endfunction
  endclass

  // Sends that run into LSN again and again while the responder posts one receive at a time.
  // Each block gives back the WQEs fetched behind the blocked Send while their fetch still lands.
  class test_lsn_release_walk extends rcz_tb_recovery_test;
    int unsigned messages;

    function new();
      super.new("lsn_release_walk");
    endfunction

    virtual task run();
      pair_t pair;
      int unsigned latency;
      int unsigned interval[$];
      int unsigned due[$];
      int unsigned given[$];
      int unsigned sends[$];
      int unsigned left;
      int next;
      bit [7:0] opcode;
      messages = 40;
      latency  = rng.range(50, 300);
      env.mem_fixed(0, latency, 20);
      env.mem_fixed(1, 100, 20);
      setup_pairs(4, 7, 7, 1'b0, 3'd3);
      tb_note($sformatf("lsn_release_walk: requester host reads take %0d cycles", latency));

      // Mostly Sends with a few Writes between them, all posted at once
      foreach (pairs[i]) begin
        sends.push_back(0);
        for (int unsigned n = 0; n < messages; n++) begin
          opcode = n == 0 || rng.permille(800) ? WQE_OP_SEND : WQE_OP_WRITE;
          if (opcode == WQE_OP_SEND) sends[i]++;
          post(0, pairs[i], make_wqe(0, opcode, rng.range(1, 64), rng.permille(500)));
        end
        ring(0, pairs[i]);
        given.push_back(0);
        interval.push_back(rng.range(150, 600));
      end

      // One receive per connection to start, then one more at each connection's interval
      left = 0;
      foreach (pairs[i]) begin
        left += sends[i];
        post_receives(1, pairs[i], 1, 64);
        given[i] = 1;
        left--;
        due.push_back(env.cycle() + interval[i]);
      end
      while (left > 0) begin
        next = -1;
        foreach (pairs[i]) if (given[i] < sends[i] && (next < 0 || due[i] < due[next])) next = i;
        if (due[next] > env.cycle()) env.wait_cycles(due[next] - env.cycle());
        post_receives(1, pairs[next], 1, 64);
        given[next]++;
        due[next] += interval[next];
        left--;
      end
      tb_note($sformatf("lsn_release_walk: every receive posted by cycle %0d", env.cycle()));
      wait_complete("lsn_release_walk");
      expect_counter(1, CNT_SEQ_NAKS_SENT, 0, 0);
      expect_counter(0, CNT_TX_ABORTS, 0, 0);
    endtask

    virtual function void check_final();
      foreach (pairs[i]) expect_all_success(0, pairs[i].qpn[0]);
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
