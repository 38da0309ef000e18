// Transmit descriptor queues and frame selection

module rcz_tx_arbiter
  import rcz_pkg::*;
  import rcz_tx_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               epoch_arb_busy,
    input  logic                                               resp_build_ack_valid,
    output logic                                               build_resp_ack_ready,
    input  tx_ack_desc_t                                       resp_build_ack,
    input  logic                                               sched_build_retx_valid,
    output logic                                               build_sched_retx_ready,
    input  tx_req_desc_t                                       sched_build_retx,
    input  logic                                               sched_build_retx_stale,
    input  logic                                               sched_build_retx_reset,
    input  logic                                               sched_build_req_valid,
    output logic                                               build_sched_req_ready,
    input  tx_req_desc_t                                       sched_build_req,
    input  logic                                               sched_build_req_stale,
    input  logic                                               sched_build_req_reset,
    input  logic                                               rresp_build_rsp_valid,
    output logic                                               build_rresp_rsp_ready,
    input  tx_rsp_desc_t                                       rresp_build_rsp,
    input  logic                                               sched_arb_epoch_valid,
    input  epoch_update_t                                      sched_arb_epoch,
    input  logic          [            6:0]                    csr_arb_start_beats,
    input  logic          [PAY_CLIENTS-1:0]                    pay_arb_idle,
    input  logic          [PAY_CLIENTS-1:0][              1:0] pay_arb_held,
    input  logic                                               pay_arb_draining,
    input  logic          [PAY_CLIENTS-1:0][READY_BEATS_W-1:0] dma_arb_ready_beats,
    input  logic                                               seq_arb_free,
    input  logic                                               out_arb_credit,
    input  logic                                               seq_arb_underrun,
    input  logic                                               former_arb_clean,
    output logic                                               arb_seq_valid,
    output tx_job_t                                            arb_seq_job,
    output data_t                                              arb_seq_inline,
    output logic                                               arb_seq_marked,
    output logic                                               arb_seq_reset,
    output logic                                               arb_raised
);

  localparam int JobW = $bits(tx_job_t);
  localparam int RequestW = JobW + DATA_W;
  localparam int CountW = $clog2(QUEUE_DEPTH + 1);
  localparam int AvailableW = READY_BEATS_W + 1;
  localparam int CleanFrames = 1 << CLEAN_W;
  localparam logic [RAISE_W-1:0] RaiseMax = '1;

  // Port view
  logic    [   TX_PORTS-1:0]             in_valid;
  logic    [   TX_PORTS-1:0]             in_ready;
  tx_job_t [   TX_PORTS-1:0]             in_job;
  data_t                                 retx_inline;
  data_t                                 req_inline;
  logic    [   TX_PORTS-1:0]             push_valid;
  logic    [   TX_PORTS-1:0]             push_ready;
  logic    [   TX_PORTS-1:0]             head_valid;
  tx_job_t [   TX_PORTS-1:0]             head_job;
  logic    [   TX_PORTS-1:0]             pop;
  data_t                                 req_head_inline;
  logic                                  req_head_stale;
  logic                                  req_head_reset;

  // Retransmit descriptor seen at its port but not taken yet
  logic                                  retx_seen_q;
  tx_job_t                               retx_seen_job_q;
  data_t                                 retx_seen_inline_q;

  // Candidates
  logic    [   TX_PORTS-1:0]             candidate_valid;
  tx_job_t [   TX_PORTS-1:0]             candidate_job;
  logic    [   TX_PORTS-1:0]             eligible;
  logic    [   TX_PORTS-1:0]             grant;
  logic                                  select_enable;

  // Start threshold state
  logic    [    RAISE_W-1:0]             raise_q;
  logic    [    RAISE_W-1:0]             raise_next;
  logic    [    CLEAN_W-1:0]             clean_q;
  logic    [THRESHOLD_W-1:0]             threshold_q;
  logic    [THRESHOLD_W-1:0]             threshold_next;
  logic                                  prefer_response_q;

  // Queue fill levels, which the ready signals already give
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [   TX_PORTS-1:0][CountW-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Convert descriptors to frames
  assign in_valid = {
    rresp_build_rsp_valid, sched_build_req_valid, sched_build_retx_valid, resp_build_ack_valid
  };
  assign in_job[PORT_ACK] = job_of_ack(resp_build_ack);
  assign in_job[PORT_RETX] = job_of_request(sched_build_retx, PORT_RETX);
  assign in_job[PORT_REQ] = job_of_request(sched_build_req, PORT_REQ);
  assign in_job[PORT_RSP] = job_of_response(rresp_build_rsp);

  // Place inline payload behind its header, which is 54 or 70 bytes long
  function automatic data_t place_inline(input logic [7:0] opcode, input data_t data);
    if (opcode_has_reth(opcode)) begin
      return rotate_fine(data, 3'd6);
    end
    return rotate_coarse(rotate_fine(data, 3'd6), 3'd6);
  endfunction

  assign retx_inline = place_inline(sched_build_retx.opcode, sched_build_retx.inline_data);
  assign req_inline  = place_inline(sched_build_req.opcode, sched_build_req.inline_data);

  // Take descriptors while the epoch sweep is not running, and a retransmit only as it starts
  always_comb begin
    in_ready = push_ready & {TX_PORTS{!epoch_arb_busy}};
    in_ready[PORT_RETX] = grant[PORT_RETX];
  end

  assign build_resp_ack_ready   = in_ready[PORT_ACK];
  assign build_sched_retx_ready = in_ready[PORT_RETX];
  assign build_sched_req_ready  = in_ready[PORT_REQ];
  assign build_rresp_rsp_ready  = in_ready[PORT_RSP];

  // A descriptor taken straight from its port is not queued
  always_comb begin
    for (int port = 0; port < TX_PORTS; port++) begin
      push_valid[port] = in_valid[port] && !epoch_arb_busy && !(grant[port] && !head_valid[port]);
    end
  end

  // Queue descriptors per port
  rcz_fifo #(
      .WIDTH(JobW),
      .DEPTH(QUEUE_DEPTH)
  ) u_ack_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid[PORT_ACK]),
      .push_ready(push_ready[PORT_ACK]),
      .push_data (in_job[PORT_ACK]),
      .pop_valid (head_valid[PORT_ACK]),
      .pop_ready (pop[PORT_ACK]),
      .pop_data  (head_job[PORT_ACK]),
      .count     (queue_count[PORT_ACK])
  );

  // Keep a retransmit descriptor at its port until its frame starts
  // The scheduler routes a QP's later packets behind a re-sent one only while the re-sent one
  // is still in its own queue, so taking it early would let a new packet of the QP pass it.
  // The derived frame is registered from the port, which holds its offer, to keep the start
  // check off the port's path.
  assign push_ready[PORT_RETX]  = !retx_seen_q;
  assign queue_count[PORT_RETX] = CountW'(retx_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_seen_q <= 1'b0;
    end else if (pop[PORT_RETX]) begin
      retx_seen_q <= 1'b0;
    end else if (push_valid[PORT_RETX] && push_ready[PORT_RETX]) begin
      retx_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid[PORT_RETX] && push_ready[PORT_RETX]) begin
      retx_seen_job_q    <= in_job[PORT_RETX];
      retx_seen_inline_q <= retx_inline;
    end
  end

  assign head_valid[PORT_RETX] = retx_seen_q;
  assign head_job[PORT_RETX]   = retx_seen_job_q;

  // Keep the stale marks of new requests, which can wait here for a held payload read
  rcz_tx_mark_fifo #(
      .WIDTH(RequestW),
      .DEPTH(QUEUE_DEPTH)
  ) u_req_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid[PORT_REQ]),
      .push_ready  (push_ready[PORT_REQ]),
      .push_data   ({in_job[PORT_REQ], req_inline}),
      .push_qpn    (sched_build_req.qpn),
      .push_epoch  (sched_build_req.epoch),
      .push_stale  (sched_build_req_stale),
      .push_reset  (sched_build_req_reset),
      .pop_valid   (head_valid[PORT_REQ]),
      .pop_ready   (pop[PORT_REQ]),
      .pop_data    ({head_job[PORT_REQ], req_head_inline}),
      .pop_stale   (req_head_stale),
      .pop_reset   (req_head_reset),
      .count       (queue_count[PORT_REQ]),
      .update_valid(sched_arb_epoch_valid),
      .update      (sched_arb_epoch)
  );

  rcz_fifo #(
      .WIDTH(JobW),
      .DEPTH(QUEUE_DEPTH)
  ) u_rsp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid[PORT_RSP]),
      .push_ready(push_ready[PORT_RSP]),
      .push_data (in_job[PORT_RSP]),
      .pop_valid (head_valid[PORT_RSP]),
      .pop_ready (pop[PORT_RSP]),
      .pop_data  (head_job[PORT_RSP]),
      .count     (queue_count[PORT_RSP])
  );

  // Present the queue head, or a new descriptor without host payload when the queue is empty
  always_comb begin
    for (int port = 0; port < TX_PORTS; port++) begin
      candidate_job[port] = head_valid[port] ? head_job[port] : in_job[port];
      candidate_valid[port] = head_valid[port] ||
          (in_valid[port] && !epoch_arb_busy && !in_job[port].host);
    end
  end

  // Judge whether a payload frame can start
  function automatic logic payload_ready(
      input tx_port_e port, input logic [SRC_BEATS_W-1:0] beats, input logic [1:0] first_need,
      input logic raised, input logic [THRESHOLD_W-1:0] threshold, input logic idle,
      input logic [1:0] held, input logic [READY_BEATS_W-1:0] ready_beats);
    logic [ AvailableW-1:0] available;
    logic [SRC_BEATS_W-1:0] need;
    available = AvailableW'(held) + AvailableW'(ready_beats);
    if (raised && port == PORT_RETX) begin
      need = beats;
    end else begin
      need = (SRC_BEATS_W'(threshold) < beats) ? SRC_BEATS_W'(threshold) : beats;
    end
    if (need < SRC_BEATS_W'(first_need)) begin
      need = SRC_BEATS_W'(first_need);
    end
    return idle && (held >= first_need) && (available >= AvailableW'(need));
  endfunction

  // Each port has its own payload client
  always_comb begin
    for (int port = 0; port < TX_PORTS; port++) begin
      pay_client_e client;
      case (tx_port_e'(port))
        PORT_RETX: client = PAY_RETX;
        PORT_RSP:  client = PAY_RSP;
        default:   client = PAY_REQ;
      endcase
      eligible[port] = candidate_valid[port] && (!candidate_job[port].host || !pay_arb_draining &&
          payload_ready(
        candidate_job[port].port,
        candidate_job[port].src_beats,
        candidate_job[port].first_need,
        raise_q != '0,
        threshold_q,
        pay_arb_idle[client],
        pay_arb_held[client],
        dma_arb_ready_beats[client]
      ));
    end
  end

  // Pick ACK first, then a retransmit that can start, then new requests and responses in turn
  assign select_enable = seq_arb_free && out_arb_credit && !epoch_arb_busy;

  always_comb begin
    grant = '0;
    if (select_enable) begin
      if (eligible[PORT_ACK]) begin
        grant[PORT_ACK] = 1'b1;
      end else if (eligible[PORT_RETX]) begin
        grant[PORT_RETX] = 1'b1;
      end else if (eligible[PORT_REQ] && (!eligible[PORT_RSP] || !prefer_response_q)) begin
        grant[PORT_REQ] = 1'b1;
      end else if (eligible[PORT_RSP]) begin
        grant[PORT_RSP] = 1'b1;
      end
    end
  end

  assign pop = grant & head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_response_q <= 1'b0;
    end else if (grant[PORT_REQ] || grant[PORT_RSP]) begin
      prefer_response_q <= grant[PORT_REQ];
    end
  end

  // Hand the granted frame to the sequencer
  always_comb begin
    arb_seq_valid = |grant;
    arb_seq_job = candidate_job[PORT_ACK];
    arb_seq_inline = head_valid[PORT_REQ] ? req_head_inline : req_inline;
    for (int port = 0; port < TX_PORTS; port++) begin
      if (grant[port]) begin
        arb_seq_job = candidate_job[port];
      end
    end
    if (grant[PORT_RETX]) begin
      arb_seq_inline = retx_seen_q ? retx_seen_inline_q : retx_inline;
    end
  end

  // Pass on the marks of a granted request, which a retransmit keeps at its port
  always_comb begin
    arb_seq_marked = 1'b0;
    arb_seq_reset  = 1'b0;
    if (grant[PORT_REQ]) begin
      arb_seq_marked = head_valid[PORT_REQ] ? req_head_stale : sched_build_req_stale;
      arb_seq_reset  = head_valid[PORT_REQ] ? req_head_reset : sched_build_req_reset;
    end else if (grant[PORT_RETX]) begin
      arb_seq_marked = sched_build_retx_stale;
      arb_seq_reset  = sched_build_retx_reset;
    end
  end

  // Raise the start threshold on an underrun and step it back after clean frames
  always_comb begin
    raise_next = raise_q;
    if (seq_arb_underrun) begin
      raise_next = (raise_q == RaiseMax) ? raise_q : raise_q + 1'b1;
    end else if (former_arb_clean && raise_q != '0 && clean_q == CLEAN_W'(CleanFrames - 1)) begin
      raise_next = raise_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_q <= '0;
      clean_q <= '0;
    end else begin
      raise_q <= raise_next;
      if (seq_arb_underrun || raise_q == '0) begin
        clean_q <= '0;
      end else if (former_arb_clean) begin
        clean_q <= clean_q + 1'b1;
      end
    end
  end

  // A raised threshold doubles from at least one beat and saturates
  always_comb begin
    logic [THRESHOLD_W-1:0] base;
    logic [THRESHOLD_W+(1<<RAISE_W)-1:0] doubled;
    base = (csr_arb_start_beats == '0) ? THRESHOLD_W'(1) : csr_arb_start_beats;
    doubled = (THRESHOLD_W + (1 << RAISE_W))'(base) << raise_next;
    if (raise_next == '0) begin
      threshold_next = csr_arb_start_beats;
    end else if (doubled > (THRESHOLD_W + (1 << RAISE_W))'({THRESHOLD_W{1'b1}})) begin
      threshold_next = '1;
    end else begin
      threshold_next = THRESHOLD_W'(doubled);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q <= '0;
    end else begin
      threshold_q <= threshold_next;
    end
  end

  assign arb_raised = raise_q != '0;

endmodule
