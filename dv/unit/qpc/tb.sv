// Command engine and register file testbench

module tb;
  import rcz_pkg::*;
  import tb_qpc_model_pkg::*;

  parameter int NUM_QP = 64;

  localparam int NumCfgPorts = 5;
  localparam int NumErrPorts = 4;
  localparam int NumEventPorts = 3;
  // Counter sources beside the command engine, as many as the top level wires
  localparam int TbCountSources = 6;
  localparam int NumCountSources = TbCountSources + 1;
  localparam int WriteCountW = 16;
  localparam int OwnerDelayMax = 6;
  localparam int MrDelayMax = 8;
  localparam int SettleCycles = 400;
  localparam int PollLimit = 20000;
  localparam int PmtuMaxCode = 5;
  localparam int StaleCounter = int'(CNT_STALE_EVENTS);
  localparam int SweepLimit = (NUM_QP > 1024 ? NUM_QP : 1024) + 64;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle++;
  end

  // Control port
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // Unit side
  global_cfg_t csr_all_cfg;
  logic csr_sched_sq_db_valid;
  logic sched_csr_sq_db_ready;
  doorbell_t csr_sched_sq_db;
  logic csr_resp_rq_db_valid;
  logic resp_csr_rq_db_ready;
  doorbell_t csr_resp_rq_db;
  logic csr_qpc_cmd_valid;
  logic qpc_csr_cmd_ready;
  cmd_req_t csr_qpc_cmd;
  logic qpc_csr_rsp_valid;
  cmd_rsp_t qpc_csr_rsp;
  logic qpc_csr_init_busy;
  logic qpc_csr_stale_event;
  logic [TbCountSources-1:0][NUM_COUNTERS-1:0] tb_count;
  logic [NumCountSources-1:0][NUM_COUNTERS-1:0] unit_csr_count;
  logic [NumEventPorts-1:0] unit_csr_event_valid;
  logic [NumEventPorts-1:0] csr_unit_event_ready;
  async_event_t [NumEventPorts-1:0] unit_csr_event;
  logic qpc_csr_event_valid;
  async_event_t qpc_csr_event;
  logic [NumEventPorts-1:1] tb_event_valid;
  async_event_t [NumEventPorts-1:1] tb_event;
  logic tb_fatal_set;
  logic irq;
  logic [NumCfgPorts-1:0] qpc_owner_cfg_valid;
  logic [NumCfgPorts-1:0] owner_qpc_cfg_ready;
  qp_cfg_t qpc_owner_cfg;
  logic [NumCfgPorts-1:0] owner_qpc_init_done;
  logic [NumErrPorts-1:0] unit_qpc_err_valid;
  logic [NumErrPorts-1:0] qpc_unit_err_ready;
  qp_err_t [NumErrPorts-1:0] unit_qpc_err;
  logic retx_qpc_drained_valid;
  logic qpc_retx_drained_ready;
  qpn_t retx_qpc_drained_qpn;
  gen_t retx_qpc_drained_gen;
  logic qpc_resp_mr_valid;
  logic resp_qpc_mr_ready;
  logic [MR_IDX_W-1:0] qpc_resp_mr_index;
  mr_entry_t qpc_resp_mr_entry;
  tag_t arrival_next;
  tag_t drain_next;
  logic [WriteCountW-1:0] write_issued;
  logic [WriteCountW-1:0] write_responded;
  logic tx_busy;
  logic rresp_busy;
  logic cqe_busy;
  logic build_qpc_hdr_read;
  qpn_t build_qpc_hdr_qpn;
  tx_hdr_t qpc_build_hdr;
  logic rx_qpc_state_read;
  qpn_t rx_qpc_state_qpn;
  rx_state_t qpc_rx_state;

  assign unit_csr_count = {tb_count, NUM_COUNTERS'(qpc_csr_stale_event) << StaleCounter};
  assign unit_csr_event_valid = {tb_event_valid, qpc_csr_event_valid};
  assign unit_csr_event = {tb_event, qpc_csr_event};

  rcz_csr #(
      .NUM_QP           (NUM_QP),
      .NUM_EVENT_PORTS  (NumEventPorts),
      .NUM_COUNT_SOURCES(NumCountSources)
  ) u_csr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (3'd0),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (3'd0),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .csr_all_cfg          (csr_all_cfg),
      .csr_sched_sq_db_valid(csr_sched_sq_db_valid),
      .sched_csr_sq_db_ready(sched_csr_sq_db_ready),
      .csr_sched_sq_db      (csr_sched_sq_db),
      .csr_resp_rq_db_valid (csr_resp_rq_db_valid),
      .resp_csr_rq_db_ready (resp_csr_rq_db_ready),
      .csr_resp_rq_db       (csr_resp_rq_db),
      .csr_qpc_cmd_valid    (csr_qpc_cmd_valid),
      .qpc_csr_cmd_ready    (qpc_csr_cmd_ready),
      .csr_qpc_cmd          (csr_qpc_cmd),
      .qpc_csr_rsp_valid    (qpc_csr_rsp_valid),
      .qpc_csr_rsp          (qpc_csr_rsp),
      .qpc_csr_init_busy    (qpc_csr_init_busy),
      .unit_csr_count       (unit_csr_count),
      .unit_csr_event_valid (unit_csr_event_valid),
      .csr_unit_event_ready (csr_unit_event_ready),
      .unit_csr_event       (unit_csr_event),
      .unit_csr_fatal_set   (tb_fatal_set),
      .irq                  (irq)
  );

  rcz_qpc #(
      .NUM_QP       (NUM_QP),
      .NUM_CFG_PORTS(NumCfgPorts),
      .NUM_ERR_PORTS(NumErrPorts),
      .WRITE_COUNT_W(WriteCountW)
  ) u_qpc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_qpc_cmd_valid     (csr_qpc_cmd_valid),
      .qpc_csr_cmd_ready     (qpc_csr_cmd_ready),
      .csr_qpc_cmd           (csr_qpc_cmd),
      .qpc_csr_rsp_valid     (qpc_csr_rsp_valid),
      .qpc_csr_rsp           (qpc_csr_rsp),
      .qpc_csr_init_busy     (qpc_csr_init_busy),
      .qpc_csr_stale_event   (qpc_csr_stale_event),
      .qpc_csr_event_valid   (qpc_csr_event_valid),
      .csr_qpc_event_ready   (csr_unit_event_ready[0]),
      .qpc_csr_event         (qpc_csr_event),
      .qpc_owner_cfg_valid   (qpc_owner_cfg_valid),
      .owner_qpc_cfg_ready   (owner_qpc_cfg_ready),
      .qpc_owner_cfg         (qpc_owner_cfg),
      .owner_qpc_init_done   (owner_qpc_init_done),
      .unit_qpc_err_valid    (unit_qpc_err_valid),
      .qpc_unit_err_ready    (qpc_unit_err_ready),
      .unit_qpc_err          (unit_qpc_err),
      .retx_qpc_drained_valid(retx_qpc_drained_valid),
      .qpc_retx_drained_ready(qpc_retx_drained_ready),
      .retx_qpc_drained_qpn  (retx_qpc_drained_qpn),
      .retx_qpc_drained_gen  (retx_qpc_drained_gen),
      .qpc_resp_mr_valid     (qpc_resp_mr_valid),
      .resp_qpc_mr_ready     (resp_qpc_mr_ready),
      .qpc_resp_mr_index     (qpc_resp_mr_index),
      .qpc_resp_mr_entry     (qpc_resp_mr_entry),
      .rx_qpc_arrival_next   (arrival_next),
      .rx_qpc_drain_next     (drain_next),
      .dma_wr_qpc_issued     (write_issued),
      .dma_wr_qpc_responded  (write_responded),
      .build_qpc_tx_busy     (tx_busy),
      .rresp_qpc_tx_busy     (rresp_busy),
      .cq_qpc_cqe_busy       (cqe_busy),
      .build_qpc_hdr_read    (build_qpc_hdr_read),
      .build_qpc_hdr_qpn     (build_qpc_hdr_qpn),
      .qpc_build_hdr         (qpc_build_hdr),
      .rx_qpc_state_read     (rx_qpc_state_read),
      .rx_qpc_state_qpn      (rx_qpc_state_qpn),
      .qpc_rx_state          (qpc_rx_state)
  );

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  int errors = 0;
  int checks = 0;
  int last_status;
  int status_seen [16];

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  qp_model model;
  int unsigned regs[int];
  int unsigned reg_mask[int];
  int unsigned reg_reset[int];
  longint unsigned strobe_count[NUM_COUNTERS];

  // Writable registers: mask and reset value
  function automatic void define_reg(int address, int unsigned mask, int unsigned reset_value);
    reg_mask[address]  = mask;
    reg_reset[address] = reset_value;
  endfunction

  function automatic void define_regs();
    define_reg(RegControl, 'h1, 0);
    define_reg(RegLocalMacLo, 'hFFFF_FFFF, 0);
    define_reg(RegLocalMacHi, 'hFFFF, 0);
    define_reg(RegLocalIp, 'hFFFF_FFFF, 0);
    define_reg(RegPkey, 'hFFFF, 'hFFFF);
    define_reg(RegDrrQuantum, 'hFFFF, 'h1000);
    define_reg(RegTxStart, 'h7F, 'h8);
    define_reg(RegIpFields, 'hFFFF, 'h40);
    define_reg(RegCmdQpn, 'hFFF, 0);
    define_reg(RegCmdMask, 'h1FFF, 0);
    define_reg(RegCmdState, 'h7, 0);
    define_reg(RegAttrAccess, 'h3, 0);
    define_reg(RegAttrDmacLo, 'hFFFF_FFFF, 0);
    define_reg(RegAttrDmacHi, 'hFFFF, 0);
    define_reg(RegAttrDip, 'hFFFF_FFFF, 0);
    define_reg(RegAttrSport, 'hFFFF, 0);
    define_reg(RegAttrPmtu, 'h7, 0);
    define_reg(RegAttrDestQpn, 'hFF_FFFF, 0);
    define_reg(RegAttrRqPsn, 'hFF_FFFF, 0);
    define_reg(RegAttrSqPsn, 'hFF_FFFF, 0);
    define_reg(RegAttrTimers, 'h1F_771F, 0);
    define_reg(RegAttrRdAtomic, 'h1F1F, 0);
    define_reg(RegQSqBaseLo, 'hFFFF_FFFF, 0);
    define_reg(RegQSqBaseHi, 'hFFFF_FFFF, 0);
    define_reg(RegQSizes, 'hFF, 0);
    define_reg(RegQRqBaseLo, 'hFFFF_FFFF, 0);
    define_reg(RegQRqBaseHi, 'hFFFF_FFFF, 0);
    define_reg(RegQScqBaseLo, 'hFFFF_FFFF, 0);
    define_reg(RegQScqBaseHi, 'hFFFF_FFFF, 0);
    define_reg(RegQRcqBaseLo, 'hFFFF_FFFF, 0);
    define_reg(RegQRcqBaseHi, 'hFFFF_FFFF, 0);
    define_reg(RegQPd, 'hFFFF, 0);
    define_reg(RegMrIndex, 'h3FF, 0);
    define_reg(RegMrKey, 'hFF, 0);
    define_reg(RegMrPd, 'hFFFF, 0);
    define_reg(RegMrAccess, 'h3, 0);
    define_reg(RegMrVaLo, 'hFFFF_FFFF, 0);
    define_reg(RegMrVaHi, 'hFFFF_FFFF, 0);
    define_reg(RegMrLength, 'hFFFF_FFFF, 0);
    define_reg(RegMrHostLo, 'hFFFF_FFFF, 0);
    define_reg(RegMrHostHi, 'hFFFF_FFFF, 0);
  endfunction

  function automatic void reset_model();
    foreach (reg_mask[address]) regs[address] = reg_reset[address];
    foreach (strobe_count[index]) strobe_count[index] = 0;
    model.reset();
  endfunction

  // Apply a register write as the register tables describe it
  function automatic void model_write(int address, int unsigned data, logic [3:0] strobe);
    int unsigned merged;
    if (!reg_mask.exists(address)) return;
    merged = regs[address];
    for (int lane = 0; lane < 4; lane++) begin
      if (strobe[lane]) merged[lane*8+:8] = data[lane*8+:8];
    end
    regs[address] = merged & reg_mask[address];
  endfunction

  // QP attributes from the ATTR registers
  function automatic qp_attr_t regs_attr();
    qp_attr_t value;
    value.access.remote_write = regs[RegAttrAccess][0];
    value.access.remote_read = regs[RegAttrAccess][1];
    value.dest_mac = {regs[RegAttrDmacHi][15:0], regs[RegAttrDmacLo]};
    value.dest_ip = regs[RegAttrDip];
    value.udp_sport = regs[RegAttrSport][15:0];
    value.pmtu = pmtu_e'(regs[RegAttrPmtu][2:0]);
    value.dest_qpn = regs[RegAttrDestQpn][23:0];
    value.rq_psn = regs[RegAttrRqPsn][23:0];
    value.sq_psn = regs[RegAttrSqPsn][23:0];
    value.timeout = regs[RegAttrTimers][4:0];
    value.retry_cnt = regs[RegAttrTimers][10:8];
    value.rnr_retry = regs[RegAttrTimers][14:12];
    value.min_rnr_timer = regs[RegAttrTimers][20:16];
    value.max_rd_atomic = regs[RegAttrRdAtomic][4:0];
    value.max_dest_rd_atomic = regs[RegAttrRdAtomic][12:8];
    return value;
  endfunction

  function automatic qp_queues_t regs_queues();
    qp_queues_t value;
    value.sq_base = {regs[RegQSqBaseHi], regs[RegQSqBaseLo]};
    value.sq_log_size = regs[RegQSizes][3:0];
    value.rq_log_size = regs[RegQSizes][7:4];
    value.rq_base = {regs[RegQRqBaseHi], regs[RegQRqBaseLo]};
    value.scq_base = {regs[RegQScqBaseHi], regs[RegQScqBaseLo]};
    value.rcq_base = {regs[RegQRcqBaseHi], regs[RegQRcqBaseLo]};
    value.pd = regs[RegQPd][15:0];
    return value;
  endfunction

  function automatic mr_entry_t regs_mr();
    mr_entry_t value;
    value.valid = 1'b0;
    value.key = regs[RegMrKey][7:0];
    value.pd = regs[RegMrPd][15:0];
    value.access.remote_write = regs[RegMrAccess][0];
    value.access.remote_read = regs[RegMrAccess][1];
    value.va = {regs[RegMrVaHi], regs[RegMrVaLo]};
    value.length = regs[RegMrLength];
    value.host_base = {regs[RegMrHostHi], regs[RegMrHostLo]};
    return value;
  endfunction

  // Query writes the QP back into the registers
  function automatic void model_query_regs(int state, qp_attr_t value, qp_queues_t queue_value);
    regs[RegCmdState] = state;
    regs[RegAttrAccess] = {30'd0, value.access.remote_read, value.access.remote_write};
    regs[RegAttrDmacLo] = value.dest_mac[31:0];
    regs[RegAttrDmacHi] = 32'(value.dest_mac[47:32]);
    regs[RegAttrDip] = value.dest_ip;
    regs[RegAttrSport] = 32'(value.udp_sport);
    regs[RegAttrPmtu] = 32'(value.pmtu);
    regs[RegAttrDestQpn] = 32'(value.dest_qpn);
    regs[RegAttrRqPsn] = 32'(value.rq_psn);
    regs[RegAttrSqPsn] = 32'(value.sq_psn);
    regs[RegAttrTimers] = {
      11'd0, value.min_rnr_timer, 1'b0, value.rnr_retry, 1'b0, value.retry_cnt, 3'd0, value.timeout
    };
    regs[RegAttrRdAtomic] = {19'd0, value.max_dest_rd_atomic, 3'd0, value.max_rd_atomic};
    regs[RegQSqBaseLo] = queue_value.sq_base[31:0];
    regs[RegQSqBaseHi] = queue_value.sq_base[63:32];
    regs[RegQSizes] = {24'd0, queue_value.rq_log_size, queue_value.sq_log_size};
    regs[RegQRqBaseLo] = queue_value.rq_base[31:0];
    regs[RegQRqBaseHi] = queue_value.rq_base[63:32];
    regs[RegQScqBaseLo] = queue_value.scq_base[31:0];
    regs[RegQScqBaseHi] = queue_value.scq_base[63:32];
    regs[RegQRcqBaseLo] = queue_value.rcq_base[31:0];
    regs[RegQRcqBaseHi] = queue_value.rcq_base[63:32];
    regs[RegQPd] = 32'(queue_value.pd);
  endfunction

  // ---------------------------------------------------------------------------
  // Slice owner, MR table, doorbell and flush-input models
  // ---------------------------------------------------------------------------

  qp_cfg_t cfg_log[NumCfgPorts][$];
  tag_t cfg_arrival_log[$];
  int owner_wait[NumCfgPorts];
  int owner_delay[NumCfgPorts];
  int mr_wait;
  int mr_delay;
  int unsigned mr_log_index[$];
  mr_entry_t mr_log[$];
  doorbell_t sq_db_log[$];
  doorbell_t rq_db_log[$];
  bit sink_always_ready;
  bit traffic_free_run;
  bit owners_held;
  bit sweep_seen_doorbell;
  bit sweep_seen_cmd;
  longint init_done_cycle[NumCfgPorts];
  longint reset_release_cycle;

  // Owners take broadcasts after a random delay and record them
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        for (int port = 0; port < NumCfgPorts; port++) begin
          owner_wait[port]  = 0;
          owner_delay[port] = $urandom_range(OwnerDelayMax);
        end
        owner_qpc_cfg_ready = '0;
      end else begin
        for (int port = 0; port < NumCfgPorts; port++) begin
          owner_qpc_cfg_ready[port] = !owners_held && owner_wait[port] >= owner_delay[port];
          if (qpc_owner_cfg_valid[port] && owner_qpc_cfg_ready[port]) begin
            cfg_log[port].push_back(qpc_owner_cfg);
            if (port == 0) cfg_arrival_log.push_back(arrival_next);
            owner_wait[port]  = 0;
            owner_delay[port] = $urandom_range(OwnerDelayMax);
          end else if (qpc_owner_cfg_valid[port]) begin
            owner_wait[port]++;
          end
        end
      end
    end
  end

  // MR table takes writes after a random delay
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        resp_qpc_mr_ready = 1'b0;
        mr_wait = 0;
      end else begin
        resp_qpc_mr_ready = mr_wait >= mr_delay;
        if (qpc_resp_mr_valid && resp_qpc_mr_ready) begin
          mr_log_index.push_back(32'(qpc_resp_mr_index));
          mr_log.push_back(qpc_resp_mr_entry);
          mr_wait  = 0;
          mr_delay = $urandom_range(MrDelayMax);
        end else if (qpc_resp_mr_valid) begin
          mr_wait++;
        end
      end
    end
  end

  // Doorbell consumers
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        sched_csr_sq_db_ready = 1'b0;
        resp_csr_rq_db_ready  = 1'b0;
      end else begin
        sched_csr_sq_db_ready = sink_always_ready || ($urandom_range(99) < 60);
        resp_csr_rq_db_ready  = sink_always_ready || ($urandom_range(99) < 60);
        if (csr_sched_sq_db_valid && sched_csr_sq_db_ready) sq_db_log.push_back(csr_sched_sq_db);
        if (csr_resp_rq_db_valid && resp_csr_rq_db_ready) rq_db_log.push_back(csr_resp_rq_db);
      end
      if (rst_n && qpc_csr_init_busy) begin
        if (csr_sched_sq_db_valid || csr_resp_rq_db_valid) sweep_seen_doorbell = 1'b1;
        if (csr_qpc_cmd_valid) sweep_seen_cmd = 1'b1;
      end
    end
  end

  // Frames arrive and drain, host writes are queued and answered
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && traffic_free_run) begin
        if ($urandom_range(99) < 20) arrival_next = arrival_next + 1'b1;
        if (drain_next != arrival_next && $urandom_range(99) < 25) begin
          drain_next   = drain_next + 1'b1;
          write_issued = write_issued + WriteCountW'($urandom_range(2));
        end
        if (write_responded != write_issued && $urandom_range(99) < 30) begin
          write_responded = write_responded + 1'b1;
        end
      end
    end
  end

  // Owners finish their own init sweeps at set cycles
  initial begin
    forever begin
      @(negedge clk);
      for (int port = 0; port < NumCfgPorts; port++) begin
        owner_qpc_init_done[port] = rst_n && (cycle >= reset_release_cycle + init_done_cycle[port]);
      end
    end
  end

  // Outputs stay low while reset is asserted
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        check(
            !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
              !s_axil_rvalid && !irq && !csr_sched_sq_db_valid && !csr_resp_rq_db_valid &&
              qpc_owner_cfg_valid == '0 && !qpc_resp_mr_valid && qpc_unit_err_ready == '0 &&
              !qpc_retx_drained_ready && csr_unit_event_ready == '0,
            "an output is active in reset");
      end
    end
  end

  // Test steps
  //
  // The steps are methods of one class because a module task is inlined at each of its calls
  // when the coverage build is made, and the nested register and command tasks grew that build
  // past 50 MB of C++. A method is compiled once.
  class tb_steps;

    // Streams of error events and drained notices still running
    int streams_left;

    // Broadcasts of pending QPs run between commands, so they are checked later per QP
    bit broadcasts_deferred;

    // ---------------------------------------------------------------------------
    // AXI4-Lite master
    // ---------------------------------------------------------------------------

    task automatic axil_write(input int address, input int unsigned data, input logic [3:0] strobe,
                              output logic [1:0] response);
      int aw_delay;
      int w_delay;
      int b_delay;
      check(address >= 0 && address < 'h10000, "write address outside the register space");
      aw_delay = $urandom_range(2);
      w_delay  = $urandom_range(2);
      b_delay  = $urandom_range(2);
      fork
        begin
          repeat (aw_delay) @(negedge clk);
          s_axil_awvalid = 1'b1;
          s_axil_awaddr  = 16'(address);
          while (!s_axil_awready) @(negedge clk);
          @(negedge clk);
          s_axil_awvalid = 1'b0;
          s_axil_awaddr  = 16'($urandom);
        end
        begin
          repeat (w_delay) @(negedge clk);
          s_axil_wvalid = 1'b1;
          s_axil_wdata  = data;
          s_axil_wstrb  = strobe;
          while (!s_axil_wready) @(negedge clk);
          @(negedge clk);
          s_axil_wvalid = 1'b0;
          s_axil_wdata  = $urandom;
        end
        begin
          repeat (b_delay) @(negedge clk);
          s_axil_bready = 1'b1;
          while (!s_axil_bvalid) @(negedge clk);
          response = s_axil_bresp;
          @(negedge clk);
          s_axil_bready = 1'b0;
        end
      join
    endtask

    task automatic axil_read(input int address, output int unsigned data);
      int r_delay;
      check(address >= 0 && address < 'h10000, "read address outside the register space");
      r_delay = $urandom_range(2);
      fork
        begin
          s_axil_arvalid = 1'b1;
          s_axil_araddr  = 16'(address);
          while (!s_axil_arready) @(negedge clk);
          @(negedge clk);
          s_axil_arvalid = 1'b0;
          s_axil_araddr  = 16'($urandom);
        end
        begin
          repeat (r_delay) @(negedge clk);
          s_axil_rready = 1'b1;
          while (!s_axil_rvalid) @(negedge clk);
          data = s_axil_rdata;
          check(s_axil_rresp == 2'b00, "read response is not OKAY");
          @(negedge clk);
          s_axil_rready = 1'b0;
        end
      join
    endtask

    // Register write that the model follows
    task automatic reg_write(input int address, input int unsigned data,
                             input logic [3:0] strobe = 4'hF);
      logic [1:0] response;
      axil_write(address, data, strobe, response);
      check(response == 2'b00, $sformatf("write to 0x%03x answered %0d", address, response));
      model_write(address, data, strobe);
    endtask

    task automatic reg_expect(input int address, input int unsigned expected, input string what);
      int unsigned data;
      axil_read(address, data);
      check(data == expected, $sformatf(
            "%s: 0x%03x read 0x%08x, expected 0x%08x", what, address, data, expected));
    endtask

    // ---------------------------------------------------------------------------
    // Table read ports
    // ---------------------------------------------------------------------------

    task automatic read_tables(input int qpn, output tx_hdr_t header, output rx_state_t rx_state);
      check(qpn >= 0 && qpn < 4096, "table read of a QPN outside 12 bits");
      @(negedge clk);
      build_qpc_hdr_read = 1'b1;
      build_qpc_hdr_qpn  = qpn_t'(qpn);
      rx_qpc_state_read  = 1'b1;
      rx_qpc_state_qpn   = qpn_t'(qpn);
      @(negedge clk);
      build_qpc_hdr_read = 1'b0;
      rx_qpc_state_read = 1'b0;
      build_qpc_hdr_qpn = qpn_t'($urandom);
      rx_qpc_state_qpn = qpn_t'($urandom);
      header = qpc_build_hdr;
      rx_state = qpc_rx_state;
    endtask

    task automatic check_tables(input int qpn);
      tx_hdr_t   header;
      rx_state_t rx_state;
      read_tables(qpn, header, rx_state);
      if (qpn >= NUM_QP) begin
        check(rx_state == '0, $sformatf("RX state of out-of-range QPN %0d is not empty", qpn));
        return;
      end
      check(
          rx_state.allocated == model.allocated[qpn] &&
                (!model.allocated[qpn] || (int'(rx_state.state) == model.state[qpn] &&
                                           int'(rx_state.gen) == model.gen[qpn])),
          $sformatf(
          "QP %0d RX state %0d/%0d/%0d, expected %0d/%0d/%0d",
          qpn,
          rx_state.allocated,
          rx_state.state,
          rx_state.gen,
          model.allocated[qpn],
          model.state[qpn],
          model.gen[qpn]
          ));
      if (model.allocated[qpn]) begin
        check(
            header.dest_mac == model.attr[qpn].dest_mac &&
                  header.dest_ip == model.attr[qpn].dest_ip &&
                  header.udp_sport == model.attr[qpn].udp_sport &&
                  header.dest_qpn == model.attr[qpn].dest_qpn,
            $sformatf("QP %0d TX header differs from its attributes", qpn));
      end
    endtask

    // ---------------------------------------------------------------------------
    // Broadcast and event checks
    // ---------------------------------------------------------------------------

    function automatic bit tag_within(tag_t tag, tag_t low, tag_t high);
      return tag_t'(tag - low) <= tag_t'(high - low);
    endfunction

    // Every owner saw exactly the expected broadcasts in order
    task automatic check_broadcasts(input string what, input tag_t arrival_at_start);
      int expected_count;
      expected_count = model.expected_cfgs.size();
      for (int port = 0; port < NumCfgPorts; port++) begin
        check(cfg_log[port].size() == expected_count, $sformatf(
              "%s: owner %0d took %0d broadcasts, expected %0d",
              what,
              port,
              cfg_log[port].size(),
              expected_count
              ));
      end
      for (int index = 0; index < expected_count; index++) begin
        expected_cfg_t item;
        item = model.expected_cfgs[index];
        for (int port = 0; port < NumCfgPorts; port++) begin
          qp_cfg_t seen;
          if (index >= cfg_log[port].size()) continue;
          seen = cfg_log[port][index];
          check(
              seen.kind == item.cfg.kind && seen.qpn == item.cfg.qpn &&
                    seen.gen == item.cfg.gen && seen.attr == item.cfg.attr &&
                    seen.queues == item.cfg.queues && seen.by_command == item.cfg.by_command &&
                    (!item.check_state || seen.state == item.cfg.state),
              $sformatf(
              {
                "%s: owner %0d broadcast %0d is kind %0d QP %0d gen %0d state %0d command %0d, ",
                "expected kind %0d QP %0d gen %0d state %0d command %0d (attributes %s)"
              },
              what,
              port,
              index,
              seen.kind,
              seen.qpn,
              seen.gen,
              seen.state,
              seen.by_command,
              item.cfg.kind,
              item.cfg.qpn,
              item.cfg.gen,
              item.cfg.state,
              item.cfg.by_command,
              seen.attr == item.cfg.attr && seen.queues == item.cfg.queues ? "equal" : "differ"
              ));
          if (item.check_flush && port == 0 && index < cfg_arrival_log.size()) begin
            check(tag_within(seen.flush_tag + 1'b1, arrival_at_start, cfg_arrival_log[index]),
                  $sformatf(
                  "%s: flush tag %0d outside the arrivals %0d to %0d",
                  what,
                  seen.flush_tag,
                  arrival_at_start,
                  cfg_arrival_log[index]
                  ));
          end
        end
      end
      for (int port = 0; port < NumCfgPorts; port++) cfg_log[port].delete();
      cfg_arrival_log.delete();
      model.expected_cfgs.delete();
    endtask

    // Pop every event and compare with the model FIFO
    task automatic drain_events(input string what);
      int unsigned data;
      bit overflow;
      axil_read(RegEventCount, data);
      overflow = model.take_overflow();
      check(data[6:0] == 7'(model.event_fifo.size()) && data[31] == overflow && data[30:7] == '0,
            $sformatf(
            "%s: EVENT_COUNT 0x%08x, expected count %0d overflow %0d",
            what,
            data,
            model.event_fifo.size(),
            overflow
            ));
      while (model.event_fifo.size() != 0) begin
        int unsigned expected;
        expected = model.event_fifo.pop_front();
        axil_read(RegEvent, data);
        check(data == expected, $sformatf(
              "%s: EVENT read 0x%08x, expected 0x%08x", what, data, expected));
      end
      axil_read(RegEvent, data);
      check(data == 0, $sformatf("%s: EVENT read 0x%08x from an empty FIFO", what, data));
    endtask

    // Pop every event and compare with the model FIFO as a set
    task automatic drain_events_any_order(input string what);
      int unsigned data;
      int unsigned expected[$];
      int unsigned seen[$];
      axil_read(RegEventCount, data);
      check(data[6:0] == 7'(model.event_fifo.size()) && data[31] == model.take_overflow(), $sformatf(
            "%s: EVENT_COUNT 0x%08x, expected count %0d", what, data, model.event_fifo.size()));
      while (model.event_fifo.size() != 0) begin
        expected.push_back(model.event_fifo.pop_front());
        axil_read(RegEvent, data);
        seen.push_back(data);
      end
      expected.sort();
      seen.sort();
      check(seen == expected, $sformatf("%s: events differ from the model as a set", what));
      axil_read(RegEvent, data);
      check(data == 0, $sformatf("%s: EVENT read 0x%08x from an empty FIFO", what, data));
    endtask

    // ---------------------------------------------------------------------------
    // Commands
    // ---------------------------------------------------------------------------

    task automatic poll_done(output int unsigned status_value);
      int polls;
      polls = 0;
      do begin
        axil_read(RegCmdStatus, status_value);
        polls++;
      end while (!status_value[8] && polls < PollLimit);
      check(status_value[8] && !status_value[31], "command never completed");
    endtask

    // Run a command and check it against the model
    task automatic run_cmd(input int op);
      cmd_result_t expected;
      logic [1:0] response;
      int unsigned status_value;
      tag_t arrival_at_start;
      string what;
      what = $sformatf("command %0d on QP %0d", op, regs[RegCmdQpn]);
      expected = model.command(
          op,
          regs[RegCmdQpn],
          regs[RegCmdState],
          regs[RegCmdMask],
          regs_attr(),
          regs_queues(),
          regs[RegMrIndex],
          regs_mr()
      );
      arrival_at_start = arrival_next;
      axil_write(RegCmdCtrl, op, 4'hF, response);
      check(response == 2'b00, $sformatf("%s: CMD_CTRL answered %0d", what, response));
      axil_read(RegCmdStatus, status_value);
      check(status_value[31] || status_value[8], $sformatf(
            "%s: CMD_STATUS 0x%08x after the write shows neither BUSY nor DONE", what, status_value));
      if (!status_value[8]) poll_done(status_value);
      last_status = int'(status_value[3:0]);
      status_seen[last_status]++;
      check(last_status == expected.status, $sformatf(
            "%s: status %0d, expected %0d", what, last_status, expected.status));
      if (op == 1 && expected.status == StatusOk) regs[RegCmdQpn] = expected.qpn;
      if (op == 3 && expected.status == StatusOk) begin
        model_query_regs(expected.state, expected.attr, expected.queues);
      end
      if (!broadcasts_deferred) check_broadcasts(what, arrival_at_start);
      check(mr_log.size() == int'(expected.has_mr), $sformatf(
            "%s: %0d MR writes, expected %0d", what, mr_log.size(), expected.has_mr));
      if (expected.has_mr && mr_log.size() != 0) begin
        check(mr_log[0] == expected.mr && mr_log_index[0] == expected.mr_index, $sformatf(
              "%s: MR write differs", what));
      end
      mr_log.delete();
      mr_log_index.delete();
      if (op == 1 || op == 3) begin
        reg_expect(RegCmdQpn, regs[RegCmdQpn], what);
        reg_expect(RegCmdState, regs[RegCmdState], what);
      end
      if (op == 3 && expected.status == StatusOk) begin
        for (int address = RegAttrAccess; address <= RegQPd; address += 4) begin
          if (reg_mask.exists(address)) reg_expect(address, regs[address], what);
        end
      end
      if (expected.status == StatusOk && (op == 1 || op == 2 || op == 4)) begin
        check_tables(op == 1 ? expected.qpn : regs[RegCmdQpn]);
      end
    endtask

    task automatic expect_cmd(input int op, input int expected_status, input string what);
      run_cmd(op);
      check(last_status == expected_status, $sformatf(
            "%s: status %0d, test expected %0d", what, last_status, expected_status));
    endtask

    // Random legal attribute registers
    task automatic write_random_attrs();
      reg_write(RegAttrAccess, $urandom_range(3));
      reg_write(RegAttrDmacLo, $urandom);
      reg_write(RegAttrDmacHi, $urandom_range('hFFFF));
      reg_write(RegAttrDip, $urandom);
      reg_write(RegAttrSport, $urandom_range('hFFFF));
      reg_write(RegAttrPmtu, $urandom_range(PmtuMaxCode, 1));
      reg_write(RegAttrDestQpn, $urandom_range('hFF_FFFF));
      reg_write(RegAttrRqPsn, $urandom_range('hFF_FFFF));
      reg_write(RegAttrSqPsn, $urandom_range('hFF_FFFF));
      reg_write(RegAttrTimers, $urandom & 'h1F_771F);
      reg_write(RegAttrRdAtomic, ($urandom_range(16) << 8) | $urandom_range(16));
    endtask

    task automatic modify(input int qpn, input int target, input int mask, input int expected,
                          input string what);
      reg_write(RegCmdQpn, qpn);
      reg_write(RegCmdState, target);
      reg_write(RegCmdMask, mask);
      expect_cmd(2, expected, what);
    endtask

    // Walk a QP to a state along legal transitions
    task automatic goto_state(input int qpn, input int target);
      int required;
      int optional;
      if (model.state[qpn] == target) return;
      if (target == StateErr) begin
        modify(qpn, StateErr, bit_of(BitState), StatusOk, "walk to ERR");
        return;
      end
      if (model.state[qpn] != StateRst) begin
        modify(qpn, StateRst, bit_of(BitState), StatusOk, "walk to RST");
      end
      for (int step = StateInit; step <= target; step++) begin
        void'(transition_lookup(step == StateInit ? StateRst : step - 1, step, required, optional));
        write_random_attrs();
        modify(qpn, step, bit_of(BitState) | required | (optional & $urandom), StatusOk, $sformatf(
               "walk to %0d", step));
      end
    endtask

    task automatic write_queues(input bit aligned);
      longint unsigned sq_base;
      longint unsigned rq_base;
      longint unsigned scq_base;
      longint unsigned rcq_base;
      sq_base  = {$urandom, $urandom};
      rq_base  = {$urandom, $urandom};
      scq_base = {$urandom, $urandom};
      rcq_base = {$urandom, $urandom};
      if (aligned) begin
        sq_base[6:0]  = '0;
        rq_base[3:0]  = '0;
        scq_base[4:0] = '0;
        rcq_base[4:0] = '0;
      end else begin
        case ($urandom_range(
            3
        ))
          0: sq_base[6:0] = 7'($urandom_range(127, 1));
          1: rq_base[3:0] = 4'($urandom_range(15, 1));
          2: scq_base[4:0] = 5'($urandom_range(31, 1));
          default: rcq_base[4:0] = 5'($urandom_range(31, 1));
        endcase
      end
      reg_write(RegQSqBaseLo, sq_base[31:0]);
      reg_write(RegQSqBaseHi, sq_base[63:32]);
      reg_write(RegQRqBaseLo, rq_base[31:0]);
      reg_write(RegQRqBaseHi, rq_base[63:32]);
      reg_write(RegQScqBaseLo, scq_base[31:0]);
      reg_write(RegQScqBaseHi, scq_base[63:32]);
      reg_write(RegQRcqBaseLo, rcq_base[31:0]);
      reg_write(RegQRcqBaseHi, rcq_base[63:32]);
      reg_write(RegQSizes, $urandom_range('hFF));
      reg_write(RegQPd, $urandom_range('hFFFF));
    endtask

    task automatic create_qp(output int qpn);
      if ($urandom_range(3) == 0) write_queues(1'b1);
      run_cmd(1);
      qpn = (last_status == StatusOk) ? int'(regs[RegCmdQpn]) : -1;
    endtask

    // ---------------------------------------------------------------------------
    // Error events and drain notices
    // ---------------------------------------------------------------------------

    task automatic send_error(input int port, input int qpn, input int event_gen,
                              input err_cause_e cause);
      @(negedge clk);
      unit_qpc_err_valid[port] = 1'b1;
      unit_qpc_err[port] = '{qpn: qpn_t'(qpn), gen: gen_t'(event_gen), cause: cause};
      #1;
      while (!qpc_unit_err_ready[port]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      unit_qpc_err_valid[port] = 1'b0;
      model.error_event(qpn, event_gen, cause);
    endtask

    task automatic send_drained(input int qpn, input int event_gen);
      @(negedge clk);
      retx_qpc_drained_valid = 1'b1;
      retx_qpc_drained_qpn   = qpn_t'(qpn);
      retx_qpc_drained_gen   = gen_t'(event_gen);
      #1;
      while (!qpc_retx_drained_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      retx_qpc_drained_valid = 1'b0;
      model.drained_notice(qpn, event_gen);
    endtask

    task automatic settle(input string what);
      repeat (SettleCycles) @(negedge clk);
      check_broadcasts(what, arrival_next);
    endtask

    // Offer a port's events back to back, a new one in the cycle after each is taken
    task automatic stream_errors(input int port, input qp_err_t events[$]);
      int index;
      bit taken;
      index = 0;
      @(negedge clk);
      while (index < events.size()) begin
        unit_qpc_err_valid[port] = 1'b1;
        unit_qpc_err[port] = events[index];
        #1;
        taken = qpc_unit_err_ready[port];
        @(negedge clk);
        if (taken) begin
          model.error_event(int'(events[index].qpn), int'(events[index].gen), events[index].cause);
          index++;
        end
      end
      unit_qpc_err_valid[port] = 1'b0;
      streams_left--;
    endtask

    // Drained notices alike; only the QPN and generation of each entry are used
    task automatic stream_drained(input qp_err_t events[$]);
      int index;
      bit taken;
      index = 0;
      @(negedge clk);
      while (index < events.size()) begin
        retx_qpc_drained_valid = 1'b1;
        retx_qpc_drained_qpn   = events[index].qpn;
        retx_qpc_drained_gen   = events[index].gen;
        #1;
        taken = qpc_retx_drained_ready;
        @(negedge clk);
        if (taken) begin
          model.drained_notice(int'(events[index].qpn), int'(events[index].gen));
          index++;
        end
      end
      retx_qpc_drained_valid = 1'b0;
      streams_left--;
    endtask

    // Run every port's stream at once; report whether all were taken within the limit, and leave
    // the rest running
    task automatic stream_all(input qp_err_t port_events[NumErrPorts][$],
                              input qp_err_t drained_events[$], input int limit, output bit done);
      streams_left = NumErrPorts + 1;
      for (int port = 0; port < NumErrPorts; port++) begin
        automatic int stream_port = port;
        fork
          stream_errors(stream_port, port_events[stream_port]);
        join_none
      end
      fork
        stream_drained(drained_events);
      join_none
      for (int wait_cycle = 0; wait_cycle < limit && streams_left != 0; wait_cycle++) begin
        @(negedge clk);
      end
      done = streams_left == 0;
    endtask

    // On a stream not taken in time, let the owners go and wait for the stream to end
    function automatic bit stream_taken(input bit done, input string what);
      check(done, what);
      if (!done) owners_held = 1'b0;
      return done;
    endfunction

    // Start a Modify into a state and return once its first broadcast is offered
    task automatic start_modify(input int qpn, input int target, output cmd_result_t expected);
      logic [1:0] response;
      reg_write(RegCmdQpn, qpn);
      reg_write(RegCmdState, target);
      reg_write(RegCmdMask, bit_of(BitState));
      expected = model.command(2, qpn, target, bit_of(BitState), regs_attr(), regs_queues(), 0,
                               regs_mr());
      axil_write(RegCmdCtrl, 2, 4'hF, response);
      check(response == 2'b00, "held Modify refused");
      for (int wait_cycle = 0; wait_cycle < 200 && qpc_owner_cfg_valid == '0; wait_cycle++) begin
        @(negedge clk);
      end
      check(qpc_owner_cfg_valid != '0, "held Modify sent no broadcast");
    endtask

    // Wait until every owner has taken every expected broadcast
    task automatic wait_broadcasts(input string what, input int limit);
      int wait_cycle;
      for (wait_cycle = 0; wait_cycle < limit; wait_cycle++) begin
        bit all_seen;
        all_seen = 1'b1;
        for (int port = 0; port < NumCfgPorts; port++) begin
          if (cfg_log[port].size() < model.expected_cfgs.size()) all_seen = 1'b0;
        end
        if (all_seen) break;
        @(negedge clk);
      end
      check(wait_cycle < limit, $sformatf("%s: broadcasts still missing after %0d cycles", what,
                                          limit));
      repeat (SettleCycles) @(negedge clk);
    endtask

    function automatic bit cfg_equal(qp_cfg_t seen, expected_cfg_t item);
      return seen.kind == item.cfg.kind && seen.qpn == item.cfg.qpn && seen.gen == item.cfg.gen &&
          seen.attr == item.cfg.attr && seen.queues == item.cfg.queues &&
          seen.by_command == item.cfg.by_command && (!item.check_state ||
          seen.state == item.cfg.state);
    endfunction

    // Every owner saw the expected broadcasts, each QP's in order, the QPs in any order
    task automatic check_broadcasts_per_qp(input string what);
      int expected_count;
      expected_count = model.expected_cfgs.size();
      for (int port = 0; port < NumCfgPorts; port++) begin
        check(cfg_log[port].size() == expected_count, $sformatf(
              "%s: owner %0d took %0d broadcasts, expected %0d",
              what,
              port,
              cfg_log[port].size(),
              expected_count
              ));
        if (cfg_log[port].size() != expected_count) continue;
        for (int index = 0; index < expected_count; index++) begin
          int qpn;
          int rank;
          int found;
          qpn  = int'(model.expected_cfgs[index].cfg.qpn);
          rank = 0;
          for (int earlier = 0; earlier < index; earlier++) begin
            if (int'(model.expected_cfgs[earlier].cfg.qpn) == qpn) rank++;
          end
          found = -1;
          for (int position = 0; position < expected_count && found < 0; position++) begin
            if (int'(cfg_log[port][position].qpn) == qpn) begin
              if (rank == 0) found = position;
              rank--;
            end
          end
          check(found >= 0 && cfg_equal(cfg_log[port][found], model.expected_cfgs[index]),
                $sformatf(
                "%s: owner %0d broadcast %0d of QP %0d missing or different", what, port, index, qpn
                ));
        end
      end
    endtask

    function automatic void clear_broadcasts();
      for (int port = 0; port < NumCfgPorts; port++) cfg_log[port].delete();
      cfg_arrival_log.delete();
      model.expected_cfgs.delete();
    endfunction

    // Pop every event; each QP's events must come in the model's order, the QPs in any order
    task automatic drain_events_per_qp(input string what);
      int unsigned data;
      int unsigned expected[$];
      int unsigned seen[$];
      axil_read(RegEventCount, data);
      check(data[6:0] == 7'(model.event_fifo.size()) && data[31] == model.take_overflow(), $sformatf(
            "%s: EVENT_COUNT 0x%08x, expected count %0d", what, data, model.event_fifo.size()));
      while (model.event_fifo.size() != 0) begin
        expected.push_back(model.event_fifo.pop_front());
        axil_read(RegEvent, data);
        seen.push_back(data);
      end
      for (int index = 0; index < expected.size(); index++) begin
        int unsigned expected_of_qp[$];
        int unsigned seen_of_qp[$];
        expected_of_qp = expected.find(item) with (item[11:0] == expected[index][11:0]);
        seen_of_qp = seen.find(item) with (item[11:0] == expected[index][11:0]);
        check(seen_of_qp == expected_of_qp, $sformatf(
              "%s: events of QP %0d differ from the model", what, expected[index][11:0]));
      end
      expected.sort();
      seen.sort();
      check(seen == expected, $sformatf("%s: events differ from the model as a set", what));
      axil_read(RegEvent, data);
      check(data == 0, $sformatf("%s: EVENT read 0x%08x from an empty FIFO", what, data));
    endtask

    // ---------------------------------------------------------------------------
    // Reset
    // ---------------------------------------------------------------------------

    task automatic apply_reset(input int cycles);
      #3;
      rst_n = 1'b0;
      #1;
      check(
          !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
                !s_axil_rvalid && !irq && !csr_sched_sq_db_valid && !csr_resp_rq_db_valid &&
                qpc_owner_cfg_valid == '0 && !csr_qpc_cmd_valid,
          "outputs did not fall with the reset");
      s_axil_awvalid = 1'b0;
      s_axil_wvalid = 1'b0;
      s_axil_arvalid = 1'b0;
      s_axil_bready = 1'b0;
      s_axil_rready = 1'b0;
      unit_qpc_err_valid = '0;
      retx_qpc_drained_valid = 1'b0;
      tb_event_valid = '0;
      tb_count = '0;
      tb_fatal_set = 1'b0;
      for (int port = 0; port < NumCfgPorts; port++) cfg_log[port].delete();
      cfg_arrival_log.delete();
      mr_log.delete();
      mr_log_index.delete();
      sq_db_log.delete();
      rq_db_log.delete();
      reset_model();
      for (int port = 0; port < NumCfgPorts; port++) begin
        init_done_cycle[port] = longint'($urandom_range(SweepLimit - 40, NUM_QP / 2));
      end
      init_done_cycle[$urandom_range(NumCfgPorts-1)] = longint'(SweepLimit) - 30;
      repeat (cycles) @(negedge clk);
      reset_release_cycle = cycle;
      rst_n = 1'b1;
    endtask

    // An access in the first cycle after reset waits and then gets the sweep rules
    task automatic test_first_cycle_access();
      int unsigned data;
      logic [1:0] response;
      $display("[%0d] first-cycle access after reset", cycle);
      s_axil_arvalid = 1'b1;
      s_axil_araddr  = 16'(RegStatus);
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = 16'(RegSqDoorbell);
      s_axil_wvalid  = 1'b1;
      s_axil_wdata   = 32'h0003_0005;
      s_axil_wstrb   = 4'hF;
      s_axil_bready  = 1'b1;
      s_axil_rready  = 1'b1;
      check(!s_axil_arready && !s_axil_awready && !s_axil_wready,
            "ready high in the first cycle after reset");
      fork
        begin
          while (!s_axil_arready) @(negedge clk);
          @(negedge clk);
          s_axil_arvalid = 1'b0;
          while (!s_axil_rvalid) @(negedge clk);
          data = s_axil_rdata;
          @(negedge clk);
        end
        begin
          while (!s_axil_awready) @(negedge clk);
          @(negedge clk);
          s_axil_awvalid = 1'b0;
          s_axil_wvalid  = 1'b0;
          while (!s_axil_bvalid) @(negedge clk);
          response = s_axil_bresp;
          @(negedge clk);
        end
      join
      s_axil_bready = 1'b0;
      s_axil_rready = 1'b0;
      check(data == 32'h1, $sformatf("STATUS read 0x%08x right after reset", data));
      check(response == 2'b10, "doorbell right after reset was not refused");
    endtask

    // ---------------------------------------------------------------------------
    // Tests
    // ---------------------------------------------------------------------------

    task automatic test_sweep();
      logic [1:0] response;
      int unsigned data;
      longint last_init_done;
      $display("[%0d] init sweep: refused writes, working reads", cycle);
      axil_write(RegSqDoorbell, 32'h0002_0001, 4'hF, response);
      check(response == 2'b10, "SQ doorbell during the sweep not refused");
      axil_write(RegRqDoorbell, 32'h0002_0001, 4'hF, response);
      check(response == 2'b10, "RQ doorbell during the sweep not refused");
      axil_write(RegCmdCtrl, 32'h1, 4'hF, response);
      check(response == 2'b10, "CMD_CTRL during the sweep not refused");
      reg_write(RegLocalIp, 32'h0A00_0001);
      reg_expect(RegLocalIp, 32'h0A00_0001, "write during the sweep");
      reg_expect(RegStatus, 32'h1, "STATUS during the sweep");
      reg_expect(RegId, 32'h52435A01, "ID");
      reg_expect(RegCaps, {8'd0, 8'd16, 8'd16, 1'b0, 3'(PmtuMaxCode), 4'($clog2(NUM_QP))}, "CAPS");
      foreach (reg_mask[address]) reg_expect(address, regs[address], "reset value");
      reg_expect(RegCmdStatus, 0, "CMD_STATUS reset value");
      reg_expect(RegEventCount, 0, "EVENT_COUNT reset value");
      check(qpc_csr_init_busy, "sweep ended before the slowest owner finished");

      // Wait for the sweep end and compare it with the owners
      data = 1;
      while (data[0]) axil_read(RegStatus, data);
      last_init_done = 0;
      foreach (init_done_cycle[port]) begin
        if (init_done_cycle[port] > last_init_done) last_init_done = init_done_cycle[port];
      end
      check(cycle - reset_release_cycle >= last_init_done,
            "INIT_BUSY cleared before every owner was done");
      check(cycle - reset_release_cycle <= last_init_done + 20, $sformatf(
            "INIT_BUSY cleared late, %0d cycles after reset", cycle - reset_release_cycle));
      check(cycle - reset_release_cycle <= longint'(SweepLimit),
            "sweep longer than the specified bound");
      check(data == 0, $sformatf("STATUS 0x%08x after the sweep", data));
      check(!sweep_seen_doorbell && !sweep_seen_cmd, "a refused write took effect in the sweep");
      for (int qpn = 0; qpn < NUM_QP; qpn += (NUM_QP / 16)) check_tables(qpn);
      check_tables(4095);
      check_tables(NUM_QP == 4096 ? 0 : NUM_QP);
    endtask

    task automatic test_registers();
      int addresses[$];
      $display("[%0d] registers: strobes, reset values, read-only and unlisted addresses", cycle);
      foreach (reg_mask[address]) begin
        if (address != RegControl) addresses.push_back(address);
      end
      repeat (300) begin
        int address;
        address = addresses[$urandom_range(addresses.size()-1)];
        if ($urandom_range(1) == 1) begin
          reg_write(address, $urandom, 4'($urandom));
        end else begin
          reg_expect(address, regs[address], "random register read");
        end
      end
      foreach (reg_mask[address]) reg_expect(address, regs[address], "register after writes");

      // Read-only registers ignore writes
      reg_write(RegId, $urandom);
      reg_write(RegCaps, $urandom);
      reg_write(RegStatus, $urandom);
      reg_write(RegCmdStatus, $urandom);
      reg_write(RegEventCount, $urandom);
      reg_write(RegCounterBase + 4, $urandom);
      reg_expect(RegId, 32'h52435A01, "ID after a write");
      reg_expect(RegStatus, 0, "STATUS after a write");
      reg_expect(RegCmdStatus, 0, "CMD_STATUS after a write");
      reg_expect(RegCounterBase + 4, 0, "counter after a write");

      // Unlisted addresses read 0 and ignore writes
      repeat (40) begin
        int address;
        address = $urandom_range('hFFFC) & ~3;
        if (reg_mask.exists(
                address
            ) || address <= RegIpFields || address == RegSqDoorbell || address == RegRqDoorbell ||
                (address >= RegCmdCtrl && address <= RegCmdState) || address == RegEvent ||
                address == RegEventCount ||
                (address >= RegCounterBase && address < RegCounterBase + 4 * NUM_COUNTERS)) begin
          continue;
        end
        reg_write(address, $urandom);
        reg_expect(address, 0, "unlisted address");
      end
      foreach (reg_mask[address]) reg_expect(address, regs[address], "register after unlisted");

      // Global configuration follows the registers
      @(negedge clk);
      check(
          csr_all_cfg.local_mac == {regs[RegLocalMacHi][15:0], regs[RegLocalMacLo]} &&
                csr_all_cfg.local_ip == regs[RegLocalIp] &&
                csr_all_cfg.pkey == regs[RegPkey][15:0] &&
                csr_all_cfg.drr_quantum == regs[RegDrrQuantum][15:0] &&
                csr_all_cfg.tx_start_beats == regs[RegTxStart][6:0] &&
                csr_all_cfg.ip_ttl == regs[RegIpFields][7:0] &&
                csr_all_cfg.ip_dscp_ecn == regs[RegIpFields][15:8],
          "global configuration differs from the registers");
    endtask

    task automatic test_doorbells();
      logic [1:0] response;
      doorbell_t expected_sq[$];
      doorbell_t expected_rq[$];
      int writes_done;
      longint start_cycle;
      $display("[%0d] doorbells: order, strobes, rate", cycle);
      repeat (60) begin
        int unsigned data;
        bit sq;
        data = $urandom;
        sq   = $urandom_range(1) == 1;
        if ($urandom_range(9) == 0) begin
          axil_write(sq ? RegSqDoorbell : RegRqDoorbell, data, 4'($urandom_range(14)), response);
          check(response == 2'b10, "doorbell with partial strobes not refused");
        end else begin
          axil_write(sq ? RegSqDoorbell : RegRqDoorbell, data, 4'hF, response);
          check(response == 2'b00, "doorbell refused");
          if (sq) expected_sq.push_back('{qpn: data[27:16], producer_index: data[15:0]});
          else expected_rq.push_back('{qpn: data[27:16], producer_index: data[15:0]});
        end
      end
      repeat (20) @(negedge clk);
      check(sq_db_log == expected_sq, $sformatf(
            "SQ doorbells differ: %0d seen, %0d expected", sq_db_log.size(), expected_sq.size()));
      check(rq_db_log == expected_rq, $sformatf(
            "RQ doorbells differ: %0d seen, %0d expected", rq_db_log.size(), expected_rq.size()));
      sq_db_log.delete();
      rq_db_log.delete();
      expected_sq.delete();

      // Back-to-back SQ doorbells with a ready consumer
      sink_always_ready = 1'b1;
      @(negedge clk);
      s_axil_bready = 1'b1;
      s_axil_awvalid = 1'b1;
      s_axil_awaddr = 16'(RegSqDoorbell);
      s_axil_wvalid = 1'b1;
      s_axil_wstrb = 4'hF;
      s_axil_wdata = 32'h0001_0000;
      writes_done = 0;
      start_cycle = cycle;
      while (writes_done < 100) begin
        bit aw_fire;
        aw_fire = s_axil_awready && s_axil_wready;
        check(s_axil_awready == s_axil_wready, "write channels accepted apart");
        @(negedge clk);
        if (aw_fire) begin
          expected_sq.push_back('{qpn: s_axil_wdata[27:16], producer_index: s_axil_wdata[15:0]});
          writes_done++;
          s_axil_wdata = {4'd0, 12'($urandom), 16'(writes_done)};
        end
        check(!s_axil_bvalid || s_axil_bresp == 2'b00, "doorbell burst refused");
      end
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      $display("[%0d] 100 doorbells in %0d cycles", cycle, cycle - start_cycle);
      check(cycle - start_cycle <= 204, $sformatf("100 doorbells took %0d cycles", cycle - start_cycle
            ));
      repeat (5) @(negedge clk);
      s_axil_bready = 1'b0;
      sink_always_ready = 1'b0;
      check(sq_db_log == expected_sq, "burst doorbells differ");
      sq_db_log.delete();
    endtask

    task automatic test_basic_commands();
      logic [1:0] response;
      int free_qpns[6];
      $display("[%0d] commands: NOP, bad codes, strobes", cycle);
      expect_cmd(0, StatusOk, "NOP");
      for (int op = 7; op < 16; op++) expect_cmd(op, StatusBadOp, "bad op code");
      axil_write(RegCmdCtrl, 0, 4'h7, response);
      check(response == 2'b10, "CMD_CTRL with partial strobes not refused");
      reg_expect(RegCmdStatus, 32'h0000_0100 | StatusBadOp, "CMD_STATUS after a refused write");

      // QPNs that name no QP
      free_qpns = '{0, 1, 2, NUM_QP - 1, NUM_QP, 4095};
      foreach (free_qpns[index]) begin
        int qpn;
        qpn = free_qpns[index];
        reg_write(RegCmdQpn, qpn);
        expect_cmd(3, StatusBadQpn, "Query of a free QPN");
        expect_cmd(4, StatusBadQpn, "Destroy of a free QPN");
        reg_write(RegCmdMask, bit_of(BitState));
        reg_write(RegCmdState, StateErr);
        expect_cmd(2, StatusBadQpn, "Modify of a free QPN");
      end
    endtask

    // Create until the free list is empty
    task automatic test_create_all(output int qpns[$]);
      int qpn;
      int expected_qpn;
      $display("[%0d] Create until the free list is empty (%0d QPs)", cycle, NUM_QP - 2);
      write_queues(1'b0);
      expect_cmd(1, StatusBadAttr, "Create with a misaligned base");
      write_queues(1'b1);
      expected_qpn = 2;
      repeat (NUM_QP - 2) begin
        create_qp(qpn);
        check(qpn == expected_qpn, $sformatf(
              "Create returned QPN %0d, expected %0d", qpn, expected_qpn));
        qpns.push_back(qpn);
        expected_qpn++;
      end
      expect_cmd(1, StatusNoQpn, "Create with the free list empty");
      write_queues(1'b0);
      expect_cmd(1, StatusBadAttr, "misaligned Create with the free list empty");
      write_queues(1'b1);
      for (int index = 0; index < 8; index++) begin
        reg_write(RegCmdQpn, qpns[$urandom_range(qpns.size()-1)]);
        expect_cmd(3, StatusOk, "Query after Create");
      end
    endtask

    // Every transition from every state with each kind of mask
    task automatic test_transitions(input int qpn);
      int required;
      int optional;
      int mask;
      int other;
      $display("[%0d] Modify: every transition and mask rule on QP %0d", cycle, qpn);
      for (int from = StateRst; from <= StateErr; from ++) begin
        if (from == StateSqe) continue;
        for (int target = 0; target < 8; target++) begin
          for (int variant = 0; variant < 5; variant++) begin
            goto_state(qpn, from);
            write_random_attrs();
            void'(transition_lookup(from, target, required, optional));
            mask = bit_of(BitState) | required;
            case (variant)
              1: mask |= optional;
              2: begin
                if (required == 0) continue;
                do other = $urandom_range(12, 1); while (!required[other]);
                mask &= ~bit_of(other);
              end
              3: begin
                if ((required | optional) == 'h1FFE) continue;
                do
                other = $urandom_range(12, 1);
                while (((required | optional) & bit_of(
                    other
                )) != 0);
                mask |= bit_of(other);
              end
              4: begin
                if (mask[BitPmtu]) begin
                  other = $urandom_range(2);
                  reg_write(RegAttrPmtu, other == 0 ? 0 : other + 5);
                end else if (mask[BitMaxRdAtomic]) reg_write(RegAttrRdAtomic, $urandom_range(31, 17));
                else if (mask[BitMaxDestRdAtomic]) begin
                  reg_write(RegAttrRdAtomic, $urandom_range(31, 17) << 8);
                end else continue;
              end
              default: ;
            endcase
            reg_write(RegCmdQpn, qpn);
            reg_write(RegCmdState, target);
            reg_write(RegCmdMask, mask);
            run_cmd(2);
            // A refused Modify changes nothing, which the Query shows
            run_cmd(3);
          end
        end

        // Without the STATE bit the target is the current state
        goto_state(qpn, from);
        void'(transition_lookup(from, from, required, optional));
        write_random_attrs();
        mask = optional & $urandom;
        reg_write(RegCmdQpn, qpn);
        reg_write(RegCmdMask, mask);
        run_cmd(2);
      end
      drain_events("transitions");
    endtask

    // SQD to SQD waits for the drained notice
    task automatic test_drained(input int qpn);
      $display("[%0d] SQD: BUSY until SQ_DRAINED, stale and late notices", cycle);
      goto_state(qpn, StateSqd);
      write_random_attrs();
      modify(qpn, StateSqd, bit_of(BitState) | bit_of(BitPath), StatusBusy, "SQD change early");
      modify(qpn, StateSqd, bit_of(BitTimeout), StatusBusy, "SQD change early, no STATE");
      send_drained(qpn, (model.gen[qpn] + 255) % 256);
      settle("stale drained notice");
      modify(qpn, StateSqd, bit_of(BitPath), StatusBusy, "SQD change after a stale notice");
      send_drained(qpn, model.gen[qpn]);
      settle("drained notice");
      send_drained(qpn, model.gen[qpn]);
      settle("second drained notice");
      write_random_attrs();
      modify(qpn, StateSqd, bit_of(BitState) | bit_of(BitPath) | bit_of(BitMaxDestRdAtomic), StatusOk,
             "SQD change after the notice");
      check_tables(qpn);
      modify(qpn, StateRts, bit_of(BitState), StatusOk, "SQD to RTS");
      send_drained(qpn, model.gen[qpn]);
      settle("notice outside SQD");
      modify(qpn, StateSqd, bit_of(BitState), StatusOk, "RTS to SQD again");
      modify(qpn, StateSqd, bit_of(BitPath), StatusBusy, "SQD change before the new notice");
      drain_events("drained");
    endtask

    // A change into ERR or RST waits for the drain tag and the write fence
    task automatic test_flush_wait(input int qpn, input int target, input tag_t start_tag);
      logic [1:0] response;
      int unsigned status_value;
      cmd_result_t expected;
      logic [WriteCountW-1:0] fence;
      tag_t arrival_at_start;
      string what;
      what = $sformatf("flush wait into %0d from tag %0d", target, start_tag);
      $display("[%0d] %s", cycle, what);

      goto_state(qpn, StateRts);
      drain_events("before the flush wait");

      // The builder and the read-response engine still have frames out, which no other
      // command waits for
      tx_busy = 1'b1;
      rresp_busy = 1'b1;
      expect_cmd(0, StatusOk, "NOP while the builder has frames out");
      modify(qpn, StateRts, bit_of(BitState), StatusOk, "RTS to RTS while the builder has frames out");
      @(negedge clk);
      traffic_free_run = 1'b0;
      arrival_next = start_tag;
      drain_next = start_tag - 7;
      write_issued = 100;
      write_responded = 97;
      repeat (4) @(negedge clk);

      reg_write(RegCmdQpn, qpn);
      reg_write(RegCmdState, target);
      reg_write(RegCmdMask, bit_of(BitState));
      expected =
          model.command(2, qpn, target, bit_of(BitState), regs_attr(), regs_queues(), 0, regs_mr());
      arrival_at_start = arrival_next;
      axil_write(RegCmdCtrl, 2, 4'hF, response);
      check(response == 2'b00, "flush Modify refused");

      // A second command while busy is refused
      axil_write(RegCmdCtrl, 0, 4'hF, response);
      check(response == 2'b10, "CMD_CTRL while busy not refused");
      reg_expect(RegStatus, 32'h4, "STATUS while a command runs");

      // New frames keep arriving but the drain stays behind the recorded tag
      repeat (40) begin
        @(negedge clk);
        if ($urandom_range(3) == 0) arrival_next = arrival_next + 1'b1;
      end
      axil_read(RegCmdStatus, status_value);
      check(status_value[31] && !status_value[8], "Modify completed before the drain");
      drain_next   = start_tag - 1;
      write_issued = 104;
      repeat (30) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(status_value[31], "Modify completed with the last frame undrained");

      // Drain passes the tag; later writes are not waited for
      drain_next = start_tag;
      repeat (6) @(negedge clk);
      write_issued = 130;
      fence = 104;
      repeat (30) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(status_value[31], "Modify completed before the write fence");
      write_responded = fence - 1;
      repeat (30) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(status_value[31], "Modify completed one write response early");
      write_responded = fence;
      repeat (30) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(status_value[31], "Modify completed before the builder's frames had left");

      // The builder reports its frames gone, then the read-response engine
      tx_busy = 1'b0;
      repeat (30) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(status_value[31], "Modify completed before the read-response frames had left");
      rresp_busy = 1'b0;
      repeat (8) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(!status_value[31] && status_value[8] && status_value[3:0] == 4'(expected.status),
            $sformatf("Modify did not complete at the fence: CMD_STATUS 0x%08x", status_value));
      check_broadcasts(what, arrival_at_start);
      check_tables(qpn);
      drain_events(what);

      // Let traffic settle again
      @(negedge clk);
      drain_next = arrival_next;
      write_responded = write_issued;
      traffic_free_run = 1'b1;
    endtask

    // A Modify into RST records its write fence only once the completion writer's report of the
    // CQEs ahead of its row reset has fallen, and no other command waits for that report
    task automatic test_cqe_fence(input int qpn, input int other);
      logic [1:0] response;
      int unsigned status_value;
      cmd_result_t expected;
      tag_t arrival_at_start;
      string what;
      what = "write fence behind the CQE report";
      $display("[%0d] %s", cycle, what);

      goto_state(qpn, StateRts);
      goto_state(other, StateRts);
      drain_events("before the CQE report");
      @(negedge clk);
      traffic_free_run = 1'b0;
      drain_next = arrival_next;
      write_issued = 200;
      write_responded = 200;
      cqe_busy = 1'b1;
      repeat (4) @(negedge clk);
      expect_cmd(0, StatusOk, "NOP while the completion writer reports CQEs");
      modify(other, StateRts, bit_of(BitState), StatusOk,
             "RTS to RTS while the completion writer reports CQEs");

      reg_write(RegCmdQpn, qpn);
      reg_write(RegCmdState, StateRst);
      reg_write(RegCmdMask, bit_of(BitState));
      expected = model.command(2, qpn, StateRst, bit_of(BitState), regs_attr(), regs_queues(), 0,
                               regs_mr());
      arrival_at_start = arrival_next;
      axil_write(RegCmdCtrl, 2, 4'hF, response);
      check(response == 2'b00, "Modify into RST refused");

      // CQEs reach the write queue and are answered while the report stands
      repeat (20) @(negedge clk);
      write_issued = 205;
      repeat (4) @(negedge clk);
      write_responded = 205;
      repeat (30) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(status_value[31],
            "Modify into RST completed while CQEs ahead of its reset were reported");

      // The last CQEs are taken as the report falls, and later writes are not waited for
      write_issued = 208;
      cqe_busy = 1'b0;
      repeat (6) @(negedge clk);
      write_issued = 230;
      repeat (30) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(status_value[31], "Modify into RST completed before the CQEs' write responses");
      write_responded = 207;
      repeat (30) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(status_value[31], "Modify into RST completed one write response early");
      write_responded = 208;
      repeat (8) @(negedge clk);
      axil_read(RegCmdStatus, status_value);
      check(!status_value[31] && status_value[8] && status_value[3:0] == 4'(expected.status),
            $sformatf("Modify into RST did not complete at the fence: CMD_STATUS 0x%08x",
                      status_value));
      check_broadcasts(what, arrival_at_start);
      check_tables(qpn);
      drain_events(what);

      // Let traffic settle again
      @(negedge clk);
      drain_next = arrival_next;
      write_responded = write_issued;
      traffic_free_run = 1'b1;
    endtask

    // QPNs freed by Destroy come back last
    task automatic test_destroy(ref int qpns[$]);
      int first;
      int second;
      int qpn;
      $display("[%0d] Destroy: refused outside RST, QPN reuse as late as possible", cycle);
      first = qpns[$urandom_range(qpns.size()-1)];
      do second = qpns[$urandom_range(qpns.size()-1)]; while (second == first);
      for (int state = StateInit; state <= StateErr; state++) begin
        if (state == StateSqe) continue;
        goto_state(first, state);
        reg_write(RegCmdQpn, first);
        expect_cmd(4, StatusBadState, $sformatf("Destroy in state %0d", state));
      end
      goto_state(first, StateRst);
      reg_write(RegCmdQpn, first);
      expect_cmd(4, StatusOk, "Destroy in RST");
      expect_cmd(4, StatusBadQpn, "second Destroy");
      expect_cmd(3, StatusBadQpn, "Query after Destroy");
      check_tables(first);
      goto_state(second, StateErr);
      goto_state(second, StateRst);
      reg_write(RegCmdQpn, second);
      expect_cmd(4, StatusOk, "Destroy of the second QP");

      // The list holds the two in Destroy order
      create_qp(qpn);
      check(qpn == first, $sformatf("reuse gave QPN %0d, expected %0d", qpn, first));
      create_qp(qpn);
      check(qpn == second, $sformatf("reuse gave QPN %0d, expected %0d", qpn, second));
      expect_cmd(1, StatusNoQpn, "Create after reuse");

      // Free a block and refill: the oldest freed comes first
      for (int index = 0; index < 6; index++) begin
        goto_state(qpns[index], StateRst);
        reg_write(RegCmdQpn, qpns[index]);
        expect_cmd(4, StatusOk, "Destroy of a block");
      end
      for (int index = 0; index < 6; index++) begin
        create_qp(qpn);
        check(qpn == qpns[index], $sformatf("refill gave QPN %0d, expected %0d", qpn, qpns[index]));
      end
      drain_events("destroy");
    endtask

    // Every refusal by state, QPN or order of checks, each followed by a Query of what is left
    task automatic test_refusals(ref int qpns[$]);
      int qpn;
      int fresh;
      int freed;
      $display("[%0d] refusals: state, freed QPN, order of checks, reuse", cycle);
      qpn = qpns[$urandom_range(qpns.size()-1)];

      // Destroy outside RST leaves the QP as it was
      for (int state = StateInit; state <= StateErr; state++) begin
        if (state == StateSqe) continue;
        goto_state(qpn, state);
        reg_write(RegCmdQpn, qpn);
        expect_cmd(4, StatusBadState, $sformatf("Destroy in state %0d", state));
        expect_cmd(3, StatusOk, $sformatf("Query after a refused Destroy in state %0d", state));
        check(int'(regs[RegCmdState]) == state, "refused Destroy changed the state");
      end

      // SQD to SQD: no attribute is legal at once, a bad value or bit comes before BUSY
      goto_state(qpn, StateSqd);
      modify(qpn, StateSqd, bit_of(BitState), StatusOk, "SQD to SQD without attributes");
      reg_write(RegAttrPmtu, 0);
      modify(qpn, StateSqd, bit_of(BitState) | bit_of(BitPmtu), StatusBadAttr,
             "SQD to SQD with the PMTU bit before the drain");
      reg_write(RegAttrRdAtomic, 32'h0000_0011);
      modify(qpn, StateSqd, bit_of(BitState) | bit_of(BitMaxRdAtomic), StatusBadAttr,
             "SQD to SQD max_rd_atomic 17 before the drain");
      modify(qpn, StateSqd, bit_of(BitState) | bit_of(BitDestQpn), StatusBadAttr,
             "SQD to SQD with DEST_QPN before the drain");
      modify(qpn, StateSqd, bit_of(BitState) | bit_of(BitTimeout), StatusBusy,
             "SQD to SQD with TIMEOUT before the drain");
      modify(qpn, 7, bit_of(BitState) | bit_of(BitTimeout), StatusBadState,
             "state code 7 from SQD before the drain");
      reg_write(RegCmdQpn, qpn);
      expect_cmd(3, StatusOk, "Query after the SQD refusals");

      // A freed QPN is refused before its state or attributes are looked at
      goto_state(qpn, StateRst);
      reg_write(RegCmdQpn, qpn);
      expect_cmd(4, StatusOk, "Destroy for the refusal test");
      freed = qpn;
      modify(freed, StateInit, bit_of(BitState) | bit_of(BitAccess), StatusBadQpn,
             "Modify of a freed QPN");
      modify(freed, 7, bit_of(BitState) | bit_of(BitDestQpn), StatusBadQpn,
             "illegal Modify of a freed QPN");
      modify(freed, StateRst, bit_of(BitState), StatusBadQpn, "Modify into RST of a freed QPN");
      reg_write(RegCmdQpn, freed);
      expect_cmd(3, StatusBadQpn, "Query of a freed QPN");
      expect_cmd(4, StatusBadQpn, "Destroy of a freed QPN");
      for (int op = 7; op < 16; op += 4) expect_cmd(op, StatusBadOp, "bad op code on a freed QPN");

      // The reused QPN starts in RST with zero attributes and the new queues
      write_queues(1'b1);
      write_random_attrs();
      reg_write(RegCmdState, StateRts);
      run_cmd(1);
      fresh = (last_status == StatusOk) ? int'(regs[RegCmdQpn]) : -1;
      check(fresh == freed, $sformatf("reuse gave QPN %0d, expected %0d", fresh, freed));
      expect_cmd(3, StatusOk, "Query of the reused QPN");
      check(regs[RegCmdState] == StateRst, "reused QPN not in RST");
      check(
          regs[RegAttrAccess] == 0 && regs[RegAttrPmtu] == 0 && regs[RegAttrDestQpn] == 0 &&
                regs[RegAttrRqPsn] == 0 && regs[RegAttrSqPsn] == 0 && regs[RegAttrTimers] == 0,
          "reused QPN kept attributes of the old QP");
      modify(fresh, StateRts, bit_of(BitState), StatusBadState, "RST to RTS on the reused QPN");
      modify(fresh, StateRst, bit_of(BitState) | bit_of(BitAccess), StatusBadAttr,
             "RST to RST with an attribute");
      modify(fresh, StateErr, bit_of(BitState) | bit_of(BitPath), StatusBadAttr,
             "RST to ERR with an attribute");
      modify(fresh, StateRst, bit_of(BitState), StatusOk, "RST to RST");
      reg_write(RegCmdQpn, fresh);
      expect_cmd(3, StatusOk, "Query after RST to RST");
      drain_events("refusals");
    endtask

    // Errors move a QP to ERR only with its current generation
    task automatic test_errors(ref int qpns[$]);
      int qpn;
      int other;
      $display("[%0d] error events: causes, stale generations, ports", cycle);
      for (int cause = 1; cause <= 11; cause++) begin
        qpn = qpns[$urandom_range(qpns.size()-1)];
        goto_state(qpn, StateInit + $urandom_range(3));
        send_error($urandom_range(NumErrPorts - 1), qpn, (model.gen[qpn] + 1) % 256,
                   err_cause_e'(cause));
        settle("stale error");
        send_error($urandom_range(NumErrPorts - 1), qpn, model.gen[qpn], err_cause_e'(cause));
        settle($sformatf("error cause %0d", cause));
        check_tables(qpn);
        send_error($urandom_range(NumErrPorts - 1), qpn, model.gen[qpn], err_cause_e'(cause));
        settle("error in ERR");
      end

      // A Modify into ERR written just behind an error event of the same QP runs from ERR into
      // ERR, and its broadcast is a command's change into ERR
      qpn = qpns[$urandom_range(qpns.size()-1)];
      goto_state(qpn, StateRts);
      reg_write(RegCmdQpn, qpn);
      reg_write(RegCmdState, StateErr);
      reg_write(RegCmdMask, bit_of(BitState));
      send_error($urandom_range(NumErrPorts - 1), qpn, model.gen[qpn], ERR_CAUSE_RETRY_EXC);
      expect_cmd(2, StatusOk, "Modify into ERR behind an error event");
      check_tables(qpn);

      // An error from before a reset is stale after it
      qpn = qpns[0];
      goto_state(qpn, StateRts);
      other = model.gen[qpn];
      goto_state(qpn, StateRst);
      goto_state(qpn, StateRts);
      send_error(0, qpn, other, ERR_CAUSE_RETRY_EXC);
      settle("error from an older generation");
      send_error(1, qpn, model.gen[qpn], ERR_CAUSE_RETRY_EXC);
      settle("error after reset");
      goto_state(qpn, StateRst);
      send_error(2, qpn, model.gen[qpn], ERR_CAUSE_HOST_READ);
      settle("error in RST");

      // Errors for QPNs that are not allocated or out of range
      send_error(3, 1, 0, ERR_CAUSE_BAD_RESP);
      send_error(3, NUM_QP - 1 + (NUM_QP < 4096 ? 1 : 0), 0, ERR_CAUSE_BAD_RESP);
      settle("error for a free QPN");

      // Every port at once on different QPs
      begin
        int targets[NumErrPorts];
        for (int port = 0; port < NumErrPorts; port++) begin
          targets[port] = qpns[port+1];
          goto_state(targets[port], StateRts);
        end
        drain_events("before port errors");
        @(negedge clk);
        fork
          send_error(0, targets[0], model.gen[targets[0]], ERR_CAUSE_LOC_ACCESS);
          send_error(1, targets[1], model.gen[targets[1]], ERR_CAUSE_LOC_ACCESS);
          send_error(2, targets[2], model.gen[targets[2]], ERR_CAUSE_LOC_ACCESS);
          send_error(3, targets[3], model.gen[targets[3]], ERR_CAUSE_LOC_ACCESS);
        join
        repeat (SettleCycles) @(negedge clk);
        for (int port = 0; port < NumErrPorts; port++) begin
          check(model.state[targets[port]] == StateErr, "port error lost in the model");
          check_tables(targets[port]);
        end
        // Order between ports is free, so compare as a set
        model.expected_cfgs.delete();
        for (int port = 0; port < NumCfgPorts; port++) begin
          check(cfg_log[port].size() == NumErrPorts, "port errors broadcast count");
          cfg_log[port].delete();
        end
        cfg_arrival_log.delete();
        begin
          int unsigned data;
          int seen[$];
          axil_read(RegEventCount, data);
          check(data[6:0] == 7'(model.event_fifo.size()), "events from port errors");
          repeat (model.event_fifo.size()) begin
            axil_read(RegEvent, data);
            check(
                data[31] && data[19:16] == 4'(EventQpAccessErr) && data[30:20] == '0 &&
                      data[15:12] == '0,
                "port error event code");
            seen.push_back(int'(data[11:0]));
          end
          seen.sort();
          foreach (seen[index]) begin
            int sorted_targets[$];
            foreach (targets[port]) sorted_targets.push_back(targets[port]);
            sorted_targets.sort();
            check(seen[index] == sorted_targets[index], "port error event QPNs");
          end
          model.event_fifo.delete();
        end
      end

      // An error while a command waits for its flush
      qpn   = qpns[5];
      other = qpns[6];
      goto_state(qpn, StateRts);
      goto_state(other, StateRts);
      drain_events("before the error in a flush wait");
      @(negedge clk);
      traffic_free_run = 1'b0;
      drain_next = arrival_next - 3;
      begin
        logic [1:0] response;
        logic [31:0] status_value;
        cmd_result_t expected;
        tag_t arrival_at_start;
        reg_write(RegCmdQpn, qpn);
        reg_write(RegCmdState, StateErr);
        reg_write(RegCmdMask, bit_of(BitState));
        expected = model.command(2, qpn, StateErr, bit_of(BitState), regs_attr(), regs_queues(), 0,
                                 regs_mr());
        arrival_at_start = arrival_next;
        axil_write(RegCmdCtrl, 2, 4'hF, response);
        check(response == 2'b00, "flush Modify refused");
        fork
          send_error(2, other, model.gen[other], ERR_CAUSE_REM_OP);
        join_none
        repeat (50) @(negedge clk);
        check(model.state[other] == StateErr, "error in flush wait not taken by the model");

        // The engine has taken the error and raised its event while the command still waits
        axil_read(RegEventCount, status_value);
        check(status_value == 32'd1, $sformatf(
              "EVENT_COUNT 0x%08x while the command waits, expected the error's event alone",
              status_value
              ));
        axil_read(RegCmdStatus, status_value);
        check(status_value[31] && !status_value[8], "command done before its drain");
        drain_next = arrival_next;
        write_responded = write_issued;
        poll_done(status_value);
        check(status_value == {23'd0, 1'b1, 4'd0, 4'(expected.status)}, "flush Modify failed");
        traffic_free_run = 1'b1;
        repeat (SettleCycles) @(negedge clk);
        check_broadcasts("error during a flush wait", arrival_at_start);
        check_tables(qpn);
        check_tables(other);
      end
      // The engine takes the error while the command waits, so the order of the two events is free
      drain_events_any_order("error during a flush wait");
    endtask

    // Pick distinct QPs at random, none of them in the excluded list
    function automatic void pick_qps(ref int qpns[$], input int count, input int excluded[$],
                                     output int picked[$]);
      int pool[$];
      pool = qpns;
      foreach (excluded[index]) begin
        int found[$];
        found = pool.find_first_index(item) with (item == excluded[index]);
        if (found.size() != 0) pool.delete(found[0]);
      end
      pool.shuffle();
      picked.delete();
      for (int index = 0; index < count && index < pool.size(); index++) begin
        picked.push_back(pool[index]);
      end
    endfunction

    // Error events offered on every port in every cycle while a broadcast waits are all taken
    // during it. Each QP with an error of its generation then goes to ERR with the cause of its
    // first error, in QPN order from where the search stands.
    task automatic test_errors_in_broadcast(ref int qpns[$]);
      int held;
      int targets[$];
      int states[$];
      int excluded[$];
      int total;
      bit done;
      int unsigned status_value;
      cmd_result_t expected;
      qp_err_t port_events[NumErrPorts][$];
      qp_err_t drained_events[$];
      int order[$];
      int descents;
      $display("[%0d] error events in every cycle of a held broadcast", cycle);
      held = qpns[8];
      excluded = '{held};
      pick_qps(qpns, NUM_QP > 64 ? 48 : 40, excluded, targets);
      goto_state(held, StateRts);
      foreach (targets[index]) begin
        int state;
        state = StateInit + $urandom_range(4);
        if (state == StateSqe) state = StateErr;
        goto_state(targets[index], state);
        states.push_back(state);
      end
      drain_events("before the held broadcast");

      // Two errors of the current generation with different causes and one of the last, on
      // random ports; drained notices for the QPs in SQD that get no error
      total = 0;
      foreach (targets[index]) begin
        int qpn;
        int first_cause;
        int second_cause;
        qpn = targets[index];
        if (states[index] == StateSqd && $urandom_range(2) == 0) begin
          drained_events.push_back('{qpn: qpn_t'(qpn), gen: gen_t'(model.gen[qpn]),
                                     cause: ERR_CAUSE_RETRY_EXC});
          drained_events.push_back('{qpn: qpn_t'(qpn), gen: gen_t'((model.gen[qpn] + 255) % 256),
                                     cause: ERR_CAUSE_RETRY_EXC});
          total += 2;
          continue;
        end
        first_cause = $urandom_range(11, 1);
        do second_cause = $urandom_range(11, 1); while (second_cause == first_cause);
        port_events[$urandom_range(NumErrPorts - 1)].push_back('{qpn: qpn_t'(qpn),
            gen: gen_t'(model.gen[qpn]), cause: err_cause_e'(first_cause)});
        port_events[$urandom_range(NumErrPorts - 1)].push_back('{qpn: qpn_t'(qpn),
            gen: gen_t'(model.gen[qpn]), cause: err_cause_e'(second_cause)});
        port_events[$urandom_range(NumErrPorts - 1)].push_back('{qpn: qpn_t'(qpn),
            gen: gen_t'((model.gen[qpn] + 255) % 256), cause: err_cause_e'(first_cause)});
        total += 3;
      end
      port_events[0].push_back('{qpn: qpn_t'(1), gen: '0, cause: ERR_CAUSE_BAD_RESP});
      port_events[NumErrPorts-1].push_back('{qpn: qpn_t'(NUM_QP < 4096 ? NUM_QP : 0), gen: '0,
                                             cause: ERR_CAUSE_BAD_RESP});
      total += 2;
      for (int port = 0; port < NumErrPorts; port++) port_events[port].shuffle();

      // Hold the owners on a Modify into ERR and offer every event meanwhile
      owners_held = 1'b1;
      start_modify(held, StateErr, expected);
      stream_all(port_events, drained_events, 4 * total + 100, done);
      check(done, $sformatf("%0d error events and notices were not taken during a broadcast",
                            total));
      check(qpc_owner_cfg_valid == '1, "the held broadcast ended while its owners held it");
      owners_held = 1'b0;
      wait (streams_left == 0);

      // The Modify completes, then every QP with an error reaches ERR
      poll_done(status_value);
      check(status_value[3:0] == 4'(expected.status), $sformatf(
            "held Modify: CMD_STATUS 0x%08x", status_value));
      wait_broadcasts("errors after a held broadcast", 40 * total + 1000);
      check(cfg_log[0].size() != 0 && int'(cfg_log[0][0].qpn) == held,
            "the held Modify's broadcast was not first");
      for (int index = 1; index < cfg_log[0].size(); index++) begin
        order.push_back(int'(cfg_log[0][index].qpn));
      end
      descents = 0;
      for (int index = 1; index < order.size(); index++) begin
        if (order[index] < order[index-1]) descents++;
      end
      if (order.size() > 1 && order[order.size()-1] > order[0]) descents++;
      check(descents <= 1, $sformatf(
            "QPs went to ERR out of round-robin QPN order (%0d descents)", descents));
      check_broadcasts_per_qp("errors after a held broadcast");
      clear_broadcasts();
      drain_events_per_qp("errors after a held broadcast");
      check_tables(held);
      foreach (targets[index]) check_tables(targets[index]);
      check_counters("stale events after a held broadcast");
    endtask

    // Events that wait while commands reach their QPs: a drained notice ahead of an error, a
    // Modify into RST and a Destroy of QPs with an event waiting
    task automatic test_pending_commands(ref int qpns[$]);
      int held;
      int drain_first;
      int error_first;
      int waiting[$];
      int excluded[$];
      int target;
      int freed;
      int total;
      bit done;
      int unsigned status_value;
      cmd_result_t expected;
      qp_err_t port_events[NumErrPorts][$];
      qp_err_t drained_events[$];
      $display("[%0d] events waiting for commands of their QPs", cycle);
      held = qpns[9];
      excluded = '{held};
      pick_qps(qpns, 24, excluded, waiting);
      drain_first = waiting.pop_front();
      error_first = waiting.pop_front();
      freed = waiting.pop_front();
      goto_state(held, StateRts);
      goto_state(drain_first, StateSqd);
      goto_state(error_first, StateSqd);
      goto_state(freed, StateErr);
      goto_state(freed, StateRst);
      foreach (waiting[index]) goto_state(waiting[index], StateRts);
      drain_events("before the waiting events");

      // A drained notice then an error, an error then a drained notice, one after the other
      owners_held = 1'b1;
      start_modify(held, StateSqd, expected);
      drained_events.push_back('{qpn: qpn_t'(drain_first), gen: gen_t'(model.gen[drain_first]),
                                 cause: ERR_CAUSE_RETRY_EXC});
      stream_all(port_events, drained_events, 100, done);
      if (!stream_taken(done, "drained notice not taken during a broadcast")) return;
      drained_events.delete();
      port_events[1].push_back('{qpn: qpn_t'(drain_first), gen: gen_t'(model.gen[drain_first]),
                                 cause: ERR_CAUSE_HOST_WRITE});
      port_events[2].push_back('{qpn: qpn_t'(error_first), gen: gen_t'(model.gen[error_first]),
                                 cause: ERR_CAUSE_LOC_INV_REQ});
      stream_all(port_events, drained_events, 100, done);
      if (!stream_taken(done, "errors not taken during a broadcast")) return;
      for (int port = 0; port < NumErrPorts; port++) port_events[port].delete();
      drained_events.push_back('{qpn: qpn_t'(error_first), gen: gen_t'(model.gen[error_first]),
                                 cause: ERR_CAUSE_RETRY_EXC});
      total = 0;
      foreach (waiting[index]) begin
        port_events[index % NumErrPorts].push_back('{qpn: qpn_t'(waiting[index]),
            gen: gen_t'(model.gen[waiting[index]]), cause: err_cause_e'($urandom_range(11, 1))});
        total++;
      end
      stream_all(port_events, drained_events, 4 * total + 100, done);
      if (!stream_taken(done, "errors of the waiting QPs not taken during a broadcast")) return;
      check(qpc_owner_cfg_valid == '1, "the held broadcast ended while its owners held it");
      owners_held = 1'b0;
      poll_done(status_value);
      check(status_value[3:0] == 4'(expected.status), $sformatf(
            "held Modify: CMD_STATUS 0x%08x", status_value));

      // Hold the first QP the engine moves to ERR and run a Modify into RST of one still waiting,
      // then a Destroy of the QP in RST with an error waiting
      owners_held = 1'b1;
      for (int wait_cycle = 0; wait_cycle < 400 && qpc_owner_cfg_valid == '0; wait_cycle++) begin
        @(negedge clk);
      end
      check(qpc_owner_cfg_valid != '0, "no QP moved to ERR after the held broadcast");
      target = -1;
      foreach (waiting[index]) begin
        bit seen;
        seen = int'(qpc_owner_cfg.qpn) == waiting[index];
        foreach (cfg_log[0][position]) begin
          if (int'(cfg_log[0][position].qpn) == waiting[index]) seen = 1'b1;
        end
        if (!seen && target < 0) target = waiting[index];
      end
      check(target >= 0, "every waiting QP reached ERR before the next command");
      for (int port = 0; port < NumErrPorts; port++) port_events[port].delete();
      drained_events.delete();
      port_events[3].push_back('{qpn: qpn_t'(freed), gen: gen_t'(model.gen[freed]),
                                 cause: ERR_CAUSE_HOST_READ});
      if (target >= 0) begin
        port_events[0].push_back('{qpn: qpn_t'(target), gen: gen_t'((model.gen[target] + 255) % 256),
                                   cause: ERR_CAUSE_HOST_READ});
      end
      stream_all(port_events, drained_events, 100, done);
      if (!stream_taken(done, "errors not taken while a QP's change into ERR is held")) return;
      broadcasts_deferred = 1'b1;
      fork
        begin
          repeat (20) @(negedge clk);
          owners_held = 1'b0;
        end
        if (target >= 0) begin
          modify(target, StateRst, bit_of(BitState), StatusOk, "Modify into RST of a waiting QP");
        end
      join
      reg_write(RegCmdQpn, freed);
      expect_cmd(4, StatusOk, "Destroy of a QP with an error waiting");
      expect_cmd(3, StatusBadQpn, "Query after the Destroy");
      broadcasts_deferred = 1'b0;
      wait_broadcasts("events waiting for commands", 40 * total + 1000);
      check_broadcasts_per_qp("events waiting for commands");
      clear_broadcasts();
      drain_events_per_qp("events waiting for commands");
      check_tables(drain_first);
      check_tables(error_first);
      check_tables(freed);
      foreach (waiting[index]) check_tables(waiting[index]);
      check_counters("stale events with commands");

      // Errors of a QP in ERR on every port in every cycle keep no Query of it waiting
      check(model.state[error_first] == StateErr, "QP not in ERR for the error stream");
      for (int port = 0; port < NumErrPorts; port++) begin
        port_events[port].delete();
        repeat (250) begin
          port_events[port].push_back('{qpn: qpn_t'(error_first), gen: gen_t'(model.gen[error_first]),
                                      cause: err_cause_e'($urandom_range(11, 1))});
        end
      end
      drained_events.delete();
      stream_all(port_events, drained_events, 0, done);
      reg_write(RegCmdQpn, error_first);
      total = 0;
      while (streams_left != 0) begin
        expect_cmd(3, StatusOk, "Query beside a stream of errors in ERR");
        if (streams_left != 0) total++;
      end
      check(total >= 2, $sformatf("only %0d Queries completed beside the error stream", total));
      check(regs[RegCmdState] == StateErr, "Query beside the error stream did not show ERR");
      settle("errors of a QP in ERR");
      drain_events("errors of a QP in ERR");
      check_counters("errors of a QP in ERR");
    endtask

    // MR write and invalidate, bounds
    task automatic test_mr();
      longint unsigned length;
      $display("[%0d] MR write and invalidate", cycle);
      repeat (10) begin
        reg_write(RegMrIndex, $urandom);
        reg_write(RegMrKey, $urandom);
        reg_write(RegMrPd, $urandom);
        reg_write(RegMrAccess, $urandom);
        reg_write(RegMrVaLo, $urandom);
        reg_write(RegMrVaHi, $urandom_range('h7FFF_FFFF));
        reg_write(RegMrLength, $urandom);
        reg_write(RegMrHostLo, $urandom);
        reg_write(RegMrHostHi, $urandom_range('h7FFF_FFFF));
        expect_cmd(5, StatusOk, "MR write");
        expect_cmd(6, StatusOk, "MR invalidate");
      end

      // Regions that end exactly at and just past the top of the address space
      for (int which = 0; which <= 1; which++) begin
        for (int over = 0; over <= 1; over++) begin
          longint unsigned start;
          length = 64'($urandom_range('hFFFF, 1));
          start  = 64'(0) - length + 64'(over);
          reg_write(RegMrLength, 32'(length));
          reg_write(which == 0 ? RegMrVaLo : RegMrHostLo, start[31:0]);
          reg_write(which == 0 ? RegMrVaHi : RegMrHostHi, start[63:32]);
          reg_write(which == 0 ? RegMrHostHi : RegMrVaHi, 0);
          expect_cmd(5, over == 1 ? StatusBadMr : StatusOk, "MR at the top of the address space");
        end
      end
      reg_write(RegMrHostHi, 0);
      reg_write(RegMrLength, 32'hFFFF_FFFF);
      reg_write(RegMrVaHi, 32'hFFFF_FFFF);
      reg_write(RegMrVaLo, 32'h0000_0001);
      expect_cmd(5, StatusOk, "MR ending exactly at the top");
      reg_write(RegMrVaLo, 32'h0000_0002);
      expect_cmd(5, StatusBadMr, "MR one byte past the top");
    endtask

    // Counters, event FIFO overflow, fatal status and irq
    task automatic test_counters_events();
      int unsigned data;
      $display("[%0d] counters, event FIFO overflow, fatal status and irq", cycle);
      repeat (500) begin
        @(negedge clk);
        for (int source = 0; source < TbCountSources; source++) begin
          tb_count[source] = NUM_COUNTERS'({$urandom, $urandom});
        end
        count_strobes();
      end
      @(negedge clk);
      tb_count = '0;
      check_counters("random strobes");

      // Every source on one counter in every cycle, beside stale errors from the command engine
      for (int round = 0; round < 3; round++) begin
        int target;
        target = round == 0 ? StaleCounter : $urandom_range(NUM_COUNTERS - 1);
        fork
          begin
            repeat (200) begin
              @(negedge clk);
              tb_count = '0;
              for (int source = 0; source < TbCountSources; source++) begin
                tb_count[source][target] = 1'b1;
                tb_count[source] |= NUM_COUNTERS'({$urandom, $urandom} & {$urandom, $urandom});
              end
              count_strobes();
            end
            @(negedge clk);
            tb_count = '0;
          end
          // QP0 and QP1 are never allocated, so their errors are stale
          for (int index = 0; index < 6; index++) begin
            send_error($urandom_range(NumErrPorts - 1), index % 2, 0, ERR_CAUSE_BAD_RESP);
          end
        join
        repeat (SettleCycles) @(negedge clk);
        check_counters($sformatf("same-cycle strobes on counter %0d", target));
      end
      // Interrupt follows the FIFO and the fatal status only when enabled
      drain_events("before the FIFO test");
      reg_write(RegControl, 0);
      push_tb_event(1, EventSqDbRefused, 17);
      repeat (3) @(negedge clk);
      check(!irq, "irq raised while disabled");
      reg_expect(RegStatus, 32'h8, "STATUS with an event");
      reg_write(RegControl, 1);
      repeat (3) @(negedge clk);
      check(irq, "irq not raised for a pending event");
      drain_events("single event");
      repeat (3) @(negedge clk);
      check(!irq, "irq stays after the FIFO emptied");
      @(negedge clk);
      tb_fatal_set = 1'b1;
      @(negedge clk);
      tb_fatal_set = 1'b0;
      push_tb_event(2, EventDeviceFatal, 9);
      drain_events("device fatal event");
      repeat (3) @(negedge clk);
      check(irq, "irq not raised for the fatal status");
      reg_expect(RegStatus, 32'h2, "STATUS with fatal");
      reg_write(RegControl, 32'h3);
      reg_expect(RegControl, 32'h1, "CONTROL after FATAL_CLEAR");
      reg_expect(RegStatus, 32'h0, "STATUS after FATAL_CLEAR");
      repeat (3) @(negedge clk);
      check(!irq, "irq stays after FATAL_CLEAR");

      // Overflow drops new events and flags it until EVENT_COUNT is read
      for (int index = 0; index < 70; index++) begin
        push_tb_event(1 + index % 2, 1 + index % 8, index);
      end
      check(model.take_overflow(), "model did not overflow");
      repeat (3) @(negedge clk);
      check(irq, "irq with a full FIFO");
      axil_read(RegEventCount, data);
      check(data == 32'h8000_0040, $sformatf("EVENT_COUNT 0x%08x when full", data));
      axil_read(RegEventCount, data);
      check(data == 32'h0000_0040, $sformatf("EVENT_COUNT 0x%08x after the read", data));
      drain_events("overflow");
      reg_write(RegControl, 32'h2, 4'h1);
    endtask

    // Add this cycle's strobes of every testbench source to the model
    function automatic void count_strobes();
      for (int source = 0; source < TbCountSources; source++) begin
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          if (tb_count[source][index]) strobe_count[index]++;
        end
      end
    endfunction

    // Compare every counter; the stale counter also counts the engine's stale errors
    task automatic check_counters(input string what);
      longint expected;
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        expected = strobe_count[index];
        if (index == StaleCounter) expected += longint'(model.stale_count);
        reg_expect(RegCounterBase + 4 * index, 32'(expected), $sformatf("%s: counter %0d", what, index
                   ));
      end
    endtask

    task automatic push_tb_event(input int port, input int code, input int qpn);
      @(negedge clk);
      tb_event_valid[port] = 1'b1;
      tb_event[port] = '{event_type: async_event_e'(code), qpn: qpn_t'(qpn)};
      #1;
      while (!csr_unit_event_ready[port]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      tb_event_valid[port] = 1'b0;
      model.push_event(code, qpn);
    endtask

    // Reset in the middle of a command, doorbells and events
    task automatic test_reset_mid_traffic(input int qpn);
      logic [1:0] response;
      $display("[%0d] reset in mid-traffic", cycle);
      goto_state(qpn, StateRts);
      push_tb_event(2, EventSqDbRefused, 3);
      @(negedge clk);
      traffic_free_run = 1'b0;
      drain_next = arrival_next - 2;
      reg_write(RegCmdQpn, qpn);
      reg_write(RegCmdState, StateErr);
      reg_write(RegCmdMask, bit_of(BitState));
      axil_write(RegCmdCtrl, 2, 4'hF, response);
      check(response == 2'b00, "Modify before the reset refused");

      // Leave a doorbell write open when the reset comes
      @(negedge clk);
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = 16'(RegRqDoorbell);
      s_axil_wvalid  = 1'b1;
      s_axil_wdata   = 32'h0004_0009;
      s_axil_wstrb   = 4'hF;
      repeat ($urandom_range(8, 2)) @(negedge clk);
      traffic_free_run = 1'b1;
      apply_reset(4);
      test_first_cycle_access();
      test_sweep();
      drain_events("after reset");
      reg_expect(RegCounterBase + 4 * StaleCounter, 0, "stale counter after reset");
      write_queues(1'b1);
      run_cmd(1);
      check(regs[RegCmdQpn] == 2, "free list not refilled by reset");
    endtask
  endclass

  tb_steps steps = new();

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    int qpns[$];
    $display("qpc testbench, NUM_QP %0d", NUM_QP);

    // Idle every driver
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
    sched_csr_sq_db_ready = 1'b0;
    resp_csr_rq_db_ready = 1'b0;
    tb_count = '0;
    tb_event_valid = '0;
    tb_event = '0;
    tb_fatal_set = 1'b0;
    owner_qpc_cfg_ready = '0;
    owner_qpc_init_done = '0;
    unit_qpc_err_valid = '0;
    unit_qpc_err = '0;
    retx_qpc_drained_valid = 1'b0;
    retx_qpc_drained_qpn = '0;
    retx_qpc_drained_gen = '0;
    resp_qpc_mr_ready = 1'b0;
    arrival_next = '0;
    drain_next = '0;
    write_issued = '0;
    write_responded = '0;
    tx_busy = 1'b0;
    rresp_busy = 1'b0;
    cqe_busy = 1'b0;
    build_qpc_hdr_read = 1'b0;
    build_qpc_hdr_qpn = '0;
    rx_qpc_state_read = 1'b0;
    rx_qpc_state_qpn = '0;
    mr_wait = 0;
    mr_delay = 0;
    sink_always_ready = 1'b0;
    traffic_free_run = 1'b1;
    owners_held = 1'b0;
    sweep_seen_doorbell = 1'b0;
    sweep_seen_cmd = 1'b0;
    reset_release_cycle = 0;
    rst_n = 1'b1;
    model = new(NUM_QP, PmtuMaxCode);
    define_regs();
    steps.apply_reset(5);
    steps.test_first_cycle_access();
    steps.test_sweep();
    steps.test_registers();
    steps.test_doorbells();
    steps.test_basic_commands();
    steps.test_create_all(qpns);
    steps.test_transitions(qpns[$urandom_range(qpns.size()-1)]);
    steps.test_drained(qpns[$urandom_range(qpns.size()-1)]);
    steps.test_flush_wait(qpns[2], StateErr, tag_t'($urandom));
    steps.test_flush_wait(qpns[3], StateRst, tag_t'(16'hFFFC));
    steps.test_flush_wait(qpns[4], StateErr, tag_t'(16'h0003));
    steps.test_cqe_fence(qpns[5], qpns[6]);
    steps.test_destroy(qpns);
    steps.test_refusals(qpns);
    steps.test_errors(qpns);
    steps.test_errors_in_broadcast(qpns);
    steps.test_pending_commands(qpns);
    steps.test_mr();
    steps.test_counters_events();
    steps.test_reset_mid_traffic(qpns[7]);
    steps.drain_events("end");
    $display("%0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

  // Stop a run whose control port hangs, long before the time limit
  int port_stall = 0;
  always @(negedge clk) begin
    if ((s_axil_awvalid && !s_axil_awready) || (s_axil_wvalid && !s_axil_wready) ||
        (s_axil_bready && !s_axil_bvalid) || (s_axil_arvalid && !s_axil_arready) ||
        (s_axil_rready && !s_axil_rvalid)) begin
      port_stall++;
    end else begin
      port_stall = 0;
    end
    if (port_stall > 4 * SweepLimit) begin
      $display("FAIL: control port stalled for %0d cycles at cycle %0d", port_stall, cycle);
      $fatal(1, "control port stalled");
    end
  end

  // Stop a hung run
  initial begin
    #(10 * 4_000_000);
    $display("FAIL: time limit reached at cycle %0d", cycle);
    $fatal(1, "time limit");
  end

endmodule
