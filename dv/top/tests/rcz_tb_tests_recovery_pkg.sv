// Tests of transmit order, recovery and the WQE pool

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_recovery_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_perf_pkg::*;

  // Base of the recovery tests: per-QP waits, fenced state changes and wire lookups
  class rcz_tb_recovery_test extends rcz_tb_test;
    function new(string test_name);
      super.new(test_name);
    endfunction

    function int unsigned qp_pending(int side, int qpn);
      rcz_ref_qp entry = env.model.qp(side, qpn);
      if (entry == null) return 0;
      return entry.wqes.size() - entry.send_cqes;
    endfunction

    // Wait until the send WQEs of some connections on one side all have completions
    task wait_pairs(string what, int side, int indices[$], int unsigned limit,
                    output int unsigned took);
      int unsigned start = env.cycle();
      int unsigned left;
      took = 0;
      forever begin
        left = 0;
        foreach (indices[i]) left += qp_pending(side, pairs[indices[i]].qpn[side]);
        if (left == 0) break;
        if (env.cycle() - start > limit) begin
          tb_fail($sformatf("%s: %0d completions missing after %0d cycles", what, left, limit));
          return;
        end
        env.wait_cycles(16);
      end
      took = env.cycle() - start;
      tb_note($sformatf("%s: complete after %0d cycles", what, took));
    endtask

    // A fresh WQE whose local buffer starts on a 4 KiB boundary
    function rcz_sw_wqe aligned_wqe(int side, bit [7:0] opcode, int unsigned length);
      rcz_sw_wqe wqe = make_wqe(side, opcode, length);
      if (opcode != WQE_OP_READ || length > 0)
        wqe.local_address = env.sw[side].alloc_buffer(length, 4096, opcode != WQE_OP_READ);
      return wqe;
    endfunction

    // Host address behind a remote buffer's virtual address
    function longint unsigned remote_host(rcz_sw_wqe wqe);
      return wqe.remote_address - REMOTE_VA_BASE + BUFFER_REGION;
    endfunction

    // Modify with fences on the buffers the QP may no longer write
    task to_state(int side, int qpn, qp_state_e state);
      qp_attr_t attr = default_attributes();
      range_t ranges[$];
      env.model.open_ranges(side, qpn, ranges);
      env.sw[side].modify_ok(qpn, MASK_STATE, state, attr);
      foreach (ranges[i])
        env.sw[side].add_fence(ranges[i].address, ranges[i].length, $sformatf(
                               "qpn %0d buffer open at its Modify into %s", qpn, state.name()));
    endtask

    function int unsigned timeout_rewinds(int side, int qpn);
      rcz_ref_qp entry = env.model.qp(side, qpn);
      return entry == null ? 0 : entry.timeout_rewind_cycles.size();
    endfunction

    // Wait for rewinds of a QP on the wire, whatever the model makes of them
    task wait_rewinds(int side, int qpn, int unsigned count, int unsigned limit);
      int unsigned start = env.cycle();
      rcz_ref_qp entry = env.model.qp(side, qpn);
      while (entry.wire_rewinds < count && env.cycle() - start < limit) env.wait_cycles(16);
      tb_check(entry.wire_rewinds >= count, $sformatf(
               "%s: %0d rewinds of qpn %0d within %0d cycles, expected %0d",
               name,
               entry.wire_rewinds,
               qpn,
               limit,
               count
               ));
      tb_note($sformatf(
              "%s: qpn %0d has rewound %0d times by cycle %0d",
              name,
              qpn,
              entry.wire_rewinds,
              env.cycle()
              ));
    endtask

    // First sequence NAK a requester QP received at or after a cycle, 0 if none
    function int unsigned nak_cycle(int side, int qpn, int unsigned from_cycle);
      frame_q_t received = frames_to(side, 1'b0, qpn);
      foreach (received[i])
      if (received[i].last_cycle >= from_cycle && received[i].info.opcode == OPC_ACKNOWLEDGE &&
          received[i].info.aeth_syndrome[6:5] == AETH_TYPE_NAK &&
          received[i].info.aeth_syndrome[4:0] == NAK_PSN_SEQUENCE)
        return received[i].last_cycle;
      return 0;
    endfunction

    // Request frames of a connection at one PSN, aborted ones included when asked
    function frame_q_t sent_at(int side, pair_t pair, bit [23:0] psn, bit aborted);
      frame_q_t frames = frames_to(side, 1'b1, pair.qpn[1-side]);
      frame_q_t selected;
      foreach (frames[i])
      if (frames[i].info.opcode <= OPC_READ_REQUEST && frames[i].info.psn == psn &&
          frames[i].user[0] == aborted)
        selected.push_back(frames[i]);
      return selected;
    endfunction

    function void expect_all_success(int side, int qpn);
      rcz_ref_qp entry = env.model.qp(side, qpn);
      if (entry == null) return;
      foreach (entry.wqes[i])
      tb_check(entry.wqes[i].completed && entry.wqes[i].status == WC_SUCCESS, $sformatf(
               "%s: %s ended with %s",
               name,
               entry.wqes[i].text(),
               entry.wqes[i].completed ? status_name(
                   entry.wqes[i].status
               ) : "no completion"
               ));
    endfunction
  endclass

  // Review row 14: the ROB is full of new-request payload when a sequence NAK arrives
  class test_retx_rob_full extends rcz_tb_recovery_test;
    bit [23:0] lost_psn;
    int rule;
    int unsigned nak_at;

    function new();
      super.new("retx_rob_full");
    endfunction

    virtual task run();
      bit [23:0] first_psn;
      if (env.pmtu_max < 4096) begin
        tb_fail("retx_rob_full needs PMTU_MAX 4096");
        return;
      end
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 400, 20);

      // A's MAC takes a beat on about every other cycle, so the ROB stays full
      env.tx_ready_gap(0, 500);
      setup_pairs(8, 5, 5, 1'b0, 3'd5);
      first_psn = env.model.qp(0, pairs[0].qpn[0]).next_psn;
      lost_psn = psn_add(first_psn, 1);
      rule = env.link_rule(0, LINK_DROP, int'(OPC_WRITE_MIDDLE), pairs[0].qpn[1], int'(lost_psn), 1,
                           -1);
      for (int i = 1; i < pairs.size(); i++)
        for (int n = 0; n < 8; n++) post(0, pairs[i], make_wqe(0, WQE_OP_WRITE, 4096, 1'b0, 1'b0));
      post(0, pairs[0], make_wqe(0, WQE_OP_WRITE, 4 * 4096, 1'b0, 1'b0));
      for (int n = 0; n < 4; n++) post(0, pairs[0], make_wqe(0, WQE_OP_WRITE, 4096, 1'b0, 1'b0));
      for (int i = 1; i < pairs.size(); i++) ring(0, pairs[i]);
      env.wait_cycles(600);
      ring(0, pairs[0]);
      wait_complete("retx_rob_full");

      // Transmission never stops, so no ACK timer runs out
      expect_counter(0, CNT_TIMEOUTS, 0, 0);
      expect_counter(1, CNT_SEQ_NAKS_SENT, 1, 1000);
    endtask

    virtual function void check_final();
      frame_q_t again = sent_at(0, pairs[0], lost_psn, 1'b0);
      int unsigned nak = nak_cycle(0, pairs[0].qpn[0], 0);
      tb_check(env.link_rule_fired(0, rule) != 0, "the link never dropped the Write packet");
      tb_check(again.size() >= 2, $sformatf(
               "the dropped packet left whole %0d times, expected a re-send", again.size()));
      tb_check(nak != 0, "no sequence NAK reached A");
      if (again.size() >= 2 && nak != 0)
        tb_note($sformatf(
                "retx_rob_full: NAK at cycle %0d, re-sent packet at cycle %0d (%0d cycles); A aborted %0d frames and got %0d sequence NAKs",
                nak,
                again[1].first_cycle,
                again[1].first_cycle - nak,
                env.sw[0].counters[CNT_TX_ABORTS],
                env.sw[0].counters[CNT_SEQ_NAKS_RCVD]
                ));
      for (int i = 0; i < pairs.size(); i++) expect_all_success(0, pairs[i].qpn[0]);
    endfunction
  endclass

  // Review row 19: host read data at 0.7 beats per cycle under 4 KiB Writes
  class test_slow_host extends rcz_tb_recovery_test;
    function new();
      super.new("slow_host");
    endfunction

    virtual task run();
      if (env.pmtu_max < 4096) begin
        tb_fail("slow_host needs PMTU_MAX 4096");
        return;
      end
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 400, 20);
      env.mem_read_rate(0, 700);
      setup_pairs(8, 5, 5, 1'b0, 3'd5);
      foreach (pairs[i]) for (int n = 0; n < 6; n++) post(0, pairs[i], make_wqe(0, WQE_OP_WRITE, 4096));
      foreach (pairs[i]) ring(0, pairs[i]);
      wait_complete("slow_host");
      expect_counter(1, CNT_DUP_REQUESTS, 0, 1000);
    endtask

    virtual function void check_final();
      foreach (pairs[i]) expect_all_success(0, pairs[i].qpn[0]);
      tb_note($sformatf(
              "slow_host: A aborted %0d frames, re-sent %0d packets, %0d ACK timeouts",
              env.sw[0].counters[CNT_TX_ABORTS],
              env.sw[0].counters[CNT_RETRANSMITS],
              env.sw[0].counters[CNT_TIMEOUTS]
              ));
    endfunction
  endclass

  // Host read data stops in mid-payload: the frame ends with abort and the packet is re-sent
  class test_read_stall_abort extends rcz_tb_recovery_test;
    bit [23:0] stalled_psn;
    int hold;

    function new();
      super.new("read_stall_abort");
    endfunction

    virtual task run();
      rcz_sw_wqe wqe;
      pair_t pair;
      if (env.pmtu_max < 4096) begin
        tb_fail("read_stall_abort needs PMTU_MAX 4096");
        return;
      end
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(attributes(3'd5, random_psn()), attributes(3'd5, random_psn()), 5, 5, pair);
      wqe = aligned_wqe(0, WQE_OP_WRITE, 4 * 4096);
      stalled_psn = psn_add(env.model.qp(0, pair.qpn[0]).next_psn, 1);

      // The first read of packet 1's payload stops after 2 KiB for 800 cycles
      hold = env.mem_arm_read_hold(0, wqe.local_address + 4096 + 2048, 1, 800);
      post(0, pair, wqe);
      post_op(0, pair, WQE_OP_WRITE, 3000);
      ring(0, pair);
      wait_complete("read_stall_abort");
      expect_counter(0, CNT_TX_ABORTS, 1, 1000);
      expect_counter(0, CNT_RETRANSMITS, 1, 1000);
    endtask

    virtual function void check_final();
      frame_q_t aborted = sent_at(0, pairs[0], stalled_psn, 1'b1);
      frame_q_t whole = sent_at(0, pairs[0], stalled_psn, 1'b0);
      tb_check(env.mem_read_hold_fired(0, hold) != 0, "the payload read was never held");
      tb_check(aborted.size() >= 1, $sformatf(
               "no aborted frame at PSN 0x%06x, the stalled packet", stalled_psn));
      tb_check(whole.size() >= 1, $sformatf(
               "PSN 0x%06x never left as a whole frame", stalled_psn));
      if (aborted.size() >= 1 && whole.size() >= 1)
        tb_check(whole[whole.size()-1].first_cycle > aborted[0].first_cycle,
                 "the stalled packet was not sent again after its abort");
      tb_note($sformatf(
              "read_stall_abort: hold at cycle %0d, %0d aborted and %0d whole frames at the stalled PSN",
              env.mem_read_hold_fired(
                  0, hold
              ),
              aborted.size(),
              whole.size()
              ));
      expect_all_success(0, pairs[0].qpn[0]);
    endfunction
  endclass

  // QP A is rewound while QP B starts; the re-sent packet waits 400 cycles for its payload
  class test_retx_follower extends rcz_tb_recovery_test;
    bit [23:0] lost_psn;
    int rule;
    int hold;
    int unsigned nak_at;
    int unsigned follower_rung;

    function new();
      super.new("retx_follower");
    endfunction

    virtual task run();
      rcz_sw_wqe wqe;
      bit [23:0] first_psn;
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 400, 20);
      setup_pairs(2, 5, 5, 1'b0, 3'd3);
      first_psn = env.model.qp(0, pairs[0].qpn[0]).next_psn;
      lost_psn = psn_add(first_psn, 2);
      rule = env.link_rule(0, LINK_DROP, int'(OPC_WRITE_MIDDLE), pairs[0].qpn[1], int'(lost_psn), 1,
                           -1);

      // The re-read of the lost packet's payload waits 400 cycles more than the first read
      wqe = aligned_wqe(0, WQE_OP_WRITE, 12 * 1024);
      hold = env.mem_arm_read_hold(0, wqe.local_address + 2 * 1024, 2, 400);
      post(0, pairs[0], wqe);
      ring(0, pairs[0]);

      // B's Write is rung once the NAK has reached A
      start = env.cycle();
      while (nak_cycle(0, pairs[0].qpn[0], 0) == 0 && env.cycle() - start < 20000)
        env.wait_cycles(4);
      nak_at = nak_cycle(0, pairs[0].qpn[0], 0);
      follower_rung = env.cycle();
      post(0, pairs[1], make_wqe(0, WQE_OP_WRITE, 2048));
      ring(0, pairs[1]);
      wait_complete("retx_follower");

      // The host delivers every beat, the lost packet's only later than the rest, so no frame
      // may end with abort and nothing but the dropped packet needs recovery
      expect_counter(0, CNT_TX_ABORTS, 0, 0);
      expect_counter(0, CNT_SEQ_NAKS_RCVD, 1, 1);
      expect_counter(0, CNT_TIMEOUTS, 0, 0);
    endtask

    virtual function void check_final();
      frame_q_t again = sent_at(0, pairs[0], lost_psn, 1'b0);
      frame_q_t follower = frames_to(0, 1'b1, pairs[1].qpn[1]);
      tb_check(env.link_rule_fired(0, rule) != 0, "the link never dropped the Write packet");
      tb_check(nak_at != 0, "no sequence NAK reached A");
      tb_check(env.mem_read_hold_fired(0, hold) != 0, "the re-read of the payload was never held");
      tb_check(again.size() == 2, $sformatf("the lost packet left %0d times, expected twice",
                                            again.size()));
      tb_check(follower.size() >= 2, $sformatf(
               "B's Write left %0d frames, expected 2", follower.size()));
      if (follower.size() >= 1)
        tb_check(follower[0].first_cycle > nak_at, "B's Write left before the NAK reached A");
      if (again.size() == 2 && follower.size() >= 1)
        tb_note($sformatf(
                "retx_follower: NAK at %0d, B rung at %0d, B's first packet at %0d, re-sent packet at %0d",
                nak_at,
                follower_rung,
                follower[0].first_cycle,
                again[1].first_cycle
                ));
      expect_all_success(0, pairs[0].qpn[0]);
      expect_all_success(0, pairs[1].qpn[0]);
    endfunction
  endclass

  // Sequence NAK to the first re-sent packet with 63 other QPs sending 4 KiB Writes
  class test_perf_nak_loaded extends rcz_tb_perf_test;
    function new();
      super.new("perf_nak_loaded");
    endfunction

    virtual task run();
      pair_t victim;
      bit [23:0] first_psn;
      frame_q_t received;
      frame_q_t sent;
      int unsigned nak_at = 0;
      int unsigned resent_at = 0;
      int rule;
      if (env.pmtu_max < 4096) begin
        tb_fail("perf_nak_loaded needs PMTU_MAX 4096");
        return;
      end
      conditions(400);
      env.set_timeout(4000000);
      setup_pair(perf_attributes(3'd5), perf_attributes(3'd5), 5, 5, victim);
      perf_pairs(63, 5, 3'd5);
      first_psn = env.model.qp(0, victim.qpn[0]).next_psn;
      rule = env.link_rule(0, LINK_DROP, int'(OPC_WRITE_MIDDLE), victim.qpn[1],
                           int'(psn_add(first_psn, 2)), 1, -1);
      for (int i = 1; i < pairs.size(); i++)
        for (int n = 0; n < 8; n++) post(0, pairs[i], make_wqe(0, WQE_OP_WRITE, 4096, 1'b0, 1'b0));
      post(0, victim, make_wqe(0, WQE_OP_WRITE, 20480, 1'b0, 1'b0));
      for (int i = 1; i < pairs.size(); i++) ring(0, pairs[i]);
      env.wait_cycles(2000);
      ring(0, victim);
      wait_complete("perf_nak_loaded", 3000000);

      received = frames_to(0, 1'b0, victim.qpn[0]);
      foreach (received[i]) begin
        if (received[i].info.opcode == OPC_ACKNOWLEDGE &&
            received[i].info.aeth_syndrome[6:5] == AETH_TYPE_NAK) begin
          nak_at = received[i].last_cycle;
          break;
        end
      end
      sent = frames_to(0, 1'b1, victim.qpn[1]);
      foreach (sent[i]) begin
        if (nak_at != 0 && sent[i].first_cycle > nak_at && !sent[i].user[0] &&
            sent[i].info.psn == psn_add(first_psn, 2)) begin
          resent_at = sent[i].first_cycle;
          break;
        end
      end
      tb_check(env.link_rule_fired(0, rule) != 0, "the link never dropped the victim's packet");
      if (nak_at == 0 || resent_at == 0) begin
        tb_fail($sformatf(
                "perf_nak_loaded: NAK at cycle %0d, re-sent packet at cycle %0d", nak_at, resent_at
                ));
        return;
      end
      tb_note($sformatf(
              "perf_nak_loaded: NAK to re-sent packet with 63 QPs sending: %0d cycles (the 464-cycle target applies to perf_nak_retransmit only)",
              resent_at - nak_at
              ));
      for (int i = 0; i < pairs.size(); i++) expect_all_success(0, pairs[i].qpn[0]);
    endtask

    function void expect_all_success(int side, int qpn);
      rcz_ref_qp entry = env.model.qp(side, qpn);
      foreach (entry.wqes[i])
      tb_check(entry.wqes[i].completed && entry.wqes[i].status == WC_SUCCESS, $sformatf(
               "perf_nak_loaded: %s did not complete with SUCCESS", entry.wqes[i].text()));
    endfunction
  endclass

  // Review row 15: an ACK timeout rewinds into a WQE and the delayed responses complete it
  class test_late_ack_rewind extends rcz_tb_recovery_test;
    int hold;

    function new();
      super.new("late_ack_rewind");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 6, 6, pair);
      post_receives(1, pair, 2, 1024);

      // Every frame to A's QP after the first is held, so the first ACK lands inside the
      // 64-packet Write and the timer then fires there
      hold = env.link_hold_rule(1, -1, pair.qpn[0], -1, 2, -1);
      post(0, pair, make_wqe(0, WQE_OP_WRITE, 64 * 256));
      post_op(0, pair, WQE_OP_READ, 1000);
      post_op(0, pair, WQE_OP_WRITE, 700);
      post_op(0, pair, WQE_OP_READ, 256);
      post_op(0, pair, WQE_OP_SEND, 600);
      ring(0, pair);
      wait_rewinds(0, pair.qpn[0], 1, 60000);
      tb_note("late_ack_rewind: the held responses go to A while the re-send is under way");
      env.link_release(1, hold, 1'b0);
      wait_complete("late_ack_rewind first batch");

      // Later WQEs, Reads among them, on the same QP
      tb_note("late_ack_rewind: second batch");
      for (int i = 0; i < 4; i++) begin
        post_op(0, pair, WQE_OP_READ, 300 + 500 * i);
        post_op(0, pair, WQE_OP_WRITE, 100 + 700 * i);
      end
      post_op(0, pair, WQE_OP_SEND, 1024);
      ring(0, pair);
      wait_complete("late_ack_rewind second batch");
      expect_counter(0, CNT_TIMEOUTS, 1, 1000);
    endtask

    virtual function void check_final();
      tb_check(env.link_rule_fired(1, hold) != 0, "no response to A was held");
      expect_all_success(0, pairs[0].qpn[0]);
    endfunction
  endclass

  // Two ACK timeouts of one Read with a re-send in flight, while other QPs fetch
  class test_read_double_timeout extends rcz_tb_recovery_test;
    int holds[2];

    function new();
      super.new("read_double_timeout");
    endfunction

    virtual task run();
      qp_attr_t attr_a = attributes(3'd3, random_psn());
      pair_t victim;
      pair_t pair;
      rcz_sw_wqe read;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(3'd3, random_psn()), 6, 6, victim);
      for (int i = 0; i < 3; i++)
        setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 6, 6, pair);

      // B's first read of the Read's data is late by 14,000 cycles and its second by 12,000, so
      // the requester times out twice with a re-sent Read Request in flight
      read = make_wqe(0, WQE_OP_READ, 4096);
      holds[0] = env.mem_arm_read_hold(1, remote_host(read), 1, 14000);
      holds[1] = env.mem_arm_read_hold(1, remote_host(read), 2, 12000);
      post(0, victim, read);
      post_op(0, victim, WQE_OP_WRITE, 2048);
      post_op(0, victim, WQE_OP_READ, 1500);
      ring(0, victim);
      for (int round = 0; round < 3; round++) begin
        for (int i = 1; i < pairs.size(); i++) begin
          random_ops(0, pairs[i], 10, 2 * pairs[i].pmtu);
          random_ops(1, pairs[i], 6, 2 * pairs[i].pmtu);
        end
        env.wait_cycles(4000);
      end
      wait_rewinds(0, victim.qpn[0], 2, 60000);
      wait_complete("read_double_timeout", 400000);
      expect_counter(0, CNT_TIMEOUTS, 2, 1000);
    endtask

    virtual function void check_final();
      rcz_ref_qp entry = env.model.qp(0, pairs[0].qpn[0]);
      tb_check(env.mem_read_hold_fired(1, holds[0]) != 0 && env.mem_read_hold_fired(1, holds[1]) != 0,
               "the responder's reads of the Read's data were not both held");
      tb_check(timeout_rewinds(0, pairs[0].qpn[0]) >= 2, $sformatf(
               "the victim had %0d ACK timeout rewinds, expected at least 2",
               timeout_rewinds(0, pairs[0].qpn[0])));
      tb_check(entry.wire_read_requests >= 3, $sformatf(
               "A sent %0d Read Requests for the victim, expected the first and two re-sends",
               entry.wire_read_requests));
      foreach (pairs[i]) expect_all_success(0, pairs[i].qpn[0]);
    endfunction
  endclass

  // Review row 16: sixteen QPs wait out RNR NAKs with unlimited retries while others send
  class test_rnr_pool_hold extends rcz_tb_recovery_test;
    int unsigned alone_cycles;
    int unsigned shared_cycles;

    function new();
      super.new("rnr_pool_hold");
    endfunction

    task busy_round(string what, output int unsigned took);
      int busy[$];
      for (int i = 16; i < pairs.size(); i++) begin
        busy.push_back(i);
        for (int n = 0; n < 24; n++) post(0, pairs[i], make_wqe(0, WQE_OP_WRITE, 2048));
      end
      foreach (busy[i]) ring(0, pairs[busy[i]]);
      wait_pairs(what, 0, busy, 400000, took);
    endtask

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      int waiting[$];
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);

      // The peer asks for 16-tick RNR waits, so the re-sent WQEs of the waiting QPs take a
      // small share of the wire
      for (int i = 0; i < 16; i++) begin
        attr_a = attributes(3'd3, random_psn());
        attr_a.rnr_retry = 3'd7;
        attr_b = attributes(3'd3, random_psn());
        attr_b.min_rnr_timer = 5'd4;
        setup_pair(attr_a, attr_b, 5, 5, pair);
        waiting.push_back(i);
      end
      for (int i = 0; i < 8; i++)
        setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 6, 5, pair);

      tb_note("rnr_pool_hold: the busy QPs alone");
      busy_round("rnr_pool_hold busy QPs alone", alone_cycles);

      // A Send to an empty RQ and 15 inline Writes behind it on each of 16 QPs
      tb_note("rnr_pool_hold: 16 QPs go into RNR wait");
      for (int i = 0; i < 16; i++) begin
        post_op(0, pairs[i], WQE_OP_SEND, 256);
        for (int n = 0; n < 15; n++) post_op(0, pairs[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, pairs[i]);
      end
      start = env.cycle();
      while (env.model.engines[1].wire_rnr_naks < 16 && env.cycle() - start < 100000)
        env.wait_cycles(64);
      tb_check(env.model.engines[1].wire_rnr_naks >= 16, $sformatf(
               "only %0d RNR NAKs after 100,000 cycles", env.model.engines[1].wire_rnr_naks));
      busy_round("rnr_pool_hold busy QPs beside 16 waiting QPs", shared_cycles);
      foreach (waiting[i])
        tb_check(qp_pending(0, pairs[waiting[i]].qpn[0]) == 16, $sformatf(
                 "waiting qpn %0d completed WQEs before any receive was posted",
                 pairs[waiting[i]].qpn[0]
                 ));

      tb_note("rnr_pool_hold: receives posted for the waiting QPs");
      foreach (waiting[i]) post_receives(1, pairs[waiting[i]], 1, 1024);
      wait_complete("rnr_pool_hold");
      expect_counter(1, CNT_RNR_NAKS_SENT, 16, 100000);
      expect_counter(0, CNT_TIMEOUTS, 0, 0);
    endtask

    virtual function void check_final();
      tb_note($sformatf(
              "rnr_pool_hold: busy QPs took %0d cycles alone and %0d beside the waiting QPs; A aborted %0d frames",
              alone_cycles,
              shared_cycles,
              env.sw[0].counters[CNT_TX_ABORTS]
              ));
      tb_check(shared_cycles <= 2 * alone_cycles + 2000, $sformatf(
               "the busy QPs slowed from %0d to %0d cycles beside the waiting QPs",
               alone_cycles,
               shared_cycles
               ));
      foreach (pairs[i]) expect_all_success(0, pairs[i].qpn[0]);
    endfunction
  endclass

  // Review row 17: Modify to RST while the QP's WQE fetches and ACK timeouts are in flight
  class test_reset_during_fetch extends rcz_tb_recovery_test;
    int holds[$];
    int link_hold;
    int unsigned modify_cycle;

    function new();
      super.new("reset_during_fetch");
    endfunction

    virtual task run();
      qp_attr_t attr_a = attributes(3'd3, random_psn());
      pair_t victim;
      pair_t pair;
      rcz_sw_qp entry;
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(3'd3, random_psn()), 5, 5, victim);
      for (int i = 0; i < 3; i++)
        setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 6, 6, pair);

      // The peer's responses never reach the victim, so its timer fires and it fetches again
      link_hold = env.link_hold_rule(1, -1, victim.qpn[0], -1, 1, -1);
      for (int n = 0; n < 16; n++) post_op(0, victim, WQE_OP_WRITE, 1024);
      ring(0, victim);
      for (int i = 1; i < pairs.size(); i++) begin
        random_ops(0, pairs[i], 12, 2 * pairs[i].pmtu);
        random_ops(1, pairs[i], 6, 2 * pairs[i].pmtu);
      end
      wait_rewinds(0, victim.qpn[0], 1, 60000);

      // Hold the next fetches of the victim's WQEs, then reset it while they are in flight and
      // the other QPs fetch new work
      entry = env.sw[0].qps[victim.qpn[0]];
      for (int n = 0; n < 16; n++)
        holds.push_back(env.mem_arm_read_hold(
                        0, entry.sq_base + longint'(n * SQ_WQE_BYTES), 1, 500));
      for (int i = 1; i < pairs.size(); i++) begin
        for (int n = 0; n < 10; n++) post_op(0, pairs[i], WQE_OP_WRITE, 1 + rng.below(2048));
      end
      start = env.cycle();
      while (env.mem_read_hold_fired(0, holds[0]) == 0 && env.cycle() - start < 40000)
        env.wait_cycles(4);
      tb_check(env.mem_read_hold_fired(0, holds[0]) != 0, "the victim fetched no WQE again");
      for (int i = 1; i < pairs.size(); i++) ring(0, pairs[i]);
      modify_cycle = env.cycle();
      tb_note($sformatf("reset_during_fetch: victim to RST at cycle %0d", modify_cycle));
      fork
        to_state(0, victim.qpn[0], QPS_RST);
        to_state(1, victim.qpn[1], QPS_RST);
      join
      env.link_release(1, link_hold, 1'b1);
      wait_complete("reset_during_fetch others");

      // The victim comes back and carries traffic with the others
      tb_note("reset_during_fetch: victim reconnected");
      connect_pair(env.sw[0], env.sw[1], victim.qpn[0], victim.qpn[1], attributes(
                   3'd3, random_psn()), attributes(3'd3, random_psn()));
      foreach (pairs[i]) begin
        random_ops(0, pairs[i], 10, 2 * pairs[i].pmtu);
        random_ops(1, pairs[i], 6, 2 * pairs[i].pmtu);
      end
      wait_complete("reset_during_fetch");
    endtask

    virtual function void check_final();
      int in_flight = 0;
      foreach (holds[i])
        if (env.mem_read_hold_fired(0, holds[i]) != 0 &&
            env.mem_read_hold_fired(0, holds[i]) + 500 > modify_cycle)
          in_flight++;
      tb_note($sformatf("reset_during_fetch: %0d held WQE fetches were in flight at the Modify",
                        in_flight));
      tb_check(in_flight > 0, "no WQE fetch of the victim was in flight at the Modify");
      for (int i = 1; i < pairs.size(); i++) expect_all_success(0, pairs[i].qpn[0]);
    endfunction
  endclass

  // Review row 9: a multi-packet Send to an empty RQ with retry_cnt 1 and rnr_retry 7
  class test_rnr_multi_packet_send extends rcz_tb_recovery_test;
    function new();
      super.new("rnr_multi_packet_send");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a = attributes(3'd3, random_psn());
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a.retry_cnt = 3'd1;
      attr_a.rnr_retry = 3'd7;
      setup_pair(attr_a, attributes(3'd3, random_psn()), 5, 5, pair);
      post_op(0, pair, WQE_OP_SEND, 8192);
      ring(0, pair);
      start = env.cycle();
      while (env.model.engines[1].wire_rnr_naks < 4 && env.cycle() - start < 200000)
        env.wait_cycles(64);
      tb_note($sformatf(
              "rnr_multi_packet_send: %0d RNR NAKs by cycle %0d, receive posted",
              env.model.engines[1].wire_rnr_naks,
              env.cycle()
              ));
      tb_check(qp_pending(0, pair.qpn[0]) == 1, "the Send completed before a receive was posted");
      post_receives(1, pair, 1, 8192);
      wait_complete("rnr_multi_packet_send");
      expect_counter(1, CNT_RNR_NAKS_SENT, 4, 100000);
      expect_counter(1, CNT_SEQ_NAKS_SENT, 0, 0);
      expect_counter(0, CNT_SEQ_NAKS_RCVD, 0, 0);
    endtask

    virtual function void check_final();
      expect_all_success(0, pairs[0].qpn[0]);
    endfunction
  endclass

  // More WQEs and a doorbell arrive while a QP's 16 inline Writes are being sent
  class test_long_visit_doorbell extends rcz_tb_recovery_test;
    function new();
      super.new("long_visit_doorbell");
    endfunction

    function int unsigned writes_sent(pair_t pair);
      frame_q_t frames = frames_to(0, 1'b1, pair.qpn[1]);
      int unsigned count = 0;
      foreach (frames[i]) if (!frames[i].user[0] && frames[i].info.opcode == OPC_WRITE_ONLY) count++;
      return count;
    endfunction

    virtual task run();
      pair_t pair;
      int unsigned triggers[$] = '{1, 3, 5, 8, 12, 15};
      int unsigned base;
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 8, 5, pair);
      for (int n = 0; n < 16; n++) post(0, pair, make_wqe(0, WQE_OP_WRITE, 64, 1'b1));
      ring(0, pair);
      foreach (triggers[round]) begin
        base  = 16 * round;
        start = env.cycle();
        while (writes_sent(pair) < base + triggers[round] && env.cycle() - start < 20000)
          env.wait_cycles(1);
        tb_note($sformatf(
                "long_visit_doorbell: %0d Writes sent, 16 more posted at cycle %0d",
                writes_sent(
                    pair
                ),
                env.cycle()
                ));
        for (int n = 0; n < 16; n++)
          post(0, pair, make_wqe(0, WQE_OP_WRITE, 1 + rng.below(64), 1'b1));
        ring(0, pair);
      end
      wait_complete("long_visit_doorbell");
      expect_clean_link();
    endtask

    virtual function void check_final();
      tb_check(writes_sent(pairs[0]) == 16 * 7, $sformatf(
               "%0d Write frames sent, expected %0d", writes_sent(pairs[0]), 16 * 7));
      expect_all_success(0, pairs[0].qpn[0]);
    endfunction
  endclass

  // Two busy QPs go to ERR while another QP recovers from an ACK timeout
  class test_err_pool_release extends rcz_tb_recovery_test;
    int rule;

    function new();
      super.new("err_pool_release");
    endfunction

    virtual task run();
      qp_attr_t attr_a = attributes(3'd3, random_psn());
      pair_t pair;
      pair_t healthy;
      bit [23:0] last_psn;
      frame_q_t sent;
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < 2; i++)
        setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 6, 6, pair);
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(3'd3, random_psn()), 5, 5, healthy);

      // The busy QPs fill the pool with Writes and Reads
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < 16; n++) begin
          post_op(0, pairs[i], WQE_OP_WRITE, 4096);
          if (n % 2 == 0) post_op(0, pairs[i], WQE_OP_READ, 2048);
        end
        ring(0, pairs[i]);
      end

      // The healthy QP's final ACK is lost
      last_psn = psn_add(env.model.qp(0, healthy.qpn[0]).next_psn, 3);
      rule = env.link_rule(1, LINK_DROP, int'(OPC_ACKNOWLEDGE), healthy.qpn[0], int'(last_psn), 1,
                           int'(AETH_TYPE_ACK));
      for (int n = 0; n < 4; n++) post_op(0, healthy, WQE_OP_WRITE, 1024);
      ring(0, healthy);
      start = env.cycle();
      do begin
        env.wait_cycles(16);
        sent = sent_at(0, healthy, last_psn, 1'b0);
      end while (sent.size() == 0 && env.cycle() - start < 40000);
      tb_check(sent.size() != 0, "the healthy QP's last packet never left");

      tb_note($sformatf("err_pool_release: busy QPs to ERR at cycle %0d", env.cycle()));
      to_state(0, pairs[0].qpn[0], QPS_ERR);
      to_state(0, pairs[1].qpn[0], QPS_ERR);
      wait_complete("err_pool_release");

      // The healthy QP keeps working
      for (int n = 0; n < 8; n++) post_op(0, healthy, n % 3 == 0 ? WQE_OP_READ : WQE_OP_WRITE, 2048);
      ring(0, healthy);
      wait_complete("err_pool_release healthy QP");
      expect_counter(0, CNT_TIMEOUTS, 1, 1000);
    endtask

    virtual function void check_final();
      tb_check(env.link_rule_fired(1, rule) != 0, "the healthy QP's final ACK was not dropped");
      tb_check(timeout_rewinds(0, pairs[2].qpn[0]) >= 1, "the healthy QP never timed out");
      expect_all_success(0, pairs[2].qpn[0]);
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
