// Tests of host read stalls and errors that meet a held responder or command

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_hold_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_errors_pkg::*;
  import rcz_tb_tests_checks_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // A 4-PMTU Read at the largest PMTU, and on the next frame a second Read while B serves one
  // Read at a time, so the second draws an invalid request NAK. With TX_START 1, B's host
  // holds its read data for 3,000 cycles once the first data beat of the Read is in, so a
  // response frame is aborted for a missing beat after the error.
  class test_read_abort_after_error extends rcz_tb_read_error_test;
    localparam int unsigned StallCycles = 3000;
    localparam int RegionIndex = 2;
    localparam bit [7:0] RegionKey = 8'h3d;
    int unsigned stall_cycle;

    function new();
      super.new("read_abort_after_error");
    endfunction

    // A Read from B's region into a fresh buffer of A
    function rcz_sw_wqe region_read(longint unsigned va, int unsigned length);
      rcz_sw_wqe wqe = new();
      wqe.opcode = WQE_OP_READ;
      wqe.length = length;
      wqe.local_address = env.sw[0].alloc_buffer(length);
      wqe.remote_address = va;
      wqe.rkey = {14'd0, 10'(RegionIndex), RegionKey};
      return wqe;
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      bit [2:0] code = pmtu_code(env.pmtu_max);
      int unsigned pmtu = env.pmtu_max;
      longint unsigned region_host;
      longint unsigned region_va;
      int unsigned read_count;
      int unsigned victim;
      int unsigned start;
      for (int side = 0; side < 2; side++) begin
        env.mem_fixed(side, 10, 20);
        env.sw[side].write(REG_TX_START, 32'd1);
      end
      attr_a = attributes(code, random_psn());
      attr_b = attributes(code, random_psn());
      attr_b.access = ACCESS_REMOTE_READ;
      attr_b.max_dest_rd_atomic = 5'd1;
      setup_pair(attr_a, attr_b, 4, 4, pair);
      note_pair(pair);

      // B's region of 8 PMTUs
      region_host = env.sw[1].alloc_buffer(8 * pmtu, 4096);
      region_va = env.sw[1].remote_va(region_host);
      env.sw[1].mr_write(RegionIndex, RegionKey, DEFAULT_PD, ACCESS_REMOTE_READ, region_va,
                         longint'(8 * pmtu), region_host);

      // The valid Read, then the second Read in the same doorbell
      read_count = next_count(0, pair);
      post(0, pair, region_read(region_va, 4 * pmtu));
      victim = next_count(0, pair);
      post(0, pair, region_read(region_va + longint'(4 * pmtu), 100));
      env.mem_watch_read(1, region_host);
      ring(0, pair);
      predict(0, pair, victim, WC_REM_INV_REQ_ERR);
      add_case("second Read over max_dest_rd_atomic 1", pair, read_count, victim,
               NAK_INVALID_REQUEST, WC_REM_INV_REQ_ERR);

      // Hold B's read data once the Read's first beat has returned
      start = env.cycle();
      while (env.mem_read_cycle(1, region_host, 1) == 0) begin
        if (env.cycle() - start > 20000) begin
          tb_fail($sformatf("%s: B never read the Read's data", name));
          return;
        end
        env.wait_cycles(1);
      end
      env.mem_read_rate(1, 0);
      stall_cycle = env.cycle();
      tb_note($sformatf(
              "%s: first data beat at cycle %0d, B's read data held from cycle %0d for %0d cycles",
              name,
              env.mem_read_cycle(
                  1, region_host, 1
              ),
              stall_cycle,
              StallCycles
              ));
      env.wait_cycles(StallCycles);
      env.mem_read_rate(1, 1000);
      wait_complete(name);
      check_cases();
    endtask

    // Walk B's frames as the requester takes them: a whole response at the Read's next
    // expected PSN is taken, anything else of the Read is passed over
    virtual function void check_wire_order(read_case_t entry, rcz_ref_wqe read,
                                           rcz_ref_wqe victim);
      frame_q_t frames = frames_since(1'b1, entry.pair.qpn[0], entry.start_cycle);
      bit whole[int];
      int unsigned taken = 0;
      int unsigned aborted = 0;
      int unsigned others = 0;
      int unsigned offset;
      int nak_index = -1;
      string sent = "";
      string missing = "";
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
        if (frames[i].user[0]) begin
          aborted++;
          continue;
        end
        whole[int'(offset)] = 1'b1;
        if (offset == taken) taken++;
      end
      for (int i = 0; i < int'(read.packets); i++)
      if (!whole.exists(i)) missing = {missing, $sformatf(" 0x%06x", psn_add(read.first_psn, i))};
      tb_note($sformatf("%s: B sent to A qpn %0d: %s", name, entry.pair.qpn[0], sent));

      // The hold must have cut a response frame short, or the case was not reached
      tb_check(aborted > 0, $sformatf(
               "%s: no response frame of the Read was aborted during the hold from cycle %0d",
               name,
               stall_cycle
               ));
      tb_check(nak_index >= 0, $sformatf("%s: B sent no error NAK", name));
      if (nak_index < 0) return;
      tb_check(missing == "", $sformatf(
               "%s: Read response PSNs never sent whole before the error NAK:%s",
               name,
               missing
               ));
      tb_check(taken == read.packets, $sformatf(
               "%s: A takes %0d of the Read's %0d responses in PSN order before the error NAK",
               name,
               taken,
               read.packets
               ));
      tb_check(others == 0 && nak_index == frames.size() - 1, $sformatf(
               "%s: %0d other frames before the error NAK and %0d after it",
               name,
               others,
               frames.size() - 1 - nak_index
               ));
      tb_check(
          frames[nak_index].info.psn == victim.first_psn &&
                   frames[nak_index].info.aeth_syndrome[4:0] == entry.nak_code,
          $sformatf(
          "%s: error NAK code %0d with PSN 0x%06x, expected code %0d with PSN 0x%06x",
          name,
          frames[nak_index].info.aeth_syndrome[4:0],
          frames[nak_index].info.psn,
          entry.nak_code,
          victim.first_psn
          ));
    endfunction
  endclass

  // A valid Read of one connection, for the data check at the end
  typedef struct {
    pair_t pair;
    int unsigned count;
  } read_ref_t;

  // Engine A serves Reads while its command engine broadcasts a change into ERR, all at PMTU
  // 256 with a host read latency of 10 cycles. S1 to S4 send 16 one-packet Writes each, and the
  // link loses B's ACKs for them. B then sends, back to back, a 64 KiB Read on R0, two
  // one-packet Reads on each of R1 to R3, whose data A's host answers with SLVERR, and fifteen
  // on each of R4 to R7. 200 cycles later one ACK of B reaches each S, and 200 cycles after
  // that software modifies A's idle QP X into ERR.
  class test_broadcast_read_errors extends rcz_tb_error_test;
    localparam int unsigned ModifyLimit = 60000;
    localparam int unsigned StepLimit = 20000;
    localparam int unsigned WritesPerQp = 16;
    localparam int unsigned OneRead = 256;
    localparam int unsigned LongRead = 64 * 1024;
    localparam int RegionIndex = 2;
    localparam bit [7:0] RegionKey = 8'h5a;
    localparam int unsigned RegionBytes = 160 * 1024;
    pair_t s[4];
    pair_t r[8];
    pair_t x;
    read_ref_t valid_reads[$];
    int first_arms[$];
    int hold;
    longint unsigned region_host;
    longint unsigned region_va;
    longint unsigned region_used;
    int unsigned release_cycle;
    int unsigned modify_cycle;
    int unsigned done_cycle;

    function new();
      super.new("broadcast_read_errors");
    endfunction

    // A Read of B from the next bytes of A's region
    function rcz_sw_wqe region_read(int unsigned length, output longint unsigned host);
      rcz_sw_wqe wqe = new();
      wqe.opcode = WQE_OP_READ;
      wqe.length = length;
      wqe.local_address = env.sw[1].alloc_buffer(length);
      wqe.remote_address = region_va + region_used;
      wqe.rkey = {14'd0, 10'(RegionIndex), RegionKey};
      host = region_host + region_used;
      region_used += longint'(length);
      return wqe;
    endfunction

    // Post Reads of B on one connection and ring, with SLVERR on the data of each if fail is set
    task post_reads(int index, int count, int unsigned length, bit fail);
      longint unsigned host;
      read_ref_t entry;
      rcz_sw_wqe wqe;
      int arm;
      entry.pair = r[index];
      for (int i = 0; i < count; i++) begin
        entry.count = next_count(1, r[index]);
        wqe = region_read(length, host);
        if (fail) begin
          arm = env.mem_arm_read_beats(0, host, length, AXI_RESP_SLVERR);
          if (i == 0) first_arms.push_back(arm);
        end else valid_reads.push_back(entry);
        post(1, r[index], wqe);
      end
      ring(1, r[index]);
    endtask

    // Wait until the link holds a number of B's Read Requests
    task wait_held(int unsigned count, string what);
      int unsigned start = env.cycle();
      string held = "";
      while (env.link_count(1, LINK_DELAY, int'(OPC_READ_REQUEST), -1, -1) < count) begin
        if (env.cycle() - start > StepLimit) begin
          for (int i = 0; i < 8; i++)
          held = {
            held,
            $sformatf(
                " R%0d %0d",
                i,
                env.link_count(
                    1, LINK_DELAY, int'(OPC_READ_REQUEST), r[i].qpn[0], -1
                )
            )
          };
          tb_fail($sformatf(
                  "%s: %s: %0d of %0d Read Requests held after %0d cycles (by connection:%s)",
                  name,
                  what,
                  env.link_count(
                      1, LINK_DELAY, int'(OPC_READ_REQUEST), -1, -1
                  ),
                  count,
                  StepLimit,
                  held
                  ));
          return;
        end
        env.wait_cycles(4);
      end
    endtask

    // B's ACK to an S that covers a PSN, as it left B
    task wait_ack(pair_t pair, bit [23:0] psn, output frame_info_t info);
      int unsigned start = env.cycle();
      frame_q_t frames;
      forever begin
        frames = frames_to(1, 1'b1, pair.qpn[0]);
        foreach (frames[i]) begin
          if (frames[i].info.opcode == OPC_ACKNOWLEDGE && frames[i].info.psn == psn &&
              frames[i].info.aeth_syndrome[6:5] == AETH_TYPE_ACK) begin
            info = frames[i].info;
            return;
          end
        end
        if (env.cycle() - start > StepLimit) begin
          tb_fail($sformatf(
                  "%s: B sent no ACK with PSN 0x%06x to A qpn %0d in %0d cycles",
                  name,
                  psn,
                  pair.qpn[0],
                  StepLimit
                  ));
          info = '{default: 0};
          return;
        end
        env.wait_cycles(16);
      end
    endtask

    // The same ACK again, for A's receive port
    function byte_q_t ack_frame(frame_info_t info);
      roce_header_t header = default_header();
      byte_q_t payload;
      header.dst_mac = info.dst_mac;
      header.src_mac = info.src_mac;
      header.src_ip = info.src_ip;
      header.dst_ip = info.dst_ip;
      header.ip_ttl = env.model.engines[1].ttl;
      header.ip_tos = env.model.engines[1].tos;
      header.udp_src_port = info.udp_src_port;
      header.opcode = OPC_ACKNOWLEDGE;
      header.migreq = 1'b1;
      header.pkey = info.pkey;
      header.dqpn = info.dqpn;
      header.psn = info.psn;
      header.aeth_syndrome = info.aeth_syndrome;
      header.aeth_msn = info.aeth_msn;
      return build_roce_frame(header, payload);
    endfunction

    virtual task run();
      pair_t pair;
      qp_attr_t attr_a;
      qp_attr_t attr_b;
      frame_info_t acks[4];
      rcz_ref_wqe last;
      int unsigned first;
      if (env.wqe_inflight < WritesPerQp) begin
        tb_fail($sformatf(
                "%s needs WQE_INFLIGHT %0d or more for its unanswered Writes", name, WritesPerQp));
        return;
      end
      host_errors_injected[0] = 1'b1;
      for (int side = 0; side < 2; side++) env.mem_fixed(side, 10, 20);

      // S1 to S4, R0 to R7 and X. B retries the Reads of R1 to R3 once, at the shortest timeout.
      for (int i = 0; i < 4; i++) begin
        setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 5, 5, pair);
        s[i] = pair;
      end
      for (int i = 0; i < 8; i++) begin
        attr_a = attributes(3'd1, random_psn());
        attr_a.access = ACCESS_REMOTE_READ;
        attr_a.max_dest_rd_atomic = 5'd16;
        attr_b = i inside {[1 : 3]} ? retry_attributes(3'd1, 1, 7) : attributes(3'd1, random_psn());
        setup_pair(attr_a, attr_b, 5, 5, pair);
        r[i] = pair;
      end
      setup_pair(attributes(3'd1, random_psn()), attributes(3'd1, random_psn()), 4, 4, x);
      tb_note($sformatf(
              "%s: A QPs S1 to S4 %0d to %0d, R0 to R7 %0d to %0d, X %0d",
              name,
              s[0].qpn[0],
              s[3].qpn[0],
              r[0].qpn[0],
              r[7].qpn[0],
              x.qpn[0]
              ));

      // A's region of 160 KiB
      region_host = env.sw[0].alloc_buffer(RegionBytes, 4096);
      region_va = env.sw[0].remote_va(region_host);
      env.sw[0].mr_write(RegionIndex, RegionKey, DEFAULT_PD, ACCESS_REMOTE_READ, region_va,
                         longint'(RegionBytes), region_host);

      // The link loses B's ACKs to S1 to S4 and holds B's Read Requests, more of them than it
      // queues by default
      env.link_queue_limit(1, 128);
      for (int i = 0; i < 4; i++)
      for (int k = 0; k < int'(WritesPerQp); k++)
      void'(env.link_rule(1, LINK_DROP, int'(OPC_ACKNOWLEDGE), s[i].qpn[0], -1, 1, -1));
      hold = env.link_hold_rule(1, int'(OPC_READ_REQUEST), -1, -1, 1, -1);

      // S1 to S4 send their Writes, and B acknowledges all of them
      for (int i = 0; i < 4; i++) begin
        for (int k = 0; k < int'(WritesPerQp); k++) post_op(0, s[i], WQE_OP_WRITE, 64, 1'b1);
        ring(0, s[i]);
      end
      for (int i = 0; i < 4; i++) begin
        last = model_wqe(0, s[i], next_count(0, s[i]) - 1);
        wait_ack(s[i], last.first_psn, acks[i]);
      end
      tb_note($sformatf("%s: B has acknowledged every Write by cycle %0d", name, env.cycle()));

      // B's Reads in three groups, held until all are on the link
      post_reads(0, 1, LongRead, 1'b0);
      wait_held(1, "Read on R0");
      for (int i = 1; i <= 3; i++) begin
        first = next_count(1, r[i]);
        post_reads(i, 2, OneRead, 1'b1);
        predict(1, r[i], first, WC_RETRY_EXC_ERR);
        env.model.qp_error(0, r[i].qpn[0], EV_QP_FATAL);
      end
      wait_held(7, "Reads on R1 to R3");
      for (int i = 4; i < 8; i++) post_reads(i, 15, OneRead, 1'b0);
      wait_held(67, "Reads on R4 to R7");

      // Back to back into A, then the ACKs, then the Modify
      env.link_release(1, hold, 1'b0);
      release_cycle = env.cycle();
      tb_note($sformatf("%s: 67 Read Requests released at cycle %0d", name, release_cycle));
      env.wait_cycles(200);
      for (int i = 0; i < 4; i++) env.inject(0, ack_frame(acks[i]), 1'b0);
      tb_note($sformatf("%s: one ACK for each of S1 to S4 at cycle %0d", name, env.cycle()));
      env.wait_cycles(200);
      modify_cycle = env.cycle();
      env.set_timeout(modify_cycle + ModifyLimit);
      tb_note($sformatf(
              "%s: Modify of A QP %0d (X) into ERR at cycle %0d, watchdog at cycle %0d",
              name,
              x.qpn[0],
              modify_cycle,
              modify_cycle + ModifyLimit
              ));
      env.sw[0].modify_ok(x.qpn[0], MASK_STATE, QPS_ERR, default_attributes());
      done_cycle = env.cycle();
      tb_note($sformatf("%s: Modify done at cycle %0d", name, done_cycle));
      env.set_timeout(done_cycle + 1000000);
      wait_complete(name);
      check_outcome();
    endtask

    // Every send WQE of one QP completed with one status
    function void expect_all(int side, pair_t pair, bit [7:0] status, string label);
      rcz_ref_qp entry = env.model.qp(side, pair.qpn[side]);
      int unsigned wrong = 0;
      foreach (entry.wqes[i]) begin
        if (entry.wqes[i].completed && entry.wqes[i].status == status) continue;
        wrong++;
        if (wrong <= 2)
          tb_fail($sformatf(
                  "%s: %s: %s ended with %s, expected %s",
                  name,
                  label,
                  entry.wqes[i].text(),
                  entry.wqes[i].completed ? status_name(
                      entry.wqes[i].status
                  ) : "no CQE",
                  status_name(
                      status
                  )
                  ));
      end
      tb_check(wrong == 0, $sformatf(
               "%s: %s: %0d of %0d WQEs not %s", name, label, wrong, entry.wqes.size(),
               status_name(status)));
    endfunction

    task check_outcome();
      qp_state_e state;
      rcz_ref_wqe read;
      byte_q_t landed;
      int unsigned differ;
      read_ref_t entry;
      check_state(0, x.qpn[0], "X");
      for (int i = 0; i < 8; i++) begin
        query_state(0, r[i].qpn[0], state);
        tb_check(state == (i inside {[1 : 3]} ? QPS_ERR : QPS_RTS), $sformatf(
                 "%s: A's R%0d (qpn %0d) is %s", name, i, r[i].qpn[0], state.name()));
        check_state(0, r[i].qpn[0], $sformatf("R%0d", i));
      end
      for (int i = 0; i < 4; i++) expect_all(0, s[i], WC_SUCCESS, $sformatf("S%0d", i + 1));

      // Each valid Read completes with A's data
      foreach (valid_reads[i]) begin
        entry = valid_reads[i];
        read = model_wqe(1, entry.pair, entry.count);
        tb_check(read.completed && read.status == WC_SUCCESS, $sformatf(
                 "%s: %s completed with %s, expected SUCCESS",
                 name,
                 read.text(),
                 read.completed ? status_name(
                     read.status
                 ) : "nothing"
                 ));
        landed = env.sw[1].memory_read(read.local_address, read.length);
        differ = 0;
        foreach (landed[k]) if (landed[k] != read.data[k]) differ++;
        tb_check(differ == 0, $sformatf(
                 "%s: %0d of the %0d bytes of %s differ from A's data",
                 name,
                 differ,
                 read.length,
                 read.text()
                 ));
      end
      expect_counter(0, CNT_HOST_RD_ERRS, 3, 6);
    endtask

    virtual function void check_final();
      super.check_final();
      foreach (first_arms[i])
      tb_check(env.mem_error_fired(0, first_arms[i]), $sformatf(
               "%s: the data read of R%0d's first Read never failed", name, i + 1));
    endfunction

    virtual function void report_hang();
      frame_q_t sent = env.tx_log(0);
      int unsigned completed = 0;
      if (modify_cycle == 0) return;
      if (done_cycle == 0)
        tb_fail($sformatf(
                "%s: the Modify of A QP %0d (X) into ERR, written at cycle %0d, has not completed after %0d cycles",
                name,
                x.qpn[0],
                modify_cycle,
                env.cycle() - modify_cycle
                ));
      for (int i = 0; i < 4; i++) completed += env.model.qp(0, s[i].qpn[0]).send_cqes;
      tb_note($sformatf(
              "%s: A's last frame left at cycle %0d, %0d of the %0d send CQEs of S1 to S4 read",
              name,
              sent.size() > 0 ? sent[sent.size()-1].last_cycle : 0,
              completed,
              4 * WritesPerQp
              ));
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
