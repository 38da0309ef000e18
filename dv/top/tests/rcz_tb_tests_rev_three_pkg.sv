// Tests of the re-read error, job mark and tracker Read address review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_three_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;
  import rcz_tb_tests_rev_reset_pkg::*;
  import rcz_tb_tests_rev_pool_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // QP A at PMTU 256 with timeout code 1 and max_rd_atomic 1 posts Write 0 (1 packet), Write 1
  // (4 packets), Read 2 and Read 3 (1 packet each). The link passes 0 and drops the first copy
  // of 1 and 2, so Read 2 stays outstanding and Read 3 waits fetched but not started. The ACK
  // timeout rewinds into 1 and reads 1 to 3 again in one burst, which returns SLVERR on the
  // beats of 1 and of 3 and is held past the second timeout, which gives the slots back while
  // the read is in flight. The read after it is clean. B has never seen 1, so "Host errors" in
  // the interface specification fails 1 with HOST_ERR when the re-send reaches it, and "QP
  // states" flushes 2 and 3.
  class test_rthree_reread_two_errors extends rcz_tb_review_test;
    localparam int unsigned Wqes = 4;
    localparam int unsigned Victim = 1;
    localparam int unsigned Unstarted = 3;
    localparam int unsigned FirstPackets = 6;
    localparam int unsigned ReadLatency = 100;
    localparam int unsigned FetchLimit = 3000;
    localparam int unsigned StartWait = 500;

    // Timer code 1 fires 4,096 to 6,144 cycles after the last restart, so the hold outlasts the
    // second expiry, which counts from the first rewind
    localparam int unsigned TimeoutLimit = 12288;
    localparam int unsigned ReadHold = 7000;

    int error_victim;
    int error_unstarted;
    int read_hold;

    function new();
      super.new("rthree_reread_two_errors");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      rcz_ref_wqe wqe;
      int unsigned start;
      int unsigned held_cycle;
      int unsigned sent;
      bit [31:0] timeouts;
      qp_state_e state;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_a.timeout = 5'd1;
      attr_a.max_rd_atomic = 5'd1;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 6, 6, pair);
      note_pair(pair);

      // Post the WQEs, and drop the first copy of 1 and 2
      for (int unsigned n = 0; n < Wqes; n++) env.mem_watch_read(0, sq_slot(0, pair, n));
      post_op(0, pair, WQE_OP_WRITE, pair.pmtu);
      post_op(0, pair, WQE_OP_WRITE, 4 * pair.pmtu);
      post_op(0, pair, WQE_OP_READ, pair.pmtu);
      post_op(0, pair, WQE_OP_READ, pair.pmtu);
      ring(0, pair);
      for (int unsigned n = Victim; n < Unstarted; n++) begin
        wqe = model_wqe(0, pair, n);
        for (int unsigned p = 0; p < wqe.packets; p++)
        void'(env.link_rule(
            0, LINK_DROP, -1, pair.qpn[1], int'(psn_add(wqe.first_psn, int'(p))), 1, -1
        ));
      end

      // The first read, 0 acknowledged, 1 and 2 sent once, and 3 held by the Read limit
      start = env.cycle();
      while ((env.mem_read_cycle(
          0, sq_slot(0, pair, Unstarted), 1
      ) == 0 || !model_wqe(
          0, pair, 0
      ).completed || requests_sent(
          0, pair
      ) < FirstPackets) && env.cycle() - start < FetchLimit)
        env.wait_cycles(16);
      env.wait_cycles(StartWait);
      sent = requests_sent(0, pair);
      tb_note($sformatf(
              "%s: WQE 0 %s, %0d request frames sent by cycle %0d",
              name,
              model_wqe(
                  0, pair, 0
              ).completed ? "completed" : "not completed",
              sent,
              env.cycle()
              ));
      if (sent != FirstPackets || !model_wqe(0, pair, 0).completed) begin
        tb_fail($sformatf(
                "%s: test setup: expected WQE 0 completed and %0d request frames, Read 3 not started",
                name,
                FirstPackets
                ));
        return;
      end

      // SLVERR on the next read of 1 and of 3, and a hold on that read
      error_victim =
          env.mem_arm_read_beats(0, sq_slot(0, pair, Victim), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      error_unstarted =
          env.mem_arm_read_beats(0, sq_slot(0, pair, Unstarted), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      read_hold = env.mem_arm_read_hold(0, sq_slot(0, pair, Victim), 1, ReadHold);
      predict(0, pair, Victim, WC_HOST_ERR);

      // The first timeout rewinds into 1 and reads 1 to 3 again
      start = env.cycle();
      while (env.mem_read_hold_fired(
          0, read_hold
      ) == 0 && env.cycle() - start < TimeoutLimit)
        env.wait_cycles(16);
      held_cycle = env.mem_read_hold_fired(0, read_hold);
      if (held_cycle == 0) begin
        tb_fail(
            $sformatf(
            "%s: test setup: WQE %0d not read again within %0d cycles", name, Victim, TimeoutLimit
            ));
        return;
      end
      tb_note($sformatf(
              "%s: second read of WQEs %0d to %0d held at cycle %0d for %0d cycles",
              name,
              Victim,
              Unstarted,
              held_cycle,
              ReadHold
              ));

      // The second timeout releases the slots while that read is held
      timeouts = 0;
      while (timeouts < 2 && env.cycle() + 100 < held_cycle + ReadHold) begin
        env.wait_cycles(64);
        env.sw[0].read_counter(CNT_TIMEOUTS, timeouts);
      end
      tb_note($sformatf(
              "%s: TIMEOUTS %0d at cycle %0d, the held read lands at %0d",
              name,
              timeouts,
              env.cycle(),
              held_cycle + ReadHold
              ));
      if (timeouts < 2) begin
        tb_fail($sformatf("%s: test setup: no second timeout before the held read landed", name));
        return;
      end

      // Expected by "Host errors" and "QP states": 1 fails, the later WQEs flush
      wait_complete(name, 200000);
      note_outcomes(0, pair, "A");
      env.sw[0].query(pair.qpn[0], state);
      expect_status(0, pair, "A", 0, 1, WC_SUCCESS);
      expect_status(0, pair, "A", Victim, 1, WC_HOST_ERR);
      expect_status(0, pair, "A", Victim + 1, Wqes - Victim - 1, WC_WR_FLUSH_ERR);
      tb_check(state == QPS_ERR, $sformatf(
               "%s: A qpn %0d is %s, expected ERR", name, pair.qpn[0], state.name()));
      expect_counter(0, CNT_TIMEOUTS, 2, 7);
      expect_counter(0, CNT_HOST_WR_ERRS, 0, 0);
      expect_counter(1, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    virtual function void check_final();
      tb_check(env.mem_error_fired(0, error_victim), $sformatf(
               "%s: the read error on WQE %0d never fired", name, Victim));
      tb_check(env.mem_error_fired(0, error_unstarted), $sformatf(
               "%s: the read error on WQE %0d never fired", name, Unstarted));
    endfunction
  endclass

  // QP A at PMTU 256 with max_rd_atomic 1 posts Read 0 and Read 1 of 256 bytes each, and the
  // first read of 1 returns SLVERR. Read 0 starts, and the Read limit keeps 1 from starting until
  // 0's response has arrived. "Host errors" in the interface specification has the error of 1
  // take effect when 1 would start, so 0 completes with SUCCESS, 1 with HOST_ERR, and the QP goes
  // to ERR.
  class test_rthree_read_limit_error extends rcz_tb_review_test;
    localparam int unsigned ReadLatency = 100;
    localparam int unsigned LongRead = 32'h8000_0100;
    bit local_error = 1'b0;
    int error_arm   = -1;

    function new(string test_name = "rthree_read_limit_error");
      super.new(test_name);
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      rcz_sw_wqe wqe;
      qp_state_e state;
      bit [7:0] status = local_error ? WC_LOC_LEN_ERR : WC_HOST_ERR;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_a.max_rd_atomic = 5'd1;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 4, 4, pair);
      note_pair(pair);

      // Read 0, then Read 1 with a failed fetch or a length past the limit
      if (!local_error) begin
        host_errors_injected[0] = 1'b1;
        error_arm = env.mem_arm_read_beats(0, sq_slot(0, pair, 1), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      end
      post_op(0, pair, WQE_OP_READ, pair.pmtu);
      wqe = make_wqe(0, WQE_OP_READ, pair.pmtu);
      if (local_error) wqe.length = LongRead;
      post(0, pair, wqe);
      ring(0, pair);
      predict(0, pair, 1, status);
      tb_note($sformatf(
              "%s: Read 0 and Read 1 posted at cycle %0d, 1 to end with %s",
              name,
              env.cycle(),
              status_name(
                  status
              )
              ));

      // Expected by "Host errors" and "Send queue WQE": 1 fails only once 0 is done
      wait_complete(name, 50000);
      note_outcomes(0, pair, "A");
      env.sw[0].query(pair.qpn[0], state);
      expect_status(0, pair, "A", 0, 1, WC_SUCCESS);
      expect_status(0, pair, "A", 1, 1, status);
      tb_check(state == QPS_ERR, $sformatf(
               "%s: A qpn %0d is %s, expected ERR", name, pair.qpn[0], state.name()));
      expect_counter(0, CNT_HOST_RD_ERRS, local_error ? 0 : 1, local_error ? 0 : 2);
    endtask

    virtual function void check_final();
      if (!local_error)
        tb_check(env.mem_error_fired(0, error_arm), $sformatf(
                 "%s: the read error on WQE 1 never fired", name));
    endfunction
  endclass

  // As rthree_read_limit_error, with a clean read of Read 1 but a length past 2^31 bytes. "Send
  // queue WQE" in the interface specification checks a WQE when it starts, so 0 completes with
  // SUCCESS and 1 with LOC_LEN_ERR.
  class test_rthree_read_limit_local extends test_rthree_read_limit_error;
    function new();
      super.new("rthree_read_limit_local");
      local_error = 1'b1;
    endfunction
  endclass

  // QP X of A at PMTU 256, with max_rd_atomic 4, starts Reads R0 to R3 of 2 KiB each and
  // stops at its Read limit with Read R4 fetched, while 24 busy QPs keep other QPs waiting for
  // pool slots. The link holds every frame from B to X, so X hears nothing and gives back every
  // slot it holds, its started Reads included ("WQE pool" in the interface specification), and
  // the busy QPs fill those slots. The link then lets B's responses through, and every Read must
  // complete with its data, written from the addresses the requester kept ("Acknowledgement and
  // completion"). R4 is read again from the host SQ only if X gave its slots back.
  class test_rthree_give_back_read_held extends rcz_tb_give_back_test;
    localparam int unsigned BusyQps = 24;
    localparam int unsigned BusyWrites = 200;
    localparam int unsigned BusyLow = 100;
    localparam int unsigned Reads = 4;
    localparam int unsigned ReadBytes = 2048;
    localparam int unsigned Poll = 1000;
    localparam int unsigned CompleteLimit = 200000;
    pair_t busy[$];
    pair_t x;
    int hold;
    int unsigned hold_cycles = 8000;
    bit [4:0] timeout_code = 5'd0;
    // Hold X's requests instead of B's frames to X
    bit hold_requests = 1'b0;

    function new(string test_name = "rthree_give_back_read_held");
      super.new(test_name);
    endfunction

    // Keep every busy QP with Writes posted, so that QPs wait for slots
    task top_up_busy();
      foreach (busy[i])
        if (qp_pending(0, busy[i].qpn[0]) < BusyLow) post_writes(busy[i], BusyWrites);
    endtask

    // Busy QPs, then X, with B's frames to X held on the link
    task setup_busy_and_x();
      qp_attr_t attr_busy;
      qp_attr_t attr_x = attributes(3'd1, random_psn());
      pair_t pair;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int unsigned i = 0; i < BusyQps; i++) begin
        attr_busy = attributes(3'd1, random_psn());
        attr_busy.timeout = 5'd3;
        setup_pair(attr_busy, attributes(3'd1, random_psn()), 11, 5, pair);
        busy.push_back(pair);
      end
      attr_x.timeout = timeout_code;
      attr_x.max_rd_atomic = 5'(Reads);
      setup_pair(attr_x, attributes(3'd1, random_psn()), 5, 5, x);
      note_pair(x);
      watch_sq(x, Reads + 1);
      if (hold_requests) hold = env.link_hold_rule(0, -1, x.qpn[1], -1, 1, -1);
      else hold = env.link_hold_rule(1, -1, x.qpn[0], -1, 1, -1);
    endtask

    // X's Reads start while the busy QPs keep others waiting, and the hold lasts
    task start_reads_held();
      top_up_busy();
      env.wait_cycles(1500);
      for (int unsigned n = 0; n <= Reads; n++) post_op(0, x, WQE_OP_READ, ReadBytes);
      ring(0, x);
      tb_note($sformatf(
              "%s: X posts %0d Reads of %0d bytes at cycle %0d, %s held for %0d cycles",
              name,
              Reads + 1,
              ReadBytes,
              env.cycle(),
              hold_requests ? "X's Read Requests" : "B's frames to X",
              hold_cycles
              ));
      for (int unsigned waited = 0; waited < hold_cycles; waited += Poll) begin
        env.wait_cycles(Poll);
        top_up_busy();
      end
      note_reads(x, "X", Reads + 1);
    endtask

    // Stop the busy QPs' refills, and wait for every WQE of A
    task finish_all();
      int unsigned start = env.cycle();
      while (qp_pending(
          0, x.qpn[0]
      ) > 0 && env.cycle() - start < CompleteLimit) begin
        env.wait_cycles(Poll);
        top_up_busy();
      end
      wait_complete(name, CompleteLimit);
      note_reads(x, "X", Reads + 1);
    endtask

    virtual task run();
      setup_busy_and_x();
      start_reads_held();
      tb_check(reads_of(x, Reads) >= 1 && requests_sent(0, x) >= Reads, $sformatf(
               "%s: test setup: X sent %0d Read Requests, expected %0d with R4 fetched",
               name,
               requests_sent(
                   0, x
               ),
               Reads
               ));

      // B's responses reach X
      env.link_release(1, hold, 1'b0);
      tb_note($sformatf("%s: B's frames to X let through at cycle %0d", name, env.cycle()));
      finish_all();
      expect_status(0, x, "X", 0, Reads + 1, WC_SUCCESS);
      tb_check(reads_of(x, Reads) >= 2, $sformatf(
               "%s: R4 was read %0d times from the host SQ, so X never gave back its slots",
               name,
               reads_of(
                   x, Reads
               )
               ));
    endtask
  endclass

  // As rthree_give_back_read_held, but the link holds X's Read Requests, so B serves them only
  // after X has given back its slots. The link then drops the second response of R0 once, so
  // the third one finds a gap and rewinds X into R0, whose entry the give-back unbound, and R0
  // is read again from the host SQ and requested again from its second packet ("Go-back-N" in
  // the interface specification). Every Read must complete once with its data.
  class test_rthree_give_back_read_gap extends test_rthree_give_back_read_held;
    int gap_rule;

    function new();
      super.new("rthree_give_back_read_gap");
      hold_requests = 1'b1;
    endfunction

    virtual task run();
      rcz_ref_wqe first;
      setup_busy_and_x();
      start_reads_held();
      first = model_wqe(0, x, 0);
      gap_rule =
          env.link_rule(1, LINK_DROP, -1, x.qpn[0], int'(psn_add(first.first_psn, 1)), 1, -1);
      tb_check(
          requests_sent(0, x) == Reads, $sformatf(
          "%s: test setup: X sent %0d Read Requests, expected %0d", name, requests_sent(0, x), Reads
          ));
      env.link_release(0, hold, 1'b0);
      tb_note($sformatf("%s: X's Read Requests let through at cycle %0d", name, env.cycle()));
      finish_all();
      expect_status(0, x, "X", 0, Reads + 1, WC_SUCCESS);
      tb_check(env.link_rule_fired(1, gap_rule) != 0, $sformatf(
               "%s: the second response of R0 was never dropped", name));
      tb_check(reads_of(x, 0) >= 2 && reads_of(x, Reads) >= 2, $sformatf(
               "%s: R0 read %0d and R4 read %0d times from the host SQ, so X never gave back its slots",
               name,
               reads_of(
                   x, 0
               ),
               reads_of(
                   x, Reads
               )
               ));
      expect_counter(0, CNT_RETRANSMITS, 1, 8);
    endtask
  endclass

  // As rthree_give_back_read_held, with X's ACK timeout on (code 3, about 13,000 cycles) and
  // the hold past it, so the timeout rewinds into R0 after the give-back and X sends R0 to R3
  // again, rebinding their entries, and then starts R4. B serves both copies of each Read once
  // the link lets its frames through. The responses of the first copies complete the Reads,
  // the second copies are duplicates, and R4's response must land in R4's buffer.
  class test_rthree_give_back_read_timeout extends test_rthree_give_back_read_held;
    function new();
      super.new("rthree_give_back_read_timeout");
      hold_cycles  = 20000;
      timeout_code = 5'd3;
    endfunction

    virtual task run();
      bit [31:0] timeouts;
      setup_busy_and_x();
      start_reads_held();
      env.sw[0].read_counter(CNT_TIMEOUTS, timeouts);
      tb_check(timeouts >= 1 && requests_sent(0, x) >= 2 * Reads, $sformatf(
               "%s: test setup: TIMEOUTS %0d and %0d Read Requests of X before the release",
               name,
               timeouts,
               requests_sent(
                   0, x
               )
               ));
      env.link_release(1, hold, 1'b0);
      tb_note($sformatf("%s: B's frames to X let through at cycle %0d", name, env.cycle()));
      finish_all();
      expect_status(0, x, "X", 0, Reads + 1, WC_SUCCESS);
    endtask
  endclass

  // As rthree_give_back_read_held, but software moves X into ERR after the give-back and before
  // the link lets B's responses through. "Ordering" in the interface specification makes no
  // payload write of the QP after its first flush CQE or after DONE, so the late responses are
  // dropped and every WQE of X flushes. X is then reset, connected again with new PSNs, and
  // five new Reads must complete with their own data, whatever the old Reads left behind.
  class test_rthree_give_back_read_modify extends test_rthree_give_back_read_held;
    localparam int unsigned LateWait = 3000;

    function new();
      super.new("rthree_give_back_read_modify");
    endfunction

    virtual task run();
      qp_attr_t  attr = default_attributes();
      qp_attr_t  attr_x = attributes(3'd1, random_psn());
      qp_state_e state;
      setup_busy_and_x();
      start_reads_held();
      env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_ERR, attr);
      tb_note($sformatf("%s: X in ERR at cycle %0d, B's frames let through", name, env.cycle()));
      env.link_release(1, hold, 1'b0);
      env.wait_cycles(LateWait);
      finish_all();
      expect_status(0, x, "X", 0, Reads + 1, WC_WR_FLUSH_ERR);
      tb_check(reads_of(x, Reads) >= 1, $sformatf("%s: R4 was never read", name));

      // X again, with five new Reads
      env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_RST, attr);
      env.sw[1].modify_ok(x.qpn[1], MASK_STATE, QPS_RST, attr);
      attr_x.max_rd_atomic = 5'(Reads);
      connect_pair(env.sw[0], env.sw[1], x.qpn[0], x.qpn[1], attr_x, attributes(3'd1, random_psn()
                   ));
      for (int unsigned n = 0; n <= Reads; n++) post_op(0, x, WQE_OP_READ, ReadBytes);
      ring(0, x);
      finish_all();
      note_outcomes(0, x, "X");
      env.sw[0].query(x.qpn[0], state);
      tb_check(state == QPS_RTS, $sformatf(
               "%s: X is %s after its new Reads, expected RTS", name, state.name()));
      expect_status(0, x, "X", 0, Reads + 1, WC_SUCCESS);
    endtask
  endclass

  // Reads at the Read limit under faults. Four connections with max_rd_atomic 16 and timeout
  // code 2 carry 200 random WQEs from A, seven in ten of them Reads of up to two packets, and 40
  // from B, while the link drops, duplicates, delays and corrupts frames both ways. A's QPs
  // stop at their Read limits with 16 Reads outstanding, rewind, time out and give back their
  // slots to each other, and the reference model checks every completion and every byte of
  // host memory. Run also at WQE_INFLIGHT 64, where the ring holds more WQEs than Reads may be
  // outstanding.
  class test_rthree_read_table_stress extends rcz_tb_test;
    localparam int Connections = 4;
    localparam int unsigned ReadsFromA = 200;
    localparam int unsigned OpsFromB = 40;

    function new();
      super.new("rthree_read_table_stress");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr[2];
      bit [2:0] code;
      for (int side = 0; side < 2; side++) begin
        env.mem_random(side, rng.below(100), rng.below(100), rng.range(2, 20), rng.range(40, 200));
        env.link_faults(side, 10, 10, 20, 10);
      end
      for (int i = 0; i < Connections; i++) begin
        code = random_pmtu();
        for (int side = 0; side < 2; side++) begin
          attr[side] = attributes(code, random_psn());
          attr[side].timeout = 5'd2;
          attr[side].max_rd_atomic = 5'd16;
        end
        setup_pair(attr[0], attr[1], 8, 6, pair);
        note_pair(pair);
      end
      foreach (pairs[i]) begin
        random_ops(0, pairs[i], ReadsFromA, 2 * pairs[i].pmtu, 10, 20);
        random_ops(1, pairs[i], OpsFromB, 2 * pairs[i].pmtu);
      end
      wait_complete(name, 3000000);
      for (int side = 0; side < 2; side++) env.link_faults(side, 0, 0, 0, 0);
    endtask
  endclass

  // B's response data for A's 4 KiB Read on B's QP Z stops after 2 KiB, the rest is held in the
  // host for 100,000 cycles, and Z's frame aborts while a Modify of Z into ERR waits. The discard
  // of Z's rest holds the retirement of rcz_rresp's jobs ("Transmit builder" in the
  // architecture). Zero-length Reads of A on B's QPs F and G then take every other job slot, and
  // A's 64-byte Read J on B's QP Y waits for a slot. Software then moves Y into ERR with one
  // Modify, which makes no row reset. "QP states" in the interface specification says that a
  // Modify into ERR stops the QP's queued read jobs, which send nothing, and "Ordering" puts no
  // frame of the QP on mac_tx after DONE, so B must send no Read response of Y once the hold
  // ends.
  class test_rthree_job_modify_err extends rreset_test;
    localparam int unsigned Hold = 100000;
    localparam int unsigned MacHold = 400;
    localparam int unsigned FirstFillers = 16;
    localparam int unsigned SecondFillers = 15;
    int hold;
    int unsigned third_fillers = 0;

    function new(string test_name = "rthree_job_modify_err");
      super.new(test_name);
    endfunction

    virtual task run();
      pair_t holder;
      pair_t reader;
      pair_t fillers[3];
      rcz_sw_wqe wqe;
      longint unsigned remote_host;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = 3'd5;
      frame_q_t frames;
      int unsigned held_at;
      int unsigned aborted_at = 0;
      int unsigned done_at;
      int unsigned late = 0;
      if (env.pmtu_max < 4096) begin
        tb_fail($sformatf("%s needs PMTU_MAX 4096", name));
        return;
      end
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code, random_psn()), quiet_attributes(code, random_psn()), 5, 5,
                 holder);
      setup_pair(quiet_attributes(code, random_psn()), quiet_attributes(code, random_psn()), 5, 5,
                 reader);
      for (int f = 0; f < (third_fillers != 0 ? 3 : 2); f++)
        setup_pair(quiet_attributes(code, random_psn()), quiet_attributes(code, random_psn()), 5, 5,
                   fillers[f]);
      note_pair(holder);
      note_pair(reader);

      // Z's response data held after 2 KiB, with B's mac_tx held
      wqe = make_wqe(0, WQE_OP_READ, 4096);
      remote_host = env.sw[1].alloc_buffer(4096, 4096, 1'b1);
      wqe.remote_address = env.sw[1].remote_va(remote_host);
      hold = env.mem_arm_read_hold(1, remote_host + 2048, 1, Hold);
      env.tx_ready_gap(1, 1000);
      post(0, holder, wqe);
      ring(0, holder);
      wait_hold(1, hold, "Z's response data", held_at);
      if (held_at == 0) begin
        env.tx_ready_gap(1, 0);
        return;
      end

      // Z into ERR, and mac_tx released while the Modify waits
      fork
        env.sw[1].modify_ok(holder.qpn[1], MASK_STATE, QPS_ERR, attr);
        begin
          env.wait_cycles(MacHold);
          env.tx_ready_gap(1, 0);
        end
      join
      frames = frames_to(1, 1'b1, holder.qpn[0]);
      foreach (frames[i])
        if (frames[i].user[0] && aborted_at == 0) aborted_at = frames[i].last_cycle;
      if (aborted_at == 0) begin
        tb_fail($sformatf("%s: test setup: Z's frame was not aborted", name));
        return;
      end
      env.sw[0].modify_ok(holder.qpn[0], MASK_STATE, QPS_ERR, attr);

      // Zero-length Reads take the other job slots, and J queues behind them
      for (int n = 0; n < int'(FirstFillers); n++) post_op(0, fillers[0], WQE_OP_READ, 0);
      for (int n = 0; n < int'(SecondFillers); n++) post_op(0, fillers[1], WQE_OP_READ, 0);
      for (int n = 0; n < int'(third_fillers); n++) post_op(0, fillers[2], WQE_OP_READ, 0);
      ring(0, fillers[0]);
      ring(0, fillers[1]);
      if (third_fillers == 0) begin
        wait_complete({name, " zero-length Reads and the flush of Z's Read"}, 20000);
      end else begin
        ring(0, fillers[2]);
        env.wait_cycles(3000);
      end
      post_op(0, reader, WQE_OP_READ, 64);
      ring(0, reader);
      wait_arrival(1, reader.qpn[1], 1, "J");
      env.wait_cycles(500);
      frames = frames_to(1, 1'b1, reader.qpn[0]);
      if (frames.size() != 0) begin
        tb_fail($sformatf("%s: test setup: J was answered before the hold ended", name));
        return;
      end

      // Y into ERR by one Modify while J waits
      env.sw[1].modify_ok(reader.qpn[1], MASK_STATE, QPS_ERR, attr);
      done_at = env.cycle();
      tb_note($sformatf(
              "%s: B qpn %0d in ERR with J queued, DONE by cycle %0d, the hold ends at cycle %0d",
              name,
              reader.qpn[1],
              done_at,
              held_at + Hold
              ));
      if (!before_end(held_at + Hold, "Y in ERR")) return;

      // A gives up J, and the hold ends
      env.sw[0].modify_ok(reader.qpn[0], MASK_STATE, QPS_ERR, attr);
      if (third_fillers != 0) env.sw[0].modify_ok(fillers[2].qpn[0], MASK_STATE, QPS_ERR, attr);
      wait_complete({name, " flush of J"}, 20000);
      while (env.cycle() < held_at + Hold + Margin) env.wait_cycles(256);

      // No frame of Y after DONE
      frames = frames_to(1, 1'b1, reader.qpn[0]);
      foreach (frames[i]) begin
        if (frames[i].last_cycle <= done_at) continue;
        late++;
        tb_note($sformatf(
                "%s: B sent %s PSN 0x%06x to A qpn %0d at cycle %0d, after DONE",
                name,
                opcode_name(
                    frames[i].info.opcode
                ),
                frames[i].info.psn,
                reader.qpn[0],
                frames[i].first_cycle
                ));
      end
      tb_check(late == 0, $sformatf(
               "%s: B sent %0d frames of qpn %0d after the DONE of its Modify into ERR",
               name,
               late,
               reader.qpn[1]
               ));
      check_state(1, reader.qpn[1], "Y after the hold");
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.mem_read_hold_fired(1, hold) != 0, "Z's response data was never held");
    endfunction
  endclass

  // As rthree_job_modify_err, with ten more zero-length Reads of A on B's QP F3 behind the
  // fillers, which fill rcz_rresp's job queue and its tag and fence stages, so J waits in the
  // responder's queue of new read jobs when Y goes into ERR
  class test_rthree_queued_job_modify_err extends test_rthree_job_modify_err;
    localparam int unsigned QueueFillers = 10;

    function new();
      super.new("rthree_queued_job_modify_err");
      third_fillers = QueueFillers;
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
