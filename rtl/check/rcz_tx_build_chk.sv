// Transmit builder assertions

module rcz_tx_build_chk
  import rcz_pkg::*;
  import rcz_tx_pkg::*;
(
    input logic                                              clk,
    // verilator lint_off SYNCASYNCNET
    // The reset only disables the properties and clears the trackers.
    input logic                                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                                              ack_valid,
    input logic                                              ack_ready,
    input tx_ack_desc_t                                      ack_desc,
    input logic                                              retx_valid,
    input logic                                              retx_ready,
    input tx_req_desc_t                                      retx_desc,
    input logic                                              req_valid,
    input logic                                              req_ready,
    input tx_req_desc_t                                      req_desc,
    input logic                                              rsp_valid,
    input logic                                              rsp_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that name a response frame's job are compared with its report.
    input tx_rsp_desc_t                                      rsp_desc,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                              done_valid,
    input qpn_t                                              done_qpn,
    input gen_t                                              done_gen,
    input job_t                                              done_job,
    input logic                                              epoch_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the QP of an epoch update is counted.
    input epoch_update_t                                     epoch_update,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                              cfg_valid,
    input logic                                              cfg_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that name the QP and its new state are checked.
    input qp_cfg_t                                           cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                              tx_busy,
    input logic                                              init_busy,
    input logic         [PAY_CLIENTS-1:0]                    beat_valid,
    input logic         [PAY_CLIENTS-1:0]                    beat_ready,
    input logic         [PAY_CLIENTS-1:0][READY_BEATS_W-1:0] ready_beats,
    input logic                                              tvalid,
    input logic                                              tready,
    input data_t                                             tdata,
    input keep_t                                             tkeep,
    input logic                                              tlast,
    input logic                                              tuser,
    input logic                                              icrc_ready,
    input logic                                              queue_push,
    input logic                                              queue_push_ready,
    input logic                                              result_push,
    input logic                                              result_push_ready,
    input logic         [PAY_CLIENTS-1:0]                    seq_pop,
    input logic         [PAY_CLIENTS-1:0]                    discard_pop,
    input logic         [PAY_CLIENTS-1:0]                    skid_valid,
    input logic         [PAY_CLIENTS-1:0]                    skid_last,
    input logic         [PAY_CLIENTS-1:0][  SRC_BEATS_W-1:0] discard_beats,
    input logic                                              discard_add,
    input pay_client_e                                       discard_client,
    input logic         [SRC_BEATS_W-1:0]                    pops_left,
    input logic         [PAY_CLIENTS-1:0]                    report_found,
    input logic         [PAY_CLIENTS-1:0]                    report_direct,
    input logic         [PAY_CLIENTS-1:0]                    report_valid,
    input logic         [PAY_CLIENTS-1:0]                    report_take,
    input logic                                              pre_step,
    input logic                                              checksum_valid,
    input logic                                              checksum_stage_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only some fields of the beat controls are checked.
    input tx_beat_t                                          head,
    input tx_beat_t                                          checksum_stage_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                              grant_valid,
    input logic         [   TX_PORTS-1:0]                    grant,
    input logic                                              raised,
    input logic                                              marked,
    input logic                                              reset_marked,
    input qpn_t                                              grant_qpn,
    input logic                                              grant_request,
    input logic                                              stale,
    input logic                                              fresh
);

  localparam int PsnLane = 51;
  localparam int RspSlotW = 6;
  localparam int RspSlots = 1 << RspSlotW;

  // A count of epoch moves wider than the epoch field, which comes round after 16
  typedef logic [31:0] moves_t;

  // A request frame past its epoch check, with the moves of its QP before it started
  typedef struct packed {
    qpn_t   qpn;
    moves_t moves;
  } era_t;

  // The job of one response descriptor taken
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    job_t job;
  } rsp_frame_t;

  logic inside_frame;
  logic transfer;
  logic spill;
  logic frame_start;
  logic [WIRE_PSN_W-1:0] frame_psn;
  logic [(1<<QPN_W)-1:0] seen;
  logic [(1<<QPN_W)-1:0] stopped;
  logic [(1<<QPN_W)-1:0] stopped_next;
  logic [(1<<QPN_W)-1:0] armed;
  logic [(1<<QPN_W)-1:0] quiet;
  logic cfg_take;
  logic cfg_arm;
  logic cfg_stop;
  logic cfg_live;
  logic [WIRE_PSN_W-1:0] last_psn[1<<QPN_W];
  logic request_start;
  moves_t moves[1<<QPN_W];
  moves_t grant_moves_q;
  qpn_t grant_qpn_q;
  logic grant_request_q;
  era_t started[$];
  era_t started_head;
  int started_size;
  moves_t last_moves[1<<QPN_W];
  rsp_frame_t rsp_frames_q[RspSlots];
  logic [RspSlotW:0] rsp_taken_q;
  logic [RspSlotW:0] rsp_reported_q;
  rsp_frame_t rsp_expected;

  assign transfer = rst_n && tvalid && tready;
  assign spill = head.icrc_pos < (LANE_W + 1)'(ICRC_POS_BIAS);
  assign frame_start = transfer && !inside_frame;
  assign frame_psn = {tdata[8*PsnLane+:8], tdata[8*(PsnLane+1)+:8], tdata[8*(PsnLane+2)+:8]};

  // Track frame boundaries on the MAC port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_frame <= 1'b0;
    end else if (transfer) begin
      inside_frame <= !tlast;
    end
  end

  // Count the epoch moves of each QP. An update in the cycle a frame starts applies to it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qpn = 0; qpn < (1 << QPN_W); qpn++) begin
        moves[qpn] <= '0;
      end
    end else if (epoch_valid) begin
      moves[epoch_update.qpn] <= moves[epoch_update.qpn] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_request_q <= 1'b0;
    end else begin
      grant_request_q <= grant_valid && grant_request;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid && grant_request) begin
      grant_qpn_q   <= grant_qpn;
      grant_moves_q <= moves[grant_qpn] + moves_t'(epoch_valid && epoch_update.qpn == grant_qpn);
    end
  end

  // Follow the request frames that passed their epoch check to the MAC port, in start order
  assign request_start = frame_start && head.request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started.delete();
    end else begin
      if (request_start && started.size() != 0) begin
        void'(started.pop_front());
      end
      if (fresh) begin
        started.push_back('{qpn: grant_qpn_q, moves: grant_moves_q});
      end
    end
  end

  always_comb begin
    started_size = started.size();
    started_head = (started_size != 0) ? started[0] : '0;
  end

  assert_fresh_checked :
  assert property (@(posedge clk) disable iff (!rst_n) fresh |-> grant_request_q)
  else $error("epoch check passed without a request frame started");

  assert_request_followed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   request_start |-> started_size != 0 && started_head.qpn == head.qpn)
  else $error("request frame of QP %0d on the MAC port out of its start order", head.qpn);

  // Check request PSN order per QP between two frames with no epoch move between their starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (request_start && !(tlast && tuser)) begin
      seen[head.qpn] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (request_start && !(tlast && tuser)) begin
      if (seen[head.qpn] && last_moves[head.qpn] == started_head.moves) begin
        assert (psn_lt(psn_t'(last_psn[head.qpn]), psn_t'(frame_psn)))
        else
          $error(
              "QP %0d sent PSN %0h after %0h in one epoch", head.qpn, frame_psn, last_psn[head.qpn]
          );
      end
      last_moves[head.qpn] <= started_head.moves;
      last_psn[head.qpn]   <= frame_psn;
    end
  end

  // No request frame of a stopped QP is on the MAC port once the builder has reported a
  // command's change taken at or after the stop
  assign cfg_stop = cfg.kind == CFG_ROW_RESET ||
      (cfg.kind == CFG_STATE && (cfg.state == QPS_ERR || cfg.state == QPS_RST));
  assign cfg_live = cfg.kind != CFG_ATTR && (cfg.state == QPS_RTS || cfg.state == QPS_SQD);
  assign cfg_take = cfg_valid && cfg_ready && (cfg_stop || cfg_live);
  assign cfg_arm = cfg_valid && cfg_ready && cfg_stop && cfg.by_command;

  always_comb begin
    stopped_next = stopped;
    if (cfg_take) stopped_next[cfg.qpn] = cfg_stop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= '0;
      armed   <= '0;
      quiet   <= '0;
    end else begin
      stopped <= stopped_next;
      if (cfg_arm) begin
        armed <= stopped_next;
      end else if (cfg_take) begin
        armed[cfg.qpn] <= 1'b0;
      end
      if (cfg_take) begin
        quiet[cfg.qpn] <= 1'b0;
      end else if (!tx_busy) begin
        quiet <= quiet | (armed & stopped);
      end
    end
  end

  assert_no_frame_after_report :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid && head.request |-> !quiet[head.qpn])
  else $error("request frame of QP %0d on the MAC port after the fence reported", head.qpn);

  assert_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_valid && !cfg_ready |=> cfg_valid && $stable(
      cfg
  ))
  else $error("context broadcast withdrawn or changed");

  // Keep the response descriptors taken until their reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_taken_q <= '0;
      rsp_reported_q <= '0;
    end else begin
      if (rsp_valid && rsp_ready) begin
        rsp_taken_q <= rsp_taken_q + 1'b1;
      end
      if (done_valid) begin
        rsp_reported_q <= rsp_reported_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid && rsp_ready) begin
      rsp_frames_q[rsp_taken_q[RspSlotW-1:0]] <= '{
          qpn: rsp_desc.qpn,
          gen: rsp_desc.gen,
          job: rsp_desc.job
      };
    end
  end

  assign rsp_expected = rsp_frames_q[rsp_reported_q[RspSlotW-1:0]];

  // Every response frame is reported once, in descriptor order
  assert_rsp_report_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_valid |-> rsp_taken_q != rsp_reported_q &&
                   rsp_expected.qpn == done_qpn && rsp_expected.gen == done_gen &&
                   rsp_expected.job == done_job)
  else $error("response frame report out of descriptor order");

  assert_rsp_report_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (RspSlotW + 1)'(rsp_taken_q - rsp_reported_q) <= (RspSlotW + 1)'(RspSlots))
  else $error("more response descriptors in the builder than the checker keeps");

  // Check the MAC stream
  assert_tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("mac_tx_tvalid is unknown");

  assert_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tkeep, tlast, tuser}
  ))
  else $error("mac_tx controls are unknown on a valid beat");

  assert_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast, tuser}
  ))
  else $error("mac_tx beat changed while waiting for tready");

  assert_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |=> tvalid)
  else $error("mac_tx_tvalid dropped inside a frame");

  assert_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid |-> tkeep[0] && ((tkeep & (tkeep + 1'b1)) == '0))
  else $error("mac_tx_tkeep is not contiguous from byte 0");

  assert_inner_beat_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> &tkeep)
  else $error("mac_tx beat before the last one is partial");

  assert_abort_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && tuser |-> tlast && &tkeep)
  else $error("mac_tx_tuser set on a beat that does not end the frame with every byte");

  assert_minimum_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid && !inside_frame && tlast && !tuser |-> tkeep[MIN_FRAME_BYTES-1])
  else $error("mac_tx frame shorter than %0d bytes", MIN_FRAME_BYTES);

  // Check the output queue and the ICRC results
  assert_icrc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && head.icrc_here |-> icrc_ready)
  else $error("ICRC not ready when its beat reached the MAC port");

  assert_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready)
  else $error("output queue pushed while full");

  assert_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_push |-> result_push_ready)
  else $error("ICRC result queue pushed while full");

  assert_checksum_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   checksum_valid |-> checksum_stage_valid && checksum_stage_beat.first &&
                   !checksum_stage_beat.aborted)
  else $error("IPv4 checksum arrived without the first beat of its frame");

  // Check payload beats against the frame lengths
  for (genvar client = 0; client < PAY_CLIENTS; client++) begin : g_client
    assert_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) seq_pop[client] |-> skid_valid[client])
    else $error("payload client %0d popped while empty", client);

    assert_frame_last :
    assert property (@(posedge clk) disable iff (!rst_n)
                     seq_pop[client] && !pre_step |-> skid_last[client] == (pops_left == 1))
    else $error("payload client %0d last flag disagrees with the frame length", client);

    assert_discard_last :
    assert property (@(posedge clk) disable iff (!rst_n)
                     discard_pop[client] |-> skid_last[client] == (discard_beats[client] == 1))
    else $error("payload client %0d last flag disagrees with the discard count", client);

    assert_discard_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
                     discard_add && discard_client == pay_client_e'(client) |->
                     discard_beats[client] == '0)
    else $error("payload client %0d got a second discard", client);

    assert_report_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
                     report_found[client] || report_direct[client] |->
                     !report_valid[client] || report_take[client])
    else $error("payload client %0d overwrote a read error report not yet handed on", client);

    assert_report_single :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(report_found[client] && report_direct[client]))
    else $error("payload client %0d found two read error reports at once", client);

    assert_ready_beats_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {beat_valid[client], beat_ready[client], ready_beats[client]}
    ))
    else $error("payload client %0d handshake is unknown", client);

    // The read DMA shows a beat whenever it counts one ready
    assert_ready_beats_shown :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ready_beats[client] != '0 |-> beat_valid[client])
    else $error("payload client %0d counts ready beats but shows none", client);
  end

  assert_pre_step_source :
  assert property (@(posedge clk) disable iff (!rst_n) pre_step |-> |(seq_pop & skid_valid))
  else $error("early payload start without a buffered beat");

  // Check selection
  assert_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && grant_valid == |grant)
  else $error("more than one descriptor queue granted");

  assert_retx_taken_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_valid && retx_ready |-> grant[PORT_RETX])
  else $error("retransmit descriptor taken before its frame starts");

  // A request whose epoch moved while it waited is dropped, also once its epoch has come round
  assert_marked_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_valid && (grant[PORT_REQ] || grant[PORT_RETX]) && marked |=> stale)
  else $error("request descriptor marked stale started as current");

  // A request built before a row reset of its QP is dropped too
  assert_reset_marked_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_valid && (grant[PORT_REQ] || grant[PORT_RETX]) && reset_marked |=> stale)
  else $error("request descriptor built before a row reset started as current");

  assert_no_update_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_valid |-> !init_busy)
  else $error("epoch update during the initial sweep");

  // Check the descriptor sources hold their offers
  assert_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid && !ack_ready |=> ack_valid && $stable(
      ack_desc
  ))
  else $error("ACK descriptor withdrawn or changed");

  assert_retx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_valid && !retx_ready |=> retx_valid && $stable(
      retx_desc
  ))
  else $error("retransmit descriptor withdrawn or changed");

  assert_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && !req_ready |=> req_valid && $stable(
      req_desc
  ))
  else $error("request descriptor withdrawn or changed");

  assert_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_desc
  ))
  else $error("response descriptor withdrawn or changed");

  // Cover corners
  cover_abort :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && tlast && tuser);

  cover_raised :
  cover property (@(posedge clk) disable iff (!rst_n) raised);

  cover_fence_wait :
  cover property (@(posedge clk) disable iff (!rst_n) tx_busy && tvalid && !tready);

  cover_stale :
  cover property (@(posedge clk) disable iff (!rst_n) stale);

  cover_marked :
  cover property (@(posedge clk) disable iff (!rst_n) grant_valid && marked);

  cover_reset_marked :
  cover property (@(posedge clk) disable iff (!rst_n) grant_valid && reset_marked);

  cover_spill_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
                  transfer && tlast && !tuser && head.icrc_here && spill);

  cover_early_start :
  cover property (@(posedge clk) disable iff (!rst_n) pre_step);

  cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && tlast ##1 transfer);

endmodule
