// Send scheduler SQ slice modify logic

module rcz_sq_modify
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
#(
    parameter int WQE_INFLIGHT = 16
) (
    input  logic                                mod_valid,
    input  sq_op_t                              mod_op,
    input  sq_row_t                             mod_row,
    output logic                                mod_write,
    output sq_row_t                             mod_row_new,
    // The flush tag and the attributes other units keep are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  qp_cfg_t                             qpc_sched_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output slot_t                               modify_pool_lookup_slot,
    input  slot_state_e                         pool_modify_lookup_state,
    output slot_t                               modify_pool_link_lookup,
    input  slot_t                               pool_modify_link,
    output slot_t                               modify_pool_send_lookup,
    input  slot_t                               pool_modify_send_link,
    input  logic               [  RING_PTR_W:0] pool_modify_ring_count,
    input  slot_t              [RING_SLOTS-1:0] pool_modify_ring_slots,
    input  logic                                fetch_modify_entry_free,
    input  logic                                fetch_modify_held,
    output logic                                modify_fetch_release_valid,
    output logic                                modify_fetch_free_valid,
    output fetch_tag_t                          modify_fetch_free_tag,
    input  logic                                sched_modify_in_emitter,
    input  logic                                sched_modify_emit_holds,
    input  wqe_idx_t                            sched_modify_emit_started_end,
    input  logic                                sched_modify_cfg_waiting,
    input  logic                                sched_modify_load_in_flight,
    input  logic                                sched_modify_visit_empty,
    input  logic                                sched_modify_slot_waiters,
    input  give_back_tick_t                     sched_modify_tick,
    input  logic                                emit_modify_load_free,
    output logic                                modify_active_push,
    output logic                                modify_visit_push,
    output logic                                modify_rewind_push,
    output logic                                modify_slot_wait_push,
    output logic                                modify_give_back_push,
    output logic                                modify_emit_fetch_valid,
    output logic                                modify_emit_load_valid,
    output visit_load_t                         modify_emit_load,
    output logic                                modify_pool_take_valid,
    output batch_count_t                        modify_pool_take_count,
    output logic                                modify_pool_link_valid,
    output slot_t                               modify_pool_link_slot,
    output slot_t                               modify_pool_link_next,
    output logic                                modify_fetch_issue_valid,
    output fetch_issue_t                        modify_fetch_issue,
    output logic                                modify_walk_push_valid,
    output walk_pair_t                          modify_walk_push,
    output logic                                modify_flush_push_valid,
    output flush_job_t                          modify_flush_push,
    input  logic                                flush_modify_request_free,
    output logic                                modify_flush_request_valid,
    output give_back_request_t                  modify_flush_request,
    output logic                                modify_handover_push,
    output logic                                modify_epoch_valid,
    output epoch_t                              modify_epoch,
    output logic                                modify_row_reset,
    output logic                                modify_event_push,
    output logic                                modify_err_push,
    output qp_err_t                             modify_err,
    output logic                                modify_emit_abort_valid,
    output logic                                modify_cfg_done,
    output logic                                modify_stale
);

  // Op payloads. The QPN travels in the op itself. The completed count, packet offset and idle
  // flag of progress are not needed, because the row and the segmenter's walk give them.
  /* verilator lint_off UNUSEDSIGNAL */
  doorbell_t doorbell;
  progress_t progress;
  rewind_t rewind;
  /* verilator lint_on UNUSEDSIGNAL */
  visit_wb_t wb;
  slot_t walk_next;
  wake_e wake_reason;
  wake_op_t wake_op;
  logic load_rewind;
  gen_t flushed_gen;
  logic rewind_applies;
  logic rewind_passed;
  wqe_idx_t rewind_base;

  sq_row_t row;
  row_walk_t rw;
  walk_job_t walk_first;
  walk_job_t walk_second;
  logic wake_push;
  logic give_back_push;
  logic give_back_request;
  logic handover_push;
  logic give_back_applies;
  logic give_back_others;

  // Fetch decision of a visit
  wqe_idx_t fetchable;
  wqe_idx_t ring_index;
  wqe_idx_t batch;
  chain_t chain;
  logic fetch_go;
  logic fetch_more;
  logic send_fetched;
  logic send_ready;
  logic send_before_fetch;
  logic send_before_batch;

  assign doorbell = doorbell_t'(mod_op.data[$bits(doorbell_t)-1:0]);
  assign progress = progress_t'(mod_op.data[$bits(progress_t)-1:0]);
  assign rewind = rewind_t'(mod_op.data[$bits(rewind_t)-1:0]);
  assign wb = visit_wb_t'(mod_op.data[$bits(visit_wb_t)-1:0]);
  assign walk_next = slot_t'(mod_op.data[SLOT_W-1:0]);
  assign wake_op = wake_op_t'(mod_op.data[$bits(wake_op_t)-1:0]);
  assign wake_reason = wake_op.reason;
  assign load_rewind = mod_op.data[0];
  assign give_back_others = mod_op.data[0];
  assign flushed_gen = gen_t'(mod_op.data[GEN_W-1:0]);

  // Take a rewind that progress overtook only for its release, because the tracker has unbound
  // its entries
  assign rewind_passed = psn_lt(psn_t'(rewind.psn), mod_row.una);
  assign rewind_applies = !rewind_passed || (rewind.release_slots && epoch_current(
      rewind.bind_epoch, mod_row.bind_epoch
  ));

  // Restart an overtaken release at the oldest unacknowledged PSN. Its own WQE may have
  // completed and given back its slot, so it must not be fetched again.
  assign rewind_base = rewind_passed ? mod_row.oldest_incomplete : rewind.wqe_idx;

  // The slot passed last, whose link leads to the send slot
  assign modify_pool_link_lookup = wb.prev_slot;

  // The send slot, whose link leads to the first WQE a give-back returns. It has a port of its
  // own, so the row's late send slot stays off the write-back's link.
  assign modify_pool_send_lookup = mod_row.send_slot;

  // The send slot whose state decides a fetch wait
  assign modify_pool_lookup_slot = (mod_op.kind == OPK_WRITEBACK) ? wb.send_slot :
      mod_row.send_slot;

  // Fetch decision of a visit or slot wake
  rcz_sq_plan u_plan (
      .mod_row                      (mod_row),
      .pool_modify_ring_count       (pool_modify_ring_count),
      .pool_modify_ring_slots       (pool_modify_ring_slots),
      .fetch_modify_entry_free      (fetch_modify_entry_free),
      .fetch_modify_held            (fetch_modify_held),
      .sched_modify_slot_waiters    (sched_modify_slot_waiters),
      .sched_modify_emit_holds      (sched_modify_emit_holds),
      .sched_modify_emit_started_end(sched_modify_emit_started_end),
      .plan_modify_batch            (batch),
      .plan_modify_fetchable        (fetchable),
      .plan_modify_fetch_more       (fetch_more),
      .plan_modify_ring_index       (ring_index),
      .plan_modify_send_before      (send_before_batch),
      .plan_modify_chain            (chain)
  );

  // Compare the send WQE with the fetch index before the late batch is known
  assign send_before_fetch = idx_before(mod_row.send_wqe, mod_row.fetch_idx);

  function automatic sq_row_t with_chain(input sq_row_t r, input chain_t c);
    sq_row_t result;
    result = r;
    result.head_slot = c.head_slot;
    result.head_known = c.head_known;
    result.tail_slot = c.tail_slot;
    result.send_slot = c.send_slot;
    result.send_slot_valid = c.send_slot_valid;
    result.prev_slot = c.prev_slot;
    result.fetch_idx = c.fetch_idx;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Apply the op
  // ---------------------------------------------------------------------------

  always_comb begin
    row = mod_row;
    rw = '0;
    mod_write = 1'b0;
    walk_first = '0;
    walk_second = '0;
    wake_push = 1'b0;
    give_back_push = 1'b0;
    give_back_request = 1'b0;
    handover_push = 1'b0;
    give_back_applies = 1'b0;
    fetch_go = 1'b0;
    send_fetched = 1'b0;
    send_ready = 1'b0;

    modify_active_push = 1'b0;
    modify_visit_push = 1'b0;
    modify_rewind_push = 1'b0;
    modify_slot_wait_push = 1'b0;
    modify_emit_load_valid = 1'b0;
    modify_emit_load = '0;
    modify_emit_fetch_valid = 1'b0;
    modify_pool_take_valid = 1'b0;
    modify_pool_take_count = '0;
    modify_pool_link_valid = 1'b0;
    modify_pool_link_slot = '0;
    modify_pool_link_next = '0;
    modify_fetch_issue_valid = 1'b0;
    modify_fetch_issue = '0;
    modify_flush_push_valid = 1'b0;
    modify_flush_push = '0;
    modify_epoch_valid = 1'b0;
    modify_row_reset = 1'b0;
    modify_event_push = 1'b0;
    modify_err_push = 1'b0;
    modify_err = '0;
    modify_emit_abort_valid = 1'b0;
    modify_cfg_done = 1'b0;
    modify_stale = 1'b0;
    modify_fetch_release_valid = 1'b0;
    modify_fetch_free_valid = 1'b0;
    modify_fetch_free_tag = wake_op.tag;

    if (mod_valid) begin
      case (mod_op.kind)

        // Command broadcast, held on its port until applied here
        OPK_CFG: begin
          mod_write = 1'b1;
          modify_cfg_done = 1'b1;
          modify_emit_abort_valid = 1'b1;
          case (qpc_sched_cfg.kind)
            CFG_ROW_RESET: begin
              modify_fetch_release_valid = 1'b1;
              rw = release_chain(row, mod_op.qpn, '0);
              row = rw.row;
              walk_first = rw.job;
              row.gen = qpc_sched_cfg.gen;
              row.state = qpc_sched_cfg.state;
              row.pmtu = qpc_sched_cfg.attr.pmtu;
              row.max_rd_atomic = qpc_sched_cfg.attr.max_rd_atomic;
              row.sq_base = qpc_sched_cfg.queues.sq_base[ADDR_W-1:7];
              row.sq_log_size = qpc_sched_cfg.queues.sq_log_size;
              row.pi = '0;
              row.send_wqe = '0;
              row.send_offset = '0;
              row.next_psn = psn_t'(qpc_sched_cfg.attr.sq_psn);
              row.psn_high = psn_t'(qpc_sched_cfg.attr.sq_psn);
              row.una = psn_t'(qpc_sched_cfg.attr.sq_psn);
              row.una_offset = '0;
              row.started_end = '0;
              row.ssn = msn_t'(1);
              row.reads_started = '0;
              row.reads_completed = '0;
              row.retx_last = 1'b0;
              row.rebind_valid = 1'b0;
              row.oldest_incomplete = '0;
              row.lsn = '0;
              row.rnr_wait = 1'b0;
              row.park = PARK_NONE;
              row.give_back_marked = 1'b0;
              row.given_back = 1'b0;
              row.err_valid = 1'b0;
              row.err_reported = 1'b0;
              row.fetch_err_valid = 1'b0;
              row.fetch_err_started_valid = 1'b0;
              row.flush_done = 1'b0;
              row.handover_due = 1'b0;
              row.epoch = row.epoch + 1'b1;
              row.bind_epoch = '0;
              modify_epoch_valid = 1'b1;
              modify_row_reset = 1'b1;
            end
            CFG_ATTR: begin
              row.pmtu = qpc_sched_cfg.attr.pmtu;
              row.max_rd_atomic = qpc_sched_cfg.attr.max_rd_atomic;
              if (row.state == QPS_RST || row.state == QPS_INIT || row.state == QPS_RTR) begin
                row.next_psn = psn_t'(qpc_sched_cfg.attr.sq_psn);
                row.psn_high = psn_t'(qpc_sched_cfg.attr.sq_psn);
                row.una = psn_t'(qpc_sched_cfg.attr.sq_psn);
              end
            end
            default: begin
              if ((qpc_sched_cfg.state == QPS_ERR || qpc_sched_cfg.state == QPS_RST) &&
                  qpc_sched_cfg.state != row.state) begin
                modify_fetch_release_valid = 1'b1;
                rw = release_chain(row, mod_op.qpn, row.fetch_idx);
                row = rw.row;
                walk_first = rw.job;
                row.epoch = row.epoch + 1'b1;
                modify_epoch_valid = 1'b1;
              end
              // A ring-flushed report that came first makes the hand-over due now. It waits on
              // the hand-over list for room in the flush unit, so the change never waits.
              if (qpc_sched_cfg.state == QPS_ERR && row.state != QPS_ERR && row.flush_done) begin
                row.handover_due = 1'b1;
                if (!row.handover_wait) begin
                  row.handover_wait = 1'b1;
                  handover_push = 1'b1;
                end
              end
              row.state = qpc_sched_cfg.state;
              if (wakes(row, pool_modify_lookup_state, WQE_INFLIGHT)) begin
                row.sched = 1'b1;
                row.park  = PARK_NONE;
                wake_push = 1'b1;
              end
            end
          endcase
        end

        OPK_DOORBELL: begin
          if (row.state == QPS_RTS || row.state == QPS_SQD) begin
            mod_write = 1'b1;
            row.pi = doorbell.producer_index;
            if (wakes(row, pool_modify_lookup_state, WQE_INFLIGHT)) begin
              row.sched = 1'b1;
              row.park  = PARK_NONE;
              wake_push = 1'b1;
            end
          end else begin
            modify_event_push = 1'b1;
          end
        end

        OPK_PROGRESS: begin
          if (progress.gen != row.gen) begin
            modify_stale = 1'b1;
          end else begin
            mod_write = 1'b1;
            row.give_back_marked = 1'b0;
            row.una = psn_t'(progress.oldest_unacked_psn);
            row.una_offset = psn_t'(progress.oldest_packet_offset);
            row.oldest_incomplete = progress.oldest_incomplete;
            row.reads_completed = row.reads_completed + reads_t'(progress.completed_reads);
            row.lsn = progress.lsn;
            // Drop a kept read error once its WQE completed, so it cannot match after a wrap
            if (mod_row.fetch_err_valid && idx_before(
                    mod_row.fetch_err_wqe, progress.oldest_incomplete
                )) begin
              row.fetch_err_valid = 1'b0;
            end
            if (mod_row.fetch_err_started_valid && idx_before(
                    mod_row.fetch_err_started_wqe, progress.oldest_incomplete
                )) begin
              row.fetch_err_started_valid = 1'b0;
            end
            // Go on past a started WQE read in error that an ACK completed before the tracker
            // took its failure
            if (row.err_valid && idx_before(row.err_wqe, progress.oldest_incomplete) &&
                (row.state == QPS_RTS || row.state == QPS_SQD)) begin
              row.err_valid = 1'b0;
            end
            // Entering RNR wait gives back every slot and stops the segmenter
            if (progress.rnr_wait && !row.rnr_wait) begin
              modify_fetch_release_valid = 1'b1;
              rw = release_chain(row, mod_op.qpn, row.oldest_incomplete);
              row = rw.row;
              walk_first = rw.job;
              row.rebind_valid = 1'b1;
              row.rebind_next = row.oldest_incomplete;
              row.rebind_end = row.started_end;
              if (epoch_current(progress.bind_epoch, row.bind_epoch)) begin
                row.bind_epoch = progress.bind_epoch;
              end
              row.epoch = row.epoch + 1'b1;
              modify_epoch_valid = 1'b1;
              modify_emit_abort_valid = 1'b1;
            end
            row.rnr_wait = progress.rnr_wait;
            if (!sched_modify_in_emitter && skip_due(row)) begin
              modify_fetch_release_valid = 1'b1;
              rw = skip_completed(row, mod_op.qpn);
            end else begin
              rw = free_completed(row, mod_op.qpn);
            end
            row = rw.row;
            walk_second = rw.job;
            if (wakes(row, pool_modify_lookup_state, WQE_INFLIGHT)) begin
              row.sched = 1'b1;
              row.park  = PARK_NONE;
              wake_push = 1'b1;
            end
          end
        end

        OPK_REWIND: begin
          if (rewind.gen != row.gen) begin
            modify_stale = 1'b1;
          end else begin
            // Stamp later starts with the rewind's bind epoch, also when progress overtook it
            mod_write = 1'b1;
            if (epoch_current(rewind.bind_epoch, row.bind_epoch)) begin
              row.bind_epoch = rewind.bind_epoch;
            end
          end
          // The tracker has unbound every entry: give back the chain of a QP still parked for
          // its peer, and leave one that went on with its slots
          give_back_applies = rewind.gen == row.gen && rewind.give_back && rewind.release_slots &&
              (row.state == QPS_RTS || row.state == QPS_SQD) && !row.rnr_wait &&
              !row.err_valid && peer_wait(row) && !sched_modify_in_emitter &&
              epoch_current(rewind.bind_epoch, mod_row.bind_epoch);
          if (give_back_applies) begin
            modify_fetch_release_valid = 1'b1;
            rw = give_back_all(row, mod_op.qpn);
            row = rw.row;
            walk_first = rw.job;
          end
          if (rewind.gen == row.gen && !rewind.give_back) begin
            row.give_back_marked = 1'b0;
          end
          if (rewind.gen == row.gen && !rewind.give_back &&
              (row.state == QPS_RTS || row.state == QPS_SQD) && rewind_applies) begin
            row.epoch = row.epoch + 1'b1;
            modify_epoch_valid = 1'b1;
            modify_emit_abort_valid = 1'b1;
            // The tracker asks for a release on a timeout or RNR rewind and on one into a WQE
            // it has not bound again; the WQEs from there on are fetched anew
            if (rewind.release_slots) begin
              modify_fetch_release_valid = 1'b1;
              rw = release_chain(row, mod_op.qpn, rewind_base);
              row = rw.row;
              walk_first = rw.job;
              if (idx_before(
                      row.started_end, sched_modify_emit_started_end
                  ) && sched_modify_emit_holds) begin
                row.rebind_end = sched_modify_emit_started_end;
              end else begin
                row.rebind_end = row.started_end;
              end
              row.rebind_valid = 1'b1;
              row.rebind_next  = rewind_base;
            end else begin
              row.send_slot = rewind.slot;
              row.send_slot_valid = 1'b1;
            end
            if (rewind_passed) begin
              row.send_wqe = mod_row.oldest_incomplete;
              row.send_offset = mod_row.una_offset;
              row.next_psn = mod_row.una;
            end else begin
              row.send_wqe = rewind.wqe_idx;
              row.send_offset = psn_t'(rewind.packet_offset);
              row.next_psn = psn_t'(rewind.psn);
            end
            row.park = PARK_NONE;
            row.given_back = 1'b0;
            if (rewind.reason == REWIND_RNR) begin
              row.rnr_wait = 1'b0;
            end
            if (!row.send_slot_valid) begin
              if (wakes(row, SLOT_FETCHING, WQE_INFLIGHT)) begin
                row.sched = 1'b1;
                row.park  = PARK_NONE;
                wake_push = 1'b1;
              end
            end else if (!row.rewind_queued) begin
              row.rewind_queued  = 1'b1;
              modify_rewind_push = 1'b1;
            end
          end
        end

        OPK_FLUSHED: begin
          if (flushed_gen != row.gen) begin
            modify_stale = 1'b1;
          end else if (!row.flush_done) begin
            mod_write = 1'b1;
            row.flush_done = 1'b1;
            if (row.state == QPS_ERR) begin
              row.handover_due = 1'b1;
              if (!row.handover_wait) begin
                row.handover_wait = 1'b1;
                handover_push = 1'b1;
              end
            end
          end
        end

        OPK_WAKE: begin
          mod_write = 1'b1;
          // The fetch entry of a batch read in error is held until its error is in the row
          modify_fetch_free_valid = wake_reason == WAKE_FETCH && wake_op.error.valid;
          // Remember the first WQE read in error, as its slot may be given back and fetched
          // again. A started WQE, which an ACK can still complete, has a record of its own, so
          // an unstarted one behind it is not lost.
          if (wake_reason == WAKE_FETCH && wake_op.error.started &&
              wake_op.error.gen == row.gen && !idx_before(
                  wake_op.error.started_wqe, row.oldest_incomplete
              ) && (!row.fetch_err_started_valid || idx_before(
                  wake_op.error.started_wqe, row.fetch_err_started_wqe
              ))) begin
            row.fetch_err_started_valid = 1'b1;
            row.fetch_err_started_wqe   = wake_op.error.started_wqe;
          end
          if (wake_reason == WAKE_FETCH && wake_op.error.unstarted &&
              wake_op.error.gen == row.gen && !idx_before(
                  wake_op.error.unstarted_wqe, row.oldest_incomplete
              ) && (!row.fetch_err_valid || idx_before(
                  wake_op.error.unstarted_wqe, row.fetch_err_wqe
              ))) begin
            row.fetch_err_valid = 1'b1;
            row.fetch_err_wqe   = wake_op.error.unstarted_wqe;
          end
          // A slot wake fetches for the QP, also while the segmenter sends from it, and keeps
          // its place on the slot-wait list while more can be fetched. A QP that gave back all
          // its slots fetches nothing and leaves the list until woken.
          if (wake_reason == WAKE_SLOT && !row.given_back) begin
            row.slot_wait = 1'b0;
            if (batch != '0 && may_send(
                    row
                ) && !skip_due(
                    row
                ) && (!sched_modify_in_emitter || row.send_slot_valid)) begin
              fetch_go = 1'b1;
              row = with_chain(row, chain);
            end
            if ((fetch_more || (fetchable > batch && sched_modify_emit_holds)) && may_send(
                    row
                )) begin
              row.slot_wait = 1'b1;
              modify_slot_wait_push = 1'b1;
            end
            // A QP parked for its peer that fetched ahead must be found again to give back
            if (fetch_go && peer_park(mod_row.park) && !mod_row.sched && !row.give_back_wait) begin
              row.give_back_wait = 1'b1;
              give_back_push = 1'b1;
            end
            if (row.park == PARK_SLOT) begin
              row.park = (row.send_slot_valid &&
                          (fetch_go ? send_before_batch : send_before_fetch)) ?
                  PARK_FETCH : PARK_NONE;
            end
          end else if (wake_reason == WAKE_SLOT) begin
            row.slot_wait = 1'b0;
          end
          // Give the wake the plan's compare of the send WQE with the fetch index after a
          // fetch, rather than a compare behind the fetch index's add
          if (wakes_at(
                  row,
                  pool_modify_lookup_state,
                  WQE_INFLIGHT,
                  fetch_go ? send_before_batch : send_before_fetch
              )) begin
            row.sched = 1'b1;
            row.park  = PARK_NONE;
            wake_push = 1'b1;
          end
        end

        OPK_WALK_DONE: begin
          mod_write = 1'b1;
          row.walk_busy = 1'b0;
          if (!row.head_known) begin
            row.head_slot  = walk_next;
            row.head_known = 1'b1;
          end
          if (row.release_pending) begin
            walk_first = '{
                valid: 1'b1,
                report: 1'b1,
                qpn: mod_op.qpn,
                start: row.release_slot_known ? row.release_slot : walk_next,
                count: row.release_count
            };
            row.walk_busy = 1'b1;
            row.release_pending = 1'b0;
          end else begin
            if (!sched_modify_in_emitter && skip_due(row)) begin
              modify_fetch_release_valid = 1'b1;
              rw = skip_completed(row, mod_op.qpn);
            end else begin
              rw = free_completed(row, mod_op.qpn);
            end
            row = rw.row;
            walk_first = rw.job;
          end
          if (wakes(row, pool_modify_lookup_state, WQE_INFLIGHT)) begin
            row.sched = 1'b1;
            row.park  = PARK_NONE;
            wake_push = 1'b1;
          end
        end

        OPK_VISIT: begin
          mod_write = 1'b1;
          if (!may_send(row) || !has_work(row)) begin
            row.sched = 1'b0;
            row.park  = PARK_NONE;
            // List an idle QP that holds started WQEs
            if (idle_holds(row) && !row.give_back_wait) begin
              row.give_back_wait = 1'b1;
              give_back_push = 1'b1;
            end
          end else if (sched_modify_cfg_waiting ||
                       (sched_modify_in_emitter && !row.send_slot_valid)) begin
            modify_active_push = 1'b1;
          end else if (!sched_modify_in_emitter && skip_due(row)) begin
            // Skip what completed before fetching, and visit again
            modify_fetch_release_valid = 1'b1;
            rw = skip_completed(row, mod_op.qpn);
            row = rw.row;
            walk_first = rw.job;
            modify_active_push = 1'b1;
          end else begin
            // Fetch the next batch into the prefetch ring's slots
            if (batch != '0 && !skip_due(row)) begin
              fetch_go = 1'b1;
              row = with_chain(row, chain);
            end

            // Send now, fetch more, wait for the fetch, or wait for slots
            send_fetched = row.send_slot_valid &&
                (fetch_go ? send_before_batch : send_before_fetch);
            send_ready = send_fetched && !(fetch_go && !mod_row.send_slot_valid) &&
                (pool_modify_lookup_state == SLOT_FILLED);
            if (sched_modify_in_emitter) begin
              modify_active_push = 1'b1;
            end else if (send_ready && row.send_wqe == row.started_end &&
                wqe_idx_t'(row.started_end - row.oldest_incomplete) >= wqe_idx_t'(WQE_INFLIGHT)) begin
              row.sched = 1'b0;
              row.park  = PARK_RING;
              if (!row.give_back_wait) begin
                row.give_back_wait = 1'b1;
                give_back_push = 1'b1;
              end
            end else if (send_ready && window_used(
                    row.next_psn, row.una
                ) >= psn_t'(WINDOW_PKTS)) begin
              row.sched = 1'b0;
              row.park  = PARK_WINDOW;
              if (!row.give_back_wait) begin
                row.give_back_wait = 1'b1;
                give_back_push = 1'b1;
              end
            end else if (send_ready) begin
              // Load at once, or queue in the place kept for the op when it issued
              if (emit_modify_load_free && !sched_modify_load_in_flight &&
                  sched_modify_visit_empty) begin
                modify_emit_load_valid = 1'b1;
              end else begin
                modify_visit_push = 1'b1;
              end
              // Keep fetching ahead through the slot-wait list while the QP sends; room for more
              // opens as the segmenter starts WQEs
              if (fetchable > batch && !row.slot_wait) begin
                row.slot_wait = 1'b1;
                modify_slot_wait_push = 1'b1;
              end
            end else if (send_fetched && batch != '0 && fetch_more) begin
              // Fetch further ahead on the next visit while this batch is on its way
              modify_active_push = 1'b1;
            end else if (send_fetched && !fetch_more) begin
              row.sched = 1'b0;
              row.park  = PARK_FETCH;
            end else begin
              // Wait for slots: for the next WQE, or to fetch further ahead of one on its way
              row.sched = 1'b0;
              row.park  = PARK_SLOT;
              if (!row.slot_wait) begin
                row.slot_wait = 1'b1;
                modify_slot_wait_push = 1'b1;
              end
            end
          end
        end

        // Another QP waits for slots: a QP still parked for its peer gives back what it fetched
        // ahead and is listed again, and once its mark has aged it gives back every slot. When
        // the QP itself is the only one waiting it only goes to the tail of the list.
        OPK_GIVE_BACK: begin
          mod_write = 1'b1;
          row.give_back_wait = 1'b0;
          if (peer_wait(row) && !sched_modify_in_emitter && !row.given_back) begin
            if (!give_back_others) begin
              row.give_back_wait = 1'b1;
              give_back_push = 1'b1;
            end else if (!row.give_back_marked) begin
              rw = give_back_unstarted(row, mod_op.qpn, pool_modify_send_link);
              row = rw.row;
              walk_second = rw.job;
              modify_fetch_release_valid = rw.job.valid;
              row.give_back_marked = 1'b1;
              row.give_back_stamp = sched_modify_tick;
              row.give_back_wait = 1'b1;
              give_back_push = 1'b1;
            end else if (!give_back_aged(row.give_back_stamp, sched_modify_tick)) begin
              row.give_back_wait = 1'b1;
              give_back_push = 1'b1;
            end else if (chain_started(row) && flush_modify_request_free) begin
              // The tracker unbinds the started WQEs and sends the release back
              give_back_request = 1'b1;
              row.given_back = 1'b1;
            end else if (chain_started(row)) begin
              // Another QP's request still waits: try again at the next turn
              row.give_back_wait = 1'b1;
              give_back_push = 1'b1;
            end else begin
              modify_fetch_release_valid = 1'b1;
              rw = give_back_all(row, mod_op.qpn);
              row = rw.row;
              walk_first = rw.job;
            end
          end
        end

        // Hand the QP's unstarted WQEs over to the tracker, with room kept for the job
        OPK_HANDOVER: begin
          mod_write = 1'b1;
          row.handover_wait = 1'b0;
          if (row.handover_due) begin
            row.handover_due = 1'b0;
            modify_flush_push_valid = 1'b1;
          end
        end

        OPK_LOAD: begin
          if (load_rewind) begin
            mod_write = 1'b1;
            row.rewind_queued = 1'b0;
          end
          modify_emit_load_valid = 1'b1;
        end

        OPK_WRITEBACK: begin
          mod_write = 1'b1;
          if (wb.gen == row.gen) begin
            if (wb.epoch == row.epoch) begin
              row.send_wqe = wb.send_wqe;
              row.send_slot = wb.send_slot;
              row.send_slot_valid = wb.send_slot_valid;
              row.prev_slot = wb.prev_slot;
              row.send_offset = wb.send_offset;
              row.next_psn = wb.next_psn;
              row.retx_last = wb.retx_last;
              row.rebind_next = wb.rebind_next;
            end
            // WQEs a stale visit started lost their slots with the rest and need a rebind too
            if (wb.epoch != row.epoch && row.rebind_valid && idx_before(
                    row.rebind_end, wb.started_end
                )) begin
              row.rebind_end = wb.started_end;
            end
            row.started_end = wb.started_end;
            row.ssn = wb.ssn;
            row.reads_started = wb.reads_started;
            if (psn_lt(row.psn_high, wb.psn_high)) begin
              row.psn_high = wb.psn_high;
            end
            if (row.rebind_valid && !idx_before(row.send_wqe, row.rebind_end)) begin
              row.rebind_valid = 1'b0;
            end
            // The segmenter stopped at the end of the chain it loaded while a visit extended it:
            // the send slot is the link of the slot it passed last
            if (wb.epoch == row.epoch && !row.send_slot_valid && idx_before(
                    row.send_wqe, row.fetch_idx
                ) && row.send_wqe != row.head_wqe) begin
              row.send_slot = pool_modify_link;
              row.send_slot_valid = 1'b1;
            end

            if (wb.epoch == row.epoch) begin
              // Record a bad WQE; the QP goes to ERR and the WQE completes in the flush. The
              // tracker raises the error of a started WQE, which it fails in its own ring, and
              // an ACK that completed the WQE first lets the QP go on.
              if (wb.reason == END_ERROR && !row.err_valid && !idx_before(
                      wb.send_wqe, row.oldest_incomplete
                  )) begin
                row.err_valid = 1'b1;
                row.err_wqe = wb.send_wqe;
                row.err_status = wb.err_status;
                if (!row.err_reported && !idx_before(wb.send_wqe, wb.started_end)) begin
                  row.err_reported = 1'b1;
                  modify_err_push  = 1'b1;
                end
                modify_err = '{qpn: mod_op.qpn, gen: row.gen, cause: error_cause(wb.err_status)};
              end

              // A QP blocked at a new WQE gives back its unstarted slots
              if ((wb.reason == END_LSN || wb.reason == END_SQD) &&
                  row.send_wqe == row.started_end && row.send_slot_valid &&
                  idx_before(
                      row.send_wqe, row.fetch_idx
                  )) begin
                modify_fetch_release_valid = 1'b1;
                walk_second = '{
                    valid: 1'b1,
                    report: 1'b0,
                    qpn: mod_op.qpn,
                    start: row.send_slot,
                    count: slot_count_t'(wqe_idx_t'(row.fetch_idx - row.send_wqe))
                };
                row.tail_slot = row.prev_slot;
                row.fetch_idx = row.send_wqe;
                row.send_slot_valid = 1'b0;
                if (row.send_wqe == row.head_wqe) begin
                  row.head_known = 1'b1;
                end
              end
            end
            if (!sched_modify_in_emitter && !walk_second.valid && skip_due(row)) begin
              modify_fetch_release_valid = 1'b1;
              rw = skip_completed(row, mod_op.qpn);
            end else begin
              rw = free_completed(row, mod_op.qpn);
            end
            row = rw.row;
            walk_first = rw.job;
          end

          // Hand the scheduling ticket back, or keep the one a rewind visit borrowed
          if (!wb.rewind_visit || !row.sched) begin
            row.sched = 1'b0;
            row.park = (wb.gen == row.gen && wb.epoch == row.epoch) ? park_of(wb.reason) :
                PARK_NONE;
            // List a QP parked for its peer or idle with started WQEs, which gives back once
            // another QP waits for slots
            if ((peer_park(row.park) || idle_holds(row)) && !row.give_back_wait) begin
              row.give_back_wait = 1'b1;
              give_back_push = 1'b1;
            end
            // Wait for slots to fetch further ahead while the next batch is on its way
            if (row.park == PARK_FETCH && fetchable != '0 && rw.chain_short) begin
              row.park = PARK_SLOT;
              if (!row.slot_wait) begin
                row.slot_wait = 1'b1;
                modify_slot_wait_push = 1'b1;
              end
            end
            if (wakes(row, pool_modify_lookup_state, WQE_INFLIGHT)) begin
              row.sched = 1'b1;
              row.park  = PARK_NONE;
              wake_push = 1'b1;
            end
          end
        end

        default: begin
        end
      endcase
    end

    // Fetch outputs of a visit or a slot wake
    if (fetch_go) begin
      modify_emit_fetch_valid  = 1'b1;
      modify_pool_take_valid   = 1'b1;
      modify_pool_take_count   = batch_count_t'(batch);
      modify_fetch_issue_valid = 1'b1;
      modify_fetch_issue.qpn   = mod_op.qpn;
      modify_fetch_issue.gen   = mod_row.gen;
      modify_fetch_issue.first = mod_row.fetch_idx;
      modify_fetch_issue.pmtu  = mod_row.pmtu;
      modify_fetch_issue.count = batch_count_t'(batch);
      modify_fetch_issue.addr  = {mod_row.sq_base + (ADDR_W - 7)'(ring_index), 7'd0};
      if (mod_row.head_wqe != mod_row.fetch_idx) begin
        modify_pool_link_valid = 1'b1;
        modify_pool_link_slot  = mod_row.tail_slot;
        modify_pool_link_next  = pool_modify_ring_slots[0];
      end
      // Split the read errors of the batch at the WQEs started before the issue
      modify_fetch_issue.started_end = mod_row.started_end;
    end

    // A wake lets a QP that gave back its slots fetch again, and starts its next wait afresh
    if (wake_push) begin
      row.given_back = 1'b0;
      row.give_back_marked = 1'b0;
    end

    modify_active_push = modify_active_push || wake_push;
    modify_give_back_push = give_back_push;
    modify_walk_push_valid = walk_first.valid || walk_second.valid;
    modify_walk_push = '{first: walk_first, second: walk_second};
    modify_flush_push.qpn = mod_op.qpn;
    modify_flush_push.gen = row.gen;
    // No op that pushes a flush moves the bind epoch, so take it from the row as read
    modify_flush_push.bind_epoch = mod_row.bind_epoch;
    modify_flush_push.from = row.started_end;
    modify_flush_push.to = row.pi;
    modify_flush_push.err_valid = row.err_valid;
    modify_flush_push.err_wqe = row.err_wqe;
    modify_flush_push.err_status = row.err_status;
    modify_flush_request_valid = give_back_request;
    modify_flush_request = '{qpn: mod_op.qpn, gen: row.gen, bind_epoch: mod_row.bind_epoch};
    modify_handover_push = handover_push;
    modify_epoch = row.epoch;
    modify_emit_load.qpn = mod_op.qpn;
    modify_emit_load.rewind_visit = (mod_op.kind == OPK_LOAD) && load_rewind;
    modify_emit_load.halt = 1'b0;
    modify_emit_load.row = row;
    mod_row_new = row;
  end

endmodule
