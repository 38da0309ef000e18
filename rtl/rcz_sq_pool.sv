// Send scheduler WQE pool

module rcz_sq_pool
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          pool_sched_init_done,
    output logic         [  RING_PTR_W:0] pool_modify_ring_count,
    output slot_t        [RING_SLOTS-1:0] pool_modify_ring_slots,
    input  logic                          modify_pool_take_valid,
    input  batch_count_t                  modify_pool_take_count,
    input  logic                          modify_pool_link_valid,
    input  slot_t                         modify_pool_link_slot,
    input  slot_t                         modify_pool_link_next,
    input  slot_t                         modify_pool_link_lookup,
    output slot_t                         pool_modify_link,
    input  slot_t                         modify_pool_send_lookup,
    output slot_t                         pool_modify_send_link,
    input  slot_t                         modify_pool_lookup_slot,
    output slot_state_e                   pool_modify_lookup_state,
    input  logic                          fetch_pool_beat_valid,
    input  slot_t                         fetch_pool_beat_slot,
    input  logic                          fetch_pool_beat_second,
    input  data_t                         fetch_pool_beat_data,
    input  logic                          fetch_pool_beat_error,
    input  pmtu_e                         fetch_pool_beat_pmtu,
    input  logic                          walk_pool_valid,
    input  slot_t                         walk_pool_slot,
    output logic                          pool_walk_ready,
    output slot_t                         pool_walk_link,
    input  slot_t                         emit_pool_read_slot,
    output slot_state_e                   pool_emit_read_state,
    output wqe_summary_t                  pool_emit_summary,
    output data_t                         pool_emit_inline,
    input  slot_t                         emit_pool_slot,
    output slot_state_e                   pool_emit_state,
    output slot_t                         pool_emit_link,
    output logic                          pool_emit_error
);


  // Slot tables
  slot_state_e state_q[POOL_SLOTS];
  slot_t link_q[POOL_SLOTS];
  logic [POOL_SLOTS-1:0] error_q;

  // Free list and its fill after reset
  logic free_push_valid;
  // The free list holds every slot at most once, so its push side never waits
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_push_ready;
  logic [COUNT_W-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t free_push_slot;
  logic free_pop_valid;
  logic free_pop_ready;
  slot_t free_pop_slot;
  logic [COUNT_W-1:0] init_slot_q;
  logic run_q;
  logic init_filling;

  // Prefetch ring
  slot_t ring_q[RING_SLOTS];
  logic [RING_PTR_W-1:0] ring_rd_q;
  logic [RING_PTR_W-1:0] ring_wr_q;
  logic [RING_PTR_W:0] ring_count_q;
  logic ring_fill;
  batch_count_t ring_take;

  // Slot state updates
  logic beat_done;
  logic collide;
  slot_state_e walk_state;
  slot_state_e beat_state;
  logic walk_push;
  logic beat_push;
  logic walk_go;

  // RAM ports
  logic summary_write_q;
  slot_t summary_slot_q;
  wqe_decode_t beat_decode_q;
  wqe_summary_t beat_summary;

  // The free list fills only from the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign init_filling = run_q && (init_slot_q != slot_count_t'(POOL_SLOTS));
  assign pool_sched_init_done = run_q && !init_filling;

  // Decide the walker and the completing beat, which may meet on one slot
  assign beat_done = fetch_pool_beat_valid && fetch_pool_beat_second;
  assign walk_state = state_q[walk_pool_slot];
  assign beat_state = state_q[fetch_pool_beat_slot];
  assign collide = walk_pool_valid && beat_done && (walk_pool_slot == fetch_pool_beat_slot);
  assign beat_push = beat_done && !collide && (beat_state == SLOT_CANCELLED);
  assign walk_push = (walk_state == SLOT_FILLED) || (collide && walk_state == SLOT_FETCHING);
  assign pool_walk_ready = !(walk_push && beat_push) && !init_filling;
  assign walk_go = walk_pool_valid && pool_walk_ready;
  assign pool_walk_link = link_q[walk_pool_slot];

  // Feed the free list
  always_comb begin
    free_push_valid = 1'b0;
    free_push_slot  = '0;
    if (init_filling) begin
      free_push_valid = 1'b1;
      free_push_slot  = slot_t'(init_slot_q);
    end else if (beat_push) begin
      free_push_valid = 1'b1;
      free_push_slot  = fetch_pool_beat_slot;
    end else if (walk_go && walk_push) begin
      free_push_valid = 1'b1;
      free_push_slot  = walk_pool_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_slot_q <= '0;
    end else if (init_filling) begin
      init_slot_q <= init_slot_q + 1'b1;
    end
  end

  rcz_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(POOL_SLOTS)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_push_valid),
      .push_ready(free_push_ready),
      .push_data (free_push_slot),
      .pop_valid (free_pop_valid),
      .pop_ready (free_pop_ready),
      .pop_data  (free_pop_slot),
      .count     (free_count)
  );

  // Refill the prefetch ring one slot per cycle
  assign ring_fill = free_pop_valid && (ring_count_q != (RING_PTR_W + 1)'(RING_SLOTS));
  assign free_pop_ready = ring_fill;
  assign ring_take = modify_pool_take_valid ? modify_pool_take_count : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_rd_q <= '0;
      ring_wr_q <= '0;
      ring_count_q <= '0;
    end else begin
      if (ring_fill) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end
      if (modify_pool_take_valid) begin
        ring_rd_q <= ring_rd_q + RING_PTR_W'(modify_pool_take_count);
      end
      if (ring_fill || modify_pool_take_valid) begin
        ring_count_q <= ring_count_q + (RING_PTR_W + 1)'(ring_fill) - (RING_PTR_W + 1)'(ring_take);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ring_fill) begin
      ring_q[ring_wr_q] <= free_pop_slot;
    end
  end

  assign pool_modify_ring_count = ring_count_q;
  for (genvar index = 0; index < RING_SLOTS; index++) begin : g_ring_out
    assign pool_modify_ring_slots[index] = ring_q[ring_rd_q+RING_PTR_W'(index)];
  end

  // Update slot states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < POOL_SLOTS; slot++) begin
        state_q[slot] <= SLOT_FREE;
      end
    end else begin
      if (ring_fill) begin
        state_q[free_pop_slot] <= SLOT_FETCHING;
      end
      if (beat_done && !collide) begin
        state_q[fetch_pool_beat_slot] <= (beat_state == SLOT_CANCELLED) ? SLOT_FREE : SLOT_FILLED;
      end
      if (walk_go) begin
        if (walk_push) begin
          state_q[walk_pool_slot] <= SLOT_FREE;
        end else if (walk_state == SLOT_FETCHING) begin
          state_q[walk_pool_slot] <= SLOT_CANCELLED;
        end
      end
    end
  end

  // Chain links: the ring links each new slot behind the previous one, and a fetch links its
  // first slot behind the QP's tail. A slot's link means nothing once it is a chain's tail,
  // but it is still reset, because a segmenter passing the tail copies it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < POOL_SLOTS; slot++) begin
        link_q[slot] <= '0;
      end
    end else begin
      if (ring_fill && ring_count_q != '0) begin
        link_q[ring_q[ring_wr_q-1'b1]] <= free_pop_slot;
      end
      if (modify_pool_link_valid) begin
        link_q[modify_pool_link_slot] <= modify_pool_link_next;
      end
    end
  end

  // Host read errors of each slot's WQE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      if (ring_fill) begin
        error_q[free_pop_slot] <= 1'b0;
      end
      if (fetch_pool_beat_valid && fetch_pool_beat_error) begin
        error_q[fetch_pool_beat_slot] <= 1'b1;
      end
    end
  end

  // Lookups
  assign pool_modify_lookup_state = state_q[modify_pool_lookup_slot];
  assign pool_modify_link = link_q[modify_pool_link_lookup];
  assign pool_modify_send_link = link_q[modify_pool_send_lookup];
  assign pool_emit_read_state = state_q[emit_pool_read_slot];
  assign pool_emit_state = state_q[emit_pool_slot];
  assign pool_emit_link = link_q[emit_pool_slot];
  assign pool_emit_error = error_q[emit_pool_slot];

  // Decode the control beat, and count its packets and store it in the next cycle, because
  // the decode and the count together are too long in front of the RAM. The slot becomes
  // FILLED only with the second beat, so no read of the summary can come before the write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_write_q <= 1'b0;
    end else begin
      summary_write_q <= fetch_pool_beat_valid && !fetch_pool_beat_second;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_pool_beat_valid && !fetch_pool_beat_second) begin
      summary_slot_q <= fetch_pool_beat_slot;
      beat_decode_q  <= decode_wqe(sq_wqe_ctrl_t'(fetch_pool_beat_data), fetch_pool_beat_pmtu);
    end
  end

  assign beat_summary = summarize(beat_decode_q);

  rcz_ram_1r1w #(
      .WIDTH($bits(wqe_summary_t)),
      .DEPTH(POOL_SLOTS)
  ) u_summary (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(emit_pool_read_slot),
      .rd_data(pool_emit_summary),
      .wr_en  (summary_write_q),
      .wr_addr(summary_slot_q),
      .wr_data(beat_summary)
  );

  rcz_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(POOL_SLOTS)
  ) u_inline (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(emit_pool_read_slot),
      .rd_data(pool_emit_inline),
      .wr_en  (beat_done),
      .wr_addr(fetch_pool_beat_slot),
      .wr_data(fetch_pool_beat_data)
  );

endmodule
