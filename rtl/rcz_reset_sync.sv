// Reset synchronizer

module rcz_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic release_meta;
  logic release_sync;

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      release_meta <= 1'b0;
      release_sync <= 1'b0;
    end else begin
      release_meta <= 1'b1;
      release_sync <= release_meta;
    end
  end

  assign rst_n_sync = release_sync;

endmodule
