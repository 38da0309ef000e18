// Context slice cover points

module rcz_tb_cover_slice (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic op_valid,
    input logic op_ready,
    input logic op_fire,
    input logic op_hit_s1,
    input logic op_hit_s2,
    input logic op_hit_s3,
    input logic op_hit_buffer,
    input logic read_fire,
    input logic same_bank_write
);

  // Forward from each stage, newest first
  cover_slice_forward_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) op_fire && op_hit_s1);

  cover_slice_forward_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) op_fire && !op_hit_s1 && op_hit_s2);

  cover_slice_forward_s3 :
  cover property (@(posedge clk) disable iff (!rst_n)
    op_fire && !op_hit_s1 && !op_hit_s2 && op_hit_s3);

  cover_slice_forward_buffer :
  cover property (@(posedge clk) disable iff (!rst_n)
    op_fire && !op_hit_s1 && !op_hit_s2 && !op_hit_s3 && op_hit_buffer);

  // Stall a read at a full write-back buffer
  cover_slice_full_buffer_stall :
  cover property (@(posedge clk) disable iff (!rst_n) init_done && op_valid && !op_ready);

  // Meet a write back on the bank a read takes
  cover_slice_same_bank_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) read_fire && same_bank_write);

endmodule

bind rcz_qpc_slice rcz_tb_cover_slice u_tb_cover_slice (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .op_valid       (op_valid),
    .op_ready       (op_ready),
    .op_fire        (op_fire),
    .op_hit_s1      (op_hit_s1),
    .op_hit_s2      (op_hit_s2),
    .op_hit_s3      (op_hit_s3),
    .op_hit_buffer  (op_hit_buffer),
    .read_fire      (read_fire),
    .same_bank_write(valid_s3 && write_s3 && (bank_s3 == op_bank))
);
