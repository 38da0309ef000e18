// Read response engine checker

module rcz_rresp_chk
  import rcz_pkg::*;
#(
    parameter int WRITE_COUNT_W = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               resp_rresp_job_valid,
    input logic                               rresp_resp_job_ready,
    input read_job_t                          resp_rresp_job,
    input logic                               qpc_rresp_cfg_valid,
    input logic                               rresp_qpc_cfg_ready,
    input qp_cfg_t                            qpc_rresp_cfg,
    input logic                               rresp_dma_rd_req_valid,
    input logic                               dma_rd_rresp_req_ready,
    input dma_rd_req_t                        rresp_dma_rd_req,
    input logic                               rresp_build_rsp_valid,
    input logic                               build_rresp_rsp_ready,
    input tx_rsp_desc_t                       rresp_build_rsp,
    input logic                               build_rresp_done_valid,
    input qpn_t                               build_rresp_done_qpn,
    input gen_t                               build_rresp_done_gen,
    input job_t                               build_rresp_done_job,
    input logic                               rresp_resp_done_valid,
    input logic                               resp_rresp_done_ready,
    input read_job_done_t                     rresp_resp_done,
    input logic                               rresp_qpc_err_valid,
    input logic                               qpc_rresp_err_ready,
    input qp_err_t                            rresp_qpc_err,
    input logic                               fence_advance,
    input logic           [WRITE_COUNT_W-1:0] fence_distance,
    input logic                               seg_emit,
    input logic                               seg_last,
    input job_t                               seg_slot,
    input logic                               seg_load,
    input logic                               slots_full,
    input logic           [          JOB_W:0] alloc_ptr,
    input logic           [          JOB_W:0] retire_ptr,
    input qpn_t                               slot_qpn              [1<<JOB_W],
    input gen_t                               slot_gen              [1<<JOB_W],
    input logic           [   (1<<JOB_W)-1:0] slot_done
);

  // The reset is read as a level by disable iff, not as a clocked input
  /* verilator lint_off SYNCASYNCNET */

  localparam int Slots = 1 << JOB_W;

  logic [Slots-1:0] awaiting_report_q;
  logic [  JOB_W:0] used;

  // Slots whose last response descriptor is out and whose report is due
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_report_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (seg_emit && seg_last && seg_slot == job_t'(slot)) begin
          awaiting_report_q[slot] <= 1'b1;
        end else if (build_rresp_done_valid && build_rresp_done_job == job_t'(slot)) begin
          awaiting_report_q[slot] <= 1'b0;
        end
      end
    end
  end

  assign used = alloc_ptr - retire_ptr;

  // Handshakes hold until taken
  job_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_rresp_job_valid && !rresp_resp_job_ready |=> resp_rresp_job_valid && $stable(
      resp_rresp_job
  ));

  cfg_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_rresp_cfg_valid && !rresp_qpc_cfg_ready |=> qpc_rresp_cfg_valid && $stable(
      qpc_rresp_cfg
  ));

  read_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_dma_rd_req_valid && !dma_rd_rresp_req_ready |=> rresp_dma_rd_req_valid && $stable(
      rresp_dma_rd_req
  ));

  rsp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_build_rsp_valid && !build_rresp_rsp_ready |=> rresp_build_rsp_valid && $stable(
      rresp_build_rsp
  ));

  done_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_resp_done_valid && !resp_rresp_done_ready |=> rresp_resp_done_valid && $stable(
      rresp_resp_done
  ));

  err_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_qpc_err_valid && !qpc_rresp_err_ready |=> rresp_qpc_err_valid && $stable(
      rresp_qpc_err
  ));

  // Reads stay within what the read DMA takes
  read_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_dma_rd_req_valid |-> rresp_dma_rd_req.length != '0 &&
        rresp_dma_rd_req.length <= pkt_len_t'(PMTU_MAX_MAX));

  rsp_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_build_rsp_valid |-> rresp_build_rsp.payload_length <= pkt_len_t'(PMTU_MAX_MAX) &&
        opcode_has_aeth(
      rresp_build_rsp.opcode
  ) == (rresp_build_rsp.opcode != OP_READ_RESP_MIDDLE) && rresp_build_rsp.job_last ==
      (rresp_build_rsp.opcode == OP_READ_RESP_LAST || rresp_build_rsp.opcode == OP_READ_RESP_ONLY));

  // No job leaves the fence before the writes it waits for are answered
  fence_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_advance |-> !fence_distance[WRITE_COUNT_W-1]);

  // Job slots
  slots_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) used <= (JOB_W + 1)'(Slots));

  slots_load_a :
  assert property (@(posedge clk) disable iff (!rst_n) seg_load |-> !slots_full);

  report_due_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    build_rresp_done_valid |-> awaiting_report_q[build_rresp_done_job] &&
        !slot_done[build_rresp_done_job] &&
        slot_qpn[build_rresp_done_job] == build_rresp_done_qpn &&
        slot_gen[build_rresp_done_job] == build_rresp_done_gen);

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rresp_resp_job_ready,
        rresp_qpc_cfg_ready,
        rresp_dma_rd_req_valid,
        rresp_build_rsp_valid,
        rresp_resp_done_valid,
        rresp_qpc_err_valid
      }
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
