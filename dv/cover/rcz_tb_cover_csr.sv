// Register file cover points

module rcz_tb_cover_csr (
    input logic        clk,
    input logic        rst_n,
    input logic        write_fire,
    input logic [15:0] write_address,
    input logic        init_busy
);

  localparam logic [15:0] AddrCmdCtrl = 16'h0080;

  // Write CMD_CTRL during the init sweep, which the register file refuses
  cover_cmd_during_init_sweep :
  cover property (@(posedge clk) disable iff (!rst_n)
    write_fire && write_address == AddrCmdCtrl && init_busy);

endmodule

bind rcz_csr rcz_tb_cover_csr u_tb_cover_csr (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_fire   (s_axil_awvalid && s_axil_awready),
    .write_address(s_axil_awaddr),
    .init_busy    (qpc_csr_init_busy)
);
