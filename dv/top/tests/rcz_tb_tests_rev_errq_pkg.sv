// Tests of the pending error table review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_errq_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // B's mac_tx_tready is held low under a Write frame of QP P, and a Write with a bad rkey from
  // A moves B's QP E to ERR. "Modify" in the interface specification lets only a Modify into ERR
  // or RST wait for frames on mac_tx, so a NOP on B must complete while the hold lasts, as it
  // and a Query of P do before E's error.
  class test_errq_command_tx_hold extends rcz_tb_error_test;
    localparam int unsigned CommandLimit = 5000;
    localparam int unsigned StartWait = 2000;
    localparam int unsigned ErrorLimit = 3000;
    bit released;
    int unsigned took[string];

    function new(string test_name = "errq_command_tx_hold");
      super.new(test_name);
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    // One command on B, failed if it is not done within CommandLimit cycles
    task bounded_command(string what, bit nop, int qpn);
      bit finished = 1'b0;
      int unsigned start = env.cycle();
      qp_state_e state;
      cmd_status_e status;
      fork
        begin
          if (nop) env.sw[1].command(CMD_NOP, status);
          else env.sw[1].query(qpn, state);
          finished = 1'b1;
        end
      join_none
      while (!finished && env.cycle() - start < CommandLimit) env.wait_cycles(2);
      took[what] = env.cycle() - start;
      if (finished) begin
        tb_note($sformatf(
                "%s: %s on B done in %0d cycles, mac_tx %s",
                name,
                what,
                took[what],
                released ? "released" : "held"
                ));
        return;
      end
      tb_fail($sformatf(
              "%s: %s on B not done %0d cycles after CMD_CTRL while mac_tx is held, expected it not to wait for traffic",
              name,
              what,
              CommandLimit
              ));
      env.tx_ready_gap(1, 0);
      released = 1'b1;
      while (!finished && env.cycle() - start < 100000) env.wait_cycles(16);
      tb_note($sformatf(
              "%s: %s on B done %0d cycles after CMD_CTRL, %0d after mac_tx was released",
              name,
              what,
              env.cycle() - start,
              env.cycle() - start - CommandLimit
              ));
    endtask

    virtual task run();
      pair_t sender;
      pair_t victim;
      rcz_sw_wqe wqe;
      frame_q_t arrived;
      int unsigned start;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, sender);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, victim);
      note_pair(sender);
      note_pair(victim);

      // B starts a Write frame of P into a held mac_tx
      env.tx_ready_gap(1, 1000);
      post_op(1, sender, WQE_OP_WRITE, 4 * sender.pmtu);
      ring(1, sender);
      env.wait_cycles(StartWait);
      tb_note($sformatf(
              "%s: mac_tx of B held since before the doorbell of B qpn %0d, %0d frames sent by B",
              name,
              sender.qpn[1],
              env.tx_frames(1)
              ));

      // Commands before any error
      bounded_command("NOP before the error", 1'b1, 0);
      bounded_command("Query of P before the error", 1'b0, sender.qpn[1]);

      // A's Write with a bad rkey reaches B's QP E
      wqe = make_wqe(0, WQE_OP_WRITE, 256);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(0, victim, wqe);
      ring(0, victim);
      tb_check(model_wqe(0, victim, 0).predicted_status == WC_REM_ACCESS_ERR, $sformatf(
               "%s: test setup: the model predicts %s for the bad rkey Write",
               name,
               status_name(
                   model_wqe(0, victim, 0).predicted_status
               )
               ));
      start = env.cycle();
      do begin
        env.wait_cycles(16);
        arrived = frames_to(1, 1'b0, victim.qpn[1]);
      end while (arrived.size() == 0 && env.cycle() - start < ErrorLimit);
      if (arrived.size() == 0) begin
        tb_fail($sformatf("%s: test setup: the bad Write never reached B", name));
        env.tx_ready_gap(1, 0);
        return;
      end
      env.wait_cycles(200);
      tb_note($sformatf(
              "%s: bad rkey Write reached B qpn %0d at cycle %0d",
              name,
              victim.qpn[1],
              arrived[0].last_cycle
              ));

      // The same command while E's change into ERR is under way
      bounded_command("NOP after the error", 1'b1, 0);
      if (!released) env.tx_ready_gap(1, 0);
      wait_complete(name, 100000);
      check_state(1, victim.qpn[1], "bad rkey responder");
      check_state(0, victim.qpn[0], "bad rkey requester");
      check_state(1, sender.qpn[1], "held sender");
    endtask
  endclass

  // B's mac_tx_tready is held low under a Write frame of QP P, and software moves P into ERR,
  // so the Modify waits for the frame. A Write with a bad rkey from A then finds a responder
  // error on B's QP E. "Modify" in the interface specification says that while a Modify waits
  // the engine still moves other QPs to ERR and raises their events, so E's QP_ACCESS_ERR must
  // enter the event FIFO while the hold lasts.
  class test_errq_modify_tx_hold extends test_errq_command_tx_hold;
    localparam int unsigned EventLimit = 5000;
    bit modified;
    int modify_qpn;

    function new();
      super.new("errq_modify_tx_hold");
    endfunction

    // Poll CMD_STATUS of P's Modify and read B's events in one process, since two polling
    // processes would starve each other on the register port
    task poll(int unsigned limit, int qpn, output int unsigned seen);
      bit [31:0] value;
      int unsigned start = env.cycle();
      seen = 0;
      while (seen == 0 && env.cycle() - start < limit) begin
        if (!modified) begin
          env.sw[1].read(REG_CMD_STATUS, value);
          if (value[CMD_STATUS_DONE]) finish_modify(value);
        end
        env.sw[1].read(REG_EVENT, value);
        if (value[31]) begin
          env.model.observe_event(1, event_e'(value[19:16]), int'(value[11:0]));
          if (event_e'(value[19:16]) == EV_QP_ACCESS_ERR && int'(value[11:0]) == qpn)
            seen = env.cycle();
        end else env.wait_cycles(16);
      end
    endtask

    // The model learns the change once DONE is read, as the register driver's Modify does
    task finish_modify(bit [31:0] value);
      modified = 1'b1;
      tb_check(cmd_status_e'(value[3:0]) == CMD_OK, $sformatf(
               "%s: Modify of P into ERR returned %s", name, cmd_status_e'(value[3:0])));
      env.model.qp_state(1, modify_qpn, QPS_ERR, env.cycle());
      env.sw[1].qps[modify_qpn].state = QPS_ERR;
      tb_note($sformatf("%s: Modify of P into ERR done at cycle %0d", name, env.cycle()));
    endtask

    virtual task run();
      pair_t sender;
      pair_t victim;
      rcz_sw_wqe wqe;
      frame_q_t arrived;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      bit [31:0] value;
      int unsigned start;
      int unsigned seen;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, sender);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, victim);
      note_pair(sender);
      note_pair(victim);

      // B starts a Write frame of P into a held mac_tx, and P goes to ERR behind it
      env.tx_ready_gap(1, 1000);
      post_op(1, sender, WQE_OP_WRITE, 4 * sender.pmtu);
      ring(1, sender);
      env.wait_cycles(StartWait);
      modify_qpn = sender.qpn[1];
      env.sw[1].write_cached(REG_CMD_QPN, 32'(sender.qpn[1]));
      env.sw[1].write_cached(REG_CMD_MASK, {19'd0, MASK_STATE});
      env.sw[1].write_cached(REG_CMD_STATE, {29'd0, QPS_ERR});
      env.model.allow_flush(1, sender.qpn[1]);
      env.sw[1].write(REG_CMD_CTRL, {28'd0, CMD_MODIFY});
      env.wait_cycles(500);
      env.sw[1].read(REG_CMD_STATUS, value);
      if (value[CMD_STATUS_DONE]) finish_modify(value);
      tb_check(!modified, $sformatf(
               "%s: test setup: the Modify of P into ERR did not wait for its frame", name));

      // A's Write with a bad rkey reaches B's QP E
      wqe = make_wqe(0, WQE_OP_WRITE, 256);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(0, victim, wqe);
      ring(0, victim);
      start = env.cycle();
      do begin
        env.wait_cycles(16);
        arrived = frames_to(1, 1'b0, victim.qpn[1]);
      end while (arrived.size() == 0 && env.cycle() - start < ErrorLimit);
      if (arrived.size() == 0) begin
        tb_fail($sformatf("%s: test setup: the bad Write never reached B", name));
        env.tx_ready_gap(1, 0);
        return;
      end
      tb_note($sformatf(
              "%s: bad rkey Write reached B qpn %0d at cycle %0d, the Modify of P %s",
              name,
              victim.qpn[1],
              arrived[0].last_cycle,
              modified ? "done" : "waits"
              ));

      // E's event while the Modify waits
      poll(EventLimit, victim.qpn[1], seen);
      if (seen != 0)
        tb_note($sformatf(
                "%s: QP_ACCESS_ERR of E read %0d cycles after the Write arrived, Modify of P %s",
                name,
                seen - arrived[0].last_cycle,
                modified ? "done" : "waiting"
                ));
      tb_check(seen != 0, $sformatf(
               "%s: no QP_ACCESS_ERR of B qpn %0d within %0d cycles while the Modify of P waits for mac_tx",
               name,
               victim.qpn[1],
               EventLimit
               ));
      tb_check(!modified, $sformatf("%s: test setup: the Modify of P ended during the hold", name));

      // Released, the Modify and the event follow
      env.tx_ready_gap(1, 0);
      tb_note($sformatf("%s: mac_tx released at cycle %0d", name, env.cycle()));
      if (seen == 0) begin
        poll(20000, victim.qpn[1], seen);
        tb_note($sformatf(
                "%s: QP_ACCESS_ERR of E read at cycle %0d, after the release", name, seen));
      end
      start = env.cycle();
      while (!modified && env.cycle() - start < 20000) begin
        env.sw[1].read(REG_CMD_STATUS, value);
        if (value[CMD_STATUS_DONE]) finish_modify(value);
        else env.wait_cycles(16);
      end
      tb_check(modified, $sformatf("%s: the Modify of P never completed", name));
      wait_complete(name, 100000);
      check_state(1, victim.qpn[1], "bad rkey responder");
      check_state(1, sender.qpn[1], "modified sender");
    endtask
  endclass

  // B's QP X is in SQD with one Write in flight, and B's command engine is held in the change
  // of QP Y into ERR behind a frame on a held mac_tx. X's late ACK then drains its SQ and a
  // Write with a bad rkey from A finds a responder error on X, so X's drained report and then
  // its error wait in the pending table. A Query of X written meanwhile starts once mac_tx is
  // released. "Command engine" in the architecture applies every event in the table before a
  // command that names the QP, so the Query must find X in ERR.
  class test_errq_drained_error_query extends test_errq_command_tx_hold;
    localparam int unsigned ArriveLimit = 3000;
    int ack_hold;

    function new();
      super.new("errq_drained_error_query");
    endfunction

    // Wait until B has received a request frame for one of its QPs after a cycle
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
      else env.wait_cycles(200);
    endtask

    function rcz_sw_wqe bad_write();
      rcz_sw_wqe wqe = make_wqe(0, WQE_OP_WRITE, 256);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      return wqe;
    endfunction

    virtual task run();
      pair_t sender;
      pair_t blocker;
      pair_t drained;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = pmtu_code(env.pmtu_max);
      bit ok;
      bit finished = 1'b0;
      int unsigned since;
      int unsigned start;
      qp_state_e state;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, sender);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, blocker);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, drained);
      note_pair(sender);
      note_pair(blocker);
      note_pair(drained);

      // X sends one Write whose ACK the link holds, and goes to SQD
      ack_hold = env.link_hold_rule(0, OPC_ACKNOWLEDGE, drained.qpn[1], -1, 1, -1);
      since = env.cycle();
      post_op(1, drained, WQE_OP_WRITE, 64);
      ring(1, drained);
      start = env.cycle();
      while (env.link_rule_fired(0, ack_hold) == 0 && env.cycle() - start < ArriveLimit)
        env.wait_cycles(16);
      if (env.link_rule_fired(0, ack_hold) == 0) begin
        tb_fail($sformatf("%s: test setup: no ACK of X to hold", name));
        return;
      end
      env.sw[1].modify_ok(drained.qpn[1], MASK_STATE, QPS_SQD, attr);
      env.model.expect_event(1, EV_SQ_DRAINED, drained.qpn[1]);

      // B starts a Write frame into a held mac_tx, and Y's error holds the command engine
      env.tx_ready_gap(1, 1000);
      post_op(1, sender, WQE_OP_WRITE, 4 * sender.pmtu);
      ring(1, sender);
      env.wait_cycles(StartWait);
      since = env.cycle();
      post(0, blocker, bad_write());
      ring(0, blocker);
      wait_arrival(blocker.qpn[1], since, "the bad Write to Y", ok);
      if (!ok) begin
        env.tx_ready_gap(1, 0);
        return;
      end

      // X drains, then errs
      env.link_release(0, ack_hold, 1'b0);
      env.wait_cycles(500);
      since = env.cycle();
      post(0, drained, bad_write());
      ring(0, drained);
      wait_arrival(drained.qpn[1], since, "the bad Write to X", ok);
      if (!ok) begin
        env.tx_ready_gap(1, 0);
        return;
      end
      tb_note($sformatf(
              "%s: X (B qpn %0d) drained and erred at cycle %0d while Y (B qpn %0d) holds the engine",
              name,
              drained.qpn[1],
              env.cycle(),
              blocker.qpn[1]
              ));

      // A Query of X waits for the engine, which mac_tx then frees
      fork
        begin
          env.sw[1].query(drained.qpn[1], state);
          finished = 1'b1;
        end
      join_none
      env.wait_cycles(500);
      tb_check(!finished, $sformatf(
               "%s: test setup: the Query of X did not wait for the held engine", name));
      env.tx_ready_gap(1, 0);
      start = env.cycle();
      while (!finished && env.cycle() - start < 20000) env.wait_cycles(4);
      tb_note($sformatf(
              "%s: Query of X after mac_tx was released: %s at cycle %0d",
              name,
              finished ? state.name() : "not done",
              env.cycle()
              ));
      tb_check(finished && state == QPS_ERR, $sformatf(
               "%s: Query of X (B qpn %0d), written after its drained report and its error, returned %s, expected ERR",
               name,
               drained.qpn[1],
               finished ? state.name() : "nothing"
               ));
      wait_complete(name, 100000);
      check_state(1, drained.qpn[1], "drained and erred");
      check_state(1, blocker.qpn[1], "engine holder");
    endtask
  endclass

  // A Write with a bad rkey draws a remote access error at B, and software moves B's QP into
  // RST at a swept delay around the Write's arrival, so the error meets the Modify before it,
  // while it runs and after it. The error NAK leaves before DONE or never, and no frame of the
  // QP follows DONE. Each pair is then connected again, and its new Writes must succeed with
  // no error of the old generation moving B's QP to ERR.
  class test_errq_modify_rst_race extends rcz_tb_error_test;
    localparam int Rounds = 48;
    localparam int Early = 30;
    int unsigned lead;
    int unsigned done_at[Rounds];
    int unsigned reconnect_at;

    function new();
      super.new("errq_modify_rst_race");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = pmtu_code(env.pmtu_max);
      rcz_sw_wqe wqe;
      frame_q_t frames;
      qp_state_e state;
      int unsigned rung;
      int offset;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 60, 20);
      env.axil_delay(1, 0);
      for (int round = 0; round < Rounds; round++)
        setup_pair(retry_attributes(code, 1, 1), retry_attributes(code, 1, 1), 4, 4, pair);

      for (int round = 0; round < Rounds; round++) begin
        pair = pairs[round];
        wqe  = make_wqe(0, WQE_OP_WRITE, rng.range(1, 64));
        wqe.rkey = wqe.rkey ^ 32'h0000_0001;
        env.model.allow_error(0, pair.qpn[0], WC_RETRY_EXC_ERR);
        post(0, pair, wqe);
        rung = env.cycle();
        ring(0, pair);

        // Round 0 measures how long the Write takes to leave A, the others start the Modify
        // from Early cycles before that on, one cycle later each round
        if (round == 0) begin
          frames = frames_to(0, 1'b1, pair.qpn[1]);
          while (frames.size() == 0 && env.cycle() - rung < 4000) begin
            env.wait_cycles(1);
            frames = frames_to(0, 1'b1, pair.qpn[1]);
          end
          if (frames.size() == 0) begin
            tb_fail($sformatf("%s: the first Write never left A", name));
            return;
          end
          lead   = env.cycle() - rung;
          offset = int'(lead);
        end else begin
          offset = int'(lead) - Early + round - 1;
          while (int'(env.cycle() - rung) < offset) env.wait_cycles(1);
        end
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
        done_at[round] = env.cycle();
        tb_note($sformatf(
                "%s: round %0d, B qpn %0d into RST from %0d cycles after the doorbell (the Write leaves after %0d), done at cycle %0d",
                name,
                round,
                pair.qpn[1],
                offset,
                lead,
                done_at[round]
                ));
        env.wait_cycles(200);
        env.sw[1].drain_events();
      end
      wait_complete(name);

      // B's access error event is raised only if it moved the QP to ERR before the reset
      foreach (pairs[round]) begin
        string key = env.model.event_key(EV_QP_ACCESS_ERR, pairs[round].qpn[1]);
        if (env.model.engines[1].expected_events.exists(key)) begin
          env.model.engines[1].expected_events[key]--;
          if (env.model.engines[1].expected_events[key] == 0)
            env.model.engines[1].expected_events.delete(key);
        end
        env.model.allow_event(1, EV_QP_ACCESS_ERR, pairs[round].qpn[1]);
      end

      // Every pair connected again with new Writes both ways
      reconnect_at = env.cycle();
      env.sw[0].drain_events();
      foreach (pairs[round]) begin
        pair = pairs[round];
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
        connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1],
                     attributes(code, random_psn()), attributes(code, random_psn()));
        if ((round + 1) % 32 == 0) env.sw[0].drain_events();
      end
      foreach (pairs[round]) begin
        pair = pairs[round];
        for (int side = 0; side < 2; side++) begin
          post_op(side, pair, WQE_OP_WRITE, rng.range(1, 3000));
          ring(side, pair);
        end
      end
      wait_complete({name, " after the reconnection"}, 100000);
      foreach (pairs[round]) begin
        pair = pairs[round];
        env.sw[1].query(pair.qpn[1], state);
        tb_check(state == QPS_RTS, $sformatf(
                 "%s: round %0d: B qpn %0d is %s after the reconnection, expected RTS",
                 name,
                 round,
                 pair.qpn[1],
                 state.name()
                 ));
      end
    endtask

    virtual function void check_final();
      int unsigned sent = 0;
      int unsigned cancelled = 0;
      string outcome = "";
      frame_q_t frames;
      super.check_final();
      for (int round = 0; round < Rounds; round++) begin
        frames = frames_to(1, 1'b1, pairs[round].qpn[0]);
        foreach (frames[i])
        tb_check(frames[i].first_cycle <= done_at[round] || frames[i].first_cycle >= reconnect_at,
                 $sformatf(
                 "%s: round %0d: a frame of B qpn %0d started at cycle %0d, after DONE at cycle %0d",
                 name,
                 round,
                 pairs[round].qpn[1],
                 frames[i].first_cycle,
                 done_at[round]
                 ));
        if (naks_to(1, pairs[round].qpn[0], AETH_TYPE_NAK, int'(NAK_REMOTE_ACCESS)) != 0) begin
          sent++;
          outcome = {outcome, "N"};
        end else begin
          cancelled++;
          outcome = {outcome, "-"};
        end
      end
      tb_note($sformatf(
              "%s: %0d error NAKs left before DONE, %0d were not sent (rounds %s)",
              name,
              sent,
              cancelled,
              outcome
              ));
      tb_check(sent > 0 && cancelled > 0, $sformatf("%s: the sweep missed one side of the race", name
               ));
    endfunction
  endclass

  // Every QPN of both engines is connected, and A posts one inline Write with a bad rkey on
  // each. The link holds A's first frames until every doorbell is rung, so B's responder finds
  // an error on every QP within a few thousand cycles and A's requester then one on every QP
  // as the NAKs return. Software on B runs a NOP or a Query every few hundred cycles during
  // the storm, and both engines' events are read as they come. Every QP must end in ERR with
  // its one event, and no command may wait for the storm, since "Command engine" in the
  // architecture alternates commands with pending QPs.
  class test_errq_every_qp extends rcz_tb_error_test;
    localparam int unsigned CommandLimit = 2000;
    localparam int unsigned StormLimit = 400000;
    bit reading;
    bit storm_over;
    int unsigned commands;
    int unsigned slowest;
    int unsigned total;

    function new();
      super.new("errq_every_qp");
    endfunction

    // Read one engine's events as they come
    task read_events(int side);
      bit [31:0] value;
      while (reading) begin
        env.sw[side].read(REG_EVENT, value);
        if (value[31]) begin
          env.model.observe_event(side, event_e'(value[19:16]), int'(value[11:0]));
          env.sw[side].events_seen++;
        end else env.wait_cycles(8);
      end
    endtask

    // Commands on B until the storm is over
    task run_commands();
      qp_state_e state;
      cmd_status_e status;
      int unsigned start;
      int unsigned took;
      int qpn;
      while (!storm_over) begin
        start = env.cycle();
        qpn = pairs[rng.below(pairs.size())].qpn[1];
        if (rng.permille(500)) env.sw[1].command(CMD_NOP, status);
        else env.sw[1].query(qpn, state);
        took = env.cycle() - start;
        commands++;
        total += took;
        if (took > slowest) slowest = took;
        env.wait_cycles(rng.range(100, 400));
      end
    endtask

    virtual task run();
      pair_t pair;
      rcz_sw_wqe wqe;
      int hold;
      int unsigned start;
      int unsigned released_at;
      int unsigned count = env.num_qp - 2;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      env.axil_delay(0, 0);
      env.axil_delay(1, 0);
      for (int unsigned n = 0; n < count; n++) begin
        setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 1, 1, pair);
        if ((n + 1) % 128 == 0)
          tb_note($sformatf("%s: %0d connections up at cycle %0d", name, n + 1, env.cycle()));
      end
      tb_note($sformatf("%s: %0d connections up at cycle %0d", name, count, env.cycle()));

      // Every bad Write posted while the link holds A's requests
      hold = env.link_hold_rule(0, OPC_WRITE_ONLY, -1, -1, 1, -1);
      foreach (pairs[i]) begin
        wqe = make_wqe(0, WQE_OP_WRITE, 16, 1'b1);
        wqe.rkey = wqe.rkey ^ 32'h0000_0001;
        post(0, pairs[i], wqe);
        ring(0, pairs[i]);
      end
      reading = 1'b1;
      fork
        read_events(0);
        read_events(1);
        run_commands();
      join_none
      env.link_release(0, hold, 1'b0);
      released_at = env.cycle();
      tb_note($sformatf(
              "%s: %0d bad Writes rung, link released at cycle %0d", name, pairs.size(), released_at));

      // The storm ends when A has every error completion
      start = env.cycle();
      while (env.model.pending(0) > 0 && env.cycle() - start < StormLimit) env.wait_cycles(64);
      storm_over = 1'b1;
      tb_note($sformatf(
              "%s: %0d WQEs still pending at cycle %0d, %0d cycles after the release",
              name,
              env.model.pending(0),
              env.cycle(),
              env.cycle() - released_at
              ));
      env.wait_cycles(2000);
      reading = 1'b0;
      env.wait_cycles(200);
      tb_note($sformatf(
              "%s: %0d commands on B during the storm, slowest %0d cycles, mean %0d",
              name,
              commands,
              slowest,
              commands == 0 ? 0 : total / commands
              ));
      tb_check(commands > 0, $sformatf("%s: test setup: no command ran during the storm", name));
      tb_check(slowest <= CommandLimit, $sformatf(
               "%s: a command on B took %0d cycles during the storm, limit %0d",
               name,
               slowest,
               CommandLimit
               ));
      wait_complete(name, 100000);
      foreach (pairs[i]) begin
        pair = pairs[i];
        check_state(1, pair.qpn[1], "bad Write responder");
        if (i % 64 == 0) check_state(0, pair.qpn[0], "bad Write requester");
      end
    endtask
  endclass

  // B's response data for the second frame of a Read from A stops after 2 KiB, so the frame
  // aborts, and the rest, which the builder discards, is held in the host and then returns
  // SLVERR. Meanwhile B's QP goes through 256 Modifies into RST and back to RTS, which brings
  // its 8-bit generation round to the one the held error carries. By "Ordering" (Destroy and
  // QPN reuse) nothing of the QP before its first reset reaches it afterwards, so the QP stays
  // in RTS, raises no QP_FATAL and completes new traffic.
  class test_errq_generation_wrap extends rcz_tb_error_test;
    localparam int unsigned Resets = 256;
    localparam int unsigned Hold = 100000;
    localparam int unsigned AbortLimit = 5000;
    localparam int unsigned DrainEvery = 32;
    int hold;
    int arm;

    function new();
      super.new("errq_generation_wrap");
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe wqe;
      longint unsigned remote_host;
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_a = attributes(3'd5, random_psn());
      frame_q_t frames;
      int unsigned start;
      int unsigned held_at;
      int unsigned aborted_at = 0;
      int unsigned resets_done_at;
      qp_state_e state;
      if (env.pmtu_max < 4096) begin
        tb_fail("errq_generation_wrap needs PMTU_MAX 4096");
        return;
      end
      host_errors_injected[1] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);

      // A waits for the Read without a timer, so it sends no duplicate Read
      attr_a.timeout = 5'd0;
      setup_pair(attr_a, attributes(3'd5, random_psn()), 5, 5, pair);
      note_pair(pair);

      // B's data for the second response is held after 2 KiB, with an error at byte 3072
      wqe = make_wqe(0, WQE_OP_READ, 2 * 4096);
      remote_host = env.sw[1].alloc_buffer(2 * 4096, 4096, 1'b1);
      wqe.remote_address = env.sw[1].remote_va(remote_host);
      hold = env.mem_arm_read_hold(1, remote_host + 4096 + 2048, 1, Hold);
      arm = env.mem_arm_read_beats(1, remote_host + 4096 + 3072, 1, AXI_RESP_SLVERR);
      post(0, pair, wqe);
      ring(0, pair);

      // Wait for the hold and the aborted response frame
      start = env.cycle();
      while (aborted_at == 0 && env.cycle() - start < AbortLimit) begin
        env.wait_cycles(16);
        frames = frames_to(1, 1'b1, pair.qpn[0]);
        foreach (frames[i]) if (frames[i].user[0] && aborted_at == 0) aborted_at = frames[i].last_cycle;
      end
      held_at = env.mem_read_hold_fired(1, hold);
      if (held_at == 0 || aborted_at == 0) begin
        tb_fail($sformatf(
                "%s: test setup: read held at cycle %0d, response frame aborted at cycle %0d",
                name,
                held_at,
                aborted_at
                ));
        return;
      end
      tb_note($sformatf(
              "%s: B's response data held at cycle %0d for %0d cycles, frame to A qpn %0d aborted at cycle %0d",
              name,
              held_at,
              Hold,
              pair.qpn[0],
              aborted_at
              ));

      // A gives up the Read, and both QPs go to RST
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_ERR, attr);
      wait_complete({name, " flush of the Read"}, 20000);
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);

      // B's QP through 256 Modifies into RST
      for (int n = 0; n < int'(Resets); n++) begin
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
        if ((n + 1) % DrainEvery == 0) env.sw[1].drain_events();
      end
      resets_done_at = env.cycle();
      tb_note($sformatf(
              "%s: %0d Modifies of B qpn %0d into RST done by cycle %0d",
              name,
              Resets,
              pair.qpn[1],
              resets_done_at
              ));

      // Connected again before the held data returns
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attributes(3'd5, random_psn()),
                   attributes(3'd5, random_psn()));
      tb_note($sformatf("%s: connection up again at cycle %0d", name, env.cycle()));
      if (env.cycle() + 500 > held_at + Hold) begin
        tb_fail($sformatf(
                "%s: test setup: the hold ends at cycle %0d, before the QPs were up again",
                name,
                held_at + Hold
                ));
        return;
      end

      // The held data returns with its error
      while (env.cycle() < held_at + Hold + 3000) env.wait_cycles(64);
      tb_check(env.mem_error_fired(1, arm), $sformatf(
               "%s: test setup: the discarded data's error never fired", name));
      env.sw[1].query(pair.qpn[1], state);
      tb_note($sformatf(
              "%s: B qpn %0d is %s at cycle %0d, after the old error returned",
              name,
              pair.qpn[1],
              state.name(),
              env.cycle()
              ));
      tb_check(state == QPS_RTS, $sformatf(
               "%s: B qpn %0d is %s after %0d resets and an error of its first generation, expected RTS",
               name,
               pair.qpn[1],
               state.name(),
               Resets
               ));
      env.sw[1].drain_events();
      if (state != QPS_RTS) return;

      // New traffic on the QP
      for (int n = 0; n < 4; n++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
      ring(0, pair);
      post_op(1, pair, WQE_OP_WRITE, rng.range(1, 3000));
      ring(1, pair);
      wait_complete(name, 100000);
      expect_counter(1, CNT_HOST_RD_ERRS, 1, 1);
      expect_counter(0, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(1, hold) != 0, "the response data read was never held");
      tb_check(env.mem_error_fired(1, arm), "the discarded response data error never fired");
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
