// Retransmission tracker testbench

module tb #(
    parameter int NUM_QP = 1024,
    parameter int WQE_INFLIGHT = 16,
    parameter int BANKS = 8
);
  import rcz_pkg::*;
  import tb_retx_model_pkg::*;
  import tb_retx_peer_pkg::*;

  localparam longint CycleLimit = 4_000_000;
  localparam int QuietCycles = 40;
  localparam int RefillCycles = 32;

  typedef struct {
    gen_t       gen;
    qp_state_e  state;
    qp_attr_t   attr;
    qp_queues_t queues;
  } qp_setup_t;

  // DUT ports
  logic                            clk;
  logic                            rst_n;
  logic                            init_done;
  logic                            cfg_valid;
  logic                            cfg_ready;
  qp_cfg_t                         cfg;
  logic                            start_valid;
  logic                            start_ready;
  wqe_start_t                      start;
  logic                            sqd_valid;
  qpn_t                            sqd_qpn;
  wqe_idx_t                        sqd_end;
  logic                            hdr_valid;
  logic                            hdr_ready;
  rx_rsp_hdr_t                     hdr;
  tag_t                            arrival_next;
  logic                            host_error_valid;
  host_error_t                     host_error;
  logic                            disp_valid;
  logic                            disp_ready;
  disposition_t                    disp;
  logic                            progress_valid;
  logic                            progress_ready;
  progress_t                       progress;
  logic                            rewind_valid;
  logic                            rewind_ready;
  rewind_t                         rewind;
  logic                            flushed_valid;
  logic                            flushed_ready;
  qpn_t                            flushed_qpn;
  gen_t                            flushed_gen;
  logic                            cpl_valid;
  logic                            cpl_ready;
  logic                            cpl_aged;
  completion_t                     cpl;
  logic                            err_valid;
  logic                            err_ready;
  qp_err_t                         err;
  logic                            drained_valid;
  logic                            drained_ready;
  qpn_t                            drained_qpn;
  gen_t                            drained_gen;
  logic         [NUM_COUNTERS-1:0] count;

  // Testbench state
  retx_model                       model;
  peer                             engine;
  longint                          cycle;
  longint                          seq_next;
  int                              tag_next;
  longint                          seq_of_tag       [int];
  int                              errors;
  qp_cfg_t                         cfg_q            [           $];
  longint                          cfg_seq_q        [           $];
  wqe_start_t                      start_q          [           $];
  // Scheduler stand-in's started end: as taken by the tracker, and as sent with SQD
  int                              taken_end        [int];
  int                              taken_gen        [int];
  bit                              sqd_marked;
  int                              sqd_end_sent;
  bit                              hold_starts;
  int                              drained_seen     [int];
  rx_rsp_hdr_t                     rsp_q            [           $];
  host_error_t                     host_error_q     [           $];
  int                              ready_pct;
  int                              gap_pct;
  bit                              engine_on;
  bit                              auto_err;
  qp_setup_t                       setups           [int];
  longint                          err_due          [int];
  int                              count_total      [NUM_COUNTERS];
  progress_t                       last_progress    [int];
  int                              progress_done    [int];
  int                              progress_reads   [int];
  rewind_t                         rewind_log       [int]          [$];
  longint                          rewind_cycles    [int]          [$];
  longint                          start_cycle      [int];
  longint                          rsp_cycle        [int];
  int                              timer_defers;
  longint                          timer_pick       [int];
  completion_t                     cpl_log          [int]          [$];
  disposition_t                    disp_seen        [int];
  int                              checked;
  int                              quiet_run;

  // Completion writer model: an intake of four that holds its head until the drain has passed
  // the head's tag, and releases nothing while the host holds its write channel. A head marked
  // aged by the tracker, or taken more than TAG_SPAN arrivals ago, has passed.
  bit                              cq_model;
  bit                              cq_frozen;
  tag_t                            cq_intake        [           $];
  bit                              cq_intake_aged   [           $];
  longint                          cq_intake_given  [           $];
  int                              cq_aged_taken;
  longint                          tags_given;
  int                              drain_tag;
  bit                              drain_disposed   [int];
  longint                          cq_last_move;
  bit                              flush_wait_seen;

  // Pool slots of a QP given a row reset under traffic, freed once the reset has been offered
  int                              reset_slots_q    [           $];
  int                              reset_slots_qpn;
  longint                          reset_slots_due;

  // Flush hand-overs of one QP kept back from the tracker
  int                              hold_flush_qpn;
  wqe_start_t                      flush_held_q     [           $];

  // Cycles in which the state slice held back the op behind the PSN slice
  longint                          state_stalls;
  longint                          psn_stalls;

  // Rate and latency probes
  bit                              measure;
  longint                          measure_first;
  longint                          measure_last;
  int                              measure_acks;
  int                              measure_starts;
  longint                          ack_seen_cycle   [int]          [$];
  int                              ack_seen_una     [int]          [$];
  longint                          latency_max;
  longint                          latency_sum;
  int                              latency_count;

  rcz_retx #(
      .NUM_QP      (NUM_QP),
      .WQE_INFLIGHT(WQE_INFLIGHT),
      .BANKS       (BANKS)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .retx_qpc_init_done       (init_done),
      .qpc_retx_cfg_valid       (cfg_valid),
      .retx_qpc_cfg_ready       (cfg_ready),
      .qpc_retx_cfg             (cfg),
      .sched_retx_start_valid   (start_valid),
      .retx_sched_start_ready   (start_ready),
      .sched_retx_start         (start),
      .sched_retx_sqd_valid     (sqd_valid),
      .sched_retx_sqd_qpn       (sqd_qpn),
      .sched_retx_sqd_end       (sqd_end),
      .rx_retx_hdr_valid        (hdr_valid),
      .retx_rx_hdr_ready        (hdr_ready),
      .rx_retx_hdr              (hdr),
      .rx_retx_arrival_next     (arrival_next),
      .build_retx_error_valid   (host_error_valid),
      .build_retx_error         (host_error),
      .retx_rx_disp_valid       (disp_valid),
      .rx_retx_disp_ready       (disp_ready),
      .retx_rx_disp             (disp),
      .retx_sched_progress_valid(progress_valid),
      .sched_retx_progress_ready(progress_ready),
      .retx_sched_progress      (progress),
      .retx_sched_rewind_valid  (rewind_valid),
      .sched_retx_rewind_ready  (rewind_ready),
      .retx_sched_rewind        (rewind),
      .retx_sched_flushed_valid (flushed_valid),
      .sched_retx_flushed_ready (flushed_ready),
      .retx_sched_flushed_qpn   (flushed_qpn),
      .retx_sched_flushed_gen   (flushed_gen),
      .retx_cq_cpl_valid        (cpl_valid),
      .cq_retx_cpl_ready        (cpl_ready),
      .retx_cq_cpl              (cpl),
      .retx_cq_cpl_aged         (cpl_aged),
      .retx_qpc_err_valid       (err_valid),
      .qpc_retx_err_ready       (err_ready),
      .retx_qpc_err             (err),
      .retx_qpc_drained_valid   (drained_valid),
      .qpc_retx_drained_ready   (drained_ready),
      .retx_qpc_drained_qpn     (drained_qpn),
      .retx_qpc_drained_gen     (drained_gen),
      .retx_csr_count           (count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Observe handshakes, feed the model and check the outputs
  // ---------------------------------------------------------------------------

  function automatic void check_completion(completion_t c);
    m_qp q;
    exp_cpl_t e;
    q = model.get(int'(c.qpn));
    cpl_log[int'(c.qpn)].push_back(c);
    engine.on_completion(c);

    // Completions of an earlier generation may stop short at a reset
    while (q.cpls.size() != 0 && q.cpls[0].gen != int'(c.gen)) begin
      if (q.cpls[0].ring) q.ring_done--;
      if (q.cpls[0].ring && q.cpls[0].opcode_read) q.ring_reads--;
      void'(q.cpls.pop_front());
    end
    if (q.cpls.size() == 0) begin
      error($sformatf(
            "qp %0d unexpected completion of WQE %0d status %0d", c.qpn, c.wqe_idx, c.status));
      return;
    end
    e = q.cpls.pop_front();
    checked++;
    if (int'(c.wqe_idx) != e.wqe_idx || int'(c.status) != e.status ||
        int'(c.opcode) != e.opcode || longint'(c.byte_len) != e.byte_len || c.receive_side) begin
      error($sformatf(
            "qp %0d completion WQE %0d status %0d opcode %0d len %0d, expected WQE %0d status %0d opcode %0d len %0d",
            c.qpn,
            c.wqe_idx,
            c.status,
            c.opcode,
            c.byte_len,
            e.wqe_idx,
            e.status,
            e.opcode,
            e.byte_len
            ));
    end
    // A completion waits for its covering response, a flush for its flush tag
    if ((seq_of_tag.exists(int'(c.tag)) ? seq_of_tag[int'(c.tag)] : 0) < e.tag_seq) begin
      error($sformatf(
            "qp %0d completion WQE %0d tag %0d arrived before the frame it waits for (tag %0d, arrival %0d)",
            c.qpn,
            c.wqe_idx,
            c.tag,
            e.tag,
            e.tag_seq
            ));
    end
  endfunction

  function automatic void check_rewind(rewind_t r);
    m_qp q;
    exp_rewind_t e;
    q = model.get(int'(r.qpn));
    rewind_log[int'(r.qpn)].push_back(r);
    rewind_cycles[int'(r.qpn)].push_back(cycle);
    if (q.rewinds.size() == 0) begin
      error($sformatf("qp %0d unexpected rewind to %0h reason %0d", r.qpn, r.psn, r.reason));
      return;
    end
    e = q.rewinds.pop_front();
    checked++;
    // A give-back release names no WQE
    if (e.give_back || r.give_back) begin
      if (!r.give_back || !e.give_back || r.gen != gen_t'(q.gen) ||
          r.release_slots != e.release_slots || int'(r.bind_epoch) != e.bind_epoch) begin
        error($sformatf(
              "qp %0d rewind give-back %0d release %0d epoch %0d, expected give-back %0d release %0d epoch %0d",
              r.qpn,
              r.give_back,
              r.release_slots,
              r.bind_epoch,
              e.give_back,
              e.release_slots,
              e.bind_epoch
              ));
      end
      engine.on_rewind(r);
      return;
    end
    if (int'(r.reason) != e.reason || int'(r.wqe_idx) != e.wqe_idx || int'(r.slot) != e.slot ||
        int'(r.psn) != e.psn || int'(r.packet_offset) != e.offset || r.gen != gen_t'(q.gen) ||
        r.release_slots != e.release_slots || int'(r.bind_epoch) != e.bind_epoch) begin
      error($sformatf(
            {
              "qp %0d rewind reason %0d WQE %0d slot %0d psn %0h offset %0d release %0d epoch %0d, ",
              "expected %0d %0d %0d %0h %0d %0d %0d"
            },
            r.qpn,
            r.reason,
            r.wqe_idx,
            r.slot,
            r.psn,
            r.packet_offset,
            r.release_slots,
            r.bind_epoch,
            e.reason,
            e.wqe_idx,
            e.slot,
            e.psn,
            e.offset,
            e.release_slots,
            e.bind_epoch
            ));
    end
    engine.on_rewind(r);
  endfunction

  function automatic void check_disposition(disposition_t d);
    exp_disp_t e;
    if (!model.disps.exists(int'(d.tag))) begin
      error($sformatf("disposition for tag %0d that is not pending", d.tag));
      return;
    end
    e = model.disps[int'(d.tag)];
    model.disps.delete(int'(d.tag));
    disp_seen[int'(d.tag)] = d;
    checked++;
    if (int'(d.kind) != e.kind || int'(d.qpn) != e.qpn || int'(d.gen) != e.gen ||
        (e.kind == DISP_WRITE && longint'(d.addr) != e.addr)) begin
      error($sformatf(
            "tag %0d disposition kind %0d qpn %0d addr %0h, expected kind %0d qpn %0d addr %0h",
            d.tag,
            d.kind,
            d.qpn,
            d.addr,
            e.kind,
            e.qpn,
            e.addr
            ));
    end
  endfunction

  function automatic void check_error(qp_err_t e);
    m_qp q;
    q = model.get(int'(e.qpn));
    if (q.errs.size() == 0) begin
      error($sformatf("qp %0d unexpected QP error cause %0d", e.qpn, e.cause));
      return;
    end
    checked++;
    if (int'(e.cause) != q.errs[0] || e.gen != gen_t'(q.gen)) begin
      error($sformatf("qp %0d QP error cause %0d, expected %0d", e.qpn, e.cause, q.errs[0]));
    end
    void'(q.errs.pop_front());
    if (auto_err) err_due[int'(e.qpn)] = cycle + $urandom_range(3, 40);
  endfunction

  function automatic bit new_start(wqe_start_t s);
    return !s.flush && !s.rebind && !s.give_back && !s.fail && s.count != 0;
  endfunction

  function automatic int started_end_of(wqe_start_t s);
    return (int'(s.entries[int'(s.count)-1].wqe_idx) + 1) & 16'hffff;
  endfunction

  // The scheduler's started end as it takes a change into SQD: one past the newest WQE it has
  // started, whether the tracker has taken that start or it still waits at the port
  function automatic int scheduler_end(int qpn, gen_t gen);
    int result;
    result = (taken_gen.exists(qpn) && taken_gen[qpn] == int'(gen)) ? taken_end[qpn] : 0;
    foreach (start_q[i]) begin
      if (int'(start_q[i].qpn) == qpn && start_q[i].gen == gen && new_start(start_q[i])) begin
        result = started_end_of(start_q[i]);
      end
    end
    return result;
  endfunction

  function automatic void observe();
    // Inputs taken by the tracker, in the order it took them
    if (cfg_valid && cfg_ready) begin
      model.on_cfg(cfg_q[0], cfg_seq_q[0], cycle, sqd_end_sent);
      if (cfg_q[0].kind == CFG_STATE && cfg_q[0].state == QPS_RTS &&
          engine.qps.exists(int'(cfg_q[0].qpn))) begin
        engine.qps[int'(cfg_q[0].qpn)].sqd = 0;
      end
      sqd_marked = 0;
      void'(cfg_q.pop_front());
      void'(cfg_seq_q.pop_front());
    end
    if (start_valid && start_ready) begin
      start_cycle[int'(start_q[0].qpn)] = cycle;
      if (new_start(start_q[0])) begin
        taken_end[int'(start_q[0].qpn)] = started_end_of(start_q[0]);
        taken_gen[int'(start_q[0].qpn)] = int'(start_q[0].gen);
      end
      model.on_start(start_q[0], cycle);
      engine.on_start_taken(start_q[0]);
      if (measure) measure_starts++;
      void'(start_q.pop_front());
    end
    if (host_error_valid) model.on_host_error(host_error);
    if (cfg_valid && cfg.kind == CFG_ROW_RESET && int'(cfg.qpn) == reset_slots_qpn &&
        reset_slots_due < 0) begin
      reset_slots_due = cycle + RefillCycles;
    end
    if (hdr_valid && hdr_ready) begin
      rsp_cycle[int'(rsp_q[0].tag)] = cycle;
      model.on_response(rsp_q[0], cycle, seq_of_tag[int'(rsp_q[0].tag)]);
      if (measure) begin
        if (measure_acks == 0) measure_first = cycle;
        measure_last = cycle;
        measure_acks++;
        ack_seen_cycle[int'(rsp_q[0].qpn)].push_back(cycle);
        ack_seen_una[int'(rsp_q[0].qpn)].push_back(retx_model::pm(int'(rsp_q[0].psn) + 1));
      end
      void'(rsp_q.pop_front());
    end
    if (dut.timer_front_valid && dut.front_timer_ready) begin
      timer_pick[int'(dut.timer_front_event.qpn)] = cycle;
      model.on_timer(int'(dut.timer_front_event.qpn), dut.timer_front_event.rnr, cycle);
    end

    // Outputs
    if (cpl_valid && cpl_ready) begin
      check_completion(cpl);
      if (cpl_aged) cq_aged_taken++;
      if (cq_model) begin
        cq_intake.push_back(cpl.tag);
        cq_intake_aged.push_back(cpl_aged);
        cq_intake_given.push_back(tags_given);
      end
    end
    if (rewind_valid && rewind_ready) check_rewind(rewind);
    if (disp_valid && disp_ready) begin
      check_disposition(disp);
      if (cq_model) drain_disposed[int'(disp.tag)] = 1;
    end
    if (err_valid && err_ready) check_error(err);
    if (progress_valid && progress_ready) begin
      int qpn;
      qpn = int'(progress.qpn);
      last_progress[qpn] = progress;
      progress_done[qpn] += int'(progress.completed_wqes);
      progress_reads[qpn] += int'(progress.completed_reads);
      if (measure && ack_seen_cycle.exists(qpn)) begin
        while (ack_seen_cycle[qpn].size() != 0 &&
               int'(progress.oldest_unacked_psn) == ack_seen_una[qpn][0]) begin
          longint latency;
          latency = cycle - ack_seen_cycle[qpn].pop_front();
          void'(ack_seen_una[qpn].pop_front());
          latency_sum += latency;
          latency_count++;
          if (latency > latency_max) latency_max = latency;
        end
      end
    end
    if (flushed_valid && flushed_ready) begin
      m_qp q;
      q = model.get(int'(flushed_qpn));
      checked++;
      if (q.flushed == 0 || flushed_gen != gen_t'(q.gen)) begin
        error($sformatf("qp %0d unexpected ring flushed", flushed_qpn));
      end else begin
        q.flushed--;
      end
      engine.on_flushed(int'(flushed_qpn), int'(flushed_gen));
    end
    if (drained_valid && drained_ready) begin
      m_qp q;
      q = model.get(int'(drained_qpn));
      checked++;
      drained_seen[int'(drained_qpn)] = drained_seen.exists(int'(drained_qpn)) ?
          drained_seen[int'(drained_qpn)] + 1 : 1;
      if (q.drained == 0 || drained_gen != gen_t'(q.gen)) begin
        error($sformatf("qp %0d unexpected SQ drained", drained_qpn));
      end else begin
        q.drained--;
      end
    end
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (count[i]) count_total[i]++;
    end
    if (dut.front_state_op_valid && !dut.state_front_op_ready) state_stalls++;
    if (dut.state_mod_valid && dut.u_track.timer_defer) timer_defers++;
    if (dut.front_psn_op_valid && !dut.psn_front_op_ready) psn_stalls++;
    if (dut.flush_front_valid) flush_wait_seen = 1;
  endfunction

  // Move the peer's traffic into the driver queues and act as the command engine
  function automatic void step();
    if (reset_slots_due >= 0 && cycle >= reset_slots_due) begin
      while (reset_slots_q.size() != 0) engine.free_slot(reset_slots_q.pop_front());
      reset_slots_qpn = -1;
      reset_slots_due = -1;
    end
    if (engine_on) engine.step(cycle, 4);
    while (engine.start_out.size() != 0) begin
      wqe_start_t s;
      s = engine.start_out.pop_front();
      void'(engine.start_qpn.pop_front());
      if (s.flush && int'(s.qpn) == hold_flush_qpn) flush_held_q.push_back(s);
      else start_q.push_back(s);
    end
    // A response waits before it arrives, never once it has a tag
    while (engine.rsp_out.size() != 0 && $urandom_range(
        0, 99
    ) >= gap_pct) begin
      rx_rsp_hdr_t h;
      h = engine.rsp_out.pop_front();
      push_rsp(h);
    end
    foreach (err_due[qpn]) begin
      if (err_due[qpn] <= cycle) begin
        push_state(qpn, QPS_ERR);
        err_due.delete(qpn);
        break;
      end
    end
    if (cycle % 256 == 0) begin
      foreach (model.qps[qpn]) begin
        if (model.timer_overdue(model.qps[qpn], cycle)) begin
          error($sformatf(
                "qp %0d timer deadline %0d passed at tick %0d without an event",
                qpn,
                model.qps[qpn].deadline,
                cycle / 1024
                ));
          model.qps[qpn].armed = 0;
        end
      end
    end
  endfunction

  // Move the drain over disposed tags and release the intake head once the drain passed it
  function automatic void cq_step();
    while (drain_tag != tag_next && drain_disposed.exists(
        drain_tag
    )) begin
      drain_disposed.delete(drain_tag);
      drain_tag = (drain_tag + 1) % 65536;
    end
    if (cq_model && !cq_frozen && cq_intake.size() != 0 && (cq_intake_aged[0] ||
        tags_given - cq_intake_given[0] > longint'(TAG_SPAN) || tag_passed(
            cq_intake[0], tag_t'(drain_tag), tag_t'(tag_next)
        ))) begin
      cq_intake_clear(1);
      cq_last_move = cycle;
    end
  endfunction

  // Drop the intake head, or the whole intake
  function automatic void cq_intake_clear(bit head_only);
    if (head_only) begin
      void'(cq_intake.pop_front());
      void'(cq_intake_aged.pop_front());
      void'(cq_intake_given.pop_front());
    end else begin
      cq_intake.delete();
      cq_intake_aged.delete();
      cq_intake_given.delete();
    end
  endfunction

  // Give a response the next arrival tag
  function automatic void push_rsp(rx_rsp_hdr_t h);
    h.tag = tag_t'(tag_next);
    seq_of_tag[tag_next] = seq_next;
    seq_next++;
    tags_given++;
    tag_next = (tag_next + 1) % 65536;
    rsp_q.push_back(h);
  endfunction

  // A frame another unit takes, disposed of at once
  function automatic void pass_foreign();
    drain_disposed[tag_next] = 1;
    seq_of_tag[tag_next] = seq_next;
    seq_next++;
    tags_given++;
    tag_next = (tag_next + 1) % 65536;
  endfunction

  function automatic void push_cfg(int qpn, cfg_kind_e kind);
    qp_cfg_t c;
    c = '0;
    c.kind = kind;
    c.qpn = qpn_t'(qpn);
    c.gen = setups[qpn].gen;
    c.state = setups[qpn].state;
    c.attr = setups[qpn].attr;
    c.queues = setups[qpn].queues;
    c.flush_tag = tag_t'((tag_next + 65535) % 65536);
    cfg_q.push_back(c);
    cfg_seq_q.push_back(seq_next - 1);
  endfunction

  function automatic void push_state(int qpn, qp_state_e state);
    setups[qpn].state = state;
    push_cfg(qpn, CFG_STATE);
  endfunction

  // Drive the inputs and the ready signals for the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Inputs may already wait during reset; none is taken until the init sweeps end
      cfg_valid <= cfg_q.size() != 0;
      cfg <= (cfg_q.size() != 0) ? cfg_q[0] : '0;
      start_valid <= 1'b0;
      start <= '0;
      sqd_valid <= 1'b0;
      sqd_qpn <= '0;
      sqd_end <= '0;
      hdr_valid <= rsp_q.size() != 0;
      hdr <= (rsp_q.size() != 0) ? rsp_q[0] : '0;
      arrival_next <= tag_t'(tag_next);
      host_error_valid <= 1'b0;
      host_error <= '0;
      disp_ready <= 1'b0;
      progress_ready <= 1'b0;
      rewind_ready <= 1'b0;
      flushed_ready <= 1'b0;
      cpl_ready <= 1'b0;
      err_ready <= 1'b0;
      drained_ready <= 1'b0;
    end else begin
      cycle++;
      observe();
      step();
      cq_step();
      cfg_valid <= cfg_q.size() != 0;
      cfg <= (cfg_q.size() != 0) ? cfg_q[0] : '0;
      start_valid <= start_q.size() != 0 && !hold_starts;
      start <= (start_q.size() != 0) ? start_q[0] : '0;
      // Take a change into SQD in the scheduler some cycles after it is offered, and stop the
      // QP's new starts there
      sqd_valid <= 1'b0;
      if (cfg_q.size() != 0 && !sqd_marked && cfg_q[0].kind == CFG_STATE &&
          cfg_q[0].state == QPS_SQD && $urandom_range(0, 3) == 0) begin
        int qpn;
        qpn = int'(cfg_q[0].qpn);
        sqd_marked = 1;
        sqd_end_sent = scheduler_end(qpn, cfg_q[0].gen);
        if (engine.qps.exists(qpn) && engine.qps[qpn].gen == int'(cfg_q[0].gen)) begin
          engine.qps[qpn].sqd = 1;
        end
        sqd_valid <= 1'b1;
        sqd_qpn <= cfg_q[0].qpn;
        sqd_end <= wqe_idx_t'(sqd_end_sent);
      end
      // Every tag given has arrived, so its header is offered until taken
      hdr_valid <= rsp_q.size() != 0;
      hdr <= (rsp_q.size() != 0) ? rsp_q[0] : '0;
      arrival_next <= tag_t'(tag_next);
      host_error_valid <= host_error_q.size() != 0;
      host_error <= (host_error_q.size() != 0) ? host_error_q.pop_front() : '0;
      disp_ready <= $urandom_range(0, 99) < ready_pct;
      progress_ready <= $urandom_range(0, 99) < ready_pct;
      rewind_ready <= $urandom_range(0, 99) < ready_pct;
      flushed_ready <= $urandom_range(0, 99) < ready_pct;
      cpl_ready <= cq_model ? cq_intake.size() < 4 : $urandom_range(0, 99) < ready_pct;
      err_ready <= $urandom_range(0, 99) < ready_pct;
      drained_ready <= $urandom_range(0, 99) < ready_pct;
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario steps
  // ---------------------------------------------------------------------------

  // Create a QP and bring it to RTS as the command engine would
  task automatic open_qp(int qpn, int sq_psn, int pmtu_code, int timeout, int retry_cnt,
                         int rnr_retry, int sq_log_size);
    qp_setup_t s;
    peer_qp p;
    s.gen = setups.exists(qpn) ? gen_t'(setups[qpn].gen + 1) : gen_t'($urandom_range(1, 200));
    s.state = QPS_RST;
    s.attr = '0;
    s.attr.pmtu = pmtu_e'(pmtu_code);
    s.attr.sq_psn = wire_psn_t'(sq_psn);
    s.attr.timeout = 5'(timeout);
    s.attr.retry_cnt = 3'(retry_cnt);
    s.attr.rnr_retry = 3'(rnr_retry);
    s.attr.min_rnr_timer = 5'd1;
    s.queues = '0;
    s.queues.sq_log_size = 4'(sq_log_size);
    setups[qpn] = s;
    push_cfg(qpn, CFG_ROW_RESET);
    push_state(qpn, QPS_INIT);
    push_state(qpn, QPS_RTR);
    push_cfg(qpn, CFG_ATTR);
    push_state(qpn, QPS_RTS);
    // Hold the old slots for a while after the reset is offered. The scheduler frees them when it
    // takes the broadcast and a refetch changes a slot's address only a host read later, while
    // the tracker still reads them for the responses it took before the reset.
    if (engine.qps.exists(qpn)) begin
      foreach (engine.qps[qpn].ring[i]) reset_slots_q.push_back(engine.qps[qpn].ring[i].slot);
      reset_slots_qpn = qpn;
      reset_slots_due = -1;
    end
    // Software never has more WQEs outstanding than its SQ holds
    p = engine.add_qp(
        qpn,
        int'(s.gen),
        sq_psn,
        pmtu_code,
        sq_log_size,
        (WQE_INFLIGHT < (1 << sq_log_size)) ? WQE_INFLIGHT : (1 << sq_log_size)
    );
    p.mix_read = 25;
    p.mix_send = 25;
  endtask

  function automatic bit dut_quiet();
    return !(cfg_valid || start_valid || hdr_valid || disp_valid || progress_valid ||
             rewind_valid || flushed_valid || cpl_valid || err_valid || drained_valid) &&
        cfg_q.size() == 0 && start_q.size() == 0 && rsp_q.size() == 0 && engine.idle() &&
        host_error_q.size() == 0 && !host_error_valid && reset_slots_q.size() == 0 &&
        dut.inflight_q == '0 && !dut.drain_front_valid && !dut.flush_front_valid &&
        err_due.size() == 0;
  endfunction

  // Wait until nothing moves for a while
  task automatic wait_quiet(longint limit);
    longint start_cycle;
    start_cycle = cycle;
    quiet_run   = 0;
    while (quiet_run < QuietCycles) begin
      @(posedge clk);
      quiet_run = dut_quiet() ? quiet_run + 1 : 0;
      if (cycle - start_cycle > limit || cycle > CycleLimit) begin
        error($sformatf("no quiet state after %0d cycles", cycle - start_cycle));
        return;
      end
    end
  endtask

  // Wait for the peer to finish its work on every QP
  task automatic run_traffic(longint limit);
    longint start_cycle;
    bit busy;
    start_cycle = cycle;
    busy = 1;
    while (busy) begin
      @(posedge clk);
      busy = 0;
      foreach (engine.qps[qpn]) begin
        peer_qp p;
        p = engine.qps[qpn];
        if (!p.stopped && (p.to_post > 0 || p.posted.size() != 0 || p.ring.size() != 0)) begin
          busy = 1;
        end
      end
      if (cycle - start_cycle > limit || cycle > CycleLimit) begin
        error($sformatf("traffic did not finish within %0d cycles", limit));
        foreach (engine.qps[qpn]) begin
          $display("  qp %0d posted %0d ring %0d send %0h next %0h epsn %0h rebinds %0d", qpn,
                   engine.qps[qpn].posted.size(), engine.qps[qpn].ring.size(),
                   engine.qps[qpn].send_psn, engine.qps[qpn].next_psn, engine.qps[qpn].epsn,
                   engine.qps[qpn].rebinds_waiting);
        end
        return;
      end
    end
  endtask

  // Compare what is left with the model once everything settled
  task automatic check_settled(string name);
    foreach (model.qps[qpn]) begin
      m_qp q;
      q = model.qps[qpn];
      while (q.cpls.size() != 0 && q.cpls[0].gen != q.gen) begin
        if (q.cpls[0].ring) q.ring_done--;
        if (q.cpls[0].ring && q.cpls[0].opcode_read) q.ring_reads--;
        void'(q.cpls.pop_front());
      end
      if (q.cpls.size() != 0) begin
        error($sformatf(
              "%s: qp %0d %0d completions missing, first WQE %0d status %0d",
              name,
              qpn,
              q.cpls.size(),
              q.cpls[0].wqe_idx,
              q.cpls[0].status
              ));
        q.cpls.delete();
      end
      if (q.rewinds.size() != 0) begin
        error($sformatf(
              "%s: qp %0d %0d rewinds missing, first to %0h",
              name,
              qpn,
              q.rewinds.size(),
              q.rewinds[0].psn
              ));
        q.rewinds.delete();
      end
      if (q.errs.size() != 0 || q.flushed != 0 || q.drained != 0) begin
        error($sformatf(
              "%s: qp %0d events missing: errors %0d flushed %0d drained %0d",
              name,
              qpn,
              q.errs.size(),
              q.flushed,
              q.drained
              ));
        q.errs.delete();
        q.flushed = 0;
        q.drained = 0;
      end
      if (last_progress.exists(qpn)) begin
        progress_t p;
        int oldest;
        int offset;
        p = last_progress[qpn];
        oldest = (q.wq.size() != 0) ? q.wq[0].wqe_idx : q.next_wqe;
        offset = (q.wq.size() != 0) ? retx_model::pm(q.una - q.wq[0].first) : 0;
        if (p.gen == gen_t'(q.gen) && (int'(p.oldest_unacked_psn) != q.una ||
            int'(p.lsn) != q.lsn || p.rnr_wait != q.rnr_wait ||
            p.idle != (q.wq.size() == 0) || int'(p.oldest_incomplete) != oldest ||
            int'(p.oldest_packet_offset) != offset)) begin
          error($sformatf(
                "%s: qp %0d progress una %0h lsn %0d rnr %0d idle %0d oldest %0d offset %0d, model %0h %0d %0d %0d %0d %0d",
                name,
                qpn,
                p.oldest_unacked_psn,
                p.lsn,
                p.rnr_wait,
                p.idle,
                p.oldest_incomplete,
                p.oldest_packet_offset,
                q.una,
                q.lsn,
                q.rnr_wait,
                q.wq.size() == 0,
                oldest,
                offset
                ));
        end
      end
      if (progress_done.exists(
              qpn
          ) && (progress_done[qpn] != q.ring_done || progress_reads[qpn] != q.ring_reads)) begin
        error($sformatf(
              "%s: qp %0d progress counted %0d completions (%0d Reads), model %0d (%0d)",
              name,
              qpn,
              progress_done[qpn],
              progress_reads[qpn],
              q.ring_done,
              q.ring_reads
              ));
      end
    end
    if (model.disps.size() != 0) begin
      error($sformatf("%s: %0d dispositions missing", name, model.disps.size()));
      model.disps.delete();
    end
    foreach (model.counters[i]) begin
      if (i inside {CNT_RETRANSMITS, CNT_TIMEOUTS, CNT_RNR_NAKS_RCVD, CNT_SEQ_NAKS_RCVD,
                    CNT_STALE_EVENTS} && model.counters[i] != count_total[i]) begin
        error($sformatf(
              "%s: counter %0d is %0d, expected %0d", name, i, count_total[i], model.counters[i]));
      end
    end
    if (model.errors != 0 || engine.errors != 0) begin
      error($sformatf("%s: model or peer reported %0d errors", name, model.errors + engine.errors));
      model.errors  = 0;
      engine.errors = 0;
    end
    $display("  %s settled at cycle %0d, %0d checks so far, %0d errors", name, cycle, checked,
             errors);
  endtask

  // Drop every QP from the peer so the next scenario starts clean
  task automatic retire_all();
    foreach (engine.qps[qpn]) begin
      foreach (engine.qps[qpn].ring[i]) engine.free_slot(engine.qps[qpn].ring[i].slot);
    end
    engine.qps.delete();
    rewind_log.delete();
    rewind_cycles.delete();
    cpl_log.delete();
  endtask

  function automatic int count_status(int qpn, int status);
    int n;
    n = 0;
    if (cpl_log.exists(qpn)) begin
      for (int i = 0; i < cpl_log[qpn].size(); i++) begin
        if (int'(cpl_log[qpn][i].status) == status) n++;
      end
    end
    return n;
  endfunction

  function automatic int count_rewinds(int qpn, int reason);
    int n;
    n = 0;
    if (rewind_log.exists(qpn)) begin
      for (int i = 0; i < rewind_log[qpn].size(); i++) begin
        if (!rewind_log[qpn][i].give_back && int'(rewind_log[qpn][i].reason) == reason) n++;
      end
    end
    return n;
  endfunction

  // Spread scenario QPNs over the QPs the build has, never QP0 or QP1
  function automatic int qp(int n);
    return 2 + (n % (NUM_QP - 2));
  endfunction

  function automatic void expect_true(bit condition, string text);
    checked++;
    if (!condition) error(text);
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // Mixed traffic on several QPs, PSNs crossing the wrap, coalesced ACKs, no loss
  task automatic scenario_traffic();
    int qpns[6] = '{qp(2), qp(3), qp(10), qp(77), qp(200), qp(NUM_QP - 3)};
    $display("scenario traffic: 6 QPs, PSN wrap, coalesced ACKs, mixed opcodes");
    foreach (qpns[i]) begin
      peer_qp p;
      open_qp(qpns[i], 24'hFFFFFF - $urandom_range(0, 300), 1 + (i % 3), 0, 7, 7, 6);
      p = engine.qps[qpns[i]];
      p.to_post = 120;
      p.max_packets = 5;
      p.ack_every = 1 + $urandom_range(0, 6);
      p.link_delay = 3 + i;
    end
    engine_on = 1;
    run_traffic(400000);
    wait_quiet(100000);
    foreach (qpns[i]) begin
      expect_true(engine.qps[qpns[i]].completed_ok == 120 && engine.qps[qpns[i]].completed_err == 0,
                  $sformatf(
                  "traffic: qp %0d completed %0d of 120", qpns[i], engine.qps[qpns[i]].completed_ok
                  ));
    end
    check_settled("traffic");
    retire_all();
  endtask

  // Random loss of requests, ACKs and Read responses, recovered by go-back-N and timeouts
  task automatic scenario_lossy();
    int qpns[4] = '{qp(20), qp(21), qp(22), qp(23)};
    $display("scenario lossy: 4 QPs, 3%% loss each way, timeout code 1");
    foreach (qpns[i]) begin
      peer_qp p;
      open_qp(qpns[i], $urandom_range(0, 24'hFFFFFF), 1, 1, 7, 7, 5);
      p = engine.qps[qpns[i]];
      p.to_post = 200;
      p.max_packets = 4;
      p.ack_every = 2;
      p.loss_req = 3;
      p.loss_rsp = 3;
    end
    engine_on = 1;
    run_traffic(1500000);
    wait_quiet(200000);
    foreach (qpns[i]) begin
      expect_true(engine.qps[qpns[i]].completed_ok == 200, $sformatf(
                  "lossy: qp %0d completed %0d of 200 (%0d errors)",
                  qpns[i],
                  engine.qps[qpns[i]].completed_ok,
                  engine.qps[qpns[i]].completed_err
                  ));
      $display("  lossy: qp %0d rewinds: %0d NAK, %0d Read, %0d timeout", qpns[i], count_rewinds(
               qpns[i], REWIND_SEQ_NAK), count_rewinds(qpns[i], REWIND_READ), count_rewinds(
               qpns[i], REWIND_TIMEOUT));
    end
    check_settled("lossy");
    retire_all();
  endtask

  // A NAK naming the third packet of a five-packet Write
  task automatic scenario_nak_mid();
    peer_qp p;
    p_wqe w;
    int qpn = qp(30);
    $display("scenario nak_mid: five-packet Write, third packet lost");
    open_qp(qpn, 24'hFFFFFE, 5, 0, 7, 7, 4);
    p = engine.qps[qpn];
    void'(engine.post_one(p, 1, 4096));
    w = engine.post_one(p, 1, 20480);
    void'(engine.post_one(p, 0, 100));
    p.drop_req[retx_model::pm(24'hFFFFFE+1+2)] = 1;
    p.ack_every = 8;
    engine_on = 1;
    run_traffic(100000);
    wait_quiet(50000);
    expect_true(rewind_log.exists(qpn
                ) && rewind_log[qpn].size() == 1 && rewind_log[qpn][0].psn == 24'h000001 &&
                    rewind_log[qpn][0].packet_offset == 2 && int'(rewind_log[qpn][0].wqe_idx) ==
                    w.wqe_idx && rewind_log[qpn][0].reason == REWIND_SEQ_NAK,
                "nak_mid: expected one rewind to the third packet at offset 2");
    expect_true(count_status(qpn, WC_SUCCESS) == 3, "nak_mid: three WQEs should succeed");
    check_settled("nak_mid");
    retire_all();
  endtask

  // RNR NAKs with unlimited retries, then with a limit that runs out
  task automatic scenario_rnr();
    peer_qp p;
    int qpn = qp(40);
    $display("scenario rnr: nine RNR NAKs with unlimited retries, then a limit of one");
    open_qp(qpn, 100, 1, 0, 1, 7, 4);
    p = engine.qps[qpn];
    void'(engine.post_one(p, 1, 300));
    void'(engine.post_one(p, 0, 600));
    void'(engine.post_one(p, 2, 700));
    void'(engine.post_one(p, 0, 50));
    p.rnr_give  = 9;
    p.rnr_code  = 1;
    engine_on   = 1;
    run_traffic(300000);
    wait_quiet(50000);
    expect_true(count_rewinds(qpn, REWIND_RNR) == 9, "rnr: nine RNR rewinds expected");
    expect_true(count_status(qpn, WC_SUCCESS) == 4, "rnr: four WQEs should succeed");
    check_settled("rnr unlimited");
    retire_all();

    qpn = qp(41);
    auto_err = 1;
    open_qp(qpn, 5000, 1, 0, 3, 1, 4);
    p = engine.qps[qpn];
    void'(engine.post_one(p, 0, 600));
    void'(engine.post_one(p, 1, 200));
    void'(engine.post_one(p, 1, 200));
    p.rnr_give = 5;
    p.rnr_code = 2;
    engine_on  = 1;
    run_traffic(200000);
    wait_quiet(50000);
    expect_true(count_status(qpn, WC_RNR_RETRY_EXC_ERR) == 1 && count_status(qpn, WC_WR_FLUSH_ERR
                ) == 2, "rnr: limited retry should end in RNR_RETRY_EXC_ERR and two flushes");
    expect_true(count_rewinds(qpn, REWIND_RNR) == 1, "rnr: one RNR rewind before the limit");
    check_settled("rnr limited");
    retire_all();
  endtask

  // Six RNR retries move the bind epoch on twelve times before the seventh RNR NAK ends the QP.
  // The WQEs that never started are then handed over with the epoch of the last release.
  task automatic scenario_rnr_flush();
    peer_qp p;
    int qpn = qp(44);
    $display("scenario rnr_flush: RNR retries exhausted with WQEs left to flush");
    auto_err = 1;
    open_qp(qpn, 9000, 1, 0, 3, 6, 7);
    p = engine.qps[qpn];
    void'(engine.post_one(p, 0, 600));
    repeat (WQE_INFLIGHT + 3) void'(engine.post_one(p, 1, 200));
    p.rnr_give = 7;
    p.rnr_code = 1;
    engine_on  = 1;
    run_traffic(300000);
    wait_quiet(50000);
    expect_true(count_rewinds(qpn, REWIND_RNR) == 6, "rnr_flush: six RNR rewinds expected");
    expect_true(
        model.get(qpn).bind_epoch == 12, $sformatf(
        "rnr_flush: bind epoch %0d after the retries, 12 expected", model.get(qpn).bind_epoch));
    expect_true(count_status(qpn, WC_RNR_RETRY_EXC_ERR) == 1 && count_status(qpn, WC_WR_FLUSH_ERR
                ) == WQE_INFLIGHT + 3, $sformatf(
                "rnr_flush: RNR_RETRY_EXC_ERR and %0d flushes expected", WQE_INFLIGHT + 3));
    check_settled("rnr_flush");
    retire_all();
  endtask

  // The last ACK is lost: the timer rewinds and the duplicate draws the ACK again
  task automatic scenario_lost_ack();
    peer_qp p;
    int qpn = qp(50);
    int last_psn;
    $display("scenario lost_ack: final ACK lost, local ACK timeout");
    open_qp(qpn, 24'h7FFFF0, 1, 1, 7, 7, 4);
    p = engine.qps[qpn];
    void'(engine.post_one(p, 1, 1000));
    void'(engine.post_one(p, 0, 200));
    void'(engine.post_one(p, 1, 256));
    last_psn = retx_model::pm(24'h7FFFF0 + 4 + 1 + 1 - 1);
    p.drop_ack[last_psn] = 1;
    p.ack_every = 1;
    engine_on = 1;
    run_traffic(100000);
    wait_quiet(50000);
    expect_true(count_rewinds(qpn, REWIND_TIMEOUT) == 1, "lost_ack: one timeout rewind expected");
    expect_true(count_status(qpn, WC_SUCCESS) == 3, "lost_ack: three WQEs should succeed");
    check_settled("lost_ack");
    retire_all();
  endtask

  // Response two of a 16-packet Read is lost: one rewind, one retry
  task automatic scenario_lost_read();
    peer_qp p;
    p_wqe w;
    int qpn = qp(60);
    $display("scenario lost_read: one response of a 16-packet Read lost");
    open_qp(qpn, 24'hFFFFF8, 1, 0, 7, 7, 4);
    p = engine.qps[qpn];
    void'(engine.post_one(p, 1, 200));
    w = engine.post_one(p, 2, 16 * 256 - 40);
    void'(engine.post_one(p, 1, 100));
    p.drop_read_rsp[retx_model::pm(24'hFFFFF8+1+1)] = 1;
    engine_on = 1;
    run_traffic(100000);
    wait_quiet(50000);
    expect_true(rewind_log.exists(qpn
                ) && rewind_log[qpn].size() == 1 && rewind_log[qpn][0].reason == REWIND_READ &&
                    rewind_log[qpn][0].packet_offset == 1,
                "lost_read: exactly one rewind to the missing response expected");
    expect_true(model.qps[qpn].rewind_total == 1, "lost_read: one retry count expected");
    expect_true(count_status(qpn, WC_SUCCESS) == 3, "lost_read: three WQEs should succeed");
    check_settled("lost_read");
    retire_all();
  endtask

  // Remote access error NAK: the WQE fails, the QP flushes the rest
  task automatic scenario_error_nak();
    peer_qp p;
    int qpn = qp(70);
    $display("scenario error_nak: remote access error on the second WQE");
    auto_err = 1;
    open_qp(qpn, 1000, 2, 0, 7, 7, 4);
    p = engine.qps[qpn];
    void'(engine.post_one(p, 1, 900));
    void'(engine.post_one(p, 1, 1500));
    void'(engine.post_one(p, 0, 100));
    void'(engine.post_one(p, 2, 2000));
    repeat (6) void'(engine.post_one(p, 1, 64));
    p.err_nak_psn = 1000 + 2 + 1;
    p.err_nak_code = NAK_REMOTE_ACCESS;
    engine_on = 1;
    run_traffic(100000);
    wait_quiet(50000);
    expect_true(count_status(qpn, WC_SUCCESS) == 1 && count_status(qpn, WC_REM_ACCESS_ERR) == 1,
                "error_nak: first WQE succeeds, second fails with REM_ACCESS_ERR");
    expect_true(count_status(qpn, WC_WR_FLUSH_ERR) == 8, "error_nak: eight flushed WQEs expected");
    check_settled("error_nak");
    retire_all();
  endtask

  // Ghost ACKs only move the LSN
  task automatic scenario_ghost();
    peer_qp p;
    int qpn = qp(80);
    rx_rsp_hdr_t h;
    $display("scenario ghost: ACKs behind the oldest unacknowledged PSN");
    open_qp(qpn, 24'hFFFFF0, 1, 0, 7, 7, 4);
    p = engine.qps[qpn];
    repeat (6) void'(engine.post_one(p, 0, 200));
    p.credit_code = 0;
    engine_on = 1;
    run_traffic(100000);
    wait_quiet(50000);
    h = '0;
    h.qpn = qpn_t'(qpn);
    h.gen = setups[qpn].gen;
    h.opcode = OP_ACKNOWLEDGE;
    h.psn = wire_psn_t'(retx_model::pm(24'hFFFFF0 + 2));
    h.syndrome = {AETH_ACK, 5'd10};
    h.msn = 24'd3;
    push_rsp(h);
    h.psn = wire_psn_t'(retx_model::pm(24'hFFFFF0 + 6 + 5));
    h.syndrome = {AETH_ACK, 5'd12};
    push_rsp(h);
    wait_quiet(50000);
    expect_true(last_progress.exists(qpn) && last_progress[qpn].lsn == 24'd35,
                "ghost: LSN should move to MSN 3 plus 32 credits");
    check_settled("ghost");
    retire_all();
  endtask

  // Modify to ERR with 16 WQEs in flight, then the scheduler's hand-over
  task automatic scenario_flush();
    peer_qp p;
    int qpn = qp(90);
    longint start_cycle;
    $display("scenario flush: ERR with the ring full");
    open_qp(qpn, 777, 1, 0, 7, 7, 6);
    p = engine.qps[qpn];
    repeat (WQE_INFLIGHT + 5) void'(engine.post_one(p, $urandom_range(0, 2), 300));
    p.drop_all_req = 1;
    p.host_err_once = 1;
    engine_on = 1;
    start_cycle = cycle;
    while (p.ring.size() < WQE_INFLIGHT && cycle - start_cycle < 10000) @(posedge clk);
    wait_quiet(20000);
    push_state(qpn, QPS_ERR);
    wait_quiet(50000);
    expect_true(count_status(qpn, WC_WR_FLUSH_ERR) == WQE_INFLIGHT + 4 && count_status(
                qpn, WC_HOST_ERR) == 1, $sformatf(
                "flush: %0d flushes and one host error expected", WQE_INFLIGHT + 4));
    check_settled("flush");
    retire_all();
  endtask

  // Modify to ERR while the host holds the completion writes: the completions of eight other QPs
  // fill the completion writer and the tracker's output, and their later ACKs queue at the
  // tracker's input, at or before the flush tag. The completion writer releases a completion
  // only once the drain has passed its tag, so the flush must not start before the tracker has
  // taken those ACKs. Every WQE completes once the host writes again.
  task automatic scenario_flush_held();
    peer_qp p;
    int x = qp(150);
    int ys[8] = '{qp(151), qp(152), qp(153), qp(154), qp(155), qp(156), qp(157), qp(158)};
    int in_ring;
    longint start_cycle;
    $display(
        "scenario flush_held: ERR while completions are held and ACKs wait before the flush tag");
    open_qp(x, 2000, 1, 0, 7, 7, 4);
    p = engine.qps[x];
    repeat (8) void'(engine.post_one(p, 1, 64));
    p.drop_all_req = 1;
    foreach (ys[i]) open_qp(ys[i], 5000 + 1000 * i, 1, 0, 7, 7, 5);
    engine_on = 1;
    in_ring = (WQE_INFLIGHT < 8) ? WQE_INFLIGHT : 8;
    start_cycle = cycle;
    while (p.ring.size() < in_ring && cycle - start_cycle < 10000) @(posedge clk);
    wait_quiet(20000);

    // Hold the completion writes, then let every WQE of the other QPs be acknowledged at once
    drain_tag = tag_next;
    drain_disposed.delete();
    cq_intake_clear(0);
    cq_frozen = 1;
    cq_model  = 1;
    foreach (ys[i]) begin
      peer_qp q;
      q = engine.qps[ys[i]];
      repeat (16) void'(engine.post_one(q, 1, 64));
      q.ack_every  = 1;
      q.link_delay = 2;
    end
    repeat (1500) @(posedge clk);
    expect_true(rsp_q.size() > 12, $sformatf(
                "flush_held: %0d ACKs wait at the input, more than 12 expected", rsp_q.size()));
    push_state(x, QPS_ERR);
    repeat (200) @(posedge clk);
    cq_frozen = 0;
    cq_last_move = cycle;

    // The host writes again: everything must drain
    start_cycle = cycle;
    while (!(cq_intake.size() == 0 && dut_quiet()) && cycle - start_cycle < 20000) begin
      @(posedge clk);
      if (cycle - cq_last_move > 2000) begin
        error($sformatf(
              "flush_held: completion writer stuck for 2000 cycles, head tag %0d, drain at %0d, %0d ACKs not taken",
              cq_intake.size() != 0 ? int'(cq_intake[0]) : -1,
              drain_tag,
              rsp_q.size()
              ));
        break;
      end
    end
    run_traffic(20000);
    wait_quiet(20000);
    cq_model = 0;
    expect_true(count_status(x, WC_WR_FLUSH_ERR) == 8, $sformatf(
                "flush_held: qp %0d flushed %0d of 8 WQEs", x, count_status(x, WC_WR_FLUSH_ERR)));
    foreach (ys[i]) begin
      expect_true(engine.qps[ys[i]].completed_ok == 16, $sformatf(
                  "flush_held: qp %0d completed %0d of 16", ys[i], engine.qps[ys[i]].completed_ok));
    end
    check_settled("flush_held");
    retire_all();
  endtask

  // Hold the completion writes and let eight QPs queue their ACKs behind the full completion
  // output, as in flush_held
  task automatic hold_behind_acks(int ys[8], string name);
    drain_tag = tag_next;
    drain_disposed.delete();
    cq_intake_clear(0);
    cq_frozen = 1;
    cq_model  = 1;
    foreach (ys[i]) begin
      peer_qp q;
      q = engine.qps[ys[i]];
      repeat (16) void'(engine.post_one(q, 1, 64));
      q.ack_every  = 1;
      q.link_delay = 2;
    end
    repeat (1500) @(posedge clk);
    expect_true(rsp_q.size() > 12, $sformatf(
                "%s: %0d ACKs wait at the input, more than 12 expected", name, rsp_q.size()));
  endtask

  // Let the tracker take the queued commands, then hold the completion writes again, so the
  // ACKs still queued keep a flush waiting
  task automatic take_commands_held();
    cq_frozen = 0;
    while (cfg_q.size() != 0) @(posedge clk);
    cq_frozen = 1;
  endtask

  function automatic bit response_waits(int qpn);
    foreach (rsp_q[i]) begin
      if (int'(rsp_q[i].qpn) == qpn) return 1;
    end
    return 0;
  endfunction

  // Let the host write again and wait until every completion has left
  task automatic release_held(string name);
    longint start_cycle;
    cq_frozen = 0;
    cq_last_move = cycle;
    start_cycle = cycle;
    while (!(cq_intake.size() == 0 && dut_quiet()) && cycle - start_cycle < 20000) begin
      @(posedge clk);
      if (cycle - cq_last_move > 2000) begin
        error($sformatf(
              "%s: completion writer stuck for 2000 cycles, head tag %0d, drain at %0d, %0d ACKs not taken",
              name,
              cq_intake.size() != 0 ? int'(cq_intake[0]) : -1,
              drain_tag,
              rsp_q.size()
              ));
        break;
      end
    end
    run_traffic(20000);
    wait_quiet(20000);
    cq_model = 0;
  endtask

  function automatic void expect_acked(int ys[8], string name);
    foreach (ys[i]) begin
      expect_true(engine.qps[ys[i]].completed_ok == 16, $sformatf(
                  "%s: qp %0d completed %0d of 16", name, ys[i], engine.qps[ys[i]].completed_ok));
    end
  endfunction

  // Modify to ERR taken while ACKs before the flush tag wait, so the flush waits with the ring in
  // place, and the Read's responses wait behind those ACKs. The scheduler freed the Read's pool
  // slot at the change and another QP fetched into it. The responses are taken while the flush
  // waits and must be dropped without a payload write, and the Read completes with flush status.
  task automatic scenario_flush_wait_read();
    wqe_start_t s;
    int x = qp(180);
    int ys[8] = '{qp(181), qp(182), qp(183), qp(184), qp(185), qp(186), qp(187), qp(188)};
    int first = 24'hFFFFFE;
    int slot;
    int tags[$];
    int completed;
    $display("scenario flush_wait_read: Read responses taken while the flush waits");
    open_qp(x, first, 3, 0, 7, 7, 4);
    engine.qps.delete(x);
    foreach (ys[i]) open_qp(ys[i], 7000 + 1000 * i, 1, 0, 7, 7, 5);
    engine_on = 1;
    wait_quiet(10000);
    slot = engine.bind_slot(buffer());
    s = new_event(x, 0);
    add_entry(s, slot, 0, first, 4, WQE_OP_READ, 4096);
    start_q.push_back(s);
    wait_quiet(10000);

    // The Read's four responses arrive behind the waiting ACKs, then X goes to ERR
    hold_behind_acks(ys, "flush_wait_read");
    tags.push_back(send_response(x, OP_READ_RESP_FIRST, first, 1024, 8'd0, 0));
    tags.push_back(send_response(x, OP_READ_RESP_MIDDLE, first + 1, 1024, 8'd0, 0));
    tags.push_back(send_response(x, OP_READ_RESP_MIDDLE, first + 2, 1024, 8'd0, 0));
    tags.push_back(send_response(x, OP_READ_RESP_LAST, first + 3, 1024, {AETH_ACK, 5'd16}, 1));
    push_state(x, QPS_ERR);
    take_commands_held();
    repeat (20) @(posedge clk);
    expect_true(dut.flush_front_valid && response_waits(x),
                "flush_wait_read: the flush must wait with the Read's responses at the input");
    repeat (200) @(posedge clk);
    release_held("flush_wait_read");
    foreach (tags[i]) expect_disp(tags[i], DISP_DROP, 0, "flush_wait_read: response after ERR");
    completed = cpl_log.exists(x) ? cpl_log[x].size() : 0;
    expect_true(count_status(x, WC_WR_FLUSH_ERR) == 1 && completed == 1, $sformatf(
                "flush_wait_read: qp %0d completed %0d WQEs, one flush expected", x, completed));
    expect_acked(ys, "flush_wait_read");
    check_settled("flush_wait_read");
    engine.free_slot(slot);
    retire_all();
  endtask

  // Modify of X to ERR, and of the idle QP Z to SQD, while the host holds the completion writes
  // and the tracker's outputs are full. "Command engine" in the architecture has every owner take
  // a change into ERR at once, whatever room its outputs have, so both broadcasts must be taken
  // within the few cycles that two broadcasts need, long before the hold ends. X's flush then
  // waits for room and flushes every WQE once the host writes again, and Z reports its SQ drained.
  task automatic scenario_err_held();
    localparam int BroadcastLimit = 100;
    peer_qp p;
    int x = qp(230);
    int z = qp(240);
    int ys[8] = '{qp(231), qp(232), qp(233), qp(234), qp(235), qp(236), qp(237), qp(238)};
    int in_ring;
    longint start_cycle;
    $display("scenario err_held: changes into ERR and SQD taken while the outputs are full");
    open_qp(x, 3000, 1, 0, 7, 7, 4);
    p = engine.qps[x];
    repeat (8) void'(engine.post_one(p, 1, 64));
    p.drop_all_req = 1;
    open_qp(z, 4000, 1, 0, 7, 7, 4);
    foreach (ys[i]) open_qp(ys[i], 9000 + 1000 * i, 1, 0, 7, 7, 5);
    engine_on = 1;
    in_ring = (WQE_INFLIGHT < 8) ? WQE_INFLIGHT : 8;
    start_cycle = cycle;
    while (p.ring.size() < in_ring && cycle - start_cycle < 10000) @(posedge clk);
    wait_quiet(20000);

    // Fill the outputs, then offer both changes
    hold_behind_acks(ys, "err_held");
    push_state(x, QPS_ERR);
    push_state(z, QPS_SQD);
    start_cycle = cycle;
    while (cfg_q.size() != 0 && cycle - start_cycle < BroadcastLimit) @(posedge clk);
    expect_true(cfg_q.size() == 0, $sformatf(
                "err_held: %0d of 2 broadcasts not taken %0d cycles after the offer, with the host holding the completion writes",
                cfg_q.size(),
                BroadcastLimit
                ));
    repeat (20) @(posedge clk);
    expect_true(
        rsp_q.size() > 12 && dut.flush_front_valid, $sformatf(
        "err_held: the outputs must still be full (%0d ACKs wait) and X's flush wait", rsp_q.size()
        ));

    // The host writes again: X flushes and everything drains
    release_held("err_held");
    expect_true(count_status(x, WC_WR_FLUSH_ERR) == 8, $sformatf(
                "err_held: qp %0d flushed %0d of 8 WQEs", x, count_status(x, WC_WR_FLUSH_ERR)));
    expect_acked(ys, "err_held");
    check_settled("err_held");
    retire_all();
  endtask

  // Modify of X from ERR to ERR while the scheduler hands over many posted WQEs and the host holds
  // the completion writes, with ACKs of eight other QPs waiting at the input before the fresh
  // flush tag. The change leaves X's flush going, so every hand-over completes with a tag the
  // tracker has taken and nothing waits on the ACKs.
  task automatic scenario_flush_again();
    peer_qp p;
    int x = qp(190);
    int ys[8] = '{qp(191), qp(192), qp(193), qp(194), qp(195), qp(196), qp(197), qp(198)};
    int posted;
    longint start_cycle;
    $display("scenario flush_again: ERR to ERR during a long flush hand-over");
    open_qp(x, 3000, 1, 0, 7, 7, 9);
    p = engine.qps[x];
    repeat (300) void'(engine.post_one(p, 1, 64));
    p.drop_all_req = 1;
    foreach (ys[i]) open_qp(ys[i], 9000 + 1000 * i, 1, 0, 7, 7, 5);
    engine_on   = 1;
    start_cycle = cycle;
    while (p.ring.size() < p.depth && cycle - start_cycle < 10000) @(posedge clk);
    wait_quiet(20000);
    posted = p.posted.size() + p.ring.size();

    // The other QPs start their Writes, whose ACKs come back late
    foreach (ys[i]) begin
      peer_qp q;
      q = engine.qps[ys[i]];
      repeat (16) void'(engine.post_one(q, 1, 64));
      q.ack_every  = 1;
      q.link_delay = 400;
    end
    repeat (100) @(posedge clk);

    // X flushes its ring, then the host holds the writes once the hand-over has begun
    drain_tag = tag_next;
    drain_disposed.delete();
    cq_intake_clear(0);
    cq_model = 1;
    push_state(x, QPS_ERR);
    start_cycle = cycle;
    while (p.posted.size() != 0 && cycle - start_cycle < 10000) @(posedge clk);
    cq_frozen = 1;
    repeat (1500) @(posedge clk);
    expect_true(rsp_q.size() > 12 && start_q.size() > 8, $sformatf(
                "flush_again: %0d ACKs and %0d hand-overs wait, more than 12 and 8 expected",
                rsp_q.size(),
                start_q.size()
                ));

    // ERR to ERR with a tag after the waiting ACKs
    push_state(x, QPS_ERR);
    flush_wait_seen = 0;
    release_held("flush_again");
    expect_true(!flush_wait_seen,
                "flush_again: the change from ERR to ERR must not make the flush wait");
    expect_true(
        count_status(x, WC_WR_FLUSH_ERR) == posted, $sformatf(
        "flush_again: qp %0d flushed %0d of %0d WQEs", x, count_status(x, WC_WR_FLUSH_ERR), posted
        ));
    expect_acked(ys, "flush_again");
    check_settled("flush_again");
    retire_all();
  endtask

  // Modify to ERR shortly before the ACK timer of X expires, taken while ACKs before the flush
  // tag wait, so the flush waits with X's lost Writes in the ring past the deadline. The change
  // stops the timer, so the Writes complete with flush status, with no rewind and no timeout,
  // whether retries are left or not.
  task automatic scenario_flush_wait_timer();
    wqe_start_t s;
    int x = qp(200);
    int ys[8] = '{qp(201), qp(202), qp(203), qp(204), qp(205), qp(206), qp(207), qp(208)};
    int first = 24'hFFFFFC;
    int slots[$];
    int retries[2] = '{0, 3};
    int timeouts;
    int wqes = (WQE_INFLIGHT < 8) ? WQE_INFLIGHT : 8;
    $display("scenario flush_wait_timer: ACK timer deadline passes while the flush waits");
    foreach (retries[trial]) begin
      open_qp(x, first, 1, 1, retries[trial], 7, 4);
      engine.qps.delete(x);
      foreach (ys[i]) open_qp(ys[i], 11000 + 1000 * i, 1, 0, 7, 7, 5);
      engine_on = 1;
      wait_quiet(10000);
      for (int group = 0; group < wqes / 4; group++) begin
        s = new_event(x, 0);
        for (int index = 0; index < 4; index++) begin
          slots.push_back(engine.bind_slot(buffer()));
          add_entry(s, slots[$], group * 4 + index, first + group * 4 + index, 1, WQE_OP_WRITE, 64);
        end
        start_q.push_back(s);
      end
      wait_quiet(10000);
      timeouts = count_total[CNT_TIMEOUTS];

      // The change is taken half a tick before the earliest expiry of timeout code 1 (4 ticks)
      hold_behind_acks(ys, "flush_wait_timer");
      while (cycle < start_cycle[x] + 3 * TIMER_TICK_CYCLES + TIMER_TICK_CYCLES / 2) begin
        @(posedge clk);
      end
      push_state(x, QPS_ERR);
      take_commands_held();
      repeat (20) @(posedge clk);
      expect_true(dut.flush_front_valid, "flush_wait_timer: the flush must wait for the ACKs");

      // Hold the writes until well past the latest expiry
      while (cycle < start_cycle[x] + 8 * TIMER_TICK_CYCLES) @(posedge clk);
      expect_true(dut.flush_front_valid, "flush_wait_timer: the flush must still wait");
      release_held("flush_wait_timer");
      expect_true(count_status(x, WC_WR_FLUSH_ERR) == wqes && count_status(x, WC_RETRY_EXC_ERR
                  ) == 0, $sformatf(
                  "flush_wait_timer: qp %0d flushed %0d of %0d WQEs with retry_cnt %0d",
                  x,
                  count_status(
                      x, WC_WR_FLUSH_ERR
                  ),
                  wqes,
                  retries[trial]
                  ));
      expect_true(!rewind_log.exists(x) && count_total[CNT_TIMEOUTS] == timeouts, $sformatf(
                  "flush_wait_timer: qp %0d rewound or timed out in ERR", x));
      expect_acked(ys, "flush_wait_timer");
      check_settled("flush_wait_timer");
      foreach (slots[i]) engine.free_slot(slots[i]);
      slots.delete();
      retire_all();
    end
  endtask

  // The scheduler hands over X's posted WQEs after 65,535 frames of other units have passed
  // since X entered ERR, while the host holds the completion writes, and an ACK of another QP
  // then takes the number of X's flush tag. The hand-over's completions must name a frame the
  // tracker has taken, or the completion writer holds them until the drain passes the ACK, which
  // the tracker cannot take with its completion output full.
  task automatic scenario_flush_tag_age();
    peer_qp p;
    wqe_start_t s;
    int x = qp(210);
    int y = qp(211);
    int first = 24'hFFFFF0;
    int slot;
    int flush_tag;
    int ack_tag;
    int posted;
    longint start_cycle;
    $display("scenario flush_tag_age: flush hand-over 65,535 frames after the change into ERR");
    open_qp(x, 4000, 1, 0, 7, 7, 9);
    p = engine.qps[x];
    repeat (300) void'(engine.post_one(p, 1, 64));
    p.drop_all_req = 1;
    open_qp(y, first, 1, 0, 7, 7, 4);
    engine.qps.delete(y);
    engine_on   = 1;
    start_cycle = cycle;
    while (p.ring.size() < p.depth && cycle - start_cycle < 10000) @(posedge clk);
    wait_quiet(20000);
    posted = p.posted.size() + p.ring.size();
    slot = engine.bind_slot(buffer());
    s = new_event(y, 0);
    add_entry(s, slot, 0, first, 1, WQE_OP_WRITE, 64);
    start_q.push_back(s);
    wait_quiet(10000);

    // X flushes its ring, and its hand-over is kept back
    drain_tag = tag_next;
    drain_disposed.delete();
    cq_intake_clear(0);
    cq_model = 1;
    hold_flush_qpn = x;
    push_state(x, QPS_ERR);
    flush_tag = (tag_next + 65535) % 65536;
    wait_quiet(20000);
    expect_true(flush_held_q.size() > 8, $sformatf(
                "flush_tag_age: %0d hand-overs kept back, more than 8 expected", flush_held_q.size()
                ));

    // Frames of other units pass until the next tag given has the flush tag's number
    while (tag_next != flush_tag) pass_foreign();
    repeat (10) @(posedge clk);

    // The host holds the writes while the hand-over fills the completion path, then Y's ACK
    // arrives
    cq_frozen = 1;
    hold_flush_qpn = -1;
    while (flush_held_q.size() != 0) start_q.push_back(flush_held_q.pop_front());
    repeat (1000) @(posedge clk);
    expect_true(start_q.size() > 4, $sformatf(
                "flush_tag_age: %0d hand-overs wait, more than 4 expected", start_q.size()));
    ack_tag = send_response(y, OP_ACKNOWLEDGE, first, 0, {AETH_ACK, 5'd16}, 1);
    expect_true(ack_tag == flush_tag, "flush_tag_age: the ACK must take the flush tag's number");
    repeat (200) @(posedge clk);
    release_held("flush_tag_age");
    expect_true(
        count_status(x, WC_WR_FLUSH_ERR) == posted, $sformatf(
        "flush_tag_age: qp %0d flushed %0d of %0d WQEs", x, count_status(x, WC_WR_FLUSH_ERR), posted
        ));
    expect_true(count_status(y, WC_SUCCESS) == 1, "flush_tag_age: the ACKed Write must complete");
    check_settled("flush_tag_age");
    engine.free_slot(slot);
    retire_all();
  endtask

  // Two coalesced ACKs complete 16 Writes each while the host holds the completion writes, and
  // 65,534 frames of other units pass, one per cycle, so the completions' tags name frames
  // again. An ACK of a third QP then takes the first ACK's number and a duplicate ACK the
  // second's, while the completions still wait at the tracker's output.
  task automatic scenario_cpl_tag_age();
    int qps[2] = '{qp(220), qp(221)};
    int z = qp(222);
    int first = 24'h000100;
    int n;
    int slots[$];
    int ack_tag[2];
    int z_tag;
    int aged_before;
    wqe_start_t s;
    $display("scenario cpl_tag_age: completions held while the tags go round");
    n = (WQE_INFLIGHT < 16) ? WQE_INFLIGHT : 16;
    foreach (qps[i]) open_qp(qps[i], first, 1, 0, 7, 7, 5);
    open_qp(z, first, 1, 0, 7, 7, 4);
    wait_quiet(10000);
    foreach (qps[i]) begin
      for (int k = 0; k < n; k += 4) begin
        s = new_event(qps[i], 0);
        for (int e = k; e < k + 4 && e < n; e++) begin
          slots.push_back(engine.bind_slot(buffer()));
          add_entry(s, slots[$], e, first + e, 1, WQE_OP_WRITE, 64);
        end
        start_q.push_back(s);
      end
    end
    s = new_event(z, 0);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 0, first, 1, WQE_OP_WRITE, 64);
    start_q.push_back(s);
    wait_quiet(10000);

    // The host holds the writes and both QPs are acknowledged at once
    drain_tag = tag_next;
    drain_disposed.delete();
    cq_intake_clear(0);
    cq_model = 1;
    cq_frozen = 1;
    aged_before = cq_aged_taken;
    foreach (qps[i])
      ack_tag[i] = send_response(qps[i], OP_ACKNOWLEDGE, first + n - 1, 0, {AETH_ACK, 5'd16}, n);
    repeat (500) @(posedge clk);
    expect_true(rsp_q.size() == 0, "cpl_tag_age: both ACKs must be taken");

    // Frames of other units pass until the next tag given has the first ACK's number
    while (tag_next != ack_tag[0]) begin
      pass_foreign();
      @(posedge clk);
    end
    z_tag = send_response(z, OP_ACKNOWLEDGE, first, 0, {AETH_ACK, 5'd16}, 1);
    void'(send_response(z, OP_ACKNOWLEDGE, first, 0, {AETH_ACK, 5'd16}, 1));
    expect_true(z_tag == ack_tag[0], "cpl_tag_age: the ACK must take the first ACK's number");
    repeat (200) @(posedge clk);
    release_held("cpl_tag_age");
    expect_true(cq_aged_taken > aged_before,
                "cpl_tag_age: completions that waited must be handed over marked aged");
    foreach (qps[i]) begin
      expect_true(
          count_status(qps[i], WC_SUCCESS) == n, $sformatf(
          "cpl_tag_age: qp %0d completed %0d of %0d", qps[i], count_status(qps[i], WC_SUCCESS), n));
    end
    expect_true(count_status(z, WC_SUCCESS) == 1,
                "cpl_tag_age: the third QP's Write must complete");
    check_settled("cpl_tag_age");
    foreach (slots[i]) engine.free_slot(slots[i]);
    retire_all();
  endtask

  // Row reset while responses and starts of the old generation still travel
  task automatic scenario_reset();
    peer_qp p;
    peer_qp old;
    int qpn = qp(100);
    int stale_before;
    wqe_start_t s;
    $display("scenario reset: row reset under traffic, stale events dropped");
    open_qp(qpn, 4000, 1, 0, 7, 7, 5);
    p = engine.qps[qpn];
    p.to_post = 400;
    p.ack_every = 3;
    p.link_delay = 30;
    engine_on = 1;
    repeat (150) @(posedge clk);
    // Stop with responses of the old generation still on the link
    while (p.rsp_link.size() == 0 && p.to_post > 0) @(posedge clk);
    engine_on = 0;
    old = engine.qps[qpn];
    stale_before = count_total[CNT_STALE_EVENTS];
    open_qp(qpn, 9000, 1, 0, 7, 7, 5);

    // Old responses and a late start reach the tracker after the reset
    foreach (old.rsp_link[i]) push_rsp(old.rsp_link[i].hdr);
    s = '0;
    s.qpn = qpn_t'(qpn);
    s.gen = gen_t'(old.gen);
    s.count = 3'd1;
    s.entries[0].first_psn = wire_psn_t'(old.next_psn);
    s.entries[0].packets = 24'd1;
    start_q.push_back(s);
    engine_on = 1;
    engine.qps[qpn].to_post = 20;
    run_traffic(200000);
    wait_quiet(50000);
    expect_true(count_total[CNT_STALE_EVENTS] > stale_before + 1,
                "reset: stale responses and a stale start expected");
    expect_true(engine.qps[qpn].completed_ok == 20,
                "reset: new generation traffic should complete");
    check_settled("reset");
    retire_all();
  endtask

  // The same packet keeps getting lost: a sequence NAK, then timeouts, until retry_cnt runs out
  task automatic scenario_retry();
    peer_qp p;
    int qpn = qp(110);
    $display("scenario retry: retry_cnt 2 runs out");
    auto_err = 1;
    open_qp(qpn, 300, 1, 1, 2, 7, 4);
    p = engine.qps[qpn];
    void'(engine.post_one(p, 1, 256 * 3));
    void'(engine.post_one(p, 1, 100));
    p.drop_req[301] = 10;
    engine_on = 1;
    run_traffic(100000);
    wait_quiet(50000);
    expect_true(count_status(qpn, WC_RETRY_EXC_ERR) == 1 && count_status(qpn, WC_SUCCESS
                ) == 0 && count_status(qpn, WC_WR_FLUSH_ERR) == 1,
                "retry: RETRY_EXC_ERR on the first WQE and a flush expected");
    expect_true(count_rewinds(qpn, REWIND_SEQ_NAK) == 1 && count_rewinds(qpn, REWIND_TIMEOUT) == 1,
                "retry: one NAK rewind and one timeout rewind before the counter runs out");
    check_settled("retry");
    retire_all();
  endtask

  // SQD raises the drained event once nothing is in flight. The WQEs not started by then wait
  // for the return to RTS.
  task automatic scenario_sqd();
    peer_qp p;
    int qpn = qp(120);
    longint start_cycle;
    $display("scenario sqd: drained event");
    open_qp(qpn, 50, 1, 0, 7, 7, 4);
    p = engine.qps[qpn];
    repeat (8) void'(engine.post_one(p, 1, 600));
    p.link_delay = 40;
    drained_seen.delete(qpn);
    engine_on = 1;
    repeat (60) @(posedge clk);
    push_state(qpn, QPS_SQD);
    start_cycle = cycle;
    while (!drained_seen.exists(qpn) && cycle - start_cycle < 100000) @(posedge clk);
    expect_true(drained_seen.exists(qpn) && p.ring.size() == 0,
                "sqd: SQ drained report expected once every started WQE completed");
    $display("  sqd: drained %0d cycles after the change, %0d WQEs waiting", cycle - start_cycle,
             p.posted.size());

    // Back in RTS the rest start and complete, with no second report
    push_state(qpn, QPS_RTS);
    run_traffic(100000);
    wait_quiet(50000);
    expect_true(drained_seen.exists(qpn) && drained_seen[qpn] == 1,
                "sqd: one SQ drained report expected");
    check_settled("sqd");
    retire_all();
  endtask

  // X, with an empty ring, starts two Writes whose event waits at the start port while X moves
  // into SQD. The drained report waits until both have reached the ring and been acknowledged.
  task automatic scenario_sqd_start_waits();
    wqe_start_t s;
    int qpn = qp(122);
    int first = 24'hFFFFFE;
    int slots[$];
    $display("scenario sqd_start_waits: SQD taken while the started event waits at the port");
    open_qp(qpn, first, 1, 0, 7, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    drained_seen.delete(qpn);
    hold_starts = 1;
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 0, first, 1, WQE_OP_WRITE, 200);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 1, first + 1, 1, WQE_OP_WRITE, 100);
    start_q.push_back(s);
    push_state(qpn, QPS_SQD);
    while (cfg_q.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    expect_true(!drained_seen.exists(qpn),
                "sqd_start_waits: SQ drained reported while the started event waits");

    // The event reaches the ring, one ACK completes both Writes, and one report follows
    hold_starts = 0;
    wait_quiet(10000);
    expect_true(!drained_seen.exists(qpn),
                "sqd_start_waits: SQ drained reported with both Writes outstanding");
    void'(send_response(qpn, OP_ACKNOWLEDGE, first + 1, 0, {AETH_ACK, 5'd16}, 2));
    wait_quiet(10000);
    expect_true(count_status(qpn, WC_SUCCESS) == 2 && drained_seen.exists(qpn) &&
                drained_seen[qpn] == 1,
                "sqd_start_waits: two completions and one SQ drained report expected");
    check_settled("sqd_start_waits");
    foreach (slots[i]) engine.free_slot(slots[i]);
  endtask

  // Run an 8-entry SQ through three passes, four WQEs at a time, each batch done before the next
  task automatic scenario_sq_wrap();
    peer_qp p;
    int qpn = qp(180);
    bit in_order;
    $display("scenario sq_wrap: 24 WQEs through an 8-entry SQ");
    open_qp(qpn, 24'hFFFFF0, 1, 0, 7, 7, 3);
    p = engine.qps[qpn];
    engine_on = 1;
    for (int batch = 0; batch < 6; batch++) begin
      repeat (4) void'(engine.post_one(p, 1, 600));
      run_traffic(20000);
      wait_quiet(20000);
      check_settled($sformatf("sq_wrap batch %0d", batch));
    end

    // Check each completion names WQE count modulo 8
    in_order = cpl_log.exists(qpn) && cpl_log[qpn].size() == 24;
    if (in_order) begin
      foreach (cpl_log[qpn][i]) in_order &= int'(cpl_log[qpn][i].wqe_idx) == i % 8;
    end
    expect_true(in_order, "sq_wrap: 24 completions naming ring indexes 0 to 7 in turn expected");
    expect_true(count_status(qpn, WC_SUCCESS) == 24, "sq_wrap: 24 successful completions expected");
    retire_all();
  endtask

  // Keep the response queue full of ACKs for announced WQEs, starting new WQEs as room frees
  task automatic blast(int qpns[$], int acks_per_qp);
    int acked[int];
    int pushed;
    int total;
    int turn;
    longint start_cycle;
    foreach (qpns[i]) acked[qpns[i]] = 0;
    pushed = 0;
    turn = 0;
    total = acks_per_qp * qpns.size();
    start_cycle = cycle;
    while (pushed < total && cycle - start_cycle < 20000) begin
      @(posedge clk);
      foreach (qpns[i]) begin
        peer_qp p;
        p = engine.qps[qpns[i]];
        if (p.posted.size() != 0 && p.ring.size() < WQE_INFLIGHT) engine.start_some(p, 4);
      end
      step();
      for (int tries = 0; tries < qpns.size() && rsp_q.size() < 8; tries++) begin
        peer_qp p;
        int qpn;
        int psn;
        int w;
        qpn = qpns[turn];
        turn = (turn + 1) % qpns.size();
        p = engine.qps[qpn];
        if (acked[qpn] >= acks_per_qp) continue;
        psn = retx_model::pm(24'hFFFFF0 + acked[qpn]);
        w   = engine.holding(p, psn);
        if (w < 0 || !p.ring[w].announced) continue;
        begin
          rx_rsp_hdr_t h;
          h = '0;
          h.qpn = qpn_t'(qpn);
          h.gen = setups[qpn].gen;
          h.opcode = OP_ACKNOWLEDGE;
          h.psn = wire_psn_t'(psn);
          h.syndrome = {AETH_ACK, 5'd20};
          h.msn = 24'(acked[qpn] + 1);
          push_rsp(h);
        end
        acked[qpn]++;
        pushed++;
      end
    end
    wait_quiet(20000);
  endtask

  // Full-rate ACK streams with started events interleaved
  task automatic scenario_rate();
    int qpns[$];
    int one[$];
    longint cycles;
    real ops;
    $display("scenario rate: ACKs at full rate, starts interleaved");
    engine_on = 0;
    ready_pct = 100;
    gap_pct   = 0;
    for (int i = 0; i < 12; i++) begin
      qpns.push_back(qp(300 + i * 3));
      open_qp(qpns[i], 24'hFFFFF0, 1, 0, 7, 7, 6);
      repeat (48) void'(engine.post_one(engine.qps[qpns[i]], 1, 64));
    end
    wait_quiet(10000);
    measure = 1;
    measure_acks = 0;
    measure_starts = 0;
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    blast(qpns, 48);
    cycles = measure_last - measure_first + 1;
    ops = real'(measure_acks + measure_starts) / real'(cycles);
    $display("  rate: %0d ACKs and %0d start ops on 12 QPs in %0d cycles, %.2f ops per cycle",
             measure_acks, measure_starts, cycles, ops);
    $display("  rate: response to progress latency max %0d, mean %.1f cycles over %0d ACKs",
             latency_max, real'(latency_sum) / real'(latency_count), latency_count);
    expect_true(real'(measure_acks) / real'(cycles) >= 0.5, "rate: below one ACK per two cycles");
    expect_true(ops >= 0.75, "rate: below 0.75 ops per cycle");
    expect_true(latency_max <= 6, "rate: response to progress above 6 cycles");

    // Eight QPs in one slice bank, so that reads take the port from write-backs
    measure = 0;
    retire_all();
    qpns.delete();
    for (int i = 0; i < 8; i++) begin
      qpns.push_back(2 + 8 * i);
      open_qp(qpns[i], 24'hFFFFF0, 1, 0, 7, 7, 6);
      repeat (24) void'(engine.post_one(engine.qps[qpns[i]], 1, 64));
    end
    wait_quiet(10000);
    blast(qpns, 24);
    $display("  rate: one bank, %0d cycles of state slice stall so far", state_stalls);

    // One QP, back-to-back ACKs for a full ring
    measure = 1;
    one.push_back(qp(900));
    open_qp(one[0], 24'hFFFFF0, 1, 0, 7, 7, 6);
    repeat (WQE_INFLIGHT) void'(engine.post_one(engine.qps[one[0]], 1, 64));
    while (engine.qps[one[0]].posted.size() != 0) engine.start_some(engine.qps[one[0]], 4);
    step();
    wait_quiet(10000);
    measure_acks = 0;
    measure_starts = 0;
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    blast(one, WQE_INFLIGHT);
    cycles = measure_last - measure_first + 1;
    $display("  rate: %0d ACKs on one QP in %0d cycles (%.2f per cycle), latency max %0d",
             measure_acks, cycles, real'(measure_acks) / real'(cycles), latency_max);
    expect_true(real'(measure_acks) / real'(cycles) >= 0.5,
                "rate: one QP below one ACK per two cycles");
    expect_true(latency_max <= 6, "rate: one QP response to progress above 6 cycles");
    measure   = 0;
    ready_pct = 90;
    gap_pct   = 10;
    check_settled("rate");
    retire_all();
  endtask

  // Reset the whole tracker under traffic; inputs wait valid from the first cycle after reset
  task automatic scenario_hard_reset();
    int qpns[3] = '{qp(130), qp(131), qp(132)};
    rx_rsp_hdr_t h;
    longint released;
    $display("scenario hard_reset: tracker reset in mid-traffic");
    foreach (qpns[i]) begin
      open_qp(qpns[i], $urandom_range(0, 24'hFFFFFF), 1, 0, 7, 7, 5);
      engine.qps[qpns[i]].to_post = 200;
    end
    engine_on = 1;
    repeat (500) @(posedge clk);

    // Everything in flight is lost with the reset
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    engine_on = 0;
    model = new();
    engine = new();
    cfg_q.delete();
    cfg_seq_q.delete();
    sqd_marked = 0;
    start_q.delete();
    taken_end.delete();
    taken_gen.delete();
    rsp_q.delete();
    err_due.delete();
    last_progress.delete();
    progress_done.delete();
    progress_reads.delete();
    rewind_log.delete();
    rewind_cycles.delete();
    cpl_log.delete();
    foreach (count_total[i]) count_total[i] = 0;

    // A command and a stale response wait at the ports as reset ends
    foreach (qpns[i]) open_qp(qpns[i], 24'hFFFFF0, 1, 0, 7, 7, 5);
    h = '0;
    h.qpn = qpn_t'(qpns[0]);
    h.gen = setups[qpns[0]].gen + 8'd100;
    h.opcode = OP_ACKNOWLEDGE;
    push_rsp(h);
    @(posedge clk);
    rst_n <= 1'b1;
    released = cycle;
    model.cycle_base = cycle;
    while (!init_done) @(posedge clk);
    $display("  hard_reset: init done %0d cycles after reset", cycle - released);
    foreach (qpns[i]) engine.qps[qpns[i]].to_post = 100;
    engine_on = 1;
    run_traffic(200000);
    wait_quiet(50000);
    foreach (qpns[i]) begin
      expect_true(engine.qps[qpns[i]].completed_ok == 100, $sformatf(
                  "hard_reset: qp %0d completed %0d of 100 after reset",
                  qpns[i],
                  engine.qps[qpns[i]].completed_ok
                  ));
    end
    expect_true(count_total[CNT_STALE_EVENTS] == 1, "hard_reset: one stale response expected");
    check_settled("hard_reset");
    retire_all();
  endtask

  // ---------------------------------------------------------------------------
  // Events the scheduler queued before it saw a rewind that gave slots back
  // ---------------------------------------------------------------------------

  // A scheduler that has taken every release stamps the reference model's bind epoch; one that
  // has not seen the latest release yet stamps the epoch before it
  function automatic wqe_start_t new_event(int qpn, bit rebind, bit before_release = 1'b0);
    wqe_start_t s;
    s = '0;
    s.qpn = qpn_t'(qpn);
    s.gen = setups[qpn].gen;
    s.bind_epoch = epoch_t'(model.get(qpn).bind_epoch - int'(before_release));
    s.rebind = rebind;
    return s;
  endfunction

  function automatic void add_entry(ref wqe_start_t s, input int slot, input int wqe_idx,
                                    input int first, input int packets, input wqe_opcode_e opcode,
                                    input int length);
    int e;
    e = int'(s.count);
    s.entries[e].slot = slot_t'(slot);
    s.entries[e].wqe_idx = wqe_idx_t'(wqe_idx);
    s.entries[e].first_psn = wire_psn_t'(first);
    s.entries[e].packets = 24'(packets);
    s.entries[e].opcode = opcode;
    s.entries[e].length = len_t'(length);
    s.entries[e].local_addr = addr_t'(engine.slot_addr[slot]);
    s.count = s.count + 1'b1;
  endfunction

  // Queue a response and return its arrival tag
  function automatic int send_response(int qpn, logic [7:0] opcode, int psn, int length,
                                       logic [7:0] syndrome, int msn);
    rx_rsp_hdr_t h;
    int tag;
    h = '0;
    h.qpn = qpn_t'(qpn);
    h.gen = setups[qpn].gen;
    h.opcode = opcode;
    h.psn = wire_psn_t'(retx_model::pm(psn));
    h.payload_length = pkt_len_t'(length);
    h.syndrome = syndrome;
    h.msn = msn_t'(msn);
    tag = tag_next;
    push_rsp(h);
    return tag;
  endfunction

  function automatic longint buffer();
    return {$urandom, $urandom} & 64'h0000_7FFF_FFFF_F000;
  endfunction

  task automatic wait_rewinds(int qpn, int count, longint limit);
    longint start_cycle;
    start_cycle = cycle;
    while (!(rewind_log.exists(
        qpn
    ) && rewind_log[qpn].size() >= count)) begin
      @(posedge clk);
      if (cycle - start_cycle > limit) begin
        error($sformatf("qp %0d: rewind %0d did not leave within %0d cycles", qpn, count, limit));
        return;
      end
    end
  endtask

  function automatic void expect_disp(int tag, disp_kind_e kind, longint addr, string text);
    checked++;
    if (!disp_seen.exists(tag)) begin
      error($sformatf("%s: no disposition for tag %0d", text, tag));
    end else if (disp_seen[tag].kind != kind ||
                 (kind == DISP_WRITE && longint'(disp_seen[tag].addr) != addr)) begin
      error($sformatf(
            "%s: tag %0d disposition kind %0d addr %0h, expected kind %0d addr %0h",
            text,
            tag,
            disp_seen[tag].kind,
            disp_seen[tag].addr,
            kind,
            addr
            ));
    end
  endfunction

  task automatic scenario_stale_start();
    wqe_start_t s;
    int qpn;
    int first;
    int slots[$];
    int tag;
    int tag_last;
    longint write_buffer;
    longint read_buffer;
    int read_slot;
    int stale_slot;
    $display(
        "scenario stale_start: starts and rebinds that left before the scheduler saw a rewind");

    // A timeout rewind leaves, then a Read the scheduler had already started arrives
    qpn   = qp(140);
    first = 24'hFFFFFE;
    open_qp(qpn, first, 1, 1, 7, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    write_buffer = buffer();
    read_buffer = buffer();
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(write_buffer));
    add_entry(s, slots[$], 0, first, 1, WQE_OP_WRITE, 200);
    start_q.push_back(s);
    wait_rewinds(qpn, 1, 20000);
    s = new_event(qpn, 0, 1'b1);
    read_slot = engine.bind_slot(read_buffer);
    slots.push_back(read_slot);
    add_entry(s, read_slot, 1, first + 1, 2, WQE_OP_READ, 300);
    start_q.push_back(s);
    wait_quiet(10000);

    // Its response needs no slot and lands at the address its start carried
    tag = send_response(qpn, OP_READ_RESP_FIRST, first + 1, 256, 8'd0, 0);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer, "stale_start: first response with no slot bound");

    // The rebind binds the Read again, and its duplicate and last responses follow
    s = new_event(qpn, 1);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 1, first + 1, 2, WQE_OP_READ, 300);
    start_q.push_back(s);
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_FIRST, first + 1, 256, 8'd0, 0);
    tag_last = send_response(qpn, OP_READ_RESP_LAST, first + 2, 44, {AETH_ACK, 5'd16}, 2);
    wait_quiet(10000);
    expect_disp(tag, DISP_DROP, 0, "stale_start: duplicate first response after the rebind");
    expect_disp(tag_last, DISP_WRITE, read_buffer + 256,
                "stale_start: last response after the rebind");
    expect_true(count_status(qpn, WC_SUCCESS) == 2 && count_rewinds(qpn, REWIND_TIMEOUT) == 1,
                "stale_start: one timeout rewind and two successful WQEs expected");
    check_settled("stale_start timeout");

    // A rebind from before a second timeout is ignored until the one naming the rewind WQE
    qpn   = qp(141);
    first = 24'h123456;
    open_qp(qpn, first, 1, 1, 7, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    write_buffer = buffer();
    read_buffer = buffer();
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(write_buffer));
    add_entry(s, slots[$], 3, first, 1, WQE_OP_WRITE, 64);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 4, first + 1, 2, WQE_OP_READ, 512);
    start_q.push_back(s);
    wait_rewinds(qpn, 1, 20000);
    s = new_event(qpn, 1);
    slots.push_back(engine.bind_slot(write_buffer));
    add_entry(s, slots[$], 3, first, 1, WQE_OP_WRITE, 64);
    start_q.push_back(s);
    wait_rewinds(qpn, 2, 20000);
    s = new_event(qpn, 1, 1'b1);
    stale_slot = engine.bind_slot(read_buffer);
    slots.push_back(stale_slot);
    add_entry(s, stale_slot, 4, first + 1, 2, WQE_OP_READ, 512);
    start_q.push_back(s);
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_FIRST, first + 1, 256, 8'd0, 0);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer, "stale_start: response after a rebind left over");
    s = new_event(qpn, 1);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 4, first + 1, 2, WQE_OP_READ, 512);
    start_q.push_back(s);
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_FIRST, first + 1, 256, 8'd0, 0);
    tag_last = send_response(qpn, OP_READ_RESP_LAST, first + 2, 256, {AETH_ACK, 5'd16}, 2);
    wait_quiet(10000);
    expect_disp(tag, DISP_DROP, 0, "stale_start: duplicate first response after the rebind");
    expect_disp(tag_last, DISP_WRITE, read_buffer + 256,
                "stale_start: last response after the rebind");
    expect_true(count_status(qpn, WC_SUCCESS) == 2 && count_rewinds(qpn, REWIND_TIMEOUT) == 2,
                "stale_start: two timeout rewinds and two successful WQEs expected");
    check_settled("stale_start second timeout");

    // A Read started before the scheduler saw the RNR wait stays unbound until the rebind
    qpn   = qp(142);
    first = 24'hFFFFFF;
    open_qp(qpn, first, 1, 0, 7, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    write_buffer = buffer();
    read_buffer = buffer();
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(write_buffer));
    add_entry(s, slots[$], 9, first, 1, WQE_OP_SEND, 100);
    start_q.push_back(s);
    wait_quiet(10000);
    void'(send_response(qpn, OP_ACKNOWLEDGE, first, 0, {AETH_RNR_NAK, 5'd1}, 0));
    wait_quiet(10000);
    s = new_event(qpn, 0, 1'b1);
    read_slot = engine.bind_slot(read_buffer);
    slots.push_back(read_slot);
    add_entry(s, read_slot, 10, first + 1, 1, WQE_OP_READ, 80);
    start_q.push_back(s);
    wait_rewinds(qpn, 1, 20000);
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_ONLY, first + 1, 80, {AETH_ACK, 5'd16}, 2);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer, "stale_start: response after the RNR wait, no slot bound");
    expect_true(count_status(qpn, WC_SUCCESS) == 2 && count_rewinds(qpn, REWIND_RNR) == 1,
                "stale_start: one RNR rewind and two successful WQEs expected");
    check_settled("stale_start rnr");
    foreach (slots[i]) engine.free_slot(slots[i]);
    retire_all();
  endtask

  // Rebinds after a timeout, keyed on the rewind rather than on the WQE index
  task automatic scenario_rebind_epoch();
    wqe_start_t s;
    int qpn;
    int first;
    int slots[$];
    int tag;
    int tag_last;
    longint write_buffer;
    longint read_buffer;
    int stale_slot;
    $display("scenario rebind_epoch: a late ACK after a timeout, two timeouts around a rebind");

    // A timeout rewinds into a Write, the late ACK completes it, and the rebind names the Read
    // after it
    qpn   = qp(143);
    first = 24'h3FFFFE;
    open_qp(qpn, first, 1, 1, 7, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    write_buffer = buffer();
    read_buffer = buffer();
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(write_buffer));
    add_entry(s, slots[$], 0, first, 1, WQE_OP_WRITE, 64);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 1, first + 1, 2, WQE_OP_READ, 300);
    start_q.push_back(s);
    wait_rewinds(qpn, 1, 20000);
    void'(send_response(qpn, OP_ACKNOWLEDGE, first, 0, {AETH_ACK, 5'd16}, 1));
    wait_quiet(10000);
    s = new_event(qpn, 1);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 1, first + 1, 2, WQE_OP_READ, 300);
    start_q.push_back(s);
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_FIRST, first + 1, 256, 8'd0, 1);
    tag_last = send_response(qpn, OP_READ_RESP_LAST, first + 2, 44, {AETH_ACK, 5'd16}, 2);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer, "rebind_epoch: first response after a late ACK");
    expect_disp(tag_last, DISP_WRITE, read_buffer + 256,
                "rebind_epoch: last response after a late ACK");
    expect_true(count_status(qpn, WC_SUCCESS) == 2 && count_rewinds(qpn, REWIND_TIMEOUT) == 1,
                "rebind_epoch: one timeout rewind and two successful WQEs expected");
    check_settled("rebind_epoch late ACK");

    // A second timeout of the same Read meets the rebind of the first: that rebind's slot went
    // back with the second rewind and another QP has it now
    qpn   = qp(144);
    first = 24'h000100;
    open_qp(qpn, first, 1, 1, 7, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    read_buffer = buffer();
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 5, first, 2, WQE_OP_READ, 400);
    start_q.push_back(s);
    wait_rewinds(qpn, 2, 40000);
    s = new_event(qpn, 1, 1'b1);
    stale_slot = engine.bind_slot(read_buffer);
    slots.push_back(stale_slot);
    add_entry(s, stale_slot, 5, first, 2, WQE_OP_READ, 400);
    start_q.push_back(s);
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_FIRST, first, 256, 8'd0, 0);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer,
                "rebind_epoch: response after the rebind of the first rewind, no slot bound");
    s = new_event(qpn, 1);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 5, first, 2, WQE_OP_READ, 400);
    start_q.push_back(s);
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_FIRST, first, 256, 8'd0, 0);
    tag_last = send_response(qpn, OP_READ_RESP_LAST, first + 1, 144, {AETH_ACK, 5'd16}, 1);
    wait_quiet(10000);
    expect_disp(tag, DISP_DROP, 0, "rebind_epoch: duplicate first response after the rebind");
    expect_disp(tag_last, DISP_WRITE, read_buffer + 256,
                "rebind_epoch: last response after the rebind");
    expect_true(count_status(qpn, WC_SUCCESS) == 1 && count_rewinds(qpn, REWIND_TIMEOUT) == 2,
                "rebind_epoch: two timeout rewinds and one successful Read expected");
    check_settled("rebind_epoch two timeouts");
    foreach (slots[i]) engine.free_slot(slots[i]);
    retire_all();
  endtask

  // Give-back releases in the log of a QP
  function automatic int count_give_backs(int qpn);
    int n;
    n = 0;
    if (rewind_log.exists(qpn)) begin
      for (int i = 0; i < rewind_log[qpn].size(); i++) begin
        if (rewind_log[qpn][i].give_back) n++;
      end
    end
    return n;
  endfunction

  function automatic wqe_start_t give_back_request(int qpn, bit before_release = 1'b0);
    wqe_start_t s;
    s = new_event(qpn, 0, before_release);
    s.give_back = 1'b1;
    return s;
  endfunction

  // A scheduler's give-back request: the tracker unbinds the QP's entries and sends a release
  // back, and the responses of a given-back Read land at the address its start carried
  task automatic scenario_give_back();
    wqe_start_t s;
    int qpn;
    int first;
    int slots[$];
    int tag;
    int tag_middle;
    int tag_last;
    longint write_buffer;
    longint read_buffer;
    $display("scenario give_back: give-back requests, and Read responses for given-back Reads");

    // A Write and a two-packet Read, timeout off and no retries left to count
    qpn   = qp(150);
    first = 24'hFFFFFF;
    open_qp(qpn, first, 1, 0, 0, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    write_buffer = buffer();
    read_buffer = buffer();
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(write_buffer));
    add_entry(s, slots[$], 0, first, 1, WQE_OP_WRITE, 64);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 1, first + 1, 2, WQE_OP_READ, 300);
    start_q.push_back(s);
    wait_quiet(10000);

    // A request from before the last release is declined, a current one is taken
    start_q.push_back(give_back_request(qpn, 1'b1));
    wait_quiet(10000);
    expect_true(count_give_backs(qpn) == 0, "give_back: a stale request was taken");
    start_q.push_back(give_back_request(qpn));
    wait_rewinds(qpn, 1, 20000);
    expect_true(count_give_backs(qpn) == 1 && rewind_log[qpn][0].release_slots,
                "give_back: one give-back release expected");
    wait_quiet(10000);

    // The given-back Read's responses land, the first acknowledging the Write before it, with
    // no rewind
    tag = send_response(qpn, OP_READ_RESP_FIRST, first + 1, 256, 8'd0, 1);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer, "give_back: first response of a given-back Read");
    expect_true(count_status(qpn, WC_SUCCESS) == 1 && count_status(qpn, WC_RETRY_EXC_ERR) == 0,
                "give_back: the Write completes and nothing fails");
    tag_last = send_response(qpn, OP_READ_RESP_LAST, first + 2, 44, {AETH_ACK, 5'd16}, 2);
    wait_quiet(10000);
    expect_disp(tag_last, DISP_WRITE, read_buffer + 256,
                "give_back: last response of a given-back Read");
    expect_true(count_status(qpn, WC_SUCCESS) == 2 && rewind_log[qpn].size() == 1,
                "give_back: both WQEs should succeed with no rewind");
    check_settled("give_back read");

    // A peer that answers a given-back Read late: its responses land whenever they come, and a
    // request between two of them is taken again
    qpn   = qp(153);
    first = 24'h123400;
    open_qp(qpn, first, 1, 0, 0, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    read_buffer = buffer();
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 4, first, 3, WQE_OP_READ, 700);
    start_q.push_back(s);
    wait_quiet(10000);
    start_q.push_back(give_back_request(qpn));
    wait_rewinds(qpn, 1, 20000);
    expect_true(rewind_log[qpn][0].give_back && rewind_log[qpn][0].release_slots,
                "give_back: a request with a Read outstanding should be taken");
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_FIRST, first, 256, 8'd0, 1);
    tag_middle = send_response(qpn, OP_READ_RESP_MIDDLE, first + 1, 256, 8'd0, 1);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer, "give_back: late first response");
    expect_disp(tag_middle, DISP_WRITE, read_buffer + 256, "give_back: late middle response");
    start_q.push_back(give_back_request(qpn));
    wait_rewinds(qpn, 2, 20000);
    expect_true(rewind_log[qpn][1].give_back && rewind_log[qpn][1].release_slots &&
                    count_status(qpn, WC_SUCCESS) == 0,
                "give_back: a request in mid-Read should be taken");
    wait_quiet(10000);
    tag_last = send_response(qpn, OP_READ_RESP_LAST, first + 2, 188, {AETH_ACK, 5'd16}, 1);
    wait_quiet(10000);
    expect_disp(tag_last, DISP_WRITE, read_buffer + 512, "give_back: late last response");
    expect_true(count_status(qpn, WC_SUCCESS) == 1 && rewind_log[qpn].size() == 2,
                "give_back: the Read should succeed with no rewind");
    check_settled("give_back late peer");

    // A rewind to a Read is under way when the give-back comes: the response at the rewind PSN
    // lands and ends the rewind, and a duplicate of it is dropped
    qpn   = qp(151);
    first = 24'h0F0000;
    open_qp(qpn, first, 1, 0, 7, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    read_buffer = buffer();
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 7, first, 3, WQE_OP_READ, 700);
    start_q.push_back(s);
    wait_quiet(10000);
    void'(send_response(qpn, OP_READ_RESP_MIDDLE, first + 1, 256, 8'd0, 1));
    wait_rewinds(qpn, 1, 20000);
    start_q.push_back(give_back_request(qpn));
    wait_rewinds(qpn, 2, 20000);
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_FIRST, first, 256, 8'd0, 1);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer, "give_back: response at a pending rewind's PSN");
    tag = send_response(qpn, OP_READ_RESP_FIRST, first, 256, 8'd0, 1);
    tag_middle = send_response(qpn, OP_READ_RESP_MIDDLE, first + 1, 256, 8'd0, 1);
    tag_last = send_response(qpn, OP_READ_RESP_LAST, first + 2, 188, {AETH_ACK, 5'd16}, 1);
    wait_quiet(10000);
    expect_disp(tag, DISP_DROP, 0, "give_back: duplicate of the response at the rewind PSN");
    expect_disp(tag_middle, DISP_WRITE, read_buffer + 256, "give_back: middle response");
    expect_disp(tag_last, DISP_WRITE, read_buffer + 512, "give_back: last response");
    expect_true(count_status(qpn, WC_SUCCESS) == 1 && rewind_log[qpn].size() == 2,
                "give_back: the Read should succeed with no rewind of its own");
    check_settled("give_back pending");

    // In RNR wait a request is declined
    qpn   = qp(152);
    first = 24'h001000;
    open_qp(qpn, first, 1, 0, 7, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 3, first, 1, WQE_OP_SEND, 100);
    start_q.push_back(s);
    wait_quiet(10000);
    void'(send_response(qpn, OP_ACKNOWLEDGE, first, 0, {AETH_RNR_NAK, 5'd1}, 0));
    wait_quiet(10000);
    start_q.push_back(give_back_request(qpn));
    wait_rewinds(qpn, 1, 20000);
    expect_true(count_give_backs(qpn) == 0 && count_rewinds(qpn, REWIND_RNR) == 1,
                "give_back: a request in RNR wait was taken");
    s = new_event(qpn, 1);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 3, first, 1, WQE_OP_SEND, 100);
    start_q.push_back(s);
    wait_quiet(10000);
    void'(send_response(qpn, OP_ACKNOWLEDGE, first, 0, {AETH_ACK, 5'd16}, 1));
    wait_quiet(10000);
    expect_true(count_status(qpn, WC_SUCCESS) == 1, "give_back: the Send should succeed");
    check_settled("give_back rnr");
    foreach (slots[i]) engine.free_slot(slots[i]);
    retire_all();
  endtask

  // Give-back requests are taken while a Read waits for responses, before its first response
  // and in mid-Read, and the Read's responses land in its own buffer. A Read that the scheduler
  // stamped before a release enters unbound, and its responses land as well.
  task automatic scenario_give_back_read_taken();
    wqe_start_t s;
    int qpn;
    int first;
    int slots[$];
    int tag;
    int tag_middle;
    int tag_last;
    longint read_buffer;
    $display("scenario give_back_read_taken: give-back requests while a Read is outstanding");

    // A Write and a three-packet Read, timeout off
    qpn   = qp(154);
    first = 24'hFFFFFE;
    open_qp(qpn, first, 1, 0, 0, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    read_buffer = buffer();
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 0, first, 1, WQE_OP_WRITE, 64);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 1, first + 1, 3, WQE_OP_READ, 700);
    start_q.push_back(s);
    wait_quiet(10000);

    // Take a request before the first response
    start_q.push_back(give_back_request(qpn));
    wait_rewinds(qpn, 1, 20000);
    wait_quiet(10000);
    expect_true(rewind_log[qpn].size() == 1 && rewind_log[qpn][0].give_back &&
                    rewind_log[qpn][0].release_slots,
                "give_back_read_taken: a request before any response should be taken");

    // Land the first response, which acknowledges the Write
    tag = send_response(qpn, OP_READ_RESP_FIRST, first + 1, 256, 8'd0, 1);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer, "give_back_read_taken: first response");
    expect_true(count_status(qpn, WC_SUCCESS) == 1,
                "give_back_read_taken: the Write should complete with the first response");

    // Take a request in mid-Read, after a response that made progress
    start_q.push_back(give_back_request(qpn));
    wait_rewinds(qpn, 2, 20000);
    wait_quiet(10000);
    expect_true(rewind_log[qpn].size() == 2 && rewind_log[qpn][1].give_back &&
                    rewind_log[qpn][1].release_slots,
                "give_back_read_taken: a request in mid-Read should be taken");
    tag_middle = send_response(qpn, OP_READ_RESP_MIDDLE, first + 2, 256, 8'd0, 1);
    tag_last = send_response(qpn, OP_READ_RESP_LAST, first + 3, 188, {AETH_ACK, 5'd16}, 2);
    wait_quiet(10000);
    expect_disp(tag_middle, DISP_WRITE, read_buffer + 256,
                "give_back_read_taken: middle response");
    expect_disp(tag_last, DISP_WRITE, read_buffer + 512, "give_back_read_taken: last response");
    expect_true(count_status(qpn, WC_SUCCESS) == 2 && rewind_log[qpn].size() == 2,
                "give_back_read_taken: the Read should complete without a rewind");

    // A Read that the scheduler stamped before the last release enters unbound, and a request
    // of the current epoch takes it too
    read_buffer = buffer();
    s = new_event(qpn, 0, 1'b1);
    slots.push_back(engine.bind_slot(read_buffer));
    add_entry(s, slots[$], 2, first + 4, 2, WQE_OP_READ, 300);
    start_q.push_back(s);
    wait_quiet(10000);
    start_q.push_back(give_back_request(qpn));
    wait_rewinds(qpn, 3, 20000);
    wait_quiet(10000);
    tag = send_response(qpn, OP_READ_RESP_FIRST, first + 4, 256, 8'd0, 2);
    tag_last = send_response(qpn, OP_READ_RESP_LAST, first + 5, 44, {AETH_ACK, 5'd16}, 3);
    wait_quiet(10000);
    expect_disp(tag, DISP_WRITE, read_buffer, "give_back_read_taken: late-stamped Read, first");
    expect_disp(tag_last, DISP_WRITE, read_buffer + 256,
                "give_back_read_taken: late-stamped Read, last");
    expect_true(count_status(qpn, WC_SUCCESS) == 3 && count_status(qpn, WC_RETRY_EXC_ERR) == 0 &&
                    rewind_log[qpn].size() == 3 && rewind_log[qpn][2].give_back &&
                    rewind_log[qpn][2].release_slots,
                "give_back_read_taken: the late-stamped Read should succeed with no rewind");
    check_settled("give_back_read_taken");
    foreach (slots[i]) engine.free_slot(slots[i]);
    retire_all();
  endtask

  // Random give-back requests beside traffic, without loss and with the ACK timeout off, and
  // with loss and timeouts
  task automatic scenario_give_back_traffic();
    int qpns[4] = '{qp(160), qp(161), qp(162), qp(163)};
    int lossy[4] = '{qp(164), qp(165), qp(166), qp(167)};
    int give_backs;
    $display("scenario give_back_traffic: give-back requests beside Reads, Writes and Sends");
    foreach (qpns[i]) begin
      peer_qp p;
      open_qp(qpns[i], $urandom_range(0, 24'hFFFFFF), 1, 0, 7, 7, 6);
      p = engine.qps[qpns[i]];
      p.to_post = 150;
      p.max_packets = 4;
      p.mix_read = 50;
      p.ack_every = 2;
      p.link_delay = 20 + 10 * i;
      p.give_back_rate = 40;
    end
    engine_on = 1;
    run_traffic(1500000);
    wait_quiet(200000);
    give_backs = 0;
    foreach (qpns[i]) begin
      expect_true(engine.qps[qpns[i]].completed_ok == 150, $sformatf(
                  "give_back_traffic: qp %0d completed %0d of 150 (%0d errors)",
                  qpns[i],
                  engine.qps[qpns[i]].completed_ok,
                  engine.qps[qpns[i]].completed_err
                  ));
      give_backs += count_give_backs(qpns[i]);
      $display(
          "  give_back_traffic: qp %0d: %0d requests, %0d releases, %0d Read rewinds",
          qpns[i], engine.qps[qpns[i]].give_backs, count_give_backs(qpns[i]),
          count_rewinds(qpns[i], REWIND_READ));
    end
    expect_true(give_backs > 0, "give_back_traffic: no give-back was taken");
    check_settled("give_back_traffic");
    retire_all();

    foreach (lossy[i]) begin
      peer_qp p;
      open_qp(lossy[i], $urandom_range(0, 24'hFFFFFF), 1, 1, 7, 7, 5);
      p = engine.qps[lossy[i]];
      p.to_post = 150;
      p.max_packets = 4;
      p.mix_read = 40;
      p.ack_every = 2;
      p.loss_req = 3;
      p.loss_rsp = 3;
      p.give_back_rate = 20;
    end
    engine_on = 1;
    run_traffic(1500000);
    wait_quiet(200000);
    foreach (lossy[i]) begin
      expect_true(engine.qps[lossy[i]].completed_ok == 150, $sformatf(
                  "give_back_traffic: lossy qp %0d completed %0d of 150 (%0d errors)",
                  lossy[i],
                  engine.qps[lossy[i]].completed_ok,
                  engine.qps[lossy[i]].completed_err
                  ));
    end
    check_settled("give_back_traffic lossy");
    retire_all();
  endtask

  // A timer fires between T and T + 2 ticks after its last restart, where T is its wait in ticks
  function automatic void expect_fire(longint elapsed, int ticks, string text);
    checked++;
    if (elapsed < longint'(ticks) * TIMER_TICK_CYCLES ||
        elapsed > longint'(ticks + 2) * TIMER_TICK_CYCLES) begin
      error($sformatf(
            "%s: fired after %0d cycles, outside %0d to %0d ticks", text, elapsed, ticks, ticks + 2
            ));
    end
  endfunction

  task automatic scenario_timer_bound();
    wqe_start_t s;
    int qpn;
    int first;
    int code;
    int ticks;
    int slots[$];
    int nak_tag;
    int ack_tag;
    int rewinds;
    longint latest;
    longint elapsed;
    int saved_ready;
    int saved_gap;
    int wqes;
    $display("scenario timer_bound: ACK timeouts and RNR waits against their tick bound");
    saved_ready = ready_pct;
    saved_gap = gap_pct;
    ready_pct = 100;
    gap_pct = 0;

    // ACK timeouts from a random phase of the tick, codes 1 to 3: ceil(2^(t+3) / 5) ticks
    for (int trial = 0; trial < 6; trial++) begin
      code  = 1 + trial % 3;
      ticks = ((1 << (code + 3)) + 4) / 5;
      qpn   = qp(150 + trial);
      first = $urandom_range(0, 24'hFFFFFF);
      open_qp(qpn, first, 1, code, 7, 7, 4);
      engine.qps.delete(qpn);
      wait_quiet(10000);
      repeat ($urandom_range(0, TIMER_TICK_CYCLES - 1)) @(posedge clk);
      rewinds = rewind_log.exists(qpn) ? rewind_log[qpn].size() : 0;
      s = new_event(qpn, 0);
      slots.push_back(engine.bind_slot(buffer()));
      add_entry(s, slots[$], 0, first, 1, WQE_OP_WRITE, 64);
      start_q.push_back(s);
      wait_rewinds(qpn, rewinds + 1, 40000);
      elapsed = rewind_cycles[qpn][rewinds] - start_cycle[qpn];
      expect_fire(elapsed, ticks, $sformatf("timer_bound: ACK timeout code %0d", code));
      void'(send_response(qpn, OP_ACKNOWLEDGE, first, 0, {AETH_ACK, 5'd16}, 1));
      wait_quiet(10000);
      check_settled("timer_bound ACK timeout");
      foreach (slots[i]) engine.free_slot(slots[i]);
      slots.delete();
    end

    // RNR waits of code 1 (4 ticks), each at the same phase of the tick and the scan. An ACK
    // that passes the NAKed PSN completes 15 WQEs, most of them in drain ops, at a sweep of
    // offsets before the expiry; an expiry that meets the drain waits for the next visit.
    latest = 0;
    wqes   = (WQE_INFLIGHT >= 16) ? 16 : 4;
    for (int trial = 0; trial < 16; trial++) begin
      qpn   = qp(160);
      first = $urandom_range(0, 24'hFFFFFF);
      open_qp(qpn, first, 1, 0, 7, 7, 4);
      engine.qps.delete(qpn);
      wait_quiet(10000);
      for (int group = 0; group < wqes / 4; group++) begin
        s = new_event(qpn, 0);
        for (int index = 0; index < 4; index++) begin
          slots.push_back(engine.bind_slot(buffer()));
          add_entry(s, slots[$], group * 4 + index, first + group * 4 + index, 1, WQE_OP_WRITE, 64);
        end
        start_q.push_back(s);
      end
      wait_quiet(10000);
      // The same phase of the tick and the scan each time, so the expiry comes at the same offset
      while (dut.u_timer.phase_q != '0) @(posedge clk);
      rewinds = rewind_log.exists(qpn) ? rewind_log[qpn].size() : 0;
      nak_tag = send_response(qpn, OP_ACKNOWLEDGE, first, 0, {AETH_RNR_NAK, 5'd1}, 0);
      wait_quiet(10000);
      if (trial != 0) begin
        while (cycle < rsp_cycle[nak_tag] + latest - 10 + trial) @(posedge clk);
        ack_tag =
            send_response(qpn, OP_ACKNOWLEDGE, first + wqes - 2, 0, {AETH_ACK, 5'd16}, wqes - 1);
      end
      wait_rewinds(qpn, rewinds + 1, 40000);
      elapsed = rewind_cycles[qpn][rewinds] - rsp_cycle[nak_tag];
      if (trial == 0) latest = timer_pick[qpn] - rsp_cycle[nak_tag];
      expect_fire(elapsed, 4, "timer_bound: RNR wait code 1");
      wait_quiet(10000);
      foreach (slots[i]) engine.free_slot(slots[i]);
      slots.delete();
    end
    $display("  timer_bound: %0d expiries met a completion drain", timer_defers);
    // A ring of four completes everything in the ACK's own op, so no drain is left to meet
    if (WQE_INFLIGHT >= 16) begin
      expect_true(timer_defers > 0, "timer_bound: no expiry met a completion drain");
    end
    ready_pct = saved_ready;
    gap_pct   = saved_gap;
    foreach (slots[i]) engine.free_slot(slots[i]);
    retire_all();
  endtask

  // A payload read error in a started request frame: that WQE completes with HOST_ERR, the QP
  // goes to ERR and the rest flush in order. A report for an acknowledged PSN or an older
  // generation changes nothing.
  task automatic scenario_host_error();
    wqe_start_t s;
    int qpn;
    int first;
    int slots[$];
    bit saved_auto_err;
    $display("scenario host_error: payload read errors of request frames");
    saved_auto_err = auto_err;
    auto_err = 1;
    qpn = qp(170);
    first = 24'hFFFFFD;
    open_qp(qpn, first, 1, 0, 7, 7, 4);
    engine.qps.delete(qpn);
    wait_quiet(10000);
    s = new_event(qpn, 0);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 0, first, 2, WQE_OP_WRITE, 400);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 1, first + 2, 3, WQE_OP_SEND, 700);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 2, first + 5, 1, WQE_OP_WRITE, 64);
    slots.push_back(engine.bind_slot(buffer()));
    add_entry(s, slots[$], 3, first + 6, 2, WQE_OP_WRITE, 300);
    start_q.push_back(s);
    wait_quiet(10000);
    // The first Write is acknowledged, so an error report for it is late and ignored
    void'(send_response(qpn, OP_ACKNOWLEDGE, first + 1, 0, {AETH_ACK, 5'd16}, 1));
    wait_quiet(10000);
    host_error_q.push_back('{qpn: qpn_t'(qpn), gen: setups[qpn].gen, psn: wire_psn_t'(first)});
    host_error_q.push_back('{qpn: qpn_t'(qpn), gen: gen_t'(setups[qpn].gen - 1),
                           psn: wire_psn_t'(retx_model::pm(first + 5))});
    wait_quiet(10000);
    expect_true(count_status(qpn, WC_HOST_ERR) == 0 && !err_due.exists(qpn),
                "host_error: a late or stale report must not fail the QP");
    // The Send's second packet is cut
    host_error_q.push_back('{qpn: qpn_t'(qpn), gen: setups[qpn].gen,
                           psn: wire_psn_t'(retx_model::pm(first + 3))});
    wait_quiet(20000);
    expect_true(count_status(qpn, WC_SUCCESS) == 1 && count_status(qpn, WC_HOST_ERR
                ) == 1 && count_status(qpn, WC_WR_FLUSH_ERR) == 2,
                "host_error: one success, the Send with HOST_ERR and two flushed WQEs expected");
    check_settled("host_error");
    auto_err = saved_auto_err;
    foreach (slots[i]) engine.free_slot(slots[i]);
    retire_all();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    string only;
    model = new();
    engine = new();
    cycle = 0;
    timer_defers = 0;
    seq_next = 1;
    tag_next = 0;
    errors = 0;
    checked = 0;
    ready_pct = 90;
    gap_pct = 10;
    engine_on = 0;
    auto_err = 0;
    cq_model = 0;
    cq_frozen = 0;
    drain_tag = 0;
    tags_given = 0;
    cq_aged_taken = 0;
    hold_flush_qpn = -1;
    reset_slots_qpn = -1;
    reset_slots_due = -1;
    measure = 0;
    state_stalls = 0;
    psn_stalls = 0;
    foreach (count_total[i]) count_total[i] = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);
    $display("tracker init done at cycle %0d (NUM_QP %0d, WQE_INFLIGHT %0d)", cycle, NUM_QP,
             WQE_INFLIGHT);

    if (!$value$plusargs("scenario=%s", only)) only = "all";
    if (only == "all" || only == "traffic") scenario_traffic();
    if (only == "all" || only == "nak_mid") scenario_nak_mid();
    if (only == "all" || only == "lost_read") scenario_lost_read();
    if (only == "all" || only == "ghost") scenario_ghost();
    if (only == "all" || only == "flush") scenario_flush();
    if (only == "all" || only == "flush_held") scenario_flush_held();
    if (only == "all" || only == "flush_wait_read") scenario_flush_wait_read();
    if (only == "all" || only == "flush_again") scenario_flush_again();
    if (only == "all" || only == "err_held") scenario_err_held();
    if (only == "all" || only == "flush_wait_timer") scenario_flush_wait_timer();
    if (only == "all" || only == "flush_tag_age") scenario_flush_tag_age();
    if (only == "all" || only == "cpl_tag_age") scenario_cpl_tag_age();
    if (only == "all" || only == "error_nak") scenario_error_nak();
    if (only == "all" || only == "retry") scenario_retry();
    if (only == "all" || only == "rnr") scenario_rnr();
    if (only == "all" || only == "lost_ack") scenario_lost_ack();
    if (only == "all" || only == "stale_start") scenario_stale_start();
    if (only == "all" || only == "rebind_epoch") scenario_rebind_epoch();
    if (only == "all" || only == "timer_bound") scenario_timer_bound();
    if (only == "all" || only == "host_error") scenario_host_error();
    if (only == "all" || only == "sqd") scenario_sqd();
    if (only == "all" || only == "sqd_start_waits") scenario_sqd_start_waits();
    if (only == "all" || only == "sq_wrap") scenario_sq_wrap();
    if (only == "all" || only == "reset") scenario_reset();
    if (only == "all" || only == "lossy") scenario_lossy();
    if (only == "all" || only == "rate") scenario_rate();
    if (only == "all" || only == "hard_reset") scenario_hard_reset();
    if (only == "all" || only == "rnr_flush") scenario_rnr_flush();
    if (only == "give_back") scenario_give_back();
    if (only == "all" || only == "give_back_read_taken") scenario_give_back_read_taken();
    if (only == "all" || only == "give_back_traffic") scenario_give_back_traffic();

    $display("slice stalls: %0d cycles at the PSN slice, %0d at the state slice", psn_stalls,
             state_stalls);
    if (only == "all")
      expect_true(state_stalls > 0,
                  "the state slice never stalled, so the hold path went untested");
    if (errors == 0 && checked > 0) begin
      $display("PASS retx: %0d checks, %0d cycles", checked, cycle);
    end else begin
      $display("FAIL retx: %0d errors, %0d checks", errors, checked);
      $fatal(1, "retx testbench failed");
    end
    $finish;
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > CycleLimit + 1000) begin
      $display("FAIL retx: cycle limit reached");
      $fatal(1, "retx testbench hung");
    end
  end

endmodule
