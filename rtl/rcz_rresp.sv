// Read response engine

module rcz_rresp
  import rcz_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int JOB_DEPTH = 8,
    parameter int OUT_DEPTH = 4,
    parameter int WRITE_COUNT_W = 16
) (
    input  logic                               clk,
    input  logic                               rst_n,
    output logic                               rresp_qpc_init_done,
    input  logic                               resp_rresp_job_valid,
    output logic                               rresp_resp_job_ready,
    input  read_job_t                          resp_rresp_job,
    input  logic                               resp_rresp_job_aged,
    input  logic                               resp_rresp_job_reset,
    input  tag_t                               rx_rresp_drain_next,
    input  tag_t                               rx_rresp_arrival_next,
    input  logic           [WRITE_COUNT_W-1:0] dma_wr_fence_issued,
    input  logic           [WRITE_COUNT_W-1:0] dma_wr_fence_responded,
    input  logic                               qpc_rresp_cfg_valid,
    output logic                               rresp_qpc_cfg_ready,
    output logic                               rresp_qpc_tx_busy,
    // Jobs stop on the generation, the state and whether a command made the change; the kind
    // decides whether the change is reported
    /* verilator lint_off UNUSEDSIGNAL */
    input  qp_cfg_t                            qpc_rresp_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               rresp_dma_rd_req_valid,
    input  logic                               dma_rd_rresp_req_ready,
    output dma_rd_req_t                        rresp_dma_rd_req,
    output logic                               rresp_build_rsp_valid,
    input  logic                               build_rresp_rsp_ready,
    output tx_rsp_desc_t                       rresp_build_rsp,
    input  logic                               build_rresp_done_valid,
    // Reports come in descriptor order, so a count finds the job; the checker compares these
    /* verilator lint_off UNUSEDSIGNAL */
    input  qpn_t                               build_rresp_done_qpn,
    input  gen_t                               build_rresp_done_gen,
    /* verilator lint_on UNUSEDSIGNAL */
    input  job_t                               build_rresp_done_job,
    input  logic                               build_rresp_done_replay,
    input  wire_psn_t                          build_rresp_done_psn,
    input  logic                               build_rresp_error_valid,
    // An error names its frame's job, which names the QP; the checker compares these
    /* verilator lint_off UNUSEDSIGNAL */
    input  qpn_t                               build_rresp_error_qpn,
    input  gen_t                               build_rresp_error_gen,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               build_rresp_error_hold,
    output logic                               rresp_resp_done_valid,
    input  logic                               resp_rresp_done_ready,
    output read_job_done_t                     rresp_resp_done,
    output logic                               rresp_qpc_err_valid,
    input  logic                               qpc_rresp_err_ready,
    output qp_err_t                            rresp_qpc_err
);

  localparam int QpAddrW = $clog2(NUM_QP);
  localparam int JobPtrW = $clog2(JOB_DEPTH);
  localparam int Slots = 1 << JOB_W;
  localparam int LowW = PKT_LEN_W;
  // Frame counts wrap, so at most half their range may be outstanding
  localparam int FrameCountW = 8;
  localparam int OutstandingMax = (1 << (FrameCountW - 1)) - 1;

  typedef logic [QpAddrW-1:0] qp_addr_t;
  typedef logic [JobPtrW-1:0] job_ptr_t;
  typedef logic [JOB_W:0] slot_ptr_t;
  typedef logic [FrameCountW-1:0] frame_count_t;

  // Per-QP view of the context: generation and whether responses may still go out
  typedef struct packed {
    gen_t gen;
    logic live;
  } qp_view_t;

  // What the segmenter needs to send a job again, beside the slot's QPN and generation
  typedef struct packed {
    wire_psn_t  first_psn;
    addr_t      host_addr;
    len_t       length;
    pmtu_e      pmtu;
    msn_t       msn;
    logic [4:0] credit;
  } replay_job_t;

  // Intake and init sweep
  logic                                   accept_en_q;
  logic                                   init_done_q;
  qp_addr_t                               init_addr_q;
  logic                                   job_push_ready;
  logic                                   job_pop_valid;
  logic                                   job_pop_ready;
  read_job_t                              job_head;
  logic                                   job_head_aged;
  logic                                   job_old;
  logic         [$clog2(JOB_DEPTH+1)-1:0] job_count;

  // Reset marks of the queued jobs, in the job queue's order
  logic                                   cfg_reset;
  logic                                   job_push;
  job_ptr_t                               job_wr_ptr_q;
  job_ptr_t                               job_rd_ptr_q;
  qpn_t                                   job_qpn_q       [JOB_DEPTH];
  logic         [          JOB_DEPTH-1:0] job_reset_q;
  logic                                   job_head_reset;

  // Tag stage
  logic                                   tag_valid_q;
  read_job_t                              tag_job_q;
  logic                                   tag_aged_q;
  logic                                   tag_passed_now;
  logic                                   tag_advance;
  logic                                   tag_reset_q;

  // Fence stage
  logic                                   fence_valid_q;
  // The tag stage has spent the tag
  /* verilator lint_off UNUSEDSIGNAL */
  read_job_t                              fence_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [      WRITE_COUNT_W-1:0] fence_target_q;
  logic         [      WRITE_COUNT_W-1:0] fence_distance;
  logic                                   fence_reached;
  logic                                   fence_advance;
  logic                                   fence_live;
  logic                                   fence_reset_q;
  logic                                   fence_reset_now;
  logic                                   fence_send;

  // Context view table and stops
  logic                                   cfg_open;
  logic                                   cfg_seen;
  logic                                   stop_arm;
  logic                                   stop_wait_q;
  frame_count_t                           stop_mark_q;
  qp_view_t                               cfg_view;
  logic                                   view_wr_en;
  qp_addr_t                               view_wr_addr;
  qp_view_t                               view_wr_data;
  qp_addr_t                               view_rd_addr;
  qp_view_t                               view_rd_data;
  logic                                   view_wr_valid_q;
  qp_addr_t                               view_wr_addr_q;
  qp_view_t                               view_wr_data_q;

  // Segmenter
  logic                                   seg_valid_q;
  // The segmenter counts address, length and PSN in registers of its own
  /* verilator lint_off UNUSEDSIGNAL */
  replay_job_t                            seg_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  qpn_t                                   seg_qpn_q;
  gen_t                                   seg_gen_q;
  job_t                                   seg_slot_q;
  logic                                   seg_live_q;
  logic                                   seg_first_q;
  logic         [        ADDR_W-LowW-1:0] seg_addr_high_q;
  logic         [               LowW-1:0] seg_addr_low_q;
  len_t                                   seg_remaining_q;
  wire_psn_t                              seg_psn_q;
  logic         [                 LowW:0] pmtu_bytes;
  logic         [                 LowW:0] addr_low_sum;
  logic                                   seg_last;
  pkt_len_t                               seg_length;
  logic                                   seg_stop;
  logic                                   seg_emit;
  logic                                   seg_finish;
  logic                                   seg_load;
  logic         [                    7:0] seg_opcode;
  addr_t                                  seg_addr;
  logic                                   desc_push_ready;
  logic                                   read_push_ready;
  tx_rsp_desc_t                           desc_push_data;
  dma_rd_req_t                            read_push_data;

  // Response frames handed to the builder and reported back by it
  frame_count_t                           emit_count_q;
  frame_count_t                           report_count_q;
  frame_count_t                           outstanding;
  logic                                   emit_room;

  // Job slots
  slot_ptr_t                              alloc_ptr_q;
  slot_ptr_t                              retire_ptr_q;
  logic                                   slots_full;
  logic         [              Slots-1:0] slot_finished_q;
  logic         [              Slots-1:0] slot_reported_q;
  logic         [              Slots-1:0] slot_done;
  frame_count_t                           slot_end_q      [    Slots];
  frame_count_t                           seg_end_count;
  qpn_t                                   slot_qpn_q      [    Slots];
  gen_t                                   slot_gen_q      [    Slots];
  job_t                                   retire_slot;
  logic                                   retire_fire;
  logic                                   done_offered_q;
  logic                                   retire_ready;
  logic                                   retire_silent;
  logic         [              Slots-1:0] slot_reset_q;
  logic         [              Slots-1:0] slot_cfg_hit;
  logic         [              Slots-1:0] slot_reset_hit;

  // Replay from a frame cut by an underrun
  logic                                   rewind;
  logic                                   report_stale;
  logic                                   stale_q;
  frame_count_t                           stale_end_q;
  slot_ptr_t                              rewind_ptr;
  slot_ptr_t                              rewind_span;
  logic         [              Slots-1:0] rewind_slots;
  logic                                   replay_q;
  logic                                   replay_first_q;
  logic         [                    2:0] replay_step_q;
  logic                                   replay_next;
  logic                                   replay_last;
  logic                                   replay_load;
  slot_ptr_t                              replay_ptr_q;
  wire_psn_t                              replay_psn_q;
  replay_job_t                            replay_job_q;
  len_t                                   replay_skip_q;
  wire_psn_t                              replay_start_q;
  replay_job_t                            store_wr_data;
  replay_job_t                            store_rd_data;
  wire_psn_t                              store_skip;
  logic         [              Slots-1:0] slot_live_q;
  logic         [              Slots-1:0] slot_stop;

  // Error reports
  logic         [              Slots-1:0] slot_error_q;
  job_t                                   err_slot;
  logic                                   err_push;
  logic                                   err_push_ready;

  // Occupancy and room that flow control does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(OUT_DEPTH+1)-1:0] desc_count;
  logic         [$clog2(OUT_DEPTH+1)-1:0] read_count;
  logic         [                    1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check parameters
  if (JOB_DEPTH < 2) begin : g_bad_depth
    $error("JOB_DEPTH must be at least 2");
  end

  if (NUM_QP < 2 || (NUM_QP & (NUM_QP - 1)) != 0 || NUM_QP > (1 << QPN_W)) begin : g_bad_qp
    $error("NUM_QP must be a power of two within the QPN width");
  end

  // Bytes of one response packet
  function automatic logic [LowW:0] pmtu_size(input pmtu_e pmtu);
    case (pmtu)
      PMTU_512:  return (LowW + 1)'(512);
      PMTU_1024: return (LowW + 1)'(1024);
      PMTU_2048: return (LowW + 1)'(2048);
      PMTU_4096: return (LowW + 1)'(4096);
      default:   return (LowW + 1)'(256);
    endcase
  endfunction

  // Bytes of a number of whole response packets
  function automatic len_t packet_bytes(input wire_psn_t packets, input pmtu_e pmtu);
    case (pmtu)
      PMTU_512:  return len_t'(packets) << 9;
      PMTU_1024: return len_t'(packets) << 10;
      PMTU_2048: return len_t'(packets) << 11;
      PMTU_4096: return len_t'(packets) << 12;
      default:   return len_t'(packets) << 8;
    endcase
  endfunction

  // Responses go out in RTR, RTS and SQD. A change into ERR made by an error event stops no job,
  // because the error NAK the responder holds must follow every response of the jobs it found.
  function automatic logic state_live(input qp_state_e state, input logic by_command);
    return state == QPS_RTR || state == QPS_RTS || state == QPS_SQD ||
        (state == QPS_ERR && !by_command);
  endfunction

  // Step a job queue pointer as the FIFO does
  function automatic job_ptr_t job_ptr_next(input job_ptr_t pointer);
    if (pointer == job_ptr_t'(JOB_DEPTH - 1)) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  // A frame count has reached a target no more than half the count range ahead
  function automatic logic count_reached(input frame_count_t count, input frame_count_t target);
    frame_count_t distance;
    distance = count - target;
    return !distance[FrameCountW-1];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_en_q <= 1'b0;
    end else begin
      accept_en_q <= 1'b1;
    end
  end

  // Clear the context view once after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == qp_addr_t'(NUM_QP - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign rresp_qpc_init_done = init_done_q;

  // Queue jobs in arrival order
  assign rresp_resp_job_ready = accept_en_q && init_done_q && job_push_ready;
  assign job_push = resp_rresp_job_valid && rresp_resp_job_ready;

  rcz_fifo #(
      .WIDTH($bits(read_job_t) + 1),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_push),
      .push_ready(job_push_ready),
      .push_data ({resp_rresp_job_aged, resp_rresp_job}),
      .pop_valid (job_pop_valid),
      .pop_ready (job_pop_ready),
      .pop_data  ({job_head_aged, job_head}),
      .count     (job_count)
  );

  rcz_tag_age #(
      .DEPTH(JOB_DEPTH)
  ) u_job_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .arrival_next(rx_rresp_arrival_next),
      .count       (job_count),
      .pop         (job_pop_ready),
      .head_old    (job_old)
  );

  // Mark every job held here whose QP has a row reset, as the reset is taken. A row reset
  // leaves its QP in RST, so each such job is older than the reset and must not act on the new
  // QP, even once the generation has come round to its own. A mark is never cleared. A job comes
  // in marked if the reset reached the responder while the job waited there.
  assign cfg_reset = cfg_seen && qpc_rresp_cfg.kind == CFG_ROW_RESET;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wr_ptr_q <= '0;
    end else if (job_push) begin
      job_wr_ptr_q <= job_ptr_next(job_wr_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_rd_ptr_q <= '0;
    end else if (job_pop_ready) begin
      job_rd_ptr_q <= job_ptr_next(job_rd_ptr_q);
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      job_qpn_q[job_wr_ptr_q] <= resp_rresp_job.qpn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_reset_q <= '0;
    end else begin
      for (int entry = 0; entry < JOB_DEPTH; entry++) begin
        if (job_push && job_wr_ptr_q == job_ptr_t'(entry)) begin
          job_reset_q[entry] <= resp_rresp_job_reset ||
              (cfg_reset && qpc_rresp_cfg.qpn == resp_rresp_job.qpn);
        end else if (cfg_reset && qpc_rresp_cfg.qpn == job_qpn_q[entry]) begin
          job_reset_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Pointers stay below JOB_DEPTH, so the read is guarded only to keep it within the array
  assign job_head_reset = ((JOB_DEPTH == (1 << JobPtrW)) || (32'(job_rd_ptr_q) < JOB_DEPTH)) ?
      job_reset_q[job_rd_ptr_q] : 1'b0;

  // Wait for the drain to pass the job's tag. A job that has waited longer than any tag stays in
  // flight has passed whatever its tag's number names by now, and a job once passed stays so.
  assign tag_passed_now = tag_aged_q || tag_passed(
      tag_job_q.tag, rx_rresp_drain_next, rx_rresp_arrival_next
  );
  assign tag_advance = tag_valid_q && tag_passed_now && (!fence_valid_q || fence_advance);
  assign job_pop_ready = job_pop_valid && (!tag_valid_q || tag_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_aged_q  <= 1'b0;
    end else if (job_pop_ready) begin
      tag_valid_q <= 1'b1;
      tag_aged_q  <= job_head_aged || job_old;
    end else if (tag_advance) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_aged_q <= tag_passed_now;
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop_ready) begin
      tag_job_q <= job_head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_reset_q <= 1'b0;
    end else if (job_pop_ready) begin
      tag_reset_q <= job_head_reset || (cfg_reset && qpc_rresp_cfg.qpn == job_head.qpn);
    end else if (cfg_reset && qpc_rresp_cfg.qpn == tag_job_q.qpn) begin
      tag_reset_q <= 1'b1;
    end
  end

  // Then wait until every host write queued by then has its response
  assign fence_distance = dma_wr_fence_responded - fence_target_q;
  assign fence_reached = !fence_distance[WRITE_COUNT_W-1];
  assign fence_advance = fence_valid_q && fence_reached && (!seg_valid_q || seg_finish) &&
      !slots_full && !replay_q && !rewind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_valid_q <= 1'b0;
    end else if (tag_advance) begin
      fence_valid_q <= 1'b1;
    end else if (fence_advance) begin
      fence_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_advance) begin
      fence_job_q <= tag_job_q;
      fence_target_q <= dma_wr_fence_issued;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_reset_q <= 1'b0;
    end else if (tag_advance) begin
      fence_reset_q <= tag_reset_q || (cfg_reset && qpc_rresp_cfg.qpn == tag_job_q.qpn);
    end else if (fence_reset_now) begin
      fence_reset_q <= 1'b1;
    end
  end

  assign fence_reset_now = fence_reset_q || (cfg_reset && qpc_rresp_cfg.qpn == fence_job_q.qpn);

  // Track each QP's generation and state from the context broadcast. A broadcast acts from its
  // first cycle, and writing the view again while it waits changes nothing.
  assign cfg_open = accept_en_q && init_done_q;
  assign cfg_seen = qpc_rresp_cfg_valid && cfg_open;
  assign rresp_qpc_cfg_ready = cfg_open;
  assign cfg_view = '{
          gen: qpc_rresp_cfg.gen,
          live: state_live(qpc_rresp_cfg.state, qpc_rresp_cfg.by_command)
      };
  assign view_wr_en = cfg_seen || !init_done_q;
  assign view_wr_addr = init_done_q ? qp_addr_t'(qpc_rresp_cfg.qpn) : init_addr_q;
  assign view_wr_data = init_done_q ? cfg_view : '0;

  // Report a command's stop until the builder has reported every response frame handed out
  // before it. The parked command waits for the report, so no frame of the QP leaves after the
  // command completes. A later stop moves the mark on, so one report covers both.
  assign stop_arm = cfg_seen && qpc_rresp_cfg.by_command &&
      (qpc_rresp_cfg.kind == CFG_ROW_RESET || (qpc_rresp_cfg.kind == CFG_STATE &&
       (qpc_rresp_cfg.state == QPS_ERR || qpc_rresp_cfg.state == QPS_RST)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_wait_q <= 1'b0;
    end else if (stop_arm) begin
      stop_wait_q <= 1'b1;
    end else if (count_reached(report_count_q, stop_mark_q)) begin
      stop_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stop_arm) begin
      stop_mark_q <= emit_count_q;
    end
  end

  assign rresp_qpc_tx_busy = stop_wait_q;

  assign view_rd_addr = qp_addr_t'(tag_advance ? tag_job_q.qpn : fence_job_q.qpn);

  rcz_ram_1r1w #(
      .WIDTH($bits(qp_view_t)),
      .DEPTH(NUM_QP)
  ) u_view (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(view_rd_addr),
      .rd_data(view_rd_data),
      .wr_en  (view_wr_en),
      .wr_addr(view_wr_addr),
      .wr_data(view_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_wr_valid_q <= 1'b0;
    end else begin
      view_wr_valid_q <= view_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (view_wr_en) begin
      view_wr_addr_q <= view_wr_addr;
      view_wr_data_q <= view_wr_data;
    end
  end

  // Judge the fence-stage job against the newest view, forwarding the write of the last
  // cycle (the RAM returns old data for it) and the broadcast of this cycle
  always_comb begin
    if (cfg_seen && qp_addr_t'(qpc_rresp_cfg.qpn) == qp_addr_t'(fence_job_q.qpn)) begin
      fence_live = cfg_view.live && cfg_view.gen == fence_job_q.gen;
    end else if (view_wr_valid_q && view_wr_addr_q == qp_addr_t'(fence_job_q.qpn)) begin
      fence_live = view_wr_data_q.live && view_wr_data_q.gen == fence_job_q.gen;
    end else begin
      fence_live = view_rd_data.live && view_rd_data.gen == fence_job_q.gen;
    end
  end

  assign fence_send = fence_live && !fence_reset_q;

  // Segment the job into response packets, one per cycle
  assign pmtu_bytes = pmtu_size(seg_job_q.pmtu);
  assign seg_last = seg_remaining_q[LEN_W-1:LowW] == '0 &&
      (LowW + 1)'(seg_remaining_q[LowW-1:0]) <= pmtu_bytes;
  assign seg_length = seg_last ? pkt_len_t'(seg_remaining_q) : pkt_len_t'(pmtu_bytes);
  assign seg_addr = {seg_addr_high_q, seg_addr_low_q};
  assign seg_stop = cfg_seen && qpc_rresp_cfg.qpn == seg_qpn_q &&
      !(cfg_view.live && cfg_view.gen == seg_gen_q);
  assign seg_emit = seg_valid_q && seg_live_q && !seg_stop && desc_push_ready && read_push_ready &&
      emit_room && !rewind;
  assign seg_finish = seg_valid_q && ((seg_emit && seg_last) || !seg_live_q || seg_stop);
  assign seg_load = fence_advance;

  always_comb begin
    if (seg_first_q && seg_last) seg_opcode = OP_READ_RESP_ONLY;
    else if (seg_first_q) seg_opcode = OP_READ_RESP_FIRST;
    else if (seg_last) seg_opcode = OP_READ_RESP_LAST;
    else seg_opcode = OP_READ_RESP_MIDDLE;
  end

  assign addr_low_sum = (LowW + 1)'(seg_addr_low_q) + pmtu_bytes;

  // A rewind drops the job in the segmenter, which its replay sends again from the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q <= 1'b0;
    end else if (rewind) begin
      seg_valid_q <= 1'b0;
    end else if (seg_load || replay_load) begin
      seg_valid_q <= 1'b1;
    end else if (seg_finish) begin
      seg_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_load) begin
      seg_job_q <= store_wr_data;
      seg_qpn_q <= fence_job_q.qpn;
      seg_gen_q <= fence_job_q.gen;
      seg_slot_q <= alloc_ptr_q[JOB_W-1:0];
      seg_live_q <= fence_send;
      seg_first_q <= 1'b1;
      seg_addr_high_q <= fence_job_q.host_addr[ADDR_W-1:LowW];
      seg_addr_low_q <= fence_job_q.host_addr[LowW-1:0];
      seg_remaining_q <= fence_job_q.length;
      seg_psn_q <= fence_job_q.first_psn;
    end else if (replay_load) begin
      seg_job_q <= replay_job_q;
      seg_qpn_q <= slot_qpn_q[replay_ptr_q[JOB_W-1:0]];
      seg_gen_q <= slot_gen_q[replay_ptr_q[JOB_W-1:0]];
      seg_slot_q <= replay_ptr_q[JOB_W-1:0];
      seg_live_q <= slot_live_q[replay_ptr_q[JOB_W-1:0]] && !slot_stop[replay_ptr_q[JOB_W-1:0]];
      seg_first_q <= 1'b1;
      {seg_addr_high_q, seg_addr_low_q} <= replay_job_q.host_addr + ADDR_W'(replay_skip_q);
      seg_remaining_q <= replay_job_q.length - replay_skip_q;
      seg_psn_q <= replay_start_q;
    end else if (seg_emit) begin
      seg_first_q <= 1'b0;
      seg_addr_low_q <= addr_low_sum[LowW-1:0];
      if (addr_low_sum[LowW]) begin
        seg_addr_high_q <= seg_addr_high_q + 1'b1;
      end
      seg_remaining_q <= seg_remaining_q - len_t'(pmtu_bytes);
      seg_psn_q <= seg_psn_q + 1'b1;
    end
  end

  assign desc_push_data = '{
          qpn: seg_qpn_q,
          gen: seg_gen_q,
          job: seg_slot_q,
          opcode: seg_opcode,
          psn: seg_psn_q,
          syndrome: {AETH_ACK, seg_job_q.credit},
          msn: seg_job_q.msn,
          payload_length: seg_length,
          payload_offset: seg_addr[5:0],
          job_last: seg_last
      };

  assign read_push_data = '{addr: seg_addr, length: seg_length, tag: RD_TAG_W'(seg_slot_q)};

  rcz_fifo #(
      .WIDTH($bits(tx_rsp_desc_t)),
      .DEPTH(OUT_DEPTH)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seg_emit),
      .push_ready(desc_push_ready),
      .push_data (desc_push_data),
      .pop_valid (rresp_build_rsp_valid),
      .pop_ready (build_rresp_rsp_ready),
      .pop_data  (rresp_build_rsp),
      .count     (desc_count)
  );

  rcz_fifo #(
      .WIDTH($bits(dma_rd_req_t)),
      .DEPTH(OUT_DEPTH)
  ) u_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seg_emit && seg_length != '0),
      .push_ready(read_push_ready),
      .push_data (read_push_data),
      .pop_valid (rresp_dma_rd_req_valid),
      .pop_ready (dma_rd_rresp_req_ready),
      .pop_data  (rresp_dma_rd_req),
      .count     (read_count)
  );

  // Count response frames out and back; the builder reports each one in descriptor order
  assign outstanding = emit_count_q - report_count_q;
  assign emit_room = outstanding != frame_count_t'(OutstandingMax);
  assign seg_end_count = emit_count_q + frame_count_t'(seg_emit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_count_q   <= '0;
      report_count_q <= '0;
    end else begin
      if (seg_emit) begin
        emit_count_q <= emit_count_q + 1'b1;
      end
      if (build_rresp_done_valid) begin
        report_count_q <= report_count_q + 1'b1;
      end
    end
  end

  // Job slots: allocated in order, finished with the job's last descriptor or a stop, done once
  // the builder has reported every frame of the job, retired in order
  assign slots_full  = (alloc_ptr_q ^ retire_ptr_q) == {1'b1, JOB_W'(0)};
  assign retire_slot = retire_ptr_q[JOB_W-1:0];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_done[slot] = slot_reported_q[slot] ||
          (slot_finished_q[slot] && count_reached(report_count_q, slot_end_q[slot]));
    end
  end

  // Retire no job while the builder may still report a read error on discarded response
  // payload, because the error names the job of a frame already reported. A job with a reset
  // mark retires without a done report, because the row reset has cleared the responder's count
  // of the QP's jobs, but an offer already begun is kept.
  assign retire_ready = slot_done[retire_slot] && !slot_error_q[retire_slot] &&
      (!build_rresp_error_hold || done_offered_q);
  assign retire_silent = slot_reset_q[retire_slot] && !done_offered_q;
  assign rresp_resp_done_valid = retire_ready && !retire_silent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_offered_q <= 1'b0;
    end else begin
      done_offered_q <= rresp_resp_done_valid && !resp_rresp_done_ready;
    end
  end
  assign rresp_resp_done = '{qpn: slot_qpn_q[retire_slot], gen: slot_gen_q[retire_slot]};
  assign retire_fire = retire_ready && (retire_silent || resp_rresp_done_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q  <= '0;
      retire_ptr_q <= '0;
    end else begin
      if (seg_load) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (retire_fire) begin
        retire_ptr_q <= retire_ptr_q + 1'b1;
      end
    end
  end

  // A finished slot's end count lies at most half the count range ahead of the reports until
  // it is reached, so the reached flag is kept from then on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_finished_q <= '0;
      slot_reported_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if ((retire_fire && retire_slot == job_t'(slot)) || (rewind && rewind_slots[slot])) begin
          slot_finished_q[slot] <= 1'b0;
          slot_reported_q[slot] <= 1'b0;
        end else begin
          if (seg_finish && seg_slot_q == job_t'(slot)) begin
            slot_finished_q[slot] <= 1'b1;
          end
          if (slot_done[slot]) begin
            slot_reported_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_finish) begin
      slot_end_q[seg_slot_q] <= seg_end_count;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_load) begin
      slot_qpn_q[alloc_ptr_q[JOB_W-1:0]] <= fence_job_q.qpn;
      slot_gen_q[alloc_ptr_q[JOB_W-1:0]] <= fence_job_q.gen;
    end
  end

  // Keep whether each slot's job may still send, judged as the segmenter judges it
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_cfg_hit[slot] = cfg_seen && qpc_rresp_cfg.qpn == slot_qpn_q[slot];
      slot_stop[slot] = slot_cfg_hit[slot] && !(cfg_view.live && cfg_view.gen == slot_gen_q[slot]);
      slot_reset_hit[slot] = slot_cfg_hit[slot] && qpc_rresp_cfg.kind == CFG_ROW_RESET;
    end
  end

  // Carry each job's reset mark into its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_reset_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (seg_load && alloc_ptr_q[JOB_W-1:0] == job_t'(slot)) begin
          slot_reset_q[slot] <= fence_reset_now;
        end else if (slot_reset_hit[slot]) begin
          slot_reset_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (seg_load && alloc_ptr_q[JOB_W-1:0] == job_t'(slot)) begin
          slot_live_q[slot] <= fence_send;
        end else if (slot_stop[slot]) begin
          slot_live_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Store each job as it is loaded, for its replay
  assign store_wr_data = '{
          first_psn: fence_job_q.first_psn,
          host_addr: fence_job_q.host_addr,
          length: fence_job_q.length,
          pmtu: fence_job_q.pmtu,
          msn: fence_job_q.msn,
          credit: fence_job_q.credit
      };

  rcz_ram_1r1w #(
      .WIDTH($bits(replay_job_t)),
      .DEPTH(Slots)
  ) u_store (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(replay_ptr_q[JOB_W-1:0]),
      .rd_data(store_rd_data),
      .wr_en  (seg_load),
      .wr_addr(alloc_ptr_q[JOB_W-1:0]),
      .wr_data(store_wr_data)
  );

  // A frame cut by an underrun is sent again, and with it every frame handed out after it,
  // because a go-back-N requester drops those of its QP and the error NAK of a QP may wait for
  // them. Frames handed out before the rewind are stale, so their cuts start no rewind.
  assign report_stale = stale_q && !count_reached(report_count_q, stale_end_q);
  assign rewind = build_rresp_done_valid && build_rresp_done_replay && !report_stale;
  assign rewind_ptr = retire_ptr_q +
      slot_ptr_t'(job_t'(build_rresp_done_job - retire_ptr_q[JOB_W-1:0]));
  assign rewind_span = alloc_ptr_q - rewind_ptr;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      rewind_slots[slot] = slot_ptr_t'(job_t'(job_t'(slot) - build_rresp_done_job)) < rewind_span;
    end
  end

  // Replay the slots from the cut frame's job up to the newest, each read from the store
  assign replay_next = replay_q && seg_finish && !rewind;
  assign replay_last = replay_ptr_q + 1'b1 == alloc_ptr_q;
  assign replay_load = replay_step_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
      stale_end_q <= '0;
      replay_q <= 1'b0;
      replay_first_q <= 1'b0;
      replay_step_q <= '0;
      replay_ptr_q <= '0;
    end else if (rewind) begin
      stale_q <= 1'b1;
      stale_end_q <= emit_count_q;
      replay_q <= 1'b1;
      replay_first_q <= 1'b1;
      replay_step_q <= 3'b001;
      replay_ptr_q <= rewind_ptr;
    end else begin
      if (stale_q && count_reached(report_count_q, stale_end_q)) begin
        stale_q <= 1'b0;
      end
      if (replay_next) begin
        replay_q <= !replay_last;
        replay_first_q <= 1'b0;
        replay_ptr_q <= replay_ptr_q + 1'b1;
      end
      replay_step_q <= {replay_step_q[1:0], replay_next && !replay_last};
    end
  end

  always_ff @(posedge clk) begin
    if (rewind) begin
      replay_psn_q <= build_rresp_done_psn;
    end
  end

  // Skip the packets of the cut frame's job before its PSN
  assign store_skip = replay_first_q ? replay_psn_q - store_rd_data.first_psn : '0;

  always_ff @(posedge clk) begin
    if (replay_step_q[1]) begin
      replay_job_q   <= store_rd_data;
      replay_skip_q  <= packet_bytes(store_skip, store_rd_data.pmtu);
      replay_start_q <= store_rd_data.first_psn + store_skip;
    end
  end

  // Report payload read errors as QP errors, one per marked job. The builder has no hold on its
  // reports, so each error marks its frame's job slot and the slot stays until the mark has
  // been handed on. The marks can never outnumber the slots, so no error is lost however long
  // the command engine holds its port. A row reset of the slot's QP drops its error, which
  // would otherwise reach the new QP once the generation has come round.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_error_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if ((err_push && err_push_ready && err_slot == job_t'(slot)) || slot_reset_hit[slot]) begin
          slot_error_q[slot] <= 1'b0;
        end else if (build_rresp_error_valid && build_rresp_done_job == job_t'(slot) &&
                     !slot_reset_q[slot]) begin
          slot_error_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Hand on the lowest marked slot
  always_comb begin
    err_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (slot_error_q[slot]) err_slot = job_t'(slot);
    end
  end

  assign err_push = slot_error_q != '0;

  rcz_fifo #(
      .WIDTH($bits(qp_err_t)),
      .DEPTH(2)
  ) u_err_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(err_push),
      .push_ready(err_push_ready),
      .push_data(qp_err_t
'{qpn: slot_qpn_q[err_slot], gen: slot_gen_q[err_slot], cause: ERR_CAUSE_HOST_READ}
      ),
      .pop_valid(rresp_qpc_err_valid),
      .pop_ready(qpc_rresp_err_ready),
      .pop_data(rresp_qpc_err),
      .count(err_count)
  );

endmodule
