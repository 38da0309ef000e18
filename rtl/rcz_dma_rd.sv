// Host read DMA

module rcz_dma_rd
  import rcz_pkg::*;
  import rcz_tx_pkg::PAY_CLIENTS;
  import rcz_tx_pkg::READY_BEATS_W;
#(
    // Payload bursts stop at 32 beats, so buffer space freed by the consumer is reused sooner.
    // A 64-beat burst waits for 4 KiB of free space, which costs about 7% of the payload rate.
    parameter int PAYLOAD_BURST_BEATS = 32,
    parameter int WQE_OUT_DEPTH = 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic         [ RD_CLIENTS-1:0]                    client_dma_rd_req_valid,
    output logic         [ RD_CLIENTS-1:0]                    dma_rd_client_req_ready,
    input  dma_rd_req_t  [ RD_CLIENTS-1:0]                    client_dma_rd_req,
    output logic         [ RD_CLIENTS-1:0]                    dma_rd_client_beat_valid,
    input  logic         [ RD_CLIENTS-1:0]                    client_dma_rd_beat_ready,
    output dma_rd_beat_t [ RD_CLIENTS-1:0]                    dma_rd_client_beat,
    output logic         [PAY_CLIENTS-1:0][READY_BEATS_W-1:0] dma_rd_client_ready_beats,
    output logic                                              m_axi_arvalid,
    input  logic                                              m_axi_arready,
    output logic         [     ADDR_W-1:0]                    m_axi_araddr,
    output logic         [            3:0]                    m_axi_arid,
    output logic         [            7:0]                    m_axi_arlen,
    output logic         [            2:0]                    m_axi_arsize,
    output logic         [            1:0]                    m_axi_arburst,
    output logic         [            3:0]                    m_axi_arcache,
    output logic         [            2:0]                    m_axi_arprot,
    input  logic                                              m_axi_rvalid,
    output logic                                              m_axi_rready,
    input  data_t                                             m_axi_rdata,
    input  logic         [            3:0]                    m_axi_rid,
    input  logic         [            1:0]                    m_axi_rresp,
    input  logic                                              m_axi_rlast,
    output logic                                              dma_rd_csr_error
);

  localparam int OffsetWidth = $clog2(BEAT_BYTES);
  localparam int LineWidth = ADDR_W - OffsetWidth;
  localparam int IdWidth = $clog2(RD_IDS);
  localparam int RobBeats = ROB_BYTES / BEAT_BYTES;
  localparam int PositionWidth = $clog2(RobBeats);
  localparam int OrderDepth = 16;
  localparam int OrderWidth = $clog2(OrderDepth);
  localparam int WqeClients = 2;
  localparam int WqeBurstBeats = 64;
  localparam int RWidth = DATA_W + IdWidth + 2 + 1;
  localparam int BeatWidth = $bits(dma_rd_beat_t);

  // Check parameters
  if (PAY_CLIENTS != RD_CLIENTS - int'(RD_CLIENT_REQ_PAY)) begin : g_bad_payload_clients
    $error("the ready beat counts cover the payload clients only");
  end
  if (PAYLOAD_BURST_BEATS < 2 || PAYLOAD_BURST_BEATS > 64) begin : g_bad_burst
    $error("PAYLOAD_BURST_BEATS must be a power of two from 2 to 64");
  end
  if (WQE_OUT_DEPTH < 2) begin : g_bad_wqe_depth
    $error("WQE_OUT_DEPTH below 2 cannot take one beat per cycle");
  end

  function automatic logic is_payload(input rd_client_e client);
    return client >= RD_CLIENT_REQ_PAY;
  endfunction

  function automatic logic [1:0] payload_index(input rd_client_e client);
    return 2'(client - RD_CLIENT_REQ_PAY);
  endfunction

  // Accept nothing until the first cycle after reset
  logic run_q;

  // Bursts waiting per client
  logic [RD_CLIENTS-1:0] split_issue_valid;
  logic [RD_CLIENTS-1:0][LineWidth-1:0] split_issue_line;
  logic [RD_CLIENTS-1:0][6:0] split_issue_beats;
  logic [RD_CLIENTS-1:0][5:0] split_issue_beat_index;
  logic [RD_CLIENTS-1:0][RD_TAG_W-1:0] split_issue_tag;
  logic [RD_CLIENTS-1:0] split_issue_last;
  logic [RD_CLIENTS-1:0] issue_split_take;

  // Granted burst
  logic grant_valid;
  rd_client_e grant_client;
  logic [IdWidth-1:0] grant_id;
  logic grant_payload;
  logic [1:0] grant_payload_index;
  logic [6:0] grant_beats;
  logic [5:0] grant_beat_index;
  logic [OrderWidth-1:0] grant_order_slot;
  logic [PositionWidth-1:0] grant_position;
  logic [RD_TAG_W-1:0] grant_tag;
  logic grant_last;

  // Per-ID table
  rd_client_e id_client_q[RD_IDS];
  logic [5:0] id_beats_m1_q[RD_IDS];
  logic [PositionWidth-1:0] id_position_q[RD_IDS];
  logic [OrderWidth-1:0] id_order_slot_q[RD_IDS];
  logic [RD_TAG_W-1:0] id_tag_q[RD_IDS];
  logic [5:0] id_beat_index_q[RD_IDS];
  logic [RD_IDS-1:0] id_last_q;
  logic [RD_IDS-1:0][5:0] id_received_q;
  logic [RD_IDS-1:0] id_counted_q;

  // Read data stage
  logic r_push_ready;
  logic r_valid;
  logic r_ready;
  logic r_fire;
  logic [RWidth-1:0] r_pop_data;
  data_t r_data;
  logic [IdWidth-1:0] r_id;
  logic [1:0] r_resp;
  rd_client_e r_client;
  logic r_payload;
  logic [5:0] r_received;
  logic r_end;
  logic r_resp_error;
  logic [WqeClients-1:0] wqe_push_ready;
  dma_rd_beat_t wqe_beat;
  logic [WqeClients-1:0] wqe_out_valid;
  dma_rd_beat_t [WqeClients-1:0] wqe_out_beat;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PositionWidth:0] issue_rob_free;
  logic r_last;
  logic [1:0] r_count;
  logic [WqeClients-1:0][$clog2(WQE_OUT_DEPTH+1)-1:0] wqe_out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Payload delivery
  logic [2:0] deliver_issue_order_ready;
  logic [2:0][OrderWidth-1:0] deliver_table_order_slot;
  logic [2:0][PositionWidth-1:0] deliver_table_order_position;
  logic deliver_issue_rob_release;
  logic [2:0] payload_out_valid;
  logic [2:0] payload_out_ready;
  dma_rd_beat_t [2:0] payload_out_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Split requests into bursts
  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_split
    rcz_dma_rd_split #(
        .BURST_BEATS(is_payload(rd_client_e'(client)) ? PAYLOAD_BURST_BEATS : WqeBurstBeats)
    ) u_split (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .run                   (run_q),
        .client_split_req_valid(client_dma_rd_req_valid[client]),
        .split_client_req_ready(dma_rd_client_req_ready[client]),
        .client_split_req      (client_dma_rd_req[client]),
        .split_issue_valid     (split_issue_valid[client]),
        .issue_split_take      (issue_split_take[client]),
        .split_issue_line      (split_issue_line[client]),
        .split_issue_beats     (split_issue_beats[client]),
        .split_issue_beat_index(split_issue_beat_index[client]),
        .split_issue_tag       (split_issue_tag[client]),
        .split_issue_last      (split_issue_last[client])
    );
  end

  // Arbitrate and drive the address channel
  rcz_dma_rd_issue u_issue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .split_issue_valid        (split_issue_valid),
      .split_issue_line         (split_issue_line),
      .split_issue_beats        (split_issue_beats),
      .issue_split_take         (issue_split_take),
      .deliver_issue_order_ready(deliver_issue_order_ready),
      .deliver_issue_rob_release(deliver_issue_rob_release),
      .table_issue_id_release   (r_fire && r_end),
      .table_issue_release_id   (r_id),
      .issue_grant_valid        (grant_valid),
      .issue_grant_client       (grant_client),
      .issue_grant_id           (grant_id),
      .issue_rob_free           (issue_rob_free),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arid               (m_axi_arid),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot)
  );

  // Take the granted burst's fields
  assign grant_payload = is_payload(grant_client);
  assign grant_payload_index = payload_index(grant_client);

  always_comb begin
    grant_beats = '0;
    grant_beat_index = '0;
    grant_tag = '0;
    grant_last = 1'b0;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      if (issue_split_take[client]) begin
        grant_beats = grant_beats | split_issue_beats[client];
        grant_beat_index = grant_beat_index | split_issue_beat_index[client];
        grant_tag = grant_tag | split_issue_tag[client];
        grant_last = grant_last | split_issue_last[client];
      end
    end
  end

  // Take the payload client's queue slot and buffer position
  always_comb begin
    grant_order_slot = '0;
    grant_position   = '0;
    for (int client = 0; client < 3; client++) begin
      if (grant_payload_index == 2'(client)) begin
        grant_order_slot = deliver_table_order_slot[client];
        grant_position   = deliver_table_order_position[client];
      end
    end
  end

  // Record each issued burst under its ID
  always_ff @(posedge clk) begin
    if (grant_valid) begin
      id_client_q[grant_id]     <= grant_client;
      id_beats_m1_q[grant_id]   <= 6'(grant_beats - 7'd1);
      id_position_q[grant_id]   <= grant_position;
      id_order_slot_q[grant_id] <= grant_order_slot;
      id_tag_q[grant_id]        <= grant_tag;
      id_beat_index_q[grant_id] <= grant_beat_index;
      id_last_q[grant_id]       <= grant_last;
    end
  end

  // Count the beats received per ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_received_q <= '0;
    end else begin
      for (int id = 0; id < RD_IDS; id++) begin
        if (grant_valid && grant_id == IdWidth'(id)) begin
          id_received_q[id] <= '0;
        end else if (r_fire && r_id == IdWidth'(id)) begin
          id_received_q[id] <= r_received + 1'b1;
        end
      end
    end
  end

  // Register the read data channel
  rcz_fifo #(
      .WIDTH(RWidth),
      .DEPTH(2)
  ) u_r_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_rvalid && run_q),
      .push_ready(r_push_ready),
      .push_data ({m_axi_rdata, m_axi_rid, m_axi_rresp, m_axi_rlast}),
      .pop_valid (r_valid),
      .pop_ready (r_ready),
      .pop_data  (r_pop_data),
      .count     (r_count)
  );

  assign m_axi_rready = r_push_ready && run_q;
  assign {r_data, r_id, r_resp, r_last} = r_pop_data;

  // Look up the beat's burst
  assign r_client = id_client_q[r_id];
  assign r_payload = is_payload(r_client);
  assign r_received = id_received_q[r_id];
  assign r_end = r_received == id_beats_m1_q[r_id];
  assign r_resp_error = r_resp >= 2'b10;

  // Payload beats always have buffer space, so only a full WQE queue holds the read channel
  assign r_ready = r_payload || wqe_push_ready[r_client==RD_CLIENT_RQ_WQE];
  assign r_fire = r_valid && r_ready;

  // Count each burst with an error response once, at its first error beat
  assign dma_rd_csr_error = r_fire && r_resp_error && !id_counted_q[r_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_counted_q <= '0;
    end else begin
      for (int id = 0; id < RD_IDS; id++) begin
        if (grant_valid && grant_id == IdWidth'(id)) begin
          id_counted_q[id] <= 1'b0;
        end else if (dma_rd_csr_error && r_id == IdWidth'(id)) begin
          id_counted_q[id] <= 1'b1;
        end
      end
    end
  end

  // Hand WQE beats to their consumers with tag and beat index. A WQE beat carries only its own
  // response, so the scheduler can fail only the WQEs of a batch whose own reads failed.
  assign wqe_beat = '{
          data: r_data,
          tag: id_tag_q[r_id],
          beat: id_beat_index_q[r_id] + r_received,
          last: id_last_q[r_id] && r_end,
          error: r_resp_error
      };

  for (genvar wqe = 0; wqe < WqeClients; wqe++) begin : g_wqe_out
    rcz_fifo #(
        .WIDTH(BeatWidth),
        .DEPTH(WQE_OUT_DEPTH)
    ) u_out (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(r_valid && !r_payload && (r_client == RD_CLIENT_RQ_WQE) == 1'(wqe)),
        .push_ready(wqe_push_ready[wqe]),
        .push_data (wqe_beat),
        .pop_valid (wqe_out_valid[wqe]),
        .pop_ready (client_dma_rd_beat_ready[wqe]),
        .pop_data  (wqe_out_beat[wqe]),
        .count     (wqe_out_count[wqe])
    );
  end

  // Reorder payload beats through the buffer
  rcz_dma_rd_deliver #(
      .ORDER_DEPTH(OrderDepth)
  ) u_deliver (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .issue_deliver_push_valid     (grant_valid && grant_payload),
      .issue_deliver_push_client    (grant_payload_index),
      .issue_deliver_push_id        (grant_id),
      .issue_deliver_push_beats     (grant_beats),
      .issue_deliver_push_last      (grant_last),
      .issue_deliver_push_tag       (grant_tag),
      .issue_deliver_push_beat_index(grant_beat_index),
      .issue_deliver_grant_beats    (grant_valid ? grant_beats : '0),
      .deliver_issue_order_ready    (deliver_issue_order_ready),
      .deliver_table_order_slot     (deliver_table_order_slot),
      .deliver_table_order_position (deliver_table_order_position),
      .table_deliver_write_valid    (r_fire && r_payload),
      .table_deliver_write_client   (payload_index(r_client)),
      .table_deliver_write_position (id_position_q[r_id] + PositionWidth'(r_received)),
      .table_deliver_write_error    (r_resp_error),
      .table_deliver_write_data     (r_data),
      .table_deliver_done_valid     (r_fire && r_payload && r_end),
      .table_deliver_done_client    (payload_index(r_client)),
      .table_deliver_done_slot      (id_order_slot_q[r_id]),
      .table_deliver_start_valid    (r_fire && r_payload && r_received == '0),
      .table_deliver_start_client   (payload_index(r_client)),
      .table_deliver_start_slot     (id_order_slot_q[r_id]),
      .table_deliver_received       (id_received_q),
      .deliver_issue_rob_release    (deliver_issue_rob_release),
      .deliver_client_beat_valid    (payload_out_valid),
      .client_deliver_beat_ready    (payload_out_ready),
      .deliver_client_beat          (payload_out_beat),
      .deliver_client_ready_beats   (dma_rd_client_ready_beats)
  );

  // Connect the client beat ports
  always_comb begin
    for (int client = 0; client < RD_CLIENTS; client++) begin
      if (client < WqeClients) begin
        dma_rd_client_beat_valid[client] = wqe_out_valid[client];
        dma_rd_client_beat[client] = wqe_out_beat[client];
      end else begin
        dma_rd_client_beat_valid[client] = payload_out_valid[client-WqeClients];
        dma_rd_client_beat[client] = payload_out_beat[client-WqeClients];
      end
    end
  end

  assign payload_out_ready = client_dma_rd_beat_ready[RD_CLIENTS-1:WqeClients];

endmodule
