// Tests of a read error on a started and an unstarted WQE of one fetch

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_fetcherr_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;

  // QP A at PMTU 256 with timeout code 1 posts Writes 0 to 4 of 1, 4, 2, 58 and 1 packets in
  // one doorbell. The link passes 0 and drops the first copy of every packet of 1 to 3, which
  // fill the 64-PSN window once 0 is acknowledged, so 4 is fetched but cannot start. The ACK
  // timeout rewinds into WQE 1 and reads 1 to 4 again in one fetch, which returns SLVERR on
  // the beats of 1, started, and of 4, not started. That read is held past the second timeout,
  // which gives the slots back while it is in flight, and the read after it is clean.
  class test_reread_error_two_wqes extends rcz_tb_review_test;
    localparam int unsigned Writes = 5;
    localparam int unsigned Started = 1;
    localparam int unsigned Unstarted = 4;
    localparam int unsigned ReadLatency = 100;
    localparam int unsigned FetchLimit = 3000;

    // Timer code 1 expires after 4 ticks, so it fires 4,096 to 6,144 cycles after the last
    // restart. The hold outlasts the second expiry, which counts from the first rewind.
    localparam int unsigned TimeoutLimit = 12288;
    localparam int unsigned ReadHold = 7000;

    int unsigned packets[Writes] = '{1, 4, 2, 58, 1};
    int started_arm;
    int unstarted_arm;
    int read_hold;

    function new();
      super.new("reread_error_two_wqes");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      rcz_ref_wqe wqe;
      int unsigned start;
      int unsigned held_cycle;
      int unsigned sent;
      int unsigned window_packets = 0;
      bit [31:0] timeouts;
      qp_state_e state;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 6, 6, pair);
      note_pair(pair);

      // Post the Writes and drop the first copy of every packet of 1 to 3
      for (int unsigned n = 0; n < Writes; n++) env.mem_watch_read(0, sq_slot(0, pair, n));
      for (int unsigned n = 0; n < Writes; n++)
        post_op(0, pair, WQE_OP_WRITE, packets[n] * pair.pmtu);
      ring(0, pair);
      for (int unsigned n = 1; n < Unstarted; n++) begin
        wqe = model_wqe(0, pair, n);
        for (int unsigned p = 0; p < wqe.packets; p++)
        void'(env.link_rule(
            0, LINK_DROP, -1, pair.qpn[1], int'(psn_add(wqe.first_psn, int'(p))), 1, -1
        ));
        window_packets += packets[n];
      end

      // The first read, WQE 0 acknowledged, 1 to 3 sent once and the window full before 4
      start = env.cycle();
      while ((env.mem_read_cycle(
          0, sq_slot(0, pair, Unstarted), 1
      ) == 0 || !model_wqe(
          0, pair, 0
      ).completed || requests_sent(
          0, pair
      ) < packets[0] + window_packets) && env.cycle() - start < FetchLimit)
        env.wait_cycles(16);
      env.wait_cycles(200);
      sent = requests_sent(0, pair);
      tb_note($sformatf(
              "%s: first read of WQE %0d at cycle %0d, WQE 0 %s, %0d request frames sent by cycle %0d",
              name,
              Unstarted,
              env.mem_read_cycle(
                  0, sq_slot(0, pair, Unstarted), 1
              ),
              model_wqe(
                  0, pair, 0
              ).completed ? "completed" : "not completed",
              sent,
              env.cycle()
              ));
      if (window_packets != WINDOW_PACKETS || sent != packets[0] + window_packets || !model_wqe(
              0, pair, 0
          ).completed) begin
        tb_fail($sformatf(
                "%s: test setup: WQEs 1 to 3 not sent alone with %0d packets, or WQE 0 not completed, within %0d cycles",
                name,
                WINDOW_PACKETS,
                FetchLimit
                ));
        return;
      end

      // SLVERR on the next read of both WQEs, and a hold on the first of them
      started_arm =
          env.mem_arm_read_beats(0, sq_slot(0, pair, Started), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      unstarted_arm =
          env.mem_arm_read_beats(0, sq_slot(0, pair, Unstarted), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      read_hold = env.mem_arm_read_hold(0, sq_slot(0, pair, Started), 1, ReadHold);
      predict(0, pair, Started, WC_HOST_ERR);
      predict(0, pair, Unstarted, WC_HOST_ERR);

      // The first timeout rewinds into the started WQE and reads 1 to 4 again
      start = env.cycle();
      while (env.mem_read_hold_fired(
          0, read_hold
      ) == 0 && env.cycle() - start < TimeoutLimit)
        env.wait_cycles(16);
      held_cycle = env.mem_read_hold_fired(0, read_hold);
      if (held_cycle == 0) begin
        tb_fail(
            $sformatf(
            "%s: test setup: WQE %0d not read again within %0d cycles", name, Started, TimeoutLimit
            ));
        return;
      end
      tb_note($sformatf(
              "%s: second read of WQEs %0d and %0d held at cycle %0d for %0d cycles, SLVERR on %s and %s",
              name,
              Started,
              Unstarted,
              held_cycle,
              ReadHold,
              env.mem_error_fired(
                  0, started_arm
              ) ? "the first" : "not the first",
              env.mem_error_fired(
                  0, unstarted_arm
              ) ? "the second" : "not the second"
              ));
      if (!env.mem_error_fired(0, started_arm) || !env.mem_error_fired(0, unstarted_arm)) begin
        tb_fail($sformatf(
                "%s: test setup: WQEs %0d and %0d not read in error in one fetch",
                name,
                Started,
                Unstarted
                ));
        return;
      end

      // The second timeout releases the slots while that read is held
      timeouts = 0;
      while (timeouts < 2 && env.cycle() + 100 < held_cycle + ReadHold) begin
        env.wait_cycles(64);
        env.sw[0].read_counter(CNT_TIMEOUTS, timeouts);
      end
      tb_note($sformatf(
              "%s: TIMEOUTS %0d at cycle %0d, %0d request frames sent, the held read lands at %0d",
              name,
              timeouts,
              env.cycle(),
              requests_sent(
                  0, pair
              ),
              held_cycle + ReadHold
              ));
      if (timeouts < 2 || requests_sent(0, pair) != sent) begin
        tb_fail(
            $sformatf(
            "%s: test setup: no second timeout before the held read landed, or a frame sent", name
            ));
        return;
      end

      // Expected by "Host errors" and "QP states": the re-send reaches the started WQE first
      // and no ACK completes it, so it fails and every later WQE flushes
      wait_complete(name, 200000);
      note_outcomes(0, pair, "A");
      tb_note($sformatf(
              "%s: %0d and %0d reads of WQEs %0d and %0d, %0d request frames sent",
              name,
              reads_of(
                  pair, Started
              ),
              reads_of(
                  pair, Unstarted
              ),
              Started,
              Unstarted,
              requests_sent(
                  0, pair
              )
              ));
      env.sw[0].query(pair.qpn[0], state);
      expect_status(0, pair, "A", 0, Started, WC_SUCCESS);
      expect_status(0, pair, "A", Started, 1, WC_HOST_ERR);
      expect_status(0, pair, "A", Started + 1, Writes - Started - 1, WC_WR_FLUSH_ERR);
      tb_check(state == QPS_ERR, $sformatf(
               "%s: A qpn %0d is %s, expected ERR", name, pair.qpn[0], state.name()));
      expect_counter(0, CNT_TIMEOUTS, 2, 7);
      expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
      expect_counter(0, CNT_HOST_WR_ERRS, 0, 0);
      expect_counter(1, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    // Reads of one watched SQ entry since its watch began
    function int unsigned reads_of(pair_t pair, int unsigned index);
      int unsigned n = 0;
      while (env.mem_read_cycle(0, sq_slot(0, pair, index), n + 1) != 0) n++;
      return n;
    endfunction

    virtual function void check_final();
      tb_check(env.mem_error_fired(0, started_arm) && env.mem_error_fired(0, unstarted_arm),
               $sformatf(
               "%s: the read errors on WQEs %0d and %0d never fired", name, Started, Unstarted));
    endfunction
  endclass

  // QP A at PMTU 256 with timeout code 1 posts one-packet Writes 0 to 2. The link passes 0 and
  // the first copy of 1, holds B's ACK of 1 and drops the first copy of 2, so the ACK timeout
  // rewinds into WQE 1. The read of 1 and 2 made to send them again returns SLVERR on both,
  // both started, and is held past the second timeout, which gives the slots back. The held
  // ACK is then let through and completes 1 before the held read lands, and the read after it
  // is clean. No ACK covers WQE 2, so its failed read takes effect when the re-send reaches it.
  class test_reread_error_two_started extends rcz_tb_review_test;
    localparam int unsigned Writes = 3;
    localparam int unsigned Acked = 1;
    localparam int unsigned Victim = 2;
    localparam int unsigned ReadLatency = 100;
    localparam int unsigned FetchLimit = 3000;
    localparam int unsigned TimeoutLimit = 12288;
    localparam int unsigned ReadHold = 7000;
    localparam int unsigned AckLimit = 1000;

    int acked_arm;
    int victim_arm;
    int read_hold;
    int ack_hold;

    function new();
      super.new("reread_error_two_started");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      int unsigned start;
      int unsigned held_cycle;
      bit [31:0] timeouts;
      qp_state_e state;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 6, 6, pair);
      note_pair(pair);

      // Post the Writes, hold the ACK of 1 and drop the first copy of 2
      for (int unsigned n = 0; n < Writes; n++) env.mem_watch_read(0, sq_slot(0, pair, n));
      for (int unsigned n = 0; n < Writes; n++) post_op(0, pair, WQE_OP_WRITE, pair.pmtu);
      ring(0, pair);
      ack_hold = env.link_hold_rule(1, OPC_ACKNOWLEDGE, pair.qpn[0],
                                    int'(model_wqe(0, pair, Acked).first_psn), 1, -1);
      void'(env.link_rule(
          0, LINK_DROP, -1, pair.qpn[1], int'(model_wqe(0, pair, Victim).first_psn), 1, -1
      ));

      // The first read, WQE 0 acknowledged and 1 and 2 sent once
      start = env.cycle();
      while ((!model_wqe(
          0, pair, 0
      ).completed || requests_sent(
          0, pair
      ) < Writes) && env.cycle() - start < FetchLimit)
        env.wait_cycles(16);
      if (requests_sent(
              0, pair
          ) != Writes || !model_wqe(
              0, pair, 0
          ).completed || model_wqe(
              0, pair, Acked
          ).completed) begin
        tb_fail($sformatf(
                "%s: test setup: WQEs 1 and 2 not sent once with WQE 0 alone completed within %0d cycles",
                name,
                FetchLimit
                ));
        return;
      end

      // SLVERR on the next read of both WQEs, and a hold on it
      acked_arm = env.mem_arm_read_beats(0, sq_slot(0, pair, Acked), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      victim_arm =
          env.mem_arm_read_beats(0, sq_slot(0, pair, Victim), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      read_hold = env.mem_arm_read_hold(0, sq_slot(0, pair, Acked), 1, ReadHold);
      predict(0, pair, Victim, WC_HOST_ERR);

      // The first timeout rewinds into WQE 1 and reads 1 and 2 again
      start = env.cycle();
      while (env.mem_read_hold_fired(
          0, read_hold
      ) == 0 && env.cycle() - start < TimeoutLimit)
        env.wait_cycles(16);
      held_cycle = env.mem_read_hold_fired(0, read_hold);
      if (held_cycle == 0 || !env.mem_error_fired(
              0, acked_arm
          ) || !env.mem_error_fired(
              0, victim_arm
          )) begin
        tb_fail($sformatf(
                "%s: test setup: WQEs %0d and %0d not read again in error within %0d cycles",
                name,
                Acked,
                Victim,
                TimeoutLimit
                ));
        return;
      end
      tb_note($sformatf(
              "%s: second read of WQEs %0d and %0d held at cycle %0d for %0d cycles, SLVERR on both",
              name,
              Acked,
              Victim,
              held_cycle,
              ReadHold
              ));

      // The second timeout releases the slots while that read is held
      timeouts = 0;
      while (timeouts < 2 && env.cycle() + 100 < held_cycle + ReadHold) begin
        env.wait_cycles(64);
        env.sw[0].read_counter(CNT_TIMEOUTS, timeouts);
      end
      if (timeouts < 2) begin
        tb_fail($sformatf("%s: test setup: no second timeout before the held read landed", name));
        return;
      end

      // The held ACK completes WQE 1 before the held read lands
      env.link_release(1, ack_hold, 1'b0);
      start = env.cycle();
      while (!model_wqe(
          0, pair, Acked
      ).completed && env.cycle() - start < AckLimit)
        env.wait_cycles(16);
      tb_note($sformatf(
              "%s: TIMEOUTS %0d, ACK of WQE %0d let through, WQE %0d %s at cycle %0d, the held read lands at %0d",
              name,
              timeouts,
              Acked,
              Acked,
              model_wqe(
                  0, pair, Acked
              ).completed ? "completed" : "not completed",
              env.cycle(),
              held_cycle + ReadHold
              ));
      if (!model_wqe(0, pair, Acked).completed || env.cycle() + 100 >= held_cycle + ReadHold) begin
        tb_fail($sformatf(
                "%s: test setup: WQE %0d not completed before the held read landed", name, Acked));
        return;
      end

      // Expected by "Host errors" and "QP states": an ACK completes WQE 1 before the re-send
      // reaches it, and none covers WQE 2, whose failed read fails it
      wait_complete(name, 200000);
      note_outcomes(0, pair, "A");
      env.sw[0].query(pair.qpn[0], state);
      expect_status(0, pair, "A", 0, Victim, WC_SUCCESS);
      expect_status(0, pair, "A", Victim, 1, WC_HOST_ERR);
      tb_check(state == QPS_ERR, $sformatf(
               "%s: A qpn %0d is %s, expected ERR", name, pair.qpn[0], state.name()));
      expect_counter(0, CNT_TIMEOUTS, 2, 7);
      expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
      expect_counter(0, CNT_HOST_WR_ERRS, 0, 0);
      expect_counter(1, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    virtual function void check_final();
      tb_check(env.mem_error_fired(0, acked_arm) && env.mem_error_fired(0, victim_arm), $sformatf(
               "%s: the read errors on WQEs %0d and %0d never fired", name, Acked, Victim));
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
