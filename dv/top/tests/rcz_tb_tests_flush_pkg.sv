// Tests of flushes that meet frames still waiting in the receive path

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_flush_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // Five connections at PMTU 256, X and Y1 to Y4. Engine A's host holds AWREADY low while
  // frames for Y1 to Y4 queue up, and X goes to ERR with many WQEs to flush. After the release
  // the watchdog gives the flush and every completion a bounded time.
  class rcz_tb_flush_test extends rcz_tb_error_test;
    localparam int unsigned FlushLimit = 60000;
    localparam int unsigned SentLimit = 20000;
    pair_t x;
    pair_t y[4];
    int unsigned hold_cycle;
    int unsigned modify_cycle;
    int unsigned release_cycle;
    int unsigned done_cycle;

    function new(string test_name);
      super.new(test_name);
    endfunction

    task setup_flush_pairs();
      pair_t pair;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < 5; i++)
        setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 6, 6, pair);
      x = pairs[0];
      for (int i = 0; i < 4; i++) y[i] = pairs[i+1];
      tb_note($sformatf(
              "%s: X is A QP %0d with B QP %0d, Y1 to Y4 are A QPs %0d %0d %0d %0d",
              name,
              x.qpn[0],
              x.qpn[1],
              y[0].qpn[0],
              y[1].qpn[0],
              y[2].qpn[0],
              y[3].qpn[0]
              ));
    endtask

    // The link loses every request of one opcode from A's X
    function void lose_requests(bit [7:0] opcode);
      for (int i = 0; i < 64; i++)
      void'(env.link_rule(0, LINK_DROP, int'(opcode), x.qpn[1], -1, 1, -1));
    endfunction

    // Whole frames of one opcode to a QP that an engine sent, or took when tx is 0
    function int unsigned frame_count(int side, bit tx, int dqpn, bit [7:0] opcode);
      frame_q_t frames = frames_to(side, tx, dqpn);
      int unsigned count = 0;
      foreach (frames[i]) if (!frames[i].user[0] && frames[i].info.opcode == opcode) count++;
      return count;
    endfunction

    // Wait until count frames of one opcode have left an engine for a QP
    task wait_sent(int side, int dqpn, bit [7:0] opcode, int unsigned count, string what);
      int unsigned start = env.cycle();
      while (frame_count(
          side, 1'b1, dqpn, opcode
      ) < count) begin
        if (env.cycle() - start > SentLimit) begin
          tb_fail($sformatf(
                  "%s: %s: %0d of %0d frames left after %0d cycles",
                  name,
                  what,
                  frame_count(
                      side, 1'b1, dqpn, opcode
                  ),
                  count,
                  SentLimit
                  ));
          return;
        end
        env.wait_cycles(16);
      end
    endtask

    // Inline one-packet Writes or Sends of 16 to 64 bytes, then the doorbell
    task post_small(int side, pair_t pair, bit [7:0] opcode, int count);
      for (int i = 0; i < count; i++) post_op(side, pair, opcode, rng.range(16, 64), 1'b1);
      ring(side, pair);
    endtask

    // B gets 16 credits on each Y from the ACK of one Write, so no Send waits for the LSN
    task give_credits();
      for (int i = 0; i < 4; i++) post_small(1, y[i], WQE_OP_WRITE, 1);
      wait_complete({name, " credit Writes"});
    endtask

    function void hold_host();
      env.mem_aw_hold(0, 1'b1);
      hold_cycle = env.cycle();
      tb_note($sformatf("%s: A's host holds AWREADY low from cycle %0d", name, hold_cycle));
    endfunction

    // From the release on, the watchdog bounds the wait for every completion
    function void release_host();
      env.mem_aw_hold(0, 1'b0);
      release_cycle = env.cycle();
      env.set_timeout(release_cycle + FlushLimit);
      tb_note($sformatf(
              "%s: AWREADY released at cycle %0d, watchdog at cycle %0d",
              name,
              release_cycle,
              release_cycle + FlushLimit
              ));
    endfunction

    // Write the Modify's inputs ahead, so that starting it writes CMD_CTRL alone
    task prepare_modify();
      env.sw[0].write_cached(REG_CMD_QPN, 32'(x.qpn[0]));
      env.sw[0].write_cached(REG_CMD_MASK, {19'd0, MASK_STATE});
      env.sw[0].write_cached(REG_CMD_STATE, {29'd0, QPS_ERR});
    endtask

    // Modify X into ERR and release AWREADY 200 cycles after the CMD_CTRL write
    task modify_and_release();
      qp_attr_t attr = default_attributes();
      fork
        begin
          modify_cycle = env.cycle();
          tb_note($sformatf(
                  "%s: Modify of A QP %0d into ERR at cycle %0d", name, x.qpn[0], modify_cycle));
          env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_ERR, attr);
          done_cycle = env.cycle();
          tb_note($sformatf("%s: Modify done at cycle %0d", name, done_cycle));
        end
        begin
          env.wait_cycles(200);
          release_host();
        end
      join
    endtask

    // Wait for every completion, then give the finish the usual time
    task wait_flushed();
      wait_complete(name);
      env.set_timeout(env.cycle() + 1000000);
    endtask

    // Every WQE of one QP completed with one status, in the model's WQE order
    function void expect_status(int side, pair_t pair, string label, bit receive_queue,
                                bit [7:0] status, int unsigned count);
      rcz_ref_qp entry = env.model.qp(side, pair.qpn[side]);
      int unsigned total;
      int unsigned wrong = 0;
      bit [7:0] seen;
      bit completed;
      string where = $sformatf(
          "%s: %s %s QP %0d %s WQE",
          name,
          side == 0 ? "A" : "B",
          label,
          pair.qpn[side],
          receive_queue ? "receive" : "send"
      );
      if (entry == null) begin
        tb_fail({where, "s: QP not in the model"});
        return;
      end
      total = receive_queue ? entry.receives.size() : entry.wqes.size();
      tb_check(total == count, $sformatf("%ss: %0d posted, expected %0d", where, total, count));
      for (int unsigned i = 0; i < total; i++) begin
        completed = receive_queue ? entry.receives[i].completed : entry.wqes[i].completed;
        seen = receive_queue ? entry.receives[i].status : entry.wqes[i].status;
        if (completed && seen == status) continue;
        wrong++;
        if (wrong <= 2)
          tb_fail($sformatf(
                  "%s %0d: %s, expected %s",
                  where,
                  i,
                  completed ? status_name(
                      seen
                  ) : "no CQE",
                  status_name(
                      status
                  )
                  ));
      end
      if (wrong == 0)
        tb_note($sformatf("%ss: %0d of %0d %s", where, total, count, status_name(status)));
      else tb_fail($sformatf("%ss: %0d of %0d not %s", where, wrong, total, status_name(status)));
    endfunction

    // CQEs still owed on the five connections
    function string owed_text();
      string text = "";
      rcz_ref_qp entry;
      for (int i = 0; i < 5 && i < pairs.size(); i++) begin
        for (int side = 0; side < 2; side++) begin
          entry = env.model.qp(side, pairs[i].qpn[side]);
          if (entry == null || (entry.send_cqes == entry.wqes.size() &&
                                entry.receive_cqes == entry.receives.size()))
            continue;
          text = {
            text,
            $sformatf(
                " [%s %s QP %0d: %0d of %0d send CQEs, %0d of %0d receive CQEs]",
                side == 0 ? "A" : "B",
                i == 0 ? "X" : $sformatf(
                    "Y%0d", i
                ),
                entry.qpn,
                entry.send_cqes,
                entry.wqes.size(),
                entry.receive_cqes,
                entry.receives.size()
            )
          };
        end
      end
      return text == "" ? " none" : text;
    endfunction

    // Cycle of the last CQE software read on engine A
    function int unsigned last_cqe_cycle();
      int unsigned last = 0;
      foreach (env.sw[0].qps[qpn])
      if (env.sw[0].qps[qpn].last_cqe_cycle > last) last = env.sw[0].qps[qpn].last_cqe_cycle;
      return last;
    endfunction

    virtual function void report_hang();
      frame_q_t sent = env.tx_log(0);
      frame_q_t received = env.rx_log(0);
      if (modify_cycle != 0 && done_cycle == 0)
        tb_fail($sformatf(
                "%s: the Modify of A QP %0d (X) into ERR, written at cycle %0d, has not completed %0d cycles after AWREADY rose at cycle %0d",
                name,
                x.qpn[0],
                modify_cycle,
                env.cycle() - release_cycle,
                release_cycle
                ));
      if (release_cycle != 0)
        tb_fail($sformatf(
                "%s: CQEs missing %0d cycles after AWREADY rose:%s",
                name,
                env.cycle() - release_cycle,
                owed_text()
                ));
      tb_note($sformatf(
              "%s: engine A's last CQE read at cycle %0d, last frame sent at cycle %0d, last frame taken at cycle %0d, %0d frames of B not taken",
              name,
              last_cqe_cycle(),
              sent.size() > 0 ? sent[sent.size()-1].last_cycle : 0,
              received.size() > 0 ? received[received.size()-1].last_cycle : 0,
              env.tx_frames(
                  1
              ) - env.rx_frames(
                  0
              )
              ));
    endfunction
  endclass

  // Send side: X's eight Writes are lost, Y1 to Y4's Writes are acknowledged while their CQEs
  // cannot be written, then X is modified into ERR
  class test_flush_wait_send extends rcz_tb_flush_test;
    function new();
      super.new("flush_wait_send");
    endfunction

    virtual task run();
      int unsigned lost;
      int unsigned acks_sent = 0;
      int unsigned acks_taken = 0;
      int unsigned cqes = 0;
      setup_flush_pairs();
      prepare_modify();

      // X's Writes stay in flight
      lose_requests(OPC_WRITE_ONLY);
      post_small(0, x, WQE_OP_WRITE, 8);
      wait_sent(0, x.qpn[1], OPC_WRITE_ONLY, 8, "X's Writes");
      lost = env.link_count(0, LINK_DROP, int'(OPC_WRITE_ONLY), x.qpn[1], -1);
      tb_check(lost == 8, $sformatf("%s: %0d of X's Writes lost, expected 8", name, lost));

      // Y1 to Y4 are acknowledged while their CQEs wait for AWREADY
      hold_host();
      for (int i = 0; i < 4; i++) post_small(0, y[i], WQE_OP_WRITE, 16);
      env.wait_cycles(1500);
      for (int i = 0; i < 4; i++) begin
        acks_sent += frame_count(1, 1'b1, y[i].qpn[0], OPC_ACKNOWLEDGE);
        acks_taken += frame_count(0, 1'b0, y[i].qpn[0], OPC_ACKNOWLEDGE);
        cqes += env.model.qp(0, y[i].qpn[0]).send_cqes;
      end
      tb_note($sformatf(
              "%s: %0d ACKs for Y1 to Y4 sent by B, %0d taken by A, %0d of their CQEs read",
              name,
              acks_sent,
              acks_taken,
              cqes
              ));

      modify_and_release();
      wait_flushed();
      expect_status(0, x, "X", 1'b0, WC_WR_FLUSH_ERR, 8);
      for (int i = 0; i < 4; i++)
        expect_status(0, y[i], $sformatf("Y%0d", i + 1), 1'b0, WC_SUCCESS, 16);
      check_state(0, x.qpn[0], "X after the flush");
    endtask
  endclass

  // Receive side: B's Sends to Y1 to Y4 queue at A while their payloads cannot be written,
  // then X, with eight receive WQEs posted, is modified into ERR
  class test_flush_wait_recv extends rcz_tb_flush_test;
    function new();
      super.new("flush_wait_recv");
    endfunction

    virtual task run();
      int unsigned sends_sent = 0;
      int unsigned sends_taken = 0;
      int unsigned cqes = 0;
      setup_flush_pairs();
      prepare_modify();
      post_receives(0, x, 8, 64);
      for (int i = 0; i < 4; i++) post_receives(0, y[i], 16, 64);
      give_credits();

      // The Sends queue at A behind the held write address channel
      hold_host();
      for (int i = 0; i < 4; i++) post_small(1, y[i], WQE_OP_SEND, 16);
      env.wait_cycles(1500);
      for (int i = 0; i < 4; i++) begin
        sends_sent += frame_count(1, 1'b1, y[i].qpn[0], OPC_SEND_ONLY);
        sends_taken += frame_count(0, 1'b0, y[i].qpn[0], OPC_SEND_ONLY);
        cqes += env.model.qp(0, y[i].qpn[0]).receive_cqes;
      end
      tb_note($sformatf(
              "%s: %0d Sends to Y1 to Y4 sent by B, %0d taken by A, %0d of their CQEs read",
              name,
              sends_sent,
              sends_taken,
              cqes
              ));

      modify_and_release();
      wait_flushed();
      expect_status(0, x, "X", 1'b1, WC_WR_FLUSH_ERR, 8);
      for (int i = 0; i < 4; i++) begin
        expect_status(0, y[i], $sformatf("Y%0d", i + 1), 1'b1, WC_SUCCESS, 16);
        expect_status(1, y[i], $sformatf("Y%0d", i + 1), 1'b0, WC_SUCCESS, 17);
      end
      check_state(0, x.qpn[0], "X after the flush");
    endtask
  endclass

  // A responder error instead of a command: B's Write with a bad rkey reaches X behind the
  // Sends to Y1 and Y2 and ahead of those to Y3 and Y4, while X has eight Writes in flight and
  // 16 receive WQEs posted
  class test_flush_wait_error extends rcz_tb_flush_test;
    function new();
      super.new("flush_wait_error");
    endfunction

    virtual task run();
      rcz_sw_wqe   wqe;
      rcz_ref_wqe  bad;
      int unsigned lost;
      setup_flush_pairs();
      post_receives(0, x, 16, 64);
      for (int i = 0; i < 4; i++) post_receives(0, y[i], 16, 64);
      give_credits();

      // X's Writes stay in flight
      lose_requests(OPC_WRITE_ONLY);
      post_small(0, x, WQE_OP_WRITE, 8);
      wait_sent(0, x.qpn[1], OPC_WRITE_ONLY, 8, "X's Writes");
      lost = env.link_count(0, LINK_DROP, int'(OPC_WRITE_ONLY), x.qpn[1], -1);
      tb_check(lost == 8, $sformatf("%s: %0d of X's Writes lost, expected 8", name, lost));

      // Sends to Y1 and Y2, the bad Write to X, then Sends to Y3 and Y4, in that wire order
      hold_host();
      for (int i = 0; i < 2; i++) post_small(1, y[i], WQE_OP_SEND, 16);
      for (int i = 0; i < 2; i++)
        wait_sent(1, y[i].qpn[0], OPC_SEND_ONLY, 16, "Sends to Y1 and Y2");
      wqe = make_wqe(1, WQE_OP_WRITE, rng.range(16, 64), 1'b1);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(1, x, wqe);
      ring(1, x);
      bad = model_wqe(1, x, 0);
      tb_check(bad != null && bad.predicted_status == WC_REM_ACCESS_ERR, $sformatf(
               "%s: the model does not predict REM_ACCESS_ERR for the bad rkey", name));
      wait_sent(1, x.qpn[0], OPC_WRITE_ONLY, 1, "the bad Write to X");
      for (int i = 2; i < 4; i++) post_small(1, y[i], WQE_OP_SEND, 16);
      for (int i = 2; i < 4; i++)
        wait_sent(1, y[i].qpn[0], OPC_SEND_ONLY, 16, "Sends to Y3 and Y4");
      env.wait_cycles(1500);
      note_arrivals();

      release_host();
      wait_flushed();
      expect_status(0, x, "X", 1'b0, WC_WR_FLUSH_ERR, 8);
      expect_status(0, x, "X", 1'b1, WC_WR_FLUSH_ERR, 16);
      expect_status(1, x, "X", 1'b0, WC_REM_ACCESS_ERR, 1);
      for (int i = 0; i < 4; i++) begin
        expect_status(0, y[i], $sformatf("Y%0d", i + 1), 1'b1, WC_SUCCESS, 16);
        expect_status(1, y[i], $sformatf("Y%0d", i + 1), 1'b0, WC_SUCCESS, 17);
      end
      check_state(0, x.qpn[0], "X after the error");
      check_state(1, x.qpn[1], "X's peer after the error NAK");
    endtask

    // Sends that A took before and after the bad Write
    function void note_arrivals();
      frame_q_t frames = env.rx_log(0);
      int unsigned earlier = 0;
      int unsigned later = 0;
      bit seen = 1'b0;
      foreach (frames[i]) begin
        if (!frames[i].info.is_roce) continue;
        if (int'(frames[i].info.dqpn) == x.qpn[0] && frames[i].info.opcode == OPC_WRITE_ONLY)
          seen = 1'b1;
        else if (frames[i].info.opcode == OPC_SEND_ONLY && seen) later++;
        else if (frames[i].info.opcode == OPC_SEND_ONLY) earlier++;
      end
      tb_note($sformatf(
              "%s: A took %0d Sends, the bad Write to X%s, then %0d Sends, before the release",
              name,
              earlier,
              seen ? "" : " (not yet)",
              later
              ));
    endfunction

    virtual function void report_hang();
      frame_q_t frames = frames_to(0, 1'b1, x.qpn[1]);
      int unsigned nak_cycle = 0;
      super.report_hang();
      foreach (frames[i])
      if (frames[i].info.opcode == OPC_ACKNOWLEDGE && frames[i].info.aeth_syndrome[6:5] == AETH_TYPE_NAK)
        nak_cycle = frames[i].last_cycle;
      tb_note($sformatf(
              "%s: X's remote access error NAK left A at cycle %0d%s",
              name,
              nak_cycle,
              nak_cycle == 0 ? " (never)" : ""
              ));
    endfunction

    virtual function void check_final();
      int unsigned naks = naks_to(0, x.qpn[1], AETH_TYPE_NAK, int'(NAK_REMOTE_ACCESS));
      super.check_final();
      tb_check(naks == 1, $sformatf(
               "%s: %0d remote access error NAKs from X, expected 1", name, naks));
    endfunction
  endclass

  // X has 1,000 posted Writes whose requests never reach B. Its flush from a first Modify into
  // ERR is held up by AWREADY while ACKs of Y1 to Y4 wait behind it, and software then modifies
  // X from ERR to ERR.
  class test_flush_err_to_err extends rcz_tb_flush_test;
    localparam int unsigned Posted = 1000;
    int request_hold;
    int unsigned first_done_cycle;

    function new();
      super.new("flush_err_to_err");
    endfunction

    virtual task run();
      pair_t pair;
      int unsigned flushed;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 10, 6, pair);
      for (int i = 0; i < 4; i++)
        setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 6, 6, pair);
      x = pairs[0];
      for (int i = 0; i < 4; i++) y[i] = pairs[i+1];
      tb_note($sformatf(
              "%s: X is A QP %0d with a 1,024-entry SQ, Y1 to Y4 are A QPs %0d %0d %0d %0d",
              name,
              x.qpn[0],
              y[0].qpn[0],
              y[1].qpn[0],
              y[2].qpn[0],
              y[3].qpn[0]
              ));
      prepare_modify();

      // Hold every request of X on the link
      request_hold = env.link_hold_rule(0, -1, x.qpn[1], -1, 1, -1);
      post_small(0, x, WQE_OP_WRITE, Posted);
      wait_sent(0, x.qpn[1], OPC_WRITE_ONLY, 16, "X's first Writes");

      // First Modify, with the ACKs of Y1 to Y4 backed up
      hold_host();
      for (int i = 0; i < 4; i++) post_small(0, y[i], WQE_OP_WRITE, 16);
      env.wait_cycles(1500);
      modify_and_release();
      first_done_cycle = done_cycle;

      // Hold the flush's CQEs and back up more ACKs
      hold_host();
      for (int i = 0; i < 4; i++) post_small(0, y[i], WQE_OP_WRITE, 16);
      env.wait_cycles(1500);
      flushed = env.model.qp(0, x.qpn[0]).send_cqes;
      tb_note(
          $sformatf(
          "%s: %0d of X's %0d CQEs read before the Modify from ERR to ERR", name, flushed, Posted));
      tb_check(flushed < Posted, $sformatf(
               "%s: test error: X's flush ended before the Modify from ERR to ERR", name));
      modify_and_release();
      wait_flushed();
      env.link_release(0, request_hold, 1'b1);

      expect_status(0, x, "X", 1'b0, WC_WR_FLUSH_ERR, Posted);
      for (int i = 0; i < 4; i++)
        expect_status(0, y[i], $sformatf("Y%0d", i + 1), 1'b0, WC_SUCCESS, 32);
      check_state(0, x.qpn[0], "X after the second flush");
    endtask

    virtual function void check_final();
      string key = env.model.event_key(EV_CMD_DONE, x.qpn[0]);
      int seen = env.model.engines[0].observed_events.exists(
          key
      ) ? env.model.engines[0].observed_events[key] : 0;
      super.check_final();
      tb_check(seen == 2, $sformatf(
               "%s: %0d CMD_DONE events for X, expected 2 (two Modifies into ERR)", name, seen));
    endfunction
  endclass

  // Sixteen 4 KiB Reads of X at PMTU 1,024 have their responses in A's receive path behind
  // ACKs of Y1 to Y4 while AWREADY is low. W1 and W2 fill the WQE pool and Z waits for slots
  // when X is modified into ERR. No byte of X's responses may land outside X's own buffers.
  class test_flush_read_slot extends rcz_tb_flush_test;
    localparam int unsigned Reads = 16;
    localparam int unsigned ReadLength = 4096;
    localparam int unsigned W1Writes = 300;
    localparam int unsigned W2Writes = 32;
    localparam int unsigned ZWrites = 16;
    localparam int unsigned IdleLimit = 20000;
    pair_t w1;
    pair_t w2;
    pair_t z;
    int response_hold;
    int w1_hold;
    int w2_hold;
    int unsigned guarded_bytes;

    function new();
      super.new("flush_read_slot");
    endfunction

    function qp_attr_t no_timer(bit [2:0] pmtu);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout = 5'd0;
      return attr;
    endfunction

    // Non-inline Writes whose source buffers join the memory comparison
    task post_guarded(pair_t pair, int count);
      rcz_sw_wqe wqe;
      for (int i = 0; i < count; i++) begin
        wqe = make_wqe(0, WQE_OP_WRITE, ReadLength);
        env.model.engines[0].add_target(wqe.local_address, longint'(ReadLength));
        guarded_bytes += ReadLength;
        post(0, pair, wqe);
      end
      ring(0, pair);
    endtask

    virtual task run();
      pair_t pair;
      longint unsigned z_first;
      int unsigned z_fetch;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(no_timer(3'd3), no_timer(3'd3), 6, 6, pair);
      for (int i = 0; i < 4; i++)
        setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 6, 6, pair);
      setup_pair(no_timer(3'd1), no_timer(3'd1), 10, 6, pair);
      setup_pair(no_timer(3'd5), no_timer(3'd5), 6, 6, pair);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 6, 6, pair);
      x  = pairs[0];
      w1 = pairs[5];
      w2 = pairs[6];
      z  = pairs[7];
      for (int i = 0; i < 4; i++) y[i] = pairs[i+1];
      tb_note($sformatf(
              "%s: X is A QP %0d, Y1 to Y4 are A QPs %0d %0d %0d %0d, W1 %0d, W2 %0d, Z %0d",
              name,
              x.qpn[0],
              y[0].qpn[0],
              y[1].qpn[0],
              y[2].qpn[0],
              y[3].qpn[0],
              w1.qpn[0],
              w2.qpn[0],
              z.qpn[0]
              ));
      prepare_modify();

      // X's Reads are answered, and the link holds the responses
      response_hold = env.link_hold_rule(1, -1, x.qpn[0], -1, 1, -1);
      for (int i = 0; i < int'(Reads); i++) post_op(0, x, WQE_OP_READ, ReadLength);
      ring(0, x);
      wait_sent(1, x.qpn[0], OPC_READ_RESPONSE_LAST, Reads, "B's Read responses to X");

      // ACKs of Y1 to Y4 back up behind the held write address channel
      hold_host();
      for (int i = 0; i < 4; i++) post_small(0, y[i], WQE_OP_WRITE, 16);
      env.wait_cycles(1500);

      // W1 and W2 fill the pool with requests the link holds, then Z waits for a slot. W2's
      // Writes are one packet each, so the link holds 32 frames, below its queue limit.
      w1_hold = env.link_hold_rule(0, -1, w1.qpn[1], -1, 1, -1);
      w2_hold = env.link_hold_rule(0, -1, w2.qpn[1], -1, 1, -1);
      post_small(0, w1, WQE_OP_WRITE, W1Writes);
      post_guarded(w2, W2Writes);
      env.wait_cycles(3000);
      z_first = sq_slot(0, z, next_count(0, z));
      env.mem_watch_read(0, z_first);
      post_guarded(z, ZWrites);
      env.wait_cycles(1000);
      tb_note($sformatf(
              "%s: Z's first WQE %s before X's responses are let go",
              name,
              env.mem_read_cycle(
                  0, z_first, 1
              ) == 0 ? "not fetched" : "fetched"
              ));

      // X's responses reach A behind the ACKs
      env.link_release(1, response_hold, 1'b0);
      env.wait_cycles(500);

      // Modify X into ERR and let AWREADY rise 1,000 cycles later. No frame reaches A after
      // X's responses, and the Modify must complete before the link lets W1 and W2 go.
      fork
        begin
          modify_cycle = env.cycle();
          tb_note($sformatf(
                  "%s: Modify of A QP %0d into ERR at cycle %0d", name, x.qpn[0], modify_cycle));
          env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_ERR, default_attributes());
          done_cycle = env.cycle();
          tb_note($sformatf("%s: Modify done at cycle %0d", name, done_cycle));
        end
        begin
          env.wait_cycles(1000);
          release_host();
          while (done_cycle == 0 && env.cycle() - release_cycle < IdleLimit) env.wait_cycles(64);
          if (done_cycle == 0)
            tb_fail($sformatf(
                    "%s: the Modify of X into ERR has not completed %0d cycles after AWREADY rose, A having taken its last frame at cycle %0d",
                    name,
                    IdleLimit,
                    last_taken_cycle()
                    ));

          // W1 and W2 finish once the link lets their requests go
          tb_note($sformatf(
                  "%s: the link lets the requests of W1 and W2 go at cycle %0d", name, env.cycle()
                  ));
          env.link_release(0, w1_hold, 1'b0);
          env.link_release(0, w2_hold, 1'b0);
          env.set_timeout(env.cycle() + FlushLimit);
        end
      join
      z_fetch = env.mem_read_cycle(0, z_first, 1);
      if (z_fetch > modify_cycle)
        tb_note($sformatf(
                "%s: Z's first WQE fetched at cycle %0d, %0d cycles after the Modify",
                name,
                z_fetch,
                z_fetch - modify_cycle
                ));
      else
        tb_note($sformatf(
                "%s: Z's first WQE fetched %s",
                name,
                z_fetch == 0 ? "only after the link let W1 and W2 go" : "before the Modify"
                ));
      wait_flushed();

      check_reads();
      for (int i = 0; i < 4; i++)
        expect_status(0, y[i], $sformatf("Y%0d", i + 1), 1'b0, WC_SUCCESS, 16);
      expect_status(0, w1, "W1", 1'b0, WC_SUCCESS, W1Writes);
      expect_status(0, w2, "W2", 1'b0, WC_SUCCESS, W2Writes);
      expect_status(0, z, "Z", 1'b0, WC_SUCCESS, ZWrites);
      tb_note($sformatf(
              "%s: %0d bytes of W2's and Z's source buffers join the memory comparison",
              name,
              guarded_bytes
              ));
      check_state(0, x.qpn[0], "X after the flush");
    endtask

    function int unsigned last_taken_cycle();
      frame_q_t received = env.rx_log(0);
      return received.size() > 0 ? received[received.size()-1].last_cycle : 0;
    endfunction

    // X's Reads end with a success prefix and flushes, every one once
    function void check_reads();
      rcz_ref_qp   entry = env.model.qp(0, x.qpn[0]);
      int unsigned successes = 0;
      int unsigned flushes = 0;
      foreach (entry.wqes[i]) begin
        if (!entry.wqes[i].completed) continue;
        if (entry.wqes[i].status == WC_SUCCESS) successes++;
        else if (entry.wqes[i].status == WC_WR_FLUSH_ERR) flushes++;
        else
          tb_fail($sformatf(
                  "%s: X's Read %0d: %s, expected WR_FLUSH_ERR or SUCCESS",
                  name,
                  i,
                  status_name(
                      entry.wqes[i].status
                  )
                  ));
      end
      tb_check(entry.wqes.size() == Reads && successes + flushes == Reads, $sformatf(
               "%s: X has %0d Reads, %0d SUCCESS and %0d WR_FLUSH_ERR, expected %0d in all",
               name,
               entry.wqes.size(),
               successes,
               flushes,
               Reads
               ));
      tb_note($sformatf("%s: X's Reads: %0d SUCCESS, %0d WR_FLUSH_ERR", name, successes, flushes));
    endfunction
  endclass

  // X has eight Writes that the link loses, retry_cnt 0 and timeout code 1, and is modified
  // into ERR shortly before its ACK timer can expire, while ACKs of Y1 to Y4 wait behind a
  // held AWREADY. The hold lasts past the latest expiry the timer could have had.
  class test_flush_timer_expiry extends rcz_tb_flush_test;
    // Code 1 expires 4 ticks of 1,024 cycles after the timer starts, and no earlier than the
    // doorbell. The release comes after the latest expiry of a timer started by then.
    localparam int unsigned ModifyAfter = 3600;
    localparam int unsigned ReleaseAfter = 8000;
    int unsigned doorbell_cycle;

    function new();
      super.new("flush_timer_expiry");
    endfunction

    task wait_until(int unsigned target);
      if (env.cycle() > target)
        tb_fail($sformatf("%s: test error: cycle %0d already past %0d", name, env.cycle(), target));
      else env.wait_cycles(target - env.cycle());
    endtask

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      int unsigned lost;
      bit [31:0] timeouts;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a = retry_attributes(3'd1, 0, 0);
      attr_b = attributes(3'd1, random_psn());
      setup_pair(attr_a, attr_b, 6, 6, pair);
      for (int i = 0; i < 4; i++)
        setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 6, 6, pair);
      x = pairs[0];
      for (int i = 0; i < 4; i++) y[i] = pairs[i+1];
      tb_note($sformatf(
              "%s: X is A QP %0d with timeout code 1 and retry_cnt 0, Y1 to Y4 are A QPs %0d %0d %0d %0d",
              name,
              x.qpn[0],
              y[0].qpn[0],
              y[1].qpn[0],
              y[2].qpn[0],
              y[3].qpn[0]
              ));
      prepare_modify();
      expect_counter(0, CNT_TIMEOUTS, 0, 0);

      // X's Writes are lost
      lose_requests(OPC_WRITE_ONLY);
      doorbell_cycle = env.cycle();
      post_small(0, x, WQE_OP_WRITE, 8);
      wait_sent(0, x.qpn[1], OPC_WRITE_ONLY, 8, "X's Writes");
      lost = env.link_count(0, LINK_DROP, int'(OPC_WRITE_ONLY), x.qpn[1], -1);
      tb_check(lost == 8, $sformatf("%s: %0d of X's Writes lost, expected 8", name, lost));

      // ACKs of Y1 to Y4 back up behind the held write address channel
      hold_host();
      for (int i = 0; i < 4; i++) post_small(0, y[i], WQE_OP_WRITE, 16);
      wait_until(doorbell_cycle + ModifyAfter);
      env.sw[0].read_counter(CNT_TIMEOUTS, timeouts);
      tb_check(timeouts == 0 && env.model.qp(0, x.qpn[0]).send_cqes == 0, $sformatf(
               "%s: test error: X's timer expired before the Modify (TIMEOUTS %0d, %0d CQEs)",
               name,
               timeouts,
               env.model.qp(
                   0, x.qpn[0]
               ).send_cqes
               ));

      fork
        begin
          modify_cycle = env.cycle();
          tb_note($sformatf(
                  "%s: Modify of A QP %0d into ERR at cycle %0d, %0d cycles after the doorbell",
                  name,
                  x.qpn[0],
                  modify_cycle,
                  modify_cycle - doorbell_cycle
                  ));
          env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_ERR, default_attributes());
          done_cycle = env.cycle();
          tb_note($sformatf("%s: Modify done at cycle %0d", name, done_cycle));
        end
        begin
          wait_until(doorbell_cycle + ReleaseAfter);
          release_host();
        end
      join
      wait_flushed();

      expect_status(0, x, "X", 1'b0, WC_WR_FLUSH_ERR, 8);
      for (int i = 0; i < 4; i++)
        expect_status(0, y[i], $sformatf("Y%0d", i + 1), 1'b0, WC_SUCCESS, 16);
      check_state(0, x.qpn[0], "X after the flush");
    endtask

    virtual function void check_final();
      string key = env.model.event_key(EV_QP_ERR, x.qpn[0]);
      int seen = env.model.engines[0].observed_events.exists(
          key
      ) ? env.model.engines[0].observed_events[key] : 0;
      super.check_final();
      tb_check(seen == 0, $sformatf("%s: %0d QP_ERR events for X, expected none", name, seen));
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
