// Self-test of the top-level testbench models

module tb;

  import rcz_tb_pkg::*;

  localparam longint unsigned REGION = 64'h0000_0001_2340_0000;
  localparam int unsigned REGION_BYTES = 65536;
  localparam int unsigned TIMEOUT_CYCLES = 3000000;

  logic clk;
  logic rst_n;
  logic rst_a_n;
  logic rst_b_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      tb_fail("watchdog timeout");
      tb_finish("dvinfra");
    end
  end

  // Memory model and its driver

  logic         awvalid;
  logic         awready;
  logic [ 63:0] awaddr;
  logic [  3:0] awid;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [ 63:0] araddr;
  logic [  3:0] arid;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         rvalid;
  logic         rready;
  logic [511:0] rdata;
  logic [  3:0] rid;
  logic [  1:0] rresp;
  logic         rlast;

  tb_axi_master u_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awaddr (awaddr),
      .m_axi_awid   (awid),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_araddr (araddr),
      .m_axi_arid   (arid),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rdata  (rdata),
      .m_axi_rid    (rid),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast)
  );

  rcz_tb_axi_mem #(
      .NAME("mem")
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awaddr (awaddr),
      .s_axi_awid   (awid),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awcache(awcache),
      .s_axi_awprot (awprot),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_araddr (araddr),
      .s_axi_arid   (arid),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arcache(arcache),
      .s_axi_arprot (arprot),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rdata  (rdata),
      .s_axi_rid    (rid),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast)
  );

  // Register access master and a register slave

  logic        axil_awvalid;
  logic        axil_awready;
  logic [15:0] axil_awaddr;
  logic [ 2:0] axil_awprot;
  logic        axil_wvalid;
  logic        axil_wready;
  logic [31:0] axil_wdata;
  logic [ 3:0] axil_wstrb;
  logic        axil_bvalid;
  logic        axil_bready;
  logic [ 1:0] axil_bresp;
  logic        axil_arvalid;
  logic        axil_arready;
  logic [15:0] axil_araddr;
  logic [ 2:0] axil_arprot;
  logic        axil_rvalid;
  logic        axil_rready;
  logic [31:0] axil_rdata;
  logic [ 1:0] axil_rresp;

  rcz_tb_axil_master #(
      .NAME("axil")
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axil_awvalid(axil_awvalid),
      .m_axil_awready(axil_awready),
      .m_axil_awaddr (axil_awaddr),
      .m_axil_awprot (axil_awprot),
      .m_axil_wvalid (axil_wvalid),
      .m_axil_wready (axil_wready),
      .m_axil_wdata  (axil_wdata),
      .m_axil_wstrb  (axil_wstrb),
      .m_axil_bvalid (axil_bvalid),
      .m_axil_bready (axil_bready),
      .m_axil_bresp  (axil_bresp),
      .m_axil_arvalid(axil_arvalid),
      .m_axil_arready(axil_arready),
      .m_axil_araddr (axil_araddr),
      .m_axil_arprot (axil_arprot),
      .m_axil_rvalid (axil_rvalid),
      .m_axil_rready (axil_rready),
      .m_axil_rdata  (axil_rdata),
      .m_axil_rresp  (axil_rresp)
  );

  tb_axil_slave u_axil_slave (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_awaddr (axil_awaddr),
      .s_axil_awprot (axil_awprot),
      .s_axil_wvalid (axil_wvalid),
      .s_axil_wready (axil_wready),
      .s_axil_wdata  (axil_wdata),
      .s_axil_wstrb  (axil_wstrb),
      .s_axil_bvalid (axil_bvalid),
      .s_axil_bready (axil_bready),
      .s_axil_bresp  (axil_bresp),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_araddr (axil_araddr),
      .s_axil_arprot (axil_arprot),
      .s_axil_rvalid (axil_rvalid),
      .s_axil_rready (axil_rready),
      .s_axil_rdata  (axil_rdata),
      .s_axil_rresp  (axil_rresp)
  );

  // Two stream generators joined by the link

  logic         a_tx_tvalid;
  logic         a_tx_tready;
  logic [511:0] a_tx_tdata;
  logic [ 63:0] a_tx_tkeep;
  logic         a_tx_tlast;
  logic         a_tx_tuser;
  logic [  1:0] a_tx_tmark;
  logic         a_rx_tvalid;
  logic         a_rx_tready;
  logic [511:0] a_rx_tdata;
  logic [ 63:0] a_rx_tkeep;
  logic         a_rx_tlast;
  logic         a_rx_tuser;
  logic [  1:0] a_rx_tmark;
  logic         b_tx_tvalid;
  logic         b_tx_tready;
  logic [511:0] b_tx_tdata;
  logic [ 63:0] b_tx_tkeep;
  logic         b_tx_tlast;
  logic         b_tx_tuser;
  logic [  1:0] b_tx_tmark;
  logic         b_rx_tvalid;
  logic         b_rx_tready;
  logic [511:0] b_rx_tdata;
  logic [ 63:0] b_rx_tkeep;
  logic         b_rx_tlast;
  logic         b_rx_tuser;
  logic [  1:0] b_rx_tmark;

  rcz_tb_stream_source #(
      .NAME("source_a")
  ) u_source_a (
      .clk     (clk),
      .rst_n   (rst_a_n),
      .m_tvalid(a_tx_tvalid),
      .m_tready(a_tx_tready),
      .m_tdata (a_tx_tdata),
      .m_tkeep (a_tx_tkeep),
      .m_tlast (a_tx_tlast),
      .m_tuser (a_tx_tuser),
      .m_tmark (a_tx_tmark)
  );

  rcz_tb_stream_source #(
      .NAME("source_b")
  ) u_source_b (
      .clk     (clk),
      .rst_n   (rst_b_n),
      .m_tvalid(b_tx_tvalid),
      .m_tready(b_tx_tready),
      .m_tdata (b_tx_tdata),
      .m_tkeep (b_tx_tkeep),
      .m_tlast (b_tx_tlast),
      .m_tuser (b_tx_tuser),
      .m_tmark (b_tx_tmark)
  );

  rcz_tb_link #(
      .NAME("link")
  ) u_link (
      .clk        (clk),
      .a_rst_n    (rst_a_n),
      .b_rst_n    (rst_b_n),
      .a_tx_tvalid(a_tx_tvalid),
      .a_tx_tready(a_tx_tready),
      .a_tx_tdata (a_tx_tdata),
      .a_tx_tkeep (a_tx_tkeep),
      .a_tx_tlast (a_tx_tlast),
      .a_tx_tuser (a_tx_tuser),
      .a_tx_tmark (a_tx_tmark),
      .a_rx_tvalid(a_rx_tvalid),
      .a_rx_tready(a_rx_tready),
      .a_rx_tdata (a_rx_tdata),
      .a_rx_tkeep (a_rx_tkeep),
      .a_rx_tlast (a_rx_tlast),
      .a_rx_tuser (a_rx_tuser),
      .a_rx_tmark (a_rx_tmark),
      .b_tx_tvalid(b_tx_tvalid),
      .b_tx_tready(b_tx_tready),
      .b_tx_tdata (b_tx_tdata),
      .b_tx_tkeep (b_tx_tkeep),
      .b_tx_tlast (b_tx_tlast),
      .b_tx_tuser (b_tx_tuser),
      .b_tx_tmark (b_tx_tmark),
      .b_rx_tvalid(b_rx_tvalid),
      .b_rx_tready(b_rx_tready),
      .b_rx_tdata (b_rx_tdata),
      .b_rx_tkeep (b_rx_tkeep),
      .b_rx_tlast (b_rx_tlast),
      .b_rx_tuser (b_rx_tuser),
      .b_rx_tmark (b_rx_tmark)
  );

  rcz_tb_stream_sink #(
      .NAME("sink_a")
  ) u_sink_a (
      .clk     (clk),
      .rst_n   (rst_a_n),
      .s_tvalid(a_rx_tvalid),
      .s_tready(a_rx_tready),
      .s_tdata (a_rx_tdata),
      .s_tkeep (a_rx_tkeep),
      .s_tlast (a_rx_tlast),
      .s_tuser (a_rx_tuser)
  );

  rcz_tb_stream_sink #(
      .NAME("sink_b")
  ) u_sink_b (
      .clk     (clk),
      .rst_n   (rst_b_n),
      .s_tvalid(b_rx_tvalid),
      .s_tready(b_rx_tready),
      .s_tdata (b_rx_tdata),
      .s_tkeep (b_rx_tkeep),
      .s_tlast (b_rx_tlast),
      .s_tuser (b_rx_tuser)
  );

  // Stream with a reason code held for the whole frame, as on the exception port

  logic         reason_tvalid;
  logic         reason_tready;
  logic [511:0] reason_tdata;
  logic [ 63:0] reason_tkeep;
  logic         reason_tlast;
  logic [  3:0] reason_tuser;
  logic [  1:0] reason_tmark;

  rcz_tb_stream_source #(
      .NAME("reason_source"),
      .USER_W(4),
      .USER_WHOLE_FRAME(1'b1)
  ) u_reason_source (
      .clk     (clk),
      .rst_n   (rst_n),
      .m_tvalid(reason_tvalid),
      .m_tready(reason_tready),
      .m_tdata (reason_tdata),
      .m_tkeep (reason_tkeep),
      .m_tlast (reason_tlast),
      .m_tuser (reason_tuser),
      .m_tmark (reason_tmark)
  );

  rcz_tb_stream_sink #(
      .NAME("reason_sink"),
      .USER_W(4),
      .USER_WHOLE_FRAME(1'b1)
  ) u_reason_sink (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tvalid(reason_tvalid),
      .s_tready(reason_tready),
      .s_tdata (reason_tdata),
      .s_tkeep (reason_tkeep),
      .s_tlast (reason_tlast),
      .s_tuser (reason_tuser)
  );

  // Check the source carries no mark it was not given
  always @(posedge clk) begin
    if (reason_tvalid && reason_tmark != 2'b00) tb_fail("reason source set a mark");
  end

  // Captures of both wires; the second leaves corrupted frames unlisted

  rcz_tb_pcap #(
      .FILE_NAME("dvinfra.pcap"),
      .NAME("pcap")
  ) u_pcap (
      .clk        (clk),
      .tap0_rst_n (rst_a_n),
      .tap0_tvalid(a_rx_tvalid),
      .tap0_tready(a_rx_tready),
      .tap0_tdata (a_rx_tdata),
      .tap0_tkeep (a_rx_tkeep),
      .tap0_tlast (a_rx_tlast),
      .tap0_tuser (a_rx_tuser),
      .tap0_tmark (a_rx_tmark),
      .tap1_rst_n (rst_b_n),
      .tap1_tvalid(b_rx_tvalid),
      .tap1_tready(b_rx_tready),
      .tap1_tdata (b_rx_tdata),
      .tap1_tkeep (b_rx_tkeep),
      .tap1_tlast (b_rx_tlast),
      .tap1_tuser (b_rx_tuser),
      .tap1_tmark (b_rx_tmark)
  );

  rcz_tb_pcap #(
      .FILE_NAME("dvinfra_unlisted.pcap"),
      .NAME("pcap_unlisted")
  ) u_pcap_unlisted (
      .clk        (clk),
      .tap0_rst_n (rst_a_n),
      .tap0_tvalid(a_rx_tvalid),
      .tap0_tready(a_rx_tready),
      .tap0_tdata (a_rx_tdata),
      .tap0_tkeep (a_rx_tkeep),
      .tap0_tlast (a_rx_tlast),
      .tap0_tuser (a_rx_tuser),
      .tap0_tmark (a_rx_tmark & MARK_NON_ROCE),
      .tap1_rst_n (rst_b_n),
      .tap1_tvalid(b_rx_tvalid),
      .tap1_tready(b_rx_tready),
      .tap1_tdata (b_rx_tdata),
      .tap1_tkeep (b_rx_tkeep),
      .tap1_tlast (b_rx_tlast),
      .tap1_tuser (b_rx_tuser),
      .tap1_tmark (b_rx_tmark & MARK_NON_ROCE)
  );

  rcz_tb_rand rng;
  bit [7:0] shadow[longint unsigned];

  // Memory helpers

  function automatic bit [63:0] random_strobe(bit [63:0] lanes);
    bit [63:0] mask = {rng.next32(), rng.next32()};
    if (rng.permille(500)) return lanes;
    return lanes & mask;
  endfunction

  function automatic bit [7:0] shadow_byte(longint unsigned address);
    if (!shadow.exists(address)) tb_fail($sformatf("shadow has no byte 0x%0h", address));
    return shadow[address];
  endfunction

  function automatic void shadow_apply(longint unsigned address, bit [2:0] size,
                                       bit [511:0] data[$], bit [63:0] strobe[$]);
    longint unsigned line;
    foreach (data[beat]) begin
      line = axi_beat_address(address, size, beat) & ~64'd63;
      for (int lane = 0; lane < BEAT_BYTES; lane++)
      if (strobe[beat][lane]) shadow[line+longint'(lane)] = data[beat][8*lane+:8];
    end
  endfunction

  task automatic write_checked(bit [3:0] id, longint unsigned address, bit [7:0] len,
                               bit [2:0] size, bit [511:0] data[$], bit [63:0] strobe[$]);
    bit [1:0] resp;
    u_master.write_burst(id, address, len, size, AXI_BURST_INCR, data, strobe, int'(len), resp);
    tb_check(resp == AXI_RESP_OKAY, $sformatf("write 0x%0h resp %0d", address, resp));
    if (resp == AXI_RESP_OKAY) shadow_apply(address, size, data, strobe);
  endtask

  task automatic write_random(longint unsigned address, bit [7:0] len, bit [2:0] size,
                              bit full_strobes);
    bit [511:0] data[$];
    bit [63:0] strobe[$];
    bit [63:0] lanes;
    bit [511:0] beat_data;
    for (int beat = 0; beat <= int'(len); beat++) begin
      lanes = axi_beat_lanes(address, size, beat);
      for (int word = 0; word < 16; word++) beat_data[32*word+:32] = rng.next32();
      data.push_back(beat_data);
      strobe.push_back(full_strobes ? lanes : random_strobe(lanes));
    end
    write_checked(4'd0, address, len, size, data, strobe);
  endtask

  // Compare a finished read with the shadow, on the lanes each beat carries
  function automatic void check_read(int handle, string what);
    rcz_tb_axi_burst read = u_master.reads[handle];
    longint unsigned line;
    bit [63:0] lanes;
    int mismatches = 0;
    if (read.data.size() != int'(read.len) + 1) begin
      tb_fail($sformatf("%s: %0d beats for len %0d", what, read.data.size(), read.len));
      return;
    end
    foreach (read.data[beat]) begin
      line  = axi_beat_address(read.address, read.size, beat) & ~64'd63;
      lanes = axi_beat_lanes(read.address, read.size, beat);
      if (read.strobe[beat][1:0] != AXI_RESP_OKAY) mismatches++;
      for (int lane = 0; lane < BEAT_BYTES; lane++)
      if (lanes[lane] && read.data[beat][8*lane+:8] != shadow_byte(line + longint'(lane)))
        mismatches++;
    end
    tb_check(mismatches == 0, $sformatf(
             "%s: read 0x%0h id %0d len %0d has %0d bad bytes",
             what,
             read.address,
             read.id,
             read.len,
             mismatches
             ));
  endfunction

  // Largest len that keeps a full-width burst inside its 4 KiB page
  function automatic bit [7:0] clip_len(longint unsigned address, int unsigned len);
    int unsigned room = (4096 - int'((address & ~64'd63) % 4096)) / 64;
    if (len + 1 > room) len = room - 1;
    return 8'(len);
  endfunction

  // Keep three reads open on one ID and check each as it ends
  task automatic read_thread(bit [3:0] id);
    int open[$];
    int handle;
    longint unsigned address;
    bit [2:0] size;
    for (int i = 0; i < 15; i++) begin
      size = rng.permille(200) ? 3'(rng.range(2, 5)) : 3'd6;
      address = REGION + longint'(rng.below(REGION_BYTES - 4096));
      if (size != 3'd6) address &= ~((64'd1 << size) - 1);
      u_master.read_issue(id, address, size == 3'd6 ? clip_len(address, rng.range(0, 31)) : 8'd0,
                          size, AXI_BURST_INCR, handle);
      open.push_back(handle);
      if (open.size() == 3) begin
        u_master.read_wait(open[0]);
        check_read(open.pop_front(), "random read");
      end
    end
    while (open.size() > 0) begin
      u_master.read_wait(open[0]);
      check_read(open.pop_front(), "random read");
    end
  endtask

  task automatic memory_random_traffic();
    longint unsigned address;
    bit [2:0] size;
    int handles[$];
    int unsigned reordered = 0;

    tb_note("memory: fill the region, then random writes under backpressure");
    u_mem.configure_random(250, 250, 10, 150);
    u_mem.set_read_interleave(1'b1);
    for (longint unsigned offset = 0; offset < longint'(REGION_BYTES); offset += 4096)
      write_random(REGION + offset, 8'd63, 3'd6, 1'b1);
    for (int i = 0; i < 80; i++) begin
      size = rng.permille(250) ? 3'(rng.range(0, 5)) : 3'd6;
      address = REGION + longint'(rng.below(REGION_BYTES - 4096));
      if (size == 3'd6) write_random(address, clip_len(address, rng.range(0, 20)), size, 1'b0);
      else write_random(address & ~((64'd1 << size) - 1), 8'(rng.range(0, 3)), size, 1'b0);
    end

    tb_note("memory: random reads on four IDs, three open per ID");
    for (int thread = 0; thread < 4; thread++) begin
      fork
        automatic bit [3:0] id = 4'(3 * thread + 1);
        read_thread(id);
      join_none
    end
    wait fork;

    // Count reads that finished after a read issued later
    handles = u_master.completion_order;
    foreach (handles[i]) if (i > 0 && handles[i] < handles[i-1]) reordered++;
    tb_note($sformatf(
            "memory: %0d reads, %0d finished out of issue order, %0d interleaves",
            handles.size(),
            reordered,
            u_master.r_interleaves
            ));
    tb_check(reordered > 0, "no read finished out of order across IDs");
    tb_check(u_master.r_interleaves > 0, "no read beats interleaved across IDs");
    tb_check(
        u_master.ar_stall_cycles > 0 && u_master.aw_stall_cycles > 0 && u_master.w_stall_cycles > 0,
        "no ready gaps seen on AR, AW or W");
    tb_check(u_master.r_gap_cycles > 0, "no valid gaps seen inside read bursts");

    tb_note("memory: backdoor and bus agree");
    for (longint unsigned offset = 0; offset < longint'(REGION_BYTES); offset += 61)
      tb_check(u_mem.backdoor_read8(REGION + offset) == shadow_byte(REGION + offset), $sformatf(
               "backdoor byte 0x%0h", REGION + offset));
    for (int i = 0; i < 64; i++) begin
      address = REGION + 64'h2000 + longint'(i);
      u_mem.backdoor_write8(address, 8'(i * 7 + 3));
      shadow[address] = 8'(i * 7 + 3);
    end
    u_mem.backdoor_write64(REGION + 64'h2040, 64'h0123_4567_89ab_cdef);
    for (int i = 0; i < 8; i++)
      shadow[REGION+64'h2040+longint'(i)] = 8'(64'h0123_4567_89ab_cdef >> (8 * i));
    tb_check(u_mem.backdoor_read32(REGION + 64'h2044) == 32'h0123_4567, "backdoor read32");
    begin
      int handle;
      u_master.read_issue(4'd2, REGION + 64'h2000, 8'd1, 3'd6, AXI_BURST_INCR, handle);
      u_master.read_wait(handle);
      check_read(handle, "backdoor data read on the bus");
    end
    u_mem.set_read_interleave(1'b0);
  endtask

  task automatic memory_fixed_latency();
    int first;
    int second;
    int handles[4];
    int unsigned stalls_before;
    bit [1:0] resp;
    bit [511:0] data[$];
    bit [63:0] strobe[$];

    tb_note("memory: fixed latency of 400 cycles");
    u_mem.configure_fixed(400, 20);
    u_master.set_no_gaps();
    repeat (4) @(posedge clk);
    stalls_before = u_master.ar_stall_cycles + u_master.aw_stall_cycles + u_master.w_stall_cycles;

    u_master.read_issue(4'd5, REGION, 8'd63, 3'd6, AXI_BURST_INCR, first);
    u_master.read_issue(4'd6, REGION + 64'h1000, 8'd7, 3'd6, AXI_BURST_INCR, second);
    u_master.read_wait(first);
    u_master.read_wait(second);
    check_read(first, "fixed read");
    check_read(second, "fixed read");
    tb_check(u_master.read_beat_cycles[first][0] == u_master.read_ar_cycle[first] + 400, $sformatf(
             "first beat %0d cycles after AR, expected 400",
             u_master.read_beat_cycles[first][0] - u_master.read_ar_cycle[first]
             ));
    for (int beat = 1; beat < 64; beat++)
      tb_check(
          u_master.read_beat_cycles[first][beat] == u_master.read_beat_cycles[first][beat-1] + 1,
          $sformatf("gap before beat %0d of the fixed read", beat));
    tb_check(u_master.read_beat_cycles[second][0] == u_master.read_beat_cycles[first][63] + 1,
             "second fixed read does not follow the first at once");

    // Reads on four IDs come back in address order
    for (int i = 0; i < 4; i++)
      u_master.read_issue(4'(8 + i), REGION + 64'h400 * longint'(i), 8'd3, 3'd6, AXI_BURST_INCR,
                          handles[i]);
    for (int i = 0; i < 4; i++) u_master.read_wait(handles[i]);
    for (int i = 1; i < 4; i++)
      tb_check(
          u_master.read_beat_cycles[handles[i]][0] > u_master.read_beat_cycles[handles[i-1]][3],
          "fixed mode returned reads out of order");

    // Write response a fixed time after the last beat
    for (int beat = 0; beat < 4; beat++) begin
      data.push_back({16{32'hfeed_0000 + 32'(beat)}});
      strobe.push_back('1);
    end
    u_master.write_burst(4'd0, REGION + 64'h3000, 8'd3, 3'd6, AXI_BURST_INCR, data, strobe, 3,
                         resp);
    tb_check(resp == AXI_RESP_OKAY, "fixed write resp");
    shadow_apply(REGION + 64'h3000, 3'd6, data, strobe);
    @(posedge clk);
    tb_check(u_master.last_b_cycle == u_master.last_w_cycle + 20, $sformatf(
             "write response %0d cycles after the last beat, expected 20",
             u_master.last_b_cycle - u_master.last_w_cycle
             ));
    tb_check(
        u_master.ar_stall_cycles + u_master.aw_stall_cycles + u_master.w_stall_cycles ==
                 stalls_before,
        "a ready was low in fixed mode");
    u_master.set_default_gaps();
  endtask

  // A bad burst must raise exactly the expected violations
  task automatic expect_mem(string kind, string second_kind = "");
    u_mem.expect_violation(kind);
    if (second_kind != "") u_mem.expect_violation(second_kind);
  endtask

  task automatic check_mem_expected(string what);
    repeat (4) @(posedge clk);
    tb_check(u_mem.expected_pending() == 0, $sformatf("%s: the memory model missed it", what));
  endtask

  task automatic memory_protocol_checks();
    bit [1:0] resp;
    bit [511:0] data[$];
    bit [63:0] strobe[$];
    int handle;

    tb_note("memory: protocol checks catch bad bursts");
    u_mem.configure_random(100, 100, 5, 40);
    for (int beat = 0; beat < 4; beat++) begin
      data.push_back('0);
      strobe.push_back('1);
    end

    expect_mem("burst");
    u_master.write_burst(4'd0, REGION + 64'h8000, 8'd0, 3'd6, AXI_BURST_FIXED, data[0:0],
                         strobe[0:0], 0, resp);
    tb_check(resp == AXI_RESP_OKAY, "bad burst did not get OKAY");
    check_mem_expected("FIXED burst");

    expect_mem("awid");
    u_master.write_burst(4'd3, REGION + 64'h8000, 8'd0, 3'd6, AXI_BURST_INCR, data[0:0],
                         strobe[0:0], 0, resp);
    tb_check(resp == AXI_RESP_OKAY, "bad burst did not get OKAY");
    check_mem_expected("AWID 3");

    expect_mem("wlast");
    u_master.write_burst(4'd0, REGION + 64'h8000, 8'd3, 3'd6, AXI_BURST_INCR, data[0:1],
                         strobe[0:1], 1, resp);
    tb_check(resp == AXI_RESP_OKAY, "bad burst did not get OKAY");
    check_mem_expected("early WLAST");

    expect_mem("wlast");
    u_master.write_burst(4'd0, REGION + 64'h8000, 8'd1, 3'd6, AXI_BURST_INCR, data[0:1],
                         strobe[0:1], -1, resp);
    tb_check(resp == AXI_RESP_OKAY, "bad burst did not get OKAY");
    check_mem_expected("missing WLAST");

    expect_mem("wstrb");
    strobe[0] = 64'h0000_0000_00ff_0000;
    u_master.write_burst(4'd0, REGION + 64'h8010, 8'd0, 3'd2, AXI_BURST_INCR, data[0:0],
                         strobe[0:0], 0, resp);
    tb_check(resp == AXI_RESP_OKAY, "bad burst did not get OKAY");
    check_mem_expected("WSTRB outside a narrow beat");
    strobe[0] = '1;

    expect_mem("4k");
    u_master.read_issue(4'd1, REGION + 64'h8fc0, 8'd1, 3'd6, AXI_BURST_INCR, handle);
    u_master.read_wait(handle);
    check_mem_expected("4 KiB crossing");

    expect_mem("len", "4k");
    u_master.read_issue(4'd1, REGION + 64'h9000, 8'd64, 3'd6, AXI_BURST_INCR, handle);
    u_master.read_wait(handle);
    check_mem_expected("65-beat burst");

    expect_mem("size");
    u_master.read_issue(4'd1, REGION + 64'h9000, 8'd0, 3'd7, AXI_BURST_INCR, handle);
    u_master.read_wait(handle);
    check_mem_expected("size 7");

    // Hold ARREADY low so the valid can misbehave
    u_mem.ar_ready_gap_permille = 1000;
    repeat (3) @(posedge clk);
    expect_mem("stable");
    u_master.ar_glitch(REGION, 1'b0);
    check_mem_expected("ARVALID dropped");
    expect_mem("stable", "stable");
    u_master.ar_glitch(REGION, 1'b1);
    check_mem_expected("AR address changed, then dropped");

    // A valid during reset
    expect_mem("reset");
    u_master.set_arvalid(1'b1);
    @(posedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    u_master.set_arvalid(1'b0);
    @(posedge clk);
    rst_n = 1'b1;
    check_mem_expected("ARVALID during reset");
    u_mem.configure_random(250, 250, 10, 150);
  endtask

  task automatic memory_error_injection();
    int arm;
    int handle;
    bit [1:0] resp;
    bit [511:0] data[$];
    bit [63:0] strobe[$];
    bit [7:0] old_value;

    tb_note("memory: injected error responses");
    arm = u_mem.arm_error(1'b0, REGION + 64'h5040, 64, AXI_RESP_SLVERR);
    u_master.read_issue(4'd4, REGION + 64'h5000, 8'd0, 3'd6, AXI_BURST_INCR, handle);
    u_master.read_wait(handle);
    tb_check(u_master.reads[handle].strobe[0][1:0] == AXI_RESP_OKAY,
             "read outside the armed range failed");
    tb_check(!u_mem.error_fired(arm), "error fired on a read outside its range");
    u_master.read_issue(4'd4, REGION + 64'h5000, 8'd3, 3'd6, AXI_BURST_INCR, handle);
    u_master.read_wait(handle);
    foreach (u_master.reads[handle].strobe[beat])
      tb_check(u_master.reads[handle].strobe[beat][1:0] == AXI_RESP_SLVERR, $sformatf(
               "beat %0d of the armed read is not SLVERR", beat));
    tb_check(u_mem.error_fired(arm), "armed read error did not fire");
    u_master.read_issue(4'd4, REGION + 64'h5000, 8'd3, 3'd6, AXI_BURST_INCR, handle);
    u_master.read_wait(handle);
    check_read(handle, "read after the armed error");

    arm = u_mem.arm_error(1'b1, REGION + 64'h6000, 1, AXI_RESP_DECERR);
    old_value = u_mem.backdoor_read8(REGION + 64'h6000);
    data.push_back({64{~old_value}});
    strobe.push_back('1);
    u_master.write_burst(4'd0, REGION + 64'h6000, 8'd0, 3'd6, AXI_BURST_INCR, data, strobe, 0,
                         resp);
    tb_check(resp == AXI_RESP_DECERR, $sformatf("armed write got resp %0d", resp));
    tb_check(u_mem.backdoor_read8(REGION + 64'h6000) == old_value, "failed write changed memory");
    write_checked(4'd0, REGION + 64'h6000, 8'd0, 3'd6, data, strobe);
    tb_check(u_mem.backdoor_read8(REGION + 64'h6000) == ~old_value,
             "write after the error did not land");
  endtask

  task automatic memory_fences();
    int fence;
    int unsigned since;
    longint unsigned buffer = REGION + 64'h7000;

    tb_note("memory: fences on returned buffers");
    write_random(buffer, 8'd3, 3'd6, 1'b1);
    since = u_mem.landed_cycle(buffer + 8);
    tb_check(since != 0, "landed cycle not recorded");
    fence = u_mem.fence_add(buffer + 64, 100, u_mem.cycle_count());

    expect_mem("fence");
    write_random(buffer + 128, 8'd0, 3'd6, 1'b0);
    check_mem_expected("write into a fenced buffer");
    write_random(buffer + 192, 8'd0, 3'd6, 1'b1);
    write_random(buffer, 8'd0, 3'd6, 1'b1);
    u_mem.fence_remove(fence);
    write_random(buffer + 64, 8'd1, 3'd6, 1'b1);

    // A fence set after the fact still sees a later landing
    since = u_mem.cycle_count();
    write_random(buffer + 256, 8'd0, 3'd6, 1'b1);
    expect_mem("fence");
    fence = u_mem.fence_add(buffer + 256 + 10, 20, since);
    check_mem_expected("write before a late fence");
    u_mem.fence_remove(fence);
    fence = u_mem.fence_add(buffer + 256, 64, u_mem.cycle_count());
    u_mem.fence_remove(fence);
  endtask

  task automatic register_access();
    bit [31:0] expected[64];
    bit [31:0] data;
    bit [31:0] value;
    bit [15:0] address;
    bit [ 3:0] strobe;
    bit [ 1:0] resp;
    bit [ 1:0] want;

    tb_note("axil: writes and reads with random channel delays");
    for (int i = 0; i < 64; i++) begin
      u_axil.write32_ok(16'(4 * i), 32'h0);
      expected[i] = '0;
    end
    for (int i = 0; i < 200; i++) begin
      address = rng.permille(150) ? 16'(16'h0100 + 4 * rng.below(1000)) : 16'(4 * rng.below(64));
      want = address < 16'h0100 ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      if (rng.permille(500)) begin
        value  = rng.next32();
        strobe = rng.permille(300) ? 4'(rng.below(16)) : 4'hf;
        u_axil.write32_strobe(address, value, strobe, resp);
        tb_check(resp == want, $sformatf(
                 "axil write 0x%04h resp %0d, expected %0d", address, resp, want));
        if (want == AXI_RESP_OKAY)
          for (int b = 0; b < 4; b++) if (strobe[b]) expected[address/4][8*b+:8] = value[8*b+:8];
      end else begin
        u_axil.read32(address, data, resp);
        tb_check(resp == want, $sformatf(
                 "axil read 0x%04h resp %0d, expected %0d", address, resp, want));
        if (want == AXI_RESP_OKAY)
          tb_check(data == expected[address/4], $sformatf(
                   "axil read 0x%04h = 0x%08h, expected 0x%08h", address, data, expected[address/4]
                   ));
      end
    end
    tb_note($sformatf(
            "axil: address first %0d, data first %0d, together %0d, %0d error responses",
            u_axil_slave.address_first,
            u_axil_slave.data_first,
            u_axil_slave.same_cycle,
            u_axil.error_responses
            ));
    tb_check(u_axil_slave.address_first > 0 && u_axil_slave.data_first > 0,
             "write address and data never came in both orders");
    tb_check(u_axil.error_responses > 0, "no error response was counted");
    tb_check(u_axil_slave.illegal_prot == 0, "AWPROT was not zero");
  endtask

  // Frames

  function automatic byte_q_t make_frame(bit [7:0] opcode, int unsigned psn, int unsigned length,
                                         bit [23:0] qp = 24'h000012, bit [7:0] syndrome = 8'h1f);
    roce_header_t header = default_header();
    byte_q_t payload;
    header.opcode = opcode;
    header.dqpn = qp;
    header.psn = 24'(psn);
    header.ack_request = psn % 4 == 0;
    header.ip_id = 16'(psn);
    header.reth_va = 64'h0000_7f00_0000_1000 + 64'(psn);
    header.reth_rkey = 32'h0000_1234;
    header.reth_dma_length = 32'(length);
    header.aeth_syndrome = syndrome;
    header.aeth_msn = 24'(psn);
    if (opcode == OPC_READ_REQUEST || opcode == OPC_ACKNOWLEDGE) length = 0;
    repeat (length) payload.push_back(8'(rng.next32()));
    return build_roce_frame(header, payload);
  endfunction

  // A frame that is not RoCE: UDP to another port
  function automatic byte_q_t make_other_frame(int unsigned length);
    byte_q_t frame = make_frame(OPC_SEND_ONLY, 0, length);
    frame[ETH_HEADER_BYTES+20+2] = 8'h00;
    frame[ETH_HEADER_BYTES+20+3] = 8'd53;
    return frame;
  endfunction

  function automatic bit [7:0] random_data_opcode();
    bit [7:0] opcodes[7] = '{
        OPC_WRITE_FIRST,
        OPC_WRITE_MIDDLE,
        OPC_WRITE_LAST,
        OPC_WRITE_ONLY,
        OPC_SEND_ONLY,
        OPC_READ_RESPONSE_MIDDLE,
        OPC_READ_RESPONSE_ONLY
    };
    return opcodes[rng.below(7)];
  endfunction

  task automatic wait_link_idle();
    int unsigned waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(u_source_a.idle() && u_source_b.idle() && u_link.idle()) && waited < 200000);
    tb_check(waited < 200000, "link did not drain");
    repeat (10) @(posedge clk);
  endtask

  function automatic void check_frames_in_order(rcz_tb_frame sent[$], string sink_name,
                                                ref rcz_tb_frame received[$]);
    tb_check(received.size() == sent.size(), $sformatf(
             "%s: %0d frames, sent %0d", sink_name, received.size(), sent.size()));
    foreach (sent[i]) begin
      if (i >= received.size()) break;
      tb_check(frames_equal(received[i].bytes, sent[i].bytes), $sformatf(
               "%s: frame %0d differs from the one sent", sink_name, i));
      if (sent[i].mark == 0)
        tb_check(received[i].info.is_roce && received[i].info.icrc_ok, $sformatf(
                 "%s: frame %0d fails its ICRC", sink_name, i));
    end
  endfunction

  function automatic void drain_sink(int side, ref rcz_tb_frame received[$]);
    received.delete();
    if (side == 0) while (u_sink_a.count() > 0) received.push_back(u_sink_a.pop());
    else while (u_sink_b.count() > 0) received.push_back(u_sink_b.pop());
  endfunction

  task automatic link_clean();
    rcz_tb_frame sent_ab[$];
    rcz_tb_frame sent_ba[$];
    rcz_tb_frame received[$];
    rcz_tb_frame frame;
    bit [7:0] opcodes[7] = '{
        OPC_WRITE_FIRST,
        OPC_WRITE_MIDDLE,
        OPC_WRITE_LAST,
        OPC_SEND_ONLY,
        OPC_READ_REQUEST,
        OPC_READ_RESPONSE_ONLY,
        OPC_ACKNOWLEDGE
    };
    int unsigned first_in;
    int unsigned first_out;

    tb_note("link: clean delivery under backpressure");
    u_link.set_faults(0, 0, 0, 0);
    u_link.set_latency(2);
    u_link.set_tx_ready_gap(200);
    u_source_a.set_gap(200);
    u_source_b.set_gap(200);
    u_sink_a.set_ready_gap(300);
    u_sink_b.set_ready_gap(300);
    for (int i = 0; i < 40; i++) begin
      frame = new();
      frame.bytes = make_frame(opcodes[i%7], i, rng.range(0, 600));
      sent_ab.push_back(frame);
      u_source_a.send(frame.bytes);
      frame = new();
      frame.bytes = make_frame(opcodes[(i+3)%7], 100 + i, rng.range(0, 600));
      sent_ba.push_back(frame);
      u_source_b.send(frame.bytes);
    end

    // Frames the capture check must skip
    frame = new();
    frame.bytes = make_other_frame(40);
    frame.mark = MARK_NON_ROCE;
    sent_ab.push_back(frame);
    u_source_a.send(frame.bytes, 4'd0, MARK_NON_ROCE);
    wait_link_idle();
    drain_sink(1, received);
    check_frames_in_order(sent_ab, "sink_b", received);
    drain_sink(0, received);
    check_frames_in_order(sent_ba, "sink_a", received);
    tb_check(u_link.a_to_b.tx_stall_cycles > 0 && u_sink_b.stall_cycles > 0,
             "no backpressure seen on either side of the link");

    tb_note("link: latency of an idle link");
    u_link.set_tx_ready_gap(0);
    u_source_a.set_gap(0);
    u_sink_b.set_ready_gap(0);
    foreach (opcodes[i]) begin
      for (int latency = 2; latency <= 7; latency += 5) begin
        u_link.set_latency(latency);
        u_source_a.send(make_frame(opcodes[i], 500 + i, 200 * i));
        wait_link_idle();
        frame = u_sink_b.pop();
        first_in = u_source_a.first_cycles[u_source_a.first_cycles.size()-1];
        first_out = frame.first_cycle;
        tb_check(first_out - first_in == (frame_beats(frame.bytes) > latency ? frame_beats(
                 frame.bytes) : latency), $sformatf(
                 "latency %0d on a %0d-beat frame with the knob at %0d",
                 first_out - first_in,
                 frame_beats(
                     frame.bytes
                 ),
                 latency
                 ));
      end
    end
    u_link.set_latency(2);
  endtask

  // Work out from the receiver what the fault knobs did
  function automatic void check_faults(string name, rcz_tb_frame sent[$], rcz_tb_frame received[$],
                                       int unsigned base_psn, int unsigned dropped,
                                       int unsigned duplicated, int unsigned corrupted,
                                       int unsigned overtaken);
    int copies[$];
    int index;
    int newest = -1;
    int unsigned seen_dropped = 0;
    int unsigned seen_duplicated = 0;
    int unsigned seen_corrupted = 0;
    int unsigned seen_late = 0;

    foreach (sent[i]) copies.push_back(0);
    foreach (received[r]) begin
      index = -1;
      if (received[r].info.is_roce && received[r].info.icrc_ok) begin
        index = int'(received[r].info.psn) - int'(base_psn);
        if (index < 0 || index >= sent.size() || !frames_equal(
                received[r].bytes, sent[index].bytes
            )) begin
          tb_fail($sformatf("%s: frame with good ICRC matches nothing sent", name));
          continue;
        end
      end else begin
        seen_corrupted++;
        foreach (sent[i]) if (bit_distance(received[r].bytes, sent[i].bytes) == 1) index = i;
        if (index < 0) begin
          tb_fail($sformatf("%s: bad frame is not one bit off any frame sent", name));
          continue;
        end
      end
      copies[index]++;
      if (index < newest) seen_late++;
      if (index > newest) newest = index;
    end
    foreach (copies[i]) begin
      if (copies[i] == 0) seen_dropped++;
      if (copies[i] == 2) seen_duplicated++;
      tb_check(copies[i] <= 2, $sformatf("%s: frame %0d arrived %0d times", name, i, copies[i]));
    end
    tb_note($sformatf(
            "%s: %0d sent, %0d received, %0d dropped, %0d duplicated, %0d corrupted, %0d late",
            name,
            sent.size(),
            received.size(),
            seen_dropped,
            seen_duplicated,
            seen_corrupted,
            seen_late
            ));
    tb_check(seen_dropped == dropped, $sformatf(
             "%s: %0d missing, link dropped %0d", name, seen_dropped, dropped));
    tb_check(seen_duplicated == duplicated, $sformatf(
             "%s: %0d doubled, link duplicated %0d", name, seen_duplicated, duplicated));
    tb_check(seen_corrupted == corrupted, $sformatf(
             "%s: %0d bad, link corrupted %0d", name, seen_corrupted, corrupted));
    tb_check(seen_late == overtaken, $sformatf(
             "%s: %0d late, link overtook %0d", name, seen_late, overtaken));
  endfunction

  function automatic void check_rate(string what, int unsigned count, int unsigned frames,
                                     int unsigned permille);
    int unsigned expected = frames * permille / 1000;
    tb_check(count * 2 >= expected && count * 2 <= expected * 3, $sformatf(
             "%s: %0d of %0d frames, expected about %0d", what, count, frames, expected));
  endfunction

  task automatic link_random_faults();
    rcz_tb_frame sent_ab[$];
    rcz_tb_frame sent_ba[$];
    rcz_tb_frame received[$];
    rcz_tb_frame frame;
    int unsigned frames = 300;

    tb_note("link: random drop, duplicate, delay and corrupt");
    u_link.set_faults(80, 80, 80, 80);
    u_link.a_to_b.delay_cycles_max = 400;
    u_link.b_to_a.delay_cycles_max = 400;
    u_link.set_tx_ready_gap(300);
    u_source_a.set_gap(100);
    u_source_b.set_gap(100);
    u_sink_a.set_ready_gap(300);
    u_sink_b.set_ready_gap(300);
    for (int i = 0; i < frames; i++) begin
      frame = new();
      frame.bytes = make_frame(random_data_opcode(), 1000 + i, rng.range(0, 200));
      sent_ab.push_back(frame);
      u_source_a.send(frame.bytes);
      frame = new();
      frame.bytes = make_frame(random_data_opcode(), 5000 + i, rng.range(0, 200), 24'h000345);
      sent_ba.push_back(frame);
      u_source_b.send(frame.bytes);
    end
    wait_link_idle();
    u_link.set_faults(0, 0, 0, 0);

    drain_sink(1, received);
    check_faults("a_to_b", sent_ab, received, 1000, u_link.a_to_b.dropped, u_link.a_to_b.duplicated,
                 u_link.a_to_b.corrupted, u_link.a_to_b.overtaken);
    drain_sink(0, received);
    check_faults("b_to_a", sent_ba, received, 5000, u_link.b_to_a.dropped, u_link.b_to_a.duplicated,
                 u_link.b_to_a.corrupted, u_link.b_to_a.overtaken);
    check_rate("a_to_b drops", u_link.a_to_b.dropped, frames, 80);
    check_rate("a_to_b duplicates", u_link.a_to_b.duplicated, frames, 80);
    check_rate("a_to_b delays", u_link.a_to_b.delayed, frames, 80);
    check_rate("a_to_b corruptions", u_link.a_to_b.corrupted, frames, 80);
    check_rate("b_to_a drops", u_link.b_to_a.dropped, frames, 80);
    check_rate("b_to_a duplicates", u_link.b_to_a.duplicated, frames, 80);
    check_rate("b_to_a delays", u_link.b_to_a.delayed, frames, 80);
    check_rate("b_to_a corruptions", u_link.b_to_a.corrupted, frames, 80);
    tb_check(u_link.a_to_b.overtaken > 0 && u_link.b_to_a.overtaken > 0, "no frame was reordered");
  endtask

  task automatic link_aborted_frames();
    rcz_tb_frame received[$];
    int unsigned aborted_before = u_link.a_to_b.aborted;
    byte_q_t frames[$];

    tb_note("link: aborted frames are discarded, or forwarded as bad");
    u_link.set_tx_ready_gap(100);
    u_sink_b.set_ready_gap(100);
    for (int i = 0; i < 10; i++) begin
      byte_q_t frame = make_frame(OPC_WRITE_MIDDLE, 2000 + i, 100 + 37 * i);
      u_source_a.send(frame, {3'd0, i % 3 == 2});
    end
    wait_link_idle();
    drain_sink(1, received);
    tb_check(u_link.a_to_b.aborted - aborted_before == 3, "link did not count three aborts");
    tb_check(received.size() == 7, $sformatf("%0d frames passed, expected 7", received.size()));
    foreach (received[i])
      tb_check(
          (received[i].info.psn - 2000) % 3 != 2 && received[i].info.icrc_ok && received[i].user == 0,
          $sformatf("aborted or damaged frame psn %0d delivered", received[i].info.psn));

    u_link.a_to_b.set_abort_forward(1'b1);
    for (int i = 0; i < 4; i++)
      u_source_a.send(make_frame(OPC_SEND_MIDDLE, 2100 + i, 300), {3'd0, i % 2 == 1});
    wait_link_idle();
    drain_sink(1, received);
    tb_check(received.size() == 4, $sformatf("%0d frames forwarded, expected 4", received.size()));
    foreach (received[i])
      tb_check(received[i].user[0] == (i % 2 == 1), $sformatf(
               "frame %0d tuser %0d", i, received[i].user[0]));
    u_link.a_to_b.set_abort_forward(1'b0);
  endtask

  task automatic link_directed_rules();
    rcz_tb_frame received[$];
    byte_q_t sent[$];
    int expected[$];
    int rule_drop;
    int rule_corrupt;
    int rule_duplicate;
    int rule_delay;
    int rule_nak;
    int rule_other_qp;
    int position;

    tb_note("link: directed rules lose, damage, double and hold chosen frames");
    u_link.set_tx_ready_gap(0);
    u_sink_b.set_ready_gap(0);
    u_link.a_to_b.delay_frames_max = 1;
    u_link.a_to_b.delay_cycles_max = 100000;
    rule_drop = u_link.a_to_b.add_rule(LINK_DROP, int'(OPC_WRITE_MIDDLE), 'h12, 7, 2);
    rule_corrupt = u_link.a_to_b.add_rule(LINK_CORRUPT, -1, 'h12, 3, 1);
    rule_duplicate = u_link.a_to_b.add_rule(LINK_DUPLICATE, -1, 'h12, 5, 1);
    rule_delay = u_link.a_to_b.add_rule(LINK_DELAY, -1, 'h12, 1, 1);
    rule_nak =
        u_link.a_to_b.add_rule(LINK_DROP, int'(OPC_ACKNOWLEDGE), 'h12, 20, 1, AETH_CLASS_NAK);
    rule_other_qp = u_link.a_to_b.add_rule(LINK_DROP, -1, 'h34, -1, 1);

    // Two rounds of PSN 0 to 9, then ACK, NAK, ACK for PSN 20
    for (int round = 0; round < 2; round++)
      for (int psn = 0; psn < 10; psn++)
        sent.push_back(make_frame(OPC_WRITE_MIDDLE, psn, 64 + round));
    sent.push_back(make_frame(OPC_ACKNOWLEDGE, 20, 0, 24'h12, 8'h1f));
    sent.push_back(make_frame(OPC_ACKNOWLEDGE, 20, 0, 24'h12, 8'h60));
    sent.push_back(make_frame(OPC_ACKNOWLEDGE, 20, 0, 24'h12, 8'h1f));
    foreach (sent[i]) u_source_a.send(sent[i]);
    wait_link_idle();

    // Arrival order, by index into the frames sent; the corrupted one is negative
    expected = '{0, 2, 1, -3, 4, 5, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 19, 20, 22};
    drain_sink(1, received);
    tb_check(received.size() == expected.size(), $sformatf(
             "%0d frames after the rules, expected %0d", received.size(), expected.size()));
    foreach (expected[i]) begin
      if (i >= received.size()) break;
      position = expected[i] < 0 ? -expected[i] : expected[i];
      if (expected[i] < 0)
        tb_check(bit_distance(received[i].bytes, sent[position]) == 1 && !received[i].info.icrc_ok,
                 $sformatf("arrival %0d is not frame %0d with one bit flipped", i, position));
      else
        tb_check(frames_equal(received[i].bytes, sent[position]), $sformatf(
                 "arrival %0d is not frame %0d", i, position));
    end
    tb_check(u_link.a_to_b.rule_fired(rule_drop) == 1 && u_link.a_to_b.rule_fired(rule_corrupt
             ) == 1 && u_link.a_to_b.rule_fired(rule_duplicate) == 1 && u_link.a_to_b.rule_fired(
             rule_delay) == 1 && u_link.a_to_b.rule_fired(rule_nak) == 1,
             "a directed rule did not fire");
    tb_check(u_link.a_to_b.rule_fired(rule_other_qp) == 0, "a rule for another QP fired");
    tb_check(u_link.a_to_b.count_logged(LINK_DROP, int'(OPC_WRITE_MIDDLE), 'h12, 7) == 1,
             "frame log does not show the dropped PSN 7");
    u_link.a_to_b.clear_rules();
    u_link.a_to_b.delay_frames_max = 3;
    u_link.a_to_b.delay_cycles_max = 2000;
  endtask

  task automatic link_stream_checks();
    rcz_tb_frame received[$];
    byte_q_t frame;

    tb_note("link: stream checks catch a gap and a broken tkeep");
    u_link.a_to_b.expect_violation("gap");
    u_source_a.inject_gap();
    frame = make_frame(OPC_WRITE_MIDDLE, 3000, 150);
    u_source_a.send(frame);
    wait_link_idle();
    tb_check(u_link.a_to_b.expected_pending() == 0, "link missed a tvalid gap");
    drain_sink(1, received);
    tb_check(received.size() == 1 && frames_equal(received[0].bytes, frame),
             "frame with a gap was damaged");

    u_link.a_to_b.expect_violation("keep");
    u_source_a.inject_broken_keep();
    u_source_a.send(make_frame(OPC_WRITE_MIDDLE, 3001, 150), 4'd0, MARK_NON_ROCE);
    wait_link_idle();
    tb_check(u_link.a_to_b.expected_pending() == 0, "link missed a broken tkeep");
    drain_sink(1, received);
    tb_check(received.size() == 1 && received[0].bytes.size() == frame.size() - 1,
             "frame with a hole in tkeep was not shortened by one byte");
  endtask

  task automatic link_resets();
    rcz_tb_frame received[$];
    byte_q_t first;
    byte_q_t second;
    int unsigned discards_before = u_link.a_to_b.tx_reset_discards;
    int unsigned flushes_before = u_link.a_to_b.rx_reset_flushes;

    tb_note("link: a transmitter reset drops its partial frame");
    first  = make_frame(OPC_WRITE_MIDDLE, 4000, 1200);
    second = make_frame(OPC_WRITE_MIDDLE, 4001, 1200);
    u_source_a.send(first);
    u_source_a.send(second);
    while (u_link.a_to_b.capture.size() < 320) @(posedge clk);
    rst_a_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_a_n = 1'b1;
    wait_link_idle();
    drain_sink(1, received);
    tb_check(u_link.a_to_b.tx_reset_discards - discards_before == 1, "link kept a partial frame");
    tb_check(received.size() == 1 && frames_equal(received[0].bytes, second),
             "frame after a transmitter reset did not arrive whole");

    tb_note("link: a receiver reset flushes the frame on the wire");
    u_source_a.send(first);
    u_source_a.send(second);
    while (!(u_link.a_to_b.sending != null && u_link.a_to_b.sending_beat >= 5)) @(posedge clk);
    rst_b_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_b_n = 1'b1;
    wait_link_idle();
    drain_sink(1, received);
    tb_check(u_link.a_to_b.rx_reset_flushes - flushes_before == 1, "link did not flush on reset");
    tb_check(u_sink_b.reset_discards == 1, "sink did not lose the partial frame");
    tb_check(received.size() == 1 && frames_equal(received[0].bytes, second),
             "frame after a receiver reset did not arrive whole");
  endtask

  task automatic reason_stream();
    byte_q_t frames[$];
    rcz_tb_frame received;

    tb_note("stream: reason codes held for whole frames");
    u_reason_sink.set_ready_gap(300);
    for (int i = 0; i < 12; i++) begin
      frames.push_back(make_frame(OPC_SEND_ONLY, 6000 + i, 70 * i));
      u_reason_source.send(frames[i], 4'(i));
    end
    u_reason_source.wait_idle();
    repeat (10) @(posedge clk);
    tb_check(u_reason_sink.count() == 12, $sformatf(
             "%0d frames with reason codes, expected 12", u_reason_sink.count()));
    for (int i = 0; i < 12 && u_reason_sink.count() > 0; i++) begin
      received = u_reason_sink.pop();
      tb_check(frames_equal(received.bytes, frames[i]) && received.user == 4'(i), $sformatf(
               "frame %0d with reason %0d came back as reason %0d", i, i, received.user));
    end
  endtask

  // Run the capture check; a good list must pass and a list without corruptions must fail
  task automatic pcap_checks();
    string script;
    int status;
    int unsigned frames = u_sink_a.frames_received + u_sink_b.frames_received;

    tb_note("pcap: check both captures with scapy and tshark");
    u_pcap.close();
    u_pcap_unlisted.close();
    tb_check(u_pcap.frames_written == frames, $sformatf(
             "capture holds %0d frames, sinks saw %0d", u_pcap.frames_written, frames));
    tb_check(u_pcap.frames_exempt > u_pcap_unlisted.frames_exempt, "no corrupted frame was listed");
    if (!$value$plusargs("pcap_check=%s", script)) begin
      tb_fail("no +pcap_check=SCRIPT given, so the capture check cannot run");
      return;
    end
    status = $system({"python3 ", script, " dvinfra.pcap"});
    tb_check(status == 0, $sformatf("capture check failed with status %0d", status));

    // These two must fail; their reports go to a log so the run's own output stays clean
    status = $system({"python3 ", script, " dvinfra_unlisted.pcap > pcap_unlisted.log 2>&1"});
    tb_check(status != 0, "capture check passed frames with a bad ICRC");
    status = $system({"python3 ", script, " missing.pcap > pcap_missing.log 2>&1"});
    tb_check(status != 0, "capture check passed a missing file");
  endtask

  initial begin
    rng = new(instance_seed("tb"));
    rst_n = 1'b0;
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n   = 1'b1;
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    repeat (5) @(posedge clk);

    memory_random_traffic();
    memory_fixed_latency();
    memory_protocol_checks();
    memory_error_injection();
    memory_fences();
    register_access();
    link_clean();
    link_random_faults();
    link_aborted_frames();
    link_directed_rules();
    link_stream_checks();
    link_resets();
    reason_stream();
    pcap_checks();

    tb_check(u_mem.expected_pending() == 0 && u_link.a_to_b.expected_pending() == 0,
             "an expected violation never came");
    tb_finish("dvinfra");
  end

endmodule
