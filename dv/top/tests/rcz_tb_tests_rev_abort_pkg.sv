// Tests of the Read response replay review cases

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_rev_abort_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;
  import rcz_tb_tests_checks_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // Helpers of the replay review tests: Reads from a region of B, holds of B's read data in
  // mid-frame, and the wire order of each case
  class rcz_tb_abort_review_test extends rcz_tb_read_error_test;
    localparam int RegionIndex = 3;
    localparam bit [7:0] RegionKey = 8'h5a;
    localparam int unsigned HoldCycles = 3000;
    longint unsigned region_host;
    longint unsigned region_va;
    longint unsigned region_next;
    bit case_cut[$];
    int holds[$];

    function new(string test_name);
      super.new(test_name);
    endfunction

    // Fixed host latencies, and frames that start on their first payload beat
    task setup_hosts();
      for (int side = 0; side < 2; side++) begin
        env.mem_fixed(side, 10, 20);
        env.sw[side].write(REG_TX_START, 32'd1);
      end
    endtask

    // A region of B, 4 KiB aligned, for the Reads of every case
    task setup_region(int unsigned bytes);
      region_host = env.sw[1].alloc_buffer(bytes, 4096);
      region_va = env.sw[1].remote_va(region_host);
      region_next = 0;
      env.sw[1].mr_write(RegionIndex, RegionKey, DEFAULT_PD, ACCESS_REMOTE_READ, region_va,
                         longint'(bytes), region_host);
    endtask

    // A Read of the region's next bytes, 4 KiB aligned, into a fresh buffer of A
    function rcz_sw_wqe region_read(int unsigned length, output longint unsigned host);
      rcz_sw_wqe wqe = new();
      host = region_host + region_next;
      wqe.opcode = WQE_OP_READ;
      wqe.length = length;
      wqe.local_address = env.sw[0].alloc_buffer(length);
      wqe.remote_address = region_va + region_next;
      wqe.rkey = {14'd0, 10'(RegionIndex), RegionKey};
      region_next += (longint'(length) + 4095) & ~64'd4095;
      return wqe;
    endfunction

    // Hold B's data of one response packet before its beat, in the nth read of that beat
    function int hold_response(longint unsigned host, int unsigned pmtu, int unsigned packet,
                               int unsigned beat, int unsigned nth, int unsigned cycles);
      int handle = env.mem_arm_read_hold(
          1, host + longint'(packet * pmtu + beat * BEAT_BYTES), nth, cycles
      );
      holds.push_back(handle);
      return handle;
    endfunction

    // A connection whose responder serves max_dest Reads at once
    task setup_read_pair_at(bit [2:0] code, bit [23:0] psn_a, int unsigned max_dest,
                            output pair_t pair);
      qp_attr_t attr_a = attributes(code, psn_a);
      qp_attr_t attr_b = attributes(code, random_psn());
      attr_b.access = ACCESS_REMOTE_READ | ACCESS_REMOTE_WRITE;
      attr_b.max_dest_rd_atomic = 5'(max_dest);
      setup_pair(attr_a, attr_b, 4, 4, pair);
      note_pair(pair);
    endtask

    // A Read of the region and a second Read that exceeds max_dest_rd_atomic 1, posted for
    // one doorbell
    task post_read_then_error(pair_t pair, int unsigned length, output longint unsigned host,
                              output int unsigned read_count, output int unsigned victim);
      longint unsigned second_host;
      read_count = next_count(0, pair);
      post(0, pair, region_read(length, host));
      victim = next_count(0, pair);
      post(0, pair, region_read(100, second_host));
    endtask

    // After the doorbell: the second Read draws an invalid request NAK
    function void note_read_then_error(pair_t pair, int unsigned read_count, int unsigned victim,
                                       bit cut, string what);
      predict(0, pair, victim, WC_REM_INV_REQ_ERR);
      add_case(what, pair, read_count, victim, NAK_INVALID_REQUEST, WC_REM_INV_REQ_ERR);
      case_cut.push_back(cut);
    endfunction

    // Walk B's frames as the requester takes them: a whole response at the Read's next expected
    // PSN is taken, and earlier or aborted ones are passed over. Every PSN of the Read must be
    // taken before the error NAK, which ends the QP's frames.
    virtual function void check_wire_order(read_case_t entry, rcz_ref_wqe read, rcz_ref_wqe victim);
      frame_q_t frames = frames_since(1'b1, entry.pair.qpn[0], entry.start_cycle);
      int unsigned taken = 0;
      int unsigned aborted = 0;
      int unsigned others = 0;
      int unsigned offset;
      int nak_index = -1;
      bit cut = 1'b0;
      string sent = "";
      foreach (cases[i]) if (cases[i].pair.qpn[0] == entry.pair.qpn[0]) cut = case_cut[i];
      foreach (frames[i]) begin
        sent = {sent, i == 0 ? "" : ", ", frame_text(frames[i])};
        if (nak_index >= 0) continue;
        if (!frames[i].user[0] && frames[i].info.opcode == OPC_ACKNOWLEDGE &&
            frames[i].info.aeth_syndrome[6:5] == AETH_TYPE_NAK &&
            frames[i].info.aeth_syndrome[4:0] != NAK_PSN_SEQUENCE) begin
          nak_index = i;
          continue;
        end
        offset = psn_distance(read.first_psn, frames[i].info.psn);
        if (!(frames[i].info.opcode inside {OPC_READ_RESPONSE_FIRST, OPC_READ_RESPONSE_MIDDLE,
                                            OPC_READ_RESPONSE_LAST, OPC_READ_RESPONSE_ONLY}) ||
            offset >= read.packets) begin
          others++;
          continue;
        end
        if (frames[i].user[0]) aborted++;
        else if (offset == taken) taken++;
      end
      tb_note($sformatf("%s: %s: B sent to A qpn %0d: %s", name, entry.what, entry.pair.qpn[0], sent
              ));
      if (cut)
        tb_check(aborted > 0, $sformatf(
                 "%s: %s: no response frame of the Read was aborted", name, entry.what));
      tb_check(nak_index >= 0, $sformatf("%s: %s: B sent no error NAK", name, entry.what));
      if (nak_index < 0) return;
      tb_check(taken == read.packets, $sformatf(
               "%s: %s: A takes %0d of the Read's %0d responses in PSN order before the error NAK",
               name,
               entry.what,
               taken,
               read.packets
               ));
      tb_check(others == 0 && nak_index == frames.size() - 1, $sformatf(
               "%s: %s: %0d other frames before the error NAK and %0d after it",
               name,
               entry.what,
               others,
               frames.size() - 1 - nak_index
               ));
      tb_check(
          frames[nak_index].info.psn == victim.first_psn &&
                   frames[nak_index].info.aeth_syndrome[4:0] == entry.nak_code,
          $sformatf(
          "%s: %s: error NAK code %0d with PSN 0x%06x, expected code %0d with PSN 0x%06x",
          name,
          entry.what,
          frames[nak_index].info.aeth_syndrome[4:0],
          frames[nak_index].info.psn,
          entry.nak_code,
          victim.first_psn
          ));
    endfunction

    virtual function void check_final();
      super.check_final();
      foreach (holds[i])
      tb_check(env.mem_read_hold_fired(1, holds[i]) != 0, $sformatf(
               "%s: hold %0d of B's read data never fired", name, i));
    endfunction
  endclass

  // The last response frame of a Read is cut: the Only frame of a one-packet Read, then the
  // Last frame of a four-packet Read, each with a second Read behind it that draws an invalid
  // request NAK. The NAK must wait for the frame sent again.
  class test_review_abort_last_frame extends rcz_tb_abort_review_test;
    function new();
      super.new("review_abort_last_frame");
    endfunction

    virtual task run();
      pair_t pair;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      int unsigned pmtu = env.pmtu_max;
      longint unsigned host;
      int unsigned read_count;
      int unsigned victim;
      setup_hosts();
      setup_region(16 * pmtu);

      // The Only frame of a one-packet Read
      setup_read_pair_at(code, random_psn(), 1, pair);
      post_read_then_error(pair, pmtu, host, read_count, victim);
      void'(hold_response(host, pmtu, 0, 16, 1, HoldCycles));
      ring(0, pair);
      note_read_then_error(pair, read_count, victim, 1'b1, "Only frame cut");
      wait_complete("review_abort_last_frame Only");

      // The Last frame of a four-packet Read
      setup_read_pair_at(code, random_psn(), 1, pair);
      post_read_then_error(pair, 4 * pmtu, host, read_count, victim);
      void'(hold_response(host, pmtu, 3, 16, 1, HoldCycles));
      ring(0, pair);
      note_read_then_error(pair, read_count, victim, 1'b1, "Last frame cut");
      wait_complete("review_abort_last_frame Last");
      check_cases();
    endtask
  endclass

  // A four-packet Read whose PSNs wrap from 0xFFFFFF to 0 has its third response, PSN 0, cut
  class test_review_abort_psn_wrap extends rcz_tb_abort_review_test;
    function new();
      super.new("review_abort_psn_wrap");
    endfunction

    virtual task run();
      pair_t pair;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      int unsigned pmtu = env.pmtu_max;
      longint unsigned host;
      int unsigned read_count;
      int unsigned victim;
      setup_hosts();
      setup_region(8 * pmtu);
      setup_read_pair_at(code, 24'hfffffe, 1, pair);
      post_read_then_error(pair, 4 * pmtu, host, read_count, victim);
      void'(hold_response(host, pmtu, 2, 16, 1, HoldCycles));
      ring(0, pair);
      note_read_then_error(pair, read_count, victim, 1'b1, "response PSN 0 cut");
      wait_complete("review_abort_psn_wrap");
      check_cases();
    endtask
  endclass

  // The second response of a Read is cut, and so is its frame sent again, with an error behind
  // the Read. After the first abort the start threshold is 16 beats, so the second hold is at
  // beat 48.
  class test_review_abort_cut_twice extends rcz_tb_abort_review_test;
    function new();
      super.new("review_abort_cut_twice");
    endfunction

    virtual task run();
      pair_t pair;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      int unsigned pmtu = env.pmtu_max;
      longint unsigned host;
      int unsigned read_count;
      int unsigned victim;
      setup_hosts();
      setup_region(8 * pmtu);
      setup_read_pair_at(code, random_psn(), 1, pair);
      post_read_then_error(pair, 6 * pmtu, host, read_count, victim);
      void'(hold_response(host, pmtu, 1, 16, 1, HoldCycles));
      void'(hold_response(host, pmtu, 1, 48, 2, HoldCycles));
      ring(0, pair);
      note_read_then_error(pair, read_count, victim, 1'b1, "response 1 cut twice");
      wait_complete("review_abort_cut_twice");
      check_cases();
    endtask
  endclass

  // Three QPs each with a Read and an error behind it, served in the order of their doorbells.
  // The second response of the first Read and the first response of the second Read are cut,
  // the second cut on a frame handed out before the first rewind.
  class test_review_abort_several_qps extends rcz_tb_abort_review_test;
    function new();
      super.new("review_abort_several_qps");
    endfunction

    virtual task run();
      pair_t pair[3];
      bit [2:0] code = 3'd3;
      int unsigned pmtu = 1024;
      longint unsigned host[3];
      int unsigned read_count[3];
      int unsigned victim[3];
      setup_hosts();
      setup_region(16 * 4096);
      for (int i = 0; i < 3; i++) setup_read_pair_at(code, random_psn(), 1, pair[i]);
      for (int i = 0; i < 3; i++)
        post_read_then_error(pair[i], 3 * pmtu, host[i], read_count[i], victim[i]);
      void'(hold_response(host[0], pmtu, 1, 4, 1, HoldCycles));
      void'(hold_response(host[1], pmtu, 0, 4, 1, HoldCycles + 1000));
      for (int i = 0; i < 3; i++) ring(0, pair[i]);
      for (int i = 0; i < 3; i++)
        note_read_then_error(pair[i], read_count[i], victim[i], i < 2, $sformatf("QP %0d of 3", i));
      wait_complete("review_abort_several_qps");
      check_cases();
    endtask
  endclass

  // A Read of QP Y is cut while QP X and QP Z have Reads behind it. Software moves X of B into
  // ERR or RST at a swept delay from the end of the hold, then X of A into ERR. Y and Z must
  // complete, and B must send nothing of X after its Modify is done.
  class test_review_abort_modify extends rcz_tb_abort_review_test;
    localparam int Delays[16] = '{
        -2000,
        -150,
        0,
        40,
        80,
        84,
        87,
        90,
        93,
        96,
        99,
        102,
        105,
        108,
        111,
        140
    };

    function new();
      super.new("review_abort_modify");
    endfunction

    virtual task run();
      pair_t y;
      pair_t x;
      pair_t z;
      bit [2:0] code = 3'd3;
      int unsigned pmtu = 1024;
      longint unsigned host_y;
      longint unsigned host_x;
      longint unsigned host_z;
      qp_attr_t attr = default_attributes();
      qp_state_e target;
      int hold;
      int unsigned start;
      int unsigned wait_for;
      int unsigned done;
      setup_hosts();
      setup_region(8 * 4096 * $size(Delays));
      foreach (Delays[round]) begin
        target = round % 2 == 0 ? QPS_ERR : QPS_RST;
        setup_read_pair_at(code, random_psn(), 16, y);
        setup_read_pair_at(code, random_psn(), 16, x);
        setup_read_pair_at(code, random_psn(), 16, z);
        post(0, y, region_read(3 * pmtu, host_y));
        post(0, x, region_read(4 * pmtu, host_x));
        post(0, z, region_read(2 * pmtu, host_z));
        hold = hold_response(host_y, pmtu, 1, 4, 1, HoldCycles);
        ring(0, y);
        ring(0, x);
        ring(0, z);

        // Wait for the hold, then for the delay of the round from its end
        start = env.cycle();
        while (env.mem_read_hold_fired(
            1, hold
        ) == 0 && env.cycle() - start < 20000)
        env.wait_cycles(1);
        if (env.mem_read_hold_fired(1, hold) == 0) begin
          tb_fail($sformatf("%s: round %0d: the hold never fired", name, round));
          return;
        end
        wait_for = int'(env.mem_read_hold_fired(1, hold)) + int'(HoldCycles) + Delays[round];
        while (int'(env.cycle()) < int'(wait_for)) env.wait_cycles(1);
        tb_note($sformatf(
                "%s: round %0d: hold from cycle %0d, B qpn %0d into %s, then A qpn %0d into ERR, at cycle %0d",
                name,
                round,
                env.mem_read_hold_fired(
                    1, hold
                ),
                x.qpn[1],
                target.name(),
                x.qpn[0],
                env.cycle()
                ));
        env.sw[1].modify_ok(x.qpn[1], MASK_STATE, target, attr);
        done = env.cycle();
        env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_ERR, attr);
        note_frames(x, round, done);
        wait_complete($sformatf("review_abort_modify round %0d", round), 40000);
        expect_success(y, "Y");
        expect_success(z, "Z");
      end
    endtask

    // B's frames of X around its Modify
    function void note_frames(pair_t x, int round, int unsigned done);
      frame_q_t frames = frames_to(1, 1'b1, x.qpn[0]);
      string sent = "";
      foreach (frames[i]) sent = {sent, i == 0 ? "" : ", ", frame_text(frames[i])};
      tb_note($sformatf(
              "%s: round %0d: B's Modify done at cycle %0d, B sent to A qpn %0d: %s",
              name,
              round,
              done,
              x.qpn[0],
              sent
              ));
    endfunction

    function void expect_success(pair_t pair, string who);
      rcz_ref_qp entry = env.model.qp(0, pair.qpn[0]);
      foreach (entry.wqes[i])
      tb_check(entry.wqes[i].completed && entry.wqes[i].status == WC_SUCCESS, $sformatf(
               "%s: %s %s ended with %s",
               name,
               who,
               entry.wqes[i].text(),
               entry.wqes[i].completed ? status_name(
                   entry.wqes[i].status
               ) : "no completion"
               ));
    endfunction
  endclass

  // As review_abort_modify, but B's data for X's third packet is held again in the replay, and
  // software moves X of B into ERR, RST or SQD while the replay waits there in the middle of
  // X's Read. SQD stops no read job, so in that round X's Read must complete as well.
  class test_review_abort_modify_mid extends test_review_abort_modify;
    function new();
      super.new();
      name = "review_abort_modify_mid";
    endfunction

    virtual task run();
      pair_t y;
      pair_t x;
      pair_t z;
      int unsigned pmtu = 1024;
      longint unsigned host_y;
      longint unsigned host_x;
      longint unsigned host_z;
      qp_attr_t attr = default_attributes();
      qp_state_e target;
      int hold;
      int again;
      int unsigned start;
      int unsigned done;
      setup_hosts();
      setup_region(3 * 32 * 1024);
      for (int round = 0; round < 3; round++) begin
        target = round == 0 ? QPS_ERR : round == 1 ? QPS_RST : QPS_SQD;
        setup_read_pair_at(3'd3, random_psn(), 16, y);
        setup_read_pair_at(3'd3, random_psn(), 16, x);
        setup_read_pair_at(3'd3, random_psn(), 16, z);
        post(0, y, region_read(3 * pmtu, host_y));
        post(0, x, region_read(24 * pmtu, host_x));
        post(0, z, region_read(2 * pmtu, host_z));
        hold = hold_response(host_y, pmtu, 2, 4, 1, HoldCycles);
        again = hold_response(host_x, pmtu, 2, 0, 2, HoldCycles);
        ring(0, y);
        ring(0, x);
        ring(0, z);

        // Wait for the replay to reach the held packet of X
        start = env.cycle();
        while (env.mem_read_hold_fired(
            1, again
        ) == 0 && env.cycle() - start < 20000)
        env.wait_cycles(1);
        if (env.mem_read_hold_fired(1, again) == 0) begin
          tb_fail($sformatf("%s: round %0d: the replay never read X's third packet", name, round));
          return;
        end
        env.wait_cycles(200);
        tb_note($sformatf(
                "%s: round %0d: replay of X held from cycle %0d, B qpn %0d into %s at cycle %0d",
                name,
                round,
                env.mem_read_hold_fired(
                    1, again
                ),
                x.qpn[1],
                target.name(),
                env.cycle()
                ));
        env.sw[1].modify_ok(x.qpn[1], MASK_STATE, target, attr);
        done = env.cycle();
        if (target == QPS_SQD) env.model.expect_event(1, EV_SQ_DRAINED, x.qpn[1]);
        else env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_ERR, attr);
        wait_complete($sformatf("review_abort_modify_mid round %0d", round), 40000);
        note_frames(x, round, done);
        expect_success(y, "Y");
        expect_success(z, "Z");
        if (target == QPS_SQD) expect_success(x, "X");
      end
    endtask
  endclass

  // The link drops the second response of a six-packet Read, so A sends a duplicate Read
  // Request from that PSN. The duplicate job's third frame, the Read's fourth packet, is cut,
  // and the replay must send it from the duplicate's own address and offset.
  class test_review_abort_dup_job extends rcz_tb_abort_review_test;
    int rule;
    pair_t pair;

    function new();
      super.new("review_abort_dup_job");
    endfunction

    virtual task run();
      int unsigned pmtu = 1024;
      longint unsigned host;
      bit [23:0] first_psn;
      setup_hosts();
      setup_region(8 * 4096);
      setup_read_pair_at(3'd3, random_psn(), 16, pair);
      first_psn = env.model.qp(0, pair.qpn[0]).next_psn;
      rule = env.link_rule(1, LINK_DROP, int'(OPC_READ_RESPONSE_MIDDLE), pair.qpn[0],
                           int'(psn_add(first_psn, 1)), 1, -1);
      post(0, pair, region_read(6 * pmtu, host));
      void'(hold_response(host, pmtu, 3, 4, 2, HoldCycles));
      ring(0, pair);
      wait_complete("review_abort_dup_job");
      expect_counter(1, CNT_DUP_READS, 1, 1000);
    endtask

    virtual function void check_final();
      frame_q_t frames = frames_to(1, 1'b1, pair.qpn[0]);
      string sent = "";
      super.check_final();
      foreach (frames[i]) sent = {sent, i == 0 ? "" : ", ", frame_text(frames[i])};
      tb_note($sformatf("%s: B sent to A qpn %0d: %s", name, pair.qpn[0], sent));
      tb_check(env.link_rule_fired(1, rule) != 0, "the link never dropped the Read response");
      tb_check(env.model.engines[1].wire_aborts > 0, "no frame of the duplicate job was cut");
    endfunction
  endclass

  // A Read's second response ends on a host read error while a second Read behind it draws an
  // invalid request NAK. The read error sends nothing again, so the NAK follows the Read's
  // other responses, and A's Read fails with the NAK's status.
  class test_review_abort_error_nak extends rcz_tb_abort_review_test;
    int arm;
    pair_t pair;

    function new();
      super.new("review_abort_error_nak");
    endfunction

    virtual task run();
      int unsigned pmtu = 1024;
      longint unsigned host;
      int unsigned read_count;
      int unsigned victim;
      host_errors_injected[1] = 1'b1;
      setup_hosts();
      setup_region(8 * 4096);
      setup_read_pair_at(3'd3, random_psn(), 1, pair);
      post_read_then_error(pair, 4 * pmtu, host, read_count, victim);
      arm = env.mem_arm_read_beats(1, host + longint'(pmtu) + longint'(8 * BEAT_BYTES),
                                   longint'(BEAT_BYTES), random_resp());
      ring(0, pair);
      predict(0, pair, read_count, WC_REM_INV_REQ_ERR);
      predict(0, pair, victim, WC_REM_INV_REQ_ERR);
      wait_complete("review_abort_error_nak");
      expect_counter(1, CNT_HOST_RD_ERRS, 1, 1);
    endtask

    virtual function void check_final();
      frame_q_t frames = frames_to(1, 1'b1, pair.qpn[0]);
      string sent = "";
      super.check_final();
      foreach (frames[i]) sent = {sent, i == 0 ? "" : ", ", frame_text(frames[i])};
      tb_note($sformatf("%s: B sent to A qpn %0d: %s", name, pair.qpn[0], sent));
      tb_check(env.mem_error_fired(1, arm), "the read error never fired");
    endfunction
  endclass

  // At PMTU 4,096, QP C's one-packet Read is cut after B's data is held in mid-frame for 2,000
  // cycles, and behind it W's three-packet Read, X's zero-length Read and Z's Read wait. B's
  // data for C's frame sent again is held for 12,000 cycles. B takes a Create during the first
  // hold in round 0, and in round 1 a Modify of X from RST into INIT during the second hold,
  // after both ends of X went through RST. In round 2 nothing is cut, C's data is held before
  // its first beat for 12,000 cycles, and B takes a Create. In round 3 B's MAC holds
  // mac_tx_tready low for 12,000 cycles from before the doorbells, and B takes a Create. None
  // of these is a Modify into ERR or RST, so none may wait for traffic (interface, "Modify"),
  // and each must complete before its hold ends. Every Read must complete.
  class test_review_abort_command_wait extends test_review_abort_modify;
    localparam int unsigned FirstHold = 2000;
    localparam int unsigned DataHold = 12000;

    function new();
      super.new();
      name = "review_abort_command_wait";
    endfunction

    // A command's span against the hold, which it must not outlast
    function void check_before_hold(string what, int unsigned began, int unsigned ended,
                                    int unsigned hold_start, int unsigned hold_end);
      tb_note($sformatf(
              "%s: %s from cycle %0d to %0d, held from cycle %0d to %0d",
              name,
              what,
              began,
              ended,
              hold_start,
              hold_end
              ));
      tb_check(hold_start != 0 && began >= hold_start && began < hold_end, $sformatf(
               "%s: %s began at cycle %0d, not during the hold", name, what, began));
      tb_check(ended < hold_end, $sformatf(
               "%s: %s completed at cycle %0d, after the hold ended at cycle %0d",
               name,
               what,
               ended,
               hold_end
               ));
    endfunction

    virtual task run();
      pair_t c;
      pair_t w;
      pair_t x;
      pair_t z;
      int unsigned pmtu = 4096;
      longint unsigned host_c;
      longint unsigned host;
      qp_attr_t attr = default_attributes();
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      int hold;
      int data_hold;
      int unsigned start;
      int unsigned began;
      int unsigned done;
      int unsigned hold_start;
      int unsigned hold_end;
      int created;
      string what;
      if (env.pmtu_max < 4096) begin
        tb_fail("review_abort_command_wait needs PMTU_MAX 4096");
        return;
      end
      setup_hosts();
      setup_region(4 * 16 * 4096);
      for (int round = 0; round < 4; round++) begin
        setup_read_pair_at(3'd5, random_psn(), 16, c);
        setup_read_pair_at(3'd5, random_psn(), 16, w);
        setup_read_pair_at(3'd5, random_psn(), 16, x);
        setup_read_pair_at(3'd5, random_psn(), 16, z);
        post(0, c, region_read(pmtu, host_c));
        post(0, w, region_read(3 * pmtu, host));
        post(0, x, region_read(0, host));
        post(0, z, region_read(2 * pmtu, host));
        if (round < 2) begin
          hold = hold_response(host_c, pmtu, 0, 16, 1, FirstHold);
          data_hold = hold_response(host_c, pmtu, 0, 0, 2, DataHold);
        end else if (round == 2) begin
          hold = hold_response(host_c, pmtu, 0, 0, 1, DataHold);
          data_hold = hold;
        end else begin
          env.tx_ready_gap(1, 1000);
          hold_start = env.cycle();
          hold_end = hold_start + DataHold;
          fork
            begin
              env.wait_cycles(DataHold);
              env.tx_ready_gap(1, 0);
            end
          join_none
        end
        ring(0, c);
        ring(0, w);
        ring(0, x);
        ring(0, z);
        start = env.cycle();
        if (round < 3)
          while (env.mem_read_hold_fired(
              1, hold
          ) == 0 && env.cycle() - start < 20000)
          env.wait_cycles(1);
        env.wait_cycles(200);

        // Both ends of X into RST
        if (round == 1) begin
          env.sw[1].modify_ok(x.qpn[1], MASK_STATE, QPS_RST, attr);
          done = env.cycle();
          env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_ERR, attr);
          env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_RST, attr);
          note_frames(x, round, done);
        end

        // A command of B that does not wait for traffic
        began = env.cycle();
        if (round == 1) begin
          attr_a = attributes(3'd5, random_psn());
          attr_b = attributes(3'd5, random_psn());
          attr_b.access = ACCESS_REMOTE_READ | ACCESS_REMOTE_WRITE;
          env.sw[1].modify_ok(x.qpn[1], MASK_STATE | MASK_ACCESS, QPS_INIT, attr_b);
          what = "B's Modify of X from RST into INIT";
        end else begin
          env.sw[1].create_qp(4, 4, created);
          what = "B's Create";
        end
        if (round == 0) begin
          hold_start = env.mem_read_hold_fired(1, hold);
          hold_end   = hold_start + FirstHold;
        end else if (round < 3) begin
          hold_start = env.mem_read_hold_fired(1, data_hold);
          hold_end   = hold_start + DataHold;
        end
        check_before_hold($sformatf("round %0d: %s", round, what), began, env.cycle(), hold_start,
                          hold_end);

        // X again with new PSNs and a new Read
        if (round == 1) begin
          connect_pair(env.sw[0], env.sw[1], x.qpn[0], x.qpn[1], attr_a, attr_b);
          post(0, x, region_read(2 * pmtu, host));
          ring(0, x);
        end
        wait_complete($sformatf("review_abort_command_wait round %0d", round), 60000);
        expect_success(c, "C");
        expect_success(w, "W");
        expect_success(z, "Z");
        expect_success(x, "X");
      end
    endtask
  endclass

  // Reads, Writes and Sends in both directions on several QPs, with host read data that pauses
  // often and a start threshold of one beat, so many Read response frames are cut, also during
  // replays and beside the write fence
  class test_review_abort_stress extends rcz_tb_abort_review_test;
    function new();
      super.new("review_abort_stress");
    endfunction

    virtual task run();
      int count = rng.range(4, 8);
      for (int side = 0; side < 2; side++) begin
        env.mem_random(side, rng.below(200), rng.range(300, 600), rng.range(2, 20), rng.range(
                       40, 300));
        env.tx_ready_gap(side, rng.below(300));
        env.sw[side].write(REG_TX_START, 32'd1);
      end
      setup_pairs(count, 6, 7);
      for (int round = 0; round < 3; round++) begin
        foreach (pairs[i]) begin
          random_ops(0, pairs[i], rng.range(4, 12), 3 * pairs[i].pmtu + 100, 15, 25);
          random_ops(1, pairs[i], rng.range(4, 12), 3 * pairs[i].pmtu + 100, 15, 25);
        end
        env.wait_cycles(rng.range(0, 3000));
      end
      wait_complete("review_abort_stress", 3000000);
    endtask

    virtual function void check_final();
      super.check_final();
      tb_note($sformatf(
              "%s: A aborted %0d frames and B %0d, duplicate Reads %0d and %0d",
              name,
              env.sw[0].counters[CNT_TX_ABORTS],
              env.sw[1].counters[CNT_TX_ABORTS],
              env.sw[0].counters[CNT_DUP_READS],
              env.sw[1].counters[CNT_DUP_READS]
              ));
      for (int side = 0; side < 2; side++)
      tb_check(env.sw[side].counters[CNT_TX_ABORTS] > 0, $sformatf(
               "%s: %s aborted no frame", name, env.sw[side].name));
    endfunction
  endclass

  // A Read's second response is cut, and its third, a frame handed out before the rewind,
  // ends on a host read error. B's QP goes to ERR, and the replay sends every response of the
  // Read again from a new read, so the Read completes.
  class test_review_abort_read_error extends rcz_tb_abort_review_test;
    int arm;
    pair_t pair;
    bit [23:0] error_psn;

    function new();
      super.new("review_abort_read_error");
    endfunction

    virtual task run();
      int unsigned pmtu = 1024;
      longint unsigned host;
      int unsigned read_count;
      host_errors_injected[1] = 1'b1;
      setup_hosts();
      setup_region(8 * 4096);
      setup_read_pair_at(3'd3, random_psn(), 16, pair);
      read_count = next_count(0, pair);
      post(0, pair, region_read(4 * pmtu, host));
      void'(hold_response(host, pmtu, 1, 4, 1, HoldCycles));
      arm = env.mem_arm_read_beats(
          1,
          host + longint'(2 * pmtu) + longint'(8 * BEAT_BYTES),
          longint'(BEAT_BYTES),
          random_resp()
      );
      ring(0, pair);
      error_psn = psn_add(model_wqe(0, pair, read_count).first_psn, 2);
      env.model.qp_error(1, pair.qpn[1], EV_QP_FATAL);
      wait_complete("review_abort_read_error");
      check_state(1, pair.qpn[1], "responder after the read error");
      expect_counter(1, CNT_HOST_RD_ERRS, 1, 1);
    endtask

    virtual function void check_final();
      frame_q_t frames = frames_to(1, 1'b1, pair.qpn[0]);
      string sent = "";
      int unsigned aborted = 0;
      int unsigned whole_after = 0;
      super.check_final();
      foreach (frames[i]) begin
        sent = {sent, i == 0 ? "" : ", ", frame_text(frames[i])};
        if (frames[i].info.psn != error_psn) continue;
        if (frames[i].user[0]) aborted++;
        else if (aborted > 0) whole_after++;
      end
      tb_note($sformatf("%s: B sent to A qpn %0d: %s", name, pair.qpn[0], sent));
      tb_check(env.mem_error_fired(1, arm), "the read error never fired");
      tb_check(aborted > 0 && whole_after > 0, $sformatf(
               "%s: PSN 0x%06x aborted %0d times and sent whole %0d times after, expected the replay to send it again",
               name,
               error_psn,
               aborted,
               whole_after
               ));
    endfunction
  endclass

  // Small Read responses on three QPs while B's MAC takes a beat on few cycles, so the
  // read-response queue is full when a frame of the first Read is cut. A zero-length Read and
  // a one-byte Read sit among the later jobs.
  class test_review_abort_queue_full extends rcz_tb_abort_review_test;
    function new();
      super.new("review_abort_queue_full");
    endfunction

    virtual task run();
      pair_t qp[3];
      int unsigned pmtu = 256;
      longint unsigned host;
      longint unsigned unused;
      setup_hosts();
      env.tx_ready_gap(1, 600);
      setup_region(16 * 4096);
      for (int i = 0; i < 3; i++) setup_read_pair_at(3'd1, random_psn(), 16, qp[i]);
      post(0, qp[0], region_read(16 * pmtu, host));
      post(0, qp[1], region_read(12 * pmtu, unused));
      post(0, qp[1], region_read(0, unused));
      post(0, qp[2], region_read(8 * pmtu, unused));
      post(0, qp[2], region_read(1, unused));
      post(0, qp[0], region_read(5 * pmtu + 7, unused));
      void'(hold_response(host, pmtu, 3, 2, 1, HoldCycles));
      for (int i = 0; i < 3; i++) ring(0, qp[i]);
      wait_complete("review_abort_queue_full");
      for (int i = 0; i < 3; i++) expect_all_success(qp[i]);
      env.tx_ready_gap(1, 0);
    endtask

    function void expect_all_success(pair_t pair);
      rcz_ref_qp entry = env.model.qp(0, pair.qpn[0]);
      foreach (entry.wqes[i])
      tb_check(entry.wqes[i].completed && entry.wqes[i].status == WC_SUCCESS, $sformatf(
               "%s: %s ended with %s",
               name,
               entry.wqes[i].text(),
               entry.wqes[i].completed ? status_name(
                   entry.wqes[i].status
               ) : "no completion"
               ));
    endfunction
  endclass

  // Eight QPs post eight one-packet Reads each, beside Writes into B, so more read jobs than
  // the 32 slots wait while the first Read's response is held and cut, and the replay runs
  // with every slot taken
  class test_review_abort_slots_full extends test_review_abort_queue_full;
    function new();
      super.new();
      name = "review_abort_slots_full";
    endfunction

    virtual task run();
      int unsigned pmtu = 256;
      longint unsigned host;
      longint unsigned first_host;
      pair_t pair;
      setup_hosts();
      setup_region(64 * 4096 + 4096);
      for (int i = 0; i < 8; i++) setup_read_pair_at(3'd1, random_psn(), 16, pair);
      for (int n = 0; n < 8; n++)
        foreach (pairs[i]) begin
          if (n % 2 == 1) post_op(0, pairs[i], WQE_OP_WRITE, 300);
          post(0, pairs[i], region_read(pmtu, host));
          if (n == 0 && i == 0) first_host = host;
        end
      void'(hold_response(first_host, pmtu, 0, 2, 1, HoldCycles));
      foreach (pairs[i]) ring(0, pairs[i]);
      wait_complete("review_abort_slots_full");
      foreach (pairs[i]) expect_all_success(pairs[i]);
    endtask
  endclass

  // B's host returns read data at 0.7 beats per cycle under Reads on eight QPs, in four rounds:
  // at PMTU 4,096 with TX_START 127, so that no frame starts before its payload is whole, and
  // with TX_START 8, then at PMTU 256 with TX_START 127 and with TX_START 1. Frames are cut and
  // sent again only in the second and fourth rounds. Every round must complete, and the test
  // reports the time of each and the frames B cut.
  class test_review_abort_slow_host extends test_review_abort_queue_full;
    localparam int unsigned Limit = 400000;
    localparam int unsigned Reads = 4;
    localparam int unsigned Pairs = 8;
    localparam int unsigned ReadBytes[4] = '{16384, 16384, 4096, 4096};
    localparam bit [2:0] PmtuCode[4] = '{3'd5, 3'd5, 3'd1, 3'd1};
    localparam int unsigned TxStart[4] = '{127, 8, 127, 1};
    int unsigned took[4];
    int unsigned cut [4];
    int unsigned sent[4];

    function new();
      super.new();
      name = "review_abort_slow_host";
    endfunction

    virtual task run();
      longint unsigned host;
      pair_t pair;
      int unsigned start;
      int unsigned first;
      if (env.pmtu_max < 4096) begin
        tb_fail("review_abort_slow_host needs PMTU_MAX 4096");
        return;
      end
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 100, 20);
      env.mem_read_rate(1, 700);
      setup_region(Pairs * Reads * (2 * 16384 + 2 * 4096) + 4096);
      for (int round = 0; round < 4; round++) begin
        env.sw[1].write(REG_TX_START, 32'(TxStart[round]));
        first = pairs.size();
        for (int i = 0; i < int'(Pairs); i++)
        setup_read_pair_at(PmtuCode[round], random_psn(), 16, pair);
        for (int n = 0; n < int'(Reads); n++)
        for (int i = first; i < pairs.size(); i++)
        post(0, pairs[i], region_read(ReadBytes[round], host));
        cut[round] = env.model.engines[1].wire_aborts;
        sent[round] = env.tx_frames(1);
        start = env.cycle();
        for (int i = first; i < pairs.size(); i++) ring(0, pairs[i]);
        wait_complete($sformatf("review_abort_slow_host round %0d", round), Limit);
        took[round] = env.cycle() - start;
        cut[round] = env.model.engines[1].wire_aborts - cut[round];
        sent[round] = env.tx_frames(1) - sent[round];
        tb_note($sformatf(
                "%s: round %0d, PMTU %0d, TX_START %0d: %0d KiB of Read responses in %0d cycles, B sent %0d frames and cut %0d",
                name,
                round,
                pmtu_bytes(
                    PmtuCode[round]
                ),
                TxStart[round],
                Pairs * Reads * ReadBytes[round] / 1024,
                took[round],
                sent[round],
                cut[round]
                ));
        for (int i = first; i < pairs.size(); i++) expect_all_success(pairs[i]);
      end
      env.mem_read_rate(1, 1000);
    endtask
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
