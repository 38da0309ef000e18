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
  localparam longint CycleLimit = 400000;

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

  logic    clk;
  logic    rst_n;
  row_t    init_row;
  logic    init_done;
  logic    op_valid;
  logic    op_ready;
  qpn_t    op_qpn;
  tag_t    op_tag;
  logic    mod_valid;
  qpn_t    mod_qpn;
  tag_t    mod_tag;
  row_t    mod_row;
  logic    mod_write;
  row_t    mod_row_new;

  // Serial model state
  row_t    model_rows     [NUM_QP];
  expect_t expected       [     $];
  longint  cycle;
  int      errors;
  int      checked;
  int      accepted;
  int      stall_cycles;
  int      burst_gaps;
  int      source_counts  [     4];
  int      merge_count;
  int      allocate_count;
  int      drain_count;
  int      last_wait;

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
        end
        if (init_done && op_valid && !op_ready) begin
          stall_cycles++;
        end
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

  // Reset with a new init row and check the sweep
  task automatic reset_slice();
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
    send_op(random_qpn(), tag_t'($urandom()));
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
    reset_slice();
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
    op_valid = 1'b0;
    op_qpn = '0;
    op_tag = '0;
    rst_n = 1'b0;
    init_row = '0;
    $display("qpc_slice: NUM_QP %0d BANKS %0d ROW_W %0d WBB_DEPTH %0d", NUM_QP, BANKS, ROW_W,
             WBB_DEPTH);
    @(negedge clk);
    reset_slice();

    $display("[%0d] random ops", cycle);
    run_random();
    $display("[%0d] same-QP bursts", cycle);
    run_bursts();
    $display("[%0d] bank conflicts", cycle);
    run_conflicts();
    $display("[%0d] small QP set", cycle);
    run_small_set();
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
