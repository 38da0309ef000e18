// Tests of context broadcasts behind starts held at the tracker

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_bcast_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // Helpers: A's write responses held until one sender's completions fill the tracker's outputs
  class rcz_tb_bcast_test extends rcz_tb_error_test;
    localparam int unsigned SenderWrites = 256;
    localparam int unsigned QuietCycles = 2000;
    localparam int unsigned BackupLimit = 30000;
    localparam int unsigned ArriveLimit = 5000;
    localparam int unsigned EventLimit = 5000;
    localparam int unsigned CommandLimit = 5000;
    localparam int unsigned ReleaseLimit = 200000;
    bit held;

    function new(string test_name);
      super.new(test_name);
    endfunction

    function qp_attr_t quiet_attributes(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    function void release_hold(string why);
      if (!held) return;
      env.mem_b_hold(0, 1'b0);
      held = 1'b0;
      tb_note($sformatf("%s: A's write responses released at cycle %0d (%s)", name, env.cycle(),
                        why));
    endfunction

    // Request frames that A sent to one QP of B
    function int unsigned requests_of(pair_t pair);
      frame_q_t frames = frames_to(0, 1'b1, pair.qpn[1]);
      int unsigned count = 0;
      foreach (frames[f]) if (frames[f].info.opcode <= OPC_READ_REQUEST) count++;
      return count;
    endfunction

    // Hold the write responses, then send inline Writes on X until A's requests stop. Only X
    // sends, so the starts that wait for the tracker's start port are X's.
    task back_up(pair_t sender);
      int unsigned start;
      int unsigned quiet_since;
      int unsigned last;
      int unsigned now;
      env.mem_b_hold(0, 1'b1);
      held = 1'b1;
      tb_note($sformatf("%s: A's write responses held at cycle %0d", name, env.cycle()));
      for (int unsigned n = 0; n < SenderWrites; n++) post_op(0, sender, WQE_OP_WRITE, 64, 1'b1);
      ring(0, sender);
      start = env.cycle();
      quiet_since = env.cycle();
      last = requests_of(sender);
      while (env.cycle() - quiet_since < QuietCycles && env.cycle() - start < BackupLimit) begin
        env.wait_cycles(64);
        now = requests_of(sender);
        if (now != last) begin
          last = now;
          quiet_since = env.cycle();
        end
      end
      tb_note($sformatf("%s: X's requests stopped at %0d of %0d by cycle %0d", name, last,
                        SenderWrites, quiet_since));
      if (last >= SenderWrites)
        tb_fail($sformatf("%s: test setup: every Write of X left A, so nothing backed up", name));
    endtask

    // Last cycle of the first request frame that reached A's QP of the pair since a cycle
    function int unsigned request_at_a(pair_t pair, int unsigned since);
      frame_q_t frames = frames_to(0, 1'b0, pair.qpn[0]);
      foreach (frames[f])
      if (frames[f].info.opcode <= OPC_READ_REQUEST && frames[f].last_cycle >= since)
        return frames[f].last_cycle;
      return 0;
    endfunction

    // A Write from B with a bad rkey, which finds a responder error on A's QP of the pair
    task bad_write(pair_t pair, output int unsigned arrived);
      rcz_sw_wqe wqe = make_wqe(1, WQE_OP_WRITE, 64, 1'b1);
      int unsigned start = env.cycle();
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(1, pair, wqe);
      ring(1, pair);
      do begin
        env.wait_cycles(16);
        arrived = request_at_a(pair, start);
      end while (arrived == 0 && env.cycle() - start < ArriveLimit);
      if (arrived == 0)
        tb_fail($sformatf("%s: test setup: the bad Write never reached A qpn %0d", name,
                          pair.qpn[0]));
      else
        tb_note($sformatf("%s: bad rkey Write reached A qpn %0d at cycle %0d", name, pair.qpn[0],
                          arrived));
    endtask
  endclass

  // A's write responses are held (BVALID low) while QP X sends 64-byte inline Writes, until their
  // CQE writes back up into the tracker, which then takes no start, so X's newest starts wait for
  // its start port. Software then moves X into ERR, which may wait for the write responses, and a
  // Write with a bad rkey from B finds a responder error on A's QP E. "Command engine" in the
  // architecture lets no owner hold a change into ERR for room at its outputs, and "Modify" in the
  // interface specification has the engine move other QPs to ERR and raise their events while a
  // Modify waits, so E's QP_ACCESS_ERR must enter A's event FIFO within 5,000 cycles while the
  // write responses stay held. Every WQE of X completes once, in SSN order, after the release.
  class test_bcast_start_modify_err extends rcz_tb_bcast_test;
    bit modified;
    int modify_qpn;

    function new();
      super.new("bcast_start_modify_err");
    endfunction

    // The model learns the change once DONE is read, as the register driver's Modify does
    function void finish_modify(bit [31:0] value);
      tb_check(cmd_status_e'(value[3:0]) == CMD_OK, $sformatf(
               "%s: Modify of X into ERR returned %s", name, cmd_status_e'(value[3:0])));
      modified = 1'b1;
      env.model.qp_state(0, modify_qpn, QPS_ERR, env.cycle());
      env.sw[0].qps[modify_qpn].state = QPS_ERR;
      tb_note($sformatf("%s: Modify of X into ERR done at cycle %0d, write responses %s", name,
                        env.cycle(), held ? "held" : "flowing"));
    endfunction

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
      pair_t victim;
      bit [2:0] code = 3'd3;
      bit [31:0] value;
      int unsigned arrived;
      int unsigned seen;
      int unsigned start;
      env.mem_fixed(1, 100, 20);
      // No ready or valid gaps, so that only the held BVALID stops A's writes
      env.mem_random(0, 0, 0, 100, 100);
      for (int i = 0; i < 2; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 8, 5, pair);
      sender = pairs[0];
      victim = pairs[1];
      tb_note($sformatf("%s: X is A qpn %0d and E A qpn %0d", name, sender.qpn[0], victim.qpn[0]));
      back_up(sender);

      // X into ERR with its starts waiting for the tracker
      modify_qpn = sender.qpn[0];
      env.model.allow_flush(0, modify_qpn);
      env.sw[0].write_cached(REG_CMD_QPN, 32'(modify_qpn));
      env.sw[0].write_cached(REG_CMD_MASK, {19'd0, MASK_STATE});
      env.sw[0].write_cached(REG_CMD_STATE, {29'd0, QPS_ERR});
      env.sw[0].write(REG_CMD_CTRL, {28'd0, CMD_MODIFY});
      tb_note($sformatf("%s: Modify of X into ERR at cycle %0d", name, env.cycle()));
      env.wait_cycles(500);
      env.sw[0].read(REG_CMD_STATUS, value);
      if (value[CMD_STATUS_DONE]) finish_modify(value);
      tb_check(!modified, $sformatf(
               "%s: test setup: the Modify of X into ERR did not wait for the write responses",
               name));

      // E's error and its event while the Modify waits
      bad_write(victim, arrived);
      if (arrived == 0) begin
        release_hold("test setup failed");
        return;
      end
      poll(EventLimit, victim.qpn[0], seen);
      if (seen != 0)
        tb_note($sformatf("%s: QP_ACCESS_ERR of E read %0d cycles after its Write arrived, %s",
                          name, seen - arrived, modified ? "Modify done" : "Modify waiting"));
      tb_check(seen != 0, $sformatf(
               "%s: no QP_ACCESS_ERR of A qpn %0d within %0d cycles while the Modify of X into ERR waits and the write responses are held",
               name, victim.qpn[0], EventLimit));

      // Released, the Modify and the event follow
      release_hold("end of the hold");
      if (seen == 0) begin
        poll(20000, victim.qpn[0], seen);
        tb_note($sformatf("%s: QP_ACCESS_ERR of E read at cycle %0d, after the release", name,
                          seen));
      end
      start = env.cycle();
      while (!modified && env.cycle() - start < 20000) begin
        env.sw[0].read(REG_CMD_STATUS, value);
        if (value[CMD_STATUS_DONE]) finish_modify(value);
        else env.wait_cycles(16);
      end
      tb_check(modified, $sformatf("%s: the Modify of X never completed", name));
      wait_complete(name, ReleaseLimit);
      check_state(0, sender.qpn[0], "X");
      check_state(0, victim.qpn[0], "E");
    endtask
  endclass

  // As bcast_start_modify_err, but X moves to ERR through the command engine's error path: B's
  // Write with a bad rkey finds a responder error on X itself while X's starts wait. "Modify" in
  // the interface specification lets no command but a Modify into ERR or RST wait for traffic,
  // so a Query of A's QP Y and then of X must each complete within 5,000 cycles while the write
  // responses stay held. Y is in RTS, and X in ERR, because every error in the command engine's
  // table applies before a command that names its QP ("Command engine" in the architecture).
  class test_bcast_start_error_query extends rcz_tb_bcast_test;
    function new();
      super.new("bcast_start_error_query");
    endfunction

    // A Query on A, failed if it is not done within CommandLimit cycles while the hold lasts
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
                          env.cycle() - start, held ? "held" : "flowing"));
      end else begin
        tb_fail($sformatf(
                "%s: %s on A not done %0d cycles after CMD_CTRL while A's write responses are held, expected it not to wait for traffic",
                name, what, CommandLimit));
        release_hold(what);
        while (!finished && env.cycle() - start < ReleaseLimit) env.wait_cycles(4);
        tb_check(finished, $sformatf("%s: %s on A not done %0d cycles after CMD_CTRL", name, what,
                                     ReleaseLimit));
        tb_note($sformatf("%s: %s on A done %0d cycles after CMD_CTRL", name, what,
                          env.cycle() - start));
      end
      state = answer;
    endtask

    virtual task run();
      pair_t pair;
      pair_t sender;
      pair_t other;
      bit [2:0] code = 3'd3;
      int unsigned arrived;
      qp_state_e state;
      env.mem_fixed(1, 100, 20);
      // No ready or valid gaps, so that only the held BVALID stops A's writes
      env.mem_random(0, 0, 0, 100, 100);
      for (int i = 0; i < 2; i++)
        setup_pair(quiet_attributes(code), quiet_attributes(code), 8, 5, pair);
      sender = pairs[0];
      other  = pairs[1];
      tb_note($sformatf("%s: X is A qpn %0d and Y A qpn %0d", name, sender.qpn[0], other.qpn[0]));
      back_up(sender);

      // X's own responder error moves it to ERR while its starts wait
      bad_write(sender, arrived);
      if (arrived == 0) begin
        release_hold("test setup failed");
        return;
      end
      env.wait_cycles(500);
      bounded_query("Query of Y after X's error", other.qpn[0], state);
      tb_check(state == QPS_RTS, $sformatf("%s: Y is %s after X's error, expected RTS", name,
                                           state.name()));
      bounded_query("Query of X after its error", sender.qpn[0], state);
      tb_check(state == QPS_ERR, $sformatf("%s: X is %s after its error, expected ERR", name,
                                           state.name()));

      // Released, every WQE of X completes once and in order
      release_hold("end of the hold");
      wait_complete(name, ReleaseLimit);
      check_state(0, sender.qpn[0], "X");
      check_state(0, other.qpn[0], "Y");
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
