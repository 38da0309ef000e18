// Tests of payload read errors off the frame and of a Modify meeting an error NAK

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_fix_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // A request frame cuts on an underrun, and a later beat of its payload, which the builder
  // discards, returns a read error. The WQE completes with HOST_ERR and the QP goes to ERR,
  // as for an error on a beat the frame takes. A Read response frame meets the same at the
  // responder, whose QP goes to ERR. The responder sends the cut response again from a new
  // read, so the Read completes.
  class test_host_err_discard extends rcz_tb_error_test;
    int hold;
    int arm;
    int response_hold;
    int response_arm;
    bit [23:0] cut_psn;

    function new();
      super.new("host_err_discard");
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe wqe;
      int unsigned victim;
      longint unsigned remote_host;
      if (env.pmtu_max < 4096) begin
        tb_fail("host_err_discard needs PMTU_MAX 4096");
        return;
      end
      host_errors_injected[0] = 1'b1;
      host_errors_injected[1] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(attributes(3'd5, random_psn()), attributes(3'd5, random_psn()), 5, 5, pair);
      setup_pair(attributes(3'd5, random_psn()), attributes(3'd5, random_psn()), 5, 5, pair);
      setup_pair(retry_attributes(3'd5, 1, 7), retry_attributes(3'd5, 1, 7), 5, 5, pair);
      pair = pairs[0];

      // Packet 1 stops after its first 2 KiB, and its second burst carries the error
      victim = next_count(0, pair);
      wqe = make_wqe(0, WQE_OP_WRITE, 2 * 4096);
      wqe.local_address = env.sw[0].alloc_buffer(2 * 4096, 4096, 1'b1);
      cut_psn = psn_add(env.model.qp(0, pair.qpn[0]).next_psn, 1);
      hold = env.mem_arm_read_hold(0, wqe.local_address + 4096 + 2048, 1, 800);
      arm = env.mem_arm_read_beats(0, wqe.local_address + 4096 + 3072, 1, random_resp());
      tb_note($sformatf(
              "host_err_discard: qpn %0d, WQE %0d, packet PSN 0x%06x held after 2 KiB, error at byte 3072 of it",
              pair.qpn[0],
              victim,
              cut_psn
              ));
      post(0, pair, wqe);
      post_op(0, pair, WQE_OP_WRITE, 3000);
      ring(0, pair);
      predict(0, pair, victim, WC_HOST_ERR);

      // B's data for the second response of a Read stops after 2 KiB, and its second burst
      // carries the error
      pair = pairs[2];
      victim = next_count(0, pair);
      wqe = make_wqe(0, WQE_OP_READ, 2 * 4096);
      remote_host = env.sw[1].alloc_buffer(2 * 4096, 4096, 1'b1);
      wqe.remote_address = env.sw[1].remote_va(remote_host);
      response_hold = env.mem_arm_read_hold(1, remote_host + 4096 + 2048, 1, 800);
      response_arm = env.mem_arm_read_beats(1, remote_host + 4096 + 3072, 1, random_resp());
      tb_note($sformatf(
              "host_err_discard: Read WQE %0d of A qpn %0d, B's data for its second response held after 2 KiB, error at byte 3072 of it",
              victim,
              pair.qpn[0]
              ));
      post(0, pair, wqe);
      ring(0, pair);
      env.model.qp_error(1, pair.qpn[1], EV_QP_FATAL);

      random_ops(0, pairs[1], 10, 2 * pairs[1].pmtu);
      random_ops(1, pairs[1], 10, 2 * pairs[1].pmtu);
      wait_complete("host_err_discard");
      for (int index = 0; index < 3; index += 2) begin
        check_state(0, pairs[index].qpn[0], "discarded error");
        check_state(1, pairs[index].qpn[1], "discarded error peer");
      end
      for (int side = 0; side < 2; side++) begin
        expect_counter(side, CNT_HOST_RD_ERRS, 1, 1);
        expect_counter(side, CNT_TX_ABORTS, 1, 1000);
      end
      recover(pairs[0], 5);
      recover(pairs[2], 5);
      wait_complete("host_err_discard recovery");
    endtask

    virtual function void check_final();
      frame_q_t aborted = frames_to(0, 1'b1, pairs[0].qpn[1]);
      int unsigned cut = 0;
      super.check_final();
      foreach (aborted[i]) if (aborted[i].user[0] && aborted[i].info.psn == cut_psn) cut++;
      tb_check(env.mem_read_hold_fired(0, hold) != 0, "the payload read was never held");
      tb_check(env.mem_error_fired(0, arm), "the discarded payload error never fired");
      tb_check(env.mem_read_hold_fired(1, response_hold) != 0,
               "the Read response data read was never held");
      tb_check(env.mem_error_fired(1, response_arm),
               "the discarded Read response data error never fired");
      tb_check(cut >= 1, $sformatf("no aborted frame at PSN 0x%06x, the held packet", cut_psn));
    endfunction
  endclass

  // A Write with a bad rkey draws a remote access error at B, and software moves B's QP into
  // ERR at a swept delay around the Write's arrival. The error NAK either leaves before the
  // Modify's DONE or never, and A then fails on retries.
  class test_modify_err_nak_race extends rcz_tb_error_test;
    localparam int Rounds = 48;
    localparam int Early = 30;
    int unsigned lead;
    int unsigned done_at[Rounds];

    function new();
      super.new("modify_err_nak_race");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = pmtu_code(env.pmtu_max);
      rcz_sw_wqe wqe;
      frame_q_t frames;
      int unsigned rung;
      int offset;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 60, 20);
      env.axil_delay(1, 0);
      for (int round = 0; round < Rounds; round++)
        setup_pair(retry_attributes(code, 1, 1), retry_attributes(code, 1, 1), 4, 4, pair);

      for (int round = 0; round < Rounds; round++) begin
        pair = pairs[round];
        wqe = make_wqe(0, WQE_OP_WRITE, rng.range(1, 64));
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
            tb_fail("modify_err_nak_race: the first Write never left A");
            return;
          end
          lead   = env.cycle() - rung;
          offset = int'(lead);
        end else begin
          offset = int'(lead) - Early + round - 1;
          while (int'(env.cycle() - rung) < offset) env.wait_cycles(1);
        end
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_ERR, attr);
        done_at[round] = env.cycle();
        tb_note($sformatf(
                "modify_err_nak_race: round %0d, B qpn %0d into ERR from %0d cycles after the doorbell (the Write leaves after %0d), done at cycle %0d",
                round,
                pair.qpn[1],
                offset,
                lead,
                done_at[round]
                ));
        // B has no event left to come for this QP by now, and its FIFO holds 64
        env.wait_cycles(200);
        env.sw[1].drain_events();
      end
      wait_complete("modify_err_nak_race");

      // The responder's error event is raised only if it reached the command engine first
      foreach (pairs[round]) begin
        string key = env.model.event_key(EV_QP_ACCESS_ERR, pairs[round].qpn[1]);
        if (env.model.engines[1].expected_events.exists(key)) begin
          env.model.engines[1].expected_events[key]--;
          if (env.model.engines[1].expected_events[key] == 0)
            env.model.engines[1].expected_events.delete(key);
        end
        env.model.allow_event(1, EV_QP_ACCESS_ERR, pairs[round].qpn[1]);
      end
    endtask

    virtual function void check_final();
      int unsigned sent = 0;
      int unsigned cancelled = 0;
      string outcome = "";
      super.check_final();
      for (int round = 0; round < Rounds; round++) begin
        if (naks_to(1, pairs[round].qpn[0], AETH_TYPE_NAK, int'(NAK_REMOTE_ACCESS)) != 0) begin
          sent++;
          outcome = {outcome, "N"};
        end else begin
          cancelled++;
          outcome = {outcome, "-"};
        end
      end
      tb_note($sformatf(
              "modify_err_nak_race: %0d error NAKs left before DONE, %0d were not sent (rounds %s)",
              sent,
              cancelled,
              outcome
              ));
      tb_check(sent > 0 && cancelled > 0,
               "modify_err_nak_race: the sweep missed one side of the race");
    endfunction
  endclass

endpackage
