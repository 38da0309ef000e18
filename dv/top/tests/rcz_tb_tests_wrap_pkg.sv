// Tests of completions held while the frame tags wrap

// The package is named for the file and holds its test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_wrap_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;

  // Helpers of the tag wrap tests. Engine A takes frames with a bad IPv4 checksum, which the
  // receive drain passes without a host write, until the tags of the frames that stamped a held
  // item come round again. The frame that reuses the first of those tags is a Send of the peer
  // on the stuck QP, whose receive WQE read the host holds back, so the Send and every frame
  // behind it stay undrained for WqeHoldCycles.
  class rcz_tb_wrap_test extends rcz_tb_review_test;
    localparam int unsigned TagSpan = 65536;
    localparam int unsigned FrameSpacing = 3;
    localparam int unsigned ReadLatency = 10;
    localparam int unsigned SentLimit = 5000;
    localparam int unsigned ArrivalLimit = 20000;
    localparam int unsigned CompleteLimit = 20000;
    localparam int unsigned ProgressEvery = 16384;
    localparam int unsigned WqeHoldCycles = 30000;
    localparam int unsigned StuckLength = 64;

    int unsigned injected;
    int unsigned bad_injected;
    int unsigned hold_cycle;
    int unsigned release_cycle;
    pair_t stuck;
    int wqe_hold;
    int unsigned wqe_return_cycle;

    function new(string test_name);
      super.new(test_name);
    endfunction

    // An ACK to a QPN no test allocates, with its IPv4 header checksum broken
    function byte_q_t bad_checksum_frame();
      roce_header_t header = default_header();
      byte_q_t data;
      byte_q_t frame;
      header.dst_mac = env.sw[0].mac;
      header.src_mac = env.sw[1].mac;
      header.dst_ip = env.sw[0].ip;
      header.src_ip = env.sw[1].ip;
      header.dqpn = 24'(env.num_qp - 1);
      header.opcode = OPC_ACKNOWLEDGE;
      header.migreq = 1'b1;
      header.aeth_syndrome = {1'b0, AETH_TYPE_ACK, CREDIT_INVALID};
      frame = build_roce_frame(header, data);
      frame[ETH_HEADER_BYTES+10] ^= 8'h01;
      frame[ETH_HEADER_BYTES+11] ^= 8'h01;
      return frame;
    endfunction

    // Inject one frame into A and keep the pace
    task inject_paced(byte_q_t frame);
      env.inject(0, frame, 1'b0);
      injected++;
      env.wait_cycles(FrameSpacing);
    endtask

    // Frames with a bad checksum at the rate of minimum frames at 100 Gb/s
    task inject_bad(int unsigned count);
      byte_q_t bad = bad_checksum_frame();
      for (int unsigned n = 0; n < count; n++) begin
        inject_paced(bad);
        bad_injected++;
        if ((n + 1) % ProgressEvery == 0)
          tb_note($sformatf(
                  "%s: %0d frames with a bad checksum injected by cycle %0d, %0d taken by A",
                  name,
                  n + 1,
                  env.cycle(),
                  env.rx_frames(
                      0
                  )
                  ));
      end
    endtask

    task wait_requests(pair_t pair, string who, int unsigned count);
      int unsigned start = env.cycle();
      while (requests_sent(0, pair) < count && env.cycle() - start < SentLimit) env.wait_cycles(16);
      tb_check(requests_sent(0, pair) == count, $sformatf(
               "%s: test setup: %s sent %0d request packets within %0d cycles, expected %0d",
               name,
               who,
               requests_sent(
                   0, pair
               ),
               SentLimit,
               count
               ));
    endtask

    // Wait until A has taken a number of frames since its reset, and no more
    task wait_taken(int unsigned total, string what);
      int unsigned start = env.cycle();
      while ((env.rx_frames(
          0
      ) < total || !env.inject_idle(
          0
      )) && env.cycle() - start < ArrivalLimit)
        env.wait_cycles(4);
      env.wait_cycles(16);
      tb_check(env.rx_frames(0) == total, $sformatf(
               "%s: test setup: A took %0d frames by cycle %0d with %s, expected %0d",
               name,
               env.rx_frames(
                   0
               ),
               env.cycle(),
               what,
               total
               ));
    endtask

    // A connection whose B end has its ACK timeout off, at PMTU 256
    task setup_quiet_pair(int unsigned sq_log, int unsigned rq_log, output pair_t pair,
                          input bit quiet_a = 1'b0);
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      qp_attr_t attr_b = attributes(3'd1, random_psn());
      attr_b.timeout = 5'd0;
      if (quiet_a) attr_a.timeout = 5'd0;
      setup_pair(attr_a, attr_b, sq_log, rq_log, pair);
      note_pair(pair);
    endtask

    // Bad frames up to the tag of A's frame first, then the stuck Send in that tag and
    // trailing bad frames in the tags after it
    task wrap_tags(int unsigned first, int unsigned trailing);
      int unsigned base = env.rx_frames(0);
      int unsigned count;
      int unsigned fired;
      rcz_sw_qp entry = env.sw[0].qps[stuck.qpn[0]];
      longint unsigned slot;
      if (first > base || first + TagSpan <= base) begin
        tb_fail(
            $sformatf(
            "%s: test error: frame %0d is not among the last %0d of %0d", name, first, TagSpan, base
            ));
        return;
      end
      count = first + TagSpan - base;
      tb_note($sformatf(
              "%s: %0d frames with a bad checksum from cycle %0d, then the stuck Send as frame %0d",
              name,
              count,
              env.cycle(),
              first + TagSpan
              ));
      inject_bad(count);
      wait_taken(base + count, "the frames before the stuck Send");

      // The host holds the read of the stuck QP's receive WQE, and then B sends to it
      slot = entry.rq_base +
          longint'(RQ_WQE_BYTES) * longint'(entry.rq_written % entry.rq_entries());
      wqe_hold = env.mem_arm_read_hold(0, slot, 1, WqeHoldCycles);
      post_receives(0, stuck, 1, StuckLength);
      post_op(1, stuck, WQE_OP_SEND, StuckLength);
      ring(1, stuck);
      wait_taken(base + count + 1, "the stuck Send");
      inject_bad(trailing);
      wait_taken(base + count + 1 + trailing, "the frames behind the stuck Send");
      fired = env.mem_read_hold_fired(0, wqe_hold);
      tb_check(fired != 0, $sformatf(
               "%s: test setup: the read of the stuck QP's receive WQE was not held", name));
      wqe_return_cycle = fired + WqeHoldCycles;
      tb_note($sformatf(
              "%s: frames %0d to %0d reuse the tags of frames %0d to %0d by cycle %0d, the stuck Send's receive WQE returns at cycle %0d",
              name,
              first + TagSpan,
              first + TagSpan + trailing,
              first,
              first + trailing,
              env.cycle(),
              wqe_return_cycle
              ));
    endtask

    // A held item must not wait for the frames that reuse its tag
    function void expect_before_return(int unsigned cycle, string what);
      tb_check(cycle != 0 && cycle < wqe_return_cycle, $sformatf(
               "%s: %s at cycle %0d, expected after the release at cycle %0d and before cycle %0d, when the stuck Send gets its receive WQE",
               name,
               what,
               cycle,
               release_cycle,
               wqe_return_cycle
               ));
    endfunction

    // First cycle of A's first NAK, or else Read response, to a B QP, 0 if none
    function int unsigned response_cycle(int dqpn, bit nak);
      frame_q_t frames = frames_to(0, 1'b1, dqpn);
      foreach (frames[i]) begin
        if (frames[i].user[0]) continue;
        if (nak && frames[i].info.opcode == OPC_ACKNOWLEDGE &&
            frames[i].info.aeth_syndrome[6:5] == AETH_TYPE_NAK)
          return frames[i].first_cycle;
        if (!nak && frames[i].info.opcode != OPC_ACKNOWLEDGE) return frames[i].first_cycle;
      end
      return 0;
    endfunction

    // First cycle of A's first ACK to a B QP, 0 if none
    function int unsigned ack_cycle(int dqpn);
      frame_q_t frames = frames_to(0, 1'b1, dqpn);
      foreach (frames[i])
      if (!frames[i].user[0] && frames[i].info.opcode == OPC_ACKNOWLEDGE &&
          frames[i].info.aeth_syndrome[6:5] == AETH_TYPE_ACK)
        return frames[i].first_cycle;
      return 0;
    endfunction

    // The stuck Send executed only once its receive WQE had returned
    function void check_stuck();
      int unsigned acked = ack_cycle(stuck.qpn[1]);
      tb_check(acked >= wqe_return_cycle, $sformatf(
               "%s: test setup: A acknowledged the stuck Send at cycle %0d, its receive WQE returned at cycle %0d",
               name,
               acked,
               wqe_return_cycle
               ));
      expect_status(1, stuck, "stuck QP", 0, 1, WC_SUCCESS);
      expect_receives(0, stuck, "stuck QP", WC_SUCCESS, 0);
    endfunction

    // Receive WQEs of one end completed with a status, read before the stuck Send gets its WQE
    // when before_cycle is set. SUCCESS is expected of the WQEs that a Send used, and a flush
    // status of every WQE.
    function void expect_receives(int side, pair_t pair, string who, bit [7:0] status,
                                  int unsigned before_cycle);
      rcz_ref_qp entry = env.model.qp(side, pair.qpn[side]);
      foreach (entry.receives[i]) begin
        if (status == WC_SUCCESS && !entry.receives[i].matched) continue;
        tb_check(entry.receives[i].completed && entry.receives[i].status == status, $sformatf(
                 "%s: %s receive WQE %0d ended with %s, expected %s",
                 name,
                 who,
                 entry.receives[i].count,
                 entry.receives[i].completed ? status_name(
                     entry.receives[i].status
                 ) : "no completion",
                 status_name(
                     status
                 )
                 ));
        if (before_cycle != 0 && entry.receives[i].completed)
          expect_before_return(entry.receives[i].cqe_cycle, $sformatf(
                               "%s receive CQE %0d read", who, entry.receives[i].count));
      end
    endfunction

    // Send CQEs of a range of WQEs read before the stuck Send gets its receive WQE
    function void expect_sends_before_return(int side, pair_t pair, string who, int unsigned first,
                                             int unsigned count);
      rcz_ref_wqe wqe;
      for (int unsigned n = first; n < first + count; n++) begin
        wqe = model_wqe(side, pair, n);
        if (wqe != null && wqe.completed)
          expect_before_return(wqe.cqe_cycle, $sformatf("%s send CQE %0d read", who, n));
      end
    endfunction

    // Counters of the frames A took
    function void expect_frame_counters();
      expect_counter(0, CNT_RX_FRAMES, env.rx_frames(0), env.rx_frames(0));
      expect_counter(0, CNT_RX_CSUM_DROPS, bad_injected, bad_injected);
      expect_counter(0, CNT_RX_STATE_DROPS, 0, 0);
      expect_counter(0, CNT_EXC_FRAMES, 0, 0);
    endfunction

    // Release the held write channel; the watchdog then bounds the rest
    task release_stall(bit b_channel);
      if (b_channel) env.mem_b_hold(0, 1'b0);
      else env.mem_aw_hold(0, 1'b0);
      release_cycle = env.cycle();
      env.set_timeout(release_cycle + WqeHoldCycles + 5 * CompleteLimit);
      tb_note($sformatf(
              "%s: %0d frames in, %s high again at cycle %0d after %0d cycles",
              name,
              env.rx_frames(
                  0
              ),
              b_channel ? "BVALID" : "AWREADY",
              release_cycle,
              release_cycle - hold_cycle
              ));
    endtask

    // Hold BVALID or AWREADY of A's host low
    function void hold_stall(bit b_channel);
      if (b_channel) env.mem_b_hold(0, 1'b1);
      else env.mem_aw_hold(0, 1'b1);
      hold_cycle = env.cycle();
      tb_note($sformatf(
              "%s: A's host holds %s low from cycle %0d",
              name,
              b_channel ? "BVALID" : "AWREADY",
              hold_cycle
              ));
    endfunction
  endclass

  // QPs Z1 and Z2 send 16 one-packet Writes each and QP Y, with its ACK timeout off, four
  // Writes of four packets. The link drops every frame of B to A, so A sees only the frames the
  // test injects. A's host holds AWREADY low, one coalesced ACK for each Z completes its 16
  // Writes, and their 32 CQEs wait. Then 65,529 one-beat frames with a bad IPv4 checksum, one
  // every three cycles, and 16 ACKs of Y, one per packet, pass the receive drain, more than
  // 65,536 frames after the Z ACKs. AWREADY rises once all have arrived. With WQE_INFLIGHT
  // below 16, more Z QPs with fewer Writes each keep 32 completions waiting.
  class test_tag_wrap_cqe_stall extends rcz_tb_wrap_test;
    localparam int unsigned ZWrites = 16;
    localparam int unsigned ZCompletions = 32;
    localparam int unsigned YWrites = 4;
    localparam int unsigned YPackets = 4;
    localparam int unsigned BadFrames = 65529;
    localparam int unsigned TakenLimit = 2000;
    localparam int unsigned DropRules = 64;

    pair_t z[$];
    pair_t y;
    int unsigned z_writes;

    function new();
      super.new("tag_wrap_cqe_stall");
    endfunction

    // An ACK of B's QP to A's, with the credit code left invalid so the LSN stays
    function byte_q_t ack_frame(pair_t pair, bit [23:0] psn, bit [23:0] msn);
      roce_header_t header = default_header();
      byte_q_t data;
      header.dst_mac = env.sw[0].mac;
      header.src_mac = env.sw[1].mac;
      header.dst_ip = env.sw[0].ip;
      header.src_ip = env.sw[1].ip;
      header.udp_src_port = env.model.qp(1, pair.qpn[1]).sport;
      header.dqpn = 24'(pair.qpn[0]);
      header.opcode = OPC_ACKNOWLEDGE;
      header.migreq = 1'b1;
      header.psn = psn;
      header.aeth_syndrome = {1'b0, AETH_TYPE_ACK, CREDIT_INVALID};
      header.aeth_msn = msn;
      return build_roce_frame(header, data);
    endfunction

    function bit [23:0] last_psn(int side, pair_t pair, int unsigned count);
      rcz_ref_wqe wqe = model_wqe(side, pair, count);
      return psn_add(wqe.first_psn, int'(wqe.packets) - 1);
    endfunction

    function int unsigned acks_taken(pair_t pair);
      frame_q_t frames = frames_to(0, 1'b0, pair.qpn[0]);
      int unsigned count = 0;
      foreach (frames[i]) if (frames[i].info.opcode == OPC_ACKNOWLEDGE) count++;
      return count;
    endfunction

    function int unsigned cqes_read();
      int unsigned count = 0;
      foreach (z[i]) count += env.model.qp(0, z[i].qpn[0]).send_cqes;
      return count + env.model.qp(0, y.qpn[0]).send_cqes;
    endfunction

    virtual task run();
      qp_attr_t attr_y = attributes(3'd1, random_psn());
      pair_t pair;
      int unsigned start;
      int unsigned total;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      z_writes = env.wqe_inflight < ZWrites ? env.wqe_inflight : ZWrites;
      for (int unsigned i = 0; i < ZCompletions / z_writes; i++) begin
        setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 5, 5, pair);
        z.push_back(pair);
        note_pair(pair);
      end
      attr_y.timeout = 5'd0;
      setup_pair(attr_y, attributes(3'd1, random_psn()), 5, 5, y);
      note_pair(y);

      // No frame of B reaches A
      foreach (pairs[i])
        for (int unsigned n = 0; n < DropRules; n++)
          void'(env.link_rule(1, LINK_DROP, -1, pairs[i].qpn[0], -1, 1, -1));

      // The Z QPs and Y send, unanswered
      foreach (z[i]) begin
        for (int unsigned n = 0; n < z_writes; n++) post_op(0, z[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, z[i]);
      end
      for (int unsigned n = 0; n < YWrites; n++) post_op(0, y, WQE_OP_WRITE, YPackets * y.pmtu);
      ring(0, y);
      foreach (z[i]) wait_requests(z[i], $sformatf("Z%0d", i + 1), z_writes);
      wait_requests(y, "Y", YWrites * YPackets);

      // The host stalls the write address channel from here on
      env.mem_aw_hold(0, 1'b1);
      hold_cycle = env.cycle();
      tb_note($sformatf(
              "%s: %0d Z QPs sent %0d Writes each and Y %0d packets, AWREADY low from cycle %0d",
              name,
              z.size(),
              z_writes,
              YWrites * YPackets,
              hold_cycle
              ));

      // One coalesced ACK for each Z
      foreach (z[i]) inject_paced(ack_frame(z[i], last_psn(0, z[i], z_writes - 1), 24'(z_writes)));
      start = env.cycle();
      while (env.rx_frames(0) < z.size() && env.cycle() - start < TakenLimit) env.wait_cycles(4);
      env.wait_cycles(200);
      tb_note(
          $sformatf(
          "%s: ACKs of the Z QPs taken by cycle %0d, %0d CQEs read", name, env.cycle(), cqes_read()
          ));

      // Frames the drain passes without a host write, then the ACKs of Y
      inject_bad(BadFrames);
      for (int unsigned k = 0; k < YWrites * YPackets; k++)
        inject_paced(ack_frame(
                     y, psn_add(model_wqe(0, y, 0).first_psn, int'(k)), 24'((k + 1) / YPackets)));

      // AWREADY rises once every frame has arrived
      total = injected;
      start = env.cycle();
      while ((env.rx_frames(
          0
      ) < total || !env.inject_idle(
          0
      )) && env.cycle() - start < ArrivalLimit)
        env.wait_cycles(16);
      tb_check(env.rx_frames(0) == total, $sformatf(
               "%s: A took %0d of %0d injected frames by cycle %0d",
               name,
               env.rx_frames(
                   0
               ),
               total,
               env.cycle()
               ));
      env.mem_aw_hold(0, 1'b0);
      release_cycle = env.cycle();
      env.set_timeout(release_cycle + 5 * CompleteLimit);
      tb_note($sformatf(
              "%s: %0d frames in, AWREADY high again at cycle %0d after %0d cycles, %0d CQEs read",
              name,
              env.rx_frames(
                  0
              ),
              release_cycle,
              release_cycle - hold_cycle,
              cqes_read()
              ));
      wait_complete(name, CompleteLimit);

      // Every completion written with its status, and the frames counted
      foreach (z[i]) expect_status(0, z[i], $sformatf("Z%0d", i + 1), 0, z_writes, WC_SUCCESS);
      expect_status(0, y, "Y", 0, YWrites, WC_SUCCESS);
      tb_check(acks_taken(y) == YWrites * YPackets, $sformatf(
               "%s: A took %0d ACKs of Y, expected %0d", name, acks_taken(y), YWrites * YPackets));
      tb_check(env.link_count(1, LINK_PASS, -1, -1, -1) == 0, $sformatf(
               "%s: test setup: the link passed %0d frames of B to A",
               name,
               env.link_count(
                   1, LINK_PASS, -1, -1, -1
               )
               ));
      expect_counter(0, CNT_RX_CSUM_DROPS, BadFrames, BadFrames);
      expect_counter(0, CNT_RX_FRAMES, total, total);
      expect_counter(0, CNT_RX_STATE_DROPS, 0, 0);
      expect_counter(0, CNT_EXC_FRAMES, 0, 0);
      expect_clean_link();
    endtask

    virtual function void report_hang();
      tb_fail($sformatf(
              "%s: at cycle %0d A has taken %0d of %0d injected frames, AWREADY %s, %0d CQEs read",
              name,
              env.cycle(),
              env.rx_frames(
                  0
              ),
              injected,
              release_cycle == 0 ? "still low" : $sformatf(
                  "high since cycle %0d", release_cycle
              ),
              cqes_read()
              ));
    endfunction
  endclass

  // QPs Z1 and Z2 of B send 12 one-packet Sends each to A, the first of each with 100 bytes
  // of payload and the rest empty, while A's host holds AWREADY low. A acknowledges them and its
  // 24 receive CQEs wait. Then 65,512 frames with a bad checksum, so that the stuck Send and 23
  // bad frames behind it reuse the tags of the 24 Sends. AWREADY rises once all have arrived,
  // and the 24 CQEs must be written while the stuck Send still waits. More Sends would fill
  // the completion path, which stops the receive drain.
  class test_tag_wrap_recv_cqe extends rcz_tb_wrap_test;
    localparam int unsigned ZQps = 2;
    localparam int unsigned ZSends = 12;
    localparam int unsigned PayloadLength = 100;
    localparam int unsigned ReceiveLength = 256;

    pair_t z[$];

    function new();
      super.new("tag_wrap_recv_cqe");
    endfunction

    function int unsigned sends_acknowledged();
      int unsigned count = 0;
      foreach (z[i]) count += env.model.qp(1, z[i].qpn[1]).send_cqes;
      return count;
    endfunction

    function int unsigned receive_cqes_read();
      int unsigned count = 0;
      foreach (z[i]) count += env.model.qp(0, z[i].qpn[0]).receive_cqes;
      return count;
    endfunction

    virtual task run();
      pair_t pair;
      int unsigned first;
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      for (int unsigned i = 0; i < ZQps; i++) begin
        setup_quiet_pair(5, 5, pair);
        z.push_back(pair);
        post_receives(0, pair, ZSends, ReceiveLength);
      end
      setup_quiet_pair(5, 5, stuck);

      // The Z Sends arrive while A's CQE writes wait
      hold_stall(1'b0);
      first = env.rx_frames(0);
      foreach (z[i]) begin
        post_op(1, z[i], WQE_OP_SEND, PayloadLength);
        for (int unsigned n = 1; n < ZSends; n++) post_op(1, z[i], WQE_OP_SEND, 0);
        ring(1, z[i]);
      end
      start = env.cycle();
      while (sends_acknowledged() < ZQps * ZSends && env.cycle() - start < SentLimit)
        env.wait_cycles(16);
      tb_check(sends_acknowledged() == ZQps * ZSends, $sformatf(
               "%s: test setup: B has %0d of %0d Sends acknowledged after %0d cycles",
               name,
               sends_acknowledged(),
               ZQps * ZSends,
               SentLimit
               ));
      wait_taken(first + ZQps * ZSends, "the Z Sends");
      env.wait_cycles(200);
      tb_note($sformatf(
              "%s: A took the %0d Z Sends by cycle %0d, %0d receive CQEs read",
              name,
              ZQps * ZSends,
              env.cycle(),
              receive_cqes_read()
              ));

      // Their tags come round while the CQEs wait
      wrap_tags(first, ZQps * ZSends - 1);
      release_stall(1'b0);
      start = env.cycle();
      while (receive_cqes_read() < ZQps * ZSends &&
             env.cycle() - start < WqeHoldCycles + CompleteLimit)
        env.wait_cycles(16);
      tb_note($sformatf(
              "%s: %0d of %0d receive CQEs read by cycle %0d",
              name,
              receive_cqes_read(),
              ZQps * ZSends,
              env.cycle()
              ));
      wait_complete(name, WqeHoldCycles + CompleteLimit);

      // Every Send received with its data before the stuck Send takes its WQE
      foreach (z[i]) begin
        expect_status(1, z[i], $sformatf("Z%0d", i + 1), 0, ZSends, WC_SUCCESS);
        expect_receives(0, z[i], $sformatf("Z%0d", i + 1), WC_SUCCESS, wqe_return_cycle);
      end
      check_stuck();
      expect_frame_counters();
      expect_clean_link();
    endtask

    virtual function void report_hang();
      tb_fail($sformatf(
              "%s: at cycle %0d A has taken %0d frames, AWREADY %s, %0d of %0d Z receive CQEs read",
              name,
              env.cycle(),
              env.rx_frames(
                  0
              ),
              release_cycle == 0 ? "still low" : $sformatf(
                  "high since cycle %0d", release_cycle
              ),
              receive_cqes_read(),
              ZQps * ZSends
              ));
    endfunction
  endclass

  // B's QP X writes 512 bytes to A and reads them back, and eight more B QPs each read 256
  // bytes of A, while A's host holds BVALID low, so every read job waits for the Write's
  // response. Then 65,527 frames with a bad checksum, so that the stuck Send and eight bad
  // frames reuse the tags of the nine Read requests. BVALID rises once all have arrived, and
  // every Read must be answered, X's with the data of its Write, while the stuck Send waits.
  class test_tag_wrap_read_fence extends rcz_tb_wrap_test;
    localparam int unsigned WriteLength = 512;
    localparam int unsigned Followers = 8;
    localparam int unsigned FollowerLength = 256;

    pair_t x;
    pair_t followers[$];

    function new();
      super.new("tag_wrap_read_fence");
    endfunction

    function int unsigned reads_done();
      int unsigned count = env.model.qp(1, x.qpn[1]).send_cqes;
      foreach (followers[i]) count += env.model.qp(1, followers[i].qpn[1]).send_cqes;
      return count;
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe write;
      rcz_sw_wqe read;
      int unsigned first;
      int unsigned packets;
      int unsigned start;
      int unsigned answered;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      setup_quiet_pair(5, 5, x);
      for (int unsigned i = 0; i < Followers; i++) begin
        setup_quiet_pair(5, 5, pair);
        followers.push_back(pair);
      end
      setup_quiet_pair(5, 5, stuck);
      packets = message_packets(longint'(WriteLength), x.pmtu);

      // The Write's payload waits for its response, and the Read behind it
      hold_stall(1'b1);
      first = env.rx_frames(0);
      write = make_wqe(1, WQE_OP_WRITE, WriteLength);
      read = make_wqe(1, WQE_OP_READ, WriteLength);
      read.remote_address = write.remote_address;
      read.rkey = write.rkey;
      post(1, x, write);
      post(1, x, read);
      ring(1, x);
      wait_taken(first + packets + 1, "X's Write and Read");
      foreach (followers[i]) begin
        post_op(1, followers[i], WQE_OP_READ, FollowerLength);
        ring(1, followers[i]);
      end
      wait_taken(first + packets + 1 + Followers, "the other Reads");
      tb_note($sformatf(
              "%s: A took X's Write and %0d Read requests by cycle %0d",
              name,
              Followers + 1,
              env.cycle()
              ));

      // Their tags come round while the read jobs wait
      wrap_tags(first + packets, Followers);
      release_stall(1'b1);
      start = env.cycle();
      while (reads_done() < Followers + 2 && env.cycle() - start < WqeHoldCycles + CompleteLimit)
        env.wait_cycles(16);
      wait_complete(name, WqeHoldCycles + CompleteLimit);

      // No response before the Write's response, every Read answered while the stuck Send waits
      answered = response_cycle(x.qpn[1], 1'b0);
      tb_check(answered > release_cycle, $sformatf(
               "%s: A sent X's first Read response at cycle %0d, BVALID rose at cycle %0d",
               name,
               answered,
               release_cycle
               ));
      expect_status(1, x, "X", 0, 2, WC_SUCCESS);
      expect_sends_before_return(1, x, "X", 0, 2);
      foreach (followers[i]) begin
        expect_status(1, followers[i], $sformatf("F%0d", i + 1), 0, 1, WC_SUCCESS);
        expect_sends_before_return(1, followers[i], $sformatf("F%0d", i + 1), 0, 1);
      end
      check_stuck();
      expect_frame_counters();
      expect_clean_link();
    endtask

    virtual function void report_hang();
      tb_fail($sformatf(
              "%s: at cycle %0d A has taken %0d frames, BVALID %s, %0d of %0d WQEs of B complete",
              name,
              env.cycle(),
              env.rx_frames(
                  0
              ),
              release_cycle == 0 ? "held" : $sformatf(
                  "free since cycle %0d", release_cycle
              ),
              reads_done(),
              Followers + 2
              ));
    endfunction
  endclass

  // A's QP M, with its ACK timeout off, has four Writes unacknowledged, since the link drops
  // every frame of B to M, and eight receive WQEs posted. A's host holds BVALID low, a Write of
  // B's QP P lands its payload on A, and M goes to ERR, so the Modify waits for the Write's
  // response. Then 65,535 frames with a bad checksum, so that the stuck Send reuses the flush
  // tag, and two more receive WQEs posted on M in ERR. BVALID rises once all have arrived. The
  // Modify must end with CMD_DONE while the stuck Send waits, and every WQE of M flushes.
  class test_tag_wrap_modify_fence extends rcz_tb_wrap_test;
    localparam int unsigned MWrites = 4;
    localparam int unsigned MReceives = 8;
    localparam int unsigned LateReceives = 2;
    localparam int unsigned FenceLength = 512;
    localparam int unsigned ReceiveLength = 256;
    localparam int unsigned ChangeWait = 1000;
    localparam int unsigned PollInterval = 32;
    localparam int unsigned DropRules = 64;

    pair_t m;
    pair_t p;
    int unsigned modify_cycle;
    int unsigned done_cycle;

    function new();
      super.new("tag_wrap_modify_fence");
    endfunction

    // Start the Modify of M into ERR with one CMD_CTRL write
    task start_modify();
      rcz_tb_sw sw = env.sw[0];
      env.model.allow_flush(0, m.qpn[0]);
      sw.write_cached(REG_CMD_QPN, 32'(m.qpn[0]));
      sw.write_cached(REG_CMD_MASK, {19'd0, MASK_STATE});
      sw.write_cached(REG_CMD_STATE, {29'd0, QPS_ERR});
      modify_cycle = env.cycle();
      sw.write(REG_CMD_CTRL, {28'd0, CMD_MODIFY});
      tb_note($sformatf("%s: Modify of A QP %0d into ERR at cycle %0d", name, m.qpn[0], modify_cycle
              ));
    endtask

    // Read CMD_STATUS once, and record the change once it is done. A paced poll leaves the
    // register port to the doorbells the test rings meanwhile.
    task poll_modify();
      bit [31:0] value;
      cmd_status_e status;
      if (done_cycle != 0) return;
      env.sw[0].read(REG_CMD_STATUS, value);
      if (!value[CMD_STATUS_DONE]) return;
      done_cycle = env.cycle();
      status = cmd_status_e'(value[3:0]);
      tb_check(status == CMD_OK && !value[CMD_STATUS_BUSY], $sformatf(
               "%s: Modify of A QP %0d into ERR ended with CMD_STATUS 0x%08x", name, m.qpn[0], value
               ));
      env.model.qp_state(0, m.qpn[0], QPS_ERR, done_cycle);
      env.sw[0].qps[m.qpn[0]].state = QPS_ERR;
      tb_note($sformatf("%s: Modify done at cycle %0d", name, done_cycle));
    endtask

    virtual task run();
      int unsigned first;
      int unsigned packets;
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      setup_quiet_pair(5, 5, m, 1'b1);
      setup_quiet_pair(5, 5, p);
      setup_quiet_pair(5, 5, stuck);
      packets = message_packets(longint'(FenceLength), p.pmtu);

      // M's Writes go unanswered
      for (int unsigned n = 0; n < DropRules; n++)
        void'(env.link_rule(1, LINK_DROP, -1, m.qpn[0], -1, 1, -1));
      post_receives(0, m, MReceives, ReceiveLength);
      for (int unsigned n = 0; n < MWrites; n++) post_op(0, m, WQE_OP_WRITE, 64, 1'b1);
      ring(0, m);
      wait_requests(m, "M", MWrites);
      env.wait_cycles(500);

      // P's payload waits for its response when M changes
      hold_stall(1'b1);
      first = env.rx_frames(0);
      post_op(1, p, WQE_OP_WRITE, FenceLength);
      ring(1, p);
      wait_taken(first + packets, "P's Write");
      start = env.cycle();
      while (env.model.qp(
          1, p.qpn[1]
      ).send_cqes == 0 && env.cycle() - start < SentLimit)
        env.wait_cycles(16);
      tb_check(env.model.qp(1, p.qpn[1]).send_cqes == 1, $sformatf(
               "%s: test setup: P's Write not acknowledged within %0d cycles", name, SentLimit));
      start_modify();
      env.wait_cycles(ChangeWait);
      poll_modify();
      tb_check(done_cycle == 0, $sformatf(
               "%s: test setup: the Modify ended at cycle %0d, before P's write response",
               name,
               done_cycle
               ));

      // The flush tag comes round while the Modify waits
      wrap_tags(first + packets - 1, 0);
      post_receives(0, m, LateReceives, ReceiveLength);
      release_stall(1'b1);
      start = env.cycle();
      while (done_cycle == 0 && env.cycle() - start < WqeHoldCycles + CompleteLimit) begin
        env.wait_cycles(PollInterval);
        poll_modify();
      end
      expect_before_return(done_cycle, "CMD_DONE of the Modify");
      wait_complete(name, WqeHoldCycles + CompleteLimit);

      // Every WQE of M flushed, P's Write and the stuck Send done
      expect_status(0, m, "M", 0, MWrites, WC_WR_FLUSH_ERR);
      expect_receives(0, m, "M", WC_WR_FLUSH_ERR, 0);
      expect_status(1, p, "P", 0, 1, WC_SUCCESS);
      check_stuck();
      tb_check(env.link_count(1, LINK_PASS, -1, m.qpn[0], -1) == 0, $sformatf(
               "%s: test setup: the link passed %0d frames of B to M",
               name,
               env.link_count(
                   1, LINK_PASS, -1, m.qpn[0], -1
               )
               ));
      expect_frame_counters();
      expect_clean_link();
    endtask

    virtual function void report_hang();
      tb_fail($sformatf(
              "%s: at cycle %0d A has taken %0d frames, BVALID %s, the Modify %s",
              name,
              env.cycle(),
              env.rx_frames(
                  0
              ),
              release_cycle == 0 ? "held" : $sformatf(
                  "free since cycle %0d", release_cycle
              ),
              done_cycle == 0 ? "still waits" : $sformatf(
                  "done at cycle %0d", done_cycle
              )
              ));
    endfunction
  endclass

  // After a Write that gives it credits, B's QP X writes 256 bytes to A, reads them back, sends
  // 64 bytes and writes three packets whose middle one the link loses, while A's host holds
  // BVALID low. The Read waits for the Write's response, and the ACK of the Send and the
  // sequence NAK of the third Write packet wait behind the Read, as ACKs and NAKs never leave
  // before a Read response with a lower PSN. Then 65,532 frames with a bad checksum, so that
  // the stuck Send and three bad frames reuse the tags of the Read, the Send and the two Write
  // packets. BVALID rises once all have arrived, and the NAK must leave after the Read response
  // while the stuck Send waits. B then sends the lost packet again and everything completes.
  class test_tag_wrap_ack_hold extends rcz_tb_wrap_test;
    localparam int unsigned WriteLength = 256;
    localparam int unsigned SendLength = 64;
    localparam int unsigned LongPackets = 3;
    localparam int unsigned XWqes = 5;
    localparam int unsigned CreditReceives = 8;

    pair_t x;
    int drop_rule;
    bit [23:0] lost_psn;

    function new();
      super.new("tag_wrap_ack_hold");
    endfunction

    virtual task run();
      rcz_sw_wqe write;
      rcz_sw_wqe read;
      int unsigned first;
      int unsigned start;
      int unsigned responded;
      int unsigned nak_sent;
      bit [23:0] next_psn;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      setup_quiet_pair(5, 5, x);
      setup_quiet_pair(5, 5, stuck);

      // The ACK of a first Write gives X the credits for its Send
      post_receives(0, x, CreditReceives, SendLength);
      post_op(1, x, WQE_OP_WRITE, SendLength, 1'b1);
      ring(1, x);
      wait_complete({name, " credit Write"}, SentLimit);

      // The Read waits for the Write's response, the ACK and NAK behind the Read
      hold_stall(1'b1);
      first = env.rx_frames(0);
      next_psn = env.model.qp(1, x.qpn[1]).next_psn;
      lost_psn = psn_add(next_psn, 4);
      drop_rule =
          env.link_rule(1, LINK_DROP, int'(OPC_WRITE_MIDDLE), x.qpn[0], int'(lost_psn), 1, -1);
      write = make_wqe(1, WQE_OP_WRITE, WriteLength);
      read = make_wqe(1, WQE_OP_READ, WriteLength);
      read.remote_address = write.remote_address;
      read.rkey = write.rkey;
      post(1, x, write);
      post(1, x, read);
      post_op(1, x, WQE_OP_SEND, SendLength);
      post_op(1, x, WQE_OP_WRITE, LongPackets * x.pmtu);
      ring(1, x);
      wait_taken(first + XWqes + LongPackets - 3, "X's requests");
      tb_check(env.link_rule_fired(1, drop_rule) != 0, $sformatf(
               "%s: test setup: the link did not drop PSN 0x%06x", name, lost_psn));

      // Their tags come round while the ACK and NAK wait
      wrap_tags(first + 1, XWqes + LongPackets - 5);
      release_stall(1'b1);
      start = env.cycle();
      while (response_cycle(
          x.qpn[1], 1'b1
      ) == 0 && env.cycle() - start < WqeHoldCycles + CompleteLimit)
        env.wait_cycles(16);
      wait_complete(name, WqeHoldCycles + CompleteLimit);

      // The NAK after the Read response, both after the write response and before the WQE
      responded = response_cycle(x.qpn[1], 1'b0);
      nak_sent  = response_cycle(x.qpn[1], 1'b1);
      tb_check(responded > release_cycle, $sformatf(
               "%s: A sent X's Read response at cycle %0d, BVALID rose at cycle %0d",
               name,
               responded,
               release_cycle
               ));
      tb_check(nak_sent > responded, $sformatf(
               "%s: A sent X's sequence NAK at cycle %0d, its Read response at cycle %0d",
               name,
               nak_sent,
               responded
               ));
      expect_before_return(nak_sent, "X's sequence NAK sent");
      expect_status(1, x, "X", 0, XWqes, WC_SUCCESS);
      expect_receives(0, x, "X", WC_SUCCESS, 0);
      check_stuck();
      expect_frame_counters();
      expect_counter(0, CNT_SEQ_NAKS_SENT, 1, 1);
      expect_counter(1, CNT_SEQ_NAKS_RCVD, 1, 1);
      expect_counter(0, CNT_DUP_REQUESTS, 0, 0);
      for (int side = 0; side < 2; side++) expect_counter(side, CNT_TIMEOUTS, 0, 0);
    endtask

    virtual function void report_hang();
      tb_fail($sformatf(
              "%s: at cycle %0d A has taken %0d frames, BVALID %s, X's NAK %s",
              name,
              env.cycle(),
              env.rx_frames(
                  0
              ),
              release_cycle == 0 ? "held" : $sformatf(
                  "free since cycle %0d", release_cycle
              ),
              response_cycle(
                  x.qpn[1], 1'b1
              ) == 0 ? "not sent" : "sent"
              ));
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
