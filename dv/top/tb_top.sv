// Two-engine top-level testbench

module tb_top #(
    parameter int NUM_QP = 1024,
    parameter int PMTU_MAX = 4096,
    parameter int WQE_INFLIGHT = 16
);

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;
  import rcz_tb_env_pkg::*;
  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_pkg::*;

  // Testbench processes update their state in program order within an edge
  /* verilator lint_off BLKSEQ */

  localparam int unsigned DEFAULT_TIMEOUT = 3000000;

  logic clk;
  int unsigned cycle;
  int unsigned timeout_cycles = DEFAULT_TIMEOUT;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Resets: the engine's rst_n and an early copy for its models, which rises one edge sooner.
  // The engine takes rst_n asynchronously while the testbench samples it on the clock.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n[2];
  /* verilator lint_on SYNCASYNCNET */
  logic model_rst_n[2];
  int unsigned reset_request[2];
  int unsigned reset_count[2];
  int unsigned release_cycle[2];
  int unsigned rx_ready_cycle[2];
  int unsigned host_valid_cycle[2];
  int unsigned exc_gap[2];
  first_cycle_t first_ports[2];

  // Start high and fall before the first edge, so a random start state sees a reset edge
  initial begin
    for (int side = 0; side < 2; side++) begin
      rst_n[side] = 1'b1;
      model_rst_n[side] = 1'b1;
    end
    #1;
    for (int side = 0; side < 2; side++) begin
      rst_n[side] = 1'b0;
      model_rst_n[side] = 1'b0;
    end
  end

  // Engine ports

  logic         mac_tx_tvalid [2];
  logic         mac_tx_tready [2];
  logic [511:0] mac_tx_tdata  [2];
  logic [ 63:0] mac_tx_tkeep  [2];
  logic         mac_tx_tlast  [2];
  logic         mac_tx_tuser  [2];
  logic         mac_rx_tvalid [2];
  logic         mac_rx_tready [2];
  logic [511:0] mac_rx_tdata  [2];
  logic [ 63:0] mac_rx_tkeep  [2];
  logic         mac_rx_tlast  [2];
  logic         mac_rx_tuser  [2];
  logic [  1:0] mac_rx_tmark  [2];
  logic         link_rx_tvalid[2];
  logic         link_rx_tready[2];
  logic [511:0] link_rx_tdata [2];
  logic [ 63:0] link_rx_tkeep [2];
  logic         link_rx_tlast [2];
  logic         link_rx_tuser [2];
  logic [  1:0] link_rx_tmark [2];
  logic         exc_tvalid    [2];
  logic         exc_tready    [2];
  logic [511:0] exc_tdata     [2];
  logic [ 63:0] exc_tkeep     [2];
  logic         exc_tlast     [2];
  logic [  3:0] exc_tuser     [2];
  logic         irq_out       [2];

  genvar side_index;
  for (side_index = 0; side_index < 2; side_index++) begin : g_side
    localparam string SIDE_NAME = side_index == 0 ? "a" : "b";

    logic         m_axi_awvalid;
    logic         m_axi_awready;
    logic [ 63:0] m_axi_awaddr;
    logic [  3:0] m_axi_awid;
    logic [  7:0] m_axi_awlen;
    logic [  2:0] m_axi_awsize;
    logic [  1:0] m_axi_awburst;
    logic [  3:0] m_axi_awcache;
    logic [  2:0] m_axi_awprot;
    logic         m_axi_wvalid;
    logic         m_axi_wready;
    logic [511:0] m_axi_wdata;
    logic [ 63:0] m_axi_wstrb;
    logic         m_axi_wlast;
    logic         m_axi_bvalid;
    logic         m_axi_bready;
    logic [  3:0] m_axi_bid;
    logic [  1:0] m_axi_bresp;
    logic         m_axi_arvalid;
    logic         m_axi_arready;
    logic [ 63:0] m_axi_araddr;
    logic [  3:0] m_axi_arid;
    logic [  7:0] m_axi_arlen;
    logic [  2:0] m_axi_arsize;
    logic [  1:0] m_axi_arburst;
    logic [  3:0] m_axi_arcache;
    logic [  2:0] m_axi_arprot;
    logic         m_axi_rvalid;
    logic         m_axi_rready;
    logic [511:0] m_axi_rdata;
    logic [  3:0] m_axi_rid;
    logic [  1:0] m_axi_rresp;
    logic         m_axi_rlast;
    logic         s_axil_awvalid;
    logic         s_axil_awready;
    logic [ 15:0] s_axil_awaddr;
    logic [  2:0] s_axil_awprot;
    logic         s_axil_wvalid;
    logic         s_axil_wready;
    logic [ 31:0] s_axil_wdata;
    logic [  3:0] s_axil_wstrb;
    logic         s_axil_bvalid;
    logic         s_axil_bready;
    logic [  1:0] s_axil_bresp;
    logic         s_axil_arvalid;
    logic         s_axil_arready;
    logic [ 15:0] s_axil_araddr;
    logic [  2:0] s_axil_arprot;
    logic         s_axil_rvalid;
    logic         s_axil_rready;
    logic [ 31:0] s_axil_rdata;
    logic [  1:0] s_axil_rresp;
    logic         inject_tvalid;
    logic         inject_tready;
    logic [511:0] inject_tdata;
    logic [ 63:0] inject_tkeep;
    logic         inject_tlast;
    logic         inject_tuser;
    logic [  1:0] inject_tmark;

    rcz_top #(
        .NUM_QP      (NUM_QP),
        .PMTU_MAX    (PMTU_MAX),
        .WQE_INFLIGHT(WQE_INFLIGHT)
    ) u_engine (
        .clk           (clk),
        .rst_n         (rst_n[side_index]),
        .mac_tx_tvalid (mac_tx_tvalid[side_index]),
        .mac_tx_tready (mac_tx_tready[side_index]),
        .mac_tx_tdata  (mac_tx_tdata[side_index]),
        .mac_tx_tkeep  (mac_tx_tkeep[side_index]),
        .mac_tx_tlast  (mac_tx_tlast[side_index]),
        .mac_tx_tuser  (mac_tx_tuser[side_index]),
        .mac_rx_tvalid (mac_rx_tvalid[side_index]),
        .mac_rx_tready (mac_rx_tready[side_index]),
        .mac_rx_tdata  (mac_rx_tdata[side_index]),
        .mac_rx_tkeep  (mac_rx_tkeep[side_index]),
        .mac_rx_tlast  (mac_rx_tlast[side_index]),
        .mac_rx_tuser  (mac_rx_tuser[side_index]),
        .exc_tvalid    (exc_tvalid[side_index]),
        .exc_tready    (exc_tready[side_index]),
        .exc_tdata     (exc_tdata[side_index]),
        .exc_tkeep     (exc_tkeep[side_index]),
        .exc_tlast     (exc_tlast[side_index]),
        .exc_tuser     (exc_tuser[side_index]),
        .m_axi_awvalid (m_axi_awvalid),
        .m_axi_awready (m_axi_awready),
        .m_axi_awaddr  (m_axi_awaddr),
        .m_axi_awid    (m_axi_awid),
        .m_axi_awlen   (m_axi_awlen),
        .m_axi_awsize  (m_axi_awsize),
        .m_axi_awburst (m_axi_awburst),
        .m_axi_awcache (m_axi_awcache),
        .m_axi_awprot  (m_axi_awprot),
        .m_axi_wvalid  (m_axi_wvalid),
        .m_axi_wready  (m_axi_wready),
        .m_axi_wdata   (m_axi_wdata),
        .m_axi_wstrb   (m_axi_wstrb),
        .m_axi_wlast   (m_axi_wlast),
        .m_axi_bvalid  (m_axi_bvalid),
        .m_axi_bready  (m_axi_bready),
        .m_axi_bid     (m_axi_bid),
        .m_axi_bresp   (m_axi_bresp),
        .m_axi_arvalid (m_axi_arvalid),
        .m_axi_arready (m_axi_arready),
        .m_axi_araddr  (m_axi_araddr),
        .m_axi_arid    (m_axi_arid),
        .m_axi_arlen   (m_axi_arlen),
        .m_axi_arsize  (m_axi_arsize),
        .m_axi_arburst (m_axi_arburst),
        .m_axi_arcache (m_axi_arcache),
        .m_axi_arprot  (m_axi_arprot),
        .m_axi_rvalid  (m_axi_rvalid),
        .m_axi_rready  (m_axi_rready),
        .m_axi_rdata   (m_axi_rdata),
        .m_axi_rid     (m_axi_rid),
        .m_axi_rresp   (m_axi_rresp),
        .m_axi_rlast   (m_axi_rlast),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(s_axil_awready),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_awprot (s_axil_awprot),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (s_axil_wready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_wstrb  (s_axil_wstrb),
        .s_axil_bvalid (s_axil_bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_bresp  (s_axil_bresp),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(s_axil_arready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_arprot (s_axil_arprot),
        .s_axil_rvalid (s_axil_rvalid),
        .s_axil_rready (s_axil_rready),
        .s_axil_rdata  (s_axil_rdata),
        .s_axil_rresp  (s_axil_rresp),
        .irq           (irq_out[side_index])
    );

    rcz_tb_axi_mem #(
        .NAME({"mem_", SIDE_NAME}),
        .CHECK_ATTRIBUTES(1'b1)
    ) u_mem (
        .clk          (clk),
        .rst_n        (model_rst_n[side_index]),
        .s_axi_awvalid(m_axi_awvalid),
        .s_axi_awready(m_axi_awready),
        .s_axi_awaddr (m_axi_awaddr),
        .s_axi_awid   (m_axi_awid),
        .s_axi_awlen  (m_axi_awlen),
        .s_axi_awsize (m_axi_awsize),
        .s_axi_awburst(m_axi_awburst),
        .s_axi_awcache(m_axi_awcache),
        .s_axi_awprot (m_axi_awprot),
        .s_axi_wvalid (m_axi_wvalid),
        .s_axi_wready (m_axi_wready),
        .s_axi_wdata  (m_axi_wdata),
        .s_axi_wstrb  (m_axi_wstrb),
        .s_axi_wlast  (m_axi_wlast),
        .s_axi_bvalid (m_axi_bvalid),
        .s_axi_bready (m_axi_bready),
        .s_axi_bid    (m_axi_bid),
        .s_axi_bresp  (m_axi_bresp),
        .s_axi_arvalid(m_axi_arvalid),
        .s_axi_arready(m_axi_arready),
        .s_axi_araddr (m_axi_araddr),
        .s_axi_arid   (m_axi_arid),
        .s_axi_arlen  (m_axi_arlen),
        .s_axi_arsize (m_axi_arsize),
        .s_axi_arburst(m_axi_arburst),
        .s_axi_arcache(m_axi_arcache),
        .s_axi_arprot (m_axi_arprot),
        .s_axi_rvalid (m_axi_rvalid),
        .s_axi_rready (m_axi_rready),
        .s_axi_rdata  (m_axi_rdata),
        .s_axi_rid    (m_axi_rid),
        .s_axi_rresp  (m_axi_rresp),
        .s_axi_rlast  (m_axi_rlast)
    );

    rcz_tb_axil_master #(
        .NAME({"axil_", SIDE_NAME})
    ) u_axil (
        .clk           (clk),
        .rst_n         (model_rst_n[side_index]),
        .m_axil_awvalid(s_axil_awvalid),
        .m_axil_awready(s_axil_awready),
        .m_axil_awaddr (s_axil_awaddr),
        .m_axil_awprot (s_axil_awprot),
        .m_axil_wvalid (s_axil_wvalid),
        .m_axil_wready (s_axil_wready),
        .m_axil_wdata  (s_axil_wdata),
        .m_axil_wstrb  (s_axil_wstrb),
        .m_axil_bvalid (s_axil_bvalid),
        .m_axil_bready (s_axil_bready),
        .m_axil_bresp  (s_axil_bresp),
        .m_axil_arvalid(s_axil_arvalid),
        .m_axil_arready(s_axil_arready),
        .m_axil_araddr (s_axil_araddr),
        .m_axil_arprot (s_axil_arprot),
        .m_axil_rvalid (s_axil_rvalid),
        .m_axil_rready (s_axil_rready),
        .m_axil_rdata  (s_axil_rdata),
        .m_axil_rresp  (s_axil_rresp)
    );

    // Injected frames share mac_rx with the link
    rcz_tb_stream_source #(
        .NAME({"inject_", SIDE_NAME})
    ) u_inject (
        .clk     (clk),
        .rst_n   (model_rst_n[side_index]),
        .m_tvalid(inject_tvalid),
        .m_tready(inject_tready),
        .m_tdata (inject_tdata),
        .m_tkeep (inject_tkeep),
        .m_tlast (inject_tlast),
        .m_tuser (inject_tuser),
        .m_tmark (inject_tmark)
    );

    rcz_tb_rx_mux #(
        .NAME({"rx_mux_", SIDE_NAME})
    ) u_rx_mux (
        .clk          (clk),
        .rst_n        (model_rst_n[side_index]),
        .link_tvalid  (link_rx_tvalid[side_index]),
        .link_tready  (link_rx_tready[side_index]),
        .link_tdata   (link_rx_tdata[side_index]),
        .link_tkeep   (link_rx_tkeep[side_index]),
        .link_tlast   (link_rx_tlast[side_index]),
        .link_tuser   (link_rx_tuser[side_index]),
        .link_tmark   (link_rx_tmark[side_index]),
        .inject_tvalid(inject_tvalid),
        .inject_tready(inject_tready),
        .inject_tdata (inject_tdata),
        .inject_tkeep (inject_tkeep),
        .inject_tlast (inject_tlast),
        .inject_tuser (inject_tuser),
        .inject_tmark (inject_tmark),
        .out_tvalid   (mac_rx_tvalid[side_index]),
        .out_tready   (mac_rx_tready[side_index]),
        .out_tdata    (mac_rx_tdata[side_index]),
        .out_tkeep    (mac_rx_tkeep[side_index]),
        .out_tlast    (mac_rx_tlast[side_index]),
        .out_tuser    (mac_rx_tuser[side_index]),
        .out_tmark    (mac_rx_tmark[side_index])
    );

    rcz_tb_stream_sink #(
        .NAME({"exc_", SIDE_NAME}),
        .USER_W(4),
        .USER_WHOLE_FRAME(1'b1)
    ) u_exc (
        .clk     (clk),
        .rst_n   (model_rst_n[side_index]),
        .s_tvalid(exc_tvalid[side_index]),
        .s_tready(exc_tready[side_index]),
        .s_tdata (exc_tdata[side_index]),
        .s_tkeep (exc_tkeep[side_index]),
        .s_tlast (exc_tlast[side_index]),
        .s_tuser (exc_tuser[side_index])
    );

    rcz_tb_frame_monitor #(
        .NAME({"tx_", SIDE_NAME})
    ) u_tx_monitor (
        .clk   (clk),
        .rst_n (rst_n[side_index]),
        .tvalid(mac_tx_tvalid[side_index]),
        .tready(mac_tx_tready[side_index]),
        .tdata (mac_tx_tdata[side_index]),
        .tkeep (mac_tx_tkeep[side_index]),
        .tlast (mac_tx_tlast[side_index]),
        .tuser (mac_tx_tuser[side_index]),
        .tmark (2'b00)
    );

    rcz_tb_frame_monitor #(
        .NAME({"rx_", SIDE_NAME})
    ) u_rx_monitor (
        .clk   (clk),
        .rst_n (rst_n[side_index]),
        .tvalid(mac_rx_tvalid[side_index]),
        .tready(mac_rx_tready[side_index]),
        .tdata (mac_rx_tdata[side_index]),
        .tkeep (mac_rx_tkeep[side_index]),
        .tlast (mac_rx_tlast[side_index]),
        .tuser (mac_rx_tuser[side_index]),
        .tmark (mac_rx_tmark[side_index])
    );

    // Port activity after each reset, and the ports in its first cycle
    bit first_pending;

    always @(posedge clk) begin
      if (!rst_n[side_index]) begin
        rx_ready_cycle[side_index] = 0;
        host_valid_cycle[side_index] = 0;
        first_pending = 1'b1;
      end else begin
        if (first_pending) begin
          first_ports[side_index] = '{
              axil_arvalid: s_axil_arvalid === 1'b1,
              axil_awvalid: s_axil_awvalid === 1'b1,
              axil_wvalid: s_axil_wvalid === 1'b1,
              mac_rx_tvalid: mac_rx_tvalid[side_index] === 1'b1,
              mac_tx_tready: mac_tx_tready[side_index] === 1'b1,
              exc_tready: exc_tready[side_index] === 1'b1,
              axi_arready: m_axi_arready === 1'b1,
              axi_awready: m_axi_awready === 1'b1,
              axi_wready: m_axi_wready === 1'b1
          };
          first_pending = 1'b0;
        end
        if (rx_ready_cycle[side_index] == 0 && mac_rx_tready[side_index] === 1'b1)
          rx_ready_cycle[side_index] = cycle;
        if (host_valid_cycle[side_index] == 0 && (m_axi_arvalid === 1'b1 || m_axi_awvalid === 1'b1))
          host_valid_cycle[side_index] = cycle;
      end
    end
  end

  rcz_tb_link #(
      .NAME("link")
  ) u_link (
      .clk        (clk),
      .a_rst_n    (model_rst_n[0]),
      .b_rst_n    (model_rst_n[1]),
      .a_tx_tvalid(mac_tx_tvalid[0]),
      .a_tx_tready(mac_tx_tready[0]),
      .a_tx_tdata (mac_tx_tdata[0]),
      .a_tx_tkeep (mac_tx_tkeep[0]),
      .a_tx_tlast (mac_tx_tlast[0]),
      .a_tx_tuser (mac_tx_tuser[0]),
      .a_tx_tmark (2'b00),
      .a_rx_tvalid(link_rx_tvalid[0]),
      .a_rx_tready(link_rx_tready[0]),
      .a_rx_tdata (link_rx_tdata[0]),
      .a_rx_tkeep (link_rx_tkeep[0]),
      .a_rx_tlast (link_rx_tlast[0]),
      .a_rx_tuser (link_rx_tuser[0]),
      .a_rx_tmark (link_rx_tmark[0]),
      .b_tx_tvalid(mac_tx_tvalid[1]),
      .b_tx_tready(mac_tx_tready[1]),
      .b_tx_tdata (mac_tx_tdata[1]),
      .b_tx_tkeep (mac_tx_tkeep[1]),
      .b_tx_tlast (mac_tx_tlast[1]),
      .b_tx_tuser (mac_tx_tuser[1]),
      .b_tx_tmark (2'b00),
      .b_rx_tvalid(link_rx_tvalid[1]),
      .b_rx_tready(link_rx_tready[1]),
      .b_rx_tdata (link_rx_tdata[1]),
      .b_rx_tkeep (link_rx_tkeep[1]),
      .b_rx_tlast (link_rx_tlast[1]),
      .b_rx_tuser (link_rx_tuser[1]),
      .b_rx_tmark (link_rx_tmark[1])
  );

  // Capture of what each engine sends
  rcz_tb_pcap #(
      .FILE_NAME("tb_top.pcap"),
      .NAME("pcap")
  ) u_pcap (
      .clk        (clk),
      .tap0_rst_n (rst_n[0]),
      .tap0_tvalid(mac_tx_tvalid[0]),
      .tap0_tready(mac_tx_tready[0]),
      .tap0_tdata (mac_tx_tdata[0]),
      .tap0_tkeep (mac_tx_tkeep[0]),
      .tap0_tlast (mac_tx_tlast[0]),
      .tap0_tuser (mac_tx_tuser[0]),
      .tap0_tmark (2'b00),
      .tap1_rst_n (rst_n[1]),
      .tap1_tvalid(mac_tx_tvalid[1]),
      .tap1_tready(mac_tx_tready[1]),
      .tap1_tdata (mac_tx_tdata[1]),
      .tap1_tkeep (mac_tx_tkeep[1]),
      .tap1_tlast (mac_tx_tlast[1]),
      .tap1_tuser (mac_tx_tuser[1]),
      .tap1_tmark (2'b00)
  );

  // Environment seen by the tests; its classes live here to reach the instances, and a side
  // index of 0 or 1 uses only its low bit
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class tb_port extends rcz_tb_port;
    int side;

    function new(int index);
      side = index;
    endfunction

    virtual task reg_write(input bit [15:0] address, input bit [31:0] data, output bit [1:0] resp);
      if (side == 0) g_side[0].u_axil.write32(address, data, resp);
      else g_side[1].u_axil.write32(address, data, resp);
    endtask

    virtual task reg_read(input bit [15:0] address, output bit [31:0] data, output bit [1:0] resp);
      if (side == 0) g_side[0].u_axil.read32(address, data, resp);
      else g_side[1].u_axil.read32(address, data, resp);
    endtask

    virtual function void mem_write_line(bit [57:0] line, bit [511:0] data, bit [63:0] strobe);
      if (side == 0) g_side[0].u_mem.store.write_line(line, data, strobe);
      else g_side[1].u_mem.store.write_line(line, data, strobe);
    endfunction

    virtual function bit [511:0] mem_read_line(bit [57:0] line);
      if (side == 0) return g_side[0].u_mem.store.read_line(line);
      return g_side[1].u_mem.store.read_line(line);
    endfunction

    virtual function int unsigned landed_cycle(longint unsigned address);
      if (side == 0) return g_side[0].u_mem.landed_cycle(address);
      return g_side[1].u_mem.landed_cycle(address);
    endfunction

    virtual function int fence_add(longint unsigned address, longint unsigned length,
                                   int unsigned since_cycle);
      if (side == 0) return g_side[0].u_mem.fence_add(address, length, since_cycle);
      return g_side[1].u_mem.fence_add(address, length, since_cycle);
    endfunction

    virtual function void fence_remove(int handle);
      if (side == 0) g_side[0].u_mem.fence_remove(handle);
      else g_side[1].u_mem.fence_remove(handle);
    endfunction

    virtual function rcz_tb_host_memory memory();
      if (side == 0) return g_side[0].u_mem.store;
      return g_side[1].u_mem.store;
    endfunction

    virtual function int unsigned cycle();
      return tb_top.cycle;
    endfunction

    virtual task wait_cycles(int unsigned count);
      repeat (count) @(posedge clk);
    endtask
  endclass

  class tb_env extends rcz_tb_env;
    tb_port ports[2];

    function new();
      model = new();
      model.num_qp = NUM_QP;
      num_qp = NUM_QP;
      pmtu_max = PMTU_MAX;
      wqe_inflight = WQE_INFLIGHT;
      for (int side = 0; side < 2; side++) begin
        ports[side] = new(side);
        sw[side] = new(side, side == 0 ? "A" : "B", ports[side], model);
      end
    endfunction

    virtual function int unsigned cycle();
      return tb_top.cycle;
    endfunction

    virtual task wait_cycles(int unsigned count);
      repeat (count) @(posedge clk);
    endtask

    virtual function void set_timeout(int unsigned cycles);
      timeout_cycles = cycles;
    endfunction

    virtual function int link_rule(int direction, link_action_e action, int opcode, int dqpn,
                                   int psn, int nth, int syndrome_class);
      if (direction == 0)
        return u_link.a_to_b.add_rule(action, opcode, dqpn, psn, nth, syndrome_class);
      return u_link.b_to_a.add_rule(action, opcode, dqpn, psn, nth, syndrome_class);
    endfunction

    virtual function int link_rule_fired(int direction, int handle);
      if (direction == 0) return u_link.a_to_b.rule_fired(handle);
      return u_link.b_to_a.rule_fired(handle);
    endfunction

    virtual function void link_faults(int direction, int unsigned drop, int unsigned duplicate,
                                      int unsigned delay, int unsigned corrupt);
      if (direction == 0) u_link.a_to_b.set_faults(drop, duplicate, delay, corrupt);
      else u_link.b_to_a.set_faults(drop, duplicate, delay, corrupt);
    endfunction

    virtual function void link_latency(int unsigned cycles);
      u_link.set_latency(cycles);
    endfunction

    virtual function int unsigned link_count(int direction, link_action_e action, int opcode,
                                             int dqpn, int psn);
      if (direction == 0) return u_link.a_to_b.count_logged(action, opcode, dqpn, psn);
      return u_link.b_to_a.count_logged(action, opcode, dqpn, psn);
    endfunction

    virtual function bit link_idle();
      return u_link.idle();
    endfunction

    virtual function int link_hold_rule(int direction, int opcode, int dqpn, int psn, int nth,
                                        int syndrome_class);
      if (direction == 0) return u_link.a_to_b.add_hold_rule(opcode, dqpn, psn, nth, syndrome_class);
      return u_link.b_to_a.add_hold_rule(opcode, dqpn, psn, nth, syndrome_class);
    endfunction

    virtual function void link_release(int direction, int handle, bit discard);
      if (direction == 0) u_link.a_to_b.release_rule(handle, discard);
      else u_link.b_to_a.release_rule(handle, discard);
    endfunction

    virtual function void link_queue_limit(int direction, int unsigned frames);
      if (direction == 0) u_link.a_to_b.set_queue_limit(frames);
      else u_link.b_to_a.set_queue_limit(frames);
    endfunction

    virtual function void tx_ready_gap(int side, int unsigned permille);
      if (side == 0) u_link.a_to_b.set_tx_ready_gap(permille);
      else u_link.b_to_a.set_tx_ready_gap(permille);
    endfunction

    virtual function void rx_valid_gap(int side, int unsigned permille);
      if (side == 0) g_side[0].u_rx_mux.set_gap(permille);
      else g_side[1].u_rx_mux.set_gap(permille);
    endfunction

    virtual function void exc_ready_gap(int side, int unsigned permille);
      exc_gap[side] = permille;
      if (side == 0) g_side[0].u_exc.set_ready_gap(permille);
      else g_side[1].u_exc.set_ready_gap(permille);
    endfunction

    virtual function void mem_fixed(int side, int unsigned read_latency,
                                    int unsigned write_latency);
      if (side == 0) g_side[0].u_mem.configure_fixed(read_latency, write_latency);
      else g_side[1].u_mem.configure_fixed(read_latency, write_latency);
    endfunction

    virtual function void mem_random(int side, int unsigned ready_gap, int unsigned valid_gap,
                                     int unsigned latency_min, int unsigned latency_max);
      if (side == 0)
        g_side[0].u_mem.configure_random(ready_gap, valid_gap, latency_min, latency_max);
      else g_side[1].u_mem.configure_random(ready_gap, valid_gap, latency_min, latency_max);
    endfunction

    // Ready gaps on the write address and data channels; 1000 stalls them
    virtual function void mem_write_gap(int side, int unsigned permille);
      if (side == 0) begin
        g_side[0].u_mem.fixed_mode = 1'b0;
        g_side[0].u_mem.aw_ready_gap_permille = permille;
        g_side[0].u_mem.w_ready_gap_permille = permille;
      end else begin
        g_side[1].u_mem.fixed_mode = 1'b0;
        g_side[1].u_mem.aw_ready_gap_permille = permille;
        g_side[1].u_mem.w_ready_gap_permille = permille;
      end
    endfunction

    // AWREADY low while enable is set, leaving every other knob as it is
    virtual function void mem_aw_hold(int side, bit enable);
      if (side == 0) g_side[0].u_mem.set_aw_hold(enable);
      else g_side[1].u_mem.set_aw_hold(enable);
    endfunction

    // BVALID low while enable is set; a response already shown stays until taken
    virtual function void mem_b_hold(int side, bit enable);
      if (side == 0) g_side[0].u_mem.set_b_hold(enable);
      else g_side[1].u_mem.set_b_hold(enable);
    endfunction

    // ARREADY low while enable is set, leaving every other knob as it is
    virtual function void mem_ar_hold(int side, bit enable);
      if (side == 0) g_side[0].u_mem.set_ar_hold(enable);
      else g_side[1].u_mem.set_ar_hold(enable);
    endfunction

    virtual function int unsigned port_waits(int side, port_wait_e what);
      if (what == WAIT_TX) return side == 0 ? u_link.a_to_b.tx_stall_cycles :
          u_link.b_to_a.tx_stall_cycles;
      if (side == 0) begin
        case (what)
          WAIT_AR: return g_side[0].u_mem.ar_stall_cycles;
          WAIT_AW: return g_side[0].u_mem.aw_stall_cycles;
          WAIT_W: return g_side[0].u_mem.w_stall_cycles;
          WAIT_R: return g_side[0].u_mem.reads_outstanding;
          default: return g_side[0].u_mem.write_response_queue.size();
        endcase
      end
      case (what)
        WAIT_AR: return g_side[1].u_mem.ar_stall_cycles;
        WAIT_AW: return g_side[1].u_mem.aw_stall_cycles;
        WAIT_W: return g_side[1].u_mem.w_stall_cycles;
        WAIT_R: return g_side[1].u_mem.reads_outstanding;
        default: return g_side[1].u_mem.write_response_queue.size();
      endcase
    endfunction

    virtual function int mem_arm_error(int side, bit is_write, longint unsigned address,
                                       longint unsigned length, bit [1:0] resp);
      if (side == 0) return g_side[0].u_mem.arm_error(is_write, address, length, resp);
      return g_side[1].u_mem.arm_error(is_write, address, length, resp);
    endfunction

    virtual function int mem_arm_read_beats(int side, longint unsigned address,
                                            longint unsigned length, bit [1:0] resp);
      if (side == 0) return g_side[0].u_mem.arm_read_beats(address, length, resp);
      return g_side[1].u_mem.arm_read_beats(address, length, resp);
    endfunction

    virtual function bit mem_error_fired(int side, int handle);
      if (side == 0) return g_side[0].u_mem.error_fired(handle);
      return g_side[1].u_mem.error_fired(handle);
    endfunction

    virtual function void mem_read_interleave(int side, bit enable);
      if (side == 0) g_side[0].u_mem.set_read_interleave(enable);
      else g_side[1].u_mem.set_read_interleave(enable);
    endfunction

    virtual function void mem_read_rate(int side, int unsigned permille);
      if (side == 0) g_side[0].u_mem.set_read_rate(permille);
      else g_side[1].u_mem.set_read_rate(permille);
    endfunction

    virtual function int mem_arm_read_hold(int side, longint unsigned address, int unsigned nth,
                                           int unsigned cycles);
      if (side == 0) return g_side[0].u_mem.arm_read_hold(address, nth, cycles);
      return g_side[1].u_mem.arm_read_hold(address, nth, cycles);
    endfunction

    virtual function int unsigned mem_read_hold_fired(int side, int handle);
      if (side == 0) return g_side[0].u_mem.read_hold_fired(handle);
      return g_side[1].u_mem.read_hold_fired(handle);
    endfunction

    // Read beats of one line, recorded from the watch on; nth counts from 1
    virtual function void mem_watch_read(int side, longint unsigned address);
      if (side == 0) g_side[0].u_mem.watch_read(address);
      else g_side[1].u_mem.watch_read(address);
    endfunction

    virtual function int unsigned mem_read_cycle(int side, longint unsigned address,
                                                 int unsigned nth);
      if (side == 0) return g_side[0].u_mem.watched_read_cycle(address, nth);
      return g_side[1].u_mem.watched_read_cycle(address, nth);
    endfunction

    virtual function void axil_delay(int side, int unsigned cycles);
      if (side == 0) g_side[0].u_axil.set_max_delay(cycles);
      else g_side[1].u_axil.set_max_delay(cycles);
    endfunction

    virtual task axil_access(int side, bit is_write, bit [15:0] address, bit [31:0] data,
                             output bit [31:0] read_data, output bit [1:0] resp);
      if (side == 0) g_side[0].u_axil.access(is_write, address, data, 4'hf, read_data, resp);
      else g_side[1].u_axil.access(is_write, address, data, 4'hf, read_data, resp);
    endtask

    virtual function int unsigned exc_received(int side);
      if (side == 0) return g_side[0].u_exc.frames_received;
      return g_side[1].u_exc.frames_received;
    endfunction

    virtual function void inject(int side, byte_q_t bytes, bit bad);
      if (side == 0) g_side[0].u_inject.send(bytes, {3'd0, bad}, 2'b00);
      else g_side[1].u_inject.send(bytes, {3'd0, bad}, 2'b00);
    endfunction

    virtual function bit inject_idle(int side);
      if (side == 0) return g_side[0].u_inject.idle();
      return g_side[1].u_inject.idle();
    endfunction

    virtual function frame_q_t tx_log(int side);
      if (side == 0) return g_side[0].u_tx_monitor.frame_log;
      return g_side[1].u_tx_monitor.frame_log;
    endfunction

    virtual function frame_q_t rx_log(int side);
      if (side == 0) return g_side[0].u_rx_monitor.frame_log;
      return g_side[1].u_rx_monitor.frame_log;
    endfunction

    virtual function int unsigned tx_frames(int side);
      if (side == 0) return g_side[0].u_tx_monitor.frames;
      return g_side[1].u_tx_monitor.frames;
    endfunction

    virtual function int unsigned rx_frames(int side);
      if (side == 0) return g_side[0].u_rx_monitor.frames;
      return g_side[1].u_rx_monitor.frames;
    endfunction

    virtual function void keep_logs(bit enable);
      g_side[0].u_tx_monitor.keep_log = enable;
      g_side[1].u_tx_monitor.keep_log = enable;
      g_side[0].u_rx_monitor.keep_log = enable;
      g_side[1].u_rx_monitor.keep_log = enable;
      u_link.a_to_b.keep_log = enable;
      u_link.b_to_a.keep_log = enable;
    endfunction

    // Hold one engine in reset and release it; software and model forget that engine
    virtual task reset_engine(int side, int unsigned hold);
      if (hold < 2) hold = 2;
      reset_request[side] = hold;
      @(posedge clk);
      while (reset_request[side] != 0 || reset_count[side] != 0) @(posedge clk);
      model.engine_reset(side);
      sw[side].reset_state();
    endtask

    virtual function int unsigned reset_release_cycle(int side);
      return release_cycle[side];
    endfunction

    virtual function int unsigned rx_ready_first_cycle(int side);
      return rx_ready_cycle[side];
    endfunction

    virtual function int unsigned host_valid_cycles_since(int side, int unsigned from_cycle);
      return host_valid_cycle[side] >= from_cycle ? host_valid_cycle[side] : 0;
    endfunction

    virtual function bit irq(int side);
      return irq_out[side] === 1'b1;
    endfunction

    virtual function first_cycle_t first_cycle_ports(int side);
      return first_ports[side];
    endfunction

    virtual task capture_check(output bit ok);
      string script;
      int status;
      u_pcap.close();
      ok = 1'b0;
      if (!$value$plusargs("pcap_check=%s", script)) begin
        tb_fail("no +pcap_check=SCRIPT given, so the capture check cannot run");
        return;
      end
      tb_note($sformatf(
              "capture: %0d frames in tb_top.pcap, %0d exempt",
              u_pcap.frames_written,
              u_pcap.frames_exempt
              ));
      status = $system({"python3 ", script, " tb_top.pcap"});
      ok = status == 0;
      if (!ok) tb_fail($sformatf("capture check failed with status %0d", status));
    endtask

    // Release both engines and bring up their software
    virtual task start();
      fork
        reset_engine(0, 8);
        reset_engine(1, 8);
      join
      fork
        sw[0].init(48'h02_00_00_00_00_0a, 32'h0a_00_00_0a, NUM_QP, PMTU_MAX, WQE_INFLIGHT);
        sw[1].init(48'h02_00_00_00_00_0b, 32'h0a_00_00_0b, NUM_QP, PMTU_MAX, WQE_INFLIGHT);
      join
    endtask
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  // Reset sequencer, the only driver of the reset signals
  always @(posedge clk) begin
    cycle++;
    for (int side = 0; side < 2; side++) begin
      if (reset_request[side] != 0) begin
        rst_n[side] <= 1'b0;
        model_rst_n[side] <= 1'b0;
        reset_count[side]   = reset_request[side];
        reset_request[side] = 0;
      end else if (reset_count[side] != 0) begin
        reset_count[side]--;
        if (reset_count[side] == 1) model_rst_n[side] <= 1'b1;
        if (reset_count[side] == 0) begin
          rst_n[side] <= 1'b1;
          release_cycle[side] = cycle + 1;
        end
      end
    end
  end

  tb_env env;
  rcz_tb_test test;

  // Feed every frame at the engine ports and every host read error to the model; logs keep
  // only the decoded headers
  rcz_tb_frame fed;

  always @(posedge clk) begin
    if (env != null) begin
      // Read errors first, so that a frame they cut finds them
      while (g_side[0].u_mem.read_errors.size() > 0)
      env.model.host_read_error(0, g_side[0].u_mem.read_errors.pop_front());
      while (g_side[1].u_mem.read_errors.size() > 0)
      env.model.host_read_error(1, g_side[1].u_mem.read_errors.pop_front());
      while (g_side[0].u_tx_monitor.pending.size() > 0) begin
        fed = g_side[0].u_tx_monitor.pending.pop_front();
        env.model.observe_tx(0, fed);
        fed.bytes.delete();
      end
      while (g_side[1].u_tx_monitor.pending.size() > 0) begin
        fed = g_side[1].u_tx_monitor.pending.pop_front();
        env.model.observe_tx(1, fed);
        fed.bytes.delete();
      end
      while (g_side[0].u_rx_monitor.pending.size() > 0) begin
        fed = g_side[0].u_rx_monitor.pending.pop_front();
        if (!env.model.observe_rx(0, fed)) fed.bytes.delete();
      end
      while (g_side[1].u_rx_monitor.pending.size() > 0) begin
        fed = g_side[1].u_rx_monitor.pending.pop_front();
        if (!env.model.observe_rx(1, fed)) fed.bytes.delete();
      end
      while (g_side[0].u_exc.count() > 0)
      env.model.observe_exception(0, g_side[0].u_exc.pop(), exc_gap[0] != 0);
      while (g_side[1].u_exc.count() > 0)
      env.model.observe_exception(1, g_side[1].u_exc.pop(), exc_gap[1] != 0);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle == timeout_cycles) begin
      tb_fail($sformatf("watchdog: test did not end within %0d cycles", timeout_cycles));
      if (env != null) begin
        tb_note($sformatf("pending completions A:%s", env.model.pending_text(0)));
        tb_note($sformatf("pending completions B:%s", env.model.pending_text(1)));
      end
      if (test != null) test.report_hang();
      tb_finish(test == null ? "tb_top" : test.name);
    end
  end

  // Run the test named by +test=NAME
  initial begin
    string name;
    env = new();
    if (!$value$plusargs("test=%s", name)) begin
      tb_fail("no test named; run with +test=NAME");
      tb_finish("tb_top");
    end
    test = create_test(name);
    if (test == null) begin
      tb_fail($sformatf("unknown test '%s'", name));
      tb_finish(name);
    end
    env.test_name = name;
    test.env = env;
    tb_note(
        $sformatf(
        "test %s: NUM_QP %0d, PMTU_MAX %0d, WQE_INFLIGHT %0d", name, NUM_QP, PMTU_MAX, WQE_INFLIGHT
        ));
    test.startup();
    test.run();
    test.finish();
  end

  /* verilator lint_on BLKSEQ */

endmodule
