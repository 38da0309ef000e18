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

  // QPs Z1 and Z2 send 16 one-packet Writes each and QP Y, with its ACK timeout off, four
  // Writes of four packets. The link drops every frame of B to A, so A sees only the frames the
  // test injects. A's host holds AWREADY low, one coalesced ACK for each Z completes its 16
  // Writes, and their 32 CQEs wait. Then 65,529 one-beat frames with a bad IPv4 checksum, one
  // every three cycles, and 16 ACKs of Y, one per packet, pass the receive drain, more than
  // 65,536 frames after the Z ACKs. AWREADY rises once all have arrived. With WQE_INFLIGHT
  // below 16, more Z QPs with fewer Writes each keep 32 completions waiting.
  class test_tag_wrap_cqe_stall extends rcz_tb_review_test;
    localparam int unsigned ZWrites = 16;
    localparam int unsigned ZCompletions = 32;
    localparam int unsigned YWrites = 4;
    localparam int unsigned YPackets = 4;
    localparam int unsigned BadFrames = 65529;
    localparam int unsigned FrameSpacing = 3;
    localparam int unsigned ReadLatency = 10;
    localparam int unsigned SentLimit = 5000;
    localparam int unsigned TakenLimit = 2000;
    localparam int unsigned ArrivalLimit = 20000;
    localparam int unsigned CompleteLimit = 20000;
    localparam int unsigned DropRules = 64;
    localparam int unsigned ProgressEvery = 16384;

    pair_t z[$];
    pair_t y;
    int unsigned z_writes;
    int unsigned injected;
    int unsigned hold_cycle;
    int unsigned release_cycle;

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

    function bit [23:0] last_psn(int side, pair_t pair, int unsigned count);
      rcz_ref_wqe wqe = model_wqe(side, pair, count);
      return psn_add(wqe.first_psn, int'(wqe.packets) - 1);
    endfunction

    // Inject one frame into A and keep the pace
    task inject_paced(byte_q_t frame);
      env.inject(0, frame, 1'b0);
      injected++;
      env.wait_cycles(FrameSpacing);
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
      byte_q_t bad;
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
      bad = bad_checksum_frame();
      for (int unsigned n = 0; n < BadFrames; n++) begin
        inject_paced(bad);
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

endpackage
/* verilator lint_on DECLFILENAME */
