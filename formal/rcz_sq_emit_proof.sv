// Segmenter LSN gate proof harness

module rcz_sq_emit_proof
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic         [15:0] quantum,
    input logic                slot_others,
    input logic                load_valid,
    input visit_load_t         load,
    input logic                fetch_valid,
    input qpn_t                fetch_qpn,
    input wqe_idx_t            fetch_idx,
    input logic                progress_valid,
    input progress_t           progress,
    input logic                sched_abort_valid,
    input qpn_t                sched_abort_qpn,
    input logic                modify_abort_valid,
    input qpn_t                modify_abort_qpn,
    input slot_state_e         read_state,
    input wqe_summary_t        summary,
    input data_t               inline_data,
    input slot_state_e         slot_state,
    input slot_t               slot_link,
    input logic                slot_error,
    input logic                wb_ready,
    input logic                new_ready,
    input logic                retx_ready,
    input logic                epoch_valid,
    input qpn_t                epoch_qpn,
    input epoch_t              epoch,
    input logic                epoch_reset,
    input logic                pay_ready,
    input logic                retx_pay_ready,
    input logic                start_ready
);

  // Segmenter ports
  logic         load_free;
  logic         loader_valid;
  qpn_t         loader_qpn;
  logic         active;
  qpn_t         active_qpn;
  wqe_idx_t     started_end;
  logic         wb_valid;
  qpn_t         wb_qpn;
  // Only the fields the row takes from a visit are checked
  /* verilator lint_off UNUSEDSIGNAL */
  visit_wb_t    wb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         emit_fire;

  // Outputs outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t        read_slot;
  slot_t        emit_slot;
  logic         build_new_valid;
  tx_req_desc_t build_new_desc;
  logic         build_new_stale;
  logic         build_new_reset;
  logic         build_retx_valid;
  tx_req_desc_t build_retx_desc;
  logic         build_retx_stale;
  logic         build_retx_reset;
  logic         pay_valid;
  dma_rd_req_t  pay_req;
  logic         retx_pay_valid;
  dma_rd_req_t  retx_pay_req;
  logic         start_valid;
  wqe_start_t   start;
  /* verilator lint_on UNUSEDSIGNAL */

  // Harness state starts known; the design gets a reset in the first cycle
  // verilator lint_off PROCASSINIT
  // The proof starts from this value, which formal tools take from the declaration.
  logic         first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  // Reference of the loaded and the active visit: the row the visit was loaded with, then SSN
  // and start count stepped by every WQE start, and LSN and oldest incomplete WQE from progress
  logic         take;
  logic         wqe_start;
  logic         send_start;
  qpn_t         loaded_qpn_q;
  gen_t         loaded_gen_q;
  msn_t         loaded_ssn_q;
  wqe_idx_t     loaded_started_q;
  msn_t         loaded_lsn_q;
  wqe_idx_t     loaded_oldest_q;
  qpn_t         visit_qpn_q;
  gen_t         visit_gen_q;
  msn_t         visit_ssn_q;
  wqe_idx_t     visit_started_q;
  msn_t         visit_lsn_q;
  wqe_idx_t     visit_oldest_q;
  logic         visit_any_q;
  logic         loaded_progress;
  logic         visit_progress;
  logic         probe;

  // Handshake state one cycle back, and whether the visit's write-back has issued
  logic         load_valid_q;
  logic         loader_valid_q;
  logic         take_q;
  logic         active_q;
  logic         wb_valid_q;
  logic         wb_fire_q;
  logic         wb_issued_q;

  rcz_sq_emit #(
      .WQE_INFLIGHT(16)
  ) u_emit (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg_emit_quantum            (quantum),
      .sched_emit_slot_others      (slot_others),
      .modify_emit_fetch_valid     (fetch_valid),
      .modify_emit_fetch_qpn       (fetch_qpn),
      .modify_emit_fetch_idx       (fetch_idx),
      .sched_emit_progress_valid   (progress_valid),
      .sched_emit_progress         (progress),
      .modify_emit_load_valid      (load_valid),
      .modify_emit_load            (load),
      .emit_modify_load_free       (load_free),
      .emit_sched_loader_valid     (loader_valid),
      .emit_sched_loader_qpn       (loader_qpn),
      .emit_sched_active           (active),
      .emit_sched_active_qpn       (active_qpn),
      .emit_sched_started_end      (started_end),
      .sched_emit_abort_valid      (sched_abort_valid),
      .sched_emit_abort_qpn        (sched_abort_qpn),
      .modify_emit_abort_valid     (modify_abort_valid),
      .modify_emit_abort_qpn       (modify_abort_qpn),
      .emit_pool_read_slot         (read_slot),
      .pool_emit_read_state        (read_state),
      .pool_emit_summary           (summary),
      .pool_emit_inline            (inline_data),
      .emit_pool_slot              (emit_slot),
      .pool_emit_state             (slot_state),
      .pool_emit_link              (slot_link),
      .pool_emit_error             (slot_error),
      .emit_sched_wb_valid         (wb_valid),
      .sched_emit_wb_ready         (wb_ready),
      .emit_sched_wb_qpn           (wb_qpn),
      .emit_sched_wb               (wb),
      .sched_build_new_valid       (build_new_valid),
      .build_sched_new_ready       (new_ready),
      .sched_build_new_desc        (build_new_desc),
      .sched_build_new_stale       (build_new_stale),
      .sched_build_new_reset       (build_new_reset),
      .sched_build_retx_valid      (build_retx_valid),
      .build_sched_retx_ready      (retx_ready),
      .sched_build_retx_desc       (build_retx_desc),
      .sched_build_retx_stale      (build_retx_stale),
      .sched_build_retx_reset      (build_retx_reset),
      .sched_emit_epoch_valid      (epoch_valid),
      .sched_emit_epoch_qpn        (epoch_qpn),
      .sched_emit_epoch            (epoch),
      .sched_emit_epoch_reset      (epoch_reset),
      .sched_dma_pay_req_valid     (pay_valid),
      .dma_sched_pay_req_ready     (pay_ready),
      .sched_dma_pay_req           (pay_req),
      .sched_dma_retx_pay_req_valid(retx_pay_valid),
      .dma_sched_retx_pay_req_ready(retx_pay_ready),
      .sched_dma_retx_pay_req      (retx_pay_req),
      .emit_flush_start_valid      (start_valid),
      .flush_emit_start_ready      (start_ready),
      .emit_flush_start            (start),
      .emit_sched_emit_fire        (emit_fire)
  );

  // Reset first, then load only into a free loader as the modify stage does
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (load_valid) begin
      assume (load_free);
    end
  end

  // The loaded row moves to the visit when the segmenter takes it; a WQE starts with its first
  // packet
  assign take = loader_valid && !active;
  assign wqe_start = emit_fire && u_emit.new_start;
  assign send_start = wqe_start && summary.opcode == WQE_OP_SEND;

  // Progress of the QP and generation in the loader or the visit replaces its LSN and oldest
  // incomplete WQE
  assign loaded_progress = progress_valid && progress.qpn == loaded_qpn_q &&
      progress.gen == loaded_gen_q;
  assign visit_progress = progress_valid && progress.qpn == visit_qpn_q &&
      progress.gen == visit_gen_q;

  always_ff @(posedge clk) begin
    if (load_valid) begin
      loaded_qpn_q <= load.qpn;
      loaded_gen_q <= load.row.gen;
      loaded_ssn_q <= load.row.ssn;
      loaded_started_q <= load.row.started_end;
      loaded_lsn_q <= load.row.lsn;
      loaded_oldest_q <= load.row.oldest_incomplete;
    end else if (loaded_progress) begin
      loaded_lsn_q <= progress.lsn;
      loaded_oldest_q <= progress.oldest_incomplete;
    end
    if (take) begin
      visit_qpn_q <= loaded_qpn_q;
      visit_gen_q <= loaded_gen_q;
      visit_ssn_q <= loaded_ssn_q;
      visit_started_q <= loaded_started_q;
      visit_lsn_q <= loaded_progress ? progress.lsn : loaded_lsn_q;
      visit_oldest_q <= loaded_progress ? progress.oldest_incomplete : loaded_oldest_q;
    end else begin
      if (wqe_start) begin
        visit_ssn_q <= visit_ssn_q + 1'b1;
        visit_started_q <= visit_started_q + 1'b1;
      end
      if (visit_progress) begin
        visit_lsn_q <= progress.lsn;
        visit_oldest_q <= progress.oldest_incomplete;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_any_q <= 1'b0;
    end else if (take) begin
      visit_any_q <= 1'b0;
    end else if (wqe_start) begin
      visit_any_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      loader_valid_q <= 1'b0;
      take_q <= 1'b0;
      active_q <= 1'b0;
      wb_valid_q <= 1'b0;
      wb_fire_q <= 1'b0;
      wb_issued_q <= 1'b0;
    end else begin
      load_valid_q <= load_valid;
      loader_valid_q <= loader_valid;
      take_q <= take;
      active_q <= active;
      wb_valid_q <= wb_valid;
      wb_fire_q <= wb_valid && wb_ready;
      if (take) begin
        wb_issued_q <= 1'b0;
      end else if (wb_valid && wb_ready) begin
        wb_issued_q <= 1'b1;
      end
    end
  end

  // The SSN is past the LSN when it lies 1 to 2^(MSN_W-1)-1 ahead of it modulo 2^MSN_W; the
  // credit probe is a Send that starts while every WQE started before it has completed
  function automatic logic ssn_past(input msn_t ssn, input msn_t lsn);
    msn_t ahead;
    ahead = ssn - lsn;
    return ahead != '0 && ahead < msn_t'(1 << (MSN_W - 1));
  endfunction

  assign probe = visit_started_q == visit_oldest_q;

  always_comb begin
    if (rst_n && !first_cycle) begin
      // The loader fills on a load and empties into the visit when no visit is in progress
      assert (loader_valid == (load_valid_q || (loader_valid_q && !take_q)));
      if (take_q) begin
        assert (active);
      end
      if (active && !active_q) begin
        assert (take_q);
      end

      // A visit ends only after its write-back issued, offers the write-back once, and makes no
      // start once it offers it
      if (active_q && !take_q && !active) begin
        assert (wb_issued_q || wb_fire_q);
      end
      if (wb_valid) begin
        assert (!wb_issued_q);
      end
      if (wb_valid_q && !wb_fire_q) begin
        assert (wb_valid);
      end
      if (wqe_start) begin
        assert (active && !wb_valid && !wb_issued_q);
      end

      // Starts come only from the visit in progress, which reports its live start count
      if (active) begin
        assert (active_qpn == visit_qpn_q);
        assert (started_end == visit_started_q);
      end
      if (loader_valid) begin
        assert (loader_qpn == loaded_qpn_q);
      end

      // A Send starts only if its SSN is not past the newest LSN of the loaded row or of later
      // progress, or as the credit probe
      if (send_start) begin
        assert (!ssn_past(visit_ssn_q, visit_lsn_q) || probe);
      end

      // The write-back hands the row the SSN and start count the visit reached
      if (wb_valid) begin
        assert (active);
        assert (wb_qpn == visit_qpn_q && wb.gen == visit_gen_q);
        assert (wb.ssn == visit_ssn_q && wb.started_end == visit_started_q);
      end

      // Reach a Send within the LSN, a credit probe past it, a visit that stops at the LSN and
      // a Send after another WQE of the same visit
      cover (send_start && !ssn_past(visit_ssn_q, visit_lsn_q) && !probe);
      cover (send_start && ssn_past(visit_ssn_q, visit_lsn_q));
      cover (wb_valid && wb.reason == END_LSN);
      cover (send_start && visit_any_q);
    end
  end

endmodule
