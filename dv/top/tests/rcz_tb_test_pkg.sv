// Test base and traffic routines of the two-engine testbench

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_test_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;

  // Members are set by the tests that derive from these classes
  /* verilator lint_off UNUSEDSIGNAL */

  // One connection: qpn[side] is the QP of engine A (0) or B (1)
  typedef struct {
    int qpn[2];
    int unsigned pmtu;
  } pair_t;

  typedef struct {
    int side;
    counter_e index;
    longint min;
    longint max;
  } counter_rule_t;

  typedef int int_q_t[$];

  class rcz_tb_test;
    string name;
    rcz_tb_env env;
    rcz_tb_rand rng;
    pair_t pairs[$];
    counter_rule_t counter_rules[$];
    int unsigned complete_limit = 1000000;
    int unsigned quiet_cycles = 2000;
    int unsigned quiet_limit = 200000;
    int unsigned receive_length = 4096;
    bit host_errors_injected[2];
    int unsigned frames_to_inject;

    function new(string test_name);
      name = test_name;
      rng  = new(instance_seed({"test.", test_name}));
    endfunction

    // Release the engines, bring them up and poll their CQs
    virtual task startup();
      env.start();
      start_pollers();
    endtask

    virtual task run();
    endtask

    // Checks of a test after the counters are read
    virtual function void check_final();
    endfunction

    // What a test still waits for when the watchdog fires
    virtual function void report_hang();
    endfunction

    task start_pollers();
      fork
        env.sw[0].poller();
        env.sw[1].poller();
      join_none
    endtask

    function void expect_counter(int side, counter_e index, longint min, longint max);
      counter_rule_t rule;
      rule.side  = side;
      rule.index = index;
      rule.min   = min;
      rule.max   = max;
      counter_rules.push_back(rule);
    endfunction

    // Counters that a clean link keeps at zero
    function void expect_clean_link();
      for (int side = 0; side < 2; side++) begin
        expect_counter(side, CNT_RETRANSMITS, 0, 0);
        expect_counter(side, CNT_TIMEOUTS, 0, 0);
        expect_counter(side, CNT_SEQ_NAKS_SENT, 0, 0);
        expect_counter(side, CNT_SEQ_NAKS_RCVD, 0, 0);
        expect_counter(side, CNT_DUP_REQUESTS, 0, 0);
        expect_counter(side, CNT_DUP_READS, 0, 0);
        expect_counter(side, CNT_TX_STALE_DROPS, 0, 0);
        expect_counter(side, CNT_TX_ABORTS, 0, 0);
      end
    endfunction

    // QPs

    function qp_attr_t attributes(bit [2:0] pmtu, bit [23:0] sq_psn);
      qp_attr_t attr = default_attributes();
      attr.pmtu   = pmtu;
      attr.sq_psn = sq_psn;
      attr.sport  = 16'(16'hc000 + rng.below(4096));
      return attr;
    endfunction

    function bit [2:0] random_pmtu();
      return 3'(rng.range(1, int'(pmtu_code(env.pmtu_max))));
    endfunction

    function bit [23:0] random_psn();
      return 24'(rng.next32());
    endfunction

    // Create one QP on each engine and connect them
    task setup_pair(qp_attr_t attr_a, qp_attr_t attr_b, int unsigned sq_log, int unsigned rq_log,
                    output pair_t pair);
      int qpn_a;
      int qpn_b;
      fork
        env.sw[0].create_qp(sq_log, rq_log, qpn_a);
        env.sw[1].create_qp(sq_log, rq_log, qpn_b);
      join
      pair.qpn[0] = qpn_a;
      pair.qpn[1] = qpn_b;
      pair.pmtu   = pmtu_bytes(attr_a.pmtu);
      if (attr_a.pmtu != attr_b.pmtu)
        tb_fail("test error: both ends of a connection need one path MTU");
      connect_pair(env.sw[0], env.sw[1], qpn_a, qpn_b, attr_a, attr_b);
      pairs.push_back(pair);
    endtask

    function void note_pair(pair_t pair);
      tb_note($sformatf(
              "%s: connection of A QP %0d and B QP %0d, PMTU %0d",
              name,
              pair.qpn[0],
              pair.qpn[1],
              pair.pmtu
              ));
    endfunction

    task setup_pairs(int count, int unsigned sq_log, int unsigned rq_log, bit random_mtu = 1'b1,
                     bit [2:0] pmtu = 3'd3);
      pair_t pair;
      bit [2:0] code;
      for (int i = 0; i < count; i++) begin
        code = random_mtu ? random_pmtu() : pmtu;
        setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), sq_log, rq_log,
                   pair);
      end
      tb_note($sformatf("%s: %0d connections up at cycle %0d", name, count, env.cycle()));
    endtask

    // Work

    // A WQE with fresh buffers; remote buffers are on the peer's registered region
    function rcz_sw_wqe make_wqe(int side, bit [7:0] opcode, int unsigned length,
                                 bit use_inline = 1'b0, bit fill = 1'b1);
      rcz_tb_sw local_sw = env.sw[side];
      rcz_tb_sw remote_sw = env.sw[1-side];
      rcz_sw_wqe wqe = new();
      longint unsigned remote_host;
      wqe.opcode = opcode;
      wqe.length = length;
      wqe.flags  = use_inline ? WQE_FLAG_INLINE : 8'd0;
      if (use_inline && opcode != WQE_OP_READ) wqe.inline_data = local_sw.random_bytes(length);
      else wqe.local_address = local_sw.alloc_buffer(length, 1, fill);
      if (opcode != WQE_OP_SEND) begin
        remote_host = remote_sw.alloc_buffer(length, 1, fill);
        wqe.remote_address = remote_sw.remote_va(remote_host);
        wqe.rkey = remote_sw.buffer_rkey();
      end
      return wqe;
    endfunction

    // Post one WQE, waiting for ring space
    task post(int side, pair_t pair, rcz_sw_wqe wqe);
      int qpn = pair.qpn[side];
      while (!env.sw[side].post_send(
          qpn, wqe
      )) begin
        if (env.sw[side].qps[qpn].sq_pending.size() > 0) env.sw[side].ring_sq(qpn);
        env.wait_cycles(16);
      end
    endtask

    task ring(int side, pair_t pair);
      env.sw[side].ring_sq(pair.qpn[side]);
    endtask

    task post_op(int side, pair_t pair, bit [7:0] opcode, int unsigned length,
                 bit use_inline = 1'b0);
      post(side, pair, make_wqe(side, opcode, length, use_inline));
    endtask

    // Receive buffers of one length, then the RQ doorbell
    task post_receives(int side, pair_t pair, int count, int unsigned length);
      int qpn = pair.qpn[side];
      longint unsigned address;
      for (int i = 0; i < count; i++) begin
        address = env.sw[side].alloc_buffer(length);
        while (!env.sw[side].post_receive(
            qpn, address, length
        )) begin
          env.sw[side].ring_rq(qpn);
          env.wait_cycles(16);
        end
      end
      env.sw[side].ring_rq(qpn);
    endtask

    function int unsigned random_length(int unsigned pmtu, int unsigned max_length);
      int unsigned choice = rng.below(10);
      int unsigned length;
      case (choice)
        0: length = rng.below(5);
        1: length = pmtu - 1;
        2: length = pmtu;
        3: length = pmtu + 1;
        4: length = 2 * pmtu + rng.below(3);
        5: length = rng.range(1, 64);
        default: length = rng.range(0, int'(max_length));
      endcase
      return length > max_length ? max_length : length;
    endfunction

    // Random Sends, Writes and Reads on one connection in one direction
    task random_ops(int side, pair_t pair, int count, int unsigned max_length, int send_share = 34,
                    int write_share = 33);
      rcz_sw_wqe wqes[$];
      int sends = 0;
      int draw;
      bit [7:0] opcode;
      int unsigned length;
      bit use_inline;
      for (int i = 0; i < count; i++) begin
        draw = int'(rng.below(100));
        opcode = draw < send_share ? WQE_OP_SEND : draw < send_share + write_share ?
            WQE_OP_WRITE : WQE_OP_READ;
        length = random_length(pair.pmtu, max_length);
        use_inline = length <= 64 && rng.permille(400);
        if (opcode == WQE_OP_SEND) begin
          sends++;
          if (length > receive_length) length = receive_length;
        end
        wqes.push_back(make_wqe(side, opcode, length, use_inline));
      end

      // Receive buffers first, so no Send waits for one
      if (sends > 0) post_receives(1 - side, pair, sends, receive_length);
      foreach (wqes[i]) begin
        post(side, pair, wqes[i]);
        if (rng.permille(250)) ring(side, pair);
      end
      ring(side, pair);
    endtask

    // A frame for firmware: a Send Only to QP1 of one engine from its peer
    function byte_q_t qp1_frame(int side, int unsigned length);
      roce_header_t header = default_header();
      byte_q_t data;
      header.dst_mac = env.sw[side].mac;
      header.src_mac = env.sw[1-side].mac;
      header.dst_ip = env.sw[side].ip;
      header.src_ip = env.sw[1-side].ip;
      header.dqpn = 24'd1;
      header.opcode = OPC_SEND_ONLY;
      header.migreq = 1'b1;
      for (int unsigned i = 0; i < length; i++) data.push_back(8'(i * 7 + side));
      return build_roce_frame(header, data);
    endfunction

    // Random ready gaps on mac_tx (up to tx_gap_max) and the exception stream, AXI4-Lite wait
    // states, and QP1 frames for the exception stream during the traffic. The knobs have a
    // generator of their own, so the traffic of a seed stays the same.
    task backpressure(int unsigned tx_gap_max, int unsigned frames);
      rcz_tb_rand knobs = new(instance_seed({"test.", name, ".backpressure"}));
      int unsigned gaps[2];
      for (int side = 0; side < 2; side++) begin
        if (tx_gap_max > 0) env.tx_ready_gap(side, knobs.below(tx_gap_max));
        gaps[side] = knobs.range(100, 800);
        env.exc_ready_gap(side, gaps[side]);
        env.axil_delay(side, knobs.range(1, 12));
      end
      tb_note($sformatf(
              "%s: exception ready gaps %0d and %0d per mille, AXI4-Lite wait states, %0d QP1 frames",
              name,
              gaps[0],
              gaps[1],
              frames
              ));
      frames_to_inject += frames;
      fork
        for (int i = 0; i < int'(frames); i++) begin
          env.wait_cycles(knobs.range(200, 4000));
          env.inject(i % 2, qp1_frame(i % 2, knobs.range(0, 2000)), 1'b0);
          frames_to_inject--;
        end
      join_none
    endtask

    // Wait until every posted WQE has its completion
    task wait_complete(string what, int unsigned limit = 0);
      int unsigned start = env.cycle();
      if (limit == 0) limit = complete_limit;
      while (env.model.pending(
          0
      ) + env.model.pending(
          1
      ) > 0) begin
        if (env.cycle() - start > limit) begin
          tb_fail($sformatf("%s: completions missing after %0d cycles", what, limit));
          tb_note($sformatf("pending A:%s", env.model.pending_text(0)));
          tb_note($sformatf("pending B:%s", env.model.pending_text(1)));
          return;
        end
        env.wait_cycles(32);
      end
      tb_note($sformatf(
              "%s: every completion in by cycle %0d (%0d cycles)",
              what,
              env.cycle(),
              env.cycle() - start
              ));
    endtask

    // Wait until no frame moves for a while
    task wait_quiet();
      int unsigned start = env.cycle();
      int unsigned last_change = env.cycle();
      int unsigned seen = env.tx_frames(0) + env.tx_frames(1) + env.rx_frames(0) + env.rx_frames(1);
      int unsigned now;
      while (env.cycle() - last_change < quiet_cycles) begin
        env.wait_cycles(64);
        now = env.tx_frames(0) + env.tx_frames(1) + env.rx_frames(0) + env.rx_frames(1);
        if (now != seen || !env.link_idle() || !env.inject_idle(0) || !env.inject_idle(1) ||
            frames_to_inject != 0) begin
          seen = now;
          last_change = env.cycle();
        end
        if (env.cycle() - start > quiet_limit) begin
          tb_fail($sformatf("the engines still send frames %0d cycles after the test", quiet_limit
                  ));
          return;
        end
      end
    endtask

    // Frames of one direction and QP in port order
    function frame_q_t frames_to(int side, bit tx, int dqpn);
      frame_q_t all = tx ? env.tx_log(side) : env.rx_log(side);
      frame_q_t selected;
      foreach (all[i])
      if (all[i].info.is_roce && int'(all[i].info.dqpn) == dqpn) selected.push_back(all[i]);
      return selected;
    endfunction

    // End of every test: settle, collect, compare, report
    virtual task finish();
      bit ok;
      bit [31:0] status;
      bit [31:0] value;
      wait_quiet();
      env.sw[0].stop_polling = 1'b1;
      env.sw[1].stop_polling = 1'b1;
      env.wait_cycles(env.sw[0].poll_interval + 2);
      env.sw[0].poll_all(1'b1);
      env.sw[1].poll_all(1'b1);
      fork
        finish_side(0);
        finish_side(1);
      join
      foreach (counter_rules[i]) begin
        value = env.sw[counter_rules[i].side].counters[counter_rules[i].index];
        if (longint'(value) < counter_rules[i].min || longint'(value) > counter_rules[i].max)
          tb_fail($sformatf(
                  "%s counter %s is %0d, expected %0d to %0d",
                  counter_rules[i].side == 0 ? "A" : "B",
                  counter_rules[i].index.name(),
                  value,
                  counter_rules[i].min,
                  counter_rules[i].max
                  ));
      end
      check_final();
      for (int side = 0; side < 2; side++) begin
        env.model.final_check(side, env.sw[side].port.memory());
        env.sw[side].check_fences();
        env.model.summary(side);
        tb_note($sformatf(
                "scoreboard %s: counters%s", side == 0 ? "A" : "B", env.sw[side].counters_text()));
      end
      tb_note($sformatf(
              "scoreboard: %0d CQEs, %0d frames checked, %0d bytes of host memory compared, %0d model errors",
              env.model.cqes_checked,
              env.model.frames_checked,
              env.model.bytes_compared,
              env.model.errors
              ));
      env.capture_check(ok);
      tb_finish(name);
    endtask

    task finish_side(int side);
      bit [31:0] status;
      env.sw[side].drain_events();
      env.sw[side].read_counters();
      env.sw[side].read(REG_STATUS, status);
      if (status != 0)
        tb_fail($sformatf("%s: STATUS 0x%08x at the end", env.sw[side].name, status));
      if (env.irq(side)) tb_fail($sformatf("%s: irq high at the end", env.sw[side].name));
      env.model.check_counters(side, env.sw[side].counters);
      if (!host_errors_injected[side] && (env.sw[side].counters[CNT_HOST_RD_ERRS] != 0 ||
                                          env.sw[side].counters[CNT_HOST_WR_ERRS] != 0))
        tb_fail($sformatf("%s: host errors counted without an injected error", env.sw[side].name));
    endtask
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
