// Banked context slice with forwarded read-modify-write

module rcz_qpc_slice #(
    parameter int ROW_W = 64,
    parameter int NUM_QP = 1024,
    parameter int BANKS = 4,
    parameter int TAG_W = 8,
    parameter int WBB_DEPTH = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [         ROW_W-1:0] init_row,
    output logic                      init_done,
    input  logic                      op_valid,
    output logic                      op_ready,
    input  logic [rcz_pkg::QPN_W-1:0] op_qpn,
    input  logic [         TAG_W-1:0] op_tag,
    output logic                      mod_valid,
    output logic [rcz_pkg::QPN_W-1:0] mod_qpn,
    output logic [         TAG_W-1:0] mod_tag,
    output logic [         ROW_W-1:0] mod_row,
    input  logic                      mod_write,
    input  logic [         ROW_W-1:0] mod_row_new
);

  // Four stages, s0 accept, compare and RAM read, s1 RAM data or forwarded row, s2 modify,
  // s3 write back. mod_valid follows the accepting cycle by exactly two cycles.

  localparam int QpAddrWidth = $clog2(NUM_QP);
  localparam int BankWidth = $clog2(BANKS);
  localparam int RowsPerBank = NUM_QP / BANKS;
  localparam int RowAddrWidth = $clog2(RowsPerBank);

  typedef logic [RowAddrWidth-1:0] row_addr_t;
  typedef logic [BankWidth-1:0] bank_t;

  // Where s1 takes its row from
  typedef enum logic [1:0] {
    SOURCE_RAM       = 2'd0,
    SOURCE_CAPTURED  = 2'd1,
    SOURCE_WRITEBACK = 2'd2,
    SOURCE_MODIFY    = 2'd3
  } row_source_e;

  // Check parameters
  if (BANKS < 2 || (BANKS & (BANKS - 1)) != 0) begin : g_bad_banks
    $error("BANKS must be a power of two of at least 2");
  end
  if (NUM_QP < 2 * BANKS || (NUM_QP & (NUM_QP - 1)) != 0 ||
      NUM_QP > (1 << rcz_pkg::QPN_W)) begin : g_bad_qp
    $error("NUM_QP must be a power of two, at least 2 * BANKS and within the QPN width");
  end
  if (WBB_DEPTH < 1) begin : g_bad_wbb
    $error("WBB_DEPTH must be at least 1");
  end

  // Init sweep
  logic                             init_active;
  logic        [  RowAddrWidth-1:0] init_addr_q;

  // Stage s0
  bank_t                            op_bank;
  row_addr_t                        op_row_addr;
  logic                             op_hit_s1;
  logic                             op_hit_s2;
  logic                             op_hit_s3;
  logic                             op_hit_buffer;
  logic                             op_needs_read;
  logic                             op_fire;
  logic                             read_fire;
  logic                             capture_en;
  logic        [         ROW_W-1:0] buffer_hit_row;
  row_source_e                      op_source;

  // Stage s1
  logic                             valid_s1;
  logic        [rcz_pkg::QPN_W-1:0] qpn_s1;
  logic        [         TAG_W-1:0] tag_s1;
  bank_t                            bank_s1;
  row_source_e                      source_s1;
  logic        [         ROW_W-1:0] captured_row_s1;
  logic        [         ROW_W-1:0] row_s1;
  logic        [         ROW_W-1:0] row_next_s2;
  logic                             row_load_s2;

  // Stage s2
  logic                             valid_s2;
  logic        [rcz_pkg::QPN_W-1:0] qpn_s2;
  logic        [         TAG_W-1:0] tag_s2;
  logic        [         ROW_W-1:0] row_s2;

  // Stage s3
  logic                             valid_s3;
  logic        [   QpAddrWidth-1:0] qpn_s3;
  logic                             write_s3;
  logic        [         ROW_W-1:0] row_kept_s3;
  logic        [         ROW_W-1:0] row_written_s3;
  logic        [         ROW_W-1:0] row_s3;
  bank_t                            bank_s3;
  row_addr_t                        row_addr_s3;

  // Per-bank results
  logic        [         BANKS-1:0] bank_buffer_full;
  logic        [         BANKS-1:0] bank_buffer_hit;
  logic        [         ROW_W-1:0] bank_hit_row     [BANKS];
  logic        [         ROW_W-1:0] bank_rd_data     [BANKS];

  // Sweep every row of every bank once after reset
  assign init_active = !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr_q <= '0;
    end else if (init_active) begin
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else if (init_active && init_addr_q == row_addr_t'(RowsPerBank - 1)) begin
      init_done <= 1'b1;
    end
  end

  // Split the op QPN into bank and row
  assign op_bank = op_qpn[BankWidth-1:0];
  assign op_row_addr = op_qpn[QpAddrWidth-1:BankWidth];

  // Compare with older ops in flight
  assign op_hit_s1 = valid_s1 && (qpn_s1[QpAddrWidth-1:0] == op_qpn[QpAddrWidth-1:0]);
  assign op_hit_s2 = valid_s2 && (qpn_s2[QpAddrWidth-1:0] == op_qpn[QpAddrWidth-1:0]);
  assign op_hit_s3 = valid_s3 && (qpn_s3 == op_qpn[QpAddrWidth-1:0]);
  assign op_hit_buffer = |bank_buffer_hit;
  assign op_needs_read = !(op_hit_s1 || op_hit_s2 || op_hit_s3 || op_hit_buffer);

  // Stall only a read whose bank buffer is full
  assign op_ready = init_done && !(op_needs_read && bank_buffer_full[op_bank]);
  assign op_fire = op_valid && op_ready;
  assign read_fire = op_fire && op_needs_read;

  // Choose the newest older copy of the row
  always_comb begin
    if (op_hit_s1) begin
      op_source = SOURCE_MODIFY;
    end else if (op_hit_s2) begin
      op_source = SOURCE_WRITEBACK;
    end else if (op_hit_s3 || op_hit_buffer) begin
      op_source = SOURCE_CAPTURED;
    end else begin
      op_source = SOURCE_RAM;
    end
  end

  // Merge the buffer hit rows, at most one of which is set
  always_comb begin
    buffer_hit_row = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      buffer_hit_row |= bank_hit_row[bank];
    end
  end

  // Capture rows that may leave before s1, without waiting for op_ready to keep the enable short
  assign capture_en = op_valid && (op_source == SOURCE_CAPTURED);

  always_ff @(posedge clk) begin
    if (capture_en) begin
      captured_row_s1 <= op_hit_s3 ? row_s3 : buffer_hit_row;
    end
  end

  // Advance to s1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= op_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (op_fire) begin
      qpn_s1    <= op_qpn;
      tag_s1    <= op_tag;
      bank_s1   <= op_bank;
      source_s1 <= op_source;
    end
  end

  // Select the s1 row away from the modify path
  always_comb begin
    case (source_s1)
      SOURCE_CAPTURED: row_s1 = captured_row_s1;
      SOURCE_WRITEBACK: row_s1 = row_s3;
      default: row_s1 = bank_rd_data[bank_s1];
    endcase
  end

  // Take the result of the op one ahead at the last moment. Its write flag comes late, so it
  // only decides whether s2 keeps its row.
  assign row_next_s2 = (source_s1 == SOURCE_MODIFY) ? mod_row_new : row_s1;
  assign row_load_s2 = valid_s1 && (source_s1 != SOURCE_MODIFY || mod_write);

  // Advance to s2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      qpn_s2 <= qpn_s1;
      tag_s2 <= tag_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_load_s2) begin
      row_s2 <= row_next_s2;
    end
  end

  // Present the row to the owner
  assign mod_valid = valid_s2;
  assign mod_qpn   = qpn_s2;
  assign mod_tag   = tag_s2;
  assign mod_row   = row_s2;

  // Advance to s3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  // Keep both rows and choose in s3, so the late write flag of the owner does not steer the row
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      qpn_s3         <= qpn_s2[QpAddrWidth-1:0];
      write_s3       <= mod_write;
      row_kept_s3    <= row_s2;
      row_written_s3 <= mod_row_new;
    end
  end

  assign row_s3 = write_s3 ? row_written_s3 : row_kept_s3;

  assign bank_s3 = qpn_s3[BankWidth-1:0];
  assign row_addr_s3 = qpn_s3[QpAddrWidth-1:BankWidth];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic      [WBB_DEPTH-1:0] entry_valid_q;
    row_addr_t                 entry_row_addr_q[WBB_DEPTH];
    logic      [    ROW_W-1:0] entry_row_q     [WBB_DEPTH];
    logic      [WBB_DEPTH-1:0] op_entry_hit;
    logic      [WBB_DEPTH-1:0] write_entry_hit;
    logic      [WBB_DEPTH-1:0] free_first;
    logic      [WBB_DEPTH-1:0] drain_first;
    logic      [    ROW_W-1:0] hit_row;
    logic      [    ROW_W-1:0] drain_row;
    row_addr_t                 drain_row_addr;
    logic                      port_read;
    logic                      write_back;
    logic                      write_direct;
    logic                      write_allocate;
    logic                      drain;
    logic      [WBB_DEPTH-1:0] entry_clear;
    logic      [WBB_DEPTH-1:0] entry_load;
    logic                      ram_en;
    logic                      ram_we;
    row_addr_t                 ram_addr;
    logic      [    ROW_W-1:0] ram_wdata;

    // Search the buffer for the op and for the write back
    always_comb begin
      for (int entry = 0; entry < WBB_DEPTH; entry++) begin
        op_entry_hit[entry] = entry_valid_q[entry] && (op_bank == bank_t'(bank)) &&
            (entry_row_addr_q[entry] == op_row_addr);
        write_entry_hit[entry] = entry_valid_q[entry] && (entry_row_addr_q[entry] == row_addr_s3);
      end
    end

    always_comb begin
      hit_row = '0;
      for (int entry = 0; entry < WBB_DEPTH; entry++) begin
        if (op_entry_hit[entry]) begin
          hit_row |= entry_row_q[entry];
        end
      end
    end

    assign bank_buffer_hit[bank] = |op_entry_hit;
    assign bank_hit_row[bank] = hit_row;
    assign bank_buffer_full[bank] = &entry_valid_q;

    // Find the first free and the first valid entry
    always_comb begin
      free_first  = '0;
      drain_first = '0;
      for (int entry = WBB_DEPTH - 1; entry >= 0; entry--) begin
        if (!entry_valid_q[entry]) begin
          free_first = '0;
          free_first[entry] = 1'b1;
        end
        if (entry_valid_q[entry]) begin
          drain_first = '0;
          drain_first[entry] = 1'b1;
        end
      end
    end

    always_comb begin
      drain_row = '0;
      drain_row_addr = '0;
      for (int entry = 0; entry < WBB_DEPTH; entry++) begin
        if (drain_first[entry]) begin
          drain_row |= entry_row_q[entry];
          drain_row_addr |= entry_row_addr_q[entry];
        end
      end
    end

    // Arbitrate the port: op read, then write back, then buffer drain
    assign port_read = read_fire && (op_bank == bank_t'(bank));
    assign write_back = valid_s3 && write_s3 && (bank_s3 == bank_t'(bank));
    assign write_direct = write_back && !port_read;
    assign write_allocate = write_back && port_read && !(|write_entry_hit);
    assign drain = init_done && !port_read && !write_back && (|entry_valid_q);

    // Update buffer entries
    assign entry_clear = ({WBB_DEPTH{write_direct}} & write_entry_hit) |
        ({WBB_DEPTH{drain}} & drain_first);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q <= '0;
      end else begin
        for (int entry = 0; entry < WBB_DEPTH; entry++) begin
          if (write_allocate && free_first[entry]) begin
            entry_valid_q[entry] <= 1'b1;
          end else if (entry_clear[entry]) begin
            entry_valid_q[entry] <= 1'b0;
          end
        end
      end
    end

    // Load every write back into its hit or first free entry; only the valid bit waits for the
    // port decision, because a load into a free entry or of the newest row is harmless.
    assign entry_load = {WBB_DEPTH{write_back}} &
        ((|write_entry_hit) ? write_entry_hit : free_first);

    always_ff @(posedge clk) begin
      for (int entry = 0; entry < WBB_DEPTH; entry++) begin
        if (entry_load[entry]) begin
          entry_row_addr_q[entry] <= row_addr_s3;
          entry_row_q[entry] <= row_s3;
        end
      end
    end

    // Drive the bank port
    always_comb begin
      ram_en = init_active || port_read || write_back || drain;
      ram_we = !port_read;
      if (init_active) begin
        ram_addr  = init_addr_q;
        ram_wdata = init_row;
      end else if (write_back) begin
        ram_addr  = row_addr_s3;
        ram_wdata = row_s3;
      end else begin
        ram_addr  = drain_row_addr;
        ram_wdata = drain_row;
      end
      if (port_read) begin
        ram_addr = op_row_addr;
      end
    end

    rcz_ram_sp #(
        .WIDTH(ROW_W),
        .DEPTH(RowsPerBank),
        .HOLD (1'b0)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(bank_rd_data[bank])
    );
  end

endmodule
