// Tests of host errors, remote errors and retry exhaustion

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_errors_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // Helpers of the error and mode tests
  class rcz_tb_error_test extends rcz_tb_test;
    function new(string test_name);
      super.new(test_name);
    endfunction

    function bit [1:0] random_resp();
      return rng.permille(500) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    endfunction

    // Count of the next send WQE a QP posts
    function int unsigned next_count(int side, pair_t pair);
      return env.sw[side].qps[pair.qpn[side]].sq_written;
    endfunction

    function rcz_ref_wqe model_wqe(int side, pair_t pair, int unsigned count);
      rcz_ref_qp entry = env.model.qp(side, pair.qpn[side]);
      if (entry == null) return null;
      foreach (entry.wqes[i]) if (entry.wqes[i].count == count) return entry.wqes[i];
      return null;
    endfunction

    // The model predicts this status for a posted WQE
    function void predict(int side, pair_t pair, int unsigned count, bit [7:0] status);
      rcz_ref_wqe wqe = model_wqe(side, pair, count);
      if (wqe == null) begin
        tb_fail($sformatf("%s: test error: no WQE %0d on qpn %0d", name, count, pair.qpn[side]));
        return;
      end
      wqe.predicted_status = status;
      tb_note($sformatf("%s: predict %s for %s", name, status_name(status), wqe.text()));
    endfunction

    function longint unsigned sq_slot(int side, pair_t pair, int unsigned count);
      rcz_sw_qp entry = env.sw[side].qps[pair.qpn[side]];
      return entry.sq_base + longint'(SQ_WQE_BYTES) * longint'(count % entry.sq_entries());
    endfunction

    function qp_attr_t retry_attributes(bit [2:0] pmtu, int unsigned retry, int unsigned rnr);
      qp_attr_t attr = attributes(pmtu, random_psn());
      attr.timeout   = 5'd1;
      attr.retry_cnt = 3'(retry);
      attr.rnr_retry = 3'(rnr);
      return attr;
    endfunction

    task query_state(int side, int qpn, output qp_state_e state);
      env.sw[side].query(qpn, state);
    endtask

    // Query agrees with the model's state
    task check_state(int side, int qpn, string what);
      qp_state_e state;
      rcz_ref_qp entry = env.model.qp(side, qpn);
      query_state(side, qpn, state);
      if (entry == null) tb_fail($sformatf("%s: %s: qpn %0d not in the model", name, what, qpn));
      else
        tb_check(state == entry.state, $sformatf(
                 "%s: %s: %s qpn %0d is %s, the model has %s",
                 name,
                 what,
                 env.sw[side].name,
                 qpn,
                 state.name(),
                 entry.state.name()
                 ));
    endtask

    // Poll Query until the QP reaches a state
    task wait_state(int side, int qpn, qp_state_e expected, int unsigned limit, string what);
      qp_state_e   state;
      int unsigned start = env.cycle();
      do begin
        query_state(side, qpn, state);
        if (state == expected) begin
          tb_note($sformatf(
                  "%s: %s qpn %0d in %s at cycle %0d",
                  what,
                  env.sw[side].name,
                  qpn,
                  state.name(),
                  env.cycle()
                  ));
          return;
        end
        env.wait_cycles(200);
      end while (env.cycle() - start < limit);
      tb_fail($sformatf(
              "%s: %s qpn %0d still %s after %0d cycles, expected %s",
              what,
              env.sw[side].name,
              qpn,
              state.name(),
              limit,
              expected.name()
              ));
    endtask

    // Both ends back to RST, connected again, with traffic
    task recover(pair_t pair, int count);
      qp_attr_t attr = default_attributes();
      bit [2:0] code = pmtu_code(pair.pmtu);
      fork
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
      join
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attributes(code, random_psn()),
                   attributes(code, random_psn()));
      random_ops(0, pair, count, 2 * pair.pmtu);
      random_ops(1, pair, count, 2 * pair.pmtu);
    endtask

    // Error NAKs the model checked, for the capture check to find with tshark
    function void write_nak_list();
      int fd = $fopen("tb_top.pcap.naks", "w");
      int count = 0;
      if (fd == 0) begin
        tb_fail("cannot write tb_top.pcap.naks");
        return;
      end
      $fdisplay(fd, "# destination QP, PSN and NAK code of each error NAK on the wire");
      for (int side = 0; side < 2; side++) begin
        foreach (env.model.engines[side].error_naks[i]) begin
          $fdisplay(fd, "%s", env.model.engines[side].error_naks[i]);
          count++;
        end
      end
      $fclose(fd);
      tb_note($sformatf("%s: %0d error NAKs listed for the capture check", name, count));
    endfunction

    // Request frames of a QP at one PSN, aborted ones included, since an abort costs a try
    function int unsigned requests_with_psn(int side, int dqpn, bit [23:0] psn);
      frame_q_t frames = frames_to(side, 1'b1, dqpn);
      int unsigned count = 0;
      foreach (frames[i])
      if (frames[i].info.opcode <= OPC_READ_REQUEST && frames[i].info.psn == psn) count++;
      return count;
    endfunction

    function int unsigned naks_to(int side, int dqpn, bit [1:0] kind, int code = -1);
      frame_q_t frames = frames_to(side, 1'b1, dqpn);
      int unsigned count = 0;
      foreach (frames[i]) begin
        if (frames[i].user[0] || frames[i].info.opcode != OPC_ACKNOWLEDGE) continue;
        if (frames[i].info.aeth_syndrome[6:5] != kind) continue;
        if (code >= 0 && int'(frames[i].info.aeth_syndrome[4:0]) != code) continue;
        count++;
      end
      return count;
    endfunction

    virtual function void check_final();
      write_nak_list();
    endfunction
  endclass

  // Host read errors on send WQE fetches, at a random WQE of a doorbell batch
  class test_host_err_wqe_fetch extends rcz_tb_error_test;
    int arms[$];

    function new();
      super.new("host_err_wqe_fetch");
    endfunction

    virtual task run();
      pair_t pair;
      int unsigned total;
      int unsigned victim;
      int unsigned first;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pairs(3, 6, 6);
      for (int i = 0; i < 2; i++) begin
        pair   = pairs[i];
        first  = next_count(0, pair);
        total  = rng.range(3, 10);
        victim = first + rng.below(total);
        arms.push_back(env.mem_arm_read_beats(
                       0, sq_slot(0, pair, victim), SQ_WQE_BYTES, random_resp()));
        tb_note($sformatf(
                "host_err_wqe_fetch: qpn %0d, %0d WQEs, read error on the fetch of WQE %0d",
                pair.qpn[0],
                total,
                victim
                ));
        random_ops(0, pair, int'(total), 2 * pair.pmtu);
        predict(0, pair, victim, WC_HOST_ERR);
      end
      random_ops(0, pairs[2], 12, 2 * pairs[2].pmtu);
      random_ops(1, pairs[2], 12, 2 * pairs[2].pmtu);
      wait_complete("host_err_wqe_fetch");
      for (int i = 0; i < 2; i++) begin
        check_state(0, pairs[i].qpn[0], "after the fetch error");
        check_state(1, pairs[i].qpn[1], "peer after the fetch error");
      end
      expect_counter(0, CNT_HOST_RD_ERRS, 2, 2);
      expect_counter(1, CNT_HOST_RD_ERRS, 0, 0);
      expect_counter(0, CNT_HOST_WR_ERRS, 0, 0);
      tb_note("host_err_wqe_fetch: both QPs reset and used again");
      recover(pairs[0], 6);
      recover(pairs[1], 6);
      wait_complete("host_err_wqe_fetch recovery");
    endtask

    virtual function void check_final();
      super.check_final();
      foreach (arms[i]) tb_check(env.mem_error_fired(0, arms[i]), "a WQE fetch error never fired");
    endfunction
  endclass

  // Host read errors on request payload: first beat, mid-frame, and a later packet of a WQE
  // that has already started
  class test_host_err_payload extends rcz_tb_error_test;
    int arms[$];
    string phase_names[3] = '{"first beat", "mid-frame", "started WQE"};

    function new();
      super.new("host_err_payload");
    endfunction

    virtual task run();
      // Each phase name is copied to a local first, because an element of phase_names passed
      // straight into a task that waits corrupts the heap of a Verilator build
      string what;
      pair_t pair;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      rcz_sw_wqe wqe;
      int unsigned victim;
      int unsigned lines;
      int unsigned packets;
      longint unsigned offset;
      bit [7:0] opcode;
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < 4; i++)
        setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 6, 6, pair);
      lines = pairs[0].pmtu / 64;
      for (int phase = 0; phase < 3; phase++) begin
        pair = pairs[phase];
        post_receives(1, pair, 16, 3 * pair.pmtu);
        for (int i = rng.range(0, 3); i > 0; i--)
        post_op(0, pair, rng.permille(500) ? WQE_OP_WRITE : WQE_OP_SEND, rng.range(1, 2 * pair.pmtu
                ));
        ring(0, pair);
        victim  = next_count(0, pair);
        opcode  = rng.permille(500) ? WQE_OP_WRITE : WQE_OP_SEND;
        packets = phase == 2 ? 3 : 2;
        wqe     = make_wqe(0, opcode, packets * pair.pmtu);
        case (phase)
          0: offset = 0;
          1: offset = 64 * longint'(rng.range(9, int'(lines) - 1));
          default:
          offset = longint'(pair.pmtu) * longint'(rng.range(1, 2)) +
              64 * longint'(rng.below(lines));
        endcase
        arms.push_back(env.mem_arm_read_beats(0, wqe.local_address + offset, 1, random_resp()));
        tb_note($sformatf(
                "host_err_payload: %s on qpn %0d, WQE %0d (%s of %0d bytes), error at byte %0d",
                phase_names[phase],
                pair.qpn[0],
                victim,
                opcode == WQE_OP_WRITE ? "Write" : "Send",
                wqe.length,
                offset
                ));
        post(0, pair, wqe);
        for (int i = rng.range(1, 3); i > 0; i--)
        post_op(0, pair, rng.permille(500) ? WQE_OP_WRITE : WQE_OP_SEND, rng.range(1, 2 * pair.pmtu
                ));
        ring(0, pair);
        predict(0, pair, victim, WC_HOST_ERR);
      end
      random_ops(0, pairs[3], 10, 2 * pairs[3].pmtu);
      random_ops(1, pairs[3], 10, 2 * pairs[3].pmtu);
      wait_complete("host_err_payload");
      for (int phase = 0; phase < 3; phase++) begin
        what = phase_names[phase];
        check_state(0, pairs[phase].qpn[0], what);
        what = {phase_names[phase], " peer"};
        check_state(1, pairs[phase].qpn[1], what);
      end
      expect_counter(0, CNT_HOST_RD_ERRS, 3, 3);
      expect_counter(0, CNT_HOST_WR_ERRS, 0, 0);
      for (int phase = 0; phase < 3; phase++) recover(pairs[phase], 5);
      wait_complete("host_err_payload recovery");
    endtask

    virtual function void check_final();
      frame_q_t frames;
      super.check_final();
      foreach (arms[i])
      tb_check(env.mem_error_fired(0, arms[i]), $sformatf(
               "the %s payload error never fired", phase_names[i]));
    endfunction
  endclass

  // Host read errors at the responder: an RQ WQE fetch and the data of a Read response
  class test_host_err_responder extends rcz_tb_error_test;
    int arms[$];

    function new();
      super.new("host_err_responder");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr[2];
      bit [2:0] code = pmtu_code(env.pmtu_max);
      rcz_sw_wqe wqe;
      rcz_sw_qp receiver;
      rcz_ref_qp responder;
      int unsigned victim;
      int unsigned sends;
      longint unsigned slot;
      longint unsigned offset;
      host_errors_injected[1] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < 2; i++) begin
        attr[0] = retry_attributes(code, 1, 7);
        attr[1] = retry_attributes(code, 1, 7);
        setup_pair(attr[0], attr[1], 6, 6, pair);
      end
      setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 6, 6, pair);

      // RQ WQE fetch: the victim starts a line of the RQ ring
      pair = pairs[0];
      receiver = env.sw[1].qps[pair.qpn[1]];
      sends = 4 * rng.range(1, 3) + 3;
      victim = 4 * rng.range(0, int'(sends / 4) - 1);
      slot = receiver.rq_base + longint'(RQ_WQE_BYTES) * longint'(victim);
      arms.push_back(env.mem_arm_read_beats(1, slot, RQ_WQE_BYTES, random_resp()));
      tb_note($sformatf(
              "host_err_responder: RQ WQE %0d of B qpn %0d fails its fetch, %0d Sends",
              victim,
              pair.qpn[1],
              sends
              ));
      post_receives(1, pair, int'(sends), 2 * pair.pmtu);
      responder = env.model.qp(1, pair.qpn[1]);
      responder.receives[victim].predicted_status = WC_HOST_ERR;
      env.model.qp_error(1, pair.qpn[1], EV_QP_FATAL);
      env.model.allow_error(0, pair.qpn[0], WC_RETRY_EXC_ERR);
      for (int i = 0; i < int'(sends); i++)
        post_op(0, pair, WQE_OP_SEND, rng.range(1, 2 * pair.pmtu));
      ring(0, pair);

      // Read-response data: the error lands inside the second response packet
      pair = pairs[1];
      for (int i = rng.range(0, 2); i > 0; i--) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
      victim = next_count(0, pair);
      wqe = make_wqe(0, WQE_OP_READ, 3 * pair.pmtu);
      offset = longint'(pair.pmtu) + 64 * longint'(rng.below(pair.pmtu / 64));
      arms.push_back(env.mem_arm_read_beats(
                     1,
                     env.model.engines[1].mrs[BUFFER_MR_INDEX].host + (wqe.remote_address -
                     env.model.engines[1].mrs[BUFFER_MR_INDEX].va) + offset,
                     1,
                     random_resp()
                     ));
      tb_note($sformatf(
              "host_err_responder: Read WQE %0d of A qpn %0d, B's data read fails at byte %0d",
              victim,
              pair.qpn[0],
              offset
              ));
      post(0, pair, wqe);
      post_op(0, pair, WQE_OP_WRITE, 100);
      ring(0, pair);
      predict(0, pair, victim, WC_RETRY_EXC_ERR);
      env.model.qp_error(1, pair.qpn[1], EV_QP_FATAL);

      random_ops(0, pairs[2], 10, 2 * pairs[2].pmtu);
      random_ops(1, pairs[2], 10, 2 * pairs[2].pmtu);
      wait_complete("host_err_responder", 2000000);
      for (int i = 0; i < 2; i++) begin
        check_state(0, pairs[i].qpn[0], "requester");
        check_state(1, pairs[i].qpn[1], "responder");
        tb_check(naks_to(1, pairs[i].qpn[0], AETH_TYPE_NAK, int'(NAK_INVALID_REQUEST)) + naks_to(
                 1, pairs[i].qpn[0], AETH_TYPE_NAK, int'(NAK_REMOTE_ACCESS)) + naks_to(
                 1, pairs[i].qpn[0], AETH_TYPE_NAK, int'(NAK_REMOTE_OPERATIONAL)) == 0,
                 "B answered a host error with an error NAK");
      end
      expect_counter(1, CNT_HOST_RD_ERRS, 2, 2);
      expect_counter(1, CNT_HOST_WR_ERRS, 0, 0);
      for (int i = 0; i < 2; i++) recover(pairs[i], 5);
      wait_complete("host_err_responder recovery");
    endtask

    virtual function void check_final();
      super.check_final();
      foreach (arms[i])
      tb_check(env.mem_error_fired(1, arms[i]), "a responder read error never fired");
    endfunction
  endclass

  // Host write errors: payload writes at the responder and the requester (design review row 8),
  // and a CQE write
  class test_host_err_write extends rcz_tb_error_test;
    int arms[2][$];

    function new();
      super.new("host_err_write");
    endfunction

    // Mark a buffer whose write failed as unknown to the model
    function void lost(int side, longint unsigned address, int unsigned length);
      env.model.engines[side].mark_unknown(address, longint'(length));
    endfunction

    task cqe_phase(pair_t pair);
      rcz_sw_qp entry = env.sw[0].qps[pair.qpn[0]];
      rcz_ref_qp model_qp = env.model.qp(0, pair.qpn[0]);
      int unsigned victim;
      int unsigned start;
      bit [31:0] value;
      // The victim's CQE starts a line, so the armed burst is its own
      victim = (next_count(0, pair) + rng.range(2, 5)) & ~32'd1;
      arms[0].push_back(env.mem_arm_error(
                        0,
                        1'b1,
                        entry.scq_base + longint'(CQE_BYTES) * longint'(victim % entry.sq_entries()),
                        CQE_BYTES,
                        random_resp()
                        ));
      tb_note($sformatf("host_err_write: the CQE of A qpn %0d WQE %0d is lost", pair.qpn[0], victim
              ));
      env.sw[0].write(REG_CONTROL, 32'd1);
      env.model.expect_event(0, EV_DEVICE_FATAL, pair.qpn[0]);
      for (int i = 0; i < int'(victim - next_count(0, pair)) + 4; i++)
        post_op(0, pair, WQE_OP_WRITE, rng.range(1, 2000));
      ring(0, pair);

      // STATUS.FATAL and irq, then skip the lost CQE in software and the model
      start = env.cycle();
      do begin
        env.wait_cycles(50);
        env.sw[0].read(REG_STATUS, value);
      end while (!value[STATUS_FATAL] && env.cycle() - start < 200000);
      tb_check(value[STATUS_FATAL], "STATUS.FATAL never set after a CQE write error");
      env.wait_cycles(4);
      tb_check(env.irq(0), "irq low with STATUS.FATAL set and IRQ_ENABLE");
      start = env.cycle();
      while (entry.scq_next < victim && env.cycle() - start < 200000) env.wait_cycles(16);
      tb_check(entry.scq_next == victim, $sformatf(
               "software stopped at CQE %0d before the lost one", entry.scq_next));
      if (entry.scq_next == victim) begin
        model_qp.wqes[model_qp.send_cqes].completed = 1'b1;
        model_qp.wqes[model_qp.send_cqes].status = model_qp.wqes[model_qp.send_cqes].predicted_status;
        model_qp.send_cqes++;
        entry.sq_outstanding.delete(int'(entry.scq_next));
        entry.scq_next++;
      end
      env.sw[0].write(REG_CONTROL, 32'd3);
      env.sw[0].read(REG_STATUS, value);
      tb_check(!value[STATUS_FATAL], "FATAL_CLEAR left STATUS.FATAL set");
      env.sw[0].drain_events();
      env.wait_cycles(4);
      tb_check(!env.irq(0), "irq high after FATAL_CLEAR with no event left");

      // The engine keeps running and the QP keeps its state
      for (int i = 0; i < 6; i++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 2000));
      ring(0, pair);
    endtask

    virtual task run();
      pair_t pair;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      rcz_sw_wqe wqe;
      rcz_sw_qp receiver;
      rcz_ref_qp responder;
      int unsigned victim;
      int unsigned target;
      longint unsigned host;
      host_errors_injected[0] = 1'b1;
      host_errors_injected[1] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int i = 0; i < 3; i++)
        setup_pair(retry_attributes(code, 1, 7), retry_attributes(code, 1, 7), 6, 6, pair);
      for (int i = 0; i < 2; i++)
        setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 6, 6, pair);

      // Write payload at B: the QP goes to ERR without a NAK, A's later requests go unanswered
      pair = pairs[0];
      for (int i = rng.range(0, 2); i > 0; i--) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
      victim = next_count(0, pair);
      wqe = make_wqe(0, WQE_OP_WRITE, rng.range(200, 2 * pair.pmtu));
      host = env.model.engines[1].mrs[BUFFER_MR_INDEX].host +
          (wqe.remote_address - env.model.engines[1].mrs[BUFFER_MR_INDEX].va);
      arms[1].push_back(env.mem_arm_error(1, 1'b1, host, wqe.length, random_resp()));
      post(0, pair, wqe);
      ring(0, pair);
      lost(1, host, wqe.length);
      env.model.qp_error(1, pair.qpn[1], EV_QP_FATAL);
      env.model.allow_error(0, pair.qpn[0], WC_RETRY_EXC_ERR);
      tb_note($sformatf(
              "host_err_write: B's payload write of A qpn %0d WQE %0d fails", pair.qpn[0], victim));

      // Send payload at B: its receive CQE may stand, the rest flush
      pair = pairs[1];
      post_receives(1, pair, 6, 2 * pair.pmtu);
      receiver = env.sw[1].qps[pair.qpn[1]];
      target = rng.range(0, 3);
      responder = env.model.qp(1, pair.qpn[1]);
      host = responder.receives[target].address;
      arms[1].push_back(env.mem_arm_error(1, 1'b1, host, 64, random_resp()));
      lost(1, host, 2 * pair.pmtu);
      env.model.qp_error(1, pair.qpn[1], EV_QP_FATAL);
      env.model.allow_error(0, pair.qpn[0], WC_RETRY_EXC_ERR);
      for (int i = 0; i < 5; i++) post_op(0, pair, WQE_OP_SEND, rng.range(1, 2 * pair.pmtu));
      ring(0, pair);
      tb_note($sformatf(
              "host_err_write: B's write of receive %0d of qpn %0d fails", target, pair.qpn[1]));

      // Read-response data at A
      pair   = pairs[2];
      victim = next_count(0, pair) + rng.range(0, 2);
      for (int i = 0; i < 4; i++) begin
        wqe = make_wqe(0, WQE_OP_READ, rng.range(100, 3 * pair.pmtu));
        if (next_count(0, pair) == victim) begin
          arms[0].push_back(env.mem_arm_error(0, 1'b1, wqe.local_address, wqe.length, random_resp()
                            ));
          lost(0, wqe.local_address, wqe.length);
        end
        post(0, pair, wqe);
      end
      ring(0, pair);
      env.model.qp_error(0, pair.qpn[0], EV_QP_FATAL);
      tb_note($sformatf(
              "host_err_write: A's write of Read data of qpn %0d WQE %0d fails", pair.qpn[0], victim
              ));

      // Later requests to B's failed QPs find them in ERR
      wait_state(1, pairs[0].qpn[1], QPS_ERR, 100000, "host_err_write Write");
      wait_state(1, pairs[1].qpn[1], QPS_ERR, 100000, "host_err_write Send");
      wait_state(0, pairs[2].qpn[0], QPS_ERR, 100000, "host_err_write Read");
      wait_complete("host_err_write first WQEs", 400000);

      // CQE write, while nothing else raises events
      cqe_phase(pairs[3]);
      for (int i = 0; i < 2; i++) begin
        // A requester that already ran out of retries is in ERR and refuses the doorbell
        if (env.model.qp(0, pairs[i].qpn[0]).state == QPS_ERR) begin
          tb_note($sformatf("host_err_write: A qpn %0d is in ERR already", pairs[i].qpn[0]));
          continue;
        end
        victim = next_count(0, pairs[i]);
        post_op(0, pairs[i], WQE_OP_WRITE, 500);
        post_op(0, pairs[i], WQE_OP_WRITE, 500);
        ring(0, pairs[i]);
        predict(0, pairs[i], victim, WC_RETRY_EXC_ERR);
      end

      random_ops(0, pairs[4], 10, 2 * pairs[4].pmtu);
      random_ops(1, pairs[4], 10, 2 * pairs[4].pmtu);
      wait_complete("host_err_write", 2000000);
      for (int i = 0; i < 4; i++) begin
        check_state(0, pairs[i].qpn[0], $sformatf("phase %0d requester", i));
        check_state(1, pairs[i].qpn[1], $sformatf("phase %0d responder", i));
      end
      for (int i = 0; i < 2; i++)
        tb_check(naks_to(1, pairs[i].qpn[0], AETH_TYPE_NAK, int'(NAK_REMOTE_OPERATIONAL)) + naks_to(
                 1, pairs[i].qpn[0], AETH_TYPE_NAK, int'(NAK_INVALID_REQUEST)) == 0,
                 "B answered a payload write error with a NAK");
      expect_counter(0, CNT_HOST_WR_ERRS, 2, 2);
      expect_counter(1, CNT_HOST_WR_ERRS, 2, 2);
      expect_counter(0, CNT_HOST_RD_ERRS, 0, 0);
      expect_counter(1, CNT_HOST_RD_ERRS, 0, 0);
      for (int i = 0; i < 3; i++) recover(pairs[i], 4);
      wait_complete("host_err_write recovery");
    endtask

    virtual function void check_final();
      super.check_final();
      for (int side = 0; side < 2; side++)
      foreach (arms[side][i])
      tb_check(env.mem_error_fired(side, arms[side][i]), "a host write error never fired");
    endfunction
  endclass

  // Remote errors: bad rkey, MR without the access, out of bounds, QP without the access,
  // Send longer than its receive, and an opcode out of sequence
  class test_remote_errors extends rcz_tb_error_test;
    string phase_names[6] = '{
        "bad rkey",
        "MR without access",
        "out of bounds",
        "QP without access",
        "Send too long",
        "opcode sequence"
    };
    int drop_rule;
    bit [1:0] expected_code[6];

    function new();
      super.new("remote_errors");
    endfunction

    // A Write Middle at the responder's expected PSN, with no First before it
    function byte_q_t middle_frame(pair_t pair, bit [23:0] psn);
      roce_header_t header = default_header();
      byte_q_t data;
      header.dst_mac = env.sw[1].mac;
      header.src_mac = env.sw[0].mac;
      header.dst_ip = env.sw[1].ip;
      header.src_ip = env.sw[0].ip;
      header.dqpn = 24'(pair.qpn[1]);
      header.opcode = OPC_WRITE_MIDDLE;
      header.migreq = 1'b1;
      header.psn = psn;
      header.udp_src_port = env.model.qp(0, pair.qpn[0]).sport;
      for (int unsigned i = 0; i < pair.pmtu; i++) data.push_back(8'(i));
      return build_roce_frame(header, data);
    endfunction

    virtual task run();
      // Each phase name is copied to a local first, because an element of phase_names passed
      // straight into a task that waits corrupts the heap of a Verilator build
      string what;
      pair_t pair;
      qp_attr_t attr[2];
      bit [2:0] code = pmtu_code(env.pmtu_max);
      rcz_sw_wqe wqe;
      int unsigned victim;
      bit [23:0] psn;
      bit [7:0] opcode;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      for (int phase = 0; phase < 6; phase++) begin
        attr[0] = attributes(code, random_psn());
        attr[1] = attributes(code, random_psn());
        if (phase == 3) attr[1].access = 2'b00;
        setup_pair(attr[0], attr[1], 6, 6, pair);
      end
      setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 6, 6, pair);

      // A region only for reads, and one not in the QP's domain, on B
      env.sw[1].mr_write(5, 8'h33, DEFAULT_PD, ACCESS_REMOTE_READ, 64'h0000_6000_0000_0000,
                         64'h10_0000, BUFFER_REGION);
      env.sw[1].mr_write(6, 8'h44, 16'd9, ACCESS_REMOTE_WRITE | ACCESS_REMOTE_READ,
                         64'h0000_6100_0000_0000, 64'h10_0000, BUFFER_REGION);

      for (int phase = 0; phase < 5; phase++) begin
        pair = pairs[phase];
        post_receives(1, pair, 8, 1000);
        for (int i = rng.range(0, 3); i > 0; i--)
        post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
        victim = next_count(0, pair);
        opcode = rng.permille(500) ? WQE_OP_WRITE : WQE_OP_READ;
        case (phase)
          0: begin
            wqe = make_wqe(0, opcode, rng.range(1, 3000));
            wqe.rkey = rng.permille(500) ? wqe.rkey ^ 32'h0000_0001 : wqe.rkey | 32'h0004_0000;
          end
          1: begin
            opcode = WQE_OP_WRITE;
            wqe = make_wqe(0, opcode, rng.range(1, 3000));
            if (rng.permille(500)) begin
              wqe.rkey = {14'd0, 10'd5, 8'h33};
              wqe.remote_address = 64'h0000_6000_0000_0000 + (wqe.remote_address - REMOTE_VA_BASE);
            end else begin
              wqe.rkey = {14'd0, 10'd6, 8'h44};
              wqe.remote_address = 64'h0000_6100_0000_0000 + (wqe.remote_address - REMOTE_VA_BASE);
            end
          end
          2: begin
            wqe = make_wqe(0, opcode, rng.range(64, 3000), 1'b0, 1'b1);
            wqe.remote_address = REMOTE_VA_BASE + BUFFER_REGION_BYTES - longint'(wqe.length) +
                longint'(rng.range(1, 63));
          end
          3: wqe = make_wqe(0, opcode, rng.range(1, 3000));
          default: begin
            opcode = WQE_OP_SEND;
            for (int i = 0; i < 2; i++) post_op(0, pair, WQE_OP_SEND, rng.range(1, 1000));
            victim = next_count(0, pair);
            wqe = make_wqe(0, WQE_OP_SEND, rng.range(1001, 2 * pair.pmtu));
          end
        endcase
        tb_note($sformatf(
                "remote_errors: %s on qpn %0d, WQE %0d (%s of %0d bytes)",
                phase_names[phase],
                pair.qpn[0],
                victim,
                opcode == WQE_OP_WRITE ? "Write" : opcode == WQE_OP_READ ? "Read" : "Send",
                wqe.length
                ));
        post(0, pair, wqe);
        for (int i = rng.range(1, 3); i > 0; i--)
        post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
        ring(0, pair);
        tb_check(model_wqe(0, pair, victim
                 ).predicted_status == (phase < 3 ? WC_REM_ACCESS_ERR : WC_REM_INV_REQ_ERR),
                 $sformatf(
                 "remote_errors: the model predicts %s for the %s case",
                 status_name(
                     model_wqe(0, pair, victim).predicted_status
                 ),
                 phase_names[phase]
                 ));
      end

      // The link drops A's first request, and a Write Middle with its PSN goes in instead
      pair = pairs[5];
      psn = env.model.qp(0, pair.qpn[0]).next_psn;
      drop_rule = env.link_rule(0, LINK_DROP, -1, pair.qpn[1], int'(psn), 1, -1);
      victim = next_count(0, pair);
      post_op(0, pair, WQE_OP_WRITE, rng.range(1, 200));
      for (int i = rng.range(1, 3); i > 0; i--) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
      ring(0, pair);
      predict(0, pair, victim, WC_REM_INV_REQ_ERR);
      while (env.link_rule_fired(0, drop_rule) == 0) env.wait_cycles(16);
      tb_note($sformatf("remote_errors: Write Middle at PSN 0x%06x into B qpn %0d", psn, pair.qpn[1]
              ));
      env.inject(1, middle_frame(pair, psn), 1'b0);

      random_ops(0, pairs[6], 10, 2 * pairs[6].pmtu);
      random_ops(1, pairs[6], 10, 2 * pairs[6].pmtu);
      wait_complete("remote_errors");
      for (int phase = 0; phase < 6; phase++) begin
        what = phase_names[phase];
        check_state(0, pairs[phase].qpn[0], what);
        what = {phase_names[phase], " responder"};
        check_state(1, pairs[phase].qpn[1], what);
      end
      for (int phase = 0; phase < 6; phase++) recover(pairs[phase], 4);
      wait_complete("remote_errors recovery");
    endtask

    virtual function void check_final();
      int unsigned naks;
      int code;
      super.check_final();
      for (int phase = 0; phase < 6; phase++) begin
        code = phase < 3 ? int'(NAK_REMOTE_ACCESS) : int'(NAK_INVALID_REQUEST);
        naks = naks_to(1, pairs[phase].qpn[0], AETH_TYPE_NAK, code);
        tb_check(naks >= 1, $sformatf(
                 "remote_errors: %s drew %0d NAKs with code %0d", phase_names[phase], naks, code));
      end
      tb_check(env.link_rule_fired(0, drop_rule) != 0, "the first request was never dropped");
    endfunction
  endclass

  // Retry exhaustion: a dead link for one QP, and a peer without receives, while other QPs
  // keep sending
  class test_retry_exhaustion extends rcz_tb_error_test;
    int unsigned retries;
    int unsigned rnr_retries;
    bit [23:0] dead_psn;
    bit [23:0] rnr_psn;

    function new();
      super.new("retry_exhaustion");
    endfunction

    virtual task run();
      pair_t pair;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      qp_attr_t attr;
      int unsigned victim;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      retries = rng.range(0, 7);
      rnr_retries = rng.range(0, 6);
      setup_pair(retry_attributes(code, retries, 7), attributes(code, random_psn()), 6, 6, pair);
      attr = retry_attributes(code, 7, rnr_retries);
      setup_pair(attr, attributes(code, random_psn()), 6, 6, pair);
      for (int i = 0; i < 3; i++)
        setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 6, 6, pair);

      // Every request of the first QP is dropped
      pair = pairs[0];
      for (int i = 0; i < 128; i++) void'(env.link_rule(0, LINK_DROP, -1, pair.qpn[1], -1, 1, -1));
      dead_psn = env.model.qp(0, pair.qpn[0]).next_psn;
      victim   = next_count(0, pair);
      for (int i = 0; i < 4; i++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 2 * pair.pmtu));
      ring(0, pair);
      predict(0, pair, victim, WC_RETRY_EXC_ERR);
      tb_note($sformatf(
              "retry_exhaustion: qpn %0d on a dead link, retry_cnt %0d", pair.qpn[0], retries));

      // No receive is posted for the second QP's Sends
      pair = pairs[1];
      rnr_psn = env.model.qp(0, pair.qpn[0]).next_psn;
      victim = next_count(0, pair);
      for (int i = 0; i < 3; i++) post_op(0, pair, WQE_OP_SEND, rng.range(1, 2 * pair.pmtu));
      ring(0, pair);
      predict(0, pair, victim, WC_RNR_RETRY_EXC_ERR);
      tb_note($sformatf(
              "retry_exhaustion: qpn %0d without receives, rnr_retry %0d", pair.qpn[0], rnr_retries
              ));

      for (int round = 0; round < 3; round++) begin
        for (int i = 2; i < 5; i++) begin
          random_ops(0, pairs[i], 6, 2 * pairs[i].pmtu);
          random_ops(1, pairs[i], 6, 2 * pairs[i].pmtu);
        end
        env.wait_cycles(rng.range(2000, 8000));
      end
      wait_complete("retry_exhaustion", 2000000);
      for (int i = 0; i < 2; i++) begin
        check_state(0, pairs[i].qpn[0], "requester");
        check_state(1, pairs[i].qpn[1], "responder");
      end
      expect_counter(0, CNT_RNR_NAKS_RCVD, rnr_retries + 1, rnr_retries + 1);
      expect_counter(1, CNT_RNR_NAKS_SENT, rnr_retries + 1, rnr_retries + 1);
    endtask

    virtual function void check_final();
      int unsigned sent;
      super.check_final();
      sent = requests_with_psn(0, pairs[0].qpn[1], dead_psn);
      tb_check(sent == retries + 1, $sformatf(
               "retry_exhaustion: PSN 0x%06x sent %0d times with retry_cnt %0d, expected %0d",
               dead_psn,
               sent,
               retries,
               retries + 1
               ));
      sent = requests_with_psn(0, pairs[1].qpn[1], rnr_psn);
      tb_check(sent == rnr_retries + 1, $sformatf(
               "retry_exhaustion: Send PSN 0x%06x sent %0d times with rnr_retry %0d, expected %0d",
               rnr_psn,
               sent,
               rnr_retries,
               rnr_retries + 1
               ));
      tb_check(naks_to(1, pairs[1].qpn[0], AETH_TYPE_RNR) == rnr_retries + 1, $sformatf(
               "retry_exhaustion: %0d RNR NAKs, expected %0d",
               naks_to(
                   1, pairs[1].qpn[0], AETH_TYPE_RNR
               ),
               rnr_retries + 1
               ));
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
