// Context slice checker

module rcz_qpc_slice_chk #(
    parameter int ROW_W  = 64,
    parameter int NUM_QP = 1024,
    parameter int BANKS  = 4,
    parameter int TAG_W  = 8
) (
    input logic                      clk,
    // verilator lint_off SYNCASYNCNET
    // The design resets asynchronously on rst_n and the properties only use it to disable.
    input logic                      rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [         ROW_W-1:0] init_row,
    input logic                      init_done,
    input logic                      op_valid,
    input logic                      op_ready,
    input logic [rcz_pkg::QPN_W-1:0] op_qpn,
    input logic [         TAG_W-1:0] op_tag,
    input logic                      mod_valid,
    input logic [rcz_pkg::QPN_W-1:0] mod_qpn,
    input logic [         TAG_W-1:0] mod_tag,
    input logic [         ROW_W-1:0] mod_row,
    input logic                      mod_write,
    input logic [         ROW_W-1:0] mod_row_new,
    input logic                      op_needs_read,
    input logic [         BANKS-1:0] bank_buffer_full
);

  localparam int QpAddrWidth = $clog2(NUM_QP);
  localparam int BankWidth = $clog2(BANKS);
  localparam int RowsPerBank = NUM_QP / BANKS;
  // Cycles a stalled read can wait: the three ops ahead write back, then the buffer drains
  localparam int StallBound = 4;

  logic                   op_fire;
  logic                   init_done_q;
  logic [      ROW_W-1:0] shadow       [NUM_QP];
  logic [QpAddrWidth-1:0] mod_index;
  logic [           31:0] sweep_cycles;
  logic [           31:0] stall_run;

  assign op_fire   = op_valid && op_ready;
  assign mod_index = mod_qpn[QpAddrWidth-1:0];

  // Keep a serial copy of every row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && init_done && !init_done_q) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        shadow[qp] <= init_row;
      end
    end else if (rst_n && mod_valid && mod_write) begin
      shadow[mod_index] <= mod_row_new;
    end
  end

  // Count sweep cycles and stalled cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cycles <= '0;
    end else if (!init_done) begin
      sweep_cycles <= sweep_cycles + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_run <= '0;
    end else if (init_done && op_valid && !op_ready) begin
      stall_run <= stall_run + 1'b1;
    end else begin
      stall_run <= '0;
    end
  end

  // Sweep
  init_row_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |=> init_done || $stable(
      init_row
  ));
  init_done_stays_a :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);
  init_no_ops_a :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !op_ready && !mod_valid);
  init_length_a :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_cycles <= 32'(RowsPerBank));

  // Fixed latency and order
  latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) mod_valid == $past(op_fire, 2));
  latency_fields_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_fire |-> ##2 mod_valid && mod_qpn == $past(
      op_qpn, 2
  ) && mod_tag == $past(
      op_tag, 2
  ));

  // Serial read-modify-write
  serial_rmw_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_valid && init_done_q |-> mod_row == shadow[mod_index]);

  // Stall only reads to a full buffer
  stall_cause_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !op_ready |-> op_needs_read && bank_buffer_full[op_qpn[BankWidth-1:0]]);
  stall_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) stall_run <= 32'(StallBound));

  // Never stall an op whose QP is still in flight
  for (genvar distance = 1; distance <= 3; distance++) begin : g_in_flight
    in_flight_no_stall_a :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        op_fire, distance
    ) && $past(
        op_qpn, distance
    ) == op_qpn && init_done |-> op_ready);
  end

  // Known control outputs
  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {init_done, op_ready, mod_valid}
  ));

endmodule
