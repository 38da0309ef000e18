// Tests of a read error on a started WQE that a release gives back

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_probe1_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;

  // QP A at PMTU 256 with timeout code 1 sends Writes 0 to 3 of 1, 4, 2 and 1 packets. The link
  // passes 0 and drops the first copy of every later request, so the ACK timeout rewinds into
  // WQE 1, which has started and been sent, and 1 to 3 are read again. That read returns SLVERR
  // on the beats of WQE 1 and is held past the second timeout, which gives the slots back while
  // it is in flight. The read after the second timeout is clean, and B has never seen WQE 1.
  class test_reread_error_release extends rcz_tb_review_test;
    localparam int unsigned Writes = 4;
    localparam int unsigned Victim = 1;
    localparam int unsigned ReadLatency = 100;
    localparam int unsigned FetchLimit = 3000;

    // Timer code 1 expires after 4 ticks, so it fires 4,096 to 6,144 cycles after the last
    // restart. The hold outlasts the second expiry, which counts from the first rewind.
    localparam int unsigned TimeoutLimit = 12288;
    localparam int unsigned ReadHold = 7000;

    int unsigned packets[Writes] = '{1, 4, 2, 1};
    int error_arm;
    int read_hold;

    function new();
      super.new("reread_error_release");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      rcz_ref_wqe wqe;
      int unsigned start;
      int unsigned held_cycle;
      int unsigned sent;
      int unsigned total_packets = 0;
      bit [31:0] timeouts;
      qp_state_e state;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(3'd1, random_psn()), 6, 6, pair);
      note_pair(pair);

      // Post the Writes and drop the first copy of each request after WQE 0, which cannot leave
      // before the fetch that follows the doorbell
      for (int unsigned n = 0; n < Writes; n++) env.mem_watch_read(0, sq_slot(0, pair, n));
      for (int unsigned n = 0; n < Writes; n++)
        post_op(0, pair, WQE_OP_WRITE, packets[n] * pair.pmtu);
      ring(0, pair);
      for (int unsigned n = 1; n < Writes; n++) begin
        wqe = model_wqe(0, pair, n);
        for (int unsigned p = 0; p < wqe.packets; p++)
          void'(env.link_rule(0, LINK_DROP, -1, pair.qpn[1], int'(psn_add(wqe.first_psn, int'(p))),
                              1, -1));
      end
      foreach (packets[n]) total_packets += packets[n];

      // The first read, WQE 0 acknowledged, and every packet of 1 to 3 sent once
      start = env.cycle();
      while ((env.mem_read_cycle(0, sq_slot(0, pair, Writes - 1), 1) == 0 ||
              !model_wqe(0, pair, 0).completed || requests_sent(0, pair) < total_packets) &&
             env.cycle() - start < FetchLimit)
        env.wait_cycles(16);
      sent = requests_sent(0, pair);
      tb_note($sformatf(
              "%s: first read of WQE %0d at cycle %0d, WQE 0 %s, %0d of %0d request frames sent by cycle %0d",
              name,
              Victim,
              env.mem_read_cycle(
                  0, sq_slot(0, pair, Victim), 1
              ),
              model_wqe(
                  0, pair, 0
              ).completed ? "completed" : "not completed",
              sent,
              total_packets,
              env.cycle()
              ));
      if (sent < total_packets || !model_wqe(0, pair, 0).completed) begin
        tb_fail($sformatf(
                "%s: test setup: WQEs 1 to 3 not all sent, or WQE 0 not completed, within %0d cycles",
                name,
                FetchLimit
                ));
        return;
      end

      // SLVERR and a hold on the next read of the victim only
      error_arm = env.mem_arm_read_beats(0, sq_slot(0, pair, Victim), SQ_WQE_BYTES, AXI_RESP_SLVERR);
      read_hold = env.mem_arm_read_hold(0, sq_slot(0, pair, Victim), 1, ReadHold);
      predict(0, pair, Victim, WC_HOST_ERR);

      // The first timeout rewinds into the victim and reads 1 to 3 again
      start = env.cycle();
      while (env.mem_read_hold_fired(
          0, read_hold
      ) == 0 && env.cycle() - start < TimeoutLimit)
        env.wait_cycles(16);
      held_cycle = env.mem_read_hold_fired(0, read_hold);
      if (held_cycle == 0) begin
        tb_fail($sformatf(
                "%s: test setup: WQE %0d not read again within %0d cycles", name, Victim, TimeoutLimit
                ));
        return;
      end
      tb_note($sformatf(
              "%s: second read of WQE %0d held at cycle %0d for %0d cycles, %s",
              name,
              Victim,
              held_cycle,
              ReadHold,
              env.mem_error_fired(
                  0, error_arm
              ) ? "SLVERR on its beats" : "no error on its beats"
              ));

      // The second timeout releases the slots while that read is held
      timeouts = 0;
      while (timeouts < 2 && env.cycle() + 100 < held_cycle + ReadHold) begin
        env.wait_cycles(64);
        env.sw[0].read_counter(CNT_TIMEOUTS, timeouts);
      end
      tb_note($sformatf(
              "%s: TIMEOUTS %0d at cycle %0d, %0d reads of WQE %0d's SQ entry, the held read lands at %0d",
              name,
              timeouts,
              env.cycle(),
              reads_of(
                  pair, Victim
              ),
              Victim,
              held_cycle + ReadHold
              ));
      if (timeouts < 2) begin
        tb_fail($sformatf(
                "%s: test setup: no second timeout before the held read landed", name));
        return;
      end

      // Expected by "Host errors" and "QP states": the failed read takes effect when the re-send
      // reaches the victim, because no ACK completes it first
      wait_complete(name, 200000);
      note_outcomes(0, pair, "A");
      tb_note($sformatf(
              "%s: %0d reads of WQE %0d's SQ entry, %0d request frames sent",
              name,
              reads_of(
                  pair, Victim
              ),
              Victim,
              requests_sent(
                  0, pair
              )
              ));
      env.sw[0].query(pair.qpn[0], state);
      expect_status(0, pair, "A", 0, Victim, WC_SUCCESS);
      expect_status(0, pair, "A", Victim, 1, WC_HOST_ERR);
      expect_status(0, pair, "A", Victim + 1, Writes - Victim - 1, WC_WR_FLUSH_ERR);
      tb_check(state == QPS_ERR, $sformatf(
               "%s: A qpn %0d is %s, expected ERR", name, pair.qpn[0], state.name()));
      expect_counter(0, CNT_TIMEOUTS, 2, 7);
      expect_counter(0, CNT_HOST_RD_ERRS, 1, 1);
      expect_counter(0, CNT_HOST_WR_ERRS, 0, 0);
      expect_counter(1, CNT_HOST_RD_ERRS, 0, 0);
    endtask

    // Reads of one watched SQ entry since its watch began
    function int unsigned reads_of(pair_t pair, int unsigned index);
      int unsigned n = 0;
      while (env.mem_read_cycle(0, sq_slot(0, pair, index), n + 1) != 0) n++;
      return n;
    endfunction

    virtual function void check_final();
      tb_check(env.mem_error_fired(0, error_arm), $sformatf(
               "%s: the read error on WQE %0d never fired", name, Victim));
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
