// Traffic tests on a clean link

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_traffic_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;

  // Write a region of the peer, then Read it back on the same QP
  task automatic write_then_read(rcz_tb_test test, int side, pair_t pair, int unsigned length);
    rcz_sw_wqe write_wqe = test.make_wqe(side, WQE_OP_WRITE, length);
    rcz_sw_wqe read_wqe = new();
    read_wqe.opcode = WQE_OP_READ;
    read_wqe.length = length;
    read_wqe.local_address = test.env.sw[side].alloc_buffer(length);
    read_wqe.remote_address = write_wqe.remote_address;
    read_wqe.rkey = write_wqe.rkey;
    test.post(side, pair, write_wqe);
    test.post(side, pair, read_wqe);
  endtask

  // Single- and multi-packet Send, Write and Read on one QP, inline and not
  class test_send_write_read_basic extends rcz_tb_test;
    function new();
      super.new("send_write_read_basic");
    endfunction

    virtual task run();
      pair_t pair;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 120, 20);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 6, 6, pair);
      expect_clean_link();
      post_receives(1, pair, 8, 4096);
      post_receives(0, pair, 4, 4096);

      tb_note("basic: A sends, writes and reads");
      post_op(0, pair, WQE_OP_SEND, 16, 1'b1);
      post_op(0, pair, WQE_OP_SEND, 0);
      post_op(0, pair, WQE_OP_SEND, 100);
      post_op(0, pair, WQE_OP_SEND, 3000);
      post_op(0, pair, WQE_OP_SEND, 64, 1'b1);
      post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      post_op(0, pair, WQE_OP_WRITE, 1);
      post_op(0, pair, WQE_OP_WRITE, 5000);
      post_op(0, pair, WQE_OP_WRITE, 0);
      post_op(0, pair, WQE_OP_WRITE, 1024);
      post_op(0, pair, WQE_OP_READ, 8);
      post_op(0, pair, WQE_OP_READ, 4000);
      post_op(0, pair, WQE_OP_READ, 0);
      post_op(0, pair, WQE_OP_READ, 1025, 1'b1);
      write_then_read(this, 0, pair, 2500);
      ring(0, pair);

      tb_note("basic: B sends, writes and reads");
      post_op(1, pair, WQE_OP_SEND, 33, 1'b1);
      post_op(1, pair, WQE_OP_SEND, 2049);
      post_op(1, pair, WQE_OP_WRITE, 700);
      post_op(1, pair, WQE_OP_READ, 3000);
      ring(1, pair);
      wait_complete("basic");
    endtask
  endclass

  // Many connections with mixed traffic in both directions
  class test_many_qps extends rcz_tb_test;
    function new();
      super.new("many_qps");
    endfunction

    virtual task run();
      setup_pairs(32, 5, 5);
      foreach (pairs[i]) begin
        random_ops(0, pairs[i], 6, 2 * pairs[i].pmtu);
        random_ops(1, pairs[i], 6, 2 * pairs[i].pmtu);
      end
      wait_complete("many_qps");
    endtask
  endclass

  // Messages whose PSNs cross 0xFFFFFF to 0
  class test_psn_wrap extends rcz_tb_test;
    function new();
      super.new("psn_wrap");
    endfunction

    virtual task run();
      pair_t pair;
      bit [23:0] start[3] = '{24'hfffffd, 24'hfffffe, 24'hffffff};
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 80, 20);
      expect_clean_link();

      // One connection per operation, each starting just below the wrap in both directions
      for (int i = 0; i < 3; i++) begin
        setup_pair(attributes(3'd1, start[i]), attributes(3'd1, start[(i+1)%3]), 5, 5, pair);
        note_pair(pair);
      end
      post_receives(1, pairs[2], 4, 2048);
      post_receives(0, pairs[2], 4, 2048);
      for (int side = 0; side < 2; side++) begin
        post_op(side, pairs[0], WQE_OP_WRITE, 1024);
        post_op(side, pairs[0], WQE_OP_WRITE, 300);
        post_op(side, pairs[1], WQE_OP_READ, 1024);
        post_op(side, pairs[1], WQE_OP_READ, 100);
        post_op(side, pairs[2], WQE_OP_SEND, 700);
        post_op(side, pairs[2], WQE_OP_SEND, 1000);
        for (int i = 0; i < 3; i++) ring(side, pairs[i]);
      end
      wait_complete("psn_wrap");
    endtask

    // Each engine sent PSN 0xFFFFFF and then 0 on the first connection
    virtual function void check_final();
      frame_q_t frames;
      bit seen_top;
      bit wrapped;
      for (int side = 0; side < 2; side++) begin
        frames   = frames_to(side, 1'b1, pairs[0].qpn[1-side]);
        seen_top = 1'b0;
        wrapped  = 1'b0;
        foreach (frames[i]) begin
          if (frames[i].info.opcode > OPC_READ_REQUEST) continue;
          if (frames[i].info.psn == 24'hffffff) seen_top = 1'b1;
          else if (seen_top && frames[i].info.psn == 24'h000000) wrapped = 1'b1;
        end
        tb_check(wrapped, $sformatf(
                 "%s never sent PSN 0xFFFFFF then 0 inside a Write", side == 0 ? "A" : "B"));
      end
    endfunction
  endclass

  // Random mix, lengths and QPs with backpressure on every port, clean link
  class test_random_traffic extends rcz_tb_test;
    function new();
      super.new("random_traffic");
    endfunction

    virtual task run();
      int count = rng.range(2, 10);
      for (int side = 0; side < 2; side++) begin
        env.mem_random(side, rng.below(300), rng.below(300), rng.range(2, 20), rng.range(40, 300));
        env.mem_read_interleave(side, rng.permille(500));
        env.tx_ready_gap(side, rng.below(300));
        env.rx_valid_gap(side, rng.below(200));
      end
      setup_pairs(count, 6, 7);
      backpressure(0, 8);
      for (int round = 0; round < 3; round++) begin
        foreach (pairs[i]) begin
          random_ops(0, pairs[i], rng.range(2, 12), 3 * pairs[i].pmtu + 100);
          random_ops(1, pairs[i], rng.range(2, 12), 3 * pairs[i].pmtu + 100);
        end
        env.wait_cycles(rng.range(0, 3000));
      end
      wait_complete("random_traffic");
    endtask
  endclass

  // Review finding 1: Reads and Writes on one QP, no rewind on a clean link
  class test_mixed_order extends rcz_tb_test;
    function new();
      super.new("mixed_order");
    endfunction

    virtual task run();
      pair_t pair;
      bit [7:0] pattern[9] = '{
          WQE_OP_READ,
          WQE_OP_WRITE,
          WQE_OP_SEND,
          WQE_OP_READ,
          WQE_OP_READ,
          WQE_OP_WRITE,
          WQE_OP_SEND,
          WQE_OP_WRITE,
          WQE_OP_READ
      };
      int unsigned lengths[9] = '{3000, 2000, 500, 100, 5000, 64, 4000, 1, 1024};
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 120, 20);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 6, 6, pair);
      expect_clean_link();
      expect_counter(0, CNT_RNR_NAKS_RCVD, 0, 0);
      expect_counter(1, CNT_RNR_NAKS_SENT, 0, 0);
      post_receives(1, pair, 12, 4096);
      for (int i = 0; i < 45; i++) begin
        post_op(0, pair, pattern[i%9], lengths[i%9], lengths[i%9] == 64);
        if (i % 7 == 6) ring(0, pair);
      end
      ring(0, pair);
      wait_complete("mixed_order");
    endtask

    // Responses of one QP leave in PSN order, and no rewind was taken
    virtual function void check_final();
      frame_q_t frames = frames_to(1, 1'b1, pairs[0].qpn[0]);
      bit [23:0] last;
      bit started;
      int unsigned responses = 0;
      foreach (frames[i]) begin
        if (frames[i].user[0] || frames[i].info.opcode < OPC_READ_RESPONSE_FIRST) continue;
        responses++;
        if (started && psn_before(frames[i].info.psn, last))
          tb_fail($sformatf(
                  "B sent %s PSN 0x%06x after a response with PSN 0x%06x",
                  opcode_name(
                      frames[i].info.opcode
                  ),
                  frames[i].info.psn,
                  last
                  ));
        last = frames[i].info.psn;
        started = 1'b1;
      end
      tb_note($sformatf("mixed_order: %0d responses from B in PSN order checked", responses));
      tb_check(env.model.wire_rewinds(0) == 0, $sformatf(
               "A rewound %0d times on a clean link", env.model.wire_rewinds(0)));
      begin
        rcz_ref_qp   entry = env.model.qp(0, pairs[0].qpn[0]);
        int unsigned reads = 0;
        foreach (entry.wqes[i]) if (entry.wqes[i].opcode == WQE_OP_READ) reads++;
        tb_check(entry.wire_read_requests == reads, $sformatf(
                 "A sent %0d Read Requests for %0d Reads", entry.wire_read_requests, reads));
      end
    endfunction
  endclass

  // Review finding 2: QPs blocked on credits and in SQD beside QPs that keep sending
  class test_pool_blocked extends rcz_tb_test;
    int unsigned sqd_from;
    int unsigned sqd_until;
    int blocked_sqd[$];

    function new();
      super.new("pool_blocked");
    endfunction

    task active_round(int first, int count, output int unsigned cycles);
      int unsigned start = env.cycle();
      bit done;
      for (int i = first; i < first + count; i++) begin
        for (int n = 0; n < 16; n++) post_op(0, pairs[i], WQE_OP_WRITE, 4096);
        ring(0, pairs[i]);
      end
      done = 1'b0;
      while (!done) begin
        env.wait_cycles(64);
        done = 1'b1;
        for (int i = first; i < first + count; i++) begin
          rcz_ref_qp entry = env.model.qp(0, pairs[i].qpn[0]);
          if (entry.send_cqes != entry.wqes.size()) done = 1'b0;
        end
        if (env.cycle() - start > 400000) begin
          tb_fail("pool_blocked: the active QPs stopped");
          done = 1'b1;
        end
      end
      cycles = env.cycle() - start;
    endtask

    virtual task run();
      int unsigned baseline;
      int unsigned blocked;
      qp_attr_t attr;
      pair_t pair;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);

      // Connections 0-7 send, 8-19 wait for credits, 20-31 sit in SQD
      for (int i = 0; i < 32; i++)
        setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 5, 5, pair);
      note_pair(pair);
      active_round(0, 8, baseline);
      tb_note($sformatf("pool_blocked: 8 QPs alone took %0d cycles", baseline));

      for (int i = 8; i < 20; i++) begin
        for (int n = 0; n < 16; n++) post_op(0, pairs[i], WQE_OP_SEND, 1024);
        ring(0, pairs[i]);
      end
      attr = default_attributes();
      for (int i = 20; i < 32; i++) begin
        env.sw[0].modify_ok(pairs[i].qpn[0], MASK_STATE, QPS_SQD, attr);
        env.model.expect_event(0, EV_SQ_DRAINED, pairs[i].qpn[0]);
        blocked_sqd.push_back(pairs[i].qpn[1]);
      end
      sqd_from = env.cycle();
      for (int i = 20; i < 32; i++) begin
        for (int n = 0; n < 16; n++) post_op(0, pairs[i], WQE_OP_WRITE, 512);
        ring(0, pairs[i]);
      end
      env.wait_cycles(5000);

      active_round(0, 8, blocked);
      tb_note($sformatf("pool_blocked: 8 QPs beside 24 blocked ones took %0d cycles", blocked));
      tb_check(blocked <= 2 * baseline + 4000, $sformatf(
               "blocked QPs slowed the others: %0d cycles against %0d alone", blocked, baseline));

      // Release: receive buffers for the credit-blocked QPs, RTS for the drained ones
      sqd_until = env.cycle();
      for (int i = 20; i < 32; i++) env.sw[0].modify_ok(pairs[i].qpn[0], MASK_STATE, QPS_RTS, attr);
      for (int i = 8; i < 20; i++) post_receives(1, pairs[i], 16, 1024);
      wait_complete("pool_blocked release");
      expect_counter(1, CNT_RNR_NAKS_SENT, 12, 1000000);
      expect_counter(0, CNT_RNR_NAKS_RCVD, 12, 1000000);
    endtask

    // No request of a QP left while it sat in SQD
    virtual function void check_final();
      frame_q_t frames = env.tx_log(0);
      foreach (frames[i]) begin
        if (frames[i].first_cycle <= sqd_from || frames[i].first_cycle >= sqd_until ||
            frames[i].info.opcode > OPC_READ_REQUEST)
          continue;
        foreach (blocked_sqd[q])
        if (int'(frames[i].info.dqpn) == blocked_sqd[q])
          tb_fail($sformatf(
                  "A sent %s to QP %0d while in SQD, cycle %0d",
                  opcode_name(
                      frames[i].info.opcode
                  ),
                  blocked_sqd[q],
                  frames[i].first_cycle
                  ));
      end
    endfunction
  endclass

  typedef struct {
    string what;
    byte_q_t bytes;
    bit bad;
  } injected_t;

  // Frames for firmware and frames the receive rules drop, injected on the wire
  class test_exception_stream extends rcz_tb_test;
    int rst_qpn;
    int rtr_qpn;
    injected_t injected[$];

    function new();
      super.new("exception_stream");
    endfunction

    function roce_header_t header(bit [23:0] dqpn, bit [7:0] opcode);
      roce_header_t value = default_header();
      value.dst_mac = env.sw[0].mac;
      value.src_mac = env.sw[1].mac;
      value.dst_ip = env.sw[0].ip;
      value.src_ip = env.sw[1].ip;
      value.dqpn = dqpn;
      value.opcode = opcode;
      value.migreq = 1'b1;
      value.psn = 24'h000100;
      value.ack_request = 1'b1;
      return value;
    endfunction

    function byte_q_t roce(int dqpn, bit [7:0] opcode, int unsigned payload);
      byte_q_t data;
      if (dqpn < 0 || dqpn >= (1 << 24)) tb_fail($sformatf("test error: QPN %0d", dqpn));
      for (int unsigned i = 0; i < payload; i++) data.push_back(8'(i * 13 + 5));
      return build_roce_frame(header(24'(dqpn), opcode), data);
    endfunction

    // Rewrite the ICRC after a header change
    function void fix_icrc(ref byte_q_t frame);
      bit [31:0] icrc = roce_icrc(frame);
      for (int i = 0; i < 4; i++) frame[frame.size()-4+i] = icrc[8*i+:8];
    endfunction

    function void fix_checksum(ref byte_q_t frame);
      bit [15:0] checksum = ipv4_checksum(frame, 14, 20);
      frame[24] = checksum[15:8];
      frame[25] = checksum[7:0];
    endfunction

    function void add(string what, byte_q_t bytes, bit bad = 1'b0);
      injected_t entry;
      entry.what  = what;
      entry.bytes = bytes;
      entry.bad   = bad;
      injected.push_back(entry);
    endfunction

    function byte_q_t plain(bit [15:0] ethertype, int unsigned length);
      byte_q_t frame;
      for (int i = 0; i < 6; i++) frame.push_back(8'(env.sw[0].mac >> (40 - 8 * i)));
      for (int i = 0; i < 6; i++) frame.push_back(8'(env.sw[1].mac >> (40 - 8 * i)));
      frame.push_back(ethertype[15:8]);
      frame.push_back(ethertype[7:0]);
      while (frame.size() < length) frame.push_back(8'(frame.size()));
      return frame;
    endfunction

    function void build_list();
      byte_q_t frame;
      add("ARP", plain(16'h0806, 60));
      add("VLAN tag", plain(16'h8100, 80));
      add("IPv6", plain(16'h86dd, 90));
      frame = plain(16'h0806, 60);
      frame = frame[0:9];
      add("runt of 10 bytes", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[14] = 8'h46;
      add("IPv4 options", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[20] = 8'h20;
      add("IPv4 more fragments", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[21] = 8'h08;
      add("IPv4 fragment offset", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[16] = 8'h02;
      add("IPv4 total length past the frame", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[24] ^= 8'h01;
      add("bad IPv4 checksum", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[23] = 8'd6;
      fix_checksum(frame);
      add("TCP", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[36] = 8'h00;
      frame[37] = 8'd53;
      add("UDP port 53", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[33] ^= 8'h40;
      fix_checksum(frame);
      add("other destination IP", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[39] ^= 8'h04;
      add("UDP length mismatch", frame);
      frame = roce(pairs[0].qpn[0], OPC_WRITE_MIDDLE, 8);
      frame[42] = OPC_WRITE_ONLY;
      fix_icrc(frame);
      add("Write Only too short for its RETH", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[frame.size()-1] ^= 8'h80;
      add("bad ICRC", frame);
      add("QP0", roce(0, OPC_SEND_ONLY, 20));
      add("QP1", roce(1, OPC_SEND_ONLY, 40));
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[43][3:0] = 4'd1;
      fix_icrc(frame);
      add("BTH version 1", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20);
      frame[44] = 8'h12;
      frame[45] = 8'h34;
      fix_icrc(frame);
      add("PKey 0x1234", frame);
      add("UD Send Only", roce(pairs[0].qpn[0], 8'h64, 24));
      add("QPN beyond NUM_QP", roce(int'(env.num_qp) + 3, OPC_SEND_ONLY, 20));
      add("unallocated QPN", roce(int'(env.num_qp) - 1, OPC_SEND_ONLY, 20));
      add("Send to a QP in RST", roce(rst_qpn, OPC_SEND_ONLY, 20));
      add("ACK to a QP in RTR", roce(rtr_qpn, OPC_ACKNOWLEDGE, 0));
      add("frame the MAC marked bad", roce(pairs[0].qpn[0], OPC_SEND_ONLY, 20), 1'b1);
      frame = roce(pairs[0].qpn[0], OPC_WRITE_MIDDLE, 4232);
      add("frame over 4,224 bytes", frame);
      frame = roce(pairs[0].qpn[0], OPC_SEND_ONLY, 4164);
      frame[36] = 8'h00;
      frame[37] = 8'd53;
      frame.push_back(8'h00);
      frame.push_back(8'h00);
      add("exception frame of 4,224 bytes", frame);
      frame = roce(1, OPC_SEND_ONLY, 0);
      while (frame.size() < 70) frame.push_back(8'hee);
      add("QP1 with bytes after the IPv4 packet", frame);
    endfunction

    virtual task run();
      qp_attr_t attr = default_attributes();
      rx_outcome_e outcome;
      exc_reason_e reason;
      rcz_tb_frame probe;
      setup_pairs(2, 6, 6);

      // A QP left in RST and one in RTR
      env.sw[0].create_qp(2, 2, rst_qpn);
      env.sw[0].create_qp(2, 2, rtr_qpn);
      attr.dmac = env.sw[1].mac;
      attr.dip = env.sw[1].ip;
      attr.dest_qpn = 77;
      env.sw[0].modify_ok(rtr_qpn, MASK_STATE | MASK_ACCESS, QPS_INIT, attr);
      env.sw[0].modify_ok(rtr_qpn, RTR_MASK, QPS_RTR, attr);
      build_list();
      expect_counter(0, CNT_RX_STATE_DROPS, 2, 2);

      // Traffic keeps running while the frames go in
      foreach (pairs[i]) begin
        random_ops(0, pairs[i], 8, 2 * pairs[i].pmtu);
        random_ops(1, pairs[i], 8, 2 * pairs[i].pmtu);
      end
      foreach (injected[i]) begin
        probe = new();
        probe.bytes = injected[i].bytes;
        probe.info = parse_frame(injected[i].bytes);
        probe.user = {3'd0, injected[i].bad};
        outcome = env.model.classify(0, probe, reason);
        tb_note($sformatf(
                "exception_stream: inject %s (%0d bytes): %s%s",
                injected[i].what,
                injected[i].bytes.size(),
                outcome.name(),
                outcome == RX_EXCEPTION ? {" ", reason.name()} : ""
                ));
        env.inject(0, injected[i].bytes, injected[i].bad);
        env.wait_cycles(rng.range(0, 40));
      end
      env.inject(1, plain(16'h0806, 64), 1'b0);
      env.inject(1, roce(1, OPC_SEND_ONLY, 4), 1'b0);
      wait_complete("exception_stream traffic");
      while (!env.inject_idle(0)) env.wait_cycles(16);

      // A burst of largest frames against a slow exception port drops some of them
      tb_note("exception_stream: burst against exception backpressure");
      env.exc_ready_gap(0, 950);
      for (int i = 0; i < 12; i++) env.inject(0, injected[injected.size()-2].bytes, 1'b0);
      while (!env.inject_idle(0)) env.wait_cycles(16);
      env.wait_cycles(20000);
      env.exc_ready_gap(0, 0);
      expect_counter(0, CNT_EXC_DROPS, 1, 12);
    endtask

    virtual function void check_final();
      rcz_ref_engine engine = env.model.engines[0];
      tb_check(engine.exc_matched >= 16, $sformatf(
               "only %0d exception frames matched on A", engine.exc_matched));
      tb_check(engine.exc_missing + engine.exc_expected.size() == env.sw[0].counters[CNT_EXC_DROPS],
               $sformatf(
               "%0d exception frames missing on A, EXC_DROPS %0d",
               engine.exc_missing + engine.exc_expected.size(),
               env.sw[0].counters[CNT_EXC_DROPS]
               ));
      tb_check(env.model.engines[1].exc_matched == 2, $sformatf(
               "%0d exception frames on B, expected 2", env.model.engines[1].exc_matched));
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
