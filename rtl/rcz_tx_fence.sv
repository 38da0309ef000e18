// Transmit command fence

module rcz_tx_fence
  import rcz_pkg::*;
#(
    parameter int COUNT_W = 8
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    qpc_build_cfg_valid,
    output logic    build_qpc_cfg_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind and the new state decide whether the change waits.
    input  qp_cfg_t qpc_build_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    arb_fence_start,
    input  logic    ack_fence_take,
    input  logic    ack_fence_start,
    input  logic    epoch_fence_start,
    input  logic    out_fence_end,
    output logic    fence_stop
);

  logic [COUNT_W-1:0] started_q;
  logic [COUNT_W-1:0] ended_q;
  logic [COUNT_W-1:0] mark_q;
  logic [COUNT_W-1:0] behind;
  logic               waiting_q;
  logic [COUNT_W-1:0] ack_taken_q;
  logic [COUNT_W-1:0] ack_started_q;
  logic [COUNT_W-1:0] ack_mark_q;
  logic [COUNT_W-1:0] ack_behind;
  logic               acks_placed;

  logic [COUNT_W-1:0] started_now;
  logic [COUNT_W-1:0] ack_taken_now;

  // Count the frames that will reach the MAC port, in order, and the frames that have left
  // A request frame counts once its epoch check has passed, a cycle after it is granted, and a
  // frame without the check as it is granted. Stale frames are dropped before the port, so
  // the frames counted leave in the order counted.
  assign started_now = started_q + COUNT_W'(arb_fence_start) + COUNT_W'(epoch_fence_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      ended_q   <= '0;
    end else begin
      started_q <= started_now;
      ended_q   <= ended_q + COUNT_W'(out_fence_end);
    end
  end

  // Count the ACK and NAK descriptors taken in and the ones started
  // A response waits in its queue with no epoch to drop it by, so the responses taken before a
  // change must start, and then leave, before the change is taken.
  assign ack_taken_now = ack_taken_q + COUNT_W'(ack_fence_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_taken_q   <= '0;
      ack_started_q <= '0;
    end else begin
      ack_taken_q   <= ack_taken_now;
      ack_started_q <= ack_started_q + COUNT_W'(ack_fence_start);
    end
  end

  // Hold a change that stops the QP until every frame started before it has finished
  // The broadcast reaches the builder only after the scheduler has taken it and moved the send
  // epoch on, so later frames of the QP are dropped at their start. Frames of any QP are
  // counted, which costs at most the frames already in the builder.
  assign fence_stop = qpc_build_cfg.kind == CFG_ROW_RESET ||
      (qpc_build_cfg.kind == CFG_STATE &&
       (qpc_build_cfg.state == QPS_ERR || qpc_build_cfg.state == QPS_RST));
  assign behind = mark_q - ended_q;
  assign ack_behind = ack_mark_q - ack_started_q;
  assign acks_placed = ack_behind == '0 || ack_behind[COUNT_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (build_qpc_cfg_ready) begin
      waiting_q <= 1'b0;
    end else if (qpc_build_cfg_valid && fence_stop) begin
      waiting_q <= 1'b1;
    end
  end

  // Move the frame mark on until the last response taken before the change has started
  always_ff @(posedge clk) begin
    if (qpc_build_cfg_valid && fence_stop && !waiting_q) begin
      ack_mark_q <= ack_taken_now;
    end
  end

  always_ff @(posedge clk) begin
    if (qpc_build_cfg_valid && fence_stop && (!waiting_q || !acks_placed)) begin
      mark_q <= started_now;
    end
  end

  assign build_qpc_cfg_ready = qpc_build_cfg_valid &&
      (!fence_stop || (waiting_q && acks_placed && (behind == '0 || behind[COUNT_W-1])));

endmodule
