// Host memory model behind one AXI4 master port

module rcz_tb_axi_mem #(
    parameter string NAME = "mem",
    // Hold every burst to the attribute values of the engine's host memory port
    parameter bit CHECK_ATTRIBUTES = 1'b0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         s_axi_awvalid,
    output logic         s_axi_awready,
    input  logic [ 63:0] s_axi_awaddr,
    input  logic [  3:0] s_axi_awid,
    input  logic [  7:0] s_axi_awlen,
    input  logic [  2:0] s_axi_awsize,
    input  logic [  1:0] s_axi_awburst,
    input  logic [  3:0] s_axi_awcache,
    input  logic [  2:0] s_axi_awprot,
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,
    input  logic [511:0] s_axi_wdata,
    input  logic [ 63:0] s_axi_wstrb,
    input  logic         s_axi_wlast,
    output logic         s_axi_bvalid,
    input  logic         s_axi_bready,
    output logic [  3:0] s_axi_bid,
    output logic [  1:0] s_axi_bresp,
    input  logic         s_axi_arvalid,
    output logic         s_axi_arready,
    input  logic [ 63:0] s_axi_araddr,
    input  logic [  3:0] s_axi_arid,
    input  logic [  7:0] s_axi_arlen,
    input  logic [  2:0] s_axi_arsize,
    input  logic [  1:0] s_axi_arburst,
    input  logic [  3:0] s_axi_arcache,
    input  logic [  2:0] s_axi_arprot,
    output logic         s_axi_rvalid,
    input  logic         s_axi_rready,
    output logic [511:0] s_axi_rdata,
    output logic [  3:0] s_axi_rid,
    output logic [  1:0] s_axi_rresp,
    output logic         s_axi_rlast
);

  import rcz_tb_pkg::*;

  // Model state is updated in program order within an edge; only ports are assigned nonblocking
  /* verilator lint_off BLKSEQ */

  localparam int NUM_IDS = 16;
  localparam int MAX_LEN = 63;
  localparam int MAX_BUFFERED_WRITE_BEATS = 256;

  // Attribute values the host memory port table fixes for both channels
  localparam bit [2:0] FIXED_SIZE = 3'd6;
  localparam bit [3:0] FIXED_CACHE = 4'b0011;
  localparam bit [2:0] FIXED_PROT = 3'b010;

  typedef struct {
    bit is_write;
    longint unsigned address;
    longint unsigned length;
    bit [1:0] resp;
    int unsigned fired_cycle;
    bit per_beat;
  } error_arm_t;

  typedef struct {
    longint unsigned address;
    longint unsigned length;
    int unsigned since_cycle;
    bit active;
  } fence_t;

  // Read data held back before one beat of one burst
  typedef struct {
    longint unsigned address;
    int unsigned nth;
    int unsigned beat;
    int unsigned cycles;
    int unsigned fired_cycle;
    rcz_tb_axi_burst burst;
  } read_hold_t;

  typedef bit [64+4+8+3+2+4+3-1:0] address_payload_t;

  // Knobs
  bit fixed_mode;
  int unsigned fixed_read_latency = 400;
  int unsigned fixed_write_latency = 20;
  int unsigned ar_ready_gap_permille = 200;
  int unsigned aw_ready_gap_permille = 200;
  int unsigned w_ready_gap_permille = 200;
  int unsigned r_valid_gap_permille = 200;
  int unsigned b_valid_gap_permille = 200;
  int unsigned read_latency_min = 10;
  int unsigned read_latency_max = 200;
  int unsigned write_latency_min = 2;
  int unsigned write_latency_max = 60;
  bit read_interleave;
  int unsigned max_reads_outstanding = 32;
  int unsigned max_writes_outstanding = 32;
  int unsigned read_rate_permille = 1000;
  bit ar_hold;
  bit aw_hold;
  bit b_hold;
  bit verbose;

  // Statistics
  int unsigned cycle;
  int unsigned reads_accepted;
  int unsigned writes_accepted;
  int unsigned read_beats;
  int unsigned write_beats;
  int unsigned reads_reordered;
  int unsigned ar_stall_cycles;
  int unsigned aw_stall_cycles;
  int unsigned w_stall_cycles;
  int unsigned r_stall_cycles;
  int unsigned b_stall_cycles;
  int unsigned errors_returned;
  int unsigned unwritten_line_reads;
  int unsigned attribute_faults[string];

  rcz_tb_host_memory store;
  rcz_tb_checker checks;
  rcz_tb_rand rng;

  rcz_tb_axi_burst read_queue[NUM_IDS][$];
  rcz_tb_axi_burst read_current;
  rcz_tb_axi_burst read_presented;
  int unsigned reads_outstanding;
  int unsigned read_sequence;
  int unsigned newest_read_done;
  bit any_read_done;

  rcz_tb_axi_burst write_address_queue[$];
  rcz_tb_axi_burst write_response_queue[$];
  bit [511:0] write_data_queue[$];
  bit [63:0] write_strobe_queue[$];
  bit write_last_queue[$];
  bit write_response_landed;
  int unsigned write_sequence;

  error_arm_t error_arms[$];
  read_error_t read_errors[$];
  read_hold_t read_holds[$];
  int unsigned read_watches[bit [57:0]][$];
  int unsigned read_rate_credit;
  fence_t fences[$];

  bit reset_reported;
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;
  address_payload_t ar_saved;
  address_payload_t aw_saved;
  bit [511+64+1:0] w_saved;

  initial begin
    store = new();
    checks = new(NAME);
    rng = new(instance_seed(NAME));
    verbose = verbose_default();
  end

  // Configuration

  function automatic void configure_random(int unsigned ready_gap_permille,
                                           int unsigned valid_gap_permille,
                                           int unsigned latency_min, int unsigned latency_max);
    fixed_mode = 1'b0;
    ar_ready_gap_permille = ready_gap_permille;
    aw_ready_gap_permille = ready_gap_permille;
    w_ready_gap_permille = ready_gap_permille;
    r_valid_gap_permille = valid_gap_permille;
    b_valid_gap_permille = valid_gap_permille;
    read_latency_min = latency_min;
    read_latency_max = latency_max;
    write_latency_min = latency_min > 0 ? 1 : 0;
    write_latency_max = latency_max / 4;
  endfunction

  // First read beat a fixed time after AR, one beat a cycle, always ready
  function automatic void configure_fixed(int unsigned read_latency, int unsigned write_latency);
    fixed_mode = 1'b1;
    fixed_read_latency = read_latency;
    fixed_write_latency = write_latency;
  endfunction

  function automatic void set_read_interleave(bit enable);
    read_interleave = enable;
  endfunction

  // Read data beats per 1,000 cycles, at most one a cycle
  function automatic void set_read_rate(int unsigned permille);
    read_rate_permille = permille > 1000 ? 1000 : permille;
    read_rate_credit   = 0;
  endfunction

  // Hold the beat that carries an address, in the nth later read burst that carries it
  function automatic int arm_read_hold(longint unsigned address, int unsigned nth,
                                       int unsigned cycles);
    read_hold_t hold;
    hold.address = address;
    hold.nth = nth == 0 ? 1 : nth;
    hold.beat = 0;
    hold.cycles = cycles;
    hold.fired_cycle = 0;
    hold.burst = null;
    read_holds.push_back(hold);
    return read_holds.size() - 1;
  endfunction

  function automatic int unsigned read_hold_fired(int handle);
    return read_holds[handle].fired_cycle;
  endfunction

  // Count a burst for the holds whose address it carries
  function automatic void match_read_holds(rcz_tb_axi_burst burst);
    longint unsigned last = axi_last_byte(burst.address, burst.size, burst.len);
    longint unsigned step = 64'd1 << burst.size;
    foreach (read_holds[i]) begin
      if (read_holds[i].burst != null || read_holds[i].nth == 0) continue;
      if (read_holds[i].address < burst.address || read_holds[i].address > last) continue;
      read_holds[i].nth--;
      if (read_holds[i].nth == 0) begin
        read_holds[i].burst = burst;
        read_holds[i].beat  = int'((read_holds[i].address - (burst.address & ~(step - 1))) / step);
      end
    end
  endfunction

  // Push a held burst's next beat out once it reaches the held beat
  function automatic void apply_read_holds();
    foreach (read_holds[i]) begin
      if (read_holds[i].burst == null || read_holds[i].fired_cycle != 0) continue;
      if (read_holds[i].burst.beat == read_holds[i].beat &&
          read_holds[i].burst.ready_cycle <= cycle + 1) begin
        read_holds[i].fired_cycle = cycle;
        read_holds[i].burst.ready_cycle = cycle + read_holds[i].cycles;
        if (verbose)
          tb_note($sformatf(
                  "%s: read 0x%0h held before beat %0d for %0d cycles",
                  NAME,
                  read_holds[i].burst.address,
                  read_holds[i].beat,
                  read_holds[i].cycles
                  ));
      end
    end
  endfunction

  // Record the cycle of every later read beat of the line that holds an address
  function automatic void watch_read(longint unsigned address);
    int unsigned none[$];
    read_watches[58'(address>>6)] = none;
  endfunction

  // Cycle of the nth read beat of a watched line since its watch began, 0 if none yet
  function automatic int unsigned watched_read_cycle(longint unsigned address, int unsigned nth);
    bit [57:0] line = 58'(address >> 6);
    if (nth == 0 || !read_watches.exists(line) || read_watches[line].size() < nth) return 0;
    return read_watches[line][nth-1];
  endfunction

  // Credit of the read rate limit; a beat spends 1,000
  function automatic bit read_rate_allows();
    if (read_rate_permille >= 1000) return 1'b1;
    read_rate_credit += read_rate_permille;
    if (read_rate_credit > 1000 + read_rate_permille) read_rate_credit = 1000 + read_rate_permille;
    return read_rate_credit >= 1000;
  endfunction

  // Hold ARREADY low in either mode until cleared
  function automatic void set_ar_hold(bit enable);
    ar_hold = enable;
  endfunction

  // Hold AWREADY low in either mode until cleared
  function automatic void set_aw_hold(bit enable);
    aw_hold = enable;
  endfunction

  // Show no new write response in either mode until cleared
  function automatic void set_b_hold(bit enable);
    b_hold = enable;
  endfunction

  function automatic void set_verbose(bit enable);
    verbose = enable;
  endfunction

  function automatic int unsigned cycle_count();
    return cycle;
  endfunction

  // Backdoor

  function automatic void backdoor_write8(longint unsigned address, bit [7:0] value);
    store.write8(address, value);
  endfunction

  function automatic bit [7:0] backdoor_read8(longint unsigned address);
    return store.read8(address);
  endfunction

  function automatic void backdoor_write32(longint unsigned address, bit [31:0] value);
    store.write32(address, value);
  endfunction

  function automatic bit [31:0] backdoor_read32(longint unsigned address);
    return store.read32(address);
  endfunction

  function automatic void backdoor_write64(longint unsigned address, bit [63:0] value);
    store.write64(address, value);
  endfunction

  function automatic bit [63:0] backdoor_read64(longint unsigned address);
    return store.read64(address);
  endfunction

  function automatic void backdoor_write(longint unsigned address, byte_q_t data);
    store.write_bytes(address, data);
  endfunction

  function automatic byte_q_t backdoor_read(longint unsigned address, int unsigned length);
    return store.read_bytes(address, length);
  endfunction

  function automatic int unsigned landed_cycle(longint unsigned address);
    return store.stamp(address);
  endfunction

  // Error injection

  // The next burst of that direction that touches the range gets resp
  function automatic int arm_error(bit is_write, longint unsigned address, longint unsigned length,
                                   bit [1:0] resp);
    error_arm_t arm;
    arm.is_write = is_write;
    arm.address = address;
    arm.length = length;
    arm.resp = resp;
    arm.fired_cycle = 0;
    arm.per_beat = 1'b0;
    error_arms.push_back(arm);
    return error_arms.size() - 1;
  endfunction

  // Only the read beats of the next burst that touch the range get resp
  function automatic int arm_read_beats(longint unsigned address, longint unsigned length,
                                        bit [1:0] resp);
    int handle = arm_error(1'b0, address, length, resp);
    error_arms[handle].per_beat = 1'b1;
    return handle;
  endfunction

  function automatic bit error_fired(int handle);
    return error_arms[handle].fired_cycle != 0;
  endfunction

  // Fences

  // Mark [address, address+length) as owned by software since a cycle
  function automatic int fence_add(longint unsigned address, longint unsigned length,
                                   int unsigned since_cycle);
    fence_t fence;
    int unsigned stamp;
    fence.address = address;
    fence.length = length;
    fence.since_cycle = since_cycle;
    fence.active = 1'b1;
    fences.push_back(fence);

    // Check writes that landed between the given cycle and now
    for (longint unsigned offset = 0; offset < length; offset++) begin
      stamp = store.stamp(address + offset);
      if (stamp > since_cycle) begin
        checks.report("fence", $sformatf(
                      "byte 0x%0h landed at cycle %0d, after its buffer was returned at cycle %0d",
                      address + offset,
                      stamp,
                      since_cycle
                      ));
        break;
      end
    end
    return fences.size() - 1;
  endfunction

  function automatic void fence_remove(int handle);
    fences[handle].active = 1'b0;
  endfunction

  // Self-test hooks

  function automatic void expect_violation(string kind);
    checks.expect_kind(kind);
  endfunction

  function automatic int unsigned expected_pending();
    return checks.expected.size();
  endfunction

  function automatic int unsigned violation_count();
    return checks.violations;
  endfunction

  // Burst checks

  function automatic void check_address(string channel, bit [63:0] address, bit [3:0] id,
                                        bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    longint unsigned last = axi_last_byte(address, size, len);
    if (burst != AXI_BURST_INCR)
      checks.report("burst", $sformatf("%s burst type %0d at 0x%0h", channel, burst, address));
    if (int'(len) > MAX_LEN)
      checks.report("len", $sformatf("%s len %0d at 0x%0h", channel, len, address));
    if (size > 3'd6)
      checks.report("size", $sformatf("%s size %0d at 0x%0h", channel, size, address));
    if ((address >> 12) != (last >> 12))
      checks.report("4k", $sformatf(
                    "%s 0x%0h len %0d size %0d crosses 4 KiB", channel, address, len, size));
    if (verbose)
      tb_note($sformatf("%s: %s id %0d addr 0x%0h len %0d", NAME, channel, id, address, len));
  endfunction

  // Report the first burst with each wrong attribute and count the rest, so that a fault on
  // every burst does not use up the error limit of a test
  function automatic void attribute_fault(string kind, string message);
    if (!attribute_faults.exists(kind)) attribute_faults[kind] = 0;
    attribute_faults[kind]++;
    if (attribute_faults[kind] == 1)
      checks.report(kind, {message, " (later bursts with this fault are only counted)"});
  endfunction

  // Compare the attributes of a burst with the values of the host memory port table
  function automatic void check_attributes(string channel, bit [63:0] address, bit [2:0] size,
                                           bit [3:0] cache, bit [2:0] prot);
    string prefix = channel == "AR" ? "ar" : "aw";
    if (!CHECK_ATTRIBUTES) return;
    if (address[5:0] != 6'd0)
      attribute_fault({prefix, "addr"}, $sformatf(
                      "%s burst at 0x%0h is not on a 64-byte boundary", channel, address));
    if (size != FIXED_SIZE)
      attribute_fault({prefix, "size"}, $sformatf(
                      "%s burst at 0x%0h has %sSIZE %0d, expected %0d",
                      channel,
                      address,
                      channel,
                      size,
                      FIXED_SIZE
                      ));
    if (cache != FIXED_CACHE)
      attribute_fault({prefix, "cache"}, $sformatf(
                      "%s burst at 0x%0h has %sCACHE 0b%04b, expected 0b%04b",
                      channel,
                      address,
                      channel,
                      cache,
                      FIXED_CACHE
                      ));
    if (prot != FIXED_PROT)
      attribute_fault({prefix, "prot"}, $sformatf(
                      "%s burst at 0x%0h has %sPROT 0b%03b, expected 0b%03b",
                      channel,
                      address,
                      channel,
                      prot,
                      FIXED_PROT
                      ));
  endfunction

  function automatic bit [1:0] take_error(bit is_write, rcz_tb_axi_burst burst);
    longint unsigned first = burst.address;
    longint unsigned last = axi_last_byte(burst.address, burst.size, burst.len);
    foreach (error_arms[i]) begin
      if (error_arms[i].fired_cycle == 0 && error_arms[i].is_write == is_write &&
          !error_arms[i].per_beat && first < error_arms[i].address + error_arms[i].length &&
          error_arms[i].address <= last) begin
        error_arms[i].fired_cycle = cycle;
        errors_returned++;
        tb_note($sformatf(
                "%s: injecting resp %0d on %s at 0x%0h",
                NAME,
                error_arms[i].resp,
                is_write ? "write" : "read",
                burst.address
                ));
        return error_arms[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // Mark the beats of a read that per-beat arms cover
  function automatic void take_beat_errors(rcz_tb_axi_burst burst);
    longint unsigned beat_address;
    bit hit;
    int fired[$];
    string beats = "";
    for (int unsigned beat = 0; beat <= burst.len; beat++) begin
      beat_address = axi_beat_address(burst.address, burst.size, beat) & ~64'd63;
      burst.beat_resp.push_back(burst.resp);
      foreach (error_arms[i]) begin
        if (error_arms[i].fired_cycle == 0 && error_arms[i].per_beat &&
            beat_address < error_arms[i].address + error_arms[i].length &&
            error_arms[i].address < beat_address + 64) begin
          burst.beat_resp[beat] = error_arms[i].resp;
          fired.push_back(i);
          hit = 1'b1;
        end
      end
    end
    foreach (fired[i]) error_arms[fired[i]].fired_cycle = cycle;
    if (hit) begin
      errors_returned++;
      foreach (burst.beat_resp[beat])
      if (burst.beat_resp[beat] != burst.resp) beats = {beats, $sformatf(" %0d", beat)};
      tb_note($sformatf(
              "%s: injecting read resp %0d on beats%s of the burst at 0x%0h len %0d",
              NAME,
              error_arms[fired[0]].resp,
              beats,
              burst.address,
              burst.len
              ));
    end else burst.beat_resp.delete();
  endfunction

  function automatic int unsigned draw_latency(int unsigned low, int unsigned high);
    return $unsigned(rng.range(int'(low), int'(high)));
  endfunction

  // Accept a read: check it and take its data now
  function automatic void accept_read();
    rcz_tb_axi_burst burst = new();
    bit [57:0] line;
    check_address("AR", s_axi_araddr, s_axi_arid, s_axi_arlen, s_axi_arsize, s_axi_arburst);
    check_attributes("AR", s_axi_araddr, s_axi_arsize, s_axi_arcache, s_axi_arprot);
    burst.sequence_number = read_sequence++;
    burst.id = s_axi_arid;
    burst.address = s_axi_araddr;
    burst.len = s_axi_arlen;
    burst.size = s_axi_arsize > 3'd6 ? 3'd6 : s_axi_arsize;
    burst.burst = s_axi_arburst;
    burst.accept_cycle = cycle;
    burst.resp = take_error(1'b0, burst);
    take_beat_errors(burst);
    burst.ready_cycle = cycle +
        (fixed_mode ? fixed_read_latency : draw_latency(read_latency_min, read_latency_max));
    for (int unsigned beat = 0; beat <= burst.len; beat++) begin
      line = 58'(axi_beat_address(burst.address, burst.size, beat) >> 6);
      if (!store.lines.exists(line)) unwritten_line_reads++;
      burst.data.push_back(store.read_line(line));
    end
    match_read_holds(burst);
    read_queue[burst.id].push_back(burst);
    reads_outstanding++;
    reads_accepted++;
  endfunction

  function automatic void retire_read_beat();
    rcz_tb_axi_burst burst = read_presented;
    bit [57:0] line;
    bit [1:0] resp;
    read_error_t returned;
    read_beats++;

    // Record each error beat for the reference model
    resp = burst.beat_resp.size() > 0 ? burst.beat_resp[burst.beat] : burst.resp;
    if (resp != AXI_RESP_OKAY) begin
      returned.address = axi_beat_address(burst.address, burst.size, burst.beat) & ~64'd63;
      returned.accept_cycle = burst.accept_cycle;
      returned.return_cycle = cycle;
      read_errors.push_back(returned);
    end
    if (read_watches.num() > 0) begin
      line = 58'(axi_beat_address(burst.address, burst.size, burst.beat) >> 6);
      if (read_watches.exists(line)) read_watches[line].push_back(cycle);
    end
    burst.beat++;
    if (burst.beat > burst.len) begin
      if (read_queue[burst.id].size() == 0 || read_queue[burst.id][0] != burst)
        tb_fail($sformatf("%s: model error, finished read is not its ID's head", NAME));
      else void'(read_queue[burst.id].pop_front());
      if (any_read_done && burst.sequence_number < newest_read_done) reads_reordered++;
      if (!any_read_done || burst.sequence_number > newest_read_done)
        newest_read_done = burst.sequence_number;
      any_read_done = 1'b1;
      reads_outstanding--;
      if (read_current == burst) read_current = null;
    end
  endfunction

  function automatic void accept_write_address();
    rcz_tb_axi_burst burst = new();
    check_address("AW", s_axi_awaddr, s_axi_awid, s_axi_awlen, s_axi_awsize, s_axi_awburst);
    check_attributes("AW", s_axi_awaddr, s_axi_awsize, s_axi_awcache, s_axi_awprot);
    if (s_axi_awid != 4'd0)
      checks.report("awid", $sformatf("AWID %0d at 0x%0h", s_axi_awid, s_axi_awaddr));
    burst.sequence_number = write_sequence++;
    burst.id = s_axi_awid;
    burst.address = s_axi_awaddr;
    burst.len = s_axi_awlen;
    burst.size = s_axi_awsize > 3'd6 ? 3'd6 : s_axi_awsize;
    burst.burst = s_axi_awburst;
    burst.resp = take_error(1'b1, burst);
    write_address_queue.push_back(burst);
    writes_accepted++;
  endfunction

  function automatic void accept_write_data();
    bit [63:0] unknown_bytes = '0;
    for (int i = 0; i < BEAT_BYTES; i++)
    unknown_bytes[i] = s_axi_wstrb[i] && $isunknown(s_axi_wdata[8*i+:8]);
    if ($isunknown(s_axi_wstrb) || $isunknown(s_axi_wlast) || unknown_bytes != 0)
      checks.report("x", "unknown value in a W beat under its strobes");
    write_data_queue.push_back(s_axi_wdata);
    write_strobe_queue.push_back(s_axi_wstrb);
    write_last_queue.push_back(s_axi_wlast);
    write_beats++;
  endfunction

  // Pair W beats with their AW in order; WLAST resynchronizes after a fault
  function automatic void pair_write_data();
    rcz_tb_axi_burst burst;
    bit [63:0] lanes;
    bit last;
    bit ends;
    while (write_address_queue.size() > 0 && write_data_queue.size() > 0) begin
      burst = write_address_queue[0];
      lanes = axi_beat_lanes(burst.address, burst.size, burst.beat);
      last  = write_last_queue.pop_front();
      burst.data.push_back(write_data_queue.pop_front());
      burst.strobe.push_back(write_strobe_queue.pop_front());
      if ((burst.strobe[burst.beat] & ~lanes) != 0)
        checks.report("wstrb", $sformatf(
                      "beat %0d of write 0x%0h has strobes 0x%016h outside lanes 0x%016h",
                      burst.beat,
                      burst.address,
                      burst.strobe[burst.beat],
                      lanes
                      ));
      ends = burst.beat == int'(burst.len);
      if (last && !ends)
        checks.report(
            "wlast", $sformatf(
            "WLAST on beat %0d of write 0x%0h with len %0d", burst.beat, burst.address, burst.len));
      if (!last && ends)
        checks.report("wlast", $sformatf(
                      "no WLAST on the last beat of write 0x%0h len %0d", burst.address, burst.len
                      ));
      burst.beat++;
      if (last || ends) begin
        void'(write_address_queue.pop_front());
        burst.ready_cycle = cycle +
            (fixed_mode ? fixed_write_latency : draw_latency(write_latency_min, write_latency_max));
        write_response_queue.push_back(burst);
      end
    end
  endfunction

  // Land a write in memory, checking every fence it touches
  function automatic void land_write(rcz_tb_axi_burst burst);
    longint unsigned beat_line_address;
    longint unsigned byte_address;
    if (burst.resp != AXI_RESP_OKAY) return;
    foreach (burst.data[beat]) begin
      beat_line_address = axi_beat_address(burst.address, burst.size, beat) & ~64'd63;
      store.write_line(58'(beat_line_address >> 6), burst.data[beat], burst.strobe[beat]);
      store.stamp_line(58'(beat_line_address >> 6), burst.strobe[beat], cycle);
      foreach (fences[f]) begin
        if (!fences[f].active || beat_line_address + 64'(BEAT_BYTES) <= fences[f].address ||
            beat_line_address >= fences[f].address + fences[f].length)
          continue;
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          byte_address = beat_line_address + longint'(lane);
          if (burst.strobe[beat][lane] && byte_address >= fences[f].address &&
              byte_address < fences[f].address + fences[f].length) begin
            checks.report("fence", $sformatf(
                          "write 0x%0h lands on byte 0x%0h of a buffer returned at cycle %0d",
                          burst.address,
                          byte_address,
                          fences[f].since_cycle
                          ));
            break;
          end
        end
      end
    end
  endfunction

  // Pick the read burst whose beat goes out next
  function automatic rcz_tb_axi_burst choose_read();
    rcz_tb_axi_burst candidates[$];
    rcz_tb_axi_burst oldest;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (read_queue[id].size() > 0 && read_queue[id][0].ready_cycle <= cycle + 1)
        candidates.push_back(read_queue[id][0]);
    end
    if (candidates.size() == 0) return null;
    if (read_current != null && read_current.ready_cycle > cycle + 1) read_current = null;
    if (fixed_mode) begin
      // A burst runs to its end unless a hold stops it
      if (read_current != null) return read_current;
      oldest = candidates[0];
      foreach (candidates[i])
      if (candidates[i].sequence_number < oldest.sequence_number) oldest = candidates[i];
      return oldest;
    end
    if (rng.permille(r_valid_gap_permille)) return null;
    if (read_current != null && !read_interleave) return read_current;
    return candidates[rng.below(candidates.size())];
  endfunction

  int unsigned reset_edges = 0;

  // Report once per reset
  function automatic void check_reset_quiet();
    if (!reset_reported && (s_axi_arvalid !== 1'b0 || s_axi_awvalid !== 1'b0 || s_axi_wvalid !== 1'b0)) begin
      checks.report("reset", "a valid is not low during reset");
      reset_reported = 1'b1;
    end
  endfunction

  function automatic void check_stable();
    address_payload_t ar_now = {
      s_axi_araddr,
      s_axi_arid,
      s_axi_arlen,
      s_axi_arsize,
      s_axi_arburst,
      s_axi_arcache,
      s_axi_arprot
    };
    address_payload_t aw_now = {
      s_axi_awaddr,
      s_axi_awid,
      s_axi_awlen,
      s_axi_awsize,
      s_axi_awburst,
      s_axi_awcache,
      s_axi_awprot
    };
    bit [511+64+1:0] w_now = {s_axi_wdata, s_axi_wstrb, s_axi_wlast};

    if ($isunknown({s_axi_arvalid, s_axi_awvalid, s_axi_wvalid, s_axi_rready, s_axi_bready}))
      checks.report("x", "unknown valid or ready");
    if (s_axi_arvalid === 1'b1 && $isunknown(ar_now)) checks.report("x", "unknown AR payload");
    if (s_axi_awvalid === 1'b1 && $isunknown(aw_now)) checks.report("x", "unknown AW payload");

    if (ar_waiting && s_axi_arvalid !== 1'b1)
      checks.report("stable", "ARVALID dropped before ARREADY");
    else if (ar_waiting && ar_now !== ar_saved)
      checks.report("stable", "AR payload changed before ARREADY");
    if (aw_waiting && s_axi_awvalid !== 1'b1)
      checks.report("stable", "AWVALID dropped before AWREADY");
    else if (aw_waiting && aw_now !== aw_saved)
      checks.report("stable", "AW payload changed before AWREADY");
    if (w_waiting && s_axi_wvalid !== 1'b1) checks.report("stable", "WVALID dropped before WREADY");
    else if (w_waiting && w_now !== w_saved)
      checks.report("stable", "W payload changed before WREADY");

    ar_waiting = s_axi_arvalid === 1'b1 && !s_axi_arready;
    aw_waiting = s_axi_awvalid === 1'b1 && !s_axi_awready;
    w_waiting = s_axi_wvalid === 1'b1 && !s_axi_wready;
    ar_saved = ar_now;
    aw_saved = aw_now;
    w_saved = w_now;
  endfunction

  // Bursts fully written before a reset still land; the rest is dropped
  function automatic void reset_state();
    foreach (write_response_queue[i]) begin
      if (!(i == 0 && write_response_landed)) land_write(write_response_queue[i]);
    end
    for (int id = 0; id < NUM_IDS; id++) read_queue[id].delete();
    read_errors.delete();
    write_address_queue.delete();
    write_response_queue.delete();
    write_data_queue.delete();
    write_strobe_queue.delete();
    write_last_queue.delete();
    read_current = null;
    read_presented = null;
    reads_outstanding = 0;
    write_response_landed = 1'b0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
    s_axi_arready <= 1'b0;
    s_axi_awready <= 1'b0;
    s_axi_wready <= 1'b0;
    s_axi_bvalid <= 1'b0;
    s_axi_bid <= '0;
    s_axi_bresp <= '0;
    s_axi_rvalid <= 1'b0;
    s_axi_rdata <= '0;
    s_axi_rid <= '0;
    s_axi_rresp <= '0;
    s_axi_rlast <= 1'b0;
  endfunction

  // Drive outputs low before the first edge
  initial begin
    s_axi_arready = 1'b0;
    s_axi_awready = 1'b0;
    s_axi_wready  = 1'b0;
    s_axi_bvalid  = 1'b0;
    s_axi_rvalid  = 1'b0;
  end

  // Model the slave one edge at a time; reset is taken at the edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // A random start state can leave the synchronized reset low with no falling edge, so
      // the engine's flops clear at this first edge; the check starts one edge later.
      if (reset_edges > 0) check_reset_quiet();
      reset_edges++;
      reset_state();
    end else begin
      reset_edges = 0;
      reset_reported = 1'b0;
      check_stable();

      // Count stalls
      if (s_axi_arvalid && !s_axi_arready) ar_stall_cycles++;
      if (s_axi_awvalid && !s_axi_awready) aw_stall_cycles++;
      if (s_axi_wvalid && !s_axi_wready) w_stall_cycles++;
      if (s_axi_rvalid && !s_axi_rready) r_stall_cycles++;
      if (s_axi_bvalid && !s_axi_bready) b_stall_cycles++;

      // Take the handshakes of this edge
      if (s_axi_arvalid && s_axi_arready) accept_read();
      if (s_axi_rvalid && s_axi_rready) retire_read_beat();
      if (s_axi_awvalid && s_axi_awready) accept_write_address();
      if (s_axi_wvalid && s_axi_wready) accept_write_data();
      if (s_axi_bvalid && s_axi_bready) begin
        void'(write_response_queue.pop_front());
        write_response_landed = 1'b0;
      end
      pair_write_data();

      // Drive read data
      if (!(s_axi_rvalid && !s_axi_rready)) begin
        apply_read_holds();
        read_presented = read_rate_allows() ? choose_read() : null;
        if (read_presented != null) begin
          if (read_rate_permille < 1000) read_rate_credit -= 1000;
          read_current = read_presented;
          s_axi_rvalid <= 1'b1;
          s_axi_rdata <= read_presented.data[read_presented.beat];
          s_axi_rid <= read_presented.id;
          s_axi_rresp <= read_presented.beat_resp.size() > 0 ?
              read_presented.beat_resp[read_presented.beat] : read_presented.resp;
          s_axi_rlast <= read_presented.beat == int'(read_presented.len);
        end else begin
          s_axi_rvalid <= 1'b0;
          s_axi_rlast  <= 1'b0;
        end
      end

      // Drive write responses; a write lands when its response is first shown
      if (!(s_axi_bvalid && !s_axi_bready)) begin
        if (write_response_queue.size() > 0 && write_response_queue[0].ready_cycle <= cycle + 1 &&
            !b_hold && (fixed_mode || !rng.permille(
                b_valid_gap_permille
            ))) begin
          if (!write_response_landed) land_write(write_response_queue[0]);
          write_response_landed = 1'b1;
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= write_response_queue[0].id;
          s_axi_bresp <= write_response_queue[0].resp;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      // Drive readies
      if (fixed_mode) begin
        s_axi_arready <= !ar_hold;
        s_axi_awready <= !aw_hold;
        s_axi_wready  <= 1'b1;
      end else begin
        s_axi_arready <= reads_outstanding < max_reads_outstanding && !rng.permille(
            ar_ready_gap_permille
        ) && !ar_hold;
        s_axi_awready <= write_address_queue.size() + write_response_queue.size() <
            max_writes_outstanding && !rng.permille(
            aw_ready_gap_permille
        ) && !aw_hold;
        s_axi_wready <= write_data_queue.size() < MAX_BUFFERED_WRITE_BEATS && !rng.permille(
            w_ready_gap_permille
        );
      end
    end
  end

  // Count the bursts whose faults were not reported one by one
  final begin
    foreach (attribute_faults[kind])
    if (attribute_faults[kind] > 1)
      tb_note($sformatf("%s: %0d bursts with a %s fault in all", NAME, attribute_faults[kind], kind
              ));
  end

  /* verilator lint_on BLKSEQ */

endmodule
