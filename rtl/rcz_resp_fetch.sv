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
  logic                      cmd_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      cmd_valid;
  logic                      cmd_pop;
  fetch_cmd_t                cmd;
  logic                      second_q;
  wqe_idx_t                  wqe_idx;
  wqe_idx_t                  ring_mask;
  addr_t                     wqe_addr;
  logic                      id_available;
  logic        [IdWidth-1:0] id_free;
  logic                      issue;
  logic                      out_valid_q;
  dma_rd_req_t               out_req_q;
  logic        [    IDS-1:0] busy_q;
  read_entry_t               table_q        [IDS];
  logic        [IdWidth-1:0] beat_id;
  rq_wqe_t                   beat_wqe;
  logic                      return_valid;
  logic        [IdWidth-1:0] return_id;
  // The WQE position was used on arrival, and the reserved word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  read_entry_t               return_entry;
  rq_wqe_t                   return_wqe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      return_error;
  logic                      return_take;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        1:0] return_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue the commands of the modify stage
  rcz_fifo #(
      .WIDTH($bits(fetch_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pipe_fetch_cmd_valid),
      .push_ready(cmd_push_ready),
      .push_data (pipe_fetch_cmd),
      .pop_valid (cmd_valid),
      .pop_ready (cmd_pop),
      .pop_data  (cmd),
      .count     (fetch_cmd_count)
  );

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
  end

endmodule
