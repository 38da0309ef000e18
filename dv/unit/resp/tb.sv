// Responder unit testbench

module tb
  import rcz_pkg::*;
#(
    parameter int NUM_QP = 1024,
    parameter int BANKS  = 4
);

  localparam int Slots = 12;
  localparam longint CycleLimit = 3000000;
  // Cycles a change may stay held from the builder once the responder has taken it
  localparam int HandOverLimit = 64;
  // QPs whose ACKs wait behind a stalled builder when another change reaches the responder
  localparam int OwedSlots = 5;
  localparam int MaxErrors = 30;
  localparam longint PsnSpace = longint'(1) << PSN_W;
  localparam longint PsnHalf = PsnSpace / 2;
  // Floor of a completion whose tag is predicted exactly
  localparam longint TagExact = -2;
  localparam int LatencyMin = 8;
  localparam int LatencyMax = 90;

  // ACK effects of one request, as the specification defines them
  localparam int EffNone = 0;
  localparam int EffAck = 1;
  localparam int EffDup = 2;
  localparam int EffRead = 3;
  localparam int EffSeq = 4;
  localparam int EffRnr = 5;
  localparam int EffInvalid = 6;
  localparam int EffAccess = 7;

  localparam int NakNone = 0;
  localparam int NakSeq = 1;
  localparam int NakRnr = 2;
  localparam int NakInvalid = 3;
  localparam int NakAccess = 4;

  // AETH syndromes and receive completion codes as the specification writes them
  localparam logic [7:0] SyndromeInvalidRequest = 8'h61;
  localparam logic [7:0] SyndromeRemoteAccess = 8'h62;
  localparam int StatusNone = -1;
  localparam int StatusLocLen = 1;
  localparam int StatusFlush = 5;
  localparam int StatusSuccess = 0;
  localparam int StatusHostErr = 21;

  localparam int MsgNone = 0;
  localparam int MsgSend = 1;
  localparam int MsgWrite = 2;

  // Expected disposition of one tag
  typedef struct {
    qpn_t       qpn;
    disp_kind_e kind;
    addr_t      addr;
    gen_t       gen;
    int         slot;
    longint     cycle;
  } exp_disp_t;

  // ACK state after one request of a QP
  typedef struct {
    int     effect;
    longint epsn;
    longint msn;
    longint ci;
    longint pi;
    tag_t   tag;
    longint arrival;
    int     jobs;
    int     rnr_timer;
  } snap_t;

  // Receive WQE counts a read job's credit code may come from: consumed ones are known when
  // the request is modelled, posted ones may still grow until the job leaves
  typedef struct {
    int     slot;
    gen_t   gen;
    longint ci;
    longint pi_low;
    longint pi_high;
  } exp_credit_t;

  // One request packet of the traffic generator
  typedef struct {
    longint      psn;
    logic [7:0]  opcode;
    int          payload;
    addr_t       va;
    logic [31:0] rkey;
    longint      reth_length;
  } pkt_t;

  // One outstanding RQ WQE read, with the host line as it was read and whether a row reset of
  // its QP came since
  typedef struct {
    logic [RD_TAG_W-1:0] tag;
    addr_t               addr;
    longint              due;
    int                  slot;
    gen_t                gen;
    longint              wqe;
    bit                  error;
    logic [DATA_W-1:0]   line;
    bit                  reset;
  } fetch_t;

  // One read job waiting for its done report
  typedef struct {
    qpn_t   qpn;
    gen_t   gen;
    longint due;
    tag_t   tag;
    bit     aged;
    longint given;
  } done_t;

  // Completion at the completion writer's intake, with the arrivals counted when it was taken
  typedef struct {
    tag_t   tag;
    bit     aged;
    longint given;
  } cq_entry_t;

  // One doorbell to ring
  typedef struct {
    int     slot;
    longint pi;
  } db_item_t;

  // One MR command
  typedef struct {
    logic [MR_IDX_W-1:0] index;
    mr_entry_t           entry;
  } mr_item_t;

  logic                              clk;
  logic                              rst_n;
  logic                              resp_qpc_init_done;
  logic                              rx_resp_req_valid;
  logic                              resp_rx_req_ready;
  rx_req_hdr_t                       rx_resp_req;
  logic                              resp_rx_disp_valid;
  logic                              rx_resp_disp_ready;
  disposition_t                      resp_rx_disp;
  tag_t                              rx_resp_drain_next;
  tag_t                              rx_resp_arrival_next;
  logic                              csr_resp_rq_db_valid;
  logic                              resp_csr_rq_db_ready;
  doorbell_t                         csr_resp_rq_db;
  logic                              qpc_resp_cfg_valid;
  logic                              resp_qpc_cfg_ready;
  logic                              resp_build_cfg_busy;
  logic           [  ACK_OWED_W-1:0] resp_build_ack_owed;
  qp_cfg_t                           qpc_resp_cfg;
  logic                              qpc_resp_mr_valid;
  logic                              resp_qpc_mr_ready;
  logic           [    MR_IDX_W-1:0] qpc_resp_mr_index;
  mr_entry_t                         qpc_resp_mr_entry;
  logic                              resp_qpc_err_valid;
  logic                              qpc_resp_err_ready;
  qp_err_t                           resp_qpc_err;
  logic                              resp_build_ack_valid;
  logic                              build_resp_ack_ready;
  tx_ack_desc_t                      resp_build_ack;
  logic                              resp_rresp_job_valid;
  logic                              rresp_resp_job_ready;
  read_job_t                         resp_rresp_job;
  logic                              resp_rresp_job_aged;
  logic                              resp_rresp_job_reset;
  logic                              rresp_resp_done_valid;
  logic                              resp_rresp_done_ready;
  read_job_done_t                    rresp_resp_done;
  logic                              resp_cq_cmp_valid;
  logic                              cq_resp_cmp_ready;
  completion_t                       resp_cq_cmp;
  logic                              resp_cq_cmp_aged;
  logic                              resp_dma_rd_req_valid;
  logic                              dma_rd_resp_req_ready;
  dma_rd_req_t                       resp_dma_rd_req;
  logic                              dma_rd_resp_beat_valid;
  logic                              resp_dma_rd_beat_ready;
  dma_rd_beat_t                      dma_rd_resp_beat;
  logic           [NUM_COUNTERS-1:0] resp_csr_count;

  rcz_resp #(
      .NUM_QP(NUM_QP),
      .BANKS (BANKS)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .resp_qpc_init_done    (resp_qpc_init_done),
      .rx_resp_req_valid     (rx_resp_req_valid),
      .resp_rx_req_ready     (resp_rx_req_ready),
      .rx_resp_req           (rx_resp_req),
      .resp_rx_disp_valid    (resp_rx_disp_valid),
      .rx_resp_disp_ready    (rx_resp_disp_ready),
      .resp_rx_disp          (resp_rx_disp),
      .rx_resp_drain_next    (rx_resp_drain_next),
      .rx_resp_arrival_next  (rx_resp_arrival_next),
      .csr_resp_rq_db_valid  (csr_resp_rq_db_valid),
      .resp_csr_rq_db_ready  (resp_csr_rq_db_ready),
      .csr_resp_rq_db        (csr_resp_rq_db),
      .qpc_resp_cfg_valid    (qpc_resp_cfg_valid),
      .resp_qpc_cfg_ready    (resp_qpc_cfg_ready),
      .qpc_resp_cfg          (qpc_resp_cfg),
      .resp_build_cfg_busy   (resp_build_cfg_busy),
      .resp_build_ack_owed   (resp_build_ack_owed),
      .qpc_resp_mr_valid     (qpc_resp_mr_valid),
      .resp_qpc_mr_ready     (resp_qpc_mr_ready),
      .qpc_resp_mr_index     (qpc_resp_mr_index),
      .qpc_resp_mr_entry     (qpc_resp_mr_entry),
      .resp_qpc_err_valid    (resp_qpc_err_valid),
      .qpc_resp_err_ready    (qpc_resp_err_ready),
      .resp_qpc_err          (resp_qpc_err),
      .resp_build_ack_valid  (resp_build_ack_valid),
      .build_resp_ack_ready  (build_resp_ack_ready),
      .resp_build_ack        (resp_build_ack),
      .resp_rresp_job_valid  (resp_rresp_job_valid),
      .rresp_resp_job_ready  (rresp_resp_job_ready),
      .resp_rresp_job        (resp_rresp_job),
      .resp_rresp_job_aged   (resp_rresp_job_aged),
      .resp_rresp_job_reset  (resp_rresp_job_reset),
      .rresp_resp_done_valid (rresp_resp_done_valid),
      .resp_rresp_done_ready (resp_rresp_done_ready),
      .rresp_resp_done       (rresp_resp_done),
      .resp_cq_cmp_valid     (resp_cq_cmp_valid),
      .cq_resp_cmp_ready     (cq_resp_cmp_ready),
      .resp_cq_cmp           (resp_cq_cmp),
      .resp_cq_cmp_aged      (resp_cq_cmp_aged),
      .resp_dma_rd_req_valid (resp_dma_rd_req_valid),
      .dma_rd_resp_req_ready (dma_rd_resp_req_ready),
      .resp_dma_rd_req       (resp_dma_rd_req),
      .dma_rd_resp_beat_valid(dma_rd_resp_beat_valid),
      .resp_dma_rd_beat_ready(resp_dma_rd_beat_ready),
      .dma_rd_resp_beat      (dma_rd_resp_beat),
      .resp_csr_count        (resp_csr_count)
  );

  // Bench state
  longint             cycle;
  int                 errors;
  string              phase;

  // Knobs the phases set
  bit                 traffic_on;
  int                 p_dup;
  int                 p_drop;
  int                 p_resync;
  int                 p_goback;
  int                 w_send;
  int                 w_write;
  int                 w_read;
  int                 ready_percent;
  int                 req_gap_percent;
  int                 drain_percent;
  int                 foreign_percent;
  int                 drain_burst;
  bit                 done_hold;
  bit                 ack_hold;
  bit                 job_hold;
  bit                 dma_hold;
  longint             dma_release_at;
  int                 post_period;
  int                 active_slots;

  // Responses a QP may still send after its last change was taken: 0 any, 1 error NAKs, 2 none
  // (besides the responses owed to the builder when the change's hold ended)
  int                 stop_level        [       Slots];
  int                 late_responses;
  int                 held_responses;
  bit                 stop_armed;
  qp_cfg_t            stop_cfg;
  qp_state_e          stop_prev;

  // Responses owed to the builder, as numbers of responses handed over. A response numbered
  // below owed_until of its QP was built before the QP's last change and may still follow it,
  // and one below reset_until was built before a row reset, so only the stop rule applies to it.
  longint             acks_handed;
  longint             owed_end;
  longint             owed_until        [       Slots];
  longint             reset_until       [       Slots];
  int                 handed_per_slot   [       Slots];
  int                 owed_log          [           $];
  bit                 hold_armed;
  longint             hold_start;
  qpn_t               hold_qpn;
  logic               hold_reset;
  int                 hold_longest;

  // Receive side model, one entry per slot
  int                 slot_qpn          [       Slots];
  bit                 slot_used         [       Slots];
  gen_t               m_gen             [       Slots];
  qp_state_e          m_state           [       Slots];
  bit                 m_acc_read        [       Slots];
  bit                 m_acc_write       [       Slots];
  int                 m_pmtu            [       Slots];
  int                 m_min_rnr         [       Slots];
  int                 m_max_rd          [       Slots];
  pd_t                m_pd              [       Slots];
  addr_t              m_rq_base         [       Slots];
  int                 m_rq_log          [       Slots];
  longint             m_rq_psn          [       Slots];
  longint             m_epsn            [       Slots];
  longint             m_msn             [       Slots];
  bit                 m_silent          [       Slots];
  bit                 m_fatal           [       Slots];
  int                 m_msg             [       Slots];
  addr_t              m_cursor          [       Slots];
  longint             m_remaining       [       Slots];
  longint             m_send_idx        [       Slots];
  longint             m_send_bytes      [       Slots];
  longint             m_send_limit      [       Slots];
  longint             m_pi              [       Slots];
  longint             m_ci              [       Slots];
  longint             m_flush_arrival   [       Slots];
  int                 m_new_reads       [       Slots];
  bit                 m_job_new         [       Slots] [$];
  int                 m_jobs_created    [       Slots];
  int                 m_jobs_done       [       Slots];
  bit                 m_err_expected    [       Slots];
  mr_entry_t          m_mr              [      NUM_MR];

  // ACK history and the possible points of the last response sent
  snap_t              hist              [       Slots] [$];
  longint             hist_base         [       Slots];
  longint             req_count         [       Slots];
  longint             hyp               [       Slots] [$];
  longint             last_ack_psn      [       Slots];
  longint             last_msn          [       Slots];
  bit                 last_valid        [       Slots];

  // Expected outputs
  exp_disp_t          exp_disp          [int];
  read_job_t          exp_job           [           $];
  exp_credit_t        exp_job_credit    [           $];
  // First cycle a row reset of the job's QP was offered since the job was modelled, -1 before
  longint             exp_job_reset     [           $];
  int                 jobs_reset_seen;
  int                 jobs_pushed_marked;
  completion_t        exp_cmp           [       Slots] [$];
  completion_t        opt_cmp           [       Slots] [$];
  // Arrival number a flush completion's tag must reach, TagExact for a completion of a request
  longint             exp_floor         [       Slots] [$];
  longint             opt_floor         [       Slots] [$];
  err_cause_e         exp_err           [       Slots] [$];
  int                 exp_stale;
  int                 exp_dup_requests;
  int                 exp_dup_reads;
  int                 seen_acks;
  int                 seen_seq_naks;
  int                 seen_rnr_naks;
  int                 seen_fatal_naks;
  logic        [ 7:0] nak_log           [       Slots] [$];
  err_cause_e         cause_log         [       Slots] [$];
  int                 status_log        [       Slots] [$];
  gen_t               status_gen_log    [       Slots] [$];
  int                 counted           [NUM_COUNTERS];
  int                 cmp_received      [       Slots];
  int                 disp_kinds        [           3];
  int                 total             [           7];

  // Completion writer model: an intake of four that holds its head until the drain has passed
  // the head's tag, and releases nothing while the host holds its write channel. A head marked
  // aged by the responder, or taken more than TAG_SPAN arrivals ago, has passed.
  bit                 cq_model;
  bit                 cq_frozen;
  cq_entry_t          cq_intake         [           $];
  int                 cq_aged_taken;
  longint             cq_last_move;

  // Receive path model
  rx_req_hdr_t        req_q             [           $];
  int                 inflight_req      [       Slots];
  tag_t               tag_next;
  longint             tags_given;
  longint             tags_drained;
  tag_t               drain_next;
  bit                 tag_foreign       [int];
  bit                 tag_done          [int];
  longint             tag_passed_at     [int];

  // Requester model per slot
  pkt_t               pkts              [       Slots] [$];
  int                 sent_upto         [       Slots];
  longint             t_npsn            [       Slots];
  int                 reads_unexecuted  [       Slots];
  addr_t              va_base           [       Slots];
  logic        [31:0] slot_rkey         [       Slots];
  longint             t_posted          [       Slots];
  int                 wqe_length        [       Slots];
  bit                 db_block          [       Slots];
  bit                 traffic_block     [       Slots];

  // Host memory of receive WQEs, keyed by address
  addr_t              wqe_mem_addr      [longint];
  int                 wqe_mem_len       [longint];
  bit                 wqe_mem_err       [longint];
  bit                 err_returned      [       Slots] [longint];

  // Drivers
  db_item_t           db_q              [           $];
  qp_cfg_t            cfg_q             [           $];
  mr_item_t           mr_q              [           $];
  fetch_t             fetch_out         [           $];
  int                 beat_index;
  done_t              done_q            [           $];

  // Measurements
  longint             req_cycle         [int];
  longint             disp_latency_max;
  longint             disp_latency_min;
  longint             ack_latency_max;
  longint             ack_latency_min;
  int                 ack_latency_count;
  bit                 measure_ack;
  longint             accepted_requests;
  longint             first_accept;
  longint             last_accept;
  longint             last_disp_cycle;
  bit                 offset_seen       [int];
  longint             request_op_cycle;
  longint             fetch_op_cycle;
  bit                 credit_codes      [int];
  int                 credit_ranges;

  // Test steps
  //
  // The steps are methods of one class because Verilator inlines a module task or function at
  // each of its calls, and the nested checking and phase tasks grew the coverage build into one
  // process of hundreds of thousands of lines. A method is compiled once.

  class tb_steps;

    // ---------------------------------------------------------------------------
    // Helpers
    // ---------------------------------------------------------------------------

    function automatic void fail(input string text);
      errors++;
      $display("[%0d] ERROR %s: %s", cycle, phase, text);
      if (errors >= MaxErrors) begin
        $fatal(1, "FAIL: responder, too many errors");
      end
    endfunction

    function automatic int pmtu_bytes(input int code);
      return 256 << (code - 1);
    endfunction

    function automatic longint packets_of(input longint length, input int code);
      longint bytes;
      bytes = longint'(pmtu_bytes(code));
      if (length == 0) return 1;
      return (length + bytes - 1) / bytes;
    endfunction

    function automatic longint psn_wrap(input longint psn);
      return psn & (PsnSpace - 1);
    endfunction

    function automatic int slot_of(input qpn_t qpn);
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_used[slot] && slot_qpn[slot] == int'(qpn)) return slot;
      end
      return -1;
    endfunction

    function automatic bit serving(input int slot);
      return m_state[slot] == QPS_RTR || m_state[slot] == QPS_RTS || m_state[slot] == QPS_SQD;
    endfunction

    function automatic int ring_size(input int slot);
      return 1 << m_rq_log[slot];
    endfunction

    function automatic addr_t wqe_addr_of(input int slot, input longint wqe);
      return m_rq_base[slot] + addr_t'((wqe % ring_size(slot)) * RQ_WQE_BYTES);
    endfunction

    // Credits of a code in the InfiniBand credit table: 0, 1, then 2^k and 1.5 * 2^k in turn
    function automatic longint credit_count_of(input int code);
      if (code < 2) return longint'(code);
      if (code % 2 == 0) return longint'(1) << (code / 2);
      return longint'(3) << (code / 2 - 1);
    endfunction

    // Largest code from 0 to 30 whose credits do not exceed count
    function automatic logic [4:0] encode_credits(input longint count);
      logic [4:0] code;
      code = '0;
      for (int index = 0; index <= 30; index++) begin
        if (credit_count_of(index) <= count) code = 5'(index);
      end
      return code;
    endfunction

    // ---------------------------------------------------------------------------
    // Reference model of the responder, from the interface specification
    // ---------------------------------------------------------------------------

    // Memory-region check on a RETH
    function automatic bit region_ok(input int slot, input rx_req_hdr_t hdr, input bit write,
                                     output addr_t host);
      longint index;
      mr_entry_t entry;
      logic [ADDR_W:0] request_end;
      logic [ADDR_W:0] region_end;
      host  = '0;
      index = longint'(hdr.reth_rkey[31:8]);
      if (index >= NUM_MR) return 0;
      entry = m_mr[index];
      if (!entry.valid || entry.key != hdr.reth_rkey[7:0] || entry.pd != m_pd[slot]) return 0;
      if (write ? !entry.access.remote_write : !entry.access.remote_read) return 0;
      if (hdr.reth_va < entry.va) return 0;
      request_end = {1'b0, hdr.reth_va} + (ADDR_W + 1)'(hdr.reth_length);
      region_end  = {1'b0, entry.va} + (ADDR_W + 1)'(entry.length);
      if (request_end > region_end) return 0;
      host = entry.host_base + (hdr.reth_va - entry.va);
      return 1;
    endfunction

    function automatic void expect_completion(input int slot, input tag_t tag, input longint wqe,
                                              input wc_status_e status, input longint bytes,
                                              input longint floor = TagExact);
      completion_t cmp;
      cmp = '{
          qpn: qpn_t'(slot_qpn[slot]),
          gen: m_gen[slot],
          tag: tag,
          receive_side: 1'b1,
          wqe_idx: wqe_idx_t'(wqe % ring_size(slot)),
          opcode: CQE_OP_RECV,
          status: status,
          byte_len: status == WC_SUCCESS ? len_t'(bytes) : '0
      };
      exp_cmp[slot].push_back(cmp);
      exp_floor[slot].push_back(floor);
    endfunction

    function automatic void expect_error(input int slot, input err_cause_e cause);
      m_fatal[slot] = 1'b1;
      if (!m_err_expected[slot]) begin
        m_err_expected[slot] = 1'b1;
        exp_err[slot].push_back(cause);
      end
    endfunction

    function automatic void expect_job(input int slot, input rx_req_hdr_t hdr, input addr_t host,
                                       input longint msn, input bit is_new);
      read_job_t job;
      job = '{
          qpn: hdr.qpn,
          gen: m_gen[slot],
          tag: hdr.tag,
          first_psn: hdr.psn,
          host_addr: hdr.reth_length == 0 ? '0 : host,
          length: hdr.reth_length,
          pmtu: pmtu_e'(m_pmtu[slot]),
          msn: msn_t'(msn),
          credit: '0
      };
      exp_job.push_back(job);
      exp_job_credit.push_back('{slot: slot, gen: m_gen[slot], ci: m_ci[slot], pi_low: m_pi[slot],
                               pi_high: m_pi[slot]});
      exp_job_reset.push_back(-1);
      m_job_new[slot].push_back(is_new);
      m_jobs_created[slot]++;
      if (is_new) m_new_reads[slot]++;
    endfunction

    // Flush every receive WQE not yet completed
    function automatic void flush_receives(input int slot);
      if (m_msg[slot] == MsgSend) begin
        expect_completion(slot, '0, m_send_idx[slot], WC_WR_FLUSH_ERR, 0, m_flush_arrival[slot]);
        m_msg[slot] = MsgNone;
      end
      while (m_ci[slot] < m_pi[slot]) begin
        expect_completion(slot, '0, m_ci[slot], err_returned[slot].exists(
                          m_ci[slot] % ring_size(slot)) ? WC_HOST_ERR : WC_WR_FLUSH_ERR, 0,
                          m_flush_arrival[slot]);
        m_ci[slot]++;
      end
    endfunction

    function automatic void model_request(input rx_req_hdr_t hdr);
      int              slot;
      exp_disp_t       disp;
      int              effect;
      longint          psn;
      longint          distance;
      logic      [7:0] opcode;
      longint          pmtu;
      longint          payload;
      longint          reth_length;
      bit              is_send;
      bit              is_write;
      bit              is_read;
      bit              first;
      bit              last;
      bit              pay_ok;
      bit              invalid;
      bit              access;
      addr_t           host;
      bit              region;
      addr_t           buffer;
      longint          buffer_length;
      snap_t           snap;

      slot = slot_of(hdr.qpn);
      if (slot < 0) begin
        fail($sformatf("request for QP %0d that the bench never set up", hdr.qpn));
        return;
      end
      disp = '{
          qpn: hdr.qpn,
          kind: DISP_DROP,
          addr: '0,
          gen: m_gen[slot],
          slot: slot,
          cycle: cycle
      };
      effect = EffNone;
      invalid = 0;
      access = 0;

      opcode = hdr.opcode;
      pmtu = longint'(pmtu_bytes(m_pmtu[slot]));
      payload = longint'(hdr.payload_length);
      reth_length = longint'(hdr.reth_length);
      is_send = opcode inside {OP_SEND_FIRST, OP_SEND_MIDDLE, OP_SEND_LAST, OP_SEND_ONLY};
      is_write = opcode inside {OP_WRITE_FIRST, OP_WRITE_MIDDLE, OP_WRITE_LAST, OP_WRITE_ONLY};
      is_read = opcode == OP_READ_REQUEST;
      first = opcode inside {OP_SEND_FIRST, OP_SEND_ONLY, OP_WRITE_FIRST, OP_WRITE_ONLY};
      last = opcode inside {OP_SEND_LAST, OP_SEND_ONLY, OP_WRITE_LAST, OP_WRITE_ONLY};
      if (first && last) pay_ok = payload <= pmtu;
      else if (last) pay_ok = payload >= 1 && payload <= pmtu;
      else pay_ok = payload == pmtu;

      psn = longint'(hdr.psn) & (PsnSpace - 1);
      distance = psn_wrap(psn - m_epsn[slot]);

      if (hdr.gen != m_gen[slot]) begin
        exp_stale++;
      end else if (!serving(slot) || m_fatal[slot]) begin
        // dropped
      end else if (distance == 0) begin
        // Execute the expected request
        if (!is_send && !is_write && !is_read) begin
          invalid = 1;
        end else if (is_read) begin
          region = region_ok(slot, hdr, 0, host);
          if (m_msg[slot] != MsgNone || payload != 0 || !m_acc_read[slot] ||
              reth_length > (longint'(1) << 31) || m_new_reads[slot] >= m_max_rd[slot]) begin
            invalid = 1;
          end else if (reth_length != 0 && !region) begin
            access = 1;
          end else begin
            m_epsn[slot] = psn_wrap(m_epsn[slot] + packets_of(reth_length, m_pmtu[slot]));
            m_msn[slot]++;
            expect_job(slot, hdr, host, m_msn[slot], 1);
            reads_unexecuted[slot]--;
            m_silent[slot] = 0;
            effect = EffRead;
            disp.kind = DISP_NO_PAYLOAD;
          end
        end else if (is_write && first) begin
          region = region_ok(slot, hdr, 1, host);
          if (m_msg[slot] != MsgNone || !pay_ok || !(last ? reth_length == payload :
                                                     reth_length > pmtu) || !m_acc_write[slot]) begin
            invalid = 1;
          end else if (reth_length != 0 && !region) begin
            access = 1;
          end else begin
            disp.kind = payload == 0 ? DISP_NO_PAYLOAD : DISP_WRITE;
            disp.addr = host;
            if (last) begin
              m_msn[slot]++;
            end else begin
              m_msg[slot] = MsgWrite;
              m_cursor[slot] = host + addr_t'(payload);
              m_remaining[slot] = reth_length - payload;
            end
            m_epsn[slot] = psn_wrap(m_epsn[slot] + 1);
            m_silent[slot] = 0;
            effect = EffAck;
          end
        end else if (is_write) begin
          if (m_msg[slot] != MsgWrite || !pay_ok ||
              !(last ? m_remaining[slot] == payload : m_remaining[slot] > payload)) begin
            invalid = 1;
          end else begin
            disp.kind = DISP_WRITE;
            disp.addr = m_cursor[slot];
            m_cursor[slot] += addr_t'(payload);
            m_remaining[slot] -= payload;
            if (last) begin
              m_msg[slot] = MsgNone;
              m_msn[slot]++;
            end
            m_epsn[slot] = psn_wrap(m_epsn[slot] + 1);
            m_silent[slot] = 0;
            effect = EffAck;
          end
        end else if (first) begin
          if (m_msg[slot] != MsgNone || !pay_ok) begin
            invalid = 1;
          end else if (m_ci[slot] == m_pi[slot]) begin
            effect = EffRnr;
            m_silent[slot] = 1;
          end else if (wqe_mem_err.exists(longint'(wqe_addr_of(slot, m_ci[slot])))) begin
            // The Send that needed a WQE whose read failed is dropped
            expect_error(slot, ERR_CAUSE_HOST_READ);
            err_returned[slot][m_ci[slot]%ring_size(slot)] = 1;
          end else begin
            buffer = wqe_mem_addr[longint'(wqe_addr_of(slot, m_ci[slot]))];
            buffer_length = longint'(wqe_mem_len[longint'(wqe_addr_of(slot, m_ci[slot]))]);
            if (payload > buffer_length) begin
              invalid = 1;
              expect_completion(slot, hdr.tag, m_ci[slot], WC_LOC_LEN_ERR, 0);
              m_ci[slot]++;
            end else begin
              disp.kind = payload == 0 ? DISP_NO_PAYLOAD : DISP_WRITE;
              disp.addr = buffer;
              if (last) begin
                m_msn[slot]++;
                expect_completion(slot, hdr.tag, m_ci[slot], WC_SUCCESS, payload);
              end else begin
                m_msg[slot] = MsgSend;
                m_send_idx[slot] = m_ci[slot];
                m_cursor[slot] = buffer + addr_t'(payload);
                m_send_bytes[slot] = payload;
                m_send_limit[slot] = buffer_length;
              end
              m_ci[slot]++;
              m_epsn[slot] = psn_wrap(m_epsn[slot] + 1);
              m_silent[slot] = 0;
              effect = EffAck;
            end
          end
        end else begin
          if (m_msg[slot] != MsgSend || !pay_ok) begin
            invalid = 1;
          end else if (m_send_bytes[slot] + payload > m_send_limit[slot]) begin
            invalid = 1;
            expect_completion(slot, hdr.tag, m_send_idx[slot], WC_LOC_LEN_ERR, 0);
            m_msg[slot] = MsgNone;
          end else begin
            disp.kind = DISP_WRITE;
            disp.addr = m_cursor[slot];
            m_cursor[slot] += addr_t'(payload);
            m_send_bytes[slot] += payload;
            if (last) begin
              m_msg[slot] = MsgNone;
              m_msn[slot]++;
              expect_completion(slot, hdr.tag, m_send_idx[slot], WC_SUCCESS, m_send_bytes[slot]);
            end
            m_epsn[slot] = psn_wrap(m_epsn[slot] + 1);
            m_silent[slot] = 0;
            effect = EffAck;
          end
        end
      end else if (distance >= PsnHalf) begin
        // Duplicate: Sends and Writes are only acknowledged, Reads run again
        if (is_read) begin
          region = region_ok(slot, hdr, 0, host);
          if (!m_acc_read[slot] || reth_length > (longint'(1) << 31)) begin
            invalid = 1;
          end else if (reth_length != 0 && !region) begin
            access = 1;
          end else begin
            expect_job(slot, hdr, host, m_msn[slot], 0);
            exp_dup_reads++;
            disp.kind = DISP_NO_PAYLOAD;
          end
        end else begin
          effect = EffDup;
          exp_dup_requests++;
          disp.kind = DISP_NO_PAYLOAD;
        end
      end else if (!m_silent[slot]) begin
        effect = EffSeq;
        m_silent[slot] = 1;
      end

      if (invalid) begin
        effect = EffInvalid;
        expect_error(slot, ERR_CAUSE_LOC_INV_REQ);
      end else if (access) begin
        effect = EffAccess;
        expect_error(slot, ERR_CAUSE_LOC_ACCESS);
      end

      exp_disp[int'(hdr.tag)] = disp;

      // Record the state an ACK sent now would carry
      if (hdr.gen == m_gen[slot]) begin
        snap = '{
            effect: effect,
            epsn: m_epsn[slot],
            msn: m_msn[slot],
            ci: m_ci[slot],
            pi: m_pi[slot],
            tag: hdr.tag,
            arrival: arrival_of(hdr.tag),
            jobs: m_jobs_created[slot],
            rnr_timer: m_min_rnr[slot]
        };
        hist[slot].push_back(snap);
        req_count[slot]++;
      end
    endfunction

    function automatic void model_doorbell(input int slot, input longint pi);
      if (m_state[slot] == QPS_RST) return;
      m_pi[slot] = pi;
      foreach (exp_job_credit[index]) begin
        if (exp_job_credit[index].slot == slot && exp_job_credit[index].gen == m_gen[slot] &&
            exp_job_reset[index] < 0) begin
          exp_job_credit[index].pi_high = pi;
        end
      end
      if (m_state[slot] == QPS_ERR) begin
        flush_receives(slot);
      end
    endfunction

    function automatic void reset_history(input int slot);
      hist[slot].delete();
      hyp[slot].delete();
      hyp[slot].push_back(0);
      hist_base[slot]  = 1;
      req_count[slot]  = 0;
      last_valid[slot] = 0;
    endfunction

    function automatic void model_cfg(input qp_cfg_t cfg);
      int slot;
      slot = slot_of(cfg.qpn);
      if (slot < 0) begin
        fail($sformatf("configuration of QP %0d that has no slot", cfg.qpn));
        return;
      end
      if (cfg.kind == CFG_ROW_RESET) begin
        opt_cmp[slot]   = exp_cmp[slot];
        opt_floor[slot] = exp_floor[slot];
        exp_cmp[slot].delete();
        exp_floor[slot].delete();
        m_epsn[slot] = 0;
        m_msn[slot] = 0;
        m_silent[slot] = 0;
        m_fatal[slot] = 0;
        m_msg[slot] = MsgNone;
        m_pi[slot] = 0;
        m_ci[slot] = 0;
        m_new_reads[slot] = 0;
        m_job_new[slot].delete();
        m_jobs_created[slot] = 0;
        m_jobs_done[slot] = 0;
        m_err_expected[slot] = 0;
        m_flush_arrival[slot] = arrival_of(cfg.flush_tag);
        err_returned[slot].delete();
        reset_history(slot);
        // A row reset ends the old QP, whatever generation its reads carry
        foreach (fetch_out[index]) begin
          if (fetch_out[index].slot == slot) fetch_out[index].reset = 1;
        end
      end else begin
        if (m_state[slot] == QPS_INIT && cfg.state == QPS_RTR) begin
          m_epsn[slot] = longint'(cfg.attr.rq_psn) & (PsnSpace - 1);
          m_msn[slot]  = 0;
        end
        if (m_state[slot] != QPS_ERR && cfg.state == QPS_ERR) begin
          m_flush_arrival[slot] = arrival_of(cfg.flush_tag);
          m_state[slot] = QPS_ERR;
          flush_receives(slot);
        end
      end
      m_gen[slot] = cfg.gen;
      m_state[slot] = cfg.state;
      m_acc_read[slot] = cfg.attr.access.remote_read;
      m_acc_write[slot] = cfg.attr.access.remote_write;
      m_pmtu[slot] = int'(cfg.attr.pmtu);
      m_min_rnr[slot] = int'(cfg.attr.min_rnr_timer);
      m_max_rd[slot] = int'(cfg.attr.max_dest_rd_atomic);
      m_pd[slot] = cfg.queues.pd;
      m_rq_base[slot] = cfg.queues.rq_base;
      m_rq_log[slot] = int'(cfg.queues.rq_log_size);
    endfunction

    function automatic void model_done(input read_job_done_t done);
      int slot;
      slot = slot_of(done.qpn);
      if (slot < 0 || done.gen != m_gen[slot]) begin
        exp_stale++;
        return;
      end
      if (m_job_new[slot].size() == 0) begin
        fail($sformatf("bench sent a done for QP %0d without a job", done.qpn));
        return;
      end
      if (m_job_new[slot].pop_front()) m_new_reads[slot]--;
      m_jobs_done[slot]++;
    endfunction

    // Record what a QP may still send once the builder may take a change into ERR or RST, which
    // is when the responder's hold after the handshake has ended. Responses built before the
    // change and owed to the builder then may still follow (see note_owed). An error event's
    // change from a serving state may be the engine's reaction to an error NAK that has yet to
    // leave, and every other change into ERR or RST silences the QP at once.
    function automatic void note_stop(input qp_cfg_t cfg, input qp_state_e prev);
      int slot;
      slot = slot_of(cfg.qpn);
      if (slot < 0) return;
      if (cfg.kind == CFG_ROW_RESET || cfg.state == QPS_RST ||
          (cfg.state == QPS_ERR && (cfg.by_command || prev inside {QPS_ERR, QPS_RST}))) begin
        stop_level[slot] = 2;
      end else if (cfg.state == QPS_ERR) begin
        stop_level[slot] = stop_level[slot] > 1 ? stop_level[slot] : 1;
      end else begin
        stop_level[slot] = 0;
      end
    endfunction

    // End the hold of a change: the responses the responder owes the builder now were built
    // before the change and are the next ones it hands over
    function automatic void note_owed(input longint handed_before);
      int slot;
      owed_end = handed_before + longint'(resp_build_ack_owed);
      owed_log.push_back(int'(resp_build_ack_owed));
      if (cycle - hold_start > hold_longest) hold_longest = int'(cycle - hold_start);
      hold_armed = 0;
      slot = slot_of(hold_qpn);
      if (slot < 0) return;
      owed_until[slot] = owed_end;
      if (hold_reset) reset_until[slot] = owed_end;
    endfunction

    // Check that a response handed to the builder is still allowed
    function automatic void check_stopped(input tx_ack_desc_t desc);
      int slot;
      bit error_nak;
      slot = slot_of(desc.qpn);
      if (slot < 0) return;
      error_nak = desc.syndrome == SyndromeInvalidRequest || desc.syndrome == SyndromeRemoteAccess;
      if (stop_level[slot] == 2 || (stop_level[slot] == 1 && !error_nak)) begin
        late_responses++;
        fail($sformatf("QP %0d response (syndrome %02h, PSN %0d) handed over after its change into ERR or RST was taken",
                       desc.qpn, desc.syndrome, desc.psn));
      end
    endfunction

    // ---------------------------------------------------------------------------
    // ACK and NAK checker: find a point after the last response at which the
    // specification's ACK state gives exactly this descriptor
    // ---------------------------------------------------------------------------

    function automatic void descriptor_of(input int slot, input snap_t snap, input int nak,
                                          output longint psn, output logic [2:0] kind,
                                          output logic [4:0] value);
      psn = snap.epsn;
      case (nak)
        NakSeq: begin
          kind  = AETH_NAK;
          value = NAK_PSN_SEQ_ERR;
        end
        NakRnr: begin
          kind  = AETH_RNR_NAK;
          value = 5'(snap.rnr_timer);
        end
        NakInvalid: begin
          kind  = AETH_NAK;
          value = NAK_INVALID_REQ;
        end
        NakAccess: begin
          kind  = AETH_NAK;
          value = NAK_REMOTE_ACCESS;
        end
        default: begin
          kind  = AETH_ACK;
          value = '0;
          psn   = psn_wrap(snap.epsn - 1);
        end
      endcase
    endfunction

    function automatic void apply_effect(input int effect, inout bit ack, inout int nak,
                                         inout bit marks);
      marks = 1;
      case (effect)
        EffAck: begin
          ack = 1;
          nak = NakNone;
        end
        EffDup: ack = 1;
        EffRead: begin
          nak   = NakNone;
          marks = 0;
        end
        EffSeq: nak = NakSeq;
        EffRnr: nak = NakRnr;
        EffInvalid: nak = NakInvalid;
        EffAccess: nak = NakAccess;
        default: marks = 0;
      endcase
    endfunction

    function automatic bit contains(input longint values[$], input longint value);
      foreach (values[index]) if (values[index] == value) return 1;
      return 0;
    endfunction

    function automatic void check_ack(input tx_ack_desc_t desc);
      int slot;
      longint next_hyp[$];
      bit ack;
      int nak;
      bit marks;
      longint mark_arrival;
      bit have_mark;
      longint psn;
      logic [2:0] kind;
      logic [4:0] value;
      snap_t snap;
      bit match;
      longint ack_psn;

      slot = slot_of(desc.qpn);
      if (slot < 0) begin
        fail($sformatf("ACK for QP %0d without a slot", desc.qpn));
        return;
      end
      for (int h = 0; h < hyp[slot].size(); h++) begin
        ack = 0;
        nak = NakNone;
        have_mark = 0;
        mark_arrival = 0;
        for (longint j = hyp[slot][h] + 1; j <= req_count[slot]; j++) begin
          snap = hist[slot][j-hist_base[slot]];
          apply_effect(snap.effect, ack, nak, marks);
          if (marks) begin
            have_mark = 1;
            mark_arrival = snap.arrival;
          end
          if (!(ack || nak != NakNone)) continue;
          descriptor_of(slot, snap, nak, psn, kind, value);
          match = desc.psn == wire_psn_t'(psn) && desc.msn == msn_t'(snap.msn) &&
              desc.syndrome[7:5] == kind;
          if (kind == AETH_ACK) begin
            // Credits count the receive WQEs posted and not consumed when the ACK is built
            match = match && desc.syndrome[4:0] >= encode_credits(snap.pi - m_ci[slot]) &&
                desc.syndrome[4:0] <= encode_credits(m_pi[slot] - snap.ci);
          end else begin
            match = match && desc.syndrome[4:0] == value;
          end
          match = match && snap.jobs <= m_jobs_done[slot];
          match = match && have_mark && mark_arrival < tags_drained;
          if (match && !contains(next_hyp, j)) next_hyp.push_back(j);
        end
      end
      if (next_hyp.size() == 0) begin
        fail($sformatf(
             "QP %0d response psn %0d syndrome %02x msn %0d fits no point of the history",
             desc.qpn,
             desc.psn,
             desc.syndrome,
             desc.msn
             ));
        for (int h = 0; h < hyp[slot].size(); h++)
        $display("  last response after request %0d", hyp[slot][h]);
        for (int index = 0; index < hist[slot].size(); index++) begin
          $display("  request %0d effect %0d epsn %0d msn %0d tag %0d jobs %0d/%0d passed %0d",
                   hist_base[slot] + index, hist[slot][index].effect, hist[slot][index].epsn,
                   hist[slot][index].msn, hist[slot][index].tag, hist[slot][index].jobs,
                   m_jobs_done[slot], tag_passed(hist[slot][index].tag, drain_next, tag_next));
        end
        return;
      end
      hyp[slot] = next_hyp;

      // Every ACK is at least as new as the one before
      if (desc.syndrome[7:5] == AETH_ACK) begin
        ack_psn = longint'(desc.psn);
        if (last_valid[slot] && (psn_wrap(
                ack_psn - last_ack_psn[slot]
            ) >= PsnHalf || longint'(desc.msn) < last_msn[slot])) begin
          fail($sformatf(
               "QP %0d ACK psn %0d msn %0d older than psn %0d msn %0d",
               desc.qpn,
               ack_psn,
               desc.msn,
               last_ack_psn[slot],
               last_msn[slot]
               ));
        end
        last_ack_psn[slot] = ack_psn;
        last_msn[slot] = longint'(desc.msn);
        last_valid[slot] = 1;
      end

      // Forget history no point can return to
      begin
        longint oldest;
        oldest = hyp[slot][0];
        for (int h = 0; h < hyp[slot].size(); h++) if (hyp[slot][h] < oldest) oldest = hyp[slot][h];
        while (hist_base[slot] <= oldest && hist[slot].size() > 0) begin
          void'(hist[slot].pop_front());
          hist_base[slot]++;
        end
      end
    endfunction

    // At rest every marked QP must have had its last response sent
    function automatic void check_ack_rest(input int slot);
      bit ack;
      int nak;
      bit marks;
      bit settled;
      snap_t snap;
      settled = 0;
      for (int h = 0; h < hyp[slot].size(); h++) begin
        ack = 0;
        nak = NakNone;
        for (longint j = hyp[slot][h] + 1; j <= req_count[slot]; j++) begin
          snap = hist[slot][j-hist_base[slot]];
          apply_effect(snap.effect, ack, nak, marks);
        end
        if (!(ack || nak != NakNone)) settled = 1;
        if (!serving(slot) && nak != NakInvalid && nak != NakAccess) settled = 1;
        // A change into RST, a command's change into ERR, or one from ERR into ERR, cancels an
        // error NAK as well
        if (stop_level[slot] == 2) settled = 1;
      end
      if (!settled) begin
        fail($sformatf("QP %0d still owes a response at rest", slot_qpn[slot]));
      end
      // Start a fresh history from here
      begin
        longint point;
        point = req_count[slot];
        if (settled) begin
          hist[slot].delete();
          hist_base[slot] = point + 1;
          hyp[slot].delete();
          hyp[slot].push_back(point);
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Stimulus
    // ---------------------------------------------------------------------------

    function automatic tag_t take_tag();
      tag_t tag;
      while ($urandom_range(
          99, 0
      ) < foreign_percent) begin
        tag_foreign[int'(tag_next)] = 1;
        tag_next++;
        tags_given++;
      end
      tag = tag_next;
      tag_next++;
      tags_given++;
      return tag;
    endfunction

    // Arrival number of the newest tag given with this value, -1 before the first
    function automatic longint arrival_of(input tag_t tag);
      return tags_given - 1 - longint'(tag_t'(tag_next - 1'b1 - tag));
    endfunction

    // A completion of a request names it; a flush completion names a frame that arrived at or
    // after its QP's flush tag
    function automatic bit completion_matches(input completion_t expected, input longint floor,
                                              input completion_t seen);
      completion_t other;
      if (floor == TagExact) return expected == seen;
      other = seen;
      other.tag = expected.tag;
      return other == expected && arrival_of(seen.tag) >= floor;
    endfunction

    // Frames that other units take
    function automatic void pass_foreign(input int count);
      for (int index = 0; index < count; index++) begin
        tag_foreign[int'(tag_next)] = 1;
        tag_next++;
        tags_given++;
      end
    endfunction

    function automatic void queue_request(input int slot, input pkt_t pkt, input gen_t gen);
      rx_req_hdr_t hdr;
      hdr = '0;
      hdr.tag = take_tag();
      hdr.qpn = qpn_t'(slot_qpn[slot]);
      hdr.gen = gen;
      hdr.opcode = pkt.opcode;
      hdr.psn = wire_psn_t'(pkt.psn);
      hdr.ack_req = 1'b1;
      hdr.reth_va = pkt.va;
      hdr.reth_rkey = pkt.rkey;
      hdr.reth_length = len_t'(pkt.reth_length);
      hdr.payload_length = pkt_len_t'(pkt.payload);
      hdr.payload_offset = 6'(pkt.va);
      req_q.push_back(hdr);
      inflight_req[slot]++;
    endfunction

    // Append the packets of one message to a slot's stream
    function automatic void add_message(input int slot, input int kind, input longint length,
                                        input addr_t va, input logic [31:0] rkey);
      pkt_t   pkt;
      longint count;
      longint bytes;
      bytes = longint'(pmtu_bytes(m_pmtu[slot]));
      count = packets_of(length, m_pmtu[slot]);
      if (kind == MsgNone) begin
        pkt = '{
            psn: t_npsn[slot],
            opcode: OP_READ_REQUEST,
            payload: 0,
            va: va,
            rkey: rkey,
            reth_length: length
        };
        pkts[slot].push_back(pkt);
        t_npsn[slot] = psn_wrap(t_npsn[slot] + count);
        reads_unexecuted[slot]++;
        return;
      end
      for (longint index = 0; index < count; index++) begin
        pkt.psn = psn_wrap(t_npsn[slot] + index);
        pkt.payload = int'(index < count - 1 ? bytes : length - (count - 1) * bytes);
        pkt.va = va;
        pkt.rkey = rkey;
        pkt.reth_length = length;
        if (kind == MsgSend) begin
          pkt.opcode = count == 1 ? OP_SEND_ONLY : index == 0 ? OP_SEND_FIRST :
              index == count - 1 ? OP_SEND_LAST : OP_SEND_MIDDLE;
        end else begin
          pkt.opcode = count == 1 ? OP_WRITE_ONLY : index == 0 ? OP_WRITE_FIRST :
              index == count - 1 ? OP_WRITE_LAST : OP_WRITE_MIDDLE;
        end
        pkts[slot].push_back(pkt);
      end
      t_npsn[slot] = psn_wrap(t_npsn[slot] + count);
    endfunction

    function automatic longint pick_length(input int slot, input longint limit);
      longint bytes;
      longint length;
      bytes = longint'(pmtu_bytes(m_pmtu[slot]));
      case ($urandom_range(
          5, 0
      ))
        0: length = 0;
        1: length = $urandom_range(64, 1);
        2: length = bytes;
        3: length = $urandom_range(int'(bytes), 1);
        4: length = bytes + $urandom_range(int'(bytes), 1);
        default: length = $urandom_range(int'(3 * bytes), 1);
      endcase
      if (length > limit) length = limit;
      return length;
    endfunction

    function automatic void new_message(input int slot);
      int choice;
      longint length;
      addr_t va;
      choice = $urandom_range(w_send + w_write + w_read - 1, 0);
      if (choice < w_read && m_new_reads[slot] + reads_unexecuted[slot] < m_max_rd[slot]) begin
        length = pick_length(slot, 65536);
        if ($urandom_range(3, 0) == 0) length = $urandom_range(20000, 0);
        va = va_base[slot] + addr_t'($urandom_range(200000, 0));
        add_message(slot, MsgNone, length, va, slot_rkey[slot]);
      end else if (choice < w_read + w_write) begin
        length = pick_length(slot, 65536);
        va = va_base[slot] + addr_t'($urandom_range(200000, 0));
        add_message(slot, MsgWrite, length, va, slot_rkey[slot]);
      end else begin
        length = pick_length(slot, wqe_length[slot]);
        add_message(slot, MsgSend, length, '0, '0);
      end
    endfunction

    // Go back to the expected PSN, as a NAK would make the requester do
    function automatic void resync(input int slot);
      for (int index = 0; index < pkts[slot].size(); index++) begin
        if (pkts[slot][index].psn == m_epsn[slot]) begin
          sent_upto[slot] = index;
          return;
        end
      end
    endfunction

    // One step of one slot's requester: send, skip, repeat or go back
    function automatic void traffic_step(input int slot);
      int roll;
      int index;
      if (sent_upto[slot] >= pkts[slot].size()) new_message(slot);
      roll = $urandom_range(999, 0);
      if (m_silent[slot] && $urandom_range(9, 0) < 3) begin
        resync(slot);
      end else if (roll < p_dup && sent_upto[slot] > 0) begin
        index = $urandom_range(sent_upto[slot] - 1, sent_upto[slot] > 16 ? sent_upto[slot] - 16 : 0);
        queue_request(slot, pkts[slot][index], m_gen[slot]);
      end else if (roll < p_dup + p_drop) begin
        sent_upto[slot]++;
      end else if (roll < p_dup + p_drop + p_resync) begin
        resync(slot);
      end else if (roll < p_dup + p_drop + p_resync + p_goback) begin
        sent_upto[slot] = sent_upto[slot] - $urandom_range(6, 1);
        if (sent_upto[slot] < 0) sent_upto[slot] = 0;
      end else begin
        queue_request(slot, pkts[slot][sent_upto[slot]], m_gen[slot]);
        sent_upto[slot]++;
      end
      while (sent_upto[slot] > 48 && psn_wrap(
          pkts[slot][0].psn - m_epsn[slot]
      ) >= PsnHalf) begin
        void'(pkts[slot].pop_front());
        sent_upto[slot]--;
      end
    endfunction

    // Write receive WQEs to host memory and ring the doorbell
    function automatic void post_wqes(input int slot, input int count, input int length,
                                      input int error_at);
      longint wqe;
      longint address;
      for (int index = 0; index < count; index++) begin
        wqe = t_posted[slot] + index;
        address = longint'(wqe_addr_of(slot, wqe));
        wqe_mem_addr[address] = 64'h0000_4000_0000_0000 + (addr_t'(slot) << 36) +
            (addr_t'(wqe) << 20) + addr_t'($urandom_range(63, 0));
        wqe_mem_len[address] = length;
        if (index == error_at) wqe_mem_err[address] = 1;
        else if (wqe_mem_err.exists(address)) wqe_mem_err.delete(address);
        if (err_returned[slot].exists(wqe % ring_size(slot))) begin
          err_returned[slot].delete(wqe % ring_size(slot));
        end
      end
      t_posted[slot] += count;
      db_q.push_back('{slot: slot, pi: t_posted[slot]});
      db_block[slot] = 1;
    endfunction

    function automatic int wqe_room(input int slot);
      return ring_size(slot) - int'(t_posted[slot] - cmp_received[slot]);
    endfunction

    function automatic logic [DATA_W-1:0] wqe_line(input addr_t address);
      logic [DATA_W-1:0] line;
      longint base;
      base = longint'(address) & ~longint'(63);
      for (int word = 0; word < DATA_W / 32; word++) line[word*32+:32] = $urandom();
      for (int position = 0; position < 4; position++) begin
        longint at;
        at = base + position * RQ_WQE_BYTES;
        if (wqe_mem_addr.exists(at)) begin
          line[position*128+:64] = wqe_mem_addr[at];
          line[position*128+64+:32] = 32'(wqe_mem_len[at]);
        end
      end
      return line;
    endfunction

    function automatic int slot_of_wqe(input addr_t address, output longint wqe);
      longint offset;
      for (int slot = 0; slot < Slots; slot++) begin
        if (!slot_used[slot]) continue;
        offset = longint'(address - m_rq_base[slot]);
        if (offset >= 0 && offset < ring_size(
                slot
            ) * RQ_WQE_BYTES && offset % RQ_WQE_BYTES == 0) begin
          longint ring_index;
          ring_index = offset / RQ_WQE_BYTES;
          // The WQE not yet completed that sits in this ring entry
          wqe = cmp_received[slot] + ((ring_index - cmp_received[slot]) % ring_size(slot) +
                                      ring_size(slot)) % ring_size(slot);
          return slot;
        end
      end
      return -1;
    endfunction

    task automatic bench_step();
      int slot;
      longint wqe;
      bit just_armed;
      longint handed_before;
      just_armed = 0;
      handed_before = acks_handed;

      // Count the jobs queued while a row reset of their QP is on its way, for coverage
      if (dut.u_out.job_push && dut.u_out.job_push_reset) jobs_pushed_marked++;

      // Mark the queued jobs of a QP whose row reset is offered, before the reset is modelled
      if (qpc_resp_cfg_valid && qpc_resp_cfg.kind == CFG_ROW_RESET) begin
        foreach (exp_job[index]) begin
          if (exp_job[index].qpn == qpc_resp_cfg.qpn && exp_job_reset[index] < 0) begin
            exp_job_reset[index] = cycle;
          end
        end
      end

      // Configuration and MR commands
      if (qpc_resp_cfg_valid && resp_qpc_cfg_ready) begin
        // A handshake comes only once the hold of the one before has ended
        if (stop_armed) note_stop(stop_cfg, stop_prev);
        if (hold_armed) note_owed(handed_before);
        stop_armed = 0;
        just_armed = 1;
        hold_armed = 1;
        hold_start = cycle;
        hold_qpn   = cfg_q[0].qpn;
        hold_reset = cfg_q[0].kind == CFG_ROW_RESET;
        if (slot_of(cfg_q[0].qpn) >= 0) begin
          stop_armed = 1;
          stop_cfg   = cfg_q[0];
          stop_prev  = m_state[slot_of(cfg_q[0].qpn)];
        end
        model_cfg(cfg_q.pop_front());
      end
      if (qpc_resp_mr_valid && resp_qpc_mr_ready) begin
        mr_item_t item;
        item = mr_q.pop_front();
        m_mr[item.index] = item.entry;
      end

      // Fetch returns
      if (dma_rd_resp_beat_valid && resp_dma_rd_beat_ready) begin
        fetch_t fetch;
        fetch = fetch_out[beat_index];
        fetch_out.delete(beat_index);
        request_fetch_seen(fetch);
      end

      // Read job done reports
      if (rresp_resp_done_valid && resp_rresp_done_ready) begin
        void'(done_q.pop_front());
        model_done(rresp_resp_done);
      end

      // Doorbells
      if (csr_resp_rq_db_valid && resp_csr_rq_db_ready) begin
        db_item_t item;
        item = db_q.pop_front();
        model_doorbell(item.slot, item.pi);
        db_block[item.slot] = 0;
        foreach (db_q[index]) if (db_q[index].slot == item.slot) db_block[item.slot] = 1;
      end

      // Requests
      if (rx_resp_req_valid && resp_rx_req_ready) begin
        rx_req_hdr_t hdr;
        hdr = req_q.pop_front();
        req_cycle[int'(hdr.tag)] = cycle;
        accepted_requests++;
        if (first_accept < 0) first_accept = cycle;
        last_accept = cycle;
        model_request(hdr);
      end

      // Dispositions
      if (resp_rx_disp_valid && rx_resp_disp_ready) check_disposition(resp_rx_disp);

      // Responses
      if (resp_build_ack_valid && build_resp_ack_ready) begin
        bit owed;
        bit before_reset;
        slot = slot_of(resp_build_ack.qpn);
        owed = slot >= 0 && acks_handed < owed_until[slot];
        before_reset = slot >= 0 && acks_handed < reset_until[slot];
        if (slot >= 0) handed_per_slot[slot]++;
        acks_handed++;
        if (!owed) check_stopped(resp_build_ack);
        case (resp_build_ack.syndrome[7:5])
          AETH_ACK: seen_acks++;
          AETH_RNR_NAK: seen_rnr_naks++;
          default: begin
            if (resp_build_ack.syndrome[4:0] == NAK_PSN_SEQ_ERR) begin
              seen_seq_naks++;
            end else begin
              seen_fatal_naks++;
              slot = slot_of(resp_build_ack.qpn);
              if (slot >= 0) nak_log[slot].push_back(resp_build_ack.syndrome);
            end
          end
        endcase
        // A response made before a row reset can leave after the model has started the new
        // history, while the responder holds the reset or once it owes the response, so only the
        // stop rule applies to it
        if ((stop_armed && stop_cfg.kind == CFG_ROW_RESET && resp_build_ack.qpn == stop_cfg.qpn) ||
            before_reset) begin
          held_responses++;
        end else begin
          check_ack(resp_build_ack);
        end

        // Latency from the drain passing the marking frame to the descriptor
        if (measure_ack && resp_build_ack.syndrome[7:5] == AETH_ACK) begin
          int key;
          key = int'(tag_t'(drain_next - 1'b1));
          if (tag_passed_at.exists(key)) begin
            longint latency;
            latency = cycle - tag_passed_at[key] - 1;
            ack_latency_count++;
            if (latency > ack_latency_max) ack_latency_max = latency;
            if (latency < ack_latency_min) ack_latency_min = latency;
          end
        end
      end

      // The builder may take the change once the responder's hold has ended, which takes a few
      // cycles whether or not the builder takes responses
      if (stop_armed && !just_armed && !resp_build_cfg_busy) begin
        note_stop(stop_cfg, stop_prev);
        stop_armed = 0;
      end
      if (hold_armed && !just_armed && !resp_build_cfg_busy) note_owed(handed_before);
      if (hold_armed && !just_armed && cycle - hold_start == HandOverLimit) begin
        fail($sformatf(
             "change of QP %0d held from the builder for %0d cycles", hold_qpn, HandOverLimit));
      end

      // The owed count names responses waiting at the port, one fewer for each one taken
      if (resp_build_ack_owed != '0 && !resp_build_ack_valid) begin
        fail($sformatf("%0d responses owed to the builder, none offered", resp_build_ack_owed));
      end
      if (longint'(resp_build_ack_owed) != (owed_end > handed_before ? owed_end - handed_before : 0))
      begin
        fail($sformatf(
             "%0d responses owed to the builder, expected %0d",
             resp_build_ack_owed,
             owed_end > handed_before ? owed_end - handed_before : 0
             ));
      end

      // Read jobs
      if (resp_rresp_job_valid && rresp_resp_job_ready) begin
        bit reset_expected;
        reset_expected = 0;
        if (exp_job.size() == 0) begin
          fail($sformatf(
               "unexpected read job QP %0d psn %0d", resp_rresp_job.qpn, resp_rresp_job.first_psn));
        end else begin
          read_job_t job;
          exp_credit_t credit;
          logic [4:0] credit_low;
          logic [4:0] credit_high;
          longint reset_at;
          job = exp_job.pop_front();
          credit = exp_job_credit.pop_front();
          reset_at = exp_job_reset.pop_front();
          // A job leaves marked once a row reset of its QP was offered in an earlier cycle; in the
          // first cycle of the offer rcz_rresp marks it as it enters
          reset_expected = reset_at >= 0 && reset_at < cycle;
          if (resp_rresp_job_reset != reset_expected) begin
            fail($sformatf(
                 "read job QP %0d psn %0d reset mark %0d, expected %0d (row reset offered at cycle %0d)",
                 resp_rresp_job.qpn,
                 resp_rresp_job.first_psn,
                 resp_rresp_job_reset,
                 reset_expected,
                 reset_at
                 ));
          end
          // A Read of length 0 touches no memory, so its address is free
          if (job.length == 0) job.host_addr = resp_rresp_job.host_addr;
          // The credit code counts the receive WQEs posted and not consumed when the job is built
          credit_low  = encode_credits(credit.pi_low - credit.ci);
          credit_high = encode_credits(credit.pi_high - credit.ci);
          if (resp_rresp_job.credit < credit_low || resp_rresp_job.credit > credit_high) begin
            fail($sformatf(
                 "read job QP %0d psn %0d credit code %0d, expected %0d to %0d",
                 resp_rresp_job.qpn,
                 resp_rresp_job.first_psn,
                 resp_rresp_job.credit,
                 credit_low,
                 credit_high
                 ));
          end
          job.credit = resp_rresp_job.credit;
          if (credit_high != credit_low) credit_ranges++;
          credit_codes[int'(resp_rresp_job.credit)] = 1;
          if (job != resp_rresp_job) begin
            fail($sformatf(
                 "read job QP %0d psn %0d addr %0h len %0d msn %0d, expected psn %0d addr %0h len %0d msn %0d",
                 resp_rresp_job.qpn,
                 resp_rresp_job.first_psn,
                 resp_rresp_job.host_addr,
                 resp_rresp_job.length,
                 resp_rresp_job.msn,
                 job.first_psn,
                 job.host_addr,
                 job.length,
                 job.msn
                 ));
          end
        end
        // rcz_rresp retires a marked job without a done report
        if (resp_rresp_job_reset) begin
          jobs_reset_seen++;
        end else begin
          done_q.push_back('{qpn: resp_rresp_job.qpn, gen: resp_rresp_job.gen,
                           due: cycle + $urandom_range(60, 3), tag: resp_rresp_job.tag,
                           aged: resp_rresp_job_aged, given: tags_given});
        end
      end

      // Completions
      if (resp_cq_cmp_valid && cq_resp_cmp_ready) begin
        if (resp_cq_cmp_aged) cq_aged_taken++;
        if (cq_model) begin
          cq_entry_t entry;
          entry = '{tag: resp_cq_cmp.tag, aged: resp_cq_cmp_aged, given: tags_given};
          cq_intake.push_back(entry);
        end
        slot = slot_of(resp_cq_cmp.qpn);
        if (slot >= 0) begin
          status_log[slot].push_back(int'(resp_cq_cmp.status));
          status_gen_log[slot].push_back(resp_cq_cmp.gen);
        end
        if (slot >= 0 && opt_cmp[slot].size() > 0 && resp_cq_cmp.gen == opt_cmp[slot][0].gen) begin
          // Flush completions cut short by a row reset leave as an in-order prefix
          if (!completion_matches(opt_cmp[slot][0], opt_floor[slot][0], resp_cq_cmp)) begin
            fail($sformatf(
                 "QP %0d completion WQE %0d of the old generation is out of order",
                 resp_cq_cmp.qpn,
                 resp_cq_cmp.wqe_idx
                 ));
          end
          void'(opt_cmp[slot].pop_front());
          void'(opt_floor[slot].pop_front());
        end else if (slot < 0 || exp_cmp[slot].size() == 0) begin
          fail($sformatf(
               "unexpected completion QP %0d WQE %0d status %0d",
               resp_cq_cmp.qpn,
               resp_cq_cmp.wqe_idx,
               resp_cq_cmp.status
               ));
        end else begin
          completion_t cmp;
          longint floor;
          cmp   = exp_cmp[slot].pop_front();
          floor = exp_floor[slot].pop_front();
          if (resp_cq_cmp.gen == m_gen[slot]) cmp_received[slot]++;
          if (!completion_matches(cmp, floor, resp_cq_cmp)) begin
            fail($sformatf(
                 "completion QP %0d WQE %0d status %0d len %0d tag %0d, expected WQE %0d status %0d len %0d tag %0d or a tag from arrival %0d",
                 resp_cq_cmp.qpn,
                 resp_cq_cmp.wqe_idx,
                 resp_cq_cmp.status,
                 resp_cq_cmp.byte_len,
                 resp_cq_cmp.tag,
                 cmp.wqe_idx,
                 cmp.status,
                 cmp.byte_len,
                 cmp.tag,
                 floor
                 ));
          end
        end
      end

      // QP errors
      if (resp_qpc_err_valid && qpc_resp_err_ready) begin
        slot = slot_of(resp_qpc_err.qpn);
        if (slot >= 0) cause_log[slot].push_back(resp_qpc_err.cause);
        if (slot < 0 || exp_err[slot].size() == 0) begin
          fail($sformatf("unexpected QP error QP %0d cause %0d", resp_qpc_err.qpn, resp_qpc_err.cause
               ));
        end else begin
          err_cause_e cause;
          cause = exp_err[slot].pop_front();
          if (cause != resp_qpc_err.cause || resp_qpc_err.gen != m_gen[slot]) begin
            fail($sformatf(
                 "QP error QP %0d cause %0d gen %0d, expected cause %0d gen %0d",
                 resp_qpc_err.qpn,
                 resp_qpc_err.cause,
                 resp_qpc_err.gen,
                 cause,
                 m_gen[slot]
                 ));
          end
        end
      end

      // RQ WQE reads
      if (resp_dma_rd_req_valid && dma_rd_resp_req_ready) begin
        fetch_t fetch;
        slot = slot_of_wqe(resp_dma_rd_req.addr, wqe);
        if (slot < 0 || resp_dma_rd_req.length != pkt_len_t'(RQ_WQE_BYTES)) begin
          fail($sformatf(
               "WQE read at %0h length %0d outside every receive queue",
               resp_dma_rd_req.addr,
               resp_dma_rd_req.length
               ));
        end else if (wqe >= t_posted[slot]) begin
          fail($sformatf("QP %0d reads WQE %0d that was never posted", slot_qpn[slot], wqe));
        end else begin
          fetch = '{
              tag: resp_dma_rd_req.tag,
              addr: resp_dma_rd_req.addr,
              due: cycle + $urandom_range(LatencyMax, LatencyMin),
              slot: slot,
              gen: m_gen[slot],
              wqe: wqe,
              error: wqe_mem_err.exists(longint'(resp_dma_rd_req.addr)),
              line: wqe_line(resp_dma_rd_req.addr),
              reset: 1'b0
          };
          fetch_out.push_back(fetch);
        end
      end

      // Counters
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (resp_csr_count[index]) counted[index]++;
      end

      // Coverage of the fetch return against the Send op
      if (dut.take_request && dut.pick_op.qpn == qpn_t'(slot_qpn[Slots-1])) request_op_cycle = cycle;
      if (dut.take_fetch && dut.fetch_op.qpn == qpn_t'(slot_qpn[Slots-1])) fetch_op_cycle = cycle;
      if (dut.take_fetch || dut.take_request) begin
        longint offset;
        offset = fetch_op_cycle - request_op_cycle;
        if (offset >= -6 && offset <= 6 && request_op_cycle > 0 && fetch_op_cycle > 0) begin
          offset_seen[int'(offset)] = 1;
        end
      end

      // Generate traffic, with gaps before a request arrives
      if (traffic_on && req_q.size() < 4 && $urandom_range(99, 0) >= req_gap_percent) begin
        slot = $urandom_range(active_slots - 1, 0);
        if (slot_used[slot] && !db_block[slot] && !traffic_block[slot] && serving(
                slot
            ) && !m_fatal[slot]) begin
          traffic_step(slot);
        end
        if (post_period > 0 && $urandom_range(post_period - 1, 0) == 0) begin
          slot = $urandom_range(active_slots - 1, 0);
          if (slot_used[slot] && !db_block[slot] && !traffic_block[slot] && wqe_room(
                  slot
              ) > 0 && m_state[slot] != QPS_RST) begin
            post_wqes(slot, $urandom_range(wqe_room(slot) < 8 ? wqe_room(slot) : 8, 1),
                      wqe_length[slot], -1);
          end
        end
      end

      // Move the drain and the completion writer's intake
      drain_step();
      if (cq_model && !cq_frozen && cq_intake.size() > 0 && (cq_intake[0].aged ||
          tags_given - cq_intake[0].given > longint'(TAG_SPAN) ||
          tag_passed(cq_intake[0].tag, drain_next, tag_next))) begin
        void'(cq_intake.pop_front());
        cq_last_move = cycle;
      end

      // Drive the next cycle
      drive_step();
    endtask

    function automatic void request_fetch_seen(input fetch_t fetch);
      if (fetch.reset || fetch.gen != m_gen[fetch.slot]) begin
        exp_stale++;
        return;
      end
      if (fetch.error) begin
        err_returned[fetch.slot][fetch.wqe%ring_size(fetch.slot)] = 1;
        if (m_state[fetch.slot] != QPS_RST && m_state[fetch.slot] != QPS_ERR) begin
          expect_error(fetch.slot, ERR_CAUSE_HOST_READ);
        end
      end
    endfunction

    function automatic void check_disposition(input disposition_t disp);
      exp_disp_t expected;
      int key;
      key = int'(disp.tag);
      if (!exp_disp.exists(key)) begin
        fail($sformatf("disposition for tag %0d that the model did not see", disp.tag));
        return;
      end
      expected = exp_disp[key];
      exp_disp.delete(key);
      tag_done[key] = 1;
      inflight_req[expected.slot]--;
      disp_kinds[int'(disp.kind)]++;
      last_disp_cycle = cycle;
      if (disp.kind != expected.kind || disp.qpn != expected.qpn ||
          (disp.kind == DISP_WRITE && disp.addr != expected.addr) ||
          (disp.kind != DISP_DROP && disp.gen != expected.gen)) begin
        fail($sformatf(
             "tag %0d QP %0d disposition %0d addr %0h, expected %0d addr %0h",
             disp.tag,
             disp.qpn,
             disp.kind,
             disp.addr,
             expected.kind,
             expected.addr
             ));
      end
      if (req_cycle.exists(key)) begin
        longint latency;
        latency = cycle - req_cycle[key];
        req_cycle.delete(key);
        if (latency > disp_latency_max) disp_latency_max = latency;
        if (latency < disp_latency_min) disp_latency_min = latency;
      end
    endfunction

    function automatic void drain_step();
      int steps;
      steps = 0;
      if ($urandom_range(99, 0) >= drain_percent) return;
      while (steps < drain_burst && drain_next != tag_next) begin
        int key;
        key = int'(drain_next);
        if (tag_foreign.exists(key)) begin
          tag_foreign.delete(key);
        end else if (tag_done.exists(key)) begin
          tag_done.delete(key);
        end else begin
          break;
        end
        tag_passed_at[key] = cycle;
        drain_next++;
        tags_drained++;
        steps++;
      end
    endfunction

    task automatic drive_step();
      // Every tag given has arrived, so its request is offered until taken
      if (!(rx_resp_req_valid && !resp_rx_req_ready)) begin
        if (req_q.size() > 0) begin
          rx_resp_req_valid <= 1'b1;
          rx_resp_req <= req_q[0];
        end else begin
          rx_resp_req_valid <= 1'b0;
        end
      end
      rx_resp_arrival_next <= tag_next;
      rx_resp_drain_next   <= drain_next;

      // Doorbells wait until their QP has no request in flight
      if (!(csr_resp_rq_db_valid && !resp_csr_rq_db_ready)) begin
        if (db_q.size() > 0 && inflight_req[db_q[0].slot] == 0) begin
          csr_resp_rq_db_valid <= 1'b1;
          csr_resp_rq_db <= '{
              qpn: qpn_t'(slot_qpn[db_q[0].slot]),
              producer_index: wqe_idx_t'(db_q[0].pi)
          };
        end else begin
          csr_resp_rq_db_valid <= 1'b0;
        end
      end

      if (!(qpc_resp_cfg_valid && !resp_qpc_cfg_ready)) begin
        qpc_resp_cfg_valid <= cfg_q.size() > 0;
        if (cfg_q.size() > 0) qpc_resp_cfg <= cfg_q[0];
      end

      if (!(qpc_resp_mr_valid && !resp_qpc_mr_ready)) begin
        qpc_resp_mr_valid <= mr_q.size() > 0;
        if (mr_q.size() > 0) begin
          qpc_resp_mr_index <= mr_q[0].index;
          qpc_resp_mr_entry <= mr_q[0].entry;
        end
      end

      // Done reports in job order, after the drain passed the Read
      if (!(rresp_resp_done_valid && !resp_rresp_done_ready)) begin
        if (done_q.size() > 0 && !done_hold && done_q[0].due <= cycle && (done_q[0].aged ||
            tags_given - done_q[0].given > longint'(TAG_SPAN) || tag_passed(
                done_q[0].tag, drain_next, tag_next
            ))) begin
          rresp_resp_done_valid <= 1'b1;
          rresp_resp_done <= '{qpn: done_q[0].qpn, gen: done_q[0].gen};
        end else begin
          rresp_resp_done_valid <= 1'b0;
        end
      end

      // Return WQE reads in any order once due
      if (!(dma_rd_resp_beat_valid && !resp_dma_rd_beat_ready)) begin
        int pick;
        pick = -1;
        foreach (fetch_out[index]) begin
          if (fetch_out[index].due <= cycle && (!dma_hold || dma_release_at <= cycle) &&
              (pick < 0 || $urandom_range(
                  1, 0
              ) == 0)) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          beat_index = pick;
          dma_rd_resp_beat_valid <= 1'b1;
          dma_rd_resp_beat <= '{
              data: fetch_out[pick].line,
              tag: fetch_out[pick].tag,
              beat: '0,
              last: 1'b1,
              error: fetch_out[pick].error
          };
        end else begin
          dma_rd_resp_beat_valid <= 1'b0;
        end
      end

      rx_resp_disp_ready <= $urandom_range(99, 0) < ready_percent;
      build_resp_ack_ready <= !ack_hold && $urandom_range(99, 0) < ready_percent;
      rresp_resp_job_ready <= !job_hold && $urandom_range(99, 0) < ready_percent;
      cq_resp_cmp_ready <= cq_model ? cq_intake.size() < 4 : $urandom_range(99, 0) < ready_percent;
      qpc_resp_err_ready <= $urandom_range(99, 0) < ready_percent;
      dma_rd_resp_req_ready <= $urandom_range(99, 0) < ready_percent;
    endtask

    // ---------------------------------------------------------------------------
    // Phase helpers
    // ---------------------------------------------------------------------------

    task automatic wait_cycles(input int count);
      repeat (count) @(negedge clk);
    endtask

    function automatic bit busy();
      if (req_q.size() > 0 || db_q.size() > 0 || cfg_q.size() > 0 || mr_q.size() > 0) return 1;
      if (fetch_out.size() > 0 || done_q.size() > 0 || exp_disp.size() > 0) return 1;
      if (drain_next != tag_next || exp_job.size() > 0) return 1;
      for (int slot = 0; slot < Slots; slot++) begin
        if (exp_cmp[slot].size() > 0 || exp_err[slot].size() > 0) return 1;
      end
      return 0;
    endfunction

    // Let every queue empty and check that nothing is owed
    task automatic settle(input string where);
      longint start;
      int quiet;
      bit saved;
      traffic_on = 0;
      saved = done_hold;
      done_hold = 0;
      start = cycle;
      quiet = 0;
      while (quiet < 24) begin
        @(negedge clk);
        quiet = busy() ? 0 : quiet + 1;
        if (cycle - start > 40000) begin
          fail($sformatf(
               "%s: no rest after 40000 cycles (requests %0d, dispositions %0d, jobs %0d, fetches %0d, dones %0d, drain %0d of %0d)",
               where,
               req_q.size(),
               exp_disp.size(),
               exp_job.size(),
               fetch_out.size(),
               done_q.size(),
               drain_next,
               tag_next
               ));
          $display("stalled %0d on QP %0d, ring write %0d issue %0d commit %0d, wants %b%b%b%b%b%b%b",
                   dut.ring_stalled, dut.u_ring.stall_qpn_q, dut.u_ring.write_q, dut.u_ring.issue_q,
                   dut.u_ring.commit_q, dut.want_cfg, dut.want_fetch, dut.want_done,
                   dut.want_doorbell, dut.want_ack, dut.want_request, dut.want_flush);
          for (int slot = 0; slot < Slots; slot++) begin
            if (exp_cmp[slot].size() > 0)
              fail($sformatf(
                   "QP %0d owes %0d completions, next WQE %0d",
                   slot_qpn[slot],
                   exp_cmp[slot].size(),
                   exp_cmp[slot][0].wqe_idx
                   ));
            if (exp_err[slot].size() > 0) fail($sformatf("QP %0d owes an error", slot_qpn[slot]));
          end
          break;
        end
      end
      wait_cycles(40);
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_used[slot]) check_ack_rest(slot);
      end
      done_hold = saved;
    endtask

    function automatic qp_attr_t slot_attr(input int slot, input longint rq_psn);
      qp_attr_t attr;
      attr = '0;
      attr.access = '{remote_read: 1'b1, remote_write: 1'b1};
      attr.pmtu = pmtu_e'(m_pmtu[slot]);
      attr.rq_psn = wire_psn_t'(rq_psn);
      attr.min_rnr_timer = 5'($urandom_range(31, 1));
      attr.max_dest_rd_atomic = 5'(m_max_rd[slot]);
      return attr;
    endfunction

    // Change the access attribute the way Modify RTS to RTS does
    task automatic attr_qp(input int slot, input bit read, input bit write);
      qp_cfg_t cfg;
      cfg = '0;
      cfg.kind = CFG_ATTR;
      cfg.qpn = qpn_t'(slot_qpn[slot]);
      cfg.gen = m_gen[slot];
      cfg.state = m_state[slot];
      cfg.attr = slot_attr(slot, m_rq_psn[slot]);
      cfg.attr.access = '{remote_read: read, remote_write: write};
      cfg.attr.min_rnr_timer = 5'(m_min_rnr[slot]);
      cfg.queues.pd = m_pd[slot];
      cfg.queues.rq_base = m_rq_base[slot];
      cfg.queues.rq_log_size = 4'(m_rq_log[slot]);
      cfg_q.push_back(cfg);
      while (cfg_q.size() > 0) @(negedge clk);
    endtask

    // Create a QP through RST, INIT and RTR with a new generation
    task automatic open_qp(input int slot, input int qpn, input int pmtu, input longint rq_psn,
                           input int rq_log, input int max_rd);
      qp_cfg_t cfg;
      qp_attr_t attr;
      mr_entry_t entry;
      logic [MR_IDX_W-1:0] index;

      slot_used[slot] = 1;
      slot_qpn[slot] = qpn;
      m_pmtu[slot] = pmtu;
      m_max_rd[slot] = max_rd;
      m_rq_psn[slot] = rq_psn;
      attr = slot_attr(slot, rq_psn);

      cfg = '0;
      cfg.kind = CFG_ROW_RESET;
      cfg.qpn = qpn_t'(qpn);
      cfg.gen = gen_t'(m_gen[slot] + 1'b1);
      cfg.state = QPS_RST;
      cfg.attr = attr;
      cfg.queues.pd = pd_t'(16'h100 + slot);
      cfg.queues.rq_base = 64'h0000_2000_0000_0000 + (addr_t'(qpn) << 20) + addr_t'(16 * slot);
      cfg.queues.rq_log_size = 4'(rq_log);
      cfg_q.push_back(cfg);
      cfg.kind  = CFG_STATE;
      cfg.state = QPS_INIT;
      cfg_q.push_back(cfg);
      cfg.state = QPS_RTR;
      cfg_q.push_back(cfg);
      if ($urandom_range(1, 0) == 1) begin
        cfg.state = QPS_RTS;
        cfg_q.push_back(cfg);
      end
      while (cfg_q.size() > 0) @(negedge clk);

      // One memory region per QP covering 1 MiB
      index = MR_IDX_W'(slot * 16 + 5);
      va_base[slot] = 64'h0000_7000_0000_0000 + (addr_t'(slot) << 32);
      entry = '{
          valid: 1'b1,
          key: 8'($urandom_range(255, 0)),
          pd: pd_t'(16'h100 + slot),
          access : '{remote_read: 1'b1, remote_write: 1'b1},
          va: va_base[slot],
          length: 32'h0010_0000,
          host_base:
          64'h0000_5000_0000_0000 + (
          addr_t'(slot) << 32
          ) +
          addr_t
          '(
          $urandom_range(255, 0)
          )
      };
      slot_rkey[slot] = {8'h0, 14'h0, index, entry.key};
      mr_q.push_back('{index: index, entry: entry});
      while (mr_q.size() > 0) @(negedge clk);

      // The requester starts where the responder expects
      pkts[slot].delete();
      sent_upto[slot] = 0;
      t_npsn[slot] = psn_wrap(rq_psn);
      reads_unexecuted[slot] = 0;
      t_posted[slot] = 0;
      cmp_received[slot] = 0;
      wqe_length[slot] = 4 * pmtu_bytes(pmtu) + 100;
      last_valid[slot] = 0;
      wait_cycles(4);
    endtask

    // Modify a QP into RST, with a row reset and the next generation
    task automatic reset_qp(input int slot);
      qp_cfg_t cfg;
      cfg = '0;
      cfg.kind = CFG_ROW_RESET;
      cfg.qpn = qpn_t'(slot_qpn[slot]);
      cfg.gen = gen_t'(m_gen[slot] + 1'b1);
      cfg.state = QPS_RST;
      cfg.attr = slot_attr(slot, m_rq_psn[slot]);
      cfg.queues.pd = m_pd[slot];
      cfg.queues.rq_base = m_rq_base[slot];
      cfg.queues.rq_log_size = 4'(m_rq_log[slot]);
      cfg_q.push_back(cfg);
      while (cfg_q.size() > 0) @(negedge clk);
    endtask

    // Move a QP to ERR the way the command engine does for an error event
    task automatic error_qp(input int slot);
      change_to_err(slot, 1'b0);
    endtask

    // Move a QP to ERR for an error event or for a Modify command
    task automatic change_to_err(input int slot, input logic by_command);
      qp_cfg_t cfg;
      cfg = '0;
      cfg.kind = CFG_STATE;
      cfg.by_command = by_command;
      cfg.qpn = qpn_t'(slot_qpn[slot]);
      cfg.gen = m_gen[slot];
      cfg.state = QPS_ERR;
      cfg.attr = slot_attr(slot, m_rq_psn[slot]);
      cfg.attr.min_rnr_timer = 5'(m_min_rnr[slot]);
      cfg.queues.pd = m_pd[slot];
      cfg.queues.rq_base = m_rq_base[slot];
      cfg.queues.rq_log_size = 4'(m_rq_log[slot]);
      cfg.flush_tag = tag_t'(tag_next - 1'b1);
      cfg_q.push_back(cfg);
      while (cfg_q.size() > 0) @(negedge clk);
    endtask

    // Send the rest of every message in progress, then start each stream afresh
    task automatic finish_messages();
      for (int slot = 0; slot < 8; slot++) begin
        if (!slot_used[slot] || m_msg[slot] == MsgNone) continue;
        resync(slot);
        if (sent_upto[slot] >= pkts[slot].size() || pkts[slot][sent_upto[slot]].psn != m_epsn[slot]) begin
          fail($sformatf("QP %0d lost the rest of its message", slot_qpn[slot]));
          continue;
        end
        while (sent_upto[slot] < pkts[slot].size()) begin
          pkt_t pkt;
          pkt = pkts[slot][sent_upto[slot]];
          sent_upto[slot]++;
          queue_request(slot, pkt, m_gen[slot]);
          if (pkt.opcode == OP_SEND_LAST || pkt.opcode == OP_WRITE_LAST) break;
        end
      end
      settle("finish messages");
      for (int slot = 0; slot < 8; slot++) restart_stream(slot);
    endtask

    // Drop the requester's unsent packets and continue at the expected PSN
    function automatic void restart_stream(input int slot);
      pkts[slot].delete();
      sent_upto[slot] = 0;
      t_npsn[slot] = m_epsn[slot];
      reads_unexecuted[slot] = 0;
    endfunction

    // Queue one message at the expected PSN of a slot and send it whole
    task automatic send_message(input int slot, input int kind, input longint length, input addr_t va,
                                input logic [31:0] rkey);
      int first;
      first = pkts[slot].size();
      add_message(slot, kind, length, va, rkey);
      for (int index = first; index < pkts[slot].size(); index++) begin
        queue_request(slot, pkts[slot][index], m_gen[slot]);
      end
      sent_upto[slot] = pkts[slot].size();
    endtask

    task automatic default_knobs();
      traffic_on = 0;
      p_dup = 0;
      p_drop = 0;
      p_resync = 0;
      p_goback = 0;
      w_send = 1;
      w_write = 1;
      w_read = 1;
      ready_percent = 80;
      req_gap_percent = 20;
      drain_percent = 70;
      foreign_percent = 10;
      drain_burst = 2;
      done_hold = 0;
      job_hold = 0;
      dma_hold = 0;
      post_period = 12;
      active_slots = 8;
    endtask

    // ---------------------------------------------------------------------------
    // Phases
    // ---------------------------------------------------------------------------

    task automatic phase_basic();
      int drops_before;
      phase = "basic";
      finish_messages();
      drops_before = disp_kinds[DISP_DROP];
      $display("[%0d] phase basic: one message of each kind per QP, in order", cycle);
      for (int slot = 0; slot < 8; slot++) begin
        post_wqes(slot, 4, wqe_length[slot], -1);
      end
      while (db_q.size() > 0) @(negedge clk);
      for (int slot = 0; slot < 8; slot++) begin
        send_message(slot, MsgWrite, 100, va_base[slot] + 64, slot_rkey[slot]);
        send_message(slot, MsgSend, 3 * pmtu_bytes(m_pmtu[slot]) - 7, '0, '0);
        send_message(slot, MsgNone, 2 * pmtu_bytes(m_pmtu[slot]) + 1, va_base[slot] + 4096,
                     slot_rkey[slot]);
        send_message(slot, MsgWrite, 2 * pmtu_bytes(m_pmtu[slot]) + 3, va_base[slot] + 8192,
                     slot_rkey[slot]);
        send_message(slot, MsgSend, 0, '0, '0);
        send_message(slot, MsgWrite, 0, va_base[slot], slot_rkey[slot]);
        send_message(slot, MsgNone, 0, va_base[slot], slot_rkey[slot]);
      end
      settle("basic");
      if (disp_kinds[DISP_DROP] != drops_before) fail("an in-order message was dropped");
    endtask

    task automatic phase_random(input string name, input int cycles, input int dup, input int drop,
                                input int resync, input int goback);
      phase = name;
      $display("[%0d] phase %s: %0d cycles, faults %0d/%0d/%0d/%0d per mille", cycle, name, cycles,
               dup, drop, resync, goback);
      p_dup = dup;
      p_drop = drop;
      p_resync = resync;
      p_goback = goback;
      traffic_on = 1;
      for (int step = 0; step < cycles / 2000; step++) begin
        wait_cycles(2000);
        $display("[%0d] %s: %0d requests, %0d ACKs, %0d sequence NAKs, %0d RNR NAKs", cycle, name,
                 accepted_requests, seen_acks, seen_seq_naks, seen_rnr_naks);
      end
      settle(name);
    endtask

    task automatic phase_rnr();
      int slot;
      phase = "rnr";
      slot  = 8;
      $display("[%0d] phase rnr: Sends to an empty receive queue, then doorbells", cycle);
      open_qp(slot, NUM_QP - 1, 1, PsnSpace - 3, 3, 4);

      // A multi-packet Send with no WQE draws one RNR NAK and silence
      send_message(slot, MsgSend, 3 * 256, '0, '0);
      settle("rnr empty");
      if (seen_rnr_naks == 0) fail("no RNR NAK for a Send to an empty receive queue");

      // Post receives and send the message again from its first packet
      post_wqes(slot, 2, wqe_length[slot], -1);
      while (db_q.size() > 0) @(negedge clk);
      for (int index = 0; index < pkts[slot].size(); index++) begin
        queue_request(slot, pkts[slot][index], m_gen[slot]);
      end
      send_message(slot, MsgSend, 10, '0, '0);
      send_message(slot, MsgSend, 10, '0, '0);
      settle("rnr posted");
    endtask

    // Drive one error at the expected PSN, then ERR, flush, reset and stale frames
    task automatic error_case(input int slot, input string name, input pkt_t pkt);
      int   old_gen;
      pkt_t stale_pkt;
      phase = name;
      $display("[%0d] phase %s", cycle, name);
      queue_request(slot, pkt, m_gen[slot]);
      // A frame after the error is dropped
      stale_pkt = pkt;
      stale_pkt.psn = psn_wrap(pkt.psn + 1);
      stale_pkt.opcode = OP_WRITE_ONLY;
      stale_pkt.payload = 4;
      stale_pkt.reth_length = 4;
      stale_pkt.va = va_base[slot];
      stale_pkt.rkey = slot_rkey[slot];
      queue_request(slot, stale_pkt, m_gen[slot]);
      settle({name, " error"});
      if (!m_fatal[slot]) fail($sformatf("%s did not count as an error", name));
      error_qp(slot);
      settle({name, " flush"});

      // Reset the row and send frames of the old generation
      old_gen = int'(m_gen[slot]);
      open_qp(slot, slot_qpn[slot], m_pmtu[slot], $urandom_range(1000, 0), m_rq_log[slot],
              m_max_rd[slot]);
      post_wqes(slot, 2, wqe_length[slot], -1);
      while (db_q.size() > 0) @(negedge clk);
      for (int index = 0; index < 3; index++) begin
        pkt_t old;
        old = '{
            psn: t_npsn[slot],
            opcode: OP_WRITE_ONLY,
            payload: 8,
            va: va_base[slot],
            rkey: slot_rkey[slot],
            reth_length: 8
        };
        queue_request(slot, old, gen_t'(old_gen));
      end
      send_message(slot, MsgSend, 20, '0, '0);
      send_message(slot, MsgWrite, 20, va_base[slot] + 100, slot_rkey[slot]);
      settle({name, " reopened"});
    endtask

    // Run one error case and hold it to the specification's NAK, error and receive completions
    task automatic spec_error_case(input int slot, input string name, input pkt_t pkt,
                                   input logic [7:0] syndrome, input err_cause_e cause,
                                   input int first_status);
      gen_t old_gen;
      int   old_count;
      old_gen = m_gen[slot];
      nak_log[slot].delete();
      cause_log[slot].delete();
      status_log[slot].delete();
      status_gen_log[slot].delete();
      error_case(slot, name, pkt);
      if (nak_log[slot].size() != 1 || nak_log[slot][0] != syndrome) begin
        fail($sformatf(
             "%s: %0d error NAKs, first syndrome 0x%02x, expected one with 0x%02x",
             name,
             nak_log[slot].size(),
             nak_log[slot].size() > 0 ? nak_log[slot][0] : 8'h00,
             syndrome
             ));
      end
      if (cause_log[slot].size() != 1 || cause_log[slot][0] != cause) begin
        fail($sformatf(
             "%s: %0d QP errors, expected one with cause %0d", name, cause_log[slot].size(), cause));
      end

      // The old generation's receive completions: the failing WQE first, then flushes
      old_count = 0;
      foreach (status_log[slot][index]) begin
        if (status_gen_log[slot][index] != old_gen) continue;
        if (old_count == 0 && first_status != StatusNone) begin
          if (status_log[slot][index] != first_status) begin
            fail($sformatf(
                 "%s: first receive completion status %0d, expected %0d",
                 name,
                 status_log[slot][index],
                 first_status
                 ));
          end
        end else if (status_log[slot][index] != StatusFlush) begin
          fail($sformatf(
               "%s: receive completion status %0d after the error, expected %0d",
               name,
               status_log[slot][index],
               StatusFlush
               ));
        end
        old_count++;
      end
      if (first_status != StatusNone && old_count == 0) begin
        fail($sformatf("%s: no receive completion for the failing Send", name));
      end
    endtask

    function automatic void clear_case_logs(input int slot);
      nak_log[slot].delete();
      cause_log[slot].delete();
      status_log[slot].delete();
      status_gen_log[slot].delete();
    endfunction

    // A receive WQE read error: no NAK, one host read error, and the receive completions listed
    task automatic check_host_read_case(input int slot, input string name, input int statuses[$]);
      if (nak_log[slot].size() != 0) begin
        fail($sformatf("%s: %0d error NAKs for a host error", name, nak_log[slot].size()));
      end
      if (cause_log[slot].size() != 1 || cause_log[slot][0] != ERR_CAUSE_HOST_READ) begin
        fail($sformatf("%s: %0d QP errors, expected one host read error", name, cause_log[slot].size()
             ));
      end
      if (status_log[slot] != statuses) begin
        string seen;
        seen = "";
        foreach (status_log[slot][index]) seen = {seen, $sformatf(" %0d", status_log[slot][index])};
        fail($sformatf("%s: receive completion statuses%s", name, seen));
      end
    endtask

    // Queue packets that start a message at the expected PSN; return the PSN after them
    function automatic longint queue_prefix(input int slot, input logic [7:0] opcodes[$],
                                            input longint payload);
      longint psn;
      psn = m_epsn[slot];
      foreach (opcodes[index]) begin
        pkt_t pkt;
        pkt = '{
            psn: psn,
            opcode: opcodes[index],
            payload: payload,
            va: va_base[slot] + 4096,
            rkey: slot_rkey[slot],
            reth_length: 8 * payload
        };
        queue_request(slot, pkt, m_gen[slot]);
        psn = psn_wrap(psn + 1);
      end
      return psn;
    endfunction

    task automatic phase_errors();
      int slot;
      pkt_t pkt;
      logic [31:0] rkey;
      slot = 9;
      open_qp(slot, 2, 2, 100, 3, 2);

      // Send longer than its receive WQE
      post_wqes(slot, 4, 300, -1);
      while (db_q.size() > 0) @(negedge clk);
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_SEND_ONLY,
          payload: 301,
          va: '0,
          rkey: '0,
          reth_length: 0
      };
      spec_error_case(slot, "error send length", pkt, SyndromeInvalidRequest, ERR_CAUSE_LOC_INV_REQ,
                      StatusLocLen);

      // Middle without a First
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_WRITE_MIDDLE,
          payload: 512,
          va: '0,
          rkey: '0,
          reth_length: 0
      };
      spec_error_case(slot, "error middle without first", pkt, SyndromeInvalidRequest,
                      ERR_CAUSE_LOC_INV_REQ, StatusNone);

      // Opcode with immediate data
      pkt = '{psn: m_epsn[slot], opcode: 8'h05, payload: 8, va: '0, rkey: '0, reth_length: 0};
      spec_error_case(slot, "error immediate", pkt, SyndromeInvalidRequest, ERR_CAUSE_LOC_INV_REQ,
                      StatusNone);

      // Payload length not allowed for the opcode
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_SEND_FIRST,
          payload: 100,
          va: '0,
          rkey: '0,
          reth_length: 0
      };
      spec_error_case(slot, "error payload length", pkt, SyndromeInvalidRequest,
                      ERR_CAUSE_LOC_INV_REQ, StatusNone);

      // Write total not equal to the RETH length
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_WRITE_ONLY,
          payload: 100,
          va: va_base[slot],
          rkey: slot_rkey[slot],
          reth_length: 101
      };
      spec_error_case(slot, "error write total", pkt, SyndromeInvalidRequest, ERR_CAUSE_LOC_INV_REQ,
                      StatusNone);

      // Memory-region failures
      rkey = slot_rkey[slot];
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_WRITE_ONLY,
          payload: 64,
          va: va_base[slot],
          rkey: rkey ^ 32'h1,
          reth_length: 64
      };
      spec_error_case(slot, "error key tag", pkt, SyndromeRemoteAccess, ERR_CAUSE_LOC_ACCESS,
                      StatusNone);
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_READ_REQUEST,
          payload: 0,
          va: va_base[slot] + 32'h000F_FF00,
          rkey: slot_rkey[slot],
          reth_length: 257
      };
      spec_error_case(slot, "error read bounds", pkt, SyndromeRemoteAccess, ERR_CAUSE_LOC_ACCESS,
                      StatusNone);
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_WRITE_ONLY,
          payload: 4,
          va: va_base[slot] - 1,
          rkey: slot_rkey[slot],
          reth_length: 4
      };
      spec_error_case(slot, "error below region", pkt, SyndromeRemoteAccess, ERR_CAUSE_LOC_ACCESS,
                      StatusNone);
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_WRITE_ONLY,
          payload: 4,
          va: va_base[slot],
          rkey: 32'h0004_0000 | slot_rkey[slot],
          reth_length: 4
      };
      spec_error_case(slot, "error rkey index range", pkt, SyndromeRemoteAccess, ERR_CAUSE_LOC_ACCESS,
                      StatusNone);
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_READ_REQUEST,
          payload: 0,
          va: va_base[slot],
          rkey: slot_rkey[slot],
          reth_length: 32'h8000_0001
      };
      spec_error_case(slot, "error read too long", pkt, SyndromeInvalidRequest, ERR_CAUSE_LOC_INV_REQ,
                      StatusNone);

      // A region of another protection domain, and one without write access
      begin
        mr_entry_t entry;
        logic [MR_IDX_W-1:0] index;
        index = MR_IDX_W'(1000);
        entry = '{
            valid: 1'b1,
            key: 8'h5A,
            pd: pd_t'(16'h0BAD),
            access : '{remote_read: 1'b1, remote_write: 1'b1},
            va: 64'h1000,
            length: 32'h1000,
            host_base: 64'h9000
        };
        mr_q.push_back('{index: index, entry: entry});
        entry.pd = m_pd[slot];
        entry.access = '{remote_read: 1'b1, remote_write: 1'b0};
        mr_q.push_back('{index: MR_IDX_W'(1001), entry: entry});
        while (mr_q.size() > 0) @(negedge clk);
        pkt = '{
            psn: m_epsn[slot],
            opcode: OP_WRITE_ONLY,
            payload: 4,
            va: 64'h1000,
            rkey: {14'h0, index, 8'h5A},
            reth_length: 4
        };
        spec_error_case(slot, "error protection domain", pkt, SyndromeRemoteAccess,
                        ERR_CAUSE_LOC_ACCESS, StatusNone);
        pkt = '{
            psn: m_epsn[slot],
            opcode: OP_WRITE_FIRST,
            payload: pmtu_bytes(m_pmtu[slot]),
            va: 64'h1000,
            rkey: {14'h0, MR_IDX_W'(1001), 8'h5A},
            reth_length: 2000
        };
        spec_error_case(slot, "error region access", pkt, SyndromeRemoteAccess, ERR_CAUSE_LOC_ACCESS,
                        StatusNone);

        // Invalidate and check that the old key fails
        mr_q.push_back('{index: MR_IDX_W'(1001), entry: '0});
        while (mr_q.size() > 0) @(negedge clk);
        pkt = '{
            psn: m_epsn[slot],
            opcode: OP_READ_REQUEST,
            payload: 0,
            va: 64'h1000,
            rkey: {14'h0, MR_IDX_W'(1001), 8'h5A},
            reth_length: 16
        };
        spec_error_case(slot, "error invalidated region", pkt, SyndromeRemoteAccess,
                        ERR_CAUSE_LOC_ACCESS, StatusNone);

        // A region that allows writes only
        entry.valid  = 1'b1;
        entry.access = '{remote_read: 1'b0, remote_write: 1'b1};
        mr_q.push_back('{index: MR_IDX_W'(1002), entry: entry});
        while (mr_q.size() > 0) @(negedge clk);
        pkt = '{
            psn: m_epsn[slot],
            opcode: OP_READ_REQUEST,
            payload: 0,
            va: 64'h1000,
            rkey: {14'h0, MR_IDX_W'(1002), 8'h5A},
            reth_length: 16
        };
        spec_error_case(slot, "error region without read", pkt, SyndromeRemoteAccess,
                        ERR_CAUSE_LOC_ACCESS, StatusNone);
      end

      // A Write that runs two bytes past the region end
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_WRITE_ONLY,
          payload: 4,
          va: va_base[slot] + 64'h000F_FFFE,
          rkey: slot_rkey[slot],
          reth_length: 4
      };
      spec_error_case(slot, "error write past region end", pkt, SyndromeRemoteAccess,
                      ERR_CAUSE_LOC_ACCESS, StatusNone);

      // A multi-packet Send one byte longer than its receive WQE
      begin
        longint head_length;
        longint bytes;
        longint psn;
        head_length = longint'(wqe_mem_len[longint'(wqe_addr_of(slot, m_ci[slot]))]);
        bytes = longint'(pmtu_bytes(m_pmtu[slot]));
        psn = queue_prefix(slot, '{OP_SEND_FIRST, OP_SEND_MIDDLE, OP_SEND_MIDDLE, OP_SEND_MIDDLE},
                           bytes);
        pkt = '{
            psn: psn,
            opcode: OP_SEND_LAST,
            payload: head_length - 4 * bytes + 1,
            va: '0,
            rkey: '0,
            reth_length: 0
        };
        if (pkt.payload < 1 || pkt.payload > bytes) fail("receive WQE length does not suit the case");
        spec_error_case(slot, "error send last past its WQE", pkt, SyndromeInvalidRequest,
                        ERR_CAUSE_LOC_INV_REQ, StatusLocLen);

        // Opcode sequence errors inside and outside a message
        psn = queue_prefix(slot, '{OP_SEND_FIRST}, bytes);
        pkt = '{psn: psn, opcode: OP_SEND_ONLY, payload: 8, va: '0, rkey: '0, reth_length: 0};
        spec_error_case(slot, "error send only inside a send", pkt, SyndromeInvalidRequest,
                        ERR_CAUSE_LOC_INV_REQ, StatusFlush);
        psn = queue_prefix(slot, '{OP_SEND_FIRST, OP_SEND_MIDDLE}, bytes);
        pkt = '{
            psn: psn,
            opcode: OP_WRITE_ONLY,
            payload: 8,
            va: va_base[slot],
            rkey: slot_rkey[slot],
            reth_length: 8
        };
        spec_error_case(slot, "error write inside a send", pkt, SyndromeInvalidRequest,
                        ERR_CAUSE_LOC_INV_REQ, StatusFlush);
        psn = queue_prefix(slot, '{OP_SEND_FIRST}, bytes);
        pkt = '{psn: psn, opcode: OP_WRITE_MIDDLE, payload: bytes, va: '0, rkey: '0, reth_length: 0};
        spec_error_case(slot, "error write middle inside a send", pkt, SyndromeInvalidRequest,
                        ERR_CAUSE_LOC_INV_REQ, StatusFlush);
        psn = queue_prefix(slot, '{OP_WRITE_FIRST}, bytes);
        pkt = '{
            psn: psn,
            opcode: OP_WRITE_FIRST,
            payload: bytes,
            va: va_base[slot],
            rkey: slot_rkey[slot],
            reth_length: 4 * bytes
        };
        spec_error_case(slot, "error write first inside a write", pkt, SyndromeInvalidRequest,
                        ERR_CAUSE_LOC_INV_REQ, StatusNone);
        psn = queue_prefix(slot, '{OP_WRITE_FIRST}, bytes);
        pkt = '{
            psn: psn,
            opcode: OP_READ_REQUEST,
            payload: 0,
            va: va_base[slot],
            rkey: slot_rkey[slot],
            reth_length: 64
        };
        spec_error_case(slot, "error read inside a write", pkt, SyndromeInvalidRequest,
                        ERR_CAUSE_LOC_INV_REQ, StatusNone);
        pkt = '{
            psn: m_epsn[slot],
            opcode: OP_SEND_LAST,
            payload: 8,
            va: '0,
            rkey: '0,
            reth_length: 0
        };
        spec_error_case(slot, "error send last without first", pkt, SyndromeInvalidRequest,
                        ERR_CAUSE_LOC_INV_REQ, StatusNone);
      end

      // A QP without remote write or read access
      attr_qp(slot, 1, 0);
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_WRITE_ONLY,
          payload: 8,
          va: va_base[slot],
          rkey: slot_rkey[slot],
          reth_length: 8
      };
      spec_error_case(slot, "error write without access", pkt, SyndromeInvalidRequest,
                      ERR_CAUSE_LOC_INV_REQ, StatusNone);
      attr_qp(slot, 0, 1);
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_READ_REQUEST,
          payload: 0,
          va: va_base[slot],
          rkey: slot_rkey[slot],
          reth_length: 8
      };
      spec_error_case(slot, "error read without access", pkt, SyndromeInvalidRequest,
                      ERR_CAUSE_LOC_INV_REQ, StatusNone);

      // A row reset cuts a long flush short
      phase = "reset during flush";
      open_qp(slot, slot_qpn[slot], m_pmtu[slot], 77, 5, m_max_rd[slot]);
      post_wqes(slot, 30, 500, -1);
      while (db_q.size() > 0) @(negedge clk);
      wait_cycles(100);
      error_qp(slot);
      wait_cycles($urandom_range(40, 2));
      open_qp(slot, slot_qpn[slot], m_pmtu[slot], 78, 3, m_max_rd[slot]);
      settle("reset during flush");
      $display("[%0d] reset during flush: %0d flush completions were cut", cycle,
               opt_cmp[slot].size());
      if (opt_cmp[slot].size() == 0) fail("the row reset came after the whole flush");
      for (int index = 0; index < Slots; index++) begin
        opt_cmp[index].delete();
        opt_floor[index].delete();
      end
      post_wqes(slot, 2, wqe_length[slot], -1);
      while (db_q.size() > 0) @(negedge clk);

      // A region invalidated one cycle before the request's check
      req_gap_percent = 0;
      mr_q.push_back('{index: slot_rkey[slot][8+:MR_IDX_W], entry: '0});
      @(negedge clk);
      pkt = '{
          psn: m_epsn[slot],
          opcode: OP_WRITE_ONLY,
          payload: 16,
          va: va_base[slot],
          rkey: slot_rkey[slot],
          reth_length: 16
      };
      spec_error_case(slot, "error region invalidated just before", pkt, SyndromeRemoteAccess,
                      ERR_CAUSE_LOC_ACCESS, StatusNone);
      req_gap_percent = 20;

      // Too many Reads: hold the done reports and ask for one more than allowed
      phase = "error too many reads";
      done_hold = 1;
      for (int index = 0; index <= m_max_rd[slot]; index++) begin
        send_message(slot, MsgNone, 300, va_base[slot] + 64 * index, slot_rkey[slot]);
      end
      wait_cycles(40);
      done_hold = 0;
      settle("error too many reads");
      if (!m_fatal[slot]) fail("one Read above max_dest_rd_atomic was accepted");
      error_qp(slot);
      settle("too many reads flush");
      open_qp(slot, slot_qpn[slot], m_pmtu[slot], 5, m_rq_log[slot], m_max_rd[slot]);

      // Duplicate Reads beside outstanding ones
      phase = "duplicate reads";
      done_hold = 1;
      send_message(slot, MsgNone, 700, va_base[slot], slot_rkey[slot]);
      send_message(slot, MsgNone, 10, va_base[slot] + 1000, slot_rkey[slot]);
      // More than 32 jobs outstanding make a duplicate wait for a done report
      for (int index = 0; index < 20; index++) begin
        queue_request(slot, pkts[slot][0], m_gen[slot]);
        queue_request(slot, pkts[slot][1], m_gen[slot]);
      end
      wait_cycles(300);
      if (!dut.ring_stalled) fail("a full read ring did not hold the requests");
      done_hold = 0;
      send_message(slot, MsgWrite, 10, va_base[slot] + 2000, slot_rkey[slot]);
      settle("duplicate reads");
    endtask

    // Modify to ERR while the host holds the completion writes: Sends to four other QPs fill the
    // completion writer and the responder's output, and the rest wait at the responder's input,
    // before the flush tag. The completion writer releases a completion only once the drain has
    // passed its tag, so the flush must not start before the responder has taken those Sends.
    // Every WQE completes once the host writes again.
    task automatic phase_flush_held();
      int x;
      int ys[4] = '{1, 2, 3, 4};
      longint start;
      int flushed;
      int received;
      phase = "flush held";
      $display("[%0d] phase flush held: ERR while completions are held and Sends wait before the flush tag",
               cycle);
      settle("before flush held");
      x = 11;
      open_qp(x, NUM_QP / 4 + 5, 2, $urandom_range(1000, 0), 4, 4);
      post_wqes(x, 8, wqe_length[x], -1);
      foreach (ys[i]) begin
        open_qp(ys[i], slot_qpn[ys[i]], m_pmtu[ys[i]], $urandom_range(1000, 0), 5, m_max_rd[ys[i]]);
        post_wqes(ys[i], 16, 64, -1);
      end
      while (db_q.size() > 0) @(negedge clk);
      settle("flush held posted");

      // Hold the completion writes, then send 16 Sends to each of the four QPs
      cq_intake.delete();
      cq_frozen = 1;
      cq_model  = 1;
      for (int index = 0; index < 16; index++) begin
        foreach (ys[i]) send_message(ys[i], MsgSend, $urandom_range(64, 16), '0, '0);
      end
      wait_cycles(1500);
      if (req_q.size() + int'(dut.u_ring.write_q - dut.u_ring.commit_q) < 8) begin
        fail($sformatf("%0d Sends wait at the input, more than 8 expected",
                       req_q.size() + int'(dut.u_ring.write_q - dut.u_ring.commit_q)));
      end
      change_to_err(x, 1'b1);
      wait_cycles(200);
      cq_frozen = 0;
      cq_last_move = cycle;

      // The host writes again: everything must drain
      start = cycle;
      while ((cq_intake.size() > 0 || busy()) && cycle - start < 20000) begin
        @(negedge clk);
        if (cycle - cq_last_move > 2000) begin
          fail($sformatf(
               "completion writer stuck for 2000 cycles, head tag %0d, drain at %0d, %0d Sends not taken",
               cq_intake.size() > 0 ? int'(cq_intake[0].tag) : -1, drain_next, req_q.size()));
          break;
        end
      end
      settle("flush held");
      cq_model = 0;
      flushed = 0;
      for (int index = 0; index < status_log[x].size(); index++) begin
        if (status_log[x][index] == int'(WC_WR_FLUSH_ERR) && status_gen_log[x][index] == m_gen[x]) begin
          flushed++;
        end
      end
      if (flushed != 8) fail($sformatf("QP %0d flushed %0d of 8 receive WQEs", slot_qpn[x], flushed));
      foreach (ys[i]) begin
        received = 0;
        for (int index = 0; index < status_log[ys[i]].size(); index++) begin
          if (status_log[ys[i]][index] == int'(WC_SUCCESS) &&
              status_gen_log[ys[i]][index] == m_gen[ys[i]]) begin
            received++;
          end
        end
        if (received != 16) begin
          fail($sformatf("QP %0d received %0d of 16 Sends", slot_qpn[ys[i]], received));
        end
      end
    endtask

    // X entered ERR with flush tag T and its flush has finished. Receive WQEs posted 40,000 frames
    // later flush at once. Once the next tag given has T's number again, the host holds the
    // completion writes while 64 more receive WQEs of X flush and a Send to Y takes that tag. X's
    // flush completions must name a request the responder has committed, or the completion writer
    // holds them until the drain passes the Send, which cannot commit with the output full.
    task automatic phase_flush_tag_age();
      int x;
      int y;
      tag_t flush_tag;
      tag_t send_tag;
      longint start;
      int flushed;
      int received;
      int saved_foreign;
      int saved_drain;
      int saved_burst;
      phase = "flush tag age";
      $display("[%0d] phase flush tag age: receive WQEs flushed long after the change into ERR",
               cycle);
      settle("before flush tag age");
      saved_foreign = foreign_percent;
      saved_drain = drain_percent;
      saved_burst = drain_burst;
      foreign_percent = 0;
      drain_percent = 100;
      drain_burst = 64;
      x = 11;
      y = 1;
      open_qp(x, NUM_QP / 4 + 7, 2, $urandom_range(1000, 0), 7, 4);
      open_qp(y, slot_qpn[y], m_pmtu[y], $urandom_range(1000, 0), 5, m_max_rd[y]);
      post_wqes(y, 4, 64, -1);
      settle("flush tag age open");
      change_to_err(x, 1'b1);
      flush_tag = tag_t'(tag_next - 1'b1);
      settle("flush tag age change");

      // Frames of other units pass, more than half the tag space
      pass_foreign(40000);
      settle("flush tag age 40000 frames");
      post_wqes(x, 8, wqe_length[x], -1);
      settle("flush tag age 40000 frames later");

      // More frames pass until the next tag given has the flush tag's number
      pass_foreign(int'(tag_t'(flush_tag - tag_next)));
      settle("flush tag age wrap");

      // Hold the completion writes while X's flush fills the completion path, then send to Y
      cq_intake.delete();
      cq_frozen = 1;
      cq_model  = 1;
      post_wqes(x, 64, wqe_length[x], -1);
      wait_cycles(1000);
      send_tag = tag_next;
      send_message(y, MsgSend, 32, '0, '0);
      if (send_tag != flush_tag) fail("the Send did not take the flush tag's number");
      wait_cycles(200);
      cq_frozen = 0;
      cq_last_move = cycle;

      // The host writes again: everything must drain
      start = cycle;
      while ((cq_intake.size() > 0 || busy()) && cycle - start < 20000) begin
        @(negedge clk);
        if (cycle - cq_last_move > 2000) begin
          fail($sformatf(
               "completion writer stuck for 2000 cycles, head tag %0d, drain at %0d, %0d requests not taken",
               cq_intake.size() > 0 ? int'(cq_intake[0].tag) : -1,
               drain_next,
               req_q.size()
               ));
          break;
        end
      end
      settle("flush tag age");
      cq_model = 0;
      flushed  = 0;
      for (int index = 0; index < status_log[x].size(); index++) begin
        if (status_log[x][index] == int'(WC_WR_FLUSH_ERR) && status_gen_log[x][index] == m_gen[x]) begin
          flushed++;
        end
      end
      if (flushed != 72)
        fail($sformatf("QP %0d flushed %0d of 72 receive WQEs", slot_qpn[x], flushed));
      received = 0;
      for (int index = 0; index < status_log[y].size(); index++) begin
        if (status_log[y][index] == int'(WC_SUCCESS) && status_gen_log[y][index] == m_gen[y]) begin
          received++;
        end
      end
      if (received != 1) fail($sformatf("QP %0d received %0d of 1 Send", slot_qpn[y], received));
      foreign_percent = saved_foreign;
      drain_percent = saved_drain;
      drain_burst = saved_burst;
    endtask

    // Twelve Sends complete while the host holds the completion writes, four at the writer and
    // eight in the responder's output, and 65,536 frames of other units pass, one per cycle, so
    // the completions' tags name frames again. A Send of another QP then takes the number of the
    // oldest completion still in the output.
    task automatic phase_cmp_tag_age();
      int x;
      int y;
      tag_t first_tag;
      tag_t send_tag;
      longint start;
      int received;
      int aged_before;
      int saved_foreign;
      int saved_drain;
      int saved_burst;
      phase = "completion tag age";
      $display("[%0d] phase completion tag age: receive completions held while the tags go round",
               cycle);
      settle("before completion tag age");
      saved_foreign = foreign_percent;
      saved_drain = drain_percent;
      saved_burst = drain_burst;
      foreign_percent = 0;
      drain_percent = 100;
      drain_burst = 64;
      x = 11;
      y = 1;
      open_qp(x, NUM_QP / 4 + 9, 2, $urandom_range(1000, 0), 7, 4);
      open_qp(y, slot_qpn[y], m_pmtu[y], $urandom_range(1000, 0), 5, m_max_rd[y]);
      post_wqes(x, 12, 64, -1);
      post_wqes(y, 4, 64, -1);
      settle("completion tag age open");

      // The host holds the writes while the Sends complete
      cq_intake.delete();
      cq_frozen = 1;
      cq_model = 1;
      aged_before = cq_aged_taken;
      first_tag = tag_next;
      repeat (12) send_message(x, MsgSend, 32, '0, '0);
      wait_cycles(1000);
      if (cq_intake.size() != 4)
        fail($sformatf("%0d completions at the writer, 4 expected", cq_intake.size()));

      // Frames of other units pass until the next tag given has the fifth Send's number
      while (tag_next != tag_t'(first_tag + 4)) begin
        pass_foreign(1);
        wait_cycles(1);
      end
      send_tag = tag_next;
      send_message(y, MsgSend, 32, '0, '0);
      wait_cycles(200);
      cq_frozen = 0;
      cq_last_move = cycle;

      // The host writes again: everything must drain
      start = cycle;
      while ((cq_intake.size() > 0 || busy()) && cycle - start < 20000) begin
        @(negedge clk);
        if (cycle - cq_last_move > 2000) begin
          fail($sformatf(
               "completion writer stuck for 2000 cycles, head tag %0d, drain at %0d, %0d requests not taken",
               cq_intake.size() > 0 ? int'(cq_intake[0].tag) : -1,
               drain_next,
               req_q.size()
               ));
          break;
        end
      end
      settle("completion tag age");
      cq_model = 0;
      if (cq_aged_taken == aged_before) fail("no completion was handed over marked aged");
      received = 0;
      for (int index = 0; index < status_log[x].size(); index++) begin
        if (status_log[x][index] == int'(WC_SUCCESS) && status_gen_log[x][index] == m_gen[x]) begin
          received++;
        end
      end
      if (received != 12) fail($sformatf("QP %0d received %0d of 12 Sends", slot_qpn[x], received));
      received = 0;
      for (int index = 0; index < status_log[y].size(); index++) begin
        if (status_log[y][index] == int'(WC_SUCCESS) && status_gen_log[y][index] == m_gen[y]) begin
          received++;
        end
      end
      if (received != 1) fail($sformatf("QP %0d received %0d of 1 Send", slot_qpn[y], received));
      foreign_percent = saved_foreign;
      drain_percent = saved_drain;
      drain_burst = saved_burst;
    endtask

    // Eleven QPs each take a Write while the builder takes no response, so eight ACKs wait at
    // the builder and three QPs in the responder's queue, and 65,536 frames of other units pass,
    // one per cycle. A second Write of the QP at the queue's head and a Send of another QP, whose
    // receive WQE read the host holds, then take the numbers just before the head's tag and of
    // it. Once the builder takes responses again, every one must leave before that read returns.
    task automatic phase_ack_tag_age();
      int y;
      int head;
      tag_t head_tag;
      int order[$];
      tag_t tags[$];
      int built;
      longint start;
      longint want_psn;
      int saved_foreign;
      int saved_drain;
      int saved_burst;
      phase = "ack tag age";
      $display("[%0d] phase ack tag age: responses held at the builder while the tags go round",
               cycle);
      settle("before ack tag age");
      saved_foreign = foreign_percent;
      saved_drain = drain_percent;
      saved_burst = drain_burst;
      foreign_percent = 0;
      drain_percent = 100;
      drain_burst = 64;
      y = 1;
      for (int slot = 0; slot < Slots; slot++) begin
        open_qp(slot, slot_qpn[slot], m_pmtu[slot], $urandom_range(1000, 0), 5, m_max_rd[slot]);
      end
      settle("ack tag age open");

      // One Write to each QP but Y, with the builder stopped. The responses that do not fit at
      // the builder wait in the queue, the first of them at its head.
      ack_hold = 1;
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot == y) continue;
        order.push_back(slot);
        tags.push_back(tag_next);
        send_message(slot, MsgWrite, 32, va_base[slot], slot_rkey[slot]);
      end
      wait_cycles(500);
      built = int'(dut.ack_count);
      if (built >= order.size()) begin
        fail($sformatf("all %0d responses fit at the builder, none waits in the queue", built));
        built = order.size() - 1;
      end
      head = order[built];
      head_tag = tags[built];

      // Frames of other units pass until the next tag given has the number before the head's
      while (tag_next != tag_t'(head_tag - 1'b1)) begin
        pass_foreign(1);
        wait_cycles(1);
      end
      dma_hold = 1;
      dma_release_at = 64'h7FFF_FFFF_FFFF;
      post_wqes(y, 1, 64, -1);
      wait_cycles(100);
      send_message(head, MsgWrite, 32, va_base[head], slot_rkey[head]);
      send_message(y, MsgSend, 32, '0, '0);
      wait_cycles(200);
      want_psn = psn_wrap(m_epsn[head] - 1);

      // The builder takes responses again while Y's Send waits for its receive WQE
      ack_hold = 0;
      start = cycle;
      while (!(last_valid[head] && last_ack_psn[head] == want_psn) && cycle - start < 3000) begin
        @(negedge clk);
      end
      if (!(last_valid[head] && last_ack_psn[head] == want_psn)) begin
        fail($sformatf(
             "QP %0d got no ACK of PSN %0d while the receive WQE read was held",
             slot_qpn[head],
             want_psn
             ));
      end
      dma_release_at = cycle;
      settle("ack tag age");
      dma_hold = 0;
      foreign_percent = saved_foreign;
      drain_percent = saved_drain;
      drain_burst = saved_burst;
    endtask

    // Fetch returns meet a Send op of the same QP at each offset
    task automatic phase_collision();
      int slot;
      slot  = Slots - 1;
      phase = "rq fetch collision";
      $display("[%0d] phase rq fetch collision: fetch returns at each offset from a Send op", cycle);
      open_qp(slot, NUM_QP / 4 + 3, 1, 7, 4, 4);
      ready_percent   = 100;
      req_gap_percent = 0;
      for (int delta = -8; delta <= 8; delta++) begin
        // Entry one is filled, entry two is still being read
        post_wqes(slot, 1, 2000, -1);
        while (db_q.size() > 0 || fetch_out.size() > 0) @(negedge clk);
        dma_hold = 1;
        dma_release_at = 64'h7FFF_FFFF_FFFF;
        post_wqes(slot, 3, 2000, -1);
        while (db_q.size() > 0) @(negedge clk);
        wait_cycles(LatencyMax + 4);

        // The Send takes entry one while the return of entry two arrives
        dma_release_at = cycle + 2 + delta + 8;
        wait_cycles(8);
        send_message(slot, MsgSend, 40, '0, '0);
        wait_cycles(20);
        dma_hold = 0;
        send_message(slot, MsgSend, 41, '0, '0);
        send_message(slot, MsgSend, 42, '0, '0);
        send_message(slot, MsgSend, 43, '0, '0);
        settle($sformatf("collision %0d", delta));
      end

      // A Send whose WQE is posted but not fetched waits for the return
      for (int delta = 0; delta <= 6; delta += 2) begin
        dma_hold = 1;
        dma_release_at = 64'h7FFF_FFFF_FFFF;
        post_wqes(slot, 2, 2000, -1);
        while (db_q.size() > 0) @(negedge clk);
        send_message(slot, MsgSend, 50 + delta, '0, '0);
        send_message(slot, MsgWrite, 20, va_base[slot], slot_rkey[slot]);
        wait_cycles(30);
        dma_release_at = cycle + delta;
        wait_cycles(10);
        dma_hold = 0;
        send_message(slot, MsgSend, 60, '0, '0);
        settle($sformatf("stalled send %0d", delta));
      end
      default_knobs();
    endtask

    // A WQE read error fails the Send that needs it and flushes the rest
    task automatic phase_fetch_error();
      int slot;
      slot  = 10;
      phase = "fetch error";
      $display("[%0d] phase fetch error: a receive WQE read returns an error", cycle);
      open_qp(slot, 3, 3, 1000, 3, 4);
      clear_case_logs(slot);
      post_wqes(slot, 2, 3000, -1);
      while (db_q.size() > 0) @(negedge clk);
      send_message(slot, MsgSend, 100, '0, '0);
      send_message(slot, MsgSend, 200, '0, '0);
      settle("fetch error first");
      post_wqes(slot, 3, 3000, 1);
      settle("fetch error read");
      if (!m_fatal[slot]) fail("a failed WQE read did not count as an error");
      send_message(slot, MsgSend, 300, '0, '0);
      settle("fetch error send");
      error_qp(slot);
      settle("fetch error flush");

      // Doorbells in ERR are flushed too
      post_wqes(slot, 2, 3000, -1);
      settle("fetch error doorbell in ERR");
      check_host_read_case(slot, "fetch error",
                           '{
                               StatusSuccess,
                               StatusSuccess,
                               StatusFlush,
                               StatusHostErr,
                               StatusFlush,
                               StatusFlush,
                               StatusFlush
                           });

      // The head WQE fails while its Send waits
      open_qp(slot, 3, 3, 2000, 3, 4);
      clear_case_logs(slot);
      dma_hold = 1;
      dma_release_at = 64'h7FFF_FFFF_FFFF;
      post_wqes(slot, 2, 3000, 0);
      while (db_q.size() > 0) @(negedge clk);
      send_message(slot, MsgSend, 100, '0, '0);
      wait_cycles(30);
      dma_hold = 0;
      settle("fetch error stalled send");
      error_qp(slot);
      settle("fetch error stalled flush");
      check_host_read_case(slot, "fetch error stalled send", '{StatusHostErr, StatusFlush});
      open_qp(slot, 3, 3, 2000, 3, 4);
    endtask

    // Stale read dones and WQE returns after a row reset
    task automatic phase_stale();
      int slot;
      slot  = 10;
      phase = "stale events";
      $display("[%0d] phase stale events: dones and WQE returns of an old generation", cycle);
      done_hold = 1;
      send_message(slot, MsgNone, 100, va_base[slot], slot_rkey[slot]);
      send_message(slot, MsgNone, 100, va_base[slot] + 200, slot_rkey[slot]);
      while (exp_job.size() > 0) @(negedge clk);
      dma_hold = 1;
      dma_release_at = 64'h7FFF_FFFF_FFFF;
      post_wqes(slot, 2, 3000, -1);
      while (db_q.size() > 0) @(negedge clk);
      wait_cycles(20);
      open_qp(slot, 3, 3, 2000, 3, 4);
      done_hold = 0;
      dma_hold  = 0;
      settle("stale events");
    endtask

    // Wait until a given number of WQE reads are outstanding
    task automatic wait_fetches(input int count, input string where);
      longint start;
      start = cycle;
      while (fetch_out.size() != count) begin
        @(negedge clk);
        if (cycle - start > 5000) begin
          fail($sformatf(
               "%s: %0d WQE reads outstanding, expected %0d", where, fetch_out.size(), count));
          break;
        end
      end
    endtask

    // The read of receive WQE 0 is held while the QP goes to ERR and through 256 row resets, so
    // the generation comes round to the one the read was made at. The QP is connected again and
    // posts a new WQE 0, whose read is held until the old read has returned, with or without an
    // error. The old read must change nothing, and a Send must land in the new buffer.
    task automatic phase_fetch_generation();
      int slot;
      longint address;
      addr_t old_buffer;
      gen_t old_gen;
      longint start;
      slot = 10;
      for (int error = 0; error <= 1; error++) begin
        phase = "fetch generation";
        $display("[%0d] phase fetch generation: a WQE read held across 256 row resets, error %0d",
                 cycle, error);
        open_qp(slot, 3, 3, 3000, 3, 4);
        clear_case_logs(slot);
        wait_fetches(0, "fetch generation start");

        // Hold the read of the old WQE 0
        dma_hold = 1;
        dma_release_at = 64'h7FFF_FFFF_FFFF;
        post_wqes(slot, 1, 3000, error == 1 ? 0 : -1);
        address = longint'(wqe_addr_of(slot, 0));
        old_buffer = wqe_mem_addr[address];
        old_gen = m_gen[slot];
        wait_fetches(1, "fetch generation old read");

        // Flush the old WQE, then reset the QP 256 times, the last time to connect it again
        change_to_err(slot, 1'b1);
        start = cycle;
        while (exp_cmp[slot].size() > 0 && cycle - start < 5000) @(negedge clk);
        if (exp_cmp[slot].size() > 0) fail("the old WQE was not flushed");
        for (int reset = 0; reset < 255; reset++) reset_qp(slot);
        open_qp(slot, 3, 3, 4000, 3, 4);
        if (m_gen[slot] != old_gen) fail("the generation did not come round");

        // Post the new WQE 0 with another buffer, and hold its read past the old one
        post_wqes(slot, 1, 3000, -1);
        if (wqe_mem_addr[address] == old_buffer) wqe_mem_addr[address] = old_buffer + 64;
        wait_fetches(2, "fetch generation new read");
        fetch_out[1].due = 64'h7FFF_FFFF_FFFF;
        dma_hold = 0;
        wait_fetches(1, "fetch generation old return");
        wait_cycles(30);
        fetch_out[0].due = cycle;
        wait_fetches(0, "fetch generation new return");

        send_message(slot, MsgSend, 100, '0, '0);
        settle("fetch generation send");
        if (cause_log[slot].size() != 0) begin
          fail($sformatf("%0d QP errors after the old read returned", cause_log[slot].size()));
        end
        if (status_log[slot] != '{StatusFlush, StatusSuccess}) begin
          string seen;
          seen = "";
          foreach (status_log[slot][index]) begin
            seen = {seen, $sformatf(" %0d", status_log[slot][index])};
          end
          fail($sformatf(
               "receive completion statuses%s, expected %0d %0d", seen, StatusFlush, StatusSuccess
               ));
        end
      end
      default_knobs();
    endtask

    // Read jobs of QP Y wait in the responder's queue of new read jobs, which rcz_rresp does not
    // take, while Y goes to ERR and through 256 row resets, so the generation comes round to
    // theirs. Y is connected again at the old jobs' first PSN and gets a new Read there, and a
    // Read of another QP joins the queue. When rcz_rresp takes jobs again, only Y's three old
    // jobs may come marked. Then a single row reset of Y meets jobs that leave at random, or a
    // Read whose op is in the pipeline, and every job must carry the mark the model expects.
    task automatic phase_job_generation();
      int slot;
      int other;
      gen_t old_gen;
      int seen_before;
      int marked;
      int unmarked;
      longint start;
      slot  = 10;
      other = Slots - 1;
      phase = "job generation";
      $display("[%0d] phase job generation: read jobs held in the responder across 256 row resets",
               cycle);
      finish_messages();
      settle("job generation start");
      open_qp(slot, 3, 3, 5000, 3, 4);
      open_qp(other, slot_qpn[other], m_pmtu[other], $urandom_range(1000, 0), m_rq_log[other],
              m_max_rd[other]);
      old_gen = m_gen[slot];
      seen_before = jobs_reset_seen;

      // Queue three Reads of Y and one of the other QP while rcz_rresp takes no job
      job_hold = 1;
      send_message(slot, MsgNone, 100, va_base[slot], slot_rkey[slot]);
      send_message(other, MsgNone, 64, va_base[other], slot_rkey[other]);
      send_message(slot, MsgNone, 0, va_base[slot], slot_rkey[slot]);
      send_message(slot, MsgNone, 3000, va_base[slot] + 4096, slot_rkey[slot]);
      while (req_q.size() > 0) @(negedge clk);
      wait_cycles(60);
      if (exp_job.size() != 4) fail($sformatf("test setup: %0d read jobs queued", exp_job.size()));

      // Y into ERR and through 256 row resets, the last one connecting it again at the same PSN
      change_to_err(slot, 1'b1);
      for (int reset = 0; reset < 255; reset++) reset_qp(slot);
      open_qp(slot, 3, 3, 5000, 3, 4);
      if (m_gen[slot] != old_gen) fail("test setup: the generation did not come round");

      // A new Read of Y at the old PSN and one of the other QP, then rcz_rresp takes jobs again
      send_message(slot, MsgNone, 64, va_base[slot] + 8192, slot_rkey[slot]);
      send_message(other, MsgNone, 64, va_base[other] + 64, slot_rkey[other]);
      while (req_q.size() > 0) @(negedge clk);
      wait_cycles(60);
      job_hold = 0;
      settle("job generation release");
      if (jobs_reset_seen - seen_before != 3) begin
        fail($sformatf(
             "%0d read jobs left marked, expected Y's 3 old ones", jobs_reset_seen - seen_before));
      end

      // One row reset of Y as its jobs leave, or while a Read's op is in the pipeline
      marked = 0;
      unmarked = 0;
      jobs_pushed_marked = 0;
      for (int round = 0; round < 12; round++) begin
        seen_before   = jobs_reset_seen;
        ready_percent = 30;
        if (round % 2 == 0) begin
          job_hold = 1;
          for (int read = 0; read < 4; read++) begin
            send_message(slot, MsgNone, 64 * read, va_base[slot] + 256 * read, slot_rkey[slot]);
          end
          while (req_q.size() > 0) @(negedge clk);
          wait_cycles(60);
          job_hold = 0;
          wait_cycles(3 * (round / 2) + $urandom_range(2, 0));
        end else begin
          send_message(slot, MsgNone, 64, va_base[slot], slot_rkey[slot]);
          start = cycle;
          while (!dut.take_request && cycle - start < 1000) @(negedge clk);
          wait_cycles($urandom_range(3, 0));
        end
        reset_qp(slot);
        ready_percent = 80;
        settle($sformatf("job generation round %0d", round));
        marked += jobs_reset_seen - seen_before;
        unmarked += (round % 2 == 0 ? 4 : 1) - (jobs_reset_seen - seen_before);
        open_qp(slot, 3, 3, $urandom_range(100000, 0), 3, 4);
      end
      $display(
          "[%0d] phase job generation: %0d jobs left marked and %0d unmarked around a row reset, %0d queued while it was on its way",
          cycle, marked, unmarked, jobs_pushed_marked);
      if (marked == 0 || unmarked == 0) fail("no row reset fell among the leaving jobs");
      if (jobs_pushed_marked == 0) fail("no job was queued while a row reset was on its way");
      default_knobs();
    endtask

    // A duplicate or zero-length Write is classified just before a change into ERR or RST. The
    // response either leaves before the change is taken or never.
    task automatic phase_ack_stop();
      int slot;
      int late_before;
      phase = "response and stop";
      finish_messages();
      settle("response and stop start");
      late_before = late_responses;
      $display("[%0d] phase response and stop: ACKs of duplicate and zero-length Writes meet a change into ERR or RST",
               cycle);
      slot = 0;
      for (int trial = 0; trial < 24; trial++) begin
        pkt_t pkt;
        bit hold;
        bit reset;
        int delay;
        hold = trial % 3 == 0;
        reset = trial % 4 == 3;
        delay = trial % 8;
        pkt = '{
            psn: trial % 2 == 0 ? psn_wrap(m_epsn[slot] - 1) : m_epsn[slot],
            opcode: OP_WRITE_ONLY,
            payload: trial % 2 == 0 ? 4 : 0,
            va: va_base[slot],
            rkey: slot_rkey[slot],
            reth_length: trial % 2 == 0 ? 4 : 0
        };
        ack_hold = hold;
        queue_request(slot, pkt, m_gen[slot]);
        while (req_q.size() > 0) @(negedge clk);
        if (hold) begin
          int waited;
          waited = 0;
          while (!(resp_build_ack_valid && int'(resp_build_ack.qpn) == slot_qpn[slot]) &&
                 waited < 400) begin
            @(negedge clk);
            waited++;
          end
          if (waited >= 400) fail($sformatf("trial %0d: no response offered for the Write", trial));
          fork
            begin
              wait_cycles(30);
              ack_hold = 0;
            end
          join_none
        end else begin
          wait_cycles(delay);
        end
        if (reset) begin
          open_qp(slot, slot_qpn[slot], m_pmtu[slot], $urandom_range(1000, 0), m_rq_log[slot],
                  m_max_rd[slot]);
        end else begin
          error_qp(slot);
          settle("response and stop flush");
          open_qp(slot, slot_qpn[slot], m_pmtu[slot], $urandom_range(1000, 0), m_rq_log[slot],
                  m_max_rd[slot]);
        end
        wait fork;
        ack_hold = 0;
        settle("response and stop reopened");
      end
      post_wqes(slot, 2, wqe_length[slot], -1);
      while (db_q.size() > 0) @(negedge clk);
      settle("response and stop end");
      $display("[%0d] phase response and stop: %0d responses handed over after their QP stopped, %0d built before a row reset",
               cycle, late_responses - late_before, held_responses);
    endtask

    // An error NAK waits behind a Read job when the QP goes to ERR and then from ERR into ERR.
    // The second change cancels the NAK.
    task automatic phase_nak_cancel();
      int slot;
      int late_before;
      pkt_t read_pkt;
      pkt_t bad_pkt;
      phase = "error NAK and stop";
      finish_messages();
      settle("error NAK and stop start");
      late_before = late_responses;
      $display("[%0d] phase error NAK and stop: an error NAK held behind a Read job meets ERR to ERR",
               cycle);
      slot = 1;
      read_pkt = '{
          psn: m_epsn[slot],
          opcode: OP_READ_REQUEST,
          payload: 0,
          va: va_base[slot],
          rkey: slot_rkey[slot],
          reth_length: 64
      };
      bad_pkt = '{
          psn: psn_wrap(m_epsn[slot] + 1),
          opcode: OP_WRITE_ONLY,
          payload: 100,
          va: va_base[slot],
          rkey: slot_rkey[slot],
          reth_length: 101
      };
      done_hold = 1;
      queue_request(slot, read_pkt, m_gen[slot]);
      queue_request(slot, bad_pkt, m_gen[slot]);
      while (req_q.size() > 0) @(negedge clk);
      wait_cycles(60);
      error_qp(slot);
      wait_cycles(10);
      error_qp(slot);
      wait_cycles(10);
      done_hold = 0;
      settle("error NAK and stop flush");
      if (!m_fatal[slot]) fail("the bad Write did not count as an error");
      open_qp(slot, slot_qpn[slot], m_pmtu[slot], $urandom_range(1000, 0), m_rq_log[slot],
              m_max_rd[slot]);
      post_wqes(slot, 2, wqe_length[slot], -1);
      while (db_q.size() > 0) @(negedge clk);
      settle("error NAK and stop reopened");
      $display("[%0d] phase error NAK and stop: %0d responses handed over after their QP stopped",
               cycle, late_responses - late_before);
    endtask

    // A Modify into ERR from a serving state meets an error NAK still owed, a few cycles after
    // the bad request. The NAK either reaches the builder before the change is taken or never.
    task automatic phase_nak_command();
      int slot;
      int late_before;
      int sent;
      int cancelled;
      phase = "error NAK and command";
      finish_messages();
      settle("error NAK and command start");
      late_before = late_responses;
      $display("[%0d] phase error NAK and command: a Modify into ERR 0 to 23 cycles after a bad Write",
               cycle);
      slot = 1;
      sent = 0;
      cancelled = 0;
      for (int trial = 0; trial < 24; trial++) begin
        pkt_t bad_pkt;
        int naks_before;
        bad_pkt = '{
            psn: m_epsn[slot],
            opcode: OP_WRITE_ONLY,
            payload: 100,
            va: va_base[slot],
            rkey: slot_rkey[slot],
            reth_length: 101
        };
        naks_before = nak_log[slot].size();
        queue_request(slot, bad_pkt, m_gen[slot]);
        while (req_q.size() > 0) @(negedge clk);
        wait_cycles(trial);
        change_to_err(slot, 1'b1);
        settle("error NAK and command flush");
        if (!m_fatal[slot]) fail($sformatf("trial %0d: the bad Write did not count as an error", trial));
        if (nak_log[slot].size() > naks_before) sent++;
        else cancelled++;
        open_qp(slot, slot_qpn[slot], m_pmtu[slot], $urandom_range(1000, 0), m_rq_log[slot],
                m_max_rd[slot]);
        post_wqes(slot, 2, wqe_length[slot], -1);
        while (db_q.size() > 0) @(negedge clk);
        settle("error NAK and command reopened");
      end
      $display("[%0d] phase error NAK and command: %0d NAKs sent before the change, %0d cancelled, %0d responses handed over after their QP stopped",
               cycle, sent, cancelled, late_responses - late_before);
      if (sent == 0 || cancelled == 0) begin
        fail("the Modify never met the NAK on both sides of its hand-over");
      end
    endtask

    // A Read, then a second Read beyond max_dest_rd_atomic. The invalid request NAK waits for the
    // first Read's job, also across the error event's change into ERR, and leaves once it is done.
    task automatic phase_nak_after_read();
      int slot;
      int pmtu;
      int max_rd;
      phase = "error NAK after a Read";
      finish_messages();
      settle("error NAK after a Read start");
      $display(
          "[%0d] phase error NAK after a Read: a second Read beyond the limit meets an error event's change into ERR",
          cycle);
      slot   = 1;
      pmtu   = m_pmtu[slot];
      max_rd = m_max_rd[slot];
      open_qp(slot, slot_qpn[slot], 1, $urandom_range(1000, 0), m_rq_log[slot], 1);
      clear_case_logs(slot);
      done_hold = 1;
      send_message(slot, MsgNone, 2000, va_base[slot], slot_rkey[slot]);
      send_message(slot, MsgNone, 100, va_base[slot] + 4096, slot_rkey[slot]);
      while (req_q.size() > 0) @(negedge clk);
      wait_cycles(60);
      error_qp(slot);
      wait_cycles(200);
      if (nak_log[slot].size() != 0) fail("the error NAK left before the first Read's job was done");
      done_hold = 0;
      settle("error NAK after a Read flush");
      if (!m_fatal[slot]) fail("the second Read was accepted");
      if (nak_log[slot].size() != 1 || nak_log[slot][0] != SyndromeInvalidRequest) begin
        fail($sformatf(
             "%0d error NAKs, first syndrome 0x%02x, expected one with 0x%02x",
             nak_log[slot].size(),
             nak_log[slot].size() > 0 ? nak_log[slot][0] : 8'h00,
             SyndromeInvalidRequest
             ));
      end
      open_qp(slot, slot_qpn[slot], pmtu, $urandom_range(1000, 0), m_rq_log[slot], max_rd);
      post_wqes(slot, 2, wqe_length[slot], -1);
      while (db_q.size() > 0) @(negedge clk);
      settle("error NAK after a Read reopened");
    endtask

    // Wait for the responder's hold on a change it has taken, which must end within a bound
    task automatic check_hand_over(input string what, inout int longest);
      int waited;
      waited = 0;
      while (resp_build_cfg_busy && waited < HandOverLimit) begin
        @(negedge clk);
        waited++;
      end
      if (resp_build_cfg_busy) begin
        fail($sformatf("%s: the change was held from the builder for %0d cycles", what, waited));
      end
      if (waited > longest) longest = waited;
    endtask

    // A Read job held undone keeps a Write ACK behind it, and in the first variant an invalid
    // request NAK too. Neither is built while the job runs, so neither holds back the error
    // event's change of that QP, nor a command's change of another QP, from the builder.
    task automatic phase_held_hand_over();
      int slot;
      int other;
      int pmtu;
      int max_rd;
      int longest;
      phase = "held responses and hand-over";
      finish_messages();
      settle("held responses and hand-over start");
      $display(
          "[%0d] phase held responses and hand-over: changes into ERR while a Read job holds a Write ACK and an error NAK",
          cycle);
      longest = 0;
      other   = 3;
      for (int variant = 0; variant < 2; variant++) begin
        slot   = 1 + variant;
        pmtu   = m_pmtu[slot];
        max_rd = m_max_rd[slot];
        open_qp(slot, slot_qpn[slot], 1, $urandom_range(1000, 0), m_rq_log[slot], 1);
        clear_case_logs(slot);
        done_hold = 1;

        // Send a Read, a Write behind it, then in the first variant a Read over the limit
        send_message(slot, MsgNone, 2000, va_base[slot], slot_rkey[slot]);
        send_message(slot, MsgWrite, 100, va_base[slot] + 8192, slot_rkey[slot]);
        if (variant == 0) send_message(slot, MsgNone, 100, va_base[slot] + 4096, slot_rkey[slot]);
        while (req_q.size() > 0) @(negedge clk);
        wait_cycles(60);

        // Move the QP and then another one to ERR while the job stays undone
        error_qp(slot);
        check_hand_over($sformatf("variant %0d, error event", variant), longest);
        change_to_err(other, 1'b1);
        check_hand_over($sformatf("variant %0d, another QP's Modify", variant), longest);
        wait_cycles(200);
        if (nak_log[slot].size() != 0) fail("the error NAK left before the Read's job was done");
        done_hold = 0;
        settle("held responses and hand-over flush");
        if (m_fatal[slot] != (variant == 0)) fail("the requests behind the Read were misjudged");
        if (nak_log[slot].size() != (variant == 0 ? 1 : 0)) begin
          fail($sformatf(
               "variant %0d: %0d error NAKs after the Read's job", variant, nak_log[slot].size()));
        end
        open_qp(slot, slot_qpn[slot], pmtu, $urandom_range(1000, 0), m_rq_log[slot], max_rd);
        open_qp(other, slot_qpn[other], m_pmtu[other], $urandom_range(1000, 0), m_rq_log[other],
                m_max_rd[other]);
        post_wqes(slot, 2, wqe_length[slot], -1);
        post_wqes(other, 2, wqe_length[other], -1);
        while (db_q.size() > 0) @(negedge clk);
        settle("held responses and hand-over reopened");
      end
      $display("[%0d] phase held responses and hand-over: longest hold of a change %0d cycles",
               cycle, longest);
    endtask

    // With the builder taking no response, the ACKs of duplicate Writes to OwedSlots QPs wait at
    // the port when a command's change into ERR, a row reset or an error event's change reaches
    // the responder, each on the QP whose ACK was built last. Every change must reach the builder
    // within HandOverLimit cycles and owe it exactly the waiting ACKs, and the stopped QP's ACK
    // must then leave among them. bench_step holds every later response to the stop rule.
    task automatic phase_owed_hand_over();
      int target;
      int handed;
      phase = "owed responses";
      finish_messages();
      settle("owed responses start");
      $display(
          "[%0d] phase owed responses: changes into ERR or RST while the builder takes no response",
          cycle);
      target = OwedSlots - 1;
      for (int variant = 0; variant < 3; variant++) begin
        // Open the QPs and mark each for one ACK behind a stalled builder
        for (int slot = 0; slot < OwedSlots; slot++) begin
          open_qp(slot, slot_qpn[slot], m_pmtu[slot], $urandom_range(1000, 0), m_rq_log[slot],
                  m_max_rd[slot]);
        end
        settle("owed responses opened");
        ack_hold = 1;
        for (int slot = 0; slot < OwedSlots; slot++) begin
          pkt_t pkt;
          pkt = '{
              psn: psn_wrap(m_epsn[slot] - 1),
              opcode: OP_WRITE_ONLY,
              payload: 4,
              va: va_base[slot],
              rkey: slot_rkey[slot],
              reth_length: 4
          };
          queue_request(slot, pkt, m_gen[slot]);
        end
        while (req_q.size() > 0 || drain_next != tag_next) @(negedge clk);
        wait_cycles(60);

        // Stop the QP whose ACK was built last while the builder still takes nothing
        handed = handed_per_slot[target];
        owed_log.delete();
        case (variant)
          0: change_to_err(target, 1'b1);
          1: begin
            open_qp(target, slot_qpn[target], m_pmtu[target], $urandom_range(1000, 0),
                    m_rq_log[target], m_max_rd[target]);
          end
          default: error_qp(target);
        endcase
        wait_cycles(HandOverLimit);
        if (owed_log.size() == 0)
          fail($sformatf("variant %0d: the change was never handed over", variant));
        foreach (owed_log[index]) begin
          if (owed_log[index] != OwedSlots) begin
            fail($sformatf(
                 "variant %0d: change %0d owed %0d responses to the builder, expected %0d",
                 variant,
                 index,
                 owed_log[index],
                 OwedSlots
                 ));
          end
        end
        wait_cycles(200);
        ack_hold = 0;
        settle("owed responses released");
        if (handed_per_slot[target] != handed + 1) begin
          fail($sformatf(
               "variant %0d: %0d responses of the stopped QP handed over, expected 1",
               variant,
               handed_per_slot[target] - handed
               ));
        end
      end
      open_qp(target, slot_qpn[target], m_pmtu[target], $urandom_range(1000, 0), m_rq_log[target],
              m_max_rd[target]);
      settle("owed responses end");
      $display("[%0d] phase owed responses: longest hold of a change %0d cycles", cycle,
               hold_longest);
    endtask

    // Request and ACK rates with always-ready neighbours
    task automatic phase_rate();
      longint start;
      longint count;
      int acks_before;
      int writes_before;
      real rate;
      phase = "rate";
      ready_percent = 100;
      req_gap_percent = 0;
      foreign_percent = 0;
      drain_percent = 100;
      drain_burst = 8;
      post_period = 0;

      finish_messages();

      // Latency of lone requests
      disp_latency_max = 0;
      disp_latency_min = 1000;
      ack_latency_min = 1000;
      ack_latency_max = 0;
      ack_latency_count = 0;
      measure_ack = 1;
      for (int index = 0; index < 20; index++) begin
        int slot;
        slot = index % 8;
        send_message(slot, MsgWrite, 64, va_base[slot], slot_rkey[slot]);
        settle_quick();
      end
      measure_ack = 0;
      $display("[%0d] rate: request to disposition %0d to %0d cycles, drain to ACK %0d to %0d cycles",
               cycle, disp_latency_min, disp_latency_max, ack_latency_min, ack_latency_max);
      if (disp_latency_max > 6)
        fail($sformatf("request to disposition took %0d cycles", disp_latency_max));
      if (ack_latency_count == 0 || ack_latency_max > 4) begin
        fail($sformatf("drain to ACK took %0d cycles", ack_latency_max));
      end

      // Back-to-back 64-byte Writes on one QP, then across QPs
      for (int spread = 1; spread <= 8; spread += 7) begin
        for (int index = 0; index < 2000; index++) begin
          int slot;
          slot = index % spread;
          send_message(slot, MsgWrite, 64, va_base[slot] + 64 * (index % 64), slot_rkey[slot]);
        end
        start = cycle;
        count = accepted_requests;
        acks_before = seen_acks;
        writes_before = disp_kinds[DISP_WRITE];
        first_accept = -1;
        while (req_q.size() > 0) @(negedge clk);
        $display("[%0d] rate: %0d ACKs sent while the Writes arrived", cycle,
                 seen_acks - acks_before);
        rate = real'(accepted_requests - count) / real'(last_accept - first_accept + 1);
        $display("[%0d] rate: %0d QPs, %0d Writes in %0d cycles, %0.3f per cycle", cycle, spread,
                 accepted_requests - count, last_accept - first_accept + 1, rate);
        if (rate < 0.25) fail($sformatf("Write rate %0.3f per cycle below one per 4 cycles", rate));
        settle("rate");
        if (disp_kinds[DISP_WRITE] - writes_before != 2000) begin
          fail($sformatf("only %0d of 2000 Writes executed", disp_kinds[DISP_WRITE] - writes_before));
        end
      end

      // Back-to-back Sends on one QP are bounded by the WQE reads
      post_wqes(0, wqe_room(0), 200, -1);
      while (db_q.size() > 0) @(negedge clk);
      first_accept = -1;
      count = accepted_requests;
      for (int index = 0; index < ring_size(0) - 1; index++) send_message(0, MsgSend, 64, '0, '0);
      while (busy()) @(negedge clk);
      $display("[%0d] rate: %0d Sends on one QP in %0d cycles (WQE read latency %0d to %0d)", cycle,
               accepted_requests - count, last_disp_cycle - first_accept + 1, LatencyMin, LatencyMax);
      settle("rate sends");
      default_knobs();
    endtask

    task automatic settle_quick();
      while (busy()) @(negedge clk);
      wait_cycles(10);
    endtask

    // Counters against the model and the observed responses
    function automatic void check_counters();
      if (counted[CNT_STALE_EVENTS] != exp_stale) begin
        fail($sformatf("STALE_EVENTS %0d, expected %0d", counted[CNT_STALE_EVENTS], exp_stale));
      end
      if (counted[CNT_DUP_REQUESTS] != exp_dup_requests) begin
        fail($sformatf("DUP_REQUESTS %0d, expected %0d", counted[CNT_DUP_REQUESTS], exp_dup_requests
             ));
      end
      if (counted[CNT_DUP_READS] != exp_dup_reads) begin
        fail($sformatf("DUP_READS %0d, expected %0d", counted[CNT_DUP_READS], exp_dup_reads));
      end
      if (counted[CNT_ACKS_SENT] != seen_acks || counted[CNT_SEQ_NAKS_SENT] != seen_seq_naks ||
          counted[CNT_RNR_NAKS_SENT] != seen_rnr_naks) begin
        fail($sformatf(
             "ACK counters %0d/%0d/%0d, descriptors %0d/%0d/%0d",
             counted[CNT_ACKS_SENT],
             counted[CNT_SEQ_NAKS_SENT],
             counted[CNT_RNR_NAKS_SENT],
             seen_acks,
             seen_seq_naks,
             seen_rnr_naks
             ));
      end
      $display(
          "[%0d] counters match: %0d ACKs, %0d sequence NAKs, %0d RNR NAKs, %0d duplicates, %0d duplicate Reads, %0d stale events",
          cycle, seen_acks, seen_seq_naks, seen_rnr_naks, exp_dup_requests, exp_dup_reads, exp_stale);
      total[0] += seen_acks;
      total[1] += seen_seq_naks;
      total[2] += seen_rnr_naks;
      total[3] += seen_fatal_naks;
      total[4] += exp_dup_requests;
      total[5] += exp_dup_reads;
      total[6] += exp_stale;
      clear_counters();
    endfunction

    function automatic void clear_counters();
      for (int index = 0; index < NUM_COUNTERS; index++) counted[index] = 0;
      exp_stale = 0;
      exp_dup_requests = 0;
      exp_dup_reads = 0;
      seen_acks = 0;
      seen_seq_naks = 0;
      seen_rnr_naks = 0;
      seen_fatal_naks = 0;
    endfunction

    task automatic set_up_qps();
      int qpns[8];
      qpns = '{4, 5, 6, 7, 4 + 2 * BANKS, 13, NUM_QP / 2 + 1, NUM_QP - 2};
      for (int slot = 0; slot < 8; slot++) begin
        longint rq_psn;
        rq_psn = slot % 3 == 0 ? PsnSpace - 40 + slot : $urandom_range(100000, 0);
        open_qp(slot, qpns[slot], 1 + slot % 5, rq_psn, 3 + slot % 3, 4 + slot);
      end
    endtask

    // Reset with nothing accepted until the sweeps end
    task automatic reset_and_init(input bit check_first_access);
      longint start;
      rst_n = 1'b0;
      wait_cycles(3);
      clear_bench();
      if (check_first_access) begin
        slot_used[0] = 1;
        slot_qpn[0]  = 4;
      end
      #1 rst_n = 1'b1;
      start = cycle;
      if (check_first_access) begin
        qp_cfg_t cfg;
        cfg = '0;
        cfg.kind = CFG_ROW_RESET;
        cfg.qpn = 12'd4;
        cfg.gen = 8'd200;
        cfg_q.push_back(cfg);
      end
      while (!resp_qpc_init_done) begin
        @(negedge clk);
        if (!resp_qpc_init_done && (resp_rx_req_ready || resp_qpc_cfg_ready || resp_qpc_mr_ready || resp_csr_rq_db_ready ||
            resp_rx_disp_valid || resp_build_ack_valid || resp_cq_cmp_valid ||
            resp_dma_rd_req_valid)) begin
          fail("a port moved during the init sweep");
        end
        if (cycle - start > 10000) begin
          fail("init sweep did not end");
          break;
        end
      end
      $display("[%0d] init sweep took %0d cycles", cycle, cycle - start);
      if (check_first_access) begin
        wait_cycles(1);
        if (cfg_q.size() != 0) fail("configuration not taken in the first cycle after the sweep");
      end
    endtask

    function automatic void clear_bench();
      req_q.delete();
      db_q.delete();
      cfg_q.delete();
      mr_q.delete();
      fetch_out.delete();
      done_q.delete();
      exp_disp.delete();
      exp_job.delete();
      exp_job_credit.delete();
      exp_job_reset.delete();
      tag_foreign.delete();
      tag_done.delete();
      req_cycle.delete();
      wqe_mem_addr.delete();
      wqe_mem_len.delete();
      wqe_mem_err.delete();
      for (int slot = 0; slot < Slots; slot++) begin
        exp_cmp[slot].delete();
        opt_cmp[slot].delete();
        exp_floor[slot].delete();
        opt_floor[slot].delete();
        exp_err[slot].delete();
        inflight_req[slot] = 0;
        slot_used[slot] = 0;
        m_gen[slot] = '0;
        m_state[slot] = QPS_RST;
        m_err_expected[slot] = 0;
        db_block[slot] = 0;
        traffic_block[slot] = 0;
        stop_level[slot] = 0;
        err_returned[slot].delete();
        reset_history(slot);
      end
      for (int index = 0; index < NUM_MR; index++) m_mr[index] = '0;
      tag_next   = '0;
      tags_given = 0;
      tags_drained = 0;
      drain_next = '0;
      ack_hold   = 0;
      stop_armed = 0;
      hold_armed = 0;
      owed_end   = acks_handed;
      for (int slot = 0; slot < Slots; slot++) begin
        owed_until[slot]  = acks_handed;
        reset_until[slot] = acks_handed;
      end
      cq_model   = 0;
      cq_frozen  = 0;
      cq_intake.delete();
      cq_aged_taken = 0;
    endfunction

  endclass

  tb_steps steps;

  // ---------------------------------------------------------------------------
  // Clock, and the one process that samples and drives every port
  // ---------------------------------------------------------------------------

  // Make the steps in the clock's process, which draws no random numbers, so that every other
  // process keeps the draws it made when the steps were module tasks
  initial begin
    steps = new();
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_resp_req_valid <= 1'b0;
      csr_resp_rq_db_valid <= 1'b0;
      qpc_resp_cfg_valid <= 1'b0;
      qpc_resp_mr_valid <= 1'b0;
      rresp_resp_done_valid <= 1'b0;
      dma_rd_resp_beat_valid <= 1'b0;
    end else begin
      steps.bench_step();
    end
  end

  initial begin
    errors = 0;
    late_responses = 0;
    held_responses = 0;
    acks_handed = 0;
    hold_longest = 0;
    cycle = 0;
    accepted_requests = 0;
    first_accept = -1;
    request_op_cycle = 0;
    fetch_op_cycle = 0;
    steps.clear_counters();
    for (int index = 0; index < 7; index++) total[index] = 0;
    for (int index = 0; index < 3; index++) disp_kinds[index] = 0;
    steps.default_knobs();
    measure_ack = 0;
    steps.clear_bench();
    phase = "reset";
    rx_resp_req_valid = 1'b0;
    csr_resp_rq_db_valid = 1'b0;
    qpc_resp_cfg_valid = 1'b0;
    qpc_resp_mr_valid = 1'b0;
    rresp_resp_done_valid = 1'b0;
    dma_rd_resp_beat_valid = 1'b0;
    rx_resp_disp_ready = 1'b0;
    build_resp_ack_ready = 1'b0;
    rresp_resp_job_ready = 1'b0;
    cq_resp_cmp_ready = 1'b0;
    qpc_resp_err_ready = 1'b0;
    dma_rd_resp_req_ready = 1'b0;
    rx_resp_drain_next = '0;
    rx_resp_arrival_next = '0;

    $display("[0] responder testbench, NUM_QP %0d, BANKS %0d, PSN width %0d", NUM_QP, BANKS, PSN_W);
    steps.reset_and_init(1);
    steps.settle("first access");
    steps.clear_bench();

    phase = "setup";
    steps.set_up_qps();
    steps.phase_basic();
    steps.phase_random("random in order", 8000, 0, 0, 0, 0);
    steps.phase_random("random with faults", 30000, 30, 20, 20, 10);
    steps.phase_rnr();
    steps.phase_errors();
    steps.phase_collision();
    steps.phase_fetch_error();
    steps.phase_stale();
    steps.phase_fetch_generation();
    steps.phase_job_generation();
    steps.phase_ack_stop();
    steps.phase_nak_cancel();
    steps.phase_nak_command();
    steps.phase_nak_after_read();
    steps.phase_flush_held();
    steps.phase_flush_tag_age();
    steps.phase_cmp_tag_age();
    steps.phase_ack_tag_age();
    steps.phase_held_hand_over();
    steps.phase_owed_hand_over();
    steps.phase_rate();
    steps.phase_random("random again", 10000, 30, 20, 20, 10);

    // Reset in the middle of traffic and start again
    phase = "reset in traffic";
    $display("[%0d] phase reset in traffic", cycle);
    p_dup = 30;
    p_drop = 20;
    p_resync = 20;
    p_goback = 10;
    steps.check_counters();
    traffic_on = 1;
    steps.wait_cycles($urandom_range(3000, 500));
    traffic_on = 0;
    steps.reset_and_init(0);
    steps.clear_counters();
    phase = "setup after reset";
    steps.set_up_qps();
    steps.phase_basic();
    steps.phase_random("random after reset", 6000, 30, 20, 20, 10);

    steps.check_counters();

    // Coverage of the collision offsets
    begin
      string seen;
      seen = "";
      for (int offset = -4; offset <= 4; offset++) begin
        // Two ops never issue in one cycle
        if (offset == 0) continue;
        if (offset_seen.exists(offset)) seen = {seen, $sformatf(" %0d", offset)};
        else steps.fail($sformatf("fetch return never met a Send op at offset %0d", offset));
      end
      $display("[%0d] collision offsets covered:%s", cycle, seen);
    end

    // Credit codes carried by read jobs
    begin
      string seen;
      seen = "";
      foreach (credit_codes[code]) seen = {seen, $sformatf(" %0d", code)};
      $display("[%0d] read job credit codes seen:%s, %0d jobs with a doorbell in flight", cycle,
               seen, credit_ranges);
      if (credit_codes.size() < 2) steps.fail("read jobs carried fewer than two credit codes");
    end
    $display(
        "[%0d] totals: %0d requests, dispositions drop/write/none %0d/%0d/%0d, ACKs %0d, sequence NAKs %0d, RNR NAKs %0d, error NAKs %0d, duplicates %0d, duplicate Reads %0d, stale %0d",
        cycle, accepted_requests, disp_kinds[0], disp_kinds[1], disp_kinds[2], total[0], total[1],
        total[2], total[3], total[4], total[5], total[6]);
    if (errors == 0) begin
      $display("PASS: responder");
      $finish;
    end else begin
      $fatal(1, "FAIL: responder, %0d errors", errors);
    end
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $fatal(1, "FAIL: responder, cycle limit %0d reached in phase %s", CycleLimit, phase);
    end
  end

endmodule
