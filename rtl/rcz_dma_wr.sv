// Host write DMA

module rcz_dma_wr
  import rcz_pkg::*;
#(
    parameter int REQ_DEPTH = 8,
    parameter int CQE_DEPTH = 4,
    parameter int BEAT_DEPTH = 4,
    parameter int CMD_DEPTH = 4,
    parameter int OUT_DEPTH = 4,
    // Write bursts that may wait for their response at once
    parameter int OUTSTANDING = 64,
    parameter int WRITE_COUNT_W = 16
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               rx_dma_wr_req_valid,
    output logic                               dma_wr_rx_req_ready,
    input  dma_wr_req_t                        rx_dma_wr_req,
    input  logic                               rx_dma_wr_beat_valid,
    output logic                               dma_wr_rx_beat_ready,
    input  dma_wr_beat_t                       rx_dma_wr_beat,
    input  logic                               cq_dma_wr_req_valid,
    output logic                               dma_wr_cq_req_ready,
    input  dma_wr_req_t                        cq_dma_wr_req,
    input  cqe_t                               cq_dma_wr_cqe,
    output logic                               m_axi_awvalid,
    input  logic                               m_axi_awready,
    output logic           [       ADDR_W-1:0] m_axi_awaddr,
    output logic           [              3:0] m_axi_awid,
    output logic           [              7:0] m_axi_awlen,
    output logic           [              2:0] m_axi_awsize,
    output logic           [              1:0] m_axi_awburst,
    output logic           [              3:0] m_axi_awcache,
    output logic           [              2:0] m_axi_awprot,
    output logic                               m_axi_wvalid,
    input  logic                               m_axi_wready,
    output data_t                              m_axi_wdata,
    output keep_t                              m_axi_wstrb,
    output logic                               m_axi_wlast,
    input  logic                               m_axi_bvalid,
    output logic                               m_axi_bready,
    // Every write uses one ID, so the response ID carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [              3:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    // Bit 0 only tells OKAY from EXOKAY and SLVERR from DECERR, which count alike
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [              1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [WRITE_COUNT_W-1:0] dma_wr_fence_issued,
    output logic           [WRITE_COUNT_W-1:0] dma_wr_fence_responded,
    output logic                               dma_wr_status_valid,
    output dma_wr_status_t                     dma_wr_status,
    output logic                               dma_wr_qpc_err_valid,
    input  logic                               qpc_dma_wr_err_ready,
    output qp_err_t                            dma_wr_qpc_err,
    output logic                               dma_wr_csr_fatal_set,
    output logic                               dma_wr_csr_event_valid,
    input  logic                               csr_dma_wr_event_ready,
    output async_event_t                       dma_wr_csr_event,
    output logic           [ NUM_COUNTERS-1:0] dma_wr_csr_count
);

  localparam int LineW = ADDR_W - 6;
  localparam int OffsetW = 6;
  localparam int BurstW = 7;
  localparam int RequestBeatsW = 8;
  localparam int PageBeats = 4096 / BEAT_BYTES;
  localparam int OutCountW = $clog2(OUT_DEPTH + 1);
  localparam logic [3:0] AxiCacheBufferable = 4'b0011;
  localparam logic [2:0] AxiProtData = 3'b010;
  localparam logic [2:0] AxiSizeBeat = 3'd6;
  localparam logic [1:0] AxiBurstIncr = 2'd1;

  typedef logic [LineW-1:0] line_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [BurstW-1:0] burst_beats_t;
  typedef logic [RequestBeatsW-1:0] request_beats_t;

  // Address channel work of one burst
  typedef struct packed {
    line_t      line;
    logic [5:0] beats_minus_one;
    logic       request_last;
    wr_kind_e   kind;
    qpn_t       qpn;
    gen_t       gen;
  } aw_cmd_t;

  // Data channel work of one burst
  typedef struct packed {
    logic [5:0] beats_minus_one;
    logic       request_first;
    logic       request_last;
    logic       cqe;
    logic       extra;
    offset_t    rotate;
    offset_t    threshold;
    offset_t    first_offset;
    offset_t    end_offset;
  } w_cmd_t;

  // Burst waiting for its write response
  typedef struct packed {
    logic     request_last;
    wr_kind_e kind;
    qpn_t     qpn;
    gen_t     gen;
  } b_entry_t;

  typedef struct packed {
    data_t data;
    keep_t strb;
    logic  last;
  } w_beat_t;

  // Intake
  logic                                       accept_en_q;
  logic                                       cq_priority_q;
  logic                                       rx_can;
  logic                                       cq_can;
  logic                                       rx_take;
  logic                                       cq_take;
  logic           [        WRITE_COUNT_W-1:0] issued_q;
  logic                                       req_push_ready;
  dma_wr_req_t                                req_push_data;
  logic                                       req_pop_valid;
  logic                                       req_pop_ready;
  dma_wr_req_t                                req_head;
  logic                                       cqe_push_ready;
  logic                                       cqe_pop_valid;
  logic                                       cqe_pop_ready;
  cqe_t                                       cqe_head;
  logic                                       beat_push_ready;
  logic                                       beat_pop_valid;
  logic                                       beat_pop_ready;
  dma_wr_beat_t                               beat_head;

  // Planner
  logic           [      OffsetW+PKT_LEN_W:0] head_end;
  request_beats_t                             head_beats;
  logic                                       plan_valid_q;
  line_t                                      plan_line_q;
  request_beats_t                             plan_beats_left_q;
  logic                                       plan_first_q;
  wr_kind_e                                   plan_kind_q;
  qpn_t                                       plan_qpn_q;
  gen_t                                       plan_gen_q;
  logic                                       plan_extra_q;
  offset_t                                    plan_rotate_q;
  offset_t                                    plan_threshold_q;
  offset_t                                    plan_first_offset_q;
  offset_t                                    plan_end_offset_q;
  burst_beats_t                               plan_page_room;
  logic                                       plan_burst_last;
  burst_beats_t                               plan_burst_beats;
  logic                                       plan_emit;
  logic                                       plan_load;
  logic                                       aw_push_ready;
  aw_cmd_t                                    aw_push_data;
  logic                                       aw_pop_valid;
  logic                                       aw_pop_ready;
  aw_cmd_t                                    aw_head;
  logic                                       w_push_ready;
  w_cmd_t                                     w_push_data;
  logic                                       w_pop_valid;
  logic                                       w_pop_ready;
  w_cmd_t                                     w_head;

  // Data issue, stage s0
  logic           [                      5:0] beat_index_q;
  logic                                       preloaded_q;
  logic                                       input_done_q;
  logic                                       w_preload;
  logic                                       w_burst_end;
  logic                                       w_request_end;
  logic                                       w_need_input;
  logic                                       w_input_valid;
  logic                                       w_input_last;
  logic                                       w_credit;
  logic                                       w_go;
  logic                                       w_output;
  data_t                                      w_input_data;

  // Data issue, stages s1 and s2
  logic                                       valid_s1;
  logic                                       output_s1;
  logic                                       consume_s1;
  data_t                                      data_s1;
  offset_t                                    rotate_s1;
  offset_t                                    threshold_s1;
  logic                                       first_s1;
  logic                                       last_s1;
  logic                                       burst_end_s1;
  offset_t                                    first_offset_s1;
  offset_t                                    end_offset_s1;
  keep_t                                      strb_s1;
  logic                                       valid_s2;
  logic                                       output_s2;
  logic                                       consume_s2;
  data_t                                      data_s2;
  logic           [                      2:0] rotate_s2;
  offset_t                                    threshold_s2;
  keep_t                                      strb_s2;
  logic                                       burst_end_s2;
  data_t                                      rotated_s2;
  data_t                                      merged_s2;
  data_t                                      strb_bits_s2;
  data_t                                      previous_q;
  logic                                       out_push_valid;
  w_beat_t                                    out_push_data;
  logic                                       out_pop_valid;
  w_beat_t                                    out_head;
  logic           [            OutCountW-1:0] out_count;

  // Write responses
  logic                                       b_push_ready;
  b_entry_t                                   b_push_data;
  logic                                       b_pop_valid;
  b_entry_t                                   b_head;
  logic                                       b_fire;
  logic                                       b_done;
  logic                                       b_error;
  logic                                       request_error;
  logic                                       error_acc_q;
  logic           [        WRITE_COUNT_W-1:0] responded_q;
  logic                                       err_push_ready;
  logic                                       event_push_ready;
  logic                                       status_valid_q;
  dma_wr_status_t                             status_q;
  logic                                       fatal_q;

  // Occupancy and room that flow control does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  $clog2(REQ_DEPTH+1)-1:0] req_count;
  logic           [  $clog2(CQE_DEPTH+1)-1:0] cqe_count;
  logic           [ $clog2(BEAT_DEPTH+1)-1:0] beat_count;
  logic           [  $clog2(CMD_DEPTH+1)-1:0] aw_count;
  logic           [  $clog2(CMD_DEPTH+1)-1:0] w_count;
  logic           [$clog2(OUTSTANDING+1)-1:0] b_count;
  logic           [                      1:0] err_count;
  logic           [                      1:0] event_count;
  logic                                       out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check parameters
  if (BEAT_BYTES != 64) begin : g_bad_beat
    $error("the write DMA assumes 64-byte beats");
  end
  if (OUT_DEPTH < 4) begin : g_bad_out
    $error("OUT_DEPTH below 4 cannot cover the two data stages at full rate");
  end

  // Rotate a beat down by a number of bytes
  function automatic data_t rotate_bytes(input data_t beat, input offset_t bytes);
    return data_t'({beat, beat} >> (8 * int'(bytes)));
  endfunction

  // Byte lanes at or above an offset
  function automatic keep_t lanes_from(input offset_t offset);
    keep_t lanes;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      lanes[lane] = offset_t'(lane) >= offset;
    end
    return lanes;
  endfunction

  // Byte lanes below an end offset, where 0 stands for a full beat
  function automatic keep_t lanes_below(input offset_t offset);
    keep_t lanes;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      lanes[lane] = (offset == '0) || (offset_t'(lane) < offset);
    end
    return lanes;
  endfunction

  // Hold every port closed in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_en_q <= 1'b0;
    end else begin
      accept_en_q <= 1'b1;
    end
  end

  // Take one request per cycle, alternating when both ports ask
  assign rx_can = accept_en_q && req_push_ready;
  assign cq_can = accept_en_q && req_push_ready && cqe_push_ready;
  assign dma_wr_rx_req_ready = rx_can && !(cq_dma_wr_req_valid && cq_can && cq_priority_q);
  assign dma_wr_cq_req_ready = cq_can && !(rx_dma_wr_req_valid && rx_can && !cq_priority_q);
  assign rx_take = rx_dma_wr_req_valid && dma_wr_rx_req_ready;
  assign cq_take = cq_dma_wr_req_valid && dma_wr_cq_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_priority_q <= 1'b0;
    end else if (rx_take || cq_take) begin
      cq_priority_q <= rx_take;
    end
  end

  always_comb begin
    if (cq_take) begin
      req_push_data = cq_dma_wr_req;
      req_push_data.kind = WR_KIND_CQE;
    end else begin
      req_push_data = rx_dma_wr_req;
      req_push_data.kind = WR_KIND_PAYLOAD;
    end
  end

  // Count queued writes for the fence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (rx_take || cq_take) begin
      issued_q <= issued_q + 1'b1;
    end
  end

  assign dma_wr_fence_issued = issued_q;

  rcz_fifo #(
      .WIDTH($bits(dma_wr_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rx_take || cq_take),
      .push_ready(req_push_ready),
      .push_data (req_push_data),
      .pop_valid (req_pop_valid),
      .pop_ready (req_pop_ready),
      .pop_data  (req_head),
      .count     (req_count)
  );

  rcz_fifo #(
      .WIDTH($bits(cqe_t)),
      .DEPTH(CQE_DEPTH)
  ) u_cqe_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cq_take),
      .push_ready(cqe_push_ready),
      .push_data (cq_dma_wr_cqe),
      .pop_valid (cqe_pop_valid),
      .pop_ready (cqe_pop_ready),
      .pop_data  (cqe_head),
      .count     (cqe_count)
  );

  assign dma_wr_rx_beat_ready = accept_en_q && beat_push_ready;

  rcz_fifo #(
      .WIDTH($bits(dma_wr_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rx_dma_wr_beat_valid && dma_wr_rx_beat_ready),
      .push_ready(beat_push_ready),
      .push_data (rx_dma_wr_beat),
      .pop_valid (beat_pop_valid),
      .pop_ready (beat_pop_ready),
      .pop_data  (beat_head),
      .count     (beat_count)
  );

  // Size the head request on the host side
  assign head_end = (OffsetW + PKT_LEN_W + 1)'(req_head.addr[OffsetW-1:0]) +
      (OffsetW + PKT_LEN_W + 1)'(req_head.length);
  assign head_beats = request_beats_t'((head_end + (OffsetW + PKT_LEN_W + 1)'(BEAT_BYTES - 1)) >>
                                       OffsetW);

  // Split the request into bursts that stop at every 4 KiB boundary
  assign plan_page_room = burst_beats_t'(PageBeats) - burst_beats_t'(plan_line_q[5:0]);
  assign plan_burst_last = plan_beats_left_q <= request_beats_t'(plan_page_room);
  assign plan_burst_beats = plan_burst_last ? burst_beats_t'(plan_beats_left_q) : plan_page_room;
  assign plan_emit = plan_valid_q && aw_push_ready && w_push_ready;
  assign plan_load = req_pop_valid && (!plan_valid_q || (plan_emit && plan_burst_last));
  assign req_pop_ready = plan_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= 1'b0;
    end else if (plan_load) begin
      plan_valid_q <= 1'b1;
    end else if (plan_emit && plan_burst_last) begin
      plan_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_load) begin
      plan_line_q <= req_head.addr[ADDR_W-1:OffsetW];
      plan_beats_left_q <= head_beats;
      plan_first_q <= 1'b1;
      plan_kind_q <= req_head.kind;
      plan_qpn_q <= req_head.qpn;
      plan_gen_q <= req_head.gen;
      plan_extra_q <= req_head.source_offset > req_head.addr[OffsetW-1:0];
      plan_rotate_q <= req_head.source_offset - req_head.addr[OffsetW-1:0];
      plan_threshold_q <= req_head.addr[OffsetW-1:0] - req_head.source_offset;
      plan_first_offset_q <= req_head.addr[OffsetW-1:0];
      plan_end_offset_q <= head_end[OffsetW-1:0];
    end else if (plan_emit) begin
      plan_line_q <= {plan_line_q[LineW-1:6] + 1'b1, 6'd0};
      plan_beats_left_q <= plan_beats_left_q - request_beats_t'(plan_burst_beats);
      plan_first_q <= 1'b0;
    end
  end

  assign aw_push_data = '{
          line: plan_line_q,
          beats_minus_one: 6'(plan_burst_beats - 1'b1),
          request_last: plan_burst_last,
          kind: plan_kind_q,
          qpn: plan_qpn_q,
          gen: plan_gen_q
      };

  assign w_push_data = '{
          beats_minus_one: 6'(plan_burst_beats - 1'b1),
          request_first: plan_first_q,
          request_last: plan_burst_last,
          cqe: plan_kind_q == WR_KIND_CQE,
          extra: plan_extra_q,
          rotate: plan_rotate_q,
          threshold: plan_threshold_q,
          first_offset: plan_first_offset_q,
          end_offset: plan_end_offset_q
      };

  rcz_fifo #(
      .WIDTH($bits(aw_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(plan_emit),
      .push_ready(aw_push_ready),
      .push_data (aw_push_data),
      .pop_valid (aw_pop_valid),
      .pop_ready (aw_pop_ready),
      .pop_data  (aw_head),
      .count     (aw_count)
  );

  rcz_fifo #(
      .WIDTH($bits(w_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(plan_emit),
      .push_ready(w_push_ready),
      .push_data (w_push_data),
      .pop_valid (w_pop_valid),
      .pop_ready (w_pop_ready),
      .pop_data  (w_head),
      .count     (w_count)
  );

  // Issue a burst address once its response has a place to wait
  assign m_axi_awvalid = aw_pop_valid && b_push_ready;
  assign aw_pop_ready = m_axi_awready && b_push_ready;
  assign m_axi_awaddr = {aw_head.line, 6'd0};
  assign m_axi_awid = 4'd0;
  assign m_axi_awlen = {2'd0, aw_head.beats_minus_one};
  assign m_axi_awsize = AxiSizeBeat;
  assign m_axi_awburst = AxiBurstIncr;
  assign m_axi_awcache = AxiCacheBufferable;
  assign m_axi_awprot = AxiProtData;

  assign b_push_data = '{
          request_last: aw_head.request_last,
          kind: aw_head.kind,
          qpn: aw_head.qpn,
          gen: aw_head.gen
      };

  rcz_fifo #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(OUTSTANDING)
  ) u_b_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_awvalid && m_axi_awready),
      .push_ready(b_push_ready),
      .push_data (b_push_data),
      .pop_valid (b_pop_valid),
      .pop_ready (b_fire),
      .pop_data  (b_head),
      .count     (b_count)
  );

  // Step through the output beats of the head burst. A request whose source offset lies
  // beyond its host offset first loads one input beat without output, and a request whose
  // input ended early finishes with one beat made of the held bytes alone.
  assign w_preload = w_head.request_first && w_head.extra && !preloaded_q;
  assign w_burst_end = beat_index_q == w_head.beats_minus_one;
  assign w_request_end = w_burst_end && w_head.request_last;
  assign w_need_input = !input_done_q;
  assign w_input_valid = w_head.cqe ? cqe_pop_valid : beat_pop_valid;
  assign w_input_last = w_head.cqe || beat_head.last;
  assign w_input_data = w_head.cqe ? data_t'(cqe_head) : beat_head.data;
  assign w_credit = {1'b0, out_count} + (OutCountW + 1)'(valid_s1) + (OutCountW + 1)'(valid_s2) <
      (OutCountW + 1)'(OUT_DEPTH);
  assign w_go = w_pop_valid && (!w_need_input || w_input_valid) && w_credit;
  assign w_output = !w_preload;
  assign beat_pop_ready = w_go && w_need_input && !w_head.cqe;
  assign cqe_pop_ready = w_go && w_need_input && w_head.cqe;
  assign w_pop_ready = w_go && w_output && w_burst_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      preloaded_q  <= 1'b0;
      input_done_q <= 1'b0;
    end else if (w_go) begin
      if (w_output) begin
        beat_index_q <= w_burst_end ? '0 : beat_index_q + 1'b1;
      end
      if (w_output && w_request_end) begin
        preloaded_q <= 1'b0;
      end else if (w_preload) begin
        preloaded_q <= 1'b1;
      end
      if (w_output && w_request_end) begin
        input_done_q <= 1'b0;
      end else if (w_need_input && w_input_last) begin
        input_done_q <= 1'b1;
      end
    end
  end

  // Stage s1: strobes and the coarse rotation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= w_go;
    end
  end

  always_ff @(posedge clk) begin
    if (w_go) begin
      output_s1 <= w_output;
      consume_s1 <= w_need_input;
      data_s1 <= w_input_data;
      rotate_s1 <= w_head.rotate;
      threshold_s1 <= w_head.threshold;
      first_s1 <= w_head.request_first && beat_index_q == '0;
      last_s1 <= w_request_end;
      burst_end_s1 <= w_burst_end;
      first_offset_s1 <= w_head.first_offset;
      end_offset_s1 <= w_head.end_offset;
    end
  end

  assign strb_s1 = (first_s1 ? lanes_from(
      first_offset_s1
  ) : '1) & (last_s1 ? lanes_below(
      end_offset_s1
  ) : '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      output_s2 <= output_s1;
      consume_s2 <= consume_s1;
      data_s2 <= rotate_bytes(data_s1, {rotate_s1[5:3], 3'd0});
      rotate_s2 <= rotate_s1[2:0];
      threshold_s2 <= threshold_s1;
      strb_s2 <= strb_s1;
      burst_end_s2 <= burst_end_s1;
    end
  end

  // Stage s2: fine rotation and merge with the bytes held from the previous input beat
  assign rotated_s2 = rotate_bytes(data_s2, {3'd0, rotate_s2});

  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      merged_s2[8*lane+:8] = offset_t'(lane) < threshold_s2 ? previous_q[8*lane+:8] :
          rotated_s2[8*lane+:8];
      strb_bits_s2[8*lane+:8] = {8{strb_s2[lane]}};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && consume_s2) begin
      previous_q <= rotated_s2;
    end
  end

  assign out_push_valid = valid_s2 && output_s2;
  assign out_push_data  = '{data: merged_s2 & strb_bits_s2, strb: strb_s2, last: burst_end_s2};

  rcz_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push_valid),
      .push_ready(out_push_ready),
      .push_data (out_push_data),
      .pop_valid (out_pop_valid),
      .pop_ready (m_axi_wready),
      .pop_data  (out_head),
      .count     (out_count)
  );

  assign m_axi_wvalid = out_pop_valid;
  assign m_axi_wdata = out_head.data;
  assign m_axi_wstrb = out_head.strb;
  assign m_axi_wlast = out_head.last;

  // Take write responses in burst order and report each request once
  assign m_axi_bready = accept_en_q && b_pop_valid && err_push_ready && event_push_ready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_error = m_axi_bresp[1];
  assign request_error = error_acc_q || b_error;
  assign b_done = b_fire && b_head.request_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_acc_q <= 1'b0;
    end else if (b_fire) begin
      error_acc_q <= b_head.request_last ? 1'b0 : request_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responded_q <= '0;
    end else if (b_done) begin
      responded_q <= responded_q + 1'b1;
    end
  end

  assign dma_wr_fence_responded = responded_q;

  rcz_fifo #(
      .WIDTH($bits(qp_err_t)),
      .DEPTH(2)
  ) u_err_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(b_done && request_error && b_head.kind == WR_KIND_PAYLOAD),
      .push_ready(err_push_ready),
      .push_data (qp_err_t'{qpn: b_head.qpn, gen: b_head.gen, cause: ERR_CAUSE_HOST_WRITE}),
      .pop_valid (dma_wr_qpc_err_valid),
      .pop_ready (qpc_dma_wr_err_ready),
      .pop_data  (dma_wr_qpc_err),
      .count     (err_count)
  );

  rcz_fifo #(
      .WIDTH($bits(async_event_t)),
      .DEPTH(2)
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(b_done && request_error && b_head.kind == WR_KIND_CQE),
      .push_ready(event_push_ready),
      .push_data (async_event_t'{event_type: EV_DEVICE_FATAL, qpn: b_head.qpn}),
      .pop_valid (dma_wr_csr_event_valid),
      .pop_ready (csr_dma_wr_event_ready),
      .pop_data  (dma_wr_csr_event),
      .count     (event_count)
  );

  // Register the per-request status and the strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid_q <= 1'b0;
      fatal_q <= 1'b0;
      dma_wr_csr_count <= '0;
    end else begin
      status_valid_q <= b_done;
      fatal_q <= b_done && request_error && b_head.kind == WR_KIND_CQE;
      dma_wr_csr_count <= '0;
      dma_wr_csr_count[CNT_HOST_WR_ERRS] <= b_fire && b_error;
    end
  end

  always_ff @(posedge clk) begin
    if (b_done) begin
      status_q <= '{kind: b_head.kind, qpn: b_head.qpn, gen: b_head.gen, error: request_error};
    end
  end

  assign dma_wr_status_valid = status_valid_q;
  assign dma_wr_status = status_q;
  assign dma_wr_csr_fatal_set = fatal_q;

endmodule
