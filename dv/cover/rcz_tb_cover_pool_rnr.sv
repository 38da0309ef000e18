// Send scheduler RNR release cover point

module rcz_tb_cover_pool_rnr
  import rcz_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      progress_fire,
    input progress_t progress
);

  // Give back started WQEs on entering RNR wait
  cover_pool_rnr_release :
  cover property (@(posedge clk) disable iff (!rst_n) progress_fire && progress.rnr_wait);

endmodule

bind rcz_sq_sched rcz_tb_cover_pool_rnr u_tb_cover_pool_rnr (
    .clk          (clk),
    .rst_n        (rst_n),
    .progress_fire(retx_sched_progress_valid && sched_retx_progress_ready),
    .progress     (retx_sched_progress)
);
