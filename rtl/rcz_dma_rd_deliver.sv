// Host read reorder buffer and payload delivery

module rcz_dma_rd_deliver
  import rcz_pkg::*;
  import rcz_tx_pkg::READY_BEATS_W;
#(
    parameter int ORDER_DEPTH = 16,
    parameter int OUT_DEPTH   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic issue_deliver_push_valid,
    input logic [1:0] issue_deliver_push_client,
    input logic [$clog2(RD_IDS)-1:0] issue_deliver_push_id,
    input logic [6:0] issue_deliver_push_beats,
    input logic issue_deliver_push_last,
    input logic [RD_TAG_W-1:0] issue_deliver_push_tag,
    input logic [5:0] issue_deliver_push_beat_index,
    input logic [6:0] issue_deliver_grant_beats,
    output logic [2:0] deliver_issue_order_ready,
    output logic [2:0][$clog2(ORDER_DEPTH)-1:0] deliver_table_order_slot,
    output logic [2:0][$clog2(ROB_BYTES/BEAT_BYTES)-1:0] deliver_table_order_position,
    input logic table_deliver_write_valid,
    input logic [1:0] table_deliver_write_client,
    input logic [$clog2(ROB_BYTES/BEAT_BYTES)-1:0] table_deliver_write_position,
    input logic table_deliver_write_error,
    input data_t table_deliver_write_data,
    input logic table_deliver_done_valid,
    input logic [1:0] table_deliver_done_client,
    input logic [$clog2(ORDER_DEPTH)-1:0] table_deliver_done_slot,
    input logic table_deliver_start_valid,
    input logic [1:0] table_deliver_start_client,
    input logic [$clog2(ORDER_DEPTH)-1:0] table_deliver_start_slot,
    input logic [RD_IDS-1:0][5:0] table_deliver_received,
    output logic deliver_issue_rob_release,
    output logic [2:0] deliver_client_beat_valid,
    input logic [2:0] client_deliver_beat_ready,
    output dma_rd_beat_t [2:0] deliver_client_beat,
    output logic [2:0][READY_BEATS_W-1:0] deliver_client_ready_beats
);

  localparam int Clients = 3;
  localparam int IdWidth = $clog2(RD_IDS);
  localparam int RobBeats = ROB_BYTES / BEAT_BYTES;
  localparam int SlotWidth = $clog2(RobBeats);
  localparam int OrderWidth = $clog2(ORDER_DEPTH);
  localparam int OrderCountWidth = $clog2(ORDER_DEPTH + 1);
  localparam int OutCountWidth = $clog2(OUT_DEPTH + 1);
  // One slot map region per client, and a fourth left unused so every address decodes
  localparam int MapDepth = 4 * RobBeats;
  localparam int BeatWidth = $bits(dma_rd_beat_t);
  localparam int CountedWidth = SlotWidth + 1;
  localparam int ReadyBeatsMax = (1 << READY_BEATS_W) - 1;
  // Cycles from a pick to its beat at the consumer port
  localparam int PickLatency = 3;

  // Check parameters
  if (ORDER_DEPTH < 2 || (ORDER_DEPTH & (ORDER_DEPTH - 1)) != 0) begin : g_bad_order
    $error("ORDER_DEPTH must be a power of two of at least 2");
  end
  if (OUT_DEPTH < 4) begin : g_bad_out
    $error("OUT_DEPTH below 4 cannot deliver one beat per cycle");
  end

  // Issued-order queue entry of one burst
  typedef struct packed {
    logic [IdWidth-1:0]  id;
    logic [5:0]          beats_m1;
    logic                last;
    logic [RD_TAG_W-1:0] tag;
    logic [5:0]          beat_index;
  } order_entry_t;

  // Issued-order queues
  order_entry_t                                          order_entry_q      [Clients] [ORDER_DEPTH];
  logic         [    ORDER_DEPTH-1:0]                    order_done_q       [Clients];
  logic         [    ORDER_DEPTH-1:0]                    order_whole_q      [Clients];
  logic         [    ORDER_DEPTH-1:0]                    order_open_q       [Clients];
  logic         [    ORDER_DEPTH-1:0]                    order_started_q    [Clients];
  logic         [    ORDER_DEPTH-1:0]                    order_wait_q       [Clients];
  logic         [     OrderWidth-1:0]                    order_release_q    [Clients] [ORDER_DEPTH];
  logic         [    ORDER_DEPTH-1:0]                    order_free         [Clients];
  logic         [                6:0]                    order_need_q       [Clients] [ORDER_DEPTH];
  logic         [                6:0]                    request_cycles_q   [Clients];
  logic         [                6:0]                    request_beats_q    [Clients];
  logic         [                6:0]                    request_issued_q   [Clients];
  logic         [     OrderWidth-1:0]                    request_first_q    [Clients];
  logic         [        Clients-1:0]                    early_release;
  logic         [     OrderWidth-1:0]                    early_release_slot [Clients];
  logic         [     OrderWidth-1:0]                    order_head_q       [Clients];
  logic         [     OrderWidth-1:0]                    order_tail_q       [Clients];
  logic         [OrderCountWidth-1:0]                    order_count_q      [Clients];
  logic         [      SlotWidth-1:0]                    write_position_q   [Clients];

  // Stage d0, the client pick
  order_entry_t                                          head_entry         [Clients];
  logic         [                3:0]                    head_ready;
  logic         [                3:0]                    pick_urgent;
  logic         [                3:0]                    pick_candidate;
  logic         [        Clients-1:0]                    drawn_q;
  logic         [                3:0]                    drawn_wide;
  logic                                                  stream_valid_q;
  logic         [                1:0]                    stream_client_q;
  logic                                                  stream_held;
  logic         [                3:0]                    pick_stream;
  logic         [                5:0]                    beat_q             [Clients];
  logic         [      SlotWidth-1:0]                    read_position_q    [Clients];
  logic         [  OutCountWidth-1:0]                    out_used_q         [Clients];
  logic         [                1:0]                    pick_pointer_q;
  logic                                                  pick_valid_d0;
  logic         [                1:0]                    pick_client_d0;
  logic                                                  pick_burst_end_d0;
  logic         [                5:0]                    pick_beats_m1_d0;
  logic                                                  pick_last_d0;
  logic         [       RD_TAG_W-1:0]                    pick_tag_d0;
  logic         [                5:0]                    pick_beat_index_d0;
  logic         [                5:0]                    pick_beat_d0;
  logic         [      SlotWidth-1:0]                    pick_position_d0;
  logic         [        Clients-1:0]                    pop_fire;

  // Stage d1, the data read
  logic                                                  valid_d1_q;
  logic         [                1:0]                    client_d1_q;
  logic                                                  last_d1_q;
  logic         [       RD_TAG_W-1:0]                    tag_d1_q;
  logic         [                5:0]                    beat_index_d1_q;
  logic         [        SlotWidth:0]                    map_rd_data;
  logic                                                  error_d1;
  logic         [        Clients-1:0]                    error_sticky_q;

  // Stage d2, the output push
  logic                                                  valid_d2_q;
  logic         [                1:0]                    client_d2_q;
  dma_rd_beat_t                                          beat_d2;
  logic                                                  last_d2_q;
  logic         [       RD_TAG_W-1:0]                    tag_d2_q;
  logic         [                5:0]                    beat_index_d2_q;
  logic                                                  error_d2_q;
  data_t                                                 rob_rd_data;

  // Buffer slots
  logic         [        SlotWidth:0]                    fresh_q;
  logic                                                  fresh_left;
  logic         [      SlotWidth-1:0]                    write_slot;
  logic         [      SlotWidth-1:0]                    free_pop_data;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                  free_pop_valid;
  logic                                                  free_push_ready;
  logic         [        SlotWidth:0]                    free_count;
  logic         [        Clients-1:0]                    out_push_ready;
  logic         [        Clients-1:0][OutCountWidth-1:0] out_count;
  logic         [        Clients-1:0][ CountedWidth-1:0] ready_counted;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept bursts into the issued-order queues
  always_comb begin
    for (int client = 0; client < Clients; client++) begin
      deliver_issue_order_ready[client] = order_count_q[client] != OrderCountWidth'(ORDER_DEPTH);
      deliver_table_order_slot[client] = order_tail_q[client];
      deliver_table_order_position[client] = write_position_q[client];
    end
  end

  for (genvar client = 0; client < Clients; client++) begin : g_order
    logic push;

    assign push = issue_deliver_push_valid && issue_deliver_push_client == 2'(client);

    always_ff @(posedge clk) begin
      if (push) begin
        order_entry_q[client][order_tail_q[client]] <= '{
            id: issue_deliver_push_id,
            beats_m1: 6'(issue_deliver_push_beats - 7'd1),
            last: issue_deliver_push_last,
            tag: issue_deliver_push_tag,
            beat_index: issue_deliver_push_beat_index
        };
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_tail_q[client] <= '0;
        write_position_q[client] <= '0;
      end else if (push) begin
        order_tail_q[client] <= order_tail_q[client] + 1'b1;
        write_position_q[client] <= write_position_q[client] + SlotWidth'(issue_deliver_push_beats);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_head_q[client] <= '0;
      end else if (pop_fire[client]) begin
        order_head_q[client] <= order_head_q[client] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_count_q[client] <= '0;
      end else if (push != pop_fire[client]) begin
        order_count_q[client] <= push ? order_count_q[client] + 1'b1 : order_count_q[client] - 1'b1;
      end
    end

    // Mark bursts whose last beat has arrived
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_done_q[client] <= '0;
      end else begin
        for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
          if (push && order_tail_q[client] == OrderWidth'(slot)) begin
            order_done_q[client][slot] <= 1'b0;
          end else if (table_deliver_done_valid && table_deliver_done_client == 2'(client) &&
                       table_deliver_done_slot == OrderWidth'(slot)) begin
            order_done_q[client][slot] <= 1'b1;
          end
        end
      end
    end

    // Mark the bursts of a request once its last burst is issued
    // A request whose later bursts still wait for buffer space is neither counted nor read out,
    // because its beats could not follow on consecutive cycles.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_whole_q[client] <= '0;
        order_open_q[client]  <= '0;
      end else if (issue_deliver_push_valid && issue_deliver_push_client == 2'(client)) begin
        for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
          if (order_tail_q[client] == OrderWidth'(slot)) begin
            order_whole_q[client][slot] <= issue_deliver_push_last;
          end else if (issue_deliver_push_last && order_open_q[client][slot]) begin
            order_whole_q[client][slot] <= 1'b1;
          end
        end
        if (issue_deliver_push_last) begin
          order_open_q[client] <= '0;
        end else begin
          order_open_q[client] <= order_open_q[client] | (ORDER_DEPTH'(1) << order_tail_q[client]);
        end
      end
    end

    // Time each later burst of a request against the beats issued before it
    // The read data channel returns one beat per cycle at best, so a later burst arrives no
    // sooner than the request's first burst plus the cycles since it was issued, or plus the
    // beats of every burst issued in between, of any client. When that exceeds the request's
    // own beats before the burst, it returns after a gap, and the earlier bursts wait until it
    // starts to arrive, or until enough of the first burst has arrived to cover the gap.
    logic [7:0] request_waited;
    logic [7:0] request_elapsed;
    logic       request_late;
    logic [8:0] request_gap;
    logic [6:0] request_need;

    assign request_waited = 8'(request_cycles_q[client]) + 8'd1;
    assign request_elapsed = (request_waited > 8'(request_issued_q[client])) ? request_waited :
        8'(request_issued_q[client]);
    assign request_late = push && order_open_q[client] != '0 &&
        request_elapsed > 8'(request_beats_q[client]);
    assign request_gap = 9'(request_elapsed) + 9'd1 - 9'(request_beats_q[client]);
    assign request_need = (request_gap > 9'd127) ? '1 : request_gap[6:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_cycles_q[client] <= '0;
        request_beats_q[client]  <= '0;
        request_issued_q[client] <= '0;
        request_first_q[client]  <= '0;
      end else if (push && order_open_q[client] == '0) begin
        request_cycles_q[client] <= '0;
        request_beats_q[client]  <= issue_deliver_push_beats;
        request_issued_q[client] <= issue_deliver_push_beats;
        request_first_q[client]  <= order_tail_q[client];
      end else begin
        if (request_cycles_q[client] != '1) begin
          request_cycles_q[client] <= request_cycles_q[client] + 1'b1;
        end
        if (8'(request_issued_q[client]) + 8'(issue_deliver_grant_beats) > 8'd127) begin
          request_issued_q[client] <= '1;
        end else begin
          request_issued_q[client] <= request_issued_q[client] + issue_deliver_grant_beats;
        end
        if (push) begin
          request_beats_q[client] <= request_beats_q[client] + issue_deliver_push_beats;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_wait_q[client] <= '0;
        order_started_q[client] <= '0;
      end else begin
        for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
          if (push && order_tail_q[client] == OrderWidth'(slot)) begin
            order_wait_q[client][slot] <= 1'b0;
            order_started_q[client][slot] <= 1'b0;
          end else begin
            if (request_late && order_open_q[client][slot]) begin
              order_wait_q[client][slot] <= 1'b1;
            end else if (early_release[client] &&
                         order_release_q[client][slot] == early_release_slot[client]) begin
              order_wait_q[client][slot] <= 1'b0;
            end
            if (table_deliver_start_valid && table_deliver_start_client == 2'(client) &&
                table_deliver_start_slot == OrderWidth'(slot)) begin
              order_started_q[client][slot] <= 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
        if (request_late && order_open_q[client][slot]) begin
          order_release_q[client][slot] <= order_tail_q[client];
        end
      end
    end

    // Keep the beats the first burst must hold, the largest gap of the request
    always_ff @(posedge clk) begin
      for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
        if (push && order_tail_q[client] == OrderWidth'(slot)) begin
          order_need_q[client][slot] <= (order_open_q[client] == '0) ? '0 : '1;
        end else if (request_late && request_first_q[client] == OrderWidth'(slot) &&
                     request_need > order_need_q[client][slot]) begin
          order_need_q[client][slot] <= request_need;
        end
      end
    end

    // A burst is free to count and read out once its request is whole and on time
    always_comb begin
      for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
        order_free[client][slot] = order_whole_q[client][slot] &&
            (!order_wait_q[client][slot] ||
             order_started_q[client][order_release_q[client][slot]]);
      end
    end

    // Check the head burst for its next beat and for output space
    assign head_entry[client] = order_entry_q[client][order_head_q[client]];
    assign head_ready[client] = (order_count_q[client] != '0) &&
        order_free[client][order_head_q[client]] &&
        (order_done_q[client][order_head_q[client]] ||
         (table_deliver_received[head_entry[client].id] > beat_q[client])) &&
        (out_used_q[client] < OutCountWidth'(OUT_DEPTH));
    assign pop_fire[client] = pick_valid_d0 && pick_client_d0 == 2'(client) && pick_burst_end_d0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q[client] <= '0;
        read_position_q[client] <= '0;
      end else if (pick_valid_d0 && pick_client_d0 == 2'(client)) begin
        beat_q[client] <= pick_burst_end_d0 ? 6'd0 : beat_q[client] + 1'b1;
        read_position_q[client] <= read_position_q[client] + 1'b1;
      end
    end

    // Count beats between the pick and the consumer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_used_q[client] <= '0;
      end else begin
        out_used_q[client] <= out_used_q[client] +
            OutCountWidth'(pick_valid_d0 && pick_client_d0 == 2'(client)) -
            OutCountWidth'(deliver_client_beat_valid[client] && client_deliver_beat_ready[client]);
      end
    end
  end

  // Step through the clients in a ring
  function automatic logic [1:0] client_after(input logic [1:0] client, input int offset);
    int sum;
    sum = int'(client) + offset;
    return 2'((sum >= Clients) ? sum - Clients : sum);
  endfunction

  // Pad the ready vector to the two-bit index
  assign head_ready[3] = 1'b0;

  // Serve a client whose consumer took a beat last cycle first
  // A drained client that misses its pick leaves a gap at its port three cycles later, which
  // would break the ready count it has shown.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drawn_q <= '0;
    end else begin
      drawn_q <= deliver_client_beat_valid & client_deliver_beat_ready;
    end
  end

  assign pick_urgent = head_ready & {1'b0, drawn_q};

  // Keep the buffer read on the client that has taken beats the longest
  // A frame takes a beat in every cycle on the strength of the ready count it started on. A
  // second client that starts to take beside it, such as a skid buffer filling, gets only the
  // picks the frame cannot use, so the frame never sees a gap.
  assign drawn_wide = {1'b0, drawn_q};
  assign stream_held = stream_valid_q && drawn_wide[stream_client_q];
  assign pick_stream = stream_held ? (head_ready & (4'b0001 << stream_client_q)) : '0;
  assign pick_candidate = (pick_stream != '0) ? pick_stream :
      (pick_urgent != '0) ? pick_urgent : head_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q  <= 1'b0;
      stream_client_q <= '0;
    end else if (!stream_held) begin
      stream_valid_q  <= pick_valid_d0 && drawn_wide[pick_client_d0];
      stream_client_q <= pick_client_d0;
    end
  end

  // Pick clients in turn
  always_comb begin
    pick_valid_d0  = 1'b0;
    pick_client_d0 = pick_pointer_q;
    for (int offset = Clients - 1; offset >= 0; offset--) begin
      if (pick_candidate[client_after(pick_pointer_q, offset)]) begin
        pick_valid_d0  = 1'b1;
        pick_client_d0 = client_after(pick_pointer_q, offset);
      end
    end
  end

  // Select the picked client's head burst
  always_comb begin
    pick_beats_m1_d0 = '0;
    pick_last_d0 = 1'b0;
    pick_tag_d0 = '0;
    pick_beat_index_d0 = '0;
    pick_beat_d0 = '0;
    pick_position_d0 = '0;
    for (int client = 0; client < Clients; client++) begin
      if (pick_client_d0 == 2'(client)) begin
        pick_beats_m1_d0 = head_entry[client].beats_m1;
        pick_last_d0 = head_entry[client].last;
        pick_tag_d0 = head_entry[client].tag;
        pick_beat_index_d0 = head_entry[client].beat_index;
        pick_beat_d0 = beat_q[client];
        pick_position_d0 = read_position_q[client];
      end
    end
  end

  assign pick_burst_end_d0 = pick_beat_d0 == pick_beats_m1_d0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_pointer_q <= '0;
    end else if (pick_valid_d0) begin
      pick_pointer_q <= client_after(pick_client_d0, 1);
    end
  end

  // Read the slot map of the picked beat
  // A beat is picked a cycle after its map entry is written at the earliest, so the map read
  // never meets the write of the same entry.
  rcz_ram_1r1w #(
      .WIDTH(SlotWidth + 1),
      .DEPTH(MapDepth),
      .HOLD (1'b0)
  ) u_slot_map (
      .clk    (clk),
      .rd_en  (pick_valid_d0),
      .rd_addr({pick_client_d0, pick_position_d0}),
      .rd_data(map_rd_data),
      .wr_en  (table_deliver_write_valid),
      .wr_addr({table_deliver_write_client, table_deliver_write_position}),
      .wr_data({table_deliver_write_error, write_slot})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1_q <= 1'b0;
    end else begin
      valid_d1_q <= pick_valid_d0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_d0) begin
      client_d1_q     <= pick_client_d0;
      last_d1_q       <= pick_burst_end_d0 && pick_last_d0;
      tag_d1_q        <= pick_tag_d0;
      beat_index_d1_q <= pick_beat_index_d0 + pick_beat_d0;
    end
  end

  // Carry an error to the end of its request
  always_comb begin
    error_d1 = map_rd_data[SlotWidth];
    for (int client = 0; client < Clients; client++) begin
      if (client_d1_q == 2'(client) && error_sticky_q[client]) begin
        error_d1 = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_sticky_q <= '0;
    end else if (valid_d1_q) begin
      for (int client = 0; client < Clients; client++) begin
        if (client_d1_q == 2'(client)) begin
          error_sticky_q[client] <= error_d1 && !last_d1_q;
        end
      end
    end
  end

  // Read the beat and free its slot
  // A freed slot is written again no earlier than the next cycle, after this read.
  rcz_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RobBeats),
      .HOLD (1'b0)
  ) u_rob (
      .clk    (clk),
      .rd_en  (valid_d1_q),
      .rd_addr(map_rd_data[SlotWidth-1:0]),
      .rd_data(rob_rd_data),
      .wr_en  (table_deliver_write_valid),
      .wr_addr(write_slot),
      .wr_data(table_deliver_write_data)
  );

  assign deliver_issue_rob_release = valid_d1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2_q <= 1'b0;
    end else begin
      valid_d2_q <= valid_d1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d1_q) begin
      client_d2_q     <= client_d1_q;
      last_d2_q       <= last_d1_q;
      tag_d2_q        <= tag_d1_q;
      beat_index_d2_q <= beat_index_d1_q;
      error_d2_q      <= error_d1;
    end
  end

  // Hand out never-used slots first, then freed ones
  assign fresh_left = !fresh_q[SlotWidth];
  assign write_slot = fresh_left ? fresh_q[SlotWidth-1:0] : free_pop_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (table_deliver_write_valid && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  rcz_fifo #(
      .WIDTH(SlotWidth),
      .DEPTH(RobBeats)
  ) u_free_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_d1_q),
      .push_ready(free_push_ready),
      .push_data (map_rd_data[SlotWidth-1:0]),
      .pop_valid (free_pop_valid),
      .pop_ready (table_deliver_write_valid && !fresh_left),
      .pop_data  (free_pop_data),
      .count     (free_count)
  );

  // Queue beats for each consumer
  assign beat_d2 = '{
          data: rob_rd_data,
          tag: tag_d2_q,
          beat: beat_index_d2_q,
          last: last_d2_q,
          error: error_d2_q
      };

  for (genvar client = 0; client < Clients; client++) begin : g_out
    rcz_fifo #(
        .WIDTH(BeatWidth),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(valid_d2_q && client_d2_q == 2'(client)),
        .push_ready(out_push_ready[client]),
        .push_data (beat_d2),
        .pop_valid (deliver_client_beat_valid[client]),
        .pop_ready (client_deliver_beat_ready[client]),
        .pop_data  (deliver_client_beat[client]),
        .count     (out_count[client])
    );
  end

  // Count the beats each consumer can take on consecutive cycles
  // A boundary walks the issued-order queue, one burst per cycle, and counts each beat once it
  // has arrived with every beat before it. The pick sees an arrival in the same cycle as the
  // boundary, and the boundary passes a burst no later than the pick, so the count always
  // covers the beats picked but not yet taken.
  for (genvar client = 0; client < Clients; client++) begin : g_ready
    logic                     push;
    logic                     pick;
    logic                     take;
    logic [   OrderWidth-1:0] bound_slot_q;
    logic                     bound_valid_q;
    logic [      IdWidth-1:0] bound_id_q;
    logic [              6:0] bound_beats_q;
    logic [              5:0] bound_counted_q;
    logic                     bound_whole;
    logic                     bound_finished;
    logic                     bound_done;
    logic [              6:0] bound_arrived;
    logic [              6:0] bound_gain;
    logic [   OrderWidth-1:0] next_slot;
    logic                     next_stored;
    logic [ CountedWidth-1:0] counted_q;
    logic [ CountedWidth-1:0] counted_next;
    logic [READY_BEATS_W-1:0] counted_capped;
    logic [OutCountWidth-1:0] out_next;
    logic                     own_d2_next;
    logic [OutCountWidth-1:0] used_kept;
    logic [READY_BEATS_W-1:0] shown_without_pick;
    logic [READY_BEATS_W-1:0] shown_with_pick;
    logic                     primed_without_pick;
    logic                     primed_with_pick;
    logic [READY_BEATS_W-1:0] ready_beats_q;

    assign push = issue_deliver_push_valid && issue_deliver_push_client == 2'(client);
    assign pick = pick_valid_d0 && pick_client_d0 == 2'(client);
    assign take = deliver_client_beat_valid[client] && client_deliver_beat_ready[client];

    // Take arrivals of the boundary burst
    // The received count of an ID is read only while its burst is open, because a finished
    // burst frees its ID for reuse.
    assign bound_whole = bound_valid_q && order_free[client][bound_slot_q];
    assign bound_finished = bound_valid_q && order_done_q[client][bound_slot_q];
    assign bound_done = bound_whole && bound_finished;
    assign bound_arrived = bound_finished ? bound_beats_q : 7'(table_deliver_received[bound_id_q]);
    assign bound_gain = bound_whole ? bound_arrived - 7'(bound_counted_q) : '0;

    // Release a waiting request once its first burst holds enough beats to cover the gap
    assign early_release[client] = bound_valid_q && order_whole_q[client][bound_slot_q] &&
        order_wait_q[client][bound_slot_q] &&
        !order_started_q[client][order_release_q[client][bound_slot_q]] &&
        bound_arrived >= order_need_q[client][bound_slot_q];
    assign early_release_slot[client] = order_release_q[client][bound_slot_q];

    // Move to the next burst once every beat has arrived
    assign next_slot = bound_slot_q + 1'b1;
    assign next_stored = next_slot != order_tail_q[client];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bound_slot_q <= '0;
        bound_valid_q <= 1'b0;
        bound_counted_q <= '0;
      end else if (bound_done) begin
        bound_slot_q <= next_slot;
        bound_valid_q <= next_stored || push;
        bound_counted_q <= '0;
      end else if (bound_valid_q) begin
        if (bound_whole) begin
          bound_counted_q <= 6'(bound_arrived);
        end
      end else if (push) begin
        bound_valid_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (bound_done && next_stored) begin
        bound_id_q <= order_entry_q[client][next_slot].id;
        bound_beats_q <= 7'(order_entry_q[client][next_slot].beats_m1) + 7'd1;
      end else if ((bound_done || !bound_valid_q) && push) begin
        bound_id_q <= issue_deliver_push_id;
        bound_beats_q <= issue_deliver_push_beats;
      end
    end

    // Keep counted beats not yet taken
    assign counted_next = counted_q + CountedWidth'(bound_gain) - CountedWidth'(take);
    assign counted_capped = (counted_next > CountedWidth'(ReadyBeatsMax)) ?
        READY_BEATS_W'(ReadyBeatsMax) : READY_BEATS_W'(counted_next);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counted_q <= '0;
      end else begin
        counted_q <= counted_next;
      end
    end

    // Show counted beats behind the output only while picks can keep up with the consumer
    // A beat picked now reaches the port after PickLatency cycles. With fewer beats between the
    // pick and the consumer, or exactly that many while the consumer is idle and another
    // drained client may take the pick, only beats already on their way are shown.
    assign out_next = out_count[client] +
        OutCountWidth'(valid_d2_q && client_d2_q == 2'(client)) - OutCountWidth'(take);
    assign own_d2_next = valid_d1_q && client_d1_q == 2'(client);
    assign used_kept = out_used_q[client] - OutCountWidth'(take);

    assign shown_without_pick = READY_BEATS_W'(out_next) +
        READY_BEATS_W'(own_d2_next && out_next != '0);
    assign shown_with_pick = shown_without_pick +
        READY_BEATS_W'(32'(out_next) + 32'(own_d2_next) >= PickLatency - 1);
    assign primed_without_pick = 32'(used_kept) > PickLatency ||
        (32'(used_kept) == PickLatency && take);
    assign primed_with_pick = 32'(used_kept) >= PickLatency ||
        (32'(used_kept) == PickLatency - 1 && take);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_beats_q <= '0;
      end else if (pick) begin
        ready_beats_q <= primed_with_pick ? counted_capped : shown_with_pick;
      end else begin
        ready_beats_q <= primed_without_pick ? counted_capped : shown_without_pick;
      end
    end

    assign deliver_client_ready_beats[client] = ready_beats_q;
    assign ready_counted[client] = counted_q;
  end

endmodule
