// WQE pool cover points

module rcz_tb_cover_pool
  import rcz_sq_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        ring_fill,
    input logic        beat_done,
    input logic        collide,
    input slot_state_e beat_state,
    input logic        walk_go,
    input logic        walk_push,
    input slot_state_e walk_state
);

  // Take a free slot for a fetch
  cover_pool_free_to_fetching :
  cover property (@(posedge clk) disable iff (!rst_n) ring_fill);

  // Complete a fetch
  cover_pool_fetching_to_filled :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat_done && !collide && beat_state == SLOT_FETCHING);

  // Give back a filled slot
  cover_pool_filled_to_free :
  cover property (@(posedge clk) disable iff (!rst_n)
    walk_go && walk_push && walk_state == SLOT_FILLED);

  // Cancel a slot still fetching, then free it when its fetch returns
  cover_pool_fetching_to_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n)
    walk_go && !walk_push && walk_state == SLOT_FETCHING);

  cover_pool_cancelled_to_free :
  cover property (@(posedge clk) disable iff (!rst_n)
    beat_done && !collide && beat_state == SLOT_CANCELLED);

  // Meet a walker and a returning fetch on one slot
  cover_pool_walk_meets_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) walk_go && collide);

endmodule

bind rcz_sq_pool rcz_tb_cover_pool u_tb_cover_pool (
    .clk       (clk),
    .rst_n     (rst_n),
    .ring_fill (ring_fill),
    .beat_done (beat_done),
    .collide   (collide),
    .beat_state(beat_state),
    .walk_go   (walk_go),
    .walk_push (walk_push),
    .walk_state(walk_state)
);
