// Read response engine checker

module rcz_rresp_chk
  import rcz_pkg::*;
#(
    parameter int WRITE_COUNT_W = 16,
    parameter int FRAME_COUNT_W = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               resp_rresp_job_valid,
    input logic                               rresp_resp_job_ready,
    input read_job_t                          resp_rresp_job,
    input logic                               resp_rresp_job_reset,
    input logic                               qpc_rresp_cfg_valid,
    input logic                               rresp_qpc_cfg_ready,
    input qp_cfg_t                            qpc_rresp_cfg,
    input logic                               rresp_qpc_tx_busy,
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
    input logic                               build_rresp_error_valid,
    input qpn_t                               build_rresp_error_qpn,
    input gen_t                               build_rresp_error_gen,
    input logic                               rresp_resp_done_valid,
    input logic                               resp_rresp_done_ready,
    input read_job_done_t                     rresp_resp_done,
    input logic                               rresp_qpc_err_valid,
    input logic                               qpc_rresp_err_ready,
    input qp_err_t                            rresp_qpc_err,
    input logic                               fence_advance,
    input logic           [WRITE_COUNT_W-1:0] fence_distance,
    input logic                               seg_emit,
    // Only the fields that name the frame's job are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input tx_rsp_desc_t                       seg_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [FRAME_COUNT_W-1:0] emit_count,
    input logic           [FRAME_COUNT_W-1:0] report_count,
    input logic                               seg_load,
    input logic                               slots_full,
    input logic           [          JOB_W:0] alloc_ptr,
    input logic           [          JOB_W:0] retire_ptr,
    input qpn_t                               slot_qpn               [1<<JOB_W],
    input gen_t                               slot_gen               [1<<JOB_W],
    input logic           [   (1<<JOB_W)-1:0] slot_finished,
    input logic           [   (1<<JOB_W)-1:0] slot_done,
    input logic           [   (1<<JOB_W)-1:0] slot_error,
    input logic                               rewind,
    input logic                               replay,
    input logic                               err_push,
    input logic                               err_push_ready,
    input job_t                               err_slot
);

  // The reset is read as a level by disable iff, not as a clocked input
  /* verilator lint_off SYNCASYNCNET */

  localparam int Slots = 1 << JOB_W;
  localparam int Frames = 1 << FRAME_COUNT_W;
  localparam int OutstandingMax = (1 << (FRAME_COUNT_W - 1)) - 1;
  // Jobs between the intake and their slot, more than the job queue and both stages hold
  localparam int IntakeW = 6;
  localparam int ResetCountW = 16;

  // The job of one response frame handed to the builder
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    job_t job;
  } frame_t;

  logic   [          JOB_W:0] used;
  logic   [          JOB_W:0] error_job_age;
  logic   [FRAME_COUNT_W-1:0] outstanding;
  frame_t                     frames_q        [Frames];
  frame_t                     report_expected;
  logic                       cfg_fire;
  logic                       cfg_stop;
  logic                       cfg_report;
  logic   [       Frames-1:0] stop_watch;
  logic   [       Frames-1:0] stop_watch_q;
  logic   [   (1<<QPN_W)-1:0] quiet_q;

  // Row resets of each QP, and the count each job saw as it came in
  typedef logic [ResetCountW-1:0] reset_count_t;
  reset_count_t               resets_q       [  1<<QPN_W];
  reset_count_t               intake_stamp_q [1<<IntakeW];
  logic         [IntakeW-1:0] intake_in_q;
  logic         [IntakeW-1:0] intake_out_q;
  reset_count_t               slot_stamp_q   [     Slots];
  logic                       done_offered_q;
  logic                       job_fire;

  assign used = alloc_ptr - retire_ptr;
  assign error_job_age = (JOB_W + 1)'(job_t'(build_rresp_done_job - retire_ptr[JOB_W-1:0]));
  assign outstanding = emit_count - report_count;
  assign cfg_fire = qpc_rresp_cfg_valid && rresp_qpc_cfg_ready;
  assign cfg_stop = !(qpc_rresp_cfg.state == QPS_RTR || qpc_rresp_cfg.state == QPS_RTS ||
      qpc_rresp_cfg.state == QPS_SQD || (qpc_rresp_cfg.state == QPS_ERR &&
      !qpc_rresp_cfg.by_command));
  assign cfg_report = qpc_rresp_cfg.by_command && (qpc_rresp_cfg.kind == CFG_ROW_RESET ||
      (qpc_rresp_cfg.kind == CFG_STATE &&
       (qpc_rresp_cfg.state == QPS_ERR || qpc_rresp_cfg.state == QPS_RST)));

  // Record each response frame handed out, by its place in the frame count
  always_ff @(posedge clk) begin
    if (rst_n && seg_emit) begin
      frames_q[emit_count] <= '{qpn: seg_desc.qpn, gen: seg_desc.gen, job: seg_desc.job};
    end
  end

  assign report_expected = frames_q[report_count];

  // Watch the unreported frames of a QP that a command stops, until each is reported
  always_comb begin
    for (int index = 0; index < Frames; index++) begin
      stop_watch[index] = stop_watch_q[index];
      if (cfg_fire && cfg_report && FRAME_COUNT_W'(index) - report_count < outstanding &&
          frames_q[index].qpn == qpc_rresp_cfg.qpn) begin
        stop_watch[index] = 1'b1;
      end
      if (build_rresp_done_valid && FRAME_COUNT_W'(index) == report_count) begin
        stop_watch[index] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_watch_q <= '0;
    end else begin
      stop_watch_q <= stop_watch;
    end
  end

  // QPs whose stop has been taken and that are not live again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (cfg_fire) begin
      quiet_q[qpc_rresp_cfg.qpn] <= cfg_stop;
    end
  end

  // Stamp every job with its QP's row resets so far, and carry the stamp into its slot. A job
  // that comes in marked has been passed by a row reset in the responder, so its stamp is one
  // behind.
  assign job_fire = resp_rresp_job_valid && rresp_resp_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qpn = 0; qpn < (1 << QPN_W); qpn++) resets_q[qpn] <= '0;
    end else if (cfg_fire && qpc_rresp_cfg.kind == CFG_ROW_RESET) begin
      resets_q[qpc_rresp_cfg.qpn] <= resets_q[qpc_rresp_cfg.qpn] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_in_q  <= '0;
      intake_out_q <= '0;
    end else begin
      if (job_fire) intake_in_q <= intake_in_q + 1'b1;
      if (seg_load) intake_out_q <= intake_out_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && job_fire) begin
      intake_stamp_q[intake_in_q] <= resets_q[resp_rresp_job.qpn] -
          reset_count_t'(resp_rresp_job_reset);
    end
    if (rst_n && seg_load) begin
      slot_stamp_q[alloc_ptr[JOB_W-1:0]] <= intake_stamp_q[intake_out_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_offered_q <= 1'b0;
    end else begin
      done_offered_q <= rresp_resp_done_valid && !resp_rresp_done_ready;
    end
  end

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

  // The builder reports each frame handed out, once and in order
  report_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    build_rresp_done_valid |-> outstanding != '0 &&
        report_expected.qpn == build_rresp_done_qpn &&
        report_expected.gen == build_rresp_done_gen &&
        report_expected.job == build_rresp_done_job &&
        !slot_done[build_rresp_done_job] &&
        slot_qpn[build_rresp_done_job] == build_rresp_done_qpn &&
        slot_gen[build_rresp_done_job] == build_rresp_done_gen);

  outstanding_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding <= FRAME_COUNT_W'(OutstandingMax));

  // A job is done only when it has finished and the builder has reported all its frames
  retire_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_resp_done_valid |-> slot_finished[retire_ptr[JOB_W-1:0]] &&
        !(outstanding != '0 && frames_q[report_count].job == retire_ptr[JOB_W-1:0]));

  // Every broadcast is taken at once. A command's stop is reported from the next cycle until
  // every frame of the QP handed out before it has been reported, and no frame of the QP is
  // handed out from the stop's first cycle until the QP is live again.
  cfg_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) qpc_rresp_cfg_valid |-> rresp_qpc_cfg_ready);

  stop_report_a :
  assert property (@(posedge clk) disable iff (!rst_n) stop_watch_q != '0 |-> rresp_qpc_tx_busy);

  stop_emit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_emit |-> !quiet_q[seg_desc.qpn] &&
        !(qpc_rresp_cfg_valid && cfg_stop && qpc_rresp_cfg.qpn == seg_desc.qpn));

  // A rewind names a held job, hands out no frame in its cycle, and the fence stage loads no job
  // until the replay is over
  rewind_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rewind |-> build_rresp_done_valid && error_job_age < used && !seg_emit);

  replay_load_a :
  assert property (@(posedge clk) disable iff (!rst_n) replay |-> !seg_load);

  // A payload error comes with its frame's report, or later for discarded payload, and names
  // the frame's job while its slot is still held
  error_with_report_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    build_rresp_error_valid |-> error_job_age < used &&
        build_rresp_error_qpn == slot_qpn[build_rresp_done_job] &&
        build_rresp_error_gen == slot_gen[build_rresp_done_job]);

  // A job leaves only once its error has been handed on
  error_before_retire_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_resp_done_valid |-> !slot_error[retire_ptr[JOB_W-1:0]]);

  // A job that a row reset of its QP has passed hands out no frame, begins no done report and
  // raises no QP error, however often the generation has come round
  intake_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    IntakeW'(intake_in_q - intake_out_q) < IntakeW'(1 << (IntakeW - 1)) &&
        !(seg_load && intake_in_q == intake_out_q));

  reset_emit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_emit |-> slot_stamp_q[seg_desc.job] == resets_q[seg_desc.qpn]);

  reset_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rresp_resp_done_valid && !done_offered_q |->
        slot_stamp_q[retire_ptr[JOB_W-1:0]] == resets_q[slot_qpn[retire_ptr[JOB_W-1:0]]]);

  reset_error_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_push && err_push_ready |-> slot_stamp_q[err_slot] == resets_q[slot_qpn[err_slot]]);

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rresp_resp_job_ready,
        rresp_qpc_cfg_ready,
        rresp_qpc_tx_busy,
        rresp_dma_rd_req_valid,
        rresp_build_rsp_valid,
        rresp_resp_done_valid,
        rresp_qpc_err_valid
      }
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
