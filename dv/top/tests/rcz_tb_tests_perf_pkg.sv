// Performance measurements at the stream ports

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_perf_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;

  function automatic bit is_write_frame(rcz_tb_frame frame);
    return !frame.user[0] && frame.info.is_roce &&
        frame.info.opcode inside {OPC_WRITE_FIRST, OPC_WRITE_MIDDLE, OPC_WRITE_LAST, OPC_WRITE_ONLY};
  endfunction

  // Cycle of the first Write frame an engine sent, 0 if none
  function automatic int unsigned first_write_cycle(rcz_tb_env env, int side);
    frame_q_t frames = env.tx_log(side);
    foreach (frames[i]) if (is_write_frame(frames[i])) return frames[i].first_cycle;
    return 0;
  endfunction

  // Base of the measurements: the stated conditions and a verdict line
  class rcz_tb_perf_test extends rcz_tb_test;
    function new(string test_name);
      super.new(test_name);
    endfunction

    // Two-cycle link, no stream backpressure, fixed host latency
    task conditions(int unsigned read_latency);
      env.link_latency(2);
      for (int side = 0; side < 2; side++) begin
        env.mem_fixed(side, read_latency, 20);
        env.tx_ready_gap(side, 0);
        env.rx_valid_gap(side, 0);
        env.exc_ready_gap(side, 0);
      end
      env.model.check_overlap = 1'b0;
    endtask

    // Connections for the measurements; a longer ACK timeout keeps load from firing it
    function qp_attr_t perf_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd6;
      return attr;
    endfunction

    task perf_pairs(int count, int unsigned sq_log, bit [2:0] pmtu);
      pair_t pair;
      for (int i = 0; i < count; i++)
        setup_pair(perf_attributes(pmtu), perf_attributes(pmtu), sq_log, 1, pair);
      note_pair(pair);
    endtask

    function void verdict(string figure, real measured, real target, bit at_least, string unit);
      bit pass = at_least ? measured >= target : measured <= target;
      tb_note($sformatf(
              "%s: %s %0.2f %s, target %s %0.2f: %s",
              name,
              figure,
              measured,
              unit,
              at_least ? "at least" : "at most",
              target,
              pass ? "PASS" : "FAIL"
              ));
      if (!pass) tb_fail($sformatf("%s: %s misses its target", name, figure));
    endfunction

    // Wait until a cycle is reached, with a limit on the wait
    task wait_until(int unsigned target_cycle);
      while (env.cycle() < target_cycle) env.wait_cycles(256);
    endtask

    task wait_first_write(int side, output int unsigned first);
      int unsigned start = env.cycle();
      first = 0;
      while (first == 0 && env.cycle() - start < 200000) begin
        env.wait_cycles(64);
        first = first_write_cycle(env, side);
      end
      if (first == 0)
        tb_fail($sformatf("%s: no Write frame left engine %s", name, side == 0 ? "A" : "B"));
    endtask

    function int unsigned write_frames_between(int side, int unsigned from, int unsigned end_cycle);
      frame_q_t frames = env.tx_log(side);
      int unsigned count = 0;
      foreach (frames[i])
      if (is_write_frame(
              frames[i]
          ) && frames[i].first_cycle >= from && frames[i].first_cycle < end_cycle)
        count++;
      return count;
    endfunction
  endclass

  // 4 KiB Writes on 64 QPs: payload bits per cycle
  class test_perf_4k_64qp extends rcz_tb_perf_test;
    function new();
      super.new("perf_4k_64qp");
    endfunction

    virtual task run();
      int unsigned first;
      longint unsigned bytes = 0;
      frame_q_t frames;
      if (env.pmtu_max < 4096) begin
        tb_fail("perf_4k_64qp needs PMTU_MAX 4096");
        return;
      end
      conditions(400);
      env.set_timeout(4000000);
      perf_pairs(64, 5, 3'd5);
      foreach (pairs[i])
        for (int n = 0; n < 16; n++) post(0, pairs[i], make_wqe(0, WQE_OP_WRITE, 4096, 1'b0, 1'b0));
      foreach (pairs[i]) ring(0, pairs[i]);
      wait_first_write(0, first);
      wait_until(first + 50000 + 100);
      frames = env.tx_log(0);
      foreach (frames[i])
        if (is_write_frame(
                frames[i]
            ) && frames[i].first_cycle >= first && frames[i].first_cycle < first + 50000)
          bytes += longint'(frames[i].info.payload_length);
      verdict("Write payload", real'(bytes) * 8.0 / 50000.0, 237.0, 1'b1, "bits per cycle");
      wait_complete("perf_4k_64qp", 3000000);
    endtask
  endclass

  // 64-byte inline Writes on 256 QPs in each direction: frames per cycle
  class test_perf_64b_256qp extends rcz_tb_perf_test;
    function new();
      super.new("perf_64b_256qp");
    endfunction

    virtual task run();
      int unsigned first  [2];
      int unsigned frames;
      conditions(400);
      env.set_timeout(4000000);
      perf_pairs(256, 5, 3'd3);
      for (int side = 0; side < 2; side++)
        foreach (pairs[i])
          for (int n = 0; n < 24; n++) post(side, pairs[i], make_wqe(side, WQE_OP_WRITE, 64, 1'b1));
      fork
        foreach (pairs[i]) ring(0, pairs[i]);
        foreach (pairs[i]) ring(1, pairs[i]);
      join
      wait_first_write(0, first[0]);
      wait_first_write(1, first[1]);
      wait_until((first[0] > first[1] ? first[0] : first[1]) + 22000 + 100);
      for (int side = 0; side < 2; side++) begin
        frames = write_frames_between(side, first[side] + 2000, first[side] + 22000);
        verdict($sformatf("Write frames per 4 cycles from %s", side == 0 ? "A" : "B"),
                real'(frames) * 4.0 / 20000.0, 1.0, 1'b1, "frames");
      end
      wait_complete("perf_64b_256qp", 3000000);
    endtask
  endclass

  // 64-byte inline Writes on one QP in each direction, with the round trip
  class test_perf_64b_1qp extends rcz_tb_perf_test;
    function new();
      super.new("perf_64b_1qp");
    endfunction

    virtual task run();
      int unsigned first[2];
      int unsigned frames;
      pair_t pair;
      conditions(400);
      env.set_timeout(4000000);
      setup_pair(perf_attributes(3'd3), perf_attributes(3'd3), 13, 1, pair);
      for (int side = 0; side < 2; side++)
        for (int n = 0; n < 6000; n++) post(side, pair, make_wqe(side, WQE_OP_WRITE, 64, 1'b1));
      fork
        ring(0, pair);
        ring(1, pair);
      join
      wait_first_write(0, first[0]);
      wait_first_write(1, first[1]);
      wait_until((first[0] > first[1] ? first[0] : first[1]) + 22000 + 100);
      for (int side = 0; side < 2; side++) begin
        frames = write_frames_between(side, first[side] + 2000, first[side] + 22000);
        verdict($sformatf("Write frames per 4 cycles from %s", side == 0 ? "A" : "B"),
                real'(frames) * 4.0 / 20000.0, 1.0, 1'b1, "frames");
        round_trip(side, first[side] + 2000, first[side] + 22000);
      end
      wait_complete("perf_64b_1qp", 3000000);
    endtask

    // First beat of PSN n to first beat of PSN n + 16
    task round_trip(int side, int unsigned from, int unsigned end_cycle);
      frame_q_t frames = env.tx_log(side);
      int unsigned sent[int];
      int unsigned worst = 0;
      longint unsigned total = 0;
      int unsigned samples = 0;
      int later;
      foreach (frames[i])
        if (is_write_frame(frames[i]) && !sent.exists(int'(frames[i].info.psn)))
          sent[int'(frames[i].info.psn)] = frames[i].first_cycle;
      foreach (sent[psn]) begin
        later = int'(psn_add(24'(psn), 16));
        if (sent[psn] < from || sent[psn] >= end_cycle || !sent.exists(later)) continue;
        samples++;
        total += longint'(sent[later]) - longint'(sent[psn]);
        if (sent[later] - sent[psn] > worst) worst = sent[later] - sent[psn];
      end
      tb_note($sformatf(
              "%s: round trip from %s over %0d samples: mean %0.1f, worst %0d cycles",
              name,
              side == 0 ? "A" : "B",
              samples,
              samples == 0 ? 0.0 : real'(total) / real'(samples),
              worst
              ));
      if (samples == 0) tb_fail("no round trip measured");
      else
        verdict($sformatf("worst round trip from %s", side == 0 ? "A" : "B"), real'(worst), 64.0,
                1'b0, "cycles");
    endtask
  endclass

  // Sequence NAK to the first re-sent packet
  class test_perf_nak_retransmit extends rcz_tb_perf_test;
    function new();
      super.new("perf_nak_retransmit");
    endfunction

    virtual task run();
      pair_t pair;
      bit [23:0] first_psn;
      frame_q_t received;
      frame_q_t sent;
      int unsigned nak_cycle = 0;
      int unsigned resent_cycle = 0;
      if (env.pmtu_max < 4096) begin
        tb_fail("perf_nak_retransmit needs PMTU_MAX 4096");
        return;
      end
      conditions(400);
      setup_pair(perf_attributes(3'd5), perf_attributes(3'd5), 5, 5, pair);
      first_psn = env.model.qp(0, pair.qpn[0]).next_psn;
      void'(env.link_rule(
          0, LINK_DROP, int'(OPC_WRITE_MIDDLE), pair.qpn[1], int'(psn_add(first_psn, 2)), 1, -1
      ));
      post_op(0, pair, WQE_OP_WRITE, 20480);
      ring(0, pair);
      wait_complete("perf_nak_retransmit");
      received = frames_to(0, 1'b0, pair.qpn[0]);
      foreach (received[i]) begin
        if (received[i].info.opcode == OPC_ACKNOWLEDGE &&
            received[i].info.aeth_syndrome[6:5] == AETH_TYPE_NAK) begin
          nak_cycle = received[i].last_cycle;
          break;
        end
      end
      sent = frames_to(0, 1'b1, pair.qpn[1]);
      foreach (sent[i]) begin
        if (sent[i].first_cycle > nak_cycle && sent[i].info.psn == psn_add(
                first_psn, 2
            ) && nak_cycle != 0) begin
          resent_cycle = sent[i].first_cycle;
          break;
        end
      end
      if (nak_cycle == 0 || resent_cycle == 0) begin
        tb_fail($sformatf(
                "perf_nak_retransmit: NAK at cycle %0d, re-sent packet at cycle %0d",
                nak_cycle,
                resent_cycle
                ));
        return;
      end
      verdict("NAK to re-sent packet", real'(resent_cycle - nak_cycle), 464.0, 1'b0, "cycles");
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
