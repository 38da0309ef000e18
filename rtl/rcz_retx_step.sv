// Tracker completion step from the head of the ring

module rcz_retx_step
  import rcz_pkg::*;
  import rcz_retx_pkg::*;
#(
    parameter int WQE_INFLIGHT = WQE_INFLIGHT_DEFAULT
) (
    // The step reads only some fields of the op and of the QP state
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                                     op_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    stale,
    input  logic                                    flush_ops,
    input  logic                                    use_cover,
    input  logic                                    read_done,
    input  logic         [$clog2(WQE_INFLIGHT)-1:0] read_index,
    input  pos_t                                    live_count,
    input  logic         [        WQE_INFLIGHT-1:0] cover_s3,
    /* verilator lint_off UNUSEDSIGNAL */
    input  track_state_t                            state,
    input  track_state_t                            state_new,
    /* verilator lint_on UNUSEDSIGNAL */
    input  track_entry_t [        WQE_INFLIGHT-1:0] entries_new,
    output group_count_t                            done_count,
    output group_count_t                            done_reads,
    output cpl_group_t                              group,
    output pos_t                                    live_after,
    output logic         [$clog2(WQE_INFLIGHT)-1:0] oldest_index,
    output logic                                    drain_spawn
);

  localparam int IndexW = $clog2(WQE_INFLIGHT);

  typedef logic [IndexW-1:0] index_t;

  logic                  can_flush;
  logic   [GROUP_WQES:0] step_live;
  logic   [GROUP_WQES:0] step_ok;
  index_t                step_index  [GROUP_WQES+1];
  index_t                head_index;
  logic                  more_cover;
  logic                  more_flush;
  logic                  drain_stale;

  // In ERR a fresh drain, the flush start or a start flushes, unless a drain is still owed
  assign head_index = state.head[IndexW-1:0];
  assign can_flush = state_new.state == QPS_ERR && !state_new.flush_wait && !stale &&
      ((op_s3.kind == OP_DRAIN && op_s3.psn == state.una) ||
       (flush_ops && !state.drain_queued));

  // Acknowledged entries from the head, the oldest Read only once its last response arrived
  always_comb begin
    for (int step = 0; step <= GROUP_WQES; step++) begin
      step_index[step] = index_t'(head_index + index_t'(step));
      step_live[step] = pos_t'(step) < live_count;
      step_ok[step] = use_cover && step_live[step] &&
          ((cover_s3[step_index[step]] &&
            !(state.read_valid && step_index[step] == read_index)) ||
           (read_done && step_index[step] == read_index));
    end
  end

  // Complete an unbroken run of at most four entries
  always_comb begin
    logic run;
    done_count = '0;
    done_reads = '0;
    group = '0;
    group.qpn = op_s3.qpn;
    group.gen = state.gen;
    group.sq_log_size = state.sq_log_size;
    run = 1'b1;
    for (int step = 0; step < GROUP_WQES; step++) begin
      run = run && step_live[step] && (step_ok[step] || can_flush);
      if (run) begin
        done_count = done_count + 1'b1;
        if (entries_new[step_index[step]].opcode == RING_READ) done_reads = done_reads + 1'b1;
        group.entries[step].wqe_idx = entries_new[step_index[step]].wqe_idx;
        if (step_ok[step]) begin
          group.entries[step].status = WC_SUCCESS;
          group.entries[step].opcode = 8'(entries_new[step_index[step]].opcode);
          group.entries[step].byte_len = entries_new[step_index[step]].length;
          group.entries[step].tag = op_s3.tag;
        end else begin
          group.entries[step].status = (state_new.failed &&
                                        state_new.fail_pos == state.head + pos_t'(step)) ?
              state_new.fail_status : WC_WR_FLUSH_ERR;
          group.entries[step].tag = op_s3.flush_stamp;
        end
      end
    end
    group.count = done_count;

    // Flush hand-overs complete at once with their own status
    if (op_s3.kind == OP_START && !stale && op_s3.start_flush) begin
      group.count = op_s3.start_count;
      for (int entry = 0; entry < GROUP_WQES; entry++) begin
        group.entries[entry] = '{
            wqe_idx: op_s3.start_entries[entry].wqe_idx,
            opcode: '0,
            status: op_s3.flush_status,
            byte_len: '0,
            tag: op_s3.flush_stamp
        };
      end
    end
  end

  assign live_after = pos_t'(live_count - pos_t'(done_count));
  assign oldest_index = index_t'(head_index + index_t'(done_count));

  // Leave the rest to a drain op: more acknowledged entries, more flushes, or a newer point
  assign more_cover = done_count == group_count_t'(GROUP_WQES) && step_ok[GROUP_WQES];
  assign more_flush = can_flush && live_after != '0;
  assign drain_stale = op_s3.kind == OP_DRAIN && !stale && op_s3.psn != state.una &&
      live_after != '0;
  assign drain_spawn = (more_cover || more_flush || drain_stale) &&
      (op_s3.kind == OP_DRAIN || !state.drain_queued);

endmodule
