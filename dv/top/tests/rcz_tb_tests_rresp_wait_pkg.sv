// Tests of commands beside a held Read response frame

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rresp_wait_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;
  import rcz_tb_tests_rev_errq_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // B's mac_tx_tready is held low under the Read response frame of QP C, and software moves
  // another QP P into ERR, so the Modify waits for the frame. A Write with a bad rkey from A
  // then finds a responder error on B's QP E. "Modify" in the interface specification says
  // that while a Modify waits the engine still moves other QPs to ERR and raises their events,
  // so E's QP_ACCESS_ERR must enter the event FIFO while the hold lasts. A NOP before and after
  // must complete within the command limit, and C's Read completes once mac_tx is released.
  class test_rresp_mac_hold_command extends test_errq_modify_tx_hold;

    function new();
      super.new();
      name = "rresp_mac_hold_command";
    endfunction

    virtual task run();
      pair_t reader;
      pair_t stopped;
      pair_t victim;
      rcz_sw_wqe wqe;
      frame_q_t arrived;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      bit [31:0] value;
      int unsigned start;
      int unsigned seen;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, reader);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, stopped);
      setup_pair(quiet_attributes(code), quiet_attributes(code), 5, 5, victim);
      note_pair(reader);
      note_pair(stopped);
      note_pair(victim);

      // A's Read of C reaches B, whose response frame waits on a held mac_tx
      env.tx_ready_gap(1, 1000);
      post_op(0, reader, WQE_OP_READ, 2 * reader.pmtu);
      ring(0, reader);
      start = env.cycle();
      do begin
        env.wait_cycles(16);
        arrived = frames_to(1, 1'b0, reader.qpn[1]);
      end while (arrived.size() == 0 && env.cycle() - start < ErrorLimit);
      if (arrived.size() == 0) begin
        tb_fail($sformatf("%s: test setup: the Read never reached B", name));
        env.tx_ready_gap(1, 0);
        return;
      end
      env.wait_cycles(StartWait);
      tb_note($sformatf(
              "%s: Read of C reached B qpn %0d at cycle %0d, mac_tx of B held, %0d frames sent by B",
              name,
              reader.qpn[1],
              arrived[0].last_cycle,
              env.tx_frames(1)
              ));
      bounded_command("NOP before the Modify", 1'b1, 0);

      // Software moves P into ERR behind C's frame
      modify_qpn = stopped.qpn[1];
      env.sw[1].write_cached(REG_CMD_QPN, 32'(stopped.qpn[1]));
      env.sw[1].write_cached(REG_CMD_MASK, {19'd0, MASK_STATE});
      env.sw[1].write_cached(REG_CMD_STATE, {29'd0, QPS_ERR});
      env.model.allow_flush(1, stopped.qpn[1]);
      env.sw[1].write(REG_CMD_CTRL, {28'd0, CMD_MODIFY});
      env.wait_cycles(500);
      env.sw[1].read(REG_CMD_STATUS, value);
      if (value[CMD_STATUS_DONE]) finish_modify(value);
      tb_check(!modified, $sformatf(
               "%s: test setup: the Modify of P into ERR did not wait for C's frame", name));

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
              "%s: bad rkey Write reached B qpn %0d at cycle %0d, the Modify of P %s",
              name,
              victim.qpn[1],
              arrived[0].last_cycle,
              modified ? "done" : "waits"
              ));

      // E's event while the Modify waits
      poll(EventLimit, victim.qpn[1], seen);
      if (seen != 0)
        tb_note($sformatf(
                "%s: QP_ACCESS_ERR of E read %0d cycles after the Write arrived, Modify of P %s",
                name,
                seen - arrived[0].last_cycle,
                modified ? "done" : "waiting"
                ));
      tb_check(seen != 0, $sformatf(
               "%s: no QP_ACCESS_ERR of B qpn %0d within %0d cycles while the Modify of P waits for C's Read response frame",
               name,
               victim.qpn[1],
               EventLimit
               ));
      tb_check(!modified, $sformatf("%s: test setup: the Modify of P ended during the hold", name));

      // Released, the Modify, the event and C's Read follow
      env.tx_ready_gap(1, 0);
      released = 1'b1;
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
      tb_check(modified, $sformatf("%s: the Modify of P never completed", name));
      bounded_command("NOP after the Modify", 1'b1, 0);
      wait_complete(name, 100000);
      tb_check(model_wqe(0, reader, 0).predicted_status == WC_SUCCESS, $sformatf(
               "%s: the model predicts %s for C's Read",
               name,
               status_name(
                   model_wqe(0, reader, 0).predicted_status
               )
               ));
      check_state(1, victim.qpn[1], "bad rkey responder");
      check_state(1, stopped.qpn[1], "modified QP");
      check_state(1, reader.qpn[1], "Read responder");
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
