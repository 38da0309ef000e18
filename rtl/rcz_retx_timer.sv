// Tracker timer table and scan

module rcz_retx_timer
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         timer_init_done,
    output deadline_t    timer_emit_tick,
    input  logic         emit_timer_write,
    // QPNs stay below NUM_QP, so the bits above it go unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  qpn_t         emit_timer_qpn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  timer_entry_t emit_timer_entry,
    output logic         timer_front_valid,
    input  logic         front_timer_ready,
    output timer_event_t timer_front_event
);

  // QPs share a row so that one pass of at most 256 row reads, one every other cycle, fits in
  // half a tick
  localparam int Lanes = (NUM_QP >= 1024) ? NUM_QP / 256 : 4;
  localparam int Rows = NUM_QP / Lanes;
  localparam int RowW = $clog2(Rows);
  localparam int LaneW = $clog2(Lanes);
  localparam int PhaseW = $clog2(TIMER_TICK_CYCLES);
  localparam int EventDepth = 4;

  typedef logic [RowW-1:0] row_t;
  typedef logic [LaneW-1:0] lane_t;

  // Init sweep
  row_t                                    sweep_row_q;

  // Tick counter
  logic         [              PhaseW-1:0] phase_q;
  deadline_t                               tick_q;
  logic                                    tick_step;

  // Scan
  row_t                                    scan_row_q;
  logic                                    scan_read;
  logic                                    read_valid_q;
  row_t                                    read_row_q;
  logic         [               Lanes-1:0] expired;
  logic         [               Lanes-1:0] pending_q;
  row_t                                    pending_row_q;
  lane_t                                   push_lane;
  logic                                    push_valid;
  logic                                    push_ready;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(EventDepth+1)-1:0] event_count;
  /* verilator lint_on UNUSEDSIGNAL */
  timer_event_t                            push_event;

  // Table lanes
  timer_entry_t                            lane_rd_data  [Lanes];
  logic                                    write_any;
  row_t                                    write_row;
  lane_t                                   write_lane;
  timer_entry_t                            write_entry;

  if (Lanes * Rows != NUM_QP || Rows > 256) begin : g_bad_size
    $error("NUM_QP must be a power of two of at most 4096");
  end

  // Clear every entry after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_row_q <= '0;
      timer_init_done <= 1'b0;
    end else if (!timer_init_done) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == row_t'(Rows - 1)) begin
        timer_init_done <= 1'b1;
      end
    end
  end

  // Count scan ticks of 1,024 cycles
  assign tick_step = phase_q == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      tick_q  <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (tick_step) begin
        tick_q <= tick_q + 1'b1;
      end
    end
  end

  assign timer_emit_tick = tick_q;

  // Scan without pause, so a row comes round twice a tick. An expiry that the tracker puts off
  // behind a completion drain then fires half a tick later, within the specified bound.
  assign scan_read = timer_init_done && !read_valid_q && pending_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_row_q <= '0;
    end else if (scan_read) begin
      scan_row_q <= scan_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= scan_read;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_read) begin
      read_row_q <= scan_row_q;
    end
  end

  // Find expired entries in the row just read
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      expired[lane] = lane_rd_data[lane].armed &&
          deadline_reached(tick_q, lane_rd_data[lane].deadline);
    end
  end

  // Queue their events one per cycle; the read data holds until the next read
  always_comb begin
    push_lane = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (pending_q[lane]) push_lane = lane_t'(lane);
    end
  end

  assign push_valid = pending_q != '0;
  assign push_event = '{
          qpn: qpn_t'({pending_row_q, push_lane}),
          seq: lane_rd_data[push_lane].seq,
          rnr: lane_rd_data[push_lane].rnr
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (read_valid_q) begin
      pending_q <= expired;
    end else if (push_valid && push_ready) begin
      pending_q[push_lane] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      pending_row_q <= read_row_q;
    end
  end

  rcz_fifo #(
      .WIDTH($bits(timer_event_t)),
      .DEPTH(EventDepth)
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_event),
      .pop_valid (timer_front_valid),
      .pop_ready (front_timer_ready),
      .pop_data  (timer_front_event),
      .count     (event_count)
  );

  // Write updates, or zeros during the sweep
  assign write_any   = !timer_init_done || emit_timer_write;
  assign write_row   = timer_init_done ? emit_timer_qpn[LaneW+:RowW] : sweep_row_q;
  assign write_lane  = emit_timer_qpn[LaneW-1:0];
  assign write_entry = timer_init_done ? emit_timer_entry : '0;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    rcz_ram_1r1w #(
        .WIDTH($bits(timer_entry_t)),
        .DEPTH(Rows)
    ) u_lane_ram (
        .clk    (clk),
        .rd_en  (scan_read),
        .rd_addr(scan_row_q),
        .rd_data(lane_rd_data[lane]),
        .wr_en  (write_any && (!timer_init_done || write_lane == lane_t'(lane))),
        .wr_addr(write_row),
        .wr_data(write_entry)
    );
  end

endmodule
