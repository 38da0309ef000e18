// Tests of the tags marked passed by age

// The package is named for the file and holds its test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_tagage_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_review_pkg::*;
  import rcz_tb_tests_wrap_pkg::*;

  // The receive drain of A waits at a Send of QP S whose receive WQE read the host holds back.
  // A Read of QP R then gets its response from B behind that Send, and many one-beat frames
  // that A drops or sends to the exception stream follow. The Read's completion carries the
  // tag of its response and may be marked passed only once more than 256 tags have been given
  // after it. The drain cannot pass the response before the Send, so the Read's CQE must come
  // after S's receive WQE returns, however many filler frames A takes meanwhile.
  class test_tagage_fill extends rcz_tb_wrap_test;
    localparam int unsigned ReadLength = 256;
    localparam int unsigned Fillers = 600;
    localparam int unsigned FillWait = 4000;

    bit exception_fill;
    pair_t reader;
    int unsigned exc_injected;

    function new(string test_name, bit exception_fill);
      super.new(test_name);
      this.exception_fill = exception_fill;
    endfunction

    // The ACK of bad_checksum_frame with its checksum intact, for a QPN never allocated
    function byte_q_t unknown_qp_frame();
      byte_q_t frame = bad_checksum_frame();
      frame[ETH_HEADER_BYTES+10] ^= 8'h01;
      frame[ETH_HEADER_BYTES+11] ^= 8'h01;
      return frame;
    endfunction

    virtual task run();
      rcz_sw_qp entry;
      longint unsigned slot;
      rcz_ref_wqe read;
      byte_q_t filler;
      int unsigned base;
      int unsigned stuck_taken;
      int unsigned fired;
      int unsigned start;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, ReadLatency, 20);
      setup_quiet_pair(5, 5, reader, 1'b1);
      setup_quiet_pair(5, 5, stuck);

      // Hold S's receive WQE read, then B's Send to S stops A's drain
      entry = env.sw[0].qps[stuck.qpn[0]];
      slot = entry.rq_base +
          longint'(RQ_WQE_BYTES) * longint'(entry.rq_written % entry.rq_entries());
      wqe_hold = env.mem_arm_read_hold(0, slot, 1, WqeHoldCycles);
      base = env.rx_frames(0);
      post_receives(0, stuck, 1, StuckLength);
      post_op(1, stuck, WQE_OP_SEND, StuckLength);
      ring(1, stuck);
      wait_taken(base + 1, "the stuck Send");
      fired = env.mem_read_hold_fired(0, wqe_hold);
      tb_check(fired != 0, $sformatf(
               "%s: test setup: the read of the stuck QP's receive WQE was not held", name));
      wqe_return_cycle = fired + WqeHoldCycles;

      // R's Read response lands behind the Send
      post_op(0, reader, WQE_OP_READ, ReadLength);
      ring(0, reader);
      wait_taken(base + 2, "R's Read response");
      stuck_taken = env.rx_frames(0);
      tb_note($sformatf(
              "%s: A took the stuck Send and R's Read response by cycle %0d, S's receive WQE returns at cycle %0d",
              name,
              env.cycle(),
              wqe_return_cycle
              ));

      // Filler frames while the drain waits
      filler = exception_fill ? unknown_qp_frame() : bad_checksum_frame();
      for (int unsigned n = 0; n < Fillers; n++) begin
        env.inject(0, filler, 1'b0);
        injected++;
        if (exception_fill) exc_injected++;
        else bad_injected++;
      end
      start = env.cycle();
      while (!env.inject_idle(0) && env.cycle() - start < FillWait) env.wait_cycles(16);
      tb_note($sformatf(
              "%s: %0d of %0d %s frames taken by A by cycle %0d while the drain waits",
              name,
              env.rx_frames(
                  0
              ) - stuck_taken,
              Fillers,
              exception_fill ? "exception" : "bad-checksum",
              env.cycle()
              ));
      tb_check(env.cycle() < wqe_return_cycle, $sformatf(
               "%s: test setup: the fill ended at cycle %0d, after S's receive WQE returned",
               name,
               env.cycle()
               ));

      // Everything drains once S's WQE returns
      env.set_timeout(wqe_return_cycle + 5 * CompleteLimit);
      wait_complete(name, WqeHoldCycles + CompleteLimit);
      read = model_wqe(0, reader, 0);
      tb_check(read != null && read.completed && read.status == WC_SUCCESS, $sformatf(
               "%s: R's Read did not complete with SUCCESS", name));
      if (read != null && read.completed)
        tb_check(read.cqe_cycle > wqe_return_cycle, $sformatf(
                 "%s: R's Read CQE read at cycle %0d, before S's receive WQE returned at cycle %0d and the drain could pass the Read response",
                 name,
                 read.cqe_cycle,
                 wqe_return_cycle
                 ));
      check_stuck();
      expect_counter(0, CNT_RX_CSUM_DROPS, bad_injected, bad_injected);
      expect_clean_link();
    endtask

    virtual function void report_hang();
      tb_fail($sformatf(
              "%s: at cycle %0d A has taken %0d frames, %0d injected, S's WQE returns at cycle %0d",
              name,
              env.cycle(),
              env.rx_frames(
                  0
              ),
              injected,
              wqe_return_cycle
              ));
    endfunction
  endclass

endpackage
