// Tests of responder errors behind a Read

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_checks_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // A Read of A followed on its QP by a request that draws an error NAK from B
  typedef struct {
    string what;
    pair_t pair;
    int unsigned read_count;
    int unsigned victim_count;
    bit [4:0] nak_code;
    bit [7:0] victim_status;
    int unsigned start_cycle;
  } read_case_t;

  // Each case runs alone on its own connection at PMTU 256. B's host reads are slow, so the
  // request behind the Read always meets its read job outstanding.
  class rcz_tb_read_error_test extends rcz_tb_error_test;
    localparam int unsigned ReadLength = 2000;
    read_case_t cases[$];

    function new(string test_name);
      super.new(test_name);
    endfunction

    // A connection at PMTU 256 whose responder serves up to max_dest Reads at once
    task setup_read_pair(int unsigned max_dest, output pair_t pair);
      qp_attr_t attr_a = attributes(3'd1, random_psn());
      qp_attr_t attr_b = attributes(3'd1, random_psn());
      attr_b.max_dest_rd_atomic = 5'(max_dest);
      setup_pair(attr_a, attr_b, 4, 4, pair);
      note_pair(pair);
    endtask

    // Note a case after its doorbell, when the model knows its PSNs
    function void add_case(string what, pair_t pair, int unsigned read_count,
                           int unsigned victim_count, bit [4:0] nak_code, bit [7:0] victim_status);
      read_case_t entry;
      rcz_ref_wqe read = model_wqe(0, pair, read_count);
      rcz_ref_wqe victim = model_wqe(0, pair, victim_count);
      entry.what = what;
      entry.pair = pair;
      entry.read_count = read_count;
      entry.victim_count = victim_count;
      entry.nak_code = nak_code;
      entry.victim_status = victim_status;
      entry.start_cycle = env.cycle();
      cases.push_back(entry);
      tb_note($sformatf(
              "%s: %s: Read PSN 0x%06x+%0d, then the failing request at PSN 0x%06x",
              name,
              what,
              read.first_psn,
              read.packets,
              victim.first_psn
              ));
    endfunction

    // A Write Middle at a PSN of A's QP into B, with no First before it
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

    function string frame_text(rcz_tb_frame frame);
      string text = $sformatf(
          "%s 0x%06x at %0d", opcode_name(frame.info.opcode), frame.info.psn, frame.first_cycle
      );
      if (frame.info.opcode == OPC_ACKNOWLEDGE)
        text = {text, $sformatf(" syndrome 0x%02x", frame.info.aeth_syndrome)};
      if (frame.user[0]) text = {text, " aborted"};
      return text;
    endfunction

    // Frames of B's port for one QP from the start of a case on
    function frame_q_t frames_since(bit tx, int dqpn, int unsigned start_cycle);
      frame_q_t all = frames_to(1, tx, dqpn);
      frame_q_t selected;
      foreach (all[i]) if (all[i].first_cycle >= start_cycle) selected.push_back(all[i]);
      return selected;
    endfunction

    // B sends the Read's responses in PSN order, then the error NAK, and nothing else
    virtual function void check_wire_order(read_case_t entry, rcz_ref_wqe read,
                                           rcz_ref_wqe victim);
      frame_q_t frames = frames_since(1'b1, entry.pair.qpn[0], entry.start_cycle);
      frame_q_t requests = frames_since(1'b0, entry.pair.qpn[1], entry.start_cycle);
      string received = "";
      string sent = "";
      string expected;
      int unsigned responses = 0;
      int nak_index = -1;
      bit in_order = 1'b1;
      foreach (frames[i]) begin
        sent = {sent, i == 0 ? "" : ", ", frame_text(frames[i])};
        if (nak_index < 0 && !frames[i].user[0] && frames[i].info.opcode == OPC_ACKNOWLEDGE &&
            frames[i].info.aeth_syndrome[6:5] == AETH_TYPE_NAK &&
            frames[i].info.aeth_syndrome[4:0] != NAK_PSN_SEQUENCE)
          nak_index = i;
        if (nak_index >= 0) continue;
        if (frames[i].user[0] || !(frames[i].info.opcode inside {OPC_READ_RESPONSE_FIRST,
                                                                   OPC_READ_RESPONSE_MIDDLE,
                                                                   OPC_READ_RESPONSE_LAST,
                                                                   OPC_READ_RESPONSE_ONLY}) ||
            frames[i].info.psn != psn_add(
                read.first_psn, int'(responses)
            ))
          in_order = 1'b0;
        responses++;
      end
      expected = $sformatf(
          "the %0d responses of the Read at PSN 0x%06x to 0x%06x, then NAK code %0d with PSN 0x%06x",
          read.packets,
          read.first_psn,
          psn_add(
              read.first_psn, int'(read.packets) - 1
          ),
          entry.nak_code,
          victim.first_psn
      );
      foreach (requests[i]) received = {received, i == 0 ? "" : ", ", frame_text(requests[i])};
      tb_note($sformatf(
              "%s: %s: B received on qpn %0d: %s", name, entry.what, entry.pair.qpn[1], received));
      tb_note($sformatf("%s: %s: B sent to A qpn %0d: %s", name, entry.what, entry.pair.qpn[0], sent
              ));
      tb_check(
          in_order && responses == read.packets && nak_index >= 0 &&
                   frames.size() == read.packets + 1,
          $sformatf(
          "%s: %s: B sent %0d Read responses before the error NAK (%0d frames in all), expected %s",
          name,
          entry.what,
          responses,
          frames.size(),
          expected
          ));
      if (nak_index < 0) return;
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

    // The Read succeeds with its data in A's memory, and the failing request gets the error
    task check_case(read_case_t entry);
      rcz_ref_wqe read = model_wqe(0, entry.pair, entry.read_count);
      rcz_ref_wqe victim = model_wqe(0, entry.pair, entry.victim_count);
      string what = entry.what;
      byte_q_t landed;
      int unsigned differ = 0;
      qp_state_e state;
      check_wire_order(entry, read, victim);
      tb_check(read.completed && read.status == WC_SUCCESS, $sformatf(
               "%s: %s: %s completed with %s, expected SUCCESS",
               name,
               entry.what,
               read.text(),
               read.completed ? status_name(
                   read.status
               ) : "nothing"
               ));
      tb_check(victim.completed && victim.status == entry.victim_status, $sformatf(
               "%s: %s: %s completed with %s, expected %s",
               name,
               entry.what,
               victim.text(),
               victim.completed ? status_name(
                   victim.status
               ) : "nothing",
               status_name(
                   entry.victim_status
               )
               ));
      landed = env.sw[0].memory_read(read.local_address, read.length);
      foreach (landed[i]) if (landed[i] != read.data[i]) differ++;
      tb_check(differ == 0, $sformatf(
               "%s: %s: %0d of the Read's %0d bytes in A's memory differ from B's data",
               name,
               entry.what,
               differ,
               read.length
               ));

      // Both ends end in ERR
      for (int side = 0; side < 2; side++) begin
        query_state(side, entry.pair.qpn[side], state);
        tb_check(state == QPS_ERR, $sformatf(
                 "%s: %s: %s qpn %0d is %s, expected ERR",
                 name,
                 entry.what,
                 env.sw[side].name,
                 entry.pair.qpn[side],
                 state.name()
                 ));
        check_state(side, entry.pair.qpn[side], what);
      end
    endtask

    // Each case is copied to a local first, because an element passed straight into a task
    // that waits corrupts the heap of a Verilator build
    task check_cases();
      read_case_t entry;
      foreach (cases[i]) begin
        entry = cases[i];
        check_case(entry);
      end
    endtask
  endclass

  // A 2,000-byte Read with a second Read right behind it while B serves one Read at a time, so
  // the second draws an invalid request NAK. Then a Send longer than its receive WQE and a
  // Write Middle without a First, each behind a Read.
  class test_read_then_responder_error extends rcz_tb_read_error_test;
    int drop_rule;

    function new();
      super.new("read_then_responder_error");
    endfunction

    virtual task run();
      pair_t pair;
      int unsigned read_count;
      int unsigned victim;
      bit [23:0] psn;
      rcz_ref_qp requester;
      rcz_ref_qp receiver;
      rcz_ref_wqe send;
      env.mem_fixed(0, 100, 20);
      env.mem_fixed(1, 400, 20);
      setup_read_pair(1, pair);
      setup_read_pair(16, pair);
      setup_read_pair(16, pair);

      // A second Read while B's one read job is outstanding
      pair = pairs[0];
      read_count = next_count(0, pair);
      post_op(0, pair, WQE_OP_READ, ReadLength);
      victim = next_count(0, pair);
      post_op(0, pair, WQE_OP_READ, 100);
      post_op(0, pair, WQE_OP_WRITE, 100);
      ring(0, pair);
      predict(0, pair, victim, WC_REM_INV_REQ_ERR);
      add_case("second Read over max_dest_rd_atomic 1", pair, read_count, victim,
               NAK_INVALID_REQUEST, WC_REM_INV_REQ_ERR);
      wait_complete("read_then_responder_error second Read");

      // A Send of 200 bytes into a receive WQE of 100. A short Send first brings an ACK whose
      // credits let the long Send leave right behind the Read rather than wait for its
      // responses as a credit probe.
      pair = pairs[1];
      post_receives(1, pair, 1, 1000);
      post_receives(1, pair, 1, 100);
      post_receives(1, pair, 4, 1000);
      post_op(0, pair, WQE_OP_SEND, 10);
      ring(0, pair);
      wait_complete("read_then_responder_error credit Send");
      read_count = next_count(0, pair);
      post_op(0, pair, WQE_OP_READ, ReadLength);
      victim = next_count(0, pair);
      post_op(0, pair, WQE_OP_SEND, 200);
      post_op(0, pair, WQE_OP_WRITE, 100);
      ring(0, pair);
      add_case("Send longer than its receive WQE", pair, read_count, victim, NAK_INVALID_REQUEST,
               WC_REM_INV_REQ_ERR);
      send = model_wqe(0, pair, victim);
      tb_check(
          send.predicted_status == WC_REM_INV_REQ_ERR, $sformatf(
          "%s: the model predicts %s for the long Send", name, status_name(send.predicted_status)));
      wait_complete("read_then_responder_error long Send");
      receiver = env.model.qp(1, pair.qpn[1]);
      tb_check(receiver.receives[1].completed && receiver.receives[1].status == WC_LOC_LEN_ERR,
               $sformatf(
               "%s: B's receive WQE completed with %s, expected LOC_LEN_ERR",
               name,
               status_name(
                   receiver.receives[1].status
               )
               ));

      // The link drops A's Write behind the Read, and a Write Middle with its PSN goes in
      pair = pairs[2];
      requester = env.model.qp(0, pair.qpn[0]);
      psn = psn_add(requester.next_psn, int'(message_packets(longint'(ReadLength), pair.pmtu)));
      drop_rule = env.link_rule(0, LINK_DROP, -1, pair.qpn[1], int'(psn), 1, -1);
      read_count = next_count(0, pair);
      post_op(0, pair, WQE_OP_READ, ReadLength);
      victim = next_count(0, pair);
      post_op(0, pair, WQE_OP_WRITE, 100);
      ring(0, pair);
      predict(0, pair, victim, WC_REM_INV_REQ_ERR);
      add_case("Write Middle without a First", pair, read_count, victim, NAK_INVALID_REQUEST,
               WC_REM_INV_REQ_ERR);
      while (env.link_rule_fired(0, drop_rule) == 0) env.wait_cycles(4);
      tb_note($sformatf(
              "%s: Write Middle at PSN 0x%06x into B qpn %0d at cycle %0d",
              name,
              psn,
              pair.qpn[1],
              env.cycle()
              ));
      env.inject(1, middle_frame(pair, psn), 1'b0);
      wait_complete("read_then_responder_error Write Middle");

      check_cases();
    endtask

    virtual function void check_final();
      super.check_final();
      tb_check(env.link_rule_fired(0, drop_rule) != 0,
               "the Write behind the Read was never dropped");
    endfunction
  endclass

  // A Write with a bad rkey, and a Read past the end of its region, each behind a Read, so B
  // sends a remote access error NAK after the Read's responses
  class test_read_then_access_error extends rcz_tb_read_error_test;
    function new();
      super.new("read_then_access_error");
    endfunction

    virtual task run();
      pair_t pair;
      rcz_sw_wqe wqe;
      int unsigned read_count;
      int unsigned victim;
      rcz_ref_wqe victim_wqe;
      env.mem_fixed(0, 100, 20);
      env.mem_fixed(1, 400, 20);
      setup_read_pair(16, pair);
      setup_read_pair(16, pair);

      // A Write whose rkey has the wrong key tag
      pair = pairs[0];
      read_count = next_count(0, pair);
      post_op(0, pair, WQE_OP_READ, ReadLength);
      victim = next_count(0, pair);
      wqe = make_wqe(0, WQE_OP_WRITE, 100);
      wqe.rkey = wqe.rkey ^ 32'h0000_0001;
      post(0, pair, wqe);
      post_op(0, pair, WQE_OP_WRITE, 100);
      ring(0, pair);
      add_case("Write with a bad rkey", pair, read_count, victim, NAK_REMOTE_ACCESS,
               WC_REM_ACCESS_ERR);
      wait_complete("read_then_access_error bad rkey");

      // A Read whose last 32 bytes lie past the end of the region
      pair = pairs[1];
      read_count = next_count(0, pair);
      post_op(0, pair, WQE_OP_READ, ReadLength);
      victim = next_count(0, pair);
      wqe = make_wqe(0, WQE_OP_READ, 300);
      wqe.remote_address = REMOTE_VA_BASE + BUFFER_REGION_BYTES - 300 + 32;
      post(0, pair, wqe);
      post_op(0, pair, WQE_OP_WRITE, 100);
      ring(0, pair);
      add_case("Read out of bounds", pair, read_count, victim, NAK_REMOTE_ACCESS,
               WC_REM_ACCESS_ERR);
      wait_complete("read_then_access_error out of bounds");

      foreach (cases[i]) begin
        victim_wqe = model_wqe(0, cases[i].pair, cases[i].victim_count);
        tb_check(victim_wqe.predicted_status == WC_REM_ACCESS_ERR, $sformatf(
                 "%s: the model predicts %s for %s",
                 name,
                 status_name(
                     victim_wqe.predicted_status
                 ),
                 victim_wqe.text()
                 ));
      end
      check_cases();
    endtask
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
