// QP command engine

module rcz_qpc_engine
  import rcz_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int PMTU_MAX = PMTU_MAX_DEFAULT,
    parameter int NUM_CFG_PORTS = 5,
    parameter int WRITE_COUNT_W = 16,
    parameter int SETTLE_CYCLES = 3,
    parameter int INDEX_W = $clog2(NUM_QP)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             csr_qpc_cmd_valid,
    output logic                             qpc_csr_cmd_ready,
    input  cmd_req_t                         csr_qpc_cmd,
    output logic                             qpc_csr_rsp_valid,
    output cmd_rsp_t                         qpc_csr_rsp,
    output logic                             qpc_csr_init_busy,
    output logic                             qpc_csr_event_valid,
    input  logic                             csr_qpc_event_ready,
    output async_event_t                     qpc_csr_event,
    input  logic                             pend_engine_next_valid,
    input  logic         [      INDEX_W-1:0] pend_engine_next_qpn,
    output logic         [      INDEX_W-1:0] engine_pend_probe_qpn,
    input  logic                             pend_engine_probe_hit,
    output logic                             engine_pend_take,
    output logic         [      INDEX_W-1:0] engine_pend_take_qpn,
    input  logic                             pend_engine_err,
    input  err_cause_e                       pend_engine_cause,
    input  logic                             pend_engine_drained,
    output logic         [NUM_CFG_PORTS-1:0] qpc_owner_cfg_valid,
    input  logic         [NUM_CFG_PORTS-1:0] owner_qpc_cfg_ready,
    output qp_cfg_t                          qpc_owner_cfg,
    input  logic                             owners_engine_init_done,
    output logic                             qpc_resp_mr_valid,
    input  logic                             resp_qpc_mr_ready,
    output logic         [     MR_IDX_W-1:0] qpc_resp_mr_index,
    output mr_entry_t                        qpc_resp_mr_entry,
    input  tag_t                             arrival_next,
    input  tag_t                             drain_next,
    input  logic         [WRITE_COUNT_W-1:0] write_issued,
    input  logic         [WRITE_COUNT_W-1:0] write_responded,
    input  logic                             tx_busy,
    input  logic                             cqe_busy,
    input  logic                             list_engine_init_done,
    input  logic                             list_engine_empty,
    output logic                             engine_list_pop,
    input  qpn_t                             list_engine_pop_qpn,
    output logic                             engine_list_push,
    output logic         [      INDEX_W-1:0] engine_list_push_qpn,
    output logic                             engine_hdr_write,
    output logic         [      INDEX_W-1:0] engine_hdr_addr,
    output tx_hdr_t                          engine_hdr_data,
    output logic                             engine_rx_write,
    output logic         [      INDEX_W-1:0] engine_rx_addr,
    output rx_state_t                        engine_rx_data
);

  localparam int SettleW = $clog2(SETTLE_CYCLES + 1);

  if (SETTLE_CYCLES < 1) begin : g_bad_settle
    $error("SETTLE_CYCLES must be at least 1");
  end

  // One row of the attribute table
  typedef struct packed {
    logic allocated;
    logic drained;
    qp_state_e state;
    gen_t gen;
    qp_attr_t attr;
    qp_queues_t queues;
  } attr_row_t;

  typedef enum logic [4:0] {
    ST_SWEEP,
    ST_INIT_WAIT,
    ST_IDLE,
    ST_FREE_POP,
    ST_ROW_READ,
    ST_ROW_DATA,
    ST_DECIDE,
    ST_HDR_WRITE,
    ST_ATTR_BCAST,
    ST_RX_FIRST,
    ST_TAG_SETTLE,
    ST_STATE_BCAST,
    ST_RX_LAST,
    ST_ROW_WRITE,
    ST_PARK,
    ST_EVENT,
    ST_MR_CHECK_LOW,
    ST_MR_CHECK_HIGH,
    ST_MR_WRITE,
    ST_RESPOND
  } engine_state_e;

  typedef enum logic {
    JOB_CMD  = 1'b0,
    JOB_PEND = 1'b1
  } job_e;

  // Steps a job takes after its decision, in this order
  typedef struct packed {
    logic hdr;
    logic attr;
    logic rx_first;
    logic state;
    logic rx_last;
    logic row;
    logic flush;
    logic event_push;
    logic respond;
  } plan_t;

  localparam int NumSteps = 10;
  localparam engine_state_e StepOrder[NumSteps] = '{
      ST_HDR_WRITE,
      ST_ATTR_BCAST,
      ST_RX_FIRST,
      ST_TAG_SETTLE,
      ST_STATE_BCAST,
      ST_RX_LAST,
      ST_ROW_WRITE,
      ST_PARK,
      ST_EVENT,
      ST_RESPOND
  };

  // First planned step after the given one
  function automatic engine_state_e next_step(input engine_state_e from, input plan_t plan);
    logic [NumSteps-1:0] enabled;
    int position;
    engine_state_e result;
    enabled = {
      plan.respond,
      plan.event_push,
      plan.flush,
      plan.row,
      plan.rx_last,
      plan.state,
      plan.rx_first,
      plan.rx_first,
      plan.attr,
      plan.hdr
    };
    position = -1;
    for (int index = 0; index < NumSteps; index++) begin
      if (StepOrder[index] == from) position = index;
    end
    result = ST_IDLE;
    for (int index = NumSteps - 1; index >= 0; index--) begin
      if (index > position && enabled[index]) result = StepOrder[index];
    end
    return result;
  endfunction

  // Async event for an error cause
  function automatic async_event_e cause_event(input err_cause_e cause);
    case (cause)
      ERR_CAUSE_HOST_READ, ERR_CAUSE_HOST_WRITE: return EV_QP_FATAL;
      ERR_CAUSE_LOC_INV_REQ: return EV_QP_REQ_ERR;
      ERR_CAUSE_LOC_ACCESS: return EV_QP_ACCESS_ERR;
      default: return EV_QP_ERR;
    endcase
  endfunction

  engine_state_e                     state_q;
  engine_state_e                     state_next;
  job_e                              job_q;
  qpn_t                              qpn_q;
  logic                              pend_err_q;
  err_cause_e                        cause_q;
  logic                              pend_drained_q;
  logic          [      INDEX_W-1:0] sweep_index_q;
  attr_row_t                         row_q;
  attr_row_t                         row_new_q;
  attr_row_t                         row_new;
  plan_t                             plan_q;
  plan_t                             plan;
  cmd_status_e                       status_q;
  cmd_status_e                       status;
  async_event_e                      event_type_q;
  async_event_e                      event_type;
  logic                              reset_kind_q;
  logic                              reset_kind;
  logic                              init_busy_q;
  logic          [      SettleW-1:0] settle_q;
  tag_t                              flush_tag_q;
  logic          [WRITE_COUNT_W-1:0] fence_target_q;
  logic                              park_q;
  logic                              park_fence_q;
  qpn_t                              park_qpn_q;
  tag_t                              park_tag_q;
  tag_t                              wait_tag;
  logic                              resume;
  logic                              cmd_valid;
  logic          [NUM_CFG_PORTS-1:0] accepted_q;
  logic                              bcast_active;
  logic                              bcast_done;
  logic                              pick_last_pend_q;
  logic                              pick_cmd;
  logic                              pick_pend;
  logic          [      INDEX_W-1:0] pick_pend_qpn;
  logic                              cmd_names_qp;
  logic                              cmd_behind_pend;
  logic                              cmd_qpn_bad;
  logic                              create_misaligned;
  logic                              drain_passed;
  logic                              drain_reached;
  logic                              fence_ready;
  logic                              park_drained_q;
  logic                              flush_seen_q;
  logic                              fence_reached;
  logic          [WRITE_COUNT_W-1:0] fence_distance;
  logic                              va_carry_q;
  logic                              va_low_nonzero_q;
  logic                              host_carry_q;
  logic                              host_low_nonzero_q;
  logic          [             32:0] va_low_sum;
  logic          [             32:0] host_low_sum;
  logic          [             32:0] va_high_sum;
  logic          [             32:0] host_high_sum;
  logic                              mr_bad;
  qp_state_e                         rules_target;
  cmd_status_e                       rules_status;
  qp_attr_t                          attr_merged;
  logic                              ram_en;
  logic                              ram_we;
  logic          [      INDEX_W-1:0] ram_addr;
  attr_row_t                         ram_wdata;
  attr_row_t                         ram_rdata;

  // A parked command resumes first and keeps new commands out until it has responded
  assign cmd_valid = csr_qpc_cmd_valid && !park_q;
  assign resume = park_q && park_fence_q && fence_reached && !tx_busy;

  // Check what the idle cycle can decide alone
  assign cmd_qpn_bad = csr_qpc_cmd.qpn < QPN_W'(2) || int'(csr_qpc_cmd.qpn) >= NUM_QP;
  assign create_misaligned = csr_qpc_cmd.queues.sq_base[6:0] != '0 ||
      csr_qpc_cmd.queues.rq_base[3:0] != '0 || csr_qpc_cmd.queues.scq_base[4:0] != '0 ||
      csr_qpc_cmd.queues.rcq_base[4:0] != '0;
  assign cmd_names_qp = (csr_qpc_cmd.op == CMD_MODIFY || csr_qpc_cmd.op == CMD_QUERY ||
      csr_qpc_cmd.op == CMD_DESTROY) && !cmd_qpn_bad;
  assign engine_pend_probe_qpn = csr_qpc_cmd.qpn[INDEX_W-1:0];
  assign cmd_behind_pend = cmd_valid && cmd_names_qp && pend_engine_probe_hit;

  // Alternate commands and pending QPs. A command whose QP has an event waiting takes that QP
  // first, so every event in the table when the command starts applies before it.
  always_comb begin
    pick_cmd = 1'b0;
    pick_pend = 1'b0;
    pick_pend_qpn = pend_engine_next_qpn;
    if (!resume) begin
      if (cmd_behind_pend) begin
        pick_pend = 1'b1;
        pick_pend_qpn = csr_qpc_cmd.qpn[INDEX_W-1:0];
      end else if (pick_last_pend_q) begin
        pick_cmd  = cmd_valid;
        pick_pend = !cmd_valid && pend_engine_next_valid;
      end else begin
        pick_pend = pend_engine_next_valid;
        pick_cmd  = !pend_engine_next_valid && cmd_valid;
      end
    end
  end

  assign engine_pend_take = state_q == ST_IDLE && pick_pend;
  assign engine_pend_take_qpn = pick_pend_qpn;

  rcz_qpc_rules #(
      .PMTU_MAX(PMTU_MAX)
  ) u_rules (
      .current_state     (row_q.state),
      .drained           (row_q.drained),
      .mask              (csr_qpc_cmd.mask),
      .target_field      (csr_qpc_cmd.target_state),
      .pmtu              (csr_qpc_cmd.attr.pmtu),
      .max_rd_atomic     (csr_qpc_cmd.attr.max_rd_atomic),
      .max_dest_rd_atomic(csr_qpc_cmd.attr.max_dest_rd_atomic),
      .rules_target      (rules_target),
      .rules_status      (rules_status)
  );

  // Take the attributes the mask names
  always_comb begin
    attr_merged = row_q.attr;
    if (csr_qpc_cmd.mask[MASK_ACCESS]) attr_merged.access = csr_qpc_cmd.attr.access;
    if (csr_qpc_cmd.mask[MASK_PATH]) begin
      attr_merged.dest_mac  = csr_qpc_cmd.attr.dest_mac;
      attr_merged.dest_ip   = csr_qpc_cmd.attr.dest_ip;
      attr_merged.udp_sport = csr_qpc_cmd.attr.udp_sport;
    end
    if (csr_qpc_cmd.mask[MASK_PMTU]) attr_merged.pmtu = csr_qpc_cmd.attr.pmtu;
    if (csr_qpc_cmd.mask[MASK_DEST_QPN]) attr_merged.dest_qpn = csr_qpc_cmd.attr.dest_qpn;
    if (csr_qpc_cmd.mask[MASK_RQ_PSN]) attr_merged.rq_psn = csr_qpc_cmd.attr.rq_psn;
    if (csr_qpc_cmd.mask[MASK_SQ_PSN]) attr_merged.sq_psn = csr_qpc_cmd.attr.sq_psn;
    if (csr_qpc_cmd.mask[MASK_TIMEOUT]) attr_merged.timeout = csr_qpc_cmd.attr.timeout;
    if (csr_qpc_cmd.mask[MASK_RETRY_CNT]) attr_merged.retry_cnt = csr_qpc_cmd.attr.retry_cnt;
    if (csr_qpc_cmd.mask[MASK_RNR_RETRY]) attr_merged.rnr_retry = csr_qpc_cmd.attr.rnr_retry;
    if (csr_qpc_cmd.mask[MASK_MIN_RNR_TIMER]) begin
      attr_merged.min_rnr_timer = csr_qpc_cmd.attr.min_rnr_timer;
    end
    if (csr_qpc_cmd.mask[MASK_MAX_RD_ATOMIC]) begin
      attr_merged.max_rd_atomic = csr_qpc_cmd.attr.max_rd_atomic;
    end
    if (csr_qpc_cmd.mask[MASK_MAX_DEST_RD_ATOMIC]) begin
      attr_merged.max_dest_rd_atomic = csr_qpc_cmd.attr.max_dest_rd_atomic;
    end
  end

  // Decide the job from the row
  always_comb begin
    row_new = row_q;
    plan = '0;
    status = CMD_OK;
    event_type = EV_CMD_DONE;
    reset_kind = 1'b0;
    case (job_q)
      JOB_CMD: begin
        plan.respond = 1'b1;
        case (csr_qpc_cmd.op)
          CMD_CREATE: begin
            row_new = '{
                allocated: 1'b1,
                drained: 1'b0,
                state: QPS_RST,
                gen: row_q.gen + 1'b1,
                attr: '0,
                queues: csr_qpc_cmd.queues
            };
            reset_kind = 1'b1;
            plan.hdr = 1'b1;
            plan.rx_first = 1'b1;
            plan.state = 1'b1;
            plan.row = 1'b1;
          end
          CMD_QUERY: begin
            if (!row_q.allocated) status = CMD_ERR_BAD_QPN;
          end
          CMD_DESTROY: begin
            if (!row_q.allocated) begin
              status = CMD_ERR_BAD_QPN;
            end else if (row_q.state != QPS_RST) begin
              status = CMD_ERR_BAD_STATE;
            end else begin
              row_new.allocated = 1'b0;
              plan.rx_last = 1'b1;
              plan.row = 1'b1;
            end
          end
          CMD_MODIFY: begin
            if (!row_q.allocated) begin
              status = CMD_ERR_BAD_QPN;
            end else if (rules_status != CMD_OK) begin
              status = rules_status;
            end else if (rules_target == QPS_RST) begin
              row_new.state = QPS_RST;
              row_new.drained = 1'b0;
              row_new.gen = row_q.gen + 1'b1;
              reset_kind = 1'b1;
              plan.rx_first = 1'b1;
              plan.state = 1'b1;
              plan.row = 1'b1;
              plan.flush = 1'b1;
              plan.event_push = 1'b1;
            end else if (rules_target == QPS_ERR) begin
              row_new.state = QPS_ERR;
              row_new.drained = 1'b0;
              plan.rx_first = 1'b1;
              plan.state = 1'b1;
              plan.row = 1'b1;
              plan.flush = 1'b1;
              plan.event_push = 1'b1;
            end else begin
              row_new.attr = attr_merged;
              row_new.state = rules_target;
              row_new.drained = rules_target == QPS_SQD && row_q.state == QPS_SQD && row_q.drained;
              plan.hdr = csr_qpc_cmd.mask[ATTR_MASK_W-1:1] != '0;
              plan.attr = csr_qpc_cmd.mask[ATTR_MASK_W-1:1] != '0;
              plan.state = rules_target != row_q.state;
              plan.rx_last = rules_target != row_q.state;
              plan.row = 1'b1;
            end
          end
          default: ;
        endcase
      end
      default: begin
        // An error and a drained notice can wait together, and the error wins
        if (pend_err_q && row_q.state != QPS_ERR && row_q.state != QPS_RST) begin
          row_new.state = QPS_ERR;
          row_new.drained = 1'b0;
          event_type = cause_event(cause_q);
          plan.rx_first = 1'b1;
          plan.state = 1'b1;
          plan.row = 1'b1;
          plan.event_push = 1'b1;
        end else if (pend_drained_q && row_q.state == QPS_SQD && !row_q.drained) begin
          row_new.drained = 1'b1;
          event_type = EV_SQ_DRAINED;
          plan.row = 1'b1;
          plan.event_push = 1'b1;
        end
      end
    endcase
  end

  // Wait for the drain to pass the flush tag, then for the write fence, and for the reports of
  // the builder and the read-response engine that their earlier frames have left. The command
  // waits parked, off the engine, so pending error events and drained notices are still applied.
  assign wait_tag = park_q ? park_tag_q : flush_tag_q;
  assign drain_passed = tag_passed(wait_tag, drain_next, arrival_next);

  // The broadcast can wait on the units while any number of frames arrive, and after 65,536 of
  // them the flush tag's number names a new frame, so the drain's passing is kept from the tag's
  // first cycle
  assign drain_reached = drain_passed || (!park_q && flush_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_seen_q <= 1'b0;
    end else if (state_q == ST_TAG_SETTLE && settle_q == '0) begin
      flush_seen_q <= 1'b0;
    end else if (!park_q && drain_passed) begin
      flush_seen_q <= 1'b1;
    end
  end

  assign fence_distance = write_responded - fence_target_q;
  assign fence_reached = !fence_distance[WRITE_COUNT_W-1];

  // Check MR bounds in two 32-bit halves
  assign va_low_sum = {1'b0, csr_qpc_cmd.mr.va[31:0]} + {1'b0, csr_qpc_cmd.mr.length};
  assign host_low_sum = {1'b0, csr_qpc_cmd.mr.host_base[31:0]} + {1'b0, csr_qpc_cmd.mr.length};
  assign va_high_sum = {1'b0, csr_qpc_cmd.mr.va[63:32]} + 33'(va_carry_q);
  assign host_high_sum = {1'b0, csr_qpc_cmd.mr.host_base[63:32]} + 33'(host_carry_q);
  assign mr_bad = (va_high_sum[32] && (va_high_sum[31:0] != '0 || va_low_nonzero_q)) ||
      (host_high_sum[32] && (host_high_sum[31:0] != '0 || host_low_nonzero_q));

  always_ff @(posedge clk) begin
    if (state_q == ST_MR_CHECK_LOW) begin
      va_carry_q <= va_low_sum[32];
      va_low_nonzero_q <= va_low_sum[31:0] != '0;
      host_carry_q <= host_low_sum[32];
      host_low_nonzero_q <= host_low_sum[31:0] != '0;
    end
  end

  // Track which owners took the broadcast
  assign bcast_active = state_q == ST_ATTR_BCAST || state_q == ST_STATE_BCAST;
  assign qpc_owner_cfg_valid = bcast_active ? ~accepted_q : '0;
  assign bcast_done = (accepted_q | (qpc_owner_cfg_valid & owner_qpc_cfg_ready)) == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else if (bcast_active) begin
      accepted_q <= bcast_done ? '0 : accepted_q | (qpc_owner_cfg_valid & owner_qpc_cfg_ready);
    end
  end

  // Step the engine
  always_comb begin
    state_next = state_q;
    case (state_q)
      ST_SWEEP: begin
        if (sweep_index_q == INDEX_W'(NUM_QP - 1)) state_next = ST_INIT_WAIT;
      end
      ST_INIT_WAIT: begin
        if (list_engine_init_done && owners_engine_init_done) state_next = ST_IDLE;
      end
      ST_IDLE: begin
        if (resume) begin
          state_next = ST_EVENT;
        end else if (pick_pend) begin
          state_next = ST_ROW_READ;
        end else if (pick_cmd) begin
          case (csr_qpc_cmd.op)
            CMD_NOP: state_next = ST_RESPOND;
            CMD_CREATE: begin
              state_next = (create_misaligned || list_engine_empty) ? ST_RESPOND : ST_FREE_POP;
            end
            CMD_MODIFY, CMD_QUERY, CMD_DESTROY: begin
              state_next = cmd_qpn_bad ? ST_RESPOND : ST_ROW_READ;
            end
            CMD_MR_WRITE: state_next = ST_MR_CHECK_LOW;
            CMD_MR_INVALIDATE: state_next = ST_MR_WRITE;
            default: state_next = ST_RESPOND;
          endcase
        end
      end
      ST_FREE_POP: state_next = ST_ROW_READ;
      ST_ROW_READ: state_next = ST_ROW_DATA;
      ST_ROW_DATA: state_next = ST_DECIDE;
      ST_DECIDE: state_next = next_step(ST_DECIDE, plan);
      ST_ATTR_BCAST, ST_STATE_BCAST: begin
        if (bcast_done) state_next = next_step(state_q, plan_q);
      end
      ST_TAG_SETTLE: begin
        if (settle_q == '0) state_next = next_step(state_q, plan_q);
      end
      ST_PARK: state_next = ST_IDLE;
      ST_EVENT: begin
        if (csr_qpc_event_ready) state_next = next_step(state_q, plan_q);
      end
      ST_MR_CHECK_LOW: state_next = ST_MR_CHECK_HIGH;
      ST_MR_CHECK_HIGH: state_next = mr_bad ? ST_RESPOND : ST_MR_WRITE;
      ST_MR_WRITE: begin
        if (resp_qpc_mr_ready) state_next = ST_RESPOND;
      end
      ST_RESPOND: state_next = ST_IDLE;
      default: state_next = next_step(state_q, plan_q);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_SWEEP;
      sweep_index_q <= '0;
      init_busy_q <= 1'b1;
      pick_last_pend_q <= 1'b0;
    end else begin
      state_q <= state_next;
      if (state_q == ST_SWEEP) begin
        sweep_index_q <= sweep_index_q + 1'b1;
      end
      if (state_q == ST_INIT_WAIT && state_next == ST_IDLE) begin
        init_busy_q <= 1'b0;
      end
      if (state_q == ST_IDLE && (pick_cmd || pick_pend)) begin
        pick_last_pend_q <= pick_pend;
      end
    end
  end

  // Record the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= JOB_CMD;
    end else if (state_q == ST_IDLE) begin
      job_q <= pick_pend ? JOB_PEND : JOB_CMD;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      if (resume) begin
        qpn_q <= park_qpn_q;
      end else if (pick_pend) begin
        qpn_q <= qpn_t'(pick_pend_qpn);
      end else begin
        qpn_q <= csr_qpc_cmd.qpn;
      end
    end else if (state_q == ST_FREE_POP) begin
      qpn_q <= list_engine_pop_qpn;
    end
  end

  // The pending row arrives in the cycle after the take
  always_ff @(posedge clk) begin
    if (state_q == ST_ROW_READ && job_q == JOB_PEND) begin
      pend_err_q <= pend_engine_err;
      cause_q <= pend_engine_cause;
      pend_drained_q <= pend_engine_drained;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_ROW_DATA) begin
      row_q <= ram_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_DECIDE) begin
      row_new_q <= row_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_q <= '0;
      event_type_q <= EV_CMD_DONE;
      reset_kind_q <= 1'b0;
    end else if (state_q == ST_DECIDE) begin
      plan_q <= plan;
      event_type_q <= event_type;
      reset_kind_q <= reset_kind;
    end else if (state_q == ST_IDLE && resume) begin
      plan_q <= '{event_push: 1'b1, respond: 1'b1, default: 1'b0};
      event_type_q <= EV_CMD_DONE;
    end
  end

  // Result code of the command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= CMD_OK;
    end else if (state_q == ST_IDLE && pick_cmd) begin
      case (csr_qpc_cmd.op)
        CMD_NOP: status_q <= CMD_OK;
        CMD_CREATE: begin
          status_q <= create_misaligned ? CMD_ERR_BAD_ATTR :
              (list_engine_empty ? CMD_ERR_NO_QPN : CMD_OK);
        end
        CMD_MODIFY, CMD_QUERY, CMD_DESTROY: status_q <= cmd_qpn_bad ? CMD_ERR_BAD_QPN : CMD_OK;
        CMD_MR_WRITE, CMD_MR_INVALIDATE: status_q <= CMD_OK;
        default: status_q <= CMD_ERR_BAD_OP;
      endcase
    end else if (state_q == ST_IDLE && resume) begin
      status_q <= CMD_OK;
    end else if (state_q == ST_DECIDE) begin
      status_q <= status;
    end else if (state_q == ST_MR_CHECK_HIGH && mr_bad) begin
      status_q <= CMD_ERR_BAD_MR;
    end
  end

  // A frame takes its arrival tag before it reads the RX state table, so the tag is sampled a few
  // cycles after the table write. Every later frame then sees the new state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (state_q == ST_RX_FIRST) begin
      settle_q <= SettleW'(SETTLE_CYCLES - 1);
    end else if (state_q == ST_TAG_SETTLE && settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_tag_q <= '0;
    end else if (state_q == ST_TAG_SETTLE && settle_q == '0) begin
      flush_tag_q <= arrival_next - 1'b1;
    end
  end

  // Record the fence only once the CQEs ahead of a row reset are in the write queue too. The
  // completion writer raises its report in time, because it takes the reset at least two cycles
  // before the park. The drain's passing is kept while the report stands, for the same reason
  // as flush_seen_q.
  assign fence_ready = (drain_reached || park_drained_q) && !cqe_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_drained_q <= 1'b0;
    end else if (state_q == ST_IDLE && resume) begin
      park_drained_q <= 1'b0;
    end else if ((state_q == ST_PARK || park_q) && drain_reached) begin
      park_drained_q <= 1'b1;
    end
  end

  // Park a change into ERR or RST until its drain and fence are reached
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_q <= 1'b0;
      park_fence_q <= 1'b0;
    end else if (state_q == ST_PARK) begin
      park_q <= 1'b1;
      park_fence_q <= fence_ready;
    end else if (state_q == ST_IDLE && resume) begin
      park_q <= 1'b0;
      park_fence_q <= 1'b0;
    end else if (park_q && fence_ready) begin
      park_fence_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_PARK) begin
      park_qpn_q <= qpn_q;
      park_tag_q <= flush_tag_q;
    end
  end

  // Take the fence when the drain passes and the CQE report has fallen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_target_q <= '0;
    end else if ((state_q == ST_PARK || park_q) && !park_fence_q && fence_ready) begin
      fence_target_q <= write_issued;
    end
  end

  // Attribute table
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = qpn_q[INDEX_W-1:0];
    ram_wdata = row_new_q;
    case (state_q)
      ST_SWEEP: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = sweep_index_q;
        ram_wdata = '0;
      end
      ST_ROW_READ: ram_en = 1'b1;
      ST_ROW_WRITE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end
      default: ;
    endcase
  end

  rcz_ram_sp #(
      .WIDTH($bits(attr_row_t)),
      .DEPTH(NUM_QP)
  ) u_attr_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Header and RX state tables
  assign engine_hdr_write = state_q == ST_SWEEP || state_q == ST_HDR_WRITE;
  assign engine_hdr_addr = state_q == ST_SWEEP ? sweep_index_q : qpn_q[INDEX_W-1:0];
  assign engine_hdr_data = state_q == ST_SWEEP ? '0 : '{
          dest_mac: row_new_q.attr.dest_mac,
          dest_ip: row_new_q.attr.dest_ip,
          udp_sport: row_new_q.attr.udp_sport,
          dest_qpn: row_new_q.attr.dest_qpn
      };
  assign engine_rx_write = state_q == ST_SWEEP || state_q == ST_RX_FIRST || state_q == ST_RX_LAST;
  assign engine_rx_addr = engine_hdr_addr;
  assign engine_rx_data = state_q == ST_SWEEP ? '0 : '{
          allocated: row_new_q.allocated,
          state: row_new_q.state,
          gen: row_new_q.gen
      };

  // Free list
  assign engine_list_pop = state_q == ST_IDLE && pick_cmd &&
      csr_qpc_cmd.op == CMD_CREATE && !create_misaligned && !list_engine_empty;
  assign engine_list_push = state_q == ST_ROW_WRITE && job_q == JOB_CMD &&
      csr_qpc_cmd.op == CMD_DESTROY;
  assign engine_list_push_qpn = qpn_q[INDEX_W-1:0];

  // Context broadcast
  assign qpc_owner_cfg = '{
          kind: state_q == ST_ATTR_BCAST ? CFG_ATTR : (reset_kind_q ? CFG_ROW_RESET : CFG_STATE),
          qpn: qpn_q,
          gen: row_new_q.gen,
          state: state_q == ST_ATTR_BCAST ? row_q.state : row_new_q.state,
          attr: row_new_q.attr,
          queues: row_new_q.queues,
          flush_tag: flush_tag_q,
          by_command: job_q == JOB_CMD
      };

  // Event, MR write and response
  assign qpc_csr_event_valid = state_q == ST_EVENT;
  assign qpc_csr_event = '{event_type: event_type_q, qpn: qpn_q};

  assign qpc_resp_mr_valid = state_q == ST_MR_WRITE;
  assign qpc_resp_mr_index = csr_qpc_cmd.mr_index;
  assign qpc_resp_mr_entry = csr_qpc_cmd.op == CMD_MR_WRITE ?
      '{
          valid: 1'b1,
          key: csr_qpc_cmd.mr.key,
          pd: csr_qpc_cmd.mr.pd,
          access : csr_qpc_cmd.mr.access,
          va: csr_qpc_cmd.mr.va,
          length: csr_qpc_cmd.mr.length,
          host_base: csr_qpc_cmd.mr.host_base
      }
      : '0;

  assign qpc_csr_rsp_valid = state_q == ST_RESPOND;
  assign qpc_csr_cmd_ready = state_q == ST_RESPOND;
  assign qpc_csr_rsp = '{
          status: status_q,
          qpn: qpn_q,
          state: row_q.state,
          attr: row_q.attr,
          queues: row_q.queues
      };

  assign qpc_csr_init_busy = init_busy_q;

endmodule
