// Responder output queues

module rcz_resp_out
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
#(
    parameter int OUT_DEPTH = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Only the ACK fields are taken from the modify stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  resp_fx_t                               fx_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   valid_s3,
    // The ACK fields of the registered copy go unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  resp_fx_t                               fx_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_t                                   rx_resp_arrival_next,
    input  logic                                   job_reset_offer,
    input  qpn_t                                   job_reset_offer_qpn,
    input  logic                                   job_reset_held,
    input  qpn_t                                   job_reset_held_qpn,
    output logic         [$clog2(OUT_DEPTH+1)-1:0] disp_count,
    output logic         [$clog2(OUT_DEPTH+1)-1:0] cmp_count,
    output logic         [$clog2(OUT_DEPTH+1)-1:0] job_count,
    output logic         [$clog2(OUT_DEPTH+1)-1:0] ack_count,
    output logic         [$clog2(OUT_DEPTH+1)-1:0] err_count,
    output logic                                   disp_push_ready,
    output logic                                   cmp_push_ready,
    output logic                                   job_push_ready,
    output logic                                   ack_push_ready,
    output logic                                   err_push_ready,
    output logic                                   resp_rx_disp_valid,
    input  logic                                   rx_resp_disp_ready,
    output disposition_t                           resp_rx_disp,
    output logic                                   resp_qpc_err_valid,
    input  logic                                   qpc_resp_err_ready,
    output qp_err_t                                resp_qpc_err,
    output logic                                   resp_build_ack_valid,
    input  logic                                   build_resp_ack_ready,
    output tx_ack_desc_t                           resp_build_ack,
    output logic                                   resp_rresp_job_valid,
    input  logic                                   rresp_resp_job_ready,
    output read_job_t                              resp_rresp_job,
    output logic                                   resp_rresp_job_aged,
    output logic                                   resp_rresp_job_reset,
    output logic                                   resp_cq_cmp_valid,
    input  logic                                   cq_resp_cmp_ready,
    output completion_t                            resp_cq_cmp,
    output logic                                   resp_cq_cmp_aged,
    output logic         [       NUM_COUNTERS-1:0] resp_csr_count
);

  localparam int JobPointerWidth = $clog2(OUT_DEPTH);

  disposition_t                       disp_s3;
  completion_t                        cmp_s3;
  read_job_t                          job_s3;
  tx_ack_desc_t                       ack_s2;
  psn_t                               ack_psn_s2;
  logic         [                7:0] syndrome_s2;
  qp_err_t                            err_s3;

  // Reset marks of the queued read jobs, in the job queue's order
  logic                               job_push;
  logic                               job_pop;
  logic                               job_push_reset;
  logic         [JobPointerWidth-1:0] job_write_q;
  logic         [JobPointerWidth-1:0] job_read_q;
  qpn_t                               job_qpn_q       [OUT_DEPTH];
  logic         [      OUT_DEPTH-1:0] job_reset_match;
  logic         [      OUT_DEPTH-1:0] job_reset_q;

  // Step a job queue pointer
  function automatic logic [JobPointerWidth-1:0] job_pointer_next(
      input logic [JobPointerWidth-1:0] pointer);
    if (pointer == JobPointerWidth'(OUT_DEPTH - 1)) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  // Build the output events
  assign disp_s3 = '{
          tag: fx_s3.disp_tag,
          kind: fx_s3.disp_kind,
          qpn: fx_s3.qpn,
          gen: fx_s3.gen,
          addr: fx_s3.disp_base + ADDR_W'(fx_s3.disp_offset)
      };

  assign cmp_s3 = '{
          qpn: fx_s3.qpn,
          gen: fx_s3.gen,
          tag: fx_s3.cmp_tag,
          receive_side: 1'b1,
          wqe_idx: fx_s3.cmp_wqe_idx,
          opcode: CQE_OP_RECV,
          status: fx_s3.cmp_status,
          byte_len: fx_s3.cmp_byte_len
      };

  assign job_s3 = '{
          qpn: fx_s3.qpn,
          gen: fx_s3.gen,
          tag: fx_s3.job_tag,
          first_psn: wire_psn_t'(fx_s3.job_psn),
          host_addr: fx_s3.job_addr,
          length: fx_s3.job_length,
          pmtu: fx_s3.job_pmtu,
          msn: fx_s3.job_msn,
          credit: credit_encode(fx_s3.job_rq_free)
      };

  // Build the ACK descriptor straight from the modify stage to keep its latency
  always_comb begin
    case (fx_s2.ack_nak)
      PEND_SEQ: syndrome_s2 = {AETH_NAK, NAK_PSN_SEQ_ERR};
      PEND_RNR: syndrome_s2 = {AETH_RNR_NAK, fx_s2.ack_rnr_timer};
      PEND_INVALID: syndrome_s2 = {AETH_NAK, NAK_INVALID_REQ};
      PEND_ACCESS: syndrome_s2 = {AETH_NAK, NAK_REMOTE_ACCESS};
      default: syndrome_s2 = {AETH_ACK, credit_encode(fx_s2.ack_rq_pi - fx_s2.ack_rq_ci)};
    endcase
  end

  // An ACK names the newest executed PSN, a NAK the expected one
  assign ack_psn_s2 = fx_s2.ack_nak == PEND_NONE ? psn_t'(fx_s2.ack_epsn - 1'b1) : fx_s2.ack_epsn;
  assign ack_s2 = '{
          qpn: fx_s2.qpn,
          psn: wire_psn_t'(ack_psn_s2),
          syndrome: syndrome_s2,
          msn: fx_s2.ack_msn
      };

  assign err_s3 = '{qpn: fx_s3.qpn, gen: fx_s3.gen, cause: fx_s3.err_cause};

  rcz_fifo #(
      .WIDTH($bits(disposition_t)),
      .DEPTH(OUT_DEPTH)
  ) u_disp_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s3 && fx_s3.disp_valid),
      .push_ready(disp_push_ready),
      .push_data (disp_s3),
      .pop_valid (resp_rx_disp_valid),
      .pop_ready (rx_resp_disp_ready),
      .pop_data  (resp_rx_disp),
      .count     (disp_count)
  );

  rcz_fifo #(
      .WIDTH($bits(completion_t)),
      .DEPTH(OUT_DEPTH)
  ) u_cmp_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s3 && fx_s3.cmp_valid),
      .push_ready(cmp_push_ready),
      .push_data (cmp_s3),
      .pop_valid (resp_cq_cmp_valid),
      .pop_ready (cq_resp_cmp_ready),
      .pop_data  (resp_cq_cmp),
      .count     (cmp_count)
  );

  rcz_fifo #(
      .WIDTH($bits(read_job_t)),
      .DEPTH(OUT_DEPTH)
  ) u_job_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s3 && fx_s3.job_valid),
      .push_ready(job_push_ready),
      .push_data (job_s3),
      .pop_valid (resp_rresp_job_valid),
      .pop_ready (rresp_resp_job_ready),
      .pop_data  (resp_rresp_job),
      .count     (job_count)
  );

  // Mark the queued jobs of a QP from the first cycle its row reset is offered until the reset's
  // op has passed the modify stage. rcz_rresp marks a job that enters in the first cycle itself,
  // so the marks can wait for the next edge, and a job pushed meanwhile came from an op ahead of
  // the reset's op.
  assign job_push = valid_s3 && fx_s3.job_valid && job_push_ready;
  assign job_pop = resp_rresp_job_valid && rresp_resp_job_ready;
  assign job_push_reset = (job_reset_offer && job_reset_offer_qpn == fx_s3.qpn) ||
      (job_reset_held && job_reset_held_qpn == fx_s3.qpn);

  always_comb begin
    for (int entry = 0; entry < OUT_DEPTH; entry++) begin
      job_reset_match[entry] = (job_reset_offer && job_reset_offer_qpn == job_qpn_q[entry]) ||
          (job_reset_held && job_reset_held_qpn == job_qpn_q[entry]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_write_q <= '0;
      job_read_q  <= '0;
    end else begin
      if (job_push) begin
        job_write_q <= job_pointer_next(job_write_q);
      end
      if (job_pop) begin
        job_read_q <= job_pointer_next(job_read_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      job_qpn_q[job_write_q] <= fx_s3.qpn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_reset_q <= '0;
    end else begin
      for (int entry = 0; entry < OUT_DEPTH; entry++) begin
        if (job_push && job_write_q == JobPointerWidth'(entry)) begin
          job_reset_q[entry] <= job_push_reset;
        end else if (job_reset_match[entry]) begin
          job_reset_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Pointers stay below OUT_DEPTH, so the read is guarded only to keep it within the array
  assign resp_rresp_job_reset = ((OUT_DEPTH == (1 << JobPointerWidth)) ||
                                 (32'(job_read_q) < OUT_DEPTH)) ? job_reset_q[job_read_q] : 1'b0;

  rcz_fifo #(
      .WIDTH($bits(tx_ack_desc_t)),
      .DEPTH(OUT_DEPTH)
  ) u_ack_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fx_s2.valid && fx_s2.ack_valid),
      .push_ready(ack_push_ready),
      .push_data (ack_s2),
      .pop_valid (resp_build_ack_valid),
      .pop_ready (build_resp_ack_ready),
      .pop_data  (resp_build_ack),
      .count     (ack_count)
  );

  rcz_fifo #(
      .WIDTH($bits(qp_err_t)),
      .DEPTH(OUT_DEPTH)
  ) u_err_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s3 && fx_s3.err_valid),
      .push_ready(err_push_ready),
      .push_data (err_s3),
      .pop_valid (resp_qpc_err_valid),
      .pop_ready (qpc_resp_err_ready),
      .pop_data  (resp_qpc_err),
      .count     (err_count)
  );

  // A completion or job that has waited longer than any tag stays in flight has passed the
  // drain, whatever its tag's number names by now, and leaves marked aged
  rcz_tag_age #(
      .DEPTH(OUT_DEPTH)
  ) u_cmp_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .arrival_next(rx_resp_arrival_next),
      .count       (cmp_count),
      .pop         (resp_cq_cmp_valid && cq_resp_cmp_ready),
      .head_old    (resp_cq_cmp_aged)
  );

  rcz_tag_age #(
      .DEPTH(OUT_DEPTH)
  ) u_job_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .arrival_next(rx_resp_arrival_next),
      .count       (job_count),
      .pop         (resp_rresp_job_valid && rresp_resp_job_ready),
      .head_old    (resp_rresp_job_aged)
  );

  // Strobe the counters
  always_comb begin
    resp_csr_count = '0;
    resp_csr_count[CNT_SEQ_NAKS_SENT] = valid_s3 && fx_s3.count_seq_nak;
    resp_csr_count[CNT_RNR_NAKS_SENT] = valid_s3 && fx_s3.count_rnr_nak;
    resp_csr_count[CNT_DUP_REQUESTS] = valid_s3 && fx_s3.count_dup_request;
    resp_csr_count[CNT_ACKS_SENT] = valid_s3 && fx_s3.count_ack;
    resp_csr_count[CNT_DUP_READS] = valid_s3 && fx_s3.count_dup_read;
    resp_csr_count[CNT_STALE_EVENTS] = valid_s3 && fx_s3.count_stale;
  end

endmodule
