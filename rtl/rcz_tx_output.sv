// Transmit output queue and ICRC insertion

module rcz_tx_output
  import rcz_pkg::*;
  import rcz_tx_pkg::*;
  import rcz_crc32_table_pkg::CRC32_W;
#(
    parameter int OUT_DEPTH = 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          former_out_valid,
    input  tx_beat_t                      former_out_beat,
    input  data_t                         former_out_data,
    input  logic        [            2:0] former_inflight,
    input  logic                          former_out_icrc_valid,
    input  logic        [    CRC32_W-1:0] former_out_icrc,
    input  logic        [PAY_CLIENTS-1:0] pay_out_report_valid,
    // A response report names no PSN, and a request report no job
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_error_t [PAY_CLIENTS-1:0] pay_out_report,
    input  job_t        [PAY_CLIENTS-1:0] pay_out_report_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [PAY_CLIENTS-1:0] out_pay_report_take,
    output logic                          out_credit,
    output logic                          mac_tx_tvalid,
    input  logic                          mac_tx_tready,
    output data_t                         mac_tx_tdata,
    output keep_t                         mac_tx_tkeep,
    output logic                          mac_tx_tlast,
    output logic                          mac_tx_tuser,
    output tx_beat_t                      out_head,
    output logic                          out_icrc_ready,
    output logic                          build_csr_tx_frame,
    output logic                          build_csr_tx_abort,
    output logic                          build_rresp_done_valid,
    output qpn_t                          build_rresp_done_qpn,
    output gen_t                          build_rresp_done_gen,
    output job_t                          build_rresp_done_job,
    output logic                          build_rresp_done_replay,
    output wire_psn_t                     build_rresp_done_psn,
    output logic                          build_rresp_error_valid,
    output qpn_t                          build_rresp_error_qpn,
    output gen_t                          build_rresp_error_gen,
    output logic                          build_retx_error_valid,
    output host_error_t                   build_retx_error
);

  localparam int BeatW = $bits(tx_beat_t);
  localparam int EntryW = BeatW + DATA_W;
  localparam int CountW = $clog2(OUT_DEPTH + 1);
  localparam int InsertW = DATA_W + 8 * (ICRC_BYTES - 1) + 8 * ICRC_BYTES;

  if (OUT_DEPTH < 8) begin : g_bad_depth
    $error("OUT_DEPTH below 8 cannot cover the beats in flight at one beat per cycle");
  end

  logic        [             CountW-1:0] out_count;
  data_t                                 head_data;
  logic                                  transfer;
  logic                                  result_push;
  logic                                  result_pop;
  logic                                  result_valid;
  logic        [            CRC32_W-1:0] result_value;
  logic        [            CRC32_W-1:0] icrc;
  // The shifted ICRC holds spare bytes below lane 0 and above lane 63
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [            InsertW-1:0] inserted;
  /* verilator lint_on UNUSEDSIGNAL */
  data_t                                 icrc_lanes;
  logic                                  error_end;
  logic                                  request_error_end;
  logic                                  report_take;
  host_error_t                           report_held;
  logic                                  frame_report;
  logic                                  response_take;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  push_ready;
  logic                                  result_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The credit check keeps the result queue from filling, so its count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(OUT_DEPTH+1)-1:0] result_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue beats so that MAC backpressure never starves a frame
  rcz_fifo #(
      .WIDTH(EntryW),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(former_out_valid),
      .push_ready(push_ready),
      .push_data ({former_out_beat, former_out_data}),
      .pop_valid (mac_tx_tvalid),
      .pop_ready (mac_tx_tready),
      .pop_data  ({out_head, head_data}),
      .count     (out_count)
  );

  // Grant a beat only if the queue has room for it and for every beat already in flight
  assign out_credit = (CountW + 1)'(out_count) + (CountW + 1)'(former_inflight) <
      (CountW + 1)'(OUT_DEPTH);

  // Queue ICRC results, or use one straight away when it arrives for the head
  assign transfer = mac_tx_tvalid && mac_tx_tready;
  assign result_pop = transfer && out_head.icrc_pop && result_valid;
  assign result_push = former_out_icrc_valid && !(transfer && out_head.icrc_pop && !result_valid);

  rcz_fifo #(
      .WIDTH(CRC32_W),
      .DEPTH(OUT_DEPTH)
  ) u_results (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_push),
      .push_ready(result_ready),
      .push_data (former_out_icrc),
      .pop_valid (result_valid),
      .pop_ready (result_pop),
      .pop_data  (result_value),
      .count     (result_count)
  );

  assign icrc = result_valid ? result_value : former_out_icrc;
  assign out_icrc_ready = result_valid || former_out_icrc_valid;

  // Place the ICRC bytes, least significant first, from lane icrc_pos - 3 on
  assign inserted = InsertW'(icrc) << (8 * out_head.icrc_pos);
  assign icrc_lanes = out_head.icrc_here ? inserted[8*(ICRC_BYTES-1)+:DATA_W] : '0;

  assign mac_tx_tdata = head_data | icrc_lanes;
  assign mac_tx_tkeep = lane_mask(out_head.keep_lanes);
  assign mac_tx_tlast = out_head.last;
  assign mac_tx_tuser = out_head.aborted;

  // Report sent frames, and frames cut by a payload error: Read responses to the read-response
  // engine, requests to the tracker
  assign error_end = transfer && out_head.last && out_head.fault && !out_head.request;
  assign request_error_end = transfer && out_head.last && out_head.fault && out_head.request;

  // Hand on a read error that the payload found off the frames, in a cycle that reports no frame
  // of the same kind. A response error names its job on the done report's job lines.
  assign frame_report = transfer && out_head.report;
  assign response_take = !frame_report && pay_out_report_valid[PAY_RSP];

  always_comb begin
    out_pay_report_take = '0;
    out_pay_report_take[PAY_RSP] = response_take;
    report_held = pay_out_report[PAY_REQ];
    if (!request_error_end) begin
      if (pay_out_report_valid[PAY_RETX]) begin
        out_pay_report_take[PAY_RETX] = 1'b1;
        report_held = pay_out_report[PAY_RETX];
      end else begin
        out_pay_report_take[PAY_REQ] = pay_out_report_valid[PAY_REQ];
      end
    end
  end
  assign report_take = out_pay_report_take[PAY_REQ] || out_pay_report_take[PAY_RETX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_csr_tx_frame <= 1'b0;
      build_csr_tx_abort <= 1'b0;
      build_rresp_done_valid <= 1'b0;
      build_rresp_done_replay <= 1'b0;
      build_rresp_error_valid <= 1'b0;
      build_retx_error_valid <= 1'b0;
    end else begin
      build_csr_tx_frame <= transfer && out_head.last;
      build_csr_tx_abort <= transfer && out_head.last && out_head.aborted;
      build_rresp_done_valid <= transfer && out_head.report;
      // A response frame cut by an underrun is sent again
      build_rresp_done_replay <= transfer && out_head.report && out_head.aborted && !out_head.fault;
      build_rresp_error_valid <= error_end || response_take;
      build_retx_error_valid <= request_error_end || report_take;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_report) begin
      build_rresp_done_qpn <= out_head.qpn;
      build_rresp_done_gen <= out_head.gen;
      build_rresp_done_job <= out_head.job;
      build_rresp_done_psn <= out_head.psn;
    end else if (response_take) begin
      build_rresp_done_qpn <= pay_out_report[PAY_RSP].qpn;
      build_rresp_done_gen <= pay_out_report[PAY_RSP].gen;
      build_rresp_done_job <= pay_out_report_job[PAY_RSP];
    end
  end

  always_ff @(posedge clk) begin
    if (error_end) begin
      build_rresp_error_qpn <= out_head.qpn;
      build_rresp_error_gen <= out_head.gen;
    end else if (response_take) begin
      build_rresp_error_qpn <= pay_out_report[PAY_RSP].qpn;
      build_rresp_error_gen <= pay_out_report[PAY_RSP].gen;
    end
  end

  always_ff @(posedge clk) begin
    if (request_error_end) begin
      build_retx_error <= '{qpn: out_head.qpn, gen: out_head.gen, psn: out_head.psn};
    end else if (report_take) begin
      build_retx_error <= report_held;
    end
  end

endmodule
