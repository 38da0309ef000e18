// Receive path unit testbench

module tb;
  import rcz_pkg::*;

  // verilator lint_off BLKSEQ
  // The scoreboard updates its own state in place at the clock edge, and only ports use <=.

  parameter int NUM_QP = NUM_QP_DEFAULT;

  localparam int BYTE_W = 8;
  localparam int TIMEOUT_CYCLES = 4_000_000;
  localparam int QUIET_LIMIT = 200_000;
  localparam int REPORTED_ERRORS = 40;
  localparam int HEADER_BUDGET = 6;
  localparam int DRAIN_BUDGET = 3;
  localparam int EXC_FIFO_BEATS = 66;
  localparam int QPN_LIMIT = 4096;

  // Outcome codes and frame sets as the generator writes them
  localparam int DropMac = 0;
  localparam int DropBuf = 1;
  localparam int DropCsum = 2;
  localparam int DropIcrc = 3;
  localparam int DropState = 4;
  localparam int Exception = 5;
  localparam int Responder = 6;
  localparam int Tracker = 7;
  localparam int Outcomes = 8;

  localparam int SetMix = 0;
  localparam int SetMin = 1;
  localparam int SetExcMax = 2;
  localparam int SetExcFill = 3;
  localparam int SetBig = 4;
  localparam int SetLatency = 5;
  localparam int SetReset = 6;

  typedef struct {
    int tag;
    disp_kind_e kind;
    addr_t addr;
    qpn_t qpn;
    gen_t gen;
    longint due;
  } pending_t;

  typedef struct {
    int frame;
    int index;
    int offset;
    int length;
    bit last;
  } beat_expect_t;

  // Ports
  logic                            clk;
  logic                            rst_n;
  logic                            mac_rx_tvalid;
  logic                            mac_rx_tready;
  data_t                           mac_rx_tdata;
  keep_t                           mac_rx_tkeep;
  logic                            mac_rx_tlast;
  logic                            mac_rx_tuser;
  global_cfg_t                     cfg;
  logic                            init_busy;
  logic                            state_read;
  qpn_t                            state_qpn;
  rx_state_t                       state_data;
  logic                            resp_hdr_valid;
  logic                            resp_hdr_ready;
  rx_req_hdr_t                     resp_hdr;
  logic                            retx_hdr_valid;
  logic                            retx_hdr_ready;
  rx_rsp_hdr_t                     retx_hdr;
  logic                            resp_disp_valid;
  logic                            resp_disp_ready;
  disposition_t                    resp_disp;
  logic                            retx_disp_valid;
  logic                            retx_disp_ready;
  disposition_t                    retx_disp;
  logic                            wr_req_valid;
  logic                            wr_req_ready;
  dma_wr_req_t                     wr_req;
  logic                            wr_beat_valid;
  logic                            wr_beat_ready;
  dma_wr_beat_t                    wr_beat;
  logic                            exc_tvalid;
  logic                            exc_tready;
  data_t                           exc_tdata;
  keep_t                           exc_tkeep;
  logic                            exc_tlast;
  logic         [             3:0] exc_tuser;
  tag_t                            arrival_next;
  tag_t                            drain_next;
  logic         [NUM_COUNTERS-1:0] counts;

  // Frames from the generator
  int                              f_bytes                 [           $];
  bit                              f_tuser                 [           $];
  int                              f_set                   [           $];
  int                              f_outcome               [           $];
  int                              f_reason                [           $];
  logic         [             7:0] f_opcode                [           $];
  logic         [            23:0] f_qpn                   [           $];
  logic         [             7:0] f_gen                   [           $];
  logic         [            23:0] f_psn                   [           $];
  bit                              f_ack                   [           $];
  logic         [            63:0] f_va                    [           $];
  logic         [            31:0] f_rkey                  [           $];
  logic         [            31:0] f_rlen                  [           $];
  logic         [             7:0] f_syndrome              [           $];
  logic         [            23:0] f_msn                   [           $];
  int                              f_plen                  [           $];
  int                              f_pstart                [           $];
  int                              f_beat0                 [           $];
  data_t                           beat_store              [           $];
  rx_state_t                       state_table             [   QPN_LIMIT];

  // Test controls
  int                              hdr_ready_percent;
  int                              disp_delay_max;
  int                              write_percent;
  int                              wr_req_ready_percent;
  int                              wr_beat_ready_percent;
  int                              exc_ready_percent;
  bit                              exc_hold_low;
  int                              drive_frame;

  // Scoreboard
  longint                          cycle;
  int                              errors;
  int                              tb_arrival;
  int                              tb_write_ptr;
  int                              tag_frame               [int];
  longint                          tag_end_cycle           [int];
  int                              disp_known              [int];
  disp_kind_e                      disp_kind               [int];
  addr_t                           disp_addr               [int];
  qpn_t                            disp_qpn                [int];
  gen_t                            disp_gen                [int];
  bit                              write_seen              [int];
  longint                          disp_cycle              [int];
  int                              resp_expect             [           $];
  int                              retx_expect             [           $];
  pending_t                        resp_pending            [           $];
  pending_t                        retx_pending            [           $];
  beat_expect_t                    beat_expect             [           $];
  int                              exc_expect              [           $];
  data_t                           exc_beats               [           $];
  keep_t                           exc_keeps               [           $];
  int                              exc_delivered           [           $];
  int                              exc_skipped;
  int                              sent_frames;
  int                              sent_outcomes           [    Outcomes];
  int                              counted                 [NUM_COUNTERS];
  int                              stall_cycles;
  int                              write_collisions;
  longint                          drain_first_cycle;
  longint                          drain_last_cycle;
  int                              hdr_latency_min;
  int                              hdr_latency_max;
  int                              hdr_latency_count;
  int                              drain_latency_write_max;
  int                              drain_latency_other_max;
  int                              drain_latency_count;
  longint                          phase_start;
  bit                              resp_head_new;
  bit                              retx_head_new;
  bit                              reset_seen;

  rcz_rx #(
      .NUM_QP(NUM_QP)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mac_rx_tvalid       (mac_rx_tvalid),
      .mac_rx_tready       (mac_rx_tready),
      .mac_rx_tdata        (mac_rx_tdata),
      .mac_rx_tkeep        (mac_rx_tkeep),
      .mac_rx_tlast        (mac_rx_tlast),
      .mac_rx_tuser        (mac_rx_tuser),
      .csr_all_cfg         (cfg),
      .qpc_rx_init_busy    (init_busy),
      .rx_qpc_state_read   (state_read),
      .rx_qpc_state_qpn    (state_qpn),
      .qpc_rx_state        (state_data),
      .rx_resp_req_valid   (resp_hdr_valid),
      .resp_rx_req_ready   (resp_hdr_ready),
      .rx_resp_req         (resp_hdr),
      .rx_retx_hdr_valid   (retx_hdr_valid),
      .retx_rx_hdr_ready   (retx_hdr_ready),
      .rx_retx_hdr         (retx_hdr),
      .resp_rx_disp_valid  (resp_disp_valid),
      .rx_resp_disp_ready  (resp_disp_ready),
      .resp_rx_disp        (resp_disp),
      .retx_rx_disp_valid  (retx_disp_valid),
      .rx_retx_disp_ready  (retx_disp_ready),
      .retx_rx_disp        (retx_disp),
      .rx_dma_wr_req_valid (wr_req_valid),
      .dma_wr_rx_req_ready (wr_req_ready),
      .rx_dma_wr_req       (wr_req),
      .rx_dma_wr_beat_valid(wr_beat_valid),
      .dma_wr_rx_beat_ready(wr_beat_ready),
      .rx_dma_wr_beat      (wr_beat),
      .exc_tvalid          (exc_tvalid),
      .exc_tready          (exc_tready),
      .exc_tdata           (exc_tdata),
      .exc_tkeep           (exc_tkeep),
      .exc_tlast           (exc_tlast),
      .exc_tuser           (exc_tuser),
      .rx_all_arrival_next (arrival_next),
      .rx_all_drain_next   (drain_next),
      .rx_csr_count        (counts)
  );

  // Generate clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "tb: FAIL, time-out after %0d cycles", TIMEOUT_CYCLES);
  end

  function automatic void report_error(input string message);
    errors++;
    if (errors <= REPORTED_ERRORS) begin
      $display("tb: ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic data_t random_beat();
    data_t value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic logic [7:0] frame_byte(input int frame, input int index);
    return beat_store[f_beat0[frame]+index/BEAT_BYTES][(index%BEAT_BYTES)*BYTE_W+:BYTE_W];
  endfunction

  function automatic int frame_beats(input int frame);
    return (f_bytes[frame] + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic keep_t keep_of(input int bytes);
    return bytes >= BEAT_BYTES ? '1 : (KEEP_W'(1) << bytes) - 1'b1;
  endfunction

  function automatic bit is_tagged(input int outcome);
    return outcome != DropMac && outcome != DropBuf;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Read frames and the state table written by the model
  task automatic load_frames(input string path);
    int file;
    int count;
    int entries;
    qpn_t qpn;
    logic allocated;
    logic [2:0] state;
    gen_t gen;
    logic [31:0] local_ip;
    logic [15:0] pkey;
    int num_qp;
    int bytes;
    int tuser;
    int set;
    int outcome;
    int reason;
    logic [7:0] opcode;
    logic [23:0] frame_qpn;
    logic [7:0] frame_gen;
    logic [23:0] psn;
    int ack;
    logic [63:0] va;
    logic [31:0] rkey;
    logic [31:0] rlen;
    logic [7:0] syndrome;
    logic [23:0] msn;
    int plen;
    int pstart;
    data_t beat;

    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "tb: FAIL, cannot open %s (run model.py first)", path);
    end
    if ($fscanf(file, "%d %h %h", num_qp, local_ip, pkey) != 3 || num_qp != NUM_QP) begin
      $fatal(1, "tb: FAIL, %s is not for NUM_QP %0d", path, NUM_QP);
    end
    cfg = '0;
    cfg.local_ip = local_ip;
    cfg.pkey = pkey;
    for (int index = 0; index < QPN_LIMIT; index++) begin
      state_table[index] = '{allocated: 1'b0, state: QPS_RST, gen: '0};
    end
    void'($fscanf(file, "%d", entries));
    for (int index = 0; index < entries; index++) begin
      if ($fscanf(file, "%d %d %d %d", qpn, allocated, state, gen) != 4) begin
        $fatal(1, "tb: FAIL, state entry %0d of %s is malformed", index, path);
      end
      state_table[qpn] = '{allocated: allocated, state: qp_state_e'(state), gen: gen};
    end
    if ($fscanf(file, "%d", count) != 1 || count <= 0) begin
      $fatal(1, "tb: FAIL, no frame count in %s", path);
    end
    for (int frame = 0; frame < count; frame++) begin
      if ($fscanf(
              file,
              "%d %d %d %d %d %h %h %h %h %d %h %h %h %h %h %d %d",
              bytes,
              tuser,
              set,
              outcome,
              reason,
              opcode,
              frame_qpn,
              frame_gen,
              psn,
              ack,
              va,
              rkey,
              rlen,
              syndrome,
              msn,
              plen,
              pstart
          ) != 17) begin
        $fatal(1, "tb: FAIL, frame %0d of %s is malformed", frame, path);
      end
      f_bytes.push_back(bytes);
      f_tuser.push_back(tuser != 0);
      f_set.push_back(set);
      f_outcome.push_back(outcome);
      f_reason.push_back(reason);
      f_opcode.push_back(opcode);
      f_qpn.push_back(frame_qpn);
      f_gen.push_back(frame_gen);
      f_psn.push_back(psn);
      f_ack.push_back(ack != 0);
      f_va.push_back(va);
      f_rkey.push_back(rkey);
      f_rlen.push_back(rlen);
      f_syndrome.push_back(syndrome);
      f_msn.push_back(msn);
      f_plen.push_back(plen);
      f_pstart.push_back(pstart);
      f_beat0.push_back(beat_store.size());
      for (int index = 0; index < (bytes + BEAT_BYTES - 1) / BEAT_BYTES; index++) begin
        if ($fscanf(file, "%h", beat) != 1) begin
          $fatal(1, "tb: FAIL, frame %0d of %s is cut short", frame, path);
        end
        beat_store.push_back(beat);
      end
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // MAC receive driver
  // ---------------------------------------------------------------------------

  // Drivers change inputs at the falling edge, so every simulator samples them alike
  task automatic drive_idle();
    mac_rx_tvalid = 1'b0;
    mac_rx_tdata  = random_beat();
    mac_rx_tkeep  = {$urandom(), $urandom()};
    mac_rx_tlast  = 1'($urandom_range(1));
    mac_rx_tuser  = 1'($urandom_range(1));
    @(negedge clk);
  endtask

  // Present one frame
  // A beat moves on the rising edge after a falling edge that saw tready high.
  task automatic send_frame(input int frame, input int gaps);
    int beats;
    int remaining;
    keep_t keep;
    data_t data;
    data_t noise;
    bit taken;

    beats = frame_beats(frame);
    for (int index = 0; index < beats; index++) begin
      while (chance(
          gaps
      )) begin
        drive_idle();
      end
      remaining = f_bytes[frame] - index * BEAT_BYTES;
      keep = keep_of(remaining);
      data = beat_store[f_beat0[frame]+index];
      noise = random_beat();
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (!keep[lane]) begin
          data[lane*BYTE_W+:BYTE_W] = noise[lane*BYTE_W+:BYTE_W];
        end
      end
      mac_rx_tvalid = 1'b1;
      mac_rx_tdata  = data;
      mac_rx_tkeep  = keep;
      mac_rx_tlast  = index == beats - 1;
      mac_rx_tuser  = index == beats - 1 ? f_tuser[frame] : 1'($urandom_range(1));
      drive_frame   = frame;
      forever begin
        taken = mac_rx_tready;
        @(negedge clk);
        if (taken) break;
      end
    end
    mac_rx_tvalid = 1'b0;
  endtask

  task automatic send_set(input int set, input int gaps);
    int sent;
    sent = 0;
    @(negedge clk);
    for (int frame = 0; frame < f_bytes.size(); frame++) begin
      if (f_set[frame] == set) begin
        send_frame(frame, gaps);
        sent++;
        if (sent % 500 == 0) begin
          $display("tb: %0d frames of set %0d sent, %0d errors", sent, set, errors);
        end
      end
    end
    drive_idle();
  endtask

  // ---------------------------------------------------------------------------
  // RX state table model, read latency 1
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (state_read) begin
      if ($isunknown(state_qpn) || int'(state_qpn) >= NUM_QP) begin
        report_error($sformatf("state table read of QPN %0h", state_qpn));
        state_data <= 'x;
      end else begin
        state_data <= state_table[state_qpn];
      end
    end else begin
      state_data <= 'x;
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  task automatic clear_scoreboard();
    tb_arrival   = 0;
    tb_write_ptr = 0;
    tag_frame.delete();
    tag_end_cycle.delete();
    disp_known.delete();
    disp_kind.delete();
    disp_addr.delete();
    disp_qpn.delete();
    disp_gen.delete();
    write_seen.delete();
    disp_cycle.delete();
    resp_expect.delete();
    retx_expect.delete();
    resp_pending.delete();
    retx_pending.delete();
    beat_expect.delete();
    exc_expect.delete();
    exc_beats.delete();
    exc_keeps.delete();
    exc_delivered.delete();
    clear_counts();
  endtask

  task automatic clear_counts();
    exc_skipped = 0;
    sent_frames = 0;
    stall_cycles = 0;
    write_collisions = 0;
    drain_first_cycle = -1;
    drain_last_cycle = -1;
    foreach (sent_outcomes[index]) sent_outcomes[index] = 0;
    foreach (counted[index]) counted[index] = 0;
    hdr_latency_min = 1 << 30;
    hdr_latency_max = 0;
    hdr_latency_count = 0;
    drain_latency_write_max = 0;
    drain_latency_other_max = 0;
    drain_latency_count = 0;
  endtask

  function automatic bit write_with_payload(input int tag);
    return disp_known.exists(tag) && disp_kind[tag] == DISP_WRITE && f_plen[tag_frame[tag]] != 0;
  endfunction

  // Record frames as they complete on the port
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (mac_rx_tvalid && !mac_rx_tready && !init_busy) begin
        stall_cycles <= stall_cycles + 1;
      end
      if (resp_disp_valid && resp_disp_ready && resp_disp.kind == DISP_WRITE && retx_disp_valid &&
          retx_disp_ready && retx_disp.kind == DISP_WRITE) begin
        write_collisions <= write_collisions + 1;
      end
      if (mac_rx_tvalid && mac_rx_tready && mac_rx_tlast) begin
        record_frame(drive_frame);
      end
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (counts[index]) begin
          counted[index] <= counted[index] + 1;
        end
      end
    end
  end

  function automatic void record_frame(input int frame);
    int tag;
    int outcome;
    outcome = f_outcome[frame];
    sent_frames++;
    sent_outcomes[outcome]++;
    if (!is_tagged(outcome)) begin
      return;
    end
    tag = tb_arrival;
    tb_arrival++;
    tag_frame[tag] = frame;
    tag_end_cycle[tag] = cycle;
    case (outcome)
      Responder: resp_expect.push_back(tag);
      Tracker:   retx_expect.push_back(tag);
      default: begin
        disp_known[tag] = 1;
        disp_kind[tag]  = DISP_DROP;
        disp_cycle[tag] = cycle;
        if (outcome == Exception) begin
          exc_expect.push_back(frame);
        end
      end
    endcase
  endfunction

  // Check a request header against the model
  function automatic void check_req_header(input rx_req_hdr_t header);
    int tag;
    int frame;
    if (resp_expect.size() == 0) begin
      report_error($sformatf("request header for tag %0d not expected", header.tag));
      return;
    end
    tag   = resp_expect.pop_front();
    frame = tag_frame[tag];
    if (header.tag != tag_t'(tag) || header.qpn != qpn_t'(f_qpn[frame]) ||
        header.gen != f_gen[frame] || header.opcode != f_opcode[frame] ||
        header.psn != f_psn[frame] || header.ack_req != f_ack[frame] ||
        header.reth_va != f_va[frame] || header.reth_rkey != f_rkey[frame] ||
        header.reth_length != f_rlen[frame] || header.payload_length != pkt_len_t'(f_plen[frame]) ||
        header.payload_offset != 6'(f_pstart[frame] % BEAT_BYTES)) begin
      report_error($sformatf(
                   {
                     "request header %p for frame %0d, expected tag %0d qpn %0h gen %0h ",
                     "opcode %0h psn %0h ack %0d va %0h rkey %0h length %0h payload %0d at %0d"
                   },
                   header,
                   frame,
                   tag,
                   f_qpn[frame],
                   f_gen[frame],
                   f_opcode[frame],
                   f_psn[frame],
                   f_ack[frame],
                   f_va[frame],
                   f_rkey[frame],
                   f_rlen[frame],
                   f_plen[frame],
                   f_pstart[frame]
                   ));
    end
  endfunction

  function automatic void check_rsp_header(input rx_rsp_hdr_t header);
    int tag;
    int frame;
    if (retx_expect.size() == 0) begin
      report_error($sformatf("response header for tag %0d not expected", header.tag));
      return;
    end
    tag   = retx_expect.pop_front();
    frame = tag_frame[tag];
    if (header.tag != tag_t'(tag) || header.qpn != qpn_t'(f_qpn[frame]) ||
        header.gen != f_gen[frame] || header.opcode != f_opcode[frame] ||
        header.psn != f_psn[frame] || header.syndrome != f_syndrome[frame] ||
        header.msn != f_msn[frame] || header.payload_length != pkt_len_t'(f_plen[frame]) ||
        header.payload_offset != 6'(f_pstart[frame] % BEAT_BYTES)) begin
      report_error($sformatf(
                   {
                     "response header %p for frame %0d, expected tag %0d qpn %0h ",
                     "gen %0h opcode %0h psn %0h syndrome %0h msn %0h payload %0d at %0d"
                   },
                   header,
                   frame,
                   tag,
                   f_qpn[frame],
                   f_gen[frame],
                   f_opcode[frame],
                   f_psn[frame],
                   f_syndrome[frame],
                   f_msn[frame],
                   f_plen[frame],
                   f_pstart[frame]
                   ));
    end
  endfunction

  // Choose a disposition for a taken header
  function automatic pending_t choose_disposition(input int tag, input qpn_t qpn, input gen_t gen);
    pending_t entry;
    int pick;
    pick = $urandom_range(99);
    entry.tag = tag;
    entry.kind = pick < write_percent ? DISP_WRITE :
        (pick < write_percent + (100 - write_percent) / 2 ? DISP_DROP : DISP_NO_PAYLOAD);
    entry.addr = {$urandom(), $urandom()};
    entry.qpn = qpn;
    entry.gen = gen;
    entry.due = cycle + longint'($urandom_range(disp_delay_max));
    return entry;
  endfunction

  function automatic void note_header_latency(input int tag);
    int latency;
    if (!tag_end_cycle.exists(tag)) begin
      return;
    end
    latency = int'(cycle - tag_end_cycle[tag]);
    hdr_latency_count++;
    if (latency < hdr_latency_min) hdr_latency_min = latency;
    if (latency > hdr_latency_max) hdr_latency_max = latency;
  endfunction

  function automatic void record_disposition(input disposition_t disposition);
    int tag;
    tag = tb_tag_of(disposition.tag);
    disp_known[tag] = 1;
    disp_kind[tag] = disposition.kind;
    disp_addr[tag] = disposition.addr;
    disp_qpn[tag] = disposition.qpn;
    disp_gen[tag] = disposition.gen;
    disp_cycle[tag] = cycle;
  endfunction

  // Map a 16-bit tag back to the running count
  function automatic int tb_tag_of(input tag_t tag);
    return tb_arrival - int'(tag_t'(tb_arrival[15:0] - tag));
  endfunction

  // Pick a due pending disposition at random
  function automatic int pick_due(ref pending_t pending[$]);
    int due[$];
    foreach (pending[index]) begin
      if (pending[index].due <= cycle) due.push_back(index);
    end
    if (due.size() == 0) return -1;
    return due[$urandom_range(due.size()-1)];
  endfunction

  // Responder model
  always @(posedge clk) begin
    int index;
    if (!rst_n) begin
      resp_hdr_ready  <= 1'b0;
      resp_disp_valid <= 1'b0;
      resp_head_new   <= 1'b1;
    end else begin
      if (resp_hdr_valid && resp_head_new) begin
        note_header_latency(tb_tag_of(resp_hdr.tag));
      end
      resp_head_new <= !resp_hdr_valid || resp_hdr_ready;
      if (resp_hdr_valid && resp_hdr_ready) begin
        check_req_header(resp_hdr);
        resp_pending.push_back(choose_disposition(
                               tb_tag_of(resp_hdr.tag), resp_hdr.qpn, resp_hdr.gen));
      end
      if (resp_disp_valid && resp_disp_ready) begin
        record_disposition(resp_disp);
      end
      if (!resp_disp_valid || resp_disp_ready) begin
        index = pick_due(resp_pending);
        if (index >= 0) begin
          resp_disp_valid <= 1'b1;
          resp_disp <= '{
              tag: tag_t'(resp_pending[index].tag),
              kind: resp_pending[index].kind,
              qpn: resp_pending[index].qpn,
              gen: resp_pending[index].gen,
              addr: resp_pending[index].addr
          };
          resp_pending.delete(index);
        end else begin
          resp_disp_valid <= 1'b0;
          resp_disp <= 'x;
        end
      end
      resp_hdr_ready <= chance(hdr_ready_percent);
    end
  end

  // Tracker model
  always @(posedge clk) begin
    int index;
    if (!rst_n) begin
      retx_hdr_ready  <= 1'b0;
      retx_disp_valid <= 1'b0;
      retx_head_new   <= 1'b1;
    end else begin
      if (retx_hdr_valid && retx_head_new) begin
        note_header_latency(tb_tag_of(retx_hdr.tag));
      end
      retx_head_new <= !retx_hdr_valid || retx_hdr_ready;
      if (retx_hdr_valid && retx_hdr_ready) begin
        check_rsp_header(retx_hdr);
        retx_pending.push_back(choose_disposition(
                               tb_tag_of(retx_hdr.tag), retx_hdr.qpn, retx_hdr.gen));
      end
      if (retx_disp_valid && retx_disp_ready) begin
        record_disposition(retx_disp);
      end
      if (!retx_disp_valid || retx_disp_ready) begin
        index = pick_due(retx_pending);
        if (index >= 0) begin
          retx_disp_valid <= 1'b1;
          retx_disp <= '{
              tag: tag_t'(retx_pending[index].tag),
              kind: retx_pending[index].kind,
              qpn: retx_pending[index].qpn,
              gen: retx_pending[index].gen,
              addr: retx_pending[index].addr
          };
          retx_pending.delete(index);
        end else begin
          retx_disp_valid <= 1'b0;
          retx_disp <= 'x;
        end
      end
      retx_hdr_ready <= chance(hdr_ready_percent);
    end
  end

  // Write DMA sink: requests drain in tag order, beats carry the payload bytes
  function automatic void check_request(input dma_wr_req_t request);
    int tag;
    int frame;
    int offset;
    int length;
    int beats;
    tag = tb_write_ptr;
    while (tag < tb_arrival && disp_known.exists(
        tag
    ) && !write_with_payload(
        tag
    )) begin
      tag++;
    end
    if (tag >= tb_arrival || !write_with_payload(tag)) begin
      report_error($sformatf(
                   "write request %p with no write disposition due (tag %0d)", request, tag));
      return;
    end
    tb_write_ptr = tag + 1;
    write_seen[tag] = 1;
    frame = tag_frame[tag];
    offset = f_pstart[frame] % BEAT_BYTES;
    length = f_plen[frame];
    if (drain_next != tag_t'(tag)) begin
      report_error($sformatf("write request for tag %0d while the drain tag is %0d", tag, drain_next
                   ));
    end
    if (request.kind != WR_KIND_PAYLOAD || request.addr != disp_addr[tag] ||
        request.qpn != disp_qpn[tag] || request.gen != disp_gen[tag] ||
        request.length != pkt_len_t'(length) || request.source_offset != 6'(offset)) begin
      report_error($sformatf(
                   {
                     "write request %p for tag %0d, expected ",
                     "address %0h qpn %0h gen %0h length %0d offset %0d"
                   },
                   request,
                   tag,
                   disp_addr[tag],
                   disp_qpn[tag],
                   disp_gen[tag],
                   length,
                   offset
                   ));
    end
    beats = (offset + length + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int index = 0; index < beats; index++) begin
      beat_expect.push_back('{frame: frame, index: index, offset: offset, length: length,
                            last: index == beats - 1});
    end
  endfunction

  function automatic void check_beat(input dma_wr_beat_t beat);
    beat_expect_t expect_beat;
    int position;
    if (beat_expect.size() == 0) begin
      report_error("write beat with no request");
      return;
    end
    expect_beat = beat_expect.pop_front();
    if (beat.last != expect_beat.last) begin
      report_error(
          $sformatf(
          "write beat %0d of frame %0d: last %b", expect_beat.index, expect_beat.frame, beat.last));
    end
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      position = expect_beat.index * BEAT_BYTES + lane - expect_beat.offset;
      if (position >= 0 && position < expect_beat.length &&
          beat.data[lane*BYTE_W+:BYTE_W] !==
          frame_byte(
              expect_beat.frame, f_pstart[expect_beat.frame] + position
          )) begin
        report_error($sformatf(
                     "write beat %0d of frame %0d: payload byte %0d is %0h, expected %0h",
                     expect_beat.index,
                     expect_beat.frame,
                     position,
                     beat.data[lane*BYTE_W+:BYTE_W],
                     frame_byte(
                         expect_beat.frame, f_pstart[expect_beat.frame] + position
                     )
                     ));
        break;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_beat_ready <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        check_request(wr_req);
      end
      if (wr_beat_valid && wr_beat_ready) begin
        check_beat(wr_beat);
      end
      wr_req_ready  <= chance(wr_req_ready_percent);
      wr_beat_ready <= chance(wr_beat_ready_percent);
    end
  end

  // Drain monitor: each passed tag had its disposition, and its write if it wrote
  always @(posedge clk) begin
    tag_t previous;
    int   tag;
    int   latency;
    if (rst_n) begin
      if (drain_next != previous) begin
        tag = tb_tag_of(previous);
        if (drain_first_cycle < 0) drain_first_cycle = cycle;
        drain_last_cycle = cycle;
        if (tag_t'(drain_next - previous) != 1) begin
          report_error($sformatf("drain tag jumped from %0d to %0d", previous, drain_next));
        end else if (!disp_known.exists(tag)) begin
          report_error($sformatf("tag %0d drained before its disposition", tag));
        end else begin
          if (write_with_payload(tag) && !write_seen.exists(tag)) begin
            report_error($sformatf("tag %0d drained without its write request", tag));
          end
          if (disp_cycle.exists(tag)) begin
            latency = int'(cycle - disp_cycle[tag]);
            drain_latency_count++;
            if (disp_kind[tag] == DISP_WRITE && f_plen[tag_frame[tag]] != 0) begin
              if (latency > drain_latency_write_max) drain_latency_write_max = latency;
            end else if (latency > drain_latency_other_max) begin
              drain_latency_other_max = latency;
            end
          end
        end
      end
      if (tag_t'(drain_next - previous) > tag_t'(arrival_next - previous)) begin
        report_error("drain tag passed the arrival tag");
      end
    end
    previous = drain_next;
  end

  // Exception stream sink
  function automatic void check_exception_frame();
    int frame;
    bit found;
    found = 0;
    while (exc_expect.size() != 0 && !found) begin
      frame = exc_expect.pop_front();
      if (exc_matches(frame)) begin
        found = 1;
        exc_delivered.push_back(frame);
      end else begin
        exc_skipped++;
      end
    end
    if (!found) begin
      report_error($sformatf(
                   "exception frame of %0d beats, reason %0d, matches no frame sent",
                   exc_beats.size(),
                   exc_tuser
                   ));
    end
    exc_beats.delete();
    exc_keeps.delete();
  endfunction

  function automatic bit exc_matches(input int frame);
    int beats;
    beats = frame_beats(frame);
    if (beats != exc_beats.size() || exc_tuser != 4'(f_reason[frame])) begin
      return 0;
    end
    for (int index = 0; index < beats; index++) begin
      if (exc_keeps[index] != keep_of(f_bytes[frame] - index * BEAT_BYTES)) begin
        return 0;
      end
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        if (exc_keeps[index][lane] && exc_beats[index][lane*BYTE_W+:BYTE_W] !== frame_byte(
                frame, index * BEAT_BYTES + lane
            )) begin
          return 0;
        end
      end
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      exc_tready <= 1'b0;
    end else begin
      if (exc_tvalid && exc_tready) begin
        exc_beats.push_back(exc_tdata);
        exc_keeps.push_back(exc_tkeep);
        if (exc_tlast) begin
          check_exception_frame();
        end
      end
      exc_tready <= !exc_hold_low && chance(exc_ready_percent);
    end
  end

  // Check ports stay closed in reset
  // The check starts one edge into the reset, because at time zero the reset is low without a
  // falling edge.
  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n && reset_seen) begin
      if (mac_rx_tready || resp_hdr_valid || retx_hdr_valid || resp_disp_ready ||
          retx_disp_ready || wr_req_valid || wr_beat_valid || exc_tvalid) begin
        report_error("a port is open in reset");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  function automatic bit quiet();
    return resp_expect.size() == 0 && retx_expect.size() == 0 && resp_pending.size() == 0 &&
        retx_pending.size() == 0 && !resp_disp_valid && !retx_disp_valid &&
        beat_expect.size() == 0 && !wr_req_valid && !wr_beat_valid && !exc_tvalid &&
        arrival_next == tag_t'(tb_arrival) && drain_next == arrival_next;
  endfunction

  task automatic wait_quiet(input string phase);
    int waited;
    waited = 0;
    repeat (16) @(posedge clk);
    while (!quiet() && waited < QUIET_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    @(negedge clk);
    if (!quiet()) begin
      report_error($sformatf(
                   {
                     "%s: not quiet, %0d/%0d headers, %0d/%0d ",
                     "dispositions, %0d beats owed, arrival %0d/%0d, drain %0d"
                   },
                   phase,
                   resp_expect.size(),
                   retx_expect.size(),
                   resp_pending.size(),
                   retx_pending.size(),
                   beat_expect.size(),
                   arrival_next,
                   tb_arrival,
                   drain_next
                   ));
    end
  endtask

  // Compare counters with the outcomes of the frames sent in this phase
  task automatic check_counters(input string phase, input bit drops_allowed);
    int exc_dropped;
    exc_dropped = exc_skipped + exc_expect.size();
    if (!drops_allowed && exc_dropped != 0) begin
      report_error($sformatf(
                   "%s: %0d exception frames dropped with exc_tready high", phase, exc_dropped));
    end
    check_count(phase, "RX_FRAMES", counted[CNT_RX_FRAMES], sent_frames);
    check_count(phase, "RX_MAC_BAD", counted[CNT_RX_MAC_BAD], sent_outcomes[DropMac]);
    check_count(phase, "RX_BUF_DROPS", counted[CNT_RX_BUF_DROPS], sent_outcomes[DropBuf]);
    check_count(phase, "RX_CSUM_DROPS", counted[CNT_RX_CSUM_DROPS], sent_outcomes[DropCsum]);
    check_count(phase, "RX_ICRC_DROPS", counted[CNT_RX_ICRC_DROPS], sent_outcomes[DropIcrc]);
    check_count(phase, "RX_STATE_DROPS", counted[CNT_RX_STATE_DROPS], sent_outcomes[DropState]);
    check_count(phase, "EXC_FRAMES", counted[CNT_EXC_FRAMES], exc_delivered.size());
    check_count(phase, "EXC_DROPS", counted[CNT_EXC_DROPS], exc_dropped);
    if (exc_delivered.size() + exc_dropped != sent_outcomes[Exception]) begin
      report_error($sformatf(
                   "%s: %0d exception frames sent, %0d delivered, %0d dropped",
                   phase,
                   sent_outcomes[Exception],
                   exc_delivered.size(),
                   exc_dropped
                   ));
    end
    $display("tb: %s: %0d frames (mac %0d, buf %0d, csum %0d, icrc %0d, state %0d, exc %0d,", phase,
             sent_frames, sent_outcomes[DropMac], sent_outcomes[DropBuf], sent_outcomes[DropCsum],
             sent_outcomes[DropIcrc], sent_outcomes[DropState], sent_outcomes[Exception]);
    $display("tb: %s: resp %0d, retx %0d), exceptions %0d delivered %0d dropped, %0d stalls",
             phase, sent_outcomes[Responder], sent_outcomes[Tracker], exc_delivered.size(),
             exc_dropped, stall_cycles);
  endtask

  task automatic check_count(input string phase, input string name, input int value,
                             input int expected);
    if (value != expected) begin
      report_error($sformatf("%s: counter %s is %0d, expected %0d", phase, name, value, expected));
    end
  endtask

  task automatic begin_phase(input string phase);
    exc_delivered.delete();
    exc_expect.delete();
    clear_counts();
    phase_start = cycle;
    $display("tb: phase %s", phase);
  endtask

  task automatic set_traffic(input int hdr_ready, input int delay, input int req_ready,
                             input int beat_ready, input int exc_ready);
    hdr_ready_percent = hdr_ready;
    disp_delay_max = delay;
    wr_req_ready_percent = req_ready;
    wr_beat_ready_percent = beat_ready;
    exc_ready_percent = exc_ready;
    exc_hold_low = 1'b0;
  endtask

  // Random mix of every frame kind with backpressure everywhere
  task automatic phase_mix(input string phase, input int gaps, input int ready, input int delay);
    begin_phase(phase);
    set_traffic(ready, delay, ready, ready, ready);
    send_set(SetMix, gaps);
    wait_quiet(phase);
    check_counters(phase, 1'b1);
  endtask

  // Back-to-back one-beat frames with every consumer ready: one frame per cycle
  task automatic phase_minimum();
    begin_phase("minimum frames back to back");
    set_traffic(100, 3, 100, 100, 100);
    write_percent = 60;
    send_set(SetMin, 0);
    wait_quiet("minimum frames");
    check_counters("minimum frames", 1'b0);
    $display("tb: minimum frames: %0d frames in %0d cycles, %0d stall cycles", sent_frames,
             cycle - phase_start, stall_cycles);
    $display(
        "tb: minimum frames: header latency %0d to %0d, %0d cycles with two write dispositions",
        hdr_latency_min, hdr_latency_max, write_collisions);
    if (write_collisions == 0) begin
      report_error("no cycle had write dispositions on both ports");
    end
    if (stall_cycles != 0) begin
      report_error($sformatf("minimum frames stalled %0d cycles", stall_cycles));
    end
    if (hdr_latency_max != HEADER_BUDGET || hdr_latency_min != HEADER_BUDGET) begin
      report_error(
          $sformatf(
          "header latency %0d to %0d, budget %0d", hdr_latency_min, hdr_latency_max, HEADER_BUDGET
          ));
    end
  endtask

  // One-beat requests back to back, writes and empty Sends mixed: the drain passes one per cycle
  task automatic phase_drain_rate();
    int frames;
    int span;
    begin_phase("drain rate");
    set_traffic(100, 0, 100, 100, 100);
    write_percent = 100;
    frames = 0;
    @(negedge clk);
    for (int frame = 0; frame < f_bytes.size(); frame++) begin
      if (f_set[frame] == SetMin && f_outcome[frame] == Responder) begin
        send_frame(frame, 0);
        frames++;
      end
    end
    drive_idle();
    wait_quiet("drain rate");
    check_counters("drain rate", 1'b0);
    span = int'(drain_last_cycle - drain_first_cycle) + 1;
    $display("tb: drain rate: %0d one-beat requests drained in %0d cycles", frames, span);
    if (span > frames + 2) begin
      report_error($sformatf("drain took %0d cycles for %0d frames", span, frames));
    end
  endtask

  // Frames without a write drain while the write queue refuses every request
  task automatic phase_write_queue_stalled();
    begin_phase("write queue stalled");
    set_traffic(100, 5, 0, 0, 100);
    write_percent = 0;
    send_set(SetLatency, 0);
    wait_quiet("write queue stalled");
    check_counters("write queue stalled", 1'b0);
  endtask

  // Largest exception frames back to back with exc_tready high: none dropped
  task automatic phase_exception_largest();
    begin_phase("largest exception frames");
    set_traffic(100, 0, 100, 100, 100);
    send_set(SetExcMax, 0);
    wait_quiet("largest exception frames");
    check_counters("largest exception frames", 1'b0);
  endtask

  // Exception frames with exc_tready low: exactly those that fit 66 beats are kept
  task automatic phase_exception_fill();
    int committed;
    int expected[$];
    int expected_drops;
    begin_phase("exception FIFO fill");
    set_traffic(100, 0, 100, 100, 100);
    exc_hold_low = 1'b1;
    committed = 0;
    expected_drops = 0;
    for (int frame = 0; frame < f_bytes.size(); frame++) begin
      if (f_set[frame] == SetExcFill) begin
        if (committed + frame_beats(frame) <= EXC_FIFO_BEATS) begin
          committed += frame_beats(frame);
          expected.push_back(frame);
        end else begin
          expected_drops++;
        end
      end
    end
    send_set(SetExcFill, 0);
    repeat (200) @(negedge clk);
    exc_hold_low = 1'b0;
    wait_quiet("exception FIFO fill");
    check_counters("exception FIFO fill", 1'b1);
    if (exc_delivered != expected || exc_skipped + exc_expect.size() != expected_drops) begin
      report_error($sformatf("exception FIFO kept frames %p, expected %p", exc_delivered, expected
                   ));
    end
  endtask

  // Large frames with slow dispositions fill the buffer and push back on the MAC
  task automatic phase_buffer_full();
    begin_phase("receive buffer full");
    set_traffic(100, 400, 80, 80, 100);
    write_percent = 80;
    send_set(SetBig, 0);
    wait_quiet("receive buffer full");
    check_counters("receive buffer full", 1'b0);
    if (stall_cycles == 0) begin
      report_error("the buffer never filled");
    end
  endtask

  // One frame at a time: header latency and disposition to drain latency
  task automatic phase_latency();
    begin_phase("latency");
    set_traffic(100, 0, 100, 100, 100);
    write_percent = 50;
    for (int frame = 0; frame < f_bytes.size(); frame++) begin
      if (f_set[frame] == SetLatency) begin
        send_frame(frame, 0);
        drive_idle();
        wait_quiet("latency");
      end
    end
    check_counters("latency", 1'b0);
    $display("tb: latency: header %0d to %0d cycles after the last beat", hdr_latency_min,
             hdr_latency_max);
    $display("tb: latency: drain %0d cycles after a write disposition, %0d after others",
             drain_latency_write_max, drain_latency_other_max);
    if (hdr_latency_max > HEADER_BUDGET) begin
      report_error($sformatf("header latency %0d, budget %0d", hdr_latency_max, HEADER_BUDGET));
    end
    if (drain_latency_write_max > DRAIN_BUDGET || drain_latency_other_max > DRAIN_BUDGET) begin
      report_error($sformatf(
                   "disposition to drain %0d and %0d cycles, budget %0d",
                   drain_latency_write_max,
                   drain_latency_other_max,
                   DRAIN_BUDGET
                   ));
    end
  endtask

  // Apply reset, optionally with the init sweep held after it
  task automatic apply_reset(input int busy_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    mac_rx_tvalid = 1'b0;
    repeat (3) @(negedge clk);
    clear_scoreboard();
    init_busy = busy_cycles != 0;
    rst_n = 1'b1;
    fork
      begin
        repeat (busy_cycles) @(negedge clk);
        init_busy = 1'b0;
      end
    join_none
  endtask

  // Reset in mid-frame, then a frame in the first cycle after reset, with and without the sweep
  task automatic phase_reset();
    int first;
    int cut;
    first = -1;
    begin_phase("reset in traffic");
    set_traffic(80, 20, 80, 80, 80);
    write_percent = 50;
    cut = 40 + $urandom_range(200);
    fork
      send_set(SetReset, 10);
      begin
        repeat (cut) @(negedge clk);
        while (!mac_rx_tvalid || mac_rx_tlast) @(negedge clk);
      end
    join_any
    disable fork;
    $display("tb: reset in mid-frame after %0d cycles", cut);
    apply_reset(40);
    for (int frame = 0; frame < f_bytes.size(); frame++) begin
      if (f_set[frame] == SetReset && f_outcome[frame] == Responder && first < 0) begin
        first = frame;
      end
    end
    send_frame(first, 0);
    send_set(SetReset, 5);
    wait_quiet("after reset with the init sweep");
    check_counters("after reset with the init sweep", 1'b1);
    $display("tb: second reset without the sweep, frame in the first cycle");
    begin_phase("reset without the sweep");
    apply_reset(0);
    send_frame(first, 0);
    send_set(SetLatency, 0);
    wait_quiet("after reset without the sweep");
    check_counters("after reset without the sweep", 1'b1);
  endtask

  initial begin
    string path;

    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    init_busy = 1'b0;
    mac_rx_tvalid = 1'b0;
    mac_rx_tdata = '0;
    mac_rx_tkeep = '0;
    mac_rx_tlast = 1'b0;
    mac_rx_tuser = 1'b0;
    drive_frame = 0;
    write_percent = 50;
    set_traffic(100, 0, 100, 100, 100);
    clear_scoreboard();

    if (!$value$plusargs("frames=%s", path)) begin
      path = $sformatf("frames_%0d.hex", NUM_QP);
    end
    $display("tb: NUM_QP %0d, loading %s", NUM_QP, path);
    load_frames(path);
    $display("tb: %0d frames, %0d beats, local IP %08h, PKey %04h", f_bytes.size(),
             beat_store.size(), cfg.local_ip, cfg.pkey);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    phase_latency();
    phase_minimum();
    phase_drain_rate();
    phase_write_queue_stalled();
    phase_exception_largest();
    phase_exception_fill();
    phase_buffer_full();
    write_percent = 50;
    phase_mix("mix with light backpressure", 10, 90, 30);
    write_percent = 70;
    phase_mix("mix with heavy backpressure", 30, 40, 120);
    phase_reset();

    if (errors == 0) begin
      $display("tb: PASS");
    end else begin
      $fatal(1, "tb: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
