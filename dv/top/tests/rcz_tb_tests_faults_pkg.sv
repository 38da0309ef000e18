// Tests with link faults

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_faults_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_reset_pkg::*;

  // Request frames of a QP at one PSN, in wire order
  function automatic frame_q_t requests_at(rcz_tb_test test, int side, int dqpn, bit [23:0] psn);
    frame_q_t frames = test.frames_to(side, 1'b1, dqpn);
    frame_q_t selected;
    foreach (frames[i])
    if (!frames[i].user[0] && frames[i].info.opcode <= OPC_READ_REQUEST && frames[i].info.psn == psn)
      selected.push_back(frames[i]);
    return selected;
  endfunction

  // The link drops the third packet of a five-packet Write
  class test_nak_third_of_five extends rcz_tb_test;
    bit [23:0] first_psn;
    int rule;

    function new();
      super.new("nak_third_of_five");
    endfunction

    virtual task run();
      pair_t pair;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 5, 5, pair);
      first_psn = env.model.qp(0, pair.qpn[0]).next_psn;
      rule = env.link_rule(0, LINK_DROP, int'(OPC_WRITE_MIDDLE), pair.qpn[1],
                           int'(psn_add(first_psn, 2)), 1, -1);
      post_op(0, pair, WQE_OP_WRITE, 5 * pair.pmtu);
      ring(0, pair);
      wait_complete("nak_third_of_five");
      expect_counter(0, CNT_RETRANSMITS, 1, 1);
      expect_counter(0, CNT_SEQ_NAKS_RCVD, 1, 1);
      expect_counter(0, CNT_TIMEOUTS, 0, 0);
      expect_counter(1, CNT_SEQ_NAKS_SENT, 1, 1);
      expect_counter(1, CNT_DUP_REQUESTS, 0, 0);
    endtask

    virtual function void check_final();
      frame_q_t third = requests_at(this, 0, pairs[0].qpn[1], psn_add(first_psn, 2));
      tb_check(env.link_rule_fired(0, rule) != 0, "the link never dropped the third packet");
      tb_check(third.size() == 2, $sformatf(
               "packet 3 was sent %0d times, expected twice", third.size()));
      if (third.size() == 2)
        tb_check(third[1].info.opcode == OPC_WRITE_MIDDLE, $sformatf(
                 "packet 3 was sent again as %s", opcode_name(third[1].info.opcode)));
      tb_check(env.model.wire_rewinds(0) == 1, $sformatf(
               "A rewound %0d times, expected once", env.model.wire_rewinds(0)));
    endfunction
  endclass

  // The link drops a Read response, which forces one duplicate Read
  class test_lost_read_response extends rcz_tb_test;
    bit [23:0] first_psn;
    int rule;

    function new();
      super.new("lost_read_response");
    endfunction

    virtual task run();
      pair_t pair;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 5, 5, pair);
      first_psn = env.model.qp(0, pair.qpn[0]).next_psn;
      rule = env.link_rule(
          1,
          LINK_DROP,
          int'(OPC_READ_RESPONSE_MIDDLE),
          pair.qpn[0],
          int'(psn_add(
              first_psn, 1
          )),
          1,
          -1
      );
      post_op(0, pair, WQE_OP_READ, 4 * pair.pmtu);
      ring(0, pair);
      wait_complete("lost_read_response");
      expect_counter(0, CNT_RETRANSMITS, 1, 1);
      expect_counter(0, CNT_TIMEOUTS, 0, 0);
      expect_counter(1, CNT_DUP_READS, 1, 1);
      expect_counter(1, CNT_SEQ_NAKS_SENT, 0, 0);
    endtask

    virtual function void check_final();
      rcz_ref_qp entry = env.model.qp(0, pairs[0].qpn[0]);
      frame_q_t  again = requests_at(this, 0, pairs[0].qpn[1], psn_add(first_psn, 1));
      tb_check(env.link_rule_fired(1, rule) != 0, "the link never dropped the Read response");
      tb_check(
          entry.wire_read_requests == 2, $sformatf(
          "A sent %0d Read Requests, expected the first and one duplicate", entry.wire_read_requests
          ));
      tb_check(again.size() == 1 && again[0].info.opcode == OPC_READ_REQUEST,
               "the duplicate Read does not start at the lost response's PSN");
    endfunction
  endclass

  // The link drops the final ACK, which forces a timeout and a duplicate ACK
  class test_lost_final_ack_timeout extends rcz_tb_test;
    bit [23:0] first_psn;
    int rule;
    int unsigned probe_cycle;
    int unsigned ring_cycle;
    int unsigned expiry_earliest;
    int unsigned expiry_latest;

    function new();
      super.new("lost_final_ack_timeout");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a = attributes(3'd3, random_psn());
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(3'd3, random_psn()), 5, 5, pair);
      post_receives(1, pair, 16, 1024);
      first_psn = env.model.qp(0, pair.qpn[0]).next_psn;
      rule = env.link_rule(1, LINK_DROP, int'(OPC_ACKNOWLEDGE), pair.qpn[0], int'(first_psn), 1,
                           int'(AETH_TYPE_ACK));
      post_op(0, pair, WQE_OP_SEND, 200);
      ring_cycle = env.cycle();
      ring(0, pair);
      watch_expiry();
      wait_complete("lost_final_ack_timeout", 100000);

      // Later Sends are not held at LSN
      probe_cycle = env.cycle();
      for (int i = 0; i < 8; i++) post_op(0, pair, WQE_OP_SEND, 256);
      ring(0, pair);
      wait_complete("lost_final_ack_timeout Sends");
      expect_counter(0, CNT_TIMEOUTS, 1, 1);
      expect_counter(0, CNT_RETRANSMITS, 1, 1);
      expect_counter(1, CNT_DUP_REQUESTS, 1, 1);
    endtask

    // Poll TIMEOUTS until it steps; the expiry lies between the last read that saw 0 being
    // issued and the first read that saw 1 returning
    task watch_expiry();
      bit [31:0] value = 0;
      int unsigned issued = env.cycle();
      expiry_earliest = issued;
      while (value == 0 && env.cycle() - ring_cycle < 100000) begin
        expiry_earliest = issued;
        issued = env.cycle();
        env.sw[0].read_counter(CNT_TIMEOUTS, value);
      end
      expiry_latest = env.cycle();
      tb_check(value != 0, "TIMEOUTS never stepped");
    endtask

    // Expiry within T to T + 2 ticks of the timer's start, which lies between the doorbell
    // and the Send's first beat on the wire (interface, "Timeouts")
    function void check_expiry();
      frame_q_t sent = requests_at(this, 0, pairs[0].qpn[1], first_psn);
      longint unsigned ticks = timeout_ticks(5'd1);
      int unsigned wire_cycle;
      if (sent.size() == 0) return;
      wire_cycle = sent[0].first_cycle;
      tb_note($sformatf(
              "lost_final_ack_timeout: timeout code 1 is T = %0d ticks; doorbell at cycle %0d, Send on the wire at %0d, TIMEOUTS stepped between %0d and %0d",
              ticks,
              ring_cycle,
              wire_cycle,
              expiry_earliest,
              expiry_latest
              ));
      tb_note($sformatf(
              "lost_final_ack_timeout: expiry %0.2f to %0.2f ticks after the Send left, bound %0d to %0d ticks",
              real'(expiry_earliest - wire_cycle) / 1024.0,
              real'(expiry_latest - wire_cycle) / 1024.0,
              ticks,
              ticks + 2
              ));
      tb_check(longint'(expiry_latest - ring_cycle) >= ticks * 1024, $sformatf(
               "the ACK timeout fired %0d cycles after the doorbell, before T = %0d ticks",
               expiry_latest - ring_cycle,
               ticks
               ));
      tb_check(longint'(expiry_earliest - wire_cycle) <= (ticks + 2) * 1024, $sformatf(
               "the ACK timeout fired %0d cycles after the Send left, after T + 2 = %0d ticks",
               expiry_earliest - wire_cycle,
               ticks + 2
               ));
    endfunction

    virtual function void check_final();
      int unsigned overlapped = sends_in_flight(this, pairs[0], probe_cycle);
      check_expiry();
      tb_check(env.link_rule_fired(1, rule) != 0, "the link never dropped the final ACK");
      tb_check(requests_at(this, 0, pairs[0].qpn[1], first_psn).size() == 2,
               "the Send was not sent exactly twice");
      tb_note($sformatf(
              "lost_final_ack_timeout: %0d of 7 Sends left before the previous one was acked",
              overlapped
              ));
      tb_check(overlapped >= 1, "every later Send waited for the ACK of the one before");
    endfunction
  endclass

  // Random traffic with drops, duplicates, delays and corruption on both directions
  class test_random_faults extends rcz_tb_test;
    function new();
      super.new("random_faults");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr[2];
      bit [2:0] code;
      for (int side = 0; side < 2; side++) begin
        env.mem_random(side, rng.below(200), rng.below(200), rng.range(2, 20), rng.range(40, 200));
        env.link_faults(side, 15, 15, 20, 15);
      end
      for (int i = 0; i < 4; i++) begin
        code = random_pmtu();
        for (int side = 0; side < 2; side++) begin
          attr[side] = attributes(code, random_psn());
          attr[side].timeout = 5'd3;
        end
        setup_pair(attr[0], attr[1], 6, 6, pair);
        tb_note($sformatf(
                "random_faults: connection %0d is QP %0d to QP %0d, PMTU %0d",
                i,
                pair.qpn[0],
                pair.qpn[1],
                pair.pmtu
                ));
      end
      backpressure(300, 8);
      for (int round = 0; round < 2; round++) begin
        foreach (pairs[i]) begin
          random_ops(0, pairs[i], 8, 3 * pairs[i].pmtu);
          random_ops(1, pairs[i], 8, 3 * pairs[i].pmtu);
        end
        wait_complete($sformatf("random_faults round %0d", round), 3000000);
      end
      for (int side = 0; side < 2; side++) env.link_faults(side, 0, 0, 0, 0);
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
