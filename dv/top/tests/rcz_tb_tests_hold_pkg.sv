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

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
