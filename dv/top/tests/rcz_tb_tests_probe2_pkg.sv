// Tests of the send epoch wrap and of commands behind a held change into ERR

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_probe2_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;
  import rcz_tb_tests_rev_errq_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // A request descriptor waits in A's builder for a held payload read while its QP's 4-bit send
  // epoch ("Rewinds and the send epoch" in the architecture) goes round. In the first phase an
  // inline Send draws 16 RNR NAKs from an empty RQ, so the QP enters RNR wait and rewinds 16
  // times while the first read of the Write behind it is held. In the second phase the first
  // reads of two Writes are held while their QPs go through 16 and 15 Modifies into RST. The
  // stale descriptor must never reach the wire: "Go-back-N" in the interface specification
  // discards and counts request packets built before a rewind, and "QP states" lets a QP send
  // no frame after its Modify into RST. The model's wire checks and the counter catch a stale
  // frame.
  class test_send_epoch_wrap extends rcz_tb_error_test;
    localparam int unsigned Wraps = 16;
    localparam int unsigned RewindHold = 250000;
    localparam int unsigned ResetHold = 30000;
    localparam int unsigned FireLimit = 5000;
    localparam int unsigned Margin = 3000;
    localparam int unsigned DrainEvery = 8;
    int rewind_hold;
    int reset_holds[2];
    int unsigned resets[2] = '{16, 15};
    int unsigned first_reset_done[2];
    int unsigned stale_drops;

    function new();
      super.new("send_epoch_wrap");
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    // A non-inline Write whose buffer starts a 4 KiB page, so that only its payload reads touch it
    function rcz_sw_wqe held_write(int unsigned length);
      rcz_sw_wqe wqe = make_wqe(0, WQE_OP_WRITE, length);
      wqe.local_address = env.sw[0].alloc_buffer(length, 4096, 1'b1);
      return wqe;
    endfunction

    task wait_fired(int handle, string what, output int unsigned fired);
      int unsigned start = env.cycle();
      while (env.mem_read_hold_fired(0, handle) == 0 && env.cycle() - start < FireLimit)
        env.wait_cycles(16);
      fired = env.mem_read_hold_fired(0, handle);
      if (fired == 0) tb_fail($sformatf("%s: test setup: %s was never held", name, what));
    endtask

    task rewind_phase(pair_t pair, output bit ok);
      rcz_sw_wqe send;
      rcz_sw_wqe write;
      rcz_ref_wqe model_send;
      int unsigned held_at;
      int unsigned start;
      int unsigned naks;
      bit [31:0] value;
      ok = 1'b0;

      // An inline Send to an empty RQ, then a Write whose first payload read is held
      send = make_wqe(0, WQE_OP_SEND, 16, 1'b1);
      write = held_write(256);
      rewind_hold = env.mem_arm_read_hold(0, write.local_address, 1, RewindHold);
      post(0, pair, send);
      post(0, pair, write);
      ring(0, pair);
      wait_fired(rewind_hold, "the Write's first payload read", held_at);
      if (held_at == 0) return;
      tb_note($sformatf(
              "%s: A qpn %0d Send at PSN 0x%06x to an empty RQ, Write at PSN 0x%06x held at cycle %0d for %0d cycles",
              name,
              pair.qpn[0],
              model_wqe(0, pair, 0).first_psn,
              model_wqe(0, pair, 1).first_psn,
              held_at,
              RewindHold
              ));

      // Sixteen RNR waits, each entered by a NAK and left by a rewind
      start = env.cycle();
      naks = 0;
      while (naks < Wraps && env.cycle() < held_at + RewindHold - 5 * Margin) begin
        env.wait_cycles(16);
        naks = naks_to(1, pair.qpn[0], AETH_TYPE_RNR);
      end
      if (naks < Wraps) begin
        tb_fail($sformatf(
                "%s: test setup: %0d RNR NAKs by cycle %0d, before the hold ends at cycle %0d, expected %0d",
                name,
                naks,
                env.cycle(),
                held_at + RewindHold,
                Wraps
                ));
        return;
      end
      post_receives(1, pair, 1, 1024);
      tb_note($sformatf(
              "%s: RNR NAK %0d of B at cycle %0d, %0d cycles after the hold began; receive posted",
              name,
              naks,
              env.cycle(),
              env.cycle() - held_at
              ));

      // The Send completes on its next try, and no further RNR NAK moves the epoch on
      model_send = model_wqe(0, pair, 0);
      start = env.cycle();
      while (!model_send.completed && env.cycle() - start < 40000) env.wait_cycles(32);
      naks = naks_to(1, pair.qpn[0], AETH_TYPE_RNR);
      if (!model_send.completed || naks != Wraps || env.cycle() + Margin > held_at + RewindHold) begin
        tb_fail($sformatf(
                "%s: test setup: Send %s at cycle %0d after %0d RNR NAKs, hold ends at cycle %0d",
                name,
                model_send.completed ? "complete" : "not complete",
                env.cycle(),
                naks,
                held_at + RewindHold
                ));
        return;
      end
      tb_note($sformatf(
              "%s: Send complete at cycle %0d after %0d RNR NAKs; the held read returns at cycle %0d",
              name,
              env.cycle(),
              naks,
              held_at + RewindHold
              ));

      // The held payload returns and its descriptor is stale
      while (env.cycle() < held_at + RewindHold + Margin) env.wait_cycles(256);
      wait_complete({name, " rewind phase"}, 50000);
      env.sw[0].read_counter(CNT_TX_STALE_DROPS, value);
      stale_drops = value;
      tb_note($sformatf(
              "%s: rewind phase done at cycle %0d, TX_STALE_DROPS %0d, %0d request frames at the Write's PSN",
              name,
              env.cycle(),
              value,
              requests_with_psn(0, pair.qpn[1], model_wqe(0, pair, 1).first_psn)
              ));
      tb_check(value >= 1, $sformatf(
               "%s: TX_STALE_DROPS is %0d after the held Write's descriptor went stale, expected at least 1",
               name,
               value
               ));
      ok = 1'b1;
    endtask

    task reset_phase();
      qp_attr_t attr = default_attributes();
      bit [2:0] code = 3'd3;
      rcz_sw_wqe write;
      int unsigned held_at[2];
      int unsigned hold_end = 0;
      frame_q_t frames;
      int unsigned late;

      // A held Write on each QP
      for (int i = 0; i < 2; i++) begin
        write = held_write(256);
        reset_holds[i] = env.mem_arm_read_hold(0, write.local_address, 1, ResetHold);
        post(0, reset_pairs(i), write);
        ring(0, reset_pairs(i));
      end
      for (int i = 0; i < 2; i++) begin
        wait_fired(reset_holds[i], $sformatf("the Write of A qpn %0d", reset_pairs(i).qpn[0]),
                   held_at[i]);
        if (held_at[i] == 0) return;
        if (held_at[i] + ResetHold > hold_end) hold_end = held_at[i] + ResetHold;
      end

      // Each QP through its Modifies into RST while the reads are held
      for (int i = 0; i < 2; i++) begin
        for (int unsigned n = 0; n < resets[i]; n++) begin
          env.sw[0].modify_ok(reset_pairs(i).qpn[0], MASK_STATE, QPS_RST, attr);
          if (n == 0) first_reset_done[i] = env.cycle();
          if ((n + 1) % DrainEvery == 0) env.sw[0].drain_events();
        end
        tb_note($sformatf(
                "%s: A qpn %0d through %0d Modifies into RST, the first done at cycle %0d, its read held from cycle %0d to %0d",
                name,
                reset_pairs(i).qpn[0],
                resets[i],
                first_reset_done[i],
                held_at[i],
                held_at[i] + ResetHold
                ));
        if (env.cycle() >= held_at[i] + ResetHold)
          tb_fail($sformatf(
                  "%s: test setup: the Modifies of A qpn %0d into RST ended at cycle %0d, after its held read returned",
                  name,
                  reset_pairs(i).qpn[0],
                  env.cycle()
                  ));
      end
      env.sw[0].drain_events();
      for (int i = 0; i < 2; i++)
        env.sw[1].modify_ok(reset_pairs(i).qpn[1], MASK_STATE, QPS_RST, attr);

      // The held payloads return to stale descriptors
      while (env.cycle() < hold_end + Margin) env.wait_cycles(256);
      for (int i = 0; i < 2; i++) begin
        frames = frames_to(0, 1'b1, reset_pairs(i).qpn[1]);
        late = 0;
        foreach (frames[f]) if (frames[f].last_cycle > first_reset_done[i]) late++;
        tb_check(late == 0, $sformatf(
                 "%s: A sent %0d frames of qpn %0d after its Modify into RST completed at cycle %0d, expected none",
                 name,
                 late,
                 reset_pairs(i).qpn[0],
                 first_reset_done[i]
                 ));
      end

      // Both connected again with new Writes both ways
      for (int i = 0; i < 2; i++) begin
        connect_pair(env.sw[0], env.sw[1], reset_pairs(i).qpn[0], reset_pairs(i).qpn[1],
                     attributes(code, random_psn()), attributes(code, random_psn()));
        for (int side = 0; side < 2; side++) begin
          for (int n = 0; n < 4; n++) post_op(side, reset_pairs(i), WQE_OP_WRITE, rng.range(1, 3000));
          ring(side, reset_pairs(i));
        end
      end
      wait_complete({name, " reset phase"}, 100000);
    endtask

    function pair_t reset_pairs(int index);
      return pairs[1+index];
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      bit ok;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);

      // A's requester waits out RNR NAKs without limit and without an ACK timer
      attr_a = quiet_attributes(3'd3);
      attr_a.rnr_retry = 3'd7;
      attr_b = quiet_attributes(3'd3);
      attr_b.min_rnr_timer = 5'd1;
      setup_pair(attr_a, attr_b, 5, 5, pair);
      setup_pair(quiet_attributes(3'd3), quiet_attributes(3'd3), 5, 5, pair);
      setup_pair(quiet_attributes(3'd3), quiet_attributes(3'd3), 5, 5, pair);
      foreach (pairs[i]) note_pair(pairs[i]);

      rewind_phase(pairs[0], ok);
      if (!ok) return;
      reset_phase();
      expect_counter(0, CNT_TX_STALE_DROPS, 1, 1000);
      expect_counter(1, CNT_RNR_NAKS_SENT, Wraps, Wraps);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(0, rewind_hold) != 0, "the rewind phase's read was never held");
    endfunction
  endclass

  // A's host write channel is stalled (BVALID held low) until CQE writes back up into the
  // tracker, whose ACK ops then wait for output room. A Write with a bad rkey from B then finds a
  // responder error on A's QP X, which has Writes in flight, so the tracker must take X's change
  // into ERR while it has no room. "Modify" in the interface specification lets only a Modify
  // into ERR or RST wait for traffic ("Every other command completes without waiting for
  // traffic"), so a Query of another QP Y and of X must complete while the stall lasts, within
  // the 5,000 cycles that the other hold tests allow. Y is in RTS, and X in ERR, because every
  // error in the command engine's table applies before a command that names its QP ("Command
  // engine" in the architecture) and datapath errors never wait for a command ("Event
  // registers"). Round 0 queries Y first, round 1 queries X first.
  class test_tracker_err_hold_query extends rcz_tb_error_test;
    localparam int Fillers = 8;
    localparam int unsigned FillerWrites = 64;
    localparam int unsigned InFlight = 4;
    localparam int unsigned CommandLimit = 5000;
    localparam int unsigned ArriveLimit = 5000;
    localparam int unsigned BackupLimit = 30000;
    localparam int unsigned QuietCycles = 2000;
    localparam int unsigned ReleaseLimit = 200000;
    bit stalled;
    int unsigned stall_cycles[string];
    int unsigned query_cycles[string];

    function new();
      super.new("tracker_err_hold_query");
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    function int unsigned filler_requests();
      frame_q_t frames;
      int unsigned count = 0;
      for (int i = 0; i < Fillers; i++) begin
        frames = frames_to(0, 1'b1, pairs[i].qpn[1]);
        foreach (frames[f]) if (frames[f].info.opcode <= OPC_READ_REQUEST) count++;
      end
      return count;
    endfunction

    function int unsigned requests_since(int side, int dqpn, int unsigned since);
      frame_q_t frames = frames_to(side, 1'b0, dqpn);
      int unsigned count = 0;
      foreach (frames[f])
      if (frames[f].info.opcode <= OPC_READ_REQUEST && frames[f].last_cycle >= since) count++;
      return count;
    endfunction

    task release_stall(string why);
      if (!stalled) return;
      env.mem_b_hold(0, 1'b0);
      stalled = 1'b0;
      tb_note($sformatf("%s: A's write responses released at cycle %0d (%s)", name, env.cycle(), why));
    endtask

    // One command on A, failed if it is not done within CommandLimit cycles while the stall lasts
    task bounded_command(string what, bit nop, int qpn, output qp_state_e state);
      bit finished = 1'b0;
      int unsigned start = env.cycle();
      cmd_status_e status;
      qp_state_e answer = QPS_RST;
      fork
        begin
          if (nop) env.sw[0].command(CMD_NOP, status);
          else env.sw[0].query(qpn, answer);
          finished = 1'b1;
        end
      join_none
      while (!finished && env.cycle() - start < CommandLimit) env.wait_cycles(2);
      if (finished) begin
        query_cycles[what] = env.cycle() - start;
        tb_note($sformatf(
                "%s: %s on A done in %0d cycles, write responses %s",
                name,
                what,
                query_cycles[what],
                stalled ? "held" : "flowing"
                ));
      end else begin
        tb_fail($sformatf(
                "%s: %s on A not done %0d cycles after CMD_CTRL while A's write responses are held, expected it not to wait for traffic",
                name,
                what,
                CommandLimit
                ));
        release_stall(what);
        while (!finished && env.cycle() - start < ReleaseLimit) env.wait_cycles(4);
        query_cycles[what] = env.cycle() - start;
        tb_check(finished, $sformatf(
                 "%s: %s on A not done %0d cycles after the write responses were released",
                 name,
                 what,
                 ReleaseLimit
                 ));
        tb_note($sformatf(
                "%s: %s on A done %0d cycles after CMD_CTRL, %0d after the write responses were released",
                name,
                what,
                query_cycles[what],
                query_cycles[what] - CommandLimit
                ));
      end
      state = answer;
    endtask

    task check_answer(string what, qp_state_e state, qp_state_e expected);
      tb_check(state == expected, $sformatf(
               "%s: %s returned %s, expected %s", name, what, state.name(), expected.name()));
    endtask

    task round(int index, pair_t victim, pair_t other);
      rcz_sw_wqe wqe;
      int ack_hold;
      int unsigned start;
      int unsigned since;
      int unsigned seen;
      int unsigned quiet_since;
      int unsigned last;
      int unsigned now;
      qp_state_e state;
      string tag = $sformatf("round %0d", index);

      // X's Writes reach B, and the link holds their ACKs
      ack_hold = env.link_hold_rule(1, OPC_ACKNOWLEDGE, victim.qpn[0], -1, 1, -1);
      since = env.cycle();
      for (int n = 0; n < int'(InFlight); n++) post_op(0, victim, WQE_OP_WRITE, 64, 1'b1);
      ring(0, victim);
      start = env.cycle();
      while (requests_since(1, victim.qpn[1], since) < InFlight && env.cycle() - start < ArriveLimit)
        env.wait_cycles(16);
      tb_check(requests_since(1, victim.qpn[1], since) >= InFlight, $sformatf(
               "%s: test setup: %s: X's Writes never reached B", name, tag));

      // Write responses held, then completions pile up behind them
      env.mem_b_hold(0, 1'b1);
      stalled = 1'b1;
      stall_cycles[tag] = env.cycle();
      tb_note($sformatf("%s: %s: A's write responses held at cycle %0d", name, tag, env.cycle()));
      for (int i = 0; i < Fillers; i++) begin
        for (int n = 0; n < int'(FillerWrites); n++) post_op(0, pairs[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, pairs[i]);
      end

      // The tracker stops once A's requests stop with filler Writes still unsent
      start = env.cycle();
      quiet_since = env.cycle();
      last = filler_requests();
      while (env.cycle() - quiet_since < QuietCycles && env.cycle() - start < BackupLimit) begin
        env.wait_cycles(64);
        now = filler_requests();
        if (now != last) begin
          last = now;
          quiet_since = env.cycle();
        end
      end
      tb_note($sformatf(
              "%s: %s: A's filler requests stopped at %0d frames by cycle %0d",
              name,
              tag,
              last,
              quiet_since
              ));
      if (last >= (index + 1) * Fillers * FillerWrites) begin
        tb_fail($sformatf(
                "%s: test setup: %s: every filler Write left A, so its completions never backed up into the tracker",
                name,
                tag
                ));
      end

      // Baseline commands before the error
      bounded_command($sformatf("%s NOP before the error", tag), 1'b1, 0, state);
      bounded_command($sformatf("%s Query of Y before the error", tag), 1'b0, other.qpn[0], state);
      check_answer($sformatf("%s Query of Y before the error", tag), state, QPS_RTS);

      // B's Write with a bad rkey finds a responder error on X
      wqe = make_wqe(1, WQE_OP_WRITE, 64, 1'b1);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      since = env.cycle();
      post(1, victim, wqe);
      ring(1, victim);
      start = env.cycle();
      while (requests_since(0, victim.qpn[0], since) == 0 && env.cycle() - start < ArriveLimit)
        env.wait_cycles(16);
      seen = requests_since(0, victim.qpn[0], since);
      if (seen == 0) begin
        tb_fail($sformatf("%s: test setup: %s: the bad Write never reached A", name, tag));
        release_stall("setup failed");
        env.link_release(1, ack_hold, 1'b0);
        return;
      end
      env.wait_cycles(500);
      tb_note($sformatf(
              "%s: %s: bad rkey Write reached A qpn %0d by cycle %0d",
              name,
              tag,
              victim.qpn[0],
              env.cycle() - 500
              ));

      // Both Queries, in the round's order
      for (int step = 0; step < 2; step++) begin
        bit of_victim = (step == 0) == (index == 1);
        string what = $sformatf("%s Query of %s after the error", tag, of_victim ? "X" : "Y");
        bounded_command(what, 1'b0, of_victim ? victim.qpn[0] : other.qpn[0], state);
        check_answer(what, state, of_victim ? QPS_ERR : QPS_RTS);
      end

      // Everything drains once the stall ends
      release_stall("end of the round");
      env.link_release(1, ack_hold, 1'b0);
      wait_complete({name, " ", tag}, 200000);
      check_state(0, victim.qpn[0], {tag, " X"});
      check_state(1, victim.qpn[1], {tag, " X's peer"});
      check_state(0, other.qpn[0], {tag, " Y"});
    endtask

    virtual task run();
      pair_t pair;
      bit [2:0] code = 3'd3;
      env.mem_fixed(1, 100, 20);
      // No ready or valid gaps, so that only the held BVALID stops A's writes
      env.mem_random(0, 0, 0, 100, 100);
      for (int i = 0; i < Fillers; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 7, 4, pair);
      for (int i = 0; i < 3; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, pair);
      for (int i = Fillers; i < Fillers + 3; i++) note_pair(pairs[i]);
      round(0, pairs[Fillers], pairs[Fillers+2]);
      round(1, pairs[Fillers+1], pairs[Fillers+2]);
    endtask

    virtual function void check_final();
      super.check_final();
      foreach (query_cycles[what]) tb_note($sformatf("%s: %s took %0d cycles", name, what, query_cycles[what]));
    endfunction
  endclass

  // B's mac_tx_tready is held low under a Write frame of QP P, as in errq_command_tx_hold, and
  // inline Writes from A to eight more QPs of B make B's responder queue more ACKs than the
  // builder's ACK queue takes. A Write with a bad rkey from A then finds a responder error on
  // B's QP E. "Modify" in the interface specification lets only a Modify into ERR or RST wait
  // for traffic, so a NOP on B must complete within the 5,000 cycles of the other hold tests
  // while mac_tx stays held.
  class test_resp_ack_hold_command extends test_errq_command_tx_hold;
    localparam int Ackers = 8;
    localparam int unsigned ArriveLimit = 3000;

    function new(string test_name = "resp_ack_hold_command");
      super.new(test_name);
    endfunction

    // Wait until B has received a request frame for a QP since a cycle
    task wait_arrival(int qpn, int unsigned since, string what, output bit ok);
      frame_q_t frames;
      int unsigned start = env.cycle();
      ok = 1'b0;
      while (!ok && env.cycle() - start < ArriveLimit) begin
        env.wait_cycles(16);
        frames = frames_to(1, 1'b0, qpn);
        foreach (frames[i]) if (frames[i].last_cycle >= since) ok = 1'b1;
      end
      if (!ok) tb_fail($sformatf("%s: test setup: %s never reached B", name, what));
    endtask

    virtual task run();
      pair_t sender;
      pair_t victim;
      pair_t ackers[Ackers];
      rcz_sw_wqe wqe;
      int unsigned since;
      int unsigned sent;
      bit ok;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, sender);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, victim);
      foreach (ackers[i]) begin
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, ackers[i]);
      end
      note_pair(sender);
      note_pair(victim);
      foreach (ackers[i]) note_pair(ackers[i]);

      // B starts a Write frame of P into a held mac_tx
      env.tx_ready_gap(1, 1000);
      post_op(1, sender, WQE_OP_WRITE, 4 * sender.pmtu);
      ring(1, sender);
      env.wait_cycles(StartWait);
      sent = env.tx_frames(1);

      // Writes to the other QPs, whose ACKs wait behind the hold
      since = env.cycle();
      foreach (ackers[i]) begin
        post_op(0, ackers[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, ackers[i]);
      end
      foreach (ackers[i]) begin
        wait_arrival(ackers[i].qpn[1], since, $sformatf("the Write to B qpn %0d", ackers[i].qpn[1]),
                     ok);
        if (!ok) begin
          env.tx_ready_gap(1, 0);
          return;
        end
      end
      env.wait_cycles(200);
      tb_check(env.tx_frames(1) == sent, $sformatf(
               "%s: test setup: B sent %0d frames under the hold", name, env.tx_frames(1) - sent));
      tb_note($sformatf("%s: %0d Writes reached B under the hold by cycle %0d", name, Ackers,
                        env.cycle()));
      bounded_command("NOP before the error", 1'b1, 0);

      // A's Write with a bad rkey reaches B's QP E
      wqe = make_wqe(0, WQE_OP_WRITE, 256);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      since = env.cycle();
      post(0, victim, wqe);
      ring(0, victim);
      wait_arrival(victim.qpn[1], since, "the bad Write", ok);
      if (!ok) begin
        env.tx_ready_gap(1, 0);
        return;
      end
      env.wait_cycles(200);

      // A command while E's change into ERR is under way
      bounded_command("NOP after the error", 1'b1, 0);
      if (!released) env.tx_ready_gap(1, 0);
      wait_complete(name, 100000);
      check_state(1, victim.qpn[1], "bad rkey responder");
      check_state(0, victim.qpn[0], "bad rkey requester");
      check_state(1, sender.qpn[1], "held sender");
      foreach (ackers[i]) check_state(1, ackers[i].qpn[1], "acknowledging responder");
    endtask
  endclass

  // As resp_ack_hold_command, but software on B moves the acknowledging QP whose ACK was built
  // last into ERR while mac_tx is held, so that ACK still waits in B's responder, beyond the
  // builder's ACK queue, when the builder takes the change. mac_tx is then released for a few
  // percent of the cycles, so the waiting ACKs leave one by one. "Ordering" in the interface
  // specification sends an ACK owed at the change before DONE or never, and the reference
  // model fails any frame of the QP that ends after DONE was read.
  class test_resp_ack_owed_modify extends test_resp_ack_hold_command;
    localparam int unsigned ReleasePermille = 950;
    localparam int unsigned ModifyLimit = 200000;

    function new();
      super.new("resp_ack_owed_modify");
    endfunction

    virtual task run();
      pair_t sender;
      pair_t ackers[Ackers];
      pair_t stopped;
      int unsigned since;
      int unsigned sent;
      int unsigned start;
      int unsigned acks_before;
      int unsigned acks_sent;
      bit finished;
      bit ok;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, sender);
      foreach (ackers[i]) begin
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, ackers[i]);
      end
      note_pair(sender);
      foreach (ackers[i]) note_pair(ackers[i]);
      stopped = ackers[Ackers-1];

      // B starts a Write frame of P into a held mac_tx
      env.tx_ready_gap(1, 1000);
      post_op(1, sender, WQE_OP_WRITE, 4 * sender.pmtu);
      ring(1, sender);
      env.wait_cycles(StartWait);
      sent = env.tx_frames(1);

      // Writes to the other QPs, whose ACKs wait behind the hold
      since = env.cycle();
      foreach (ackers[i]) begin
        post_op(0, ackers[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, ackers[i]);
      end
      foreach (ackers[i]) begin
        wait_arrival(ackers[i].qpn[1], since, $sformatf("the Write to B qpn %0d", ackers[i].qpn[1]),
                     ok);
        if (!ok) begin
          env.tx_ready_gap(1, 0);
          return;
        end
      end
      env.wait_cycles(200);
      tb_check(env.tx_frames(1) == sent, $sformatf(
               "%s: test setup: B sent %0d frames under the hold", name, env.tx_frames(1) - sent));
      acks_before = frames_to(1, 1'b1, stopped.qpn[0]).size();

      // Move the last acknowledging QP into ERR, then let mac_tx through slowly
      finished = 1'b0;
      fork
        begin
          env.sw[1].modify_ok(stopped.qpn[1], MASK_STATE, QPS_ERR,
                              env.sw[1].qps[stopped.qpn[1]].attr);
          finished = 1'b1;
        end
      join_none
      env.wait_cycles(500);
      tb_note($sformatf("%s: Modify of B qpn %0d into ERR %s after 500 cycles of the hold", name,
                        stopped.qpn[1], finished ? "done" : "waiting"));
      env.tx_ready_gap(1, ReleasePermille);
      start = env.cycle();
      while (!finished && env.cycle() - start < ModifyLimit) env.wait_cycles(16);
      env.tx_ready_gap(1, 0);
      released = 1'b1;
      tb_check(finished, $sformatf("%s: the Modify of B qpn %0d never completed", name,
                                   stopped.qpn[1]));
      acks_sent = frames_to(1, 1'b1, stopped.qpn[0]).size() - acks_before;
      tb_note($sformatf("%s: Modify done %0d cycles after the release, %0d frames of the QP since",
                        name, env.cycle() - start, acks_sent));

      // A's Write is flushed if its ACK was never sent
      if (acks_sent == 0) begin
        env.sw[0].modify_ok(stopped.qpn[0], MASK_STATE, QPS_ERR,
                            env.sw[0].qps[stopped.qpn[0]].attr);
      end
      wait_complete(name, 100000);
      check_state(1, sender.qpn[1], "held sender");
      check_state(1, stopped.qpn[1], "modified responder");
      foreach (ackers[i]) check_state(1, ackers[i].qpn[1], "acknowledging responder");
    endtask
  endclass

  // Three QPs of A, H1 to H3, each with 8,192 WQEs posted in SQD, move into ERR, so A's
  // scheduler queues three flush hand-overs, and A's write responses are then held, so the flush
  // completions back up into the tracker, which stops taking hand-over groups. A Write with a
  // bad rkey from B then moves A's QP V into ERR by an error event. "Command engine" in the
  // architecture has every owner take a change into ERR whatever room its outputs have, and
  // "Modify" in the interface specification lets no command but a Modify into ERR or RST wait
  // for traffic, so a Query of A's QP Y must complete within 5,000 cycles while the responses
  // stay held.
  class test_handover_hold_query extends rcz_tb_error_test;
    localparam int Handovers = 3;
    localparam int unsigned HandoverWqes = 8192;
    localparam int unsigned CommandLimit = 5000;
    localparam int unsigned ArriveLimit = 5000;
    localparam int unsigned ReleaseLimit = 400000;
    bit stalled;

    function new();
      super.new("handover_hold_query");
    endfunction

    task release_stall(string why);
      if (!stalled) return;
      env.mem_b_hold(0, 1'b0);
      stalled = 1'b0;
      tb_note($sformatf("%s: A's write responses released at cycle %0d (%s)", name, env.cycle(),
                        why));
    endtask

    // A Query on A, failed if it is not done within CommandLimit cycles while the stall lasts
    task bounded_query(string what, int qpn, output qp_state_e state);
      bit finished = 1'b0;
      int unsigned start = env.cycle();
      qp_state_e answer = QPS_RST;
      fork
        begin
          env.sw[0].query(qpn, answer);
          finished = 1'b1;
        end
      join_none
      while (!finished && env.cycle() - start < CommandLimit) env.wait_cycles(2);
      if (finished) begin
        tb_note($sformatf("%s: %s on A done in %0d cycles, write responses %s", name, what,
                          env.cycle() - start, stalled ? "held" : "flowing"));
      end else begin
        tb_fail($sformatf(
                "%s: %s on A not done %0d cycles after CMD_CTRL while A's write responses are held, expected it not to wait for traffic",
                name,
                what,
                CommandLimit
                ));
        release_stall(what);
        while (!finished && env.cycle() - start < ReleaseLimit) env.wait_cycles(4);
        tb_check(finished, $sformatf("%s: %s on A not done %0d cycles after CMD_CTRL", name, what,
                                     ReleaseLimit));
        tb_note($sformatf("%s: %s on A done %0d cycles after CMD_CTRL", name, what,
                          env.cycle() - start));
      end
      state = answer;
    endtask

    virtual task run();
      qp_attr_t attr = attributes(3'd3, random_psn());
      pair_t held[Handovers];
      pair_t victim;
      pair_t other;
      rcz_sw_wqe wqe;
      frame_q_t frames;
      int unsigned start;
      bit arrived;
      qp_state_e state;
      attr.timeout = 5'd0;
      env.mem_fixed(1, 100, 20);
      // No ready or valid gaps, so that only the held BVALID stops A's writes
      env.mem_random(0, 0, 0, 100, 100);
      foreach (held[i]) setup_pair(attr, attributes(3'd3, random_psn()), 13, 4, held[i]);
      setup_pair(attr, attributes(3'd3, random_psn()), 5, 5, victim);
      setup_pair(attr, attributes(3'd3, random_psn()), 5, 5, other);
      note_pair(victim);
      note_pair(other);

      // The WQEs of H1 to H3 wait in SQD
      foreach (held[i]) begin
        env.sw[0].modify_ok(held[i].qpn[0], MASK_STATE, QPS_SQD, attr);
        env.model.expect_event(0, EV_SQ_DRAINED, held[i].qpn[0]);
        for (int unsigned n = 0; n < HandoverWqes; n++)
          post_op(0, held[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, held[i]);
      end
      env.wait_cycles(500);

      // Three hand-overs queue, and the flush completions then back up into the tracker
      foreach (held[i]) env.sw[0].modify_ok(held[i].qpn[0], MASK_STATE, QPS_ERR, attr);
      env.wait_cycles(200);
      env.mem_b_hold(0, 1'b1);
      stalled = 1'b1;
      tb_note($sformatf("%s: A's write responses held at cycle %0d", name, env.cycle()));
      env.wait_cycles(3000);
      bounded_query("Query of Y before the error", other.qpn[0], state);
      tb_check(state == QPS_RTS, $sformatf("%s: Y is %s before the error, expected RTS", name,
                                           state.name()));

      // B's Write with a bad rkey finds a responder error on V
      wqe = make_wqe(1, WQE_OP_WRITE, 64, 1'b1);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(1, victim, wqe);
      ring(1, victim);
      start = env.cycle();
      arrived = 1'b0;
      while (!arrived && env.cycle() - start < ArriveLimit) begin
        env.wait_cycles(16);
        frames = frames_to(0, 1'b0, victim.qpn[0]);
        arrived = frames.size() > 0;
      end
      if (!arrived) tb_fail($sformatf("%s: test setup: the bad Write never reached A", name));
      env.wait_cycles(500);
      bounded_query("Query of Y after the error", other.qpn[0], state);
      tb_check(state == QPS_RTS, $sformatf("%s: Y is %s after the error, expected RTS", name,
                                           state.name()));
      bounded_query("Query of V after the error", victim.qpn[0], state);
      tb_check(state == QPS_ERR, $sformatf("%s: V is %s after the error, expected ERR", name,
                                           state.name()));

      // Everything drains once the stall ends
      release_stall("end of the test");
      wait_complete(name, ReleaseLimit);
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
