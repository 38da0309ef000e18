// Host read DMA checker

module rcz_dma_rd_chk
  import rcz_pkg::*;
  import rcz_tx_pkg::PAY_CLIENTS;
  import rcz_tx_pkg::READY_BEATS_W;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic         [ RD_CLIENTS-1:0]                    client_dma_rd_req_valid,
    input logic         [ RD_CLIENTS-1:0]                    dma_rd_client_req_ready,
    input dma_rd_req_t  [ RD_CLIENTS-1:0]                    client_dma_rd_req,
    input logic         [ RD_CLIENTS-1:0]                    dma_rd_client_beat_valid,
    input logic         [ RD_CLIENTS-1:0]                    client_dma_rd_beat_ready,
    input dma_rd_beat_t [ RD_CLIENTS-1:0]                    dma_rd_client_beat,
    input logic         [PAY_CLIENTS-1:0][READY_BEATS_W-1:0] ready_beats,
    input logic                                              m_axi_arvalid,
    input logic                                              m_axi_arready,
    input logic         [     ADDR_W-1:0]                    m_axi_araddr,
    input logic         [            3:0]                    m_axi_arid,
    input logic         [            7:0]                    m_axi_arlen,
    input logic         [            2:0]                    m_axi_arsize,
    input logic         [            1:0]                    m_axi_arburst,
    input logic                                              m_axi_rvalid,
    input logic                                              m_axi_rready,
    input logic         [            3:0]                    m_axi_rid,
    input logic                                              m_axi_rlast,
    input logic                                              grant_valid,
    input rd_client_e                                        grant_client,
    input logic         [            3:0]                    grant_id,
    input logic         [     RD_IDS-1:0]                    id_free,
    input logic                                              owner_valid,
    input rd_client_e                                        owner,
    input logic         [            8:0]                    rob_free,
    input logic                                              r_fire,
    input logic                                              r_end,
    input logic                                              r_last,
    input logic         [            3:0]                    r_id,
    input logic                                              rob_write,
    input logic         [            8:0]                    fresh,
    input logic         [            8:0]                    free_count,
    input logic                                              free_pop_valid,
    input logic                                              free_push_ready,
    input logic                                              rob_release,
    input logic                                              out_push_valid,
    input logic         [            1:0]                    out_push_client,
    input logic         [            2:0]                    out_push_ready,
    input logic         [            2:0][              2:0] out_count,
    input logic         [            2:0]                    out_used                [3],
    input logic         [            2:0][              8:0] counted,
    input logic                                              stream_held,
    input logic         [            1:0]                    stream_client,
    input logic         [            3:0]                    head_ready,
    input logic                                              pick_valid,
    input logic         [            1:0]                    pick_client
);

  // The reset is read as a level by disable iff, not as a clocked input
  /* verilator lint_off SYNCASYNCNET */

  localparam int RobBeats = ROB_BYTES / BEAT_BYTES;
  localparam int PageLines = 4096 / BEAT_BYTES;

  logic [RD_IDS-1:0] axi_busy_q;

  // Track IDs between the address handshake and the last data beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_busy_q <= '0;
    end else begin
      for (int id = 0; id < RD_IDS; id++) begin
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == 4'(id)) begin
          axi_busy_q[id] <= 1'b1;
        end else if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 4'(id)) begin
          axi_busy_q[id] <= 1'b0;
        end
      end
    end
  end

  // Address channel
  ar_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
        $stable(
      {m_axi_araddr, m_axi_arid, m_axi_arlen}
  ));

  ar_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_araddr[5:0] == 6'd0 && m_axi_arlen < 8'd64 && m_axi_arsize == 3'd6 &&
        m_axi_arburst == 2'b01);

  ar_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> 32'(m_axi_araddr[11:6]) + 32'(m_axi_arlen) < PageLines);

  ar_id_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && m_axi_arready |-> !axi_busy_q[m_axi_arid]);

  r_id_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready |-> axi_busy_q[m_axi_rid]);

  // Burst table
  grant_id_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> id_free[grant_id]);

  r_id_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> !id_free[r_id]);

  r_last_a :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> r_last == r_end);

  token_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && grant_client >= RD_CLIENT_REQ_PAY && grant_client != RD_CLIENT_RETX_PAY &&
        owner_valid |-> grant_client == owner);

  // Reorder buffer space
  rob_free_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) rob_free <= 9'(RobBeats));

  rob_slots_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(fresh) - 32'(free_count) <= 32'(RobBeats) - 32'(rob_free));

  rob_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) rob_write && fresh[8] |-> free_pop_valid);

  rob_free_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) rob_release |-> free_push_ready);

  out_push_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_push_valid |-> out_push_ready[out_push_client]);

  for (genvar client = 0; client < 3; client++) begin : g_out
    out_credit_a :
    assert property (@(posedge clk) disable iff (!rst_n) out_count[client] <= out_used[client]);
  end

  // Client ports
  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_client
    req_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      client_dma_rd_req_valid[client] && !dma_rd_client_req_ready[client] |=>
          client_dma_rd_req_valid[client] && $stable(
        client_dma_rd_req[client]
    ));

    req_length_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      client_dma_rd_req_valid[client] |-> client_dma_rd_req[client].length != '0 &&
          client_dma_rd_req[client].length <= 13'd4096);

    if (client < int'(RD_CLIENT_REQ_PAY)) begin : g_wqe
      logic [13:0] request_lines;

      assign request_lines = (14'(client_dma_rd_req[client].addr[5:0]) +
          14'(client_dma_rd_req[client].length) + 14'd63) >> 6;

      req_wqe_lines_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        client_dma_rd_req_valid[client] |-> request_lines <= 14'd64);
    end

    beat_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_client_beat_valid[client] && !client_dma_rd_beat_ready[client] |=>
          dma_rd_client_beat_valid[client] && $stable(
        dma_rd_client_beat[client]
    ));
  end

  // Ready beat counts
  logic [PAY_CLIENTS-1:0] take;
  logic [PAY_CLIENTS-1:0] take_q;
  logic [PAY_CLIENTS-1:0][15:0] owed_q;

  assign take = dma_rd_client_beat_valid[RD_CLIENTS-1:RD_CLIENT_REQ_PAY] &
      client_dma_rd_beat_ready[RD_CLIENTS-1:RD_CLIENT_REQ_PAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= '0;
    end else begin
      take_q <= take;
    end
  end

  // Count requested beats not yet taken per payload client
  for (genvar pay = 0; pay < PAY_CLIENTS; pay++) begin : g_ready
    localparam int Client = pay + int'(RD_CLIENT_REQ_PAY);

    logic [15:0] request_lines;
    logic        request_fire;

    assign request_lines = (16'(client_dma_rd_req[Client].addr[5:0]) +
        16'(client_dma_rd_req[Client].length) + 16'd63) >> 6;
    assign request_fire = client_dma_rd_req_valid[Client] && dma_rd_client_req_ready[Client];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q[pay] <= '0;
      end else begin
        owed_q[pay] <= owed_q[pay] + (request_fire ? request_lines : 16'd0) - 16'(take[pay]);
      end
    end

    ready_known_a :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready_beats[pay]));

    ready_shown_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      ready_beats[pay] != '0 |-> dma_rd_client_beat_valid[Client]);

    ready_owed_a :
    assert property (@(posedge clk) disable iff (!rst_n) 16'(ready_beats[pay]) <= owed_q[pay]);

    // A take uses one counted beat, unless another client was drained in the cycle before
    ready_kept_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      take[pay] && (take_q & ~(PAY_CLIENTS'(1) << pay)) == '0 |=>
          8'(ready_beats[pay]) + 8'd1 >= 8'($past(
        ready_beats[pay]
    )));

    ready_counted_a :
    assert property (@(posedge clk) disable iff (!rst_n) counted[pay] >= 9'(out_used[pay]));
  end

  // Buffer read kept on the longest-taking client
  stream_pick_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_held && head_ready[stream_client] |-> pick_valid && pick_client == stream_client);

  stream_client_a :
  assert property (@(posedge clk) disable iff (!rst_n) stream_held |-> stream_client < 2'd3);

  /* verilator lint_on SYNCASYNCNET */

endmodule
