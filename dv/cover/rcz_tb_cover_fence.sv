// Read response write fence cover point

module rcz_tb_cover_fence (
    input logic clk,
    input logic rst_n,
    input logic fence_waiting
);

  // Hold a Read response behind earlier payload writes
  cover_dma_write_fence_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) fence_waiting);

endmodule

bind rcz_rresp rcz_tb_cover_fence u_tb_cover_fence (
    .clk          (clk),
    .rst_n        (rst_n),
    .fence_waiting(fence_valid_q && !fence_advance)
);
