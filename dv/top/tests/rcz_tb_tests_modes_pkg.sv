// Tests of mode changes, commands and the in-flight ring

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_modes_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // Helpers for commands and Query
  class rcz_tb_mode_test extends rcz_tb_error_test;
    function new(string test_name);
      super.new(test_name);
    endfunction

    // Query one QP and compare every field with the model
    task check_query(int side, int qpn, string what);
      rcz_tb_sw sw = env.sw[side];
      rcz_ref_qp entry = env.model.qp(side, qpn);
      bit [31:0] value[bit [15:0]];
      bit [15:0] registers[$] = '{
          REG_CMD_STATE,
          REG_ATTR_ACCESS,
          REG_ATTR_DMAC_LO,
          REG_ATTR_DMAC_HI,
          REG_ATTR_DIP,
          REG_ATTR_SPORT,
          REG_ATTR_PMTU,
          REG_ATTR_DEST_QPN,
          REG_ATTR_RQ_PSN,
          REG_ATTR_SQ_PSN,
          REG_ATTR_TIMERS,
          REG_ATTR_RD_ATOMIC,
          REG_Q_SQ_BASE_LO,
          REG_Q_SQ_BASE_HI,
          REG_Q_SIZES,
          REG_Q_RQ_BASE_LO,
          REG_Q_RQ_BASE_HI,
          REG_Q_SCQ_BASE_LO,
          REG_Q_SCQ_BASE_HI,
          REG_Q_RCQ_BASE_LO,
          REG_Q_RCQ_BASE_HI,
          REG_Q_PD
      };
      bit [31:0] expected[bit [15:0]];
      qp_state_e state;
      int mismatches = 0;
      if (entry == null) begin
        tb_fail($sformatf("%s: %s: qpn %0d is not in the model", name, what, qpn));
        return;
      end
      sw.query(qpn, state);
      foreach (registers[i]) begin
        bit [31:0] data;
        sw.read(registers[i], data);
        value[registers[i]] = data;
      end
      expected[REG_CMD_STATE] = {29'd0, entry.state};
      expected[REG_ATTR_ACCESS] = {30'd0, entry.access};
      expected[REG_ATTR_DMAC_LO] = entry.dmac[31:0];
      expected[REG_ATTR_DMAC_HI] = {16'd0, entry.dmac[47:32]};
      expected[REG_ATTR_DIP] = entry.dip;
      expected[REG_ATTR_SPORT] = {16'd0, entry.sport};
      expected[REG_ATTR_PMTU] = {29'd0, entry.pmtu_value};
      expected[REG_ATTR_DEST_QPN] = {8'd0, 24'(entry.dest_qpn)};
      expected[REG_ATTR_RQ_PSN] = {8'd0, entry.rq_psn};
      expected[REG_ATTR_SQ_PSN] = {8'd0, entry.sq_psn};
      expected[REG_ATTR_TIMERS] = {
        11'd0,
        entry.min_rnr_timer,
        1'b0,
        3'(entry.rnr_retry),
        1'b0,
        3'(entry.retry_cnt),
        3'd0,
        entry.timeout
      };
      expected[REG_ATTR_RD_ATOMIC] = {
        19'd0, 5'(entry.max_dest_rd_atomic), 3'd0, 5'(entry.max_rd_atomic)
      };
      expected[REG_Q_SQ_BASE_LO] = entry.sq_base[31:0];
      expected[REG_Q_SQ_BASE_HI] = entry.sq_base[63:32];
      expected[REG_Q_SIZES] = {24'd0, 4'(entry.rq_log), 4'(entry.sq_log)};
      expected[REG_Q_RQ_BASE_LO] = entry.rq_base[31:0];
      expected[REG_Q_RQ_BASE_HI] = entry.rq_base[63:32];
      expected[REG_Q_SCQ_BASE_LO] = entry.scq_base[31:0];
      expected[REG_Q_SCQ_BASE_HI] = entry.scq_base[63:32];
      expected[REG_Q_RCQ_BASE_LO] = entry.rcq_base[31:0];
      expected[REG_Q_RCQ_BASE_HI] = entry.rcq_base[63:32];
      expected[REG_Q_PD] = {16'd0, entry.pd};
      foreach (registers[i]) begin
        if (value[registers[i]] != expected[registers[i]]) begin
          mismatches++;
          tb_fail($sformatf(
                  "%s: %s: Query of %s qpn %0d: register 0x%04x reads 0x%08x, the model has 0x%08x",
                  name,
                  what,
                  sw.name,
                  qpn,
                  registers[i],
                  value[registers[i]],
                  expected[registers[i]]
                  ));
        end
      end
      if (mismatches == 0)
        tb_note($sformatf(
                "%s: %s: Query of %s qpn %0d matches the model (%s)",
                name,
                what,
                sw.name,
                qpn,
                entry.state.name()
                ));
    endtask

    // Read events one at a time until one of a kind arrives for the QP; every event feeds the model
    task wait_event(int side, event_e kind, int qpn, int unsigned limit, output int unsigned seen);
      bit [31:0] value;
      int unsigned start = env.cycle();
      seen = 0;
      while (env.cycle() - start < limit) begin
        env.sw[side].read(REG_EVENT, value);
        if (value[31]) begin
          env.model.observe_event(side, event_e'(value[19:16]), int'(value[11:0]));
          if (event_e'(value[19:16]) == kind && int'(value[11:0]) == qpn) begin
            seen = env.cycle();
            return;
          end
        end else env.wait_cycles(32);
      end
    endtask

    // The first request frame of a WQE on the wire, or null
    function rcz_tb_frame first_request(int side, pair_t pair, rcz_ref_wqe wqe);
      frame_q_t frames = frames_to(side, 1'b1, pair.qpn[1-side]);
      foreach (frames[i]) begin
        if (frames[i].info.opcode > OPC_READ_REQUEST) continue;
        if (psn_distance(wqe.first_psn, frames[i].info.psn) < wqe.packets) return frames[i];
      end
      return null;
    endfunction
  endclass

  // RTS to SQD with WQEs in flight, doorbells in SQD, SQD to SQD, and back to RTS
  class test_sqd_drain extends rcz_tb_mode_test;
    int unsigned sqd_cycle;
    int unsigned drained_cycle;
    int unsigned rts_cycle;
    int unsigned posted_before;
    int unsigned bound;

    function new();
      super.new("sqd_drain");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = pmtu_code(env.pmtu_max);
      cmd_status_e status;
      frame_q_t received;
      rcz_ref_qp entry;
      rcz_tb_frame frame;
      int unsigned acked;
      int unsigned in_flight = 0;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      env.link_latency(600);
      setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 8, 8, pair);
      check_query(0, pair.qpn[0], "RTS");
      post_receives(1, pair, 64, 2 * pair.pmtu);
      for (int i = 0; i < 3 * int'(env.wqe_inflight); i++)
        post_op(0, pair, rng.permille(300) ? WQE_OP_READ : rng.permille(500
                ) ? WQE_OP_WRITE : WQE_OP_SEND, rng.range(1, 2 * pair.pmtu));
      ring(0, pair);
      posted_before = next_count(0, pair);
      env.wait_cycles(rng.range(300, 1500));

      tb_note("sqd_drain: Modify RTS to SQD with WQEs in flight");
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_SQD, attr);
      sqd_cycle = env.cycle();
      env.model.expect_event(0, EV_SQ_DRAINED, pair.qpn[0]);

      // WQEs covered by a response before the Modify bound how far the ring could have started
      received = frames_to(0, 1'b0, pair.qpn[0]);
      entry = env.model.qp(0, pair.qpn[0]);
      acked = 0;
      foreach (entry.wqes[i]) begin
        foreach (received[r]) begin
          if (received[r].last_cycle <= sqd_cycle && received[r].info.opcode >= OPC_READ_RESPONSE_FIRST &&
              !psn_before(
                  received[r].info.psn,
                  psn_add(
                      entry.wqes[i].first_psn, int'(entry.wqes[i].packets) - 1)
              )) begin
            acked = i + 1;
            break;
          end
        end
      end
      bound = acked + env.wqe_inflight;
      tb_note($sformatf(
              "sqd_drain: SQD at cycle %0d, %0d WQEs covered by then, none past WQE %0d may start",
              sqd_cycle,
              acked,
              bound - 1
              ));

      // SQD to SQD with attributes waits for the drain
      attr.timeout   = 5'd9;
      attr.retry_cnt = 3'd5;
      env.sw[0].modify(pair.qpn[0], MASK_TIMEOUT | MASK_RETRY_CNT, QPS_SQD, attr, status);
      tb_check(status == CMD_BUSY, $sformatf(
               "sqd_drain: SQD to SQD before the drain returned %s, expected BUSY", status.name()));
      check_query(0, pair.qpn[0], "SQD after BUSY");

      // Doorbells are accepted in SQD
      for (int i = 0; i < 6; i++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 3000));
      ring(0, pair);
      expect_counter(0, CNT_SQ_DB_REFUSED, 0, 0);

      wait_event(0, EV_SQ_DRAINED, pair.qpn[0], 400000, drained_cycle);
      tb_check(drained_cycle != 0, "sqd_drain: no SQ_DRAINED event");
      tb_note($sformatf("sqd_drain: SQ_DRAINED read at cycle %0d", drained_cycle));

      // No WQE that had sent a packet was still waiting for its covering response
      received = frames_to(0, 1'b0, pair.qpn[0]);
      foreach (entry.wqes[i]) begin
        frame = first_request(0, pair, entry.wqes[i]);
        if (frame == null || frame.first_cycle >= drained_cycle) continue;
        in_flight++;
        acked = 0;
        foreach (received[r]) begin
          if (received[r].last_cycle < drained_cycle &&
              received[r].info.opcode >= OPC_READ_RESPONSE_FIRST &&
              (received[r].info.opcode != OPC_ACKNOWLEDGE ||
               received[r].info.aeth_syndrome[6:5] == AETH_TYPE_ACK) &&
              !psn_before(
                  received[r].info.psn,
                  psn_add(
                      entry.wqes[i].first_psn, int'(entry.wqes[i].packets) - 1)
              )) begin
            acked = 1;
            break;
          end
        end
        tb_check(acked != 0, $sformatf(
                 "sqd_drain: SQ_DRAINED read at cycle %0d while %s, sent at cycle %0d, had no covering response",
                 drained_cycle,
                 entry.wqes[i].text(),
                 frame.first_cycle
                 ));
      end
      tb_note($sformatf("sqd_drain: %0d WQEs had sent packets before SQ_DRAINED", in_flight));
      tb_check(in_flight > 0, "sqd_drain: no WQE was in flight at the Modify");
      env.wait_cycles(3000);

      // Every WQE that sent a packet has completed, and no later one has sent
      foreach (entry.wqes[i]) begin
        frame = first_request(0, pair, entry.wqes[i]);
        if (frame == null) continue;
        tb_check(entry.wqes[i].completed, $sformatf(
                 "sqd_drain: %s sent a packet but has no CQE 3,000 cycles after SQ_DRAINED",
                 entry.wqes[i].text()
                 ));
      end

      env.sw[0].modify(pair.qpn[0], MASK_TIMEOUT | MASK_RETRY_CNT, QPS_SQD, attr, status);
      tb_check(status == CMD_OK, $sformatf(
               "sqd_drain: SQD to SQD after the drain returned %s", status.name()));
      check_query(0, pair.qpn[0], "SQD after its attributes changed");

      tb_note("sqd_drain: back to RTS");
      env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RTS, attr);
      rts_cycle = env.cycle();
      check_query(0, pair.qpn[0], "RTS again");
      wait_complete("sqd_drain");
      env.link_latency(0);
    endtask

    virtual function void check_final();
      rcz_ref_qp   entry = env.model.qp(0, pairs[0].qpn[0]);
      rcz_tb_frame frame;
      int unsigned started = 0;
      super.check_final();
      foreach (entry.wqes[i]) begin
        frame = first_request(0, pairs[0], entry.wqes[i]);
        if (frame == null) begin
          tb_fail($sformatf("sqd_drain: %s never sent", entry.wqes[i].text()));
          continue;
        end
        if (frame.first_cycle > sqd_cycle && frame.first_cycle < rts_cycle) begin
          started++;
          if (i >= int'(bound) || entry.wqes[i].count >= posted_before)
            tb_fail($sformatf(
                    "sqd_drain: %s started at cycle %0d, in SQD (cycles %0d to %0d)",
                    entry.wqes[i].text(),
                    frame.first_cycle,
                    sqd_cycle,
                    rts_cycle
                    ));
        end
      end
      tb_note($sformatf("sqd_drain: %0d WQEs sent their first packet in SQD", started));
    endfunction
  endclass

  // Review finding 18: Modify into RST and into ERR while the responder's payload writes wait
  // for their write responses
  class test_rst_write_fence extends rcz_tb_mode_test;
    range_t targets[2][$];
    int unsigned start_cycle[2];
    int unsigned done_cycle[2];

    function new();
      super.new("rst_write_fence");
    endfunction

    function void collect(int index, pair_t pair);
      rcz_ref_qp sender = env.model.qp(0, pair.qpn[0]);
      rcz_ref_qp receiver = env.model.qp(1, pair.qpn[1]);
      range_t range;
      foreach (sender.wqes[i]) begin
        if (sender.wqes[i].opcode != WQE_OP_WRITE || sender.wqes[i].target_host == 0) continue;
        range.address = sender.wqes[i].target_host;
        range.length  = longint'(sender.wqes[i].length);
        targets[index].push_back(range);
      end
      foreach (receiver.receives[i]) begin
        range.address = receiver.receives[i].address;
        range.length  = longint'(receiver.receives[i].length);
        targets[index].push_back(range);
      end
    endfunction

    function int unsigned last_landed(int index);
      int unsigned latest = 0;
      int unsigned landed;
      foreach (targets[index][t])
      for (longint unsigned offset = 0; offset < targets[index][t].length; offset++) begin
        landed = env.sw[1].port.landed_cycle(targets[index][t].address + offset);
        if (landed > latest) latest = landed;
      end
      return latest;
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = pmtu_code(env.pmtu_max);
      qp_state_e target;
      env.mem_fixed(0, 100, 20);
      env.mem_fixed(1, 100, 2500);
      for (int i = 0; i < 3; i++)
        setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 6, 6, pair);
      for (int index = 0; index < 2; index++) begin
        pair = pairs[index];
        post_receives(1, pair, 8, 2 * pair.pmtu);
        for (int i = 0; i < 8; i++)
        post_op(0, pair, WQE_OP_WRITE, rng.range(pair.pmtu, 3 * pair.pmtu));
        for (int i = 0; i < 6; i++) post_op(0, pair, WQE_OP_SEND, rng.range(1, 2 * pair.pmtu));
        ring(0, pair);
      end
      random_ops(0, pairs[2], 10, 2 * pairs[2].pmtu);
      env.wait_cycles(rng.range(1500, 3000));

      // B's QPs change while their payload writes wait 2,500 cycles for responses
      for (int index = 0; index < 2; index++) begin
        pair   = pairs[index];
        target = index == 0 ? QPS_RST : QPS_ERR;
        collect(index, pair);
        tb_note($sformatf("rst_write_fence: B qpn %0d to %s", pair.qpn[1], target.name()));
        start_cycle[index] = env.cycle();
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, target, attr);
        done_cycle[index] = env.cycle();
        foreach (targets[index][t])
        env.sw[1].add_fence(targets[index][t].address, targets[index][t].length, $sformatf(
                            "qpn %0d buffer after its Modify into %s", pair.qpn[1], target.name()));
        tb_note($sformatf(
                "rst_write_fence: Modify of B qpn %0d into %s took cycles %0d to %0d",
                pair.qpn[1],
                target.name(),
                start_cycle[index],
                done_cycle[index]
                ));
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_ERR, attr);
      end
      wait_complete("rst_write_fence flush");
      env.mem_fixed(1, 100, 20);
      for (int index = 0; index < 2; index++) begin
        check_query(1, pairs[index].qpn[1], "after the change");
        recover(pairs[index], 5);
      end
      wait_complete("rst_write_fence after reconnect");
    endtask

    virtual function void check_final();
      int unsigned latest;
      super.check_final();
      for (int index = 0; index < 2; index++) begin
        latest = last_landed(index);
        tb_note($sformatf(
                "rst_write_fence: last byte of connection %0d landed at cycle %0d, Modify %0d to %0d",
                index,
                latest,
                start_cycle[index],
                done_cycle[index]
                ));
        tb_check(latest > start_cycle[index], $sformatf(
                 "rst_write_fence: no write was pending when connection %0d's Modify started", index
                 ));
        tb_check(latest <= done_cycle[index], $sformatf(
                 "rst_write_fence: connection %0d: a payload write landed at cycle %0d, after DONE at %0d",
                 index,
                 latest,
                 done_cycle[index]
                 ));
      end
    endfunction
  endclass

  // Modify into ERR or RST while request frames are on a slow MAC: no frame of the QP may
  // end after the Modify completes
  class test_modify_mid_frame extends rcz_tb_mode_test;
    int unsigned changes;
    int unsigned near;

    function new();
      super.new("modify_mid_frame");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      bit [2:0] code = pmtu_code(env.pmtu_max);
      qp_state_e target;
      int unsigned done;
      frame_q_t frames;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 60, 20);
      env.tx_ready_gap(0, 600);
      env.axil_delay(0, 0);
      for (int i = 0; i < 3; i++)
        setup_pair(attributes(code, random_psn()), attributes(code, random_psn()), 6, 6, pair);
      for (int round = 0; round < 6; round++) begin
        foreach (pairs[i]) begin
          for (int n = 0; n < 10; n++)
          post_op(0, pairs[i], WQE_OP_WRITE, rng.range(2, 3) * pairs[i].pmtu);
          ring(0, pairs[i]);
        end
        env.wait_cycles(rng.range(400, 3000));
        pair   = pairs[rng.below(pairs.size())];
        target = rng.permille(500) ? QPS_ERR : QPS_RST;
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, target, attr);
        done = env.cycle();
        changes++;
        frames = frames_to(0, 1'b1, pair.qpn[1]);
        foreach (frames[i])
        if (frames[i].first_cycle + 400 > done && frames[i].first_cycle <= done) near++;
        tb_note($sformatf(
                "modify_mid_frame: round %0d, A qpn %0d into %s done at cycle %0d",
                round,
                pair.qpn[0],
                target.name(),
                done
                ));
        wait_complete($sformatf("modify_mid_frame round %0d", round));
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
        if (target == QPS_ERR) env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
        connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attributes(code, random_psn()),
                     attributes(code, random_psn()));
      end
      wait_complete("modify_mid_frame");
      env.tx_ready_gap(0, 0);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_note($sformatf(
              "modify_mid_frame: %0d changes, %0d request frames started within 400 cycles before DONE",
              changes,
              near
              ));
      tb_check(near > 0, "modify_mid_frame: no frame was on the wire near a Modify");
    endfunction
  endclass

  // Every command in states that refuse it, with Query after each change
  class test_qp_commands extends rcz_tb_mode_test;
    int unsigned refused;
    int unsigned tried;

    function new();
      super.new("qp_commands");
    endfunction

    // One Modify; the model gives the status, and a refused one changes nothing
    task try_modify(int side, int qpn, bit [12:0] mask, bit [2:0] target, qp_attr_t attr,
                    string what);
      cmd_status_e status;
      cmd_status_e expected = env.model.modify_status(
          side,
          qpn,
          mask,
          target,
          attr.pmtu,
          attr.max_rd_atomic,
          attr.max_dest_rd_atomic,
          env.pmtu_max
      );
      env.sw[side].modify(qpn, mask, qp_state_e'(target), attr, status);
      tried++;
      if (status != CMD_OK) refused++;
      tb_check(status == expected, $sformatf(
               "%s: %s: Modify of qpn %0d to state %0d mask 0x%04x returned %s, expected %s",
               name,
               what,
               qpn,
               target,
               mask,
               status.name(),
               expected.name()
               ));
    endtask

    // Random masks and every target from the current state, all refused or harmless
    task sweep_state(int side, int qpn, string what);
      qp_attr_t attr;
      bit [12:0] mask;
      rcz_ref_qp entry;
      qp_state_e from;
      cmd_status_e expected;
      for (int target = 0; target < 8; target++) begin
        for (int n = 0; n < 3; n++) begin
          entry = env.model.qp(side, qpn);
          from = entry.state;
          attr = default_attributes();
          attr.pmtu = 3'(rng.range(0, 7));
          attr.max_rd_atomic = 5'(rng.range(0, 20));
          attr.max_dest_rd_atomic = 5'(rng.range(0, 20));
          mask = 13'(rng.next32()) | MASK_STATE;
          if (n == 0) mask = MASK_STATE;
          expected = env.model.modify_status(
              side,
              qpn,
              mask,
              3'(target),
              attr.pmtu,
              attr.max_rd_atomic,
              attr.max_dest_rd_atomic,
              env.pmtu_max
          );

          // Only refused Modifies here; legal ones are made on purpose
          if (expected == CMD_OK) continue;
          try_modify(side, qpn, mask, 3'(target), attr, {what, " sweep"});
        end
      end
      if (env.model.qp(side, qpn).state != QPS_RST)
        qpn_command(side, CMD_DESTROY, qpn, CMD_BAD_STATE, {"Destroy in ", what});
      check_query(side, qpn, {what, " after refused Modifies"});
    endtask

    task expect_command(int side, cmd_op_e op, cmd_status_e expected, string what);
      cmd_status_e status;
      env.sw[side].command(op, status);
      tried++;
      tb_check(status == expected, $sformatf(
               "%s: %s returned %s, expected %s", name, what, status.name(), expected.name()));
    endtask

    task qpn_command(int side, cmd_op_e op, int qpn, cmd_status_e expected, string what);
      env.sw[side].write_cached(REG_CMD_QPN, 32'(qpn));
      expect_command(side, op, expected, $sformatf("%s of qpn %0d", what, qpn));
    endtask

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      qp_attr_t bad;
      qp_attr_t ends[2];
      bit [2:0] code = pmtu_code(env.pmtu_max);
      int qpn;
      int side = 0;
      int unsigned drained;
      bit [31:0] value;
      bit [1:0] resp;
      for (int s = 0; s < 2; s++) env.mem_fixed(s, 60, 20);

      // Command codes and QPNs
      for (int op = 7; op < 16; op++)
        expect_command(side, cmd_op_e'(op), CMD_BAD_OP, $sformatf("command code %0d", op));
      expect_command(side, CMD_NOP, CMD_OK, "NOP");
      for (int i = 0; i < 3; i++) begin
        int number = i == 0 ? 0 : i == 1 ? 1 : int'(env.num_qp) - 1;
        qpn_command(side, CMD_QUERY, number, CMD_BAD_QPN, "Query");
        qpn_command(side, CMD_DESTROY, number, CMD_BAD_QPN, "Destroy");
        qpn_command(side, CMD_MODIFY, number, CMD_BAD_QPN, "Modify");
      end
      if (env.num_qp < 4096) qpn_command(side, CMD_QUERY, int'(env.num_qp), CMD_BAD_QPN, "Query");

      // Create with a misaligned ring, and an MR past 2^64
      env.sw[side].write(REG_Q_RCQ_BASE_LO, 32'h0000_0010);
      env.sw[side].cache.delete(REG_Q_RCQ_BASE_LO);
      expect_command(side, CMD_CREATE, CMD_BAD_ATTR, "Create with a misaligned receive CQ");
      env.sw[side].write_cached(REG_MR_INDEX, 32'd9);
      env.sw[side].write_cached(REG_MR_VA_LO, 32'hffff_f000);
      env.sw[side].write_cached(REG_MR_VA_HI, 32'hffff_ffff);
      env.sw[side].write_cached(REG_MR_LENGTH, 32'h0000_2000);
      expect_command(side, CMD_MR_WRITE, CMD_BAD_MR, "MR write past 2^64");
      env.sw[side].cache.delete(REG_MR_INDEX);

      // Walk one QP through its states with the peer's help
      env.sw[0].create_qp(6, 6, qpn);
      pair.qpn[0] = qpn;
      env.sw[1].create_qp(6, 6, qpn);
      pair.qpn[1] = qpn;
      pair.pmtu   = pmtu_bytes(code);
      pairs.push_back(pair);
      env.model.connect(0, pair.qpn[0], pair.qpn[1]);
      check_query(0, pair.qpn[0], "after Create");
      ring(0, pair);
      sweep_state(0, pair.qpn[0], "RST");

      attr = attributes(code, random_psn());
      attr.dmac = env.sw[1].mac;
      attr.dip = env.sw[1].ip;
      attr.dest_qpn = pair.qpn[1];
      try_modify(0, pair.qpn[0], MASK_STATE, 3'(QPS_INIT), attr, "RST to INIT without ACCESS");
      try_modify(0, pair.qpn[0], MASK_STATE | MASK_ACCESS, 3'(QPS_INIT), attr, "RST to INIT");
      check_query(0, pair.qpn[0], "INIT");
      ring(0, pair);
      sweep_state(0, pair.qpn[0], "INIT");
      try_modify(0, pair.qpn[0], MASK_ACCESS, 3'(QPS_INIT), attr, "INIT to INIT");
      bad = attr;
      bad.pmtu = 3'd6;
      try_modify(0, pair.qpn[0], RTR_MASK, 3'(QPS_RTR), bad, "INIT to RTR with PMTU code 6");
      bad.pmtu = 3'd0;
      try_modify(0, pair.qpn[0], RTR_MASK, 3'(QPS_RTR), bad, "INIT to RTR with PMTU code 0");
      bad = attr;
      bad.max_dest_rd_atomic = 5'd17;
      try_modify(0, pair.qpn[0], RTR_MASK, 3'(QPS_RTR), bad, "INIT to RTR with 17 Reads");
      try_modify(0, pair.qpn[0], RTR_MASK & ~MASK_RQ_PSN, 3'(QPS_RTR), attr,
                 "INIT to RTR without RQ_PSN");
      check_query(0, pair.qpn[0], "INIT after refused RTR");

      // A to RTR alone, then both ends to RTR and RTS
      ends[0] = attributes(code, random_psn());
      ends[1] = attributes(code, random_psn());
      for (int s = 0; s < 2; s++) begin
        ends[s].dmac = env.sw[1-s].mac;
        ends[s].dip = env.sw[1-s].ip;
        ends[s].dest_qpn = pair.qpn[1-s];
        ends[s].rq_psn = ends[1-s].sq_psn;
      end
      bring_to_rtr(env.sw[0], pair.qpn[0], ends[0]);
      check_query(0, pair.qpn[0], "RTR");
      ring(0, pair);
      sweep_state(0, pair.qpn[0], "RTR");
      try_modify(0, pair.qpn[0], RTS_MASK & ~MASK_TIMEOUT, 3'(QPS_RTS), ends[0],
                 "RTR to RTS without TIMEOUT");
      bring_to_rtr(env.sw[1], pair.qpn[1], ends[1]);
      fork
        env.sw[0].modify_ok(pair.qpn[0], RTS_MASK, QPS_RTS, ends[0]);
        env.sw[1].modify_ok(pair.qpn[1], RTS_MASK, QPS_RTS, ends[1]);
      join
      check_query(0, pair.qpn[0], "RTS");
      check_query(1, pair.qpn[1], "peer RTS");
      sweep_state(0, pair.qpn[0], "RTS");
      bad = env.sw[0].qps[pair.qpn[0]].attr;
      bad.max_rd_atomic = 5'd20;
      try_modify(0, pair.qpn[0], MASK_ACCESS | MASK_MIN_RNR_TIMER, 3'(QPS_RTS), bad, "RTS to RTS");
      try_modify(0, pair.qpn[0], MASK_TIMEOUT, 3'(QPS_RTS), bad, "RTS to RTS with TIMEOUT");
      check_query(0, pair.qpn[0], "RTS after RTS to RTS");
      random_ops(0, pair, 6, 2 * pair.pmtu);
      wait_complete("qp_commands RTS traffic");

      // SQD and back
      try_modify(0, pair.qpn[0], MASK_STATE, 3'(QPS_SQD), bad, "RTS to SQD");
      env.model.expect_event(0, EV_SQ_DRAINED, pair.qpn[0]);
      wait_event(0, EV_SQ_DRAINED, pair.qpn[0], 100000, drained);
      tb_check(drained != 0, "qp_commands: no SQ_DRAINED after RTS to SQD");
      check_query(0, pair.qpn[0], "SQD");
      sweep_state(0, pair.qpn[0], "SQD");
      bad = env.sw[0].qps[pair.qpn[0]].attr;
      bad.timeout = 5'd12;
      bad.retry_cnt = 3'd3;
      bad.rnr_retry = 3'd2;
      bad.max_rd_atomic = 5'd8;
      try_modify(0, pair.qpn[0],
                 MASK_TIMEOUT | MASK_RETRY_CNT | MASK_RNR_RETRY | MASK_MAX_RD_ATOMIC, 3'(QPS_SQD),
                 bad, "SQD to SQD");
      check_query(0, pair.qpn[0], "SQD after SQD to SQD");
      try_modify(0, pair.qpn[0], MASK_STATE | MASK_ACCESS, 3'(QPS_RTS), bad, "SQD to RTS");
      check_query(0, pair.qpn[0], "RTS after SQD");
      random_ops(0, pair, 6, 2 * pair.pmtu);
      wait_complete("qp_commands traffic after SQD");

      // ERR, then RST, then Destroy
      qpn_command(0, CMD_DESTROY, pair.qpn[0], CMD_BAD_STATE, "Destroy in RTS");
      try_modify(0, pair.qpn[0], MASK_STATE, 3'(QPS_ERR), bad, "RTS to ERR");
      check_query(0, pair.qpn[0], "ERR");
      ring(0, pair);
      env.sw[0].read(REG_CMD_STATUS, value);
      sweep_state(0, pair.qpn[0], "ERR");
      qpn_command(0, CMD_DESTROY, pair.qpn[0], CMD_BAD_STATE, "Destroy in ERR");
      try_modify(0, pair.qpn[0], 13'd0, 3'(QPS_ERR), bad, "ERR to ERR without STATE");
      try_modify(0, pair.qpn[0], MASK_STATE, 3'(QPS_RST), bad, "ERR to RST");
      try_modify(1, pair.qpn[1], MASK_STATE, 3'(QPS_RST), bad, "peer RTS to RST");
      check_query(0, pair.qpn[0], "RST again");
      try_modify(0, pair.qpn[0], 13'd0, 3'(QPS_RST), bad, "RST to RST without STATE");
      check_query(0, pair.qpn[0], "RST after RST to RST");

      // An RQ doorbell in RST is ignored without a count
      env.axil_access(0, 1'b1, REG_RQ_DOORBELL, {4'd0, 12'(pair.qpn[0]), 16'd3}, value, resp);
      tb_check(resp == AXI_RESP_OKAY, "qp_commands: RQ doorbell in RST refused on the bus");
      env.sw[0].destroy_qp(pair.qpn[0]);
      qpn_command(0, CMD_QUERY, pair.qpn[0], CMD_BAD_QPN, "Query after Destroy");
      env.axil_access(0, 1'b1, REG_SQ_DOORBELL, {4'd0, 12'(pair.qpn[0]), 16'd1}, value, resp);
      env.model.sq_doorbell_refused(0, pair.qpn[0]);
      tb_note($sformatf("qp_commands: %0d commands, %0d refused", tried, refused));
    endtask
  endclass

  // Modify to RST in mid-traffic, Destroy, and Create reusing the QPN with traffic on it
  class test_qp_reuse extends rcz_tb_mode_test;
    int ring_fences[$];

    function new();
      super.new("qp_reuse");
    endfunction

    virtual task run();
      qp_attr_t attr = default_attributes();
      cmd_status_e status;
      rcz_sw_qp old_qp;
      int unsigned created;
      int qpn;
      setup_pairs(3, 6, 6);
      foreach (pairs[i]) begin
        random_ops(0, pairs[i], 10, 2 * pairs[i].pmtu);
        random_ops(1, pairs[i], 10, 2 * pairs[i].pmtu);
      end
      env.wait_cycles(rng.range(500, 2000));

      tb_note("qp_reuse: connection 0 to RST in mid-traffic on both ends");
      fork
        env.sw[0].modify_ok(pairs[0].qpn[0], MASK_STATE, QPS_RST, attr);
        env.sw[1].modify_ok(pairs[0].qpn[1], MASK_STATE, QPS_RST, attr);
      join
      for (int side = 0; side < 2; side++) begin
        old_qp = env.sw[side].qps[pairs[0].qpn[side]];
        ring_fences.push_back(env.sw[side].port.fence_add(
                              old_qp.scq_base, longint'(CQE_BYTES) << old_qp.sq_log, env.cycle()));
        ring_fences.push_back(env.sw[side].port.fence_add(
                              old_qp.rcq_base, longint'(CQE_BYTES) << old_qp.rq_log, env.cycle()));
        check_query(side, pairs[0].qpn[side], "RST in mid-traffic");
      end

      tb_note("qp_reuse: Destroy and Create until the QPN comes back");
      for (int side = 0; side < 2; side++) begin
        created = 0;
        forever begin
          env.sw[side].command(CMD_CREATE, status);
          if (status != CMD_OK) break;
          created++;
        end
        env.sw[side].cache.delete(REG_CMD_QPN);
        tb_check(status == CMD_NO_QPN, $sformatf("qp_reuse: Create ended with %s", status.name()));
        tb_check(created == env.num_qp - 2 - env.sw[side].qps.size(), $sformatf(
                 "qp_reuse: %0d QPs created until NO_QPN, expected %0d",
                 created,
                 env.num_qp - 2 - env.sw[side].qps.size()
                 ));
        env.sw[side].destroy_qp(pairs[0].qpn[side]);
        env.sw[side].write_cached(REG_CMD_QPN, 32'(pairs[0].qpn[side]));
        env.sw[side].command(CMD_QUERY, status);
        tb_check(status == CMD_BAD_QPN, $sformatf(
                 "qp_reuse: Query after Destroy returned %s", status.name()));
        env.sw[side].create_qp(7, 7, qpn);
        tb_check(qpn == pairs[0].qpn[side], $sformatf(
                 "qp_reuse: Create returned %0d, expected the freed %0d", qpn, pairs[0].qpn[side]));
        check_query(side, qpn, "the reused QPN after Create");
      end
      connect_pair(env.sw[0], env.sw[1], pairs[0].qpn[0], pairs[0].qpn[1], attributes(
                   pmtu_code(pairs[0].pmtu), random_psn()), attributes(
                   pmtu_code(pairs[0].pmtu), random_psn()));
      for (int side = 0; side < 2; side++)
        check_query(side, pairs[0].qpn[side], "reused QP in RTS");
      foreach (pairs[i]) begin
        random_ops(0, pairs[i], 10, 2 * pairs[i].pmtu);
        random_ops(1, pairs[i], 10, 2 * pairs[i].pmtu);
      end
      wait_complete("qp_reuse");
    endtask
  endclass

  // Fill the in-flight ring of the highest QPN; no more than WQE_INFLIGHT WQEs are between
  // their first packet and their covering response
  class test_inflight_fill extends rcz_tb_mode_test;
    int unsigned peak;
    int unsigned wqes;

    function new();
      super.new("inflight_fill");
    endfunction

    // Take every QPN up to the last, which the next Create must return
    task take_qpns(int side);
      cmd_status_e status;
      int unsigned count = 0;
      int qpn;
      while (count < env.num_qp - 3) begin
        env.sw[side].command(CMD_CREATE, status);
        if (status != CMD_OK) break;
        count++;
      end
      env.sw[side].cache.delete(REG_CMD_QPN);
      env.sw[side].create_qp(8, 8, qpn);
      tb_check(qpn == int'(env.num_qp) - 1, $sformatf(
               "inflight_fill: %s: Create returned %0d after %0d, expected %0d",
               env.sw[side].name,
               qpn,
               count,
               env.num_qp - 1
               ));
      env.sw[side].command(CMD_CREATE, status);
      env.sw[side].cache.delete(REG_CMD_QPN);
      tb_check(status == CMD_NO_QPN, $sformatf(
               "inflight_fill: %s: Create past NUM_QP returned %s", env.sw[side].name, status.name()
               ));
    endtask

    virtual task run();
      pair_t pair;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 60, 20);
      fork
        take_qpns(0);
        take_qpns(1);
      join
      pair.qpn[0] = int'(env.num_qp) - 1;
      pair.qpn[1] = int'(env.num_qp) - 1;
      pair.pmtu   = pmtu_bytes(code);
      pairs.push_back(pair);
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attributes(code, random_psn()),
                   attributes(code, random_psn()));
      check_query(0, pair.qpn[0], "highest QPN");
      env.link_latency(2000);
      wqes = 3 * env.wqe_inflight;
      for (int i = 0; i < int'(wqes); i++) post_op(0, pair, WQE_OP_WRITE, rng.range(1, 48), 1'b1);
      ring(0, pair);
      wait_complete("inflight_fill");
      env.link_latency(0);
    endtask

    virtual function void check_final();
      rcz_ref_qp entry = env.model.qp(0, pairs[0].qpn[0]);
      frame_q_t received = frames_to(0, 1'b0, pairs[0].qpn[0]);
      rcz_tb_frame frame;
      int unsigned starts[$];
      int unsigned ends[$];
      int unsigned covered;
      int unsigned open;
      super.check_final();
      foreach (entry.wqes[i]) begin
        frame   = first_request(0, pairs[0], entry.wqes[i]);
        covered = 0;
        foreach (received[r]) begin
          if (received[r].info.opcode == OPC_ACKNOWLEDGE &&
              received[r].info.aeth_syndrome[6:5] == AETH_TYPE_ACK &&
              !psn_before(
                  received[r].info.psn, entry.wqes[i].first_psn
              )) begin
            covered = received[r].last_cycle;
            break;
          end
        end
        if (frame == null || covered == 0) begin
          tb_fail($sformatf(
                  "inflight_fill: %s has no first packet or covering ACK", entry.wqes[i].text()));
          continue;
        end
        starts.push_back(frame.first_cycle);
        ends.push_back(covered);
      end

      // The most intervals open at once
      foreach (starts[i]) begin
        open = 0;
        foreach (starts[j]) if (starts[j] <= starts[i] && ends[j] > starts[i]) open++;
        if (open > peak) peak = open;
      end
      tb_note($sformatf(
              "inflight_fill: %0d WQEs, at most %0d between first packet and ACK, WQE_INFLIGHT %0d",
              wqes,
              peak,
              env.wqe_inflight
              ));
      tb_check(peak <= env.wqe_inflight, "inflight_fill: more WQEs in flight than WQE_INFLIGHT");
      tb_check(peak == env.wqe_inflight, "inflight_fill: the in-flight ring never filled");
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
