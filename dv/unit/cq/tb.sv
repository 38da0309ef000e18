// Completion queue unit testbench

module tb
  import rcz_pkg::*;
#(
    parameter int NUM_QP = 1024,
    parameter int COMPLETIONS = 3000,
    // Checked CQEs per 100 cycles with both producers streaming
    parameter int RATE_MIN_PERCENT = 50
);

  localparam int Qps = 12;
  localparam int FirstQpn = 2;
  localparam int WatchdogCycles = 5000;
  localparam int MaxErrors = 20;

  // Ring state of one QP as the model keeps it
  typedef struct {
    gen_t        gen;
    logic [63:0] scq_base;
    logic [63:0] rcq_base;
    logic [3:0]  sq_log_size;
    logic [3:0]  rq_log_size;
    int          send_count;
    int          recv_count;
  } qp_model_t;

  // The tag is kept as its arrival number, which never wraps
  typedef struct {
    dma_wr_req_t request;
    cqe_t        cqe;
    longint      arrival;
    longint      taken;
  } exp_cqe_t;

  logic                           clk;
  logic                           rst_n;
  logic                           cq_qpc_init_done;
  logic                           retx_cq_cmp_valid;
  logic                           cq_retx_cmp_ready;
  completion_t                    retx_cq_cmp;
  logic                           retx_cq_cmp_aged;
  logic                           resp_cq_cmp_valid;
  logic                           cq_resp_cmp_ready;
  completion_t                    resp_cq_cmp;
  logic                           resp_cq_cmp_aged;
  tag_t                           rx_cq_drain_next;
  tag_t                           rx_cq_arrival_next;
  logic                           qpc_cq_cfg_valid;
  logic                           cq_qpc_cfg_ready;
  qp_cfg_t                        qpc_cq_cfg;
  logic                           cq_dma_wr_req_valid;
  logic                           dma_wr_cq_req_ready;
  dma_wr_req_t                    cq_dma_wr_req;
  cqe_t                           cq_dma_wr_cqe;
  logic                           cq_qpc_cqe_busy;
  logic        [NUM_COUNTERS-1:0] cq_csr_count;

  rcz_cq #(
      .NUM_QP(NUM_QP)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cq_qpc_init_done   (cq_qpc_init_done),
      .retx_cq_cmp_valid  (retx_cq_cmp_valid),
      .cq_retx_cmp_ready  (cq_retx_cmp_ready),
      .retx_cq_cmp        (retx_cq_cmp),
      .retx_cq_cmp_aged   (retx_cq_cmp_aged),
      .resp_cq_cmp_valid  (resp_cq_cmp_valid),
      .cq_resp_cmp_ready  (cq_resp_cmp_ready),
      .resp_cq_cmp        (resp_cq_cmp),
      .resp_cq_cmp_aged   (resp_cq_cmp_aged),
      .rx_cq_drain_next   (rx_cq_drain_next),
      .rx_cq_arrival_next (rx_cq_arrival_next),
      .qpc_cq_cfg_valid   (qpc_cq_cfg_valid),
      .cq_qpc_cfg_ready   (cq_qpc_cfg_ready),
      .qpc_cq_cfg         (qpc_cq_cfg),
      .cq_dma_wr_req_valid(cq_dma_wr_req_valid),
      .dma_wr_cq_req_ready(dma_wr_cq_req_ready),
      .cq_dma_wr_req      (cq_dma_wr_req),
      .cq_dma_wr_cqe      (cq_dma_wr_cqe),
      .cq_qpc_cqe_busy    (cq_qpc_cqe_busy),
      .cq_csr_count       (cq_csr_count)
  );

  // Knobs
  int          send_percent;
  int          recv_percent;
  int          out_percent;
  int          drain_percent;
  int          stale_percent;
  int          fail_percent;
  int          send_left;
  int          recv_left;
  bit          drain_frozen;
  bit          only_passed_tags;
  bit          fresh_tags_only;
  int          qps_used;

  // Model. Tags are counted as arrival numbers beside the 16-bit ports.
  longint      arrivals;
  longint      drained;
  longint      send_arrival;
  longint      recv_arrival;
  qp_model_t   qps                 [Qps];
  exp_cqe_t    send_expected       [  $];
  exp_cqe_t    recv_expected       [  $];
  int          stale_expected;
  int          stale_seen;
  int          cqes_seen;
  int          errors;
  longint      cycle;
  longint      last_progress;
  longint      window_first;
  longint      window_last;
  longint      window_cqes;
  longint      taken_count;

  // Watch of the CQE report around one row reset
  bit          watch_report;
  bit          watch_taken;
  int          watch_index;
  gen_t        watch_old_gen;
  longint      watch_take_sequence;
  longint      watch_take_cycle;
  longint      watch_clear_cycle;
  int          watch_high_cycles;

  // Sampled at the rising edge
  bit          s_send_fire;
  bit          s_recv_fire;
  bit          s_out_fire;
  dma_wr_req_t s_out_req;
  cqe_t        s_out_cqe;
  bit          s_cfg_fire;
  bit          s_stale;
  bit          s_cqe_busy;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("FAIL cq: stopped after %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endtask

  // -------------------------------------------------------------------------
  // Completions and their expected CQEs
  // -------------------------------------------------------------------------

  function automatic completion_t make_completion(input bit receive_side);
    completion_t completion;
    longint      arrival;
    int          index;
    index = $urandom_range(0, qps_used - 1);
    completion.qpn = qpn_t'(FirstQpn + index);
    completion.gen = qps[index].gen;
    if ($urandom_range(0, 99) < stale_percent) completion.gen = qps[index].gen + 8'd1;
    completion.receive_side = receive_side;
    completion.wqe_idx = wqe_idx_t'($urandom);
    completion.opcode = receive_side ? CQE_OP_RECV : 8'($urandom_range(0, 2));
    completion.status = WC_SUCCESS;
    if ($urandom_range(0, 99) < fail_percent) begin
      completion.status = $urandom_range(0, 1) ? WC_WR_FLUSH_ERR : WC_REM_ACCESS_ERR;
    end
    completion.byte_len = len_t'($urandom);
    if (only_passed_tags || (!fresh_tags_only && $urandom_range(0, 3) == 0)) begin
      arrival = drained - longint'($urandom_range(1, 50));
    end else begin
      arrival = arrivals;
      give_tag();
    end
    completion.tag = tag_t'(arrival);
    if (receive_side) begin
      recv_arrival = arrival;
    end else begin
      send_arrival = arrival;
    end
    return completion;
  endfunction

  // Give the next arrival tag
  function automatic void give_tag();
    arrivals++;
    rx_cq_arrival_next = tag_t'(arrivals);
  endfunction

  // Drain the oldest tag given
  function automatic void drain_tag();
    drained++;
    rx_cq_drain_next = tag_t'(drained);
  endfunction

  // Work out the CQE of a taken completion from the model, or count it stale
  task automatic expect_completion(input completion_t completion, input longint arrival);
    exp_cqe_t        expected;
    int              index;
    int              count;
    int              log_size;
    logic     [63:0] base;
    index = int'(completion.qpn) - FirstQpn;
    if (completion.gen != qps[index].gen) begin
      stale_expected++;
      return;
    end
    count = completion.receive_side ? qps[index].recv_count : qps[index].send_count;
    log_size = int'(completion.receive_side ? qps[index].rq_log_size : qps[index].sq_log_size);
    base = completion.receive_side ? qps[index].rcq_base : qps[index].scq_base;
    expected.request = '0;
    expected.request.kind = WR_KIND_CQE;
    expected.request.qpn = completion.qpn;
    expected.request.gen = completion.gen;
    expected.request.addr = base + 64'(32 * (count % (1 << log_size)));
    expected.request.length = pkt_len_t'(32);
    expected.cqe = '0;
    expected.cqe.wqe_idx = completion.wqe_idx;
    expected.cqe.qpn = 16'(completion.qpn);
    expected.cqe.status = completion.status;
    if (completion.status == WC_SUCCESS) begin
      expected.cqe.opcode   = completion.opcode;
      expected.cqe.byte_len = completion.byte_len;
    end else begin
      expected.cqe.opcode   = completion.receive_side ? 8'd128 : 8'd0;
      expected.cqe.byte_len = '0;
    end
    expected.cqe.flags[0] = ((count >> log_size) % 2) == 0;
    expected.arrival = arrival;
    expected.taken = taken_count;
    taken_count++;
    if (completion.receive_side) begin
      qps[index].recv_count = (count + 1) % 65536;
      recv_expected.push_back(expected);
    end else begin
      qps[index].send_count = (count + 1) % 65536;
      send_expected.push_back(expected);
    end
  endtask

  task automatic check_output();
    bit matched;
    matched = 1'b0;
    if (send_expected.size() != 0 && send_expected[0].request == s_out_req &&
        send_expected[0].cqe == s_out_cqe) begin
      if (send_expected[0].arrival >= drained) begin
        fail($sformatf(
             "send CQE for arrival %0d left before the drain passed it", send_expected[0].arrival));
      end
      void'(send_expected.pop_front());
      matched = 1'b1;
    end else if (recv_expected.size() != 0 && recv_expected[0].request == s_out_req &&
                 recv_expected[0].cqe == s_out_cqe) begin
      if (recv_expected[0].arrival >= drained) begin
        fail($sformatf(
             "receive CQE for arrival %0d left before the drain passed it", recv_expected[0].arrival
             ));
      end
      void'(recv_expected.pop_front());
      matched = 1'b1;
    end
    if (!matched) begin
      fail($sformatf(
           "unexpected CQE qpn %0d addr %h index %0d status %0d phase %0b",
           s_out_req.qpn,
           s_out_req.addr,
           s_out_cqe.wqe_idx,
           s_out_cqe.status,
           s_out_cqe.flags[0]
           ));
      if (send_expected.size() != 0) begin
        $display("  next send CQE: qpn %0d addr %h phase %0b", send_expected[0].request.qpn,
                 send_expected[0].request.addr, send_expected[0].cqe.flags[0]);
      end
      if (recv_expected.size() != 0) begin
        $display("  next receive CQE: qpn %0d addr %h phase %0b", recv_expected[0].request.qpn,
                 recv_expected[0].request.addr, recv_expected[0].cqe.flags[0]);
      end
    end
    cqes_seen++;
    if (window_cqes == 0) window_first = cycle;
    window_last = cycle;
    window_cqes++;
    last_progress = cycle;
  endtask

  // -------------------------------------------------------------------------
  // Per-cycle model
  // -------------------------------------------------------------------------

  always @(posedge clk) begin
    s_send_fire = retx_cq_cmp_valid && cq_retx_cmp_ready;
    s_recv_fire = resp_cq_cmp_valid && cq_resp_cmp_ready;
    s_out_fire = cq_dma_wr_req_valid && dma_wr_cq_req_ready;
    s_out_req = cq_dma_wr_req;
    s_out_cqe = cq_dma_wr_cqe;
    s_cfg_fire = qpc_cq_cfg_valid && cq_qpc_cfg_ready;
    s_stale = cq_csr_count[CNT_STALE_EVENTS];
    s_cqe_busy = cq_qpc_cqe_busy;
  end

  // Find CQEs still to be written of the watched QP's old row, and ones taken in before its reset
  function automatic bit old_cqe_pending();
    foreach (send_expected[i]) begin
      if (int'(send_expected[i].request.qpn) == FirstQpn + watch_index &&
          send_expected[i].request.gen == watch_old_gen)
        return 1'b1;
    end
    foreach (recv_expected[i]) begin
      if (int'(recv_expected[i].request.qpn) == FirstQpn + watch_index &&
          recv_expected[i].request.gen == watch_old_gen)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit earlier_cqe_pending();
    foreach (send_expected[i]) if (send_expected[i].taken < watch_take_sequence) return 1'b1;
    foreach (recv_expected[i]) if (recv_expected[i].taken < watch_take_sequence) return 1'b1;
    return 1'b0;
  endfunction

  // The report must stand from the cycle after the take while a CQE of the old row waits, and
  // fall soon after every CQE taken in before the reset has been written
  task automatic check_report();
    if (!watch_taken || cycle <= watch_take_cycle) return;
    if (s_cqe_busy) watch_high_cycles++;
    if (old_cqe_pending() && !s_cqe_busy) begin
      fail($sformatf(
           "CQE report low while a CQE of QP %0d from before its row reset waits",
           FirstQpn + watch_index
           ));
    end
    if (earlier_cqe_pending()) begin
      watch_clear_cycle = cycle;
    end else if (cycle > watch_clear_cycle + 3 && cycle > watch_take_cycle + 4 && s_cqe_busy) begin
      fail("CQE report still high after every CQE from before the row reset was written");
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      if (s_cfg_fire && watch_report && !watch_taken) begin
        watch_taken = 1'b1;
        watch_take_sequence = taken_count;
        watch_take_cycle = cycle;
        watch_clear_cycle = cycle;
      end
      if (watch_report) check_report();
      if (s_out_fire) check_output();
      if (s_stale) stale_seen++;
      if (cq_csr_count & ~(NUM_COUNTERS'(1) << CNT_STALE_EVENTS)) fail("unexpected counter strobe");
      if (s_cfg_fire) qpc_cq_cfg_valid = 1'b0;

      if (s_send_fire) begin
        expect_completion(retx_cq_cmp, send_arrival);
        retx_cq_cmp_valid = 1'b0;
        retx_cq_cmp_aged  = 1'b0;
      end
      if (s_recv_fire) begin
        expect_completion(resp_cq_cmp, recv_arrival);
        resp_cq_cmp_valid = 1'b0;
        resp_cq_cmp_aged  = 1'b0;
      end
      if (!retx_cq_cmp_valid && send_left > 0 && $urandom_range(0, 99) < send_percent) begin
        retx_cq_cmp = make_completion(1'b0);
        retx_cq_cmp_valid = 1'b1;
        send_left--;
      end
      if (!resp_cq_cmp_valid && recv_left > 0 && $urandom_range(0, 99) < recv_percent) begin
        resp_cq_cmp = make_completion(1'b1);
        resp_cq_cmp_valid = 1'b1;
        recv_left--;
      end

      if (!drain_frozen && drained != arrivals && $urandom_range(0, 99) < drain_percent) begin
        drain_tag();
      end
      dma_wr_cq_req_ready = $urandom_range(0, 99) < out_percent;
    end
    if (cycle - last_progress > WatchdogCycles) begin
      $display("FAIL cq: no progress for %0d cycles", WatchdogCycles);
      $fatal(1, "watchdog");
    end
  end

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------

  // Broadcast one context change and wait until the unit takes it
  task automatic send_cfg(input cfg_kind_e kind, input int index);
    qp_cfg_t cfg;
    cfg = '0;
    cfg.kind = kind;
    cfg.qpn = qpn_t'(FirstQpn + index);
    cfg.gen = qps[index].gen;
    cfg.state = kind == CFG_ROW_RESET ? QPS_RST : QPS_ERR;
    cfg.queues.scq_base = qps[index].scq_base;
    cfg.queues.rcq_base = qps[index].rcq_base;
    cfg.queues.sq_log_size = qps[index].sq_log_size;
    cfg.queues.rq_log_size = qps[index].rq_log_size;
    @(negedge clk);
    qpc_cq_cfg = cfg;
    qpc_cq_cfg_valid = 1'b1;
    wait (!qpc_cq_cfg_valid);
  endtask

  // Give a QP a new generation and new rings, the way Create and Modify to RST do
  task automatic reset_qp(input int index);
    qps[index].gen = qps[index].gen + 8'd1;
    qps[index].scq_base = {1'b0, 31'($urandom), 32'($urandom)} & ~64'h1F;
    qps[index].rcq_base = {1'b0, 31'($urandom), 32'($urandom)} & ~64'h1F;
    if (index % 4 == 0) qps[index].scq_base[31:0] = 32'hFFFF_FFE0;
    qps[index].sq_log_size = 4'(index % 5 == 4 ? 15 : index % 5);
    qps[index].rq_log_size = 4'((index + 2) % 5 == 4 ? 15 : (index + 2) % 5);
    qps[index].send_count  = 0;
    qps[index].recv_count  = 0;
    send_cfg(CFG_ROW_RESET, index);
  endtask

  // Offer one completion of a given arrival from a producer
  task automatic offer(input bit receive_side, input longint arrival, input bit aged);
    completion_t completion;
    if (receive_side) begin
      wait (!resp_cq_cmp_valid);
    end else begin
      wait (!retx_cq_cmp_valid);
    end
    completion = make_completion(receive_side);
    completion.tag = tag_t'(arrival);
    if (receive_side) begin
      recv_arrival = arrival;
      resp_cq_cmp = completion;
      resp_cq_cmp_aged = aged;
      resp_cq_cmp_valid = 1'b1;
    end else begin
      send_arrival = arrival;
      retx_cq_cmp = completion;
      retx_cq_cmp_aged = aged;
      retx_cq_cmp_valid = 1'b1;
    end
  endtask

  // Offer a completion of one QP, of its current generation or of the one before
  task automatic offer_qp(input bit receive_side, input int index, input bit old_gen);
    completion_t completion;
    if (receive_side) begin
      wait (!resp_cq_cmp_valid);
    end else begin
      wait (!retx_cq_cmp_valid);
    end
    completion = make_completion(receive_side);
    completion.qpn = qpn_t'(FirstQpn + index);
    completion.gen = old_gen ? qps[index].gen - 8'd1 : qps[index].gen;
    if (receive_side) begin
      resp_cq_cmp = completion;
      resp_cq_cmp_aged = 1'b0;
      resp_cq_cmp_valid = 1'b1;
    end else begin
      retx_cq_cmp = completion;
      retx_cq_cmp_aged = 1'b0;
      retx_cq_cmp_valid = 1'b1;
    end
  endtask

  // A row reset arrives while CQEs of its QP and of others wait for a stalled write port. It
  // must be taken at once, its report must stand while a CQE of the old row waits, and the
  // CQEs keep their rings and order across it.
  task automatic phase_reset_stalled();
    int index;
    int other;
    int written;
    longint start;
    index = Qps - 1;
    stale_percent = 0;
    fail_percent = 10;
    only_passed_tags = 1'b1;
    out_percent = 0;
    repeat (4) @(negedge clk);
    written = cqes_seen;

    // The old row's CQEs reach the output queue first, then other QPs' fill in behind them
    for (int count = 0; count < 5; count++) offer_qp(count % 2 == 1, index, 1'b0);
    wait (!retx_cq_cmp_valid && !resp_cq_cmp_valid);
    repeat (20) @(negedge clk);
    for (int count = 0; count < 6; count++) begin
      other = $urandom_range(0, Qps - 2);
      offer_qp(count % 2 == 1, other, 1'b0);
    end
    wait (!retx_cq_cmp_valid && !resp_cq_cmp_valid);
    repeat (20) @(negedge clk);

    // The reset is taken at once, whatever waits for the write port
    watch_report = 1'b1;
    watch_taken = 1'b0;
    watch_index = index;
    watch_old_gen = qps[index].gen;
    watch_high_cycles = 0;
    start = cycle;
    fork
      reset_qp(index);
      begin
        repeat (8) @(negedge clk);
        if (!watch_taken) begin
          fail("reset at once: row reset not taken while CQEs were stalled");
          out_percent = 100;
        end
      end
    join_any
    wait (watch_taken);
    $display("reset at once: row reset of QP %0d taken %0d cycles after it was offered",
             FirstQpn + index, watch_take_cycle - start);

    // Completions of the old generation are stale, and the new row's start at ring entry 0
    offer_qp(1'b0, index, 1'b1);
    offer_qp(1'b1, index, 1'b1);
    offer_qp(1'b0, index, 1'b0);
    offer_qp(1'b1, index, 1'b0);
    repeat (200) @(negedge clk);
    last_progress = cycle;
    if (cqes_seen != written) fail("reset at once: CQEs left while the port stalled");
    if (watch_high_cycles < 200) begin
      fail($sformatf(
           "reset at once: CQE report high in %0d of the 200 stalled cycles", watch_high_cycles));
    end

    // The port resumes, and the report falls once the earlier CQEs have been written
    out_percent = 50;
    wait_drained("reset at once");
    repeat (8) @(negedge clk);
    if (s_cqe_busy) fail("reset at once: CQE report still high with nothing left to write");
    $display("reset at once: CQE report high for %0d cycles", watch_high_cycles);
    watch_report = 1'b0;
    only_passed_tags = 1'b0;
  endtask

  // Completions wait while the CQE writes stall and 65,536 more frames pass, so their tags name
  // frames again. The frame at the drain then belongs to the send producer, which takes it only
  // once its completion is handed over, so the writer must tell by their age that the waiting
  // completions have passed. Completions that their producer marks aged, with numbers inside
  // the span still to drain, must leave while the drain stands still.
  task automatic phase_aged();
    longint first;
    longint last;
    longint blocked;
    int     written;
    stale_percent = 0;
    fail_percent = 0;
    only_passed_tags = 1'b0;
    fresh_tags_only = 1'b1;
    out_percent = 0;
    send_percent = 100;
    recv_percent = 100;
    first = arrivals;
    written = cqes_seen;
    send_left = 64;
    recv_left = 64;
    repeat (300) @(negedge clk);
    send_left = 0;
    recv_left = 0;
    last_progress = cycle;
    last = arrivals - 1;

    // The frames of the waiting completions drain, and others pass one per cycle
    drain_frozen = 1'b1;
    while (drained != arrivals) begin
      @(negedge clk);
      drain_tag();
    end
    while (arrivals < first + 65536) begin
      @(negedge clk);
      give_tag();
      drain_tag();
      last_progress = cycle;
    end
    while (arrivals <= last + 65536) begin
      @(negedge clk);
      give_tag();
    end
    $display(
        "aged: %0d completions wait with tags %0d to %0d, the drain at %0d and arrivals at %0d",
        send_expected.size() + recv_expected.size() + 32'(retx_cq_cmp_valid) + 32'(resp_cq_cmp_valid),
        tag_t'(first), tag_t'(last), rx_cq_drain_next, rx_cq_arrival_next);
    if (cqes_seen != written) fail("aged: CQEs left while the writes stalled");

    // The writes resume, and the frame at the drain waits for its completion
    out_percent = 100;
    blocked = drained;
    offer(1'b0, blocked, 1'b0);
    wait (!retx_cq_cmp_valid);
    drain_tag();
    drain_frozen = 1'b0;
    wait_drained("aged");

    // Aged completions whose numbers lie inside the span still to drain leave at once
    drain_frozen = 1'b1;
    repeat (4) give_tag();
    for (int count = 0; count < 8; count++) begin
      offer(count % 2 == 1, drained + longint'(count % 4) - 65536, 1'b1);
    end
    wait (!retx_cq_cmp_valid && !resp_cq_cmp_valid);
    repeat (100) @(negedge clk);
    if (send_expected.size() != 0 || recv_expected.size() != 0) begin
      fail($sformatf(
           "aged: %0d completions marked aged wait for the drain",
           send_expected.size() + recv_expected.size()
           ));
    end
    wait_drained("aged marked");
    fresh_tags_only = 1'b0;
  endtask

  task automatic wait_drained(input string name);
    drain_frozen = 1'b0;
    wait (send_left == 0 && recv_left == 0 && !retx_cq_cmp_valid && !resp_cq_cmp_valid);
    wait (send_expected.size() == 0 && recv_expected.size() == 0 && drained == arrivals);
    repeat (20) @(negedge clk);
    if (send_expected.size() != 0 || recv_expected.size() != 0) begin
      fail($sformatf("%s: CQEs missing", name));
    end
    if (stale_seen != stale_expected) begin
      fail($sformatf(
           "%s: %0d stale completions counted, %0d expected", name, stale_seen, stale_expected));
    end
    $display("%s: %0d CQEs written, %0d stale completions dropped", name, cqes_seen, stale_seen);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    last_progress = 0;
    send_left = 0;
    recv_left = 0;
    stale_expected = 0;
    stale_seen = 0;
    cqes_seen = 0;
    window_cqes = 0;
    taken_count = 0;
    watch_report = 1'b0;
    watch_taken = 1'b0;
    drain_frozen = 1'b0;
    only_passed_tags = 1'b0;
    qps_used = Qps;
    fresh_tags_only = 1'b0;
    retx_cq_cmp_valid = 1'b0;
    resp_cq_cmp_valid = 1'b0;
    retx_cq_cmp = '0;
    resp_cq_cmp = '0;
    retx_cq_cmp_aged = 1'b0;
    resp_cq_cmp_aged = 1'b0;
    qpc_cq_cfg_valid = 1'b0;
    qpc_cq_cfg = '0;
    dma_wr_cq_req_ready = 1'b0;
    arrivals = 64'hFFF0;
    drained = 64'hFFF0;
    rx_cq_drain_next = tag_t'(drained);
    rx_cq_arrival_next = tag_t'(arrivals);
    send_percent = 0;
    recv_percent = 0;
    out_percent = 100;
    drain_percent = 50;
    stale_percent = 0;
    fail_percent = 0;
    foreach (qps[index]) qps[index].gen = 8'(index * 17);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (cq_qpc_init_done);
    last_progress = cycle;
    $display("init sweep done at cycle %0d", cycle);

    // Create every QP, and check that a state change is taken at once
    foreach (qps[index]) reset_qp(index);
    send_cfg(CFG_STATE, 0);
    $display("setup: %0d QPs with rings", Qps);

    // Hold completions behind a frozen drain
    drain_frozen = 1'b1;
    fresh_tags_only = 1'b1;
    send_percent = 100;
    recv_percent = 100;
    send_left = 10;
    recv_left = 10;
    repeat (300) @(negedge clk);
    last_progress = cycle;
    if (cqes_seen != 0) fail($sformatf("frozen drain: %0d CQEs left early", cqes_seen));
    $display("frozen drain: no CQE left in 300 cycles");
    drain_percent = 20;
    wait_drained("frozen drain");
    fresh_tags_only = 1'b0;

    // Random traffic with backpressure, failures, stale generations and ring wraps
    send_percent = 60;
    recv_percent = 60;
    out_percent = 60;
    drain_percent = 70;
    stale_percent = 5;
    fail_percent = 10;
    send_left = COMPLETIONS / 2;
    recv_left = COMPLETIONS / 2;
    wait_drained("random");

    // Reset some QPs between bursts; their counts and bases start again
    for (int round = 0; round < 4; round++) begin
      for (int index = round; index < Qps; index += 4) reset_qp(index);
      send_left = COMPLETIONS / 8;
      recv_left = COMPLETIONS / 8;
      wait_drained($sformatf("reset round %0d", round));
    end

    // A row reset arrives while CQEs are stalled on the write port
    phase_reset_stalled();

    // Completions wait behind stalled CQE writes while the tags go round
    phase_aged();

    // Rate with both producers streaming and the write port always ready
    stale_percent = 0;
    fail_percent = 0;
    out_percent = 100;
    drain_percent = 100;
    send_percent = 100;
    recv_percent = 100;
    only_passed_tags = 1'b1;
    window_cqes = 0;
    send_left = 1000;
    recv_left = 1000;
    wait_drained("rate");
    $display("rate: %0d CQEs in %0d cycles, %0.3f per cycle", window_cqes,
             window_last - window_first + 1,
             real'(window_cqes) / real'(window_last - window_first + 1));
    if (window_cqes * 100 < (window_last - window_first + 1) * RATE_MIN_PERCENT) begin
      fail("rate below target");
    end

    if (errors == 0) begin
      $display("PASS cq: %0d CQEs in %0d cycles", cqes_seen, cycle);
      $finish;
    end else begin
      $display("FAIL cq: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
