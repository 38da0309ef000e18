// Send scheduler checker

module rcz_sq_sched_chk
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
#(
    parameter int NUM_QP = 1024
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_done,
    input logic                          qpc_sched_cfg_valid,
    input logic                          sched_qpc_cfg_ready,
    input qp_cfg_t                       qpc_sched_cfg,
    input logic                          csr_sched_db_valid,
    input logic                          sched_csr_db_ready,
    input doorbell_t                     csr_sched_db,
    input logic                          sched_csr_event_valid,
    input logic                          csr_sched_event_ready,
    input async_event_t                  sched_csr_event,
    input logic                          sched_qpc_err_valid,
    input logic                          qpc_sched_err_ready,
    input qp_err_t                       sched_qpc_err,
    input logic                          sched_dma_wqe_req_valid,
    input logic                          dma_sched_wqe_req_ready,
    input dma_rd_req_t                   sched_dma_wqe_req,
    input logic                          sched_dma_pay_req_valid,
    input logic                          dma_sched_pay_req_ready,
    input dma_rd_req_t                   sched_dma_pay_req,
    input logic                          sched_dma_retx_pay_req_valid,
    input logic                          dma_sched_retx_pay_req_ready,
    input dma_rd_req_t                   sched_dma_retx_pay_req,
    input logic                          sched_build_new_valid,
    input logic                          build_sched_new_ready,
    input tx_req_desc_t                  sched_build_new_desc,
    input logic                          sched_build_retx_valid,
    input logic                          build_sched_retx_ready,
    input tx_req_desc_t                  sched_build_retx_desc,
    input logic                          sched_retx_start_valid,
    input logic                          retx_sched_start_ready,
    input wqe_start_t                    sched_retx_start,
    input logic                          retx_sched_rewind_valid,
    input logic                          sched_retx_rewind_ready,
    input rewind_t                       retx_sched_rewind,
    input logic                          retx_sched_progress_valid,
    input logic                          sched_retx_progress_ready,
    input progress_t                     retx_sched_progress,
    input logic                          mod_valid,
    input logic                          stage_valid,
    input logic                          stage_slice,
    input op_kind_e                      stage_kind,
    input logic         [           3:0] mod_tag,
    // List entries index the tables by the QPN bits below NUM_QP
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          active_push,
    input qpn_t                          active_push_qpn,
    input logic                          active_pop,
    input qpn_t                          active_pop_qpn,
    input logic                          slot_wait_push,
    input logic                          slot_wait_pop,
    input qpn_t                          slot_wait_pop_qpn,
    input logic                          give_back_push,
    input logic                          give_back_pop,
    input qpn_t                          give_back_pop_qpn,
    input logic                          handover_push,
    input logic                          handover_pop,
    input qpn_t                          handover_pop_qpn,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          free_push_valid,
    input slot_t                         free_push_slot,
    input logic                          free_pop,
    input slot_t                         free_pop_slot,
    input logic         [  RING_PTR_W:0] ring_count,
    input logic                          walk_valid,
    input logic                          walk_ready,
    input slot_state_e                   walk_state,
    input slot_t                         walk_slot,
    input qpn_t                          walk_qpn,
    input logic                          beat_done,
    input slot_state_e                   beat_state,
    input logic                          take_valid,
    input batch_count_t                  take_count,
    input slot_t        [RING_SLOTS-1:0] ring_slots,
    input logic                          fetch_issue_valid,
    input logic                          fetch_request_ready,
    input logic                          walk_push_valid,
    input logic                          walk_job_ready,
    input logic                          visit_push,
    input logic                          visit_push_ready,
    input qpn_t                          take_qpn,
    input wqe_idx_t                      plan_head,
    input wqe_idx_t                      plan_fetch_after,
    input logic                          emit_fire,
    input qpn_t                          emit_qpn,
    input slot_t                         emit_slot,
    input slot_state_e                   emit_state
);

  // The reset is read as a level by disable iff, not as a clocked input
  /* verilator lint_off SYNCASYNCNET */

  // Shadow state: list membership, free slots and slot owners
  logic [NUM_QP-1:0] in_active_q;
  logic [NUM_QP-1:0] in_slot_wait_q;
  logic [NUM_QP-1:0] in_give_back_q;
  logic [NUM_QP-1:0] in_handover_q;
  logic [POOL_SLOTS-1:0] in_free_q;
  qpn_t owner_q[POOL_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_active_q <= '0;
      in_slot_wait_q <= '0;
      in_give_back_q <= '0;
      in_handover_q <= '0;
      in_free_q <= '0;
    end else begin
      if (active_pop) begin
        in_active_q[active_pop_qpn[$clog2(NUM_QP)-1:0]] <= 1'b0;
      end
      if (active_push) begin
        in_active_q[active_push_qpn[$clog2(NUM_QP)-1:0]] <= 1'b1;
      end
      if (slot_wait_pop) begin
        in_slot_wait_q[slot_wait_pop_qpn[$clog2(NUM_QP)-1:0]] <= 1'b0;
      end
      if (slot_wait_push) begin
        in_slot_wait_q[active_push_qpn[$clog2(NUM_QP)-1:0]] <= 1'b1;
      end
      if (give_back_pop) begin
        in_give_back_q[give_back_pop_qpn[$clog2(NUM_QP)-1:0]] <= 1'b0;
      end
      if (give_back_push) begin
        in_give_back_q[active_push_qpn[$clog2(NUM_QP)-1:0]] <= 1'b1;
      end
      if (handover_pop) begin
        in_handover_q[handover_pop_qpn[$clog2(NUM_QP)-1:0]] <= 1'b0;
      end
      if (handover_push) begin
        in_handover_q[active_push_qpn[$clog2(NUM_QP)-1:0]] <= 1'b1;
      end
      if (free_pop) begin
        in_free_q[free_pop_slot] <= 1'b0;
      end
      if (free_push_valid) begin
        in_free_q[free_push_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      for (int index = 0; index < RING_SLOTS; index++) begin
        if (index < int'(take_count)) begin
          owner_q[ring_slots[index]] <= take_qpn;
        end
      end
    end
  end

  // Handshakes the scheduler drives hold their data until taken
  new_desc_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_build_new_valid && !build_sched_new_ready |=> sched_build_new_valid &&
        $stable(
      sched_build_new_desc
  ));

  retx_desc_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_build_retx_valid && !build_sched_retx_ready |=> sched_build_retx_valid &&
        $stable(
      sched_build_retx_desc
  ));

  pay_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dma_pay_req_valid && !dma_sched_pay_req_ready |=> sched_dma_pay_req_valid &&
        $stable(
      sched_dma_pay_req
  ));

  retx_pay_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dma_retx_pay_req_valid && !dma_sched_retx_pay_req_ready |=>
        sched_dma_retx_pay_req_valid && $stable(
      sched_dma_retx_pay_req
  ));

  wqe_req_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dma_wqe_req_valid && !dma_sched_wqe_req_ready |=> sched_dma_wqe_req_valid &&
        $stable(
      sched_dma_wqe_req
  ));

  start_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_retx_start_valid && !retx_sched_start_ready |=> sched_retx_start_valid &&
        $stable(
      sched_retx_start
  ));

  // A give-back request carries no WQEs
  give_back_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_retx_start_valid && sched_retx_start.give_back |->
        sched_retx_start.count == '0 && !sched_retx_start.flush && !sched_retx_start.rebind);

  event_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_csr_event_valid && !csr_sched_event_ready |=> sched_csr_event_valid &&
        $stable(
      sched_csr_event
  ));

  err_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_qpc_err_valid && !qpc_sched_err_ready |=> sched_qpc_err_valid &&
        $stable(
      sched_qpc_err
  ));

  // Handshakes into the scheduler, as the producers promise them
  cfg_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_sched_cfg_valid && !sched_qpc_cfg_ready |=> qpc_sched_cfg_valid &&
        $stable(
      qpc_sched_cfg
  ));

  doorbell_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_sched_db_valid && !sched_csr_db_ready |=> csr_sched_db_valid && $stable(
      csr_sched_db
  ));

  rewind_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    retx_sched_rewind_valid && !sched_retx_rewind_ready |=> retx_sched_rewind_valid &&
        $stable(
      retx_sched_rewind
  ));

  progress_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    retx_sched_progress_valid && !sched_retx_progress_ready |=> retx_sched_progress_valid &&
        $stable(
      retx_sched_progress
  ));

  // No port accepts a transfer before the init sweep ends
  init_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> !sched_qpc_cfg_ready && !sched_csr_db_ready && !sched_retx_rewind_ready &&
        !sched_retx_progress_ready && !sched_dma_wqe_req_valid);

  // WQE reads are whole WQEs, at most one batch, on a WQE boundary
  wqe_req_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dma_wqe_req_valid |-> sched_dma_wqe_req.addr[6:0] == 7'd0 &&
        sched_dma_wqe_req.length[6:0] == 7'd0 && sched_dma_wqe_req.length != '0 &&
        sched_dma_wqe_req.length <= pkt_len_t'(FETCH_BATCH * SQ_WQE_BYTES));

  // Payload reads never exceed one packet
  pay_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dma_pay_req_valid |-> sched_dma_pay_req.length != '0 &&
        sched_dma_pay_req.length <= pkt_len_t'(PMTU_MAX_MAX));

  // The op stages track the slice, which returns each op's kind two cycles later
  stage_track_a :
  assert property (@(posedge clk) disable iff (!rst_n) mod_valid == (stage_valid && stage_slice));

  stage_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n) mod_valid |-> mod_tag == stage_kind);

  // Each QP waits at most once on the active, slot-wait and give-back lists
  active_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_push && !(active_pop && active_pop_qpn == active_push_qpn) |->
        !in_active_q[active_push_qpn[$clog2(
      NUM_QP
  )-1:0]]);

  slot_wait_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_wait_push |-> !in_slot_wait_q[active_push_qpn[$clog2(
      NUM_QP
  )-1:0]]);

  give_back_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    give_back_push |-> !in_give_back_q[active_push_qpn[$clog2(
      NUM_QP
  )-1:0]]);

  // The hand-over list holds each QP once, so it never overflows
  handover_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    handover_push |-> !in_handover_q[active_push_qpn[$clog2(
      NUM_QP
  )-1:0]]);

  // A slot is freed exactly once per allocation
  free_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_push_valid && init_done |-> !in_free_q[free_push_slot]);

  // Fetches, walks and visits issue only into queue room reserved before their op issued, since
  // the queues drop a push they have no room for
  fetch_request_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_issue_valid |-> fetch_request_ready);

  walk_job_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) walk_push_valid |-> walk_job_ready);

  visit_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) visit_push |-> visit_push_ready);

  ring_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= (RING_PTR_W + 1)'(RING_SLOTS));

  // A fetch leaves a QP's chain at most CHAIN_MAX slots long
  fetch_cap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_valid |-> wqe_idx_t'(plan_fetch_after - plan_head) <= wqe_idx_t'(CHAIN_MAX));

  // Walks free only slots that hold or await a WQE; fetch returns land in slots awaiting them
  walk_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && walk_ready |-> walk_state == SLOT_FILLED || walk_state == SLOT_FETCHING);

  // A walk frees only slots of its own QP's chain
  walk_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && walk_ready |-> owner_q[walk_slot] == walk_qpn)
  else $error("QP %0d freed slot %0d owned by QP %0d", walk_qpn, walk_slot, owner_q[walk_slot]);

  beat_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_done |-> beat_state == SLOT_FETCHING || beat_state == SLOT_CANCELLED);

  // The segmenter sends only from filled slots of its own QP
  emit_filled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_fire |-> emit_state == SLOT_FILLED && owner_q[emit_slot] == emit_qpn)
  else
    $error(
        "QP %0d sent from slot %0d in state %0d owned by QP %0d",
        emit_qpn,
        emit_slot,
        emit_state,
        owner_q[emit_slot]
    );

  // ---------------------------------------------------------------------------
  // Post Send only in RTS and SQD, and Sends within the LSN
  // ---------------------------------------------------------------------------

  localparam int QpIndexWidth = $clog2(NUM_QP);
  localparam int RefusedDepth = 8;
  localparam int RefusedPointerWidth = $clog2(RefusedDepth);

  // The SSN is past the LSN when it lies 1 to 2^(MSN_W-1)-1 ahead of it modulo 2^MSN_W
  function automatic logic ssn_past(input msn_t ssn, input msn_t lsn);
    msn_t ahead;
    ahead = ssn - lsn;
    return ahead != '0 && ahead < msn_t'(1 << (MSN_W - 1));
  endfunction

  // The fields of progress that set the limits
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    msn_t lsn;
    wqe_idx_t oldest;
  } progress_limits_t;

  // Reference per QP, written when the op that changes it reaches the modify stage
  qp_state_e ref_state_q[NUM_QP];
  gen_t ref_gen_q[NUM_QP];
  wqe_idx_t ref_pi_q[NUM_QP];
  msn_t ref_lsn_q[NUM_QP];
  wqe_idx_t ref_oldest_q[NUM_QP];
  msn_t ref_ssn_q[NUM_QP];

  // Doorbells and progress two cycles behind their issue, as they meet the row
  logic db_s1_q;
  logic db_s2_q;
  doorbell_t db_s1_data_q;
  doorbell_t db_s2_data_q;
  logic progress_s1_q;
  logic progress_s2_q;
  progress_limits_t progress_s1_data_q;
  progress_limits_t progress_s2_data_q;
  logic cfg_apply;
  logic [QpIndexWidth-1:0] cfg_qp;
  logic [QpIndexWidth-1:0] db_qp;
  logic [QpIndexWidth-1:0] progress_qp;
  logic db_in_range;
  logic db_posting;
  logic db_refused;

  // Refusals not yet reported, oldest first
  qpn_t refused_queue_q[RefusedDepth];
  logic [RefusedPointerWidth-1:0] refused_head_q;
  logic [RefusedPointerWidth-1:0] refused_tail_q;
  logic [RefusedPointerWidth:0] refused_count_q;
  logic event_pop;

  // WQEs handed to the tracker for the QP's current generation
  logic [QpIndexWidth-1:0] start_qp;
  logic start_current;
  logic start_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_s1_q <= 1'b0;
      db_s2_q <= 1'b0;
      progress_s1_q <= 1'b0;
      progress_s2_q <= 1'b0;
    end else begin
      db_s1_q <= csr_sched_db_valid && sched_csr_db_ready;
      db_s2_q <= db_s1_q;
      progress_s1_q <= retx_sched_progress_valid && sched_retx_progress_ready;
      progress_s2_q <= progress_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    db_s1_data_q <= csr_sched_db;
    db_s2_data_q <= db_s1_data_q;
    progress_s1_data_q <= '{
        qpn: retx_sched_progress.qpn,
        gen: retx_sched_progress.gen,
        lsn: retx_sched_progress.lsn,
        oldest: retx_sched_progress.oldest_incomplete
    };
    progress_s2_data_q <= progress_s1_data_q;
  end

  assign cfg_apply = qpc_sched_cfg_valid && sched_qpc_cfg_ready;
  assign cfg_qp = qpc_sched_cfg.qpn[QpIndexWidth-1:0];
  assign db_qp = db_s2_data_q.qpn[QpIndexWidth-1:0];
  assign progress_qp = progress_s2_data_q.qpn[QpIndexWidth-1:0];
  assign db_in_range = (db_s2_data_q.qpn >= qpn_t'(2)) &&
      ({1'b0, db_s2_data_q.qpn} < (QPN_W + 1)'(NUM_QP));
  assign db_posting = db_in_range && (ref_state_q[db_qp] == QPS_RTS ||
                                      ref_state_q[db_qp] == QPS_SQD);
  assign db_refused = db_s2_q && !db_posting;

  assign start_qp = sched_retx_start.qpn[QpIndexWidth-1:0];
  assign start_current = sched_retx_start_valid && retx_sched_start_ready &&
      sched_retx_start.gen == ref_gen_q[start_qp];
  assign start_new = start_current && !sched_retx_start.flush && !sched_retx_start.rebind;

  // Apply broadcasts, posted doorbells, current progress and new starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        ref_state_q[qp] <= QPS_RST;
        ref_gen_q[qp] <= '0;
        ref_pi_q[qp] <= '0;
        ref_lsn_q[qp] <= '0;
        ref_oldest_q[qp] <= '0;
        ref_ssn_q[qp] <= '0;
      end
    end else begin
      if (start_new) begin
        ref_ssn_q[start_qp] <= ref_ssn_q[start_qp] + msn_t'(sched_retx_start.count);
      end
      if (db_s2_q && db_posting) begin
        ref_pi_q[db_qp] <= db_s2_data_q.producer_index;
      end
      if (progress_s2_q && progress_s2_data_q.gen == ref_gen_q[progress_qp]) begin
        ref_lsn_q[progress_qp] <= progress_s2_data_q.lsn;
        ref_oldest_q[progress_qp] <= progress_s2_data_q.oldest;
      end
      if (cfg_apply && qpc_sched_cfg.kind != CFG_ATTR) begin
        ref_state_q[cfg_qp] <= qpc_sched_cfg.state;
      end
      if (cfg_apply && qpc_sched_cfg.kind == CFG_ROW_RESET) begin
        ref_gen_q[cfg_qp] <= qpc_sched_cfg.gen;
        ref_pi_q[cfg_qp] <= '0;
        ref_lsn_q[cfg_qp] <= '0;
        ref_oldest_q[cfg_qp] <= '0;
        ref_ssn_q[cfg_qp] <= msn_t'(1);
      end
    end
  end

  // Queue each refusal until its event leaves
  assign event_pop = sched_csr_event_valid && csr_sched_event_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_head_q  <= '0;
      refused_tail_q  <= '0;
      refused_count_q <= '0;
    end else begin
      if (db_refused) begin
        refused_tail_q <= refused_tail_q + 1'b1;
      end
      if (event_pop) begin
        refused_head_q <= refused_head_q + 1'b1;
      end
      if (db_refused != event_pop) begin
        refused_count_q <= db_refused ? refused_count_q + 1'b1 : refused_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (db_refused) begin
      refused_queue_q[refused_tail_q] <= db_s2_data_q.qpn;
    end
  end

  // A doorbell meets its row two cycles after it is taken
  doorbell_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    db_s2_q |-> stage_valid && stage_kind == OPK_DOORBELL);

  // Every refusal is reported once, in order, and nothing else is
  refused_event_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_pop |-> refused_count_q != '0 && sched_csr_event.event_type == EV_SQ_DB_REFUSED &&
        sched_csr_event.qpn == refused_queue_q[refused_head_q])
  else
    $error(
        "event %0d for QP %0d with %0d refusals pending",
        sched_csr_event.event_type,
        sched_csr_event.qpn,
        refused_count_q
    );

  refused_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    refused_count_q < (RefusedPointerWidth + 1)'(RefusedDepth));

  // Fetches stop at the posted producer index
  fetch_posted_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> !idx_before(
      ref_pi_q[take_qpn[QpIndexWidth-1:0]], plan_fetch_after
  ))
  else
    $error(
        "QP %0d fetched up to WQE %0d at producer index %0d",
        take_qpn,
        plan_fetch_after,
        ref_pi_q[take_qpn[QpIndexWidth-1:0]]
    );

  for (genvar entry = 0; entry < WQE_PER_START; entry++) begin : g_start_entry
    // Only posted WQEs start, are rebound or flush, so a refused doorbell moved no producer
    // index
    start_posted_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      start_current && START_W'(entry) < sched_retx_start.count |-> idx_before(
        sched_retx_start.entries[entry].wqe_idx, ref_pi_q[start_qp]
    ))
    else
      $error(
          "QP %0d handed over WQE %0d at producer index %0d",
          sched_retx_start.qpn,
          sched_retx_start.entries[entry].wqe_idx,
          ref_pi_q[start_qp]
      );

    // A Send starts within the LSN, or as the credit probe with every earlier WQE complete
    lsn_gate_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      start_new && START_W'(entry) < sched_retx_start.count &&
          sched_retx_start.entries[entry].opcode == WQE_OP_SEND |->
          !ssn_past(
        ref_ssn_q[start_qp] + msn_t'(entry), ref_lsn_q[start_qp]
    ) || sched_retx_start.entries[entry].wqe_idx == ref_oldest_q[start_qp])
    else
      $error(
          "QP %0d Send SSN %0d past LSN %0d with WQE %0d incomplete",
          sched_retx_start.qpn,
          ref_ssn_q[start_qp] + msn_t'(entry),
          ref_lsn_q[start_qp],
          ref_oldest_q[start_qp]
      );
  end

endmodule
