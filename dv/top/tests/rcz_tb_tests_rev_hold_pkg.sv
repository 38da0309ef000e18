// Tests of the broadcasts taken at once by the responder and the completion writer

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_hold_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;
  import rcz_tb_tests_rev_small_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // A sends one Read to each of 64 QPs of B, and software moves B's QP into ERR one cycle later
  // in each round, across the Read's arrival. A Read Request that the responder commits just
  // ahead of its broadcast op makes a read job that reaches the read-response engine after that
  // engine took the change. "Ordering" in the interface specification (Modify into ERR or RST
  // during traffic) lets no beat of the QP's frames onto mac_tx after DONE, so the Read's
  // response leaves before DONE or never. The sweep must see both outcomes.
  class test_rhold_read_job_race extends rcz_tb_error_test;
    localparam int Rounds = 64;
    localparam int Early = 40;
    localparam int unsigned ReadBytes = 256;
    int unsigned lead;
    int unsigned done_at[Rounds];

    function new();
      super.new("rhold_read_job_race");
    endfunction

    // Read responses that left B for A's QP of a round
    function int unsigned responses_of(int round, output int unsigned last_end);
      frame_q_t frames = frames_to(1, 1'b1, pairs[round].qpn[0]);
      int unsigned count = 0;
      last_end = 0;
      foreach (frames[i]) begin
        if (frames[i].info.opcode < OPC_READ_RESPONSE_FIRST || frames[i].info.opcode >
            OPC_READ_RESPONSE_ONLY)
          continue;
        count++;
        if (frames[i].last_cycle > last_end) last_end = frames[i].last_cycle;
      end
      return count;
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = 3'd3;
      frame_q_t frames;
      int unsigned rung;
      int offset;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 60, 20);
      env.axil_delay(1, 0);
      for (int round = 0; round < Rounds; round++)
        setup_pair(retry_attributes(code, 1, 1), retry_attributes(code, 1, 1), 4, 4, pair);
      tb_note($sformatf("%s: %0d connections up at cycle %0d", name, Rounds, env.cycle()));

      for (int round = 0; round < Rounds; round++) begin
        pair = pairs[round];
        env.model.allow_error(0, pair.qpn[0], WC_RETRY_EXC_ERR);
        post_op(0, pair, WQE_OP_READ, ReadBytes);
        rung = env.cycle();
        ring(0, pair);

        // Round 0 measures how long the Read Request takes to leave A, the others start the
        // Modify from Early cycles before that on, one cycle later each round
        if (round == 0) begin
          frames = frames_to(0, 1'b1, pair.qpn[1]);
          while (frames.size() == 0 && env.cycle() - rung < 4000) begin
            env.wait_cycles(1);
            frames = frames_to(0, 1'b1, pair.qpn[1]);
          end
          if (frames.size() == 0) begin
            tb_fail($sformatf("%s: test setup: the first Read never left A", name));
            return;
          end
          lead   = env.cycle() - rung;
          offset = int'(lead);
        end else begin
          offset = int'(lead) - Early + round - 1;
          while (int'(env.cycle() - rung) < offset) env.wait_cycles(1);
        end
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_ERR, attr);
        done_at[round] = env.sw[1].last_status_cycle;
        tb_note($sformatf(
                "%s: round %0d, B qpn %0d into ERR from %0d cycles after the doorbell (the Read leaves after %0d), DONE read at cycle %0d",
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
    endtask

    virtual function void check_final();
      int unsigned sent = 0;
      int unsigned cancelled = 0;
      int unsigned last_end;
      string outcome = "";
      super.check_final();
      for (int round = 0; round < Rounds; round++) begin
        if (responses_of(round, last_end) == 0) begin
          cancelled++;
          outcome = {outcome, "-"};
          continue;
        end
        sent++;
        outcome = {outcome, "R"};
        tb_note($sformatf(
                "%s: round %0d: the Read response of B qpn %0d ends at cycle %0d, %0d cycles before DONE was read",
                name,
                round,
                pairs[round].qpn[1],
                last_end,
                int'(done_at[round]) - int'(last_end)
                ));
        if (last_end > done_at[round])
          tb_fail($sformatf(
                  "%s: round %0d: a Read response of B qpn %0d ends at cycle %0d, after the Modify into ERR was read DONE at cycle %0d",
                  name,
                  round,
                  pairs[round].qpn[1],
                  last_end,
                  done_at[round]
                  ));
      end
      tb_note($sformatf(
              "%s: %0d Reads answered, %0d not answered (rounds %s)", name, sent, cancelled, outcome
              ));
      tb_check(sent > 0 && cancelled > 0, $sformatf(
               "%s: the sweep missed one side of the race", name));
    endfunction
  endclass

  // B's mac_tx_tready is held low while one inline Write of A reaches B on each of 64 QPs, so
  // B's responder builds ACKs until its output queue and the builder's ACK queue are full and
  // the other QPs wait in its ACK queue, each with a snapshot of its state. X is the QP whose
  // Write reached B last, so its entry waits at the tail. With mac_tx let through at a trickle,
  // B's X goes into RST, is destroyed and created again with the same QPN (every other QPN of B
  // is taken), and is connected again with new PSNs. mac_tx is held again while A's new Write
  // on X reaches B, and then released. "Ordering" in the interface specification (Destroy and
  // QPN reuse) lets nothing of the old QP reach the new one, and "Acknowledgements" has every
  // ACK carry the state right after a frame that marked the QP. Every ACK of X after the Modify
  // into RST must therefore carry the new Write's PSN and MSN 1. +reuse=0 connects X again
  // without the Destroy and Create.
  class test_rhold_ack_entry_reset extends rcz_tb_error_test;
    localparam int unsigned ArriveLimit = 40000;
    localparam int unsigned Trickle = 980;
    localparam int unsigned Owed = 12;
    int ackers = 64;
    bit reuse = 1'b1;
    int victim;
    int unsigned reset_done;
    bit [23:0] new_psn;

    function new();
      super.new("rhold_ack_entry_reset");
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    // Cycle at which A's request on one QP reached B, 0 if none
    function int unsigned arrival_at_b(int index);
      frame_q_t frames = frames_to(1, 1'b0, pairs[index].qpn[1]);
      int unsigned last = 0;
      foreach (frames[i])
      if (frames[i].info.opcode <= OPC_READ_REQUEST && frames[i].last_cycle > last)
        last = frames[i].last_cycle;
      return last;
    endfunction

    function int unsigned acks_from_b(int index);
      frame_q_t frames = frames_to(1, 1'b1, pairs[index].qpn[0]);
      int unsigned count = 0;
      foreach (frames[i]) if (frames[i].info.opcode == OPC_ACKNOWLEDGE) count++;
      return count;
    endfunction

    // Create QPs on B without rings of their own until its free list is empty
    task fill_free_list(output int unsigned created);
      cmd_status_e status;
      created = 0;
      forever begin
        env.sw[1].command(CMD_CREATE, status);
        if (status == CMD_NO_QPN) break;
        if (status != CMD_OK) begin
          tb_fail($sformatf("%s: test setup: Create on B returned %s", name, status.name()));
          break;
        end
        created++;
      end
      env.sw[1].forget_registers();
    endtask

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      bit [2:0] code = 3'd3;
      int value;
      int qpn;
      int unsigned start;
      int unsigned arrived;
      int unsigned last_arrival;
      int unsigned created;
      int unsigned waiting;
      int unsigned sent_before;
      if ($value$plusargs("ackers=%d", value)) ackers = value;
      if ($value$plusargs("reuse=%d", value)) reuse = value != 0;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < ackers; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, pair);
      if (reuse) begin
        fill_free_list(created);
        tb_note($sformatf("%s: %0d more QPs created on B, its free list is empty", name, created));
      end
      tb_note($sformatf("%s: %0d connections up at cycle %0d", name, ackers, env.cycle()));

      // mac_tx of B held, then one inline Write of A on each QP
      env.tx_ready_gap(1, 1000);
      for (int i = 0; i < ackers; i++) begin
        post_op(0, pairs[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, pairs[i]);
      end
      start = env.cycle();
      do begin
        env.wait_cycles(64);
        arrived = 0;
        for (int i = 0; i < ackers; i++) if (arrival_at_b(i) != 0) arrived++;
      end while (arrived < ackers && env.cycle() - start < ArriveLimit);
      if (arrived < ackers) begin
        tb_fail($sformatf("%s: test setup: %0d of %0d Writes reached B", name, arrived, ackers));
        env.tx_ready_gap(1, 0);
        return;
      end
      env.wait_cycles(2000);
      victim = 0;
      last_arrival = 0;
      for (int i = 0; i < ackers; i++) begin
        if (arrival_at_b(i) > last_arrival) begin
          last_arrival = arrival_at_b(i);
          victim = i;
        end
      end
      sent_before = env.tx_frames(1);
      tb_note($sformatf(
              "%s: every Write at B by cycle %0d, the last on X (A qpn %0d, B qpn %0d), B has sent %0d frames",
              name,
              last_arrival,
              pairs[victim].qpn[0],
              pairs[victim].qpn[1],
              sent_before
              ));

      // X into RST, and created again, with mac_tx at a trickle
      env.tx_ready_gap(1, Trickle);
      env.sw[1].modify_ok(pairs[victim].qpn[1], MASK_STATE, QPS_RST, attr);
      reset_done = env.sw[1].last_status_cycle;
      tb_note($sformatf(
              "%s: B qpn %0d into RST, DONE read at cycle %0d, B has sent %0d frames",
              name,
              pairs[victim].qpn[1],
              reset_done,
              env.tx_frames(
                  1
              )
              ));
      if (reuse) begin
        env.sw[1].destroy_qp(pairs[victim].qpn[1]);
        env.sw[1].create_qp(5, 5, qpn);
        if (qpn != pairs[victim].qpn[1]) begin
          tb_fail($sformatf(
                  "%s: test setup: Create after the Destroy of B qpn %0d returned qpn %0d",
                  name,
                  pairs[victim].qpn[1],
                  qpn
                  ));
          env.tx_ready_gap(1, 0);
          return;
        end
        tb_note($sformatf(
                "%s: B qpn %0d destroyed and created again at cycle %0d", name, qpn, env.cycle()));
      end
      env.sw[0].modify_ok(pairs[victim].qpn[0], MASK_STATE, QPS_RST, attr);
      attr_a  = quiet_attributes(code);
      attr_b  = quiet_attributes(code);
      new_psn = attr_a.sq_psn;
      connect_pair(env.sw[0], env.sw[1], pairs[victim].qpn[0], pairs[victim].qpn[1], attr_a,
                   attr_b);
      env.tx_ready_gap(1, 1000);
      tb_note($sformatf(
              "%s: X connected again at cycle %0d with B's expected PSN 0x%06x, B has sent %0d frames",
              name,
              env.cycle(),
              new_psn,
              env.tx_frames(
                  1
              )
              ));

      // A's new Write on X reaches B while mac_tx is held
      post_op(0, pairs[victim], WQE_OP_WRITE, 64, 1'b1);
      ring(0, pairs[victim]);
      start = env.cycle();
      while (requests_at(
          victim, reset_done
      ) == 0 && env.cycle() - start < ArriveLimit)
        env.wait_cycles(16);
      tb_check(requests_at(victim, reset_done) != 0, $sformatf(
               "%s: test setup: the new Write of X never reached B", name));
      env.wait_cycles(500);

      // X's old entry is still queued if enough ACKs of QPs ahead of it have not been built
      waiting = 0;
      for (int i = 0; i < ackers; i++) if (i != victim && acks_from_b(i) == 0) waiting++;
      tb_note($sformatf(
              "%s: %0d QPs whose Writes came before X's still wait for their ACK at cycle %0d",
              name,
              waiting,
              env.cycle()
              ));
      tb_check(waiting >= Owed, $sformatf(
               "%s: test setup: only %0d ACKs of QPs ahead of X are unsent, so X's old entry may have gone",
               name,
               waiting
               ));

      // Released, every QP gets its ACK
      env.tx_ready_gap(1, 0);
      tb_note($sformatf("%s: mac_tx of B released at cycle %0d", name, env.cycle()));
      wait_complete(name, 200000);
      check_state(1, pairs[victim].qpn[1], "X");
    endtask

    // Requests of A on one QP that reached B after a cycle
    function int unsigned requests_at(int index, int unsigned after);
      frame_q_t frames = frames_to(1, 1'b0, pairs[index].qpn[1]);
      int unsigned count = 0;
      foreach (frames[i])
      if (frames[i].info.opcode <= OPC_READ_REQUEST && frames[i].first_cycle > after) count++;
      return count;
    endfunction

    virtual function void check_final();
      frame_q_t frames;
      int unsigned acks = 0;
      super.check_final();
      frames = frames_to(1, 1'b1, pairs[victim].qpn[0]);
      foreach (frames[i]) begin
        if (frames[i].info.opcode != OPC_ACKNOWLEDGE || frames[i].first_cycle <= reset_done)
          continue;
        acks++;
        tb_note($sformatf(
                "%s: ACK of B qpn %0d at cycle %0d with PSN 0x%06x and MSN %0d",
                name,
                pairs[victim].qpn[1],
                frames[i].first_cycle,
                frames[i].info.psn,
                frames[i].info.aeth_msn
                ));
        tb_check(frames[i].info.psn == new_psn && frames[i].info.aeth_msn == 24'd1, $sformatf(
                 "%s: ACK of B qpn %0d at cycle %0d carries PSN 0x%06x and MSN %0d, expected the new Write's PSN 0x%06x and MSN 1",
                 name,
                 pairs[victim].qpn[1],
                 frames[i].first_cycle,
                 frames[i].info.psn,
                 frames[i].info.aeth_msn,
                 new_psn
                 ));
      end
      tb_check(acks > 0, $sformatf("%s: the new Write of X drew no ACK", name));
    endfunction
  endclass

  // B's mac_tx_tready is held low while one inline Write of A reaches B on each of 24 QPs, so
  // the ACK of X, the fifth to arrive, is built and waits in B's responder behind the full ACK
  // queue of the builder. Software moves B's X into ERR, and the Modify waits for that ACK to
  // start and leave ("Command engine" in the architecture). A Write with a bad rkey from A then
  // finds a responder error on B's QP E. "Modify" in the interface specification has the engine
  // move other QPs to ERR and raise their events while a Modify waits, so E's QP_ACCESS_ERR must
  // enter B's event FIFO within 5,000 cycles while mac_tx is held. After the release, X's ACK
  // leaves before DONE or never ("Ordering", Modify into ERR or RST during traffic).
  class test_rhold_ack_fence_event extends rcz_tb_error_test;
    localparam int unsigned ArriveLimit = 20000;
    localparam int unsigned EventLimit = 5000;
    localparam int unsigned Position = 4;
    int ackers = 24;
    bit held;
    bit modified;
    int modify_qpn;
    int unsigned done_read;
    int victim;

    function new();
      super.new("rhold_ack_fence_event");
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    function void release_hold();
      if (!held) return;
      env.tx_ready_gap(1, 0);
      held = 1'b0;
      tb_note($sformatf("%s: mac_tx of B released at cycle %0d", name, env.cycle()));
    endfunction

    function int unsigned arrival_at_b(int index);
      frame_q_t frames = frames_to(1, 1'b0, pairs[index].qpn[1]);
      int unsigned last = 0;
      foreach (frames[i])
      if (frames[i].info.opcode <= OPC_READ_REQUEST && frames[i].last_cycle > last)
        last = frames[i].last_cycle;
      return last;
    endfunction

    // The model learns the change once DONE is read, as the register driver's Modify does
    task finish_modify(bit [31:0] value);
      rcz_sw_qp entry = env.sw[1].qps[modify_qpn];
      modified  = 1'b1;
      done_read = env.cycle();
      tb_check(cmd_status_e'(value[3:0]) == CMD_OK, $sformatf(
               "%s: Modify of X into ERR returned %s", name, cmd_status_e'(value[3:0])));
      env.model.qp_state(1, modify_qpn, QPS_ERR, env.cycle());
      entry.state = QPS_ERR;
      tb_note($sformatf(
              "%s: Modify of X into ERR done at cycle %0d, mac_tx %s",
              name,
              env.cycle(),
              held ? "held" : "released"
              ));
    endtask

    // Poll CMD_STATUS of X's Modify and B's events in one process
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

    virtual task run();
      pair_t pair;
      pair_t failing;
      rcz_sw_wqe wqe;
      bit [2:0] code = 3'd3;
      bit [31:0] value;
      int arrivals[$];
      int unsigned times[$];
      int unsigned start;
      int unsigned arrived;
      int unsigned seen;
      int unsigned count;
      frame_q_t frames;
      rcz_sw_qp requester;
      int parsed;
      if ($value$plusargs("ackers=%d", parsed)) ackers = parsed;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < ackers + 1; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, pair);
      failing = pairs[ackers];
      tb_note($sformatf(
              "%s: %0d connections up at cycle %0d, E is B qpn %0d",
              name,
              ackers + 1,
              env.cycle(),
              failing.qpn[1]
              ));

      // mac_tx of B held, then one inline Write of A on each QP
      env.tx_ready_gap(1, 1000);
      held = 1'b1;
      for (int i = 0; i < ackers; i++) begin
        post_op(0, pairs[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, pairs[i]);
      end
      start = env.cycle();
      do begin
        env.wait_cycles(64);
        arrived = 0;
        for (int i = 0; i < ackers; i++) if (arrival_at_b(i) != 0) arrived++;
      end while (arrived < ackers && env.cycle() - start < ArriveLimit);
      if (arrived < ackers) begin
        tb_fail($sformatf("%s: test setup: %0d of %0d Writes reached B", name, arrived, ackers));
        release_hold();
        return;
      end
      env.wait_cycles(2000);

      // X is the QP whose Write came fifth, so its ACK waits in the responder
      for (int i = 0; i < ackers; i++) begin
        int slot = 0;
        while (slot < times.size() && times[slot] <= arrival_at_b(i)) slot++;
        times.insert(slot, arrival_at_b(i));
        arrivals.insert(slot, i);
      end
      victim = arrivals[Position];
      modify_qpn = pairs[victim].qpn[1];
      tb_note($sformatf(
              "%s: every Write at B, X is B qpn %0d, whose Write came %0d of %0d, B has sent %0d frames",
              name,
              modify_qpn,
              Position + 1,
              ackers,
              env.tx_frames(
                  1
              )
              ));

      // X into ERR behind its held ACK
      env.model.allow_flush(1, modify_qpn);
      env.sw[1].write_cached(REG_CMD_QPN, 32'(modify_qpn));
      env.sw[1].write_cached(REG_CMD_MASK, {19'd0, MASK_STATE});
      env.sw[1].write_cached(REG_CMD_STATE, {29'd0, QPS_ERR});
      env.sw[1].write(REG_CMD_CTRL, {28'd0, CMD_MODIFY});
      env.wait_cycles(500);
      env.sw[1].read(REG_CMD_STATUS, value);
      if (value[CMD_STATUS_DONE]) finish_modify(value);
      tb_check(!modified, $sformatf(
               "%s: test setup: the Modify of X into ERR did not wait for its ACK", name));

      // A's Write with a bad rkey reaches B's QP E
      count = next_count(0, failing);
      wqe = make_wqe(0, WQE_OP_WRITE, 64, 1'b1);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(0, failing, wqe);
      ring(0, failing);
      predict(0, failing, count, WC_REM_ACCESS_ERR);
      start = env.cycle();
      do begin
        env.wait_cycles(16);
        frames = frames_to(1, 1'b0, failing.qpn[1]);
      end while (frames.size() == 0 && env.cycle() - start < ArriveLimit);
      if (frames.size() == 0) begin
        tb_fail($sformatf("%s: test setup: the bad Write never reached B", name));
        release_hold();
        return;
      end

      // E's event while the Modify waits
      poll(EventLimit, failing.qpn[1], seen);
      if (seen != 0)
        tb_note($sformatf(
                "%s: QP_ACCESS_ERR of E read %0d cycles after the Write arrived, Modify of X %s",
                name,
                seen - frames[0].last_cycle,
                modified ? "done" : "waiting"
                ));
      tb_check(seen != 0, $sformatf(
               "%s: no QP_ACCESS_ERR of B qpn %0d within %0d cycles while the Modify of X into ERR waits",
               name,
               failing.qpn[1],
               EventLimit
               ));
      tb_check(!modified, $sformatf(
               "%s: the Modify of X into ERR completed while its ACK was held", name));

      // Released, the Modify and the event follow
      release_hold();
      if (seen == 0) begin
        poll(20000, failing.qpn[1], seen);
        tb_note($sformatf("%s: QP_ACCESS_ERR of E read at cycle %0d, after the release", name, seen
                ));
      end
      start = env.cycle();
      while (!modified && env.cycle() - start < 20000) begin
        env.sw[1].read(REG_CMD_STATUS, value);
        if (value[CMD_STATUS_DONE]) finish_modify(value);
        else env.wait_cycles(16);
      end
      tb_check(modified, $sformatf("%s: the Modify of X never completed", name));

      // An ACK of X that was not sent leaves A's Write to be flushed
      env.wait_cycles(2000);
      requester = env.sw[0].qps[pairs[victim].qpn[0]];
      if (requester.sq_posted != requester.scq_next) begin
        tb_note($sformatf("%s: X's ACK was not sent, A's Write is flushed", name));
        env.sw[0].modify_ok(pairs[victim].qpn[0], MASK_STATE, QPS_ERR, default_attributes());
      end
      wait_complete(name, 100000);
      check_state(1, failing.qpn[1], "E");
      check_state(1, modify_qpn, "X");
    endtask

    virtual function void check_final();
      frame_q_t frames;
      super.check_final();
      frames = frames_to(1, 1'b1, pairs[victim].qpn[0]);
      foreach (frames[i]) begin
        tb_note($sformatf(
                "%s: frame %s of B qpn %0d ends at cycle %0d, DONE read at cycle %0d",
                name,
                opcode_name(
                    frames[i].info.opcode
                ),
                modify_qpn,
                frames[i].last_cycle,
                done_read
                ));
        tb_check(frames[i].last_cycle < done_read, $sformatf(
                 "%s: a frame of B qpn %0d ends at cycle %0d, after DONE of its Modify into ERR was read at cycle %0d",
                 name,
                 modify_qpn,
                 frames[i].last_cycle,
                 done_read
                 ));
      end
    endfunction
  endclass

  // A's host holds AWREADY low after the 16 inline Writes of A's QP X are acknowledged, so their
  // CQEs wait between the completion writer and the write DMA. B's 4 KiB Write to A's QP P then
  // stops A's receive drain at its payload, and the ACK of one more Write of X arrives behind it,
  // so that completion waits in the completion writer for the drain. Software moves X into RST,
  // and B's Write with a bad rkey finds a responder error on A's QP E, whose QP_ACCESS_ERR must
  // be raised within 5,000 cycles while the Modify waits ("Modify" in the interface
  // specification). After the release, no CQE of X may land after DONE ("QP states", RST), and
  // the CQEs written must be an in-order prefix. AWREADY is then held again behind the CQEs of
  // QP Y, four Creates must each complete within 5,000 cycles, and X goes from RST to RST while
  // a responder error on QP E2 must again raise its event in time. Finally X, Y and the four new
  // QPs run traffic past the end of their rings, whose CQEs must start at index 0 with phase 1
  // ("Rings" in the interface specification).
  class test_rhold_cq_reset_fence extends rcz_tb_error_test;
    localparam int unsigned Writes = 16;
    localparam int unsigned CommandLimit = 5000;
    localparam int unsigned EventLimit = 5000;
    localparam int unsigned ArriveLimit = 5000;
    localparam int unsigned Quiet = 3000;
    localparam int Creates = 4;
    bit held;
    bit modified;
    int modify_qpn;
    int unsigned done_read;
    int unsigned fence_landed[$];

    function new();
      super.new("rhold_cq_reset_fence");
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    function void hold(bit enable);
      if (held == enable) return;
      env.mem_aw_hold(0, enable);
      held = enable;
      tb_note($sformatf(
              "%s: AWREADY of A %s at cycle %0d", name, enable ? "held" : "released", env.cycle()));
    endfunction

    // The model learns the change once DONE is read, as the register driver's Modify does
    task finish_modify(bit [31:0] value);
      rcz_sw_qp entry = env.sw[0].qps[modify_qpn];
      modified  = 1'b1;
      done_read = env.cycle();
      tb_check(cmd_status_e'(value[3:0]) == CMD_OK, $sformatf(
               "%s: Modify of X into RST returned %s", name, cmd_status_e'(value[3:0])));
      env.sw[0].poll_qp(entry, 1'b1);
      tb_note($sformatf(
              "%s: Modify of X into RST done at cycle %0d, AWREADY %s, %0d send CQEs of X read of %0d posted",
              name,
              env.cycle(),
              held ? "held" : "released",
              entry.scq_next,
              entry.sq_posted
              ));
      env.model.qp_state(0, modify_qpn, QPS_RST, env.cycle());
      env.sw[0].restart(entry);
      entry.state = QPS_RST;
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

    // Start a Modify of X on A by its registers and check that it waits
    task start_modify(qp_state_e target, string what);
      bit [31:0] value;
      modified = 1'b0;
      env.sw[0].write_cached(REG_CMD_QPN, 32'(modify_qpn));
      env.sw[0].write_cached(REG_CMD_MASK, {19'd0, MASK_STATE});
      env.sw[0].write_cached(REG_CMD_STATE, {29'd0, target});
      env.sw[0].write(REG_CMD_CTRL, {28'd0, CMD_MODIFY});
      env.wait_cycles(500);
      env.sw[0].read(REG_CMD_STATUS, value);
      if (value[CMD_STATUS_DONE]) finish_modify(value);
      tb_check(!modified, $sformatf(
               "%s: test setup: the %s did not wait for the write responses", name, what));
    endtask

    // B's Write with a bad rkey reaches A's QP, whose event must come while the Modify waits
    task responder_error(pair_t victim, string what);
      rcz_sw_wqe wqe;
      frame_q_t frames;
      int unsigned count = next_count(1, victim);
      int unsigned start;
      int unsigned seen;
      wqe = make_wqe(1, WQE_OP_WRITE, 64, 1'b1);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(1, victim, wqe);
      ring(1, victim);
      predict(1, victim, count, WC_REM_ACCESS_ERR);
      start = env.cycle();
      do begin
        env.wait_cycles(16);
        frames = frames_to(0, 1'b0, victim.qpn[0]);
      end while (frames.size() == 0 && env.cycle() - start < ArriveLimit);
      if (frames.size() == 0) begin
        tb_fail($sformatf("%s: test setup: the bad Write to %s never reached A", name, what));
        return;
      end
      poll(EventLimit, victim.qpn[0], seen);
      if (seen != 0)
        tb_note($sformatf(
                "%s: QP_ACCESS_ERR of %s read %0d cycles after the Write arrived, the Modify of X %s",
                name,
                what,
                seen - frames[frames.size()-1].last_cycle,
                modified ? "done" : "waits"
                ));
      tb_check(seen != 0, $sformatf(
               "%s: no QP_ACCESS_ERR of %s (A qpn %0d) within %0d cycles while the Modify of X waits",
               name,
               what,
               victim.qpn[0],
               EventLimit
               ));
      hold(1'b0);
      if (seen == 0) begin
        poll(20000, victim.qpn[0], seen);
        tb_note($sformatf(
                "%s: QP_ACCESS_ERR of %s read at cycle %0d, after the release", name, what, seen));
      end
    endtask

    // Wait for DONE of the Modify, then keep X's rings fenced while nothing of X is posted
    task finish_and_fence(string what);
      bit [31:0] value;
      int unsigned start = env.cycle();
      rcz_sw_qp entry = env.sw[0].qps[modify_qpn];
      int handles[2];
      while (!modified && env.cycle() - start < 20000) begin
        env.sw[0].read(REG_CMD_STATUS, value);
        if (value[CMD_STATUS_DONE]) finish_modify(value);
        else env.wait_cycles(16);
      end
      tb_check(modified, $sformatf("%s: the %s never completed", name, what));
      handles[0] =
          env.sw[0].port.fence_add(entry.scq_base, longint'(CQE_BYTES) << entry.sq_log, done_read);
      handles[1] =
          env.sw[0].port.fence_add(entry.rcq_base, longint'(CQE_BYTES) << entry.rq_log, done_read);
      env.wait_cycles(Quiet);
      env.sw[0].port.fence_remove(handles[0]);
      env.sw[0].port.fence_remove(handles[1]);
      tb_note($sformatf(
              "%s: no write to the CQ rings of X from DONE of the %s at cycle %0d to cycle %0d",
              name,
              what,
              done_read,
              env.cycle()
              ));
    endtask

    // One Create on A, failed if it is not done within CommandLimit cycles
    task bounded_create(output int qpn);
      bit finished = 1'b0;
      int unsigned start = env.cycle();
      int made = -1;
      fork
        begin
          env.sw[0].create_qp(5, 5, made);
          finished = 1'b1;
        end
      join_none
      while (!finished && env.cycle() - start < CommandLimit) env.wait_cycles(2);
      if (finished) begin
        tb_note($sformatf(
                "%s: Create of A qpn %0d done in %0d cycles, AWREADY %s",
                name,
                made,
                env.cycle() - start,
                held ? "held" : "released"
                ));
      end else begin
        tb_fail($sformatf(
                "%s: Create on A not done %0d cycles after CMD_CTRL while AWREADY is held, expected it not to wait for traffic",
                name,
                CommandLimit
                ));
        hold(1'b0);
        while (!finished) env.wait_cycles(4);
        tb_note($sformatf(
                "%s: Create of A qpn %0d done %0d cycles after CMD_CTRL, %0d after the release",
                name,
                made,
                env.cycle() - start,
                env.cycle() - start - CommandLimit
                ));
      end
      qpn = made;
    endtask

    // A Modify of a QP from RTS to RTS on A, failed if not done within CommandLimit cycles
    task bounded_rts_modify(int qpn);
      bit finished = 1'b0;
      int unsigned start = env.cycle();
      qp_attr_t attr = env.sw[0].qps[qpn].attr;
      attr.min_rnr_timer = 5'd3;
      fork
        begin
          env.sw[0].modify_ok(qpn, MASK_MIN_RNR_TIMER, QPS_RTS, attr);
          finished = 1'b1;
        end
      join_none
      while (!finished && env.cycle() - start < CommandLimit) env.wait_cycles(2);
      if (finished) begin
        tb_note($sformatf(
                "%s: Modify of A qpn %0d from RTS to RTS done in %0d cycles, AWREADY %s",
                name,
                qpn,
                env.cycle() - start,
                held ? "held" : "released"
                ));
      end else begin
        tb_fail($sformatf(
                "%s: Modify of A qpn %0d from RTS to RTS not done %0d cycles after CMD_CTRL while AWREADY is held, expected it not to wait for traffic",
                name,
                qpn,
                CommandLimit
                ));
        hold(1'b0);
        while (!finished) env.wait_cycles(4);
      end
    endtask

    // Writes of A on a QP, acknowledged while AWREADY is held
    task acknowledged_writes(pair_t pair, int unsigned count);
      frame_q_t frames = frames_to(1, 1'b0, pair.qpn[1]);
      int unsigned base = frames.size();
      int unsigned start;
      for (int unsigned n = 0; n < count; n++) post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      ring(0, pair);
      start = env.cycle();
      do begin
        env.wait_cycles(64);
        frames = frames_to(1, 1'b0, pair.qpn[1]);
      end while (frames.size() - base < count && env.cycle() - start < ArriveLimit);
      tb_check(frames.size() - base >= count, $sformatf(
               "%s: test setup: %0d of %0d Writes of A qpn %0d reached B",
               name,
               frames.size() - base,
               count,
               pair.qpn[0]
               ));
      env.wait_cycles(1000);
    endtask

    virtual task run();
      pair_t pair;
      pair_t sender;
      pair_t payload;
      pair_t victim;
      pair_t second;
      pair_t other;
      pair_t made[$];
      rcz_sw_wqe wqe;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = 3'd3;
      frame_q_t frames;
      int qpn;
      int qpn_b;
      int unsigned start;
      int unsigned acks;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < 5; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, pair);
      sender = pairs[0];
      payload = pairs[1];
      victim = pairs[2];
      second = pairs[3];
      other = pairs[4];
      modify_qpn = sender.qpn[0];
      tb_note($sformatf(
              "%s: X is A qpn %0d, P %0d, E %0d, E2 %0d and Y %0d",
              name,
              sender.qpn[0],
              payload.qpn[0],
              victim.qpn[0],
              second.qpn[0],
              other.qpn[0]
              ));

      // X's CQEs wait for AWREADY
      hold(1'b1);
      acknowledged_writes(sender, Writes);

      // P's payload stops the drain, and one more ACK of X arrives behind it
      post_op(1, payload, WQE_OP_WRITE, 4096);
      ring(1, payload);
      start = env.cycle();
      do begin
        env.wait_cycles(32);
        frames = frames_to(0, 1'b0, payload.qpn[0]);
      end while (frames.size() < 4 && env.cycle() - start < ArriveLimit);
      tb_check(frames.size() >= 4, $sformatf(
               "%s: test setup: %0d of 4 packets of P's Write reached A", name, frames.size()));
      frames = frames_to(0, 1'b0, sender.qpn[0]);
      acks   = frames.size();
      post_op(0, sender, WQE_OP_WRITE, 64, 1'b1);
      ring(0, sender);
      start = env.cycle();
      do begin
        env.wait_cycles(16);
        frames = frames_to(0, 1'b0, sender.qpn[0]);
      end while (frames.size() == acks && env.cycle() - start < ArriveLimit);
      tb_check(frames.size() > acks, $sformatf(
               "%s: test setup: the ACK of X's last Write never reached A", name));
      env.wait_cycles(300);
      tb_note($sformatf(
              "%s: the ACK of X's last Write reached A behind P's payload by cycle %0d",
              name,
              env.cycle()
              ));

      // X into RST, and E's event while it waits
      start_modify(QPS_RST, "Modify of X into RST");
      responder_error(victim, "E");
      finish_and_fence("Modify of X into RST");
      env.sw[1].modify_ok(sender.qpn[1], MASK_STATE, QPS_RST, attr);

      // Four Creates and RST to RST of X while Y's CQEs wait for AWREADY
      hold(1'b1);
      acknowledged_writes(other, Writes);
      for (int i = 0; i < Creates; i++) begin
        bounded_create(qpn);
        if (qpn < 0) return;
        made.push_back('{qpn: '{qpn, -1}, pmtu: 0});
      end
      start_modify(QPS_RST, "Modify of X from RST to RST");
      responder_error(second, "E2");
      finish_and_fence("Modify of X from RST to RST");

      // X, Y and the new QPs run past the end of their rings
      connect_pair(env.sw[0], env.sw[1], sender.qpn[0], sender.qpn[1], quiet_attributes(code),
                   quiet_attributes(code));
      foreach (made[i]) begin
        env.sw[1].create_qp(5, 5, qpn_b);
        made[i].qpn[1] = qpn_b;
        made[i].pmtu   = pmtu_bytes(code);
        connect_pair(env.sw[0], env.sw[1], made[i].qpn[0], qpn_b, quiet_attributes(code),
                     quiet_attributes(code));
        pairs.push_back(made[i]);
      end
      made.push_back(sender);
      made.push_back(other);
      foreach (made[i]) begin
        post_receives(0, made[i], 4, 256);
        for (int n = 0; n < 40; n++) begin
          post_op(0, made[i], WQE_OP_WRITE, 64, 1'b1);
          if (n % 8 == 7) ring(0, made[i]);
        end
        ring(0, made[i]);
        for (int n = 0; n < 4; n++) post_op(1, made[i], WQE_OP_SEND, 200);
        ring(1, made[i]);
      end
      wait_complete(name, 200000);
      check_state(0, victim.qpn[0], "E");
      check_state(0, second.qpn[0], "E2");
      check_state(0, sender.qpn[0], "X");
    endtask
  endclass

  // A Create completes without waiting for traffic ("Modify" in the interface specification),
  // and its row reset is of a QPN that no CQE can belong to. A's host holds AWREADY low twice:
  // first while only the payload of B's 4 KiB Writes to A's QP P waits for it, then while the
  // CQEs of 16 acknowledged Writes of A's QP Y wait for it as well. Each time two Creates on A
  // must complete within 5,000 cycles, and the new QPs then run traffic. The second time a Modify
  // of P from RTS to RTS, which resets no row, comes first and must complete as well.
  class test_rhold_create_hold extends test_rhold_cq_reset_fence;
    function new();
      super.new();
      name = "rhold_create_hold";
    endfunction

    virtual task run();
      pair_t pair;
      pair_t payload;
      pair_t other;
      pair_t made[$];
      bit [2:0] code = 3'd3;
      frame_q_t frames;
      int qpn;
      int qpn_b;
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < 2; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, pair);
      payload = pairs[0];
      other   = pairs[1];
      tb_note($sformatf("%s: P is A qpn %0d and Y %0d", name, payload.qpn[0], other.qpn[0]));

      // Payload writes alone wait for AWREADY
      hold(1'b1);
      for (int n = 0; n < 4; n++) post_op(1, payload, WQE_OP_WRITE, 4096);
      ring(1, payload);
      start = env.cycle();
      do begin
        env.wait_cycles(32);
        frames = frames_to(0, 1'b0, payload.qpn[0]);
      end while (frames.size() < 16 && env.cycle() - start < ArriveLimit);
      tb_check(frames.size() >= 16, $sformatf(
               "%s: test setup: %0d of 16 packets of P's Writes reached A", name, frames.size()));
      env.wait_cycles(500);
      for (int i = 0; i < 2; i++) begin
        bounded_create(qpn);
        if (qpn < 0) return;
        made.push_back('{qpn: '{qpn, -1}, pmtu: 0});
      end
      hold(1'b0);
      env.wait_cycles(2000);

      // CQEs of Y wait for AWREADY too, and a Modify without a row reset comes first
      hold(1'b1);
      acknowledged_writes(other, Writes);
      bounded_rts_modify(payload.qpn[0]);
      for (int i = 0; i < 2; i++) begin
        bounded_create(qpn);
        if (qpn < 0) return;
        made.push_back('{qpn: '{qpn, -1}, pmtu: 0});
      end
      hold(1'b0);

      // The new QPs run past the end of their rings
      foreach (made[i]) begin
        env.sw[1].create_qp(5, 5, qpn_b);
        made[i].qpn[1] = qpn_b;
        made[i].pmtu   = pmtu_bytes(code);
        connect_pair(env.sw[0], env.sw[1], made[i].qpn[0], qpn_b, quiet_attributes(code),
                     quiet_attributes(code));
        pairs.push_back(made[i]);
        for (int n = 0; n < 40; n++) post_op(0, made[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, made[i]);
      end
      wait_complete(name, 200000);
    endtask
  endclass

  // In each of 48 rounds B's mac_tx_tready is held low while inline Writes of A on four filler
  // QPs fill B's transmit builder with ACKs, then A sends one Write to a QP X of B, and software
  // moves B's X into ERR one cycle later than in the round before, across the Write's arrival.
  // X's ACK is then built just before, in the cycle of, or after the responder's broadcast op,
  // and one built before it waits in the responder behind the builder's full ACK queue. mac_tx
  // is released 1,500 cycles after the Modify starts. "Ordering" in the interface specification
  // (Modify into ERR or RST during traffic) has an ACK still owed at the change sent before DONE
  // or never, and the sweep must see both outcomes.
  class test_rhold_ack_build_race extends rcz_tb_error_test;
    localparam int Rounds = 48;
    localparam int Early = 30;
    localparam int Fillers = 4;
    localparam int unsigned Release = 1500;
    int unsigned lead;
    int unsigned done_at[Rounds];

    function new();
      super.new("rhold_ack_build_race");
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    function int unsigned acks_of(int round, output int unsigned last_end);
      frame_q_t frames = frames_to(1, 1'b1, pairs[Fillers+round].qpn[0]);
      int unsigned count = 0;
      last_end = 0;
      foreach (frames[i]) begin
        if (frames[i].info.opcode != OPC_ACKNOWLEDGE) continue;
        count++;
        if (frames[i].last_cycle > last_end) last_end = frames[i].last_cycle;
      end
      return count;
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = 3'd3;
      frame_q_t frames;
      int unsigned rung;
      int unsigned modify_start;
      bit finished;
      int offset;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 60, 20);
      env.axil_delay(1, 0);
      for (int i = 0; i < Fillers; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 6, 6, pair);
      for (int round = 0; round < Rounds; round++)
        setup_pair(retry_attributes(code, 1, 1), quiet_attributes(code), 4, 4, pair);
      tb_note($sformatf("%s: %0d connections up at cycle %0d", name, Fillers + Rounds, env.cycle()
              ));

      for (int round = 0; round < Rounds; round++) begin
        pair = pairs[Fillers+round];

        // The fillers' ACKs fill the builder while mac_tx is held
        env.tx_ready_gap(1, 1000);
        for (int i = 0; i < Fillers; i++) begin
          post_op(0, pairs[i], WQE_OP_WRITE, 64, 1'b1);
          ring(0, pairs[i]);
        end
        env.wait_cycles(600);

        // Round 0 measures how long X's Write takes to leave A, the others start the Modify
        // from Early cycles before that on, one cycle later each round
        env.model.allow_error(0, pair.qpn[0], WC_RETRY_EXC_ERR);
        post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
        rung = env.cycle();
        ring(0, pair);
        if (round == 0) begin
          frames = frames_to(0, 1'b1, pair.qpn[1]);
          while (frames.size() == 0 && env.cycle() - rung < 4000) begin
            env.wait_cycles(1);
            frames = frames_to(0, 1'b1, pair.qpn[1]);
          end
          if (frames.size() == 0) begin
            tb_fail($sformatf("%s: test setup: the first Write never left A", name));
            env.tx_ready_gap(1, 0);
            return;
          end
          lead   = env.cycle() - rung;
          offset = int'(lead);
        end else begin
          offset = int'(lead) - Early + round - 1;
          while (int'(env.cycle() - rung) < offset) env.wait_cycles(1);
        end
        finished = 1'b0;
        modify_start = env.cycle();
        fork
          begin
            env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_ERR, attr);
            finished = 1'b1;
          end
        join_none
        while (env.cycle() - modify_start < Release) env.wait_cycles(4);
        env.tx_ready_gap(1, 0);
        while (!finished) env.wait_cycles(4);
        done_at[round] = env.sw[1].last_status_cycle;
        tb_note($sformatf(
                "%s: round %0d, B qpn %0d into ERR from %0d cycles after the doorbell (the Write leaves after %0d), DONE read at cycle %0d, %0d after mac_tx was released",
                name,
                round,
                pair.qpn[1],
                offset,
                lead,
                done_at[round],
                int'(done_at[round]) - int'(modify_start + Release)
                ));
        env.wait_cycles(300);
        env.sw[1].drain_events();
      end
      wait_complete(name);
    endtask

    virtual function void check_final();
      int unsigned sent = 0;
      int unsigned cancelled = 0;
      int unsigned last_end;
      string outcome = "";
      super.check_final();
      for (int round = 0; round < Rounds; round++) begin
        if (acks_of(round, last_end) == 0) begin
          cancelled++;
          outcome = {outcome, "-"};
          continue;
        end
        sent++;
        outcome = {outcome, "A"};
        if (last_end > done_at[round])
          tb_fail($sformatf(
                  "%s: round %0d: an ACK of B qpn %0d ends at cycle %0d, after the Modify into ERR was read DONE at cycle %0d",
                  name,
                  round,
                  pairs[Fillers+round].qpn[1],
                  last_end,
                  done_at[round]
                  ));
      end
      tb_note($sformatf(
              "%s: %0d ACKs left before DONE, %0d were not sent (rounds %s)",
              name,
              sent,
              cancelled,
              outcome
              ));
      tb_check(sent > 0 && cancelled > 0, $sformatf(
               "%s: the sweep missed one side of the race", name));
    endfunction
  endclass

  // B's host holds the fetch of the receive WQE posted on B's QP S for 30,000 cycles, and A's
  // Send to S arrives meanwhile, so B's responder stalls its new request ops until the WQE
  // arrives ("Responder" in the architecture). The responder takes a broadcast whatever the room
  // at its outputs, and a broadcast is no request op. The commands of rsmall_ack_hold_command
  // (a Query after B's QP F went to ERR on a WQE fetch error, and a Modify of QP Q from RTS to
  // RTS) must each complete within 5,000 cycles while the fetch is held ("Modify" in the
  // interface specification).
  class test_rhold_rq_fetch_hold extends rsmall_hold_test;
    localparam int unsigned FetchHold = 30000;
    pair_t stalled;
    int fetch_hold;

    function new();
      super.new("rhold_rq_fetch_hold");
    endfunction

    // The fetch of S's next receive WQE held, then A's Send to S
    virtual task load(int index);
      rcz_sw_qp entry = env.sw[1].qps[stalled.qpn[1]];
      longint unsigned slot = entry.rq_base + longint'(RQ_WQE_BYTES) *
          longint'(entry.rq_written % entry.rq_entries());
      frame_q_t frames = frames_to(1, 1'b0, stalled.qpn[1]);
      int unsigned base = frames.size();
      int unsigned start;
      fetch_hold = env.mem_arm_read_hold(1, slot, 1, FetchHold);
      post_receives(1, stalled, 1, 256);
      start = env.cycle();
      while (env.mem_read_hold_fired(
          1, fetch_hold
      ) == 0 && env.cycle() - start < ArriveLimit)
        env.wait_cycles(16);
      tb_check(env.mem_read_hold_fired(1, fetch_hold) != 0, $sformatf(
               "%s: test setup: round %0d: the fetch of S's receive WQE was never held", name, index
               ));
      held = 1'b1;
      post_op(0, stalled, WQE_OP_SEND, 64);
      ring(0, stalled);
      do begin
        env.wait_cycles(16);
        frames = frames_to(1, 1'b0, stalled.qpn[1]);
      end while (frames.size() == base && env.cycle() - start < ArriveLimit);
      tb_check(frames.size() > base, $sformatf(
               "%s: test setup: round %0d: the Send to S never reached B", name, index));
      env.wait_cycles(300);
      tb_note($sformatf(
              "%s: round %0d: the fetch of S's receive WQE held at cycle %0d for %0d cycles, A's Send at B by cycle %0d",
              name,
              index,
              env.mem_read_hold_fired(
                  1, fetch_hold
              ),
              FetchHold,
              env.cycle()
              ));
    endtask

    // The hold ends by itself
    virtual function void release_hold();
      if (!held) return;
      held = 1'b0;
      tb_note($sformatf(
              "%s: the fetch hold ends at cycle %0d",
              name,
              env.mem_read_hold_fired(
                  1, fetch_hold
              ) + FetchHold
              ));
    endfunction

    virtual task run();
      pair_t pair;
      bit [2:0] code = 3'd3;
      host_errors_injected[1] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < 3; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, pair);
      stalled = pairs[0];
      tb_note($sformatf(
              "%s: S is B qpn %0d, Q %0d and F %0d",
              name,
              stalled.qpn[1],
              pairs[1].qpn[1],
              pairs[2].qpn[1]
              ));
      round(0, pairs[1], pairs[2]);
      round(1, pairs[1], pairs[2]);
      check_state(1, pairs[2].qpn[1], "F");
      check_state(1, pairs[1].qpn[1], "Q");
      check_state(1, stalled.qpn[1], "S");
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
