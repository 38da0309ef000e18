// Completion queue writer

module rcz_cq
  import rcz_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int BANKS = 4,
    parameter int IN_DEPTH = 4,
    parameter int OUT_DEPTH = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           cq_qpc_init_done,
    input  logic                           retx_cq_cmp_valid,
    output logic                           cq_retx_cmp_ready,
    input  completion_t                    retx_cq_cmp,
    input  logic                           retx_cq_cmp_aged,
    input  logic                           resp_cq_cmp_valid,
    output logic                           cq_resp_cmp_ready,
    input  completion_t                    resp_cq_cmp,
    input  logic                           resp_cq_cmp_aged,
    input  tag_t                           rx_cq_drain_next,
    input  tag_t                           rx_cq_arrival_next,
    input  logic                           qpc_cq_cfg_valid,
    output logic                           cq_qpc_cfg_ready,
    // The rings take only the generation and the queue bases and sizes of the broadcast
    /* verilator lint_off UNUSEDSIGNAL */
    input  qp_cfg_t                        qpc_cq_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           cq_dma_wr_req_valid,
    input  logic                           dma_wr_cq_req_ready,
    output dma_wr_req_t                    cq_dma_wr_req,
    output cqe_t                           cq_dma_wr_cqe,
    output logic                           cq_qpc_cqe_busy,
    output logic        [NUM_COUNTERS-1:0] cq_csr_count
);

  localparam int Sources = 2;
  localparam int SourceSend = 0;
  localparam int SourceRecv = 1;
  localparam int LineW = ADDR_W - 5;
  localparam int IndexW = 15;
  localparam int CountW = 16;
  localparam int LowW = 16;
  localparam int OutCountW = $clog2(OUT_DEPTH + 1);
  localparam int AheadW = $clog2(OUT_DEPTH + 3);

  typedef logic [LineW-1:0] line_t;

  // Per-QP ring state
  typedef struct packed {
    gen_t              gen;
    line_t             scq_line;
    line_t             rcq_line;
    logic [3:0]        sq_log_size;
    logic [3:0]        rq_log_size;
    logic [CountW-1:0] send_count;
    logic [CountW-1:0] recv_count;
  } cq_row_t;

  // Completion as it waits and flows through the slice
  typedef struct packed {
    gen_t       gen;
    logic       receive_side;
    wqe_idx_t   wqe_idx;
    logic [7:0] opcode;
    wc_status_e status;
    len_t       byte_len;
  } cq_item_t;

  typedef struct packed {
    logic     config_op;
    cq_item_t item;
  } cq_op_t;

  // Completion as it waits at the intake, marked if it had aged at its producer
  typedef struct packed {
    logic        aged;
    completion_t cmp;
  } cq_in_t;

  // CQE on its way to the write DMA
  typedef struct packed {
    qpn_t       qpn;
    gen_t       gen;
    addr_t      addr;
    wqe_idx_t   wqe_idx;
    logic [7:0] opcode;
    logic [7:0] status;
    logic       phase;
    len_t       byte_len;
  } cq_out_t;

  // Intake
  logic                              accept_en_q;
  logic     [           Sources-1:0] in_push_valid;
  logic     [           Sources-1:0] in_push_ready;
  cq_in_t                            in_push_data      [Sources];
  logic     [           Sources-1:0] in_pop_valid;
  logic     [           Sources-1:0] in_pop_ready;
  cq_in_t                            in_head           [Sources];
  logic     [           Sources-1:0] in_old;
  logic     [           Sources-1:0] in_passed;
  logic     [           Sources-1:0] held_valid_q;
  cq_item_t                          held_q            [Sources];
  qpn_t                              held_qpn_q        [Sources];
  logic     [           Sources-1:0] held_take;

  // Issue
  logic                              rr_recv_q;
  logic                              cfg_reset;
  logic                              credit;
  logic                              pick_config;
  logic     [           Sources-1:0] pick;
  logic                              op_valid;
  logic                              op_ready;
  qpn_t                              op_qpn;
  cq_op_t                            op_tag;
  logic                              op_fire;
  logic                              busy_s1_q;
  logic                              busy_s2_q;
  gen_t                              cfg_gen_q;
  line_t                             cfg_scq_line_q;
  line_t                             cfg_rcq_line_q;
  logic     [                   3:0] cfg_sq_log_size_q;
  logic     [                   3:0] cfg_rq_log_size_q;

  // Modify
  logic                              mod_valid;
  qpn_t                              mod_qpn;
  cq_op_t                            mod_tag;
  cq_row_t                           mod_row;
  logic                              mod_write;
  cq_row_t                           mod_row_new;
  logic     [            CountW-1:0] ring_count;
  logic     [                   3:0] ring_log_size;
  line_t                             ring_line;
  logic     [            IndexW-1:0] ring_index;
  logic                              ring_phase;
  logic                              mod_stale;
  logic                              mod_cqe;

  // Address stages
  logic                              valid_a1_q;
  cq_item_t                          item_a1_q;
  qpn_t                              qpn_a1_q;
  line_t                             line_a1_q;
  logic     [            IndexW-1:0] index_a1_q;
  logic                              phase_a1_q;
  logic                              valid_a2_q;
  cq_item_t                          item_a2_q;
  qpn_t                              qpn_a2_q;
  logic     [        LineW-LowW-1:0] line_high_a2_q;
  logic     [                LowW:0] line_low_a2_q;
  logic                              phase_a2_q;
  logic     [        LineW-LowW-1:0] line_high_sum;
  cq_out_t                           out_push_data;
  logic                              out_pop_valid;
  cq_out_t                           out_head;
  logic     [         OutCountW-1:0] out_count;
  logic                              stale_q;

  // CQE report
  logic                              reset_s1_q;
  logic                              reset_mod;
  logic                              out_pop;
  logic     [            AheadW-1:0] ahead;
  logic     [            AheadW-1:0] ahead_q;

  logic     [$clog2(IN_DEPTH+1)-1:0] in_count          [Sources];

  // Room that flow control does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold both completion ports closed in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_en_q <= 1'b0;
    end else begin
      accept_en_q <= 1'b1;
    end
  end

  assign in_push_valid = {resp_cq_cmp_valid, retx_cq_cmp_valid};
  assign in_push_data[SourceSend] = '{aged: retx_cq_cmp_aged, cmp: retx_cq_cmp};
  assign in_push_data[SourceRecv] = '{aged: resp_cq_cmp_aged, cmp: resp_cq_cmp};
  assign cq_retx_cmp_ready = accept_en_q && in_push_ready[SourceSend];
  assign cq_resp_cmp_ready = accept_en_q && in_push_ready[SourceRecv];

  // Queue each source and hold its head until the drain has passed its tag
  for (genvar source = 0; source < Sources; source++) begin : g_source
    rcz_fifo #(
        .WIDTH($bits(cq_in_t)),
        .DEPTH(IN_DEPTH)
    ) u_in_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(in_push_valid[source] && accept_en_q),
        .push_ready(in_push_ready[source]),
        .push_data (in_push_data[source]),
        .pop_valid (in_pop_valid[source]),
        .pop_ready (in_pop_ready[source]),
        .pop_data  (in_head[source]),
        .count     (in_count[source])
    );

    // A head that has waited longer than any tag stays in flight, here or at its producer, has
    // passed, whatever its tag's number names by now
    rcz_tag_age #(
        .DEPTH(IN_DEPTH)
    ) u_in_age (
        .clk         (clk),
        .rst_n       (rst_n),
        .arrival_next(rx_cq_arrival_next),
        .count       (in_count[source]),
        .pop         (in_pop_ready[source]),
        .head_old    (in_old[source])
    );

    assign in_passed[source] = in_old[source] || in_head[source].aged || tag_passed(
        in_head[source].cmp.tag, rx_cq_drain_next, rx_cq_arrival_next
    );
    assign in_pop_ready[source] = in_pop_valid[source] && in_passed[source] &&
        (!held_valid_q[source] || held_take[source]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_valid_q[source] <= 1'b0;
      end else if (in_pop_ready[source]) begin
        held_valid_q[source] <= 1'b1;
      end else if (held_take[source]) begin
        held_valid_q[source] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (in_pop_ready[source]) begin
        held_qpn_q[source] <= in_head[source].cmp.qpn;
        held_q[source] <= '{
            gen: in_head[source].cmp.gen,
            receive_side: source == SourceRecv,
            wqe_idx: in_head[source].cmp.wqe_idx,
            opcode: in_head[source].cmp.opcode,
            status: in_head[source].cmp.status,
            byte_len: in_head[source].cmp.byte_len
        };
      end
    end
  end

  // Only a row reset goes through the slice; other context changes leave the rings alone
  assign cfg_reset = qpc_cq_cfg_valid && qpc_cq_cfg.kind == CFG_ROW_RESET;
  assign credit = {1'b0, out_count} + (OutCountW + 1)'(busy_s1_q) + (OutCountW + 1)'(busy_s2_q) +
      (OutCountW + 1)'(valid_a1_q) + (OutCountW + 1)'(valid_a2_q) < (OutCountW + 1)'(OUT_DEPTH);

  // Pick the row reset, else alternate between the two sources
  always_comb begin
    pick_config = 1'b0;
    pick = '0;
    if (cfg_reset) begin
      pick_config = 1'b1;
    end else if (credit) begin
      if (held_valid_q[SourceRecv] && (rr_recv_q || !held_valid_q[SourceSend])) begin
        pick[SourceRecv] = 1'b1;
      end else if (held_valid_q[SourceSend]) begin
        pick[SourceSend] = 1'b1;
      end
    end
  end

  assign op_valid  = accept_en_q && (pick_config || pick != '0);
  assign op_fire   = op_valid && op_ready;
  assign held_take = op_fire ? pick : '0;

  always_comb begin
    op_tag = '0;
    if (pick_config) begin
      op_qpn = qpc_cq_cfg.qpn;
      op_tag.config_op = 1'b1;
    end else begin
      op_qpn = '0;
      if (pick[SourceRecv]) begin
        op_qpn = held_qpn_q[SourceRecv];
        op_tag.item = held_q[SourceRecv];
      end else if (pick[SourceSend]) begin
        op_qpn = held_qpn_q[SourceSend];
        op_tag.item = held_q[SourceSend];
      end
    end
  end

  assign cq_qpc_cfg_ready = accept_en_q && (qpc_cq_cfg.kind == CFG_ROW_RESET ?
                                            pick_config && op_ready : 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_recv_q <= 1'b0;
      busy_s1_q <= 1'b0;
      busy_s2_q <= 1'b0;
    end else begin
      if (held_take != '0) begin
        rr_recv_q <= held_take[SourceSend];
      end
      busy_s1_q <= op_fire;
      busy_s2_q <= busy_s1_q;
    end
  end

  // Keep the reset attributes until the op reaches the modify stage
  always_ff @(posedge clk) begin
    if (op_fire && pick_config) begin
      cfg_gen_q <= qpc_cq_cfg.gen;
      cfg_scq_line_q <= qpc_cq_cfg.queues.scq_base[ADDR_W-1:5];
      cfg_rcq_line_q <= qpc_cq_cfg.queues.rcq_base[ADDR_W-1:5];
      cfg_sq_log_size_q <= qpc_cq_cfg.queues.sq_log_size;
      cfg_rq_log_size_q <= qpc_cq_cfg.queues.rq_log_size;
    end
  end

  rcz_qpc_slice #(
      .ROW_W (($bits(cq_row_t))),
      .NUM_QP(NUM_QP),
      .BANKS (BANKS),
      .TAG_W ($bits(cq_op_t))
  ) u_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_row   ('0),
      .init_done  (cq_qpc_init_done),
      .op_valid   (op_valid),
      .op_ready   (op_ready),
      .op_qpn     (op_qpn),
      .op_tag     (op_tag),
      .mod_valid  (mod_valid),
      .mod_qpn    (mod_qpn),
      .mod_tag    (mod_tag),
      .mod_row    (mod_row),
      .mod_write  (mod_write),
      .mod_row_new(mod_row_new)
  );

  // Place the completion in its ring: index is the count modulo the ring size, and the
  // phase bit is the inverse of the count bit just above the index.
  assign ring_count = mod_tag.item.receive_side ? mod_row.recv_count : mod_row.send_count;
  assign ring_log_size = mod_tag.item.receive_side ? mod_row.rq_log_size : mod_row.sq_log_size;
  assign ring_line = mod_tag.item.receive_side ? mod_row.rcq_line : mod_row.scq_line;
  assign ring_phase = !ring_count[ring_log_size];

  always_comb begin
    for (int bit_index = 0; bit_index < IndexW; bit_index++) begin
      ring_index[bit_index] = ring_count[bit_index] && (bit_index < int'(ring_log_size));
    end
  end

  assign mod_stale = mod_valid && !mod_tag.config_op && mod_row.gen != mod_tag.item.gen;
  assign mod_cqe   = mod_valid && !mod_tag.config_op && !mod_stale;
  assign mod_write = mod_valid && !mod_stale;

  always_comb begin
    mod_row_new = mod_row;
    if (mod_tag.config_op) begin
      mod_row_new = '{
          gen: cfg_gen_q,
          scq_line: cfg_scq_line_q,
          rcq_line: cfg_rcq_line_q,
          sq_log_size: cfg_sq_log_size_q,
          rq_log_size: cfg_rq_log_size_q,
          send_count: '0,
          recv_count: '0
      };
    end else if (mod_tag.item.receive_side) begin
      mod_row_new.recv_count = mod_row.recv_count + 1'b1;
    end else begin
      mod_row_new.send_count = mod_row.send_count + 1'b1;
    end
  end

  // Add the ring index to the base in two halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a1_q <= 1'b0;
      valid_a2_q <= 1'b0;
      stale_q <= 1'b0;
    end else begin
      valid_a1_q <= mod_cqe;
      valid_a2_q <= valid_a1_q;
      stale_q <= mod_stale;
    end
  end

  always_ff @(posedge clk) begin
    if (mod_cqe) begin
      item_a1_q  <= mod_tag.item;
      qpn_a1_q   <= mod_qpn;
      line_a1_q  <= ring_line;
      index_a1_q <= ring_index;
      phase_a1_q <= ring_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a1_q) begin
      item_a2_q <= item_a1_q;
      qpn_a2_q <= qpn_a1_q;
      line_high_a2_q <= line_a1_q[LineW-1:LowW];
      line_low_a2_q <= (LowW + 1)'(line_a1_q[LowW-1:0]) + (LowW + 1)'(index_a1_q);
      phase_a2_q <= phase_a1_q;
    end
  end

  assign line_high_sum = line_high_a2_q + (LineW - LowW)'(line_low_a2_q[LowW]);

  // A failed completion carries length 0 and the plain opcode of its queue
  always_comb begin
    out_push_data = '{
        qpn: qpn_a2_q,
        gen: item_a2_q.gen,
        addr: {line_high_sum, line_low_a2_q[LowW-1:0], 5'd0},
        wqe_idx: item_a2_q.wqe_idx,
        opcode: item_a2_q.opcode,
        status: item_a2_q.status,
        phase: phase_a2_q,
        byte_len: item_a2_q.byte_len
    };
    if (item_a2_q.status != WC_SUCCESS) begin
      out_push_data.opcode   = item_a2_q.receive_side ? CQE_OP_RECV : CQE_OP_SEND;
      out_push_data.byte_len = '0;
    end
  end

  rcz_fifo #(
      .WIDTH($bits(cq_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_a2_q),
      .push_ready(out_push_ready),
      .push_data (out_push_data),
      .pop_valid (out_pop_valid),
      .pop_ready (dma_wr_cq_req_ready),
      .pop_data  (out_head),
      .count     (out_count)
  );

  assign cq_dma_wr_req_valid = out_pop_valid;
  assign cq_dma_wr_req = '{
          kind: WR_KIND_CQE,
          qpn: out_head.qpn,
          gen: out_head.gen,
          addr: out_head.addr,
          length: pkt_len_t'(CQE_BYTES),
          source_offset: '0
      };
  assign cq_dma_wr_cqe = '{
          reserved_hi: '0,
          reserved_c: '0,
          byte_len: out_head.byte_len,
          reserved_7: '0,
          flags: {7'd0, out_head.phase},
          status: out_head.status,
          opcode: out_head.opcode,
          qpn: 16'(out_head.qpn),
          wqe_idx: out_head.wqe_idx
      };

  // Report the CQEs ahead of a row reset until the write DMA has taken them
  // The count is loaded as the reset leaves the modify stage, when every op ahead of it is an
  // address stage or an output entry, and the CQEs of any QP count.
  assign reset_mod = mod_valid && mod_tag.config_op;
  assign out_pop = out_pop_valid && dma_wr_cq_req_ready;
  assign ahead = AheadW'(valid_a1_q) + AheadW'(valid_a2_q) + AheadW'(out_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_s1_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      reset_s1_q <= op_fire && pick_config;
      if (reset_mod) begin
        ahead_q <= ahead - AheadW'(out_pop);
      end else if (out_pop && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  assign cq_qpc_cqe_busy = reset_s1_q || reset_mod || ahead_q != '0;

  // Count completions of a reset or destroyed QP
  always_comb begin
    cq_csr_count = '0;
    cq_csr_count[CNT_STALE_EVENTS] = stale_q;
  end

endmodule
