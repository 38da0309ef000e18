// Tests of scheduler fairness

// The package is named for the file and holds several test classes
/* verilator lint_off DECLFILENAME */
package rcz_tb_tests_sched_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_perf_pkg::*;

  // Cycles from a WQE's read beat until the engine can send from it: the rest of its burst (at
  // most 64 beats) and as long again to land in the pool
  localparam int unsigned LANDING_CYCLES = 128;

  // Visits that can start after a QP's visit and still end before the QP is back in the round:
  // its write-back and pass through the active list take up to 10 cycles (the specification's
  // budget for a QP whose visit ended at its ring limit), at most one visit a cycle
  localparam int unsigned EDGE_VISITS = 10;

  // Frames of one other QP in a gap: one visit of one packet, and one more at the edge
  localparam int unsigned MOST_FROM_ONE = 2;

  // Frames of other QPs in one wait of a QP
  typedef struct {
    int total;
    int most;
    int most_from;
  } wait_count_t;

  // Base of the fairness tests: connections, watched WQE reads and engine A's request frames
  class rcz_tb_sched_test extends rcz_tb_perf_test;
    int pair_of_peer[int];
    int wqe_of_psn[longint];

    function new(string test_name);
      super.new(test_name);
    endfunction

    // Set a quantum of one packet at the largest PMTU on A, so each visit sends one packet
    task quantum_one_packet();
      env.sw[0].write(REG_DRR_QUANTUM, env.pmtu_max);
      tb_note($sformatf(
              "%s: DRR_QUANTUM of A is %0d bytes, one packet per visit", name, env.pmtu_max));
    endtask

    task sched_pairs(int count, bit [4:0] timeout, bit [2:0] retry_cnt);
      pair_t pair;
      qp_attr_t attr_a;
      for (int i = 0; i < count; i++) begin
        attr_a = attributes(pmtu_code(env.pmtu_max), random_psn());
        attr_a.timeout = timeout;
        attr_a.retry_cnt = retry_cnt;
        setup_pair(attr_a, attributes(pmtu_code(env.pmtu_max), random_psn()), 5, 1, pair);
        pair_of_peer[pair.qpn[1]] = i;
      end
      tb_note($sformatf(
              "%s: %0d connections at PMTU %0d, timeout %0d, retry_cnt %0d, up at cycle %0d",
              name,
              count,
              env.pmtu_max,
              timeout,
              retry_cnt,
              env.cycle()
              ));
    endtask

    // Host address of the control segment of WQE number count of A's QP
    function longint unsigned wqe_line(int index, int unsigned count);
      rcz_sw_qp entry = env.sw[0].qps[pairs[index].qpn[0]];
      return entry.sq_base + longint'(SQ_WQE_BYTES) * longint'(count % entry.sq_entries());
    endfunction

    // Post Writes of one packet at the largest PMTU and watch the host reads of their WQEs
    task post_writes(int index, int count);
      for (int n = 0; n < count; n++) begin
        env.mem_watch_read(0, wqe_line(index, env.sw[0].qps[pairs[index].qpn[0]].sq_written));
        post(0, pairs[index], make_wqe(0, WQE_OP_WRITE, env.pmtu_max));
      end
    endtask

    // Learn each posted WQE's PSN once the doorbells have posted them
    function void map_psns();
      rcz_ref_qp entry;
      foreach (pairs[i]) begin
        entry = env.model.qp(0, pairs[i].qpn[0]);
        foreach (entry.wqes[w])
        wqe_of_psn[(longint'(i)<<24)|longint'(entry.wqes[w].first_psn)] = int'(entry.wqes[w].count);
      end
    endfunction

    function int wqe_of(int index, bit [23:0] psn);
      longint key = (longint'(index) << 24) | longint'(psn);
      return wqe_of_psn.exists(key) ? wqe_of_psn[key] : -1;
    endfunction

    // First host read beat of a WQE, 0 if it was never read
    function int unsigned first_read(int index, int wqe);
      if (wqe < 0) return 0;
      return env.mem_read_cycle(0, wqe_line(index, wqe), 1);
    endfunction

    // Request frames A sent, aborted ones included, in wire order; an aborted frame also had
    // its visit
    function frame_q_t requests();
      frame_q_t all = env.tx_log(0);
      frame_q_t selected;
      foreach (all[i])
      if (all[i].info.is_roce && all[i].info.opcode <= OPC_READ_REQUEST && pair_of_peer.exists(
              int'(all[i].info.dqpn)
          ))
        selected.push_back(all[i]);
      return selected;
    endfunction

    function int pair_of(rcz_tb_frame frame);
      return pair_of_peer[int'(frame.info.dqpn)];
    endfunction

    // Count one more frame of QP index, its seen-th in this wait
    function wait_count_t add_frame(wait_count_t count, int seen, int index);
      count.total++;
      if (seen > count.most) begin
        count.most = seen;
        count.most_from = index;
      end
      return count;
    endfunction

    // Whether one wait keeps the bound
    function bit within_bound(wait_count_t count);
      int limit = pairs.size() - 1 + int'(EDGE_VISITS);
      return count.total <= limit && count.most <= int'(MOST_FROM_ONE);
    endfunction

    function string bound_text();
      return $sformatf(
          "%0d frames of other QPs (%0d others, %0d at the edges) and %0d from any one QP",
          pairs.size() - 1 + int'(EDGE_VISITS),
          pairs.size() - 1,
          EDGE_VISITS,
          MOST_FROM_ONE
      );
    endfunction

    // A payload beat can come late behind another burst on the shared read channel, and the
    // frame then aborts and is sent again by go-back-N, which the model checks
    function int note_aborts();
      frame_q_t all = env.tx_log(0);
      int aborts = 0;
      int index;
      foreach (all[i]) begin
        if (!all[i].user[0] || !all[i].info.is_roce || !pair_of_peer.exists(int'(all[i].info.dqpn)))
          continue;
        aborts++;
        index = pair_of(all[i]);
        tb_note($sformatf(
                "%s: A aborted a frame of QP %0d at PSN 0x%06x in cycle %0d",
                name,
                pairs[index].qpn[0],
                all[i].info.psn,
                all[i].first_cycle
                ));
      end
      return aborts;
    endfunction

    function void expect_success(int index);
      rcz_ref_qp entry = env.model.qp(0, pairs[index].qpn[0]);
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

  // 60 QPs post four Writes of one largest PMTU each and ring one after the other. Between two
  // Writes of a QP whose next WQE is fetched, every other QP sends at most one visit's packet.
  class test_drr_round_fairness extends rcz_tb_sched_test;
    localparam int QPS = 60;
    localparam int WRITES = 4;

    function new();
      super.new("drr_round_fairness");
    endfunction

    virtual task run();
      conditions(400);
      env.set_timeout(3000000);
      quantum_one_packet();
      sched_pairs(QPS, 5'd6, 3'd7);
      foreach (pairs[i]) post_writes(i, WRITES);
      foreach (pairs[i]) ring(0, pairs[i]);
      tb_note($sformatf("drr_round_fairness: %0d SQ doorbells rung by cycle %0d", QPS, env.cycle()
              ));
      map_psns();
      wait_complete("drr_round_fairness", 1000000);
      void'(note_aborts());
      check_gaps();
      foreach (pairs[i]) expect_success(i);
    endtask

    // A gap of QP q runs from its request frame k to its frame k + 1 and counts the frames of
    // other QPs between them. Request frames leave in the order of the visits that built them,
    // and the visit that sent frame k came after the read beat of every WQE sent up to frame k.
    // A gap is judged only if the WQE of frame k + 1 was read at least LANDING_CYCLES before
    // the newest of those beats, so that q's next WQE was in the pool when its visit k ended.
    // A QP with fetched work then has no reason to be skipped (no limit binds four Writes whose
    // peer answers at once), so it is back at the tail of the round, and every other QP gets at
    // most one visit, which sends one packet, before q's next visit. Visits that start just
    // after q's and end before q is back may add one frame each. The bound is therefore
    // QPS - 1 + EDGE_VISITS frames in a gap, and MOST_FROM_ONE from any one other QP.
    function void check_gaps();
      frame_q_t frames = requests();
      int count = pairs.size();
      bit open[] = new[count];
      bit judged[] = new[count];
      wait_count_t waits[] = new[count];
      int from[][] = new[count];
      rcz_tb_frame start[] = new[count];
      int unsigned next_read[] = new[count];
      int unsigned newest_read = 0;
      int unsigned read;
      int index;
      int wqe;
      int measured = 0;
      int broken = 0;
      int gaps = 0;
      wait_count_t widest = '{total: -1, most: 0, most_from: 0};
      int widest_qp = 0;
      string worst = "";
      wait_count_t worst_count = '{total: -1, most: 0, most_from: 0};
      string text;
      foreach (from[i]) from[i] = new[count];

      foreach (frames[f]) begin
        index = pair_of(frames[f]);
        wqe   = wqe_of(index, frames[f].info.psn);
        read  = first_read(index, wqe);
        if (read > newest_read) newest_read = read;

        // The QP's own gap ends here
        if (open[index]) begin
          gaps++;
          open[index] = 1'b0;
          if (judged[index]) begin
            measured++;
            if (waits[index].total > widest.total) begin
              widest = waits[index];
              widest_qp = index;
            end
            if (!within_bound(waits[index])) begin
              broken++;
              text = $sformatf(
                  "QP %0d waited %0d frames of other QPs between its Writes at PSN 0x%06x (cycle %0d) and 0x%06x (cycle %0d), its next WQE read at cycle %0d, and QP %0d sent %0d of them",
                  pairs[index].qpn[0],
                  waits[index].total,
                  start[index].info.psn,
                  start[index].first_cycle,
                  frames[f].info.psn,
                  frames[f].first_cycle,
                  next_read[index],
                  pairs[waits[index].most_from].qpn[0],
                  waits[index].most
              );
              tb_note($sformatf("drr_round_fairness: over the bound: %s", text));
              if (waits[index].total > worst_count.total) begin
                worst_count = waits[index];
                worst = text;
              end
            end
          end
        end

        // The frame counts in every other QP's open gap
        for (int other = 0; other < count; other++) begin
          if (!open[other] || other == index) continue;
          from[other][index]++;
          waits[other] = add_frame(waits[other], from[other][index], index);
        end

        // A gap opens while the QP has WQEs left
        if (wqe >= 0 && wqe + 1 < WRITES) begin
          open[index] = 1'b1;
          next_read[index] = first_read(index, wqe + 1);
          judged[index] = next_read[index] != 0 && next_read[index] + LANDING_CYCLES <= newest_read;
          start[index] = frames[f];
          waits[index] = '{total: 0, most: 0, most_from: index};
          foreach (from[index][other]) from[index][other] = 0;
        end
      end

      tb_note($sformatf(
              "drr_round_fairness: %0d request frames, %0d gaps, %0d judged, %0d over the bound of %s",
              frames.size(),
              gaps,
              measured,
              broken,
              bound_text()
              ));
      if (widest.total >= 0)
        tb_note($sformatf(
                "drr_round_fairness: widest judged gap %0d frames of other QPs, at QP %0d, most from one QP %0d",
                widest.total,
                pairs[widest_qp].qpn[0],
                widest.most
                ));

      // Too few judged gaps would leave the bound untested
      if (measured < count)
        tb_fail($sformatf(
                "drr_round_fairness: only %0d of %0d gaps could be judged, fewer than one per QP",
                measured,
                gaps
                ));
      if (broken > 0)
        tb_fail($sformatf(
                "drr_round_fairness: %0d gaps over the bound of %s. Widest: %s",
                broken,
                bound_text(),
                worst
                ));
    endfunction
  endclass

  // 64 QPs (62 at NUM_QP 64) send Writes of one largest PMTU with retry_cnt 1. Eight QPs, rung
  // first, post four each and the link loses the last of each, so only their ACK timeouts
  // recover them, and the engine reads those WQEs again. Each other QP posts 16 Writes one at
  // a time, the next once the last has completed, so every QP has work most of the time and
  // the WQEs on the wire were read shortly before. Once a lost WQE's new read has landed, its
  // QP waits at most one round of the others for its re-sent packet, and every WQE completes
  // with success.
  class test_drr_rewind_fairness extends rcz_tb_sched_test;
    localparam int WRITES = 16;
    localparam int VICTIMS = 8;
    localparam int VICTIM_WRITES = 4;

    function new();
      super.new("drr_rewind_fairness");
    endfunction

    virtual task run();
      int qps = int'(env.num_qp) - 2 < 64 ? int'(env.num_qp) - 2 : 64;
      int posted[];
      int left;
      int unsigned start;
      int aborts;
      bit [23:0] lost_psn[VICTIMS];
      int rules[VICTIMS];
      conditions(400);
      env.set_timeout(4000000);
      quantum_one_packet();
      sched_pairs(qps, 5'd4, 3'd1);

      // The first QPs lose their last Writes
      for (int i = 0; i < VICTIMS; i++) begin
        lost_psn[i] = psn_add(env.model.qp(0, pairs[i].qpn[0]).next_psn, VICTIM_WRITES - 1);
        rules[i] = env.link_rule(0, LINK_DROP, int'(OPC_WRITE_ONLY), pairs[i].qpn[1],
                                 int'(lost_psn[i]), 1, -1);
        tb_note($sformatf(
                "drr_rewind_fairness: the link drops PSN 0x%06x of QP %0d, its last Write",
                lost_psn[i],
                pairs[i].qpn[0]
                ));
        post_writes(i, VICTIM_WRITES);
        ring(0, pairs[i]);
      end

      // Keep one Write posted on each other QP
      posted = new[qps];
      start  = env.cycle();
      left   = (qps - VICTIMS) * WRITES;
      while (left > 0) begin
        for (int i = VICTIMS; i < qps; i++) begin
          if (posted[i] == WRITES || env.model.qp(0, pairs[i].qpn[0]).send_cqes != posted[i])
            continue;
          post_writes(i, 1);
          ring(0, pairs[i]);
          posted[i]++;
          left--;
        end
        if (env.cycle() - start > 2000000) begin
          tb_fail($sformatf("drr_rewind_fairness: %0d Writes still to post", left));
          break;
        end
        env.wait_cycles(16);
      end
      tb_note($sformatf("drr_rewind_fairness: every Write posted by cycle %0d", env.cycle()));
      map_psns();
      wait_complete("drr_rewind_fairness", 2000000);
      aborts = note_aborts();
      for (int i = 0; i < VICTIMS; i++) begin
        tb_check(env.link_rule_fired(0, rules[i]) != 0, $sformatf(
                 "drr_rewind_fairness: PSN 0x%06x of QP %0d was never dropped",
                 lost_psn[i],
                 pairs[i].qpn[0]
                 ));
        check_resend(i, lost_psn[i]);
      end

      // One expiry of timeout 4 recovers each lost Write, and at most one each aborted frame,
      // which the next packet of its QP may also recover by a sequence NAK. A second expiry for
      // one packet would exhaust retry_cnt 1.
      expect_counter(0, CNT_TIMEOUTS, VICTIMS, VICTIMS + aborts);
      foreach (pairs[i]) expect_success(i);
    endtask

    // After the timeout the engine reads the lost WQE from the host again. The count starts at
    // the first request frame of another QP whose WQE was read at least LANDING_CYCLES after
    // that read, so that frame's visit, and every later one, saw the QP with fetched work in
    // the round. Every other QP then has at most one visit before the QP's, plus the edges,
    // which is the bound of drr_round_fairness. At the 237 bits per cycle of the 4 KiB figure
    // a 4 KiB frame takes about 140 cycles, so such a round lasts about 10,000 cycles, and less
    // at a smaller PMTU, well inside the 26,624 cycles of timeout 4. A fair engine therefore
    // has no second timeout.
    function void check_resend(int victim, bit [23:0] lost_psn);
      frame_q_t frames = requests();
      int count = pairs.size();
      int from[] = new[count];
      wait_count_t waits = '{total: 0, most: 0, most_from: victim};
      int unsigned again_at = env.mem_read_cycle(0, wqe_line(victim, VICTIM_WRITES - 1), 2);
      int unsigned resent_at = 0;
      int unsigned marker_at = 0;
      int index;
      bit counting = 1'b0;
      if (again_at == 0) begin
        tb_fail($sformatf(
                "drr_rewind_fairness: QP %0d never read its lost WQE again", pairs[victim].qpn[0]));
        return;
      end

      foreach (frames[f]) begin
        index = pair_of(frames[f]);
        if (index == victim) begin
          if (frames[f].first_cycle > again_at && frames[f].info.psn == lost_psn &&
              !frames[f].user[0]) begin
            resent_at = frames[f].first_cycle;
            break;
          end
          continue;
        end
        if (!counting && first_read(
                index, wqe_of(index, frames[f].info.psn)
            ) >= again_at + LANDING_CYCLES) begin
          counting  = 1'b1;
          marker_at = frames[f].first_cycle;
        end
        if (counting) begin
          from[index]++;
          waits = add_frame(waits, from[index], index);
        end
      end

      tb_note($sformatf(
              "drr_rewind_fairness: QP %0d read its lost WQE again at cycle %0d, count from cycle %0d, re-sent at cycle %0d, %0d frames of other QPs counted, most %0d from QP %0d",
              pairs[victim].qpn[0],
              again_at,
              marker_at,
              resent_at,
              waits.total,
              waits.most,
              pairs[waits.most_from].qpn[0]
              ));
      if (resent_at == 0)
        tb_fail($sformatf(
                "drr_rewind_fairness: QP %0d never re-sent PSN 0x%06x after reading it again at cycle %0d, and %0d frames of other QPs left from cycle %0d, QP %0d sending %0d of them",
                pairs[victim].qpn[0],
                lost_psn,
                again_at,
                waits.total,
                marker_at,
                pairs[waits.most_from].qpn[0],
                waits.most
                ));
      else if (!within_bound(waits))
        tb_fail($sformatf(
                "drr_rewind_fairness: QP %0d waited %0d frames of other QPs for its re-sent PSN 0x%06x (cycles %0d to %0d, WQE read again at cycle %0d), and QP %0d sent %0d of them, over the bound of %s",
                pairs[victim].qpn[0],
                waits.total,
                lost_psn,
                marker_at,
                resent_at,
                again_at,
                pairs[waits.most_from].qpn[0],
                waits.most,
                bound_text()
                ));
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
