// Tests of the idle give-back and of broadcasts that pass waiting starts

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_four_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;
  import rcz_tb_tests_rev_pool_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // Helpers. Every QP here runs at PMTU 256 with its ACK timeout off. The tracker is stalled
  // by the CQEs of filler QPs whose starts have all reached it, so that the only starts that
  // wait for its start port afterwards are those of QP X.
  class rcz_tb_rev_four_test extends rcz_tb_give_back_test;
    localparam int unsigned FillQps = 6;
    localparam int unsigned SendLimit = 20000;
    localparam int unsigned StallCycles = 3000;
    localparam int unsigned QuietCycles = 1000;
    localparam int unsigned ReleaseLimit = 100000;
    pair_t fillers[$];
    int filler_holds[$];
    int filler_indices[$];
    pair_t x;
    int x_hold;
    bit b_held;

    function new(string test_name);
      super.new(test_name);
    endfunction

    function qp_attr_t quiet_attributes();
      qp_attr_t attr = attributes(3'd1, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    task quiet_pair(output pair_t pair);
      setup_pair(quiet_attributes(), quiet_attributes(), 6, 5, pair);
    endtask

    // Fast hosts with A's channels never idle, and room on the link for held frames
    function void plain_hosts();
      env.mem_fixed(1, 100, 20);
      env.mem_random(0, 0, 0, 100, 100);
      for (int side = 0; side < 2; side++) env.link_queue_limit(side, 1024);
    endfunction

    // X, with the ACKs from its peer held on the link, or with its peer in ERR. Releasing any
    // hold lets every held frame go, so X's peer is silenced in ERR when fillers come later.
    task make_x(bit silent_peer);
      quiet_pair(x);
      note_pair(x);
      if (silent_peer) to_state(1, x.qpn[1], QPS_ERR);
      else x_hold = env.link_hold_rule(1, OPC_ACKNOWLEDGE, x.qpn[0], -1, 1, -1);
    endtask

    // Wait until a QP has sent at least a number of request frames
    task wait_sent(pair_t pair, string who, int unsigned count);
      int unsigned start = env.cycle();
      while (requests_sent(0, pair) < count && env.cycle() - start < SendLimit) env.wait_cycles(32);
      tb_check(requests_sent(0, pair) >= count, $sformatf(
               "%s: test setup: %s sent %0d requests, expected %0d",
               name,
               who,
               requests_sent(
                   0, pair
               ),
               count
               ));
    endtask

    // Wait until a QP's requests stop, and return how many it sent
    task wait_requests_stop(pair_t pair, output int unsigned sent);
      int unsigned quiet_since = env.cycle();
      int unsigned start = env.cycle();
      int unsigned now;
      sent = requests_sent(0, pair);
      while (env.cycle() - quiet_since < QuietCycles && env.cycle() - start < SendLimit) begin
        env.wait_cycles(64);
        now = requests_sent(0, pair);
        if (now != sent) begin
          sent = now;
          quiet_since = env.cycle();
        end
      end
    endtask

    // Fillers start WQE_INFLIGHT Writes each with their ACKs held, A's write responses are
    // held, and then the ACKs go, so that their CQEs fill the tracker's outputs
    task stall_tracker();
      pair_t pair;
      int unsigned pending = 0;
      for (int unsigned i = 0; i < FillQps; i++) begin
        quiet_pair(pair);
        fillers.push_back(pair);
        filler_indices.push_back(pairs.size() - 1);
        filler_holds.push_back(env.link_hold_rule(1, OPC_ACKNOWLEDGE, pair.qpn[0], -1, 1, -1));
        post_writes(pair, env.wqe_inflight);
      end
      foreach (fillers[i]) wait_sent(fillers[i], $sformatf("filler %0d", i), env.wqe_inflight);
      env.wait_cycles(500);
      env.mem_b_hold(0, 1'b1);
      b_held = 1'b1;
      foreach (filler_holds[i]) env.link_release(1, filler_holds[i], 1'b0);
      env.wait_cycles(StallCycles);
      foreach (fillers[i]) pending += qp_pending(0, fillers[i].qpn[0]);
      tb_note($sformatf(
              "%s: A's write responses held from cycle %0d, %0d filler WQEs without a CQE",
              name,
              env.cycle() - StallCycles,
              pending
              ));
      tb_check(pending > 0, $sformatf(
               "%s: test setup: every filler CQE was written, so the tracker never stalled", name));
    endtask

    function void release_b();
      if (!b_held) return;
      env.mem_b_hold(0, 1'b0);
      b_held = 1'b0;
      tb_note($sformatf("%s: A's write responses released at cycle %0d", name, env.cycle()));
    endfunction

    // Read A's events for a while and count SQ_DRAINED of one QP
    task count_drained(int qpn, int unsigned limit, bit stop_at_first, ref int unsigned count,
                       ref int unsigned first_cycle);
      bit [31:0] value;
      int unsigned start = env.cycle();
      while (env.cycle() - start < limit) begin
        env.sw[0].read(REG_EVENT, value);
        if (value[31]) begin
          env.model.observe_event(0, event_e'(value[19:16]), int'(value[11:0]));
          if (event_e'(value[19:16]) == EV_SQ_DRAINED && int'(value[11:0]) == qpn) begin
            count++;
            if (first_cycle == 0) first_cycle = env.cycle();
            if (stop_at_first) return;
          end
        end else env.wait_cycles(32);
      end
    endtask

    // Run a Modify of A in the background while the main thread releases the write responses
    task modify_while_held(int qpn, qp_state_e state, string who);
      bit done = 1'b0;
      int unsigned start = env.cycle();
      fork
        begin
          to_state(0, qpn, state);
          done = 1'b1;
        end
      join_none
      env.wait_cycles(1000);
      tb_note($sformatf(
              "%s: Modify of %s into %s %s 1,000 cycles after CMD_CTRL with the write responses held",
              name,
              who,
              state.name(),
              done ? "done" : "waiting"
              ));
      release_b();
      while (!done && env.cycle() - start < ReleaseLimit) env.wait_cycles(16);
      tb_check(done, $sformatf("%s: Modify of %s into %s never completed", name, who, state.name()));
    endtask
  endclass

  // X has no WQE in the tracker's ring when the tracker stalls. X then starts two Writes, whose
  // requests leave while their started event waits for the tracker's start port, and whose
  // ACKs the link holds. Software moves X into SQD, which the scheduler takes while the event
  // waits. "QP states" in the interface specification raises SQ_DRAINED only once no started
  // WQE is incomplete, and exactly once per entry into SQD, so no SQ_DRAINED of X may be read
  // while its ACKs are held (4,000 cycles), and exactly one after they and the write responses
  // are released and both Writes have completed.
  class test_rfour_sqd_start_drained extends rcz_tb_rev_four_test;
    localparam int unsigned HoldCycles = 4000;

    function new();
      super.new("rfour_sqd_start_drained");
    endfunction

    virtual task run();
      qp_attr_t attr = default_attributes();
      int unsigned count = 0;
      int unsigned first_cycle = 0;
      int unsigned sqd_cycle;
      plain_hosts();
      make_x(1'b0);
      stall_tracker();

      // X's two Writes leave, their event stays at the port
      post_writes(x, 2);
      wait_sent(x, "X", 2);
      env.wait_cycles(200);
      tb_note($sformatf("%s: X sent both Writes by cycle %0d", name, env.cycle()));

      env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_SQD, attr);
      sqd_cycle = env.cycle();
      env.model.expect_event(0, EV_SQ_DRAINED, x.qpn[0]);
      tb_note($sformatf("%s: X in SQD at cycle %0d", name, sqd_cycle));
      count_drained(x.qpn[0], HoldCycles, 1'b0, count, first_cycle);
      tb_check(count == 0, $sformatf(
               "%s: SQ_DRAINED of X read at cycle %0d, %0d cycles after SQD, while both its Writes were started and their ACKs held on the link",
               name,
               first_cycle,
               first_cycle - sqd_cycle
               ));

      // Released, both Writes complete and one SQ_DRAINED follows
      release_b();
      env.link_release(1, x_hold, 1'b0);
      wait_complete(name, ReleaseLimit);
      if (count == 0) count_drained(x.qpn[0], 20000, 1'b1, count, first_cycle);
      else count_drained(x.qpn[0], 5000, 1'b0, count, first_cycle);
      tb_note($sformatf("%s: %0d SQ_DRAINED of X read, the first at cycle %0d", name, count,
                        first_cycle));
      tb_check(count == 1, $sformatf("%s: %0d SQ_DRAINED of X read, expected 1", name, count));
      expect_status(0, x, "X", 0, 2, WC_SUCCESS);
      foreach (fillers[i])
        expect_status(0, fillers[i], $sformatf("filler %0d", i), 0, env.wqe_inflight, WC_SUCCESS);
    endtask
  endclass

  // X, whose peer is in ERR and never answers, starts four Writes that reach the tracker's ring,
  // then the tracker stalls, and X posts 24 more, of which those that leave wait for the start
  // port as started events. Software moves X into ERR while the events wait, and A's write responses
  // are released 1,000 cycles later. "QP states" in the interface specification completes every
  // send WQE once, in SSN order, so all 28 complete with WR_FLUSH_ERR, in order.
  class test_rfour_err_start_ring extends rcz_tb_rev_four_test;
    localparam int unsigned RingWrites = 4;
    localparam int unsigned LateWrites = 24;

    function new(string test_name = "rfour_err_start_ring");
      super.new(test_name);
    endfunction

    // X's Writes in the ring, the stall, then X's started events at the port
    task waiting_starts();
      int unsigned sent;
      make_x(1'b1);
      post_writes(x, RingWrites);
      wait_sent(x, "X", RingWrites);
      stall_tracker();
      post_writes(x, LateWrites);
      wait_requests_stop(x, sent);
      tb_note($sformatf("%s: X sent %0d Writes after the stall, %0d of its %0d WQEs, by cycle %0d",
                        name, sent - RingWrites, sent, RingWrites + LateWrites, env.cycle()));
      tb_check(sent > RingWrites && sent < RingWrites + LateWrites, $sformatf(
               "%s: test setup: X sent %0d Writes after the stall, expected some but not all",
               name,
               sent - RingWrites
               ));
    endtask

    function void check_order(pair_t pair, string who);
      rcz_ref_qp entry = env.model.qp(0, pair.qpn[0]);
      int unsigned last = 0;
      if (entry == null) return;
      foreach (entry.wqes[i]) begin
        if (!entry.wqes[i].completed) continue;
        tb_check(entry.wqes[i].cqe_cycle >= last, $sformatf(
                 "%s: %s %s completed at cycle %0d, before an earlier WQE (cycle %0d)",
                 name,
                 who,
                 entry.wqes[i].text(),
                 entry.wqes[i].cqe_cycle,
                 last
                 ));
        last = entry.wqes[i].cqe_cycle;
      end
    endfunction

    virtual task run();
      plain_hosts();
      waiting_starts();
      modify_while_held(x.qpn[0], QPS_ERR, "X");
      wait_complete(name, ReleaseLimit);
      expect_status(0, x, "X", 0, RingWrites + LateWrites, WC_WR_FLUSH_ERR);
      check_order(x, "X");
      foreach (fillers[i])
        expect_status(0, fillers[i], $sformatf("filler %0d", i), 0, env.wqe_inflight, WC_SUCCESS);
    endtask
  endclass

  // As rfour_err_start_ring, but software moves X into RST while its started events wait, and
  // A's write responses are released 1,000 cycles later. X and its peer are connected
  // again, and X posts 8 new Writes, which must complete with SUCCESS within
  // 5,000 cycles. "Modify" in the interface specification has X start afresh in RST, so nothing
  // of the old X may complete or act on the new one ("Generations and stale events" in the
  // architecture marks the waiting events stale).
  class test_rfour_rst_start_rts extends test_rfour_err_start_ring;
    localparam int unsigned NewWrites = 8;
    localparam int unsigned NewLimit = 5000;

    function new();
      super.new("rfour_rst_start_rts");
    endfunction

    virtual task run();
      int indices[$];
      int unsigned took;
      plain_hosts();
      waiting_starts();
      modify_while_held(x.qpn[0], QPS_RST, "X");
      to_state(1, x.qpn[1], QPS_RST);
      connect_pair(env.sw[0], env.sw[1], x.qpn[0], x.qpn[1], quiet_attributes(),
                   quiet_attributes());
      tb_note($sformatf("%s: X connected again at cycle %0d", name, env.cycle()));
      foreach (pairs[i]) if (pairs[i].qpn[0] == x.qpn[0]) indices.push_back(i);
      post_writes(x, NewWrites);
      wait_pairs({name, " new X"}, 0, indices, NewLimit, took);
      wait_complete(name, ReleaseLimit);
      expect_status(0, x, "X", 0, NewWrites, WC_SUCCESS);
      check_order(x, "X");
      foreach (fillers[i])
        expect_status(0, fillers[i], $sformatf("filler %0d", i), 0, env.wqe_inflight, WC_SUCCESS);
    endtask
  endclass

  // Busy QPs keep other QPs waiting for pool slots. X, whose requests the link holds, starts
  // WQE_INFLIGHT Writes and stops at its ring with 8 more posted, and software moves it into
  // SQD. X then waits for its peer with nothing left to send for 8,000 cycles, long enough for
  // both give-backs ("WQE pool" in the architecture). The link then lets X's requests through,
  // X raises SQ_DRAINED, and software moves it back to RTS. "QP states" in the interface
  // specification has the posted WQEs that had not started wait for that return, so the 8 must
  // be read, sent and completed within 20,000 cycles, and every WQE of X completes with SUCCESS.
  class test_rfour_sqd_give_back_rts extends rcz_tb_rev_four_test;
    localparam int unsigned BusyQps = 6;
    localparam int unsigned BusyWrites = 300;
    localparam int unsigned BusyLow = 150;
    localparam int unsigned Unstarted = 8;
    localparam int unsigned WaitCycles = 8000;
    localparam int unsigned ResumeLimit = 20000;
    localparam int unsigned Poll = 1000;
    pair_t busy[$];

    function new();
      super.new("rfour_sqd_give_back_rts");
    endfunction

    task top_up_busy();
      foreach (busy[i])
        if (qp_pending(0, busy[i].qpn[0]) < BusyLow) post_writes(busy[i], BusyWrites);
    endtask

    function int unsigned busy_pending();
      int unsigned count = 0;
      foreach (busy[i]) count += qp_pending(0, busy[i].qpn[0]);
      return count;
    endfunction

    virtual task run();
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_busy;
      pair_t pair;
      int unsigned total;
      int unsigned count = 0;
      int unsigned first_cycle = 0;
      int unsigned start;
      int unsigned busy_least;
      int indices[$];
      int unsigned took;
      for (int side = 0; side < 2; side++) begin
        env.mem_fixed(side, 100, 20);
        env.link_queue_limit(side, 1024);
      end
      for (int unsigned i = 0; i < BusyQps; i++) begin
        attr_busy = attributes(3'd1, random_psn());
        attr_busy.timeout = 5'd3;
        setup_pair(attr_busy, attributes(3'd1, random_psn()), 11, 5, pair);
        busy.push_back(pair);
      end
      quiet_pair(x);
      note_pair(x);
      indices.push_back(pairs.size() - 1);
      x_hold = env.link_hold_rule(0, -1, x.qpn[1], -1, 1, -1);
      total = env.wqe_inflight + Unstarted;
      watch_sq(x, total);
      top_up_busy();
      env.wait_cycles(1500);

      // X stops at its ring, then SQD with its peer silent
      post_writes(x, total);
      wait_sent(x, "X", env.wqe_inflight);
      env.wait_cycles(200);
      env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_SQD, attr);
      env.model.expect_event(0, EV_SQ_DRAINED, x.qpn[0]);
      tb_note($sformatf("%s: X in SQD at cycle %0d with %0d requests sent", name, env.cycle(),
                        requests_sent(0, x)));
      busy_least = busy_pending();
      start = env.cycle();
      while (env.cycle() - start < WaitCycles) begin
        env.wait_cycles(Poll);
        if (busy_pending() < busy_least) busy_least = busy_pending();
        top_up_busy();
      end
      note_reads(x, "X", total);
      tb_check(busy_least > PoolSlots, $sformatf(
               "%s: test setup: only %0d busy Writes were pending, so QPs may not have waited for slots",
               name,
               busy_least
               ));

      // The peer answers, SQ_DRAINED, back to RTS
      env.link_release(0, x_hold, 1'b0);
      start = env.cycle();
      while (count == 0 && env.cycle() - start < ResumeLimit) begin
        count_drained(x.qpn[0], Poll, 1'b1, count, first_cycle);
        top_up_busy();
      end
      tb_check(count == 1, $sformatf(
               "%s: no SQ_DRAINED of X within %0d cycles of its peer answering", name, ResumeLimit));
      env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_RTS, attr);
      tb_note($sformatf("%s: X back in RTS at cycle %0d, %0d WQEs pending", name, env.cycle(),
                        qp_pending(0, x.qpn[0])));
      start = env.cycle();
      while (qp_pending(0, x.qpn[0]) > 0 && env.cycle() - start < ResumeLimit) begin
        env.wait_cycles(Poll / 4);
        top_up_busy();
      end
      note_reads(x, "X", total);
      tb_check(qp_pending(0, x.qpn[0]) == 0, $sformatf(
               "%s: %0d WQEs of X not complete %0d cycles after its return to RTS",
               name,
               qp_pending(
                   0, x.qpn[0]
               ),
               ResumeLimit
               ));
      if (qp_pending(0, x.qpn[0]) > 0) to_state(0, x.qpn[0], QPS_ERR);
      wait_complete(name, ReleaseLimit);
      expect_status(0, x, "X", 0, total, WC_SUCCESS);
    endtask
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
