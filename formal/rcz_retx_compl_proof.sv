// Tracker completion order proof harness

module rcz_retx_compl_proof
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int NUM_QP = 4,
    parameter int WQE_INFLIGHT = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic         cfg_valid,
    input qp_cfg_t      cfg_any,
    input logic         start_valid,
    input wqe_start_t   start_any,
    input logic         sqd_valid,
    input qpn_t         sqd_qpn_any,
    input wqe_idx_t     sqd_end_any,
    input logic         hdr_valid,
    input rx_rsp_hdr_t  hdr_any,
    input logic         arrival_any,
    input logic         host_error_valid,
    input host_error_t  host_error_in,
    input logic         timer_valid,
    input timer_event_t timer_in,
    input logic         psn_store_ready,
    input logic         state_store_ready,
    input logic         progress_ready,
    input logic         rewind_ready,
    input logic         flushed_ready,
    input logic         err_ready,
    input logic         drained_ready,
    input logic         disp_ready,
    input logic         group_pop_ready,
    input qpn_t         watch_in
);

  localparam int Depth = WQE_INFLIGHT;
  localparam int PsnRowW = $bits(psn_state_t) + Depth * PSN_W;
  localparam int StateRowW = $bits(track_state_t) + Depth * $bits(track_entry_t);
  localparam int InflightW = 4;
  // Completion queue depth of the tracker
  localparam int GroupDepth = 8;
  localparam int QpIndexW = $clog2(NUM_QP);
  localparam int GhostIndexW = $clog2(Depth);
  localparam int GhostCountW = $clog2(Depth + 1);

  typedef logic [QpIndexW-1:0] qp_index_t;
  typedef logic [GhostIndexW-1:0] ghost_index_t;
  typedef logic [GhostCountW-1:0] ghost_count_t;

  // One started WQE of the watched QP, in SSN order
  typedef struct packed {
    wqe_idx_t wqe_idx;
    psn_t     first;
    psn_t     last;
    logic     flush;
  } ghost_entry_t;

  // The proof is meant for the reduced width and the smallest ring
  if (PSN_W != 5) begin : g_bad_width
    $error("define RCZ_PSN_W to 5 for this proof");
  end
  if (Depth != WQE_PER_START) begin : g_bad_depth
    $error("the reference queue holds one start event of WQE_PER_START entries");
  end

  // Front and row stores
  logic                              init_done;
  logic                              issue_open;
  logic                              drain_issue_open;
  logic                              cfg_issue_open;
  logic                              emit_front_open;
  logic                              emit_front_drain_open;
  logic                              emit_front_cfg_open;
  logic                              group_open;
  logic                              cfg_ready;
  logic                              start_ready;
  logic                              hdr_ready;
  logic                              timer_ready;
  logic                              host_error_ready;
  logic                              front_psn_op_valid;
  logic                              psn_front_op_ready;
  qpn_t                              front_psn_op_qpn;
  logic                              front_state_op_valid;
  logic                              state_front_op_ready;
  qpn_t                              front_state_op_qpn;
  logic                              front_accept;
  logic                              op_valid_s2;
  op_t                               op_s2;
  logic                              psn_valid_s1_q;
  qpn_t                              psn_qpn_s1_q;
  logic                              psn_mod_valid;
  qpn_t                              psn_mod_qpn;
  logic          [      PsnRowW-1:0] psn_rows_q              [NUM_QP];
  logic          [      PsnRowW-1:0] psn_mod_row;
  logic                              ring_psn_mod_write;
  logic          [      PsnRowW-1:0] ring_psn_mod_row_new;
  logic                              state_valid_s1_q;
  qpn_t                              state_qpn_s1_q;
  logic                              state_mod_valid;
  qpn_t                              state_mod_qpn;
  logic          [    StateRowW-1:0] state_rows_q            [NUM_QP];
  logic          [    StateRowW-1:0] state_mod_row;
  logic                              track_state_mod_write;
  logic          [    StateRowW-1:0] track_state_mod_row_new;

  // Ring compares held for the state stage
  op_t                               op_s3;
  pos_t                              tail_s3;
  pos_t                              tail_new_s3;
  psn_t                              next_psn_s3;
  psn_t          [        Depth-1:0] first_s3;
  logic          [        Depth-1:0] cover_s3;
  logic          [        Depth-1:0] contain_s3;
  logic          [        Depth-1:0] last_s3;
  logic          [        Depth-1:0] first_eq_s3;
  logic                              below_next_s3;
  logic                              at_next_s3;
  track_result_t                     result_s3;

  // Output stages, as the tracker top wires them
  logic                              result_valid_s4;
  track_result_t                     result_s4;
  logic                              result_valid_s5;
  logic          [    InflightW-1:0] inflight_q;
  logic                              drain_front_valid;
  logic                              front_drain_ready;
  drain_op_t                         drain_front_op;
  logic                              flush_front_valid;
  logic                              front_flush_ready;
  qpn_t                              flush_front_qpn;
  logic                              emit_compl_group_valid;
  cpl_group_t                        emit_compl_group;
  logic          [              3:0] group_count_q;
  logic                              group_pop;

  // Outputs outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              emit_timer_write;
  qpn_t                              emit_timer_qpn;
  timer_entry_t                      emit_timer_entry;
  logic                              address_read;
  ordinal_t                          address_ordinal;
  group_mask_t                       address_write;
  ordinals_t                         address_write_ordinal;
  logic                              progress_valid;
  progress_t                         progress;
  logic                              rewind_valid;
  rewind_t                           rewind;
  logic                              flushed_valid;
  qpn_t                              flushed_qpn;
  gen_t                              flushed_gen;
  logic                              disp_valid;
  disposition_t                      disp;
  logic                              err_valid;
  qp_err_t                           err;
  logic                              drained_valid;
  qpn_t                              drained_qpn;
  gen_t                              drained_gen;
  logic          [ NUM_COUNTERS-1:0] csr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Harness state starts known; the design gets a reset in the first cycle
  // verilator lint_off PROCASSINIT
  // The proof starts from this value, which formal tools take from the declaration.
  logic                              first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  // Inputs as the tracker sees them. Tags, MSNs, pool slots, local addresses and the upper
  // length bits reach no completion decision, so they are tied to zero to keep the search
  // small, as are the tick count and the Read addresses. The arrival tag is 0 or 1, so a change
  // into ERR finds its flush tag passed or not and a waiting flush may start in any cycle.
  qp_cfg_t                           cfg_in;
  wqe_start_t                        start_in;
  rx_rsp_hdr_t                       hdr_in;

  // Reference for the watched QP: state, generation, sent and acknowledged PSNs, and the
  // started WQEs not yet completed
  qpn_t                              watch_q;
  qp_state_e                         ghost_state;
  gen_t                              ghost_gen;
  logic          [              1:0] ghost_resets;
  psn_t                              ghost_next_psn;
  psn_t                              ghost_acked;
  wqe_idx_t                          ghost_next_wqe;
  ghost_entry_t  [        Depth-1:0] ghost_entries;
  ghost_index_t                      ghost_head;
  ghost_count_t                      ghost_live;
  ghost_entry_t                      ghost_oldest;
  psn_t                              ghost_base;
  logic          [              1:0] ghost_done;

  // Accepted inputs of the watched QP
  logic                              cfg_fire;
  logic                              start_fire;
  logic                              hdr_fire;
  logic                              watch_cfg;
  logic                              watch_start;
  logic                              watch_append;
  logic                              watch_hdr;
  psn_t                              start_next;
  int                                start_packets;
  psn_t          [WQE_PER_START-1:0] start_first;
  psn_t                              hdr_psn;
  psn_t                              hdr_span;
  psn_t                              hdr_offset;
  logic                              hdr_in_range;
  logic                              hdr_covers_own;
  logic                              hdr_covers_before;
  logic                              watch_group;
  ghost_count_t                      group_size;
  logic                              state_legal;

  // Tie the unread data to zero
  always_comb begin
    cfg_in = cfg_any;
    cfg_in.flush_tag = '0;
    start_in = start_any;
    for (int entry = 0; entry < WQE_PER_START; entry++) begin
      start_in.entries[entry].slot = '0;
      start_in.entries[entry].local_addr = '0;
      start_in.entries[entry].length[LEN_W-1:10] = '0;
    end
    hdr_in = hdr_any;
    hdr_in.tag = '0;
    hdr_in.msn = '0;
    hdr_in.payload_length[PKT_LEN_W-1:9] = '0;
  end

  // Serial read-modify-write in place of each forwarded slice, which the slice proof shows
  // equal to it: a fixed two-cycle latency, any stall pattern, and each op sees every earlier
  // write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  assign psn_front_op_ready   = init_done && psn_store_ready;
  assign state_front_op_ready = init_done && state_store_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psn_valid_s1_q <= 1'b0;
      psn_mod_valid <= 1'b0;
      state_valid_s1_q <= 1'b0;
      state_mod_valid <= 1'b0;
    end else begin
      psn_valid_s1_q <= front_psn_op_valid && psn_front_op_ready;
      psn_mod_valid <= psn_valid_s1_q;
      state_valid_s1_q <= front_state_op_valid && state_front_op_ready;
      state_mod_valid <= state_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    psn_qpn_s1_q   <= front_psn_op_qpn;
    psn_mod_qpn    <= psn_qpn_s1_q;
    state_qpn_s1_q <= front_state_op_qpn;
    state_mod_qpn  <= state_qpn_s1_q;
  end

  assign psn_mod_row   = psn_rows_q[qp_index_t'(psn_mod_qpn)];
  assign state_mod_row = state_rows_q[qp_index_t'(state_mod_qpn)];

  always_ff @(posedge clk) begin
    if (!init_done) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        psn_rows_q[qp]   <= '0;
        state_rows_q[qp] <= '0;
      end
    end else begin
      if (psn_mod_valid && ring_psn_mod_write) begin
        psn_rows_q[qp_index_t'(psn_mod_qpn)] <= ring_psn_mod_row_new;
      end
      if (state_mod_valid && track_state_mod_write) begin
        state_rows_q[qp_index_t'(state_mod_qpn)] <= track_state_mod_row_new;
      end
    end
  end

  assign issue_open = init_done && emit_front_open;
  assign drain_issue_open = init_done && emit_front_drain_open;
  assign cfg_issue_open = init_done && emit_front_cfg_open;

  rcz_retx_front u_front (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .issue_open            (issue_open),
      .drain_issue_open      (drain_issue_open),
      .cfg_issue_open        (cfg_issue_open),
      .qpc_retx_cfg_valid    (cfg_valid),
      .retx_qpc_cfg_ready    (cfg_ready),
      .qpc_retx_cfg          (cfg_in),
      .sched_retx_start_valid(start_valid),
      .retx_sched_start_ready(start_ready),
      .sched_retx_start      (start_in),
      .sched_retx_sqd_valid  (sqd_valid),
      .sched_retx_sqd_qpn    (sqd_qpn_any),
      .sched_retx_sqd_end    (sqd_end_any),
      .rx_retx_hdr_valid     (hdr_valid),
      .retx_rx_hdr_ready     (hdr_ready),
      .rx_retx_hdr           (hdr_in),
      .rx_retx_arrival_next  (tag_t'(arrival_any)),
      .drain_front_valid     (drain_front_valid),
      .front_drain_ready     (front_drain_ready),
      .drain_front_op        (drain_front_op),
      .flush_front_valid     (flush_front_valid),
      .front_flush_ready     (front_flush_ready),
      .flush_front_qpn       (flush_front_qpn),
      .timer_front_valid     (timer_valid),
      .front_timer_ready     (timer_ready),
      .timer_front_event     (timer_in),
      .host_error_valid      (host_error_valid),
      .front_host_error_ready(host_error_ready),
      .host_error            (host_error_in),
      .front_psn_op_valid    (front_psn_op_valid),
      .psn_front_op_ready    (psn_front_op_ready),
      .front_psn_op_qpn      (front_psn_op_qpn),
      .front_state_op_valid  (front_state_op_valid),
      .state_front_op_ready  (state_front_op_ready),
      .front_state_op_qpn    (front_state_op_qpn),
      .front_accept          (front_accept),
      .op_valid_s2           (op_valid_s2),
      .op_s2                 (op_s2)
  );

  rcz_retx_ring #(
      .WQE_INFLIGHT(WQE_INFLIGHT),
      .ROW_W       (PsnRowW)
  ) u_ring (
      .clk                 (clk),
      .psn_mod_valid       (psn_mod_valid),
      .psn_mod_row         (psn_mod_row),
      .ring_psn_mod_write  (ring_psn_mod_write),
      .ring_psn_mod_row_new(ring_psn_mod_row_new),
      .op_s2               (op_s2),
      .op_s3               (op_s3),
      .tail_s3             (tail_s3),
      .tail_new_s3         (tail_new_s3),
      .next_psn_s3         (next_psn_s3),
      .first_s3            (first_s3),
      .cover_s3            (cover_s3),
      .contain_s3          (contain_s3),
      .last_s3             (last_s3),
      .first_eq_s3         (first_eq_s3),
      .below_next_s3       (below_next_s3),
      .at_next_s3          (at_next_s3)
  );

  rcz_retx_track #(
      .WQE_INFLIGHT(WQE_INFLIGHT),
      .ROW_W       (StateRowW)
  ) u_track (
      .state_mod_valid        (state_mod_valid),
      .state_mod_row          (state_mod_row),
      .track_state_mod_write  (track_state_mod_write),
      .track_state_mod_row_new(track_state_mod_row_new),
      .op_s3                  (op_s3),
      .tail_s3                (tail_s3),
      .tail_new_s3            (tail_new_s3),
      .next_psn_s3            (next_psn_s3),
      .first_s3               (first_s3),
      .cover_s3               (cover_s3),
      .contain_s3             (contain_s3),
      .last_s3                (last_s3),
      .first_eq_s3            (first_eq_s3),
      .below_next_s3          (below_next_s3),
      .at_next_s3             (at_next_s3),
      .result_s3              (result_s3),
      .track_address_write    (address_write),
      .track_address_ordinal  (address_write_ordinal)
  );

  // Register the decisions and count the ops in flight, as the tracker top does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s4 <= 1'b0;
      result_valid_s5 <= 1'b0;
    end else begin
      result_valid_s4 <= state_mod_valid;
      result_valid_s5 <= result_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (state_mod_valid) begin
      result_s4 <= result_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (front_accept != result_valid_s5) begin
      inflight_q <= front_accept ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  rcz_retx_emit #(
      .NUM_QP    (NUM_QP),
      .INFLIGHT_W(InflightW)
  ) u_emit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .result_valid_s4          (result_valid_s4),
      .result_s4                (result_s4),
      .inflight                 (inflight_q),
      .emit_front_open          (emit_front_open),
      .emit_front_drain_open    (emit_front_drain_open),
      .emit_front_cfg_open      (emit_front_cfg_open),
      .timer_emit_tick          ('0),
      .emit_timer_write         (emit_timer_write),
      .emit_timer_qpn           (emit_timer_qpn),
      .emit_timer_entry         (emit_timer_entry),
      .emit_address_read        (address_read),
      .emit_address_ordinal     (address_ordinal),
      .address_emit_data        ('0),
      .drain_front_valid        (drain_front_valid),
      .front_drain_ready        (front_drain_ready),
      .drain_front_op           (drain_front_op),
      .flush_front_valid        (flush_front_valid),
      .front_flush_ready        (front_flush_ready),
      .flush_front_qpn          (flush_front_qpn),
      .emit_compl_group_valid   (emit_compl_group_valid),
      .emit_compl_group         (emit_compl_group),
      .group_open               (group_open),
      .retx_sched_progress_valid(progress_valid),
      .sched_retx_progress_ready(progress_ready),
      .retx_sched_progress      (progress),
      .retx_sched_rewind_valid  (rewind_valid),
      .sched_retx_rewind_ready  (rewind_ready),
      .retx_sched_rewind        (rewind),
      .retx_sched_flushed_valid (flushed_valid),
      .sched_retx_flushed_ready (flushed_ready),
      .retx_sched_flushed_qpn   (flushed_qpn),
      .retx_sched_flushed_gen   (flushed_gen),
      .retx_rx_disp_valid       (disp_valid),
      .rx_retx_disp_ready       (disp_ready),
      .retx_rx_disp             (disp),
      .retx_qpc_err_valid       (err_valid),
      .qpc_retx_err_ready       (err_ready),
      .retx_qpc_err             (err),
      .retx_qpc_drained_valid   (drained_valid),
      .qpc_retx_drained_ready   (drained_ready),
      .retx_qpc_drained_qpn     (drained_qpn),
      .retx_qpc_drained_gen     (drained_gen),
      .retx_csr_count           (csr_count)
  );

  // Completion queue fill: a group leaves at any time once pushed, which covers every rate at
  // which the completion queue walks its entries; ops issue only with room for all in flight
  assign group_pop  = group_pop_ready && group_count_q != '0;
  assign group_open = 32'(group_count_q) + 32'(inflight_q) < GroupDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q <= '0;
    end else if (emit_compl_group_valid != group_pop) begin
      group_count_q <= emit_compl_group_valid ? group_count_q + 1'b1 : group_count_q - 1'b1;
    end
  end

  // Pick the watched QP once
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (first_cycle) begin
      watch_q <= watch_in;
    end
  end

  // Last PSN of a started WQE
  function automatic psn_t last_psn(input wire_psn_t first_psn, input logic [23:0] packets);
    return psn_add(psn_t'(first_psn), psn_t'(packets - 1'b1));
  endfunction

  // Classify the accepted inputs
  assign cfg_fire = cfg_valid && cfg_ready;
  assign start_fire = start_valid && start_ready;
  assign hdr_fire = hdr_valid && hdr_ready;
  assign watch_cfg = cfg_fire && cfg_in.qpn == watch_q;
  assign watch_start = start_fire && start_in.qpn == watch_q && start_in.gen == ghost_gen;
  assign watch_append = watch_start && !start_in.rebind && !start_in.give_back && !start_in.fail;
  assign watch_hdr = hdr_fire && hdr_in.qpn == watch_q && hdr_in.gen == ghost_gen;
  assign watch_group = emit_compl_group_valid && emit_compl_group.qpn == watch_q &&
      emit_compl_group.gen == ghost_gen;
  assign group_size = watch_group ? ghost_count_t'(emit_compl_group.count) : '0;

  // A response names a PSN sent and not yet known acknowledged; an ACK and a Read response
  // acknowledge their own PSN and every earlier one, a NAK only the earlier ones
  assign hdr_psn = psn_t'(hdr_in.psn);
  assign hdr_span = psn_diff(ghost_next_psn, ghost_acked);
  assign hdr_offset = psn_diff(hdr_psn, ghost_acked);
  assign hdr_in_range = hdr_offset < hdr_span;
  assign hdr_covers_own = (hdr_in.opcode == OP_ACKNOWLEDGE && hdr_in.syndrome[7:5] == AETH_ACK) ||
      hdr_in.opcode inside {OP_READ_RESP_FIRST, OP_READ_RESP_MIDDLE, OP_READ_RESP_LAST,
                            OP_READ_RESP_ONLY};
  assign hdr_covers_before = hdr_in.opcode == OP_ACKNOWLEDGE;

  // Oldest WQE not yet completed, and the PSN the send window counts from. Flushed WQEs carry
  // no PSN and are handed over only once no started WQE is left.
  assign ghost_oldest = ghost_entries[ghost_head];
  assign ghost_base = (ghost_live != '0 && !ghost_oldest.flush) ? ghost_oldest.first :
      ghost_next_psn;

  // Next PSN after the started WQEs
  always_comb begin
    start_next = ghost_next_psn;
    start_packets = 0;
    for (int entry = 0; entry < WQE_PER_START; entry++) begin
      start_first[entry] = start_next;
      if (32'(entry) < 32'(start_in.count)) begin
        start_next = psn_add(start_next, psn_t'(start_in.entries[entry].packets));
        start_packets = start_packets + 32'(start_in.entries[entry].packets);
      end
    end
  end

  // Legal state changes of the context broadcast. RST and INIT may also go straight to RTS,
  // which the context unit never does; this only adds cases and shortens the search.
  always_comb begin
    case (cfg_in.state)
      QPS_INIT: state_legal = ghost_state inside {QPS_RST, QPS_INIT};
      QPS_RTR:  state_legal = ghost_state == QPS_INIT;
      QPS_RTS:  state_legal = ghost_state inside {QPS_RST, QPS_INIT, QPS_RTR, QPS_RTS, QPS_SQD};
      QPS_SQD:  state_legal = ghost_state inside {QPS_RTS, QPS_SQD};
      QPS_ERR:  state_legal = 1'b1;
      default:  state_legal = 1'b0;
    endcase
  end

  // Reset first, then keep every input within the QP range and the watched QP within the
  // rules of the context unit and the scheduler
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume ((QPN_W + 1)'(watch_in) < (QPN_W + 1)'(NUM_QP));
    if (cfg_valid) begin
      assume ((QPN_W + 1)'(cfg_in.qpn) < (QPN_W + 1)'(NUM_QP));
      assume (cfg_in.kind inside {CFG_ROW_RESET, CFG_ATTR, CFG_STATE});
    end
    if (start_valid) begin
      assume ((QPN_W + 1)'(start_in.qpn) < (QPN_W + 1)'(NUM_QP));
      assume (32'(start_in.count) <= WQE_PER_START);
      assume (!(start_in.flush && start_in.rebind));
      assume (!start_in.give_back || (!start_in.flush && !start_in.rebind && start_in.count == '0));
      assume (!start_in.fail || (!start_in.flush && !start_in.rebind && !start_in.give_back &&
                                 32'(start_in.count) == 1));
    end
    if (hdr_valid) begin
      assume ((QPN_W + 1)'(hdr_in.qpn) < (QPN_W + 1)'(NUM_QP));
    end
    if (timer_valid) begin
      assume ((QPN_W + 1)'(timer_in.qpn) < (QPN_W + 1)'(NUM_QP));
    end
    if (host_error_valid) begin
      assume ((QPN_W + 1)'(host_error_in.qpn) < (QPN_W + 1)'(NUM_QP));
    end

    // Row resets bring a new generation and RST, at most three times; other broadcasts
    // keep the generation and follow the state machine
    if (cfg_valid && cfg_in.qpn == watch_q && !first_cycle) begin
      if (cfg_in.kind == CFG_ROW_RESET) begin
        assume (ghost_resets != 2'd3);
        assume (cfg_in.gen == gen_t'(ghost_gen + 1'b1));
        assume (cfg_in.state == QPS_RST);
      end else if (cfg_in.kind == CFG_STATE) begin
        assume (cfg_in.gen == ghost_gen);
        assume (state_legal);
      end else begin
        assume (cfg_in.kind == CFG_ATTR);
        assume (cfg_in.gen == ghost_gen);
        assume (cfg_in.state == ghost_state);
      end
    end

    // New WQEs start in RTS or SQD, in index order, on PSNs that follow on, within the send
    // window and the ring; flushed WQEs are handed over in ERR once the ring is empty
    if (start_valid && start_in.qpn == watch_q && start_in.gen == ghost_gen && !first_cycle &&
        !start_in.rebind && !start_in.give_back && !start_in.fail) begin
      assume (32'(ghost_live) + 32'(start_in.count) <= Depth);
      for (int entry = 0; entry < WQE_PER_START; entry++) begin
        if (32'(entry) < 32'(start_in.count)) begin
          assume (start_in.entries[entry].wqe_idx == wqe_idx_t'(ghost_next_wqe + entry));
        end
      end
      if (start_in.flush) begin
        assume (ghost_state == QPS_ERR && ghost_live == '0);
        assume (start_in.flush_status != WC_SUCCESS);
      end else begin
        assume (ghost_state inside {QPS_RTS, QPS_SQD});
        assume (32'(psn_diff(ghost_next_psn, ghost_base)) + start_packets <= WINDOW_PKTS);
        for (int entry = 0; entry < WQE_PER_START; entry++) begin
          if (32'(entry) < 32'(start_in.count)) begin
            assume (psn_t'(start_in.entries[entry].first_psn) == start_first[entry]);
            assume (start_in.entries[entry].packets != '0);
            assume (start_in.entries[entry].packets <= 24'(WINDOW_PKTS));
          end
        end
      end
    end
  end

  // Follow the watched QP's broadcasts, starts, responses and completions. The front takes one
  // input a cycle, and a row reset clears what a completion of the old generation would pop.
  always_ff @(posedge clk) begin
    if (first_cycle || !init_done) begin
      ghost_state <= QPS_RST;
      ghost_gen <= '0;
      ghost_resets <= '0;
      ghost_next_psn <= '0;
      ghost_acked <= '0;
      ghost_next_wqe <= '0;
      ghost_head <= '0;
      ghost_live <= '0;
      ghost_done <= '0;
    end else if (watch_cfg && cfg_in.kind == CFG_ROW_RESET) begin
      ghost_state <= cfg_in.state;
      ghost_gen <= cfg_in.gen;
      ghost_resets <= ghost_resets + 1'b1;
      ghost_next_psn <= psn_t'(cfg_in.attr.sq_psn);
      ghost_acked <= psn_t'(cfg_in.attr.sq_psn);
      ghost_next_wqe <= '0;
      ghost_head <= '0;
      ghost_live <= '0;
      ghost_done <= '0;
    end else begin
      if (watch_cfg) begin
        ghost_state <= cfg_in.state;
        if (cfg_in.kind == CFG_STATE && cfg_in.state == QPS_RTS && ghost_state == QPS_RTR) begin
          ghost_next_psn <= psn_t'(cfg_in.attr.sq_psn);
          ghost_acked <= psn_t'(cfg_in.attr.sq_psn);
        end
      end
      if (watch_append) begin
        for (int entry = 0; entry < WQE_PER_START; entry++) begin
          if (32'(entry) < 32'(start_in.count)) begin
            ghost_entries[ghost_index_t'(ghost_head + ghost_index_t'(ghost_live) +
                                         ghost_index_t'(entry))] <= '{
                wqe_idx: start_in.entries[entry].wqe_idx,
                first: psn_t'(start_in.entries[entry].first_psn),
                last: last_psn(start_in.entries[entry].first_psn, start_in.entries[entry].packets),
                flush: start_in.flush
            };
          end
        end
        ghost_next_wqe <= wqe_idx_t'(ghost_next_wqe + start_in.count);
        if (!start_in.flush) begin
          ghost_next_psn <= start_next;
        end
      end
      if (watch_hdr && hdr_in_range) begin
        if (hdr_covers_own) begin
          ghost_acked <= psn_add(hdr_psn, psn_t'(1));
        end else if (hdr_covers_before) begin
          ghost_acked <= hdr_psn;
        end
      end
      if (watch_group) begin
        ghost_head <= ghost_head + ghost_index_t'(group_size);
        ghost_done <= (32'(ghost_done) + 32'(group_size) > 3) ? 2'd3 : 2'(ghost_done + group_size);
      end
      ghost_live <= ghost_count_t'(ghost_live + (watch_append ? ghost_count_t'(start_in.count) :
                                                  '0) - group_size);
    end
  end

  // Completions of the watched QP leave in SSN order, and one with success status only after a
  // response acknowledged its WQE's last PSN. They are checked as the state stage hands them to
  // the completion queue; the queue's own order is checked in simulation at the tracker's port.
  always_comb begin
    if (rst_n && !first_cycle && init_done && watch_group) begin
      assert (32'(emit_compl_group.count) <= 32'(ghost_live));
      for (int entry = 0; entry < WQE_PER_START; entry++) begin
        if (32'(entry) < 32'(emit_compl_group.count)) begin
          assert (emit_compl_group.entries[entry].wqe_idx ==
                  ghost_entries[ghost_index_t'(ghost_head + ghost_index_t'(entry))].wqe_idx);
          if (emit_compl_group.entries[entry].status == WC_SUCCESS) begin
            assert (!ghost_entries[ghost_index_t'(ghost_head+ghost_index_t'(entry))].flush);
            assert (psn_le(
                psn_add(
                    ghost_entries[ghost_index_t'(ghost_head+ghost_index_t'(entry))].last, psn_t'(1)
                ),
                ghost_acked
            ));
          end
        end
      end
    end
  end

  // Reach a Write, a Send and a Read completed with success, a success after two earlier
  // completions, a flush, and a success for a WQE across the PSN wrap
  always_comb begin
    if (rst_n && !first_cycle && init_done) begin
      cover (watch_group && emit_compl_group.entries[0].status == WC_SUCCESS &&
             emit_compl_group.entries[0].opcode == 8'(RING_WRITE));
      cover (watch_group && emit_compl_group.entries[0].status == WC_SUCCESS &&
             emit_compl_group.entries[0].opcode == 8'(RING_SEND));
      cover (watch_group && emit_compl_group.entries[0].status == WC_SUCCESS &&
             emit_compl_group.entries[0].opcode == 8'(RING_READ));
      cover (watch_group && emit_compl_group.entries[0].status == WC_SUCCESS && ghost_done == 2'd2);
      cover (watch_group && emit_compl_group.entries[0].status == WC_WR_FLUSH_ERR);
      cover (watch_group && emit_compl_group.entries[0].status == WC_SUCCESS &&
             ghost_oldest.last < ghost_oldest.first);
    end
  end

endmodule
