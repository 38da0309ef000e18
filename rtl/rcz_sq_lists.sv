// Send scheduler lists and event queues

module rcz_sq_lists
  import rcz_pkg::*;
#(
    parameter int NUM_QP = 1024
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  qpn_t                                 modify_lists_qpn,
    input  logic                                 modify_lists_refuse,
    input  logic                                 modify_lists_active,
    input  logic                                 modify_lists_visit,
    input  logic                                 modify_lists_rewind,
    input  logic                                 modify_lists_slot_wait,
    input  logic                                 modify_lists_give_back,
    input  logic                                 modify_lists_handover,
    input  logic                                 modify_lists_err,
    input  qp_err_t                              modify_lists_err_data,
    input  logic                                 modify_lists_epoch,
    input  epoch_t                               modify_lists_epoch_data,
    input  logic                                 modify_lists_epoch_reset,
    input  logic                                 modify_lists_stale,
    input  logic                                 sched_lists_active_pop,
    input  logic                                 sched_lists_visit_pop,
    input  logic                                 sched_lists_rewind_pop,
    input  logic                                 sched_lists_slot_pop,
    input  logic                                 sched_lists_give_back_pop,
    input  logic                                 sched_lists_handover_pop,
    input  logic          [                 1:0] sched_lists_visit_flight,
    output logic                                 lists_sched_active_valid,
    output qpn_t                                 lists_sched_active_qpn,
    output logic          [$clog2(NUM_QP+1)-1:0] lists_sched_active_count,
    output logic                                 lists_sched_visit_valid,
    output qpn_t                                 lists_sched_visit_qpn,
    output logic                                 lists_sched_visit_space,
    output logic                                 lists_sched_visit_room,
    output logic                                 lists_sched_rewind_valid,
    output qpn_t                                 lists_sched_rewind_qpn,
    output logic                                 lists_sched_rewind_space,
    output logic                                 lists_sched_slot_valid,
    output qpn_t                                 lists_sched_slot_qpn,
    output logic                                 lists_sched_slot_many,
    output logic                                 lists_sched_give_back_valid,
    output qpn_t                                 lists_sched_give_back_qpn,
    output logic                                 lists_sched_handover_valid,
    output qpn_t                                 lists_sched_handover_qpn,
    output logic                                 lists_sched_event_space,
    output logic                                 lists_sched_err_space,
    output logic                                 sched_csr_event_valid,
    input  logic                                 csr_sched_event_ready,
    output async_event_t                         sched_csr_event,
    output logic                                 sched_qpc_err_valid,
    input  logic                                 qpc_sched_err_ready,
    output qp_err_t                              sched_qpc_err,
    output logic                                 sched_build_epoch_valid,
    output epoch_update_t                        sched_build_epoch,
    output logic                                 sched_csr_db_refused,
    output logic                                 sched_csr_stale_event
);

  localparam int ListWidth = QPN_W;
  localparam int VisitDepth = 8;
  localparam int RewindDepth = 8;
  localparam int EventDepth = 4;
  localparam int ErrDepth = 4;
  localparam int VisitCountWidth = $clog2(VisitDepth + 1);

  logic [$clog2(RewindDepth+1)-1:0] rewind_count;
  logic [$clog2(EventDepth+1)-1:0] event_count;
  logic [$clog2(ErrDepth+1)-1:0] err_count;
  async_event_t event_data;

  // The lists hold each QP once and the other queues are reserved before issue
  /* verilator lint_off UNUSEDSIGNAL */
  logic active_push_ready;
  logic slot_push_ready;
  logic give_back_push_ready;
  logic [$clog2(NUM_QP+1)-1:0] give_back_count;
  logic handover_push_ready;
  logic [$clog2(NUM_QP+1)-1:0] handover_count;
  logic rewind_push_ready;
  logic event_push_ready;
  logic err_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(NUM_QP+1)-1:0] slot_count;
  logic [VisitCountWidth-1:0] visit_count;

  // List pushes, one cycle behind the modify stage
  logic active_push_q;
  logic slot_push_q;
  logic give_back_push_q;
  logic handover_push_q;
  qpn_t push_qpn_q;
  logic active_fifo_push;
  logic active_fifo_valid;
  qpn_t active_fifo_qpn;
  logic [$clog2(NUM_QP+1)-1:0] active_fifo_count;
  logic slot_fifo_push;
  logic slot_fifo_valid;
  qpn_t slot_fifo_qpn;

  // Register the pushes onto the active, slot-wait, give-back and hand-over lists, because the
  // modify stage decides them late in the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_push_q <= 1'b0;
      slot_push_q <= 1'b0;
      give_back_push_q <= 1'b0;
      handover_push_q <= 1'b0;
    end else begin
      active_push_q <= modify_lists_active;
      slot_push_q <= modify_lists_slot_wait;
      give_back_push_q <= modify_lists_give_back;
      handover_push_q <= modify_lists_handover;
    end
  end

  // Load the QPN every cycle, so the late pushes decide nothing but the valid flags
  always_ff @(posedge clk) begin
    push_qpn_q <= modify_lists_qpn;
  end

  // Offer a registered push while its list is empty, so a QP that joins an empty list can be
  // popped in the same cycle as without the register. It enters the list only if it is not
  // popped there.
  assign lists_sched_active_valid = active_fifo_valid || active_push_q;
  assign lists_sched_active_qpn = active_fifo_valid ? active_fifo_qpn : push_qpn_q;
  assign active_fifo_push = active_push_q && (active_fifo_valid || !sched_lists_active_pop);
  assign lists_sched_active_count = active_fifo_count + ($clog2(NUM_QP + 1))'(active_push_q);

  assign lists_sched_slot_valid = slot_fifo_valid || slot_push_q;
  assign lists_sched_slot_qpn = slot_fifo_valid ? slot_fifo_qpn : push_qpn_q;
  assign slot_fifo_push = slot_push_q && (slot_fifo_valid || !sched_lists_slot_pop);

  // Two QPs or more wait for slots, counting a registered push, which is never the QP the list
  // already holds
  assign lists_sched_slot_many = (slot_count > ($clog2(
      NUM_QP + 1
  ))'(1)) || (slot_count == ($clog2(
      NUM_QP + 1
  ))'(1) && slot_push_q);

  // Active list, a FIFO in RAM that bypasses its RAM when empty
  rcz_fifo #(
      .WIDTH(ListWidth),
      .DEPTH(NUM_QP)
  ) u_active (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(active_fifo_push),
      .push_ready(active_push_ready),
      .push_data (push_qpn_q),
      .pop_valid (active_fifo_valid),
      .pop_ready (sched_lists_active_pop),
      .pop_data  (active_fifo_qpn),
      .count     (active_fifo_count)
  );

  // Visits waiting for the segmenter, and rewinds ahead of them
  rcz_fifo #(
      .WIDTH(ListWidth),
      .DEPTH(VisitDepth)
  ) u_visit (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(modify_lists_visit),
      .push_ready(lists_sched_visit_space),
      .push_data (modify_lists_qpn),
      .pop_valid (lists_sched_visit_valid),
      .pop_ready (sched_lists_visit_pop),
      .pop_data  (lists_sched_visit_qpn),
      .count     (visit_count)
  );

  rcz_fifo #(
      .WIDTH(ListWidth),
      .DEPTH(RewindDepth)
  ) u_rewind (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(modify_lists_rewind),
      .push_ready(rewind_push_ready),
      .push_data (modify_lists_qpn),
      .pop_valid (lists_sched_rewind_valid),
      .pop_ready (sched_lists_rewind_pop),
      .pop_data  (lists_sched_rewind_qpn),
      .count     (rewind_count)
  );

  // QPs waiting for free slots
  rcz_fifo #(
      .WIDTH(ListWidth),
      .DEPTH(NUM_QP)
  ) u_slot_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slot_fifo_push),
      .push_ready(slot_push_ready),
      .push_data (push_qpn_q),
      .pop_valid (slot_fifo_valid),
      .pop_ready (sched_lists_slot_pop),
      .pop_data  (slot_fifo_qpn),
      .count     (slot_count)
  );

  // QPs parked for their peers that may hold WQEs fetched ahead
  rcz_fifo #(
      .WIDTH(ListWidth),
      .DEPTH(NUM_QP)
  ) u_give_back (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(give_back_push_q),
      .push_ready(give_back_push_ready),
      .push_data (push_qpn_q),
      .pop_valid (lists_sched_give_back_valid),
      .pop_ready (sched_lists_give_back_pop),
      .pop_data  (lists_sched_give_back_qpn),
      .count     (give_back_count)
  );

  // QPs in ERR whose flush hand-over waits for room in the flush unit
  rcz_fifo #(
      .WIDTH(ListWidth),
      .DEPTH(NUM_QP)
  ) u_handover (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(handover_push_q),
      .push_ready(handover_push_ready),
      .push_data (push_qpn_q),
      .pop_valid (lists_sched_handover_valid),
      .pop_ready (sched_lists_handover_pop),
      .pop_data  (lists_sched_handover_qpn),
      .count     (handover_count)
  );

  // Refused doorbells become events
  assign event_data = '{event_type: EV_SQ_DB_REFUSED, qpn: modify_lists_qpn};

  rcz_fifo #(
      .WIDTH($bits(async_event_t)),
      .DEPTH(EventDepth)
  ) u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(modify_lists_refuse),
      .push_ready(event_push_ready),
      .push_data (event_data),
      .pop_valid (sched_csr_event_valid),
      .pop_ready (csr_sched_event_ready),
      .pop_data  (sched_csr_event),
      .count     (event_count)
  );

  rcz_fifo #(
      .WIDTH($bits(qp_err_t)),
      .DEPTH(ErrDepth)
  ) u_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(modify_lists_err),
      .push_ready(err_push_ready),
      .push_data (modify_lists_err_data),
      .pop_valid (sched_qpc_err_valid),
      .pop_ready (qpc_sched_err_ready),
      .pop_data  (sched_qpc_err),
      .count     (err_count)
  );

  // Room for one more visit op beside the visit ops still on their way to the list
  assign lists_sched_visit_room = visit_count <
      VisitCountWidth'(VisitDepth) - VisitCountWidth'(sched_lists_visit_flight);

  // Space for the three ops that may push before the next issue
  assign lists_sched_rewind_space = rewind_count <= ($clog2(RewindDepth + 1))'(RewindDepth - 3);
  assign lists_sched_event_space = event_count <= ($clog2(EventDepth + 1))'(EventDepth - 3);
  assign lists_sched_err_space = err_count <= ($clog2(ErrDepth + 1))'(ErrDepth - 3);

  // Epoch updates and counter strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_build_epoch_valid <= 1'b0;
      sched_csr_db_refused <= 1'b0;
      sched_csr_stale_event <= 1'b0;
    end else begin
      sched_build_epoch_valid <= modify_lists_epoch;
      sched_csr_db_refused <= modify_lists_refuse;
      sched_csr_stale_event <= modify_lists_stale;
    end
  end

  always_ff @(posedge clk) begin
    if (modify_lists_epoch) begin
      sched_build_epoch <= '{
          qpn: modify_lists_qpn,
          epoch: modify_lists_epoch_data,
          row_reset: modify_lists_epoch_reset
      };
    end
  end

endmodule
