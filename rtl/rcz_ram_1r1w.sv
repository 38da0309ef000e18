// One-read one-write RAM wrapper

module rcz_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    // Keep read data until the next read; clear it where data is taken the cycle after the read
    parameter bit HOLD = 1'b1,
    parameter int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data
);

  // A read of the address written in the same cycle returns the old data.

  localparam int MacroKinds = 3;
  // Placement halo around every macro, in units of 10 nm
  localparam longint MacroHalo = 400;

`ifdef RCZ_ASAP7_MACROS
  localparam int FlopBitsMax = 4096;
  localparam bit UseMacros = (WIDTH * DEPTH) > FlopBitsMax;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Macro table: data width, depth and outline in units of 10 nm
  function automatic int macro_width(input int kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int macro_depth(input int kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic longint macro_size_x(input int kind);
    case (kind)
      0: return 836;
      1: return 836;
      default: return 608;
    endcase
  endfunction

  function automatic longint macro_size_y(input int kind);
    case (kind)
      0: return 3360;
      1: return 2800;
      default: return 1680;
    endcase
  endfunction

  // Pick the macro whose tiling takes the least area with halos
  function automatic int best_macro(input int width, input int depth);
    longint best_cost;
    longint cost;
    int best_kind;
    best_cost = -1;
    best_kind = 0;
    for (int kind = 0; kind < MacroKinds; kind++) begin
      cost = (longint'(width) + longint'(macro_width(kind)) - 1) / longint'(macro_width(kind)) *
          ((longint'(depth) + longint'(macro_depth(kind)) - 1) / longint'(macro_depth(kind))) *
          (macro_size_x(kind) + MacroHalo) * (macro_size_y(kind) + MacroHalo);
      if (best_cost < 0 || cost < best_cost) begin
        best_cost = cost;
        best_kind = kind;
      end
    end
    return best_kind;
  endfunction

  if (!UseMacros) begin : g_flops
    // Rows past a depth that is not a power of two are never written and read as zero
    logic [WIDTH-1:0] memory      [1 << AW];
    logic             wr_in_range;
    logic             rd_in_range;

    assign wr_in_range = (DEPTH == (1 << AW)) || (32'(wr_addr) < DEPTH);
    assign rd_in_range = (DEPTH == (1 << AW)) || (32'(rd_addr) < DEPTH);

    // Write
    always_ff @(posedge clk) begin
      if (wr_en && wr_in_range) begin
        memory[wr_addr] <= wr_data;
      end
    end

    // Read and hold
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= rd_in_range ? memory[rd_addr] : '0;
      end
    end

  end else begin : g_macros
    localparam int MacroKind = best_macro(WIDTH, DEPTH);
    localparam int MacroWidth = macro_width(MacroKind);
    localparam int MacroDepth = macro_depth(MacroKind);
    localparam int MacroAddrWidth = $clog2(MacroDepth);
    localparam int Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int RowSelWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int ExtAddrWidth = MacroAddrWidth + RowSelWidth;
    // Row slots fill the select range so the read mux never indexes past its end
    localparam int RowSlots = 1 << RowSelWidth;

    logic [   ExtAddrWidth-1:0] rd_addr_ext;
    logic [   ExtAddrWidth-1:0] wr_addr_ext;
    logic [ MacroAddrWidth-1:0] rd_macro_addr;
    logic [ MacroAddrWidth-1:0] wr_macro_addr;
    logic [    RowSelWidth-1:0] rd_row_sel;
    logic [    RowSelWidth-1:0] wr_row_sel;
    logic [    RowSelWidth-1:0] rd_row_sel_q;
    logic [Cols*MacroWidth-1:0] wr_data_padded;
    logic [Cols*MacroWidth-1:0] rd_data_rows   [RowSlots];
    logic [     MacroWidth-1:0] write_mask;

    // Split the addresses into tile row and macro address
    assign rd_addr_ext = ExtAddrWidth'(rd_addr);
    assign wr_addr_ext = ExtAddrWidth'(wr_addr);
    assign rd_macro_addr = rd_addr_ext[MacroAddrWidth-1:0];
    assign wr_macro_addr = wr_addr_ext[MacroAddrWidth-1:0];
    assign rd_row_sel = rd_addr_ext[ExtAddrWidth-1:MacroAddrWidth];
    assign wr_row_sel = wr_addr_ext[ExtAddrWidth-1:MacroAddrWidth];
    assign wr_data_padded = (Cols * MacroWidth)'(wr_data);
    assign write_mask = '1;

    // Remember the tile row of the last read
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_sel_q <= rd_row_sel;
      end
    end

    logic [WIDTH-1:0] rd_data_macro;

    assign rd_data_macro = rd_data_rows[rd_row_sel_q][WIDTH-1:0];

    // Keep the last read data, because the macro output is valid for one cycle only
    // read_q needs no reset, because the read data means nothing before the first read
    if (HOLD) begin : g_hold
      logic read_q;
      logic [WIDTH-1:0] rd_data_hold_q;

      always_ff @(posedge clk) begin
        read_q <= rd_en;
      end

      always_ff @(posedge clk) begin
        if (read_q) begin
          rd_data_hold_q <= rd_data_macro;
        end
      end

      assign rd_data = read_q ? rd_data_macro : rd_data_hold_q;
    end else begin : g_direct
      assign rd_data = rd_data_macro;
    end

    for (genvar row = Rows; row < RowSlots; row++) begin : g_unused_row
      assign rd_data_rows[row] = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_rd_en;
      logic tile_wr_en;

      assign tile_rd_en = rd_en && (rd_row_sel == RowSelWidth'(row));
      assign tile_wr_en = wr_en && (wr_row_sel == RowSelWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MacroWidth-1:0] tile_wr_data;
        logic [MacroWidth-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_padded[col*MacroWidth+:MacroWidth];
        assign rd_data_rows[row][col*MacroWidth+:MacroWidth] = tile_rd_data;

        case (MacroKind)
          0: begin : g_macro
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_macro_addr),
                .rdata_out(tile_rd_data),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_macro_addr),
                .wdata_in (tile_wr_data),
                .wmask_in (write_mask)
            );
          end
          1: begin : g_macro
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_macro_addr),
                .rdata_out(tile_rd_data),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_macro_addr),
                .wdata_in (tile_wr_data),
                .wmask_in (write_mask)
            );
          end
          default:
          begin : g_macro
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_macro_addr),
                .rdata_out(tile_rd_data),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_macro_addr),
                .wdata_in (tile_wr_data),
                .wmask_in (write_mask)
            );
          end
        endcase
      end
    end
  end

endmodule
