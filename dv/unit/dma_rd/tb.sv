// Host read DMA unit testbench

module tb
  import rcz_pkg::*;
  import rcz_tx_pkg::READY_BEATS_W;
#(
    parameter int PAYLOAD_BURST_BEATS = 32,
    // Checked payload rate of the aligned 4 KiB run, in bits per cycle
    parameter int THROUGHPUT_MIN = 290
);

  localparam int Clients = RD_CLIENTS;
  localparam int WqeClients = 2;
  localparam int Ids = RD_IDS;
  localparam int PageBytes = 4096;
  localparam int FixedLatency = 400;
  localparam int WatchdogCycles = 20000;
  localparam int MaxErrors = 20;
  localparam int PayClients = 3;
  localparam int ReadyBeatsMax = (1 << READY_BEATS_W) - 1;
  localparam int SettleCycles = 30;

  // Traffic patterns
  typedef enum int {
    TRAFFIC_RANDOM        = 0,
    TRAFFIC_PAYLOAD_4K    = 1,
    TRAFFIC_PAYLOAD_4K_UN = 2,
    TRAFFIC_WQE_64        = 3,
    TRAFFIC_WQE_SPLIT     = 4,
    TRAFFIC_SHARE         = 5,
    TRAFFIC_SPLIT_WAIT    = 6
  } traffic_e;

  // Consumer behaviour
  typedef enum int {
    CONSUME_ALWAYS = 0,
    CONSUME_RANDOM = 1,
    CONSUME_STALLS = 2,
    CONSUME_NEVER  = 3
  } consume_e;

  // One burst the memory model owes
  typedef struct {
    logic [63:0] line;
    int          beats;
    int          sent;
    longint      due;
  } burst_t;

  // One expected payload request
  typedef struct {
    logic [63:0] addr;
    int          length;
    logic [15:0] tag;
    int          beats;
    int          next;
    bit          error_seen;
  } payload_exp_t;

  // One expected WQE request
  typedef struct {
    logic [63:0] addr;
    int          length;
    int          beats;
    int          delivered;
    bit          error_seen;
    logic [63:0] seen;
  } wqe_exp_t;

  logic                                             clk;
  logic                                             rst_n;
  logic         [   Clients-1:0]                    client_dma_rd_req_valid;
  logic         [   Clients-1:0]                    dma_rd_client_req_ready;
  dma_rd_req_t  [   Clients-1:0]                    client_dma_rd_req;
  logic         [   Clients-1:0]                    dma_rd_client_beat_valid;
  logic         [   Clients-1:0]                    client_dma_rd_beat_ready;
  dma_rd_beat_t [   Clients-1:0]                    dma_rd_client_beat;
  logic         [PayClients-1:0][READY_BEATS_W-1:0] ready_beats;
  logic                                             m_axi_arvalid;
  logic                                             m_axi_arready;
  logic         [    ADDR_W-1:0]                    m_axi_araddr;
  logic         [           3:0]                    m_axi_arid;
  logic         [           7:0]                    m_axi_arlen;
  logic         [           2:0]                    m_axi_arsize;
  logic         [           1:0]                    m_axi_arburst;
  logic         [           3:0]                    m_axi_arcache;
  logic         [           2:0]                    m_axi_arprot;
  logic                                             m_axi_rvalid;
  logic                                             m_axi_rready;
  data_t                                            m_axi_rdata;
  logic         [           3:0]                    m_axi_rid;
  logic         [           1:0]                    m_axi_rresp;
  logic                                             m_axi_rlast;
  logic                                             dma_rd_csr_error;

  rcz_dma_rd #(
      .PAYLOAD_BURST_BEATS(PAYLOAD_BURST_BEATS)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .client_dma_rd_req_valid  (client_dma_rd_req_valid),
      .dma_rd_client_req_ready  (dma_rd_client_req_ready),
      .client_dma_rd_req        (client_dma_rd_req),
      .dma_rd_client_beat_valid (dma_rd_client_beat_valid),
      .client_dma_rd_beat_ready (client_dma_rd_beat_ready),
      .dma_rd_client_beat       (dma_rd_client_beat),
      .dma_rd_client_ready_beats(ready_beats),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arid               (m_axi_arid),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .dma_rd_csr_error         (dma_rd_csr_error)
  );

  // Knobs of the running phase
  traffic_e            traffic;
  bit                  generate_on          [   Clients];
  int                  request_percent      [   Clients];
  consume_e            consume_mode         [   Clients];
  int                  consume_percent;
  int                  ar_ready_percent;
  int                  r_gap_percent;
  int                  r_switch_percent;
  int                  latency_min;
  int                  latency_max;
  int                  error_divisor;
  logic         [63:0] error_salt;
  logic         [63:0] data_salt;

  // Memory model state
  burst_t              pending              [       Ids] [$];
  bit                  id_busy              [       Ids];
  int                  id_error_beats       [       Ids];
  bit                  r_holding;
  int                  r_current;
  longint              cycle;

  // Scoreboard state
  payload_exp_t        payload_exp          [         3] [$];
  wqe_exp_t            wqe_exp              [WqeClients] [int];
  logic         [15:0] next_tag             [   Clients];
  int                  stall_left           [   Clients];
  int                  errors;
  longint              requests_done        [   Clients];
  longint              beats_done           [   Clients];
  longint              error_beats_done;
  longint              error_beats_sent;
  longint              error_pulses;
  longint              error_bursts_sent;
  longint              multi_error_bursts;
  longint              r_stalls;
  longint              clean_after_error;
  longint              last_progress;

  // Ready count state
  int                  due_left             [PayClients];
  bit                  other_taken_q        [PayClients];
  int                  quota                [   Clients];
  longint              addressed_beats;
  longint              read_beats_taken;
  longint              promise_checks;
  int                  ready_max_seen;
  int                  exact_checks;

  // Measurement window
  bit                  measuring;
  bit                  request_in_reset;
  bit                  reset_seen;
  int                  reset_edges;
  longint              window_cycles;
  longint              window_payload_bytes;
  longint              window_client_bytes  [   Clients];
  longint              window_r_stalls;
  longint              window_inflight_sum;
  int                  window_inflight_max;
  int                  inflight;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // -------------------------------------------------------------------------
  // Memory contents and error map, functions of the address only
  // -------------------------------------------------------------------------

  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic data_t line_data(input logic [63:0] line);
    data_t data;
    for (int word = 0; word < DATA_W / 64; word++) begin
      data[word*64+:64] = mix64({line[60:0], 3'(word)} ^ data_salt);
    end
    return data;
  endfunction

  function automatic bit line_error(input logic [63:0] line);
    if (error_divisor == 0) return 1'b0;
    return (mix64(line ^ error_salt) % 64'(error_divisor)) == 0;
  endfunction

  function automatic int request_beats(input logic [63:0] addr, input int length);
    return (int'(addr[5:0]) + length + 63) / 64;
  endfunction

  // Payload bytes of beat k of a request
  function automatic int beat_bytes(input logic [63:0] addr, input int length, input int beat);
    longint first;
    longint last;
    longint line_start;
    first = longint'(addr[5:0]);
    last = first + longint'(length);
    line_start = 64 * longint'(beat);
    if (last > line_start + 64) last = line_start + 64;
    if (first < line_start) first = line_start;
    return int'(last - first);
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("FAIL dma_rd: stopped after %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endtask

  // -------------------------------------------------------------------------
  // Request generation
  // -------------------------------------------------------------------------

  function automatic dma_rd_req_t make_request(input int client);
    dma_rd_req_t request;
    int          place;
    int          size;
    int          limit;
    request.addr = {1'b0, 31'($urandom), 32'($urandom)};
    place = $urandom_range(0, 99);
    if (place < 30) begin
      request.addr[11:0] = 12'(PageBytes - $urandom_range(1, 320));
    end else if (place < 45) begin
      request.addr[5:0] = 6'd0;
    end
    size = $urandom_range(0, 99);
    if (client >= int'(RD_CLIENT_REQ_PAY)) begin
      if (size < 25) request.length = 13'($urandom_range(1, 64));
      else if (size < 50) request.length = 13'($urandom_range(65, 1024));
      else if (size < 75) request.length = 13'($urandom_range(1025, 4095));
      else request.length = 13'd4096;
    end else begin
      limit = PageBytes - int'(request.addr[5:0]);
      if (size < 40) request.length = 13'(64 * $urandom_range(1, 2));
      else if (size < 60) request.length = 13'(128 * $urandom_range(1, 16));
      else if (size < 80) request.length = 13'($urandom_range(1, limit));
      else request.length = 13'(limit);
      if (int'(request.length) > limit) request.length = 13'(limit);
    end
    case (traffic)
      TRAFFIC_PAYLOAD_4K: begin
        request.addr[11:0] = 12'd0;
        request.length = 13'd4096;
      end
      TRAFFIC_PAYLOAD_4K_UN: begin
        request.addr[5:0] = 6'($urandom_range(1, 63));
        request.length = 13'd4096;
      end
      TRAFFIC_WQE_64: begin
        request.addr[5:0] = 6'd0;
        request.length = 13'd64;
      end
      TRAFFIC_SHARE: begin
        request.addr[11:0] = 12'd0;
        request.length = (client == int'(RD_CLIENT_REQ_PAY)) ? 13'd4096 :
            13'(64 * $urandom_range(8, 31));
      end
      TRAFFIC_SPLIT_WAIT: begin
        request.addr[11:0] = 12'd0;
        request.length = (client == int'(RD_CLIENT_RETX_PAY)) ? 13'd1024 : 13'd4096;
      end
      TRAFFIC_WQE_SPLIT: begin
        request.addr[11:0] = 12'(PageBytes - 64 * $urandom_range(1, 3) + $urandom_range(0, 63));
        request.length = 13'($urandom_range(PageBytes - int'(request.addr[11:0]) + 1,
                                            PageBytes - int'(request.addr[11:0]) + 192));
      end
      default: ;
    endcase
    request.tag = next_tag[client];
    return request;
  endfunction

  // Record an accepted request in the scoreboard
  task automatic expect_request(input int client, input dma_rd_req_t request);
    payload_exp_t payload;
    wqe_exp_t     wqe;
    if (client >= int'(RD_CLIENT_REQ_PAY)) begin
      payload.addr = request.addr;
      payload.length = int'(request.length);
      payload.tag = request.tag;
      payload.beats = request_beats(request.addr, int'(request.length));
      payload.next = 0;
      payload.error_seen = 1'b0;
      payload_exp[client-int'(RD_CLIENT_REQ_PAY)].push_back(payload);
    end else begin
      if (wqe_exp[client].exists(int'(request.tag))) begin
        fail($sformatf("client %0d reuses tag %0d while outstanding", client, request.tag));
      end
      wqe.addr = request.addr;
      wqe.length = int'(request.length);
      wqe.beats = request_beats(request.addr, int'(request.length));
      wqe.delivered = 0;
      wqe.error_seen = 1'b0;
      wqe.seen = '0;
      wqe_exp[client][int'(request.tag)] = wqe;
    end
    next_tag[client] = next_tag[client] + 16'd1;
  endtask

  // -------------------------------------------------------------------------
  // Beat checks
  // -------------------------------------------------------------------------

  task automatic check_payload_beat(input int client, input dma_rd_beat_t beat);
    payload_exp_t        head;
    int                  index;
    logic         [63:0] line;
    bit                  expect_error;
    bit                  expect_last;
    index = client - int'(RD_CLIENT_REQ_PAY);
    if (payload_exp[index].size() == 0) begin
      fail($sformatf("client %0d delivered a beat with no request outstanding", client));
      return;
    end
    head = payload_exp[index][0];
    line = (head.addr >> 6) + 64'(head.next);
    expect_error = head.error_seen || line_error(line);
    expect_last = head.next == head.beats - 1;
    if (beat.tag != head.tag) begin
      fail($sformatf("client %0d tag %0h, expected %0h", client, beat.tag, head.tag));
    end
    if (beat.beat != 6'(head.next)) begin
      fail($sformatf(
           "client %0d tag %0h beat index %0d, expected %0d", client, head.tag, beat.beat, head.next
           ));
    end
    if (beat.last != expect_last) begin
      fail($sformatf(
           "client %0d tag %0h beat %0d last %0b, expected %0b",
           client,
           head.tag,
           head.next,
           beat.last,
           expect_last
           ));
    end
    if (beat.error != expect_error) begin
      fail($sformatf(
           "client %0d tag %0h beat %0d error %0b, expected %0b",
           client,
           head.tag,
           head.next,
           beat.error,
           expect_error
           ));
    end
    if (!line_error(line) && beat.data != line_data(line)) begin
      fail($sformatf(
           "client %0d tag %0h beat %0d data differs (line %0h)", client, head.tag, head.next, line
           ));
    end
    if (measuring) begin
      window_payload_bytes += longint'(beat_bytes(head.addr, head.length, head.next));
      window_client_bytes[client] += longint'(beat_bytes(head.addr, head.length, head.next));
    end
    if (expect_error) error_beats_done++;
    head.error_seen = expect_error;
    head.next++;
    beats_done[client]++;
    if (head.next == head.beats) begin
      void'(payload_exp[index].pop_front());
      requests_done[client]++;
    end else begin
      payload_exp[index][0] = head;
    end
  endtask

  // WQE beats may come in any order across the bursts of a request. An error marks its own beat
  // only.
  task automatic check_wqe_beat(input int client, input dma_rd_beat_t beat);
    wqe_exp_t        entry;
    logic     [63:0] line;
    bit              expect_error;
    int              index;
    if (!wqe_exp[client].exists(int'(beat.tag))) begin
      fail($sformatf("client %0d delivered unknown tag %0h", client, beat.tag));
      return;
    end
    entry = wqe_exp[client][int'(beat.tag)];
    index = int'(beat.beat);
    if (index >= entry.beats || entry.seen[index]) begin
      fail($sformatf(
           "client %0d tag %0h beat %0d not expected (beats %0d)",
           client,
           beat.tag,
           index,
           entry.beats
           ));
      return;
    end
    line = (entry.addr >> 6) + 64'(index);
    expect_error = line_error(line);
    if (beat.last != (index == entry.beats - 1)) begin
      fail($sformatf("client %0d tag %0h beat %0d last %0b", client, beat.tag, index, beat.last));
    end
    if (beat.error != expect_error) begin
      fail($sformatf(
           "client %0d tag %0h beat %0d error %0b, expected %0b",
           client,
           beat.tag,
           index,
           beat.error,
           expect_error
           ));
    end
    if (!line_error(line) && beat.data != line_data(line)) begin
      fail($sformatf("client %0d tag %0h beat %0d data differs", client, beat.tag, index));
    end
    if (expect_error) error_beats_done++;
    if (entry.error_seen && !expect_error) clean_after_error++;
    entry.error_seen  = entry.error_seen || expect_error;
    entry.seen[index] = 1'b1;
    entry.delivered++;
    beats_done[client]++;
    if (entry.delivered == entry.beats) begin
      wqe_exp[client].delete(int'(beat.tag));
      requests_done[client]++;
    end else begin
      wqe_exp[client][int'(beat.tag)] = entry;
    end
  endtask

  // -------------------------------------------------------------------------
  // Ready count checks
  // -------------------------------------------------------------------------

  function automatic int remaining_beats(input int index);
    int total;
    total = 0;
    for (int entry = 0; entry < payload_exp[index].size(); entry++) begin
      total += payload_exp[index][entry].beats - payload_exp[index][entry].next;
    end
    return total;
  endfunction

  function automatic int remaining_total();
    return remaining_beats(0) + remaining_beats(1) + remaining_beats(2);
  endfunction

  // A count promises beats on consecutive cycles to a consumer that keeps asking. The promise
  // holds while no other payload client takes beats, from the cycle before it is made, because
  // payload clients share one buffer read per cycle.
  task automatic check_ready_counts();
    bit taken[PayClients];
    for (int index = 0; index < PayClients; index++) begin
      int client;
      client = index + int'(RD_CLIENT_REQ_PAY);
      taken[index] = dma_rd_client_beat_valid[client] && client_dma_rd_beat_ready[client];
    end
    for (int index = 0; index < PayClients; index++) begin
      int client;
      int count;
      int due;
      int owed;
      bit other_now;
      client = index + int'(RD_CLIENT_REQ_PAY);
      count = int'(ready_beats[index]);
      owed = remaining_beats(index);
      other_now = 1'b0;
      for (int other = 0; other < PayClients; other++) begin
        if (other != index && taken[other]) other_now = 1'b1;
      end
      if (count > ready_max_seen) ready_max_seen = count;
      if (count > owed) begin
        fail($sformatf("client %0d ready count %0d exceeds %0d beats owed", client, count, owed));
      end
      due = 0;
      if (client_dma_rd_beat_ready[client] && !other_now) begin
        due = (due_left[index] > 0) ? due_left[index] - 1 : 0;
        if (!other_taken_q[index] && count > due) due = count;
      end
      if (due > 0) begin
        promise_checks++;
        if (!dma_rd_client_beat_valid[client]) begin
          fail($sformatf("client %0d shows no beat in a cycle its ready count promised", client));
        end
      end
      due_left[index] = due;
      other_taken_q[index] = other_now;
    end
  endtask

  // Compare each count with the beats still owed, all of which have arrived
  task automatic check_ready_exact(input string name);
    for (int index = 0; index < PayClients; index++) begin
      int expected;
      expected = remaining_beats(index);
      if (expected > ReadyBeatsMax) expected = ReadyBeatsMax;
      exact_checks++;
      if (int'(ready_beats[index]) != expected) begin
        fail($sformatf(
             "%s: client %0d ready count %0d, expected %0d",
             name,
             index + int'(RD_CLIENT_REQ_PAY),
             ready_beats[index],
             expected
             ));
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Memory model: address channel
  // -------------------------------------------------------------------------

  task automatic take_address();
    burst_t burst;
    int     id;
    id = int'(m_axi_arid);
    if (m_axi_arlen > 8'd63) fail($sformatf("burst length %0d over 64 beats", m_axi_arlen + 1));
    if (m_axi_arsize != 3'd6) fail($sformatf("burst size %0d", m_axi_arsize));
    if (m_axi_arburst != 2'b01) fail("burst type is not INCR");
    if (m_axi_arcache != 4'b0011) fail($sformatf("ARCACHE %b, expected 0011", m_axi_arcache));
    if (m_axi_arprot != 3'b010) fail($sformatf("ARPROT %b, expected 010", m_axi_arprot));
    if (m_axi_araddr[5:0] != 6'd0)
      fail($sformatf("burst address %0h not line aligned", m_axi_araddr));
    if (int'(m_axi_araddr[11:6]) + int'(m_axi_arlen) > 63) begin
      fail($sformatf("burst at %0h of %0d beats crosses 4 KiB", m_axi_araddr, m_axi_arlen + 1));
    end
    if (id_busy[id]) fail($sformatf("ID %0d reused before its last beat", id));
    id_busy[id] = 1'b1;
    inflight++;
    burst.line  = m_axi_araddr >> 6;
    burst.beats = int'(m_axi_arlen) + 1;
    burst.sent  = 0;
    burst.due   = cycle + longint'($urandom_range(latency_min, latency_max));
    pending[id].push_back(burst);
    addressed_beats += longint'(burst.beats);
  endtask

  // -------------------------------------------------------------------------
  // Memory model: read data channel
  // -------------------------------------------------------------------------

  // Present the next beat, switching between IDs at random
  task automatic pick_read_beat();
    int            ready_ids[$];
    int            id;
    burst_t        burst;
    logic   [63:0] line;
    m_axi_rvalid <= 1'b0;
    if (r_gap_percent != 0 && $urandom_range(0, 99) < r_gap_percent) return;
    for (int candidate = 0; candidate < Ids; candidate++) begin
      if (pending[candidate].size() != 0 && pending[candidate][0].due <= cycle) begin
        ready_ids.push_back(candidate);
      end
    end
    if (ready_ids.size() == 0) return;
    id = ready_ids[$urandom_range(0, ready_ids.size()-1)];
    if (r_current >= 0 && pending[r_current].size() != 0 && pending[r_current][0].due <= cycle &&
        $urandom_range(
            0, 99
        ) >= r_switch_percent) begin
      id = r_current;
    end
    r_current = id;
    burst = pending[id][0];
    line = burst.line + 64'(burst.sent);
    r_holding = 1'b1;
    m_axi_rvalid <= 1'b1;
    m_axi_rid <= 4'(id);
    m_axi_rlast <= burst.sent == burst.beats - 1;
    if (line_error(line)) begin
      m_axi_rresp <= ($urandom_range(0, 1) == 0) ? 2'b10 : 2'b11;
      m_axi_rdata <= {16{$urandom}};
    end else begin
      m_axi_rresp <= 2'b00;
      m_axi_rdata <= line_data(line);
    end
  endtask

  task automatic take_read_beat();
    int id;
    id = int'(m_axi_rid);
    if (m_axi_rresp[1]) begin
      error_beats_sent++;
      id_error_beats[id]++;
      if (id_error_beats[id] == 1) error_bursts_sent++;
      if (id_error_beats[id] == 2) multi_error_bursts++;
    end
    read_beats_taken++;
    pending[id][0].sent++;
    if (pending[id][0].sent == pending[id][0].beats) begin
      id_error_beats[id] = 0;
      void'(pending[id].pop_front());
      id_busy[id] = 1'b0;
      inflight--;
    end
    r_holding = 1'b0;
  endtask

  // -------------------------------------------------------------------------
  // Cycle process: handshakes first, then the next driven values
  // -------------------------------------------------------------------------

  task automatic clear_model();
    for (int id = 0; id < Ids; id++) begin
      pending[id].delete();
      id_busy[id] = 1'b0;
      id_error_beats[id] = 0;
    end
    for (int index = 0; index < 3; index++) payload_exp[index].delete();
    for (int index = 0; index < WqeClients; index++) wqe_exp[index].delete();
    r_holding = 1'b0;
    r_current = -1;
    inflight  = 0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Check that nothing is accepted in reset, and hold requests offered now until it ends
      for (int client = 0; client < Clients; client++) begin
        if (reset_edges != 0 && client_dma_rd_req_valid[client] &&
            dma_rd_client_req_ready[client]) begin
          fail($sformatf("client %0d request accepted in reset", client));
        end
        if (reset_edges != 0 && dma_rd_client_beat_valid[client]) begin
          fail($sformatf("client %0d beat valid in reset", client));
        end
        if (reset_edges != 0 && client >= int'(RD_CLIENT_REQ_PAY) &&
            ready_beats[client-int'(RD_CLIENT_REQ_PAY)] != '0) begin
          fail($sformatf("client %0d ready count in reset", client));
        end
        if (!request_in_reset) begin
          client_dma_rd_req_valid[client] <= 1'b0;
        end else if (!client_dma_rd_req_valid[client]) begin
          client_dma_rd_req_valid[client] <= 1'b1;
          client_dma_rd_req[client] <= make_request(client);
        end
      end
      if (reset_edges != 0 && m_axi_rready) fail("read data ready in reset");
      if (reset_edges != 0 && m_axi_arvalid) fail("address valid in reset");
      reset_seen = 1'b1;
      for (int index = 0; index < PayClients; index++) begin
        due_left[index] = 0;
        other_taken_q[index] = 1'b0;
      end
      client_dma_rd_beat_ready <= '0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      clear_model();
    end else begin
      cycle++;
      if (reset_seen) request_in_reset = 1'b0;
      reset_seen = 1'b0;
      check_ready_counts();

      // Requests accepted
      for (int client = 0; client < Clients; client++) begin
        if (client_dma_rd_req_valid[client] && dma_rd_client_req_ready[client]) begin
          expect_request(client, client_dma_rd_req[client]);
          last_progress = cycle;
          if (quota[client] > 0) begin
            quota[client]--;
            if (quota[client] == 0) generate_on[client] = 1'b0;
          end
        end
      end

      // Beats delivered
      for (int client = 0; client < Clients; client++) begin
        if (dma_rd_client_beat_valid[client] && client_dma_rd_beat_ready[client]) begin
          if (client >= int'(RD_CLIENT_REQ_PAY)) begin
            check_payload_beat(client, dma_rd_client_beat[client]);
          end else begin
            check_wqe_beat(client, dma_rd_client_beat[client]);
          end
          last_progress = cycle;
        end
      end

      // Memory side
      if (m_axi_arvalid && m_axi_arready) take_address();
      if (m_axi_rvalid && m_axi_rready) take_read_beat();
      if (dma_rd_csr_error) error_pulses++;
      if (m_axi_rvalid && !m_axi_rready) r_stalls++;

      if (measuring) begin
        window_cycles++;
        if (m_axi_rvalid && !m_axi_rready) window_r_stalls++;
        window_inflight_sum += longint'(inflight);
        if (inflight > window_inflight_max) window_inflight_max = inflight;
      end

      // Next requests
      for (int client = 0; client < Clients; client++) begin
        if (!client_dma_rd_req_valid[client] || dma_rd_client_req_ready[client]) begin
          if (generate_on[client] && $urandom_range(0, 99) < request_percent[client]) begin
            client_dma_rd_req_valid[client] <= 1'b1;
            client_dma_rd_req[client] <= make_request(client);
          end else begin
            client_dma_rd_req_valid[client] <= 1'b0;
          end
        end
      end

      // Consumers
      for (int client = 0; client < Clients; client++) begin
        case (consume_mode[client])
          CONSUME_ALWAYS: client_dma_rd_beat_ready[client] <= 1'b1;
          CONSUME_NEVER: client_dma_rd_beat_ready[client] <= 1'b0;
          CONSUME_RANDOM:
          client_dma_rd_beat_ready[client] <= $urandom_range(0, 99) < consume_percent;
          default: begin
            if (stall_left[client] > 0) begin
              stall_left[client]--;
              client_dma_rd_beat_ready[client] <= 1'b0;
            end else if ($urandom_range(0, 999) < 4) begin
              stall_left[client] = $urandom_range(20, 400);
              client_dma_rd_beat_ready[client] <= 1'b0;
            end else begin
              client_dma_rd_beat_ready[client] <= 1'b1;
            end
          end
        endcase
      end

      // Memory channels
      m_axi_arready <= $urandom_range(0, 99) < ar_ready_percent;
      if (!r_holding) pick_read_beat();
    end
  end

  // Count clock edges in reset, because the design's state is known only after the first
  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  // Tags advance at acceptance, so a request made while the previous one waits reuses nothing
  initial begin
    for (int client = 0; client < Clients; client++) next_tag[client] = 16'(client * 4096);
  end

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------

  task automatic set_random_phase(input int error_rate, input bit stalls);
    traffic = TRAFFIC_RANDOM;
    for (int client = 0; client < Clients; client++) begin
      generate_on[client] = 1'b1;
      request_percent[client] = (client == int'(RD_CLIENT_RETX_PAY)) ? $urandom_range(1, 30) :
          $urandom_range(5, 60);
      consume_mode[client] = stalls ? CONSUME_STALLS : consume_e'($urandom_range(0, 1));
    end
    consume_percent = $urandom_range(30, 90);
    ar_ready_percent = $urandom_range(40, 100);
    r_gap_percent = $urandom_range(0, 40);
    r_switch_percent = $urandom_range(0, 100);
    latency_min = $urandom_range(1, 50);
    latency_max = latency_min + $urandom_range(0, 600);
    error_divisor = error_rate;
  endtask

  task automatic set_fixed_phase(input traffic_e pattern);
    traffic = pattern;
    for (int client = 0; client < Clients; client++) begin
      generate_on[client] = 1'b0;
      request_percent[client] = 100;
      consume_mode[client] = CONSUME_ALWAYS;
    end
    if (pattern == TRAFFIC_WQE_64) generate_on[RD_CLIENT_SQ_WQE] = 1'b1;
    else generate_on[RD_CLIENT_REQ_PAY] = 1'b1;
    ar_ready_percent = 100;
    r_gap_percent = 0;
    r_switch_percent = 0;
    latency_min = FixedLatency;
    latency_max = FixedLatency;
    error_divisor = 0;
  endtask

  function automatic int outstanding();
    int total;
    total = inflight;
    for (int index = 0; index < 3; index++) total += payload_exp[index].size();
    for (int index = 0; index < WqeClients; index++) total += wqe_exp[index].size();
    for (int client = 0; client < Clients; client++) total += int'(client_dma_rd_req_valid[client]);
    return total;
  endfunction

  task automatic run_cycles(input int cycles, input string name);
    for (int count = 0; count < cycles; count++) begin
      @(posedge clk);
      if (count % 5000 == 4999) begin
        $display("[%0d] %s: %0d cycles, %0d outstanding, beats %0d/%0d/%0d/%0d/%0d", cycle, name,
                 count + 1, outstanding(), beats_done[0], beats_done[1], beats_done[2],
                 beats_done[3], beats_done[4]);
      end
    end
  endtask

  // Stop new requests and wait for every outstanding one to finish
  task automatic drain(input string name);
    for (int client = 0; client < Clients; client++) begin
      generate_on[client] = 1'b0;
      if (consume_mode[client] == CONSUME_STALLS || consume_mode[client] == CONSUME_NEVER) begin
        consume_mode[client] = CONSUME_RANDOM;
      end
    end
    last_progress = cycle;
    while (outstanding() != 0) begin
      @(posedge clk);
      if (cycle - last_progress > longint'(WatchdogCycles)) begin
        fail($sformatf(
             "%s: no progress for %0d cycles with %0d outstanding",
             name,
             WatchdogCycles,
             outstanding()
             ));
        $display("FAIL dma_rd: hang");
        $fatal(1, "hang");
      end
    end
    repeat (20) @(posedge clk);
    if (dut.issue_rob_free != 9'd256) begin
      fail($sformatf("%s: %0d reorder buffer beats free after drain", name, dut.issue_rob_free));
    end
    $display("[%0d] %s drained: requests %0d/%0d/%0d/%0d/%0d, errors so far %0d", cycle, name,
             requests_done[0], requests_done[1], requests_done[2], requests_done[3],
             requests_done[4], errors);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic start_window();
    window_cycles = 0;
    window_payload_bytes = 0;
    for (int client = 0; client < Clients; client++) window_client_bytes[client] = 0;
    window_r_stalls = 0;
    window_inflight_sum = 0;
    window_inflight_max = 0;
    measuring = 1'b1;
  endtask

  // Wait until every requested payload beat has arrived and the counts have settled
  task automatic wait_arrived(input string name);
    longint total;
    longint start;
    start = cycle;
    while (quota.sum() != 0) begin
      @(posedge clk);
      if (cycle - start > longint'(WatchdogCycles)) begin
        fail($sformatf("%s: requests not accepted", name));
        $fatal(1, "hang");
      end
    end
    total = longint'(remaining_total());
    while (addressed_beats < total || inflight != 0) begin
      @(posedge clk);
      if (cycle - start > longint'(WatchdogCycles)) begin
        fail($sformatf("%s: %0d of %0d beats addressed", name, addressed_beats, total));
        $fatal(1, "hang");
      end
    end
    repeat (SettleCycles) @(posedge clk);
    @(negedge clk);
  endtask

  // Hold payload reads until all their beats have arrived, then take them in steps
  task automatic run_ready_rounds(input int rounds);
    set_random_phase(40, 1'b0);
    for (int client = 0; client < Clients; client++) begin
      generate_on[client]  = 1'b0;
      consume_mode[client] = CONSUME_NEVER;
    end
    repeat (SettleCycles) @(posedge clk);
    for (int round = 0; round < rounds; round++) begin
      int requests;
      int single;
      latency_min = $urandom_range(1, 100);
      latency_max = latency_min + $urandom_range(0, 400);
      r_gap_percent = $urandom_range(0, 40);
      r_switch_percent = $urandom_range(0, 100);
      ar_ready_percent = $urandom_range(40, 100);
      addressed_beats = 0;

      // Three unaligned 4 KiB reads on one client fill its count past saturation
      traffic = (round % 4 == 0) ? TRAFFIC_PAYLOAD_4K_UN : TRAFFIC_RANDOM;
      requests = (round % 4 == 0) ? 3 : $urandom_range(1, 3);
      single = $urandom_range(int'(RD_CLIENT_REQ_PAY), Clients - 1);
      for (int request = 0; request < requests; request++) begin
        int client;
        client = (round % 4 == 0) ? single : $urandom_range(int'(RD_CLIENT_REQ_PAY), Clients - 1);
        quota[client]++;
        generate_on[client] = 1'b1;
        request_percent[client] = $urandom_range(20, 100);
      end
      wait_arrived("ready count");
      check_ready_exact("all beats arrived");

      // Take some beats on one client, sometimes with a second one drawing at random
      while (remaining_total() != 0) begin
        int index;
        int other;
        do index = $urandom_range(0, PayClients - 1); while (remaining_beats(index) == 0);
        consume_mode[index+int'(RD_CLIENT_REQ_PAY)] = CONSUME_ALWAYS;
        if ($urandom_range(0, 3) == 0) begin
          other = $urandom_range(0, PayClients - 1);
          if (other != index) consume_mode[other+int'(RD_CLIENT_REQ_PAY)] = CONSUME_RANDOM;
        end
        consume_percent = $urandom_range(20, 80);
        repeat ($urandom_range(1, 100)) @(posedge clk);
        for (int client = 0; client < Clients; client++) consume_mode[client] = CONSUME_NEVER;
        repeat (SettleCycles) @(posedge clk);
        @(negedge clk);
        check_ready_exact("after taking beats");
      end
    end
    drain("ready count");
  endtask

  // Request one payload read on a client and wait until it is accepted
  task automatic request_one(input int client);
    longint start;
    start = cycle;
    quota[client] = 1;
    generate_on[client] = 1'b1;
    request_percent[client] = 100;
    while (quota[client] != 0) begin
      @(posedge clk);
      if (cycle - start > longint'(WatchdogCycles)) begin
        fail($sformatf("client %0d request not accepted", client));
        $fatal(1, "hang");
      end
    end
  endtask

  // Wait until a number of beats has been addressed and every burst has returned
  task automatic wait_addressed(input longint target, input string name);
    longint start;
    start = cycle;
    while (addressed_beats < target || inflight != 0) begin
      @(posedge clk);
      if (cycle - start > longint'(WatchdogCycles)) begin
        fail($sformatf("%s: %0d of %0d beats addressed", name, addressed_beats, target));
        $fatal(1, "hang");
      end
    end
    repeat (SettleCycles) @(posedge clk);
    @(negedge clk);
  endtask

  // A 4 KiB read whose second burst waits for buffer space shows no ready beat and no data
  // until that burst is issued, and its whole payload once every beat has arrived
  task automatic run_split_wait();
    longint start;
    longint arrived;
    int     held_cycles;
    traffic = TRAFFIC_SPLIT_WAIT;
    for (int client = 0; client < Clients; client++) begin
      generate_on[client]  = 1'b0;
      consume_mode[client] = CONSUME_NEVER;
    end
    ar_ready_percent = 100;
    r_gap_percent = 0;
    r_switch_percent = 0;
    latency_min = 20;
    latency_max = 20;
    error_divisor = 0;
    repeat (SettleCycles) @(posedge clk);

    // Leave 56 beats of the buffer free: three 4 KiB reads and a 1 KiB read, less the beats
    // already moved to the output queues
    start = addressed_beats;
    for (int count = 0; count < 3; count++) request_one(int'(RD_CLIENT_RSP_PAY));
    request_one(int'(RD_CLIENT_RETX_PAY));
    wait_addressed(start + 3 * 64 + 16, "split wait fill");
    check_ready_exact("buffer filled");

    // The new read gets its first burst only
    start = addressed_beats;
    request_one(int'(RD_CLIENT_REQ_PAY));
    wait_addressed(start + 32, "split wait first burst");
    for (int count = 0; count < 100; count++) begin
      if (addressed_beats != start + 32) fail("second burst issued without buffer space");
      if (ready_beats[0] != '0) begin
        fail($sformatf("ready count %0d for a read whose second burst waits", ready_beats[0]));
      end
      if (dma_rd_client_beat_valid[RD_CLIENT_REQ_PAY]) begin
        fail("beat shown for a read whose second burst waits");
      end
      @(negedge clk);
    end
    $display("[%0d] split read held for 100 cycles with its first burst in the buffer", cycle);

    // Free space. The second burst, issued long after the first, returns after a gap, so the
    // first burst stays uncounted until the second one starts to arrive.
    consume_mode[RD_CLIENT_RETX_PAY] = CONSUME_ALWAYS;
    while (addressed_beats != start + 64) @(negedge clk);
    arrived = read_beats_taken;
    held_cycles = 0;
    while (read_beats_taken == arrived) begin
      if (ready_beats[0] != '0) begin
        fail($sformatf("ready count %0d before the late second burst arrives", ready_beats[0]));
      end
      if (dma_rd_client_beat_valid[RD_CLIENT_REQ_PAY]) begin
        fail("beat shown before the late second burst arrives");
      end
      held_cycles++;
      @(negedge clk);
    end
    $display("[%0d] split read held %0d more cycles until its late second burst arrived", cycle,
             held_cycles);
    if (held_cycles < 20) fail("late second burst returned too soon to test the hold");
    wait_addressed(start + 64, "split wait release");
    check_ready_exact("second burst arrived");
    drain("split wait");
  endtask

  // A frame keeps one beat per cycle, as its ready count promised, when a second client starts
  // to take beats beside it one or more cycles after the frame began
  task automatic run_stream_priority(input int rounds);
    int frame;
    frame   = int'(RD_CLIENT_REQ_PAY);
    traffic = TRAFFIC_SPLIT_WAIT;
    for (int client = 0; client < Clients; client++) begin
      generate_on[client]  = 1'b0;
      consume_mode[client] = CONSUME_NEVER;
    end
    ar_ready_percent = 100;
    r_gap_percent = 0;
    r_switch_percent = 0;
    latency_min = 20;
    latency_max = 20;
    error_divisor = 0;
    repeat (SettleCycles) @(posedge clk);
    for (int round = 0; round < rounds; round++) begin
      int     other;
      int     offset;
      int     promised;
      int     taken;
      int     other_taken;
      bit     gap;
      longint start;
      other = (round % 2 == 0) ? int'(RD_CLIENT_RETX_PAY) : int'(RD_CLIENT_RSP_PAY);
      start = addressed_beats;

      // Fill the frame's 4 KiB read and a shorter one of the second client
      request_one(frame);
      request_one(other);
      wait_addressed(start + 64 + ((other == int'(RD_CLIENT_RETX_PAY)) ? 16 : 64), "stream fill");
      check_ready_exact("stream fill");
      promised = int'(ready_beats[0]);

      // Run the frame and start the second consumer a few cycles later
      offset = $urandom_range(1, 20);
      consume_percent = $urandom_range(30, 90);
      taken = 0;
      other_taken = 0;
      gap = 1'b0;
      consume_mode[frame] = CONSUME_ALWAYS;
      for (int step = 0; taken < promised && !gap; step++) begin
        if (step == offset) begin
          consume_mode[other] = (round % 2 == 0) ? CONSUME_ALWAYS : CONSUME_RANDOM;
        end
        @(negedge clk);
        if (client_dma_rd_beat_ready[frame]) begin
          if (dma_rd_client_beat_valid[frame]) begin
            taken++;
          end else begin
            fail($sformatf(
                 "frame shows no beat after %0d of %0d promised, client %0d took %0d",
                 taken,
                 promised,
                 other,
                 other_taken
                 ));
            gap = 1'b1;
          end
        end
        if (client_dma_rd_beat_ready[other] && dma_rd_client_beat_valid[other]) other_taken++;
      end
      $display("[%0d] stream round %0d: frame took %0d of %0d, client %0d took %0d from step %0d",
               cycle, round, taken, promised, other, other_taken, offset);
      if (other_taken == 0) fail("second client took no beat beside the frame");

      // Take the rest
      for (int client = 0; client < Clients; client++) consume_mode[client] = CONSUME_ALWAYS;
      start = cycle;
      while (remaining_total() != 0) begin
        @(negedge clk);
        if (cycle - start > longint'(WatchdogCycles)) begin
          fail("stream: payload beats not delivered");
          $fatal(1, "hang");
        end
      end
      for (int client = 0; client < Clients; client++) consume_mode[client] = CONSUME_NEVER;
      repeat (SettleCycles) @(posedge clk);
    end
    drain("stream");
  endtask

  real payload_rate;
  real share;
  real payload_rate_unaligned;
  real average_inflight;

  initial begin
    errors = 0;
    cycle = 0;
    measuring = 1'b0;
    request_in_reset = 1'b0;
    reset_seen = 1'b0;
    reset_edges = 0;
    error_beats_done = 0;
    error_beats_sent = 0;
    error_pulses = 0;
    error_bursts_sent = 0;
    multi_error_bursts = 0;
    r_stalls = 0;
    clean_after_error = 0;
    addressed_beats = 0;
    read_beats_taken = 0;
    promise_checks = 0;
    ready_max_seen = 0;
    exact_checks = 0;
    for (int index = 0; index < PayClients; index++) begin
      due_left[index] = 0;
      other_taken_q[index] = 1'b0;
    end
    for (int client = 0; client < Clients; client++) begin
      quota[client] = 0;
      requests_done[client] = 0;
      beats_done[client] = 0;
      stall_left[client] = 0;
      generate_on[client] = 1'b0;
      consume_mode[client] = CONSUME_ALWAYS;
      request_percent[client] = 0;
    end
    error_salt = {$urandom, $urandom};
    data_salt = {$urandom, $urandom};
    traffic = TRAFFIC_RANDOM;
    consume_percent = 50;
    ar_ready_percent = 100;
    r_gap_percent = 0;
    r_switch_percent = 0;
    latency_min = 1;
    latency_max = 1;
    error_divisor = 0;
    r_current = -1;
    inflight = 0;
    r_holding = 1'b0;
    client_dma_rd_req = '0;
    m_axi_rdata = '0;
    m_axi_rid = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Random traffic with errors
    $display("[%0d] phase random: all clients, random latency, gaps and errors", cycle);
    set_random_phase(150, 1'b0);
    run_cycles(25000, "random");
    drain("random");

    // Long consumer stalls push back on the read data channel
    $display("[%0d] phase stalls: long consumer stalls", cycle);
    set_random_phase(60, 1'b1);
    run_cycles(15000, "stalls");
    drain("stalls");

    // Reset in the middle of traffic, then a request in the first cycle after it
    for (int round = 0; round < 2; round++) begin
      $display("[%0d] phase reset %0d: reset under traffic", cycle, round);
      set_random_phase(100, round == 1);
      run_cycles($urandom_range(1000, 4000), "before reset");
      request_in_reset = 1'b1;
      apply_reset($urandom_range(1, 8));
      run_cycles(6000, "after reset");
      drain("reset");
    end

    // Short WQE reads across a page edge at short latency with slow consumers, so IDs run out
    // and the two bursts of a read return interleaved, with clean beats after error beats
    $display("[%0d] phase WQE split: two-burst WQE reads with errors", cycle);
    set_random_phase(5, 1'b0);
    traffic = TRAFFIC_WQE_SPLIT;
    for (int client = int'(RD_CLIENT_REQ_PAY); client < Clients; client++)
    generate_on[client] = 1'b0;
    latency_min = 1;
    latency_max = 4;
    ar_ready_percent = 100;
    r_gap_percent = 0;
    consume_percent = 70;
    for (int client = 0; client < WqeClients; client++) consume_mode[client] = CONSUME_RANDOM;
    error_divisor = 3;
    clean_after_error = 0;
    run_cycles(15000, "WQE split");
    drain("WQE split");
    $display("[%0d] %0d WQE beats without error delivered after an error beat of their read",
             cycle, clean_after_error);
    if (clean_after_error == 0) fail("no WQE beat without error followed an error beat");

    // Exact ready counts once every beat has arrived, and their saturation
    $display("[%0d] phase ready count: held payload reads taken in steps", cycle);
    run_ready_rounds(24);
    $display("[%0d] ready counts checked exactly %0d times, largest %0d", cycle, exact_checks,
             ready_max_seen);

    // A split read waiting for buffer space
    $display("[%0d] phase split wait: a read whose second burst waits for buffer space", cycle);
    run_split_wait();

    // A second client taking beats beside a running frame
    $display("[%0d] phase stream: a second client takes beats beside a running frame", cycle);
    run_stream_priority(8);

    // 4 KiB reads on one payload client and shorter ones on another share the buffer
    $display("[%0d] phase share: 4 KiB and shorter payload reads on two clients", cycle);
    set_fixed_phase(TRAFFIC_SHARE);
    generate_on[RD_CLIENT_RSP_PAY] = 1'b1;
    run_cycles(3000, "warm-up");
    start_window();
    run_cycles(10000, "share");
    measuring = 1'b0;
    share = real'(window_client_bytes[RD_CLIENT_REQ_PAY]) / real'(window_payload_bytes);
    $display("[%0d] share of 4 KiB reads %0.2f of %0.1f payload bits per cycle", cycle, share,
             real'(window_payload_bytes) * 8.0 / real'(window_cycles));
    if (share < 0.25 || share > 0.75) fail("payload clients do not share the buffer");
    drain("share");

    // Aligned 4 KiB payload reads at a fixed latency
    $display("[%0d] phase throughput: 4 KiB aligned reads, latency %0d", cycle, FixedLatency);
    set_fixed_phase(TRAFFIC_PAYLOAD_4K);
    run_cycles(3000, "warm-up");
    start_window();
    run_cycles(20000, "throughput");
    measuring = 1'b0;
    payload_rate = real'(window_payload_bytes) * 8.0 / real'(window_cycles);
    $display(
        "[%0d] throughput aligned 4 KiB: %0.1f payload bits per cycle over %0d cycles, %0d stalls",
        cycle, payload_rate, window_cycles, window_r_stalls);
    if (payload_rate < real'(THROUGHPUT_MIN)) begin
      fail($sformatf(
           "aligned 4 KiB rate %0.1f below %0d bits per cycle", payload_rate, THROUGHPUT_MIN));
    end
    if (window_r_stalls != 0) fail("read data channel stalled during payload-only traffic");
    drain("throughput");

    // Unaligned 4 KiB payload reads
    $display("[%0d] phase throughput: 4 KiB unaligned reads, latency %0d", cycle, FixedLatency);
    set_fixed_phase(TRAFFIC_PAYLOAD_4K_UN);
    run_cycles(3000, "warm-up");
    start_window();
    run_cycles(20000, "throughput");
    measuring = 1'b0;
    payload_rate_unaligned = real'(window_payload_bytes) * 8.0 / real'(window_cycles);
    $display("[%0d] throughput unaligned 4 KiB: %0.1f payload bits per cycle over %0d cycles",
             cycle, payload_rate_unaligned, window_cycles);
    if (window_r_stalls != 0) fail("read data channel stalled during payload-only traffic");
    drain("throughput unaligned");

    // 64-byte WQE fetches keep every ID busy
    $display("[%0d] phase WQE: 64-byte fetches, latency %0d", cycle, FixedLatency);
    set_fixed_phase(TRAFFIC_WQE_64);
    run_cycles(2000, "warm-up");
    start_window();
    run_cycles(10000, "WQE");
    measuring = 1'b0;
    average_inflight = real'(window_inflight_sum) / real'(window_cycles);
    $display("[%0d] WQE 64-byte fetches: %0.2f bursts in flight on average, %0d at most", cycle,
             average_inflight, window_inflight_max);
    if (window_inflight_max != Ids || average_inflight < 15.0) begin
      fail("64-byte WQE fetches do not keep 16 bursts in flight");
    end
    drain("WQE");

    // Totals
    // Expect one counter strobe per burst with any error beat
    if (error_pulses != error_bursts_sent) begin
      fail($sformatf(
           "%0d error pulses for %0d bursts with error beats", error_pulses, error_bursts_sent));
    end
    if (multi_error_bursts == 0) fail("no burst had two error beats");
    if (error_beats_sent == 0 || error_beats_done == 0) fail("no error response was exercised");
    if (r_stalls == 0) fail("the read data channel was never held");
    if (ready_max_seen != ReadyBeatsMax) fail("no ready count reached saturation");
    if (promise_checks == 0) fail("no ready count promise was followed");
    $display("beats delivered %0d/%0d/%0d/%0d/%0d, error beats sent %0d, delivered with error %0d",
             beats_done[0], beats_done[1], beats_done[2], beats_done[3], beats_done[4],
             error_beats_sent, error_beats_done);
    $display("error bursts sent %0d, %0d with two or more error beats, %0d counter strobes",
             error_bursts_sent, multi_error_bursts, error_pulses);
    $display("read data held for %0d cycles", r_stalls);
    $display("ready count promises followed over %0d client cycles, %0d exact checks",
             promise_checks, exact_checks);
    $display("summary: 4 KiB aligned %0.1f, unaligned %0.1f bits/cycle, WQE bursts in flight %0.2f",
             payload_rate, payload_rate_unaligned, average_inflight);
    if (errors != 0) begin
      $display("FAIL dma_rd: %0d errors", errors);
      $fatal(1, "dma_rd failed");
    end
    $display("PASS dma_rd");
    $finish;
  end

endmodule
