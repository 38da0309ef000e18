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
    output logic                      plan_modify_send_before,
    output chain_t                    plan_modify_chain
);

  localparam int LowW = $bits(batch_sat_t);

  wqe_idx_t fetchable;
  wqe_idx_t unstarted;
  slot_count_t chain_used;
  slot_count_t chain_room;
  batch_sat_t wait_room;
  wqe_idx_t sqd_room;
  batch_sat_t sqd_room_sat;
  wqe_idx_t ring_mask;
  logic ring_near_end;
  logic [6:0] ring_base;
  logic [6:0] ring_space_low;
  wqe_idx_t ring_index;
  batch_sat_t fetchable_sat;
  batch_sat_t room_sat;
  batch_sat_t ring_space_sat;
  batch_sat_t ring_count_sat;
  batch_sat_t batch_small;
  batch_sat_t full_batch_sat;
  wqe_idx_t batch;
  wqe_idx_t send_distance;
  logic send_in_batch;
  wqe_idx_t started_live;
  logic [LowW:0] fetch_low_sum;
  logic [WQE_IDX_W-LowW-1:0] fetch_high_next;
  logic [LowW:0] send_low_diff;
  logic send_high_zero;

  always_comb begin
    fetchable = idx_before(mod_row.fetch_idx, mod_row.pi) ?
        wqe_idx_t'(mod_row.pi - mod_row.fetch_idx) : '0;
    // The segmenter's own count of started WQEs is newer while it sends from the QP
    started_live = sched_modify_emit_holds ? sched_modify_emit_started_end : mod_row.started_end;
    unstarted = idx_before(started_live, mod_row.fetch_idx) ?
        wqe_idx_t'(mod_row.fetch_idx - started_live) : '0;

    // Count the whole chain, completed WQEs not yet freed included, so one QP never holds
    // the last batch of the pool. While others wait for slots, fetch one batch ahead at most.
    // A chain never holds more slots than the pool, so its length fits a slot count
    chain_used = slot_count_t'(wqe_idx_t'(mod_row.fetch_idx - mod_row.head_wqe));
    chain_room = (chain_used >= slot_count_t'(CHAIN_MAX)) ? '0 :
        slot_count_t'(slot_count_t'(CHAIN_MAX) - chain_used);
    wait_room = (unstarted >= wqe_idx_t'(FETCH_BATCH)) ? '0 :
        batch_sat_t'(wqe_idx_t'(FETCH_BATCH) - unstarted);
    sqd_room = idx_before(mod_row.fetch_idx, started_live) ?
        wqe_idx_t'(started_live - mod_row.fetch_idx) : '0;

    // Saturate each limit to a few bits first, so the minimum of them is taken on short values
    room_sat = sat_batch(wqe_idx_t'(chain_room));
    if (sched_modify_slot_waiters && wait_room < room_sat) begin
      room_sat = wait_room;
    end
    sqd_room_sat = sat_batch(sqd_room);
    if (mod_row.state == QPS_SQD && sqd_room_sat < room_sat) begin
      room_sat = sqd_room_sat;
    end
    ring_mask = wqe_idx_t'((17'd1 << mod_row.sq_log_size) - 17'd1);
    ring_index = mod_row.fetch_idx & ring_mask;

    // Find the WQEs left before the SQ wraps, saturated, without a subtract on the whole index:
    // fewer than 64 are left only if every index bit from bit 6 up to the ring size is set
    ring_near_end = &(mod_row.fetch_idx[WQE_IDX_W-1:6] | ~ring_mask[WQE_IDX_W-1:6]);
    ring_base = ring_mask[6] ? 7'd64 : 7'({1'b0, ring_mask[5:0]} + 7'd1);
    ring_space_low = ring_base - {1'b0, ring_index[5:0]};
    ring_space_sat = (ring_near_end && !ring_space_low[6]) ? batch_sat_t'(ring_space_low) : '1;

    fetchable_sat = sat_batch(fetchable);
    ring_count_sat = sat_batch(wqe_idx_t'(pool_modify_ring_count));

    batch_small = batch_sat_t'(FETCH_BATCH);
    if (fetchable_sat < batch_small) begin
      batch_small = fetchable_sat;
    end
    if (room_sat < batch_small) begin
      batch_small = room_sat;
    end
    if (ring_space_sat < batch_small) begin
      batch_small = ring_space_sat;
    end
    if (ring_count_sat < batch_small) begin
      batch_small = ring_count_sat;
    end
    if (!fetch_modify_entry_free || fetch_modify_held) begin
      batch_small = '0;
    end

    // With a batch already ahead, wait for room for a whole batch so fetch entries stay full
    full_batch_sat = batch_sat_t'(FETCH_BATCH);
    if (fetchable_sat < full_batch_sat) begin
      full_batch_sat = fetchable_sat;
    end
    if (ring_space_sat < full_batch_sat) begin
      full_batch_sat = ring_space_sat;
    end
    if (batch_small < full_batch_sat && unstarted >= wqe_idx_t'(FETCH_BATCH)) begin
      batch_small = '0;
    end
    batch = wqe_idx_t'(batch_small);

    send_distance = wqe_idx_t'(mod_row.send_wqe - mod_row.fetch_idx);
    plan_modify_fetch_more = (fetchable_sat > batch_small) && (room_sat > batch_small);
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
    plan_modify_chain.fetch_idx = {
      fetch_low_sum[LowW] ? fetch_high_next : mod_row.fetch_idx[WQE_IDX_W-1:LowW],
      fetch_low_sum[LowW-1:0]
    };
  end

  // Add the batch to the fetch index with the high part stepped ahead, since only the low
  // bits wait for the batch
  assign fetch_low_sum = {1'b0, mod_row.fetch_idx[LowW-1:0]} + {1'b0, batch_small};
  assign fetch_high_next = mod_row.fetch_idx[WQE_IDX_W-1:LowW] + 1'b1;

  // Find whether the send WQE is before the fetch index after the batch. The borrow of the
  // batch reaches the sign bit only through zero high distance bits.
  assign send_low_diff = {1'b0, send_distance[LowW-1:0]} - {1'b0, batch_small};
  assign send_high_zero = send_distance[WQE_IDX_W-2:LowW] == '0;
  assign plan_modify_send_before = send_distance[WQE_IDX_W-1] ^
      (send_low_diff[LowW] && send_high_zero);
  assign send_in_batch = !send_distance[WQE_IDX_W-1] && send_high_zero && send_low_diff[LowW];

endmodule
