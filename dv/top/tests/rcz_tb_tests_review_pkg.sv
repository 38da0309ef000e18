// Tests of the scheduler review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_review_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_recovery_pkg::*;

  // A busy QP with its ACK timeout off sends 16-byte inline Writes, and after 200 of them
  // complete its peer goes to ERR, so the busy QP waits at its full ring for good. Another QP
  // posts eight Writes after that and must still get pool slots and complete.
  class test_review_pool_hold extends rcz_tb_recovery_test;
    function new();
      super.new("review_pool_hold");
    endfunction

    virtual task run();
      qp_attr_t attr_busy = attributes(3'd3, random_psn());
      pair_t busy;
      pair_t other;
      int indices[$];
      int unsigned start;
      int unsigned took;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      attr_busy.timeout = 5'd0;
      setup_pair(attr_busy, attributes(3'd3, random_psn()), 10, 5, busy);
      setup_pair(attributes(3'd3, random_psn()), attributes(3'd3, random_psn()), 5, 5, other);
      note_pair(busy);
      note_pair(other);

      // Small Writes of the busy QP
      for (int n = 0; n < 600; n++) post_op(0, busy, WQE_OP_WRITE, 16, 1'b1);
      ring(0, busy);
      start = env.cycle();
      while (env.model.qp(
          0, busy.qpn[0]
      ).send_cqes < 200 && env.cycle() - start < 100000)
        env.wait_cycles(16);
      tb_note($sformatf(
              "review_pool_hold: busy QP %0d has %0d completions at cycle %0d",
              busy.qpn[0],
              env.model.qp(
                  0, busy.qpn[0]
              ).send_cqes,
              env.cycle()
              ));

      // Its peer stops answering
      to_state(1, busy.qpn[1], QPS_ERR);
      env.wait_cycles(3000);

      // The other QP must complete beside it
      for (int n = 0; n < 8; n++) post_op(0, other, WQE_OP_WRITE, 64, 1'b1);
      ring(0, other);
      indices.push_back(1);
      wait_pairs("review_pool_hold other QP", 0, indices, 30000, took);

      // The busy QP flushes
      to_state(0, busy.qpn[0], QPS_ERR);
      wait_complete("review_pool_hold");
    endtask
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
