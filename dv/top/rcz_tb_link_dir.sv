// One direction of the link between two MAC ports

module rcz_tb_link_dir #(
    parameter string NAME = "link"
) (
    input  logic         clk,
    input  logic         tx_rst_n,
    input  logic         rx_rst_n,
    input  logic         tx_tvalid,
    output logic         tx_tready,
    input  logic [511:0] tx_tdata,
    input  logic [ 63:0] tx_tkeep,
    input  logic         tx_tlast,
    input  logic         tx_tuser,
    input  logic [  1:0] tx_tmark,
    output logic         rx_tvalid,
    input  logic         rx_tready,
    output logic [511:0] rx_tdata,
    output logic [ 63:0] rx_tkeep,
    output logic         rx_tlast,
    output logic         rx_tuser,
    output logic [  1:0] rx_tmark
);

  import rcz_tb_pkg::*;

  // Model state is updated in program order within an edge; only ports are assigned nonblocking
  /* verilator lint_off BLKSEQ */

  localparam int MAX_FRAME_BYTES = 9216;
  localparam int unsigned HOLD_FOREVER = 32'hffff_ffff;

  typedef struct {
    link_action_e action;
    int opcode;
    int dqpn;
    int psn;
    int syndrome_class;
    int nth;
    int match_count;
    int fired;
    bit hold;
  } link_rule_t;

  typedef struct {
    int unsigned  cycle;
    int unsigned  index;
    frame_info_t  info;
    link_action_e action;
  } link_record_t;

  // Knobs, all rates in parts per thousand
  int unsigned drop_permille;
  int unsigned duplicate_permille;
  int unsigned delay_permille;
  int unsigned corrupt_permille;
  int unsigned delay_frames_max = 3;
  int unsigned delay_cycles_max = 2000;
  int unsigned latency = 2;
  int unsigned tx_ready_gap_permille;
  int unsigned max_queued_frames = 64;
  bit abort_forward;
  bit check_tx_continuous = 1'b1;
  bit keep_log = 1'b1;
  bit verbose;

  // Counters
  int unsigned cycle;
  int unsigned frames_in;
  int unsigned frames_out;
  int unsigned aborted;
  int unsigned dropped;
  int unsigned duplicated;
  int unsigned delayed;
  int unsigned corrupted;
  int unsigned deadline_releases;
  int unsigned overtaken;
  int unsigned tx_reset_discards;
  int unsigned rx_reset_flushes;
  int unsigned tx_stall_cycles;

  link_rule_t rules[$];
  link_record_t frame_log[$];

  rcz_tb_checker checks;
  rcz_tb_rand rng;
  rcz_tb_rand fault_rng;

  byte_q_t capture;
  bit capturing;
  bit [1:0] capture_mark;
  int unsigned capture_first_cycle;
  bit tx_waiting;
  bit [511+64+1+1:0] tx_saved;

  bit hold_chosen;
  rcz_tb_frame out_queue[$];
  rcz_tb_frame held[$];
  rcz_tb_frame sending;
  int unsigned sending_beat;
  int held_index;
  int newest_queued = -1;

  initial begin
    checks = new(NAME);
    rng = new(instance_seed(NAME));
    verbose = verbose_default();
    fault_rng = new(instance_seed({NAME, ".faults"}));
    tx_tready = 1'b0;
    rx_tvalid = 1'b0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = 1'b0;
    rx_tuser = 1'b0;
    rx_tmark = '0;
  end

  // Configuration

  function automatic void set_faults(int unsigned drop, int unsigned duplicate, int unsigned delay,
                                     int unsigned corrupt);
    drop_permille = drop;
    duplicate_permille = duplicate;
    delay_permille = delay;
    corrupt_permille = corrupt;
  endfunction

  function automatic void set_latency(int unsigned cycles);
    latency = cycles;
  endfunction

  function automatic void set_tx_ready_gap(int unsigned permille);
    tx_ready_gap_permille = permille;
  endfunction

  // Frames queued and held before tx_tready drops
  function automatic void set_queue_limit(int unsigned frames);
    max_queued_frames = frames;
  endfunction

  function automatic void set_abort_forward(bit enable);
    abort_forward = enable;
  endfunction

  function automatic void set_verbose(bit enable);
    verbose = enable;
  endfunction

  // Act on the nth frame that matches; -1 matches any value
  function automatic int add_rule(link_action_e action, int opcode, int dqpn, int psn, int nth,
                                  int syndrome_class = -1);
    link_rule_t rule;
    rule.action = action;
    rule.opcode = opcode;
    rule.dqpn = dqpn;
    rule.psn = psn;
    rule.syndrome_class = syndrome_class;
    rule.nth = nth;
    rule.match_count = 0;
    rule.fired = 0;
    rule.hold = 1'b0;
    rules.push_back(rule);
    return rules.size() - 1;
  endfunction

  // Hold the nth matching frame, and every later matching one, until released
  function automatic int add_hold_rule(int opcode, int dqpn, int psn, int nth,
                                       int syndrome_class = -1);
    int handle = add_rule(LINK_DELAY, opcode, dqpn, psn, nth, syndrome_class);
    rules[handle].hold = 1'b1;
    return handle;
  endfunction

  // End a hold rule; every frame that hold rules keep goes at the next edge, in order, or is dropped
  function automatic void release_rule(int handle, bit discard = 1'b0);
    int index = 0;
    rules[handle].hold = 1'b0;
    while (index < held.size()) begin
      if (held[index].hold_frames != HOLD_FOREVER) index++;
      else if (discard) begin
        held.delete(index);
        dropped++;
      end else begin
        held[index].hold_deadline = cycle;
        index++;
      end
    end
  endfunction

  function automatic int rule_fired(int handle);
    return rules[handle].fired;
  endfunction

  function automatic void clear_rules();
    rules.delete();
  endfunction

  function automatic bit idle();
    return !capturing && out_queue.size() == 0 && held.size() == 0 && sending == null;
  endfunction

  function automatic int unsigned count_logged(link_action_e action, int opcode, int dqpn, int psn);
    int unsigned count = 0;
    foreach (frame_log[i]) begin
      if (frame_log[i].action == action && frame_log[i].info.is_roce &&
          (opcode < 0 || frame_log[i].info.opcode == 8'(opcode)) &&
          (dqpn < 0 || frame_log[i].info.dqpn == 24'(dqpn)) &&
          (psn < 0 || frame_log[i].info.psn == 24'(psn)))
        count++;
    end
    return count;
  endfunction

  // Self-test hooks

  function automatic void expect_violation(string kind);
    checks.expect_kind(kind);
  endfunction

  function automatic int unsigned expected_pending();
    return checks.expected.size();
  endfunction

  // Frame handling

  function automatic bit rule_matches(link_rule_t rule, frame_info_t info);
    bit any_field = rule.opcode >= 0 || rule.dqpn >= 0 || rule.psn >= 0 || rule.syndrome_class >= 0;
    if (!any_field) return 1'b1;
    if (!info.is_roce) return 1'b0;
    if (rule.opcode >= 0 && info.opcode != 8'(rule.opcode)) return 1'b0;
    if (rule.dqpn >= 0 && info.dqpn != 24'(rule.dqpn)) return 1'b0;
    if (rule.psn >= 0 && info.psn != 24'(rule.psn)) return 1'b0;
    if (rule.syndrome_class >= 0 &&
        (!info.has_aeth || int'(info.aeth_syndrome[6:5]) != rule.syndrome_class))
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic link_action_e choose_action(frame_info_t info);
    int unsigned draw;
    hold_chosen = 1'b0;
    foreach (rules[i]) begin
      if (rules[i].hold && rules[i].fired != 0 && rule_matches(rules[i], info)) begin
        hold_chosen = 1'b1;
        return LINK_DELAY;
      end
    end
    foreach (rules[i]) begin
      if (rules[i].fired == 0 && rule_matches(rules[i], info)) begin
        rules[i].match_count++;
        if (rules[i].match_count == rules[i].nth) begin
          rules[i].fired = 1;
          hold_chosen = rules[i].hold;
          return rules[i].action;
        end
      end
    end
    draw = fault_rng.below(1000);
    if (draw < drop_permille) return LINK_DROP;
    draw -= drop_permille;
    if (draw < duplicate_permille) return LINK_DUPLICATE;
    draw -= duplicate_permille;
    if (draw < delay_permille) return LINK_DELAY;
    draw -= delay_permille;
    if (draw < corrupt_permille) return LINK_CORRUPT;
    return LINK_PASS;
  endfunction

  // Flip one bit that the ICRC covers, so the frame fails its check
  function automatic void corrupt_frame(rcz_tb_frame frame);
    int unsigned first = ETH_HEADER_BYTES;
    int unsigned position;
    if (frame.info.is_roce)
      first = ETH_HEADER_BYTES + 4 * int'(frame.bytes[ETH_HEADER_BYTES][3:0]) + 8;
    if (first >= frame.bytes.size()) first = 0;
    do
    position = first + fault_rng.below(frame.bytes.size() - first);
    while (frame.info.is_roce && position == first + 4);
    frame.bytes[position] ^= 8'(1 << fault_rng.below(8));
    frame.mark |= MARK_CORRUPTED;
  endfunction

  // Count a frame that goes out behind a later one
  function automatic void push_out(rcz_tb_frame frame);
    if (int'(frame.index) < newest_queued) overtaken++;
    if (int'(frame.index) > newest_queued) newest_queued = int'(frame.index);
    out_queue.push_back(frame);
  endfunction

  function automatic void release_held(int index);
    rcz_tb_frame frame = held[index];
    held.delete(index);
    if (frame.ready_cycle < cycle + 1) frame.ready_cycle = cycle + 1;
    push_out(frame);
  endfunction

  // Queue a frame for the receiver; held frames count it as one that passed
  function automatic void enqueue(rcz_tb_frame frame);
    int index = 0;
    push_out(frame);
    while (index < held.size()) begin
      if (held[index].hold_frames != HOLD_FOREVER) held[index].hold_frames--;
      if (held[index].hold_frames == 0) release_held(index);
      else index++;
    end
  endfunction

  function automatic void log_frame(rcz_tb_frame frame, link_action_e action);
    link_record_t record;
    if (keep_log) begin
      record.cycle  = cycle;
      record.index  = frame.index;
      record.info   = frame.info;
      record.action = action;
      frame_log.push_back(record);
    end
    if (verbose)
      tb_note($sformatf(
              "%s: #%0d %s -> %s",
              NAME,
              frame.index,
              frame_summary(
                  frame.info
              ),
              link_action_name(
                  action
              )
              ));
  endfunction

  function automatic void finish_frame(bit bad);
    rcz_tb_frame  frame = new();
    link_action_e action;
    frame.bytes = capture;
    frame.info = parse_frame(capture);
    frame.user = {3'd0, bad};
    frame.mark = capture_mark;
    frame.index = frames_in++;
    frame.first_cycle = capture_first_cycle;
    frame.last_cycle = cycle;
    frame.ready_cycle = capture_first_cycle + latency;
    if (frame.ready_cycle < cycle + 1) frame.ready_cycle = cycle + 1;

    // Aborted frames never reach the receiver unless forwarded as bad
    if (bad) begin
      aborted++;
      log_frame(frame, LINK_ABORTED);
      if (abort_forward) enqueue(frame);
      return;
    end

    action = choose_action(frame.info);
    log_frame(frame, action);
    case (action)
      LINK_DROP: dropped++;
      LINK_DUPLICATE: begin
        duplicated++;
        enqueue(frame);
        enqueue(frame.copy());
      end
      LINK_DELAY: begin
        delayed++;
        if (hold_chosen) begin
          frame.hold_frames   = HOLD_FOREVER;
          frame.hold_deadline = HOLD_FOREVER;
        end else begin
          frame.hold_frames   = $unsigned(fault_rng.range(1, int'(delay_frames_max)));
          frame.hold_deadline = cycle + $unsigned(fault_rng.range(1, int'(delay_cycles_max)));
        end
        held.push_back(frame);
      end
      LINK_CORRUPT: begin
        corrupted++;
        corrupt_frame(frame);
        enqueue(frame);
      end
      default:   enqueue(frame);
    endcase
  endfunction

  // Capture side
  function automatic void take_tx_beat();
    bit [63:0] keep = tx_tkeep;
    int unsigned count = 0;
    if (!capturing) begin
      capture.delete();
      capture_mark = '0;
      capture_first_cycle = cycle;
      capturing = 1'b1;
    end
    if ($isunknown(tx_tkeep) || $isunknown(tx_tlast) || $isunknown(tx_tuser))
      checks.report("x", "unknown tkeep, tlast or tuser");
    while (count < BEAT_BYTES && keep[count]) count++;
    if (count == 0) checks.report("keep", "beat with no bytes");
    else if ((keep >> count) != 0)
      checks.report("keep", $sformatf("tkeep 0x%016h not contiguous", keep));
    else if (!tx_tlast && keep != '1) checks.report("keep", "partial beat before the last");
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (keep[i]) begin
        if ($isunknown(tx_tdata[8*i+:8])) checks.report("x", $sformatf("unknown byte %0d", i));
        capture.push_back(tx_tdata[8*i+:8]);
      end
    end
    capture_mark |= tx_tmark;
    if (capture.size() > MAX_FRAME_BYTES)
      checks.report("length", $sformatf("frame longer than %0d bytes", MAX_FRAME_BYTES));
    if (tx_tlast) begin
      capturing = 1'b0;
      finish_frame(tx_tuser === 1'b1);
    end
  endfunction

  always @(posedge clk) begin
    cycle++;

    // Receive from the transmitting engine
    if (!tx_rst_n) begin
      if (capturing) tx_reset_discards++;
      capturing  = 1'b0;
      tx_waiting = 1'b0;
      tx_tready <= 1'b0;
    end else begin
      if ($isunknown(tx_tvalid)) checks.report("x", "unknown tvalid");
      if (tx_waiting && tx_tvalid !== 1'b1) checks.report("stable", "tvalid dropped before tready");
      else if (tx_waiting && {tx_tdata, tx_tkeep, tx_tlast, tx_tuser} !== tx_saved)
        checks.report("stable", "beat changed before tready");
      if (tx_tvalid === 1'b1 && tx_tready) take_tx_beat();
      else if (capturing && tx_tvalid !== 1'b1 && !tx_waiting && check_tx_continuous)
        checks.report("gap", "tvalid low inside a frame");
      if (tx_tvalid === 1'b1 && !tx_tready) tx_stall_cycles++;
      tx_waiting = tx_tvalid === 1'b1 && !tx_tready;
      tx_saved   = {tx_tdata, tx_tkeep, tx_tlast, tx_tuser};
      tx_tready <= out_queue.size() + held.size() < max_queued_frames && !rng.permille(
          tx_ready_gap_permille
      );
    end

    // Release held frames whose time is up
    held_index = 0;
    while (held_index < held.size()) begin
      if (held[held_index].hold_deadline <= cycle) begin
        deadline_releases++;
        release_held(held_index);
      end else held_index++;
    end

    // Deliver to the receiving engine; its reset flushes the frame on the wire
    if (!rx_rst_n) begin
      if (sending != null) begin
        rx_reset_flushes++;
        sending = null;
      end
      rx_tvalid <= 1'b0;
      rx_tlast  <= 1'b0;
    end else begin
      if ($isunknown(rx_tready)) checks.report("x", "unknown rx tready");
      if (rx_tvalid && rx_tready === 1'b1) begin
        sending_beat++;
        if (rx_tlast) begin
          sending = null;
          frames_out++;
        end
      end
      if (!(rx_tvalid && rx_tready !== 1'b1)) begin
        if (sending == null && out_queue.size() > 0 && out_queue[0].ready_cycle <= cycle + 1) begin
          sending = out_queue.pop_front();
          sending_beat = 0;
        end
        if (sending != null) begin
          rx_tvalid <= 1'b1;
          rx_tdata  <= frame_beat_data(sending.bytes, sending_beat);
          rx_tkeep  <= frame_beat_keep(sending.bytes, sending_beat);
          rx_tlast  <= sending_beat + 1 == frame_beats(sending.bytes);
          rx_tuser  <= sending_beat + 1 == frame_beats(sending.bytes) && sending.user[0];
          rx_tmark  <= sending.mark;
        end else begin
          rx_tvalid <= 1'b0;
          rx_tlast  <= 1'b0;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
