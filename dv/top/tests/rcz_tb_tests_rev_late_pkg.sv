// Tests of the give-back fixes and reset marks review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_late_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;
  import rcz_tb_tests_rev_pool_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // A peer that answers a long Read slowly but steadily, while other QPs wait for pool slots.
  // QP X at PMTU 256, with its ACK timeout off, posts a 16 KiB Read, whose 64 PSNs fill the
  // window, and a Write behind it. B's host returns one read beat every 1,000 cycles
  // (+read_rate=N beats per 1,000 cycles), so B sends one 256-byte response about every
  // 4,000 cycles and every response arrives in sequence. Busy QPs keep more Writes posted than
  // the pool holds until X is done. "Ordering" in the interface specification has every
  // posted WQE complete once, so X's Read and Write must complete with SUCCESS within three
  // times the time of one pass of the Read's responses.
  class test_give_back_slow_peer extends rcz_tb_give_back_test;
    localparam int unsigned BusyQps = 24;
    localparam int unsigned BusyWrites = 200;
    localparam int unsigned BusyLow = 100;
    localparam int unsigned ReadBytes = 64 * 256;
    localparam int unsigned BeatsPerResponse = 4;
    localparam int unsigned Passes = 3;
    localparam int unsigned Slack = 40000;
    localparam int unsigned Poll = 1000;
    pair_t busy[$];

    function new();
      super.new("give_back_slow_peer");
    endfunction

    // Read Request frames a QP has sent
    function int unsigned read_requests(pair_t pair);
      frame_q_t frames = frames_to(0, 1'b1, pair.qpn[1]);
      int unsigned count = 0;
      foreach (frames[i]) if (frames[i].info.opcode == OPC_READ_REQUEST) count++;
      return count;
    endfunction

    // Read response frames a QP has received
    function int unsigned read_responses(pair_t pair);
      frame_q_t frames = frames_to(0, 1'b0, pair.qpn[0]);
      int unsigned count = 0;
      foreach (frames[i])
      if (frames[i].info.opcode inside {[OPC_READ_RESPONSE_FIRST : OPC_READ_RESPONSE_ONLY]})
        count++;
      return count;
    endfunction

    // Mean cycles between the Read responses a QP has received
    function int unsigned response_spacing(pair_t pair);
      frame_q_t frames = frames_to(0, 1'b0, pair.qpn[0]);
      int unsigned first = 0;
      int unsigned last = 0;
      int unsigned count = 0;
      foreach (frames[i])
      if (frames[i].info.opcode inside {[OPC_READ_RESPONSE_FIRST : OPC_READ_RESPONSE_ONLY]}) begin
        if (count == 0) first = frames[i].last_cycle;
        last = frames[i].last_cycle;
        count++;
      end
      return count < 2 ? 0 : (last - first) / (count - 1);
    endfunction

    // Keep every busy QP with Writes posted, so that QPs wait for slots
    task top_up_busy();
      foreach (busy[i])
        if (qp_pending(0, busy[i].qpn[0]) < BusyLow) post_writes(busy[i], BusyWrites);
    endtask

    virtual task run();
      qp_attr_t attr_busy;
      qp_attr_t attr_x = attributes(3'd1, random_psn());
      pair_t pair;
      pair_t x;
      int unsigned rate = 1;
      int unsigned gap;
      int unsigned limit;
      int unsigned start;
      int unsigned busy_low_seen;
      int value;
      if ($value$plusargs("read_rate=%d", value)) rate = value;
      gap   = BeatsPerResponse * 1000 / rate;
      limit = Passes * 64 * gap + Slack;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);

      // Busy QPs at PMTU 256 with peers that answer at once
      for (int unsigned i = 0; i < BusyQps; i++) begin
        attr_busy = attributes(3'd1, random_psn());
        attr_busy.timeout = 5'd3;
        setup_pair(attr_busy, attributes(3'd1, random_psn()), 11, 5, pair);
        busy.push_back(pair);
      end
      attr_x.timeout = 5'd0;
      setup_pair(attr_x, attributes(3'd1, random_psn()), 4, 4, x);
      note_pair(x);

      // B's host slows down, which only B's Read responses need
      env.mem_read_rate(1, rate);
      tb_note($sformatf(
              "%s: B's host returns %0d read beats per 1,000 cycles, a response every %0d cycles",
              name,
              rate,
              gap
              ));
      top_up_busy();
      env.wait_cycles(1500);
      tb_note($sformatf(
              "%s: X posts a %0d-byte Read and a Write at cycle %0d, limit %0d cycles",
              name,
              ReadBytes,
              env.cycle(),
              limit
              ));
      post_op(0, x, WQE_OP_READ, ReadBytes);
      post_op(0, x, WQE_OP_WRITE, 64, 1'b1);
      ring(0, x);

      // Other QPs wait for slots until X is done or the limit passes
      start = env.cycle();
      busy_low_seen = 0;
      while (qp_pending(
          0, x.qpn[0]
      ) > 0 && env.cycle() - start < limit) begin
        env.wait_cycles(Poll);
        top_up_busy();
        if ((env.cycle() - start) % (16 * Poll) < Poll)
          tb_note($sformatf(
                  "%s: cycle %0d, X sent %0d Read Requests and received %0d Read responses",
                  name,
                  env.cycle(),
                  read_requests(
                      x
                  ),
                  read_responses(
                      x
                  )
                  ));
      end
      tb_note($sformatf(
              "%s: X %s after %0d cycles, %0d Read Requests sent, %0d Read responses received, one every %0d cycles",
              name,
              qp_pending(
                  0, x.qpn[0]
              ) == 0 ? "done" : "not done",
              env.cycle() - start,
              read_requests(
                  x
              ),
              read_responses(
                  x
              ),
              response_spacing(
                  x
              )
              ));
      tb_check(qp_pending(0, x.qpn[0]) == 0, $sformatf(
               "%s: X's Read and Write not complete %0d cycles after they were posted, with B answering every %0d cycles",
               name,
               limit,
               response_spacing(
                   x
               )
               ));

      // Everything else drains, X included if it is stuck
      env.mem_read_rate(1, 1000);
      if (qp_pending(0, x.qpn[0]) > 0) to_state(0, x.qpn[0], QPS_ERR);
      wait_complete(name);
      expect_status(0, x, "X", 0, 2, WC_SUCCESS);
    endtask
  endclass

  // Three QPs of A, H1 to H3, each with 8,192 Writes posted in SQD, move into ERR, so their
  // flush hand-overs fill A's scheduler's job queue, and A's write responses are then held.
  // QPs V and W of A, each with 64 Writes posted in SQD, move into ERR by error events (Writes
  // with a bad rkey from B), so their hand-overs wait on the hand-over list. Once the responses
  // are released, software moves V into RST, connects it again, moves it into SQD and posts 64
  // new Writes, while W gets a Modify from ERR to ERR. After the hand-overs of H1 to H3 have
  // run, V goes back to RTS. "Ordering" in the interface specification has every WQE complete
  // once, and "QP states" gives a QP's WQEs in SQD no completion before they run, so V's new
  // Writes must complete with SUCCESS and W's with WC_WR_FLUSH_ERR, each exactly once.
  class test_handover_list_reset extends rcz_tb_review_test;
    localparam int Handovers = 3;
    localparam int unsigned HandoverWqes = 8192;
    localparam int unsigned VictimWqes = 64;
    localparam int unsigned ArriveLimit = 5000;
    localparam int unsigned ListWait = 1000;
    localparam int unsigned DrainLimit = 400000;

    function new();
      super.new("handover_list_reset");
    endfunction

    // Move a QP of A into SQD and post Writes that wait there
    task post_in_sqd(pair_t pair, qp_attr_t attr, int unsigned count);
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_SQD, attr);
      env.model.expect_event(0, EV_SQ_DRAINED, pair.qpn[0]);
      for (int unsigned n = 0; n < count; n++) post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      ring(0, pair);
    endtask

    // A Write with a bad rkey from B, which moves A's QP into ERR by an error event
    task bad_write(pair_t pair, string who);
      rcz_sw_wqe wqe = make_wqe(1, WQE_OP_WRITE, 64, 1'b1);
      int unsigned start;
      bit arrived = 1'b0;
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(1, pair, wqe);
      ring(1, pair);
      start = env.cycle();
      while (!arrived && env.cycle() - start < ArriveLimit) begin
        env.wait_cycles(16);
        arrived = frames_to(0, 1'b0, pair.qpn[0]).size() > 0;
      end
      if (!arrived)
        tb_fail($sformatf("%s: test setup: the bad Write to %s never reached A", name, who));
    endtask

    // Completions of a QP's send WQEs that the model has seen
    function int unsigned completed(pair_t pair);
      rcz_ref_qp entry = env.model.qp(0, pair.qpn[0]);
      return entry == null ? 0 : entry.send_cqes;
    endfunction

    // Error NAKs the model checked, for the capture check to find with tshark
    virtual function void check_final();
      int fd = $fopen("tb_top.pcap.naks", "w");
      if (fd == 0) begin
        tb_fail("cannot write tb_top.pcap.naks");
        return;
      end
      $fdisplay(fd, "# destination QP, PSN and NAK code of each error NAK on the wire");
      for (int side = 0; side < 2; side++)
      foreach (env.model.engines[side].error_naks[i])
      $fdisplay(fd, "%s", env.model.engines[side].error_naks[i]);
      $fclose(fd);
    endfunction

    // Check that every send WQE of a QP's present incarnation completed with one status
    function void expect_all(pair_t pair, string who, int unsigned count, bit [7:0] status);
      rcz_ref_qp   entry = env.model.qp(0, pair.qpn[0]);
      int unsigned matched = 0;
      if (entry == null) begin
        tb_fail($sformatf("%s: test error: no model QP for %s", name, who));
        return;
      end
      foreach (entry.wqes[i]) begin
        tb_check(entry.wqes[i].completed && entry.wqes[i].status == status, $sformatf(
                 "%s: %s %s ended with %s, expected %s",
                 name,
                 who,
                 entry.wqes[i].text(),
                 entry.wqes[i].completed ? status_name(
                     entry.wqes[i].status
                 ) : "no completion",
                 status_name(
                     status
                 )
                 ));
        if (entry.wqes[i].completed && entry.wqes[i].status == status) matched++;
      end
      tb_check(entry.wqes.size() == count && entry.send_cqes == count, $sformatf(
               "%s: %s has %0d WQEs and %0d send completions, expected %0d of each",
               name,
               who,
               entry.wqes.size(),
               entry.send_cqes,
               count
               ));
      tb_note($sformatf("%s: %0d WQEs of %s ended with %s", name, matched, who, status_name(status)
              ));
    endfunction

    virtual task run();
      qp_attr_t attr = attributes(3'd3, random_psn());
      qp_attr_t attr_v;
      pair_t held[Handovers];
      pair_t v;
      pair_t w;
      int unsigned start;
      int unsigned v_old_done;
      qp_state_e state;
      attr.timeout = 5'd0;
      env.mem_fixed(1, 100, 20);
      env.mem_random(0, 0, 0, 100, 100);
      foreach (held[i]) setup_pair(attr, attributes(3'd3, random_psn()), 13, 4, held[i]);
      setup_pair(attr, attributes(3'd3, random_psn()), 7, 5, v);
      setup_pair(attr, attributes(3'd3, random_psn()), 7, 5, w);
      note_pair(v);
      note_pair(w);

      // The hand-overs of H1 to H3 fill the job queue, and the flush completions back up
      foreach (held[i]) post_in_sqd(held[i], attr, HandoverWqes);
      post_in_sqd(v, attr, VictimWqes);
      post_in_sqd(w, attr, VictimWqes);
      env.wait_cycles(500);
      foreach (held[i]) env.sw[0].modify_ok(held[i].qpn[0], MASK_STATE, QPS_ERR, attr);
      env.wait_cycles(200);
      env.mem_b_hold(0, 1'b1);
      tb_note($sformatf("%s: A's write responses held at cycle %0d", name, env.cycle()));
      env.wait_cycles(3000);

      // V and W move into ERR by error events
      bad_write(v, "V");
      bad_write(w, "W");
      env.wait_cycles(500);
      env.sw[0].query(v.qpn[0], state);
      tb_check(state == QPS_ERR, $sformatf(
               "%s: test setup: V is %s, expected ERR", name, state.name()));
      env.sw[0].query(w.qpn[0], state);
      tb_check(state == QPS_ERR, $sformatf(
               "%s: test setup: W is %s, expected ERR", name, state.name()));
      env.mem_b_hold(0, 1'b0);
      tb_note($sformatf("%s: A's write responses released at cycle %0d", name, env.cycle()));
      env.wait_cycles(ListWait);
      v_old_done = completed(v);
      tb_note($sformatf(
              "%s: %0d of V's and %0d of W's first Writes complete at cycle %0d",
              name,
              v_old_done,
              completed(
                  w
              ),
              env.cycle()
              ));

      // V is reset and used again, W changes from ERR to ERR
      to_state(0, v.qpn[0], QPS_RST);
      to_state(1, v.qpn[1], QPS_RST);
      to_state(0, w.qpn[0], QPS_ERR);
      attr_v = attributes(3'd3, random_psn());
      attr_v.timeout = 5'd3;
      connect_pair(env.sw[0], env.sw[1], v.qpn[0], v.qpn[1], attr_v, attributes(3'd3, random_psn()
                   ));
      post_in_sqd(v, attr_v, VictimWqes);
      tb_note($sformatf(
              "%s: V connected again with %0d Writes posted in SQD at cycle %0d",
              name,
              VictimWqes,
              env.cycle()
              ));

      // The hand-overs of H1 to H3 run out, then V sends
      start = env.cycle();
      while (env.model.pending(
          0
      ) > VictimWqes && env.cycle() - start < DrainLimit)
        env.wait_cycles(256);
      tb_note($sformatf(
              "%s: %0d WQEs of A pending at cycle %0d, V back to RTS",
              name,
              env.model.pending(
                  0
              ),
              env.cycle()
              ));
      env.sw[0].modify_ok(v.qpn[0], MASK_STATE, QPS_RTS, attr_v);
      wait_complete(name, DrainLimit);
      expect_all(v, "V", VictimWqes, WC_SUCCESS);
      expect_all(w, "W", VictimWqes, WC_WR_FLUSH_ERR);
      foreach (held[i])
        expect_status(0, held[i], $sformatf("H%0d", i + 1), 0, HandoverWqes, WC_WR_FLUSH_ERR);
    endtask
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
