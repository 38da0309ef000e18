// Context slice testbench

module tb #(
    parameter int NUM_QP = 1024,
    parameter int ROW_W = 64,
    parameter int BANKS = 4,
    parameter int TAG_W = 8,
    parameter int WBB_DEPTH = 2
);

  localparam int QpnWidth = rcz_pkg::QPN_W;
  localparam int Latency = 2;
  localparam int RowsPerBank = NUM_QP / BANKS;
  localparam int RandomOps = 4000;
  localparam int BurstCount = 60;
  localparam int ConflictOps = 1500;
  localparam int SmallSetOps = 6000;
  localparam int ResetRounds = 4;
  localparam int SequenceRounds = 100;
  localparam int SequenceCount = 4;
  localparam longint CycleLimit = 400000;

  // Longest stall the slice checker allows; the pipeline model's plan rule allows 3
  localparam int StallBound = 4;
  localparam int PlanStallLimit = 3;

  // Cycles for the pipeline to empty and every buffer to drain
  localparam int DrainCycles = Latency + 2 + WBB_DEPTH + 2;

  typedef logic [QpnWidth-1:0] qpn_t;
  typedef logic [$clog2(NUM_QP)-1:0] qp_index_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TAG_W-1:0] tag_t;

  typedef struct {
    qpn_t   qpn;
    tag_t   tag;
    row_t   row;
    longint cycle;
  } expect_t;

  logic                clk;
  logic                rst_n;
  row_t                init_row;
  logic                init_done;
  logic                op_valid;
  logic                op_ready;
  qpn_t                op_qpn;
  tag_t                op_tag;
  logic                mod_valid;
  qpn_t                mod_qpn;
  tag_t                mod_tag;
  row_t                mod_row;
  logic                mod_write;
  row_t                mod_row_new;

  // Serial model state
  row_t                model_rows      [       NUM_QP];
  expect_t             expected        [            $];
  longint              cycle;
  int                  errors;
  int                  checked;
  int                  accepted;
  int                  stall_cycles;
  int                  burst_gaps;
  int                  source_counts   [            4];
  int                  merge_count;
  int                  allocate_count;
  int                  drain_count;
  int                  last_wait;
  logic                fire_read;
  int                  stall_run;
  int                  longest_stall;
  int                  allocate_total;
  int                  supersede_total;
  int                  sequence_runs   [SequenceCount];
  int                  sequence_stall  [SequenceCount];
  int                  sequence_reached[SequenceCount];

  // Buffer events of every bank
  logic    [BANKS-1:0] bank_allocate;
  logic    [BANKS-1:0] bank_supersede;
  logic    [BANKS-1:0] bank_overflow;
  logic    [BANKS-1:0] bank_occupied;

  rcz_qpc_slice #(
      .ROW_W    (ROW_W),
      .NUM_QP   (NUM_QP),
      .BANKS    (BANKS),
      .TAG_W    (TAG_W),
      .WBB_DEPTH(WBB_DEPTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_row   (init_row),
      .init_done  (init_done),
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

  // Owner update: scale the row and add the tag, and skip the write for tags divisible by 4
  function automatic row_t modify_row(input row_t row, input tag_t tag);
    return row * 3 + row_t'(tag) + 1;
  endfunction

  function automatic logic modify_writes(input tag_t tag);
    return (tag % 4) != 0;
  endfunction

  assign mod_row_new = modify_row(mod_row, mod_tag);
  assign mod_write   = modify_writes(mod_tag);

  // Watch the write-back buffers
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_watch
    assign bank_allocate[bank] = dut.g_bank[bank].write_allocate;
    assign bank_supersede[bank] = dut.g_bank[bank].write_back &&
        (|dut.g_bank[bank].write_entry_hit);
    assign bank_overflow[bank] = dut.g_bank[bank].write_allocate && !(|dut.g_bank[bank].free_first);
    assign bank_occupied[bank] = |dut.g_bank[bank].entry_valid_q;
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Check every presented row against the serial model
  initial begin
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle > CycleLimit) begin
        $display("FAIL: cycle limit %0d reached", CycleLimit);
        $fatal(1, "qpc_slice testbench timed out");
      end
      if (rst_n === 1'b1) begin
        if (mod_valid) begin
          if (expected.size() == 0) begin
            errors++;
            $error("cycle %0d: mod_valid with no op outstanding (qpn %0d)", cycle, mod_qpn);
          end else begin
            expect_t head;
            head = expected.pop_front();
            checked++;
            if (mod_qpn !== head.qpn || mod_tag !== head.tag || mod_row !== head.row ||
              cycle != head.cycle + longint'(Latency)) begin
              errors++;
              $error(
                  "cycle %0d: got qpn %0d tag %0h row %0h, want qpn %0d tag %0h row %0h from %0d",
                  cycle, mod_qpn, mod_tag, mod_row, head.qpn, head.tag, head.row, head.cycle);
            end
          end
        end
        if (op_valid && op_ready) begin
          expect_t   item;
          qp_index_t index;
          index = qp_index_t'(op_qpn);
          item.qpn = op_qpn;
          item.tag = op_tag;
          item.row = model_rows[index];
          item.cycle = cycle;
          expected.push_back(item);
          if (modify_writes(op_tag)) begin
            model_rows[index] = modify_row(model_rows[index], op_tag);
          end
          accepted++;
          source_counts[dut.op_source]++;
          fire_read = dut.read_fire;
        end

        // Bound every stall
        if (init_done && op_valid && !op_ready) begin
          stall_cycles++;
          stall_run++;
        end else begin
          stall_run = 0;
        end
        if (stall_run > longest_stall) begin
          longest_stall = stall_run;
        end
        if (stall_run == StallBound + 1) begin
          errors++;
          $error("cycle %0d: op on qpn %0d stalled more than %0d cycles", cycle, op_qpn,
                 StallBound);
        end

        // Catch a write that finds no buffer entry
        if (|bank_overflow) begin
          errors++;
          $error("cycle %0d: write-back buffer overflow in banks %b", cycle, bank_overflow);
        end
        allocate_total += $countones(bank_allocate);
        supersede_total += $countones(bank_supersede);

        if (dut.g_bank[0].write_back && dut.g_bank[0].port_read &&
            (|dut.g_bank[0].write_entry_hit)) begin
          merge_count++;
        end
        if (dut.g_bank[0].write_allocate) begin
          allocate_count++;
        end
        if (dut.g_bank[0].drain) begin
          drain_count++;
        end
      end else begin
        stall_run = 0;
      end
    end
  end

  // Drive one op and hold it until accepted, counting the cycles it waited
  task automatic send_op(input qpn_t qpn, input tag_t tag);
    logic taken;
    last_wait = 0;
    op_valid = 1'b1;
    op_qpn = qpn;
    op_tag = tag;
    forever begin
      #2;
      taken = op_ready && rst_n;
      @(posedge clk);
      @(negedge clk);
      if (taken) begin
        break;
      end
      last_wait++;
    end
  endtask

  task automatic idle(input int cycles);
    op_valid = 1'b0;
    op_qpn   = qpn_t'($urandom());
    op_tag   = tag_t'($urandom());
    repeat (cycles) @(negedge clk);
  endtask

  function automatic qpn_t random_qpn();
    return qpn_t'($urandom_range(NUM_QP - 1, 0));
  endfunction

  function automatic tag_t random_tag();
    return tag_t'($urandom());
  endfunction

  function automatic tag_t writing_tag();
    return tag_t'(($urandom() & ~32'h3) | $urandom_range(3, 1));
  endfunction

  function automatic tag_t reading_tag();
    return tag_t'($urandom() & ~32'h3);
  endfunction

  // Reset with a new init row and check the sweep
  task automatic reset_slice(input qpn_t first_qpn, input tag_t first_tag);
    rst_n = 1'b0;
    op_valid = 1'b0;
    init_row = {$urandom(), $urandom()};
    expected.delete();
    for (int qp = 0; qp < NUM_QP; qp++) begin
      model_rows[qp] = init_row;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Hold an op through the sweep, so it must go in the first ready cycle
    send_op(first_qpn, first_tag);
    if (last_wait != RowsPerBank) begin
      errors++;
      $error("first op after reset waited %0d cycles, want %0d", last_wait, RowsPerBank);
    end
    $display("[%0d] reset done, first op went after %0d cycles", cycle, last_wait);
  endtask

  // Assert reset at a random point inside the low clock phase, in mid-traffic
  task automatic reset_in_traffic();
    fork
      begin
        repeat ($urandom_range(300, 20)) begin send_op(random_qpn(), tag_t'($urandom()));
            end
      end
      begin
        repeat ($urandom_range(200, 30)) @(negedge clk);
        #3;
      end
    join_any
    disable fork;
    reset_slice(random_qpn(), random_tag());
  endtask

  task automatic run_random();
    for (int count = 0; count < RandomOps; count++) begin
      send_op(random_qpn(), tag_t'($urandom()));
      if ($urandom_range(4, 0) == 0) begin
        idle($urandom_range(3, 1));
      end
    end
    idle(4);
  endtask

  task automatic run_bursts();
    int   length;
    qpn_t qpn;
    for (int burst = 0; burst < BurstCount; burst++) begin
      qpn = random_qpn();
      length = $urandom_range(32, 8);
      for (int count = 0; count < length; count++) begin
        send_op(qpn, tag_t'($urandom()));
        if (count > 0 && last_wait != 0) begin
          burst_gaps++;
          errors++;
          $error("same-QP burst op %0d on qpn %0d waited %0d cycles", count, qpn, last_wait);
        end
      end
      if ($urandom_range(1, 0) == 0) begin
        idle($urandom_range(4, 1));
      end
    end
    idle(4);
  endtask

  task automatic run_conflicts();
    int bank;
    int stalls_before;
    stalls_before = stall_cycles;
    for (int count = 0; count < ConflictOps; count++) begin
      if (count % 100 == 0) begin
        bank = $urandom_range(BANKS - 1, 0);
      end
      send_op(qpn_t'(bank + BANKS * $urandom_range(RowsPerBank - 1, 0)), tag_t'($urandom()));
    end
    idle(6);
    if (stall_cycles == stalls_before) begin
      errors++;
      $error("bank conflicts never filled a write-back buffer");
    end
    $display("[%0d] bank conflicts: %0d stall cycles", cycle, stall_cycles - stalls_before);
  endtask

  task automatic run_small_set();
    qpn_t set[6];
    for (int index = 0; index < 6; index++) begin
      set[index] = qpn_t'((index % 2) + BANKS * $urandom_range(RowsPerBank - 1, 0));
    end
    for (int count = 0; count < SmallSetOps; count++) begin
      send_op(set[$urandom_range(5, 0)], tag_t'($urandom()));
      if ($urandom_range(7, 0) == 0) begin
        idle($urandom_range(4, 1));
      end
    end
    idle(4);
  endtask

  // Pick distinct QPs of one bank
  task automatic pick_bank_mates(input int bank, input int count, output qpn_t mates[$]);
    int   rows [$];
    int   row;
    logic used;
    mates.delete();
    while (rows.size() < count) begin
      row  = $urandom_range(RowsPerBank - 1, 0);
      used = 1'b0;
      foreach (rows[index]) begin
        if (rows[index] == row) begin
          used = 1'b1;
        end
      end
      if (!used) begin
        rows.push_back(row);
        mates.push_back(qpn_t'(bank + BANKS * row));
      end
    end
  endtask

  // Run back-to-back random ops, a share of them on one bank
  task automatic run_traffic(input int bank, input int count, input int bank_percent);
    for (int index = 0; index < count; index++) begin
      if ($urandom_range(99, 0) >= bank_percent) begin
        send_op(random_qpn(), random_tag());
      end else begin
        send_op(qpn_t'(bank + BANKS * $urandom_range(RowsPerBank - 1, 0)), random_tag());
      end
    end
  endtask

  // Replay a pipeline model sequence on bank-mates, held through the sweep or inside traffic
  task automatic run_sequence(input int number, input int pattern[$], input logic after_reset,
                              output int waits[$], output logic reads[$], output int superseded);
    int    symbols;
    int    bank;
    int    stall;
    int    errors_before;
    int    supersede_before;
    qpn_t  mates[$];
    string text;

    symbols = 0;
    foreach (pattern[index]) begin
      if (pattern[index] >= symbols) begin
        symbols = pattern[index] + 1;
      end
    end
    bank = $urandom_range(BANKS - 1, 0);
    pick_bank_mates(bank, symbols, mates);
    waits.delete();
    reads.delete();
    errors_before = errors;

    // Lead in with the sweep or with random traffic
    if (after_reset) begin
      supersede_before = supersede_total;
      reset_slice(mates[pattern[0]], writing_tag());
    end else begin
      run_traffic(bank, $urandom_range(200, 20), 50 * $urandom_range(1, 0));
      supersede_before = supersede_total;
      send_op(mates[pattern[0]], writing_tag());
    end
    waits.push_back(last_wait);
    reads.push_back(fire_read);

    // Issue the rest in consecutive cycles unless stalled
    for (int index = 1; index < pattern.size(); index++) begin
      send_op(mates[pattern[index]], writing_tag());
      waits.push_back(last_wait);
      reads.push_back(fire_read);
    end

    // Go on with traffic, then let every buffer drain
    if (!after_reset) begin
      run_traffic(bank, $urandom_range(60, 0), 50);
    end
    idle(DrainCycles);
    superseded = supersede_total - supersede_before;
    if (bank_occupied != '0) begin
      errors++;
      $error("sequence %0d: buffers of banks %b still hold writes after %0d idle cycles", number,
             bank_occupied, DrainCycles);
    end

    // Read every QP of the sequence back from its RAM
    for (int symbol = 0; symbol < symbols; symbol++) begin
      send_op(mates[symbol], reading_tag());
      if (!fire_read) begin
        errors++;
        $error("sequence %0d: read-back of qpn %0d did not read the RAM", number, mates[symbol]);
      end
    end
    idle(Latency + 1);

    // Record the longest stall inside the sequence
    stall = 0;
    text  = "";
    foreach (waits[index]) begin
      if ((index > 0 || !after_reset) && waits[index] > stall) begin
        stall = waits[index];
      end
      text = {text, $sformatf(" %0d%s", waits[index], reads[index] ? "r" : "f")};
    end
    sequence_runs[number-1]++;
    if (stall > sequence_stall[number-1]) begin
      sequence_stall[number-1] = stall;
    end
    if (after_reset || errors != errors_before) begin
      $display("[%0d] sequence %0d %s, bank %0d, waits%s, superseded %0d, %0d errors", cycle,
               number, after_reset ? "after reset" : "in traffic", bank, text, superseded,
               errors - errors_before);
    end
  endtask

  // Replay the pipeline model's counterexamples; r marks a RAM read in the waits, f a forward
  task automatic run_model_sequences(input logic after_reset);
    int waits[$];
    logic reads[$];
    int superseded;
    int pattern[$];
    logic consecutive;
    logic all_read;

    // A buffered write of QP 0 must not land over its newer write
    run_sequence(1, '{0, 0, 1, 2}, after_reset, waits, reads, superseded);
    if (superseded != 0) begin
      sequence_reached[0]++;
    end
    if (after_reset && superseded == 0) begin
      errors++;
      $error("sequence 1 never superseded a buffered write of its own QP");
    end

    // A one-entry buffer holds QP 0, so the read of QP 4 must wait
    run_sequence(2, '{0, 0, 0, 1, 2}, after_reset, waits, reads, superseded);
    consecutive = waits[1] == 0 && waits[2] == 0 && waits[3] == 0;
    if (WBB_DEPTH == 1 && consecutive && reads[3]) begin
      sequence_reached[1]++;
      if (waits[4] == 0) begin
        errors++;
        $error("sequence 2: the read of QP 4 went while its bank buffer was full");
      end
    end else if (WBB_DEPTH == 1 && after_reset) begin
      errors++;
      $error("sequence 2 did not fill the buffer after reset");
    end

    // Longest stall of the plan's rule
    run_sequence(3, '{0, 0, 1, 2}, after_reset, waits, reads, superseded);
    foreach (waits[index]) begin
      if (index > 0 && waits[index] != 0) begin
        sequence_reached[2]++;
        break;
      end
    end

    // Fill the buffer with other QPs' writes, so that the next read must wait
    pattern.delete();
    for (int index = 0; index < WBB_DEPTH + 4; index++) begin
      pattern.push_back(index);
    end
    run_sequence(4, pattern, after_reset, waits, reads, superseded);
    consecutive = 1'b1;
    all_read = 1'b1;
    for (int index = 0; index < WBB_DEPTH + 3; index++) begin
      if (index > 0 && waits[index] != 0) begin
        consecutive = 1'b0;
      end
      if (!reads[index]) begin
        all_read = 1'b0;
      end
    end
    if (consecutive && all_read) begin
      sequence_reached[3]++;
      if (waits[WBB_DEPTH+3] == 0) begin
        errors++;
        $error("sequence 4: a read went while its bank buffer was full of other QPs");
      end
    end else if (after_reset) begin
      errors++;
      $error("sequence 4 did not fill the buffer after reset");
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    checked = 0;
    accepted = 0;
    stall_cycles = 0;
    burst_gaps = 0;
    merge_count = 0;
    allocate_count = 0;
    drain_count = 0;
    source_counts = '{default: 0};
    fire_read = 1'b0;
    stall_run = 0;
    longest_stall = 0;
    allocate_total = 0;
    supersede_total = 0;
    sequence_runs = '{default: 0};
    sequence_stall = '{default: 0};
    sequence_reached = '{default: 0};
    op_valid = 1'b0;
    op_qpn = '0;
    op_tag = '0;
    rst_n = 1'b0;
    init_row = '0;
    $display("qpc_slice: NUM_QP %0d BANKS %0d ROW_W %0d WBB_DEPTH %0d", NUM_QP, BANKS, ROW_W,
             WBB_DEPTH);
    @(negedge clk);
    reset_slice(random_qpn(), random_tag());
    $display("[%0d] model sequences after reset", cycle);
    run_model_sequences(1'b1);

    $display("[%0d] random ops", cycle);
    run_random();
    $display("[%0d] same-QP bursts", cycle);
    run_bursts();
    $display("[%0d] bank conflicts", cycle);
    run_conflicts();
    $display("[%0d] small QP set", cycle);
    run_small_set();
    $display("[%0d] model sequences in traffic", cycle);
    for (int round = 0; round < SequenceRounds; round++) begin
      run_model_sequences(1'b0);
    end
    for (int round = 0; round < ResetRounds; round++) begin
      $display("[%0d] reset in traffic, round %0d", cycle, round);
      reset_in_traffic();
      run_small_set();
    end
    idle(8);

    $display("accepted %0d, checked %0d, stall cycles %0d", accepted, checked, stall_cycles);
    $display("sources: ram %0d captured %0d writeback %0d modify %0d", source_counts[0],
             source_counts[1], source_counts[2], source_counts[3]);
    $display("bank 0 buffer: allocate %0d merge %0d drain %0d", allocate_count, merge_count,
             drain_count);
    $display("all buffers: allocate %0d supersede %0d", allocate_total, supersede_total);
    for (int number = 0; number < SequenceCount; number++) begin
      $display("sequence %0d: %0d runs, %0d reached their case, longest stall %0d", number + 1,
               sequence_runs[number], sequence_reached[number], sequence_stall[number]);
    end
    $display("longest stall %0d cycles: checker bound %0d, plan limit %0d", longest_stall,
             StallBound, PlanStallLimit);
    if (expected.size() != 0) begin
      errors++;
      $error("%0d ops never presented", expected.size());
    end
    // A one-entry buffer never merges, because a full buffer admits no read beside it
    if (checked == 0 || source_counts[1] == 0 || source_counts[2] == 0 || source_counts[3] == 0 ||
        (merge_count == 0 && WBB_DEPTH > 1) || allocate_count == 0 || drain_count == 0) begin
      errors++;
      $error("a forwarding or buffer case was never exercised");
    end
    if (errors != 0) begin
      $display("FAIL: qpc_slice, %0d errors", errors);
      $fatal(1, "qpc_slice testbench failed");
    end
    $display("PASS: qpc_slice");
    $finish;
  end

endmodule
