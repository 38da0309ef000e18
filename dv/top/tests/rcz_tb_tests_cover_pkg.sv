// Tests of RNR releases that meet WQE fetches, starts and rebinds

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

    // Wait until every connection has drawn its RNR NAKs of the round
    task wait_naks(int unsigned round);
      int unsigned start = env.cycle();
      int unsigned short_of;
      do begin
        env.wait_cycles(256);
        short_of = 0;
        foreach (pairs[i])
        if (rnr_naks(pairs[i]) < naks_seen[i] + naks_per_round) short_of++;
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
      int unsigned latency_max;
      rounds = 4;
      naks_per_round = 2;

      // Slow, uneven WQE and payload reads at the requester, a plain host at the responder
      latency_max = rng.range(400, 1200);
      env.mem_random(0, rng.range(50, 300), rng.range(100, 400), 20, latency_max);
      env.mem_fixed(1, 100, 20);
      tb_note($sformatf("rnr_release_walk: requester host reads take 20 to %0d cycles",
                        latency_max));

      // Unlimited RNR retries and the shortest RNR wait
      for (int i = 0; i < 6; i++) begin
        attr_a = attributes(3'd3, random_psn());
        attr_a.rnr_retry = 3'd7;
        attr_b = attributes(3'd3, random_psn());
        attr_b.min_rnr_timer = 5'd1;
        setup_pair(attr_a, attr_b, 8, 5, pair);
        naks_seen[i] = 0;
      end

      for (int unsigned round = 0; round < rounds; round++) begin
        tb_note($sformatf("rnr_release_walk: round %0d: Send and Writes on %0d QPs", round,
                          pairs.size()));
        foreach (pairs[i]) post_chain(pairs[i], rng.range(20, 40));
        wait_naks(round);
        foreach (pairs[i]) post_receives(1, pairs[i], 1, 4096);
        wait_complete($sformatf("rnr_release_walk round %0d", round));
      end
      expect_counter(1, CNT_RNR_NAKS_SENT, rounds * naks_per_round * pairs.size(), 100000);
      expect_counter(0, CNT_RNR_NAKS_RCVD, rounds * naks_per_round * pairs.size(), 100000);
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
      tb_note($sformatf("sq_wrap: %0d Writes streamed into the %0d-entry SQ", 3 * entries, entries));
      for (int n = 0; n < 3 * int'(entries); n++) begin
        post(0, pairs[1], make_wqe(0, WQE_OP_WRITE, rng.range(1, 256), rng.permille(500)));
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

endpackage
/* verilator lint_on DECLFILENAME */
