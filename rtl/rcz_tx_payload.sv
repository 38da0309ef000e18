// Transmit payload skid buffers and discard

module rcz_tx_payload
  import rcz_pkg::*;
  import rcz_tx_pkg::*;
#(
    parameter int SKID_BEATS = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                epoch_pay_busy,
    input  logic                                sched_pay_reset_valid,
    input  qpn_t                                sched_pay_reset_qpn,
    input  logic         [PAY_CLIENTS-1:0]      dma_build_beat_valid,
    output logic         [PAY_CLIENTS-1:0]      build_dma_beat_ready,
    input  dma_rd_beat_t [PAY_CLIENTS-1:0]      dma_build_beat,
    input  logic         [PAY_CLIENTS-1:0]      seq_pay_pop,
    input  logic         [PAY_CLIENTS-1:0]      seq_pay_active,
    input  logic                                seq_pay_discard_valid,
    input  pay_client_e                         seq_pay_discard_client,
    input  logic         [SRC_BEATS_W-1:0]      seq_pay_discard_beats,
    input  logic                                seq_pay_discard_arm,
    input  host_error_t                         seq_pay_discard_fault,
    input  job_t                                seq_pay_discard_job,
    input  logic                                seq_pay_fault_valid,
    input  pay_client_e                         seq_pay_fault_client,
    input  host_error_t                         seq_pay_fault,
    input  logic         [PAY_CLIENTS-1:0]      seq_pay_fault_hold,
    input  logic         [PAY_CLIENTS-1:0]      out_pay_report_take,
    output logic         [PAY_CLIENTS-1:0]      pay_out_report_valid,
    output host_error_t  [PAY_CLIENTS-1:0]      pay_out_report,
    output job_t         [PAY_CLIENTS-1:0]      pay_out_report_job,
    output logic                                build_rresp_error_hold,
    output logic         [PAY_CLIENTS-1:0]      pay_seq_valid,
    output data_t        [PAY_CLIENTS-1:0]      pay_seq_data,
    output logic         [PAY_CLIENTS-1:0]      pay_seq_error,
    output logic         [PAY_CLIENTS-1:0]      pay_seq_last,
    output logic         [PAY_CLIENTS-1:0]      pay_arb_idle,
    output logic         [PAY_CLIENTS-1:0][1:0] pay_arb_held,
    output logic                                pay_arb_draining,
    output logic         [PAY_CLIENTS-1:0]      pay_discard_pop
);

  localparam int SkidW = DATA_W + 2;
  localparam int CountW = $clog2(SKID_BEATS + 1);
  // A discard never exceeds one payload, because a client with beats to discard starts no frame
  localparam int DiscardW = SRC_BEATS_W;

  if (SKID_BEATS < 2) begin : g_bad_skid
    $error("SKID_BEATS below 2 cannot hold the two beats an early payload start needs");
  end

  logic [PAY_CLIENTS-1:0][CountW-1:0] skid_count;
  logic [PAY_CLIENTS-1:0][DiscardW-1:0] discard_q;
  logic [PAY_CLIENTS-1:0] pop;
  logic [PAY_CLIENTS-1:0] draining;
  logic [PAY_CLIENTS-1:0] push_ready;
  logic [PAY_CLIENTS-1:0] armed_q;
  logic [PAY_CLIENTS-1:0] found;
  logic [PAY_CLIENTS-1:0] direct;
  logic [PAY_CLIENTS-1:0] reset_hit;
  logic response_sent_q;
  host_error_t [PAY_CLIENTS-1:0] discard_fault_q;
  job_t [PAY_CLIENTS-1:0] discard_job_q;

  for (genvar client = 0; client < PAY_CLIENTS; client++) begin : g_client
    logic add;

    // Buffer beats ahead of their frame, none while the builder starts up
    // Nor while a frame of another client runs. The read DMA keeps its buffer read on the
    // client that has taken beats the longest, and a fill that began just before the frame
    // would hold it while the frame starts, against the ready count the frame started on.
    assign build_dma_beat_ready[client] = push_ready[client] && !epoch_pay_busy &&
        !(seq_pay_active != '0 && !seq_pay_active[client]);

    rcz_fifo #(
        .WIDTH(SkidW),
        .DEPTH(SKID_BEATS)
    ) u_skid (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(dma_build_beat_valid[client] && build_dma_beat_ready[client]),
        .push_ready(push_ready[client]),
        .push_data({
          dma_build_beat[client].data, dma_build_beat[client].error, dma_build_beat[client].last
        }),
        .pop_valid(pay_seq_valid[client]),
        .pop_ready(pop[client]),
        .pop_data({pay_seq_data[client], pay_seq_error[client], pay_seq_last[client]}),
        .count(skid_count[client])
    );

    // Drop beats of stale and aborted frames as they arrive, but not while a frame of another
    // client runs. The read DMA keeps its buffer read on the client that has taken beats the
    // longest, but a discard that starts in the cycle the frame starts can still take the
    // frame's picks and break the ready count the frame started on.
    assign pay_discard_pop[client] = discard_q[client] != '0 && pay_seq_valid[client] &&
        !seq_pay_pop[client] && !(seq_pay_active != '0 && !seq_pay_active[client]);
    assign pop[client] = seq_pay_pop[client] || pay_discard_pop[client];
    assign add = seq_pay_discard_valid && seq_pay_discard_client == pay_client_e'(client);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        discard_q[client] <= '0;
      end else if (add || pay_discard_pop[client]) begin
        discard_q[client] <= discard_q[client] + (add ? seq_pay_discard_beats : '0) -
            DiscardW'(pay_discard_pop[client]);
      end
    end

    // Keep the frame a discard belongs to, and whether a read error in it is still unreported.
    // A row reset of the frame's QP disarms it, because the frame's WQE or read job is gone, and
    // the generation of the report may have come round by the time the rest arrives.
    assign reset_hit[client] = sched_pay_reset_valid &&
        sched_pay_reset_qpn == (add ? seq_pay_discard_fault.qpn : discard_fault_q[client].qpn);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed_q[client] <= 1'b0;
      end else if (add || found[client] || pay_discard_pop[client] || reset_hit[client]) begin
        armed_q[client] <= add ? seq_pay_discard_arm && !reset_hit[client] :
            armed_q[client] && !found[client] && !reset_hit[client] &&
            discard_q[client] != DiscardW'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (add) begin
        discard_fault_q[client] <= seq_pay_discard_fault;
        discard_job_q[client]   <= seq_pay_discard_job;
      end
    end

    // Hold one read error report until the output has a free report cycle
    assign found[client] = pay_discard_pop[client] && pay_seq_error[client] && armed_q[client] &&
        !reset_hit[client];
    assign direct[client] = seq_pay_fault_valid && seq_pay_fault_client == pay_client_e'(client);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pay_out_report_valid[client] <= 1'b0;
      end else if (found[client] || direct[client] || out_pay_report_take[client]) begin
        pay_out_report_valid[client] <= found[client] || direct[client];
      end
    end

    always_ff @(posedge clk) begin
      if (found[client] || direct[client]) begin
        pay_out_report[client] <= direct[client] ? seq_pay_fault : discard_fault_q[client];
        pay_out_report_job[client] <= discard_job_q[client];
      end
    end

    // A client with a report held, or one that may come this cycle, starts no frame, so a
    // second report cannot arrive before the first has gone
    assign draining[client] = discard_q[client] != '0 && pay_seq_valid[client];
    assign pay_arb_idle[client] = discard_q[client] == '0 && !pay_out_report_valid[client] &&
        !seq_pay_fault_hold[client];
    assign pay_arb_held[client] = (skid_count[client] >= CountW'(2)) ? 2'd2 :
        2'(skid_count[client]);
  end

  // Keep the read-response engine from retiring jobs while a response read error may still come,
  // up to the cycle in which the engine sees it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_sent_q <= 1'b0;
    end else begin
      response_sent_q <= out_pay_report_take[PAY_RSP];
    end
  end

  assign build_rresp_error_hold = armed_q[PAY_RSP] || pay_out_report_valid[PAY_RSP] ||
      response_sent_q;

  // Let discard beats that are here drain before the next payload frame starts
  assign pay_arb_draining = |draining;

endmodule
