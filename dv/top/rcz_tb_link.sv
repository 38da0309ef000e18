// Link model between the MAC ports of two engines

module rcz_tb_link #(
    parameter string NAME = "link"
) (
    input  logic         clk,
    input  logic         a_rst_n,
    input  logic         b_rst_n,
    input  logic         a_tx_tvalid,
    output logic         a_tx_tready,
    input  logic [511:0] a_tx_tdata,
    input  logic [ 63:0] a_tx_tkeep,
    input  logic         a_tx_tlast,
    input  logic         a_tx_tuser,
    input  logic [  1:0] a_tx_tmark,
    output logic         a_rx_tvalid,
    input  logic         a_rx_tready,
    output logic [511:0] a_rx_tdata,
    output logic [ 63:0] a_rx_tkeep,
    output logic         a_rx_tlast,
    output logic         a_rx_tuser,
    output logic [  1:0] a_rx_tmark,
    input  logic         b_tx_tvalid,
    output logic         b_tx_tready,
    input  logic [511:0] b_tx_tdata,
    input  logic [ 63:0] b_tx_tkeep,
    input  logic         b_tx_tlast,
    input  logic         b_tx_tuser,
    input  logic [  1:0] b_tx_tmark,
    output logic         b_rx_tvalid,
    input  logic         b_rx_tready,
    output logic [511:0] b_rx_tdata,
    output logic [ 63:0] b_rx_tkeep,
    output logic         b_rx_tlast,
    output logic         b_rx_tuser,
    output logic [  1:0] b_rx_tmark
);

  rcz_tb_link_dir #(
      .NAME({NAME, ".a_to_b"})
  ) a_to_b (
      .clk      (clk),
      .tx_rst_n (a_rst_n),
      .rx_rst_n (b_rst_n),
      .tx_tvalid(a_tx_tvalid),
      .tx_tready(a_tx_tready),
      .tx_tdata (a_tx_tdata),
      .tx_tkeep (a_tx_tkeep),
      .tx_tlast (a_tx_tlast),
      .tx_tuser (a_tx_tuser),
      .tx_tmark (a_tx_tmark),
      .rx_tvalid(b_rx_tvalid),
      .rx_tready(b_rx_tready),
      .rx_tdata (b_rx_tdata),
      .rx_tkeep (b_rx_tkeep),
      .rx_tlast (b_rx_tlast),
      .rx_tuser (b_rx_tuser),
      .rx_tmark (b_rx_tmark)
  );

  rcz_tb_link_dir #(
      .NAME({NAME, ".b_to_a"})
  ) b_to_a (
      .clk      (clk),
      .tx_rst_n (b_rst_n),
      .rx_rst_n (a_rst_n),
      .tx_tvalid(b_tx_tvalid),
      .tx_tready(b_tx_tready),
      .tx_tdata (b_tx_tdata),
      .tx_tkeep (b_tx_tkeep),
      .tx_tlast (b_tx_tlast),
      .tx_tuser (b_tx_tuser),
      .tx_tmark (b_tx_tmark),
      .rx_tvalid(a_rx_tvalid),
      .rx_tready(a_rx_tready),
      .rx_tdata (a_rx_tdata),
      .rx_tkeep (a_rx_tkeep),
      .rx_tlast (a_rx_tlast),
      .rx_tuser (a_rx_tuser),
      .rx_tmark (a_rx_tmark)
  );

  // Apply one setting to both directions
  function automatic void set_faults(int unsigned drop, int unsigned duplicate, int unsigned delay,
                                     int unsigned corrupt);
    a_to_b.set_faults(drop, duplicate, delay, corrupt);
    b_to_a.set_faults(drop, duplicate, delay, corrupt);
  endfunction

  function automatic void set_latency(int unsigned cycles);
    a_to_b.set_latency(cycles);
    b_to_a.set_latency(cycles);
  endfunction

  function automatic void set_tx_ready_gap(int unsigned permille);
    a_to_b.set_tx_ready_gap(permille);
    b_to_a.set_tx_ready_gap(permille);
  endfunction

  function automatic bit idle();
    return a_to_b.idle() && b_to_a.idle();
  endfunction

endmodule
