// Register slave that answers the AXI4-Lite master

module tb_axil_slave (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp
);

  import rcz_tb_pkg::*;

  // Model state is updated in program order within an edge; only ports are assigned nonblocking
  /* verilator lint_off BLKSEQ */

  // Registers below this address answer OKAY, the rest SLVERR
  localparam int unsigned REGISTER_SPACE = 256;

  bit [31:0] registers[REGISTER_SPACE/4];
  int unsigned cycle;
  int unsigned address_first;
  int unsigned data_first;
  int unsigned same_cycle;
  int unsigned illegal_prot;

  rcz_tb_rand rng;
  bit have_address;
  bit have_data;
  int unsigned address_cycle;
  int unsigned data_cycle;
  bit [15:0] write_address;
  bit [31:0] write_data;
  bit [3:0] write_strobe;
  int unsigned response_delay;
  bit read_pending;
  bit [15:0] read_address;

  initial begin
    rng = new(instance_seed("tb_axil_slave"));
    s_axil_awready = 1'b0;
    s_axil_wready = 1'b0;
    s_axil_bvalid = 1'b0;
    s_axil_bresp = '0;
    s_axil_arready = 1'b0;
    s_axil_rvalid = 1'b0;
    s_axil_rdata = '0;
    s_axil_rresp = '0;
  end

  function automatic bit [1:0] response(bit [15:0] address);
    return 32'(address) < REGISTER_SPACE ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      have_address = 1'b0;
      have_data = 1'b0;
      read_pending = 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_bvalid  <= 1'b0;
      s_axil_arready <= 1'b0;
      s_axil_rvalid  <= 1'b0;
    end else begin

      // Take address and data in whatever order they come
      if (s_axil_awvalid && s_axil_awready) begin
        have_address  = 1'b1;
        address_cycle = cycle;
        write_address = s_axil_awaddr;
        if (s_axil_awprot != 3'b000) illegal_prot++;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        have_data = 1'b1;
        data_cycle = cycle;
        write_data = s_axil_wdata;
        write_strobe = s_axil_wstrb;
      end

      // Answer once both halves are in
      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end else if (have_address && have_data && !s_axil_bvalid) begin
        if (response_delay > 0) response_delay--;
        else begin
          if (address_cycle < data_cycle) address_first++;
          else if (data_cycle < address_cycle) data_first++;
          else same_cycle++;
          if (response(write_address) == AXI_RESP_OKAY)
            for (int i = 0; i < 4; i++)
            if (write_strobe[i]) registers[write_address/4][8*i+:8] = write_data[8*i+:8];
          s_axil_bvalid <= 1'b1;
          s_axil_bresp  <= response(write_address);
          have_address = 1'b0;
          have_data = 1'b0;
          response_delay = rng.below(4);
        end
      end
      s_axil_awready <= !have_address && rng.permille(600);
      s_axil_wready  <= !have_data && rng.permille(600);

      // Reads
      if (s_axil_arvalid && s_axil_arready) begin
        read_pending = 1'b1;
        read_address = s_axil_araddr;
        if (s_axil_arprot != 3'b000) illegal_prot++;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end else if (read_pending && !s_axil_rvalid && rng.permille(500)) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp <= response(read_address);
        s_axil_rdata <= response(read_address) == AXI_RESP_OKAY ? registers[read_address/4] : 32'd0;
        read_pending = 1'b0;
      end
      s_axil_arready <= !read_pending && !s_axil_rvalid && rng.permille(600);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
