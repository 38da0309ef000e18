// First-word fall-through FIFO

module rcz_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int FlopBitsMax = 4096;
  localparam bit UseRam = (WIDTH * DEPTH) > FlopBitsMax;
  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int PointerWidth = $clog2(DEPTH);

  logic                  push_fire;
  logic                  pop_fire;
  logic [CountWidth-1:0] count_q;

  // Step a ring pointer
  function automatic logic [PointerWidth-1:0] pointer_next(input logic [PointerWidth-1:0] pointer);
    if (pointer == PointerWidth'(DEPTH - 1)) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  // Step a count by a write and a read
  function automatic logic [CountWidth-1:0] ram_count_step(input logic [CountWidth-1:0] value,
                                                           input logic write, input logic read);
    if (write && !read) begin
      return value + 1'b1;
    end
    if (read && !write) begin
      return value - 1'b1;
    end
    return value;
  endfunction

  assign push_ready = count_q != CountWidth'(DEPTH);
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;
  assign count = count_q;

  // Count stored words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  if (!UseRam) begin : g_flops
    logic [       WIDTH-1:0] slots    [DEPTH];
    logic [PointerWidth-1:0] wr_ptr_q;
    logic [PointerWidth-1:0] rd_ptr_q;

    // Store pushed words
    always_ff @(posedge clk) begin
      if (push_fire) begin
        slots[wr_ptr_q] <= push_data;
      end
    end

    // Advance pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (push_fire) begin
        wr_ptr_q <= pointer_next(wr_ptr_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (pop_fire) begin
        rd_ptr_q <= pointer_next(rd_ptr_q);
      end
    end

    assign pop_valid = count_q != '0;
    // Pointers stay below DEPTH, so the read is guarded only to keep it within the array
    assign pop_data = ((DEPTH == (1 << PointerWidth)) || (32'(rd_ptr_q) < DEPTH)) ?
        slots[rd_ptr_q] : '0;

  end else begin : g_ram
    // Two prefetch words sit in front of the RAM, so a read issued now lands while the
    // consumer takes the older word and push and pop still run every cycle.
    localparam int PrefetchDepth = 2;

    logic [  CountWidth-1:0] ram_count_q;
    logic [PointerWidth-1:0] wr_ptr_q;
    logic [PointerWidth-1:0] rd_ptr_q;
    logic                    read_pending_q;
    logic [             1:0] prefetch_count_q;
    logic [       WIDTH-1:0] prefetch_head_q;
    logic [       WIDTH-1:0] prefetch_tail_q;
    logic [       WIDTH-1:0] ram_rd_data;
    logic [             1:0] prefetch_kept;
    logic [             1:0] prefetch_filled;
    logic [             1:0] filled_hold;
    logic [             1:0] filled_pop;
    logic                    ram_empty;
    logic                    bypass_room_hold;
    logic                    bypass_room_pop;
    logic                    bypass_hold;
    logic                    bypass_pop;
    logic                    ram_rd_en_hold;
    logic                    ram_rd_en_pop;
    logic [  CountWidth-1:0] ram_count_hold_push;
    logic [  CountWidth-1:0] ram_count_hold_idle;
    logic [  CountWidth-1:0] ram_count_pop_push;
    logic [  CountWidth-1:0] ram_count_pop_idle;
    logic [  CountWidth-1:0] ram_count_hold;
    logic [  CountWidth-1:0] ram_count_pop;
    logic                    bypass;
    logic                    ram_wr_en;
    logic                    ram_rd_en;
    logic [       WIDTH-1:0] incoming_first;
    logic                    head_en;
    logic                    tail_en;
    logic [       WIDTH-1:0] head_next;
    logic [       WIDTH-1:0] tail_next;

    // Words left after the pop and after the pending read lands
    assign prefetch_kept = prefetch_count_q - {1'b0, pop_fire};
    assign prefetch_filled = prefetch_kept + {1'b0, read_pending_q};

    // Route the push past the RAM when the RAM is empty and a prefetch word is free.
    // Both outcomes of the pop are worked out ahead, because the pop comes late in the cycle.
    assign filled_hold = prefetch_count_q + {1'b0, read_pending_q};
    assign filled_pop = filled_hold - 2'd1;
    assign ram_empty = ram_count_q == '0;
    assign bypass_room_hold = ram_empty && (filled_hold < 2'(PrefetchDepth));
    assign bypass_room_pop = ram_empty && (filled_pop < 2'(PrefetchDepth));
    assign bypass_hold = push_fire && bypass_room_hold;
    assign bypass_pop = push_fire && bypass_room_pop;
    assign ram_rd_en_hold = !ram_empty && (filled_hold < 2'(PrefetchDepth));
    assign ram_rd_en_pop = !ram_empty && (filled_pop < 2'(PrefetchDepth));
    assign bypass = pop_fire ? bypass_pop : bypass_hold;
    assign ram_wr_en = push_fire && !bypass;
    assign ram_rd_en = pop_fire ? ram_rd_en_pop : ram_rd_en_hold;

    // Step the RAM count for every outcome of the push and the pop, so both only select
    assign ram_count_hold_push = ram_count_step(ram_count_q, !bypass_room_hold, ram_rd_en_hold);
    assign ram_count_hold_idle = ram_count_step(ram_count_q, 1'b0, ram_rd_en_hold);
    assign ram_count_pop_push = ram_count_step(ram_count_q, !bypass_room_pop, ram_rd_en_pop);
    assign ram_count_pop_idle = ram_count_step(ram_count_q, 1'b0, ram_rd_en_pop);
    assign ram_count_hold = push_fire ? ram_count_hold_push : ram_count_hold_idle;
    assign ram_count_pop = push_fire ? ram_count_pop_push : ram_count_pop_idle;

    rcz_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .HOLD (1'b0)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_rd_en),
        .rd_addr(rd_ptr_q),
        .rd_data(ram_rd_data),
        .wr_en  (ram_wr_en),
        .wr_addr(wr_ptr_q),
        .wr_data(push_data)
    );

    // Track RAM occupancy and pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else begin
        ram_count_q <= pop_fire ? ram_count_pop : ram_count_hold;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (ram_wr_en) begin
        wr_ptr_q <= pointer_next(wr_ptr_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (ram_rd_en) begin
        rd_ptr_q <= pointer_next(rd_ptr_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending_q <= 1'b0;
      end else begin
        read_pending_q <= ram_rd_en;
      end
    end

    // Track prefetch occupancy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetch_count_q <= '0;
      end else begin
        prefetch_count_q <= prefetch_filled + {1'b0, bypass};
      end
    end

    // Shift the prefetch words and append the landing read, then the bypassed push
    assign incoming_first = read_pending_q ? ram_rd_data : push_data;

    always_comb begin
      head_en   = 1'b0;
      tail_en   = 1'b0;
      head_next = prefetch_tail_q;
      tail_next = incoming_first;
      case (prefetch_kept)
        2'd0: begin
          head_en   = read_pending_q || bypass;
          head_next = incoming_first;
          tail_en   = read_pending_q && bypass;
          tail_next = push_data;
        end
        2'd1: begin
          head_en = pop_fire;
          tail_en = read_pending_q || bypass;
        end
        default: begin
          head_en = 1'b0;
          tail_en = 1'b0;
        end
      endcase
    end

    always_ff @(posedge clk) begin
      if (head_en) begin
        prefetch_head_q <= head_next;
      end
    end

    always_ff @(posedge clk) begin
      if (tail_en) begin
        prefetch_tail_q <= tail_next;
      end
    end

    assign pop_valid = prefetch_count_q != '0;
    assign pop_data  = prefetch_head_q;
  end

endmodule
