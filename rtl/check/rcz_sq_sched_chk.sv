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
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          free_push_valid,
    input slot_t                         free_push_slot,
    input logic                          free_pop,
    input slot_t                         free_pop_slot,
    input logic         [  RING_PTR_W:0] ring_count,
    input logic                          walk_valid,
    input logic                          walk_ready,
    input slot_state_e                   walk_state,
    input logic                          beat_done,
    input slot_state_e                   beat_state,
    input logic                          take_valid,
    input batch_count_t                  take_count,
    input slot_t        [RING_SLOTS-1:0] ring_slots,
    input qpn_t                          take_qpn,
    input wqe_idx_t                      plan_started,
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
  logic [POOL_SLOTS-1:0] in_free_q;
  qpn_t owner_q[POOL_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_active_q <= '0;
      in_slot_wait_q <= '0;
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

  // Each QP waits at most once on the active list and the slot-wait list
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

  // A slot is freed exactly once per allocation
  free_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_push_valid && init_done |-> !in_free_q[free_push_slot]);

  ring_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= (RING_PTR_W + 1)'(RING_SLOTS));

  // A QP holds at most POOL_SLOTS/2 fetched WQEs it has not started
  fetch_cap_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid && idx_before(
      plan_started, plan_fetch_after
  ) |-> wqe_idx_t'(plan_fetch_after - plan_started) <= wqe_idx_t'(UNSTARTED_MAX));

  // Walks free only slots that hold or await a WQE; fetch returns land in slots awaiting them
  walk_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && walk_ready |-> walk_state == SLOT_FILLED || walk_state == SLOT_FETCHING);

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

endmodule
