// Control registers and command mailbox

module rcz_csr
  import rcz_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int PMTU_MAX = PMTU_MAX_DEFAULT,
    parameter int WQE_INFLIGHT = WQE_INFLIGHT_DEFAULT,
    parameter int NUM_EVENT_PORTS = 3,
    parameter int NUM_COUNT_SOURCES = 1
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   s_axil_awvalid,
    output logic                                                   s_axil_awready,
    // Byte offsets within a register and the protection bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [                 15:0]                   s_axil_awaddr,
    input  logic         [                  2:0]                   s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   s_axil_wvalid,
    output logic                                                   s_axil_wready,
    input  logic         [                 31:0]                   s_axil_wdata,
    input  logic         [                  3:0]                   s_axil_wstrb,
    output logic                                                   s_axil_bvalid,
    input  logic                                                   s_axil_bready,
    output logic         [                  1:0]                   s_axil_bresp,
    input  logic                                                   s_axil_arvalid,
    output logic                                                   s_axil_arready,
    // Byte offsets within a register and the protection bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [                 15:0]                   s_axil_araddr,
    input  logic         [                  2:0]                   s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                   s_axil_rvalid,
    input  logic                                                   s_axil_rready,
    output logic         [                 31:0]                   s_axil_rdata,
    output logic         [                  1:0]                   s_axil_rresp,
    output global_cfg_t                                            csr_all_cfg,
    output logic                                                   csr_sched_sq_db_valid,
    input  logic                                                   sched_csr_sq_db_ready,
    output doorbell_t                                              csr_sched_sq_db,
    output logic                                                   csr_resp_rq_db_valid,
    input  logic                                                   resp_csr_rq_db_ready,
    output doorbell_t                                              csr_resp_rq_db,
    output logic                                                   csr_qpc_cmd_valid,
    input  logic                                                   qpc_csr_cmd_ready,
    output cmd_req_t                                               csr_qpc_cmd,
    input  logic                                                   qpc_csr_rsp_valid,
    input  cmd_rsp_t                                               qpc_csr_rsp,
    input  logic                                                   qpc_csr_init_busy,
    input  logic         [NUM_COUNT_SOURCES-1:0][NUM_COUNTERS-1:0] unit_csr_count,
    input  logic         [  NUM_EVENT_PORTS-1:0]                   unit_csr_event_valid,
    output logic         [  NUM_EVENT_PORTS-1:0]                   csr_unit_event_ready,
    input  async_event_t [  NUM_EVENT_PORTS-1:0]                   unit_csr_event,
    input  logic                                                   unit_csr_fatal_set,
    output logic                                                   irq
);

  localparam int EventDepth = 64;
  localparam int EventCountW = $clog2(EventDepth + 1);
  localparam int EventPortW = (NUM_EVENT_PORTS > 1) ? $clog2(NUM_EVENT_PORTS) : 1;
  localparam int CountStepW = $clog2(NUM_COUNT_SOURCES + 1);
  localparam int WordW = 14;
  localparam logic [31:0] IdValue = 32'h52435A01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Word addresses of the registers
  localparam logic [WordW-1:0] AddrId = WordW'(16'h0000 >> 2);
  localparam logic [WordW-1:0] AddrCaps = WordW'(16'h0004 >> 2);
  localparam logic [WordW-1:0] AddrStatus = WordW'(16'h0008 >> 2);
  localparam logic [WordW-1:0] AddrControl = WordW'(16'h000C >> 2);
  localparam logic [WordW-1:0] AddrLocalMacLo = WordW'(16'h0010 >> 2);
  localparam logic [WordW-1:0] AddrLocalMacHi = WordW'(16'h0014 >> 2);
  localparam logic [WordW-1:0] AddrLocalIp = WordW'(16'h0018 >> 2);
  localparam logic [WordW-1:0] AddrPkey = WordW'(16'h001C >> 2);
  localparam logic [WordW-1:0] AddrDrrQuantum = WordW'(16'h0020 >> 2);
  localparam logic [WordW-1:0] AddrTxStart = WordW'(16'h0024 >> 2);
  localparam logic [WordW-1:0] AddrIpFields = WordW'(16'h0028 >> 2);
  localparam logic [WordW-1:0] AddrSqDoorbell = WordW'(16'h0040 >> 2);
  localparam logic [WordW-1:0] AddrRqDoorbell = WordW'(16'h0044 >> 2);
  localparam logic [WordW-1:0] AddrCmdCtrl = WordW'(16'h0080 >> 2);
  localparam logic [WordW-1:0] AddrCmdStatus = WordW'(16'h0084 >> 2);
  localparam logic [WordW-1:0] AddrCmdQpn = WordW'(16'h0088 >> 2);
  localparam logic [WordW-1:0] AddrCmdMask = WordW'(16'h008C >> 2);
  localparam logic [WordW-1:0] AddrCmdState = WordW'(16'h0090 >> 2);
  localparam logic [WordW-1:0] AddrAttrAccess = WordW'(16'h00A0 >> 2);
  localparam logic [WordW-1:0] AddrAttrDmacLo = WordW'(16'h00A4 >> 2);
  localparam logic [WordW-1:0] AddrAttrDmacHi = WordW'(16'h00A8 >> 2);
  localparam logic [WordW-1:0] AddrAttrDip = WordW'(16'h00AC >> 2);
  localparam logic [WordW-1:0] AddrAttrSport = WordW'(16'h00B0 >> 2);
  localparam logic [WordW-1:0] AddrAttrPmtu = WordW'(16'h00B4 >> 2);
  localparam logic [WordW-1:0] AddrAttrDestQpn = WordW'(16'h00B8 >> 2);
  localparam logic [WordW-1:0] AddrAttrRqPsn = WordW'(16'h00BC >> 2);
  localparam logic [WordW-1:0] AddrAttrSqPsn = WordW'(16'h00C0 >> 2);
  localparam logic [WordW-1:0] AddrAttrTimers = WordW'(16'h00C4 >> 2);
  localparam logic [WordW-1:0] AddrAttrRdAtomic = WordW'(16'h00C8 >> 2);
  localparam logic [WordW-1:0] AddrQSqBaseLo = WordW'(16'h00D0 >> 2);
  localparam logic [WordW-1:0] AddrQSqBaseHi = WordW'(16'h00D4 >> 2);
  localparam logic [WordW-1:0] AddrQSizes = WordW'(16'h00D8 >> 2);
  localparam logic [WordW-1:0] AddrQRqBaseLo = WordW'(16'h00DC >> 2);
  localparam logic [WordW-1:0] AddrQRqBaseHi = WordW'(16'h00E0 >> 2);
  localparam logic [WordW-1:0] AddrQScqBaseLo = WordW'(16'h00E4 >> 2);
  localparam logic [WordW-1:0] AddrQScqBaseHi = WordW'(16'h00E8 >> 2);
  localparam logic [WordW-1:0] AddrQRcqBaseLo = WordW'(16'h00EC >> 2);
  localparam logic [WordW-1:0] AddrQRcqBaseHi = WordW'(16'h00F0 >> 2);
  localparam logic [WordW-1:0] AddrQPd = WordW'(16'h00F4 >> 2);
  localparam logic [WordW-1:0] AddrMrIndex = WordW'(16'h0100 >> 2);
  localparam logic [WordW-1:0] AddrMrKey = WordW'(16'h0104 >> 2);
  localparam logic [WordW-1:0] AddrMrPd = WordW'(16'h0108 >> 2);
  localparam logic [WordW-1:0] AddrMrAccess = WordW'(16'h010C >> 2);
  localparam logic [WordW-1:0] AddrMrVaLo = WordW'(16'h0110 >> 2);
  localparam logic [WordW-1:0] AddrMrVaHi = WordW'(16'h0114 >> 2);
  localparam logic [WordW-1:0] AddrMrLength = WordW'(16'h0118 >> 2);
  localparam logic [WordW-1:0] AddrMrHostLo = WordW'(16'h011C >> 2);
  localparam logic [WordW-1:0] AddrMrHostHi = WordW'(16'h0120 >> 2);
  localparam logic [WordW-1:0] AddrEvent = WordW'(16'h0140 >> 2);
  localparam logic [WordW-1:0] AddrEventCount = WordW'(16'h0144 >> 2);
  localparam logic [WordW-1:0] AddrCounterBase = WordW'(16'h0200 >> 2);

  // Check parameters
  localparam bit NumQpBad = NUM_QP < NUM_QP_MIN || NUM_QP > NUM_QP_MAX ||
      (NUM_QP & (NUM_QP - 1)) != 0;
  localparam bit PmtuBad = PMTU_MAX < PMTU_MAX_MIN || PMTU_MAX > PMTU_MAX_MAX ||
      (PMTU_MAX & (PMTU_MAX - 1)) != 0;
  localparam bit InflightBad = WQE_INFLIGHT < WQE_INFLIGHT_MIN ||
      WQE_INFLIGHT > WQE_INFLIGHT_MAX || (WQE_INFLIGHT & (WQE_INFLIGHT - 1)) != 0;

  if (NumQpBad) begin : g_bad_num_qp
    $error("NUM_QP must be a power of two from 64 to 4096");
  end
  if (PmtuBad) begin : g_bad_pmtu
    $error("PMTU_MAX must be a power of two from 256 to 4096");
  end
  if (InflightBad) begin : g_bad_inflight
    $error("WQE_INFLIGHT must be a power of two from 4 to 64");
  end
  if (NUM_EVENT_PORTS < 1) begin : g_bad_event_ports
    $error("NUM_EVENT_PORTS must be at least 1");
  end
  if (NUM_COUNT_SOURCES < 1) begin : g_bad_count_sources
    $error("NUM_COUNT_SOURCES must be at least 1");
  end

  localparam logic [31:0] CapsValue = {
    8'd0, 8'(POOL_SLOTS / 16), 8'(WQE_INFLIGHT), 1'b0, 3'($clog2(PMTU_MAX) - 7), 4'($clog2(NUM_QP))
  };

  // Take the bytes a write strobes
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? data[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  logic                               port_ready_q;
  logic                               aw_full_q;
  logic         [          WordW-1:0] aw_word_q;
  logic                               w_full_q;
  logic         [               31:0] w_data_q;
  logic         [                3:0] w_strb_q;
  logic                               bvalid_q;
  logic         [                1:0] bresp_q;
  logic                               ar_full_q;
  logic         [          WordW-1:0] ar_word_q;
  logic                               rvalid_q;
  logic         [               31:0] rdata_q;

  logic                               write_sq_db;
  logic                               write_rq_db;
  logic                               write_cmd;
  logic                               write_blocked;
  logic                               write_fire;
  logic                               write_error;
  logic                               write_take;
  logic         [               31:0] wdata;
  logic         [                3:0] wstrb;
  logic                               read_fire;
  logic         [               31:0] read_value;
  logic                               read_event;
  logic                               read_event_count;

  logic                               irq_enable_q;
  logic                               fatal_q;
  logic                               fatal_clear;
  logic         [               47:0] local_mac_q;
  logic         [               31:0] local_ip_q;
  logic         [               15:0] pkey_q;
  logic         [               15:0] drr_quantum_q;
  logic         [                6:0] tx_start_q;
  logic         [                7:0] ip_ttl_q;
  logic         [                7:0] ip_dscp_ecn_q;

  qpn_t                               cmd_qpn_q;
  logic         [    ATTR_MASK_W-1:0] cmd_mask_q;
  logic         [                2:0] cmd_state_q;
  qp_attr_t                           attr_q;
  qp_queues_t                         queues_q;
  logic         [       MR_IDX_W-1:0] mr_index_q;
  mr_entry_t                          mr_q;
  logic                               cmd_busy_q;
  logic                               cmd_done_q;
  cmd_status_e                        cmd_status_q;
  logic                               cmd_valid_q;
  cmd_req_t                           cmd_req_q;
  logic                               rsp_create;
  logic                               rsp_query;

  logic                               sq_db_valid_q;
  doorbell_t                          sq_db_q;
  logic                               rq_db_valid_q;
  doorbell_t                          rq_db_q;

  logic         [          CNT_W-1:0] counter_q          [NUM_COUNTERS];
  logic         [     CountStepW-1:0] count_step         [NUM_COUNTERS];
  logic         [     CountStepW-1:0] count_step_q       [NUM_COUNTERS];

  logic         [NUM_EVENT_PORTS-1:0] event_grant;
  logic                               event_take;
  logic         [     EventPortW-1:0] event_port;
  async_event_t                       event_selected;
  logic         [     EventPortW-1:0] event_last_q;
  logic                               event_hold_valid_q;
  async_event_t                       event_hold_q;
  logic                               event_push_valid;
  logic                               event_push_ready;
  logic                               event_pop_valid;
  async_event_t                       event_pop_data;
  logic         [    EventCountW-1:0] event_count;
  logic                               event_overflow_q;

  // Open the port one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ready_q <= 1'b0;
    end else if (!port_ready_q) begin
      port_ready_q <= 1'b1;
    end
  end

  // Hold one write address and one write data
  assign s_axil_awready = port_ready_q && !aw_full_q;
  assign s_axil_wready  = port_ready_q && !w_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
    end else if (s_axil_awvalid && s_axil_awready) begin
      aw_full_q <= 1'b1;
    end else if (write_fire) begin
      aw_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_full_q <= 1'b0;
    end else if (s_axil_wvalid && s_axil_wready) begin
      w_full_q <= 1'b1;
    end else if (write_fire) begin
      w_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_word_q <= s_axil_awaddr[15:2];
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // Decide the write
  assign wdata = w_data_q;
  assign wstrb = w_strb_q;
  assign write_sq_db = aw_word_q == AddrSqDoorbell;
  assign write_rq_db = aw_word_q == AddrRqDoorbell;
  assign write_cmd = aw_word_q == AddrCmdCtrl;
  assign write_blocked = (write_sq_db && sq_db_valid_q) || (write_rq_db && rq_db_valid_q);
  assign write_fire = aw_full_q && w_full_q && !bvalid_q && !write_blocked;
  assign write_error = (write_sq_db || write_rq_db || write_cmd) &&
      (qpc_csr_init_busy || wstrb != 4'hF || (write_cmd && cmd_busy_q));
  assign write_take = write_fire && !write_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
    end else if (write_fire) begin
      bvalid_q <= 1'b1;
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      bresp_q <= write_error ? RespSlverr : RespOkay;
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = bresp_q;

  // Write the global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= 1'b0;
      local_mac_q <= '0;
      local_ip_q <= '0;
      pkey_q <= DEFAULT_PKEY;
      drr_quantum_q <= 16'd4096;
      tx_start_q <= 7'd8;
      ip_ttl_q <= 8'd64;
      ip_dscp_ecn_q <= 8'd0;
    end else if (write_take) begin
      case (aw_word_q)
        AddrControl: irq_enable_q <= wstrb[0] ? wdata[0] : irq_enable_q;
        AddrLocalMacLo: local_mac_q[31:0] <= merge(local_mac_q[31:0], wdata, wstrb);
        AddrLocalMacHi: local_mac_q[47:32] <= 16'(merge({16'd0, local_mac_q[47:32]}, wdata, wstrb));
        AddrLocalIp: local_ip_q <= merge(local_ip_q, wdata, wstrb);
        AddrPkey: pkey_q <= 16'(merge({16'd0, pkey_q}, wdata, wstrb));
        AddrDrrQuantum: drr_quantum_q <= 16'(merge({16'd0, drr_quantum_q}, wdata, wstrb));
        AddrTxStart: tx_start_q <= 7'(merge({25'd0, tx_start_q}, wdata, wstrb));
        AddrIpFields: begin
          ip_ttl_q <= wstrb[0] ? wdata[7:0] : ip_ttl_q;
          ip_dscp_ecn_q <= wstrb[1] ? wdata[15:8] : ip_dscp_ecn_q;
        end
        default: ;
      endcase
    end
  end

  assign csr_all_cfg = '{
          local_mac: local_mac_q,
          local_ip: local_ip_q,
          pkey: pkey_q,
          drr_quantum: drr_quantum_q,
          tx_start_beats: tx_start_q,
          ip_ttl: ip_ttl_q,
          ip_dscp_ecn: ip_dscp_ecn_q
      };

  // Keep the fatal status until software clears it
  assign fatal_clear = write_take && aw_word_q == AddrControl && wstrb[0] && wdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else if (unit_csr_fatal_set) begin
      fatal_q <= 1'b1;
    end else if (fatal_clear) begin
      fatal_q <= 1'b0;
    end
  end

  // Write the command inputs; Create and Query results land over software writes
  assign rsp_create = qpc_csr_rsp_valid && cmd_req_q.op == CMD_CREATE &&
      qpc_csr_rsp.status == CMD_OK;
  assign rsp_query = qpc_csr_rsp_valid && cmd_req_q.op == CMD_QUERY && qpc_csr_rsp.status == CMD_OK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_qpn_q <= '0;
    end else if (rsp_create) begin
      cmd_qpn_q <= qpc_csr_rsp.qpn;
    end else if (write_take && aw_word_q == AddrCmdQpn) begin
      cmd_qpn_q <= QPN_W'(merge({20'd0, cmd_qpn_q}, wdata, wstrb));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q <= '0;
    end else if (rsp_query) begin
      cmd_state_q <= qpc_csr_rsp.state;
    end else if (write_take && aw_word_q == AddrCmdState) begin
      cmd_state_q <= 3'(merge({29'd0, cmd_state_q}, wdata, wstrb));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_mask_q <= '0;
    end else if (write_take && aw_word_q == AddrCmdMask) begin
      cmd_mask_q <= ATTR_MASK_W'(merge({19'd0, cmd_mask_q}, wdata, wstrb));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attr_q <= '0;
    end else if (rsp_query) begin
      attr_q <= qpc_csr_rsp.attr;
    end else if (write_take) begin
      case (aw_word_q)
        AddrAttrAccess: attr_q.access <= access_t'(merge({30'd0, attr_q.access}, wdata, wstrb));
        AddrAttrDmacLo: attr_q.dest_mac[31:0] <= merge(attr_q.dest_mac[31:0], wdata, wstrb);
        AddrAttrDmacHi:
        attr_q.dest_mac[47:32] <= 16'(merge({16'd0, attr_q.dest_mac[47:32]}, wdata, wstrb));
        AddrAttrDip: attr_q.dest_ip <= merge(attr_q.dest_ip, wdata, wstrb);
        AddrAttrSport: attr_q.udp_sport <= 16'(merge({16'd0, attr_q.udp_sport}, wdata, wstrb));
        AddrAttrPmtu: attr_q.pmtu <= pmtu_e'(3'(merge({29'd0, attr_q.pmtu}, wdata, wstrb)));
        AddrAttrDestQpn:
        attr_q.dest_qpn <= BTH_QPN_W'(merge({8'd0, attr_q.dest_qpn}, wdata, wstrb));
        AddrAttrRqPsn: attr_q.rq_psn <= WIRE_PSN_W'(merge({8'd0, attr_q.rq_psn}, wdata, wstrb));
        AddrAttrSqPsn: attr_q.sq_psn <= WIRE_PSN_W'(merge({8'd0, attr_q.sq_psn}, wdata, wstrb));
        AddrAttrTimers: begin
          if (wstrb[0]) attr_q.timeout <= wdata[4:0];
          if (wstrb[1]) attr_q.retry_cnt <= wdata[10:8];
          if (wstrb[1]) attr_q.rnr_retry <= wdata[14:12];
          if (wstrb[2]) attr_q.min_rnr_timer <= wdata[20:16];
        end
        AddrAttrRdAtomic: begin
          if (wstrb[0]) attr_q.max_rd_atomic <= wdata[4:0];
          if (wstrb[1]) attr_q.max_dest_rd_atomic <= wdata[12:8];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queues_q <= '0;
    end else if (rsp_query) begin
      queues_q <= qpc_csr_rsp.queues;
    end else if (write_take) begin
      case (aw_word_q)
        AddrQSqBaseLo: queues_q.sq_base[31:0] <= merge(queues_q.sq_base[31:0], wdata, wstrb);
        AddrQSqBaseHi: queues_q.sq_base[63:32] <= merge(queues_q.sq_base[63:32], wdata, wstrb);
        AddrQSizes: begin
          if (wstrb[0]) queues_q.sq_log_size <= wdata[3:0];
          if (wstrb[0]) queues_q.rq_log_size <= wdata[7:4];
        end
        AddrQRqBaseLo: queues_q.rq_base[31:0] <= merge(queues_q.rq_base[31:0], wdata, wstrb);
        AddrQRqBaseHi: queues_q.rq_base[63:32] <= merge(queues_q.rq_base[63:32], wdata, wstrb);
        AddrQScqBaseLo: queues_q.scq_base[31:0] <= merge(queues_q.scq_base[31:0], wdata, wstrb);
        AddrQScqBaseHi: queues_q.scq_base[63:32] <= merge(queues_q.scq_base[63:32], wdata, wstrb);
        AddrQRcqBaseLo: queues_q.rcq_base[31:0] <= merge(queues_q.rcq_base[31:0], wdata, wstrb);
        AddrQRcqBaseHi: queues_q.rcq_base[63:32] <= merge(queues_q.rcq_base[63:32], wdata, wstrb);
        AddrQPd: queues_q.pd <= PD_W'(merge({16'd0, queues_q.pd}, wdata, wstrb));
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr_index_q <= '0;
      mr_q <= '0;
    end else if (write_take) begin
      case (aw_word_q)
        AddrMrIndex: mr_index_q <= MR_IDX_W'(merge({22'd0, mr_index_q}, wdata, wstrb));
        AddrMrKey: mr_q.key <= 8'(merge({24'd0, mr_q.key}, wdata, wstrb));
        AddrMrPd: mr_q.pd <= PD_W'(merge({16'd0, mr_q.pd}, wdata, wstrb));
        AddrMrAccess: mr_q.access <= access_t'(merge({30'd0, mr_q.access}, wdata, wstrb));
        AddrMrVaLo: mr_q.va[31:0] <= merge(mr_q.va[31:0], wdata, wstrb);
        AddrMrVaHi: mr_q.va[63:32] <= merge(mr_q.va[63:32], wdata, wstrb);
        AddrMrLength: mr_q.length <= merge(mr_q.length, wdata, wstrb);
        AddrMrHostLo: mr_q.host_base[31:0] <= merge(mr_q.host_base[31:0], wdata, wstrb);
        AddrMrHostHi: mr_q.host_base[63:32] <= merge(mr_q.host_base[63:32], wdata, wstrb);
        default: ;
      endcase
    end
  end

  // Start a command from a snapshot of its inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (write_take && write_cmd) begin
      cmd_valid_q <= 1'b1;
    end else if (qpc_csr_cmd_ready) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy_q   <= 1'b0;
      cmd_done_q   <= 1'b0;
      cmd_status_q <= CMD_OK;
    end else if (write_take && write_cmd) begin
      cmd_busy_q <= 1'b1;
      cmd_done_q <= 1'b0;
    end else if (qpc_csr_rsp_valid) begin
      cmd_busy_q   <= 1'b0;
      cmd_done_q   <= 1'b1;
      cmd_status_q <= qpc_csr_rsp.status;
    end
  end

  always_ff @(posedge clk) begin
    if (write_take && write_cmd) begin
      cmd_req_q <= '{
          op: cmd_op_e'(wdata[3:0]),
          qpn: cmd_qpn_q,
          target_state: qp_state_e'(cmd_state_q),
          mask: cmd_mask_q,
          attr: attr_q,
          queues: queues_q,
          mr_index: mr_index_q,
          mr: mr_q
      };
    end
  end

  assign csr_qpc_cmd_valid = cmd_valid_q;
  assign csr_qpc_cmd = cmd_req_q;

  // Hold each doorbell until its consumer takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_db_valid_q <= 1'b0;
    end else if (write_take && write_sq_db) begin
      sq_db_valid_q <= 1'b1;
    end else if (sched_csr_sq_db_ready) begin
      sq_db_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_db_valid_q <= 1'b0;
    end else if (write_take && write_rq_db) begin
      rq_db_valid_q <= 1'b1;
    end else if (resp_csr_rq_db_ready) begin
      rq_db_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_take && write_sq_db) begin
      sq_db_q <= '{qpn: wdata[27:16], producer_index: wdata[15:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (write_take && write_rq_db) begin
      rq_db_q <= '{qpn: wdata[27:16], producer_index: wdata[15:0]};
    end
  end

  assign csr_sched_sq_db_valid = sq_db_valid_q;
  assign csr_sched_sq_db = sq_db_q;
  assign csr_resp_rq_db_valid = rq_db_valid_q;
  assign csr_resp_rq_db = rq_db_q;

  // Count strobes, each counter on its own
  // Several sources can strobe one counter in a cycle. Their number is registered first and
  // added a cycle later, so no event is lost and the adder sees a short operand.
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    always_comb begin
      count_step[index] = '0;
      for (int source = 0; source < NUM_COUNT_SOURCES; source++) begin
        count_step[index] = count_step[index] + CountStepW'(unit_csr_count[source][index]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_step_q[index] <= '0;
      end else begin
        count_step_q[index] <= count_step[index];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[index] <= '0;
      end else if (count_step_q[index] != '0) begin
        counter_q[index] <= counter_q[index] + CNT_W'(count_step_q[index]);
      end
    end
  end

  // Pick one event port per cycle, round robin after the last one served
  always_comb begin
    logic                  found_above;
    logic [EventPortW-1:0] port_above;
    logic [EventPortW-1:0] port_lowest;
    found_above = 1'b0;
    port_above  = '0;
    port_lowest = '0;
    for (int index = NUM_EVENT_PORTS - 1; index >= 0; index--) begin
      if (unit_csr_event_valid[index]) begin
        port_lowest = EventPortW'(index);
        if (EventPortW'(index) > event_last_q) begin
          found_above = 1'b1;
          port_above  = EventPortW'(index);
        end
      end
    end
    event_port = found_above ? port_above : port_lowest;
    event_grant = '0;
    event_selected = unit_csr_event[0];
    for (int index = 0; index < NUM_EVENT_PORTS; index++) begin
      if (EventPortW'(index) == event_port) begin
        event_grant[index] = unit_csr_event_valid[index];
        event_selected = unit_csr_event[index];
      end
    end
  end

  assign csr_unit_event_ready = port_ready_q ? event_grant : '0;
  assign event_take = |csr_unit_event_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_last_q <= '0;
      event_hold_valid_q <= 1'b0;
    end else begin
      event_hold_valid_q <= event_take;
      if (event_take) begin
        event_last_q <= event_port;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_take) begin
      event_hold_q <= event_selected;
    end
  end

  // Queue the held event, or drop it and flag the overflow when the FIFO is full
  assign event_push_valid = event_hold_valid_q && event_push_ready;

  rcz_fifo #(
      .WIDTH($bits(async_event_t)),
      .DEPTH(EventDepth)
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(event_push_valid),
      .push_ready(event_push_ready),
      .push_data (event_hold_q),
      .pop_valid (event_pop_valid),
      .pop_ready (read_fire && read_event),
      .pop_data  (event_pop_data),
      .count     (event_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_overflow_q <= 1'b0;
    end else if (event_hold_valid_q && !event_push_ready) begin
      event_overflow_q <= 1'b1;
    end else if (read_fire && read_event_count) begin
      event_overflow_q <= 1'b0;
    end
  end

  // Hold one read address
  assign s_axil_arready = port_ready_q && !ar_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      ar_full_q <= 1'b1;
    end else if (read_fire) begin
      ar_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_word_q <= s_axil_araddr[15:2];
    end
  end

  // Select the read data
  assign read_fire = ar_full_q && !rvalid_q;
  assign read_event = ar_word_q == AddrEvent;
  assign read_event_count = ar_word_q == AddrEventCount;

  always_comb begin
    read_value = '0;
    case (ar_word_q)
      AddrId: read_value = IdValue;
      AddrCaps: read_value = CapsValue;
      AddrStatus: read_value = {28'd0, event_pop_valid, cmd_busy_q, fatal_q, qpc_csr_init_busy};
      AddrControl: read_value = {31'd0, irq_enable_q};
      AddrLocalMacLo: read_value = local_mac_q[31:0];
      AddrLocalMacHi: read_value = {16'd0, local_mac_q[47:32]};
      AddrLocalIp: read_value = local_ip_q;
      AddrPkey: read_value = {16'd0, pkey_q};
      AddrDrrQuantum: read_value = {16'd0, drr_quantum_q};
      AddrTxStart: read_value = {25'd0, tx_start_q};
      AddrIpFields: read_value = {16'd0, ip_dscp_ecn_q, ip_ttl_q};
      AddrCmdStatus: read_value = {cmd_busy_q, 22'd0, cmd_done_q, 4'd0, cmd_status_q};
      AddrCmdQpn: read_value = {20'd0, cmd_qpn_q};
      AddrCmdMask: read_value = {19'd0, cmd_mask_q};
      AddrCmdState: read_value = {29'd0, cmd_state_q};
      AddrAttrAccess: read_value = {30'd0, attr_q.access};
      AddrAttrDmacLo: read_value = attr_q.dest_mac[31:0];
      AddrAttrDmacHi: read_value = {16'd0, attr_q.dest_mac[47:32]};
      AddrAttrDip: read_value = attr_q.dest_ip;
      AddrAttrSport: read_value = {16'd0, attr_q.udp_sport};
      AddrAttrPmtu: read_value = {29'd0, attr_q.pmtu};
      AddrAttrDestQpn: read_value = {8'd0, attr_q.dest_qpn};
      AddrAttrRqPsn: read_value = {8'd0, attr_q.rq_psn};
      AddrAttrSqPsn: read_value = {8'd0, attr_q.sq_psn};
      AddrAttrTimers:
      read_value = {
        11'd0,
        attr_q.min_rnr_timer,
        1'b0,
        attr_q.rnr_retry,
        1'b0,
        attr_q.retry_cnt,
        3'd0,
        attr_q.timeout
      };
      AddrAttrRdAtomic: read_value = {19'd0, attr_q.max_dest_rd_atomic, 3'd0, attr_q.max_rd_atomic};
      AddrQSqBaseLo: read_value = queues_q.sq_base[31:0];
      AddrQSqBaseHi: read_value = queues_q.sq_base[63:32];
      AddrQSizes: read_value = {24'd0, queues_q.rq_log_size, queues_q.sq_log_size};
      AddrQRqBaseLo: read_value = queues_q.rq_base[31:0];
      AddrQRqBaseHi: read_value = queues_q.rq_base[63:32];
      AddrQScqBaseLo: read_value = queues_q.scq_base[31:0];
      AddrQScqBaseHi: read_value = queues_q.scq_base[63:32];
      AddrQRcqBaseLo: read_value = queues_q.rcq_base[31:0];
      AddrQRcqBaseHi: read_value = queues_q.rcq_base[63:32];
      AddrQPd: read_value = {16'd0, queues_q.pd};
      AddrMrIndex: read_value = {22'd0, mr_index_q};
      AddrMrKey: read_value = {24'd0, mr_q.key};
      AddrMrPd: read_value = {16'd0, mr_q.pd};
      AddrMrAccess: read_value = {30'd0, mr_q.access};
      AddrMrVaLo: read_value = mr_q.va[31:0];
      AddrMrVaHi: read_value = mr_q.va[63:32];
      AddrMrLength: read_value = mr_q.length;
      AddrMrHostLo: read_value = mr_q.host_base[31:0];
      AddrMrHostHi: read_value = mr_q.host_base[63:32];
      AddrEvent:
      read_value = event_pop_valid ?
          {1'b1, 11'd0, event_pop_data.event_type, 4'd0, event_pop_data.qpn} : 32'd0;
      AddrEventCount: read_value = {event_overflow_q, 24'd0, event_count};
      default: begin
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          if (ar_word_q == AddrCounterBase + WordW'(index)) read_value = counter_q[index];
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
    end else if (read_fire) begin
      rvalid_q <= 1'b1;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      rdata_q <= read_value;
    end
  end

  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata  = rdata_q;
  assign s_axil_rresp  = RespOkay;

  // Raise the interrupt from registered status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= irq_enable_q && (event_pop_valid || fatal_q);
    end
  end

endmodule
