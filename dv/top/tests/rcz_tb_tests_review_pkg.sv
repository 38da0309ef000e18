// Tests of the scheduler review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_review_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_recovery_pkg::*;

  // A busy QP with its ACK timeout off sends 16-byte inline Writes, and after 200 of them
  // complete its peer goes to ERR, so the busy QP waits at its full ring for good. Another QP
  // posts eight Writes after that and must still get pool slots and complete.
  class test_review_pool_hold extends rcz_tb_recovery_test;
    function new();
      super.new("review_pool_hold");
    endfunction

    virtual task run();
      qp_attr_t attr_busy = attributes(3'd3, random_psn());
      pair_t busy;
      pair_t other;
      int indices[$];
      int unsigned start;
      int unsigned took;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_busy.timeout = 5'd0;
      setup_pair(attr_busy, attributes(3'd3, random_psn()), 10, 5, busy);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 5, 5, other);
      note_pair(busy);
      note_pair(other);

      // Small Writes of the busy QP
      for (int n = 0; n < 600; n++) post_op(0, busy, WQE_OP_WRITE, 16, 1'b1);
      ring(0, busy);
      start = env.cycle();
      while (env.model.qp(
          0, busy.qpn[0]
      ).send_cqes < 200 && env.cycle() - start < 100000)
        env.wait_cycles(16);
      tb_note($sformatf(
              "review_pool_hold: busy QP %0d has %0d completions at cycle %0d",
              busy.qpn[0],
              env.model.qp(
                  0, busy.qpn[0]
              ).send_cqes,
              env.cycle()
              ));

      // Its peer stops answering
      to_state(1, busy.qpn[1], QPS_ERR);
      env.wait_cycles(3000);

      // The other QP must complete beside it
      for (int n = 0; n < 8; n++) post_op(0, other, WQE_OP_WRITE, 64, 1'b1);
      ring(0, other);
      indices.push_back(1);
      wait_pairs("review_pool_hold other QP", 0, indices, 30000, took);

      // The busy QP flushes
      to_state(0, busy.qpn[0], QPS_ERR);
      wait_complete("review_pool_hold");
    endtask
  endclass

  // Helpers of the fetch hold review tests
  class rcz_tb_review_test extends rcz_tb_recovery_test;
    function new(string test_name);
      super.new(test_name);
    endfunction

    function longint unsigned sq_slot(int side, pair_t pair, int unsigned count);
      rcz_sw_qp entry = env.sw[side].qps[pair.qpn[side]];
      return entry.sq_base + longint'(SQ_WQE_BYTES) * longint'(count % entry.sq_entries());
    endfunction

    function rcz_ref_wqe model_wqe(int side, pair_t pair, int unsigned count);
      rcz_ref_qp entry = env.model.qp(side, pair.qpn[side]);
      if (entry == null) return null;
      foreach (entry.wqes[i]) if (entry.wqes[i].count == count) return entry.wqes[i];
      return null;
    endfunction

    // Set the status the model expects for a posted WQE
    function void predict(int side, pair_t pair, int unsigned count, bit [7:0] status);
      rcz_ref_wqe wqe = model_wqe(side, pair, count);
      if (wqe == null) begin
        tb_fail($sformatf("%s: test error: no WQE %0d on qpn %0d", name, count, pair.qpn[side]));
        return;
      end
      wqe.predicted_status = status;
      tb_note($sformatf("%s: predict %s for %s", name, status_name(status), wqe.text()));
    endfunction

    // Check the completion status of a range of send WQEs
    function void expect_status(int side, pair_t pair, string who, int unsigned first,
                                int unsigned count, bit [7:0] status);
      rcz_ref_wqe wqe;
      for (int unsigned n = first; n < first + count; n++) begin
        wqe = model_wqe(side, pair, n);
        if (wqe == null) begin
          tb_fail($sformatf("%s: test error: no WQE %0d of %s", name, n, who));
          continue;
        end
        tb_check(wqe.completed && wqe.status == status, $sformatf(
                 "%s: %s %s ended with %s, expected %s",
                 name,
                 who,
                 wqe.text(),
                 wqe.completed ? status_name(
                     wqe.status
                 ) : "no completion",
                 status_name(
                     status
                 )
                 ));
      end
    endfunction

    // Log the outcome of every send WQE of a QP
    function void note_outcomes(int side, pair_t pair, string who);
      rcz_ref_qp entry = env.model.qp(side, pair.qpn[side]);
      if (entry == null) return;
      foreach (entry.wqes[i])
      tb_note($sformatf(
              "%s: %s %s: %s at cycle %0d",
              name,
              who,
              entry.wqes[i].text(),
              entry.wqes[i].completed ? status_name(
                  entry.wqes[i].status
              ) : "no completion",
              entry.wqes[i].cqe_cycle
              ));
    endfunction

    // Count request frames a QP has sent
    function int unsigned requests_sent(int side, pair_t pair);
      frame_q_t frames = frames_to(side, 1'b1, pair.qpn[1-side]);
      int unsigned count = 0;
      foreach (frames[i]) if (frames[i].info.opcode <= OPC_READ_REQUEST) count++;
      return count;
    endfunction
  endclass

  // Two QPs at PMTU 256 whose peers stop answering, with ACK timeouts off, fetch until the
  // pool is full: A with a 256-entry SQ and 250 Writes, B 3,000 cycles later with a 64-entry
  // SQ and 32 Writes. 5,000 cycles later a third QP, C, with timeout code 3, posts eight Writes
  // and must complete. Its Writes need one fetch of eight WQEs at a 10-cycle read latency,
  // eight one-packet frames, their ACKs and eight CQE writes, a few hundred cycles, and a walk
  // that gives back the stuck QPs' unstarted slots takes at most one cycle per pool slot, 256.
  // With both timeouts off nothing else ever frees a slot, so the bound of 5,000 cycles
  // separates a few thousand cycles from never.
  class test_review_pool_two_stuck extends rcz_tb_review_test;
    localparam int unsigned FirstWrites = 250;
    localparam int unsigned SecondWrites = 32;
    localparam int unsigned HealthyWrites = 8;
    localparam int unsigned FirstSqLog = 8;
    localparam int unsigned SecondSqLog = 6;
    localparam int unsigned ReadLatency = 10;
    localparam int unsigned HealthyLimit = 5000;
    localparam int unsigned SecondWait = 3000;
    localparam int unsigned HealthyWait = 5000;

    function new();
      super.new("review_pool_two_stuck");
    endfunction

    // WQEs of a QP whose SQ entry has been read since its watch began
    function int unsigned fetched(pair_t pair, int unsigned count);
      int unsigned seen = 0;
      for (int unsigned n = 0; n < count; n++)
      if (env.mem_read_cycle(0, sq_slot(0, pair, n), 1) != 0) seen++;
      return seen;
    endfunction

    function void note_stuck(pair_t pair, string who, int unsigned posted);
      tb_note($sformatf(
              "%s: QP %s (qpn %0d) at cycle %0d: %0d of %0d WQEs read from its SQ, %0d request frames sent",
              name,
              who,
              pair.qpn[0],
              env.cycle(),
              fetched(
                  pair, posted
              ),
              posted,
              requests_sent(
                  0, pair
              )
              ));
    endfunction

    virtual task run();
      qp_attr_t attr_first = attributes(3'd1, random_psn());
      qp_attr_t attr_second = attributes(3'd1, random_psn());
      qp_attr_t attr_healthy = attributes(3'd1, random_psn());
      pair_t first;
      pair_t second;
      pair_t healthy;
      int indices[$];
      int unsigned took;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_first.timeout   = 5'd0;
      attr_second.timeout  = 5'd0;
      attr_healthy.timeout = 5'd3;
      setup_pair(attr_first, attributes(3'd1, random_psn()), FirstSqLog, 5, first);
      setup_pair(attr_second, attributes(3'd1, random_psn()), SecondSqLog, 5, second);
      setup_pair(attr_healthy, attributes(3'd1, random_psn()), 5, 5, healthy);
      note_pair(first);
      note_pair(second);
      note_pair(healthy);

      // The peers of A and B stop answering
      to_state(1, first.qpn[1], QPS_ERR);
      to_state(1, second.qpn[1], QPS_ERR);
      for (int unsigned n = 0; n < FirstWrites; n++) env.mem_watch_read(0, sq_slot(0, first, n));
      for (int unsigned n = 0; n < SecondWrites; n++) env.mem_watch_read(0, sq_slot(0, second, n));

      // A fetches with no QP waiting for slots
      for (int unsigned n = 0; n < FirstWrites; n++) post_op(0, first, WQE_OP_WRITE, 64, 1'b1);
      ring(0, first);
      env.wait_cycles(SecondWait);
      note_stuck(first, "A", FirstWrites);

      // B takes what is left
      for (int unsigned n = 0; n < SecondWrites; n++) post_op(0, second, WQE_OP_WRITE, 64, 1'b1);
      ring(0, second);
      env.wait_cycles(HealthyWait);
      note_stuck(first, "A", FirstWrites);
      note_stuck(second, "B", SecondWrites);

      // C must still get slots and complete
      tb_note($sformatf(
              "%s: QP C (qpn %0d) posts %0d Writes at cycle %0d, limit %0d cycles",
              name,
              healthy.qpn[0],
              HealthyWrites,
              env.cycle(),
              HealthyLimit
              ));
      for (int unsigned n = 0; n < HealthyWrites; n++) post_op(0, healthy, WQE_OP_WRITE, 64, 1'b1);
      ring(0, healthy);
      indices.push_back(2);
      wait_pairs("review_pool_two_stuck QP C", 0, indices, HealthyLimit, took);
      if (took == 0) note_outcomes(0, healthy, "C");

      // A and B flush
      tb_note($sformatf("%s: A and B to ERR at cycle %0d", name, env.cycle()));
      to_state(0, first.qpn[0], QPS_ERR);
      to_state(0, second.qpn[0], QPS_ERR);
      wait_complete("review_pool_two_stuck");
      expect_status(0, first, "A", 0, FirstWrites, WC_WR_FLUSH_ERR);
      expect_status(0, second, "B", 0, SecondWrites, WC_WR_FLUSH_ERR);
      expect_status(0, healthy, "C", 0, HealthyWrites, WC_SUCCESS);
    endtask
  endclass

  // Writes 0 to 3 of 16 packets fill the window with 4 to 7 fetched behind them, and their ACKs
  // are held on the link, so the ACK timeout rewinds and 0 to 7 are read again. That read
  // returns SLVERR on the beats of WQE 2 and is held, and the late ACKs complete 0 to 3 while
  // it is in flight. The row 3 variant adds SLVERR on WQE 6 and a Modify into SQD and back.
  class test_review_reread_error extends rcz_tb_review_test;
    localparam int unsigned Writes = 8;
    localparam int unsigned Packets = 16;
    localparam int unsigned ReadLatency = 100;
    localparam int unsigned ReadHold = 2000;
    localparam int unsigned FetchLimit = 3000;

    // Timer code 1 expires after 4 ticks, so it fires 4,096 to 6,144 cycles after the last
    // restart, and the wait allows twice that
    localparam int unsigned TimeoutLimit = 12288;

    bit second_error;
    int arms[$];
    int ack_hold;
    int read_hold;

    function new(string test_name = "review_reread_error");
      super.new(test_name);
    endfunction

    // First cycle A receives an ACK at or past a PSN since a cycle, 0 if none
    function int unsigned ack_cycle(pair_t pair, bit [23:0] psn, int unsigned from_cycle);
      frame_q_t received = frames_to(0, 1'b0, pair.qpn[0]);
      foreach (received[i])
      if (received[i].last_cycle >= from_cycle && received[i].info.opcode == OPC_ACKNOWLEDGE &&
          received[i].info.aeth_syndrome[6:5] == AETH_TYPE_ACK &&
          !psn_before(
              received[i].info.psn, psn
          ))
        return received[i].last_cycle;
      return 0;
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      qp_attr_t attr = default_attributes();
      rcz_ref_wqe last_of_window;
      bit [23:0] window_end;
      int unsigned start;
      int unsigned held_cycle;
      int unsigned release_cycle;
      int unsigned acked_cycle;
      int unsigned landed_cycle;
      qp_state_e state;
      string what;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 6, 6, pair);
      note_pair(pair);

      // Every frame to A is held, so the ACKs of 0 to 3 come late
      ack_hold = env.link_hold_rule(1, -1, pair.qpn[0], -1, 1, -1);
      for (int unsigned n = 0; n < Writes; n++) env.mem_watch_read(0, sq_slot(0, pair, n));
      for (int unsigned n = 0; n < Writes; n++) post_op(0, pair, WQE_OP_WRITE, Packets * pair.pmtu);
      ring(0, pair);
      last_of_window = model_wqe(0, pair, 3);
      window_end = psn_add(last_of_window.first_psn, int'(last_of_window.packets) - 1);

      // The first read of all eight WQEs
      start = env.cycle();
      while (env.mem_read_cycle(
          0, sq_slot(0, pair, Writes - 1), 1
      ) == 0 && env.cycle() - start < FetchLimit)
        env.wait_cycles(16);
      tb_note($sformatf(
              "%s: first read of WQE 0 at cycle %0d, WQE 2 at %0d, WQE 7 at %0d",
              name,
              env.mem_read_cycle(
                  0, sq_slot(0, pair, 0), 1
              ),
              env.mem_read_cycle(
                  0, sq_slot(0, pair, 2), 1
              ),
              env.mem_read_cycle(
                  0, sq_slot(0, pair, Writes - 1), 1
              )
              ));
      if (env.mem_read_cycle(0, sq_slot(0, pair, Writes - 1), 1) == 0) begin
        tb_fail($sformatf(
                "%s: test setup: WQE 7 not read within %0d cycles of the doorbell", name, FetchLimit
                ));
        return;
      end

      // Errors and a hold on the next read only
      arms.push_back(env.mem_arm_read_beats(0, sq_slot(0, pair, 2), SQ_WQE_BYTES, AXI_RESP_SLVERR));
      if (second_error) begin
        arms.push_back(env.mem_arm_read_beats(0, sq_slot(0, pair, 6), SQ_WQE_BYTES, AXI_RESP_SLVERR
                       ));
        predict(0, pair, 6, WC_HOST_ERR);
      end
      read_hold = env.mem_arm_read_hold(0, sq_slot(0, pair, 0), 1, ReadHold);

      // The timeout rewinds and 0 to 7 are read again
      start = env.cycle();
      while (env.mem_read_hold_fired(
          0, read_hold
      ) == 0 && env.cycle() - start < TimeoutLimit)
        env.wait_cycles(16);
      held_cycle = env.mem_read_hold_fired(0, read_hold);
      if (held_cycle == 0) begin
        tb_fail($sformatf(
                "%s: test setup: WQE 0 not read again within %0d cycles", name, TimeoutLimit));
        env.link_release(1, ack_hold, 1'b0);
        return;
      end
      tb_note($sformatf(
              "%s: second read of WQE 0 held at cycle %0d for %0d cycles, WQE 2 %s, %0d request frames sent",
              name,
              held_cycle,
              ReadHold,
              env.mem_error_fired(
                  0, arms[0]
              ) ? "read in error" : "not in it",
              requests_sent(
                  0, pair
              )
              ));
      if (second_error) begin
        to_state(0, pair.qpn[0], QPS_SQD);
        env.model.expect_event(0, EV_SQ_DRAINED, pair.qpn[0]);
        tb_note($sformatf(
                "%s: Modify into SQD done at cycle %0d, WQE 6 %s",
                name,
                env.cycle(),
                env.mem_error_fired(
                    0, arms[1]
                ) ? "read in error" : "not in the read"
                ));
      end

      // The late ACKs reach A while the read is held
      env.link_release(1, ack_hold, 1'b0);
      release_cycle = env.cycle();
      landed_cycle  = held_cycle + ReadHold;
      while (ack_cycle(
          pair, window_end, release_cycle
      ) == 0 && env.cycle() < landed_cycle)
        env.wait_cycles(4);
      acked_cycle = ack_cycle(pair, window_end, release_cycle);
      tb_note($sformatf(
              "%s: ACKs released at cycle %0d, ACK of PSN 0x%06x (end of WQE 3) at A at cycle %0d, read lands at %0d",
              name,
              release_cycle,
              window_end,
              acked_cycle,
              landed_cycle
              ));
      tb_check(acked_cycle != 0 && acked_cycle < landed_cycle, $sformatf(
               "%s: test setup: the ACK of WQE 3 did not reach A before the read landed", name));

      // Back to RTS once the read has landed and 0 to 3 have completed
      if (second_error) begin
        start = env.cycle();
        while ((env.cycle() < landed_cycle + 200 || qp_pending(
            0, pair.qpn[0]
        ) > Writes - 4) && env.cycle() - start < 20000)
        env.wait_cycles(16);
        env.sw[0].query(pair.qpn[0], state);
        if (state == QPS_SQD) begin
          tb_note($sformatf(
                  "%s: Modify back to RTS at cycle %0d with %0d WQEs incomplete",
                  name,
                  env.cycle(),
                  qp_pending(
                      0, pair.qpn[0]
                  )
                  ));
          env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RTS, attr);
        end else
          tb_fail($sformatf(
                  "%s: A qpn %0d left SQD for %s before the Modify back to RTS, expected SQD",
                  name,
                  pair.qpn[0],
                  state.name()
                  ));
      end
      what = name;
      wait_complete(what, 200000);
      note_outcomes(0, pair, "A");

      // Expected by "Host errors" and "Go-back-N"
      env.sw[0].query(pair.qpn[0], state);
      expect_counter(0, CNT_TIMEOUTS, 1, 1000);
      expect_status(0, pair, "A", 0, 6, WC_SUCCESS);
      if (second_error) begin
        expect_status(0, pair, "A", 6, 1, WC_HOST_ERR);
        expect_status(0, pair, "A", 7, 1, WC_WR_FLUSH_ERR);
        tb_check(state == QPS_ERR, $sformatf(
                 "%s: A qpn %0d is %s, expected ERR", name, pair.qpn[0], state.name()));

        // One count per read burst with an error beat, and WQEs 2 and 6 may share one
        expect_counter(0, CNT_HOST_RD_ERRS, 1, 2);
      end else begin
        expect_status(0, pair, "A", 6, 2, WC_SUCCESS);
        tb_check(state == QPS_RTS, $sformatf(
                 "%s: A qpn %0d is %s, expected RTS", name, pair.qpn[0], state.name()));
        expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
      end
      expect_counter(0, CNT_HOST_WR_ERRS, 0, 0);
      expect_counter(1, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    virtual function void check_final();
      foreach (arms[i])
      tb_check(env.mem_error_fired(0, arms[i]), $sformatf(
               "%s: the read error of arm %0d never fired", name, i));
    endfunction
  endclass

  // Row 3: SLVERR also on WQE 6 and a Modify into SQD and back while the read is held
  class test_review_two_read_errors extends test_review_reread_error;
    function new();
      super.new("review_two_read_errors");
      second_error = 1'b1;
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
