// Read response engine unit testbench

module tb
  import rcz_pkg::*;
#(
    parameter int NUM_QP = 64,
    parameter int JOBS = 400,
    // Checked response descriptors per 100 cycles for back-to-back one-packet Reads
    parameter int RATE_MIN_PERCENT = 90
);

  localparam int Qps = 4;
  localparam int FirstQpn = 2;
  localparam int CountW = 16;
  localparam int WatchdogCycles = 5000;
  localparam int MaxErrors = 20;
  // Response frames the engine may have handed out and not yet seen reported
  localparam int OutstandingMax = 127;

  // One job the test offered, with what it must produce
  typedef struct {
    read_job_t         job;
    tx_rsp_desc_t      descs[$];
    dma_rd_req_t       reads[$];
    int                desc_next;
    int                read_next;
    int                restart;
    int                handed;
    int                replays;
    bit                slot_known;
    job_t              slot;
    bit                stop_allowed;
    int                reports_seen;
    int                error_frames;
    bit                tag_passed_seen;
    logic [CountW-1:0] issued_at_pass;
    bit                reset_marked;
    bit                reset_silent;
    bit                intake_marked;
  } exp_job_t;

  typedef struct {
    longint    due;
    job_t      slot;
    qpn_t      qpn;
    gen_t      gen;
    int        job_index;
    int        packet;
    int        pass;
    wire_psn_t psn;
    bit        payload;
    bit        error;
    bit        watched;
  } report_t;

  logic                        clk;
  logic                        rst_n;
  logic                        rresp_qpc_init_done;
  logic                        resp_rresp_job_valid;
  logic                        rresp_resp_job_ready;
  read_job_t                   resp_rresp_job;
  logic                        resp_rresp_job_aged;
  logic                        resp_rresp_job_reset;
  tag_t                        rx_rresp_drain_next;
  tag_t                        rx_rresp_arrival_next;
  logic           [CountW-1:0] dma_wr_fence_issued;
  logic           [CountW-1:0] dma_wr_fence_responded;
  logic                        qpc_rresp_cfg_valid;
  logic                        rresp_qpc_cfg_ready;
  logic                        rresp_qpc_tx_busy;
  qp_cfg_t                     qpc_rresp_cfg;
  logic                        rresp_dma_rd_req_valid;
  logic                        dma_rd_rresp_req_ready;
  dma_rd_req_t                 rresp_dma_rd_req;
  logic                        rresp_build_rsp_valid;
  logic                        build_rresp_rsp_ready;
  tx_rsp_desc_t                rresp_build_rsp;
  logic                        build_rresp_done_valid;
  qpn_t                        build_rresp_done_qpn;
  gen_t                        build_rresp_done_gen;
  job_t                        build_rresp_done_job;
  logic                        build_rresp_done_replay;
  wire_psn_t                   build_rresp_done_psn;
  logic                        build_rresp_error_valid;
  qpn_t                        build_rresp_error_qpn;
  gen_t                        build_rresp_error_gen;
  logic                        build_rresp_error_hold;
  logic                        done_offered;
  logic                        rresp_resp_done_valid;
  logic                        resp_rresp_done_ready;
  read_job_done_t              rresp_resp_done;
  logic                        rresp_qpc_err_valid;
  logic                        qpc_rresp_err_ready;
  qp_err_t                     rresp_qpc_err;

  rcz_rresp #(
      .NUM_QP(NUM_QP)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rresp_qpc_init_done    (rresp_qpc_init_done),
      .resp_rresp_job_valid   (resp_rresp_job_valid),
      .rresp_resp_job_ready   (rresp_resp_job_ready),
      .resp_rresp_job         (resp_rresp_job),
      .resp_rresp_job_aged    (resp_rresp_job_aged),
      .resp_rresp_job_reset   (resp_rresp_job_reset),
      .rx_rresp_drain_next    (rx_rresp_drain_next),
      .rx_rresp_arrival_next  (rx_rresp_arrival_next),
      .dma_wr_fence_issued    (dma_wr_fence_issued),
      .dma_wr_fence_responded (dma_wr_fence_responded),
      .qpc_rresp_cfg_valid    (qpc_rresp_cfg_valid),
      .rresp_qpc_cfg_ready    (rresp_qpc_cfg_ready),
      .rresp_qpc_tx_busy      (rresp_qpc_tx_busy),
      .qpc_rresp_cfg          (qpc_rresp_cfg),
      .rresp_dma_rd_req_valid (rresp_dma_rd_req_valid),
      .dma_rd_rresp_req_ready (dma_rd_rresp_req_ready),
      .rresp_dma_rd_req       (rresp_dma_rd_req),
      .rresp_build_rsp_valid  (rresp_build_rsp_valid),
      .build_rresp_rsp_ready  (build_rresp_rsp_ready),
      .rresp_build_rsp        (rresp_build_rsp),
      .build_rresp_done_valid (build_rresp_done_valid),
      .build_rresp_done_qpn   (build_rresp_done_qpn),
      .build_rresp_done_gen   (build_rresp_done_gen),
      .build_rresp_done_job   (build_rresp_done_job),
      .build_rresp_done_replay(build_rresp_done_replay),
      .build_rresp_done_psn   (build_rresp_done_psn),
      .build_rresp_error_valid(build_rresp_error_valid),
      .build_rresp_error_qpn  (build_rresp_error_qpn),
      .build_rresp_error_gen  (build_rresp_error_gen),
      .build_rresp_error_hold (build_rresp_error_hold),
      .rresp_resp_done_valid  (rresp_resp_done_valid),
      .resp_rresp_done_ready  (resp_rresp_done_ready),
      .rresp_resp_done        (rresp_resp_done),
      .rresp_qpc_err_valid    (rresp_qpc_err_valid),
      .qpc_rresp_err_ready    (qpc_rresp_err_ready),
      .rresp_qpc_err          (rresp_qpc_err)
  );

  // Knobs
  int             job_percent;
  int             build_percent;
  int             read_percent;
  int             done_percent;
  int             drain_percent;
  int             write_percent;
  int             respond_percent;
  int             hold_percent;
  int             report_min;
  int             report_max;
  int             jobs_left;
  int             max_length;
  int             fixed_length;
  int             qps_used;
  bit             drain_frozen;
  bit             fence_frozen;

  // Model
  gen_t           qp_gen            [Qps];
  exp_job_t       jobs              [int];
  int             jobs_offered;
  int             jobs_retired;
  int             desc_job;
  int             read_job;
  report_t        reports           [  $];
  longint         report_last_due;
  int             error_percent;
  bit             error_hold;
  int             error_frames      [int];
  int             error_jobs        [int];
  int             qp_errors_seen    [int];
  int             qp_errors_total;
  int             errors;
  longint         cycle;
  longint         last_progress;
  longint         window_first;
  longint         window_last;
  longint         window_descs;
  int             stops_seen;
  bit             qp_quiet          [Qps];
  int             cfg_wait;
  // A command's stop is watched from its take until the engine's report falls
  bit             stop_watch        [Qps];
  longint         stop_taken;
  longint         stop_busy_cycles;
  int             stops_reported;
  int             idle_busy;
  int             other_descs;
  int             outstanding_max;

  // Frames cut by an underrun: each starts a replay from the cut frame of every frame handed out
  // since, and a cut of a frame handed out before that replay began starts none
  int             cut_percent;
  int             stale_cut_percent;
  int             cut_job;
  int             cut_packet;
  int             pass_now;
  bit             rewind_pending;
  int             rewind_job;
  int             rewind_packet;
  int             read_rewind_job   [  $];
  int             read_rewind_packet[  $];
  int             cuts_made;
  int             stale_cuts;
  int             replays_seen;

  // Jobs that a row reset of their QP found in the engine. Each sends no done report, and none
  // once the QP's stop report has fallen since.
  int             reset_loud        [  $];
  int             jobs_reset_marked;
  int             jobs_reset_retired;

  // Sampled at the rising edge
  bit             s_job_fire;
  bit             s_rsp_fire;
  tx_rsp_desc_t   s_rsp;
  bit             s_read_fire;
  dma_rd_req_t    s_read;
  bit             s_done_fire;
  bit             s_done_valid;
  read_job_done_t s_done;
  bit             s_err_fire;
  qp_err_t        s_err;
  bit             s_cfg_fire;
  bit             s_cfg_wait;
  bit             s_busy;
  bit             s_rsp_valid;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("FAIL rresp: stopped after %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  // -------------------------------------------------------------------------
  // Expected packets of a job
  // -------------------------------------------------------------------------

  function automatic int pmtu_bytes(input pmtu_e pmtu);
    return 256 << (int'(pmtu) - 1);
  endfunction

  task automatic plan_job(inout exp_job_t entry);
    int           size;
    int           packets;
    longint       offset;
    int           length;
    tx_rsp_desc_t desc;
    dma_rd_req_t  read;
    size = pmtu_bytes(entry.job.pmtu);
    packets = entry.job.length == 0 ? 1 : (int'(entry.job.length) + size - 1) / size;
    for (int packet = 0; packet < packets; packet++) begin
      offset = longint'(packet) * size;
      length = int'(entry.job.length) - int'(offset);
      if (length > size) length = size;
      desc = '0;
      desc.qpn = entry.job.qpn;
      desc.gen = entry.job.gen;
      if (packets == 1) desc.opcode = OP_READ_RESP_ONLY;
      else if (packet == 0) desc.opcode = OP_READ_RESP_FIRST;
      else if (packet == packets - 1) desc.opcode = OP_READ_RESP_LAST;
      else desc.opcode = OP_READ_RESP_MIDDLE;
      desc.psn = entry.job.first_psn + wire_psn_t'(packet);
      desc.syndrome = {3'b000, entry.job.credit};
      desc.msn = entry.job.msn;
      desc.payload_length = pkt_len_t'(length);
      desc.payload_offset = 6'(entry.job.host_addr + 64'(offset));
      desc.job_last = packet == packets - 1;
      entry.descs.push_back(desc);
      if (length > 0) begin
        read.addr = entry.job.host_addr + 64'(offset);
        read.length = pkt_len_t'(length);
        read.tag = '0;
        entry.reads.push_back(read);
      end
    end
  endtask

  task automatic offer_job(input int index, input int length, input pmtu_e pmtu, input bit stale,
                           input bit marked = 1'b0);
    exp_job_t entry;
    entry.job.qpn = qpn_t'(FirstQpn + index);
    entry.job.gen = stale ? qp_gen[index] - 8'd1 : qp_gen[index];
    entry.job.tag = rx_rresp_arrival_next;
    rx_rresp_arrival_next = rx_rresp_arrival_next + 1'b1;
    entry.job.first_psn = wire_psn_t'($urandom);
    if ($urandom_range(0, 9) == 0) entry.job.first_psn = 24'hFFFFFF - 24'($urandom_range(0, 3));
    entry.job.host_addr = {1'b0, 31'($urandom), 32'($urandom)};
    if ($urandom_range(0, 3) == 0)
      entry.job.host_addr[12:0] = 13'h1FFF - 13'($urandom_range(0, 80));
    entry.job.length = len_t'(length);
    entry.job.pmtu = pmtu;
    entry.job.msn = msn_t'($urandom);
    entry.job.credit = 5'($urandom);
    entry.desc_next = 0;
    entry.read_next = 0;
    entry.restart = 0;
    entry.handed = 0;
    entry.replays = 0;
    entry.slot_known = 1'b0;
    entry.slot = '0;
    entry.stop_allowed = stale || marked;
    entry.reports_seen = 0;
    entry.error_frames = 0;
    entry.tag_passed_seen = 1'b0;
    entry.issued_at_pass = '0;
    entry.reset_marked = marked;
    entry.reset_silent = marked;
    entry.intake_marked = marked;
    plan_job(entry);
    jobs[jobs_offered] = entry;
    resp_rresp_job = entry.job;
    resp_rresp_job_reset = marked;
    resp_rresp_job_valid = 1'b1;
    jobs_offered++;
  endtask

  task automatic offer_random_job();
    int    length;
    int    pick;
    pmtu_e pmtu;
    pick = $urandom_range(0, 99);
    if (fixed_length >= 0) length = fixed_length;
    else if (pick < 10) length = 0;
    else if (pick < 50) length = $urandom_range(1, 256);
    else if (pick < 85) length = $urandom_range(257, 8192);
    else length = $urandom_range(8193, max_length);
    pmtu = fixed_length >= 0 ? PMTU_1024 : pmtu_e'($urandom_range(1, 5));
    offer_job($urandom_range(0, qps_used - 1), length, pmtu, 1'b0);
  endtask

  // -------------------------------------------------------------------------
  // Checks of what leaves
  // -------------------------------------------------------------------------

  // A job's responses may start only after its tag passed and the writes before it answered
  task automatic check_release(input int index);
    if (!jobs[index].tag_passed_seen) begin
      fail($sformatf("job %0d responds before the drain passed its tag", index));
    end else if (CountW'(dma_wr_fence_responded - jobs[index].issued_at_pass) >= 16'h8000) begin
      fail($sformatf("job %0d responds before its write fence", index));
    end
  endtask

  // Walk from a job's packet to the descriptor the engine may hand out next: that packet, or a
  // later job's first when a stopped or stale job sends no more. A job sent again from packet
  // restart opens with First, or Only at its last packet.
  function automatic bit match_desc(input int start, input int packet, input int restart,
                                    output int index, output tx_rsp_desc_t expected);
    int next;
    index = start;
    next = packet;
    expected = '0;
    forever begin
      if (!jobs.exists(index)) return 1'b0;
      if (next < jobs[index].descs.size()) begin
        expected = jobs[index].descs[next];
        if (index == start && next == restart && next > 0) begin
          expected.opcode = expected.job_last ? OP_READ_RESP_ONLY : OP_READ_RESP_FIRST;
        end
        expected.job = s_rsp.job;
        if (s_rsp == expected) return 1'b1;
        if (!jobs[index].stop_allowed) return 1'b0;
      end
      index++;
      next = 0;
    end
  endfunction

  // Start the tracked replay: the cut job again from the cut packet, later jobs from their first
  task automatic start_replay();
    for (int index = rewind_job; index < jobs_offered; index++) begin
      jobs[index].desc_next = index == rewind_job ? rewind_packet : 0;
      jobs[index].restart   = jobs[index].desc_next;
    end
    jobs[rewind_job].replays++;
    pass_now++;
    rewind_pending = 1'b0;
    replays_seen++;
  endtask

  // Descriptors come in job order; a stopped or stale job leaves a prefix of its packets. After a
  // cut the descriptors already queued go on in the old order until the replay begins.
  task automatic check_rsp();
    int           index;
    int           replay_index;
    tx_rsp_desc_t expected;
    tx_rsp_desc_t replay_expected;
    bit           matched;
    matched = 1'b0;
    index   = desc_job;
    if (jobs.exists(desc_job)) begin
      matched =
          match_desc(desc_job, jobs[desc_job].desc_next, jobs[desc_job].restart, index, expected);
    end
    if (!matched && rewind_pending && match_desc(
            rewind_job, rewind_packet, rewind_packet, replay_index, replay_expected
        )) begin
      start_replay();
      index = replay_index;
      expected = replay_expected;
    end
    if (!jobs.exists(index)) begin
      fail("response descriptor with no job");
      return;
    end
    if (index < jobs_retired && !jobs[index].reset_marked) begin
      fail($sformatf("job %0d hands out a response after it was done", index));
    end
    if (jobs[index].reset_silent) begin
      fail($sformatf("job %0d hands out a response after a row reset of qpn %0d", index, s_rsp.qpn
           ));
    end
    if (qp_quiet[int'(s_rsp.qpn)-FirstQpn]) begin
      fail($sformatf("response of qpn %0d after its stop was taken", s_rsp.qpn));
    end
    if (!jobs[index].slot_known) begin
      check_release(index);
      jobs[index].slot_known = 1'b1;
      jobs[index].slot = s_rsp.job;
    end else if (s_rsp.job != jobs[index].slot) begin
      fail($sformatf("job %0d changed its job number", index));
    end
    if (s_rsp != expected) begin
      fail($sformatf(
           "job %0d packet %0d: op %h psn %h len %0d off %0d last %0b syn %h msn %h, expected op %h psn %h len %0d off %0d last %0b syn %h msn %h",
           index,
           jobs[index].desc_next,
           s_rsp.opcode,
           s_rsp.psn,
           s_rsp.payload_length,
           s_rsp.payload_offset,
           s_rsp.job_last,
           s_rsp.syndrome,
           s_rsp.msn,
           expected.opcode,
           expected.psn,
           expected.payload_length,
           expected.payload_offset,
           expected.job_last,
           expected.syndrome,
           expected.msn
           ));
    end
    jobs[index].desc_next++;
    jobs[index].handed++;
    desc_job = index;
    if (s_rsp.job_last) desc_job = index + 1;

    // The builder reports every response frame, in order
    begin
      longint due;
      due = cycle + longint'($urandom_range(report_min, report_max));
      if (due < report_last_due) due = report_last_due;
      report_last_due = due;
      reports.push_back(report_t
'{
                            due: due,
                            slot: s_rsp.job,
                            qpn: s_rsp.qpn,
                            gen: s_rsp.gen,
                            job_index: index,
                            packet: jobs[index].desc_next - 1,
                            pass: pass_now,
                            psn: s_rsp.psn,
                            payload: s_rsp.payload_length != '0,
                            error: $urandom_range(0, 99) < error_percent,
                            watched: stop_watch[int'(s_rsp.qpn)-FirstQpn]
                        });
    end
    if (reports.size() > outstanding_max) outstanding_max = reports.size();
    if (reports.size() > OutstandingMax) begin
      fail($sformatf("%0d response frames outstanding", reports.size()));
    end
    if (s_busy && s_rsp.qpn != qpc_rresp_cfg.qpn) other_descs++;
    if (window_descs == 0) window_first = cycle;
    window_last = cycle;
    window_descs++;
    last_progress = cycle;
  endtask

  // Walk from a job's read to the read the engine may issue next, as for descriptors
  function automatic bit match_read(input int start, input int read, output int index);
    int next;
    index = start;
    next  = read;
    forever begin
      if (!jobs.exists(index)) return 1'b0;
      if (next < jobs[index].reads.size()) begin
        if (jobs[index].reads[next].addr == s_read.addr &&
            jobs[index].reads[next].length == s_read.length) begin
          return 1'b1;
        end
        if (!jobs[index].stop_allowed) return 1'b0;
      end
      index++;
      next = 0;
    end
  endfunction

  // Reads follow the descriptors, so each replay's reads begin after the reads queued before it
  task automatic check_read();
    int index;
    int replay_index;
    bit matched;
    matched = 1'b0;
    index   = read_job;
    if (jobs.exists(read_job)) matched = match_read(read_job, jobs[read_job].read_next, index);
    if (!matched && read_rewind_job.size() != 0 && match_read(
            read_rewind_job[0], read_rewind_packet[0], replay_index
        )) begin
      for (int job = read_rewind_job[0]; job < jobs_offered; job++) begin
        jobs[job].read_next = job == read_rewind_job[0] ? read_rewind_packet[0] : 0;
      end
      void'(read_rewind_job.pop_front());
      void'(read_rewind_packet.pop_front());
      index = replay_index;
    end
    if (!jobs.exists(index) || jobs[index].read_next >= jobs[index].reads.size()) begin
      fail("payload read with no job");
      return;
    end
    if (jobs[index].intake_marked) begin
      fail($sformatf("job %0d came in with a reset mark and reads its payload", index));
    end
    if (s_read.addr != jobs[index].reads[jobs[index].read_next].addr ||
        s_read.length != jobs[index].reads[jobs[index].read_next].length) begin
      fail($sformatf(
           "job %0d read %0d: %h length %0d, expected %h length %0d",
           index,
           jobs[index].read_next,
           s_read.addr,
           s_read.length,
           jobs[index].reads[jobs[index].read_next].addr,
           jobs[index].reads[jobs[index].read_next].length
           ));
    end
    jobs[index].read_next++;
    read_job = index;
  endtask

  // A job that a row reset of its QP found in the engine retires without a done report, in
  // order. Passing one at the head is only safe once its frames are reported, or once a later
  // job's done report shows that the engine retired it.
  task automatic skip_reset_jobs(input bit before_done);
    while (jobs.exists(
        jobs_retired
    ) && jobs_retired < jobs_offered && jobs[jobs_retired].reset_marked &&
        (before_done || jobs[jobs_retired].reports_seen == jobs[jobs_retired].handed)) begin
      if (jobs[jobs_retired].desc_next != jobs[jobs_retired].descs.size()) stops_seen++;
      jobs_retired++;
      jobs_reset_retired++;
      last_progress = cycle;
    end
  endtask

  // Mark every job of the QP that the engine has taken and not retired, but for one whose done
  // report was already offered
  task automatic mark_reset_jobs(input qpn_t qpn);
    int taken;
    int offered;
    taken   = jobs_offered;
    offered = -1;
    if (resp_rresp_job_valid && !s_job_fire) taken--;
    if (s_done_valid) begin
      for (int index = jobs_retired; index < taken && offered < 0; index++) begin
        if (!jobs[index].reset_marked) offered = index;
      end
    end
    for (int index = jobs_retired; index < taken; index++) begin
      if (jobs[index].job.qpn != qpn || index == offered || jobs[index].reset_marked) continue;
      jobs[index].reset_marked = 1'b1;
      jobs[index].stop_allowed = 1'b1;
      reset_loud.push_back(index);
      jobs_reset_marked++;
      if (jobs[index].error_frames != 0) begin
        error_jobs[error_key(jobs[index].job.qpn, jobs[index].job.gen)]--;
      end
    end
  endtask

  // Jobs retire in order, each once the builder has reported every frame it handed out
  task automatic check_done();
    exp_job_t entry;
    skip_reset_jobs(1'b1);
    if (!jobs.exists(jobs_retired)) begin
      fail("job done with no job outstanding");
      return;
    end
    entry = jobs[jobs_retired];
    if (s_done.qpn != entry.job.qpn || s_done.gen != entry.job.gen) begin
      fail($sformatf(
           "job %0d done for qpn %0d gen %0d, expected qpn %0d gen %0d",
           jobs_retired,
           s_done.qpn,
           s_done.gen,
           entry.job.qpn,
           entry.job.gen
           ));
    end
    if (entry.reports_seen != entry.handed) begin
      fail($sformatf(
           "job %0d done with %0d of its %0d frames reported",
           jobs_retired,
           entry.reports_seen,
           entry.handed
           ));
    end
    if (rewind_pending && rewind_job <= jobs_retired && !entry.stop_allowed) begin
      fail($sformatf(
           "job %0d done before the frames from the cut of job %0d packet %0d were sent again",
           jobs_retired,
           rewind_job,
           rewind_packet
           ));
    end
    if (entry.desc_next != entry.descs.size()) begin
      if (!entry.stop_allowed) fail($sformatf("job %0d done with packets missing", jobs_retired));
      stops_seen++;
    end
    jobs_retired++;
    last_progress = cycle;
  endtask

  // -------------------------------------------------------------------------
  // Per-cycle model
  // -------------------------------------------------------------------------

  always @(posedge clk) begin
    s_job_fire = resp_rresp_job_valid && rresp_resp_job_ready;
    s_rsp_fire = rresp_build_rsp_valid && build_rresp_rsp_ready;
    s_rsp = rresp_build_rsp;
    s_read_fire = rresp_dma_rd_req_valid && dma_rd_rresp_req_ready;
    s_read = rresp_dma_rd_req;
    s_done_fire = rresp_resp_done_valid && resp_rresp_done_ready;
    s_done_valid = rresp_resp_done_valid;
    // No job is offered anew while the builder holds the retirement
    if (rst_n && rresp_resp_done_valid && build_rresp_error_hold && !done_offered)
      fail("a job was offered while the builder held the retirement");
    done_offered = rresp_resp_done_valid && !resp_rresp_done_ready;
    s_done = rresp_resp_done;
    s_err_fire = rresp_qpc_err_valid && qpc_rresp_err_ready;
    s_err = rresp_qpc_err;
    s_cfg_fire = qpc_rresp_cfg_valid && rresp_qpc_cfg_ready;
    s_cfg_wait = qpc_rresp_cfg_valid && !rresp_qpc_cfg_ready;
    s_busy = rresp_qpc_tx_busy;
    s_rsp_valid = rresp_build_rsp_valid;
  end

  // Responses go on in RTR, RTS and SQD, and in ERR unless a command made the change
  function automatic bit cfg_live(input qp_cfg_t cfg);
    return cfg.state == QPS_RTR || cfg.state == QPS_RTS || cfg.state == QPS_SQD ||
        (cfg.state == QPS_ERR && !cfg.by_command);
  endfunction

  // A command's change into ERR or RST, a row reset included, is reported
  function automatic bit cfg_reported(input qp_cfg_t cfg);
    return cfg.by_command && (cfg.kind == CFG_ROW_RESET ||
        (cfg.kind == CFG_STATE && (cfg.state == QPS_ERR || cfg.state == QPS_RST)));
  endfunction

  // Every change is taken at once. A command's stop watches the QP's frames handed out before
  // it, those still queued in the engine included, which the builder takes later.
  task automatic check_cfg_taken();
    int index;
    index = int'(qpc_rresp_cfg.qpn) - FirstQpn;
    if (cfg_wait != 0) begin
      fail($sformatf("change of qpn %0d waited %0d cycles", qpc_rresp_cfg.qpn, cfg_wait));
    end
    if (qpc_rresp_cfg.kind == CFG_ROW_RESET) mark_reset_jobs(qpc_rresp_cfg.qpn);
    if (cfg_live(qpc_rresp_cfg)) begin
      qp_quiet[index]   = 1'b0;
      stop_watch[index] = 1'b0;
    end else if (cfg_reported(qpc_rresp_cfg)) begin
      foreach (reports[position]) begin
        if (reports[position].qpn == qpc_rresp_cfg.qpn) reports[position].watched = 1'b1;
      end
      stop_watch[index] = 1'b1;
      stop_taken = cycle;
    end else if (!stop_watch[index]) begin
      qp_quiet[index] = 1'b1;
    end
    cfg_wait = 0;
  endtask

  // The report stays up while a watched frame is unreported, and falls once nothing is
  // outstanding. Once it falls, the stopped QPs send nothing until they are live again.
  task automatic check_report();
    int pending;
    if (s_busy) begin
      if (reports.size() == 0 && !s_rsp_valid) idle_busy++;
      else idle_busy = 0;
      if (idle_busy > 4) begin
        fail("stop reported with no frame outstanding");
        idle_busy = 0;
      end
      return;
    end
    idle_busy = 0;
    pending   = 0;
    foreach (reports[position]) begin
      if (reports[position].watched) pending++;
    end
    if (pending != 0) fail($sformatf("stop report fell with %0d watched frames unreported", pending));
    foreach (stop_watch[index]) begin
      if (stop_watch[index]) begin
        for (int position = reset_loud.size() - 1; position >= 0; position--) begin
          if (int'(jobs[reset_loud[position]].job.qpn) == FirstQpn + index) begin
            jobs[reset_loud[position]].reset_silent = 1'b1;
            reset_loud.delete(position);
          end
        end
        stop_watch[index] = 1'b0;
        qp_quiet[index] = 1'b1;
        stops_reported++;
        stop_busy_cycles = cycle - stop_taken;
      end
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      if (s_cfg_wait) cfg_wait++;
      check_report();
      if (s_cfg_fire) begin
        check_cfg_taken();
        qpc_rresp_cfg_valid = 1'b0;
      end
      if (s_rsp_fire) check_rsp();
      if (s_read_fire) check_read();
      if (s_done_fire) check_done();
      skip_reset_jobs(1'b0);
      if (s_err_fire) begin
        check_qp_error();
      end

      // Jobs
      if (s_job_fire) begin
        resp_rresp_job_valid = 1'b0;
        resp_rresp_job_reset = 1'b0;
      end
      if (!resp_rresp_job_valid && jobs_left > 0 && $urandom_range(0, 99) < job_percent) begin
        offer_random_job();
        jobs_left--;
      end

      // Builder: takes descriptors, reports sent jobs after a delay
      build_rresp_done_valid  = 1'b0;
      build_rresp_done_replay = 1'b0;
      build_rresp_error_valid = 1'b0;
      if (reports.size() != 0 && reports[0].due <= cycle) begin
        report_t report;
        report = reports.pop_front();
        build_rresp_done_valid = 1'b1;
        build_rresp_done_job = report.slot;
        build_rresp_done_qpn = report.qpn;
        build_rresp_done_gen = report.gen;
        build_rresp_done_psn = report.psn;
        jobs[report.job_index].reports_seen++;
        if (report.payload && !report.error) report_cut(report);
        if (report.error) begin
          build_rresp_error_valid = 1'b1;
          build_rresp_error_qpn   = report.qpn;
          build_rresp_error_gen   = report.gen;
          count_error_frame(report);
        end
      end
      build_rresp_rsp_ready = $urandom_range(0, 99) < build_percent;
      dma_rd_rresp_req_ready = $urandom_range(0, 99) < read_percent;
      resp_rresp_done_ready = $urandom_range(0, 99) < done_percent;
      build_rresp_error_hold = $urandom_range(0, 99) < hold_percent;
      qpc_rresp_err_ready = !error_hold && $urandom_range(0, 1);

      // Drain and write fence
      if (!drain_frozen && rx_rresp_drain_next != rx_rresp_arrival_next && $urandom_range(
              0, 99
          ) < drain_percent) begin
        rx_rresp_drain_next = rx_rresp_drain_next + 1'b1;
      end
      // A frozen fence always has a write outstanding
      if ($urandom_range(
              0, 99
          ) < write_percent ||
              (fence_frozen && dma_wr_fence_responded == dma_wr_fence_issued)) begin
        dma_wr_fence_issued = dma_wr_fence_issued + 1'b1;
      end
      if (!fence_frozen && dma_wr_fence_responded != dma_wr_fence_issued && $urandom_range(
              0, 99
          ) < respond_percent) begin
        dma_wr_fence_responded = dma_wr_fence_responded + 1'b1;
      end
      for (int index = jobs_retired; index < jobs_offered; index++) begin
        if (!jobs[index].tag_passed_seen && tag_passed(
                jobs[index].job.tag, rx_rresp_drain_next, rx_rresp_arrival_next
            )) begin
          jobs[index].tag_passed_seen = 1'b1;
          jobs[index].issued_at_pass  = dma_wr_fence_issued;
        end
      end
    end
    if (cycle - last_progress > WatchdogCycles) begin
      $display("FAIL rresp: no progress for %0d cycles", WatchdogCycles);
      $fatal(1, "watchdog");
    end
  end

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------

  function automatic int error_key(input qpn_t qpn, input gen_t gen);
    return (int'(qpn) << 8) | int'(gen);
  endfunction

  // Count a response frame reported with a payload read error
  function automatic void count_error_frame(input report_t report);
    int key;
    key = error_key(report.qpn, report.gen);
    if (!error_frames.exists(key)) begin
      error_frames[key] = 0;
      error_jobs[key] = 0;
      qp_errors_seen[key] = 0;
    end
    error_frames[key]++;
    if (jobs[report.job_index].error_frames == 0) error_jobs[key]++;
    jobs[report.job_index].error_frames++;
  endfunction

  // Cut a frame as an underrun would: a frame handed out since the last replay began starts a
  // replay, and any other cut must change nothing
  function automatic void report_cut(input report_t report);
    bit fresh;
    bit chosen;
    fresh  = report.pass == pass_now && !rewind_pending;
    chosen = cut_job == report.job_index && cut_packet == report.packet;
    if (fresh && (chosen || $urandom_range(0, 999) < cut_percent)) begin
      build_rresp_done_replay = 1'b1;
      rewind_pending = 1'b1;
      rewind_job = report.job_index;
      rewind_packet = report.packet;
      read_rewind_job.push_back(report.job_index);
      read_rewind_packet.push_back(report.packet);
      cuts_made++;
      if (chosen) cut_job = -1;
    end else if (!fresh && $urandom_range(0, 99) < stale_cut_percent) begin
      build_rresp_done_replay = 1'b1;
      stale_cuts++;
    end
  endfunction

  // A QP error follows at least one error frame of its QP and generation
  function automatic void check_qp_error();
    int key;
    key = error_key(s_err.qpn, s_err.gen);
    qp_errors_total++;
    if (s_err.cause != ERR_CAUSE_HOST_READ) begin
      fail($sformatf("QP error of qpn %0d with cause %0d", s_err.qpn, s_err.cause));
    end
    if (!error_frames.exists(key) || qp_errors_seen[key] >= error_frames[key]) begin
      fail($sformatf("QP error of qpn %0d gen %0d without an error frame", s_err.qpn, s_err.gen));
      return;
    end
    qp_errors_seen[key]++;
  endfunction

  // Once idle, every job with an error frame has raised a QP error
  task automatic check_error_totals(input string name);
    wait (!rresp_qpc_err_valid);
    foreach (error_jobs[key]) begin
      if (qp_errors_seen[key] < error_jobs[key]) begin
        fail($sformatf(
             "%s: qpn %0d gen %0d had %0d jobs with error frames but %0d QP errors",
             name,
             key >> 8,
             key & 255,
             error_jobs[key],
             qp_errors_seen[key]
             ));
      end
    end
  endtask

  // Send a command's change, or with by_command clear the change an error event made
  task automatic send_cfg(input cfg_kind_e kind, input int index, input qp_state_e state,
                          input bit by_command = 1'b1);
    qp_cfg_t cfg;
    cfg = '0;
    cfg.kind = kind;
    cfg.qpn = qpn_t'(FirstQpn + index);
    cfg.gen = qp_gen[index];
    cfg.state = state;
    cfg.by_command = by_command;
    @(negedge clk);
    qpc_rresp_cfg = cfg;
    qpc_rresp_cfg_valid = 1'b1;
    wait (!qpc_rresp_cfg_valid);
  endtask

  // Create a QP and bring it to RTS
  task automatic open_qp(input int index);
    qp_gen[index] = qp_gen[index] + 8'd1;
    send_cfg(CFG_ROW_RESET, index, QPS_RST);
    send_cfg(CFG_STATE, index, QPS_INIT);
    send_cfg(CFG_STATE, index, QPS_RTR);
    send_cfg(CFG_STATE, index, QPS_RTS);
  endtask

  task automatic wait_idle(input string name);
    wait (jobs_left == 0 && !resp_rresp_job_valid);
    wait (jobs_retired == jobs_offered && reports.size() == 0);
    repeat (10) @(negedge clk);
    check_error_totals(name);
    if (rewind_pending || read_rewind_job.size() != 0) begin
      fail($sformatf("%s: the frames from a cut were not sent again", name));
      rewind_pending = 1'b0;
      read_rewind_job.delete();
      read_rewind_packet.delete();
    end
    $display("%s: %0d jobs retired, %0d descriptors, %0d stopped", name, jobs_retired,
             window_descs, stops_seen);
  endtask

  task automatic offer_one(input int index, input int length, input pmtu_e pmtu, input bit stale,
                           input bit marked = 1'b0);
    @(negedge clk);
    offer_job(index, length, pmtu, stale, marked);
    wait (!resp_rresp_job_valid);
  endtask

  // Jobs with payload read errors go on retiring while the command engine holds its error port,
  // because the engine may be waiting for this very retirement through the drain
  task automatic retire_with_port_held();
    error_percent = 100;
    error_hold = 1'b1;
    fixed_length = 256;
    jobs_left = 8;
    wait (jobs_left == 0 && !resp_rresp_job_valid);
    last_progress = cycle;
    for (int wait_cycle = 0; wait_cycle < 3000 && jobs_retired != jobs_offered; wait_cycle++) begin
      @(negedge clk);
    end
    $display("read errors with the error port held: %0d of %0d jobs retired", jobs_retired,
             jobs_offered);
    if (jobs_retired != jobs_offered) begin
      fail("jobs with read errors stopped retiring while the error port was held");
    end
    last_progress = cycle;
    error_hold = 1'b0;
    error_percent = 0;
    wait_idle("read errors with every job retired");
    fixed_length = -1;
  endtask

  // Row resets of a QP while its jobs wait behind the builder's retirement hold, so many that the
  // generation comes round to the jobs' own: jobs with read errors that the command engine has
  // not taken, a job with every frame reported, and jobs that wait for a slot. None of them may
  // send a response, a done report or a QP error afterwards, the row reset's report must not
  // wait for the hold, and their slots must be freed for the new QP's job.
  task automatic reset_marks();
    localparam int ErrorJobs = 4;
    localparam int ErrorQueue = 2;
    localparam int Fillers = (1 << JOB_W) - ErrorJobs - 1;
    localparam int Resets = 256;
    int first;
    int waiting;
    int errors_before;
    int marked_before;
    int busy_cycles;
    int late_errors;
    int new_job;
    int retired_before;
    $display("reset marks: start at cycle %0d", cycle);
    hold_percent = 100;
    report_min = 2;
    report_max = 10;
    marked_before = jobs_reset_marked;
    retired_before = jobs_reset_retired;
    errors_before = qp_errors_total;

    // Jobs with read errors, two of them beyond the error queue
    error_hold = 1'b1;
    error_percent = 100;
    first = jobs_offered;
    for (int job = 0; job < ErrorJobs; job++) offer_one(1, 256, PMTU_256, 1'b0);
    wait (jobs[first+ErrorJobs-1].reports_seen == 1);
    error_percent = 0;

    // A zero-length job, then the other slots and four jobs waiting for one
    offer_one(1, 0, PMTU_256, 1'b0);
    wait (jobs[jobs_offered-1].reports_seen == 1);
    for (int job = 0; job < Fillers; job++) offer_one(2, 0, PMTU_256, 1'b0);
    waiting = jobs_offered;
    offer_one(1, 64, PMTU_256, 1'b0);
    offer_one(2, 0, PMTU_256, 1'b0);
    offer_one(1, 64, PMTU_256, 1'b0);
    offer_one(2, 0, PMTU_256, 1'b0);
    repeat (200) @(negedge clk);
    last_progress = cycle;
    if (jobs_retired != first || jobs[waiting].desc_next != 0 || jobs[waiting+2].desc_next != 0) begin
      fail("reset marks: test setup: the hold did not keep the jobs waiting");
    end

    // The first row reset is reported until the QP's frames are, not until the hold ends
    qp_gen[1] = qp_gen[1] + 8'd1;
    send_cfg(CFG_ROW_RESET, 1, QPS_RST);
    busy_cycles = 0;
    while (rresp_qpc_tx_busy && busy_cycles < 1000) begin
      @(negedge clk);
      busy_cycles++;
    end
    if (rresp_qpc_tx_busy)
      fail("reset marks: the row reset's report waits for the retirement hold");
    error_hold = 1'b0;
    repeat (20) @(negedge clk);
    for (int reset = 1; reset < Resets; reset++) begin
      qp_gen[1] = qp_gen[1] + 8'd1;
      send_cfg(CFG_ROW_RESET, 1, QPS_RST);
    end
    send_cfg(CFG_STATE, 1, QPS_INIT);
    send_cfg(CFG_STATE, 1, QPS_RTR);
    send_cfg(CFG_STATE, 1, QPS_RTS);
    last_progress = cycle;
    $display("reset marks: %0d row resets of qpn %0d done at cycle %0d, generation %0d again",
             Resets, FirstQpn + 1, cycle, qp_gen[1]);
    if (qp_gen[1] != jobs[first].job.gen)
      fail("reset marks: test setup: generation not come round");

    // A job of the new QP behind the old ones, then the hold ends
    new_job = jobs_offered;
    offer_one(1, 700, PMTU_256, 1'b0);
    hold_percent = 10;
    report_max   = 40;
    wait_idle("reset marks");
    late_errors = qp_errors_total - errors_before;
    $display("reset marks: %0d jobs marked, %0d retired without a done report, %0d QP errors",
             jobs_reset_marked - marked_before, jobs_reset_retired - retired_before, late_errors);
    if (jobs_reset_marked - marked_before != ErrorJobs + 3) begin
      fail("reset marks: test setup: the row reset did not find every job of the QP");
    end
    if (late_errors > ErrorQueue) begin
      fail($sformatf(
           "reset marks: %0d QP errors of jobs that a row reset found, at most %0d queued",
           late_errors,
           ErrorQueue
           ));
    end
    if (jobs[new_job].desc_next != jobs[new_job].descs.size() || jobs[new_job].reset_marked) begin
      fail("reset marks: the new QP's job did not send every response");
    end
  endtask

  // Jobs that come in with a reset mark, because a row reset of their QP reached the responder
  // while they waited there, send nothing, take no payload read and retire without a done
  // report, in order among unmarked jobs of the same QPs and generations
  task automatic intake_marks();
    localparam int Jobs = 40;
    int first;
    int marked;
    $display("intake marks: start at cycle %0d", cycle);
    first  = jobs_offered;
    marked = 0;
    for (int job = 0; job < Jobs; job++) begin
      bit mark;
      mark = $urandom_range(0, 2) == 0;
      if (mark) marked++;
      offer_one($urandom_range(1, 2), $urandom_range(0, 1) == 0 ? 0 : $urandom_range(1, 2000),
                pmtu_e'($urandom_range(1, 3)), 1'b0, mark);
    end
    wait_idle("intake marks");
    for (int job = first; job < first + Jobs; job++) begin
      if (jobs[job].intake_marked && jobs[job].desc_next != 0) begin
        fail($sformatf("intake marks: marked job %0d sent %0d responses", job, jobs[job].desc_next
             ));
      end
      if (!jobs[job].intake_marked && jobs[job].desc_next != jobs[job].descs.size()) begin
        fail($sformatf(
             "intake marks: job %0d sent %0d of %0d responses",
             job,
             jobs[job].desc_next,
             jobs[job].descs.size()
             ));
      end
    end
    $display("intake marks: %0d of %0d jobs came in marked", marked, Jobs);
    if (marked == 0 || marked == Jobs) fail("intake marks: test setup: no mix of marks");
  endtask

  task automatic finish_run();
    if (errors == 0) begin
      $display("PASS rresp: %0d jobs in %0d cycles", jobs_retired, cycle);
      $finish;
    end else begin
      $display("FAIL rresp: %0d errors", errors);
      $fatal(1, "errors");
    end
  endtask

  initial begin
    int stop_job;
    int cut_target;
    int reported_before;
    int taken_before;
    string only;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    jobs_offered = 0;
    jobs_retired = 0;
    desc_job = 0;
    read_job = 0;
    report_last_due = 0;
    window_descs = 0;
    stops_seen = 0;
    stops_reported = 0;
    stop_taken = 0;
    stop_busy_cycles = 0;
    idle_busy = 0;
    foreach (stop_watch[index]) stop_watch[index] = 1'b0;
    jobs_left = 0;
    qps_used = Qps;
    max_length = 20000;
    fixed_length = -1;
    drain_frozen = 1'b0;
    fence_frozen = 1'b0;
    resp_rresp_job_valid = 1'b0;
    resp_rresp_job = '0;
    resp_rresp_job_aged = 1'b0;
    resp_rresp_job_reset = 1'b0;
    rx_rresp_drain_next = 16'hFFF8;
    rx_rresp_arrival_next = 16'hFFF8;
    dma_wr_fence_issued = 16'hFFF0;
    dma_wr_fence_responded = 16'hFFF0;
    qpc_rresp_cfg_valid = 1'b0;
    qpc_rresp_cfg = '0;
    build_rresp_rsp_ready = 1'b0;
    build_rresp_done_valid = 1'b0;
    build_rresp_done_qpn = '0;
    build_rresp_done_gen = '0;
    build_rresp_done_job = '0;
    build_rresp_done_replay = 1'b0;
    build_rresp_done_psn = '0;
    build_rresp_error_valid = 1'b0;
    build_rresp_error_qpn = '0;
    build_rresp_error_gen = '0;
    build_rresp_error_hold = 1'b0;
    done_offered = 1'b0;
    dma_rd_rresp_req_ready = 1'b0;
    resp_rresp_done_ready = 1'b0;
    qpc_rresp_err_ready = 1'b0;
    error_percent = 0;
    error_hold = 1'b0;
    qp_errors_total = 0;
    cut_percent = 0;
    stale_cut_percent = 0;
    cut_job = -1;
    cut_packet = 0;
    pass_now = 0;
    rewind_pending = 1'b0;
    cuts_made = 0;
    stale_cuts = 0;
    replays_seen = 0;
    jobs_reset_marked = 0;
    jobs_reset_retired = 0;
    job_percent = 50;
    build_percent = 70;
    read_percent = 70;
    done_percent = 70;
    drain_percent = 50;
    write_percent = 30;
    respond_percent = 40;
    hold_percent = 10;
    report_min = 2;
    report_max = 40;
    foreach (qp_gen[index]) qp_gen[index] = 8'(index * 40);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (rresp_qpc_init_done);
    last_progress = cycle;
    foreach (qp_gen[index]) open_qp(index);
    $display("setup: %0d QPs in RTS at cycle %0d", Qps, cycle);

    // Run one case alone when asked
    if ($value$plusargs("phase=%s", only) && only == "retire_held") begin
      retire_with_port_held();
      finish_run();
    end
    if (only == "reset_marks") begin
      reset_marks();
      finish_run();
    end
    if (only == "intake_marks") begin
      intake_marks();
      finish_run();
    end

    // Hold jobs on the drain, then on the write fence
    drain_frozen = 1'b1;
    fence_frozen = 1'b1;
    for (int job = 0; job < 3; job++) offer_one(job, 1000, PMTU_512, 1'b0);
    repeat (200) @(negedge clk);
    if (window_descs != 0) fail("responses left before the drain passed the Reads");
    drain_frozen = 1'b0;
    repeat (200) @(negedge clk);
    if (window_descs != 0) fail("responses left before the write fence");
    $display("held: no response before the drain and the write fence");
    last_progress = cycle;
    fence_frozen  = 1'b0;
    wait_idle("held");

    // Random jobs with backpressure everywhere
    jobs_left = JOBS;
    wait_idle("random");

    // Frames cut by an underrun: each cut frame and every frame handed out after it is sent
    // again before its job is done, and a cut of a frame queued before that replay changes nothing
    cut_percent = 40;
    stale_cut_percent = 30;
    jobs_left = JOBS / 2;
    wait_idle("cuts");
    $display("cuts: %0d frames cut, %0d replays, %0d cuts of frames queued before a replay",
             cuts_made, replays_seen, stale_cuts);
    if (cuts_made < 10 || stale_cuts == 0) fail("cuts not exercised");
    if (replays_seen != cuts_made) fail("a cut was not replayed");

    // The same with reports far behind, so a cut finds up to the count range's half outstanding
    cuts_made = 0;
    replays_seen = 0;
    stale_cuts = 0;
    report_min = 300;
    report_max = 300;
    build_percent = 100;
    read_percent = 100;
    outstanding_max = 0;
    fixed_length = 8 * 1024;
    jobs_left = 30;
    wait_idle("cuts with slow reports");
    $display("cuts with slow reports: %0d frames cut, %0d replays, %0d outstanding at most",
             cuts_made, replays_seen, outstanding_max);
    if (cuts_made < 2 || outstanding_max < OutstandingMax - 8) begin
      fail("cuts with slow reports not exercised");
    end
    fixed_length = -1;
    report_min = 2;
    report_max = 40;
    build_percent = 70;
    read_percent = 70;
    cut_percent = 0;
    stale_cut_percent = 0;

    // The first response of a four-packet Read is cut while a job of another QP and a later one
    // of the same QP wait behind it. All three are sent again whole, the Read from its first PSN.
    cuts_made = 0;
    replays_seen = 0;
    offer_one(1, 4 * 4096, PMTU_4096, 1'b0);
    cut_target = jobs_offered - 1;
    cut_job = cut_target;
    cut_packet = 0;
    offer_one(2, 300, PMTU_256, 1'b0);
    offer_one(1, 2 * 4096, PMTU_4096, 1'b0);
    wait_idle("cut first response");
    $display("cut first response: %0d cut, %0d frames handed out for the Read's %0d packets",
             cuts_made, jobs[cut_target].handed, jobs[cut_target].descs.size());
    if (cuts_made != 1 || jobs[cut_target].replays != 1) begin
      fail("the first response of the Read was not sent again");
    end

    // A command's stop of a QP is reported until its frames are, and one of them is cut. The
    // replay sends nothing more of the stopped QP but the other QP's job again.
    cuts_made = 0;
    replays_seen = 0;
    stops_seen = 0;
    report_min = 150;
    report_max = 150;
    build_percent = 100;
    offer_one(1, 40 * 256, PMTU_256, 1'b0);
    stop_job = jobs_offered - 1;
    jobs[stop_job].stop_allowed = 1'b1;
    offer_one(2, 24 * 256, PMTU_256, 1'b0);
    wait (jobs[stop_job].desc_next >= 6);
    cut_job = stop_job;
    cut_packet = 2;
    send_cfg(CFG_STATE, 1, QPS_ERR);
    report_min = 2;
    report_max = 40;
    build_percent = 70;
    wait_idle("cut while a stop waits");
    $display(
        "cut while a stop waits: reported for %0d cycles, %0d of %0d packets of the stopped job out, %0d frames for the other job's %0d",
        stop_busy_cycles, jobs[stop_job].handed, jobs[stop_job].descs.size(), jobs[stop_job+1].handed,
        jobs[stop_job+1].descs.size());
    if (cuts_made != 1 || replays_seen != 1) fail("the cut while a stop waited was not replayed");
    if (stops_seen != 1) fail("the job of the QP in ERR was not stopped");
    if (jobs[stop_job+1].handed <= jobs[stop_job+1].descs.size()) begin
      fail("the other QP's job was not sent again");
    end
    open_qp(1);

    // Stop a long job in mid-stream with a change into ERR
    build_percent = 5;
    offer_one(1, 64 * 256, PMTU_256, 1'b0);
    stop_job = jobs_offered - 1;
    jobs[stop_job].stop_allowed = 1'b1;
    offer_one(1, 512, PMTU_256, 1'b0);
    jobs[jobs_offered-1].stop_allowed = 1'b1;
    offer_one(2, 300, PMTU_256, 1'b0);
    wait (jobs[stop_job].desc_next >= 3);
    send_cfg(CFG_STATE, 1, QPS_ERR);
    build_percent = 70;
    wait_idle("stop on ERR");
    if (stops_seen < 2) fail("jobs of the QP in ERR were not stopped");

    // A row reset retires the old generation's jobs without responses
    stops_seen = 0;
    qp_gen[1]  = qp_gen[1] + 8'd1;
    send_cfg(CFG_ROW_RESET, 1, QPS_RST);
    offer_one(1, 700, PMTU_256, 1'b1);
    send_cfg(CFG_STATE, 1, QPS_RTR);
    offer_one(1, 700, PMTU_256, 1'b1);
    offer_one(1, 700, PMTU_256, 1'b0);
    wait_idle("row reset");
    if (stops_seen != 2)
      fail($sformatf("%0d stale jobs retired without responses, expected 2", stops_seen));

    // A change into ERR in the cycle a waiting job is judged, and in the cycle after
    stops_seen = 0;
    for (int variant = 0; variant < 2; variant++) begin
      fence_frozen = 1'b1;
      offer_one(0, 300, PMTU_256, 1'b0);
      jobs[jobs_offered-1].stop_allowed = 1'b1;
      repeat (50) @(negedge clk);
      if (jobs[jobs_offered-1].desc_next != 0) fail("job passed a frozen write fence");
      if (variant == 0) begin
        @(negedge clk);
        qpc_rresp_cfg = '{
            kind: CFG_STATE,
            qpn: qpn_t'(FirstQpn),
            gen: qp_gen[0],
            state: QPS_ERR,
            by_command: 1'b1,
            default: '0
        };
        qpc_rresp_cfg_valid = 1'b1;
        dma_wr_fence_responded = dma_wr_fence_issued;
        wait (!qpc_rresp_cfg_valid);
      end else begin
        send_cfg(CFG_STATE, 0, QPS_ERR);
        dma_wr_fence_responded = dma_wr_fence_issued;
      end
      fence_frozen = 1'b0;
      wait_idle($sformatf("judged with a change, variant %0d", variant));
      open_qp(0);
    end
    if (stops_seen != 2)
      fail($sformatf("%0d jobs stopped by a change in the judging cycle", stops_seen));

    // A change into ERR made by an error event is taken at once and stops no job: the job in
    // mid-stream, the one queued behind it and one that arrives after the change send every
    // response
    stops_seen = 0;
    build_percent = 5;
    offer_one(1, 24 * 256, PMTU_256, 1'b0);
    stop_job = jobs_offered - 1;
    offer_one(1, 700, PMTU_256, 1'b0);
    offer_one(2, 300, PMTU_256, 1'b0);
    wait (jobs[stop_job].desc_next >= 3);
    send_cfg(CFG_STATE, 1, QPS_ERR, 1'b0);
    offer_one(1, 1000, PMTU_512, 1'b0);
    build_percent = 70;
    wait_idle("error's change into ERR");
    if (stops_seen != 0) fail("a job of a QP that an error moved to ERR was stopped");
    open_qp(1);

    // The same change in the cycle a waiting job is judged, and in the cycle after
    for (int variant = 0; variant < 2; variant++) begin
      fence_frozen = 1'b1;
      offer_one(0, 300, PMTU_256, 1'b0);
      repeat (50) @(negedge clk);
      if (jobs[jobs_offered-1].desc_next != 0) fail("job passed a frozen write fence");
      if (variant == 0) begin
        @(negedge clk);
        qpc_rresp_cfg = '{
            kind: CFG_STATE,
            qpn: qpn_t'(FirstQpn),
            gen: qp_gen[0],
            state: QPS_ERR,
            by_command: 1'b0,
            default: '0
        };
        qpc_rresp_cfg_valid = 1'b1;
        dma_wr_fence_responded = dma_wr_fence_issued;
        wait (!qpc_rresp_cfg_valid);
      end else begin
        send_cfg(CFG_STATE, 0, QPS_ERR, 1'b0);
        dma_wr_fence_responded = dma_wr_fence_issued;
      end
      fence_frozen = 1'b0;
      wait_idle($sformatf("judged with an error's change, variant %0d", variant));
      open_qp(0);
    end
    if (stops_seen != 0) fail("a job judged with an error's change into ERR was stopped");

    // Payload read errors on a job that an error's change into ERR let go on, while the command
    // engine holds its error port. The job sends every response, a command's change of another
    // QP is taken before the job ends, and the QP error follows once the port opens.
    stops_seen = 0;
    build_percent = 5;
    offer_one(1, 24 * 256, PMTU_256, 1'b0);
    stop_job = jobs_offered - 1;
    offer_one(1, 700, PMTU_256, 1'b0);
    wait (jobs[stop_job].desc_next >= 3);
    send_cfg(CFG_STATE, 1, QPS_ERR, 1'b0);
    error_hold = 1'b1;
    error_percent = 100;
    wait (jobs[stop_job].desc_next >= 5);
    error_percent = 0;
    wait (jobs[stop_job].error_frames > 0);
    send_cfg(CFG_STATE, 2, QPS_ERR);
    $display(
        "another QP's change with an error held: taken with %0d of %0d packets out",
        jobs[stop_job].desc_next, jobs[stop_job].descs.size());
    if (jobs[stop_job].desc_next >= jobs[stop_job].descs.size()) begin
      fail("another QP's change waited for the job with an error held");
    end
    wait (jobs[stop_job].desc_next >= 12);
    error_hold = 1'b0;
    build_percent = 70;
    wait_idle("read errors after an error's change into ERR");
    if (stops_seen != 0) fail("a job with read errors after an error's change was stopped");
    open_qp(1);
    open_qp(2);

    // A command's change from ERR into ERR still stops the jobs that an error's change let go on
    stops_seen = 0;
    build_percent = 5;
    offer_one(1, 40 * 256, PMTU_256, 1'b0);
    stop_job = jobs_offered - 1;
    jobs[stop_job].stop_allowed = 1'b1;
    offer_one(1, 512, PMTU_256, 1'b0);
    jobs[jobs_offered-1].stop_allowed = 1'b1;
    wait (jobs[stop_job].desc_next >= 2);
    send_cfg(CFG_STATE, 1, QPS_ERR, 1'b0);
    wait (jobs[stop_job].desc_next >= 5);
    send_cfg(CFG_STATE, 1, QPS_ERR);
    build_percent = 70;
    wait_idle("command's change after an error's");
    if (stops_seen != 2) fail("a command's change into ERR did not stop both jobs");
    open_qp(1);

    // A change into ERR is taken at once and reported until the QP's frames already in the
    // builder are, while another QP's job goes on
    stops_seen = 0;
    report_min = 150;
    report_max = 150;
    build_percent = 100;
    offer_one(1, 40 * 256, PMTU_256, 1'b0);
    stop_job = jobs_offered - 1;
    jobs[stop_job].stop_allowed = 1'b1;
    offer_one(2, 24 * 256, PMTU_256, 1'b0);
    wait (jobs[stop_job].desc_next >= 4);
    other_descs = 0;
    reported_before = stops_reported;
    send_cfg(CFG_STATE, 1, QPS_ERR);
    wait (stops_reported != reported_before);
    $display(
        "stop in the builder: reported for %0d cycles, %0d packets of the QP out, %0d of another QP meanwhile",
        stop_busy_cycles, jobs[stop_job].desc_next, other_descs);
    if (stop_busy_cycles < 100) fail("the change into ERR was not reported until the builder's reports");
    if (other_descs == 0) fail("no other QP's response went out while the stop was reported");
    report_min = 2;
    report_max = 40;
    wait_idle("stop in the builder");
    if (stops_seen != 1) fail("the job of the QP in ERR was not stopped");
    open_qp(1);

    // A row reset is reported until the QP's descriptors still queued in the engine, which the
    // builder takes only after the stop arrives, are reported
    stops_seen = 0;
    offer_one(3, 20 * 256, PMTU_256, 1'b0);
    stop_job = jobs_offered - 1;
    jobs[stop_job].stop_allowed = 1'b1;
    wait (jobs[stop_job].desc_next >= 2);
    build_percent = 0;
    repeat (20) @(negedge clk);
    taken_before = jobs[stop_job].desc_next;
    reported_before = stops_reported;
    qp_gen[3] = qp_gen[3] + 8'd1;
    send_cfg(CFG_ROW_RESET, 3, QPS_RST);
    repeat (100) @(negedge clk);
    if (stops_reported != reported_before || !rresp_qpc_tx_busy) begin
      fail("row reset report fell with descriptors of the QP still queued");
    end
    build_percent = 100;
    wait (stops_reported != reported_before);
    $display("stop in the queue: reported for %0d cycles, %0d packets of the QP taken after it",
             stop_busy_cycles, jobs[stop_job].desc_next - taken_before);
    if (jobs[stop_job].desc_next == taken_before) fail("test setup: no descriptor was queued");
    wait_idle("stop in the queue");
    if (stops_seen != 1) fail("the job of the reset QP was not stopped");
    send_cfg(CFG_STATE, 3, QPS_INIT);
    send_cfg(CFG_STATE, 3, QPS_RTR);
    send_cfg(CFG_STATE, 3, QPS_RTS);

    // Reports far behind: the engine keeps at most the count range's half outstanding
    report_min = 400;
    report_max = 400;
    build_percent = 100;
    read_percent = 100;
    outstanding_max = 0;
    fixed_length = 8 * 1024;
    jobs_left = 60;
    wait_idle("slow reports");
    fixed_length = -1;
    report_min = 2;
    report_max = 40;
    build_percent = 70;
    read_percent = 70;
    $display("slow reports: at most %0d frames outstanding", outstanding_max);
    if (outstanding_max < OutstandingMax - 8) fail("slow reports did not reach the frame limit");

    // Payload read errors: every job with an error frame raises a QP error, also while the
    // command engine holds its port far longer than the error queue is deep
    error_percent = 25;
    error_hold = 1'b1;
    fixed_length = 4 * 1024;
    jobs_left = 24;
    wait (jobs_left == 0 && !resp_rresp_job_valid);
    repeat (1500) @(negedge clk);
    last_progress = cycle;
    error_hold = 1'b0;
    wait_idle("read errors with the error port held");
    $display("read errors: %0d keys, %0d QP errors", error_jobs.size(), qp_errors_total);
    if (error_jobs.size() < 3) fail("fewer than three QPs had error frames");
    fixed_length = -1;
    jobs_left = 60;
    error_percent = 5;
    wait_idle("read errors");
    error_percent = 0;

    reset_marks();
    intake_marks();

    // Back-to-back one-packet Reads with nothing holding them. The builder raises its hold only
    // after a cut, and a hold at random would cap retirement, and with it the rate, near 0.9.
    hold_percent = 0;
    build_percent = 100;
    read_percent = 100;
    done_percent = 100;
    drain_percent = 100;
    write_percent = 0;
    respond_percent = 100;
    report_min = 20;
    report_max = 20;
    job_percent = 100;
    window_descs = 0;
    fixed_length = 64;
    jobs_left = 200;
    wait_idle("small reads");
    $display("small reads: %0d descriptors in %0d cycles, %0.3f per cycle", window_descs,
             window_last - window_first + 1,
             real'(window_descs) / real'(window_last - window_first + 1));
    if (window_descs * 100 < (window_last - window_first + 1) * RATE_MIN_PERCENT) begin
      fail("small reads below the rate target");
    end

    finish_run();
  end

endmodule
