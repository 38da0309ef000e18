// Host write DMA checker

module rcz_dma_wr_chk
  import rcz_pkg::*;
#(
    parameter int OUTSTANDING   = 64,
    parameter int WRITE_COUNT_W = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             rx_dma_wr_req_valid,
    input logic                             dma_wr_rx_req_ready,
    input dma_wr_req_t                      rx_dma_wr_req,
    input logic                             rx_dma_wr_beat_valid,
    input logic                             dma_wr_rx_beat_ready,
    input dma_wr_beat_t                     rx_dma_wr_beat,
    input logic                             cq_dma_wr_req_valid,
    input logic                             dma_wr_cq_req_ready,
    input dma_wr_req_t                      cq_dma_wr_req,
    input cqe_t                             cq_dma_wr_cqe,
    input logic                             m_axi_awvalid,
    input logic                             m_axi_awready,
    input logic         [       ADDR_W-1:0] m_axi_awaddr,
    input logic         [              3:0] m_axi_awid,
    input logic         [              7:0] m_axi_awlen,
    input logic         [              2:0] m_axi_awsize,
    input logic         [              1:0] m_axi_awburst,
    input logic         [              3:0] m_axi_awcache,
    input logic         [              2:0] m_axi_awprot,
    input logic                             m_axi_wvalid,
    input logic                             m_axi_wready,
    input data_t                            m_axi_wdata,
    input keep_t                            m_axi_wstrb,
    input logic                             m_axi_wlast,
    input logic                             m_axi_bvalid,
    input logic                             m_axi_bready,
    input logic         [WRITE_COUNT_W-1:0] dma_wr_fence_issued,
    input logic         [WRITE_COUNT_W-1:0] dma_wr_fence_responded,
    input logic                             dma_wr_qpc_err_valid,
    input logic                             qpc_dma_wr_err_ready,
    input qp_err_t                          dma_wr_qpc_err,
    input logic                             dma_wr_csr_event_valid,
    input logic                             csr_dma_wr_event_ready,
    input async_event_t                     dma_wr_csr_event,
    input logic                             out_push_valid,
    input logic                             out_push_ready,
    input logic                             b_pop_valid,
    input logic                             w_go,
    input logic                             w_output,
    input logic                             w_request_end,
    input logic                             w_need_input,
    input logic                             w_input_last,
    input logic                             input_done_q,
    input logic                             w_head_cqe,
    input logic                             cqe_pop_valid
);

  // The reset is read as a level by disable iff, not as a clocked input
  /* verilator lint_off SYNCASYNCNET */

  localparam int PageLines = 4096 / BEAT_BYTES;

  logic        [WRITE_COUNT_W-1:0] fence_gap;
  int unsigned                     aw_lengths   [$];
  int unsigned                     w_lengths    [$];
  int unsigned                     w_beats_seen;
  int unsigned                     bursts_open;

  // Pair data bursts with address bursts in order; either may come first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_beats_seen <= 0;
      bursts_open  <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_lengths.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_lengths.push_back(w_beats_seen + 1);
          w_beats_seen <= 0;
        end else begin
          w_beats_seen <= w_beats_seen + 1;
        end
      end
      if (aw_lengths.size() != 0 && w_lengths.size() != 0) begin
        w_length_a :
        assert (aw_lengths[0] == w_lengths[0])
        else $error("data burst of %0d beats for a %0d-beat address", w_lengths[0], aw_lengths[0]);
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
      bursts_open <= bursts_open + ((m_axi_awvalid && m_axi_awready) ? 1 : 0) -
          ((m_axi_bvalid && m_axi_bready) ? 1 : 0);
    end
  end

  // Input ports hold their transfer until taken
  rx_req_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_dma_wr_req_valid && !dma_wr_rx_req_ready |=> rx_dma_wr_req_valid && $stable(
      rx_dma_wr_req
  ));

  rx_beat_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_dma_wr_beat_valid && !dma_wr_rx_beat_ready |=> rx_dma_wr_beat_valid && $stable(
      rx_dma_wr_beat
  ));

  cq_req_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_req_valid && !dma_wr_cq_req_ready |=> cq_dma_wr_req_valid && $stable(
      {cq_dma_wr_req, cq_dma_wr_cqe}
  ));

  // Request shapes
  rx_req_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_dma_wr_req_valid |-> rx_dma_wr_req.length != '0);

  cq_req_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_req_valid |-> cq_dma_wr_req.length == pkt_len_t'(CQE_BYTES) &&
        cq_dma_wr_req.source_offset == '0 && cq_dma_wr_req.addr[4:0] == '0);

  one_take_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rx_dma_wr_req_valid && dma_wr_rx_req_ready && cq_dma_wr_req_valid && dma_wr_cq_req_ready));

  // Input beats end where the request does
  input_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_go && w_output && input_done_q |-> w_request_end);

  input_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_go && w_output && w_request_end |-> input_done_q || (w_need_input && w_input_last));

  cqe_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_go && w_need_input && w_head_cqe |-> cqe_pop_valid);

  // Address channel
  aw_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));

  aw_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awaddr[5:0] == 6'd0 && m_axi_awlen < 8'd64 && m_axi_awid == 4'd0 &&
        m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 &&
        m_axi_awprot == 3'b010);

  aw_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> 32'(m_axi_awaddr[11:6]) + 32'(m_axi_awlen) < PageLines);

  // Data channel
  w_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  w_strobe_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb != '0);

  out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_push_valid |-> out_push_ready);

  // Responses
  b_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> bursts_open != 0);

  b_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready |-> b_pop_valid);

  b_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid);

  outstanding_a :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_open <= OUTSTANDING);

  // Fence counters: responses never pass queued writes
  assign fence_gap = dma_wr_fence_issued - dma_wr_fence_responded;

  fence_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_gap[WRITE_COUNT_W-1]);

  // Error reports
  err_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_wr_qpc_err_valid && !qpc_dma_wr_err_ready |=> dma_wr_qpc_err_valid && $stable(
      dma_wr_qpc_err
  ));

  err_cause_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_wr_qpc_err_valid |-> dma_wr_qpc_err.cause == ERR_CAUSE_HOST_WRITE);

  event_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_wr_csr_event_valid && !csr_dma_wr_event_ready |=> dma_wr_csr_event_valid && $stable(
      dma_wr_csr_event
  ));

  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        dma_wr_rx_req_ready,
        dma_wr_rx_beat_ready,
        dma_wr_cq_req_ready,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        dma_wr_fence_issued,
        dma_wr_fence_responded,
        dma_wr_qpc_err_valid,
        dma_wr_csr_event_valid
      }
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
