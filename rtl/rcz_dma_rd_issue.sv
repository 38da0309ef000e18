// Host read burst arbiter and address channel

module rcz_dma_rd_issue
  import rcz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RD_CLIENTS-1:0] split_issue_valid,
    input logic [RD_CLIENTS-1:0][ADDR_W-$clog2(BEAT_BYTES)-1:0] split_issue_line,
    input logic [RD_CLIENTS-1:0][6:0] split_issue_beats,
    output logic [RD_CLIENTS-1:0] issue_split_take,
    input logic [2:0] deliver_issue_order_ready,
    input logic deliver_issue_rob_release,
    input logic table_issue_id_release,
    input logic [$clog2(RD_IDS)-1:0] table_issue_release_id,
    output logic issue_grant_valid,
    output rd_client_e issue_grant_client,
    output logic [$clog2(RD_IDS)-1:0] issue_grant_id,
    output logic [$clog2(ROB_BYTES/BEAT_BYTES):0] issue_rob_free,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [3:0] m_axi_arid,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot
);

  localparam int OffsetWidth = $clog2(BEAT_BYTES);
  localparam int LineWidth = ADDR_W - OffsetWidth;
  localparam int IdWidth = $clog2(RD_IDS);
  localparam int RobBeats = ROB_BYTES / BEAT_BYTES;
  localparam int RobCountWidth = $clog2(RobBeats) + 1;
  localparam int RoundClients = 4;
  localparam int ArWidth = IdWidth + 6 + LineWidth;

  // Clients taking turns after the retransmit client
  localparam rd_client_e RoundOrder[RoundClients] = '{
      RD_CLIENT_SQ_WQE,
      RD_CLIENT_RQ_WQE,
      RD_CLIENT_REQ_PAY,
      RD_CLIENT_RSP_PAY
  };

  // Check parameters
  if (RD_IDS != 16) begin : g_bad_ids
    $error("the address channel carries a 4-bit ID");
  end

  function automatic logic is_payload(input int client);
    return client >= int'(RD_CLIENT_REQ_PAY);
  endfunction

  function automatic logic [1:0] payload_index(input int client);
    return 2'(client - int'(RD_CLIENT_REQ_PAY));
  endfunction

  logic       [       RD_IDS-1:0] id_free_q;
  logic                           id_available;
  logic       [      IdWidth-1:0] id_next;
  logic       [RobCountWidth-1:0] rob_free_q;
  logic       [RobCountWidth-1:0] rob_taken;
  logic       [   RD_CLIENTS-1:0] space_ok;
  logic       [   RD_CLIENTS-1:0] space_blocked;
  logic       [   RD_CLIENTS-1:0] token_ok;
  logic       [   RD_CLIENTS-1:0] eligible;
  logic                           owner_valid_q;
  rd_client_e                     owner_q;
  logic                           owner_claim;
  rd_client_e                     owner_claim_client;
  logic       [ RoundClients-1:0] round_eligible;
  logic       [ RoundClients-1:0] round_blocked;
  logic       [              1:0] round_pointer_q;
  logic                           round_hit;
  logic       [              1:0] round_grant;
  logic       [              6:0] grant_beats;
  logic       [    LineWidth-1:0] grant_line;
  logic                           ar_push_ready;
  logic       [      ArWidth-1:0] ar_push_data;
  logic                           ar_pop_valid;
  logic       [      ArWidth-1:0] ar_pop_data;
  logic       [      IdWidth-1:0] ar_id;
  logic       [              5:0] ar_len;
  logic       [    LineWidth-1:0] ar_line;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [              1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the lowest free ID
  assign id_available = |id_free_q;

  always_comb begin
    id_next = '0;
    for (int id = RD_IDS - 1; id >= 0; id--) begin
      if (id_free_q[id]) begin
        id_next = IdWidth'(id);
      end
    end
  end

  // Check reorder buffer space and the space token per client
  always_comb begin
    for (int client = 0; client < RD_CLIENTS; client++) begin
      space_ok[client] = rob_free_q >= RobCountWidth'(split_issue_beats[client]);
      space_blocked[client] = 1'b0;
      token_ok[client] = 1'b1;
      eligible[client] = split_issue_valid[client] && id_available && ar_push_ready;
      if (is_payload(client)) begin
        space_blocked[client] = split_issue_valid[client] &&
            deliver_issue_order_ready[payload_index(client)] && !space_ok[client];
        token_ok[client] = !owner_valid_q || (owner_q == rd_client_e'(client)) ||
            (client == int'(RD_CLIENT_RETX_PAY));
        eligible[client] = eligible[client] && space_ok[client] && token_ok[client] &&
            deliver_issue_order_ready[payload_index(client)];
      end
    end
  end

  // Grant the retransmit client first, then the others in turn
  always_comb begin
    for (int slot = 0; slot < RoundClients; slot++) begin
      round_eligible[slot] = eligible[RoundOrder[slot]];
      round_blocked[slot]  = space_blocked[RoundOrder[slot]];
    end
  end

  always_comb begin
    round_hit   = 1'b0;
    round_grant = round_pointer_q;
    for (int offset = RoundClients - 1; offset >= 0; offset--) begin
      if (round_eligible[2'(round_pointer_q+2'(offset))]) begin
        round_hit   = 1'b1;
        round_grant = 2'(round_pointer_q + 2'(offset));
      end
    end
  end

  always_comb begin
    issue_grant_valid  = 1'b1;
    issue_grant_client = RD_CLIENT_RETX_PAY;
    if (!eligible[RD_CLIENT_RETX_PAY]) begin
      issue_grant_valid  = round_hit;
      issue_grant_client = RoundOrder[round_grant];
    end
  end

  assign issue_grant_id = id_next;

  // Select the granted burst
  always_comb begin
    grant_beats = '0;
    grant_line  = '0;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      issue_split_take[client] = issue_grant_valid && issue_grant_client == rd_client_e'(client);
      if (issue_split_take[client]) begin
        grant_beats = grant_beats | split_issue_beats[client];
        grant_line  = grant_line | split_issue_line[client];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_pointer_q <= '0;
    end else if (issue_grant_valid && !eligible[RD_CLIENT_RETX_PAY]) begin
      round_pointer_q <= round_grant + 1'b1;
    end
  end

  // Hand the space token to the next payload client short of space
  // The token keeps other payload clients out of freed space until its holder issues, so a
  // stream of small bursts cannot starve a large one. The retransmit client takes it over.
  always_comb begin
    owner_claim = 1'b0;
    owner_claim_client = RD_CLIENT_REQ_PAY;
    for (int offset = RoundClients - 1; offset >= 0; offset--) begin
      if (round_blocked[2'(round_pointer_q+2'(offset))]) begin
        owner_claim = 1'b1;
        owner_claim_client = RoundOrder[2'(round_pointer_q+2'(offset))];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid_q <= 1'b0;
      owner_q <= RD_CLIENT_REQ_PAY;
    end else if (space_blocked[RD_CLIENT_RETX_PAY]) begin
      owner_valid_q <= 1'b1;
      owner_q <= RD_CLIENT_RETX_PAY;
    end else if (owner_valid_q) begin
      if (issue_grant_valid && issue_grant_client == owner_q) begin
        owner_valid_q <= 1'b0;
      end
    end else if (owner_claim) begin
      owner_valid_q <= 1'b1;
      owner_q <= owner_claim_client;
    end
  end

  // Track free IDs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free_q <= '1;
    end else if (issue_grant_valid || table_issue_id_release) begin
      for (int id = 0; id < RD_IDS; id++) begin
        if (issue_grant_valid && id_next == IdWidth'(id)) begin
          id_free_q[id] <= 1'b0;
        end else if (table_issue_id_release && table_issue_release_id == IdWidth'(id)) begin
          id_free_q[id] <= 1'b1;
        end
      end
    end
  end

  // Reserve reorder buffer beats at issue and take them back as they are read out
  assign rob_taken = (issue_grant_valid && is_payload(
      int'(issue_grant_client)
  )) ? RobCountWidth'(grant_beats) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_free_q <= RobCountWidth'(RobBeats);
    end else if (issue_grant_valid || deliver_issue_rob_release) begin
      rob_free_q <= rob_free_q - rob_taken + RobCountWidth'(deliver_issue_rob_release);
    end
  end

  assign issue_rob_free = rob_free_q;

  // Queue the address channel
  assign ar_push_data   = {id_next, 6'(grant_beats - 7'd1), grant_line};

  rcz_fifo #(
      .WIDTH(ArWidth),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_grant_valid),
      .push_ready(ar_push_ready),
      .push_data (ar_push_data),
      .pop_valid (ar_pop_valid),
      .pop_ready (m_axi_arready),
      .pop_data  (ar_pop_data),
      .count     (ar_count)
  );

  assign {ar_id, ar_len, ar_line} = ar_pop_data;

  assign m_axi_arvalid = ar_pop_valid;
  assign m_axi_araddr = {ar_line, OffsetWidth'(0)};
  assign m_axi_arid = ar_id;
  assign m_axi_arlen = {2'b00, ar_len};
  assign m_axi_arsize = 3'(OffsetWidth);
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b010;

endmodule
