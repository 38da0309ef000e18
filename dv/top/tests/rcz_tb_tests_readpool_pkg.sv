// Tests of Reads held by stopped QPs and the shared WQE pool

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_readpool_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;
  import rcz_tb_tests_rev_pool_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // How a QP with a started Read stops
  typedef enum int {
    STOP_RING,
    STOP_READS,
    STOP_WINDOW,
    STOP_NONE
  } stop_kind_e;

  // Helpers of the Read pool tests. Every QP that these tests stop runs at PMTU 256 with its
  // ACK timeout off, starts a Read first, and has every request held on the link, so its peer
  // is silent until the test lets the requests through.
  class rcz_tb_readpool_test extends rcz_tb_give_back_test;
    localparam int unsigned ReadBytes = 256;
    localparam int unsigned WindowReadBytes = 64 * 256;
    localparam int unsigned QpSlots = 16;
    localparam int unsigned FillGap = 300;
    localparam int unsigned SettleLimit = 20000;
    localparam int unsigned HealthyWrites = 8;
    localparam int unsigned HealthyLimit = 5000;
    localparam int unsigned ReturnLimit = 100000;
    pair_t stopped[$];
    stop_kind_e kinds[$];
    int unsigned posted[$];
    int unsigned stopped_indices[$];
    int holds[$];

    function new(string test_name);
      super.new(test_name);
    endfunction

    // Fast hosts, and room on the link for every held request
    function void fast_hosts();
      for (int side = 0; side < 2; side++) begin
        env.mem_fixed(side, ReadLatency, 20);
        env.link_queue_limit(side, 1024);
      end
    endfunction

    // Read Request frames a QP has sent
    function int unsigned read_requests(pair_t pair);
      frame_q_t frames = frames_to(0, 1'b1, pair.qpn[1]);
      int unsigned count = 0;
      foreach (frames[i]) if (frames[i].info.opcode == OPC_READ_REQUEST) count++;
      return count;
    endfunction

    // Read response frames a QP has received from a cycle on
    function int unsigned read_responses(pair_t pair, int unsigned from_cycle = 0);
      frame_q_t frames = frames_to(0, 1'b0, pair.qpn[0]);
      int unsigned count = 0;
      foreach (frames[i])
      if (frames[i].info.opcode inside {[OPC_READ_RESPONSE_FIRST : OPC_READ_RESPONSE_ONLY]} &&
          frames[i].first_cycle >= from_cycle)
        count++;
      return count;
    endfunction

    // Slots that QPs stopped at a limit hold together, each with a started Read: two QPs at the
    // ring (one at WQE_INFLIGHT 64), each with WQE_INFLIGHT started and 16 read ahead, and the
    // rest alternately at the Reads limit and at the window with 16 WQEs each
    function void plan_fill(ref stop_kind_e plan_kinds[$], ref int unsigned plan_slots[$]);
      int unsigned ring_slots = env.wqe_inflight + Batch;
      int unsigned rings = 2 * ring_slots <= PoolSlots / 2 ? 2 : 1;
      int unsigned left = PoolSlots;
      int unsigned slots;
      for (int unsigned i = 0; i < rings; i++) begin
        plan_kinds.push_back(STOP_RING);
        plan_slots.push_back(ring_slots);
        left -= ring_slots;
      end
      while (left > 0) begin
        slots = left >= QpSlots + 2 || left == QpSlots ? QpSlots : left;
        plan_kinds.push_back(plan_kinds.size() % 2 == 0 ? STOP_READS : STOP_WINDOW);
        plan_slots.push_back(slots);
        left -= slots;
      end
    endfunction

    // Slots that QPs with every WQE started hold together: a Read and up to 14 Writes each,
    // fewer than WQE_INFLIGHT, so that no limit stops them
    function void plan_idle(ref stop_kind_e plan_kinds[$], ref int unsigned plan_slots[$]);
      int unsigned per_qp = env.wqe_inflight - 1 < QpSlots - 1 ? env.wqe_inflight - 1 : QpSlots - 1;
      int unsigned left = PoolSlots;
      int unsigned slots;
      while (left > 0) begin
        slots = left >= per_qp ? per_qp : left;
        plan_kinds.push_back(STOP_NONE);
        plan_slots.push_back(slots);
        left -= slots;
      end
    endfunction

    // Create one QP of a kind, with its requests held on the link
    task stopped_pair(stop_kind_e kind, output pair_t pair);
      qp_attr_t attr = attributes(3'd1, random_psn());
      attr.timeout = 5'd0;
      if (kind == STOP_READS) attr.max_rd_atomic = 5'd1;
      setup_pair(attr, attributes(3'd1, random_psn()), sq_log_for(PoolSlots), 5, pair);
      holds.push_back(env.link_hold_rule(0, -1, pair.qpn[1], -1, 1, -1));
    endtask

    // Post a QP's WQEs: a Read first, then what its kind needs to stop there. A QP stopped at
    // its ring reads up to 4 packets, as many as leave room in the window for its Writes.
    task post_stop(pair_t pair, stop_kind_e kind, int unsigned count);
      int unsigned packets = 65 - env.wqe_inflight < 4 ? 65 - env.wqe_inflight : 4;
      int unsigned first_bytes = kind == STOP_WINDOW ? WindowReadBytes :
          kind == STOP_RING ? packets * ReadBytes : ReadBytes;
      for (int unsigned n = 0; n < count; n++) begin
        if (n == 0) post_op(0, pair, WQE_OP_READ, first_bytes);
        else if (n == 1 && kind == STOP_READS) post_op(0, pair, WQE_OP_READ, ReadBytes);
        else post_op(0, pair, WQE_OP_WRITE, 64, 1'b1);
      end
      ring(0, pair);
    endtask

    // Stop QPs one after another, with no QP waiting, until they hold the planned slots
    task fill(stop_kind_e plan_kinds[$], int unsigned plan_slots[$]);
      pair_t pair;
      foreach (plan_kinds[i]) begin
        stopped_pair(plan_kinds[i], pair);
        stopped.push_back(pair);
        stopped_indices.push_back(pairs.size() - 1);
        kinds.push_back(plan_kinds[i]);
        posted.push_back(plan_slots[i]);
        watch_sq(pair, plan_slots[i]);
        if (i % 16 == 15) for (int side = 0; side < 2; side++) env.sw[side].drain_events();
      end
      tb_note($sformatf("%s: %0d stopped QPs up at cycle %0d", name, stopped.size(), env.cycle()));
      foreach (stopped[i]) begin
        post_stop(stopped[i], kinds[i], posted[i]);
        env.wait_cycles(FillGap);
      end
      settle();
    endtask

    // Every stopped QP has read all its WQEs and sent its first Read, so the pool is full
    task settle();
      int unsigned start = env.cycle();
      int unsigned entries;
      int unsigned again;
      int unsigned ready;
      int unsigned held_slots;
      forever begin
        ready = 0;
        held_slots = 0;
        foreach (stopped[i]) begin
          sq_reads(stopped[i], posted[i], entries, again);
          held_slots += entries;
          if (entries == posted[i] && read_requests(stopped[i]) > 0) ready++;
        end
        if (ready == stopped.size() || env.cycle() - start > SettleLimit) break;
        env.wait_cycles(256);
      end
      tb_note($sformatf(
              "%s: %0d of %0d stopped QPs hold all their WQEs and sent their Read, %0d slots, at cycle %0d",
              name,
              ready,
              stopped.size(),
              held_slots,
              env.cycle()
              ));
      tb_check(ready == stopped.size(), $sformatf(
               "%s: test setup: only %0d of %0d stopped QPs read all their WQEs and sent their Read",
               name,
               ready,
               stopped.size()
               ));
    endtask

    // A QP whose peer answers posts Writes, which must complete within the limit
    task healthy_writes(output pair_t healthy);
      qp_attr_t attr = attributes(3'd1, random_psn());
      int indices[$];
      int unsigned took;
      attr.timeout = 5'd3;
      setup_pair(attr, attributes(3'd1, random_psn()), 5, 5, healthy);
      indices.push_back(pairs.size() - 1);
      tb_note($sformatf(
              "%s: QP C (qpn %0d) posts %0d Writes at cycle %0d, limit %0d cycles",
              name,
              healthy.qpn[0],
              HealthyWrites,
              env.cycle(),
              HealthyLimit
              ));
      post_writes(healthy, HealthyWrites);
      wait_pairs({name, " QP C"}, 0, indices, HealthyLimit, took);
    endtask

    // The silent peers wake up
    task release_all();
      tb_note($sformatf(
              "%s: requests of the stopped QPs let through at cycle %0d", name, env.cycle()));
      foreach (holds[i]) env.link_release(0, holds[i], 1'b0);
    endtask

    // Every stopped QP's WQEs succeed, the Reads with their data
    task expect_stopped_success();
      int unsigned took;
      wait_pairs({name, " stopped QPs"}, 0, stopped_indices, ReturnLimit, took);
      wait_complete(name, ReturnLimit);
      foreach (stopped[i])
        expect_status(0, stopped[i], $sformatf("S%0d", i), 0, posted[i], WC_SUCCESS);
    endtask
  endclass

  // QPs stopped at their ring, Reads or window limit, each with a started Read and a silent
  // peer, hold the whole pool: two at the ring with WQE_INFLIGHT started and 16 read ahead (one
  // at WQE_INFLIGHT 64), the rest with 16 WQEs each, 14 QPs at the default. "WQE pool" in the
  // interface specification has a stopped QP give back every slot whatever its Reads while
  // another QP waits, so QP C's 8 Writes must complete within 5,000 cycles. The peers then
  // answer, and every WQE must complete with SUCCESS and every Read land at its local address
  // ("Acknowledgement and completion").
  class test_readpool_stopped_reads extends rcz_tb_readpool_test;
    function new();
      super.new("readpool_stopped_reads");
    endfunction

    virtual task run();
      stop_kind_e plan_kinds[$];
      int unsigned plan_slots[$];
      pair_t healthy;
      fast_hosts();
      plan_fill(plan_kinds, plan_slots);
      fill(plan_kinds, plan_slots);
      healthy_writes(healthy);
      release_all();
      expect_stopped_success();
      expect_status(0, healthy, "C", 0, HealthyWrites, WC_SUCCESS);
    endtask
  endclass

  // QPs with every posted WQE started, a Read and fewer than WQE_INFLIGHT Writes each (at most
  // 14), and a silent peer hold the whole pool, 18 QPs at the default, with no limit stopping
  // them. "WQE pool" in the interface specification has a QP whose peer no longer answers,
  // with its ACK timeout off, end up holding no pool slot while another QP waits, whatever WQEs
  // it has started, and the pool is shared by all QPs, so QP C's 8 Writes must complete within
  // 5,000 cycles. The peers then answer, and every WQE must complete with SUCCESS.
  class test_readpool_idle_reads extends rcz_tb_readpool_test;
    function new();
      super.new("readpool_idle_reads");
    endfunction

    virtual task run();
      stop_kind_e plan_kinds[$];
      int unsigned plan_slots[$];
      pair_t healthy;
      int unsigned sent = 0;
      fast_hosts();
      plan_idle(plan_kinds, plan_slots);
      fill(plan_kinds, plan_slots);
      foreach (stopped[i]) if (requests_sent(0, stopped[i]) == posted[i]) sent++;
      tb_check(sent == stopped.size(), $sformatf(
               "%s: test setup: only %0d of %0d QPs sent every WQE", name, sent, stopped.size()));
      healthy_writes(healthy);
      release_all();
      expect_stopped_success();
      expect_status(0, healthy, "C", 0, HealthyWrites, WC_SUCCESS);
    endtask
  endclass

  // The pool is full of stopped QPs as in readpool_stopped_reads. QP D, with its ACK timeout
  // off and its requests held as well, then posts 240 one-packet Reads of 64 bytes, starts 16
  // and must read the other WQEs into the slots that the stopped QPs give back. It can hold
  // 240 only if every QP with more than 16 slots gave its slots back. Only then does the link
  // let every request through, so each stopped QP's Read responses arrive while another QP's
  // Reads sit in its old slots, and must land at its own local address ("WQE pool" in the
  // interface specification). Every WQE must complete with SUCCESS and every Read land with its
  // data.
  class test_readpool_slot_reuse extends rcz_tb_readpool_test;
    localparam int unsigned ReuseReads = 240;
    localparam int unsigned ReuseBytes = 64;
    localparam int unsigned ReuseLimit = 10000;
    pair_t reuser;

    function new(string test_name = "readpool_slot_reuse");
      super.new(test_name);
    endfunction

    // D reads its WQEs into the slots given back
    task reuse_slots();
      int unsigned start;
      int unsigned entries;
      int unsigned again;
      stopped_pair(STOP_RING, reuser);
      note_pair(reuser);
      watch_sq(reuser, ReuseReads);
      tb_note($sformatf(
              "%s: QP D (qpn %0d) posts %0d Reads at cycle %0d, limit %0d cycles",
              name,
              reuser.qpn[0],
              ReuseReads,
              env.cycle(),
              ReuseLimit
              ));
      for (int unsigned n = 0; n < ReuseReads; n++) post_op(0, reuser, WQE_OP_READ, ReuseBytes);
      ring(0, reuser);
      start = env.cycle();
      forever begin
        sq_reads(reuser, ReuseReads, entries, again);
        if (entries == ReuseReads || env.cycle() - start > ReuseLimit) break;
        env.wait_cycles(64);
      end
      tb_note($sformatf(
              "%s: D read %0d of its %0d WQEs after %0d cycles, %0d Read Requests sent",
              name,
              entries,
              ReuseReads,
              env.cycle() - start,
              read_requests(
                  reuser
              )
              ));
      tb_check(entries == ReuseReads, $sformatf(
               "%s: D read only %0d of its %0d WQEs in %0d cycles, so the stopped QPs kept slots",
               name,
               entries,
               ReuseReads,
               ReuseLimit
               ));
    endtask

    virtual task run();
      stop_kind_e plan_kinds[$];
      int unsigned plan_slots[$];
      int indices[$];
      int unsigned took;
      fast_hosts();
      plan_fill(plan_kinds, plan_slots);
      fill(plan_kinds, plan_slots);
      reuse_slots();
      release_all();
      expect_stopped_success();
      indices.push_back(pairs.size() - 1);
      wait_pairs({name, " QP D"}, 0, indices, ReturnLimit, took);
      expect_status(0, reuser, "D", 0, ReuseReads, WC_SUCCESS);
    endtask
  endclass

  // As readpool_slot_reuse, and once D holds the given-back slots, the first QP stopped at its
  // ring, E, is moved into ERR and the second, T, into RST, each with its Read outstanding and
  // given back. Then the link lets every request through, so E's and T's Read responses arrive
  // after their Modifies. "QP states" in the interface specification has the engine make no
  // host write for a QP after its Modify into ERR has completed, other than flush CQEs, and none
  // after its Modify into RST, so the responses must write nothing (the Read buffers are fenced
  // from each Modify on). E's WQEs complete with WR_FLUSH_ERR, and every other WQE with SUCCESS.
  class test_readpool_modify_late extends test_readpool_slot_reuse;
    function new();
      super.new("readpool_modify_late");
    endfunction

    virtual task run();
      stop_kind_e plan_kinds[$];
      int unsigned plan_slots[$];
      int live[$];
      int indices[$];
      int unsigned took;
      int unsigned error_done;
      int unsigned reset_done;
      pair_t error_pair;
      pair_t reset_pair;
      fast_hosts();
      plan_fill(plan_kinds, plan_slots);
      fill(plan_kinds, plan_slots);
      reuse_slots();

      // E into ERR and T into RST with their Reads given back
      error_pair = stopped[0];
      reset_pair = stopped[1];
      to_state(0, error_pair.qpn[0], QPS_ERR);
      error_done = env.cycle();
      to_state(0, reset_pair.qpn[0], QPS_RST);
      reset_done = env.cycle();
      tb_note($sformatf(
              "%s: E (qpn %0d) in ERR at cycle %0d, T (qpn %0d) in RST at cycle %0d",
              name,
              error_pair.qpn[0],
              error_done,
              reset_pair.qpn[0],
              reset_done
              ));
      env.wait_cycles(500);
      release_all();

      // Everything else completes
      foreach (stopped_indices[i]) if (i >= 2) live.push_back(stopped_indices[i]);
      wait_pairs({name, " live stopped QPs"}, 0, live, ReturnLimit, took);
      indices.push_back(pairs.size() - 1);
      wait_pairs({name, " QP D"}, 0, indices, ReturnLimit, took);
      wait_complete(name);
      env.wait_cycles(2000);
      tb_note($sformatf(
              "%s: E received %0d and T %0d Read responses after their Modifies",
              name,
              read_responses(
                  error_pair, error_done
              ),
              read_responses(
                  reset_pair, reset_done
              )
              ));
      tb_check(read_responses(error_pair, error_done) > 0, $sformatf(
               "%s: test setup: no Read response reached E after its Modify", name));
      tb_check(read_responses(reset_pair, reset_done) > 0, $sformatf(
               "%s: test setup: no Read response reached T after its Modify", name));
      expect_status(0, error_pair, "E", 0, posted[0], WC_WR_FLUSH_ERR);
      foreach (stopped[i])
        if (i >= 2) expect_status(0, stopped[i], $sformatf("S%0d", i), 0, posted[i], WC_SUCCESS);
      expect_status(0, reuser, "D", 0, ReuseReads, WC_SUCCESS);
    endtask
  endclass

  // A long Read answered slowly by a peer that is alive. QP X at PMTU 1,024, with its ACK
  // timeout off and max_rd_atomic 1, posts a 16 KiB Read, a one-packet Read and a Write, so
  // the Reads limit stops it with its first Read started. B's host returns 6 read beats per
  // 1,000 cycles (+read_rate=N), so each of the 16 responses takes about 2,700 cycles, longer
  // than the 768 quiet cycles after which X may give its slots back, while busy QPs keep other
  // QPs waiting for slots. B's TX_START is 127, so that no response frame starts before its
  // payload is whole and none is cut. X's second Read must be read again from its SQ, which
  // shows that X gave its slots back while its first Read was outstanding. "WQE pool" and "Acknowledgement and completion" in the interface
  // specification have every response at the expected PSN written to the host whether or not
  // X gave its slots back, and nothing on the clean link causes a rewind, so X sends exactly
  // two Read Requests, receives 17 responses, and its WQEs complete with SUCCESS within one
  // pass of the responses.
  class test_readpool_slow_read extends rcz_tb_readpool_test;
    localparam int unsigned BusyQps = 6;
    localparam int unsigned BusyWrites = 300;
    localparam int unsigned BusyLow = 150;
    localparam int unsigned LongBytes = 16 * 1024;
    localparam int unsigned Responses = 17;
    localparam int unsigned BeatsPerResponse = 16;
    localparam int unsigned Slack = 20000;
    localparam int unsigned Poll = 1000;
    pair_t busy[$];

    function new();
      super.new("readpool_slow_read");
    endfunction

    // Keep every busy QP with Writes posted, so that QPs wait for slots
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
      qp_attr_t attr_busy;
      qp_attr_t attr_x = attributes(3'd3, random_psn());
      pair_t pair;
      pair_t x;
      int unsigned rate = 6;
      int unsigned gap;
      int unsigned limit;
      int unsigned start;
      int unsigned busy_least;
      int value;
      if ($value$plusargs("read_rate=%d", value)) rate = value;
      gap   = BeatsPerResponse * 1000 / rate;
      limit = Responses * gap + Slack;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);

      // Busy QPs with peers that answer, and X
      for (int unsigned i = 0; i < BusyQps; i++) begin
        attr_busy = attributes(3'd1, random_psn());
        attr_busy.timeout = 5'd3;
        setup_pair(attr_busy, attributes(3'd1, random_psn()), 11, 5, pair);
        busy.push_back(pair);
      end
      attr_x.timeout = 5'd0;
      attr_x.max_rd_atomic = 5'd1;
      setup_pair(attr_x, attributes(3'd3, random_psn()), 4, 4, x);
      note_pair(x);
      watch_sq(x, 3);

      // B's host slows down, which only B's Read responses need
      env.sw[1].write(REG_TX_START, 32'd127);
      env.mem_read_rate(1, rate);
      top_up_busy();
      env.wait_cycles(1500);
      tb_note($sformatf(
              "%s: X posts a %0d-byte Read, a Read and a Write at cycle %0d, a response every %0d cycles, limit %0d cycles",
              name,
              LongBytes,
              env.cycle(),
              gap,
              limit
              ));
      post_op(0, x, WQE_OP_READ, LongBytes);
      post_op(0, x, WQE_OP_READ, 1024);
      post_op(0, x, WQE_OP_WRITE, 64, 1'b1);
      ring(0, x);

      // Other QPs wait for slots until X is done or the limit passes
      start = env.cycle();
      busy_least = busy_pending();
      while (qp_pending(
          0, x.qpn[0]
      ) > 0 && env.cycle() - start < limit) begin
        env.wait_cycles(Poll);
        if (busy_pending() < busy_least) busy_least = busy_pending();
        top_up_busy();
        if ((env.cycle() - start) % (16 * Poll) < Poll)
          tb_note($sformatf(
                  "%s: cycle %0d, X sent %0d Read Requests and received %0d responses",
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
              "%s: X %s after %0d cycles, %0d Read Requests sent, %0d Read responses received, at least %0d busy Writes pending",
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
              busy_least
              ));
      tb_check(qp_pending(0, x.qpn[0]) == 0, $sformatf(
               "%s: X's WQEs not complete %0d cycles after they were posted", name, limit));
      note_second_reads(x, 3);
      tb_check(reads_of(x, 1) > 1, $sformatf(
               "%s: test setup: X's second Read was read once, so X never gave its slots back", name
               ));
      tb_check(busy_least > PoolSlots, $sformatf(
               "%s: test setup: only %0d busy Writes were pending, so QPs may not have waited for slots",
               name,
               busy_least
               ));

      // Everything else drains
      env.mem_read_rate(1, 1000);
      if (qp_pending(0, x.qpn[0]) > 0) to_state(0, x.qpn[0], QPS_ERR);
      wait_complete(name);
      tb_check(read_requests(x) == 2, $sformatf(
               "%s: X sent %0d Read Requests, expected one per Read", name, read_requests(x)));
      tb_check(read_responses(x) == Responses, $sformatf(
               "%s: X received %0d Read responses, expected %0d", name, read_responses(x), Responses
               ));
      expect_status(0, x, "X", 0, 3, WC_SUCCESS);
    endtask
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
