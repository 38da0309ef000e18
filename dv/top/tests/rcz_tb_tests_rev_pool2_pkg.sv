// Tests of the started-WQE give-back review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_pool2_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;
  import rcz_tb_tests_rev_pool_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // Long Reads of QPs that stop at the window while other QPs wait for pool slots. Busy QPs
  // keep more WQEs posted than the pool holds, so QPs wait for slots throughout. In the first
  // round QP X's 512 KiB Read waits at B behind QP Y's 1 MiB Read, so X, stopped at its
  // window by the Read with a Write behind it, hears nothing for about 20,000 cycles. In the
  // second round the link holds X2's Read Request for 4,500 cycles, and X2's ACK timeout
  // (code 2) is on. Both peers answer, so "Ordering" in the interface specification has every
  // WQE complete once with SUCCESS, and the reference model checks the data.
  class test_give_back_read_late_peer extends rcz_tb_give_back_test;
    localparam int unsigned BusyQps = 24;
    localparam int unsigned BusyWrites = 600;
    localparam int unsigned AheadRead = 1 << 20;
    localparam int unsigned LateRead = 1 << 19;
    localparam int unsigned HoldCycles = 4500;
    localparam int unsigned ReadLimit = 150000;
    localparam int unsigned BusyStart = 1500;
    // Twice the 4 ticks of 256 cycles after which the second give-back is due
    localparam int unsigned SilenceMin = 2048;
    pair_t busy[$];

    function new();
      super.new("give_back_read_late_peer");
    endfunction

    // Read Request frames a QP has sent
    function int unsigned read_requests(pair_t pair);
      frame_q_t frames = frames_to(0, 1'b1, pair.qpn[1]);
      int unsigned count = 0;
      foreach (frames[i]) if (frames[i].info.opcode == OPC_READ_REQUEST) count++;
      return count;
    endfunction

    // Cycles from a QP's first Read Request on A's mac_tx to its first Read response on A's
    // mac_rx, the time the QP hears nothing
    function int unsigned silence(pair_t pair);
      frame_q_t sent = frames_to(0, 1'b1, pair.qpn[1]);
      frame_q_t received = frames_to(0, 1'b0, pair.qpn[0]);
      int unsigned request_cycle = 0;
      foreach (sent[i])
      if (sent[i].info.opcode == OPC_READ_REQUEST) begin
        request_cycle = sent[i].first_cycle;
        break;
      end
      foreach (received[i])
      if (received[i].info.opcode inside {[OPC_READ_RESPONSE_FIRST:OPC_READ_RESPONSE_ONLY]})
        return received[i].last_cycle - request_cycle;
      return 0;
    endfunction

    // Busy Writes not yet completed
    function int unsigned busy_pending();
      int unsigned count = 0;
      foreach (busy[i]) count += qp_pending(0, busy[i].qpn[0]);
      return count;
    endfunction

    // Post the busy QPs' Writes without a wait for ring space
    task post_busy();
      foreach (busy[i]) post_writes(busy[i], BusyWrites);
    endtask

    // A long Read with a Write behind it, so the Read's PSNs fill the window and stop the QP
    task post_read_and_write(pair_t pair);
      post_op(0, pair, WQE_OP_READ, LateRead);
      post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      ring(0, pair);
    endtask

    // Wait for one connection and check that the busy QPs still kept the pool full
    task wait_late(string what, pair_t pair, int unsigned index);
      int indices[$];
      int unsigned took;
      int unsigned left;
      indices.push_back(int'(index));
      wait_pairs(what, 0, indices, ReadLimit, took);
      left = busy_pending();
      tb_note($sformatf(
              "%s: %0d Read Requests sent, first response %0d cycles after the first, %0d busy Writes still pending at cycle %0d",
              what,
              read_requests(
                  pair
              ),
              silence(
                  pair
              ),
              left,
              env.cycle()
              ));
      if (took > 0)
        tb_check(silence(pair) >= SilenceMin, $sformatf(
                 "%s: test setup: the first response came after %0d cycles, too soon for a give-back",
                 what,
                 silence(
                     pair
                 )
                 ));
      if (took > 0)
        tb_check(left >= 2 * PoolSlots, $sformatf(
                 "%s: test setup: only %0d busy Writes left, so QPs may not have waited for slots",
                 what,
                 left
                 ));
    endtask

    virtual task run();
      qp_attr_t attr_busy;
      qp_attr_t attr_x = attributes(3'd5, random_psn());
      qp_attr_t attr_y = attributes(3'd5, random_psn());
      qp_attr_t attr_x2 = attributes(3'd5, random_psn());
      pair_t pair;
      pair_t x;
      pair_t y;
      pair_t x2;
      int index_x;
      int index_y;
      int index_x2;
      int hold;
      int indices[$];
      int unsigned took;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);

      // Busy QPs at PMTU 256 with peers that answer
      for (int unsigned i = 0; i < BusyQps; i++) begin
        attr_busy = attributes(3'd1, random_psn());
        attr_busy.timeout = 5'd3;
        setup_pair(attr_busy, attributes(3'd1, random_psn()), 11, 5, pair);
        busy.push_back(pair);
      end
      attr_x.timeout = 5'd0;
      setup_pair(attr_x, attributes(3'd5, random_psn()), 4, 4, x);
      index_x = pairs.size() - 1;
      setup_pair(attr_y, attributes(3'd5, random_psn()), 4, 4, y);
      index_y = pairs.size() - 1;
      attr_x2.timeout = 5'd2;
      setup_pair(attr_x2, attributes(3'd5, random_psn()), 4, 4, x2);
      index_x2 = pairs.size() - 1;
      note_pair(x);
      note_pair(y);
      note_pair(x2);

      // X's Read queues at B behind Y's
      post_busy();
      env.wait_cycles(BusyStart);
      tb_note($sformatf("%s: Y posts a %0d-byte Read at cycle %0d", name, AheadRead, env.cycle()));
      post_op(0, y, WQE_OP_READ, AheadRead);
      ring(0, y);
      env.wait_cycles(200);
      tb_note($sformatf("%s: X posts a %0d-byte Read and a Write at cycle %0d, timeout off", name,
                        LateRead, env.cycle()));
      post_read_and_write(x);
      wait_late({name, " queued at the peer, QP X"}, x, index_x);
      indices.push_back(index_y);
      wait_pairs({name, " QP Y"}, 0, indices, ReadLimit, took);

      // X2's Read Request waits on the link
      post_busy();
      env.wait_cycles(BusyStart);
      hold = env.link_hold_rule(0, -1, x2.qpn[1], -1, 1, -1);
      tb_note($sformatf("%s: X2 posts a %0d-byte Read and a Write at cycle %0d, timeout code 2",
                        name, LateRead, env.cycle()));
      post_read_and_write(x2);
      env.wait_cycles(HoldCycles);
      env.link_release(0, hold, 1'b0);
      wait_late({name, " held on the link, QP X2"}, x2, index_x2);

      wait_complete(name);
      expect_status(0, x, "X", 0, 2, WC_SUCCESS);
      expect_status(0, y, "Y", 0, 1, WC_SUCCESS);
      expect_status(0, x2, "X2", 0, 2, WC_SUCCESS);
    endtask
  endclass

  // QPs whose peers are silent, with their ACK timeouts off, each post a 16 KiB Read at PMTU
  // 256, whose 64 PSNs fill the window, and a Write behind it, so each stops at its window
  // holding two pool slots. 128 of them fill the pool, and the rest wait for slots. QP C, whose
  // peer answers, then posts eight Writes. "WQE pool" in the interface specification has a
  // stopped QP give back every slot 768 cycles after its first give-back while another QP
  // waits, so C must complete. +stopped_qps=N sets the number of stopped QPs.
  class test_give_back_mark_wrap extends rcz_tb_give_back_test;
    localparam int unsigned ReadBytes = 64 * 256;
    localparam int unsigned HealthyWrites = 8;
    localparam int unsigned HealthyLimit = 30000;
    localparam int unsigned SettleWait = 3000;
    pair_t stopped[$];

    function new();
      super.new("give_back_mark_wrap");
    endfunction

    virtual task run();
      int unsigned count = 136;
      qp_attr_t attr_healthy = attributes(3'd1, random_psn());
      pair_t pair;
      pair_t healthy;
      int indices[$];
      int unsigned took;
      int unsigned sent;
      int value;
      if ($value$plusargs("stopped_qps=%d", value)) count = value;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      for (int unsigned i = 0; i < count; i++) begin
        silent_pair(4, pair);
        stopped.push_back(pair);
        if (i % 16 == 15) for (int side = 0; side < 2; side++) env.sw[side].drain_events();
      end
      attr_healthy.timeout = 5'd3;
      setup_pair(attr_healthy, attributes(3'd1, random_psn()), 5, 5, healthy);
      tb_note($sformatf("%s: %0d stopped QPs up at cycle %0d", name, count, env.cycle()));

      // Each stopped QP starts its Read and stops at the window
      foreach (stopped[i]) begin
        post_op(0, stopped[i], WQE_OP_READ, ReadBytes);
        post_op(0, stopped[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, stopped[i]);
        env.wait_cycles(40);
      end
      env.wait_cycles(SettleWait);
      sent = 0;
      foreach (stopped[i]) if (requests_sent(0, stopped[i]) > 0) sent++;
      tb_note($sformatf("%s: %0d of %0d stopped QPs sent their Read at cycle %0d", name, sent,
                        count, env.cycle()));

      // C must get slots
      tb_note($sformatf("%s: QP C (qpn %0d) posts %0d Writes at cycle %0d, limit %0d cycles", name,
                        healthy.qpn[0], HealthyWrites, env.cycle(), HealthyLimit));
      post_writes(healthy, HealthyWrites);
      indices.push_back(int'(count));
      wait_pairs({name, " QP C"}, 0, indices, HealthyLimit, took);

      // The stopped QPs flush
      tb_note($sformatf("%s: stopped QPs to ERR at cycle %0d", name, env.cycle()));
      foreach (stopped[i]) begin
        to_state(0, stopped[i].qpn[0], QPS_ERR);
        if (i % 16 == 15) env.sw[0].drain_events();
      end
      wait_complete(name);
      foreach (stopped[i])
        expect_status(0, stopped[i], $sformatf("S%0d", i), 0, 2, WC_WR_FLUSH_ERR);
      expect_status(0, healthy, "C", 0, HealthyWrites, WC_SUCCESS);
    endtask
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
