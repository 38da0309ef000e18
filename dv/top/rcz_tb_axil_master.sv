// AXI4-Lite master for register access

module rcz_tb_axil_master #(
    parameter string NAME = "axil"
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        m_axil_awvalid,
    input  logic        m_axil_awready,
    output logic [15:0] m_axil_awaddr,
    output logic [ 2:0] m_axil_awprot,
    output logic        m_axil_wvalid,
    input  logic        m_axil_wready,
    output logic [31:0] m_axil_wdata,
    output logic [ 3:0] m_axil_wstrb,
    input  logic        m_axil_bvalid,
    output logic        m_axil_bready,
    input  logic [ 1:0] m_axil_bresp,
    output logic        m_axil_arvalid,
    input  logic        m_axil_arready,
    output logic [15:0] m_axil_araddr,
    output logic [ 2:0] m_axil_arprot,
    input  logic        m_axil_rvalid,
    output logic        m_axil_rready,
    input  logic [31:0] m_axil_rdata,
    input  logic [ 1:0] m_axil_rresp
);

  import rcz_tb_pkg::*;

  // Model state is updated in program order within an edge; only ports are assigned nonblocking
  /* verilator lint_off BLKSEQ */

  typedef enum int {
    IDLE,
    WRITE_ADDRESS_DATA,
    WRITE_RESPONSE,
    READ_ADDRESS,
    READ_DATA
  } phase_e;

  // Knobs
  int unsigned max_delay = 3;
  int unsigned timeout_cycles = 20000;
  bit verbose;

  int unsigned cycle;
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned error_responses;

  rcz_tb_rand rng;
  bit busy;

  // The request in progress, driven by the channel process alone
  phase_e phase;
  bit request_pending;
  bit request_is_write;
  bit [15:0] request_address;
  bit [31:0] request_data;
  bit [3:0] request_strobe;
  bit request_done;
  bit [31:0] result_data;
  bit [1:0] result_resp;
  int unsigned aw_delay;
  int unsigned w_delay;
  int unsigned response_delay;
  bit aw_done;
  bit w_done;
  int unsigned waited;

  initial begin
    rng = new(instance_seed(NAME));
    verbose = verbose_default();
    m_axil_awvalid = 1'b0;
    m_axil_awaddr = '0;
    m_axil_awprot = '0;
    m_axil_wvalid = 1'b0;
    m_axil_wdata = '0;
    m_axil_wstrb = '0;
    m_axil_bready = 1'b0;
    m_axil_arvalid = 1'b0;
    m_axil_araddr = '0;
    m_axil_arprot = '0;
    m_axil_rready = 1'b0;
  end

  // Zero means every channel starts at once
  function automatic void set_max_delay(int unsigned cycles);
    max_delay = cycles;
  endfunction

  function automatic void set_verbose(bit enable);
    verbose = enable;
  endfunction

  // Hand one access to the channel process and wait for it
  task automatic access (input bit is_write, input bit [15:0] address, input bit [31:0] data,
                         input bit [3:0] strobe, output bit [31:0] read_data,
                         output bit [1:0] resp);
    while (busy) @(posedge clk);
    busy = 1'b1;
    request_is_write = is_write;
    request_address = address;
    request_data = data;
    request_strobe = strobe;
    request_done = 1'b0;
    request_pending = 1'b1;
    while (!request_done) @(posedge clk);
    read_data = result_data;
    resp = result_resp;
    if (resp != AXI_RESP_OKAY) error_responses++;
    if (verbose)
      tb_note($sformatf(
              "%s: %s 0x%04h = 0x%08h resp %0d",
              NAME,
              is_write ? "write" : "read",
              address,
              is_write ? data : read_data,
              resp
              ));
    busy = 1'b0;
  endtask

  task automatic write32_strobe(input bit [15:0] address, input bit [31:0] data,
                                input bit [3:0] strobe, output bit [1:0] resp);
    bit [31:0] unused_data;
    access (1'b1, address, data, strobe, unused_data, resp);
    writes_done++;
  endtask

  task automatic write32(input bit [15:0] address, input bit [31:0] data, output bit [1:0] resp);
    write32_strobe(address, data, 4'hf, resp);
  endtask

  task automatic read32(input bit [15:0] address, output bit [31:0] data, output bit [1:0] resp);
    access (1'b0, address, 32'd0, 4'd0, data, resp);
    if ($isunknown(data)) tb_fail($sformatf("%s: read 0x%04h returned X", NAME, address));
    reads_done++;
  endtask

  // Write that must succeed
  task automatic write32_ok(input bit [15:0] address, input bit [31:0] data);
    bit [1:0] resp;
    write32(address, data, resp);
    if (resp != AXI_RESP_OKAY)
      tb_fail($sformatf("%s: write 0x%04h = 0x%08h got resp %0d", NAME, address, data, resp));
  endtask

  // Read that must succeed
  task automatic read32_ok(input bit [15:0] address, output bit [31:0] data);
    bit [1:0] resp;
    read32(address, data, resp);
    if (resp != AXI_RESP_OKAY)
      tb_fail($sformatf("%s: read 0x%04h got resp %0d", NAME, address, resp));
  endtask

  function automatic void finish(bit [31:0] data, bit [1:0] resp);
    result_data = data;
    result_resp = resp;
    request_done = 1'b1;
    phase = IDLE;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      m_axil_awvalid <= 1'b0;
      m_axil_wvalid  <= 1'b0;
      m_axil_bready  <= 1'b0;
      m_axil_arvalid <= 1'b0;
      m_axil_rready  <= 1'b0;
      if (phase != IDLE) begin
        tb_fail($sformatf("%s: access to 0x%04h cut by reset", NAME, request_address));
        finish(32'd0, AXI_RESP_SLVERR);
      end
    end else begin
      waited++;
      case (phase)
        IDLE: begin
          if (request_pending) begin
            request_pending = 1'b0;
            waited = 0;
            aw_done = 1'b0;
            w_done = 1'b0;
            aw_delay = rng.below(max_delay + 1);
            w_delay = rng.below(max_delay + 1);
            response_delay = rng.below(max_delay + 1);
            phase = request_is_write ? WRITE_ADDRESS_DATA : READ_ADDRESS;
          end
        end

        // Address and data go out independently, in either order
        WRITE_ADDRESS_DATA: begin
          if (m_axil_awvalid && m_axil_awready === 1'b1) aw_done = 1'b1;
          if (m_axil_wvalid && m_axil_wready === 1'b1) w_done = 1'b1;
          if (aw_delay > 0) aw_delay--;
          if (w_delay > 0) w_delay--;
          if (aw_done && w_done) phase = WRITE_RESPONSE;
        end

        WRITE_RESPONSE: begin
          if (m_axil_bready && m_axil_bvalid === 1'b1) finish(32'd0, m_axil_bresp);
          else if (response_delay > 0) response_delay--;
        end

        READ_ADDRESS: begin
          if (m_axil_arvalid && m_axil_arready === 1'b1) phase = READ_DATA;
          else if (aw_delay > 0) aw_delay--;
        end

        READ_DATA: begin
          if (m_axil_rready && m_axil_rvalid === 1'b1) finish(m_axil_rdata, m_axil_rresp);
          else if (response_delay > 0) response_delay--;
        end

        default: phase = IDLE;
      endcase
      if (phase != IDLE && waited > timeout_cycles) begin
        tb_fail($sformatf("%s: access to 0x%04h timed out", NAME, request_address));
        finish(32'd0, AXI_RESP_SLVERR);
      end

      // Drive the channels for the next cycle
      m_axil_awvalid <= phase == WRITE_ADDRESS_DATA && !aw_done && aw_delay == 0;
      m_axil_awaddr  <= request_address;
      m_axil_awprot  <= 3'b000;
      m_axil_wvalid  <= phase == WRITE_ADDRESS_DATA && !w_done && w_delay == 0;
      m_axil_wdata   <= request_data;
      m_axil_wstrb   <= request_strobe;
      m_axil_bready  <= phase == WRITE_RESPONSE && response_delay == 0;
      m_axil_arvalid <= phase == READ_ADDRESS && aw_delay == 0;
      m_axil_araddr  <= request_address;
      m_axil_arprot  <= 3'b000;
      m_axil_rready  <= phase == READ_DATA && response_delay == 0;
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
