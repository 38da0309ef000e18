// Pending error events and SQ drained notices

module rcz_qpc_pending
  import rcz_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT,
    parameter int NUM_ERR_PORTS = 4,
    parameter int INDEX_W = $clog2(NUM_QP)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           init_busy,
    input  logic       [NUM_ERR_PORTS-1:0] unit_qpc_err_valid,
    output logic       [NUM_ERR_PORTS-1:0] qpc_unit_err_ready,
    input  qp_err_t    [NUM_ERR_PORTS-1:0] unit_qpc_err,
    input  logic                           retx_qpc_drained_valid,
    output logic                           qpc_retx_drained_ready,
    input  qpn_t                           retx_qpc_drained_qpn,
    input  gen_t                           retx_qpc_drained_gen,
    input  logic                           engine_pend_update,
    input  logic       [      INDEX_W-1:0] engine_pend_update_qpn,
    input  logic                           engine_pend_update_allocated,
    input  logic                           engine_pend_update_closed,
    input  gen_t                           engine_pend_update_gen,
    input  logic                           engine_pend_take,
    input  logic       [      INDEX_W-1:0] engine_pend_take_qpn,
    output logic                           pend_engine_err,
    output err_cause_e                     pend_engine_cause,
    output logic                           pend_engine_drained,
    output logic                           pend_engine_next_valid,
    output logic       [      INDEX_W-1:0] pend_engine_next_qpn,
    input  logic       [      INDEX_W-1:0] engine_pend_probe_qpn,
    output logic                           pend_engine_probe_hit,
    output logic                           pend_csr_stale_event
);

  localparam int Sources = NUM_ERR_PORTS + 1;
  localparam int SourceW = $clog2(Sources);
  localparam int GroupW = 5;
  localparam int GroupBits = 1 << GroupW;
  localparam int Groups = NUM_QP / GroupBits;
  localparam int GroupIndexW = INDEX_W - GroupW;

  if (NUM_QP < 2 * GroupBits || NUM_QP % GroupBits != 0) begin : g_bad_num_qp
    $error("NUM_QP must be a multiple of 32 and at least 64");
  end

  // One row: the QP's allocation, generation and whether it is in ERR or RST, as the engine last
  // wrote them, and what waits
  typedef struct packed {
    logic allocated;
    gen_t gen;
    logic closed;
    logic err;
    err_cause_e cause;
    logic drained;
    logic drained_first;
  } pend_row_t;

  typedef enum logic [1:0] {
    OP_UPDATE,
    OP_TAKE,
    OP_ERR,
    OP_DRAINED
  } pend_op_e;

  // Source choice
  logic       [    Sources-1:0]                source_valid;
  logic                                        found_above;
  logic       [    SourceW-1:0]                port_above;
  logic       [    SourceW-1:0]                port_lowest;
  logic       [    SourceW-1:0]                source_pick;
  logic       [    SourceW-1:0]                source_last_q;
  logic       [    Sources-1:0]                source_grant;
  logic                                        insert_open;
  logic                                        insert_take;

  // Stage s0: the table read
  logic                                        op_valid_s0;
  pend_op_e                                    op_s0;
  logic       [    INDEX_W-1:0]                qpn_s0;
  gen_t                                        gen_s0;
  err_cause_e                                  cause_s0;
  logic                                        allocated_s0;
  logic                                        closed_s0;
  logic                                        bad_qpn_s0;

  // Stage s1: the decision and the table write
  logic                                        op_valid_s1_q;
  pend_op_e                                    op_s1_q;
  logic       [    INDEX_W-1:0]                qpn_s1_q;
  gen_t                                        gen_s1_q;
  err_cause_e                                  cause_s1_q;
  logic                                        allocated_s1_q;
  logic                                        closed_s1_q;
  logic                                        bad_qpn_s1_q;
  pend_row_t                                   ram_row;
  pend_row_t                                   row_seen;
  pend_row_t                                   row_new;
  logic                                        row_write;
  logic                                        row_pending;
  logic                                        row_err;
  logic                                        row_drained;
  logic                                        row_drained_first;
  logic                                        take_split;
  logic                                        row_current;
  logic                                        row_changed;
  logic                                        pending_set;
  logic                                        pending_clear;
  logic       [            1:0]                stale_count;
  logic                                        forward_valid_q;
  logic       [    INDEX_W-1:0]                forward_qpn_q;
  pend_row_t                                   forward_row_q;
  logic                                        stale_q;
  logic                                        stale_owed_q;

  // One flag per QP with something pending
  logic       [     NUM_QP-1:0]                pending_q;
  logic       [     Groups-1:0][GroupBits-1:0] pending_words;

  // Search for the next pending QP from the pointer on
  logic       [    INDEX_W-1:0]                next_from_q;
  logic       [GroupIndexW-1:0]                from_group;
  logic       [     GroupW-1:0]                from_offset;
  logic       [  GroupBits-1:0]                ahead_mask;
  logic                                        search_restart;
  logic                                        scan_valid_q;
  logic       [     Groups-1:0]                group_any_q;
  logic                                        ahead_any_q;
  logic       [     Groups-1:0]                groups_after;
  logic                                        choice_valid;
  logic       [GroupIndexW-1:0]                choice_group;
  logic                                        choice_ahead;
  logic                                        select_valid_q;
  logic       [GroupIndexW-1:0]                select_group_q;
  logic                                        select_ahead_q;
  logic                                        word_valid_q;
  logic       [GroupIndexW-1:0]                word_group_q;
  logic       [  GroupBits-1:0]                word_q;
  logic       [     GroupW-1:0]                word_lowest;
  logic                                        next_valid_q;
  logic       [    INDEX_W-1:0]                next_qpn_q;

  // Take one event a cycle, round robin after the last source served. The engine's own table
  // writes and takes come first. No event enters in the cycle an update is decided, so the next
  // cycle's stale strobe is free for the update's second discarded event.
  assign source_valid = {retx_qpc_drained_valid, unit_qpc_err_valid};

  always_comb begin
    found_above = 1'b0;
    port_above  = '0;
    port_lowest = '0;
    for (int index = Sources - 1; index >= 0; index--) begin
      if (source_valid[index]) begin
        port_lowest = SourceW'(index);
        if (SourceW'(index) > source_last_q) begin
          found_above = 1'b1;
          port_above  = SourceW'(index);
        end
      end
    end
    source_pick = found_above ? port_above : port_lowest;
  end

  assign insert_open = !init_busy && !engine_pend_update && !engine_pend_take &&
      !(op_valid_s1_q && op_s1_q == OP_UPDATE);

  always_comb begin
    source_grant = '0;
    for (int index = 0; index < Sources; index++) begin
      source_grant[index] = insert_open && source_valid[index] && source_pick == SourceW'(index);
    end
  end

  assign qpc_unit_err_ready = source_grant[NUM_ERR_PORTS-1:0];
  assign qpc_retx_drained_ready = source_grant[NUM_ERR_PORTS];
  assign insert_take = source_grant != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_last_q <= '0;
    end else if (insert_take) begin
      source_last_q <= source_pick;
    end
  end

  // Choose the op of this cycle and read its row
  always_comb begin
    op_valid_s0 = 1'b1;
    op_s0 = OP_ERR;
    qpn_s0 = '0;
    gen_s0 = '0;
    cause_s0 = unit_qpc_err[0].cause;
    allocated_s0 = 1'b0;
    closed_s0 = 1'b0;
    bad_qpn_s0 = 1'b0;
    if (engine_pend_update) begin
      op_s0 = OP_UPDATE;
      qpn_s0 = engine_pend_update_qpn;
      gen_s0 = engine_pend_update_gen;
      allocated_s0 = engine_pend_update_allocated;
      closed_s0 = engine_pend_update_closed;
    end else if (engine_pend_take) begin
      op_s0  = OP_TAKE;
      qpn_s0 = engine_pend_take_qpn;
    end else if (insert_take && source_pick == SourceW'(NUM_ERR_PORTS)) begin
      op_s0 = OP_DRAINED;
      qpn_s0 = retx_qpc_drained_qpn[INDEX_W-1:0];
      gen_s0 = retx_qpc_drained_gen;
      bad_qpn_s0 = int'(retx_qpc_drained_qpn) >= NUM_QP;
    end else if (insert_take) begin
      for (int index = 0; index < NUM_ERR_PORTS; index++) begin
        if (source_pick == SourceW'(index)) begin
          qpn_s0 = unit_qpc_err[index].qpn[INDEX_W-1:0];
          gen_s0 = unit_qpc_err[index].gen;
          cause_s0 = unit_qpc_err[index].cause;
          bad_qpn_s0 = int'(unit_qpc_err[index].qpn) >= NUM_QP;
        end
      end
    end else begin
      op_valid_s0 = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1_q <= 1'b0;
      op_s1_q <= OP_ERR;
    end else begin
      op_valid_s1_q <= op_valid_s0;
      op_s1_q <= op_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s0) begin
      qpn_s1_q <= qpn_s0;
      gen_s1_q <= gen_s0;
      cause_s1_q <= cause_s0;
      allocated_s1_q <= allocated_s0;
      closed_s1_q <= closed_s0;
      bad_qpn_s1_q <= bad_qpn_s0;
    end
  end

  rcz_ram_1r1w #(
      .WIDTH($bits(pend_row_t)),
      .DEPTH(NUM_QP)
  ) u_row_ram (
      .clk    (clk),
      .rd_en  (op_valid_s0),
      .rd_addr(qpn_s0),
      .rd_data(ram_row),
      .wr_en  (row_write),
      .wr_addr(qpn_s1_q),
      .wr_data(row_new)
  );

  // The read missed a write made in its own cycle, so take that row from the register
  assign row_seen = (forward_valid_q && forward_qpn_q == qpn_s1_q) ? forward_row_q : ram_row;
  assign row_pending = pending_q[qpn_s1_q];
  assign row_err = row_pending && row_seen.err;
  assign row_drained = row_pending && row_seen.drained;
  assign row_drained_first = row_drained && row_seen.drained_first;
  assign row_current = row_seen.allocated && row_seen.gen == gen_s1_q && !bad_qpn_s1_q;
  assign row_changed = row_seen.allocated != allocated_s1_q || row_seen.gen != gen_s1_q;

  // Decide the op. An event of the current generation joins the row, and the first error
  // keeps its cause. A new generation or a free QP discards what waits. An error of a QP in ERR
  // or RST is dropped, so a stream of them cannot keep a command of the QP waiting. A take hands
  // over a drained notice that came before the error alone and leaves the error pending, so the
  // two apply in the order they came.
  assign take_split = row_err && row_drained_first;

  always_comb begin
    row_new = row_seen;
    row_new.err = row_err;
    row_new.drained = row_drained;
    row_new.drained_first = row_drained_first;
    row_write = 1'b0;
    pending_set = 1'b0;
    pending_clear = 1'b0;
    stale_count = '0;
    if (op_valid_s1_q) begin
      case (op_s1_q)
        OP_UPDATE: begin
          row_new.allocated = allocated_s1_q;
          row_new.closed = closed_s1_q;
          row_new.gen = gen_s1_q;
          row_write = 1'b1;
          if (row_changed) begin
            row_new.err = 1'b0;
            row_new.drained = 1'b0;
            row_new.drained_first = 1'b0;
            pending_clear = 1'b1;
            stale_count = 2'(row_err) + 2'(row_drained);
          end
        end
        OP_TAKE: begin
          if (take_split) begin
            row_new.drained = 1'b0;
            row_new.drained_first = 1'b0;
            row_write = 1'b1;
          end else begin
            pending_clear = 1'b1;
          end
        end
        OP_ERR: begin
          if (!row_current) begin
            stale_count = 2'd1;
          end else if (!row_seen.closed) begin
            row_new.err = 1'b1;
            if (!row_err) row_new.cause = cause_s1_q;
            row_write   = 1'b1;
            pending_set = 1'b1;
          end
        end
        default: begin
          if (!row_current) begin
            stale_count = 2'd1;
          end else begin
            row_new.drained = 1'b1;
            if (!row_drained) row_new.drained_first = !row_err;
            row_write   = 1'b1;
            pending_set = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= row_write;
    end
  end

  always_ff @(posedge clk) begin
    if (row_write) begin
      forward_qpn_q <= qpn_s1_q;
      forward_row_q <= row_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (pending_set) begin
      pending_q[qpn_s1_q] <= 1'b1;
    end else if (pending_clear) begin
      pending_q[qpn_s1_q] <= 1'b0;
    end
  end

  // Hand the taken row to the engine in the cycle after the take
  assign pend_engine_err = row_err && !take_split;
  assign pend_engine_cause = row_seen.cause;
  assign pend_engine_drained = row_drained;

  // Tell the engine whether a command's QP has an event waiting
  assign pend_engine_probe_hit = pending_q[engine_pend_probe_qpn];

  // Count discarded events, the second of an update in the cycle after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
      stale_owed_q <= 1'b0;
    end else begin
      stale_q <= stale_count != '0 || stale_owed_q;
      stale_owed_q <= stale_count == 2'd2;
    end
  end

  assign pend_csr_stale_event = stale_q;

  // Find the next pending QP in four steps: any flag per group of 32, the group, its word, the
  // lowest flag. The search starts after the QP taken last, so every pending QP is taken within
  // one round of the pointer. A take restarts it.
  assign pending_words = pending_q;
  assign from_group = next_from_q[INDEX_W-1:GroupW];
  assign from_offset = next_from_q[GroupW-1:0];
  assign ahead_mask = {GroupBits{1'b1}} << from_offset;
  assign search_restart = engine_pend_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_from_q <= '0;
    end else if (engine_pend_take && next_valid_q && engine_pend_take_qpn == next_qpn_q) begin
      next_from_q <= next_qpn_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < Groups; group++) begin
      group_any_q[group] <= pending_words[group] != '0;
    end
    ahead_any_q <= (pending_words[from_group] & ahead_mask) != '0;
  end

  // Pick the pointer's group if it has a flag ahead, else the first group after it, else wrap
  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      groups_after[group] = group_any_q[group] && GroupIndexW'(group) > from_group;
    end
    choice_valid = 1'b1;
    choice_ahead = 1'b0;
    choice_group = from_group;
    if (ahead_any_q) begin
      choice_ahead = 1'b1;
    end else if (groups_after != '0) begin
      for (int group = Groups - 1; group >= 0; group--) begin
        if (groups_after[group]) choice_group = GroupIndexW'(group);
      end
    end else if (group_any_q != '0) begin
      for (int group = Groups - 1; group >= 0; group--) begin
        if (group_any_q[group]) choice_group = GroupIndexW'(group);
      end
    end else begin
      choice_valid = 1'b0;
    end
  end

  always_comb begin
    word_lowest = '0;
    for (int position = GroupBits - 1; position >= 0; position--) begin
      if (word_q[position]) word_lowest = GroupW'(position);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_q   <= 1'b0;
      select_valid_q <= 1'b0;
      word_valid_q   <= 1'b0;
      next_valid_q   <= 1'b0;
    end else if (search_restart) begin
      scan_valid_q   <= 1'b0;
      select_valid_q <= 1'b0;
      word_valid_q   <= 1'b0;
      next_valid_q   <= 1'b0;
    end else begin
      scan_valid_q   <= 1'b1;
      select_valid_q <= scan_valid_q && choice_valid;
      word_valid_q   <= select_valid_q;
      next_valid_q   <= word_valid_q && word_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    select_group_q <= choice_group;
    select_ahead_q <= choice_ahead;
    word_group_q <= select_group_q;
    word_q <= pending_words[select_group_q] & (select_ahead_q ? ahead_mask : {GroupBits{1'b1}});
    next_qpn_q <= {word_group_q, word_lowest};
  end

  assign pend_engine_next_valid = next_valid_q;
  assign pend_engine_next_qpn   = next_qpn_q;

endmodule
