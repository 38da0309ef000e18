// Reset check of the netlist from an unknown state

module tb_reset;

  import rcz_pkg::NUM_QP_DEFAULT;

  localparam int PowerUpCycles = 4;
  localparam int ResetCycles = 8;
  // Synchronized reset released at most three cycles after rst_n rises
  localparam int ReleaseCycles = 3;
  // Init sweep ends within max(NUM_QP, 1024) + 64 cycles of rst_n rising
  localparam int SweepCycles = (NUM_QP_DEFAULT > 1024 ? NUM_QP_DEFAULT : 1024) + 64;
  localparam int Controls = 14;
  localparam int DataBits = 1948;

  logic                clk;
  logic                rst_n;
  int unsigned         cycle;
  int unsigned         errors;

  logic                mac_tx_tvalid;
  logic        [511:0] mac_tx_tdata;
  logic        [ 63:0] mac_tx_tkeep;
  logic                mac_tx_tlast;
  logic                mac_tx_tuser;
  logic                mac_rx_tready;
  logic                exc_tvalid;
  logic        [511:0] exc_tdata;
  logic        [ 63:0] exc_tkeep;
  logic                exc_tlast;
  logic        [  3:0] exc_tuser;
  logic                m_axi_awvalid;
  logic        [ 63:0] m_axi_awaddr;
  logic        [  3:0] m_axi_awid;
  logic        [  7:0] m_axi_awlen;
  logic        [  2:0] m_axi_awsize;
  logic        [  1:0] m_axi_awburst;
  logic        [  3:0] m_axi_awcache;
  logic        [  2:0] m_axi_awprot;
  logic                m_axi_wvalid;
  logic        [511:0] m_axi_wdata;
  logic        [ 63:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_bready;
  logic                m_axi_arvalid;
  logic        [ 63:0] m_axi_araddr;
  logic        [  3:0] m_axi_arid;
  logic        [  7:0] m_axi_arlen;
  logic        [  2:0] m_axi_arsize;
  logic        [  1:0] m_axi_arburst;
  logic        [  3:0] m_axi_arcache;
  logic        [  2:0] m_axi_arprot;
  logic                m_axi_rready;
  logic                s_axil_awready;
  logic                s_axil_wready;
  logic                s_axil_bvalid;
  logic        [  1:0] s_axil_bresp;
  logic                s_axil_arready;
  logic                s_axil_rvalid;
  logic        [ 31:0] s_axil_rdata;
  logic        [  1:0] s_axil_rresp;
  logic                irq;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Idle environment: no valid input, every ready input high, data inputs unknown
  rcz_top u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .mac_tx_tvalid (mac_tx_tvalid),
      .mac_tx_tready (1'b1),
      .mac_tx_tdata  (mac_tx_tdata),
      .mac_tx_tkeep  (mac_tx_tkeep),
      .mac_tx_tlast  (mac_tx_tlast),
      .mac_tx_tuser  (mac_tx_tuser),
      .mac_rx_tvalid (1'b0),
      .mac_rx_tready (mac_rx_tready),
      .mac_rx_tdata  ('x),
      .mac_rx_tkeep  ('x),
      .mac_rx_tlast  (1'bx),
      .mac_rx_tuser  (1'bx),
      .exc_tvalid    (exc_tvalid),
      .exc_tready    (1'b1),
      .exc_tdata     (exc_tdata),
      .exc_tkeep     (exc_tkeep),
      .exc_tlast     (exc_tlast),
      .exc_tuser     (exc_tuser),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     ('x),
      .m_axi_bresp   ('x),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b1),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arid    (m_axi_arid),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rdata   ('x),
      .m_axi_rid     ('x),
      .m_axi_rresp   ('x),
      .m_axi_rlast   (1'bx),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ('x),
      .s_axil_awprot ('x),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ('x),
      .s_axil_wstrb  ('x),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ('x),
      .s_axil_arprot ('x),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // Control outputs, each checked bit by bit
  string control_name[Controls] = '{
      "mac_tx_tvalid",
      "mac_rx_tready",
      "exc_tvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "irq"
  };

  // Outputs that stay low from reset to the end of the sweep in an idle environment
  bit idle_low[Controls] = '{1, 0, 1, 1, 1, 0, 1, 0, 0, 0, 1, 0, 1, 1};

  logic [Controls-1:0] control;
  logic [Controls-1:0] control_at_release;
  logic [Controls-1:0] known_always;

  assign control = {
    irq,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready,
    m_axi_rready,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid,
    exc_tvalid,
    mac_rx_tready,
    mac_tx_tvalid
  };

  // Data outputs, which may be unknown while their valid is low
  logic [DataBits-1:0] data;

  assign data = {
    mac_tx_tdata,
    mac_tx_tkeep,
    mac_tx_tlast,
    mac_tx_tuser,
    exc_tdata,
    exc_tkeep,
    exc_tlast,
    exc_tuser,
    m_axi_awaddr,
    m_axi_awid,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_araddr,
    m_axi_arid,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    s_axil_bresp,
    s_axil_rdata,
    s_axil_rresp
  };

  function automatic string pad(input string text, input int width);
    string padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  function automatic int unknown_controls();
    int count = 0;
    for (int index = 0; index < Controls; index++) begin
      if ($isunknown(control[index])) count++;
    end
    return count;
  endfunction

  // Fail on an unknown control output, or on one the specification holds low
  task automatic check_controls(input string phase, input bit all_low);
    for (int index = 0; index < Controls; index++) begin
      if ($isunknown(control[index])) begin
        known_always[index] = 1'b0;
        errors++;
        $error("FAIL %s, cycle %0d: %s is %b", phase, cycle, control_name[index], control[index]);
      end else if ((all_low || idle_low[index]) && control[index] !== 1'b0) begin
        errors++;
        $error("FAIL %s, cycle %0d: %s is 1, expected 0", phase, cycle, control_name[index]);
      end
    end
  endtask

  initial begin
    int unsigned ready_cycle;

    rst_n = 1'b1;
    cycle = 0;
    errors = 0;
    known_always = '1;

    // Power up with reset off, so every flop and RAM row is still unknown
    repeat (PowerUpCycles) @(posedge clk);
    #1;
    $display("power-up: %0d of %0d control outputs unknown before reset", unknown_controls(),
             Controls);
    if (unknown_controls() == 0) begin
      errors++;
      $error("FAIL power-up: every control output is known, so the run did not start from X");
    end

    // Assert reset between edges; the outputs fall without a clock edge
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    $display("reset: asserted, checking every control output is 0");
    check_controls("reset, before an edge", 1'b1);
    repeat (ResetCycles) begin
      @(posedge clk);
      #1;
      check_controls("reset", 1'b1);
    end

    // Release and run through the init sweep
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    ready_cycle = 0;
    $display("reset: released, checking every control output for %0d cycles", SweepCycles);
    while (cycle < SweepCycles) begin
      @(posedge clk);
      cycle++;
      #1;
      check_controls(cycle <= ReleaseCycles ? "release" : "init sweep", 1'b0);
      if (cycle == ReleaseCycles) control_at_release = control;
      if (cycle <= ReleaseCycles && mac_rx_tready !== 1'b0) begin
        errors++;
        $error("FAIL release, cycle %0d: mac_rx_tready is %b before the sweep", cycle,
               mac_rx_tready);
      end
      if (ready_cycle == 0 && mac_rx_tready === 1'b1) ready_cycle = cycle;
      if (cycle % 256 == 0) $display("init sweep: cycle %0d", cycle);
    end

    // The sweep has ended, so the MAC receive port accepts beats
    if (ready_cycle == 0) begin
      errors++;
      $error("FAIL init sweep: mac_rx_tready never rose within %0d cycles", SweepCycles);
    end else begin
      $display("init sweep: mac_rx_tready rose %0d cycles after rst_n", ready_cycle);
    end

    // Report each output
    $display("%s release  end  known in every cycle", pad("output", 16));
    for (int index = 0; index < Controls; index++) begin
      $display("%s %b        %b    %s", pad(control_name[index], 16), control_at_release[index],
               control[index], known_always[index] ? "yes" : "no");
    end
    $display("data outputs: %0d of %0d bits unknown at the end (valids low)",
             $countbits(data, 1'bx, 1'bz), DataBits);

    if (errors == 0) $display("PASS: every control output known from reset on");
    else $display("FAIL: %0d checks failed", errors);
    $finish;
  end

endmodule
