// Tests of the reset marks review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_reset_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // Shared parts of the review's tests
  class rreset_test extends rcz_tb_error_test;
    localparam int unsigned FireLimit = 5000;
    localparam int unsigned DrainEvery = 32;
    localparam int unsigned Margin = 3000;
    int unsigned resets = 256;

    function new(string test_name);
      super.new(test_name);
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu, bit [23:0] psn);
      qp_attr_t attr = attributes(pmtu, psn);
      attr.timeout = 5'd0;
      return attr;
    endfunction

    // Wait until a read hold has fired, or fail the setup
    task wait_hold(int side, int handle, string what, output int unsigned fired);
      int unsigned start = env.cycle();
      while (env.mem_read_hold_fired(
          side, handle
      ) == 0 && env.cycle() - start < FireLimit)
        env.wait_cycles(16);
      fired = env.mem_read_hold_fired(side, handle);
      if (fired == 0) tb_fail($sformatf("%s: test setup: %s was never held", name, what));
    endtask

    // Wait until a frame of a QP has reached a side, or fail the setup
    task wait_arrival(int side, int qpn, int unsigned count, string what);
      int unsigned start = env.cycle();
      frame_q_t arrived;
      do begin
        env.wait_cycles(16);
        arrived = frames_to(side, 1'b0, qpn);
      end while (arrived.size() < count && env.cycle() - start < FireLimit);
      if (arrived.size() < count)
        tb_fail($sformatf("%s: test setup: %s never reached %s", name, what, side == 0 ? "A" : "B"
                ));
    endtask

    // Modifies of one QP into RST, with the event FIFO drained now and then
    task reset_rounds(int side, int qpn);
      qp_attr_t attr = default_attributes();
      for (int unsigned n = 0; n < resets; n++) begin
        env.sw[side].modify_ok(qpn, MASK_STATE, QPS_RST, attr);
        if ((n + 1) % DrainEvery == 0) env.sw[side].drain_events();
      end
      env.sw[side].drain_events();
      tb_note($sformatf(
              "%s: %0d Modifies of %s qpn %0d into RST done by cycle %0d",
              name,
              resets,
              side == 0 ? "A" : "B",
              qpn,
              env.cycle()
              ));
    endtask

    // Fail the setup when a hold ends before the point the test needs
    function bit before_end(int unsigned hold_end, string what);
      if (env.cycle() + Margin <= hold_end) return 1'b1;
      tb_fail($sformatf(
              "%s: test setup: %s at cycle %0d, too close to the end of the hold at cycle %0d",
              name,
              what,
              env.cycle(),
              hold_end
              ));
      return 1'b0;
    endfunction
  endclass

  // B's response data for A's 4 KiB Read on QP Z stops after 2 KiB, and the rest is held in the
  // host for 100,000 cycles. B's mac_tx is held while the frame runs, A's zero-length Read J on
  // B's QP Y arrives behind it, and software moves Z into ERR, which waits for both frames. Once
  // mac_tx is released Z's frame aborts for the missing beat and J's response, which has no host
  // payload, leaves. The discard of Z's rest holds the retirement of rcz_rresp's jobs ("Transmit
  // builder" in the architecture), so J's done report waits behind it, while Y goes through 256
  // Modifies into RST, none of which waits for the discard. Y is connected again and A sends a
  // 12 KiB Read J2, whose second response frame the host holds for 2,000 cycles more, and an
  // inline Write W3 behind it. "Acknowledgements" in the interface specification lets no ACK of
  // Y leave before a Read response of Y with a lower PSN, so W3's ACK must follow J2's last
  // response, and nothing of the old Y may reach the new one ("Ordering", Destroy and QPN
  // reuse). +resets=N sets the number of Modifies into RST.
  class test_rreset_job_done_generation extends rreset_test;
    localparam int unsigned Hold = 100000;
    localparam int unsigned SecondHold = 2000;
    localparam int unsigned MacHold = 400;
    localparam int unsigned ReadBytes = 3 * 4096;
    int hold;
    int hold_second;

    function new();
      super.new("rreset_job_done_generation");
    endfunction

    virtual task run();
      pair_t holder;
      pair_t reader;
      rcz_sw_wqe wqe;
      longint unsigned remote_host;
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_a;
      bit [2:0] code = 3'd5;
      bit [31:0] value;
      bit [23:0] psn;
      frame_q_t frames;
      int unsigned held_at;
      int unsigned aborted_at = 0;
      int unsigned connected_at;
      int unsigned last_response = 0;
      int unsigned early = 0;
      int unsigned retransmits;
      qp_state_e state;
      if ($value$plusargs("resets=%d", value)) resets = value;
      if (env.pmtu_max < 4096) begin
        tb_fail($sformatf("%s needs PMTU_MAX 4096", name));
        return;
      end
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code, random_psn()), quiet_attributes(code, random_psn()), 5, 5,
                 holder);
      setup_pair(quiet_attributes(code, random_psn()), quiet_attributes(code, random_psn()), 5, 5,
                 reader);
      note_pair(holder);
      note_pair(reader);

      // Z's response data held after 2 KiB, with B's mac_tx held
      wqe = make_wqe(0, WQE_OP_READ, 4096);
      remote_host = env.sw[1].alloc_buffer(4096, 4096, 1'b1);
      wqe.remote_address = env.sw[1].remote_va(remote_host);
      hold = env.mem_arm_read_hold(1, remote_host + 2048, 1, Hold);
      env.tx_ready_gap(1, 1000);
      post(0, holder, wqe);
      ring(0, holder);
      wait_hold(1, hold, "Z's response data", held_at);
      if (held_at == 0) begin
        env.tx_ready_gap(1, 0);
        return;
      end

      // J reaches B behind Z's running frame
      post_op(0, reader, WQE_OP_READ, 0);
      ring(0, reader);
      wait_arrival(1, reader.qpn[1], 1, "J");
      env.wait_cycles(200);

      // Z into ERR, and mac_tx released while the Modify waits
      fork
        env.sw[1].modify_ok(holder.qpn[1], MASK_STATE, QPS_ERR, attr);
        begin
          env.wait_cycles(MacHold);
          env.tx_ready_gap(1, 0);
        end
      join
      frames = frames_to(1, 1'b1, holder.qpn[0]);
      foreach (frames[i])
        if (frames[i].user[0] && aborted_at == 0) aborted_at = frames[i].last_cycle;
      frames = frames_to(1, 1'b1, reader.qpn[0]);
      tb_note($sformatf(
              "%s: Z's data held at cycle %0d for %0d cycles, its frame aborted at cycle %0d, %0d frames of J sent, Z in ERR at cycle %0d",
              name,
              held_at,
              Hold,
              aborted_at,
              frames.size(),
              env.cycle()
              ));
      if (aborted_at == 0 || frames.size() == 0) begin
        tb_fail($sformatf("%s: test setup: Z's frame not aborted or J not answered", name));
        return;
      end

      // A gives up Z's Read, J completes, and Y goes through its Modifies into RST
      env.sw[0].modify_ok(holder.qpn[0], MASK_STATE, QPS_ERR, attr);
      wait_complete({name, " J and the flush of Z's Read"}, 20000);
      reset_rounds(1, reader.qpn[1]);

      // Connected again, with J2 and W3
      env.sw[0].modify_ok(reader.qpn[0], MASK_STATE, QPS_RST, attr);
      psn = random_psn();
      attr_a = quiet_attributes(code, psn);
      connect_pair(env.sw[0], env.sw[1], reader.qpn[0], reader.qpn[1], attr_a, quiet_attributes(
                   code, random_psn()));
      connected_at = env.cycle();
      wqe = make_wqe(0, WQE_OP_READ, ReadBytes);
      remote_host = env.sw[1].alloc_buffer(ReadBytes, 4096, 1'b1);
      wqe.remote_address = env.sw[1].remote_va(remote_host);
      hold_second = env.mem_arm_read_hold(1, remote_host + 4096, 1, SecondHold);
      post(0, reader, wqe);
      post_op(0, reader, WQE_OP_WRITE, 64, 1'b1);
      ring(0, reader);
      tb_note($sformatf(
              "%s: A qpn %0d connected again at PSN 0x%06x, J2 and W3 posted at cycle %0d",
              name,
              reader.qpn[0],
              psn,
              env.cycle()
              ));
      if (!before_end(held_at + Hold, "J2 and W3 posted")) return;

      // The discard ends, and J2 and W3 complete
      while (env.cycle() < held_at + Hold + Margin) env.wait_cycles(256);
      wait_complete(name, 100000);
      frames = frames_to(1, 1'b1, reader.qpn[0]);
      foreach (frames[i]) begin
        if (frames[i].first_cycle < connected_at || frames[i].user[0]) continue;
        if (frames[i].info.psn == psn + 24'd2 && last_response == 0 &&
            frames[i].info.opcode inside {OPC_READ_RESPONSE_LAST, OPC_READ_RESPONSE_ONLY})
          last_response = frames[i].last_cycle;
      end
      foreach (frames[i]) begin
        if (frames[i].first_cycle < connected_at || frames[i].user[0]) continue;
        if (frames[i].info.opcode != OPC_ACKNOWLEDGE) continue;
        if (last_response != 0 && frames[i].first_cycle > last_response) continue;
        early++;
        tb_note($sformatf(
                "%s: ACK of B qpn %0d with PSN 0x%06x left at cycle %0d, J2's last response at cycle %0d",
                name,
                reader.qpn[1],
                frames[i].info.psn,
                frames[i].first_cycle,
                last_response
                ));
      end
      tb_check(last_response != 0, $sformatf("%s: J2's last response never left B", name));
      tb_check(early == 0, $sformatf(
               "%s: %0d ACKs of B qpn %0d left before J2's last Read response, after %0d Modifies into RST",
               name,
               early,
               reader.qpn[1],
               resets
               ));
      env.sw[0].read_counter(CNT_RETRANSMITS, value);
      retransmits = value;
      tb_note($sformatf("%s: A's RETRANSMITS %0d after J2 and W3", name, retransmits));

      // More traffic both ways on the new Y
      env.sw[1].query(reader.qpn[1], state);
      tb_check(state == QPS_RTS, $sformatf(
               "%s: B qpn %0d is %s, expected RTS", name, reader.qpn[1], state.name()));
      if (state == QPS_RTS) begin
        for (int n = 0; n < 3; n++) begin
          post_op(0, reader, WQE_OP_READ, rng.range(0, 3000));
          post_op(0, reader, WQE_OP_WRITE, rng.range(1, 3000));
        end
        ring(0, reader);
        post_op(1, reader, WQE_OP_WRITE, rng.range(1, 3000));
        ring(1, reader);
      end
      wait_complete(name, 100000);
      check_state(1, reader.qpn[1], "Y after the old read job");
      expect_counter(0, CNT_RETRANSMITS, 0, 0);
      expect_counter(1, CNT_DUP_READS, 0, 0);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(1, hold) != 0, "Z's response data was never held");
      tb_check(env.mem_read_hold_fired(1, hold_second) != 0, "J2's second frame was never held");
    endfunction
  endclass

  // As rreset_job_done_generation, Z's aborted frame holds the retirement of rcz_rresp's jobs
  // while the rest of its data is held. Zero-length Reads of A on B's QPs F and G, 16 and 15,
  // then take every other job slot, and A's 64-byte Read J on B's QP Y waits behind them for a
  // slot. Y goes through 256 Modifies into RST and is connected again with J's PSN, and A's new
  // 64-byte Read J3 at that PSN queues behind J. "QP states" in the interface specification
  // says that the queued read jobs of a QP that a Modify into RST stops send nothing, and
  // "Ordering" (Destroy and QPN reuse) lets nothing of the old QP reach the new one, so B must
  // send Y's peer exactly one Read response, J3's, with J3's data. +resets=N sets the number of
  // Modifies into RST.
  class test_rreset_queued_job_generation extends rreset_test;
    localparam int unsigned Hold = 100000;
    localparam int unsigned MacHold = 400;
    localparam int unsigned FirstFillers = 16;
    localparam int unsigned SecondFillers = 15;
    int hold;
    // Reads on a third QP behind the fillers, which can never complete while the hold lasts
    int unsigned third_fillers = 0;

    function new(string test_name = "rreset_queued_job_generation");
      super.new(test_name);
    endfunction

    virtual task run();
      pair_t holder;
      pair_t reader;
      pair_t fillers[3];
      rcz_sw_wqe wqe;
      longint unsigned remote_host;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = 3'd5;
      bit [31:0] value;
      frame_q_t frames;
      int unsigned held_at;
      int unsigned aborted_at = 0;
      int unsigned connected_at;
      int unsigned late = 0;
      bit [23:0] psn;
      qp_state_e state;
      if ($value$plusargs("resets=%d", value)) resets = value;
      if (env.pmtu_max < 4096) begin
        tb_fail($sformatf("%s needs PMTU_MAX 4096", name));
        return;
      end
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code, random_psn()), quiet_attributes(code, random_psn()), 5, 5,
                 holder);
      setup_pair(quiet_attributes(code, random_psn()), quiet_attributes(code, random_psn()), 5, 5,
                 reader);
      for (int f = 0; f < (third_fillers != 0 ? 3 : 2); f++)
        setup_pair(quiet_attributes(code, random_psn()), quiet_attributes(code, random_psn()), 5, 5,
                   fillers[f]);
      note_pair(holder);
      note_pair(reader);

      // Z's response data held after 2 KiB, with B's mac_tx held
      wqe = make_wqe(0, WQE_OP_READ, 4096);
      remote_host = env.sw[1].alloc_buffer(4096, 4096, 1'b1);
      wqe.remote_address = env.sw[1].remote_va(remote_host);
      hold = env.mem_arm_read_hold(1, remote_host + 2048, 1, Hold);
      env.tx_ready_gap(1, 1000);
      post(0, holder, wqe);
      ring(0, holder);
      wait_hold(1, hold, "Z's response data", held_at);
      if (held_at == 0) begin
        env.tx_ready_gap(1, 0);
        return;
      end

      // Z into ERR, and mac_tx released while the Modify waits
      fork
        env.sw[1].modify_ok(holder.qpn[1], MASK_STATE, QPS_ERR, attr);
        begin
          env.wait_cycles(MacHold);
          env.tx_ready_gap(1, 0);
        end
      join
      frames = frames_to(1, 1'b1, holder.qpn[0]);
      foreach (frames[i])
        if (frames[i].user[0] && aborted_at == 0) aborted_at = frames[i].last_cycle;
      tb_note($sformatf(
              "%s: Z's data held at cycle %0d for %0d cycles, its frame aborted at cycle %0d, Z in ERR at cycle %0d",
              name,
              held_at,
              Hold,
              aborted_at,
              env.cycle()
              ));
      if (aborted_at == 0) begin
        tb_fail($sformatf("%s: test setup: Z's frame was not aborted", name));
        return;
      end
      env.sw[0].modify_ok(holder.qpn[0], MASK_STATE, QPS_ERR, attr);

      // Zero-length Reads take the other job slots, and J queues behind them
      for (int n = 0; n < int'(FirstFillers); n++) post_op(0, fillers[0], WQE_OP_READ, 0);
      for (int n = 0; n < int'(SecondFillers); n++) post_op(0, fillers[1], WQE_OP_READ, 0);
      for (int n = 0; n < int'(third_fillers); n++) post_op(0, fillers[2], WQE_OP_READ, 0);
      ring(0, fillers[0]);
      ring(0, fillers[1]);
      if (third_fillers == 0) begin
        wait_complete({name, " zero-length Reads and the flush of Z's Read"}, 20000);
      end else begin
        ring(0, fillers[2]);
        env.wait_cycles(3000);
      end
      psn = env.model.qp(0, reader.qpn[0]).next_psn;
      post_op(0, reader, WQE_OP_READ, 64);
      ring(0, reader);
      wait_arrival(1, reader.qpn[1], 1, "J");
      env.wait_cycles(500);
      frames = frames_to(1, 1'b1, reader.qpn[0]);
      tb_note($sformatf(
              "%s: J reached B qpn %0d, %0d frames of Y sent by cycle %0d",
              name,
              reader.qpn[1],
              frames.size(),
              env.cycle()
              ));
      if (frames.size() != 0) begin
        tb_fail($sformatf("%s: test setup: J was answered before the hold ended", name));
        return;
      end

      // A gives up J, and Y goes through its Modifies into RST
      env.sw[0].modify_ok(reader.qpn[0], MASK_STATE, QPS_ERR, attr);
      if (third_fillers != 0) env.sw[0].modify_ok(fillers[2].qpn[0], MASK_STATE, QPS_ERR, attr);
      wait_complete({name, " flush of J"}, 20000);
      reset_rounds(1, reader.qpn[1]);

      // Connected again with J's PSN, and J3 queues behind J
      env.sw[0].modify_ok(reader.qpn[0], MASK_STATE, QPS_RST, attr);
      connect_pair(env.sw[0], env.sw[1], reader.qpn[0], reader.qpn[1], quiet_attributes(code, psn),
                   quiet_attributes(code, random_psn()));
      connected_at = env.cycle();
      post_op(0, reader, WQE_OP_READ, 64);
      ring(0, reader);
      wait_arrival(1, reader.qpn[1], 2, "J3");
      tb_note($sformatf(
              "%s: Y connected again at PSN 0x%06x at cycle %0d, J3 reached B by cycle %0d",
              name,
              psn,
              connected_at,
              env.cycle()
              ));
      if (!before_end(held_at + Hold, "J3 at B")) return;
      while (env.cycle() < held_at + Hold + Margin) env.wait_cycles(256);

      // One Read response on the new Y, J3's
      frames = frames_to(1, 1'b1, reader.qpn[0]);
      foreach (frames[i]) begin
        if (frames[i].first_cycle < connected_at || frames[i].info.opcode == OPC_ACKNOWLEDGE)
          continue;
        late++;
        tb_note($sformatf(
                "%s: B sent %s PSN 0x%06x to A qpn %0d at cycle %0d",
                name,
                opcode_name(
                    frames[i].info.opcode
                ),
                frames[i].info.psn,
                reader.qpn[0],
                frames[i].first_cycle
                ));
      end
      tb_check(late == 1, $sformatf(
               "%s: B sent %0d Read responses of qpn %0d after %0d Modifies into RST, expected only J3's",
               name,
               late,
               reader.qpn[1],
               resets
               ));

      // Traffic on the new Y
      env.sw[1].query(reader.qpn[1], state);
      tb_check(state == QPS_RTS, $sformatf(
               "%s: B qpn %0d is %s, expected RTS", name, reader.qpn[1], state.name()));
      if (state == QPS_RTS) begin
        for (int n = 0; n < 3; n++) begin
          post_op(0, reader, WQE_OP_WRITE, rng.range(1, 3000));
          post_op(0, reader, WQE_OP_READ, rng.range(1, 3000));
        end
        ring(0, reader);
      end
      wait_complete(name, 100000);
      check_state(1, reader.qpn[1], "Y after the old read job");
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(1, hold) != 0, "Z's response data was never held");
    endfunction
  endclass

  // As rreset_queued_job_generation, with ten more zero-length Reads of A on B's QP F3 behind
  // the fillers, which fill rcz_rresp's job queue and its tag and fence stages, so J waits in the
  // responder's queue of new read jobs while Y goes through its Modifies into RST. A moves F3
  // into ERR with Y, and B must still send Y's peer only J3's response, with J3's data.
  class test_rreset_responder_job_generation extends test_rreset_queued_job_generation;
    localparam int unsigned QueueFillers = 10;

    function new();
      super.new("rreset_responder_job_generation");
      third_fillers = QueueFillers;
    endfunction
  endclass

  // The first payload burst of A's 4 KiB Write W on QP X is held for 3,000 cycles and the
  // second for 40,000, with SLVERR on its data. X goes to ERR while W's descriptor waits for its
  // first beats, so W is stale when they arrive, is dropped, and the builder discards the rest
  // of its payload as it comes. X then goes through 256 Modifies into RST, none of which waits
  // for that discard ("Go-back-N" in the interface specification), and is connected again with
  // W's send PSN, and its new inline Write W2 waits for its ACK, which the link holds, when the
  // held data returns. "Ordering" (Destroy and QPN reuse) lets nothing of the old QP reach the
  // new one, so W2 must complete with SUCCESS and X stay in RTS. +resets=N sets the number of
  // Modifies into RST.
  class test_rreset_stale_discard_generation extends rreset_test;
    localparam int unsigned FirstHold = 3000;
    localparam int unsigned Hold = 40000;
    bit cut = 1'b0;
    int hold_first = -1;
    int hold;
    int arm;

    function new(string test_name = "rreset_stale_discard_generation");
      super.new(test_name);
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe write;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = 3'd5;
      bit [23:0] psn = random_psn();
      bit [31:0] value;
      int ack_hold;
      int unsigned first_at;
      int unsigned held_at;
      int unsigned stale_drops;
      qp_state_e state;
      if ($value$plusargs("resets=%d", value)) resets = value;
      if (env.pmtu_max < 4096) begin
        tb_fail($sformatf("%s needs PMTU_MAX 4096", name));
        return;
      end
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code, psn), quiet_attributes(code, random_psn()), 5, 5, pair);
      note_pair(pair);

      // W's second burst held long with SLVERR in it, and its first briefly unless W is cut
      write = make_wqe(0, WQE_OP_WRITE, 4096);
      write.local_address = env.sw[0].alloc_buffer(4096, 4096, 1'b1);
      if (!cut) hold_first = env.mem_arm_read_hold(0, write.local_address, 1, FirstHold);
      hold = env.mem_arm_read_hold(0, write.local_address + 2048, 1, Hold);
      arm  = env.mem_arm_read_beats(0, write.local_address + 3072, 1, AXI_RESP_SLVERR);
      post(0, pair, write);
      ring(0, pair);
      if (cut) begin
        wait_hold(0, hold, "W's second burst", held_at);
        if (held_at == 0) return;
        env.wait_cycles(500);
        env.sw[0].read_counter(CNT_TX_ABORTS, value);
        tb_note($sformatf(
                "%s: W of A qpn %0d at PSN 0x%06x, second burst held at cycle %0d, TX_ABORTS %0d at cycle %0d",
                name,
                pair.qpn[0],
                psn,
                held_at,
                value,
                env.cycle()
                ));
        if (value != 1) begin
          tb_fail($sformatf("%s: test setup: W's frame was not cut", name));
          return;
        end
      end else begin
        wait_hold(0, hold_first, "W's first burst", first_at);
        if (first_at == 0) return;

        // X into ERR while W's descriptor waits, then W dropped once its first beats are in
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_ERR, attr);
        wait_complete({name, " flush of W"}, 20000);
        while (env.cycle() < first_at + FirstHold + 500) env.wait_cycles(64);
        held_at = env.mem_read_hold_fired(0, hold);
        env.sw[0].read_counter(CNT_TX_STALE_DROPS, value);
        stale_drops = value;
        tb_note($sformatf(
                "%s: W of A qpn %0d at PSN 0x%06x, first burst held at cycle %0d, second at cycle %0d, TX_STALE_DROPS %0d at cycle %0d",
                name,
                pair.qpn[0],
                psn,
                first_at,
                held_at,
                stale_drops,
                env.cycle()
                ));
        if (held_at == 0 || stale_drops != 1) begin
          tb_fail($sformatf(
                  "%s: test setup: W's second burst held at cycle %0d, TX_STALE_DROPS %0d before the Modifies into RST",
                  name,
                  held_at,
                  stale_drops
                  ));
          return;
        end
      end

      // X through its Modifies into RST while the rest of W's payload is held
      reset_rounds(0, pair.qpn[0]);

      // Connected again with W's PSN, and W2 waits for its ACK
      env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], quiet_attributes(code, psn),
                   quiet_attributes(code, random_psn()));
      ack_hold = env.link_hold_rule(1, OPC_ACKNOWLEDGE, pair.qpn[0], -1, 1, -1);
      post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      ring(0, pair);
      tb_note($sformatf(
              "%s: A qpn %0d connected again at PSN 0x%06x, W2 posted at cycle %0d",
              name,
              pair.qpn[0],
              psn,
              env.cycle()
              ));
      if (!before_end(held_at + Hold, "W2 posted")) begin
        env.link_release(1, ack_hold, 1'b0);
        return;
      end

      // The held data returns with its error while W2 waits for its ACK
      while (env.cycle() < held_at + Hold + Margin) env.wait_cycles(256);
      tb_check(env.mem_error_fired(0, arm), $sformatf(
               "%s: test setup: W's data error never fired", name));
      env.sw[0].query(pair.qpn[0], state);
      tb_note($sformatf(
              "%s: A qpn %0d is %s at cycle %0d, with W2's ACK still held",
              name,
              pair.qpn[0],
              state.name(),
              env.cycle()
              ));
      tb_check(state == QPS_RTS, $sformatf(
               "%s: A qpn %0d is %s after %0d Modifies into RST and a read error of its first life, expected RTS",
               name,
               pair.qpn[0],
               state.name(),
               resets
               ));
      env.link_release(1, ack_hold, 1'b0);
      if (state == QPS_RTS) begin
        for (int n = 0; n < 4; n++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
        ring(0, pair);
      end
      wait_complete(name, 100000);
      check_state(0, pair.qpn[0], "X after the old read error");
      expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(0, hold) != 0, "W's second burst was never held");
      tb_check(env.mem_error_fired(0, arm), "W's payload read error never fired");
    endfunction
  endclass

  // As rreset_stale_discard_generation, but W's first burst is not held, so W's frame starts at
  // its threshold and is cut by an underrun at its second burst. The builder discards the rest
  // of its payload while X goes through 256 Modifies into RST, straight from RTS.
  class test_rreset_cut_discard_generation extends test_rreset_stale_discard_generation;
    function new();
      super.new("rreset_cut_discard_generation");
      cut = 1'b1;
    endfunction
  endclass

  // A's three-packet Write W at PMTU 256 on QP X loses its first packet on the link, B's
  // sequence NAK rewinds X, and the host holds the re-send's payload read of the first packet
  // for 40,000 cycles and returns SLVERR on it, so the re-sent descriptor waits at the head of
  // the retransmit queue. X goes through 256 Modifies into RST, none of which waits for the read
  // ("Go-back-N" in the interface specification), and is connected again with W's first PSN,
  // and its new inline Write W2 waits for its ACK, which the link holds, when the held data
  // returns. "Ordering" (Destroy and QPN reuse) lets nothing of the old QP reach the new one, so
  // W2 must complete with SUCCESS and X stay in RTS. +resets=N sets the number of Modifies into
  // RST.
  class test_rreset_retx_error_generation extends rreset_test;
    localparam int unsigned Hold = 40000;
    int hold;
    int arm;
    int drop_rule;

    function new();
      super.new("rreset_retx_error_generation");
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe write;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = 3'd1;
      bit [23:0] psn;
      bit [31:0] value;
      int ack_hold;
      int unsigned start;
      int unsigned held_at;
      qp_state_e state;
      if ($value$plusargs("resets=%d", value)) resets = value;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code, random_psn()), quiet_attributes(code, random_psn()), 5, 5,
                 pair);
      note_pair(pair);

      // W's first packet dropped, and the re-send's read of its payload held with SLVERR
      psn = env.model.qp(0, pair.qpn[0]).next_psn;
      write = make_wqe(0, WQE_OP_WRITE, 3 * 256);
      write.local_address = env.sw[0].alloc_buffer(3 * 256, 4096, 1'b1);
      drop_rule = env.link_rule(0, LINK_DROP, -1, pair.qpn[1], int'(psn), 1, -1);
      hold = env.mem_arm_read_hold(0, write.local_address, 2, Hold);
      post(0, pair, write);
      ring(0, pair);
      start = env.cycle();
      while (env.link_rule_fired(
          0, drop_rule
      ) == 0 && env.cycle() - start < FireLimit)
        env.wait_cycles(1);
      if (env.link_rule_fired(0, drop_rule) == 0) begin
        tb_fail($sformatf("%s: test setup: W's first packet was never dropped", name));
        return;
      end
      arm = env.mem_arm_read_beats(0, write.local_address, 256, AXI_RESP_SLVERR);
      wait_hold(0, hold, "the re-send's payload read", held_at);
      if (held_at == 0) return;
      env.wait_cycles(200);
      tb_note($sformatf(
              "%s: W of A qpn %0d at PSN 0x%06x, re-send read held at cycle %0d for %0d cycles",
              name,
              pair.qpn[0],
              psn,
              held_at,
              Hold
              ));

      // X through its Modifies into RST while the re-send waits
      reset_rounds(0, pair.qpn[0]);

      // Connected again with W's PSN, and W2 waits for its ACK
      env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], quiet_attributes(code, psn),
                   quiet_attributes(code, random_psn()));
      ack_hold = env.link_hold_rule(1, OPC_ACKNOWLEDGE, pair.qpn[0], -1, 1, -1);
      post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      ring(0, pair);
      tb_note($sformatf(
              "%s: A qpn %0d connected again at PSN 0x%06x, W2 posted at cycle %0d",
              name,
              pair.qpn[0],
              psn,
              env.cycle()
              ));
      if (!before_end(held_at + Hold, "W2 posted")) begin
        env.link_release(1, ack_hold, 1'b0);
        return;
      end

      // The held data returns with its error while W2 waits for its ACK
      while (env.cycle() < held_at + Hold + Margin) env.wait_cycles(256);
      tb_check(env.mem_error_fired(0, arm), $sformatf(
               "%s: test setup: the re-send's read error never fired", name));
      env.sw[0].read_counter(CNT_TX_STALE_DROPS, value);
      env.sw[0].query(pair.qpn[0], state);
      tb_note($sformatf(
              "%s: A qpn %0d is %s at cycle %0d, TX_STALE_DROPS %0d, with W2's ACK still held",
              name,
              pair.qpn[0],
              state.name(),
              env.cycle(),
              value
              ));
      tb_check(state == QPS_RTS, $sformatf(
               "%s: A qpn %0d is %s after %0d Modifies into RST and a read error of its first life, expected RTS",
               name,
               pair.qpn[0],
               state.name(),
               resets
               ));
      env.link_release(1, ack_hold, 1'b0);
      if (state == QPS_RTS) begin
        for (int n = 0; n < 4; n++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 1000));
        ring(0, pair);
      end
      wait_complete(name, 100000);
      check_state(0, pair.qpn[0], "X after the old read error");
      expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(0, hold) != 0, "the re-send's payload read was never held");
      tb_check(env.mem_error_fired(0, arm), "the re-send's read error never fired");
    endfunction
  endclass

  // Eight QPs of A send Writes of up to 4 KiB both ways, and on one of them, F, the fetch of a
  // WQE in the middle returns SLVERR, while A's idle QP X goes through 128 Modifies from RST to
  // RST, so that row resets and their epoch updates and fetch releases of X meet descriptors
  // and fetches of the other QPs in every queue, also in the cycle they enter it. A reset mark
  // belongs to its own QP alone ("Generations and stale events" in the architecture), so every
  // Write of the other QPs must complete with SUCCESS without a retransmission, and F's WQE with
  // HOST_ERR ("Host errors" in the interface specification). +resets=N sets the number of
  // Modifies.
  class test_rreset_neighbour_resets extends rreset_test;
    localparam int unsigned Senders = 8;
    localparam int unsigned Writes = 24;
    int arm;

    function new();
      super.new("rreset_neighbour_resets");
      resets = 128;
    endfunction

    virtual task run();
      pair_t idle;
      pair_t victim;
      bit [2:0] code;
      bit [31:0] value;
      int unsigned failing;
      int unsigned done_at;
      bit predicted = 1'b0;
      if ($value$plusargs("resets=%d", value)) resets = value;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      code = pmtu_code(env.pmtu_max);
      setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 5, 5, idle);
      note_pair(idle);
      setup_pairs(int'(Senders), 6, 6, 1'b0, code);
      victim = pairs[1];
      failing = next_count(0, victim) + Writes / 2;
      arm = env.mem_arm_read_beats(0, sq_slot(0, victim, failing), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      tb_note($sformatf(
              "%s: read error on the fetch of WQE %0d of F, A qpn %0d", name, failing, victim.qpn[0]
              ));

      // Traffic on the other QPs while X goes from RST to RST
      fork
        begin
          for (int round = 0; round < 4; round++) begin
            for (int p = 1; p <= int'(Senders); p++) begin
              for (int n = 0; n < int'(Writes) / 4; n++) begin
                post_op(0, pairs[p], WQE_OP_WRITE, rng.range(1, 4096));
                if (p != 1) post_op(1, pairs[p], WQE_OP_WRITE, rng.range(1, 4096));
              end
              ring(0, pairs[p]);
              ring(1, pairs[p]);
              if (p == 1 && !predicted && next_count(0, victim) > failing) begin
                predict(0, victim, failing, WC_HOST_ERR);
                predicted = 1'b1;
              end
            end
            env.wait_cycles(rng.range(200, 800));
          end
        end
        begin
          env.sw[0].modify_ok(idle.qpn[0], MASK_STATE, QPS_RST, default_attributes());
          reset_rounds(0, idle.qpn[0]);
          done_at = env.cycle();
        end
      join
      wait_complete(name, 200000);
      tb_note($sformatf("%s: X's Modifies done by cycle %0d", name, done_at));
      for (int p = 1; p <= int'(Senders); p++) check_state(0, pairs[p].qpn[0], "sender");
      expect_counter(0, CNT_RETRANSMITS, 0, 0);
      expect_counter(1, CNT_RETRANSMITS, 0, 0);
      expect_counter(0, CNT_SEQ_NAKS_RCVD, 0, 0);
      expect_counter(1, CNT_SEQ_NAKS_RCVD, 0, 0);
      expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_error_fired(0, arm), "F's fetch error never fired");
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
