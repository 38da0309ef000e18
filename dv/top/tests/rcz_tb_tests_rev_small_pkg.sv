// Tests of the stale-mark and tracker ERR review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_small_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // The first payload read of A's Write W on QP X is held with SLVERR on its data while X goes
  // to ERR and then through 256 Modifies into RST, so that X's 8-bit generation ("Generations
  // and stale events" in the architecture) comes round while W's descriptor waits. Neither a
  // rewind nor a Modify waits for that read ("Go-back-N" in the interface specification). X is
  // connected again with the send PSN W had, and its new Write W2 waits for its ACK, which the
  // link holds, when the held data returns. "Ordering" (Destroy and QPN reuse) says that nothing
  // of the old QP reaches the new one, so W2 must complete with SUCCESS and X stay in RTS. The
  // change into ERR moves X's send epoch once more than its generation, so the old epoch check
  // drops W without the 4-bit wrap. +resets=N sets the number of Modifies into RST.
  class test_rsmall_stale_error_generation extends rcz_tb_error_test;
    localparam int unsigned Hold = 40000;
    localparam int unsigned FireLimit = 5000;
    localparam int unsigned DrainEvery = 32;
    localparam int unsigned Margin = 3000;
    int unsigned resets = 256;
    int hold;
    int arm;

    function new();
      super.new("rsmall_stale_error_generation");
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe write;
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      bit [2:0] code = 3'd3;
      bit [23:0] psn = random_psn();
      bit [31:0] value;
      int ack_hold;
      int unsigned start;
      int unsigned held_at;
      int unsigned resets_done_at;
      int unsigned stale_before;
      qp_state_e state;
      if ($value$plusargs("resets=%d", value)) resets = value;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);

      // X without an ACK timer, so nothing but the resets moves its epoch
      attr_a = attributes(code, psn);
      attr_a.timeout = 5'd0;
      attr_b = attributes(code, random_psn());
      attr_b.timeout = 5'd0;
      setup_pair(attr_a, attr_b, 5, 5, pair);
      note_pair(pair);

      // W's first payload read held, its data returned with SLVERR
      write = make_wqe(0, WQE_OP_WRITE, 256);
      write.local_address = env.sw[0].alloc_buffer(256, 4096, 1'b1);
      hold = env.mem_arm_read_hold(0, write.local_address, 1, Hold);
      arm = env.mem_arm_read_beats(0, write.local_address, 256, AXI_RESP_SLVERR);
      post(0, pair, write);
      ring(0, pair);
      start = env.cycle();
      while (env.mem_read_hold_fired(
          0, hold
      ) == 0 && env.cycle() - start < FireLimit)
        env.wait_cycles(16);
      held_at = env.mem_read_hold_fired(0, hold);
      if (held_at == 0) begin
        tb_fail($sformatf("%s: test setup: W's payload read was never held", name));
        return;
      end
      tb_note($sformatf(
              "%s: W of A qpn %0d at PSN 0x%06x, its payload read held at cycle %0d for %0d cycles",
              name,
              pair.qpn[0],
              psn,
              held_at,
              Hold
              ));

      // X into ERR, W flushes
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_ERR, attr);
      wait_complete({name, " flush of W"}, 20000);
      env.sw[0].read_counter(CNT_TX_STALE_DROPS, value);
      stale_before = value;

      // X through its Modifies into RST while the read is held
      for (int unsigned n = 0; n < resets; n++) begin
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
        if ((n + 1) % DrainEvery == 0) env.sw[0].drain_events();
      end
      env.sw[0].drain_events();
      resets_done_at = env.cycle();
      tb_note($sformatf(
              "%s: %0d Modifies of A qpn %0d into RST done by cycle %0d",
              name,
              resets,
              pair.qpn[0],
              resets_done_at
              ));

      // Connected again with W's PSN, and W2 waits for its ACK
      env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
      attr_a = attributes(code, psn);
      attr_a.timeout = 5'd0;
      attr_b = attributes(code, random_psn());
      attr_b.timeout = 5'd0;
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attr_a, attr_b);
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
      if (env.cycle() + Margin > held_at + Hold) begin
        tb_fail($sformatf(
                "%s: test setup: W2 posted at cycle %0d, too close to the end of the hold at cycle %0d",
                name,
                env.cycle(),
                held_at + Hold
                ));
        env.link_release(1, ack_hold, 1'b0);
        return;
      end

      // The held data returns with its error while W2 waits for its ACK
      while (env.cycle() < held_at + Hold + Margin) env.wait_cycles(256);
      tb_check(env.mem_error_fired(0, arm), $sformatf(
               "%s: test setup: W's data error never fired", name));
      env.sw[0].read_counter(CNT_TX_STALE_DROPS, value);
      tb_note($sformatf(
              "%s: held data returned, TX_STALE_DROPS %0d (was %0d), %0d request frames of A qpn %0d at PSN 0x%06x",
              name,
              value,
              stale_before,
              requests_with_psn(
                  0, pair.qpn[1], psn
              ),
              pair.qpn[0],
              psn
              ));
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

      // W2's ACK released, and more traffic both ways
      env.link_release(1, ack_hold, 1'b0);
      if (state == QPS_RTS) begin
        for (int n = 0; n < 4; n++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
        ring(0, pair);
        post_op(1, pair, WQE_OP_WRITE, rng.range(1, 3000));
        ring(1, pair);
      end
      wait_complete(name, 100000);
      check_state(0, pair.qpn[0], "X after the old read error");
      expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
      expect_counter(1, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(0, hold) != 0, "W's payload read was never held");
      tb_check(env.mem_error_fired(0, arm), "W's payload read error never fired");
    endfunction
  endclass

  // Shared parts of the tests of a command behind a held output of B
  class rsmall_hold_test extends rcz_tb_error_test;
    localparam int unsigned CommandLimit = 5000;
    localparam int unsigned ArriveLimit = 20000;
    localparam int unsigned ReleaseLimit = 200000;
    bit held;
    int unsigned took[string];

    function new(string test_name);
      super.new(test_name);
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    // Remove the hold of B's output
    virtual function void release_hold();
    endfunction

    function string hold_text();
      return held ? "held" : "released";
    endfunction

    // Requests of A that have reached B on the given QPs
    function int unsigned requests_at_b(int first, int count);
      int unsigned total = 0;
      frame_q_t frames;
      for (int i = first; i < first + count; i++) begin
        frames = frames_to(1, 1'b0, pairs[i].qpn[1]);
        foreach (frames[f]) if (frames[f].info.opcode <= OPC_READ_REQUEST) total++;
      end
      return total;
    endfunction

    // One command on B, failed if it is not done within CommandLimit cycles
    task bounded(string what, int kind, int qpn, output qp_state_e state);
      bit finished = 1'b0;
      int unsigned start = env.cycle();
      cmd_status_e status;
      qp_state_e answer = QPS_RST;
      qp_attr_t attr;
      if (kind == 2) begin
        attr = env.sw[1].qps[qpn].attr;
        attr.min_rnr_timer = 5'd3;
      end
      fork
        begin
          case (kind)
            0: env.sw[1].command(CMD_NOP, status);
            1: env.sw[1].query(qpn, answer);
            default: env.sw[1].modify_ok(qpn, MASK_MIN_RNR_TIMER, QPS_RTS, attr);
          endcase
          finished = 1'b1;
        end
      join_none
      while (!finished && env.cycle() - start < CommandLimit) env.wait_cycles(2);
      took[what] = env.cycle() - start;
      if (finished) begin
        tb_note($sformatf(
                "%s: %s on B done in %0d cycles, hold %s", name, what, took[what], hold_text()));
      end else begin
        tb_fail($sformatf(
                "%s: %s on B not done %0d cycles after CMD_CTRL while the hold lasts, expected it not to wait for traffic",
                name,
                what,
                CommandLimit
                ));
        release_hold();
        while (!finished && env.cycle() - start < ReleaseLimit) env.wait_cycles(4);
        took[what] = env.cycle() - start;
        tb_check(finished, $sformatf("%s: %s on B never completed", name, what));
        tb_note($sformatf(
                "%s: %s on B done %0d cycles after CMD_CTRL, %0d after the hold was released",
                name,
                what,
                took[what],
                took[what] - CommandLimit
                ));
      end
      state = answer;
    endtask

    // B's requester fails QP F on a WQE fetch error, which moves F to ERR by an error event
    task fetch_error(pair_t victim, output int handle);
      int unsigned count = next_count(1, victim);
      handle = env.mem_arm_read_beats(1, sq_slot(1, victim, count), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      post_op(1, victim, WQE_OP_WRITE, 64, 1'b1);
      ring(1, victim);
      predict(1, victim, count, WC_HOST_ERR);
    endtask

    // Set the hold and load B behind it
    virtual task load(int index);
    endtask

    // Round 0: a change into ERR by an error event, then Queries. Round 1: a Modify of another QP
    // from RTS to RTS.
    task round(int index, pair_t other, pair_t victim);
      qp_state_e state;
      int arm;
      int unsigned start;
      string tag = $sformatf("round %0d", index);
      load(index);
      bounded({tag, " NOP before the change"}, 0, 0, state);
      bounded({tag, " Query of Q before the change"}, 1, other.qpn[1], state);
      if (index == 0) begin
        fetch_error(victim, arm);
        start = env.cycle();
        while (!env.mem_error_fired(1, arm) && env.cycle() - start < 5000) env.wait_cycles(16);
        tb_check(env.mem_error_fired(1, arm), $sformatf(
                 "%s: test setup: F's WQE fetch error never fired", name));
        env.wait_cycles(300);
        tb_note($sformatf(
                "%s: %s: F's WQE fetch failed by cycle %0d, hold %s",
                name,
                tag,
                env.cycle(),
                hold_text()
                ));
        bounded({tag, " Query of Q after F's error"}, 1, other.qpn[1], state);
        tb_check(state == QPS_RTS, $sformatf(
                 "%s: Query of Q returned %s, expected RTS", name, state.name()));
        bounded({tag, " Query of F after its error"}, 1, victim.qpn[1], state);
        tb_check(state == QPS_ERR, $sformatf(
                 "%s: Query of F returned %s, expected ERR", name, state.name()));
      end else begin
        bounded({tag, " Modify of Q from RTS to RTS"}, 2, other.qpn[1], state);
      end
      release_hold();
      wait_complete({name, " ", tag}, 200000);
    endtask

    virtual function void check_final();
      super.check_final();
      foreach (took[what]) tb_note($sformatf("%s: %s took %0d cycles", name, what, took[what]));
    endfunction
  endclass

  // B's mac_tx_tready is held low while inline Writes of A reach B on 48 QPs, so B's responder
  // builds more ACKs than the builder's ACK queue takes. The responder holds every broadcast back
  // from the builder until the ACKs built before it have gone there ("Responder" in the
  // architecture), and an owner must never hold a change into ERR for room at its outputs
  // ("Command engine"). "Modify" in the interface specification lets only a Modify into ERR or
  // RST wait for traffic, so a Modify of another QP from RTS to RTS, and a Query after B's QP F
  // went to ERR on a WQE fetch error, must each complete within 5,000 cycles while mac_tx is held.
  class test_rsmall_ack_hold_command extends rsmall_hold_test;
    int ackers = 48;

    function new();
      super.new("rsmall_ack_hold_command");
    endfunction

    virtual function void release_hold();
      if (!held) return;
      env.tx_ready_gap(1, 0);
      held = 1'b0;
      tb_note($sformatf("%s: mac_tx of B released at cycle %0d", name, env.cycle()));
    endfunction

    // B's mac_tx held, then one inline Write of A on each acker
    virtual task load(int index);
      int unsigned start;
      int unsigned base = requests_at_b(0, ackers);
      env.tx_ready_gap(1, 1000);
      held = 1'b1;
      for (int i = 0; i < ackers; i++) begin
        post_op(0, pairs[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, pairs[i]);
      end
      start = env.cycle();
      while (requests_at_b(
          0, ackers
      ) - base < ackers && env.cycle() - start < ArriveLimit)
        env.wait_cycles(64);
      tb_check(requests_at_b(0, ackers) - base >= ackers, $sformatf(
               "%s: test setup: round %0d: %0d of %0d Writes reached B",
               name,
               index,
               requests_at_b(
                   0, ackers
               ) - base,
               ackers
               ));
      env.wait_cycles(2000);
      tb_note($sformatf(
              "%s: round %0d: %0d Writes at B by cycle %0d, B has sent %0d frames, mac_tx held",
              name,
              index,
              requests_at_b(
                  0, ackers
              ) - base,
              env.cycle() - 2000,
              env.tx_frames(
                  1
              )
              ));
    endtask

    virtual task run();
      pair_t pair;
      bit [2:0] code = 3'd3;
      int value;
      if ($value$plusargs("ackers=%d", value)) ackers = value;
      host_errors_injected[1] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < ackers + 2; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, pair);
      tb_note($sformatf(
              "%s: %0d connections up at cycle %0d, Q is B qpn %0d and F B qpn %0d",
              name,
              ackers + 2,
              env.cycle(),
              pairs[ackers].qpn[1],
              pairs[ackers+1].qpn[1]
              ));
      round(0, pairs[ackers], pairs[ackers+1]);
      round(1, pairs[ackers], pairs[ackers+1]);
      check_state(1, pairs[ackers+1].qpn[1], "F");
      check_state(1, pairs[ackers].qpn[1], "Q");
    endtask
  endclass

  // B's write responses are held (BVALID low) while A's Sends reach B on 8 QPs, so receive
  // completions back up into B's responder, as tracker_err_hold_query does on the send side. B's
  // tracker has no work. An owner must never hold a change into ERR for room at its outputs
  // ("Command engine" in the architecture), so the Modify from RTS to RTS and the Query after F's
  // change into ERR must each complete within 5,000 cycles while the write responses are held.
  class test_rsmall_recv_cqe_hold_command extends rsmall_hold_test;
    localparam int Senders = 8;
    localparam int unsigned SendsEach = 64;
    localparam int unsigned QuietCycles = 2000;
    localparam int unsigned BackupLimit = 30000;

    function new();
      super.new("rsmall_recv_cqe_hold_command");
    endfunction

    virtual function void release_hold();
      if (!held) return;
      env.mem_b_hold(1, 1'b0);
      held = 1'b0;
      tb_note($sformatf("%s: write responses of B released at cycle %0d", name, env.cycle()));
    endfunction

    // Write responses of B held, then 64-byte Sends of A on every sender until B stops
    virtual task load(int index);
      int unsigned start;
      int unsigned quiet_since;
      int unsigned last;
      int unsigned now;
      int unsigned base = requests_at_b(0, Senders);
      for (int i = 0; i < Senders; i++) post_receives(1, pairs[i], int'(SendsEach), 64);
      env.mem_b_hold(1, 1'b1);
      held = 1'b1;
      for (int i = 0; i < Senders; i++) begin
        for (int n = 0; n < int'(SendsEach); n++) post_op(0, pairs[i], WQE_OP_SEND, 64, 1'b1);
        ring(0, pairs[i]);
      end
      start = env.cycle();
      quiet_since = env.cycle();
      last = env.tx_frames(1);
      while (env.cycle() - quiet_since < QuietCycles && env.cycle() - start < BackupLimit) begin
        env.wait_cycles(64);
        now = env.tx_frames(1);
        if (now != last) begin
          last = now;
          quiet_since = env.cycle();
        end
      end
      tb_note($sformatf(
              "%s: round %0d: B's frames stopped at %0d by cycle %0d, %0d of %0d Sends at B",
              name,
              index,
              last,
              quiet_since,
              requests_at_b(
                  0, Senders
              ) - base,
              Senders * SendsEach
              ));
      if (requests_at_b(0, Senders) - base >= Senders * SendsEach)
        tb_fail($sformatf(
                "%s: test setup: round %0d: every Send reached B, so nothing backed up", name, index
                ));
    endtask

    virtual task run();
      pair_t pair;
      bit [2:0] code = 3'd3;
      host_errors_injected[1] = 1'b1;
      env.mem_fixed(0, 100, 20);
      // No ready or valid gaps, so that only the held BVALID stops B's writes
      env.mem_random(1, 0, 0, 100, 100);
      for (int i = 0; i < Senders + 2; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 7, 7, pair);
      tb_note(
          $sformatf(
          "%s: Q is B qpn %0d and F B qpn %0d", name, pairs[Senders].qpn[1], pairs[Senders+1].qpn[1]
          ));
      round(0, pairs[Senders], pairs[Senders+1]);
      round(1, pairs[Senders], pairs[Senders+1]);
      check_state(1, pairs[Senders+1].qpn[1], "F");
      check_state(1, pairs[Senders].qpn[1], "Q");
    endtask
  endclass

  // A's write responses are held until inline Writes of 8 QPs stop for want of completion room,
  // as in tracker_err_hold_query, so that starts of those QPs wait at the tracker. Writes with a
  // bad rkey from B then find responder errors on every one of the 8 QPs, whose changes into ERR
  // the tracker takes while it has no output room. When the write responses are released, every
  // send WQE of the 8 QPs must complete exactly once and in SSN order ("QP states" in the
  // interface specification), the ones whose start waited at the change included, and the
  // reference model checks that.
  class test_rsmall_flush_waiting_starts extends rcz_tb_error_test;
    localparam int Fillers = 8;
    localparam int unsigned FillerWrites = 64;
    localparam int unsigned QuietCycles = 2000;
    localparam int unsigned BackupLimit = 30000;
    localparam int unsigned ArriveLimit = 5000;
    localparam int unsigned ErrorWait = 3000;

    function new();
      super.new("rsmall_flush_waiting_starts");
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

    function int unsigned bad_writes_at_a(int unsigned since);
      frame_q_t frames;
      int unsigned count = 0;
      for (int i = 0; i < Fillers; i++) begin
        frames = frames_to(0, 1'b0, pairs[i].qpn[0]);
        foreach (frames[f])
        if (frames[f].info.opcode <= OPC_READ_REQUEST && frames[f].last_cycle >= since) count++;
      end
      return count;
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe wqe;
      bit [2:0] code = 3'd3;
      int unsigned start;
      int unsigned since;
      int unsigned quiet_since;
      int unsigned last;
      int unsigned now;
      env.mem_fixed(1, 100, 20);
      env.mem_random(0, 0, 0, 100, 100);
      for (int i = 0; i < Fillers; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 7, 4, pair);
      foreach (pairs[i]) note_pair(pairs[i]);

      // Write responses held, then completions pile up behind them
      env.mem_b_hold(0, 1'b1);
      tb_note($sformatf("%s: A's write responses held at cycle %0d", name, env.cycle()));
      for (int i = 0; i < Fillers; i++) begin
        for (int n = 0; n < int'(FillerWrites); n++) post_op(0, pairs[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, pairs[i]);
      end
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
              "%s: A's requests stopped at %0d of %0d by cycle %0d",
              name,
              last,
              Fillers * FillerWrites,
              quiet_since
              ));
      if (last >= Fillers * FillerWrites)
        tb_fail($sformatf("%s: test setup: every Write left A, so nothing backed up", name));

      // A Write with a bad rkey from B on every filler QP
      since = env.cycle();
      for (int i = 0; i < Fillers; i++) begin
        wqe = make_wqe(1, WQE_OP_WRITE, 64, 1'b1);
        wqe.rkey = wqe.rkey ^ 32'h0000_0001;
        post(1, pairs[i], wqe);
        ring(1, pairs[i]);
      end
      start = env.cycle();
      while (bad_writes_at_a(
          since
      ) < Fillers && env.cycle() - start < ArriveLimit)
        env.wait_cycles(16);
      tb_check(
          bad_writes_at_a(since) >= Fillers, $sformatf(
          "%s: test setup: %0d of %0d bad Writes reached A", name, bad_writes_at_a(since), Fillers
          ));
      env.wait_cycles(ErrorWait);
      tb_note($sformatf(
              "%s: bad Writes at A by cycle %0d, write responses still held",
              name,
              env.cycle() - ErrorWait
              ));

      // Released, every WQE completes once and in order
      env.mem_b_hold(0, 1'b0);
      tb_note($sformatf("%s: A's write responses released at cycle %0d", name, env.cycle()));
      wait_complete(name, 200000);
      for (int i = 0; i < Fillers; i++) begin
        check_state(0, pairs[i].qpn[0], "filler");
        check_state(1, pairs[i].qpn[1], "filler's peer");
      end
    endtask
  endclass

  // A's host holds AWREADY low after QP X's 16 inline Writes were sent, so their CQEs stay
  // between the completion writer and the write DMA. A WQE fetch error first moves A's QP Z to
  // ERR, and a Query of QP Y after it shows that every owner takes a change without that room.
  // Software then moves X into RST, which may wait for the write responses, and a Write with a
  // bad rkey from B finds a responder error on A's QP E. "Modify" in the interface specification
  // says that while a Modify waits the engine still moves other QPs to ERR and raises their
  // events, so E's QP_ACCESS_ERR must enter A's event FIFO within 5,000 cycles while AWREADY is
  // held.
  class test_rsmall_cq_reset_hold extends rcz_tb_error_test;
    localparam int unsigned Writes = 16;
    localparam int unsigned CommandLimit = 5000;
    localparam int unsigned EventLimit = 5000;
    localparam int unsigned ArriveLimit = 5000;
    bit held;
    bit modified;
    int modify_qpn;

    function new();
      super.new("rsmall_cq_reset_hold");
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    function void release_hold();
      if (!held) return;
      env.mem_aw_hold(0, 1'b0);
      held = 1'b0;
      tb_note($sformatf("%s: AWREADY of A released at cycle %0d", name, env.cycle()));
    endfunction

    // A Query on A, failed if it is not done within CommandLimit cycles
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
        tb_note($sformatf(
                "%s: %s on A done in %0d cycles, AWREADY %s",
                name,
                what,
                env.cycle() - start,
                held ? "held" : "released"
                ));
      end else begin
        tb_fail($sformatf(
                "%s: %s on A not done %0d cycles after CMD_CTRL while AWREADY is held, expected it not to wait for traffic",
                name,
                what,
                CommandLimit
                ));
        release_hold();
        while (!finished && env.cycle() - start < 100000) env.wait_cycles(4);
        tb_note($sformatf(
                "%s: %s on A done %0d cycles after CMD_CTRL", name, what, env.cycle() - start));
      end
      state = answer;
    endtask

    // The model learns the change once DONE is read, as the register driver's Modify does
    task finish_modify(bit [31:0] value);
      rcz_sw_qp entry = env.sw[0].qps[modify_qpn];
      modified = 1'b1;
      tb_check(cmd_status_e'(value[3:0]) == CMD_OK, $sformatf(
               "%s: Modify of X into RST returned %s", name, cmd_status_e'(value[3:0])));
      env.sw[0].poll_qp(entry, 1'b1);
      env.model.qp_state(0, modify_qpn, QPS_RST, env.cycle());
      env.sw[0].restart(entry);
      entry.state = QPS_RST;
      tb_note($sformatf(
              "%s: Modify of X into RST done at cycle %0d, AWREADY %s",
              name,
              env.cycle(),
              held ? "held" : "released"
              ));
    endtask

    // Poll CMD_STATUS of X's Modify and A's events in one process
    task poll(int unsigned limit, int qpn, output int unsigned seen);
      bit [31:0] value;
      int unsigned start = env.cycle();
      seen = 0;
      while (seen == 0 && env.cycle() - start < limit) begin
        if (!modified) begin
          env.sw[0].read(REG_CMD_STATUS, value);
          if (value[CMD_STATUS_DONE]) finish_modify(value);
        end
        env.sw[0].read(REG_EVENT, value);
        if (value[31]) begin
          env.model.observe_event(0, event_e'(value[19:16]), int'(value[11:0]));
          if (event_e'(value[19:16]) == EV_QP_ACCESS_ERR && int'(value[11:0]) == qpn)
            seen = env.cycle();
        end else env.wait_cycles(16);
      end
    endtask

    virtual task run();
      pair_t pair;
      pair_t sender;
      pair_t failing;
      pair_t victim;
      pair_t other;
      rcz_sw_wqe wqe;
      bit [2:0] code = 3'd3;
      bit [31:0] value;
      frame_q_t frames;
      qp_state_e state;
      int arm;
      int unsigned count;
      int unsigned start;
      int unsigned seen;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < 4; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, pair);
      sender  = pairs[0];
      failing = pairs[1];
      victim  = pairs[2];
      other   = pairs[3];
      tb_note($sformatf(
              "%s: X is A qpn %0d, Z %0d, E %0d and Y %0d",
              name,
              sender.qpn[0],
              failing.qpn[0],
              victim.qpn[0],
              other.qpn[0]
              ));

      // X's Writes are acknowledged while A's write address channel is held
      env.mem_aw_hold(0, 1'b1);
      held = 1'b1;
      for (int n = 0; n < int'(Writes); n++) post_op(0, sender, WQE_OP_WRITE, 64, 1'b1);
      ring(0, sender);
      start = env.cycle();
      do begin
        env.wait_cycles(64);
        frames = frames_to(1, 1'b0, sender.qpn[1]);
      end while (frames.size() < Writes && env.cycle() - start < ArriveLimit);
      tb_check(frames.size() >= Writes, $sformatf(
               "%s: test setup: %0d of %0d Writes of X reached B", name, frames.size(), Writes));
      env.wait_cycles(2000);
      frames = frames_to(0, 1'b0, sender.qpn[0]);
      tb_note($sformatf(
              "%s: %0d ACKs of X at A by cycle %0d, AWREADY held", name, frames.size(), env.cycle()
              ));

      // Z fails on a WQE fetch error, and a Query of Y follows
      count = next_count(0, failing);
      arm   = env.mem_arm_read_beats(0, sq_slot(0, failing, count), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      post_op(0, failing, WQE_OP_WRITE, 64, 1'b1);
      ring(0, failing);
      predict(0, failing, count, WC_HOST_ERR);
      start = env.cycle();
      while (!env.mem_error_fired(0, arm) && env.cycle() - start < 5000) env.wait_cycles(16);
      tb_check(env.mem_error_fired(0, arm), $sformatf(
               "%s: test setup: Z's WQE fetch error never fired", name));
      env.wait_cycles(300);
      bounded_query("Query of Y after Z's error", other.qpn[0], state);
      tb_check(state == QPS_RTS, $sformatf(
               "%s: Query of Y returned %s, expected RTS", name, state.name()));
      bounded_query("Query of Z after its error", failing.qpn[0], state);
      tb_check(state == QPS_ERR, $sformatf(
               "%s: Query of Z returned %s, expected ERR", name, state.name()));

      // X into RST behind its held CQEs
      modify_qpn = sender.qpn[0];
      env.sw[0].write_cached(REG_CMD_QPN, 32'(sender.qpn[0]));
      env.sw[0].write_cached(REG_CMD_MASK, {19'd0, MASK_STATE});
      env.sw[0].write_cached(REG_CMD_STATE, {29'd0, QPS_RST});
      env.sw[0].write(REG_CMD_CTRL, {28'd0, CMD_MODIFY});
      env.wait_cycles(500);
      env.sw[0].read(REG_CMD_STATUS, value);
      if (value[CMD_STATUS_DONE]) finish_modify(value);
      tb_check(!modified, $sformatf(
               "%s: test setup: the Modify of X into RST did not wait for the write responses", name
               ));

      // B's Write with a bad rkey reaches A's QP E
      wqe = make_wqe(1, WQE_OP_WRITE, 64, 1'b1);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(1, victim, wqe);
      ring(1, victim);
      start = env.cycle();
      do begin
        env.wait_cycles(16);
        frames = frames_to(0, 1'b0, victim.qpn[0]);
      end while (frames.size() == 0 && env.cycle() - start < ArriveLimit);
      if (frames.size() == 0) begin
        tb_fail($sformatf("%s: test setup: the bad Write never reached A", name));
        release_hold();
        return;
      end
      tb_note($sformatf(
              "%s: bad rkey Write reached A qpn %0d at cycle %0d, the Modify of X %s",
              name,
              victim.qpn[0],
              frames[0].last_cycle,
              modified ? "done" : "waits"
              ));

      // E's event while the Modify waits
      poll(EventLimit, victim.qpn[0], seen);
      if (seen != 0)
        tb_note($sformatf(
                "%s: QP_ACCESS_ERR of E read %0d cycles after the Write arrived, Modify of X %s",
                name,
                seen - frames[0].last_cycle,
                modified ? "done" : "waiting"
                ));
      tb_check(seen != 0, $sformatf(
               "%s: no QP_ACCESS_ERR of A qpn %0d within %0d cycles while the Modify of X into RST waits",
               name,
               victim.qpn[0],
               EventLimit
               ));

      // Released, the Modify and the event follow
      release_hold();
      if (seen == 0) begin
        poll(20000, victim.qpn[0], seen);
        tb_note($sformatf("%s: QP_ACCESS_ERR of E read at cycle %0d, after the release", name, seen
                ));
      end
      start = env.cycle();
      while (!modified && env.cycle() - start < 20000) begin
        env.sw[0].read(REG_CMD_STATUS, value);
        if (value[CMD_STATUS_DONE]) finish_modify(value);
        else env.wait_cycles(16);
      end
      tb_check(modified, $sformatf("%s: the Modify of X never completed", name));
      env.sw[1].modify_ok(sender.qpn[1], MASK_STATE, QPS_RST, default_attributes());
      wait_complete(name, 100000);
      check_state(0, victim.qpn[0], "bad rkey responder");
      check_state(0, failing.qpn[0], "Z");
      check_state(0, other.qpn[0], "Y");
    endtask
  endclass

  // A's three-packet Write W on QP X at PMTU 256 loses its first packet on the link, and B's
  // sequence NAK rewinds X, so the re-sent packets go to the retransmit descriptor queue. The
  // host holds the retransmit read of the first packet's payload, so that descriptor waits at
  // the head of the segmenter's retransmit queue, where the builder reads its stale mark ("Rewinds
  // and the send epoch" in the architecture). X then goes through 16 Modifies into RST. "QP
  // states" in the interface specification lets a QP send no frame after its Modify into RST has
  // completed, so no frame of X may leave after the first DONE, and TX_STALE_DROPS must count the
  // three re-sent packets. +resets=N sets the number of Modifies.
  class test_rsmall_retx_epoch_wrap extends rcz_tb_error_test;
    localparam int unsigned Hold = 30000;
    localparam int unsigned FireLimit = 5000;
    localparam int unsigned DrainEvery = 8;
    localparam int unsigned Margin = 3000;
    int unsigned resets = 16;
    int hold;
    int drop_rule;

    function new();
      super.new("rsmall_retx_epoch_wrap");
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe write;
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      bit [2:0] code = 3'd1;
      bit [23:0] psn;
      bit [31:0] value;
      frame_q_t frames;
      int unsigned start;
      int unsigned held_at;
      int unsigned first_done = 0;
      int unsigned late = 0;
      if ($value$plusargs("resets=%d", value)) resets = value;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a = attributes(code, random_psn());
      attr_a.timeout = 5'd0;
      attr_b = attributes(code, random_psn());
      attr_b.timeout = 5'd0;
      setup_pair(attr_a, attr_b, 5, 5, pair);
      note_pair(pair);

      // W's first packet dropped, and the re-send's read of its payload held
      psn = env.model.qp(0, pair.qpn[0]).next_psn;
      write = make_wqe(0, WQE_OP_WRITE, 3 * 256);
      write.local_address = env.sw[0].alloc_buffer(3 * 256, 4096, 1'b1);
      drop_rule = env.link_rule(0, LINK_DROP, -1, pair.qpn[1], int'(psn), 1, -1);
      hold = env.mem_arm_read_hold(0, write.local_address, 2, Hold);
      post(0, pair, write);
      ring(0, pair);
      start = env.cycle();
      while (env.mem_read_hold_fired(
          0, hold
      ) == 0 && env.cycle() - start < FireLimit)
        env.wait_cycles(16);
      held_at = env.mem_read_hold_fired(0, hold);
      if (held_at == 0 || env.link_rule_fired(0, drop_rule) == 0) begin
        tb_fail($sformatf(
                "%s: test setup: first packet dropped %0d times, re-send read held at cycle %0d",
                name,
                env.link_rule_fired(
                    0, drop_rule
                ),
                held_at
                ));
        return;
      end
      env.wait_cycles(200);
      frames = frames_to(0, 1'b1, pair.qpn[1]);
      tb_note($sformatf(
              "%s: W of A qpn %0d at PSN 0x%06x, re-send read held at cycle %0d for %0d cycles, %0d frames of X sent",
              name,
              pair.qpn[0],
              psn,
              held_at,
              Hold,
              frames.size()
              ));

      // X through its Modifies into RST while the re-send waits
      for (int unsigned n = 0; n < resets; n++) begin
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
        if (n == 0) first_done = env.cycle();
        if ((n + 1) % DrainEvery == 0) env.sw[0].drain_events();
      end
      env.sw[0].drain_events();
      tb_note($sformatf(
              "%s: %0d Modifies into RST, the first done at cycle %0d, the last at cycle %0d",
              name,
              resets,
              first_done,
              env.cycle()
              ));
      if (env.cycle() + Margin > held_at + Hold)
        tb_fail($sformatf(
                "%s: test setup: the Modifies ended at cycle %0d, near the end of the hold",
                name,
                env.cycle()
                ));
      env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);

      // The held payload returns to a stale retransmit head
      while (env.cycle() < held_at + Hold + Margin) env.wait_cycles(256);
      frames = frames_to(0, 1'b1, pair.qpn[1]);
      foreach (frames[f]) if (frames[f].last_cycle > first_done) late++;
      env.sw[0].read_counter(CNT_TX_STALE_DROPS, value);
      tb_note($sformatf(
              "%s: %0d frames of X after the first DONE, TX_STALE_DROPS %0d", name, late, value));
      tb_check(late == 0, $sformatf(
               "%s: A sent %0d frames of qpn %0d after its Modify into RST completed at cycle %0d, expected none",
               name,
               late,
               pair.qpn[0],
               first_done
               ));
      tb_check(value >= 3, $sformatf(
               "%s: TX_STALE_DROPS is %0d, expected at least the 3 re-sent packets", name, value));

      // Connected again with new Writes both ways
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attributes(code, random_psn()),
                   attributes(code, random_psn()));
      for (int side = 0; side < 2; side++) begin
        for (int n = 0; n < 4; n++) post_op(side, pair, WQE_OP_WRITE, rng.range(1, 1000));
        ring(side, pair);
      end
      wait_complete(name, 100000);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(0, hold) != 0, "the re-send's payload read was never held");
    endfunction
  endclass

  // QP X of A sends four Writes, which complete, and then goes through 16 Modifies into RST with
  // nothing queued, so its 4-bit send epoch comes round to the value of its last frames. X is
  // connected again with a send PSN 4,096 behind its old one and sends four more Writes. Every
  // step is legal, and the marks of "Rewinds and the send epoch" in the architecture let the
  // epoch come round, so the run must pass with no checker firing. +resets=N sets the number of
  // Modifies.
  class test_rsmall_epoch_wrap_idle extends rcz_tb_error_test;
    localparam int unsigned DrainEvery = 8;
    int unsigned resets = 16;

    function new();
      super.new("rsmall_epoch_wrap_idle");
    endfunction

    virtual task run();
      pair_t pair;
      bit [23:0] psn;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = 3'd1;
      bit [31:0] value;
      if ($value$plusargs("resets=%d", value)) resets = value;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 5, 5, pair);
      note_pair(pair);
      for (int n = 0; n < 4; n++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 1000));
      ring(0, pair);
      wait_complete({name, " first Writes"}, 50000);
      psn = env.model.qp(0, pair.qpn[0]).next_psn - 24'd4096;

      // X through its Modifies into RST with nothing queued
      for (int unsigned n = 0; n < resets; n++) begin
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
        if ((n + 1) % DrainEvery == 0) env.sw[0].drain_events();
      end
      env.sw[0].drain_events();
      env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
      tb_note($sformatf(
              "%s: %0d Modifies of A qpn %0d into RST done by cycle %0d",
              name,
              resets,
              pair.qpn[0],
              env.cycle()
              ));

      // Connected again with a send PSN 4,096 behind the old one, and new Writes
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attributes(code, psn),
                   attributes(code, random_psn()));
      tb_note($sformatf("%s: A qpn %0d connected again at PSN 0x%06x", name, pair.qpn[0], psn));
      for (int n = 0; n < 4; n++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 1000));
      ring(0, pair);
      wait_complete(name, 50000);
      expect_counter(0, CNT_TX_STALE_DROPS, 0, 0);
    endtask
  endclass

  // The host holds the fetch of A's WQE W on QP X for 40,000 cycles and returns SLVERR on it,
  // while X goes to ERR and through 256 Modifies into RST, none of which waits for the fetch, so
  // X's 8-bit generation ("Generations and stale events" in the architecture) comes round. The
  // fetch's record of the read error carries W's generation. X is connected again and its new
  // inline Write W2 at W's SQ index waits for its own fetch behind the held one. The error belongs
  // to the old QP ("Host errors" and "QP states" in the interface specification), so W2 must
  // complete with SUCCESS and X stay in RTS. +resets=N sets the number of Modifies into RST.
  class test_rsmall_fetch_error_generation extends rcz_tb_error_test;
    localparam int unsigned Hold = 40000;
    localparam int unsigned FireLimit = 5000;
    localparam int unsigned DrainEvery = 32;
    localparam int unsigned Margin = 3000;
    int unsigned resets = 256;
    int hold;
    int arm;

    function new();
      super.new("rsmall_fetch_error_generation");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      bit [2:0] code = 3'd3;
      bit [31:0] value;
      int unsigned first;
      int unsigned start;
      int unsigned held_at;
      qp_state_e state;
      if ($value$plusargs("resets=%d", value)) resets = value;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a = attributes(code, random_psn());
      attr_a.timeout = 5'd0;
      attr_b = attributes(code, random_psn());
      attr_b.timeout = 5'd0;
      setup_pair(attr_a, attr_b, 5, 5, pair);
      note_pair(pair);

      // W's fetch held, its data returned with SLVERR
      first = next_count(0, pair);
      hold  = env.mem_arm_read_hold(0, sq_slot(0, pair, first), 1, Hold);
      arm   = env.mem_arm_read_beats(0, sq_slot(0, pair, first), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      ring(0, pair);
      start = env.cycle();
      while (env.mem_read_hold_fired(
          0, hold
      ) == 0 && env.cycle() - start < FireLimit)
        env.wait_cycles(16);
      held_at = env.mem_read_hold_fired(0, hold);
      if (held_at == 0) begin
        tb_fail($sformatf("%s: test setup: W's fetch was never held", name));
        return;
      end
      tb_note($sformatf(
              "%s: W of A qpn %0d at SQ index %0d, its fetch held at cycle %0d for %0d cycles",
              name,
              pair.qpn[0],
              first,
              held_at,
              Hold
              ));

      // X into ERR, W flushes, then X through its Modifies into RST while the fetch is held
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_ERR, attr);
      wait_complete({name, " flush of W"}, 20000);
      for (int unsigned n = 0; n < resets; n++) begin
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
        if ((n + 1) % DrainEvery == 0) env.sw[0].drain_events();
      end
      env.sw[0].drain_events();
      tb_note($sformatf(
              "%s: %0d Modifies of A qpn %0d into RST done by cycle %0d",
              name,
              resets,
              pair.qpn[0],
              env.cycle()
              ));

      // Connected again, with new inline Writes up to W's SQ index
      env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
      attr_a = attributes(code, random_psn());
      attr_a.timeout = 5'd0;
      attr_b = attributes(code, random_psn());
      attr_b.timeout = 5'd0;
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attr_a, attr_b);
      for (int unsigned n = 0; n <= first; n++) post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      ring(0, pair);
      tb_note($sformatf(
              "%s: A qpn %0d connected again, W2 posted at SQ index %0d at cycle %0d",
              name,
              pair.qpn[0],
              first,
              env.cycle()
              ));
      if (env.cycle() + Margin > held_at + Hold) begin
        tb_fail($sformatf(
                "%s: test setup: W2 posted at cycle %0d, too close to the end of the hold at cycle %0d",
                name,
                env.cycle(),
                held_at + Hold
                ));
        return;
      end

      // The held fetch returns with its error, and W2 is fetched after it
      while (env.cycle() < held_at + Hold + Margin) env.wait_cycles(256);
      tb_check(env.mem_error_fired(0, arm), $sformatf(
               "%s: test setup: W's fetch error never fired", name));
      env.sw[0].query(pair.qpn[0], state);
      tb_note($sformatf(
              "%s: A qpn %0d is %s at cycle %0d", name, pair.qpn[0], state.name(), env.cycle()));
      tb_check(state == QPS_RTS, $sformatf(
               "%s: A qpn %0d is %s after %0d Modifies into RST and a fetch error of its first life, expected RTS",
               name,
               pair.qpn[0],
               state.name(),
               resets
               ));

      // More traffic both ways
      if (state == QPS_RTS) begin
        for (int n = 0; n < 4; n++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
        ring(0, pair);
        post_op(1, pair, WQE_OP_WRITE, rng.range(1, 3000));
        ring(1, pair);
      end
      wait_complete(name, 100000);
      check_state(0, pair.qpn[0], "X after the old fetch error");
      expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
      expect_counter(1, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(0, hold) != 0, "W's fetch was never held");
      tb_check(env.mem_error_fired(0, arm), "W's fetch error never fired");
    endfunction
  endclass

  // B's response data for A's 4 KiB Read on QP Y stops after 2 KiB, and the rest is held in the
  // host for 100,000 cycles and then returns SLVERR. B's mac_tx is held while the response frame
  // runs, and software moves B's QP Y into ERR, which waits for the frame. Once mac_tx is released
  // the frame aborts for the missing beat, and Y, stopped by the Modify, sends it no second time.
  // Y then goes through 256 Modifies into RST, none of which waits for the discarded rest, so its
  // 8-bit generation comes round to the one the held error carries. The error belongs to the old
  // QP ("Host errors" and "QP states" in the interface specification), so Y, connected again,
  // must stay in RTS and complete new traffic. +resets=N sets the number of Modifies into RST.
  class test_rsmall_response_error_generation extends rcz_tb_error_test;
    localparam int unsigned Hold = 100000;
    localparam int unsigned ArriveLimit = 5000;
    localparam int unsigned MacHold = 400;
    localparam int unsigned DrainEvery = 32;
    localparam int unsigned Margin = 3000;
    int unsigned resets = 256;
    int hold;
    int arm;

    function new();
      super.new("rsmall_response_error_generation");
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe wqe;
      longint unsigned remote_host;
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      bit [2:0] code = 3'd5;
      bit [31:0] value;
      frame_q_t frames;
      int unsigned start;
      int unsigned held_at;
      int unsigned aborted_at = 0;
      qp_state_e state;
      if ($value$plusargs("resets=%d", value)) resets = value;
      if (env.pmtu_max < 4096) begin
        tb_fail($sformatf("%s needs PMTU_MAX 4096", name));
        return;
      end
      host_errors_injected[1] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a = attributes(code, random_psn());
      attr_a.timeout = 5'd0;
      attr_b = attributes(code, random_psn());
      attr_b.timeout = 5'd0;
      setup_pair(attr_a, attr_b, 5, 5, pair);
      note_pair(pair);

      // B's data held after 2 KiB, with an error at byte 3072, and B's mac_tx held
      wqe = make_wqe(0, WQE_OP_READ, 4096);
      remote_host = env.sw[1].alloc_buffer(4096, 4096, 1'b1);
      wqe.remote_address = env.sw[1].remote_va(remote_host);
      hold = env.mem_arm_read_hold(1, remote_host + 2048, 1, Hold);
      arm = env.mem_arm_read_beats(1, remote_host + 3072, 1, AXI_RESP_SLVERR);
      env.tx_ready_gap(1, 1000);
      post(0, pair, wqe);
      ring(0, pair);
      start = env.cycle();
      while (env.mem_read_hold_fired(
          1, hold
      ) == 0 && env.cycle() - start < ArriveLimit)
        env.wait_cycles(16);
      held_at = env.mem_read_hold_fired(1, hold);
      if (held_at == 0) begin
        tb_fail($sformatf("%s: test setup: B's response data was never held", name));
        env.tx_ready_gap(1, 0);
        return;
      end

      // Y into ERR behind its running frame, and mac_tx released while the Modify waits
      fork
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_ERR, attr);
        begin
          env.wait_cycles(MacHold);
          env.tx_ready_gap(1, 0);
        end
      join
      frames = frames_to(1, 1'b1, pair.qpn[0]);
      foreach (frames[i])
        if (frames[i].user[0] && aborted_at == 0) aborted_at = frames[i].last_cycle;
      tb_note($sformatf(
              "%s: B's data held at cycle %0d for %0d cycles, response frame to A qpn %0d aborted at cycle %0d, Y in ERR at cycle %0d",
              name,
              held_at,
              Hold,
              pair.qpn[0],
              aborted_at,
              env.cycle()
              ));
      if (aborted_at == 0) begin
        tb_fail($sformatf("%s: test setup: the response frame was not aborted", name));
        return;
      end

      // A gives up the Read, and Y goes through its Modifies into RST
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_ERR, attr);
      wait_complete({name, " flush of the Read"}, 20000);
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
      for (int unsigned n = 0; n < resets; n++) begin
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
        if ((n + 1) % DrainEvery == 0) env.sw[1].drain_events();
      end
      env.sw[1].drain_events();
      tb_note($sformatf(
              "%s: %0d Modifies of B qpn %0d into RST done by cycle %0d",
              name,
              resets,
              pair.qpn[1],
              env.cycle()
              ));

      // Connected again before the held data returns
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attributes(code, random_psn()),
                   attributes(code, random_psn()));
      tb_note($sformatf("%s: connection up again at cycle %0d", name, env.cycle()));
      if (env.cycle() + Margin > held_at + Hold) begin
        tb_fail($sformatf(
                "%s: test setup: the hold ends at cycle %0d, before the QPs were up again",
                name,
                held_at + Hold
                ));
        return;
      end

      // The held data returns with its error
      while (env.cycle() < held_at + Hold + Margin) env.wait_cycles(256);
      tb_check(env.mem_error_fired(1, arm), $sformatf(
               "%s: test setup: the discarded data's error never fired", name));
      env.sw[1].query(pair.qpn[1], state);
      tb_note($sformatf(
              "%s: B qpn %0d is %s at cycle %0d", name, pair.qpn[1], state.name(), env.cycle()));
      tb_check(state == QPS_RTS, $sformatf(
               "%s: B qpn %0d is %s after %0d Modifies into RST and a read error of its first life, expected RTS",
               name,
               pair.qpn[1],
               state.name(),
               resets
               ));
      env.sw[1].drain_events();
      if (state != QPS_RTS) return;

      // New traffic on the QP
      for (int n = 0; n < 4; n++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
      post_op(0, pair, WQE_OP_READ, rng.range(1, 3000));
      ring(0, pair);
      post_op(1, pair, WQE_OP_WRITE, rng.range(1, 3000));
      ring(1, pair);
      wait_complete(name, 100000);
      expect_counter(1, CNT_HOST_RD_ERRS, 1, 1);
      expect_counter(0, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(1, hold) != 0, "B's response data read was never held");
      tb_check(env.mem_error_fired(1, arm), "the discarded response data error never fired");
    endfunction
  endclass

  // B's host holds the read of receive WQE R on QP Y for 40,000 cycles and returns SLVERR on it,
  // while Y goes to ERR and through 256 Modifies into RST, so that Y's 8-bit generation comes
  // round to the one the read carries. Y is connected again and posts a new receive WQE at R's
  // RQ index, whose read the host holds until after the first one has returned. The error
  // belongs to the old QP ("Host errors" and "QP states" in the interface specification), so Y
  // must stay in RTS, and a Send from A must then complete with SUCCESS on both sides and land in
  // the new receive buffer. +resets=N sets the number of Modifies into RST, and +error=0 returns
  // R's read without the error.
  class test_rsmall_recv_fetch_error_generation extends rcz_tb_error_test;
    localparam int unsigned Hold = 40000;
    localparam int unsigned FireLimit = 5000;
    localparam int unsigned DrainEvery = 32;
    localparam int unsigned Margin = 3000;
    int unsigned resets = 256;
    bit with_error = 1'b1;
    int hold;
    int hold_again;
    int arm;

    function new();
      super.new("rsmall_recv_fetch_error_generation");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      bit [2:0] code = 3'd3;
      bit [31:0] value;
      longint unsigned slot;
      int unsigned start;
      int unsigned held_at;
      int unsigned held_again_at;
      qp_state_e state;
      rcz_sw_qp entry;
      if ($value$plusargs("resets=%d", value)) resets = value;
      if ($value$plusargs("error=%d", value)) with_error = value != 0;
      host_errors_injected[1] = with_error;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a = attributes(code, random_psn());
      attr_a.timeout = 5'd0;
      attr_b = attributes(code, random_psn());
      attr_b.timeout = 5'd0;
      setup_pair(attr_a, attr_b, 5, 5, pair);
      note_pair(pair);

      // R's read held, its data returned with SLVERR, and the next read of its slot held longer
      entry = env.sw[1].qps[pair.qpn[1]];
      slot = entry.rq_base + longint'(RQ_WQE_BYTES) * longint'(entry.rq_written % entry.rq_entries());
      hold = env.mem_arm_read_hold(1, slot, 1, Hold);
      hold_again = env.mem_arm_read_hold(1, slot, 2, Hold);
      if (with_error) arm = env.mem_arm_read_beats(1, slot, RQ_WQE_BYTES, AXI_RESP_SLVERR);
      post_receives(1, pair, 1, 256);
      start = env.cycle();
      while (env.mem_read_hold_fired(
          1, hold
      ) == 0 && env.cycle() - start < FireLimit)
        env.wait_cycles(16);
      held_at = env.mem_read_hold_fired(1, hold);
      if (held_at == 0) begin
        tb_fail($sformatf("%s: test setup: R's read was never held", name));
        return;
      end
      tb_note($sformatf(
              "%s: R of B qpn %0d, its read held at cycle %0d for %0d cycles",
              name,
              pair.qpn[1],
              held_at,
              Hold
              ));

      // Y into ERR, R flushes, then Y through its Modifies into RST while the read is held
      env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_ERR, attr);
      wait_complete({name, " flush of R"}, 20000);
      for (int unsigned n = 0; n < resets; n++) begin
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
        if ((n + 1) % DrainEvery == 0) env.sw[1].drain_events();
      end
      env.sw[1].drain_events();
      tb_note($sformatf(
              "%s: %0d Modifies of B qpn %0d into RST done by cycle %0d",
              name,
              resets,
              pair.qpn[1],
              env.cycle()
              ));

      // Connected again, with a new receive WQE at R's index
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
      attr_a = attributes(code, random_psn());
      attr_a.timeout = 5'd0;
      attr_b = attributes(code, random_psn());
      attr_b.timeout = 5'd0;
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attr_a, attr_b);
      post_receives(1, pair, 1, 256);
      start = env.cycle();
      while (env.mem_read_hold_fired(
          1, hold_again
      ) == 0 && env.cycle() - start < FireLimit)
        env.wait_cycles(16);
      held_again_at = env.mem_read_hold_fired(1, hold_again);
      tb_note(
          $sformatf(
          "%s: connected again, the new receive WQE's read held at cycle %0d", name, held_again_at
          ));
      if (held_again_at == 0 || held_again_at + Margin > held_at + Hold) begin
        tb_fail($sformatf(
                "%s: test setup: the new receive WQE's read held at cycle %0d, the first hold ends at cycle %0d",
                name,
                held_again_at,
                held_at + Hold
                ));
        return;
      end

      // Both held reads return, the first with its error, and then A sends a Send
      while (env.cycle() < held_again_at + Hold + Margin) env.wait_cycles(256);
      if (with_error)
        tb_check(env.mem_error_fired(1, arm), $sformatf(
                 "%s: test setup: R's read error never fired", name));
      env.sw[1].query(pair.qpn[1], state);
      tb_note($sformatf(
              "%s: B qpn %0d is %s at cycle %0d", name, pair.qpn[1], state.name(), env.cycle()));
      tb_check(state == QPS_RTS, $sformatf(
               "%s: B qpn %0d is %s after %0d Modifies into RST and a read error of its first life, expected RTS",
               name,
               pair.qpn[1],
               state.name(),
               resets
               ));
      env.sw[1].drain_events();
      if (state == QPS_RTS) begin
        post_op(0, pair, WQE_OP_SEND, 64);
        ring(0, pair);
      end
      wait_complete(name, 100000);
      check_state(1, pair.qpn[1], "Y after the old read error");
      expect_counter(1, CNT_HOST_RD_ERRS, int'(with_error), int'(with_error));
      expect_counter(0, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(1, hold) != 0, "R's read was never held");
      tb_check(env.mem_read_hold_fired(1, hold_again) != 0,
               "the new receive WQE's read was never held");
      if (with_error) tb_check(env.mem_error_fired(1, arm), "R's read error never fired");
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
