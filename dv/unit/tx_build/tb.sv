// Transmit builder unit testbench

module tb
  import rcz_pkg::*;
  import rcz_tx_pkg::*;
#(
    parameter int NUM_QP = 1024
);

  localparam int Ports = TX_PORTS;
  localparam int Clients = PAY_CLIENTS;
  localparam int ReadyMax = (1 << READY_BEATS_W) - 1;
  localparam int ResetCycles = 8;
  localparam int QuietCycles = 40;
  localparam longint IdleTimeout = 200_000;
  localparam longint RunTimeout = 3_000_000;

  // One descriptor of the stimulus and its progress
  typedef struct {
    int          port;
    int          qpn;
    int          epoch;
    int          gen;
    int          job;
    int          opcode;
    logic [23:0] psn;
    int          ack_req;
    int          syndrome;
    logic [23:0] msn;
    logic [63:0] va;
    logic [31:0] rkey;
    logic [31:0] rlen;
    int          plen;
    int          offset;
    int          inline_payload;
    int          job_last;
    int          stall;
    int          error_beat;
    int          arrive;
    int          hold;
    int          marked;
    int          beats;
    int          first_beat;
    bit          avail_known;
    longint      avail_cycle;
    longint      offer_cycle;
    bit          update_with;
    int          update_qpn;
    int          update_epoch;
    int          update_reset;
  } desc_t;

  typedef struct {
    int qpn;
    int epoch;
    int row_reset;
  } update_t;

  logic                                           clk;
  logic                                           rst_n;
  logic                                           ack_valid;
  logic                                           ack_ready;
  tx_ack_desc_t                                   ack_desc;
  logic                                           retx_valid;
  logic                                           retx_ready;
  tx_req_desc_t                                   retx_desc;
  logic                                           retx_stale;
  logic                                           retx_reset;
  logic                                           req_valid;
  logic                                           req_ready;
  tx_req_desc_t                                   req_desc;
  logic                                           req_stale;
  logic                                           req_reset;
  logic                                           rsp_valid;
  logic                                           rsp_ready;
  tx_rsp_desc_t                                   rsp_desc;
  logic                                           epoch_valid;
  epoch_update_t                                  epoch_update;
  logic                                           cfg_valid;
  logic                                           cfg_ready;
  qp_cfg_t                                        cfg_data;
  logic                                           tx_busy;
  logic                                           busy_seen;
  logic                                           hdr_read;
  qpn_t                                           hdr_qpn;
  tx_hdr_t                                        hdr_data;
  global_cfg_t                                    cfg;
  logic          [Clients-1:0]                    beat_valid;
  logic          [Clients-1:0]                    beat_ready;
  dma_rd_beat_t  [Clients-1:0]                    beat;
  logic          [Clients-1:0][READY_BEATS_W-1:0] ready_beats;
  logic                                           tvalid;
  logic                                           tready;
  data_t                                          tdata;
  keep_t                                          tkeep;
  logic                                           tlast;
  logic                                           tuser;
  logic                                           done_valid;
  qpn_t                                           done_qpn;
  gen_t                                           done_gen;
  job_t                                           done_job;
  logic                                           done_replay;
  wire_psn_t                                      done_psn;
  logic                                           error_valid;
  qpn_t                                           error_qpn;
  gen_t                                           error_gen;
  logic                                           error_hold;
  logic                                           hold_seen;
  logic                                           req_error_valid;
  host_error_t                                    req_error;
  logic                                           count_frame;
  logic                                           count_abort;
  logic                                           count_stale;
  logic                                           init_busy;

  rcz_tx_build #(
      .NUM_QP(NUM_QP)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .resp_build_ack_valid   (ack_valid),
      .build_resp_ack_ready   (ack_ready),
      .resp_build_ack         (ack_desc),
      .resp_build_ack_owed    ('0),
      .sched_build_retx_valid (retx_valid),
      .build_sched_retx_ready (retx_ready),
      .sched_build_retx       (retx_desc),
      .sched_build_retx_stale (retx_stale),
      .sched_build_retx_reset (retx_reset),
      .sched_build_req_valid  (req_valid),
      .build_sched_req_ready  (req_ready),
      .sched_build_req        (req_desc),
      .sched_build_req_stale  (req_stale),
      .sched_build_req_reset  (req_reset),
      .rresp_build_rsp_valid  (rsp_valid),
      .build_rresp_rsp_ready  (rsp_ready),
      .rresp_build_rsp        (rsp_desc),
      .sched_build_epoch_valid(epoch_valid),
      .sched_build_epoch      (epoch_update),
      .qpc_build_cfg_valid    (cfg_valid),
      .build_qpc_cfg_ready    (cfg_ready),
      .qpc_build_cfg          (cfg_data),
      .build_qpc_tx_busy      (tx_busy),
      .build_qpc_hdr_read     (hdr_read),
      .build_qpc_hdr_qpn      (hdr_qpn),
      .qpc_build_hdr          (hdr_data),
      .csr_build_cfg          (cfg),
      .dma_build_beat_valid   (beat_valid),
      .build_dma_beat_ready   (beat_ready),
      .dma_build_beat         (beat),
      .dma_build_ready_beats  (ready_beats),
      .mac_tx_tvalid          (tvalid),
      .mac_tx_tready          (tready),
      .mac_tx_tdata           (tdata),
      .mac_tx_tkeep           (tkeep),
      .mac_tx_tlast           (tlast),
      .mac_tx_tuser           (tuser),
      .build_rresp_done_valid (done_valid),
      .build_rresp_done_qpn   (done_qpn),
      .build_rresp_done_gen   (done_gen),
      .build_rresp_done_job   (done_job),
      .build_rresp_done_replay(done_replay),
      .build_rresp_done_psn   (done_psn),
      .build_rresp_error_valid(error_valid),
      .build_rresp_error_qpn  (error_qpn),
      .build_rresp_error_gen  (error_gen),
      .build_rresp_error_hold (error_hold),
      .build_retx_error_valid (req_error_valid),
      .build_retx_error       (req_error),
      .build_csr_tx_frame     (count_frame),
      .build_csr_tx_abort     (count_abort),
      .build_csr_tx_stale_drop(count_stale),
      .build_init_busy        (init_busy)
  );

  // Test state
  desc_t   descs          [      $];
  data_t   beat_store     [      $];
  tx_hdr_t hdr_table      [ NUM_QP];
  int      port_queue     [  Ports] [$];
  update_t epoch_queue    [      $];
  bit      update_next;
  update_t update_pending;
  int      port_current   [  Ports];
  int      stream         [Clients] [$];
  int      stream_beat    [Clients];
  longint  cycle;
  int      tready_percent;
  int      gap_percent;
  int      stall_cycles;
  int      phase;
  int      capture;
  int      errors;
  int      frames_counted;
  int      aborts_counted;
  int      stale_counted;
  string   capture_name;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit is_host(desc_t desc);
    return desc.port != int'(PORT_ACK) && desc.plen > 0 && desc.inline_payload == 0;
  endfunction

  function automatic int client_of(int port);
    if (port == int'(PORT_RETX)) return int'(PAY_RETX);
    if (port == int'(PORT_RSP)) return int'(PAY_RSP);
    return int'(PAY_REQ);
  endfunction

  // Beat b of a descriptor can be handed over in cycle now
  function automatic bit deliverable(int id, int index, longint now);
    longint due;
    if (!descs[id].avail_known) return 1'b0;
    due = descs[id].avail_cycle;
    if (index >= descs[id].stall) due += longint'(stall_cycles);
    return now >= due;
  endfunction

  // Descriptor structs for the ports
  function automatic tx_ack_desc_t ack_of(desc_t desc);
    tx_ack_desc_t ack;
    ack.qpn = qpn_t'(desc.qpn);
    ack.psn = desc.psn;
    ack.syndrome = 8'(desc.syndrome);
    ack.msn = desc.msn;
    return ack;
  endfunction

  function automatic tx_req_desc_t req_of(desc_t desc);
    tx_req_desc_t req;
    req.qpn = qpn_t'(desc.qpn);
    req.gen = gen_t'(desc.gen);
    req.epoch = epoch_t'(desc.epoch);
    req.opcode = 8'(desc.opcode);
    req.psn = desc.psn;
    req.ack_req = 1'(desc.ack_req);
    req.reth_va = desc.va;
    req.reth_rkey = desc.rkey;
    req.reth_length = desc.rlen;
    req.payload_length = pkt_len_t'(desc.plen);
    req.payload_offset = 6'(desc.offset);
    req.payload_inline = 1'(desc.inline_payload);
    req.inline_data = desc.inline_payload != 0 && desc.beats > 0 ? beat_store[desc.first_beat] :
        data_t'({16{$urandom}});
    return req;
  endfunction

  function automatic tx_rsp_desc_t rsp_of(desc_t desc);
    tx_rsp_desc_t rsp;
    rsp.qpn = qpn_t'(desc.qpn);
    rsp.gen = gen_t'(desc.gen);
    rsp.job = job_t'(desc.job);
    rsp.opcode = 8'(desc.opcode);
    rsp.psn = desc.psn;
    rsp.syndrome = 8'(desc.syndrome);
    rsp.msn = desc.msn;
    rsp.payload_length = pkt_len_t'(desc.plen);
    rsp.payload_offset = 6'(desc.offset);
    rsp.job_last = 1'(desc.job_last);
    return rsp;
  endfunction

  function automatic data_t junk();
    return data_t'({16{$urandom}});
  endfunction

  // The models keep their own bookkeeping in variables they update at once
  /* verilator lint_off BLKSEQ */

  // Drive descriptors with random gaps and record when each is taken
  always @(posedge clk) begin
    logic [Ports-1:0] valid_now;
    logic [Ports-1:0] ready_now;
    bit               epoch_fire;
    epoch_fire = 1'b0;
    valid_now  = {rsp_valid, req_valid, retx_valid, ack_valid};
    ready_now  = {rsp_ready, req_ready, retx_ready, ack_ready};
    if (!rst_n) begin
      if (ready_now != '0 || tvalid || beat_ready != '0) begin
        $error("port active while in reset");
        errors++;
      end
      ack_valid  <= 1'b0;
      retx_valid <= 1'b0;
      req_valid  <= 1'b0;
      rsp_valid  <= 1'b0;
      retx_stale <= 1'b0;
      req_stale  <= 1'b0;
      retx_reset <= 1'b0;
      req_reset  <= 1'b0;
    end else begin
      // Mark an offered request as the scheduler's queue does, one cycle after an update of its
      // QP to another epoch, or after any row reset of its QP
      if (epoch_valid && retx_valid && !retx_ready && epoch_update.qpn == retx_desc.qpn &&
          epoch_update.epoch != retx_desc.epoch) begin
        retx_stale <= 1'b1;
      end
      if (epoch_valid && req_valid && !req_ready && epoch_update.qpn == req_desc.qpn &&
          epoch_update.epoch != req_desc.epoch) begin
        req_stale <= 1'b1;
      end
      if (epoch_valid && epoch_update.row_reset && retx_valid && !retx_ready &&
          epoch_update.qpn == retx_desc.qpn) begin
        retx_reset <= 1'b1;
      end
      if (epoch_valid && epoch_update.row_reset && req_valid && !req_ready &&
          epoch_update.qpn == req_desc.qpn) begin
        req_reset <= 1'b1;
      end
      for (int port = 0; port < Ports; port++) begin
        bit free;
        free = !valid_now[port];
        if (valid_now[port] && ready_now[port]) begin
          int id;
          if (init_busy) begin
            $error("descriptor taken during the initial sweep");
            errors++;
          end
          id = port_current[port];
          $fwrite(capture, "A %0d %0d\n", id, cycle);
          free = 1'b1;
        end
        if (free) begin
          if (port_queue[port].size() > 0 && cycle >= descs[port_queue[port][0]].offer_cycle &&
              $urandom_range(
                  99
              ) >= gap_percent) begin
            int id;
            id = port_queue[port].pop_front();
            port_current[port] = id;
            // Start the payload read at the offer, because the builder takes a retransmit
            // descriptor only once its payload is buffered
            if (is_host(descs[id]) && descs[id].arrive >= 0 && descs[id].hold == 0) begin
              descs[id].avail_known = 1'b1;
              descs[id].avail_cycle = cycle + 1 + longint'(descs[id].arrive);
            end
            // Send an update in the cycle its descriptor is first offered
            if (descs[id].update_with) begin
              epoch_update <= '{
                  qpn: qpn_t'(descs[id].update_qpn),
                  epoch: epoch_t'(descs[id].update_epoch),
                  row_reset: descs[id].update_reset != 0
              };
              epoch_fire = 1'b1;
            end
            case (port)
              0: begin
                ack_desc  <= ack_of(descs[id]);
                ack_valid <= 1'b1;
              end
              1: begin
                retx_desc  <= req_of(descs[id]);
                retx_valid <= 1'b1;
                retx_stale <= (descs[id].marked & 1) != 0;
                retx_reset <= (descs[id].marked & 2) != 0;
              end
              2: begin
                req_desc  <= req_of(descs[id]);
                req_valid <= 1'b1;
                req_stale <= (descs[id].marked & 1) != 0;
                req_reset <= (descs[id].marked & 2) != 0;
              end
              default: begin
                rsp_desc  <= rsp_of(descs[id]);
                rsp_valid <= 1'b1;
              end
            endcase
          end else begin
            case (port)
              0: ack_valid <= 1'b0;
              1: retx_valid <= 1'b0;
              2: req_valid <= 1'b0;
              default: rsp_valid <= 1'b0;
            endcase
          end
        end
      end
      if (!epoch_fire && epoch_queue.size() > 0) begin
        update_t update;
        update = epoch_queue.pop_front();
        epoch_update <= '{
            qpn: qpn_t'(update.qpn),
            epoch: epoch_t'(update.epoch),
            row_reset: update.row_reset != 0
        };
        epoch_fire = 1'b1;
      end
    end
    epoch_valid <= epoch_fire;
  end

  // Read DMA model: beats in request order per client, counted once they can be handed over
  always @(posedge clk) begin
    for (int client = 0; client < Clients; client++) begin
      int count;
      int id_index;
      int index;
      if (beat_valid[client] && beat_ready[client] && rst_n && stream[client].size() > 0) begin
        stream_beat[client]++;
        if (stream_beat[client] == descs[stream[client][0]].beats) begin
          void'(stream[client].pop_front());
          stream_beat[client] = 0;
        end
      end
      count = 0;
      id_index = 0;
      index = stream_beat[client];
      while (count < ReadyMax && id_index < stream[client].size()) begin
        if (!deliverable(stream[client][id_index], index, cycle + 1)) break;
        count++;
        index++;
        if (index == descs[stream[client][id_index]].beats) begin
          id_index++;
          index = 0;
        end
      end
      ready_beats[client] <= READY_BEATS_W'(count);
      beat_valid[client]  <= count > 0;
      if (count > 0) begin
        int id;
        id = stream[client][0];
        beat[client].data  <= beat_store[descs[id].first_beat+stream_beat[client]];
        beat[client].tag   <= RD_TAG_W'(id);
        beat[client].beat  <= 6'(stream_beat[client]);
        beat[client].last  <= stream_beat[client] == descs[id].beats - 1;
        beat[client].error <= stream_beat[client] >= descs[id].error_beat;
      end else begin
        beat[client] <= dma_rd_beat_t'({junk(), 24'(int'($urandom))});
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Header table with one cycle of read latency
  always @(posedge clk) begin
    if (hdr_read) begin
      hdr_data <= hdr_table[int'(hdr_qpn)%NUM_QP];
    end else begin
      hdr_data <= tx_hdr_t'(120'({$urandom, $urandom, $urandom, $urandom}));
    end
  end

  // MAC: random backpressure, capture every beat
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      $fwrite(capture, "T %0d %0d %0d %0d %h\n", cycle, $countones(tkeep), tlast, tuser, tdata);
    end
    tready <= $urandom_range(99) < tready_percent;
    if (rst_n && done_valid) begin
      $fwrite(capture, "J %0d %0d %0d %0d %0d %0d\n", cycle, done_qpn, done_gen, done_job,
              done_psn, done_replay);
    end
    if (rst_n && error_valid) begin
      $fwrite(capture, "F %0d %0d %0d %0d\n", cycle, error_qpn, error_gen, done_job);
    end
    if (rst_n && error_hold !== hold_seen) begin
      $fwrite(capture, "H %0d %0d\n", cycle, error_hold);
    end
    hold_seen <= rst_n ? error_hold : 1'b0;
    if (rst_n && tx_busy !== busy_seen) begin
      $fwrite(capture, "B %0d %0d\n", cycle, tx_busy);
    end
    busy_seen <= rst_n ? tx_busy : 1'b0;
    if (rst_n && req_error_valid) begin
      $fwrite(capture, "R %0d %0d %0d %0d\n", cycle, req_error.qpn, req_error.gen, req_error.psn);
    end
    if (!rst_n) begin
      frames_counted <= 0;
      aborts_counted <= 0;
      stale_counted  <= 0;
    end else begin
      frames_counted <= frames_counted + int'(count_frame);
      aborts_counted <= aborts_counted + int'(count_abort);
      stale_counted  <= stale_counted + int'(count_stale);
    end
  end

  // Wait until every queue, stream and the MAC port have gone quiet
  task automatic wait_idle();
    longint start;
    int     idle_run;
    start = cycle;
    idle_run = 0;
    forever begin
      bit busy;
      @(posedge clk);
      busy = ack_valid || retx_valid || req_valid || rsp_valid || tvalid;
      for (int port = 0; port < Ports; port++) busy |= port_queue[port].size() > 0;
      for (int client = 0; client < Clients; client++) busy |= stream[client].size() > 0;
      idle_run = busy ? 0 : idle_run + 1;
      if (idle_run > QuietCycles) break;
      if (cycle - start > IdleTimeout) begin
        $error("no progress for %0d cycles in phase %0d", IdleTimeout, phase);
        errors++;
        break;
      end
    end
  endtask

  // Apply reset and clear the traffic in flight
  task automatic apply_reset();
    rst_n <= 1'b0;
    @(posedge clk);
    epoch_queue.delete();
    for (int port = 0; port < Ports; port++) port_queue[port].delete();
    for (int client = 0; client < Clients; client++) begin
      stream[client].delete();
      stream_beat[client] = 0;
    end
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Read one descriptor and its beats
  task automatic read_desc(int fd, string line);
    desc_t desc;
    int    id;
    int    fields;
    fields = $sscanf(
        line,
        "D %d %d %d %d %d %d %d %h %d %d %h %h %h %h %d %d %d %d %d %d %d %d %d %d",
        id,
        desc.port,
        desc.qpn,
        desc.epoch,
        desc.gen,
        desc.job,
        desc.opcode,
        desc.psn,
        desc.ack_req,
        desc.syndrome,
        desc.msn,
        desc.va,
        desc.rkey,
        desc.rlen,
        desc.plen,
        desc.offset,
        desc.inline_payload,
        desc.job_last,
        desc.stall,
        desc.error_beat,
        desc.arrive,
        desc.hold,
        desc.marked,
        desc.beats
    );
    if (fields != 24 || id != descs.size()) begin
      $fatal(1, "bad descriptor line: %s", line);
    end
    desc.first_beat = beat_store.size();
    desc.update_with = update_next;
    desc.update_qpn = update_pending.qpn;
    desc.update_epoch = update_pending.epoch;
    desc.update_reset = update_pending.row_reset;
    update_next = 1'b0;
    for (int index = 0; index < desc.beats; index++) begin
      string beat_line;
      data_t value;
      void'($fgets(beat_line, fd));
      void'($sscanf(beat_line, "%h", value));
      beat_store.push_back(value);
    end
    // A negative arrival makes the payload ready at once and offers the descriptor later
    desc.avail_known = 1'b0;
    desc.avail_cycle = 0;
    desc.offer_cycle = 0;
    if (desc.arrive < 0) begin
      desc.offer_cycle = cycle - longint'(desc.arrive) - 1;
    end
    if (is_host(desc) && desc.arrive < 0 && desc.hold == 0) begin
      desc.avail_known = 1'b1;
      desc.avail_cycle = cycle;
    end
    descs.push_back(desc);
    if (is_host(desc)) begin
      stream[client_of(desc.port)].push_back(id);
    end
    port_queue[desc.port].push_back(id);
  endtask

  // Run the stimulus
  initial begin
    int    fd;
    string line;
    string model;
    int    status;
    bit    cfg_release;

    // Drop the reset at time 1 so that the asynchronous reset sees an edge
    rst_n = 1'b1;
    cycle = 0;
    errors = 0;
    phase = 0;
    tready_percent = 100;
    gap_percent = 0;
    stall_cycles = 400;
    cfg_valid = 1'b0;
    cfg_release = 1'b0;
    cfg_data = '0;
    ack_desc = '0;
    retx_desc = '0;
    retx_stale = 1'b0;
    retx_reset = 1'b0;
    req_desc = '0;
    req_stale = 1'b0;
    req_reset = 1'b0;
    rsp_desc = '0;
    epoch_update = '0;
    update_next = 1'b0;
    update_pending = '{qpn: 0, epoch: 0, row_reset: 0};
    cfg = '0;
    tready = 1'b0;
    beat_valid = '0;
    ready_beats = '0;
    for (int client = 0; client < Clients; client++) stream_beat[client] = 0;
    for (int qpn = 0; qpn < NUM_QP; qpn++) hdr_table[qpn] = '0;

    if (!$value$plusargs("model=%s", model)) begin
      $fatal(1, "no +model=PATH of model.py given");
    end
    fd = $fopen("stimulus.txt", "r");
    if (fd == 0) $fatal(1, "stimulus.txt not found; run the model's generate step first");
    capture_name = $sformatf("capture_%08x.txt", $urandom);
    capture = $fopen(capture_name, "w");

    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb: reset released, reading stimulus");

    while ($fgets(
        line, fd
    ) > 0) begin
      string tag;
      void'($sscanf(line, "%s", tag));
      // Drop the command valid after its handshake unless the next line is a command too. It is
      // written once a time step because Verilator applies two nonblocking writes of one
      // variable in one time step in the order of their statements, not of their execution.
      if (cfg_release && tag != "S") begin
        cfg_valid <= 1'b0;
        cfg_release = 1'b0;
      end
      if (cycle > RunTimeout) begin
        $error("run exceeded %0d cycles", RunTimeout);
        errors++;
        break;
      end
      case (tag)
        "C": begin
          logic [47:0] mac;
          logic [31:0] ip;
          logic [15:0] pkey;
          logic [ 7:0] ttl;
          logic [ 7:0] tos;
          void'($sscanf(line, "C %h %h %h %d %d", mac, ip, pkey, ttl, tos));
          cfg.local_mac <= mac;
          cfg.local_ip <= ip;
          cfg.pkey <= pkey;
          cfg.ip_ttl <= ttl;
          cfg.ip_dscp_ecn <= tos;
          cfg.drr_quantum <= 16'd4096;
        end
        "Q": begin
          int qpn;
          logic [47:0] mac;
          logic [31:0] ip;
          logic [23:0] dest_qpn;
          logic [15:0] sport;
          void'($sscanf(line, "Q %d %h %h %d %h", qpn, mac, ip, sport, dest_qpn));
          if (qpn < NUM_QP) begin
            hdr_table[qpn] = '{
                dest_mac: mac,
                dest_ip: ip,
                udp_sport: sport,
                dest_qpn: dest_qpn
            };
          end
        end
        "P": begin
          int arrive_max;
          int start_beats;
          void'($sscanf(
              line,
              "P %d %d %d %d %d %d",
              phase,
              tready_percent,
              gap_percent,
              arrive_max,
              stall_cycles,
              start_beats
          ));
          cfg.tx_start_beats <= 7'(start_beats);
          $fwrite(capture, "M %0d %0d\n", phase, cycle);
          $display("tb: cycle %0d, phase %0d (tready %0d%%, gaps %0d%%, delay %0d, TX_START %0d)",
                   cycle, phase, tready_percent, gap_percent, arrive_max, start_beats);
        end
        "D": read_desc(fd, line);
        "E": begin
          update_t update;
          void'($sscanf(line, "E %d %d %d", update.qpn, update.epoch, update.row_reset));
          epoch_queue.push_back(update);
          do @(posedge clk); while (epoch_queue.size() > 0);
        end
        "U": begin
          void'($sscanf(line, "U %d %d %d", update_pending.qpn, update_pending.epoch,
                        update_pending.row_reset));
          update_next = 1'b1;
        end
        "R": begin
          int id;
          void'($sscanf(line, "R %d", id));
          descs[id].avail_known = 1'b1;
          descs[id].avail_cycle = cycle;
          $fwrite(capture, "L %0d %0d\n", id, cycle);
        end
        "S": begin
          int qpn;
          int kind;
          int state;
          int by_command;
          void'($sscanf(line, "S %d %d %d %d", qpn, kind, state, by_command));
          cfg_data.kind       <= cfg_kind_e'(kind);
          cfg_data.qpn        <= qpn_t'(qpn);
          cfg_data.state      <= qp_state_e'(state);
          cfg_data.gen        <= gen_t'($urandom);
          cfg_data.by_command <= by_command != 0;
          cfg_valid           <= 1'b1;
          @(posedge clk);
          $fwrite(capture, "O %0d %0d\n", qpn, cycle);
          while (!cfg_ready) @(posedge clk);
          $fwrite(capture, "C %0d %0d\n", qpn, cycle);
          cfg_release = 1'b1;
        end
        "W":     wait_idle();
        "V": begin
          do @(posedge clk); while (!tvalid);
        end
        "Y": begin
          do @(posedge clk); while (port_queue[0].size() > 0 || ack_valid);
        end
        "N": begin
          int cycles;
          void'($sscanf(line, "N %d", cycles));
          repeat (cycles) @(posedge clk);
        end
        "Z": begin
          int cycles;
          void'($sscanf(line, "Z %d", cycles));
          repeat (cycles) @(posedge clk);
          $fwrite(capture, "K %0d %0d %0d %0d\n", frames_counted, aborts_counted, stale_counted,
                  cycle);
          $fwrite(capture, "Z %0d %0d\n", phase, cycle);
          $display("tb: cycle %0d, reset in mid-traffic", cycle);
          apply_reset();
        end
        "X":     break;
        default: $fatal(1, "unknown stimulus line: %s", line);
      endcase
    end
    if (cfg_release) cfg_valid <= 1'b0;
    $fclose(fd);
    repeat (4) @(posedge clk);
    $fwrite(capture, "K %0d %0d %0d %0d\n", frames_counted, aborts_counted, stale_counted, cycle);
    $fclose(capture);
    $display("tb: stimulus done at cycle %0d, %0d descriptors, checking frames", cycle,
             descs.size());

    $fflush();
    status = $system($sformatf("python3 %s compare --capture %s", model, capture_name));
    if (status != 0) begin
      $error("frame check failed");
      errors++;
    end
    if (errors == 0) begin
      $display("tb: PASS");
    end else begin
      $display("tb: FAIL (%0d errors)", errors);
    end
    $finish;
  end

  // Stop a run that hangs in a handshake, which the check between stimulus lines cannot see
  always @(posedge clk) begin
    if (cycle > RunTimeout + IdleTimeout) begin
      $fatal(1, "tb: FAIL, no end after %0d cycles in phase %0d", cycle, phase);
    end
  end

endmodule
