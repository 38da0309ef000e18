// Request descriptor FIFO with stale marks

module rcz_tx_mark_fifo
  import rcz_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int DEPTH = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                push_valid,
    output logic                                push_ready,
    input  logic          [          WIDTH-1:0] push_data,
    input  qpn_t                                push_qpn,
    input  epoch_t                              push_epoch,
    input  logic                                push_stale,
    input  logic                                push_reset,
    output logic                                pop_valid,
    input  logic                                pop_ready,
    output logic          [          WIDTH-1:0] pop_data,
    output logic                                pop_stale,
    output logic                                pop_reset,
    output logic          [$clog2(DEPTH+1)-1:0] count,
    input  logic                                update_valid,
    input  epoch_update_t                       update
);

  localparam int PointerWidth = $clog2(DEPTH);

  if (DEPTH < 2) begin : g_bad_depth
    $error("DEPTH must be at least 2");
  end

  logic                      push_fire;
  logic                      pop_fire;
  logic                      push_hit;
  logic                      push_reset_hit;
  logic   [PointerWidth-1:0] wr_ptr_q;
  logic   [PointerWidth-1:0] rd_ptr_q;
  qpn_t                      qpn_q          [DEPTH];
  epoch_t                    epoch_q        [DEPTH];
  logic   [       DEPTH-1:0] stale_q;
  logic   [       DEPTH-1:0] reset_q;

  // Step a ring pointer as the FIFO does
  function automatic logic [PointerWidth-1:0] pointer_next(input logic [PointerWidth-1:0] pointer);
    if (pointer == PointerWidth'(DEPTH - 1)) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  rcz_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Follow the FIFO's order with a ring of marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push_fire) begin
      wr_ptr_q <= pointer_next(wr_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop_fire) begin
      rd_ptr_q <= pointer_next(rd_ptr_q);
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire) begin
      qpn_q[wr_ptr_q]   <= push_qpn;
      epoch_q[wr_ptr_q] <= push_epoch;
    end
  end

  // Mark each descriptor of the updated QP built in another epoch. A mark stays until its
  // descriptor leaves, however often the epoch comes round meanwhile.
  assign push_hit = update_valid && update.qpn == push_qpn && update.epoch != push_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (push_fire && wr_ptr_q == PointerWidth'(slot)) begin
          stale_q[slot] <= push_stale || push_hit;
        end else if (update_valid && update.qpn == qpn_q[slot] &&
                     update.epoch != epoch_q[slot]) begin
          stale_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Mark each descriptor of a QP that a row reset finds, whatever its epoch. A row reset leaves
  // its QP in RST, so every descriptor queued then was built before it.
  assign push_reset_hit = update_valid && update.row_reset && update.qpn == push_qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_q <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (push_fire && wr_ptr_q == PointerWidth'(slot)) begin
          reset_q[slot] <= push_reset || push_reset_hit;
        end else if (update_valid && update.row_reset && update.qpn == qpn_q[slot]) begin
          reset_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Pointers stay below DEPTH, so the read is guarded only to keep it within the array
  assign pop_stale = ((DEPTH == (1 << PointerWidth)) || (32'(rd_ptr_q) < DEPTH)) ?
      stale_q[rd_ptr_q] : 1'b0;
  assign pop_reset = ((DEPTH == (1 << PointerWidth)) || (32'(rd_ptr_q) < DEPTH)) ?
      reset_q[rd_ptr_q] : 1'b0;

endmodule
