// Responder modify stage over a serial row store

module rcz_resp_modify_store
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
#(
    parameter int NUM_QP = 4
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      modify_valid,
    input  resp_op_t  modify_op,
    input  req_info_t modify_info,
    input  qp_cfg_t   modify_cfg,
    input  logic      ring_epoch,
    output resp_fx_t  modify_fx,
    output logic      modify_ring_commit,
    output logic      modify_ring_squash,
    output logic      modify_flush_continue
);

  localparam int QpIndexW = $clog2(NUM_QP);

  typedef logic [QpIndexW-1:0] qp_index_t;

  // The slice proof shows the forwarded slice equal to this store: each op reads the newest
  // row of its QP, and the row is written back only where the modify stage asks
  resp_row_t rows_q  [NUM_QP];
  resp_row_t row;
  resp_row_t row_new;
  logic      write;

  assign row = rows_q[qp_index_t'(modify_op.qpn)];

  rcz_resp_modify u_modify (
      .modify_valid         (modify_valid),
      .modify_op            (modify_op),
      .modify_row           (row),
      .modify_info          (modify_info),
      .modify_cfg           (modify_cfg),
      .ring_epoch           (ring_epoch),
      .modify_row_new       (row_new),
      .modify_write         (write),
      .modify_fx            (modify_fx),
      .modify_ring_commit   (modify_ring_commit),
      .modify_ring_squash   (modify_ring_squash),
      .modify_flush_continue(modify_flush_continue)
  );

  // Write back the modified row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        rows_q[qp] <= '0;
      end
    end else if (modify_valid && write) begin
      rows_q[qp_index_t'(modify_op.qpn)] <= row_new;
    end
  end

endmodule
