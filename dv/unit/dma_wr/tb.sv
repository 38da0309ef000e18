// Host write DMA unit testbench

module tb
  import rcz_pkg::*;
#(
    parameter int REQUESTS = 1200,
    // Checked W beats per 100 cycles of the full-rate runs
    parameter int RATE_MIN_PERCENT = 95
);

  localparam int PageBytes = 4096;
  localparam int WatchdogCycles = 20000;
  localparam int MaxErrors = 20;
  localparam int CountW = 16;
  localparam logic [63:0] OverlapBase = 64'h0000_3A50_0000_0000;

  // Traffic shapes
  typedef enum int {
    MODE_RANDOM     = 0,
    MODE_SMALL      = 1,
    MODE_4K_ALIGNED = 2,
    MODE_4K_SHIFTED = 3,
    MODE_CQE_HEAVY  = 4
  } mode_e;

  // One host byte a request must write, in queue order
  typedef struct {
    logic [63:0] addr;
    byte unsigned value;
    int request;
  } exp_byte_t;

  // One accepted request as the scoreboard sees it
  typedef struct {
    wr_kind_e kind;
    qpn_t qpn;
    gen_t gen;
    int bursts;
    int bursts_seen;
    int bursts_answered;
    bit error;
  } exp_request_t;

  typedef struct {
    logic [63:0] addr;
    int beats;
  } aw_t;

  typedef struct {
    data_t data;
    keep_t strb;
    bit last;
  } w_t;

  typedef struct {
    longint due;
    logic [1:0] resp;
    int request;
  } b_t;

  logic                              clk;
  logic                              rst_n;
  logic                              rx_dma_wr_req_valid;
  logic                              dma_wr_rx_req_ready;
  dma_wr_req_t                       rx_dma_wr_req;
  logic                              rx_dma_wr_beat_valid;
  logic                              dma_wr_rx_beat_ready;
  dma_wr_beat_t                      rx_dma_wr_beat;
  logic                              cq_dma_wr_req_valid;
  logic                              dma_wr_cq_req_ready;
  dma_wr_req_t                       cq_dma_wr_req;
  cqe_t                              cq_dma_wr_cqe;
  logic                              m_axi_awvalid;
  logic                              m_axi_awready;
  logic           [      ADDR_W-1:0] m_axi_awaddr;
  logic           [             3:0] m_axi_awid;
  logic           [             7:0] m_axi_awlen;
  logic           [             2:0] m_axi_awsize;
  logic           [             1:0] m_axi_awburst;
  logic           [             3:0] m_axi_awcache;
  logic           [             2:0] m_axi_awprot;
  logic                              m_axi_wvalid;
  logic                              m_axi_wready;
  data_t                             m_axi_wdata;
  keep_t                             m_axi_wstrb;
  logic                              m_axi_wlast;
  logic                              m_axi_bvalid;
  logic                              m_axi_bready;
  logic           [             3:0] m_axi_bid;
  logic           [             1:0] m_axi_bresp;
  logic           [      CountW-1:0] dma_wr_fence_issued;
  logic           [      CountW-1:0] dma_wr_fence_responded;
  logic                              dma_wr_status_valid;
  dma_wr_status_t                    dma_wr_status;
  logic                              dma_wr_qpc_err_valid;
  logic                              qpc_dma_wr_err_ready;
  qp_err_t                           dma_wr_qpc_err;
  logic                              dma_wr_csr_fatal_set;
  logic                              dma_wr_csr_event_valid;
  logic                              csr_dma_wr_event_ready;
  async_event_t                      dma_wr_csr_event;
  logic           [NUM_COUNTERS-1:0] dma_wr_csr_count;

  rcz_dma_wr dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rx_dma_wr_req_valid   (rx_dma_wr_req_valid),
      .dma_wr_rx_req_ready   (dma_wr_rx_req_ready),
      .rx_dma_wr_req         (rx_dma_wr_req),
      .rx_dma_wr_beat_valid  (rx_dma_wr_beat_valid),
      .dma_wr_rx_beat_ready  (dma_wr_rx_beat_ready),
      .rx_dma_wr_beat        (rx_dma_wr_beat),
      .cq_dma_wr_req_valid   (cq_dma_wr_req_valid),
      .dma_wr_cq_req_ready   (dma_wr_cq_req_ready),
      .cq_dma_wr_req         (cq_dma_wr_req),
      .cq_dma_wr_cqe         (cq_dma_wr_cqe),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .dma_wr_fence_issued   (dma_wr_fence_issued),
      .dma_wr_fence_responded(dma_wr_fence_responded),
      .dma_wr_status_valid   (dma_wr_status_valid),
      .dma_wr_status         (dma_wr_status),
      .dma_wr_qpc_err_valid  (dma_wr_qpc_err_valid),
      .qpc_dma_wr_err_ready  (qpc_dma_wr_err_ready),
      .dma_wr_qpc_err        (dma_wr_qpc_err),
      .dma_wr_csr_fatal_set  (dma_wr_csr_fatal_set),
      .dma_wr_csr_event_valid(dma_wr_csr_event_valid),
      .csr_dma_wr_event_ready(csr_dma_wr_event_ready),
      .dma_wr_csr_event      (dma_wr_csr_event),
      .dma_wr_csr_count      (dma_wr_csr_count)
  );

  // Knobs of the running phase
  mode_e                             mode;
  int                                rx_percent;
  int                                cq_percent;
  int                                beat_percent;
  int                                aw_percent;
  int                                w_percent;
  int                                latency_min;
  int                                latency_max;
  int                                error_permille;
  int                                report_percent;
  int                                rx_left;
  int                                cq_left;
  int                                reset_at;

  // Drivers
  bit                                rx_have;
  data_t                             rx_beats              [$];
  dma_wr_beat_t                      beat_queue            [$];
  bit                                cq_have;

  // Memory model
  aw_t                               aw_queue              [$];
  w_t                                w_queue               [$];
  int                                w_bursts_complete;
  b_t                                b_queue               [$];
  longint                            b_last_due;
  byte unsigned                      memory                [logic [63:0]];
  byte unsigned                      memory_expected       [logic [63:0]];

  // Scoreboard
  exp_byte_t                         bytes_expected        [$];
  exp_request_t                      requests              [int];
  int                                requests_accepted;
  int                                requests_reported;
  qp_err_t                           errors_expected       [$];
  async_event_t                      events_expected       [$];
  int                                errors;
  longint                            cycle;
  longint                            last_progress;

  // Measurement
  longint                            window_first;
  longint                            window_last;
  longint                            window_beats;
  longint                            window_requests;
  longint                            window_cycles_offered;
  longint                            count_bursts;
  longint                            count_errors;
  longint                            count_split;
  int                                phase_requests;

  // Values sampled at the rising edge
  bit                                s_rx_req_fire;
  bit                                s_beat_fire;
  bit                                s_cq_fire;
  bit                                s_aw_fire;
  logic           [            63:0] s_awaddr;
  logic           [             7:0] s_awlen;
  logic           [             3:0] s_awid;
  logic           [             2:0] s_awsize;
  logic           [             1:0] s_awburst;
  logic           [             3:0] s_awcache;
  logic           [             2:0] s_awprot;
  bit                                s_w_fire;
  w_t                                s_w;
  bit                                s_b_fire;
  bit                                s_status_valid;
  dma_wr_status_t                    s_status;
  bit                                s_err_fire;
  qp_err_t                           s_err;
  bit                                s_event_fire;
  async_event_t                      s_event;
  bit                                s_fatal;
  bit                                b_error_taken;
  int                                count_error_responses;
  logic           [NUM_COUNTERS-1:0] s_count;
  logic           [      CountW-1:0] s_issued;
  logic           [      CountW-1:0] s_responded;
  bit                                s_rx_req_offered;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("FAIL dma_wr: stopped after %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endtask

  // -------------------------------------------------------------------------
  // Request generation
  // -------------------------------------------------------------------------

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) return $urandom_range(1, 64);
    if (pick < 55) return $urandom_range(65, 512);
    if (pick < 80) return $urandom_range(513, 4095);
    if (pick < 90) return 4096;
    return $urandom_range(4097, 8191);
  endfunction

  function automatic logic [63:0] random_addr();
    logic [63:0] addr;
    int          place;
    addr  = {1'b0, 31'($urandom), 32'($urandom)};
    place = $urandom_range(0, 99);
    if (place < 25) begin
      addr[11:0] = 12'(PageBytes - $urandom_range(1, 200));
    end else if (place < 40) begin
      addr[5:0] = 6'd0;
    end else if (place >= 80) begin
      addr = OverlapBase + 64'($urandom_range(0, 3 * PageBytes));
    end
    return addr;
  endfunction

  // Host pages a write touches, the bursts it needs
  function automatic int pages_touched(input logic [63:0] addr, input int length);
    logic [63:0] last;
    last = addr + 64'(length - 1);
    return int'((last >> 12) - (addr >> 12)) + 1;
  endfunction

  task automatic new_rx_request();
    dma_wr_req_t request;
    int          length;
    int          beats;
    request.kind = WR_KIND_PAYLOAD;
    request.qpn = qpn_t'($urandom);
    request.gen = gen_t'($urandom);
    request.addr = random_addr();
    request.source_offset = 6'($urandom);
    length = random_length();
    case (mode)
      MODE_SMALL: begin
        request.addr[5:0] = 6'd0;
        request.source_offset = 6'd0;
        length = 64;
      end
      MODE_4K_ALIGNED: begin
        request.addr[11:0] = 12'd0;
        request.source_offset = 6'd0;
        length = 4096;
      end
      MODE_4K_SHIFTED: begin
        length = 4096;
      end
      default: ;
    endcase
    request.length = pkt_len_t'(length);
    beats = (int'(request.source_offset) + length + 63) / 64;
    rx_beats.delete();
    for (int beat = 0; beat < beats; beat++) begin
      data_t data;
      for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom;
      rx_beats.push_back(data);
    end
    rx_dma_wr_req = request;
    rx_dma_wr_req_valid = 1'b1;
    rx_have = 1'b1;
    rx_left--;
  endtask

  task automatic new_cq_request();
    dma_wr_req_t request;
    cqe_t        cqe;
    request.kind = WR_KIND_CQE;
    request.qpn = qpn_t'($urandom);
    request.gen = gen_t'($urandom);
    request.addr = random_addr();
    request.addr[4:0] = 5'd0;
    request.length = pkt_len_t'(CQE_BYTES);
    request.source_offset = 6'd0;
    for (int word = 0; word < CQE_BYTES / 4; word++) cqe[32*word+:32] = $urandom;
    cq_dma_wr_req = request;
    cq_dma_wr_cqe = cqe;
    cq_dma_wr_req_valid = 1'b1;
    cq_have = 1'b1;
    cq_left--;
  endtask

  // Record an accepted request: its bytes, in order, and its expected bursts
  task automatic accept_request(input dma_wr_req_t request, input bit cqe);
    exp_request_t entry;
    exp_byte_t    item;
    int           position;
    entry.kind = cqe ? WR_KIND_CQE : WR_KIND_PAYLOAD;
    entry.qpn = request.qpn;
    entry.gen = request.gen;
    entry.bursts = pages_touched(request.addr, int'(request.length));
    entry.bursts_seen = 0;
    entry.bursts_answered = 0;
    entry.error = 1'b0;
    requests[requests_accepted] = entry;
    for (int index = 0; index < int'(request.length); index++) begin
      item.addr = request.addr + 64'(index);
      item.request = requests_accepted;
      if (cqe) begin
        item.value = cq_dma_wr_cqe[8*index+:8];
      end else begin
        position   = int'(request.source_offset) + index;
        item.value = rx_beats[position/64][8*(position%64)+:8];
      end
      bytes_expected.push_back(item);
      memory_expected[item.addr] = item.value;
    end
    if (entry.bursts > 1) count_split++;
    if (!cqe) begin
      foreach (rx_beats[beat]) begin
        beat_queue.push_back(dma_wr_beat_t
'{data: rx_beats[beat], last: beat == rx_beats.size() - 1});
      end
    end
    requests_accepted++;
    phase_requests++;
  endtask

  // -------------------------------------------------------------------------
  // Memory model
  // -------------------------------------------------------------------------

  // Hold every write address to the host memory port table
  task automatic check_aw();
    if (s_awid != 4'd0) fail($sformatf("AWID %0d, expected 0", s_awid));
    if (s_awaddr[5:0] != 6'd0) fail($sformatf("burst address %h not line aligned", s_awaddr));
    if (s_awlen > 8'd63) fail($sformatf("burst length %0d over 64 beats", s_awlen + 1));
    if (s_awsize != 3'd6) fail($sformatf("AWSIZE %0d, expected 6", s_awsize));
    if (s_awburst != 2'b01) fail($sformatf("AWBURST %b, expected INCR", s_awburst));
    if (s_awcache != 4'b0011) fail($sformatf("AWCACHE %b, expected 0011", s_awcache));
    if (s_awprot != 3'b010) fail($sformatf("AWPROT %b, expected 010", s_awprot));
  endtask

  task automatic take_burst();
    aw_t           burst;
    w_t            beat;
    int            request;
    logic   [63:0] addr;
    b_t            response;
    longint        due;
    burst   = aw_queue.pop_front();
    request = -1;
    count_bursts++;
    for (int index = 0; index < burst.beats; index++) begin
      if (w_queue.size() == 0) begin
        fail("burst ran out of data beats");
        return;
      end
      beat = w_queue.pop_front();
      if (beat.last != (index == burst.beats - 1)) begin
        fail($sformatf("wlast %0b on beat %0d of %0d", beat.last, index, burst.beats));
      end
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (!beat.strb[lane]) continue;
        addr = burst.addr + 64'(64 * index + lane);
        if (bytes_expected.size() == 0) begin
          fail($sformatf("byte at %h written with nothing queued", addr));
          return;
        end
        if (bytes_expected[0].addr != addr || bytes_expected[0].value != beat.data[8*lane+:8]) begin
          fail($sformatf(
               "wrote %h at %h, expected %h at %h (request %0d)",
               beat.data[8*lane+:8],
               addr,
               bytes_expected[0].value,
               bytes_expected[0].addr,
               bytes_expected[0].request
               ));
          return;
        end
        if (request < 0) begin
          request = bytes_expected[0].request;
        end else if (request != bytes_expected[0].request) begin
          fail($sformatf(
               "burst at %h mixes requests %0d and %0d",
               burst.addr,
               request,
               bytes_expected[0].request
               ));
        end
        memory[addr] = beat.data[8*lane+:8];
        void'(bytes_expected.pop_front());
      end
    end
    w_bursts_complete--;
    if (request < 0) begin
      fail($sformatf("burst at %h strobes no byte", burst.addr));
      return;
    end
    requests[request].bursts_seen++;
    if (requests[request].bursts_seen > requests[request].bursts) begin
      fail($sformatf(
           "request %0d took %0d bursts, expected %0d",
           request,
           requests[request].bursts_seen,
           requests[request].bursts
           ));
    end
    response.request = request;
    if ($urandom_range(0, 999) < error_permille) begin
      response.resp = $urandom_range(0, 1) ? 2'b10 : 2'b11;
    end else begin
      response.resp = $urandom_range(0, 19) == 0 ? 2'b01 : 2'b00;
    end
    due = cycle + longint'($urandom_range(latency_min, latency_max));
    if (due < b_last_due) due = b_last_due;
    b_last_due   = due;
    response.due = due;
    b_queue.push_back(response);
  endtask

  // -------------------------------------------------------------------------
  // Scoreboard of responses
  // -------------------------------------------------------------------------

  task automatic check_status();
    exp_request_t entry;
    if (!s_status_valid) begin
      if (s_fatal) fail("fatal strobe without a status");
      return;
    end
    if (!requests.exists(requests_reported)) begin
      fail("status with no request outstanding");
      return;
    end
    entry = requests[requests_reported];
    if (entry.bursts_answered != entry.bursts) begin
      fail($sformatf(
           "request %0d reported after %0d of %0d responses",
           requests_reported,
           entry.bursts_answered,
           entry.bursts
           ));
    end
    if (s_status.kind != entry.kind || s_status.qpn != entry.qpn || s_status.gen != entry.gen ||
        s_status.error != entry.error) begin
      fail($sformatf(
           "status of request %0d: kind %0d qpn %0d gen %0d error %0b, expected %0d %0d %0d %0b",
           requests_reported,
           s_status.kind,
           s_status.qpn,
           s_status.gen,
           s_status.error,
           entry.kind,
           entry.qpn,
           entry.gen,
           entry.error
           ));
    end
    if (s_fatal != (entry.error && entry.kind == WR_KIND_CQE)) fail("fatal strobe mismatch");
    if (entry.error) begin
      count_errors++;
      if (entry.kind == WR_KIND_PAYLOAD) begin
        errors_expected.push_back(qp_err_t
'{qpn: entry.qpn, gen: entry.gen, cause: ERR_CAUSE_HOST_WRITE});
      end else begin
        events_expected.push_back(async_event_t'{event_type: EV_DEVICE_FATAL, qpn: entry.qpn});
      end
    end
    requests.delete(requests_reported);
    requests_reported++;
    last_progress = cycle;
  endtask

  task automatic check_reports();
    if (s_err_fire) begin
      if (errors_expected.size() == 0) begin
        fail("QP error report with none expected");
      end else if (s_err != errors_expected[0]) begin
        fail($sformatf(
             "QP error report qpn %0d gen %0d cause %0d, expected qpn %0d gen %0d",
             s_err.qpn,
             s_err.gen,
             s_err.cause,
             errors_expected[0].qpn,
             errors_expected[0].gen
             ));
        void'(errors_expected.pop_front());
      end else begin
        void'(errors_expected.pop_front());
      end
    end
    if (s_event_fire) begin
      if (events_expected.size() == 0) begin
        fail("fatal event with none expected");
      end else begin
        if (s_event != events_expected[0]) fail("fatal event mismatch");
        void'(events_expected.pop_front());
      end
    end
    if (s_count & ~(NUM_COUNTERS'(1) << CNT_HOST_WR_ERRS)) fail("unexpected counter strobe");
  endtask

  // Counters run one edge behind the handshakes they count
  task automatic check_fence();
    if (s_issued != CountW'(requests_accepted)) begin
      fail($sformatf("issued count %0d, accepted %0d", s_issued, requests_accepted));
    end
    if (s_responded != CountW'(requests_reported)) begin
      fail($sformatf("responded count %0d, reported %0d", s_responded, requests_reported));
    end
  endtask

  // Compare the memory with the bytes every accepted request should have left
  task automatic check_memory(input string phase);
    int checked;
    checked = 0;
    foreach (memory_expected[addr]) begin
      if (!memory.exists(addr)) begin
        fail($sformatf("%s: byte at %h never written", phase, addr));
      end else if (memory[addr] != memory_expected[addr]) begin
        fail($sformatf(
             "%s: byte at %h is %h, expected %h", phase, addr, memory[addr], memory_expected[addr]
             ));
      end
      checked++;
    end
    if (memory.num() != memory_expected.num()) begin
      fail($sformatf(
           "%s: %0d bytes written, %0d expected", phase, memory.num(), memory_expected.num()));
    end
    $display("%s: memory holds %0d bytes as expected", phase, checked);
  endtask

  // -------------------------------------------------------------------------
  // Edge sampling and the per-cycle model
  // -------------------------------------------------------------------------

  always @(posedge clk) begin
    s_rx_req_fire = rx_dma_wr_req_valid && dma_wr_rx_req_ready;
    s_rx_req_offered = rx_dma_wr_req_valid;
    s_beat_fire = rx_dma_wr_beat_valid && dma_wr_rx_beat_ready;
    s_cq_fire = cq_dma_wr_req_valid && dma_wr_cq_req_ready;
    s_aw_fire = m_axi_awvalid && m_axi_awready;
    s_awaddr = m_axi_awaddr;
    s_awlen = m_axi_awlen;
    s_awid = m_axi_awid;
    s_awsize = m_axi_awsize;
    s_awburst = m_axi_awburst;
    s_awcache = m_axi_awcache;
    s_awprot = m_axi_awprot;
    s_w_fire = m_axi_wvalid && m_axi_wready;
    s_w = '{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast};
    s_b_fire = m_axi_bvalid && m_axi_bready;
    s_status_valid = dma_wr_status_valid;
    s_status = dma_wr_status;
    s_err_fire = dma_wr_qpc_err_valid && qpc_dma_wr_err_ready;
    s_err = dma_wr_qpc_err;
    s_event_fire = dma_wr_csr_event_valid && csr_dma_wr_event_ready;
    s_event = dma_wr_csr_event;
    s_fatal = dma_wr_csr_fatal_set;
    s_count = dma_wr_csr_count;
    s_issued = dma_wr_fence_issued;
    s_responded = dma_wr_fence_responded;
  end

  // Forget everything in flight; the memory keeps what was written
  task automatic clear_models();
    rx_have = 1'b0;
    cq_have = 1'b0;
    rx_beats.delete();
    beat_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    w_bursts_complete = 0;
    b_queue.delete();
    b_last_due = 0;
    bytes_expected.delete();
    requests.delete();
    requests_accepted = 0;
    requests_reported = 0;
    errors_expected.delete();
    events_expected.delete();
    memory_expected = memory;
    rx_dma_wr_req_valid = 1'b0;
    rx_dma_wr_beat_valid = 1'b0;
    cq_dma_wr_req_valid = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
  endtask

  always @(negedge clk) begin
    cycle++;

    // Reset in mid-traffic, then present requests in the first cycle after it
    if (reset_at > 0 && cycle == longint'(reset_at)) begin
      rst_n = 1'b0;
      clear_models();
      b_error_taken = 1'b0;
    end
    if (!rst_n && reset_at > 0 && cycle == longint'(reset_at) + 3) begin
      rst_n = 1'b1;
      reset_at = 0;
      $display("reset released at cycle %0d with requests waiting", cycle);
      if (rx_left > 0) new_rx_request();
      if (cq_left > 0) new_cq_request();
    end else if (rst_n) begin
      run_cycle();
    end
  end

  task automatic run_cycle();
    // Each write response with an error counts once, one edge after it is taken
    if (s_count[CNT_HOST_WR_ERRS] != b_error_taken) fail("error count strobe mismatch");
    b_error_taken = 1'b0;
    check_status();
    check_reports();
    check_fence();

    // Requests
    if (s_rx_req_fire) begin
      accept_request(rx_dma_wr_req, 1'b0);
      rx_have = 1'b0;
      rx_dma_wr_req_valid = 1'b0;
      window_requests++;
    end
    if (s_cq_fire) begin
      accept_request(cq_dma_wr_req, 1'b1);
      cq_have = 1'b0;
      cq_dma_wr_req_valid = 1'b0;
    end
    if (s_rx_req_offered) window_cycles_offered++;
    if (!rx_have && rx_left > 0 && $urandom_range(0, 99) < rx_percent) new_rx_request();
    if (!cq_have && cq_left > 0 && $urandom_range(0, 99) < cq_percent) new_cq_request();

    // Payload beats
    if (s_beat_fire) begin
      void'(beat_queue.pop_front());
      rx_dma_wr_beat_valid = 1'b0;
    end
    if (!rx_dma_wr_beat_valid && beat_queue.size() != 0 && $urandom_range(
            0, 99
        ) < beat_percent) begin
      rx_dma_wr_beat = beat_queue[0];
      rx_dma_wr_beat_valid = 1'b1;
    end

    // Address and data channels
    if (s_aw_fire) begin
      check_aw();
      aw_queue.push_back(aw_t'{addr: s_awaddr, beats: int'(s_awlen) + 1});
    end
    if (s_w_fire) begin
      w_queue.push_back(s_w);
      if (s_w.last) w_bursts_complete++;
      if (window_beats == 0) window_first = cycle;
      window_last = cycle;
      window_beats++;
      last_progress = cycle;
    end
    while (aw_queue.size() != 0 && w_bursts_complete != 0) take_burst();
    m_axi_awready = $urandom_range(0, 99) < aw_percent;
    m_axi_wready  = $urandom_range(0, 99) < w_percent;

    // Write responses in order, each after its latency
    if (s_b_fire) begin
      b_t response;
      response = b_queue.pop_front();
      b_error_taken = response.resp[1];
      if (response.resp[1]) count_error_responses++;
      if (requests.exists(response.request)) begin
        requests[response.request].bursts_answered++;
        if (response.resp[1]) requests[response.request].error = 1'b1;
      end
      m_axi_bvalid = 1'b0;
    end
    if (!m_axi_bvalid && b_queue.size() != 0 && b_queue[0].due <= cycle) begin
      m_axi_bvalid = 1'b1;
      m_axi_bresp = b_queue[0].resp;
      m_axi_bid = 4'($urandom);
    end

    // Report consumers
    qpc_dma_wr_err_ready   = $urandom_range(0, 99) < report_percent;
    csr_dma_wr_event_ready = $urandom_range(0, 99) < report_percent;

    if (cycle - last_progress > WatchdogCycles) begin
      $display("FAIL dma_wr: no progress for %0d cycles", WatchdogCycles);
      $fatal(1, "watchdog");
    end
  endtask

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------

  task automatic run_phase(input string name, input mode_e phase_mode, input int rx_count,
                           input int cq_count);
    phase_requests = 0;
    mode = phase_mode;
    window_beats = 0;
    window_requests = 0;
    window_cycles_offered = 0;
    count_bursts = 0;
    count_errors = 0;
    count_error_responses = 0;
    b_error_taken = 1'b0;
    count_split = 0;
    last_progress = cycle;
    rx_left = rx_count;
    cq_left = cq_count;
    $display("%s: %0d payload and %0d CQE requests", name, rx_count, cq_count);
    wait (rx_left == 0 && cq_left == 0 && !rx_have && !cq_have && rst_n);
    wait (requests_reported == requests_accepted && errors_expected.size() == 0 &&
          events_expected.size() == 0 && beat_queue.size() == 0);
    repeat (4) @(negedge clk);
    if (bytes_expected.size() != 0)
      fail($sformatf("%s: %0d bytes never written", name, bytes_expected.size()));
    $display("%s: %0d requests, %0d bursts, %0d split at 4 KiB, %0d write errors in %0d responses",
             name, phase_requests, count_bursts, count_split, count_errors, count_error_responses);
    check_memory(name);
  endtask

  // Beats per cycle between the first and the last data beat of the phase
  function automatic real beat_rate();
    if (window_beats < 2) return 0.0;
    return real'(window_beats) / real'(window_last - window_first + 1);
  endfunction

  task automatic full_rate_knobs();
    rx_percent = 100;
    cq_percent = 0;
    beat_percent = 100;
    aw_percent = 100;
    w_percent = 100;
    latency_min = 40;
    latency_max = 40;
    error_permille = 0;
    report_percent = 100;
  endtask

  task automatic check_rate(input string name, input real rate);
    $display("%s: %0d beats in %0d cycles, %0.3f beats per cycle", name, window_beats,
             window_last - window_first + 1, rate);
    if (rate * 100.0 < real'(RATE_MIN_PERCENT)) begin
      fail($sformatf("%s: %0.3f beats per cycle is below %0d%%", name, rate, RATE_MIN_PERCENT));
    end
  endtask

  initial begin
    real rate;
    errors = 0;
    cycle = 0;
    reset_at = 0;
    rx_left = 0;
    cq_left = 0;
    rx_have = 1'b0;
    cq_have = 1'b0;
    requests_accepted = 0;
    requests_reported = 0;
    w_bursts_complete = 0;
    b_last_due = 0;
    rx_dma_wr_req_valid = 1'b0;
    rx_dma_wr_beat_valid = 1'b0;
    cq_dma_wr_req_valid = 1'b0;
    rx_dma_wr_req = '0;
    rx_dma_wr_beat = '0;
    cq_dma_wr_req = '0;
    cq_dma_wr_cqe = '0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    qpc_dma_wr_err_ready = 1'b0;
    csr_dma_wr_event_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic with backpressure and errors
    rx_percent = 60;
    cq_percent = 25;
    beat_percent = 80;
    aw_percent = 70;
    w_percent = 75;
    latency_min = 0;
    latency_max = 40;
    error_permille = 30;
    report_percent = 50;
    run_phase("random", MODE_RANDOM, REQUESTS, REQUESTS / 3);

    // Slow host: long write latency fills the response tracker
    aw_percent = 30;
    w_percent = 40;
    latency_min = 100;
    latency_max = 400;
    error_permille = 20;
    report_percent = 20;
    run_phase("slow host", MODE_RANDOM, REQUESTS / 3, REQUESTS / 6);

    // Completion-heavy mix with a fast host
    rx_percent = 40;
    cq_percent = 100;
    beat_percent = 100;
    aw_percent = 100;
    w_percent = 90;
    latency_min = 0;
    latency_max = 8;
    error_permille = 40;
    report_percent = 70;
    run_phase("cqe mix", MODE_CQE_HEAVY, REQUESTS / 3, REQUESTS);

    // Full-rate runs
    full_rate_knobs();
    run_phase("64-byte writes", MODE_SMALL, 2000, 0);
    rate = beat_rate();
    check_rate("64-byte writes", rate);
    $display("64-byte writes: %0d requests accepted in %0d offered cycles", window_requests,
             window_cycles_offered);
    if (window_requests * 100 < window_cycles_offered * RATE_MIN_PERCENT) begin
      fail("64-byte writes: requests not taken at one per cycle");
    end

    full_rate_knobs();
    run_phase("4 KiB aligned writes", MODE_4K_ALIGNED, 100, 0);
    check_rate("4 KiB aligned writes", beat_rate());

    full_rate_knobs();
    run_phase("4 KiB shifted writes", MODE_4K_SHIFTED, 100, 0);
    rate = beat_rate();
    $display("4 KiB shifted writes: %0d beats in %0d cycles, %0.3f beats per cycle", window_beats,
             window_last - window_first + 1, rate);

    // Reset in mid-traffic
    rx_percent = 70;
    cq_percent = 30;
    beat_percent = 90;
    aw_percent = 70;
    w_percent = 70;
    latency_min = 0;
    latency_max = 60;
    error_permille = 20;
    report_percent = 60;
    reset_at = int'(cycle) + 300;
    run_phase("reset in traffic", MODE_RANDOM, REQUESTS / 3, REQUESTS / 6);
    if (reset_at != 0) fail("reset never happened");

    if (errors == 0) begin
      $display("PASS dma_wr: %0d cycles", cycle);
      $finish;
    end else begin
      $display("FAIL dma_wr: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
