// Send queue doorbell refusal proof harness

module rcz_sq_post_proof
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
#(
    parameter int NUM_QP = 4,
    parameter int BANKS  = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             op_valid,
    input sq_op_t                           op_in,
    input qp_cfg_t                          cfg_in,
    input slot_state_e                      lookup_state,
    input slot_t                            link,
    input logic            [  RING_PTR_W:0] ring_count,
    input slot_t           [RING_SLOTS-1:0] ring_slots,
    input logic                             entry_free,
    input logic                             fetch_held,
    input logic                             in_emitter,
    input logic                             emit_holds,
    input wqe_idx_t                         emit_started_end,
    input logic                             cfg_waiting,
    input logic                             load_in_flight,
    input logic                             visit_empty,
    input logic                             slot_waiters,
    input give_back_tick_t                  tick,
    input logic                             request_free,
    input logic                             load_free,
    input logic                             active_pop,
    input logic                             visit_pop,
    input logic                             rewind_pop,
    input logic                             slot_pop,
    input logic                             give_back_pop,
    input logic                             handover_pop,
    input logic            [           1:0] visit_flight,
    input logic                             event_ready,
    input logic                             err_ready
);

  localparam int RowWidth = $bits(sq_row_t);
  localparam int KindWidth = $bits(op_kind_e);
  localparam int QpIndexWidth = $clog2(NUM_QP);

  typedef logic [QpIndexWidth-1:0] qp_index_t;

  // Slice and modify stage
  logic                                      slice_init_done;
  logic                                      op_ready;
  logic                                      op_fire;
  logic                                      valid_s1_q;
  sq_op_t                                    op_s1_q;
  sq_op_t                                    op_s2_q;
  logic                                      mod_valid;
  // The op stages carry the QPN and kind beside the slice
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [           QPN_W-1:0] mod_qpn;
  logic               [       KindWidth-1:0] mod_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [        RowWidth-1:0] mod_row;
  sq_row_t                                   row_s2;
  sq_row_t                                   row_new_s2;
  logic                                      write_s2;

  // Modify outputs outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                                     lookup_slot;
  slot_t                                     link_lookup;
  slot_t                                     send_lookup;
  logic                                      active_push;
  logic                                      visit_push;
  logic                                      rewind_push;
  logic                                      slot_wait_push;
  logic                                      give_back_push;
  logic                                      emit_fetch_valid;
  logic                                      load_valid;
  visit_load_t                               load;
  logic                                      take_valid;
  batch_count_t                              take_count;
  logic                                      link_valid;
  slot_t                                     link_slot;
  slot_t                                     link_next;
  logic                                      fetch_issue_valid;
  fetch_issue_t                              fetch_issue;
  logic                                      walk_push_valid;
  walk_pair_t                                walk_push;
  logic                                      flush_push_valid;
  flush_job_t                                flush_push;
  logic                                      request_valid;
  give_back_request_t                        request;
  logic                                      handover_push;
  logic                                      handover_valid;
  qpn_t                                      handover_qpn;
  logic                                      epoch_valid;
  epoch_t                                    epoch;
  logic                                      row_reset;
  logic                                      err_push;
  qp_err_t                                   err_data;
  logic                                      emit_abort_valid;
  logic                                      cfg_done;
  logic                                      stale;
  logic                                      active_valid;
  qpn_t                                      active_qpn;
  logic               [$clog2(NUM_QP+1)-1:0] active_count;
  logic                                      visit_valid;
  qpn_t                                      visit_qpn;
  logic                                      lists_visit_space;
  logic                                      lists_visit_room;
  logic                                      rewind_valid;
  qpn_t                                      rewind_qpn;
  logic                                      rewind_space;
  logic                                      slot_valid;
  qpn_t                                      slot_qpn;
  logic                                      slot_many;
  logic                                      give_back_valid;
  qpn_t                                      give_back_qpn;
  logic                                      err_space;
  logic                                      event_valid;
  async_event_t                              event_data;
  logic                                      qpc_err_valid;
  qp_err_t                                   qpc_err;
  logic                                      build_epoch_valid;
  epoch_update_t                             build_epoch;
  logic                                      stale_event;
  /* verilator lint_on UNUSEDSIGNAL */

  // Refusal report
  logic                                      event_push;
  logic                                      event_space;
  logic                                      db_refused;

  // Harness state starts known; the design gets a reset in the first cycle
  // verilator lint_off PROCASSINIT
  // The proof starts from this value, which formal tools take from the declaration.
  logic                                      first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  // Reference state per QP, written only by configuration and accepted doorbells
  qp_state_e                                 shadow_state       [NUM_QP];
  wqe_idx_t                                  shadow_pi          [NUM_QP];
  qp_index_t                                 qp_s2;
  // The QPN travels in the op itself
  /* verilator lint_off UNUSEDSIGNAL */
  doorbell_t                                 doorbell_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      posting_s2;
  logic                                      is_doorbell_s2;
  logic                                      is_config_s2;
  logic                                      refused_s2;
  logic                                      refused_q;
  logic                                      config_q;
  qp_index_t                                 config_qp_q;
  qp_state_e                                 config_state_q;
  qp_state_e                                 config_from_q;
  cfg_kind_e                                 config_kind_q;

  rcz_qpc_slice #(
      .ROW_W (RowWidth),
      .NUM_QP(NUM_QP),
      .BANKS (BANKS),
      .TAG_W (KindWidth)
  ) u_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_row   ('0),
      .init_done  (slice_init_done),
      .op_valid   (op_valid),
      .op_ready   (op_ready),
      .op_qpn     (op_in.qpn),
      .op_tag     (op_in.kind),
      .mod_valid  (mod_valid),
      .mod_qpn    (mod_qpn),
      .mod_tag    (mod_tag),
      .mod_row    (mod_row),
      .mod_write  (write_s2),
      .mod_row_new(row_new_s2)
  );

  // Carry the op beside the slice as the scheduler does
  assign op_fire = op_valid && op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= op_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (op_fire) begin
      op_s1_q <= op_in;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      op_s2_q <= op_s1_q;
    end
  end

  assign row_s2 = sq_row_t'(mod_row);

  rcz_sq_modify #(
      .WQE_INFLIGHT(16)
  ) u_modify (
      .mod_valid                    (mod_valid),
      .mod_op                       (op_s2_q),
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
      .sched_modify_emit_started_end(emit_started_end),
      .sched_modify_cfg_waiting     (cfg_waiting),
      .sched_modify_load_in_flight  (load_in_flight),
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
      .modify_emit_abort_valid      (emit_abort_valid),
      .modify_cfg_done              (cfg_done),
      .modify_stale                 (stale)
  );

  // Lists and event queues, which turn a refusal into the report
  rcz_sq_lists #(
      .NUM_QP(NUM_QP)
  ) u_lists (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .modify_lists_qpn           (op_s2_q.qpn),
      .modify_lists_refuse        (event_push),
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
      .sched_lists_active_pop     (active_pop),
      .sched_lists_visit_pop      (visit_pop),
      .sched_lists_rewind_pop     (rewind_pop),
      .sched_lists_slot_pop       (slot_pop),
      .sched_lists_give_back_pop  (give_back_pop),
      .sched_lists_handover_pop   (handover_pop),
      .sched_lists_visit_flight   (visit_flight),
      .lists_sched_active_valid   (active_valid),
      .lists_sched_active_qpn     (active_qpn),
      .lists_sched_active_count   (active_count),
      .lists_sched_visit_valid    (visit_valid),
      .lists_sched_visit_qpn      (visit_qpn),
      .lists_sched_visit_space    (lists_visit_space),
      .lists_sched_visit_room     (lists_visit_room),
      .lists_sched_rewind_valid   (rewind_valid),
      .lists_sched_rewind_qpn     (rewind_qpn),
      .lists_sched_rewind_space   (rewind_space),
      .lists_sched_slot_valid     (slot_valid),
      .lists_sched_slot_qpn       (slot_qpn),
      .lists_sched_slot_many      (slot_many),
      .lists_sched_give_back_valid(give_back_valid),
      .lists_sched_give_back_qpn  (give_back_qpn),
      .lists_sched_handover_valid (handover_valid),
      .lists_sched_handover_qpn   (handover_qpn),
      .lists_sched_event_space    (event_space),
      .lists_sched_err_space      (err_space),
      .sched_csr_event_valid      (event_valid),
      .csr_sched_event_ready      (event_ready),
      .sched_csr_event            (event_data),
      .sched_qpc_err_valid        (qpc_err_valid),
      .qpc_sched_err_ready        (err_ready),
      .sched_qpc_err              (qpc_err),
      .sched_build_epoch_valid    (build_epoch_valid),
      .sched_build_epoch          (build_epoch),
      .sched_csr_db_refused       (db_refused),
      .sched_csr_stale_event      (stale_event)
  );

  // Reset first, then keep ops within the QP range
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (op_valid) begin
      assume ((QPN_W + 1)'(op_in.qpn) < (QPN_W + 1)'(NUM_QP));
    end
  end

  // The context unit sends only the three broadcast kinds, and the scheduler issues a doorbell
  // only with room for its event
  always_comb begin
    assume (cfg_in.kind inside {CFG_ROW_RESET, CFG_ATTR, CFG_STATE});
    if (op_valid && op_in.kind == OPK_DOORBELL) begin
      assume (event_space);
    end
  end

  // Decode the op in the modify stage
  assign qp_s2 = qp_index_t'(op_s2_q.qpn);
  assign doorbell_s2 = doorbell_t'(op_s2_q.data[$bits(doorbell_t)-1:0]);
  assign posting_s2 = shadow_state[qp_s2] inside {QPS_RTS, QPS_SQD};
  assign is_doorbell_s2 = mod_valid && op_s2_q.kind == OPK_DOORBELL;
  assign is_config_s2 = mod_valid && op_s2_q.kind == OPK_CFG;
  assign refused_s2 = is_doorbell_s2 && !posting_s2;

  // Take the state from every broadcast, the producer index from row resets and posted doorbells
  always_ff @(posedge clk) begin
    if (!slice_init_done) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        shadow_state[qp] <= QPS_RST;
        shadow_pi[qp] <= '0;
      end
    end else if (is_config_s2) begin
      if (cfg_in.kind != CFG_ATTR) begin
        shadow_state[qp_s2] <= cfg_in.state;
      end
      if (cfg_in.kind == CFG_ROW_RESET) begin
        shadow_pi[qp_s2] <= '0;
      end
    end else if (is_doorbell_s2 && posting_s2) begin
      shadow_pi[qp_s2] <= doorbell_s2.producer_index;
    end
  end

  // Remember the last refusal and the last state change for the report and the covers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
      config_q  <= 1'b0;
    end else begin
      refused_q <= refused_s2;
      config_q  <= is_config_s2 && cfg_in.kind != CFG_ATTR;
    end
  end

  always_ff @(posedge clk) begin
    config_qp_q <= qp_s2;
    config_state_q <= cfg_in.state;
    config_from_q <= shadow_state[qp_s2];
    config_kind_q <= cfg_in.kind;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      // The row in the modify stage carries the reference state and producer index
      if (mod_valid) begin
        assert (row_s2.state == shadow_state[qp_s2]);
        assert (row_s2.pi == shadow_pi[qp_s2]);
      end

      // A doorbell outside RTS and SQD leaves the producer index and is refused
      if (refused_s2) begin
        assert (!(write_s2 && row_new_s2.pi != row_s2.pi));
        assert (event_push);
      end

      // A doorbell in RTS or SQD takes its producer index and is not refused
      if (is_doorbell_s2 && posting_s2) begin
        assert (write_s2 && row_new_s2.pi == doorbell_s2.producer_index);
        assert (!event_push);
      end

      // No other op moves the producer index or reports a refusal
      if (mod_valid && op_s2_q.kind != OPK_DOORBELL && !(is_config_s2 &&
                                                         cfg_in.kind == CFG_ROW_RESET)) begin
        assert (!(write_s2 && row_new_s2.pi != row_s2.pi));
        assert (!event_push);
      end

      // The refused strobe follows each refusal by one cycle
      assert (db_refused == refused_q);

      // Reach a refusal in RST, INIT and RTR, a second post in SQD, and a refusal in ERR right
      // behind the state change that took its QP there from RTS after a post
      cover (refused_s2 && shadow_state[qp_s2] == QPS_RST);
      cover (refused_s2 && shadow_state[qp_s2] == QPS_INIT);
      cover (refused_s2 && shadow_state[qp_s2] == QPS_RTR);
      cover (is_doorbell_s2 && posting_s2 && shadow_state[qp_s2] == QPS_SQD && row_s2.pi != '0);
      cover (refused_s2 && config_q && config_qp_q == qp_s2 && config_kind_q == CFG_STATE &&
             config_from_q == QPS_RTS && config_state_q == QPS_ERR && row_s2.pi != '0 &&
             row_s2.pi != doorbell_s2.producer_index);
    end
  end

endmodule
