// QPN free list

module rcz_qpc_freelist
  import rcz_pkg::*;
#(
    parameter int NUM_QP  = NUM_QP_DEFAULT,
    parameter int INDEX_W = $clog2(NUM_QP)
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               list_engine_init_done,
    output logic               list_engine_empty,
    input  logic               engine_list_pop,
    output qpn_t               list_engine_pop_qpn,
    input  logic               engine_list_push,
    input  logic [INDEX_W-1:0] engine_list_push_qpn
);

  localparam int IndexW = INDEX_W;
  localparam int FillCount = NUM_QP - 2;
  localparam int CountW = $clog2(NUM_QP + 1);

  logic              fill_active_q;
  logic [IndexW-1:0] fill_index_q;
  logic              fill_last;
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic [IndexW-1:0] push_qpn;
  logic              pop;
  logic [IndexW-1:0] ram_rd_data;

  // Fill the list with 2 to NUM_QP - 1 after reset
  assign fill_last = fill_index_q == IndexW'(FillCount - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b1;
      fill_index_q  <= '0;
    end else if (fill_active_q) begin
      fill_index_q <= fill_index_q + 1'b1;
      if (fill_last) begin
        fill_active_q <= 1'b0;
      end
    end
  end

  assign push = fill_active_q || engine_list_push;
  assign push_qpn = fill_active_q ? fill_index_q + IndexW'(2) : engine_list_push_qpn;
  assign pop = engine_list_pop && !fill_active_q && count_q != '0;

  // Move the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  rcz_ram_1r1w #(
      .WIDTH(IndexW),
      .DEPTH(NUM_QP)
  ) u_ram (
      .clk    (clk),
      .rd_en  (pop),
      .rd_addr(head_q),
      .rd_data(ram_rd_data),
      .wr_en  (push),
      .wr_addr(tail_q),
      .wr_data(push_qpn)
  );

  assign list_engine_init_done = !fill_active_q;
  assign list_engine_empty = count_q == '0;
  assign list_engine_pop_qpn = QPN_W'(ram_rd_data);

endmodule
