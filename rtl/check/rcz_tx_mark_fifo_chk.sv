// Stale mark FIFO checker

module rcz_tx_mark_fifo_chk
  import rcz_pkg::*;
#(
    parameter int DEPTH = 2
) (
    input logic          clk,
    // verilator lint_off SYNCASYNCNET
    // The design resets asynchronously on rst_n and the properties only use it to disable.
    input logic          rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic          push_valid,
    input logic          push_ready,
    input qpn_t          push_qpn,
    input epoch_t        push_epoch,
    input logic          push_stale,
    input logic          push_reset,
    input logic          pop_valid,
    input logic          pop_ready,
    input logic          pop_stale,
    input logic          pop_reset,
    input logic          update_valid,
    input epoch_update_t update
);

  // One queued descriptor as the marks see it
  typedef struct packed {
    qpn_t   qpn;
    epoch_t epoch;
    logic   stale;
    logic   reset;
  } entry_t;

  logic   push_fire;
  logic   pop_fire;
  logic   push_marked;
  logic   push_reset_marked;
  entry_t expected          [$];
  logic   expected_stale;
  logic   expected_reset;
  int     expected_size;

  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;
  assign push_marked = push_stale ||
      (update_valid && update.qpn == push_qpn && update.epoch != push_epoch);
  assign push_reset_marked = push_reset ||
      (update_valid && update.qpn == push_qpn && update.row_reset);

  // Mark the queue model: an update of another epoch marks its QP's entries stale, and a row
  // reset's update marks them all reset. A push enters with its own marks or the update of its
  // cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop_fire && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (update_valid) begin
        for (int index = 0; index < expected.size(); index++) begin
          entry_t entry;
          entry = expected[index];
          if (entry.qpn == update.qpn) begin
            entry.stale = entry.stale || entry.epoch != update.epoch;
            entry.reset = entry.reset || update.row_reset;
            expected.delete(index);
            expected.insert(index, entry);
          end
        end
      end
      if (push_fire) begin
        expected.push_back('{qpn: push_qpn, epoch: push_epoch, stale: push_marked,
                           reset: push_reset_marked});
      end
    end
  end

  always_comb begin
    expected_size  = expected.size();
    expected_stale = (expected_size != 0) ? expected[0].stale : 1'b0;
    expected_reset = (expected_size != 0) ? expected[0].reset : 1'b0;
  end

  mark_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) expected_size <= DEPTH);

  mark_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> expected_size != 0 && !$isunknown(
      {pop_stale, pop_reset}
  ) && pop_stale == expected_stale && pop_reset == expected_reset);

  // A mark stays while its descriptor waits at the head
  mark_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && pop_stale && !pop_ready |=> pop_valid && pop_stale);

  mark_reset_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && pop_reset && !pop_ready |=> pop_valid && pop_reset);

  cover_marked_head :
  cover property (@(posedge clk) disable iff (!rst_n) pop_fire && pop_stale);

  cover_reset_head :
  cover property (@(posedge clk) disable iff (!rst_n) pop_fire && pop_reset);

endmodule
