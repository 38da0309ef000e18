// Single-port RAM wrapper

module rcz_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    // Keep read data until the next read; clear it where data is taken the cycle after the read
    parameter bit HOLD  = 1'b1
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int MacroKinds = 15;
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
      0: return 256;
      1: return 39;
      2: return 256;
      3: return 64;
      4: return 32;
      5: return 34;
      6: return 21;
      7: return 25;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 8;
      12: return 20;
      13: return 22;
      default: return 46;
    endcase
  endfunction

  function automatic int macro_depth(input int kind);
    case (kind)
      0: return 256;
      1: return 2048;
      2: return 64;
      3: return 128;
      4: return 256;
      5: return 256;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 512;
      12: return 64;
      13: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic longint macro_size_x(input int kind);
    case (kind)
      0: return 3325;
      1: return 2033;
      2: return 3325;
      3: return 1672;
      4: return 836;
      5: return 893;
      6: return 551;
      7: return 1311;
      8: return 1463;
      9: return 1672;
      10: return 1672;
      11: return 418;
      12: return 532;
      13: return 589;
      default: return 608;
    endcase
  endfunction

  function automatic longint macro_size_y(input int kind);
    case (kind)
      0: return 8400;
      1: return 16660;
      2: return 4680;
      3: return 2160;
      4: return 4200;
      5: return 4200;
      6: return 1120;
      7: return 600;
      8: return 600;
      9: return 8400;
      10: return 4200;
      11: return 4200;
      12: return 1120;
      13: return 1120;
      default: return 1120;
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
    logic [WIDTH-1:0] memory   [1 << $clog2(DEPTH)];
    logic             in_range;

    assign in_range = (DEPTH == (1 << $clog2(DEPTH))) || (32'(addr) < DEPTH);

    // Write
    always_ff @(posedge clk) begin
      if (en && we && in_range) begin
        memory[addr] <= wdata;
      end
    end

    // Read and hold
    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= in_range ? memory[addr] : '0;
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

    logic [  ExtAddrWidth-1:0] addr_ext;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [   RowSelWidth-1:0] row_sel;
    logic [   RowSelWidth-1:0] row_sel_q;
    logic [Cols*MacroWidth-1:0] wdata_padded;
    logic [Cols*MacroWidth-1:0] rdata_rows[RowSlots];

    // Split the address into tile row and macro address
    assign addr_ext = ExtAddrWidth'(addr);
    assign macro_addr = addr_ext[MacroAddrWidth-1:0];
    assign row_sel = addr_ext[ExtAddrWidth-1:MacroAddrWidth];
    assign wdata_padded = (Cols * MacroWidth)'(wdata);

    // Remember the tile row of the last read
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_sel_q <= row_sel;
      end
    end

    logic [WIDTH-1:0] rdata_macro;

    assign rdata_macro = rdata_rows[row_sel_q][WIDTH-1:0];

    // Keep the last read data, because the macro output is valid for one cycle only
    // read_q needs no reset, because the read data means nothing before the first read
    if (HOLD) begin : g_hold
      logic read_q;
      logic [WIDTH-1:0] rdata_hold_q;

      always_ff @(posedge clk) begin
        read_q <= en && !we;
      end

      always_ff @(posedge clk) begin
        if (read_q) begin
          rdata_hold_q <= rdata_macro;
        end
      end

      assign rdata = read_q ? rdata_macro : rdata_hold_q;
    end else begin : g_direct
      assign rdata = rdata_macro;
    end

    for (genvar row = Rows; row < RowSlots; row++) begin : g_unused_row
      assign rdata_rows[row] = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_en;

      assign tile_en = en && (row_sel == RowSelWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[col*MacroWidth+:MacroWidth];
        assign rdata_rows[row][col*MacroWidth+:MacroWidth] = tile_rdata;

        case (MacroKind)
          0: begin : g_macro
            fakeram7_256x256 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          1: begin : g_macro
            fakeram7_2048x39 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          2: begin : g_macro
            fakeram7_64x256 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          3: begin : g_macro
            fakeram7_128x64 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          4: begin : g_macro
            fakeram7_256x32 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          5: begin : g_macro
            fakeram7_256x34 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          6: begin : g_macro
            fakeram7_64x21 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          7: begin : g_macro
            fakeram7_64x25 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          8: begin : g_macro
            fakeram7_64x28 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          9: begin : g_macro
            fakeram_256x128 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          10: begin : g_macro
            fakeram_256x64 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          11: begin : g_macro
            fakeram_512x8 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          12: begin : g_macro
            fakeram_64x20 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          13: begin : g_macro
            fakeram_64x22 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : g_macro
            fakeram_32x46 u_macro (
                .clk   (clk),
                .ce_in (tile_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        endcase
      end
    end
  end

endmodule
