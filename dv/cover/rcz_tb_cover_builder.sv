// Transmit builder cover points

module rcz_tb_cover_builder
  import rcz_tx_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [TX_PORTS-1:0] grant,
    input logic [TX_PORTS-1:0] eligible,
    input logic [TX_PORTS-1:0] head_valid,
    input logic                underrun,
    input logic                raise_up,
    input logic                raise_down,
    input logic                stale,
    input logic                marked
);

  // Serve each queue
  cover_builder_serve_ack :
  cover property (@(posedge clk) disable iff (!rst_n) grant[PORT_ACK]);

  cover_builder_serve_retx :
  cover property (@(posedge clk) disable iff (!rst_n) grant[PORT_RETX]);

  cover_builder_serve_req :
  cover property (@(posedge clk) disable iff (!rst_n) grant[PORT_REQ]);

  cover_builder_serve_rsp :
  cover property (@(posedge clk) disable iff (!rst_n) grant[PORT_RSP]);

  // Take a retransmit ahead of a new request, or pass one over that cannot start
  cover_builder_retx_priority_taken :
  cover property (@(posedge clk) disable iff (!rst_n) grant[PORT_RETX] && eligible[PORT_REQ]);

  cover_builder_retx_priority_deferred :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_valid[PORT_RETX] && !eligible[PORT_RETX] && (grant[PORT_REQ] || grant[PORT_RSP]));

  // Abort a frame on underrun
  cover_builder_underrun_abort :
  cover property (@(posedge clk) disable iff (!rst_n) underrun);

  // Raise the start threshold and step it back
  cover_builder_threshold_raised :
  cover property (@(posedge clk) disable iff (!rst_n) raise_up);

  cover_builder_threshold_stepped_back :
  cover property (@(posedge clk) disable iff (!rst_n) raise_down);

  // Drop a descriptor of an old send epoch
  cover_builder_stale_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) stale);

  // Drop a descriptor marked stale while it waited
  cover_builder_marked_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) stale && marked);

endmodule

bind rcz_tx_build rcz_tb_cover_builder u_tb_cover_builder (
    .clk       (clk),
    .rst_n     (rst_n),
    .grant     (u_arbiter.grant),
    .eligible  (u_arbiter.eligible),
    .head_valid(u_arbiter.head_valid),
    .underrun  (u_arbiter.seq_arb_underrun),
    .raise_up  (u_arbiter.raise_next > u_arbiter.raise_q),
    .raise_down(u_arbiter.raise_next < u_arbiter.raise_q),
    .stale     (epoch_stale),
    .marked    (u_epoch.check_marked_q)
);
