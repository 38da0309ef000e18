// Transmit send epoch table

module rcz_tx_epoch
  import rcz_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          sched_build_epoch_valid,
    // The table keeps the epoch alone, whatever move made it
    /* verilator lint_off UNUSEDSIGNAL */
    input  epoch_update_t sched_build_epoch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          seq_epoch_check,
    input  qpn_t          seq_epoch_qpn,
    input  epoch_t        seq_epoch_epoch,
    input  logic          seq_epoch_marked,
    output logic          epoch_stale,
    output logic          epoch_fresh,
    output logic          epoch_busy
);

  localparam int AddrW = $clog2(NUM_QP);

  logic   [AddrW-1:0] sweep_q;
  logic               busy_q;
  logic               write;
  logic   [AddrW-1:0] write_addr;
  epoch_t             write_data;
  epoch_t             table_epoch;
  logic               check_q;
  qpn_t               check_qpn_q;
  epoch_t             check_epoch_q;
  logic               check_marked_q;
  logic               update_q;
  qpn_t               update_qpn_q;
  epoch_t             update_epoch_q;
  epoch_t             current;

  // Clear every row after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b1;
      sweep_q <= '0;
    end else if (busy_q) begin
      busy_q  <= sweep_q != AddrW'(NUM_QP - 1);
      sweep_q <= sweep_q + 1'b1;
    end
  end

  assign epoch_busy = busy_q;

  // Write updates, which never arrive during the sweep
  assign write = busy_q || sched_build_epoch_valid;
  assign write_addr = busy_q ? sweep_q : AddrW'(sched_build_epoch.qpn);
  assign write_data = busy_q ? '0 : sched_build_epoch.epoch;

  rcz_ram_1r1w #(
      .WIDTH(EPOCH_W),
      .DEPTH(NUM_QP),
      .HOLD (1'b0)
  ) u_table (
      .clk    (clk),
      .rd_en  (seq_epoch_check),
      .rd_addr(AddrW'(seq_epoch_qpn)),
      .rd_data(table_epoch),
      .wr_en  (write),
      .wr_addr(write_addr),
      .wr_data(write_data)
  );

  // Compare in the next cycle, taking an update of the read cycle from its register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q  <= 1'b0;
      update_q <= 1'b0;
    end else begin
      check_q  <= seq_epoch_check;
      update_q <= sched_build_epoch_valid && !busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_epoch_check) begin
      check_qpn_q    <= seq_epoch_qpn;
      check_epoch_q  <= seq_epoch_epoch;
      check_marked_q <= seq_epoch_marked;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_build_epoch_valid) begin
      update_qpn_q   <= sched_build_epoch.qpn;
      update_epoch_q <= sched_build_epoch.epoch;
    end
  end

  assign current = (update_q && update_qpn_q == check_qpn_q) ? update_epoch_q : table_epoch;
  // A marked descriptor saw its epoch move while it waited, even if the epoch has come round
  assign epoch_stale = check_q && (check_marked_q || current != check_epoch_q);
  assign epoch_fresh = check_q && !check_marked_q && current == check_epoch_q;

endmodule
