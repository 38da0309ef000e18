// Tests of the builder's report review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_txhold_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;
  import rcz_tb_tests_rev_errq_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // As errq_modify_tx_hold, but the frame held on B's mac_tx is a Read response of QP R, and
  // software moves R into ERR. "Modify" in the interface specification lets the Modify wait for
  // R's frame, and has the engine move other QPs to ERR meanwhile, so E's QP_ACCESS_ERR must
  // enter the event FIFO while the hold lasts.
  class test_txhold_modify_response_hold extends test_errq_modify_tx_hold;

    function new();
      super.new();
      name = "txhold_modify_response_hold";
    endfunction

    virtual task run();
      pair_t reader;
      pair_t victim;
      rcz_sw_wqe wqe;
      frame_q_t arrived;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      qp_attr_t attr = default_attributes();
      bit [31:0] value;
      int unsigned start;
      int unsigned seen;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, reader);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, victim);
      note_pair(reader);
      note_pair(victim);

      // A's Read of R is served by B into a held mac_tx
      env.tx_ready_gap(1, 1000);
      post_op(0, reader, WQE_OP_READ, 4 * reader.pmtu);
      ring(0, reader);
      env.wait_cycles(StartWait);
      arrived = frames_to(1, 1'b0, reader.qpn[1]);
      tb_check(arrived.size() == 1, $sformatf(
               "%s: test setup: %0d Read requests reached B, expected 1", name, arrived.size()));
      tb_note($sformatf(
              "%s: mac_tx of B held since before the Read of B qpn %0d, %0d frames sent by B",
              name,
              reader.qpn[1],
              env.tx_frames(1)
              ));

      // R goes to ERR behind its held response
      modify_qpn = reader.qpn[1];
      env.sw[1].write_cached(REG_CMD_QPN, 32'(reader.qpn[1]));
      env.sw[1].write_cached(REG_CMD_MASK, {19'd0, MASK_STATE});
      env.sw[1].write_cached(REG_CMD_STATE, {29'd0, QPS_ERR});
      env.model.allow_flush(1, reader.qpn[1]);
      env.sw[1].write(REG_CMD_CTRL, {28'd0, CMD_MODIFY});
      env.wait_cycles(500);
      env.sw[1].read(REG_CMD_STATUS, value);
      if (value[CMD_STATUS_DONE]) finish_modify(value);
      tb_check(!modified, $sformatf(
               "%s: test setup: the Modify of R into ERR did not wait for its response frame",
               name));

      // A's Write with a bad rkey reaches B's QP E
      wqe = make_wqe(0, WQE_OP_WRITE, 256);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(0, victim, wqe);
      ring(0, victim);
      start = env.cycle();
      do begin
        env.wait_cycles(16);
        arrived = frames_to(1, 1'b0, victim.qpn[1]);
      end while (arrived.size() == 0 && env.cycle() - start < ErrorLimit);
      if (arrived.size() == 0) begin
        tb_fail($sformatf("%s: test setup: the bad Write never reached B", name));
        env.tx_ready_gap(1, 0);
        return;
      end
      tb_note($sformatf(
              "%s: bad rkey Write reached B qpn %0d at cycle %0d, the Modify of R %s",
              name,
              victim.qpn[1],
              arrived[0].last_cycle,
              modified ? "done" : "waits"
              ));

      // E's event while the Modify waits
      poll(EventLimit, victim.qpn[1], seen);
      if (seen != 0)
        tb_note($sformatf(
                "%s: QP_ACCESS_ERR of E read %0d cycles after the Write arrived, Modify of R %s",
                name,
                seen - arrived[0].last_cycle,
                modified ? "done" : "waiting"
                ));
      tb_check(seen != 0, $sformatf(
               "%s: no QP_ACCESS_ERR of B qpn %0d within %0d cycles while the Modify of R waits for mac_tx",
               name,
               victim.qpn[1],
               EventLimit
               ));
      tb_check(!modified, $sformatf("%s: test setup: the Modify of R ended during the hold", name));

      // Released, the Modify and the event follow
      env.tx_ready_gap(1, 0);
      tb_note($sformatf("%s: mac_tx released at cycle %0d", name, env.cycle()));
      if (seen == 0) begin
        poll(20000, victim.qpn[1], seen);
        tb_note($sformatf(
                "%s: QP_ACCESS_ERR of E read at cycle %0d, after the release", name, seen));
      end
      start = env.cycle();
      while (!modified && env.cycle() - start < 20000) begin
        env.sw[1].read(REG_CMD_STATUS, value);
        if (value[CMD_STATUS_DONE]) finish_modify(value);
        else env.wait_cycles(16);
      end
      tb_check(modified, $sformatf("%s: the Modify of R never completed", name));

      // A's Read can lose its last responses, so A's end of R is flushed
      env.wait_cycles(2000);
      env.model.allow_flush(0, reader.qpn[0]);
      env.sw[0].modify_ok(reader.qpn[0], MASK_STATE, QPS_ERR, attr);
      wait_complete(name, 100000);
      check_state(1, victim.qpn[1], "bad rkey responder");
      check_state(1, reader.qpn[1], "modified reader");
    endtask
  endclass

  // B's mac_tx_tready is held low under a Write frame of QP P. A Create on B makes a row reset,
  // which the builder counts as a change to report. "Modify" in the interface specification
  // says that every command other than a Modify into ERR or RST completes without waiting for
  // traffic, so the Create must complete while the hold lasts.
  class test_txhold_create_tx_hold extends test_errq_command_tx_hold;

    function new();
      super.new("txhold_create_tx_hold");
    endfunction

    virtual task run();
      pair_t sender;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      bit finished = 1'b0;
      int unsigned start;
      int created;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, sender);
      note_pair(sender);

      // B starts a Write frame of P into a held mac_tx
      env.tx_ready_gap(1, 1000);
      post_op(1, sender, WQE_OP_WRITE, 4 * sender.pmtu);
      ring(1, sender);
      env.wait_cycles(StartWait);
      tb_note($sformatf(
              "%s: mac_tx of B held since before the doorbell of B qpn %0d, %0d frames sent by B",
              name,
              sender.qpn[1],
              env.tx_frames(1)
              ));
      bounded_command("NOP before the Create", 1'b1, 0);

      // Create under the hold
      start = env.cycle();
      fork
        begin
          env.sw[1].create_qp(4, 4, created);
          finished = 1'b1;
        end
      join_none
      while (!finished && env.cycle() - start < CommandLimit) env.wait_cycles(2);
      if (finished)
        tb_note($sformatf(
                "%s: Create on B done in %0d cycles, QPN %0d, mac_tx held",
                name,
                env.cycle() - start,
                created
                ));
      tb_check(finished, $sformatf(
               "%s: Create on B not done %0d cycles after CMD_CTRL while mac_tx is held, expected it not to wait for traffic",
               name,
               CommandLimit
               ));

      // Released, everything completes
      env.tx_ready_gap(1, 0);
      released = 1'b1;
      tb_note($sformatf("%s: mac_tx released at cycle %0d", name, env.cycle()));
      while (!finished && env.cycle() - start < 100000) env.wait_cycles(16);
      tb_check(finished, $sformatf("%s: the Create never completed", name));
      if (finished)
        tb_note($sformatf(
                "%s: Create on B done %0d cycles after CMD_CTRL", name, env.cycle() - start));
      bounded_command("NOP after the Create", 1'b1, 0);
      wait_complete(name, 100000);
      check_state(1, sender.qpn[1], "held sender");
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
