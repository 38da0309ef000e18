// Tests of late ACKs, state changes and resets in mid-traffic

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_reset_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;

  // Count Sends of a QP that left before the ACK covering the Send before them came back
  function automatic int unsigned sends_in_flight(rcz_tb_test test, pair_t pair,
                                                  int unsigned from_cycle);
    frame_q_t sent = test.frames_to(0, 1'b1, pair.qpn[1]);
    frame_q_t received = test.frames_to(0, 1'b0, pair.qpn[0]);
    rcz_tb_frame previous;
    int unsigned overlapped = 0;
    int unsigned acked_cycle;
    foreach (sent[i]) begin
      if (sent[i].first_cycle < from_cycle || sent[i].user[0] ||
          sent[i].info.opcode != OPC_SEND_ONLY)
        continue;
      if (previous != null) begin
        acked_cycle = 0;
        foreach (received[r]) begin
          if (received[r].last_cycle > previous.first_cycle && received[r].info.has_aeth &&
              received[r].info.aeth_syndrome[6:5] == AETH_TYPE_ACK &&
              !psn_before(
                  received[r].info.psn, previous.info.psn
              )) begin
            acked_cycle = received[r].last_cycle;
            break;
          end
        end
        if (acked_cycle == 0 || sent[i].first_cycle < acked_cycle) overlapped++;
      end
      previous = sent[i];
    end
    return overlapped;
  endfunction

  // Review finding 3 without link faults: the peer's host writes stall, its ACKs come after
  // the local ACK timeout, and the requester rewinds a WQE it already started
  class test_lost_final_ack extends rcz_tb_test;
    int unsigned probe_cycle;

    function new();
      super.new("lost_final_ack");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_a = attributes(code, random_psn());
      attr_a.timeout = 5'd1;
      setup_pair(attr_a, attributes(code, random_psn()), 6, 6, pair);
      post_receives(1, pair, 4, 4096);

      tb_note("lost_final_ack: B's host writes stall while A writes");
      env.mem_write_gap(1, 1000);
      for (int i = 0; i < 12; i++) post_op(0, pair, WQE_OP_WRITE, 4096);
      post_op(0, pair, WQE_OP_SEND, 1024);
      ring(0, pair);
      env.wait_cycles(20000);
      env.mem_write_gap(1, 0);
      wait_complete("lost_final_ack recovery");

      // Sends after the recovery must not go one at a time
      tb_note("lost_final_ack: eight Sends after the recovery");
      post_receives(1, pair, 8, 4096);
      probe_cycle = env.cycle();
      for (int i = 0; i < 8; i++) post_op(0, pair, WQE_OP_SEND, 256);
      ring(0, pair);
      wait_complete("lost_final_ack Sends");
      expect_counter(0, CNT_TIMEOUTS, 1, 1000);
      expect_counter(0, CNT_RETRANSMITS, 1, 1000);
    endtask

    virtual function void check_final();
      int unsigned overlapped = sends_in_flight(this, pairs[0], probe_cycle);
      tb_note($sformatf(
              "lost_final_ack: %0d of 7 Sends left before the previous one was acked", overlapped));
      tb_check(overlapped >= 1, "every Send waited for the ACK of the one before (held at LSN)");
    endfunction
  endclass

  // Review finding 6: Modify to RST and ERR, Destroy and QPN reuse, all in mid-traffic
  class test_reset_mid_traffic extends rcz_tb_test;
    int ring_fences[int][$];

    function new();
      super.new("reset_mid_traffic");
    endfunction

    task traffic(int first, int last, int count);
      for (int i = first; i <= last; i++) begin
        random_ops(0, pairs[i], count, 2 * pairs[i].pmtu);
        random_ops(1, pairs[i], count, 2 * pairs[i].pmtu);
      end
    endtask

    // No CQE may land in a reset QP's rings until it is connected again
    task fence_rings(int index);
      rcz_sw_qp entry;
      for (int side = 0; side < 2; side++) begin
        entry = env.sw[side].qps[pairs[index].qpn[side]];
        ring_fences[index].push_back(
            env.sw[side].port.fence_add(
            entry.scq_base, longint'(CQE_BYTES) << entry.sq_log, env.cycle()));
        ring_fences[index].push_back(
            env.sw[side].port.fence_add(
            entry.rcq_base, longint'(CQE_BYTES) << entry.rq_log, env.cycle()));
      end
    endtask

    // The first two handles are engine A's, the next two B's
    task unfence_rings(int index);
      if (!ring_fences.exists(index)) return;
      for (int i = 0; i < ring_fences[index].size(); i++)
        env.sw[i/2].port.fence_remove(ring_fences[index][i]);
      ring_fences.delete(index);
    endtask

    task to_state(int side, int qpn, qp_state_e state);
      qp_attr_t attr = default_attributes();
      range_t ranges[$];
      env.model.open_ranges(side, qpn, ranges);
      env.sw[side].modify_ok(qpn, MASK_STATE, state, attr);
      foreach (ranges[i])
        env.sw[side].add_fence(ranges[i].address, ranges[i].length, $sformatf(
                               "qpn %0d buffer open at its Modify into %s", qpn, state.name()));
    endtask

    task reconnect(int index);
      pair_t pair = pairs[index];
      bit [2:0] code = pmtu_code(pair.pmtu);
      unfence_rings(index);
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attributes(code, random_psn()),
                   attributes(code, random_psn()));
    endtask

    // Fill the free list so that a destroyed QPN is the next one Create returns
    task exhaust(int side, output int unsigned created);
      cmd_status_e status;
      created = 0;
      forever begin
        env.sw[side].command(CMD_CREATE, status);
        if (status != CMD_OK) break;
        created++;
      end
      env.sw[side].cache.delete(REG_CMD_QPN);
      tb_check(status == CMD_NO_QPN, $sformatf(
               "%s: Create ended with %s, expected NO_QPN", side == 0 ? "A" : "B", status.name()));
    endtask

    virtual task run();
      int unsigned created[2];
      int unsigned expected;
      int qpn;
      setup_pairs(5, 6, 6);
      traffic(0, 4, 12);
      env.wait_cycles(1500);

      tb_note("reset_mid_traffic: connection 0 to RST on both ends");
      fork
        to_state(0, pairs[0].qpn[0], QPS_RST);
        to_state(1, pairs[0].qpn[1], QPS_RST);
      join
      fence_rings(0);

      tb_note("reset_mid_traffic: connection 1 to ERR, B first");
      to_state(1, pairs[1].qpn[1], QPS_ERR);
      to_state(0, pairs[1].qpn[0], QPS_ERR);
      wait_complete("reset_mid_traffic flush");

      tb_note("reset_mid_traffic: connection 2 to RST, Destroy, and its QPNs reused");
      fork
        to_state(0, pairs[2].qpn[0], QPS_RST);
        to_state(1, pairs[2].qpn[1], QPS_RST);
      join
      fence_rings(2);
      for (int side = 0; side < 2; side++) begin
        expected = env.num_qp - 2 - env.sw[side].qps.size();
        exhaust(side, created[side]);
        tb_check(created[side] == expected, $sformatf(
                 "%s: %0d QPs created until NO_QPN, expected %0d",
                 env.sw[side].name,
                 created[side],
                 expected
                 ));
        env.sw[side].destroy_qp(pairs[2].qpn[side]);
        env.sw[side].create_qp(6, 6, qpn);
        tb_check(qpn == pairs[2].qpn[side], $sformatf(
                 "%s: Create after Destroy returned %0d, expected the freed %0d",
                 env.sw[side].name,
                 qpn,
                 pairs[2].qpn[side]
                 ));
      end

      tb_note("reset_mid_traffic: connections 0 to 2 come back");
      traffic(3, 4, 6);
      fork
        to_state(0, pairs[1].qpn[0], QPS_RST);
        to_state(1, pairs[1].qpn[1], QPS_RST);
      join
      reconnect(0);
      reconnect(1);
      connect_pair(env.sw[0], env.sw[1], pairs[2].qpn[0], pairs[2].qpn[1], attributes(
                   pmtu_code(pairs[2].pmtu), random_psn()), attributes(
                   pmtu_code(pairs[2].pmtu), random_psn()));
      traffic(0, 4, 10);
      wait_complete("reset_mid_traffic");
    endtask
  endclass

  // Accesses on every port in the first cycle after each reset, and a reset of one engine
  // in mid-traffic
  class test_first_cycle_after_reset extends rcz_tb_test;
    function new();
      super.new("first_cycle_after_reset");
    endfunction

    function byte_q_t arp(int side);
      byte_q_t frame;
      for (int i = 0; i < 6; i++) frame.push_back(8'hff);
      for (int i = 0; i < 6; i++) frame.push_back(8'(8'h20 + side));
      frame.push_back(8'h08);
      frame.push_back(8'h06);
      while (frame.size() < 60) frame.push_back(8'(frame.size()));
      return frame;
    endfunction

    // The ports that were driven in the first cycle
    function void check_first(int side, bit read, bit write);
      first_cycle_t ports = env.first_cycle_ports(side);
      string name = side == 0 ? "A" : "B";
      if (read) tb_check(ports.axil_arvalid, {name, ": no AXI4-Lite read in the first cycle"});
      if (write)
        tb_check(ports.axil_awvalid && ports.axil_wvalid, {
                 name, ": no AXI4-Lite write in the first cycle"});
      tb_check(ports.mac_rx_tvalid, {name, ": no frame on mac_rx in the first cycle"});
      tb_check(ports.mac_tx_tready && ports.exc_tready, {
               name, ": mac_tx or exc not ready in the first cycle"});
      tb_check(ports.axi_arready && ports.axi_awready && ports.axi_wready, {
               name, ": host memory not ready in the first cycle"});
    endfunction

    // Poll STATUS until the sweep ends and check its bound and the quiet ports
    task check_sweep(int side);
      bit [31:0] value;
      bit [1:0] resp;
      int unsigned issued;
      int unsigned last_busy = 0;
      int unsigned release_cycle = env.reset_release_cycle(side);
      int unsigned bound = (env.num_qp > 1024 ? env.num_qp : 1024) + 64;
      do begin
        issued = env.cycle();
        env.axil_access(side, 1'b0, REG_STATUS, 32'd0, value, resp);
        tb_check(resp == AXI_RESP_OKAY, $sformatf("STATUS read got resp %0d", resp));
        if (value[STATUS_INIT_BUSY]) last_busy = issued;
      end while (value[STATUS_INIT_BUSY] && env.cycle() - release_cycle < 4 * bound);
      tb_check(last_busy < release_cycle + bound, $sformatf(
               "%s: init sweep still busy %0d cycles after reset, bound %0d",
               side == 0 ? "A" : "B",
               last_busy - release_cycle,
               bound
               ));
      tb_check(env.rx_ready_first_cycle(side) > last_busy, $sformatf(
               "%s: mac_rx_tready rose at cycle %0d, during the sweep (busy at %0d)",
               side == 0 ? "A" : "B",
               env.rx_ready_first_cycle(
                   side
               ),
               last_busy
               ));
      tb_check(env.host_valid_cycles_since(side, 0) == 0 || env.host_valid_cycles_since(side, 0
               ) > last_busy, $sformatf(
               "%s: AXI4 request at cycle %0d, during the sweep",
               side == 0 ? "A" : "B",
               env.host_valid_cycles_since(
                   side, 0
               )
               ));
    endtask

    // Reset one engine with a register read and a frame waiting for its first cycle
    task reset_with_access(int side, bit write);
      bit [31:0] value;
      bit [ 1:0] resp;
      env.axil_delay(side, 0);
      fork
        env.reset_engine(side, 12);
        begin
          env.wait_cycles(2);
          env.inject(side, arp(side), 1'b0);
          env.axil_access(side, write, write ? REG_SQ_DOORBELL : REG_STATUS, {4'd0, 12'd5, 16'd1},
                          value, resp);
          if (write)
            tb_check(resp == AXI_RESP_SLVERR, $sformatf(
                     "%s: doorbell in the first cycle got resp %0d, expected SLVERR",
                     side == 0 ? "A" : "B",
                     resp
                     ));
          else
            tb_check(resp == AXI_RESP_OKAY && value[STATUS_INIT_BUSY], $sformatf(
                     "%s: STATUS in the first cycle read 0x%08x resp %0d",
                     side == 0 ? "A" : "B",
                     value,
                     resp
                     ));
        end
      join
      check_first(side, !write, write);
    endtask

    // Accesses during the sweep follow its rules
    task sweep_rules(int side);
      bit [31:0] value;
      bit [ 1:0] resp;
      env.axil_access(side, 1'b1, REG_LOCAL_IP, 32'hc0a8_0101, value, resp);
      tb_check(resp == AXI_RESP_OKAY, "LOCAL_IP write during the sweep refused");
      env.model.set_local(side, env.model.engines[side].mac, 32'hc0a8_0101);
      env.axil_access(side, 1'b1, REG_CMD_CTRL, 32'd0, value, resp);
      tb_check(resp == AXI_RESP_SLVERR, $sformatf("CMD_CTRL during the sweep got resp %0d", resp));
      env.axil_access(side, 1'b1, REG_RQ_DOORBELL, {4'd0, 12'd2, 16'd1}, value, resp);
      tb_check(resp == AXI_RESP_SLVERR, $sformatf("RQ_DOORBELL during the sweep got resp %0d", resp
               ));
      env.axil_access(side, 1'b0, REG_LOCAL_IP, 32'd0, value, resp);
      tb_check(value == 32'hc0a8_0101, $sformatf("LOCAL_IP reads 0x%08x after its write", value));
      env.axil_access(side, 1'b0, REG_STATUS, 32'd0, value, resp);
      tb_check(value[STATUS_INIT_BUSY], "the sweep ended before its rules were checked");
    endtask

    virtual task startup();
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 60, 10);
      fork
        reset_with_access(0, 1'b0);
        reset_with_access(1, 1'b1);
      join
      fork
        begin
          sweep_rules(0);
          check_sweep(0);
        end
        check_sweep(1);
      join
      for (int side = 0; side < 2; side++) env.axil_delay(side, 3);
      fork
        env.sw[0].init(48'h02_00_00_00_00_0a, 32'h0a_00_00_0a, env.num_qp, env.pmtu_max,
                       env.wqe_inflight);
        env.sw[1].init(48'h02_00_00_00_00_0b, 32'h0a_00_00_0b, env.num_qp, env.pmtu_max,
                       env.wqe_inflight);
      join
      start_pollers();
    endtask

    // One engine is reset alone; the peer flushes its QPs and both reconnect
    task reset_alone(int side);
      qp_attr_t attr = default_attributes();
      int qpn;
      tb_note($sformatf(
              "first_cycle_after_reset: engine %s reset in mid-traffic", side == 0 ? "A" : "B"));
      reset_with_access(side, 1'b0);
      check_sweep(side);
      env.axil_delay(side, 3);
      env.sw[side].init(side == 0 ? 48'h02_00_00_00_00_0a : 48'h02_00_00_00_00_0b,
                        side == 0 ? 32'h0a_00_00_0a : 32'h0a_00_00_0b, env.num_qp, env.pmtu_max,
                        env.wqe_inflight);
      foreach (pairs[i]) env.sw[1-side].modify_ok(pairs[i].qpn[1-side], MASK_STATE, QPS_ERR, attr);
      wait_complete("peer flush");
      foreach (pairs[i]) begin
        env.sw[1-side].modify_ok(pairs[i].qpn[1-side], MASK_STATE, QPS_RST, attr);
        env.sw[side].create_qp(6, 6, qpn);
        pairs[i].qpn[side] = qpn;
        connect_pair(env.sw[0], env.sw[1], pairs[i].qpn[0], pairs[i].qpn[1], attributes(
                     pmtu_code(pairs[i].pmtu), random_psn()), attributes(
                     pmtu_code(pairs[i].pmtu), random_psn()));
      end
    endtask

    task traffic(int count);
      foreach (pairs[i]) begin
        random_ops(0, pairs[i], count, 2 * pairs[i].pmtu);
        random_ops(1, pairs[i], count, 2 * pairs[i].pmtu);
      end
    endtask

    virtual task run();
      setup_pairs(3, 6, 6);
      traffic(8);
      wait_complete("first traffic");
      traffic(10);
      env.wait_cycles(800);
      reset_alone(0);
      traffic(8);
      env.wait_cycles(600);
      reset_alone(1);
      traffic(8);
      wait_complete("traffic after both resets");
    endtask
  endclass

  // Modify to ERR with 16 Reads in flight and their responses queued behind host writes
  class test_modify_err_16_inflight extends rcz_tb_test;
    int unsigned done_cycle;
    int unsigned in_flight;

    function new();
      super.new("modify_err_16_inflight");
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr = default_attributes();
      rcz_ref_qp entry;
      frame_q_t frames;
      int unsigned requests;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 6, 6, pair);
      post_receives(0, pair, 4, 1024);

      // A's host writes stall, so Read responses pile up in its receive buffer
      env.mem_write_gap(0, 1000);
      for (int i = 0; i < 24; i++) post_op(0, pair, WQE_OP_READ, 4096);
      ring(0, pair);
      do begin
        env.wait_cycles(32);
        frames   = frames_to(0, 1'b1, pair.qpn[1]);
        requests = 0;
        foreach (frames[i]) if (frames[i].info.opcode == OPC_READ_REQUEST) requests++;
      end while (requests < env.wqe_inflight && env.cycle() < 400000);
      env.wait_cycles(400);
      entry = env.model.qp(0, pair.qpn[0]);
      in_flight = entry.wqes.size() - entry.send_cqes;
      tb_note(
          $sformatf(
          "modify_err_16_inflight: %0d Read Requests sent, %0d WQEs incomplete", requests, in_flight
          ));
      tb_check(requests >= 16 && in_flight >= 16, "fewer than 16 WQEs in flight at the Modify");

      // The Modify waits for the queued writes, so release them after it starts
      fork
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_ERR, attr);
        begin
          env.wait_cycles(300);
          env.mem_write_gap(0, 0);
        end
      join
      done_cycle = env.cycle();
      wait_complete("modify_err_16_inflight flush");

      // Both ends restart and carry traffic again
      fork
        env.sw[0].modify_ok(pair.qpn[0], MASK_STATE, QPS_RST, attr);
        env.sw[1].modify_ok(pair.qpn[1], MASK_STATE, QPS_RST, attr);
      join
      connect_pair(env.sw[0], env.sw[1], pair.qpn[0], pair.qpn[1], attributes(3'd3, random_psn()),
                   attributes(3'd3, random_psn()));
      random_ops(0, pair, 10, 3000);
      random_ops(1, pair, 10, 3000);
      wait_complete("modify_err_16_inflight after reconnect");
    endtask

    // No payload write of the QP after its first flush CQE or after DONE
    virtual function void check_final();
      rcz_ref_qp   entry;
      int unsigned first_flush = 0;
      int unsigned flushed = 0;
      int unsigned landed;
      foreach (env.model.engines[0].retired[i]) begin
        if (env.model.engines[0].retired[i].qpn == pairs[0].qpn[0] &&
            env.model.engines[0].retired[i].incarnation == 0)
          entry = env.model.engines[0].retired[i];
      end
      if (entry == null) begin
        tb_fail("modify_err_16_inflight: the first incarnation of A's QP is not in the model");
        return;
      end
      foreach (entry.wqes[i]) begin
        if (entry.wqes[i].status == WC_WR_FLUSH_ERR) begin
          flushed++;
          if (first_flush == 0) first_flush = entry.wqes[i].cqe_cycle;
        end
      end
      tb_note($sformatf(
              "modify_err_16_inflight: %0d of %0d WQEs flushed, first flush CQE seen at cycle %0d, DONE at %0d",
              flushed,
              entry.wqes.size(),
              first_flush,
              done_cycle
              ));
      tb_check(flushed > 0, "no WQE was flushed");
      if (first_flush == 0 || first_flush > done_cycle) first_flush = done_cycle;
      foreach (entry.wqes[i]) begin
        for (int unsigned offset = 0; offset < entry.wqes[i].length; offset++) begin
          landed = env.sw[0].port.landed_cycle(entry.wqes[i].local_address + longint'(offset));
          if (landed > first_flush) begin
            tb_fail($sformatf(
                    "Read buffer of %s: byte %0d landed at cycle %0d, after cycle %0d",
                    entry.wqes[i].text(),
                    offset,
                    landed,
                    first_flush
                    ));
            break;
          end
        end
      end
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
