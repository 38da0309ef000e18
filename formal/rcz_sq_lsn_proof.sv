// Send scheduler SSN and LSN bookkeeping proof harness

module rcz_sq_lsn_proof
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
#(
    parameter int NUM_QP = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             op_valid,
    input op_kind_e                         op_kind,
    input qpn_t                             op_qpn,
    input logic            [ OP_DATA_W-1:0] op_data,
    input logic                             cfg_valid,
    input qp_cfg_t                          cfg_in,
    input slot_state_e                      lookup_state,
    input slot_t                            link,
    input logic            [  RING_PTR_W:0] ring_count,
    input slot_t           [RING_SLOTS-1:0] ring_slots,
    input logic                             entry_free,
    input logic                             fetch_held,
    input logic                             visit_empty,
    input logic                             slot_waiters,
    input give_back_tick_t                  tick,
    input logic                             request_free,
    input logic                             store_ready,
    input logic                             start_now,
    input logic                             end_now,
    input logic                             finish_now,
    input visit_wb_t                        wb_rest
);

  localparam int RowWidth = $bits(sq_row_t);
  localparam int QpIndexWidth = $clog2(NUM_QP);

  typedef logic [QpIndexWidth-1:0] qp_index_t;

  // Op stages beside the row store
  typedef struct packed {
    logic   valid;
    sq_op_t op;
  } stage_t;

  // Row store and modify stage
  logic                              store_init_q;
  sq_op_t                            op;
  logic                              op_ready;
  logic                              op_fire;
  stage_t                            stage_s1_q;
  stage_t                            stage_s2_q;
  logic                              mod_valid;
  logic               [RowWidth-1:0] mod_row;
  logic               [RowWidth-1:0] rows_q             [NUM_QP];
  sq_row_t                           row_s2;
  sq_row_t                           row_new_s2;
  logic                              write_s2;

  // Links between the modify stage and the segmenter
  logic                              in_emitter;
  logic                              emit_holds;
  logic                              load_valid;
  // The QPN travels in the op itself
  /* verilator lint_off UNUSEDSIGNAL */
  visit_load_t                       load;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              load_free;
  logic                              cfg_done;
  logic                              wb_valid;
  logic                              wb_ready;
  visit_wb_t                         wb;

  // Outputs outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                             lookup_slot;
  slot_t                             link_lookup;
  slot_t                             send_lookup;
  logic                              emit_fetch_valid;
  logic                              active_push;
  logic                              visit_push;
  logic                              rewind_push;
  logic                              slot_wait_push;
  logic                              give_back_push;
  logic                              take_valid;
  batch_count_t                      take_count;
  logic                              link_valid;
  slot_t                             link_slot;
  slot_t                             link_next;
  logic                              fetch_issue_valid;
  fetch_issue_t                      fetch_issue;
  logic                              walk_push_valid;
  walk_pair_t                        walk_push;
  logic                              flush_push_valid;
  flush_job_t                        flush_push;
  // Give-back requests and hand-over pushes are outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              request_valid;
  give_back_request_t                request;
  logic                              handover_push;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              epoch_valid;
  epoch_t                            epoch;
  logic                              row_reset;
  logic                              event_push;
  logic                              err_push;
  qp_err_t                           err_data;
  logic                              modify_abort_valid;
  logic                              stale;
  /* verilator lint_on UNUSEDSIGNAL */

  // Segmenter model: the loader, the visit in progress and its write-back, with SSN and start
  // count stepped by each WQE start, as the segmenter proof shows the segmenter behaves
  logic                              loader_valid_q;
  qpn_t                              loader_qpn_q;
  gen_t                              loader_gen_q;
  msn_t                              loader_ssn_q;
  wqe_idx_t                          loader_started_q;
  logic                              active_q;
  logic                              ending_q;
  logic                              wb_done_q;
  qpn_t                              active_qpn_q;
  gen_t                              active_gen_q;
  msn_t                              active_ssn_q;
  wqe_idx_t                          active_started_q;
  logic                              take;
  logic                              finish;
  logic                              wqe_start;

  // Admission as the scheduler grants it
  logic                              cfg_in_flight;
  logic                              cfg_busy;
  logic                              load_in_flight;
  logic                              visit_in_flight;
  logic                              load_allowed;
  logic                              cfg_hold_q;
  qp_cfg_t                           cfg_prev_q;

  // Harness state starts known; the design gets a reset in the first cycle
  // verilator lint_off PROCASSINIT
  // The proof starts from this value, which formal tools take from the declaration.
  logic                              first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  // Reference for one QP the solver picks: generation and LSN from row resets and current
  // progress, SSN and start count from the WQE starts of its visits
  qp_index_t                         watch_q;
  gen_t                              shadow_gen;
  msn_t                              shadow_lsn;
  wqe_idx_t                          shadow_oldest;
  wqe_idx_t                          shadow_started;
  msn_t                              shadow_ssn;
  // Only the generation and the limits of progress are followed
  /* verilator lint_off UNUSEDSIGNAL */
  progress_t                         progress_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              watch_s2;
  logic                              reset_s2;
  logic                              progress_s2_valid;
  logic                              watch_start;
  logic                              progress_q;
  logic                              watch_loaded;
  logic                              watch_active;
  logic                              watch_written_s1;
  logic                              watch_written_s2;
  logic                              watch_open;
  // Only the fields the LSN gate reads are followed
  /* verilator lint_off UNUSEDSIGNAL */
  sq_row_t                           watch_row;
  visit_wb_t                         wb_s1;
  visit_wb_t                         wb_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Serial read-modify-write in place of the forwarded slice, which the slice proof shows
  // equal to it: a fixed two-cycle latency, any stall pattern, and each op sees every earlier
  // write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_init_q <= 1'b0;
    end else begin
      store_init_q <= 1'b1;
    end
  end

  assign op_ready  = store_init_q && store_ready;
  assign mod_valid = stage_s2_q.valid;
  assign mod_row   = rows_q[qp_index_t'(stage_s2_q.op.qpn)];

  always_ff @(posedge clk) begin
    if (!store_init_q) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        rows_q[qp] <= '0;
      end
    end else if (mod_valid && write_s2) begin
      rows_q[qp_index_t'(stage_s2_q.op.qpn)] <= row_new_s2;
    end
  end

  // Form the op; write-backs and commands carry their own QPN
  always_comb begin
    op.kind = op_kind;
    op.qpn  = op_qpn;
    op.data = op_data;
    if (op_kind == OPK_WRITEBACK) begin
      op.qpn  = active_qpn_q;
      op.data = OP_DATA_W'(wb);
    end else if (op_kind == OPK_CFG) begin
      op.qpn = cfg_in.qpn;
    end
  end

  assign op_fire  = op_valid && op_ready;
  assign wb_ready = op_fire && op_kind == OPK_WRITEBACK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_s1_q <= '0;
      stage_s2_q <= '0;
    end else begin
      stage_s1_q <= '{valid: op_fire, op: op};
      stage_s2_q <= stage_s1_q;
    end
  end

  assign row_s2 = sq_row_t'(mod_row);

  // Segmenter ownership, as the scheduler computes it
  assign in_emitter = (loader_valid_q && loader_qpn_q == stage_s2_q.op.qpn) ||
      (active_q && active_qpn_q == stage_s2_q.op.qpn) ||
      (stage_s1_q.valid && stage_s1_q.op.kind == OPK_WRITEBACK &&
       stage_s1_q.op.qpn == stage_s2_q.op.qpn);
  assign emit_holds = active_q && active_qpn_q == stage_s2_q.op.qpn;

  rcz_sq_modify #(
      .WQE_INFLIGHT(16)
  ) u_modify (
      .mod_valid                    (mod_valid),
      .mod_op                       (stage_s2_q.op),
      .mod_row                      (row_s2),
      .mod_write                    (write_s2),
      .mod_row_new                  (row_new_s2),
      .qpc_sched_cfg                (cfg_in),
      .modify_pool_link_lookup      (link_lookup),
      .pool_modify_link             (link),
      .modify_pool_send_lookup      (send_lookup),
      .pool_modify_send_link        (link),
      .modify_emit_fetch_valid      (emit_fetch_valid),
      .modify_pool_lookup_slot      (lookup_slot),
      .pool_modify_lookup_state     (lookup_state),
      .pool_modify_ring_count       (ring_count),
      .pool_modify_ring_slots       (ring_slots),
      .fetch_modify_entry_free      (entry_free),
      .fetch_modify_held            (fetch_held),
      .sched_modify_in_emitter      (in_emitter),
      .sched_modify_emit_holds      (emit_holds),
      .sched_modify_emit_started_end(active_started_q),
      .sched_modify_cfg_waiting     (cfg_valid && cfg_in.qpn == stage_s2_q.op.qpn),
      .sched_modify_load_in_flight  (stage_s1_q.valid && stage_s1_q.op.kind == OPK_LOAD),
      .sched_modify_visit_empty     (visit_empty),
      .sched_modify_slot_waiters    (slot_waiters),
      .sched_modify_tick            (tick),
      .emit_modify_load_free        (load_free),
      .modify_active_push           (active_push),
      .modify_visit_push            (visit_push),
      .modify_rewind_push           (rewind_push),
      .modify_slot_wait_push        (slot_wait_push),
      .modify_give_back_push        (give_back_push),
      .modify_emit_load_valid       (load_valid),
      .modify_emit_load             (load),
      .modify_pool_take_valid       (take_valid),
      .modify_pool_take_count       (take_count),
      .modify_pool_link_valid       (link_valid),
      .modify_pool_link_slot        (link_slot),
      .modify_pool_link_next        (link_next),
      .modify_fetch_issue_valid     (fetch_issue_valid),
      .modify_fetch_issue           (fetch_issue),
      .modify_walk_push_valid       (walk_push_valid),
      .modify_walk_push             (walk_push),
      .modify_flush_push_valid      (flush_push_valid),
      .modify_flush_push            (flush_push),
      .flush_modify_request_free    (request_free),
      .modify_flush_request_valid   (request_valid),
      .modify_flush_request         (request),
      .modify_handover_push         (handover_push),
      .modify_epoch_valid           (epoch_valid),
      .modify_epoch                 (epoch),
      .modify_row_reset             (row_reset),
      .modify_event_push            (event_push),
      .modify_err_push              (err_push),
      .modify_err                   (err_data),
      .modify_emit_abort_valid      (modify_abort_valid),
      .modify_cfg_done              (cfg_done),
      .modify_stale                 (stale)
  );

  // Take a loaded row once the previous visit has finished; starts happen until the visit
  // ends, and the visit finishes once its write-back has issued
  assign take = loader_valid_q && !active_q;
  assign load_free = !loader_valid_q || take;
  assign wqe_start = active_q && !ending_q && start_now;
  assign wb_valid = ending_q && !wb_done_q;
  assign finish = ending_q && (wb_done_q || wb_ready) && finish_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loader_valid_q <= 1'b0;
      active_q <= 1'b0;
      ending_q <= 1'b0;
      wb_done_q <= 1'b0;
    end else begin
      if (load_valid) begin
        loader_valid_q <= 1'b1;
      end else if (take) begin
        loader_valid_q <= 1'b0;
      end
      if (take) begin
        active_q <= 1'b1;
      end else if (finish) begin
        active_q <= 1'b0;
      end
      if (active_q && !ending_q && end_now) begin
        ending_q <= 1'b1;
      end else if (finish) begin
        ending_q <= 1'b0;
      end
      if (finish) begin
        wb_done_q <= 1'b0;
      end else if (wb_valid && wb_ready) begin
        wb_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid) begin
      loader_qpn_q <= load.qpn;
      loader_gen_q <= load.row.gen;
      loader_ssn_q <= load.row.ssn;
      loader_started_q <= load.row.started_end;
    end
    if (take) begin
      active_qpn_q <= loader_qpn_q;
      active_gen_q <= loader_gen_q;
      active_ssn_q <= loader_ssn_q;
      active_started_q <= loader_started_q;
    end else if (wqe_start) begin
      active_ssn_q <= active_ssn_q + 1'b1;
      active_started_q <= active_started_q + 1'b1;
    end
  end

  // The write-back carries the visit's generation, SSN and start count; its other fields are
  // free
  always_comb begin
    wb = wb_rest;
    wb.gen = active_gen_q;
    wb.ssn = active_ssn_q;
    wb.started_end = active_started_q;
  end

  // Reset first
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Hold a command on its port until the modify stage applies it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_hold_q <= 1'b0;
    end else begin
      cfg_hold_q <= cfg_valid && !cfg_done;
    end
  end

  always_ff @(posedge clk) begin
    cfg_prev_q <= cfg_in;
  end

  always_comb begin
    if (cfg_hold_q) begin
      assume (cfg_valid && cfg_in == cfg_prev_q);
    end
    if (cfg_valid) begin
      assume ((QPN_W + 1)'(cfg_in.qpn) < (QPN_W + 1)'(NUM_QP));
      assume (cfg_in.kind inside {CFG_ROW_RESET, CFG_ATTR, CFG_STATE});
    end
  end

  // Grant ops as the scheduler does: a command once no visit of its QP is queued for or inside
  // the segmenter, a load into the empty loader, a write-back only from the segmenter. The
  // scheduler also holds a command while start events of its QP wait, which only delays it.
  assign cfg_in_flight = (stage_s1_q.valid && stage_s1_q.op.kind == OPK_CFG) ||
      (stage_s2_q.valid && stage_s2_q.op.kind == OPK_CFG);
  assign load_in_flight = (stage_s1_q.valid && stage_s1_q.op.kind == OPK_LOAD) ||
      (stage_s2_q.valid && stage_s2_q.op.kind == OPK_LOAD);
  assign visit_in_flight = (stage_s1_q.valid && stage_s1_q.op.kind == OPK_VISIT) ||
      (stage_s2_q.valid && stage_s2_q.op.kind == OPK_VISIT);

  always_comb begin
    cfg_busy = (loader_valid_q && loader_qpn_q == cfg_in.qpn) ||
        (active_q && active_qpn_q == cfg_in.qpn);
    if (stage_s1_q.valid && stage_s1_q.op.qpn == cfg_in.qpn &&
        (stage_s1_q.op.kind == OPK_LOAD || stage_s1_q.op.kind == OPK_VISIT)) begin
      cfg_busy = 1'b1;
    end
    if (stage_s2_q.valid && stage_s2_q.op.qpn == cfg_in.qpn &&
        (stage_s2_q.op.kind == OPK_LOAD || stage_s2_q.op.kind == OPK_VISIT)) begin
      cfg_busy = 1'b1;
    end
  end

  assign load_allowed = !loader_valid_q && !load_in_flight && !visit_in_flight &&
      !(active_q && active_qpn_q == op_qpn) && !(cfg_valid && cfg_in.qpn == op_qpn);

  always_comb begin
    if (op_valid) begin
      assume (op_kind inside {OPK_CFG, OPK_DOORBELL, OPK_PROGRESS, OPK_REWIND, OPK_FLUSHED,
                              OPK_WAKE, OPK_WALK_DONE, OPK_VISIT, OPK_LOAD, OPK_WRITEBACK,
                              OPK_GIVE_BACK});
      assume ((QPN_W + 1)'(op_qpn) < (QPN_W + 1)'(NUM_QP));
      if (op_kind == OPK_CFG) begin
        assume (cfg_valid && !cfg_in_flight && !cfg_busy);
      end
      if (op_kind == OPK_LOAD) begin
        assume (load_allowed);
      end
      if (op_kind == OPK_WRITEBACK) begin
        assume (wb_valid);
      end
    end
  end

  // Pick the QP once; a flop without reset starts from any value and keeps it
  always_ff @(posedge clk) begin
    watch_q <= watch_q;
  end

  // Decode the op in the modify stage
  assign watch_s2 = qp_index_t'(stage_s2_q.op.qpn) == watch_q;
  assign progress_s2 = progress_t'(stage_s2_q.op.data[$bits(progress_t)-1:0]);
  assign reset_s2 = mod_valid && watch_s2 && stage_s2_q.op.kind == OPK_CFG &&
      cfg_in.kind == CFG_ROW_RESET;
  assign progress_s2_valid = mod_valid && watch_s2 && stage_s2_q.op.kind == OPK_PROGRESS &&
      progress_s2.gen == shadow_gen;
  assign watch_start = wqe_start && qp_index_t'(active_qpn_q) == watch_q;

  // Clear the reference on a row reset, take LSN and oldest incomplete WQE from progress of the
  // current generation, count every WQE start
  always_ff @(posedge clk) begin
    if (!store_init_q) begin
      shadow_gen <= '0;
      shadow_lsn <= '0;
      shadow_oldest <= '0;
      shadow_started <= '0;
      shadow_ssn <= '0;
    end else begin
      if (watch_start) begin
        shadow_started <= shadow_started + 1'b1;
        shadow_ssn <= shadow_ssn + 1'b1;
      end
      if (reset_s2) begin
        shadow_gen <= cfg_in.gen;
        shadow_lsn <= '0;
        shadow_oldest <= '0;
        shadow_started <= '0;
        shadow_ssn <= msn_t'(1);
      end
      if (progress_s2_valid) begin
        shadow_lsn <= progress_s2.lsn;
        shadow_oldest <= progress_s2.oldest_incomplete;
      end
    end
  end

  // A visit of the watched QP holds its live SSN and start count from the load until its
  // write-back has issued and passed the modify stage
  assign watch_loaded = loader_valid_q && qp_index_t'(loader_qpn_q) == watch_q;
  assign watch_active = active_q && qp_index_t'(active_qpn_q) == watch_q;
  assign watch_written_s1 = stage_s1_q.valid && stage_s1_q.op.kind == OPK_WRITEBACK &&
      qp_index_t'(stage_s1_q.op.qpn) == watch_q;
  assign watch_written_s2 = mod_valid && watch_s2 && stage_s2_q.op.kind == OPK_WRITEBACK;
  assign watch_open = watch_loaded || (watch_active && !wb_done_q) || watch_written_s1 ||
      watch_written_s2;
  assign watch_row = sq_row_t'(rows_q[watch_q]);
  assign wb_s1 = visit_wb_t'(stage_s1_q.op.data[$bits(visit_wb_t)-1:0]);
  assign wb_s2 = visit_wb_t'(stage_s2_q.op.data[$bits(visit_wb_t)-1:0]);

  // Remember progress of the watched QP after its first starts, for the covers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_q <= 1'b0;
    end else if (progress_s2_valid && shadow_started != '0 && progress_s2.lsn != '0 &&
                 progress_s2.oldest_incomplete != '0) begin
      progress_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !first_cycle && store_init_q) begin
      // Rows go only to a free loader, and a row reset never meets a visit of its QP
      if (load_valid) begin
        assert (load_free);
      end
      if (reset_s2) begin
        assert (!watch_start && !(loader_valid_q && qp_index_t'(loader_qpn_q) == watch_q) &&
                !(active_q && qp_index_t'(active_qpn_q) == watch_q));
      end

      // Every QPN the pipeline and the segmenter model hold lies in the table
      if (stage_s1_q.valid) begin
        assert ((QPN_W + 1)'(stage_s1_q.op.qpn) < (QPN_W + 1)'(NUM_QP));
      end
      if (stage_s2_q.valid) begin
        assert ((QPN_W + 1)'(stage_s2_q.op.qpn) < (QPN_W + 1)'(NUM_QP));
      end
      if (loader_valid_q) begin
        assert ((QPN_W + 1)'(loader_qpn_q) < (QPN_W + 1)'(NUM_QP));
      end
      if (active_q) begin
        assert ((QPN_W + 1)'(active_qpn_q) < (QPN_W + 1)'(NUM_QP));
      end

      // The segmenter model's own states nest, a load in flight meets an empty loader, and a
      // write-back in flight leaves its QP out of the loader
      if (ending_q) begin
        assert (active_q);
      end
      if (wb_done_q) begin
        assert (ending_q);
      end
      if (load_in_flight) begin
        assert (!loader_valid_q);
      end
      if (loader_valid_q && active_q) begin
        assert (loader_qpn_q != active_qpn_q);
      end
      if (stage_s1_q.valid && stage_s1_q.op.kind == OPK_LOAD && active_q) begin
        assert (stage_s1_q.op.qpn != active_qpn_q);
      end
      if (stage_s2_q.valid && stage_s2_q.op.kind == OPK_LOAD && active_q) begin
        assert (stage_s2_q.op.qpn != active_qpn_q);
      end
      if (watch_written_s1 || watch_written_s2) begin
        assert (!watch_loaded && (!watch_active || wb_done_q));
      end

      // The stored row carries the current generation, LSN and oldest incomplete WQE, and the
      // current SSN and start count while no visit of the QP holds newer ones; a visit and its
      // write-back in flight carry the current ones
      assert (watch_row.gen == shadow_gen);
      assert (watch_row.lsn == shadow_lsn);
      assert (watch_row.oldest_incomplete == shadow_oldest);
      if (!watch_open) begin
        assert (watch_row.ssn == shadow_ssn && watch_row.started_end == shadow_started);
      end
      if (watch_loaded) begin
        assert (loader_gen_q == shadow_gen);
        assert (loader_ssn_q == shadow_ssn && loader_started_q == shadow_started);
      end
      if (watch_active) begin
        assert (active_gen_q == shadow_gen);
        assert (active_ssn_q == shadow_ssn && active_started_q == shadow_started);
      end
      if (watch_written_s1) begin
        assert (wb_s1.gen == shadow_gen);
        assert (wb_s1.ssn == shadow_ssn && wb_s1.started_end == shadow_started);
      end
      if (watch_written_s2) begin
        assert (wb_s2.gen == shadow_gen);
        assert (wb_s2.ssn == shadow_ssn && wb_s2.started_end == shadow_started);
      end

      // A visit starts from the QP's current generation, SSN, start count, LSN and oldest
      // incomplete WQE
      if (load_valid && watch_s2) begin
        assert (load.row.gen == shadow_gen);
        assert (load.row.ssn == shadow_ssn && load.row.started_end == shadow_started);
        assert (load.row.lsn == shadow_lsn && load.row.oldest_incomplete == shadow_oldest);
      end

      // Reach a visit that follows one with starts, and one that also follows progress
      cover (load_valid && watch_s2 && shadow_started != '0);
      cover (load_valid && watch_s2 && progress_q && shadow_lsn != '0);
    end
  end

endmodule
