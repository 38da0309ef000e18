// Tests of commands while a host channel or mac_tx is held

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_probe3_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  typedef enum int {
    HOLD_WRITE,
    HOLD_RESPONSE,
    HOLD_READ_ADDRESS,
    HOLD_READ_DATA,
    HOLD_MAC_TX
  } hold_channel_e;

  typedef enum int {
    RUN_NOP,
    RUN_QUERY,
    RUN_MODIFY
  } command_kind_e;

  // One channel of an engine is held for 24,000 cycles while Sends, Writes and Reads run both
  // ways on three busy connections with link faults (sequence NAKs, ACK timeouts), Sends draw RNR
  // NAKs from an empty receive queue, and three connections fail on a payload read error, a
  // payload write error and a bad rkey. The channel is AWREADY and WREADY, BVALID, ARREADY, RVALID
  // or mac_tx_tready. B's channel is held first, then A's, and for the read channels A's once
  // more while only A sends requests, so A serves no Read and takes no Send.
  //
  // During each hold, software on the held engine runs NOP, Query, and Modify into SQD and back
  // to RTS on busy and idle QPs, again and again. "Modify" in the interface specification says
  // that every command but a Modify into ERR or RST completes without waiting for traffic, which
  // gives no figure, so each must be done within 5,000 cycles of its first register write.
  // "Command engine" in the architecture runs one command at a time, alternates commands with
  // pending QPs, and has every owner take a broadcast at once, so such a command waits at most
  // for one error job and its own broadcast, a few hundred cycles with the register port.
  //
  // The hold then ends with an idle QP and a busy QP each moved into ERR and then RST. These
  // Modifies may wait for the receive drain, the write fence and the frames of the builder and
  // the read-response engine ("Command engine"), and each of those can depend on the held channel
  // while the engine serves requests, so each must be done within 30,000 cycles after the hold
  // ends, which covers the drain of a full receive buffer, 32 queued writes and 127 response
  // frames many times over. While A serves no request, none of the four waits depends on a host
  // read: the drain then waits for ACKs and Read responses, which the tracker takes and whose
  // payload goes to the free write channel, the builder's started frames leave or are cut, and
  // the read-response engine has no frame. In that phase the four Modifies must each be done
  // within 5,000 cycles while ARREADY or RVALID is held.
  //
  // Once the holds end, the reference model checks every CQE, every byte of host memory and
  // every frame, and the connections are reset, connected again and run new traffic.
  class test_cmdhold extends rcz_tb_error_test;
    localparam int unsigned CommandLimit = 5000;
    localparam int unsigned ReleaseLimit = 30000;
    localparam int unsigned HoldCycles = 24000;
    localparam int unsigned HoldDelay = 1500;
    localparam int unsigned ScriptMargin = 7000;
    localparam int unsigned HangLimit = 400000;
    localparam int unsigned CompleteLimit = 1500000;
    localparam int BusyPairs = 3;
    localparam int unsigned ReadyGap = 50;
    localparam int unsigned OpsPerSide = 12;

    hold_channel_e channel;
    pair_t busy[BusyPairs];
    pair_t idle;
    int hold_side;
    bit holding;
    int unsigned hold_start;
    int unsigned hold_end;
    int unsigned released_at;
    string phase_name;
    int arms[2][$];
    int unsigned free_commands;
    int unsigned free_slowest;
    int unsigned waiting_commands;

    function new(string test_name, hold_channel_e held_channel);
      super.new(test_name);
      channel = held_channel;
    endfunction

    function string channel_text();
      case (channel)
        HOLD_WRITE: return "AWREADY and WREADY";
        HOLD_RESPONSE: return "BVALID";
        HOLD_READ_ADDRESS: return "ARREADY";
        HOLD_READ_DATA: return "RVALID";
        default: return "mac_tx_tready";
      endcase
    endfunction

    function string side_name(int side);
      return side == 0 ? "A" : "B";
    endfunction

    function qp_attr_t busy_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd3;
      return attr;
    endfunction

    // Hold

    function void set_hold(int side, bit enable);
      case (channel)
        HOLD_WRITE: env.mem_write_gap(side, enable ? 1000 : ReadyGap);
        HOLD_RESPONSE: env.mem_b_hold(side, enable);
        HOLD_READ_ADDRESS: env.mem_ar_hold(side, enable);
        HOLD_READ_DATA: env.mem_read_rate(side, enable ? 0 : 1000);
        default: env.tx_ready_gap(side, enable ? 1000 : 0);
      endcase
    endfunction

    // What the hold kept waiting: stall cycles, or reads and write responses owed at its end
    function int unsigned hold_backlog(int side);
      case (channel)
        HOLD_WRITE: return env.port_waits(side, WAIT_AW) + env.port_waits(side, WAIT_W);
        HOLD_RESPONSE: return env.port_waits(side, WAIT_B);
        HOLD_READ_ADDRESS: return env.port_waits(side, WAIT_AR);
        HOLD_READ_DATA: return env.port_waits(side, WAIT_R);
        default: return env.port_waits(side, WAIT_TX);
      endcase
    endfunction

    task run_hold(int side);
      int unsigned start_backlog = hold_backlog(side);
      int unsigned backlog;
      bit counts_stalls = channel inside {HOLD_WRITE, HOLD_READ_ADDRESS, HOLD_MAC_TX};
      hold_side = side;
      hold_start = env.cycle();
      hold_end = hold_start + HoldCycles;
      released_at = 0;
      holding = 1'b1;
      set_hold(side, 1'b1);
      tb_note($sformatf(
              "%s: %s: %s of %s held from cycle %0d to %0d",
              name,
              phase_name,
              channel_text(),
              side_name(side),
              hold_start,
              hold_end
              ));
      env.wait_cycles(HoldCycles);
      backlog = counts_stalls ? hold_backlog(side) - start_backlog : hold_backlog(side);
      set_hold(side, 1'b0);
      holding = 1'b0;
      released_at = env.cycle();
      tb_note($sformatf(
              "%s: %s: released at cycle %0d, %0d %s",
              name,
              phase_name,
              released_at,
              backlog,
              counts_stalls ? "stall cycles in the hold" : "transfers owed at the release"
              ));
      tb_check(backlog > 0, $sformatf(
               "%s: %s: test setup: the hold of %s on %s kept nothing waiting",
               name,
               phase_name,
               channel_text(),
               side_name(side)
               ));
    endtask

    // Commands

    // Run one command and time it from its first register write until DONE is read
    task timed(int side, command_kind_e kind, int qpn, bit [12:0] mask, qp_state_e target,
               qp_attr_t attr, output cmd_status_e status, output qp_state_e state,
               output int unsigned took);
      bit finished = 1'b0;
      int unsigned start = env.cycle();
      cmd_status_e result = CMD_OK;
      qp_state_e found = QPS_RST;
      fork
        begin
          case (kind)
            RUN_NOP: env.sw[side].command(CMD_NOP, result);
            RUN_QUERY: env.sw[side].query(qpn, found);
            default: env.sw[side].modify(qpn, mask, target, attr, result);
          endcase
          finished = 1'b1;
        end
      join_none
      while (!finished && env.cycle() - start < HangLimit) env.wait_cycles(2);
      took = env.cycle() - start;
      status = result;
      state = found;
      if (!finished)
        tb_fail($sformatf(
                "%s: %s: a command on %s qpn %0d never completed within %0d cycles",
                name,
                phase_name,
                side_name(side),
                qpn,
                HangLimit
                ));
    endtask

    function string hold_state(int unsigned start, int unsigned took);
      if (hold_start == 0 || start + took < hold_start) return "before the hold";
      if (released_at == 0 || start + took <= released_at)
        return $sformatf("with %s of %s held", channel_text(), side_name(hold_side));
      if (start < released_at)
        return $sformatf("%0d cycles after %s of %s was released",
                         start + took - released_at, channel_text(), side_name(hold_side));
      return "after the hold";
    endfunction

    // A command that must not wait for traffic
    task free_command(int side, command_kind_e kind, int qpn, bit [12:0] mask, qp_state_e target,
                      string what, output cmd_status_e status, output qp_state_e state);
      qp_attr_t attr = default_attributes();
      int unsigned start = env.cycle();
      int unsigned took;
      bit during = holding;
      attr.min_rnr_timer = 5'(rng.range(1, 4));
      timed(side, kind, qpn, mask, target, attr, status, state, took);
      free_commands++;
      if (took > free_slowest) free_slowest = took;
      if (took > CommandLimit)
        tb_fail($sformatf(
                "%s: %s: %s on %s qpn %0d started at cycle %0d %s took %0d cycles and ended %s, expected at most %0d, since only a Modify into ERR or RST may wait for traffic",
                name,
                phase_name,
                what,
                side_name(side),
                qpn,
                start,
                during ? $sformatf("with %s held", channel_text()) : "without a hold",
                took,
                hold_state(start, took),
                CommandLimit
                ));
    endtask

    // A Modify into ERR or RST, bounded during the hold or after its release
    task waiting_modify(int side, int qpn, qp_state_e target, string what, bit bounded);
      qp_attr_t attr = default_attributes();
      cmd_status_e status;
      qp_state_e state;
      int unsigned start = env.cycle();
      int unsigned took;
      int unsigned late;
      bit during = holding;
      timed(side, RUN_MODIFY, qpn, MASK_STATE, target, attr, status, state, took);
      waiting_commands++;
      tb_check(status == CMD_OK, $sformatf(
               "%s: %s: %s on %s qpn %0d returned %s", name, phase_name, what, side_name(side), qpn,
               status.name()));
      tb_note($sformatf(
              "%s: %s: %s on %s qpn %0d started at cycle %0d %s, done in %0d cycles %s",
              name,
              phase_name,
              what,
              side_name(side),
              qpn,
              start,
              during ? "in the hold" : "after the hold",
              took,
              hold_state(start, took)
              ));
      if (bounded) begin
        if (took > CommandLimit)
          tb_fail($sformatf(
                  "%s: %s: %s on %s qpn %0d started at cycle %0d with %s held and no request served by %s took %0d cycles and ended %s, expected at most %0d, since none of its waits needs a host read",
                  name,
                  phase_name,
                  what,
                  side_name(side),
                  qpn,
                  start,
                  channel_text(),
                  side_name(side),
                  took,
                  hold_state(start, took),
                  CommandLimit
                  ));
        return;
      end
      if (released_at == 0 || start + took <= released_at) return;
      late = start + took - (start > released_at ? start : released_at);
      if (late > ReleaseLimit)
        tb_fail($sformatf(
                "%s: %s: %s on %s qpn %0d started at cycle %0d was done %0d cycles after the hold of %s ended, expected at most %0d",
                name,
                phase_name,
                what,
                side_name(side),
                qpn,
                start,
                late,
                channel_text(),
                ReleaseLimit
                ));
    endtask

    // A Query whose state must be the model's
    task checked_query(int side, int qpn, string what);
      cmd_status_e status;
      qp_state_e state;
      rcz_ref_qp entry = env.model.qp(side, qpn);
      free_command(side, RUN_QUERY, qpn, '0, QPS_RST, what, status, state);
      if (entry != null)
        tb_check(state == entry.state, $sformatf(
                 "%s: %s: %s found %s qpn %0d in %s, the model has %s",
                 name,
                 phase_name,
                 what,
                 side_name(side),
                 qpn,
                 state.name(),
                 entry.state.name()
                 ));
    endtask

    // Into SQD, a Query, then back to RTS; a QP that an error took to ERR is left alone
    task sqd_round(int side, int qpn, string label, bit with_attribute);
      cmd_status_e status;
      qp_state_e state;
      rcz_ref_qp entry = env.model.qp(side, qpn);
      if (entry == null || entry.state != QPS_RTS) return;
      env.model.allow_event(side, EV_SQ_DRAINED, qpn);
      free_command(side, RUN_MODIFY, qpn, MASK_STATE, QPS_SQD, {"Modify of the ", label,
                   " QP into SQD"}, status, state);
      if (status != CMD_OK) begin
        tb_check(env.model.qp(side, qpn).state == QPS_ERR, $sformatf(
                 "%s: %s: Modify of %s qpn %0d into SQD returned %s",
                 name,
                 phase_name,
                 side_name(side),
                 qpn,
                 status.name()
                 ));
        return;
      end
      checked_query(side, qpn, {"Query of the ", label, " QP in SQD"});

      // SQD to SQD with an attribute answers BUSY until the drain
      if (with_attribute) begin
        free_command(side, RUN_MODIFY, qpn, MASK_MIN_RNR_TIMER, QPS_SQD, {"Modify of the ", label,
                     " QP from SQD to SQD"}, status, state);
        tb_check(status inside {CMD_OK, CMD_BUSY}, $sformatf(
                 "%s: %s: SQD to SQD of %s qpn %0d returned %s",
                 name,
                 phase_name,
                 side_name(side),
                 qpn,
                 status.name()
                 ));
      end
      free_command(side, RUN_MODIFY, qpn, MASK_STATE | MASK_MIN_RNR_TIMER, QPS_RTS, {
                   "Modify of the ", label, " QP back to RTS"}, status, state);
      tb_check(status == CMD_OK || env.model.qp(side, qpn).state == QPS_ERR, $sformatf(
               "%s: %s: Modify of %s qpn %0d from SQD to RTS returned %s",
               name,
               phase_name,
               side_name(side),
               qpn,
               status.name()
               ));
    endtask

    // Commands on the held engine until the hold nears its end, then the waiting Modifies
    task script(int side, pair_t victim, pair_t spare, bit bounded);
      cmd_status_e status;
      qp_state_e state;
      int round = 0;
      pair_t target;
      while (env.cycle() + ScriptMargin < hold_end) begin
        target = busy[round%BusyPairs];
        free_command(side, RUN_NOP, 0, '0, QPS_RST, "NOP", status, state);
        free_command(side, RUN_QUERY, target.qpn[side], '0, QPS_RST, "Query of a busy QP", status,
                     state);
        sqd_round(side, target.qpn[side], "busy", 1'b0);
        checked_query(side, idle.qpn[side], "Query of the idle QP");
        sqd_round(side, idle.qpn[side], "idle", 1'b1);
        free_command(side, RUN_MODIFY, idle.qpn[side], MASK_ACCESS | MASK_MIN_RNR_TIMER, QPS_RTS,
                     "Modify of the idle QP from RTS to RTS", status, state);
        tb_check(status == CMD_OK, $sformatf(
                 "%s: %s: RTS to RTS of the idle QP returned %s", name, phase_name, status.name()));
        round++;
        env.wait_cycles(rng.range(50, 500));
      end
      tb_note($sformatf(
              "%s: %s: %0d rounds of commands on %s by cycle %0d, slowest %0d cycles",
              name,
              phase_name,
              round,
              side_name(side),
              env.cycle(),
              free_slowest
              ));
      tb_check(round > 0, $sformatf("%s: %s: test setup: no round of commands", name, phase_name));

      // Idle, then busy, into ERR and RST
      waiting_modify(side, spare.qpn[side], QPS_ERR, "Modify of an idle QP into ERR", bounded);
      waiting_modify(side, spare.qpn[side], QPS_RST, "Modify of an idle QP from ERR into RST",
                     bounded);
      waiting_modify(side, victim.qpn[side], QPS_ERR, "Modify of a busy QP into ERR", bounded);
      waiting_modify(side, victim.qpn[side], QPS_RST, "Modify of a busy QP from ERR into RST",
                     bounded);
    endtask

    // Traffic

    // Sends, Writes and Reads both ways, or from one side only
    task busy_traffic(pair_t pair, int only_side);
      for (int side = 0; side < 2; side++)
      if (only_side < 0 || only_side == side)
        random_ops(side, pair, int'(OpsPerSide), 3 * pair.pmtu);
    endtask

    // Sends from A to an empty receive queue of B
    task rnr_traffic(pair_t pair, output int unsigned sends);
      sends = rng.range(2, 4);
      post_op(0, pair, WQE_OP_SEND, rng.range(1, 64), 1'b1);
      for (int unsigned i = 1; i < sends; i++)
        post_op(0, pair, WQE_OP_SEND, rng.range(1, 2 * int'(pair.pmtu)));
      ring(0, pair);
    endtask

    // A's Write whose payload read fails in its second packet, with work before and after it
    task read_fault_traffic(pair_t pair);
      rcz_sw_wqe wqe;
      int unsigned victim;
      longint unsigned offset;
      for (int i = rng.range(0, 2); i > 0; i--)
        post_op(0, pair, WQE_OP_WRITE, rng.range(1, 2 * int'(pair.pmtu)));
      victim = next_count(0, pair);
      wqe = make_wqe(0, rng.permille(500) ? WQE_OP_WRITE : WQE_OP_SEND, 2 * pair.pmtu);
      if (wqe.opcode == WQE_OP_SEND) post_receives(1, pair, 2, 2 * pair.pmtu);
      offset = longint'(pair.pmtu) + 64 * longint'(rng.below(pair.pmtu / 64));
      arms[0].push_back(env.mem_arm_read_beats(0, wqe.local_address + offset, 1, random_resp()));
      post(0, pair, wqe);
      post_op(0, pair, WQE_OP_WRITE, rng.range(1, 512));
      ring(0, pair);
      predict(0, pair, victim, WC_HOST_ERR);
      tb_note($sformatf(
              "%s: %s: A qpn %0d WQE %0d fails its payload read at byte %0d",
              name,
              phase_name,
              pair.qpn[0],
              victim,
              offset
              ));
    endtask

    // A's Write whose payload write at B fails, so A's later requests go unanswered
    task write_fault_traffic(pair_t pair);
      rcz_sw_wqe wqe;
      longint unsigned host;
      for (int i = rng.range(0, 2); i > 0; i--)
        post_op(0, pair, WQE_OP_WRITE, rng.range(1, 2 * int'(pair.pmtu)));
      wqe = make_wqe(0, WQE_OP_WRITE, rng.range(200, 2 * int'(pair.pmtu)));
      host = env.model.engines[1].mrs[BUFFER_MR_INDEX].host +
          (wqe.remote_address - env.model.engines[1].mrs[BUFFER_MR_INDEX].va);
      arms[1].push_back(env.mem_arm_error(1, 1'b1, host, wqe.length, random_resp()));
      post(0, pair, wqe);
      post_op(0, pair, WQE_OP_WRITE, rng.range(1, 512));
      ring(0, pair);
      env.model.engines[1].mark_unknown(host, longint'(wqe.length));
      env.model.qp_error(1, pair.qpn[1], EV_QP_FATAL);
      env.model.allow_error(0, pair.qpn[0], WC_RETRY_EXC_ERR);
      tb_note($sformatf(
              "%s: %s: B's payload write for A qpn %0d fails", name, phase_name, pair.qpn[0]));
    endtask

    // A's Write with a bad rkey, then one more WQE
    task access_fault_traffic(pair_t pair);
      rcz_sw_wqe wqe = make_wqe(0, WQE_OP_WRITE, rng.range(1, 2 * int'(pair.pmtu)));
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(0, pair, wqe);
      post_op(0, pair, WQE_OP_READ, rng.range(1, 512));
      ring(0, pair);

      // The link can lose B's one error NAK, and B in ERR drops A's re-sent request, so A may
      // run out of retries instead
      env.model.allow_error(0, pair.qpn[0], WC_RETRY_EXC_ERR);
      env.model.allow_event(1, EV_QP_ACCESS_ERR, pair.qpn[1]);
    endtask

    // One hold with its traffic, commands and recovery
    task phase(int side, bit requester_only);
      pair_t victim;
      pair_t spare;
      pair_t rnr;
      pair_t read_fault;
      pair_t write_fault;
      pair_t access_fault;
      bit [2:0] code = random_pmtu();
      qp_attr_t attr_a;
      int unsigned sends;
      phase_name = $sformatf("%s hold%s", side_name(side), requester_only ? ", A requester only" :
                             "");

      // This phase's own connections
      setup_pair(busy_attributes(code), busy_attributes(code), 6, 6, victim);
      setup_pair(busy_attributes(code), busy_attributes(code), 6, 6, spare);
      setup_pair(busy_attributes(code), busy_attributes(code), 6, 6, rnr);
      setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 6, 6, read_fault);
      attr_a = retry_attributes(code, 1, 7);
      setup_pair(attr_a, attributes(code, random_psn()), 6, 6, write_fault);
      setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 6, 6,
                 access_fault);
      tb_note($sformatf(
              "%s: %s: victim A %0d B %0d, idle A %0d B %0d, RNR A %0d B %0d, PMTU %0d",
              name,
              phase_name,
              victim.qpn[0],
              victim.qpn[1],
              spare.qpn[0],
              spare.qpn[1],
              rnr.qpn[0],
              rnr.qpn[1],
              victim.pmtu
              ));

      // Work of every kind, then the hold once it is in flight
      foreach (busy[i]) busy_traffic(busy[i], requester_only ? 0 : -1);
      busy_traffic(victim, requester_only ? 0 : -1);
      rnr_traffic(rnr, sends);
      read_fault_traffic(read_fault);
      if (!requester_only) write_fault_traffic(write_fault);
      access_fault_traffic(access_fault);
      env.wait_cycles(HoldDelay);
      fork
        run_hold(side);
      join_none
      env.wait_cycles(2);
      script(side, victim, spare, requester_only);
      while (holding) env.wait_cycles(64);

      // Receives for the RNR Sends, and the peers of the reset QPs
      post_receives(1, rnr, int'(sends), 2 * rnr.pmtu);
      env.sw[1-side].modify_ok(victim.qpn[1-side], MASK_STATE, QPS_ERR, default_attributes());
      env.sw[1-side].modify_ok(victim.qpn[1-side], MASK_STATE, QPS_RST, default_attributes());
      env.sw[1-side].modify_ok(spare.qpn[1-side], MASK_STATE, QPS_RST, default_attributes());
      wait_complete($sformatf("%s: %s", name, phase_name), CompleteLimit);

      // The reset QPs connect again and carry traffic
      connect_pair(env.sw[0], env.sw[1], victim.qpn[0], victim.qpn[1], busy_attributes(code),
                   busy_attributes(code));
      connect_pair(env.sw[0], env.sw[1], spare.qpn[0], spare.qpn[1], busy_attributes(code),
                   busy_attributes(code));
      random_ops(0, victim, 6, 2 * victim.pmtu);
      random_ops(1, victim, 6, 2 * victim.pmtu);
      random_ops(0, spare, 4, 2 * spare.pmtu);
      wait_complete($sformatf("%s: %s, after the resets", name, phase_name), CompleteLimit);
      env.sw[0].drain_events();
      env.sw[1].drain_events();
      for (int i = 0; i < BusyPairs; i++) begin
        check_state(0, busy[i].qpn[0], phase_name);
        check_state(1, busy[i].qpn[1], phase_name);
      end
      check_state(side, idle.qpn[side], phase_name);
    endtask

    virtual task run();
      pair_t pair;
      bit [2:0] code;
      host_errors_injected[0] = 1'b1;
      host_errors_injected[1] = 1'b1;
      for (int side = 0; side < 2; side++) begin
        env.mem_random(side, ReadyGap, ReadyGap, 5, 150);
        env.link_faults(side, 10, 10, 20, 10);
      end
      for (int i = 0; i < BusyPairs; i++) begin
        code = random_pmtu();
        setup_pair(busy_attributes(code), busy_attributes(code), 6, 6, busy[i]);
        note_pair(busy[i]);
      end
      code = random_pmtu();
      setup_pair(busy_attributes(code), busy_attributes(code), 6, 6, idle);
      note_pair(idle);

      phase(1, 1'b0);
      phase(0, 1'b0);
      if (channel inside {HOLD_READ_ADDRESS, HOLD_READ_DATA}) phase(0, 1'b1);
      for (int side = 0; side < 2; side++) env.link_faults(side, 0, 0, 0, 0);
      tb_note($sformatf(
              "%s: %0d commands that must not wait, slowest %0d cycles (limit %0d), %0d Modifies into ERR or RST",
              name,
              free_commands,
              free_slowest,
              CommandLimit,
              waiting_commands
              ));
    endtask

    virtual function void check_final();
      super.check_final();
      for (int side = 0; side < 2; side++)
      foreach (arms[side][i])
      tb_check(env.mem_error_fired(side, arms[side][i]), $sformatf(
               "%s: host error %0d of %s never fired", name, i, side_name(side)));
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
