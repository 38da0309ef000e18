// Tracker completion order checker

module rcz_retx_compl_chk
  import rcz_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT
) (
    input logic        clk,
    // verilator lint_off SYNCASYNCNET
    // The design resets asynchronously on rst_n and the properties only use it to disable.
    input logic        rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic        cfg_valid,
    input logic        cfg_ready,
    // The checker reads only the kind, QP, generation, state, send PSN and SQ size of a broadcast
    /* verilator lint_off UNUSEDSIGNAL */
    input qp_cfg_t     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        start_valid,
    input logic        start_ready,
    // The checker reads only the order, PSNs and flush, rebind and fail flags of a start event
    /* verilator lint_off UNUSEDSIGNAL */
    input wqe_start_t  start,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        hdr_valid,
    input logic        hdr_ready,
    // The checker reads only the QP, generation, opcode, PSN and syndrome of a response
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_rsp_hdr_t hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        cpl_valid,
    input logic        cpl_ready,
    // The checker reads only the QP, generation, WQE index and status of a completion
    /* verilator lint_off UNUSEDSIGNAL */
    input completion_t cpl
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int QpIndexW = $clog2(NUM_QP);

  typedef logic [QpIndexW-1:0] qp_index_t;

  // One started WQE, in SSN order
  typedef struct packed {
    wqe_idx_t wqe_idx;
    psn_t     last;
    logic     flush;
  } entry_t;

  // Reference per QP: state, generation, sent and acknowledged PSNs, and the started WQEs
  // whose completions have not left yet
  qp_state_e ref_state         [NUM_QP];
  gen_t      ref_gen           [NUM_QP];
  psn_t      ref_next_psn      [NUM_QP];
  psn_t      ref_acked         [NUM_QP];
  entry_t    ref_queue         [NUM_QP] [$];
  wqe_idx_t  ref_ring_mask     [NUM_QP];

  qp_index_t cfg_qp;
  qp_index_t start_qp;
  qp_index_t hdr_qp;
  qp_index_t cpl_qp;
  logic      cfg_fire;
  logic      start_append;
  logic      hdr_current;
  psn_t      hdr_psn;
  logic      hdr_in_range;
  logic      hdr_covers_own;
  logic      hdr_covers_before;
  logic      cpl_current;
  logic      cpl_queued;
  entry_t    cpl_oldest;
  logic      cpl_acked;

  assign cfg_qp   = qp_index_t'(cfg.qpn);
  assign start_qp = qp_index_t'(start.qpn);
  assign hdr_qp   = qp_index_t'(hdr.qpn);
  assign cpl_qp   = qp_index_t'(cpl.qpn);

  // Last PSN of a started WQE
  function automatic psn_t last_psn(input wire_psn_t first_psn, input logic [23:0] packets);
    return psn_add(psn_t'(first_psn), psn_t'(packets - 1'b1));
  endfunction

  // Classify the accepted inputs
  assign cfg_fire = cfg_valid && cfg_ready;
  // A fail event names a WQE started before, so it appends nothing
  assign start_append = start_valid && start_ready && !start.rebind && !start.fail &&
      start.gen == ref_gen[start_qp];
  assign hdr_current = hdr_valid && hdr_ready && hdr.gen == ref_gen[hdr_qp];
  assign cpl_current = cpl_valid && cpl_ready && cpl.gen == ref_gen[cpl_qp];

  // A response names a PSN sent and not yet known acknowledged; an ACK and a Read response
  // acknowledge their own PSN and every earlier one, a NAK only the earlier ones
  assign hdr_psn = psn_t'(hdr.psn);
  assign hdr_in_range = psn_diff(
      hdr_psn, ref_acked[hdr_qp]
  ) < psn_diff(
      ref_next_psn[hdr_qp], ref_acked[hdr_qp]
  );
  assign hdr_covers_own = (hdr.opcode == OP_ACKNOWLEDGE && hdr.syndrome[7:5] == AETH_ACK) ||
      hdr.opcode inside {OP_READ_RESP_FIRST, OP_READ_RESP_MIDDLE, OP_READ_RESP_LAST,
                         OP_READ_RESP_ONLY};
  assign hdr_covers_before = hdr.opcode == OP_ACKNOWLEDGE;

  // Look up the oldest WQE of the completing QP
  always_comb begin
    cpl_queued = ref_queue[cpl_qp].size() != 0;
    cpl_oldest = cpl_queued ? ref_queue[cpl_qp][0] : '0;
    cpl_acked  = psn_le(psn_add(cpl_oldest.last, psn_t'(1)), ref_acked[cpl_qp]);
  end

  // Follow broadcasts, starts, responses and completions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        ref_state[qp] <= QPS_RST;
        ref_gen[qp] <= '0;
        ref_next_psn[qp] <= '0;
        ref_acked[qp] <= '0;
        ref_queue[qp].delete();
        ref_ring_mask[qp] <= '0;
      end
    end else begin
      if (cpl_current && cpl_queued) begin
        void'(ref_queue[cpl_qp].pop_front());
      end
      if (start_append) begin
        for (int entry = 0; entry < WQE_PER_START; entry++) begin
          if (32'(entry) < 32'(start.count)) begin
            ref_queue[start_qp].push_back(
                '{wqe_idx: start.entries[entry].wqe_idx & ref_ring_mask[start_qp],
                last: last_psn(start.entries[entry].first_psn, start.entries[entry].packets),
                flush: start.flush});
            if (!start.flush) begin
              ref_next_psn[start_qp] <= psn_add(psn_t'(start.entries[entry].first_psn),
                                                psn_t'(start.entries[entry].packets));
            end
          end
        end
      end
      if (hdr_current && hdr_in_range) begin
        if (hdr_covers_own) begin
          ref_acked[hdr_qp] <= psn_add(hdr_psn, psn_t'(1));
        end else if (hdr_covers_before) begin
          ref_acked[hdr_qp] <= hdr_psn;
        end
      end
      if (cfg_fire) begin
        ref_state[cfg_qp] <= cfg.state;
        ref_ring_mask[cfg_qp] <= ~(wqe_idx_t'('1) << cfg.queues.sq_log_size);
        if (cfg.kind == CFG_ROW_RESET) begin
          ref_gen[cfg_qp] <= cfg.gen;
          ref_next_psn[cfg_qp] <= psn_t'(cfg.attr.sq_psn);
          ref_acked[cfg_qp] <= psn_t'(cfg.attr.sq_psn);
          ref_queue[cfg_qp].delete();
        end else if (cfg.kind == CFG_STATE && cfg.state == QPS_RTS &&
                     ref_state[cfg_qp] == QPS_RTR) begin
          ref_next_psn[cfg_qp] <= psn_t'(cfg.attr.sq_psn);
          ref_acked[cfg_qp] <= psn_t'(cfg.attr.sq_psn);
        end
      end
    end
  end

  // Completions of the current generation leave in SSN order, each for a started WQE and named
  // by its SQ ring index, and one with success status only after a response acknowledged its
  // WQE's last PSN
  cpl_started_a :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_current |-> cpl_queued);
  cpl_ssn_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_current && cpl_queued |-> cpl.wqe_idx == cpl_oldest.wqe_idx);
  cpl_acked_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_current && cpl_queued && cpl.status == WC_SUCCESS |-> !cpl_oldest.flush && cpl_acked);

  // Reach success completions after acknowledgement and flushed completions
  cover_acked_c :
  cover property (@(posedge clk) cpl_current && cpl_queued && cpl.status == WC_SUCCESS);
  cover_flushed_c :
  cover property (@(posedge clk) cpl_current && cpl_queued && cpl.status == WC_WR_FLUSH_ERR);

endmodule
