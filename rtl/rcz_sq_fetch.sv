// Send scheduler WQE fetch

module rcz_sq_fetch
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           fetch_modify_entry_free,
    input  qpn_t                           modify_fetch_qpn,
    output logic                           fetch_modify_held,
    input  logic                           modify_fetch_release_valid,
    input  logic                           modify_fetch_row_reset,
    input  logic                           modify_fetch_free_valid,
    input  fetch_tag_t                     modify_fetch_free_tag,
    output logic                           fetch_sched_request_space,
    input  logic                           modify_fetch_issue_valid,
    input  fetch_issue_t                   modify_fetch_issue,
    input  slot_t        [FETCH_BATCH-1:0] modify_fetch_issue_slots,
    output logic                           sched_dma_wqe_req_valid,
    input  logic                           dma_sched_wqe_req_ready,
    output dma_rd_req_t                    sched_dma_wqe_req,
    input  logic                           dma_sched_wqe_beat_valid,
    output logic                           sched_dma_wqe_beat_ready,
    // Beats are counted per entry, so the last flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_beat_t                   dma_sched_wqe_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           fetch_pool_beat_valid,
    output slot_t                          fetch_pool_beat_slot,
    output logic                           fetch_pool_beat_second,
    output data_t                          fetch_pool_beat_data,
    output logic                           fetch_pool_beat_error,
    output pmtu_e                          fetch_pool_beat_pmtu,
    output logic                           fetch_sched_wake_valid,
    input  logic                           sched_fetch_wake_ready,
    output qpn_t                           fetch_sched_wake_qpn,
    output fetch_tag_t                     fetch_sched_wake_tag,
    output fetch_error_t                   fetch_sched_wake_error,
    output logic                           fetch_sched_idle
);

  localparam int RequestDepth = 4;
  localparam int WakeDepth = 2 * FETCH_ENTRIES;
  localparam int BeatIndexWidth = $clog2(FETCH_BATCH * WQE_BEATS);

  // A landed batch's read errors, counted from its first WQE
  typedef struct packed {
    qpn_t qpn;
    fetch_tag_t tag;
    gen_t gen;
    wqe_idx_t first;
    logic started;
    batch_count_t started_index;
    logic unstarted;
    batch_count_t unstarted_index;
  } wake_t;

  // Fetch table
  logic [FETCH_ENTRIES-1:0] entry_valid_q;
  qpn_t entry_qpn_q[FETCH_ENTRIES];
  pmtu_e entry_pmtu_q[FETCH_ENTRIES];
  batch_count_t entry_count_q[FETCH_ENTRIES];
  slot_t [FETCH_BATCH-1:0] entry_slots_q[FETCH_ENTRIES];
  logic [BeatIndexWidth:0] entry_received_q[FETCH_ENTRIES];
  gen_t entry_gen_q[FETCH_ENTRIES];
  wqe_idx_t entry_first_q[FETCH_ENTRIES];
  batch_count_t entry_unstarted_q[FETCH_ENTRIES];
  logic [FETCH_ENTRIES-1:0] entry_started_error_q;
  batch_count_t entry_started_index_q[FETCH_ENTRIES];
  logic [FETCH_ENTRIES-1:0] entry_unstarted_error_q;
  batch_count_t entry_unstarted_index_q[FETCH_ENTRIES];
  logic [FETCH_ENTRIES-1:0] entry_stale_q;
  logic [FETCH_ENTRIES-1:0] entry_reset_q;
  logic [FETCH_ENTRIES-1:0] entry_qpn_match;
  fetch_tag_t free_tag;
  wqe_idx_t issue_started;
  batch_count_t issue_unstarted;
  logic beat_hold;

  // Request space is reserved before each issue and the beat ready keeps room for wakes
  /* verilator lint_off UNUSEDSIGNAL */
  logic request_push_ready;
  logic wake_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read requests
  logic [$clog2(RequestDepth+1)-1:0] request_count;
  dma_rd_req_t request;

  // Beat stage
  fetch_tag_t beat_tag;
  logic [BeatIndexWidth-1:0] beat_index;
  logic [BeatIndexWidth:0] beat_received;
  logic beat_fire;
  logic beat_last;
  batch_count_t beat_wqe;
  logic beat_started;
  logic beat_started_first;
  logic beat_unstarted_first;
  logic beat_entry_error;
  logic beat_started_error;
  logic beat_unstarted_error;
  wake_t beat_wake;
  logic stage_valid_q;
  logic stage_last_q;
  slot_t stage_slot_q;
  logic stage_second_q;
  data_t stage_data_q;
  logic stage_error_q;
  wake_t stage_wake_q;
  pmtu_e stage_pmtu_q;

  // Wakes
  logic [$clog2(WakeDepth+1)-1:0] wake_count;
  wake_t wake_pop;

  // Pick the lowest free entry
  always_comb begin
    free_tag = '0;
    for (int index = FETCH_ENTRIES - 1; index >= 0; index--) begin
      if (!entry_valid_q[index]) begin
        free_tag = fetch_tag_t'(index);
      end
    end
  end

  assign fetch_modify_entry_free = !(&entry_valid_q);

  // Hold the fetches of a QP while a read it gave back is on its way, or while a batch with a
  // read error waits for its error to reach the row. A WQE read again therefore never lands
  // before an earlier read of it, and the segmenter finds the error in the row.
  always_comb begin
    for (int index = 0; index < FETCH_ENTRIES; index++) begin
      entry_qpn_match[index] = entry_qpn_q[index] == modify_fetch_qpn;
    end
  end

  assign fetch_modify_held = (entry_valid_q &
      (entry_stale_q | entry_started_error_q | entry_unstarted_error_q) & entry_qpn_match) != '0;
  assign fetch_sched_idle = !(|entry_valid_q) && !stage_valid_q;

  // Accept beats into the stage; the wake queue always has room for them
  assign beat_tag = fetch_tag_t'(dma_sched_wqe_beat.tag);
  assign beat_index = BeatIndexWidth'(dma_sched_wqe_beat.beat);
  assign sched_dma_wqe_beat_ready = wake_count <= ($clog2(WakeDepth + 1))'(WakeDepth - 2);
  assign beat_fire = dma_sched_wqe_beat_valid && sched_dma_wqe_beat_ready;
  assign beat_received = entry_received_q[beat_tag] + 1'b1;
  assign beat_last = beat_received == {entry_count_q[beat_tag], 1'b0};
  assign beat_entry_error = entry_started_error_q[beat_tag] || entry_unstarted_error_q[beat_tag];
  assign beat_hold = (beat_entry_error || dma_sched_wqe_beat.error) && !entry_reset_q[beat_tag];

  // Keep the first WQE read in error among those started at the issue and the first among the
  // others, as beats may land out of order
  assign beat_wqe = batch_count_t'(beat_index[BeatIndexWidth-1:1]);
  assign beat_started = beat_wqe < entry_unstarted_q[beat_tag];
  assign beat_started_first = dma_sched_wqe_beat.error && beat_started &&
      (!entry_started_error_q[beat_tag] || beat_wqe < entry_started_index_q[beat_tag]);
  assign beat_unstarted_first = dma_sched_wqe_beat.error && !beat_started &&
      (!entry_unstarted_error_q[beat_tag] || beat_wqe < entry_unstarted_index_q[beat_tag]);
  assign beat_started_error = (entry_started_error_q[beat_tag] || beat_started_first) &&
      !entry_reset_q[beat_tag];
  assign beat_unstarted_error = (entry_unstarted_error_q[beat_tag] || beat_unstarted_first) &&
      !entry_reset_q[beat_tag];
  assign beat_wake = '{
          qpn: entry_qpn_q[beat_tag],
          tag: beat_tag,
          gen: entry_gen_q[beat_tag],
          first: entry_first_q[beat_tag],
          started: beat_started_error,
          started_index: beat_started_first ? beat_wqe : entry_started_index_q[beat_tag],
          unstarted: beat_unstarted_error,
          unstarted_index: beat_unstarted_first ? beat_wqe : entry_unstarted_index_q[beat_tag]
      };

  // Track entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      for (int index = 0; index < FETCH_ENTRIES; index++) begin
        if (modify_fetch_issue_valid && free_tag == fetch_tag_t'(index)) begin
          entry_valid_q[index] <= 1'b1;
        end else if (beat_fire && beat_last && !beat_hold && beat_tag == fetch_tag_t'(index)) begin
          entry_valid_q[index] <= 1'b0;
        end else if (modify_fetch_free_valid && modify_fetch_free_tag == fetch_tag_t'(index)) begin
          entry_valid_q[index] <= 1'b0;
        end
      end
    end
  end

  // Count the WQEs of the batch started before the issue
  assign issue_started = wqe_idx_t'(modify_fetch_issue.started_end - modify_fetch_issue.first);
  assign issue_unstarted = issue_started[WQE_IDX_W-1] ? '0 :
      ((issue_started >= wqe_idx_t'(FETCH_BATCH)) ? batch_count_t'(FETCH_BATCH) :
                                                     batch_count_t'(issue_started));

  always_ff @(posedge clk) begin
    if (modify_fetch_issue_valid) begin
      entry_qpn_q[free_tag]   <= modify_fetch_issue.qpn;
      entry_pmtu_q[free_tag]  <= modify_fetch_issue.pmtu;
      entry_count_q[free_tag] <= modify_fetch_issue.count;
      entry_slots_q[free_tag] <= modify_fetch_issue_slots;
      entry_gen_q[free_tag]   <= modify_fetch_issue.gen;
      entry_first_q[free_tag] <= modify_fetch_issue.first;
    end
    // Keep where the unstarted WQEs of the batch begin
    if (modify_fetch_issue_valid) begin
      entry_unstarted_q[free_tag] <= issue_unstarted;
    end
    for (int index = 0; index < FETCH_ENTRIES; index++) begin
      if (modify_fetch_issue_valid && free_tag == fetch_tag_t'(index)) begin
        entry_received_q[index] <= '0;
      end else if (beat_fire && beat_tag == fetch_tag_t'(index)) begin
        entry_received_q[index] <= beat_received;
      end
      if (beat_fire && beat_started_first && beat_tag == fetch_tag_t'(index)) begin
        entry_started_index_q[index] <= beat_wqe;
      end
      if (beat_fire && beat_unstarted_first && beat_tag == fetch_tag_t'(index)) begin
        entry_unstarted_index_q[index] <= beat_wqe;
      end
    end
  end

  // Track read errors per entry, and the reads a release gave back. A read that a row reset gave
  // back records no error, because its WQEs are gone and its generation may have come round by
  // the time it lands.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_started_error_q <= '0;
      entry_unstarted_error_q <= '0;
      entry_stale_q <= '0;
      entry_reset_q <= '0;
    end else begin
      for (int index = 0; index < FETCH_ENTRIES; index++) begin
        if (modify_fetch_issue_valid && free_tag == fetch_tag_t'(index)) begin
          entry_stale_q[index] <= 1'b0;
          entry_reset_q[index] <= 1'b0;
        end else if (modify_fetch_release_valid && entry_valid_q[index] &&
                     entry_qpn_match[index]) begin
          entry_stale_q[index] <= 1'b1;
          entry_reset_q[index] <= entry_reset_q[index] || modify_fetch_row_reset;
        end
        if (modify_fetch_issue_valid && free_tag == fetch_tag_t'(index)) begin
          entry_started_error_q[index]   <= 1'b0;
          entry_unstarted_error_q[index] <= 1'b0;
        end else if (beat_fire && beat_tag == fetch_tag_t'(index)) begin
          entry_started_error_q[index]   <= entry_started_error_q[index] || beat_started_first;
          entry_unstarted_error_q[index] <= entry_unstarted_error_q[index] || beat_unstarted_first;
        end
      end
    end
  end

  // Queue the host read of the batch
  assign request = '{
          addr: modify_fetch_issue.addr,
          length: pkt_len_t'(modify_fetch_issue.count) << $clog2(SQ_WQE_BYTES),
          tag: RD_TAG_W'(free_tag)
      };

  rcz_fifo #(
      .WIDTH($bits(dma_rd_req_t)),
      .DEPTH(RequestDepth)
  ) u_request (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(modify_fetch_issue_valid),
      .push_ready(request_push_ready),
      .push_data (request),
      .pop_valid (sched_dma_wqe_req_valid),
      .pop_ready (dma_sched_wqe_req_ready),
      .pop_data  (sched_dma_wqe_req),
      .count     (request_count)
  );

  assign fetch_sched_request_space = request_count <= ($clog2(RequestDepth + 1))'(RequestDepth - 3);

  // Stage each beat with its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= beat_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      stage_last_q   <= beat_last;
      stage_slot_q   <= entry_slots_q[beat_tag][beat_index[BeatIndexWidth-1:1]];
      stage_second_q <= beat_index[0];
      stage_data_q   <= dma_sched_wqe_beat.data;
      stage_error_q  <= dma_sched_wqe_beat.error;
      stage_pmtu_q   <= entry_pmtu_q[beat_tag];
      stage_wake_q   <= beat_wake;
    end
  end

  assign fetch_pool_beat_valid  = stage_valid_q;
  assign fetch_pool_beat_slot   = stage_slot_q;
  assign fetch_pool_beat_second = stage_second_q;
  assign fetch_pool_beat_data   = stage_data_q;
  assign fetch_pool_beat_error  = stage_error_q;
  assign fetch_pool_beat_pmtu   = stage_pmtu_q;

  // Wake the QP once its whole batch has landed, with its first WQEs read in error
  rcz_fifo #(
      .WIDTH($bits(wake_t)),
      .DEPTH(WakeDepth)
  ) u_wake (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_valid_q && stage_last_q),
      .push_ready(wake_push_ready),
      .push_data (stage_wake_q),
      .pop_valid (fetch_sched_wake_valid),
      .pop_ready (sched_fetch_wake_ready),
      .pop_data  (wake_pop),
      .count     (wake_count)
  );

  assign fetch_sched_wake_qpn = wake_pop.qpn;
  assign fetch_sched_wake_tag = wake_pop.tag;
  assign fetch_sched_wake_error = '{
          valid: wake_pop.started || wake_pop.unstarted,
          gen: wake_pop.gen,
          started: wake_pop.started,
          started_wqe: wake_pop.first + wqe_idx_t'(wake_pop.started_index),
          unstarted: wake_pop.unstarted,
          unstarted_wqe: wake_pop.first + wqe_idx_t'(wake_pop.unstarted_index)
      };

endmodule
