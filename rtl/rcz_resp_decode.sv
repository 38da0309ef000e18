// Responder request decode and memory-region table

module rcz_resp_decode
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           decode_init_done,
    input  logic                           qpc_resp_mr_valid,
    output logic                           resp_qpc_mr_ready,
    input  logic        [    MR_IDX_W-1:0] qpc_resp_mr_index,
    input  mr_entry_t                      qpc_resp_mr_entry,
    input  logic                           ring_decode_valid,
    input  rx_req_hdr_t                    ring_decode_hdr,
    input  logic        [RING_INDEX_W-1:0] ring_decode_slot,
    output logic                           decode_ring_valid,
    output logic        [RING_INDEX_W-1:0] decode_ring_slot,
    output req_info_t                      decode_ring_info
);

  localparam int KeyHighWidth = 32 - 8 - MR_IDX_W;
  localparam int HalfWidth = ADDR_W / 2;

  // Table entry with its end and host offset worked out when written
  typedef struct packed {
    logic            valid;
    logic [7:0]      key;
    pd_t             pd;
    access_t access;
    addr_t           va;
    logic [ADDR_W:0] region_end;
    addr_t           host_offset;
  } table_entry_t;

  localparam int EntryWidth = $bits(table_entry_t);

  // Table sweep and writes
  logic                            sweep_active;
  logic         [    MR_IDX_W-1:0] sweep_index_q;
  logic                            write_valid_q;
  logic         [    MR_IDX_W-1:0] write_index_q;
  mr_entry_t                       write_command_q;
  table_entry_t                    write_entry;
  logic         [  EntryWidth-1:0] table_read_data;
  logic                            forward_m1_q;
  table_entry_t                    forward_entry_m1_q;
  table_entry_t                    entry_m1;

  // Stage m1, the table entry and the header
  logic                            valid_m1_q;
  logic         [RING_INDEX_W-1:0] slot_m1_q;
  // The QPN, AckReq and payload offset are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  rx_req_hdr_t                     hdr_m1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [             7:0] opcode_m1;
  pkt_len_t                        payload_m1;
  len_t                            reth_length_m1;
  psn_t                            psn_m1;
  logic                            key_ok_m1;
  logic                            below_m1;
  logic         [        ADDR_W:0] request_end_m1;
  logic         [     HalfWidth:0] host_low_m1;
  req_info_t                       info_m1;

  // Stage m2, the bounds and the host address
  logic                            valid_m2_q;
  logic         [RING_INDEX_W-1:0] slot_m2_q;
  req_info_t                       info_m2_q;
  logic                            key_ok_m2_q;
  logic                            below_m2_q;
  logic         [        ADDR_W:0] request_end_m2_q;
  logic         [        ADDR_W:0] region_end_m2_q;
  logic         [     HalfWidth:0] host_low_m2_q;
  logic         [   HalfWidth-1:0] va_high_m2_q;
  logic         [   HalfWidth-1:0] offset_high_m2_q;

  // Sweep every entry to invalid once after reset
  assign sweep_active = !decode_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q <= '0;
    end else if (sweep_active) begin
      sweep_index_q <= sweep_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_init_done <= 1'b0;
    end else if (sweep_active && sweep_index_q == MR_IDX_W'(NUM_MR - 1)) begin
      decode_init_done <= 1'b1;
    end
  end

  assign resp_qpc_mr_ready = decode_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= sweep_active || qpc_resp_mr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_active || qpc_resp_mr_valid) begin
      write_index_q   <= sweep_active ? sweep_index_q : qpc_resp_mr_index;
      write_command_q <= sweep_active ? '0 : qpc_resp_mr_entry;
    end
  end

  // Work out the region end and host offset of the registered command, away from the command mux
  assign write_entry = '{
          valid: write_command_q.valid,
          key: write_command_q.key,
          pd: write_command_q.pd,
          access : write_command_q.access,
          va: write_command_q.va,
          region_end: {1'b0, write_command_q.va} + (ADDR_W + 1)'(write_command_q.length),
          host_offset: write_command_q.host_base - write_command_q.va
      };

  rcz_ram_1r1w #(
      .WIDTH(EntryWidth),
      .DEPTH(NUM_MR),
      .HOLD (1'b0)
  ) u_table (
      .clk    (clk),
      .rd_en  (ring_decode_valid),
      .rd_addr(ring_decode_hdr.reth_rkey[8+:MR_IDX_W]),
      .rd_data(table_read_data),
      .wr_en  (write_valid_q),
      .wr_addr(write_index_q),
      .wr_data(write_entry)
  );

  // A read in the cycle of the write takes the new entry
  always_ff @(posedge clk) begin
    if (ring_decode_valid) begin
      forward_m1_q <= write_valid_q && write_index_q == ring_decode_hdr.reth_rkey[8+:MR_IDX_W];
      forward_entry_m1_q <= write_entry;
    end
  end

  assign entry_m1 = forward_m1_q ? forward_entry_m1_q : table_entry_t'(table_read_data);

  // Capture the header beside the table read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1_q <= 1'b0;
    end else begin
      valid_m1_q <= ring_decode_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_decode_valid) begin
      slot_m1_q <= ring_decode_slot;
      hdr_m1_q  <= ring_decode_hdr;
    end
  end

  assign opcode_m1 = hdr_m1_q.opcode;
  assign payload_m1 = hdr_m1_q.payload_length;
  assign reth_length_m1 = hdr_m1_q.reth_length;
  assign psn_m1 = psn_t'(hdr_m1_q.psn);

  // Check the key and start the bounds and the translation
  assign key_ok_m1 = entry_m1.valid && entry_m1.key == hdr_m1_q.reth_rkey[7:0] &&
      hdr_m1_q.reth_rkey[31-:KeyHighWidth] == '0;
  assign below_m1 = hdr_m1_q.reth_va < entry_m1.va;
  assign request_end_m1 = {1'b0, hdr_m1_q.reth_va} + (ADDR_W + 1)'(reth_length_m1);
  assign host_low_m1 = {1'b0, hdr_m1_q.reth_va[HalfWidth-1:0]} +
      {1'b0, entry_m1.host_offset[HalfWidth-1:0]};

  // Decode the opcode and the lengths
  always_comb begin
    // Only the low PSN_W bits of a packet count matter modulo the PSN space
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LEN_W-1:0] packets;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LEN_W-1:0] pmtu_bytes;

    info_m1 = '0;
    info_m1.tag = hdr_m1_q.tag;
    info_m1.gen = hdr_m1_q.gen;
    info_m1.psn = psn_m1;
    info_m1.reth_length = reth_length_m1;
    info_m1.payload_length = payload_m1;
    info_m1.mr_pd = entry_m1.pd;
    info_m1.mr_access = entry_m1.access;

    info_m1.is_send = opcode_m1 == OP_SEND_FIRST || opcode_m1 == OP_SEND_MIDDLE ||
        opcode_m1 == OP_SEND_LAST || opcode_m1 == OP_SEND_ONLY;
    info_m1.is_write = opcode_m1 == OP_WRITE_FIRST || opcode_m1 == OP_WRITE_MIDDLE ||
        opcode_m1 == OP_WRITE_LAST || opcode_m1 == OP_WRITE_ONLY;
    info_m1.is_read = opcode_m1 == OP_READ_REQUEST;
    info_m1.is_bad = !(info_m1.is_send || info_m1.is_write || info_m1.is_read);
    info_m1.first = opcode_m1 == OP_SEND_FIRST || opcode_m1 == OP_SEND_ONLY ||
        opcode_m1 == OP_WRITE_FIRST || opcode_m1 == OP_WRITE_ONLY;
    info_m1.last = opcode_m1 == OP_SEND_LAST || opcode_m1 == OP_SEND_ONLY ||
        opcode_m1 == OP_WRITE_LAST || opcode_m1 == OP_WRITE_ONLY;

    info_m1.pay_zero = payload_m1 == '0;
    info_m1.reth_zero = reth_length_m1 == '0;
    info_m1.reth_equal_pay = reth_length_m1 == LEN_W'(payload_m1);
    info_m1.read_too_long = reth_length_m1 > (LEN_W'(1) << 31);
    info_m1.reth_after_first = reth_length_m1 - LEN_W'(payload_m1);

    // Lay out one answer per path MTU, so the modify stage only selects
    for (int code = 0; code < PMTU_CODES; code++) begin
      pmtu_bytes = LEN_W'(256) << code;
      info_m1.pay_full[code] = LEN_W'(payload_m1) == pmtu_bytes;
      info_m1.pay_fits[code] = LEN_W'(payload_m1) <= pmtu_bytes;
      info_m1.reth_above[code] = reth_length_m1 > pmtu_bytes;
      packets = (reth_length_m1 >> (code + 8)) +
          LEN_W'((reth_length_m1 & (pmtu_bytes - 1'b1)) != '0 || reth_length_m1 == '0);
      info_m1.psn_next[code] = info_m1.is_read ? psn_t'(psn_m1 + psn_t'(packets)) :
          psn_t'(psn_m1 + 1'b1);
    end
  end

  // Advance to m2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m2_q <= 1'b0;
    end else begin
      valid_m2_q <= valid_m1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m1_q) begin
      slot_m2_q        <= slot_m1_q;
      info_m2_q        <= info_m1;
      key_ok_m2_q      <= key_ok_m1;
      below_m2_q       <= below_m1;
      request_end_m2_q <= request_end_m1;
      region_end_m2_q  <= entry_m1.region_end;
      host_low_m2_q    <= host_low_m1;
      va_high_m2_q     <= hdr_m1_q.reth_va[ADDR_W-1:HalfWidth];
      offset_high_m2_q <= entry_m1.host_offset[ADDR_W-1:HalfWidth];
    end
  end

  // Finish the bounds and the upper half of the host address
  always_comb begin
    decode_ring_info = info_m2_q;
    decode_ring_info.mr_ok = key_ok_m2_q && !below_m2_q && !request_end_m2_q[ADDR_W] &&
        request_end_m2_q <= region_end_m2_q;
    decode_ring_info.host_addr = {
      va_high_m2_q + offset_high_m2_q + HalfWidth'(host_low_m2_q[HalfWidth]),
      host_low_m2_q[HalfWidth-1:0]
    };
  end

  assign decode_ring_valid = valid_m2_q;
  assign decode_ring_slot  = slot_m2_q;

endmodule
