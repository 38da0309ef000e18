// FIFO testbench

module tb;

  localparam int Configs = 4;
  // Two flop and two RAM builds, each with a power-of-two and an odd depth
  localparam int Widths[Configs] = '{16, 8, 72, 100};
  localparam int Depths[Configs] = '{8, 5, 64, 50};
  localparam int RandomCycles = 6000;
  localparam int StreamCycles = 500;

  logic clk;
  logic rst_n;
  int   errors;
  int   finished;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : g_config
    localparam int Width = Widths[config_index];
    localparam int Depth = Depths[config_index];
    localparam int CountWidth = $clog2(Depth + 1);

    typedef logic [Width-1:0] word_t;

    logic                   push_valid;
    logic                   push_ready;
    word_t                  push_data;
    logic                   pop_valid;
    logic                   pop_ready;
    word_t                  pop_data;
    logic  [CountWidth-1:0] count;
    word_t                  model        [$];
    int                     pushes;
    int                     pops;
    int                     push_percent;
    int                     pop_percent;

    rcz_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count)
    );

    // Widths stay within 128 bits
    function automatic word_t random_word();
      return word_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    endfunction

    // Compare against the queue model
    initial begin
      forever begin
        @(posedge clk);
        if (rst_n === 1'b1) begin
          if (int'(count) != model.size()) begin
            errors++;
            $error("fifo %0d: count %0d, model holds %0d", config_index, count, model.size());
          end
          if (pop_valid && pop_ready) begin
            if (model.size() == 0) begin
              errors++;
              $error("fifo %0d: pop from an empty model", config_index);
            end else begin
              word_t head;
              head = model.pop_front();
              if (pop_data !== head) begin
                errors++;
                $error("fifo %0d: popped %0h, want %0h", config_index, pop_data, head);
              end
            end
            pops++;
          end
          if (push_valid && push_ready) begin
            model.push_back(push_data);
            pushes++;
          end
        end
      end
    end

    // Hold a pushed word until it is taken
    always @(negedge clk) begin
      if (!(push_valid && !push_ready) || rst_n !== 1'b1) begin
        push_valid <= ($urandom_range(99, 0) < push_percent);
        push_data  <= random_word();
      end
      pop_ready <= ($urandom_range(99, 0) < pop_percent);
    end

    task automatic expect_level(input int level, input string step);
      if (int'(count) != level || push_ready != (level != Depth) || pop_valid != (level != 0)) begin
        errors++;
        $error("fifo %0d after %s: count %0d push_ready %0b pop_valid %0b, want count %0d",
               config_index, step, count, push_ready, pop_valid, level);
      end
    endtask

    task automatic run_config();
      int pops_before;
      $display("[fifo %0d] WIDTH %0d DEPTH %0d %s", config_index, Width, Depth,
               (Width * Depth > 4096) ? "RAM" : "flops");

      // Fill
      push_percent = 100;
      pop_percent  = 0;
      repeat (Depth + 4) @(negedge clk);
      expect_level(Depth, "fill");

      // Drain
      push_percent = 0;
      pop_percent  = 100;
      repeat (Depth + 4) @(negedge clk);
      expect_level(0, "drain");

      // Stream from empty
      pops_before  = pops;
      push_percent = 100;
      pop_percent  = 100;
      repeat (StreamCycles) @(negedge clk);
      if (pops - pops_before < StreamCycles - 2) begin
        errors++;
        $error("fifo %0d: %0d pops in %0d streaming cycles", config_index, pops - pops_before,
               StreamCycles);
      end

      // Stream at half full
      pop_percent = 0;
      while (int'(count) < Depth / 2) @(negedge clk);
      pops_before = pops;
      pop_percent = 100;
      repeat (StreamCycles) @(negedge clk);
      if (pops - pops_before != StreamCycles) begin
        errors++;
        $error("fifo %0d: %0d pops in %0d half-full streaming cycles", config_index,
               pops - pops_before, StreamCycles);
      end

      // Random rates
      for (int step = 0; step < RandomCycles / 500; step++) begin
        push_percent = $urandom_range(100, 10);
        pop_percent  = $urandom_range(100, 10);
        repeat (500) @(negedge clk);
      end

      // Empty out
      push_percent = 0;
      pop_percent  = 100;
      repeat (Depth + 4) @(negedge clk);
      expect_level(0, "final drain");
      $display("[fifo %0d] %0d pushes, %0d pops", config_index, pushes, pops);
    endtask

    initial begin
      push_valid   = 1'b0;
      pop_ready    = 1'b0;
      push_data    = '0;
      push_percent = 0;
      pop_percent  = 0;
      pushes       = 0;
      pops         = 0;
      wait (rst_n === 1'b1);
      run_config();
      finished++;
    end

    // Clear the model on reset
    always @(negedge rst_n) begin
      model.delete();
    end
  end

  // Reset in mid-traffic, then check every FIFO is empty
  task automatic reset_all(input string why);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    #3;
    if (g_config[0].count != 0 || g_config[1].count != 0 || g_config[2].count != 0 ||
        g_config[3].count != 0 || g_config[2].pop_valid || g_config[3].pop_valid) begin
      errors++;
      $error("a FIFO is not empty in reset (%s)", why);
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    errors   = 0;
    finished = 0;
    rst_n    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (finished == Configs);

    // Reset under random traffic
    for (int round = 0; round < 3; round++) begin
      $display("reset in traffic, round %0d", round);
      g_config[0].push_percent = 70;
      g_config[0].pop_percent  = 60;
      g_config[1].push_percent = 70;
      g_config[1].pop_percent  = 60;
      g_config[2].push_percent = 70;
      g_config[2].pop_percent  = 40;
      g_config[3].push_percent = 70;
      g_config[3].pop_percent  = 40;
      repeat ($urandom_range(300, 50)) @(negedge clk);
      #3;
      reset_all("in traffic");
      repeat (200) @(negedge clk);
    end

    if (errors != 0) begin
      $display("FAIL: fifo, %0d errors", errors);
      $fatal(1, "fifo testbench failed");
    end
    $display("PASS: fifo");
    $finish;
  end

endmodule
