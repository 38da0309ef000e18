// Send scheduler fetch decision

module rcz_sq_plan
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
(
    // The plan reads the fetch and send fields of the row
    /* verilator lint_off UNUSEDSIGNAL */
    input  sq_row_t                   mod_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [  RING_PTR_W:0] pool_modify_ring_count,
    input  slot_t    [RING_SLOTS-1:0] pool_modify_ring_slots,
    input  logic                      fetch_modify_entry_free,
    input  logic                      fetch_modify_held,
    input  logic                      sched_modify_slot_waiters,
    input  logic                      sched_modify_emit_holds,
    input  wqe_idx_t                  sched_modify_emit_started_end,
    output wqe_idx_t                  plan_modify_batch,
    output wqe_idx_t                  plan_modify_fetchable,
    output logic                      plan_modify_fetch_more,
    output wqe_idx_t                  plan_modify_ring_index,
    output chain_t                    plan_modify_chain
);

  wqe_idx_t fetchable;
  wqe_idx_t unstarted;
  wqe_idx_t fetch_cap;
  wqe_idx_t room;
  wqe_idx_t sqd_room;
  logic [16:0] ring_space;
  wqe_idx_t ring_index;
  wqe_idx_t batch;
  wqe_idx_t full_batch;
  wqe_idx_t send_distance;
  logic send_in_batch;
  wqe_idx_t started_live;

  always_comb begin
    fetchable = idx_before(mod_row.fetch_idx, mod_row.pi) ?
        wqe_idx_t'(mod_row.pi - mod_row.fetch_idx) : '0;
    // The segmenter's own count of started WQEs is newer while it sends from the QP
    started_live = sched_modify_emit_holds ? sched_modify_emit_started_end : mod_row.started_end;
    unstarted = idx_before(started_live, mod_row.fetch_idx) ?
        wqe_idx_t'(mod_row.fetch_idx - started_live) : '0;
    fetch_cap = sched_modify_slot_waiters ? wqe_idx_t'(FETCH_BATCH) : wqe_idx_t'(UNSTARTED_MAX);
    room = (unstarted >= fetch_cap) ? '0 : wqe_idx_t'(fetch_cap - unstarted);
    sqd_room = idx_before(mod_row.fetch_idx, started_live) ?
        wqe_idx_t'(started_live - mod_row.fetch_idx) : '0;
    if (mod_row.state == QPS_SQD && sqd_room < room) begin
      room = sqd_room;
    end
    ring_index = mod_row.fetch_idx & wqe_idx_t'((17'd1 << mod_row.sq_log_size) - 17'd1);
    ring_space = (17'd1 << mod_row.sq_log_size) - {1'b0, ring_index};

    batch = wqe_idx_t'(FETCH_BATCH);
    if (fetchable < batch) begin
      batch = fetchable;
    end
    if (room < batch) begin
      batch = room;
    end
    if (ring_space < 17'(batch)) begin
      batch = wqe_idx_t'(ring_space);
    end
    if (wqe_idx_t'(pool_modify_ring_count) < batch) begin
      batch = wqe_idx_t'(pool_modify_ring_count);
    end
    if (!fetch_modify_entry_free || fetch_modify_held) begin
      batch = '0;
    end

    // With a batch already ahead, wait for room for a whole batch so fetch entries stay full
    full_batch = wqe_idx_t'(FETCH_BATCH);
    if (fetchable < full_batch) begin
      full_batch = fetchable;
    end
    if (ring_space < 17'(full_batch)) begin
      full_batch = wqe_idx_t'(ring_space);
    end
    if (batch < full_batch && unstarted >= wqe_idx_t'(FETCH_BATCH)) begin
      batch = '0;
    end

    send_distance = wqe_idx_t'(mod_row.send_wqe - mod_row.fetch_idx);
    send_in_batch = send_distance < batch;
    plan_modify_fetch_more = (fetchable > batch) && (room > batch);
  end


  assign plan_modify_batch = batch;
  assign plan_modify_fetchable = fetchable;
  assign plan_modify_ring_index = ring_index;

  // Append the batch to the QP's chain and find the send slot in it
  always_comb begin
    plan_modify_chain.head_slot  = mod_row.head_slot;
    plan_modify_chain.head_known = mod_row.head_known;
    if (mod_row.head_wqe == mod_row.fetch_idx) begin
      plan_modify_chain.head_slot  = pool_modify_ring_slots[0];
      plan_modify_chain.head_known = 1'b1;
    end
    plan_modify_chain.tail_slot = pool_modify_ring_slots[batch[RING_PTR_W-1:0]-1'b1];
    plan_modify_chain.send_slot = mod_row.send_slot;
    plan_modify_chain.send_slot_valid = mod_row.send_slot_valid;
    plan_modify_chain.prev_slot = mod_row.prev_slot;
    if (!mod_row.send_slot_valid && send_in_batch) begin
      plan_modify_chain.send_slot = pool_modify_ring_slots[send_distance[RING_PTR_W-1:0]];
      plan_modify_chain.send_slot_valid = 1'b1;
      if (send_distance != '0) begin
        plan_modify_chain.prev_slot = pool_modify_ring_slots[send_distance[RING_PTR_W-1:0]-1'b1];
      end else begin
        plan_modify_chain.prev_slot = mod_row.tail_slot;
      end
    end
    plan_modify_chain.fetch_idx = mod_row.fetch_idx + batch;
  end

endmodule
