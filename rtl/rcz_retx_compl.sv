// Tracker completion queue, one completion per cycle

module rcz_retx_compl
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int GROUP_DEPTH = 8,
    parameter int INFLIGHT_W  = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         emit_compl_group_valid,
    input  cpl_group_t                   emit_compl_group,
    input  logic        [INFLIGHT_W-1:0] inflight,
    input  tag_t                         rx_retx_arrival_next,
    output logic                         group_open,
    output logic                         retx_cq_cpl_valid,
    input  logic                         cq_retx_cpl_ready,
    output completion_t                  retx_cq_cpl,
    output logic                         retx_cq_cpl_aged
);

  localparam int CountW = $clog2(GROUP_DEPTH + 1);

  logic         [CountW-1:0] group_count;
  logic                      group_valid;
  logic                      group_pop;
  cpl_group_t                group_head;
  group_count_t              entry_q;
  group_entry_t              entry;
  logic                      cpl_fire;
  wqe_idx_t                  ring_mask;
  // Read only by the bound checker, which asserts that no push finds the queue full
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      group_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Room for every op in flight
  assign group_open = 32'(group_count) + 32'(inflight) < GROUP_DEPTH;

  rcz_fifo #(
      .WIDTH($bits(cpl_group_t)),
      .DEPTH(GROUP_DEPTH)
  ) u_group_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(emit_compl_group_valid),
      .push_ready(group_push_ready),
      .push_data (emit_compl_group),
      .pop_valid (group_valid),
      .pop_ready (group_pop),
      .pop_data  (group_head),
      .count     (group_count)
  );

  // A group that has waited longer than any tag stays in flight has passed the drain, whatever
  // its tag's number names by now, and its completions leave marked aged
  rcz_tag_age #(
      .DEPTH(GROUP_DEPTH)
  ) u_group_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .arrival_next(rx_retx_arrival_next),
      .count       (group_count),
      .pop         (group_pop),
      .head_old    (retx_cq_cpl_aged)
  );

  // Walk the entries of the head group
  assign entry = group_head.entries[entry_q[GROUP_COUNT_W-2:0]];
  assign cpl_fire = retx_cq_cpl_valid && cq_retx_cpl_ready;
  assign group_pop = cpl_fire && (entry_q + 1'b1 == group_head.count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (cpl_fire) begin
      entry_q <= group_pop ? '0 : entry_q + 1'b1;
    end
  end

  // Name the WQE by its SQ ring index, as its CQE does
  assign ring_mask = ~(wqe_idx_t'('1) << group_head.sq_log_size);

  assign retx_cq_cpl_valid = group_valid;
  assign retx_cq_cpl = '{
          qpn: group_head.qpn,
          gen: group_head.gen,
          tag: entry.tag,
          receive_side: 1'b0,
          wqe_idx: entry.wqe_idx & ring_mask,
          opcode: entry.opcode,
          status: entry.status,
          byte_len: entry.byte_len
      };

endmodule
