// Frame mux in front of a MAC receive port, with valid gaps

module rcz_tb_rx_mux #(
    parameter string NAME = "rx_mux"
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         link_tvalid,
    output logic         link_tready,
    input  logic [511:0] link_tdata,
    input  logic [ 63:0] link_tkeep,
    input  logic         link_tlast,
    input  logic         link_tuser,
    input  logic [  1:0] link_tmark,
    input  logic         inject_tvalid,
    output logic         inject_tready,
    input  logic [511:0] inject_tdata,
    input  logic [ 63:0] inject_tkeep,
    input  logic         inject_tlast,
    input  logic         inject_tuser,
    input  logic [  1:0] inject_tmark,
    output logic         out_tvalid,
    input  logic         out_tready,
    output logic [511:0] out_tdata,
    output logic [ 63:0] out_tkeep,
    output logic         out_tlast,
    output logic         out_tuser,
    output logic [  1:0] out_tmark
);

  import rcz_tb_pkg::*;

  // Knobs
  int unsigned gap_permille;

  rcz_tb_rand rng;
  logic owner_locked;
  logic owner_inject;
  logic choose_inject;
  logic gap;

  initial begin
    rng = new(instance_seed(NAME));
    owner_locked = 1'b0;
    owner_inject = 1'b0;
    gap = 1'b0;
  end

  function automatic void set_gap(int unsigned permille);
    gap_permille = permille;
  endfunction

  // A source keeps the port from its first presented beat to its last handshake
  always_comb begin
    choose_inject = owner_locked ? owner_inject : inject_tvalid === 1'b1;
    out_tvalid = !gap && (choose_inject ? inject_tvalid : link_tvalid);
    out_tdata = choose_inject ? inject_tdata : link_tdata;
    out_tkeep = choose_inject ? inject_tkeep : link_tkeep;
    out_tlast = choose_inject ? inject_tlast : link_tlast;
    out_tuser = choose_inject ? inject_tuser : link_tuser;
    out_tmark = choose_inject ? inject_tmark : link_tmark;
    link_tready = !gap && !choose_inject && out_tready;
    inject_tready = !gap && choose_inject && out_tready;
  end

  // Hold the owner and draw gaps; a presented beat is never withdrawn
  always @(posedge clk) begin
    if (!rst_n) begin
      owner_locked <= 1'b0;
      owner_inject <= 1'b0;
      gap <= 1'b0;
    end else begin
      if (out_tvalid && out_tready && out_tlast) owner_locked <= 1'b0;
      else if (out_tvalid) begin
        owner_locked <= 1'b1;
        owner_inject <= choose_inject;
      end
      gap <= gap_permille != 0 && !(out_tvalid && !out_tready) && rng.permille(gap_permille);
    end
  end

endmodule
