// ICRC and IPv4 checksum unit testbench

module tb;
  import rcz_pkg::DATA_W;
  import rcz_pkg::KEEP_W;
  import rcz_crc32_table_pkg::CRC32_W;

  localparam int PORTS = 2;
  localparam int PORT_W = $clog2(PORTS);
  localparam int BYTE_W = 8;
  localparam int ICRC_BYTES = 4;
  localparam int IPV4_BYTE = 14;
  localparam int IPV4_BYTES = 20;
  localparam int IPV4_W = IPV4_BYTES * BYTE_W;
  localparam int IPV4_CHECKSUM_BYTE = 10;
  localparam int CHECKSUM_W = 16;
  localparam int DRAIN_CYCLES = 64;
  localparam int TIMEOUT_CYCLES = 2_000_000;
  localparam int RESET_RECORDS = 200;
  localparam int REPORTED_ERRORS = 20;

  typedef logic [PORT_W-1:0] port_t;

  typedef struct {
    int record;
    bit check;
  } header_job_t;

  localparam port_t TRANSMIT = 0;
  localparam port_t RECEIVE = 1;

  logic                         clk;
  logic                         rst_n;

  logic                         stream_valid        [PORTS];
  logic        [    DATA_W-1:0] stream_data         [PORTS];
  logic        [    KEEP_W-1:0] stream_keep         [PORTS];
  logic                         stream_first        [PORTS];
  logic                         stream_last         [PORTS];
  logic                         result_valid        [PORTS];
  logic        [   CRC32_W-1:0] result_icrc         [PORTS];
  logic                         result_match        [PORTS];

  logic                         header_valid;
  logic                         header_check;
  logic        [    IPV4_W-1:0] header_data;
  logic                         checksum_valid;
  logic        [CHECKSUM_W-1:0] checksum_value;
  logic                         checksum_zero;

  logic        [    DATA_W-1:0] beat_store          [    $];
  int                           record_bytes        [    $];
  int                           record_first_beat   [    $];
  logic        [   CRC32_W-1:0] record_icrc         [    $];
  bit                           record_match        [    $];
  logic        [CHECKSUM_W-1:0] record_ipv4_checksum[    $];
  bit                           record_ipv4_good    [    $];

  int                           expected_frames     [PORTS] [$];
  header_job_t                  expected_headers    [    $];

  int                           errors;
  int                           results_checked     [PORTS];
  int                           mismatches_flagged;
  int                           headers_checked;
  int                           bad_headers_flagged;

  rcz_icrc #(
      .FRAME_HAS_ICRC(1'b0)
  ) u_transmit (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_valid(stream_valid[TRANSMIT]),
      .frame_data (stream_data[TRANSMIT]),
      .frame_keep (stream_keep[TRANSMIT]),
      .frame_first(stream_first[TRANSMIT]),
      .frame_last (stream_last[TRANSMIT]),
      .icrc_valid (result_valid[TRANSMIT]),
      .icrc_value (result_icrc[TRANSMIT]),
      .icrc_match (result_match[TRANSMIT])
  );

  rcz_icrc #(
      .FRAME_HAS_ICRC(1'b1)
  ) u_receive (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_valid(stream_valid[RECEIVE]),
      .frame_data (stream_data[RECEIVE]),
      .frame_keep (stream_keep[RECEIVE]),
      .frame_first(stream_first[RECEIVE]),
      .frame_last (stream_last[RECEIVE]),
      .icrc_valid (result_valid[RECEIVE]),
      .icrc_value (result_icrc[RECEIVE]),
      .icrc_match (result_match[RECEIVE])
  );

  rcz_ipv4_csum u_checksum (
      .clk           (clk),
      .rst_n         (rst_n),
      .header_valid  (header_valid),
      .header_check  (header_check),
      .header_data   (header_data),
      .checksum_valid(checksum_valid),
      .checksum_value(checksum_value),
      .checksum_zero (checksum_zero)
  );

  // Generate clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "tb: FAIL, time-out after %0d cycles", TIMEOUT_CYCLES);
  end

  function automatic void report_error(input string message);
    errors++;
    if (errors <= REPORTED_ERRORS) begin
      $display("tb: ERROR at %0t: %s", $time, message);
    end
  endfunction

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  // Read frames written by the model
  task automatic load_records(input string path);
    int                    file;
    int                    count;
    int                    bytes;
    logic [   CRC32_W-1:0] icrc;
    int                    match;
    logic [CHECKSUM_W-1:0] ipv4_checksum;
    int                    ipv4_good;
    logic [    DATA_W-1:0] beat;

    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "tb: FAIL, cannot open %s (run model.py first)", path);
    end
    if ($fscanf(file, "%d", count) != 1 || count <= 0) begin
      $fatal(1, "tb: FAIL, no record count in %s", path);
    end
    for (int record = 0; record < count; record++) begin
      if ($fscanf(file, "%d %h %d %h %d", bytes, icrc, match, ipv4_checksum, ipv4_good) != 5) begin
        $fatal(1, "tb: FAIL, record %0d of %s is malformed", record, path);
      end
      record_bytes.push_back(bytes);
      record_first_beat.push_back(beat_store.size());
      record_icrc.push_back(icrc);
      record_match.push_back(match != 0);
      record_ipv4_checksum.push_back(ipv4_checksum);
      record_ipv4_good.push_back(ipv4_good != 0);
      for (int index = 0; index < (bytes + KEEP_W - 1) / KEEP_W; index++) begin
        if ($fscanf(file, "%h", beat) != 1) begin
          $fatal(1, "tb: FAIL, record %0d of %s is cut short", record, path);
        end
        beat_store.push_back(beat);
      end
    end
    $fclose(file);
  endtask

  // Drive one idle cycle with noise
  task automatic drive_idle(input port_t port);
    stream_valid[port] <= 1'b0;
    stream_data[port]  <= random_beat();
    stream_keep[port]  <= {$urandom(), $urandom()};
    stream_first[port] <= 1'($urandom_range(1));
    stream_last[port]  <= 1'($urandom_range(1));
    @(posedge clk);
  endtask

  // Stream one frame, the transmit port without its ICRC
  task automatic drive_frame(input port_t port, input int record, input int gap_percent,
                             input int beat_limit);
    int                length;
    int                beats;
    int                remaining;
    logic [KEEP_W-1:0] keep;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] noise;

    length = record_bytes[record] - (port == TRANSMIT ? ICRC_BYTES : 0);
    beats  = (length + KEEP_W - 1) / KEEP_W;
    for (int index = 0; index < beats && index != beat_limit; index++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        drive_idle(port);
      end
      remaining = length - index * KEEP_W;
      keep = remaining >= KEEP_W ? '1 : (KEEP_W'(1) << remaining) - 1'b1;
      data = beat_store[record_first_beat[record]+index];
      noise = random_beat();
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (!keep[lane]) begin
          data[lane*BYTE_W+:BYTE_W] = noise[lane*BYTE_W+:BYTE_W];
        end
      end
      stream_valid[port] <= 1'b1;
      stream_data[port]  <= data;
      stream_keep[port]  <= keep;
      stream_first[port] <= index == 0;
      stream_last[port]  <= index == beats - 1;
      if (index == beats - 1) begin
        expected_frames[port].push_back(record);
      end
      @(posedge clk);
    end
  endtask

  task automatic drive_frames(input port_t port, input int first_record, input int count,
                              input int gap_percent);
    for (int record = first_record; record < first_record + count; record++) begin
      drive_frame(port, record, gap_percent, -1);
      if (port == TRANSMIT && (record - first_record + 1) % 1000 == 0) begin
        $display("tb: %0d frames sent, %0d errors", record - first_record + 1, errors);
      end
    end
    drive_idle(port);
  endtask

  // Present one header, the generate mode with a noisy checksum field
  task automatic drive_header(input int record, input bit check, input int gap_percent);
    logic [IPV4_W-1:0] header;

    while ($urandom_range(
        99
    ) < gap_percent) begin
      header_valid <= 1'b0;
      header_check <= 1'($urandom_range(1));
      header_data  <= IPV4_W'(random_beat());
      @(posedge clk);
    end
    header = beat_store[record_first_beat[record]][IPV4_BYTE*BYTE_W+:IPV4_W];
    if (!check) begin
      header[IPV4_CHECKSUM_BYTE*BYTE_W+:CHECKSUM_W] = CHECKSUM_W'($urandom());
    end
    header_valid <= 1'b1;
    header_check <= check;
    header_data  <= header;
    expected_headers.push_back('{record: record, check: check});
    @(posedge clk);
  endtask

  task automatic drive_headers(input int first_record, input int count, input int gap_percent);
    for (int record = first_record; record < first_record + count; record++) begin
      drive_header(record, 1'b0, gap_percent);
      drive_header(record, 1'b1, gap_percent);
    end
    header_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Check ICRC results
  function automatic void check_result(input port_t port);
    int record;

    if (expected_frames[port].size() == 0) begin
      report_error($sformatf("port %0d gave a result with no frame outstanding", port));
      return;
    end
    record = expected_frames[port].pop_front();
    results_checked[port]++;
    if (result_icrc[port] !== record_icrc[record]) begin
      report_error($sformatf(
                   "port %0d record %0d (%0d bytes): ICRC %08x, scapy %08x",
                   port,
                   record,
                   record_bytes[record],
                   result_icrc[port],
                   record_icrc[record]
                   ));
    end
    if (port == RECEIVE) begin
      if (result_match[port] !== record_match[record]) begin
        report_error($sformatf(
                     "record %0d (%0d bytes): match %b, expected %b",
                     record,
                     record_bytes[record],
                     result_match[port],
                     record_match[record]
                     ));
      end
      if (!record_match[record]) begin
        mismatches_flagged++;
      end
    end
  endfunction

  for (genvar port = 0; port < PORTS; port++) begin : g_monitor
    always @(posedge clk) begin
      if (rst_n && result_valid[port]) begin
        check_result(port_t'(port));
      end
    end
  end

  // Check checksum results
  function automatic void check_checksum();
    header_job_t job;

    if (expected_headers.size() == 0) begin
      report_error("checksum result with no header outstanding");
    end else begin
      job = expected_headers.pop_front();
      headers_checked++;
      if (checksum_zero !== (checksum_value == '0)) begin
        report_error($sformatf("checksum_zero %b for value %04x", checksum_zero, checksum_value));
      end
      if (!job.check && checksum_value !== record_ipv4_checksum[job.record]) begin
        report_error($sformatf(
                     "record %0d: IPv4 checksum %04x, scapy %04x",
                     job.record,
                     checksum_value,
                     record_ipv4_checksum[job.record]
                     ));
      end
      if (job.check && checksum_zero !== record_ipv4_good[job.record]) begin
        report_error($sformatf(
                     "record %0d: IPv4 check zero %b, header good %b",
                     job.record,
                     checksum_zero,
                     record_ipv4_good[job.record]
                     ));
      end
      if (job.check && !record_ipv4_good[job.record]) begin
        bad_headers_flagged++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && checksum_valid) begin
      check_checksum();
    end
  end

  // Wait for every result
  task automatic wait_drained(input string phase);
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (expected_frames[TRANSMIT].size() != 0 || expected_frames[RECEIVE].size() != 0 ||
        expected_headers.size() != 0) begin
      report_error($sformatf(
                   "%s: %0d transmit, %0d receive and %0d header results missing",
                   phase,
                   expected_frames[TRANSMIT].size(),
                   expected_frames[RECEIVE].size(),
                   expected_headers.size()
                   ));
      expected_frames[TRANSMIT].delete();
      expected_frames[RECEIVE].delete();
      expected_headers.delete();
    end
    $display("tb: %s done, %0d transmit and %0d receive results, %0d headers, %0d errors", phase,
             results_checked[TRANSMIT], results_checked[RECEIVE], headers_checked, errors);
  endtask

  task automatic run_phase(input string phase, input int first_record, input int count,
                           input int gap_percent);
    $display("tb: %s, %0d frames, %0d%% idle chance per beat", phase, count, gap_percent);
    fork
      drive_frames(TRANSMIT, first_record, count, gap_percent);
      drive_frames(RECEIVE, first_record, count, gap_percent);
      drive_headers(first_record, count, gap_percent);
    join
    wait_drained(phase);
  endtask

  // Reset in mid-frame, then send in the first cycle after reset
  task automatic reset_phase(input int long_record);
    $display("tb: reset in mid-frame");
    fork
      drive_frame(TRANSMIT, long_record, 0, 10);
      drive_frame(RECEIVE, long_record, 0, 10);
    join
    header_valid <= 1'b1;
    header_check <= 1'b0;
    header_data  <= IPV4_W'(random_beat());
    @(posedge clk);
    rst_n <= 1'b0;
    for (int cycle = 0; cycle < 3; cycle++) begin
      stream_valid[TRANSMIT] <= 1'b1;
      stream_valid[RECEIVE]  <= 1'b1;
      @(posedge clk);
    end
    rst_n <= 1'b1;
    run_phase("after reset", 0, RESET_RECORDS, 0);
  endtask

  initial begin
    string path;
    int    records;

    errors = 0;
    mismatches_flagged = 0;
    headers_checked = 0;
    bad_headers_flagged = 0;
    results_checked[TRANSMIT] = 0;
    results_checked[RECEIVE] = 0;
    rst_n = 1'b0;
    header_valid = 1'b0;
    header_check = 1'b0;
    header_data = '0;
    for (int port = 0; port < PORTS; port++) begin
      stream_valid[port] = 1'b0;
      stream_data[port]  = '0;
      stream_keep[port]  = '0;
      stream_first[port] = 1'b0;
      stream_last[port]  = 1'b0;
    end

    if (!$value$plusargs("frames=%s", path)) begin
      path = "build/icrc/frames.hex";
    end
    $display("tb: loading %s", path);
    load_records(path);
    records = record_bytes.size();
    $display("tb: %0d records, %0d beats", records, beat_store.size());

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_phase("back-to-back", 0, records, 0);
    run_phase("random idle gaps", 0, records, 25);
    reset_phase(records / 2);

    $display("tb: %0d receive frames flagged bad, %0d bad IPv4 headers flagged",
             mismatches_flagged, bad_headers_flagged);
    if (errors == 0 && results_checked[TRANSMIT] == 2 * records + RESET_RECORDS &&
        results_checked[RECEIVE] == 2 * records + RESET_RECORDS &&
        headers_checked == 2 * (2 * records + RESET_RECORDS)) begin
      $display("tb: PASS");
    end else begin
      $fatal(1, "tb: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
