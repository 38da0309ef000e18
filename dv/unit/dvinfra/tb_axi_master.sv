// Small AXI4 master that drives the memory model

module tb_axi_master (
    input  logic         clk,
    input  logic         rst_n,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  3:0] m_axi_awid,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    output logic [511:0] m_axi_wdata,
    output logic [ 63:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    output logic [ 63:0] m_axi_araddr,
    output logic [  3:0] m_axi_arid,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    input  logic [511:0] m_axi_rdata,
    input  logic [  3:0] m_axi_rid,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast
);

  import rcz_tb_pkg::*;

  // Model state is updated in program order within an edge; only ports are assigned nonblocking
  /* verilator lint_off BLKSEQ */

  typedef struct {
    int handle;
    bit [3:0] id;
    bit [63:0] address;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    int glitch_cycles;
    bit glitch_change;
  } address_request_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0] strobe;
    bit last;
  } write_beat_t;

  // Knobs, gaps in parts per thousand
  int unsigned ar_gap_permille = 300;
  int unsigned aw_gap_permille = 300;
  int unsigned wvalid_gap_permille = 150;
  int unsigned rready_gap_permille = 150;
  int unsigned bready_gap_permille = 300;

  // Observations
  int unsigned cycle;
  int unsigned ar_stall_cycles;
  int unsigned aw_stall_cycles;
  int unsigned w_stall_cycles;
  int unsigned r_gap_cycles;
  int unsigned r_interleaves;
  int unsigned last_w_cycle;
  int unsigned last_b_cycle;
  int completion_order[$];

  // One record per read; beats go to the oldest open read of their ID
  rcz_tb_axi_burst reads[$];
  int unsigned read_ar_cycle[$];
  int unsigned read_beat_cycles[$][$];
  bit read_issued[$];
  bit read_done[$];
  int open_reads[16][$];
  int last_r_id = -1;
  bit last_r_open;

  // Requests for the channel driver, which alone drives the outputs
  address_request_t ar_queue[$];
  address_request_t aw_queue[$];
  write_beat_t w_queue[$];
  bit ar_force;
  bit ar_presenting;
  address_request_t ar_current;
  bit write_done;
  bit [1:0] write_resp;
  bit [3:0] write_bid;

  rcz_tb_rand rng;
  bit verbose;
  bit write_busy;

  initial begin
    rng = new(instance_seed("tb_axi_master"));
    verbose = verbose_default();
    m_axi_awvalid = 1'b0;
    m_axi_awaddr = '0;
    m_axi_awid = '0;
    m_axi_awlen = '0;
    m_axi_awsize = '0;
    m_axi_awburst = '0;
    m_axi_awcache = '0;
    m_axi_awprot = '0;
    m_axi_wvalid = 1'b0;
    m_axi_wdata = '0;
    m_axi_wstrb = '0;
    m_axi_wlast = 1'b0;
    m_axi_bready = 1'b0;
    m_axi_arvalid = 1'b0;
    m_axi_araddr = '0;
    m_axi_arid = '0;
    m_axi_arlen = '0;
    m_axi_arsize = '0;
    m_axi_arburst = '0;
    m_axi_arcache = '0;
    m_axi_arprot = '0;
    m_axi_rready = 1'b0;
  end

  // Zero gaps on every channel
  function automatic void set_no_gaps();
    ar_gap_permille = 0;
    aw_gap_permille = 0;
    wvalid_gap_permille = 0;
    rready_gap_permille = 0;
    bready_gap_permille = 0;
  endfunction

  function automatic void set_default_gaps();
    ar_gap_permille = 300;
    aw_gap_permille = 300;
    wvalid_gap_permille = 150;
    rready_gap_permille = 150;
    bready_gap_permille = 300;
  endfunction

  // Queue a read and return once its address is taken
  task automatic read_issue(input bit [3:0] id, input longint unsigned address, input bit [7:0] len,
                            input bit [2:0] size, input bit [1:0] burst, output int handle);
    rcz_tb_axi_burst record = new();
    address_request_t request;
    int unsigned no_beats[$];
    record.id = id;
    record.address = address;
    record.len = len;
    record.size = size;
    record.burst = burst;
    handle = reads.size();
    reads.push_back(record);
    read_ar_cycle.push_back(0);
    read_beat_cycles.push_back(no_beats);
    read_issued.push_back(1'b0);
    read_done.push_back(1'b0);
    open_reads[id].push_back(handle);
    request = '{handle, id, address, len, size, burst, 0, 1'b0};
    ar_queue.push_back(request);
    while (!read_issued[handle]) @(posedge clk);
  endtask

  task automatic read_wait(input int handle);
    while (!read_done[handle]) @(posedge clk);
  endtask

  // Hold ARVALID two cycles without a handshake, then drop it or change the address first
  task automatic ar_glitch(input longint unsigned address, input bit change_address);
    address_request_t request = '{-1, 4'd0, address, 8'd0, 3'd6, AXI_BURST_INCR, 2, change_address};
    ar_queue.push_back(request);
    while (ar_queue.size() > 0 || ar_presenting) @(posedge clk);
  endtask

  task automatic set_arvalid(input bit value);
    ar_force = value;
  endtask

  // One write burst; last_beat below 0 sends no WLAST
  task automatic write_burst(input bit [3:0] id, input longint unsigned address,
                             input bit [7:0] len, input bit [2:0] size, input bit [1:0] burst,
                             input bit [511:0] data[$], input bit [63:0] strobe[$],
                             input int last_beat, output bit [1:0] resp);
    int unsigned waited = 0;
    address_request_t request = '{-1, id, address, len, size, burst, 0, 1'b0};
    while (write_busy) @(posedge clk);
    write_busy = 1'b1;
    write_done = 1'b0;
    aw_queue.push_back(request);
    foreach (data[beat]) w_queue.push_back('{data[beat], strobe[beat], beat == last_beat});
    while (!write_done && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    resp = write_resp;
    if (!write_done) tb_fail("write response timed out");
    else if (write_bid != id) tb_fail($sformatf("BID %0d for a write on ID %0d", write_bid, id));
    write_busy = 1'b0;
  endtask

  function automatic void take_read_beat();
    int handle;
    if (open_reads[m_axi_rid].size() == 0) begin
      tb_fail($sformatf("R beat on ID %0d with no read open", m_axi_rid));
      return;
    end
    handle = open_reads[m_axi_rid][0];
    if (verbose)
      tb_note($sformatf(
              "master: R id %0d resp %0d last %0d for read %0d",
              m_axi_rid,
              m_axi_rresp,
              m_axi_rlast,
              handle
              ));
    if (last_r_open && last_r_id != int'(m_axi_rid)) r_interleaves++;
    reads[handle].data.push_back(m_axi_rdata);
    reads[handle].strobe.push_back({62'd0, m_axi_rresp});
    read_beat_cycles[handle].push_back(cycle);
    if (m_axi_rlast !== (reads[handle].data.size() == int'(reads[handle].len) + 1))
      tb_fail($sformatf(
              "RLAST %b on beat %0d of a read with len %0d",
              m_axi_rlast,
              reads[handle].data.size() - 1,
              reads[handle].len
              ));
    last_r_id   = int'(m_axi_rid);
    last_r_open = !m_axi_rlast;
    if (m_axi_rlast) begin
      void'(open_reads[m_axi_rid].pop_front());
      read_done[handle] = 1'b1;
      completion_order.push_back(handle);
    end
  endfunction

  // Drive every channel from one process, one edge at a time
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      m_axi_arvalid <= ar_force;
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b0;
      m_axi_bready  <= 1'b0;
      m_axi_rready  <= 1'b0;
      ar_presenting = 1'b0;
    end else begin
      if (m_axi_arvalid && !m_axi_arready) ar_stall_cycles++;
      if (m_axi_awvalid && !m_axi_awready) aw_stall_cycles++;
      if (m_axi_wvalid && !m_axi_wready) w_stall_cycles++;
      if (last_r_open && m_axi_rvalid !== 1'b1) r_gap_cycles++;

      // Read address
      if (ar_presenting && ar_current.glitch_cycles == 0 && m_axi_arready === 1'b1) begin
        read_ar_cycle[ar_current.handle] = cycle;
        read_issued[ar_current.handle]   = 1'b1;
        if (verbose)
          tb_note($sformatf(
                  "master: read %0d id %0d addr 0x%0h len %0d",
                  ar_current.handle,
                  ar_current.id,
                  ar_current.address,
                  ar_current.len
                  ));
        ar_presenting = 1'b0;
      end else if (ar_presenting && ar_current.glitch_cycles > 0) begin
        ar_current.glitch_cycles--;
        if (ar_current.glitch_cycles == 0 && ar_current.glitch_change) begin
          ar_current.address += 64;
          ar_current.glitch_cycles = 1;
          ar_current.glitch_change = 1'b0;
        end else if (ar_current.glitch_cycles == 0) begin
          ar_presenting = 1'b0;
        end
      end
      if (!ar_presenting && ar_queue.size() > 0 && !rng.permille(ar_gap_permille)) begin
        ar_current = ar_queue.pop_front();
        ar_presenting = 1'b1;
      end
      m_axi_arvalid <= ar_presenting || ar_force;
      m_axi_araddr <= ar_current.address;
      m_axi_arid <= ar_current.id;
      m_axi_arlen <= ar_current.len;
      m_axi_arsize <= ar_current.size;
      m_axi_arburst <= ar_current.burst;

      // Write address
      if (m_axi_awvalid && m_axi_awready === 1'b1) void'(aw_queue.pop_front());
      if (aw_queue.size() > 0 && (m_axi_awvalid || !rng.permille(aw_gap_permille))) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr <= aw_queue[0].address;
        m_axi_awid <= aw_queue[0].id;
        m_axi_awlen <= aw_queue[0].len;
        m_axi_awsize <= aw_queue[0].size;
        m_axi_awburst <= aw_queue[0].burst;
      end else begin
        m_axi_awvalid <= 1'b0;
      end

      // Write data
      if (m_axi_wvalid && m_axi_wready === 1'b1) begin
        if (m_axi_wlast) last_w_cycle = cycle;
        void'(w_queue.pop_front());
      end
      if (w_queue.size() > 0 && ((m_axi_wvalid && m_axi_wready !== 1'b1) || !rng.permille(
              wvalid_gap_permille
          ))) begin
        m_axi_wvalid <= 1'b1;
        m_axi_wdata  <= w_queue[0].data;
        m_axi_wstrb  <= w_queue[0].strobe;
        m_axi_wlast  <= w_queue[0].last;
      end else begin
        m_axi_wvalid <= 1'b0;
        m_axi_wlast  <= 1'b0;
      end

      // Write response
      if (m_axi_bvalid === 1'b1 && m_axi_bready) begin
        last_b_cycle = cycle;
        write_resp = m_axi_bresp;
        write_bid = m_axi_bid;
        write_done = 1'b1;
      end
      m_axi_bready <= !rng.permille(bready_gap_permille);

      // Read data
      if (m_axi_rvalid === 1'b1 && m_axi_rready) take_read_beat();
      m_axi_rready <= !rng.permille(rready_gap_permille);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
