// Send scheduler

module rcz_sq_sched
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
#(
    parameter int NUM_QP = 1024,
    parameter int WQE_INFLIGHT = 16
) (
    input  logic          clk,
    input  logic          rst_n,
    // Only the DRR quantum of the global configuration is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t   global_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          init_done,
    input  logic          qpc_sched_cfg_valid,
    output logic          sched_qpc_cfg_ready,
    input  qp_cfg_t       qpc_sched_cfg,
    input  logic          csr_sched_db_valid,
    output logic          sched_csr_db_ready,
    input  doorbell_t     csr_sched_db,
    output logic          sched_csr_db_refused,
    output logic          sched_csr_stale_event,
    output logic          sched_csr_event_valid,
    input  logic          csr_sched_event_ready,
    output async_event_t  sched_csr_event,
    output logic          sched_qpc_err_valid,
    input  logic          qpc_sched_err_ready,
    output qp_err_t       sched_qpc_err,
    output logic          sched_dma_wqe_req_valid,
    input  logic          dma_sched_wqe_req_ready,
    output dma_rd_req_t   sched_dma_wqe_req,
    input  logic          dma_sched_wqe_beat_valid,
    output logic          sched_dma_wqe_beat_ready,
    input  dma_rd_beat_t  dma_sched_wqe_beat,
    output logic          sched_dma_pay_req_valid,
    input  logic          dma_sched_pay_req_ready,
    output dma_rd_req_t   sched_dma_pay_req,
    output logic          sched_dma_retx_pay_req_valid,
    input  logic          dma_sched_retx_pay_req_ready,
    output dma_rd_req_t   sched_dma_retx_pay_req,
    output logic          sched_build_new_valid,
    input  logic          build_sched_new_ready,
    output tx_req_desc_t  sched_build_new_desc,
    output logic          sched_build_new_stale,
    output logic          sched_build_new_reset,
    output logic          sched_build_retx_valid,
    input  logic          build_sched_retx_ready,
    output tx_req_desc_t  sched_build_retx_desc,
    output logic          sched_build_retx_stale,
    output logic          sched_build_retx_reset,
    output logic          sched_build_epoch_valid,
    output epoch_update_t sched_build_epoch,
    output logic          sched_retx_start_valid,
    input  logic          retx_sched_start_ready,
    output wqe_start_t    sched_retx_start,
    output logic          sched_retx_sqd_valid,
    output qpn_t          sched_retx_sqd_qpn,
    output wqe_idx_t      sched_retx_sqd_end,
    input  logic          retx_sched_rewind_valid,
    output logic          sched_retx_rewind_ready,
    input  rewind_t       retx_sched_rewind,
    input  logic          retx_sched_progress_valid,
    output logic          sched_retx_progress_ready,
    input  progress_t     retx_sched_progress,
    input  logic          retx_sched_flushed_valid,
    output logic          sched_retx_flushed_ready,
    input  qpn_t          retx_sched_flushed_qpn,
    input  gen_t          retx_sched_flushed_gen
);

  localparam int Banks = 8;
  localparam int SlotWakeGap = 16;

  if (NUM_QP < NUM_QP_MIN || NUM_QP > NUM_QP_MAX) begin : g_bad_qp
    $error("NUM_QP out of range");
  end
  if (WQE_INFLIGHT < WQE_INFLIGHT_MIN || WQE_INFLIGHT > WQE_INFLIGHT_MAX) begin : g_bad_inflight
    $error("WQE_INFLIGHT out of range");
  end

  typedef enum logic [3:0] {
    SRC_NONE      = 4'd0,
    SRC_WB        = 4'd1,
    SRC_WALK_DONE = 4'd2,
    SRC_LOAD      = 4'd3,
    SRC_REWIND    = 4'd4,
    SRC_PROGRESS  = 4'd5,
    SRC_CFG       = 4'd6,
    SRC_FLUSHED   = 4'd7,
    SRC_WAKE      = 4'd8,
    SRC_SLOT_WAKE = 4'd9,
    SRC_DOORBELL  = 4'd10,
    SRC_VISIT     = 4'd11,
    SRC_GIVE_BACK = 4'd12,
    SRC_HANDOVER  = 4'd13
  } source_e;

  // Op pipeline beside the slice
  typedef struct packed {
    logic   valid;
    logic   slice;
    sq_op_t op;
  } stage_t;

  // Slice
  logic slice_init_done;
  logic op_valid;
  logic op_ready;
  sq_op_t op;
  logic mod_valid;
  sq_row_t mod_row;
  logic mod_write;
  sq_row_t mod_row_new;
  stage_t stage_s1_q;
  stage_t stage_s2_q;
  source_e source;
  logic issue;
  logic issue_slice;

  // Queues
  logic active_push;
  logic active_pop_valid;
  qpn_t active_pop_qpn;
  logic visit_push;
  logic visit_room;
  logic visit_pop_valid;
  qpn_t visit_pop_qpn;
  logic rewind_push;
  logic rewind_pop_valid;
  qpn_t rewind_pop_qpn;
  logic slot_wait_push;
  logic slot_wait_pop_valid;
  qpn_t slot_wait_pop_qpn;
  logic slot_wait_many;
  logic give_back_push;
  logic give_back_pop_valid;
  qpn_t give_back_pop_qpn;
  logic handover_push;
  logic handover_pop_valid;
  qpn_t handover_pop_qpn;
  logic event_push;
  logic err_push;
  qp_err_t err_data;

  // Read by the bound checker only: the slice echo of each op, the emit strobe, idle flags and
  // the visit list's push ready
  /* verilator lint_off UNUSEDSIGNAL */
  qpn_t mod_qpn;
  logic [3:0] mod_tag;
  logic [$clog2(NUM_QP+1)-1:0] active_count;
  logic emit_fire;
  logic fetch_idle;
  logic walk_idle;
  logic flush_idle;
  logic visit_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reservations and admission
  logic walk_space;
  logic flush_space;
  logic fetch_space;
  logic event_space;
  logic err_space;
  logic rewind_space;
  logic db_in_range;
  logic cfg_in_flight;
  logic cfg_busy;
  logic visit_in_flight;
  logic [1:0] visit_flight;
  logic load_in_flight;
  logic rewind_loadable;
  logic visit_loadable;
  logic load_ready;
  logic load_rewind;
  logic slot_wake_ready;
  logic give_back_ready;
  logic give_back_others;
  logic give_back_urgent;
  logic slot_others_emit;
  logic visit_ready;
  logic in_emitter;
  logic visit_turn_q;
  logic [$clog2(SlotWakeGap)-1:0] slot_wake_gap_q;
  logic [$clog2(GIVE_BACK_GAP)-1:0] give_back_gap_q;
  logic [$clog2(GIVE_BACK_GAP)-1:0] give_back_hold_q;
  logic [GIVE_BACK_TICK_W+GIVE_BACK_CYCLE_W-1:0] give_back_clock_q;
  give_back_tick_t give_back_tick;
  qpn_t load_qpn;

  // Sub-module links
  logic pool_init_done;
  logic [RING_PTR_W:0] ring_count;
  slot_t [RING_SLOTS-1:0] ring_slots;
  logic take_valid;
  batch_count_t take_count;
  logic link_valid;
  slot_t link_slot;
  slot_t link_next;
  slot_t lookup_slot;
  slot_t link_lookup;
  slot_t link_lookup_next;
  slot_t send_lookup;
  slot_t send_link;
  logic emit_fetch_valid;
  wqe_idx_t emit_started_end;
  slot_state_e lookup_state;
  logic entry_free;
  logic fetch_issue_valid;
  fetch_issue_t fetch_issue;
  logic beat_valid;
  slot_t beat_slot;
  logic beat_second;
  data_t beat_data;
  logic beat_error;
  pmtu_e beat_pmtu;
  logic wake_valid;
  logic wake_ready;
  qpn_t wake_qpn;
  fetch_tag_t wake_tag;
  fetch_error_t wake_error;
  logic fetch_held;
  logic fetch_release_valid;
  logic fetch_free_valid;
  fetch_tag_t fetch_free_tag;
  logic walk_push_valid;
  walk_pair_t walk_push;
  logic walk_pool_valid;
  slot_t walk_pool_slot;
  logic pool_walk_ready;
  slot_t pool_walk_link;
  logic walk_done_valid;
  logic walk_done_ready;
  qpn_t walk_done_qpn;
  slot_t walk_done_next;
  logic flush_push_valid;
  flush_job_t flush_push;
  logic request_free;
  logic request_valid;
  give_back_request_t request;
  logic load_valid;
  visit_load_t load;
  logic load_free;
  logic loader_valid;
  qpn_t loader_qpn;
  logic emit_active;
  qpn_t emit_qpn;
  logic modify_abort_valid;
  slot_t emit_read_slot;
  slot_state_e emit_read_state;
  wqe_summary_t emit_summary;
  data_t emit_inline;
  slot_t emit_slot;
  slot_state_e emit_state;
  slot_t emit_link;
  logic emit_error;
  logic wb_valid;
  logic wb_ready;
  qpn_t wb_qpn;
  visit_wb_t wb;
  logic emit_start_valid;
  logic emit_start_ready;
  wqe_start_t emit_start;
  logic epoch_valid;
  epoch_t epoch;
  logic row_reset;
  logic cfg_done;
  logic stale;
  logic progress_s2;
  logic refuse_direct;


  // ---------------------------------------------------------------------------
  // Admission of new ops
  // ---------------------------------------------------------------------------

  assign db_in_range = (csr_sched_db.qpn >= qpn_t'(2)) &&
      ({1'b0, csr_sched_db.qpn} < (QPN_W + 1)'(NUM_QP));

  assign cfg_in_flight = (stage_s1_q.valid && stage_s1_q.op.kind == OPK_CFG) ||
      (stage_s2_q.valid && stage_s2_q.op.kind == OPK_CFG);
  assign visit_in_flight = (stage_s1_q.valid && stage_s1_q.op.kind == OPK_VISIT) ||
      (stage_s2_q.valid && stage_s2_q.op.kind == OPK_VISIT);
  assign load_in_flight = (stage_s1_q.valid && stage_s1_q.op.kind == OPK_LOAD) ||
      (stage_s2_q.valid && stage_s2_q.op.kind == OPK_LOAD);
  assign visit_flight = 2'(stage_s1_q.valid && stage_s1_q.op.kind == OPK_VISIT) +
      2'(stage_s2_q.valid && stage_s2_q.op.kind == OPK_VISIT);

  // A command waits until no visit of its QP is queued for or inside the segmenter. It passes the
  // QP's events that wait for the tracker's start port, whose room can depend on the host.
  always_comb begin
    cfg_busy = (loader_valid && loader_qpn == qpc_sched_cfg.qpn) ||
        (emit_active && emit_qpn == qpc_sched_cfg.qpn);
    if (stage_s1_q.valid && stage_s1_q.op.qpn == qpc_sched_cfg.qpn &&
        (stage_s1_q.op.kind == OPK_LOAD || stage_s1_q.op.kind == OPK_VISIT)) begin
      cfg_busy = 1'b1;
    end
    if (stage_s2_q.valid && stage_s2_q.op.qpn == qpc_sched_cfg.qpn &&
        (stage_s2_q.op.kind == OPK_LOAD || stage_s2_q.op.kind == OPK_VISIT)) begin
      cfg_busy = 1'b1;
    end
  end

  // A visit at s2 finds its QP still owned by the segmenter, also when the write-back of the
  // segmenter's visit issued right behind it
  assign in_emitter = (loader_valid && loader_qpn == stage_s2_q.op.qpn) ||
      (emit_active && emit_qpn == stage_s2_q.op.qpn) ||
      (stage_s1_q.valid && stage_s1_q.op.kind == OPK_WRITEBACK &&
       stage_s1_q.op.qpn == stage_s2_q.op.qpn);

  // Load the next visit into the empty loader, rewinds first
  assign rewind_loadable = rewind_pop_valid && !(emit_active && emit_qpn == rewind_pop_qpn) &&
      !(qpc_sched_cfg_valid && qpc_sched_cfg.qpn == rewind_pop_qpn);
  assign visit_loadable = visit_pop_valid && !(emit_active && emit_qpn == visit_pop_qpn) &&
      !(qpc_sched_cfg_valid && qpc_sched_cfg.qpn == visit_pop_qpn);
  assign load_ready = (rewind_loadable || visit_loadable) && !loader_valid && !load_in_flight;
  assign load_rewind = rewind_loadable;
  assign load_qpn = rewind_loadable ? rewind_pop_qpn : visit_pop_qpn;

  // Wake one slot waiter whenever the prefetch ring is full. A slot wake issues a fetch like a
  // visit, so it needs the same reserved room in the fetch request queue.
  assign slot_wake_ready = slot_wait_pop_valid && (ring_count == (RING_PTR_W + 1)'(RING_SLOTS)) &&
      entry_free && fetch_space && (slot_wake_gap_q == '0);

  // Give back the slots of a QP parked for its peer while another QP waits for slots. Pops are
  // spaced, because a QP whose mark has not aged yet is listed again. The head is popped also
  // when it is the only QP waiting for slots, so that it cannot hold up the QPs behind it, but
  // it then gives nothing back.
  assign give_back_others = slot_wait_many ||
      (slot_wait_pop_valid && slot_wait_pop_qpn != give_back_pop_qpn);
  assign give_back_ready = give_back_pop_valid && walk_space && (give_back_gap_q == '0) &&
      slot_wait_pop_valid;

  // A pop held back by other ops for another GIVE_BACK_GAP cycles goes first, so the list
  // turns at least once every 32 cycles times its length and no give-back mark wraps
  assign give_back_urgent = give_back_ready && (give_back_hold_q == '1);

  // Another QP than the segmenter's waits for slots
  assign slot_others_emit = slot_wait_many ||
      (slot_wait_pop_valid && slot_wait_pop_qpn != emit_qpn);

  // Pick one op per cycle; a visit waiting behind an event takes the next turn, so a stream of
  // progress events cannot hold back the visit it just made possible. A visit op issues only
  // while the visit list has a place for it beside the visit ops already on their way, because
  // a QP that is ready to send must never go back to the tail of the round for want of room.
  assign visit_ready = active_pop_valid && fetch_space && visit_room && !load_ready;

  // Only a write-back that reports a bad WQE needs room for a QP error, so a command that waits
  // for the segmenter never waits for the command engine to take errors
  always_comb begin
    source = SRC_NONE;
    if (!init_done) begin
      source = SRC_NONE;
    end else if (give_back_urgent) begin
      source = SRC_GIVE_BACK;
    end else if (wb_valid && walk_space && (err_space || wb.reason != END_ERROR)) begin
      source = SRC_WB;
    end else if (walk_done_valid && walk_space) begin
      source = SRC_WALK_DONE;
    end else if (load_ready && !visit_in_flight) begin
      source = SRC_LOAD;
    end else if (visit_ready && visit_turn_q) begin
      source = SRC_VISIT;
    end else if (retx_sched_rewind_valid && rewind_space && walk_space) begin
      source = SRC_REWIND;
    end else if (retx_sched_progress_valid && walk_space) begin
      source = SRC_PROGRESS;
    end else if (qpc_sched_cfg_valid && !cfg_in_flight && !cfg_busy && walk_space) begin
      source = SRC_CFG;
    end else if (retx_sched_flushed_valid) begin
      source = SRC_FLUSHED;
    end else if (handover_pop_valid && flush_space) begin
      source = SRC_HANDOVER;
    end else if (wake_valid) begin
      source = SRC_WAKE;
    end else if (slot_wake_ready) begin
      source = SRC_SLOT_WAKE;
    end else if (give_back_ready) begin
      source = SRC_GIVE_BACK;
    end else if (csr_sched_db_valid && event_space) begin
      source = SRC_DOORBELL;
    end else if (visit_ready) begin
      source = SRC_VISIT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_turn_q <= 1'b0;
    end else if (issue && source == SRC_VISIT) begin
      visit_turn_q <= 1'b0;
    end else if (visit_ready && issue) begin
      visit_turn_q <= 1'b1;
    end
  end

  always_comb begin
    op = '0;
    refuse_direct = 1'b0;
    case (source)
      SRC_WB: begin
        op.kind = OPK_WRITEBACK;
        op.qpn  = wb_qpn;
        op.data = OP_DATA_W'(wb);
      end
      SRC_WALK_DONE: begin
        op.kind = OPK_WALK_DONE;
        op.qpn  = walk_done_qpn;
        op.data = OP_DATA_W'(walk_done_next);
      end
      SRC_LOAD: begin
        op.kind = OPK_LOAD;
        op.qpn  = load_qpn;
        op.data = OP_DATA_W'(load_rewind);
      end
      SRC_REWIND: begin
        op.kind = OPK_REWIND;
        op.qpn  = retx_sched_rewind.qpn;
        op.data = OP_DATA_W'(retx_sched_rewind);
      end
      SRC_PROGRESS: begin
        op.kind = OPK_PROGRESS;
        op.qpn  = retx_sched_progress.qpn;
        op.data = OP_DATA_W'(retx_sched_progress);
      end
      SRC_CFG: begin
        op.kind = OPK_CFG;
        op.qpn  = qpc_sched_cfg.qpn;
      end
      SRC_FLUSHED: begin
        op.kind = OPK_FLUSHED;
        op.qpn  = retx_sched_flushed_qpn;
        op.data = OP_DATA_W'(retx_sched_flushed_gen);
      end
      SRC_WAKE: begin
        op.kind = OPK_WAKE;
        op.qpn  = wake_qpn;
        op.data = OP_DATA_W'(wake_op_t'{tag: wake_tag, error: wake_error, reason: WAKE_FETCH});
      end
      SRC_SLOT_WAKE: begin
        op.kind = OPK_WAKE;
        op.qpn  = slot_wait_pop_qpn;
        op.data = OP_DATA_W'(WAKE_SLOT);
      end
      SRC_GIVE_BACK: begin
        op.kind = OPK_GIVE_BACK;
        op.qpn  = give_back_pop_qpn;
        op.data = OP_DATA_W'(give_back_others);
      end
      SRC_HANDOVER: begin
        op.kind = OPK_HANDOVER;
        op.qpn  = handover_pop_qpn;
      end
      SRC_DOORBELL: begin
        op.kind = OPK_DOORBELL;
        op.qpn = csr_sched_db.qpn;
        op.data = OP_DATA_W'(csr_sched_db);
        refuse_direct = !db_in_range;
      end
      SRC_VISIT: begin
        op.kind = OPK_VISIT;
        op.qpn  = active_pop_qpn;
      end
      default: begin
      end
    endcase
  end

  // A doorbell for a QPN outside the table is refused without touching the slice
  assign op_valid = (source != SRC_NONE) && !refuse_direct;
  assign issue = (source != SRC_NONE) && (refuse_direct || op_ready);
  assign issue_slice = issue && !refuse_direct;

  assign sched_retx_progress_ready = issue && source == SRC_PROGRESS;
  assign sched_retx_rewind_ready = issue && source == SRC_REWIND;
  assign sched_retx_flushed_ready = issue && source == SRC_FLUSHED;
  assign sched_csr_db_ready = issue && source == SRC_DOORBELL;
  assign wb_ready = issue && source == SRC_WB;
  assign walk_done_ready = issue && source == SRC_WALK_DONE;
  assign wake_ready = issue && source == SRC_WAKE;
  assign sched_qpc_cfg_ready = cfg_done;

  // Report the started end with each change into SQD. The tracker takes the change only with it,
  // so its drained report counts the started events that still wait for its start port.
  assign sched_retx_sqd_valid = cfg_done && qpc_sched_cfg.kind == CFG_STATE &&
      qpc_sched_cfg.state == QPS_SQD;
  assign sched_retx_sqd_qpn = stage_s2_q.op.qpn;
  assign sched_retx_sqd_end = mod_row.started_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wake_gap_q <= '0;
    end else if (issue && source == SRC_SLOT_WAKE) begin
      slot_wake_gap_q <= '1;
    end else if (slot_wake_gap_q != '0) begin
      slot_wake_gap_q <= slot_wake_gap_q - 1'b1;
    end
  end

  // Space the give-back pops and count the ticks that age give-back marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      give_back_gap_q   <= '0;
      give_back_hold_q  <= '0;
      give_back_clock_q <= '0;
    end else begin
      give_back_clock_q <= give_back_clock_q + 1'b1;
      if (issue && source == SRC_GIVE_BACK) begin
        give_back_gap_q <= '1;
      end else if (give_back_gap_q != '0) begin
        give_back_gap_q <= give_back_gap_q - 1'b1;
      end
      if (issue && source == SRC_GIVE_BACK) begin
        give_back_hold_q <= '0;
      end else if (give_back_ready && give_back_hold_q != '1) begin
        give_back_hold_q <= give_back_hold_q + 1'b1;
      end
    end
  end

  assign give_back_tick = give_back_clock_q[GIVE_BACK_TICK_W+GIVE_BACK_CYCLE_W-1:GIVE_BACK_CYCLE_W];

  // ---------------------------------------------------------------------------
  // SQ slice and the op stages beside it
  // ---------------------------------------------------------------------------

  rcz_qpc_slice #(
      .ROW_W (($bits(sq_row_t))),
      .NUM_QP(NUM_QP),
      .BANKS (Banks),
      .TAG_W (4)
  ) u_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_row   ('0),
      .init_done  (slice_init_done),
      .op_valid   (op_valid),
      .op_ready   (op_ready),
      .op_qpn     (op.qpn),
      .op_tag     (op.kind),
      .mod_valid  (mod_valid),
      .mod_qpn    (mod_qpn),
      .mod_tag    (mod_tag),
      .mod_row    (mod_row),
      .mod_write  (mod_write),
      .mod_row_new(mod_row_new)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_s1_q <= '0;
      stage_s2_q <= '0;
    end else begin
      stage_s1_q <= '{valid: issue, slice: issue_slice, op: op};
      stage_s2_q <= stage_s1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= slice_init_done && pool_init_done;
    end
  end

  rcz_sq_modify #(
      .WQE_INFLIGHT(WQE_INFLIGHT)
  ) u_modify (
      .mod_valid                    (mod_valid),
      .mod_op                       (stage_s2_q.op),
      .mod_row                      (mod_row),
      .mod_write                    (mod_write),
      .mod_row_new                  (mod_row_new),
      .qpc_sched_cfg                (qpc_sched_cfg),
      .modify_pool_link_lookup      (link_lookup),
      .pool_modify_link             (link_lookup_next),
      .modify_pool_send_lookup      (send_lookup),
      .pool_modify_send_link        (send_link),
      .modify_emit_fetch_valid      (emit_fetch_valid),
      .modify_pool_lookup_slot      (lookup_slot),
      .pool_modify_lookup_state     (lookup_state),
      .pool_modify_ring_count       (ring_count),
      .pool_modify_ring_slots       (ring_slots),
      .fetch_modify_entry_free      (entry_free),
      .fetch_modify_held            (fetch_held),
      .modify_fetch_release_valid   (fetch_release_valid),
      .modify_fetch_free_valid      (fetch_free_valid),
      .modify_fetch_free_tag        (fetch_free_tag),
      .sched_modify_in_emitter      (in_emitter),
      .sched_modify_emit_holds      (emit_active && emit_qpn == stage_s2_q.op.qpn),
      .sched_modify_emit_started_end(emit_started_end),
      .sched_modify_cfg_waiting     (qpc_sched_cfg_valid && qpc_sched_cfg.qpn == stage_s2_q.op.qpn),
      .sched_modify_load_in_flight  (stage_s1_q.valid && stage_s1_q.op.kind == OPK_LOAD),
      .sched_modify_visit_empty     (!visit_pop_valid),
      .sched_modify_slot_waiters    (slot_wait_pop_valid),
      .sched_modify_tick            (give_back_tick),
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

  // ---------------------------------------------------------------------------
  // Scheduling queues, events and strobes
  // ---------------------------------------------------------------------------

  rcz_sq_lists #(
      .NUM_QP(NUM_QP)
  ) u_lists (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .modify_lists_qpn           (stage_s2_q.op.qpn),
      .modify_lists_refuse        (event_push || (stage_s2_q.valid && !stage_s2_q.slice)),
      .modify_lists_active        (active_push),
      .modify_lists_visit         (visit_push),
      .modify_lists_rewind        (rewind_push),
      .modify_lists_slot_wait     (slot_wait_push),
      .modify_lists_give_back     (give_back_push),
      .modify_lists_handover      (handover_push),
      .modify_lists_err           (err_push),
      .modify_lists_err_data      (err_data),
      .modify_lists_epoch         (epoch_valid),
      .modify_lists_epoch_data    (epoch),
      .modify_lists_epoch_reset   (row_reset),
      .modify_lists_stale         (stale),
      .sched_lists_active_pop     (issue && source == SRC_VISIT),
      .sched_lists_visit_pop      (issue && source == SRC_LOAD && !load_rewind),
      .sched_lists_rewind_pop     (issue && source == SRC_LOAD && load_rewind),
      .sched_lists_slot_pop       (issue && source == SRC_SLOT_WAKE),
      .sched_lists_give_back_pop  (issue && source == SRC_GIVE_BACK),
      .sched_lists_handover_pop   (issue && source == SRC_HANDOVER),
      .sched_lists_visit_flight   (visit_flight),
      .lists_sched_active_valid   (active_pop_valid),
      .lists_sched_active_qpn     (active_pop_qpn),
      .lists_sched_active_count   (active_count),
      .lists_sched_visit_valid    (visit_pop_valid),
      .lists_sched_visit_qpn      (visit_pop_qpn),
      .lists_sched_visit_space    (visit_push_ready),
      .lists_sched_visit_room     (visit_room),
      .lists_sched_rewind_valid   (rewind_pop_valid),
      .lists_sched_rewind_qpn     (rewind_pop_qpn),
      .lists_sched_rewind_space   (rewind_space),
      .lists_sched_slot_valid     (slot_wait_pop_valid),
      .lists_sched_slot_qpn       (slot_wait_pop_qpn),
      .lists_sched_slot_many      (slot_wait_many),
      .lists_sched_give_back_valid(give_back_pop_valid),
      .lists_sched_give_back_qpn  (give_back_pop_qpn),
      .lists_sched_handover_valid (handover_pop_valid),
      .lists_sched_handover_qpn   (handover_pop_qpn),
      .lists_sched_event_space    (event_space),
      .lists_sched_err_space      (err_space),
      .sched_csr_event_valid      (sched_csr_event_valid),
      .csr_sched_event_ready      (csr_sched_event_ready),
      .sched_csr_event            (sched_csr_event),
      .sched_qpc_err_valid        (sched_qpc_err_valid),
      .qpc_sched_err_ready        (qpc_sched_err_ready),
      .sched_qpc_err              (sched_qpc_err),
      .sched_build_epoch_valid    (sched_build_epoch_valid),
      .sched_build_epoch          (sched_build_epoch),
      .sched_csr_db_refused       (sched_csr_db_refused),
      .sched_csr_stale_event      (sched_csr_stale_event)
  );

  // ---------------------------------------------------------------------------
  // Pool, fetch, walk, segmenter and hand-over
  // ---------------------------------------------------------------------------

  rcz_sq_pool u_pool (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pool_sched_init_done    (pool_init_done),
      .pool_modify_ring_count  (ring_count),
      .pool_modify_ring_slots  (ring_slots),
      .modify_pool_take_valid  (take_valid),
      .modify_pool_take_count  (take_count),
      .modify_pool_link_valid  (link_valid),
      .modify_pool_link_slot   (link_slot),
      .modify_pool_link_next   (link_next),
      .modify_pool_link_lookup (link_lookup),
      .pool_modify_link        (link_lookup_next),
      .modify_pool_send_lookup (send_lookup),
      .pool_modify_send_link   (send_link),
      .modify_pool_lookup_slot (lookup_slot),
      .pool_modify_lookup_state(lookup_state),
      .fetch_pool_beat_valid   (beat_valid),
      .fetch_pool_beat_slot    (beat_slot),
      .fetch_pool_beat_second  (beat_second),
      .fetch_pool_beat_data    (beat_data),
      .fetch_pool_beat_error   (beat_error),
      .fetch_pool_beat_pmtu    (beat_pmtu),
      .walk_pool_valid         (walk_pool_valid),
      .walk_pool_slot          (walk_pool_slot),
      .pool_walk_ready         (pool_walk_ready),
      .pool_walk_link          (pool_walk_link),
      .emit_pool_read_slot     (emit_read_slot),
      .pool_emit_read_state    (emit_read_state),
      .pool_emit_summary       (emit_summary),
      .pool_emit_inline        (emit_inline),
      .emit_pool_slot          (emit_slot),
      .pool_emit_state         (emit_state),
      .pool_emit_link          (emit_link),
      .pool_emit_error         (emit_error)
  );

  rcz_sq_fetch u_fetch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .fetch_modify_entry_free   (entry_free),
      .modify_fetch_qpn          (stage_s2_q.op.qpn),
      .fetch_modify_held         (fetch_held),
      .modify_fetch_release_valid(fetch_release_valid),
      .modify_fetch_row_reset    (row_reset),
      .modify_fetch_free_valid   (fetch_free_valid),
      .modify_fetch_free_tag     (fetch_free_tag),
      .fetch_sched_request_space (fetch_space),
      .modify_fetch_issue_valid  (fetch_issue_valid),
      .modify_fetch_issue        (fetch_issue),
      .modify_fetch_issue_slots  (ring_slots),
      .sched_dma_wqe_req_valid   (sched_dma_wqe_req_valid),
      .dma_sched_wqe_req_ready   (dma_sched_wqe_req_ready),
      .sched_dma_wqe_req         (sched_dma_wqe_req),
      .dma_sched_wqe_beat_valid  (dma_sched_wqe_beat_valid),
      .sched_dma_wqe_beat_ready  (sched_dma_wqe_beat_ready),
      .dma_sched_wqe_beat        (dma_sched_wqe_beat),
      .fetch_pool_beat_valid     (beat_valid),
      .fetch_pool_beat_slot      (beat_slot),
      .fetch_pool_beat_second    (beat_second),
      .fetch_pool_beat_data      (beat_data),
      .fetch_pool_beat_error     (beat_error),
      .fetch_pool_beat_pmtu      (beat_pmtu),
      .fetch_sched_wake_valid    (wake_valid),
      .sched_fetch_wake_ready    (wake_ready),
      .fetch_sched_wake_qpn      (wake_qpn),
      .fetch_sched_wake_tag      (wake_tag),
      .fetch_sched_wake_error    (wake_error),
      .fetch_sched_idle          (fetch_idle)
  );

  rcz_sq_walk u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .modify_walk_push_valid(walk_push_valid),
      .modify_walk_push      (walk_push),
      .walk_sched_space      (walk_space),
      .walk_pool_valid       (walk_pool_valid),
      .walk_pool_slot        (walk_pool_slot),
      .pool_walk_ready       (pool_walk_ready),
      .pool_walk_link        (pool_walk_link),
      .walk_sched_done_valid (walk_done_valid),
      .sched_walk_done_ready (walk_done_ready),
      .walk_sched_done_qpn   (walk_done_qpn),
      .walk_sched_done_next  (walk_done_next),
      .walk_sched_idle       (walk_idle)
  );

  // Pass each progress event at s2 to the segmenter
  assign progress_s2 = stage_s2_q.valid && stage_s2_q.slice && stage_s2_q.op.kind == OPK_PROGRESS;

  rcz_sq_emit #(
      .WQE_INFLIGHT(WQE_INFLIGHT)
  ) u_emit (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg_emit_quantum            (global_cfg.drr_quantum),
      .sched_emit_slot_others      (slot_others_emit),
      .modify_emit_fetch_valid     (emit_fetch_valid),
      .modify_emit_fetch_qpn       (stage_s2_q.op.qpn),
      .modify_emit_fetch_idx       (load.row.fetch_idx),
      .sched_emit_progress_valid   (progress_s2),
      .sched_emit_progress         (progress_t'(stage_s2_q.op.data[$bits(progress_t)-1:0])),
      .modify_emit_load_valid      (load_valid),
      .modify_emit_load            (load),
      .emit_modify_load_free       (load_free),
      .emit_sched_loader_valid     (loader_valid),
      .emit_sched_loader_qpn       (loader_qpn),
      .emit_sched_active           (emit_active),
      .emit_sched_active_qpn       (emit_qpn),
      .emit_sched_started_end      (emit_started_end),
      .sched_emit_abort_valid      (qpc_sched_cfg_valid),
      .sched_emit_abort_qpn        (qpc_sched_cfg.qpn),
      .modify_emit_abort_valid     (modify_abort_valid),
      .modify_emit_abort_qpn       (stage_s2_q.op.qpn),
      .emit_pool_read_slot         (emit_read_slot),
      .pool_emit_read_state        (emit_read_state),
      .pool_emit_summary           (emit_summary),
      .pool_emit_inline            (emit_inline),
      .emit_pool_slot              (emit_slot),
      .pool_emit_state             (emit_state),
      .pool_emit_link              (emit_link),
      .pool_emit_error             (emit_error),
      .emit_sched_wb_valid         (wb_valid),
      .sched_emit_wb_ready         (wb_ready),
      .emit_sched_wb_qpn           (wb_qpn),
      .emit_sched_wb               (wb),
      .sched_build_new_valid       (sched_build_new_valid),
      .build_sched_new_ready       (build_sched_new_ready),
      .sched_build_new_desc        (sched_build_new_desc),
      .sched_build_new_stale       (sched_build_new_stale),
      .sched_build_new_reset       (sched_build_new_reset),
      .sched_build_retx_valid      (sched_build_retx_valid),
      .build_sched_retx_ready      (build_sched_retx_ready),
      .sched_build_retx_desc       (sched_build_retx_desc),
      .sched_build_retx_stale      (sched_build_retx_stale),
      .sched_build_retx_reset      (sched_build_retx_reset),
      .sched_emit_epoch_valid      (sched_build_epoch_valid),
      .sched_emit_epoch_qpn        (sched_build_epoch.qpn),
      .sched_emit_epoch            (sched_build_epoch.epoch),
      .sched_emit_epoch_reset      (sched_build_epoch.row_reset),
      .sched_dma_pay_req_valid     (sched_dma_pay_req_valid),
      .dma_sched_pay_req_ready     (dma_sched_pay_req_ready),
      .sched_dma_pay_req           (sched_dma_pay_req),
      .sched_dma_retx_pay_req_valid(sched_dma_retx_pay_req_valid),
      .dma_sched_retx_pay_req_ready(dma_sched_retx_pay_req_ready),
      .sched_dma_retx_pay_req      (sched_dma_retx_pay_req),
      .emit_flush_start_valid      (emit_start_valid),
      .flush_emit_start_ready      (emit_start_ready),
      .emit_flush_start            (emit_start),
      .emit_sched_emit_fire        (emit_fire)
  );

  rcz_sq_flush u_flush (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .modify_flush_push_valid   (flush_push_valid),
      .modify_flush_push         (flush_push),
      .flush_sched_space         (flush_space),
      .modify_flush_request_valid(request_valid),
      .modify_flush_request      (request),
      .flush_modify_request_free (request_free),
      .emit_flush_start_valid    (emit_start_valid),
      .flush_emit_start_ready    (emit_start_ready),
      .emit_flush_start          (emit_start),
      .sched_retx_start_valid    (sched_retx_start_valid),
      .retx_sched_start_ready    (retx_sched_start_ready),
      .sched_retx_start          (sched_retx_start),
      .sched_flush_reset_valid   (sched_build_epoch_valid && sched_build_epoch.row_reset),
      .sched_flush_reset_qpn     (sched_build_epoch.qpn),
      .flush_sched_idle          (flush_idle)
  );

endmodule
