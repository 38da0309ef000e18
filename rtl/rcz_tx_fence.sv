// Transmit command fence

module rcz_tx_fence
  import rcz_pkg::*;
#(
    parameter int COUNT_W = 8
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    qpc_build_cfg_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind, the new state and the source decide whether the change is fenced.
    input  qp_cfg_t qpc_build_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    arb_fence_start,
    input  logic    ack_fence_take,
    input  logic    [ACK_OWED_W-1:0] ack_fence_owed,
    input  logic    ack_fence_start,
    input  logic    epoch_fence_start,
    input  logic    out_fence_end,
    output logic    fence_stop,
    output logic    fence_busy
);

  logic [COUNT_W-1:0] started_q;
  logic [COUNT_W-1:0] ended_q;
  logic [COUNT_W-1:0] mark_q;
  logic [COUNT_W-1:0] behind;
  logic               waiting_q;
  logic               arm;
  logic               frames_left;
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
  // change must start, and then leave, before the fence reports.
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

  // Arm on a command's change that stops a QP, which is taken at once
  // The broadcast reaches the builder only after the scheduler has taken it and moved the send
  // epoch on, so later frames of the QP are dropped at their start. Frames of any QP are
  // counted, which costs at most the frames already in the builder. A later command's change
  // moves both marks on, so the report covers the earlier one too.
  assign fence_stop = qpc_build_cfg.kind == CFG_ROW_RESET ||
      (qpc_build_cfg.kind == CFG_STATE &&
       (qpc_build_cfg.state == QPS_ERR || qpc_build_cfg.state == QPS_RST));
  assign arm = qpc_build_cfg_valid && fence_stop && qpc_build_cfg.by_command;
  assign behind = mark_q - ended_q;
  assign ack_behind = ack_mark_q - ack_started_q;
  assign acks_placed = ack_behind == '0 || ack_behind[COUNT_W-1];
  assign frames_left = acks_placed && (behind == '0 || behind[COUNT_W-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (arm) begin
      waiting_q <= 1'b1;
    end else if (frames_left) begin
      waiting_q <= 1'b0;
    end
  end

  assign fence_busy = waiting_q;

  // Move the frame mark on until the last response taken before the change, or still owed by
  // the responder then, has started
  // The responder's count includes a response taken in this cycle, unless it has reached zero.
  always_ff @(posedge clk) begin
    if (arm) begin
      ack_mark_q <= ack_fence_owed == '0 ? ack_taken_now : ack_taken_q + COUNT_W'(ack_fence_owed);
    end
  end

  always_ff @(posedge clk) begin
    if (arm || (waiting_q && !acks_placed)) begin
      mark_q <= started_now;
    end
  end

endmodule
