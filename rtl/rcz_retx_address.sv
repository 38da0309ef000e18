// Tracker Read address table

module rcz_retx_address
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int WQE_INFLIGHT = WQE_INFLIGHT_DEFAULT
) (
    input  logic        clk,
    input  logic        rst_n,
    input  group_mask_t track_address_write,
    input  ordinals_t   track_address_ordinal,
    // QPNs stay below NUM_QP, so the bits above it go unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  qpn_t        track_address_qpn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  addresses_t  track_address_data,
    input  logic        emit_address_read,
    /* verilator lint_off UNUSEDSIGNAL */
    input  qpn_t        emit_address_qpn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ordinal_t    emit_address_ordinal,
    output addr_t       address_emit_data
);

  // Reads outstanding per QP: the ring or max_rd_atomic, whichever is smaller
  localparam int Reads = (WQE_INFLIGHT < READS_MAX) ? WQE_INFLIGHT : READS_MAX;
  localparam int Banks = GROUP_WQES;
  localparam int BankW = $clog2(Banks);
  localparam int ReadsPerBank = Reads / Banks;
  localparam int ReadsPerBankW = $clog2(ReadsPerBank);
  localparam int BankDepth = NUM_QP * ReadsPerBank;
  localparam int RowW = $clog2(BankDepth);
  localparam int QpnIndexW = $clog2(NUM_QP);

  typedef logic [RowW-1:0] row_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [QpnIndexW-1:0] qp_index_t;

  // Check parameters
  if (Reads % Banks != 0) begin : g_bad_reads
    $error("the Read address table needs a multiple of %0d Reads per QP", Banks);
  end

  logic  [Banks-1:0] write_valid_q;
  row_t  [Banks-1:0] write_row_q;
  addr_t [Banks-1:0] write_data_q;
  addr_t [Banks-1:0] read_data;
  bank_t             read_bank_q;

  // Row of a QP's Read ordinal in its bank
  function automatic row_t bank_row(input qp_index_t qp, input ordinal_t ordinal);
    logic [31:0] position;
    position = (32'(ordinal) >> BankW) & 32'(ReadsPerBank - 1);
    return row_t'((32'(qp) << ReadsPerBankW) | position);
  endfunction

  // Route each new Read to the bank of its ordinal. An op's Reads have consecutive ordinals, so
  // no two share a bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        write_valid_q[bank] <= 1'b0;
        for (int entry = 0; entry < GROUP_WQES; entry++) begin
          if (track_address_write[entry] && bank_t'(track_address_ordinal[entry]) == bank_t'(bank)) begin
            write_valid_q[bank] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < GROUP_WQES; entry++) begin
      if (track_address_write[entry]) begin
        write_row_q[bank_t'(track_address_ordinal[entry])] <= bank_row(
            qp_index_t'(track_address_qpn), track_address_ordinal[entry]
        );
        write_data_q[bank_t'(track_address_ordinal[entry])] <= track_address_data[entry];
      end
    end
  end

  // Remember the bank of the read
  always_ff @(posedge clk) begin
    if (emit_address_read) begin
      read_bank_q <= bank_t'(emit_address_ordinal);
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    rcz_ram_1r1w #(
        .WIDTH(ADDR_W),
        .DEPTH(BankDepth),
        .HOLD (1'b0)
    ) u_bank (
        .clk    (clk),
        .rd_en  (emit_address_read && bank_t'(emit_address_ordinal) == bank_t'(bank)),
        .rd_addr(bank_row(qp_index_t'(emit_address_qpn), emit_address_ordinal)),
        .rd_data(read_data[bank]),
        .wr_en  (write_valid_q[bank]),
        .wr_addr(write_row_q[bank]),
        .wr_data(write_data_q[bank])
    );
  end

  assign address_emit_data = read_data[read_bank_q];

endmodule
