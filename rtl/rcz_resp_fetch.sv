// Responder receive WQE fetch

module rcz_resp_fetch
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
#(
    parameter int IDS = 16,
    parameter int CMD_DEPTH = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   pipe_fetch_cmd_valid,
    input  fetch_cmd_t                             pipe_fetch_cmd,
    input  logic                                   modify_fetch_row_reset,
    input  qpn_t                                   modify_fetch_row_reset_qpn,
    output logic         [$clog2(CMD_DEPTH+1)-1:0] fetch_cmd_count,
    output logic                                   resp_dma_rd_req_valid,
    input  logic                                   dma_rd_resp_req_ready,
    output dma_rd_req_t                            resp_dma_rd_req,
    input  logic                                   dma_rd_resp_beat_valid,
    output logic                                   resp_dma_rd_beat_ready,
    // Every read is one beat, so the beat index and last flag are left to the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_beat_t                           dma_rd_resp_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   fetch_op_valid,
    output resp_op_t                               fetch_op,
    input  logic                                   fetch_op_take,
    output logic         [                IDS-1:0] fetch_ids_busy
);

  localparam int IdWidth = $clog2(IDS);
  localparam int WqePerBeat = BEAT_BYTES / RQ_WQE_BYTES;
  localparam int PositionWidth = $clog2(WqePerBeat);
  localparam int WqeShift = $clog2(RQ_WQE_BYTES);
  localparam int CmdPointerWidth = $clog2(CMD_DEPTH);
  localparam int CmdCountWidth = $clog2(CMD_DEPTH + 1);

  // Check parameters
  if (IDS < 2 || IDS > (1 << RD_TAG_W) || (IDS & (IDS - 1)) != 0) begin : g_bad_ids
    $error("IDS must be a power of two of at least 2");
  end

  // One outstanding WQE read
  typedef struct packed {
    qpn_t                     qpn;
    gen_t                     gen;
    wqe_idx_t                 wqe_idx;
    logic [PositionWidth-1:0] position;
  } read_entry_t;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              cmd_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              cmd_push;
  logic                              cmd_valid;
  logic                              cmd_pop;
  fetch_cmd_t                        cmd;
  fetch_cmd_t                        cmd_slots_q     [CMD_DEPTH];
  logic        [      CMD_DEPTH-1:0] cmd_reset_q;
  logic        [      CMD_DEPTH-1:0] cmd_reset_match;
  logic                              cmd_push_reset;
  logic                              cmd_reset;
  logic        [CmdPointerWidth-1:0] cmd_write_q;
  logic        [CmdPointerWidth-1:0] cmd_read_q;
  logic        [  CmdCountWidth-1:0] cmd_count_q;
  logic        [            IDS-1:0] id_reset_q;
  logic                              second_q;
  wqe_idx_t                          wqe_idx;
  wqe_idx_t                          ring_mask;
  addr_t                             wqe_addr;
  logic                              id_available;
  logic        [        IdWidth-1:0] id_free;
  logic                              issue;
  logic                              out_valid_q;
  dma_rd_req_t                       out_req_q;
  logic        [            IDS-1:0] busy_q;
  read_entry_t                       table_q         [      IDS];
  logic        [        IdWidth-1:0] beat_id;
  rq_wqe_t                           beat_wqe;
  logic                              return_valid;
  logic        [        IdWidth-1:0] return_id;
  // The WQE position was used on arrival, and the reserved word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  read_entry_t                       return_entry;
  rq_wqe_t                           return_wqe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              return_error;
  logic                              return_take;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                1:0] return_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Step a command queue pointer
  function automatic logic [CmdPointerWidth-1:0] cmd_pointer_next(
      input logic [CmdPointerWidth-1:0] pointer);
    if (pointer == CmdPointerWidth'(CMD_DEPTH - 1)) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  // Queue the commands of the modify stage
  assign cmd_push_ready = cmd_count_q != CmdCountWidth'(CMD_DEPTH);
  assign cmd_push = pipe_fetch_cmd_valid && cmd_push_ready;
  assign cmd_valid = cmd_count_q != '0;
  assign cmd = cmd_slots_q[cmd_read_q];
  assign fetch_cmd_count = cmd_count_q;

  always_ff @(posedge clk) begin
    if (cmd_push) begin
      cmd_slots_q[cmd_write_q] <= pipe_fetch_cmd;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_write_q <= '0;
      cmd_read_q  <= '0;
      cmd_count_q <= '0;
    end else begin
      if (cmd_push) begin
        cmd_write_q <= cmd_pointer_next(cmd_write_q);
      end
      if (cmd_pop) begin
        cmd_read_q <= cmd_pointer_next(cmd_read_q);
      end
      if (cmd_push && !cmd_pop) begin
        cmd_count_q <= cmd_count_q + 1'b1;
      end else if (cmd_pop && !cmd_push) begin
        cmd_count_q <= cmd_count_q - 1'b1;
      end
    end
  end

  // Mark the commands of a QP that a row reset passes
  // The command pushed in the cycle of the reset came from an op ahead of it, so it is marked too.
  assign cmd_push_reset = modify_fetch_row_reset &&
      pipe_fetch_cmd.qpn == modify_fetch_row_reset_qpn;

  always_comb begin
    for (int entry = 0; entry < CMD_DEPTH; entry++) begin
      cmd_reset_match[entry] = modify_fetch_row_reset &&
          cmd_slots_q[entry].qpn == modify_fetch_row_reset_qpn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_reset_q <= '0;
    end else begin
      for (int entry = 0; entry < CMD_DEPTH; entry++) begin
        if (cmd_push && cmd_write_q == CmdPointerWidth'(entry)) begin
          cmd_reset_q[entry] <= cmd_push_reset;
        end else if (cmd_reset_match[entry]) begin
          cmd_reset_q[entry] <= 1'b1;
        end
      end
    end
  end

  assign cmd_reset = cmd_reset_q[cmd_read_q] || cmd_reset_match[cmd_read_q];

  // Address the WQE inside its ring
  assign wqe_idx   = cmd.first + wqe_idx_t'(second_q);
  assign ring_mask = ~(wqe_idx_t'('1) << cmd.rq_log_size);
  assign wqe_addr  = cmd.rq_base + (ADDR_W'(wqe_idx & ring_mask) << WqeShift);

  // Pick the lowest free read ID
  always_comb begin
    id_available = 1'b0;
    id_free = '0;
    for (int id = IDS - 1; id >= 0; id--) begin
      if (!busy_q[id]) begin
        id_available = 1'b1;
        id_free = IdWidth'(id);
      end
    end
  end

  // Issue one WQE read per cycle into the output register
  assign issue   = cmd_valid && id_available && (!out_valid_q || dma_rd_resp_req_ready);
  assign cmd_pop = issue && (!cmd.two || second_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (issue) begin
      second_q <= cmd.two && !second_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (issue) begin
      out_valid_q <= 1'b1;
    end else if (dma_rd_resp_req_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      out_req_q <= '{addr: wqe_addr, length: pkt_len_t'(RQ_WQE_BYTES), tag: RD_TAG_W'(id_free)};
    end
  end

  assign resp_dma_rd_req_valid = out_valid_q;
  assign resp_dma_rd_req = out_req_q;

  // Remember what each read ID brings back
  always_ff @(posedge clk) begin
    if (issue) begin
      table_q[id_free] <= '{
          qpn: cmd.qpn,
          gen: cmd.gen,
          wqe_idx: wqe_idx,
          position: wqe_addr[WqeShift+:PositionWidth]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (issue && id_free == IdWidth'(id)) begin
          busy_q[id] <= 1'b1;
        end else if (return_take && return_id == IdWidth'(id)) begin
          busy_q[id] <= 1'b0;
        end
      end
    end
  end

  assign fetch_ids_busy = busy_q;

  // Mark the reads of a QP that a row reset passes, until the fetch op is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_reset_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (issue && id_free == IdWidth'(id)) begin
          id_reset_q[id] <= cmd_reset;
        end else if (busy_q[id] && modify_fetch_row_reset &&
                     table_q[id].qpn == modify_fetch_row_reset_qpn) begin
          id_reset_q[id] <= 1'b1;
        end
      end
    end
  end

  // Keep only the WQE of each returned beat
  assign beat_id = dma_rd_resp_beat.tag[IdWidth-1:0];
  assign beat_wqe = rq_wqe_t'(dma_rd_resp_beat.data[table_q[beat_id].position*RQ_WQE_BYTES*8+:
                                                   RQ_WQE_BYTES*8]);

  rcz_fifo #(
      .WIDTH(IdWidth + $bits(rq_wqe_t) + 1),
      .DEPTH(2)
  ) u_return (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dma_rd_resp_beat_valid),
      .push_ready(resp_dma_rd_beat_ready),
      .push_data ({beat_id, beat_wqe, dma_rd_resp_beat.error}),
      .pop_valid (return_valid),
      .pop_ready (fetch_op_take),
      .pop_data  ({return_id, return_wqe, return_error}),
      .count     (return_count)
  );

  // Turn each returned WQE into a slice op
  assign return_entry = table_q[return_id];
  assign return_take = return_valid && fetch_op_take;
  assign fetch_op_valid = return_valid;

  always_comb begin
    fetch_op = '0;
    fetch_op.kind = KIND_FETCH;
    fetch_op.qpn = return_entry.qpn;
    fetch_op.gen = return_entry.gen;
    fetch_op.wqe_idx = return_entry.wqe_idx;
    fetch_op.wqe_addr = return_wqe.addr;
    fetch_op.wqe_length = return_wqe.length;
    fetch_op.error = return_error;
    fetch_op.reset_marked = id_reset_q[return_id];
  end

endmodule
