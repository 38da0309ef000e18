// Tracker PSN ring update and window compares

module rcz_retx_ring
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int WQE_INFLIGHT = WQE_INFLIGHT_DEFAULT,
    parameter int ROW_W = $bits(psn_state_t) + WQE_INFLIGHT * PSN_W
) (
    input  logic                    clk,
    input  logic                    psn_mod_valid,
    input  logic [       ROW_W-1:0] psn_mod_row,
    output logic                    ring_psn_mod_write,
    output logic [       ROW_W-1:0] ring_psn_mod_row_new,
    input  op_t                     op_s2,
    output op_t                     op_s3,
    output pos_t                    tail_s3,
    output pos_t                    tail_new_s3,
    output psn_t                    next_psn_s3,
    output psn_t [WQE_INFLIGHT-1:0] first_s3,
    output logic [WQE_INFLIGHT-1:0] cover_s3,
    output logic [WQE_INFLIGHT-1:0] contain_s3,
    output logic [WQE_INFLIGHT-1:0] last_s3,
    output logic [WQE_INFLIGHT-1:0] first_eq_s3,
    output logic                    below_next_s3,
    output logic                    at_next_s3
);

  localparam int Depth = WQE_INFLIGHT;
  localparam int IndexW = $clog2(Depth);

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    psn_state_t       state;
    psn_t [Depth-1:0] first;
  } psn_row_t;

  psn_row_t             row;
  psn_row_t             row_new;
  logic                 stale;
  logic                 append;
  logic                 row_write;
  index_t               newest;
  logic     [Depth-1:0] ge;
  logic     [Depth-1:0] eq;
  logic     [Depth-1:0] eq_next;
  logic                 ge_tail;
  logic                 eq_tail;
  logic                 eq_next_tail;
  logic     [Depth-1:0] covered;
  logic     [Depth-1:0] last;

  assign row = psn_row_t'(psn_mod_row);
  assign stale = op_s2.gen != row.state.gen;
  assign append = op_s2.kind == OP_START && !stale && !op_s2.start_flush &&
      !op_s2.start_rebind && !op_s2.start_fail && op_s2.start_count != '0;

  // Append started WQEs and apply commands
  always_comb begin
    row_new   = row;
    row_write = 1'b0;
    if (op_s2.kind == OP_CFG) begin
      row_write = 1'b1;
      row_new.state.state = op_s2.cfg_state;
      if (op_s2.cfg_kind == CFG_ROW_RESET) begin
        row_new.state.gen = op_s2.gen;
        row_new.state.tail = '0;
        row_new.state.next_psn = op_s2.cfg_sq_psn;
        row_new.first = '0;
      end else if (op_s2.cfg_kind == CFG_STATE && op_s2.cfg_state == QPS_RTS &&
                   row.state.state == QPS_RTR) begin
        row_new.state.next_psn = op_s2.cfg_sq_psn;
      end
    end else if (append) begin
      row_write = 1'b1;
      for (int entry = 0; entry < GROUP_WQES; entry++) begin
        if (group_count_t'(entry) < op_s2.start_count) begin
          row_new.first[index_t'(row.state.tail + pos_t'(entry))] =
              op_s2.start_entries[entry].first_psn;
        end
      end
      row_new.state.tail = row.state.tail + pos_t'(op_s2.start_count);
      row_new.state.next_psn = op_s2.start_next_psn;
    end
  end

  assign ring_psn_mod_write   = psn_mod_valid && row_write;
  assign ring_psn_mod_row_new = ROW_W'(row_new);

  // Compare every first PSN and the next PSN with the op's point
  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      ge[index] = psn_le(row.first[index], op_s2.x);
      eq[index] = row.first[index] == op_s2.x;
      eq_next[index] = row.first[index] == op_s2.x_next;
    end
    ge_tail = psn_le(row.state.next_psn, op_s2.x);
    eq_tail = row.state.next_psn == op_s2.x;
    eq_next_tail = row.state.next_psn == op_s2.x_next;
  end

  // Shift to the entry after each one, the next PSN after the newest
  assign newest = index_t'(row.state.tail - 1'b1);

  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      if (index_t'(index) == newest) begin
        covered[index] = ge_tail;
        last[index] = eq_next_tail;
      end else begin
        covered[index] = ge[(index+1)%Depth];
        last[index] = eq_next[(index+1)%Depth];
      end
    end
  end

  // Hold the results until the state slice takes the op
  always_ff @(posedge clk) begin
    if (psn_mod_valid) begin
      op_s3 <= op_s2;
      tail_s3 <= row.state.tail;
      tail_new_s3 <= row_new.state.tail;
      next_psn_s3 <= row_new.state.next_psn;
      first_s3 <= row_new.first;
      cover_s3 <= covered;
      contain_s3 <= ge & ~covered;
      last_s3 <= last;
      first_eq_s3 <= eq;
      below_next_s3 <= !ge_tail;
      at_next_s3 <= eq_tail;
    end
  end

endmodule
