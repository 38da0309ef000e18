// Tracker PSN wrap cover point

module rcz_tb_cover_psn_tracker
  import rcz_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start_fire,
    input wqe_start_t start
);

  logic wraps;

  // Find a started WQE whose packets run past the largest PSN
  always_comb begin
    wraps = 1'b0;
    for (int entry = 0; entry < WQE_PER_START; entry++) begin
      if (entry < int'(start.count) && start.entries[entry].packets > 24'd1 &&
          25'(start.entries[entry].first_psn) + 25'(start.entries[entry].packets) > 25'h100_0000) begin
        wraps = 1'b1;
      end
    end
  end

  cover_psn_wrap_tracker :
  cover property (@(posedge clk) disable iff (!rst_n) start_fire && !start.flush && wraps);

endmodule

bind rcz_retx rcz_tb_cover_psn_tracker u_tb_cover_psn (
    .clk       (clk),
    .rst_n     (rst_n),
    .start_fire(sched_retx_start_valid && retx_sched_start_ready),
    .start     (sched_retx_start)
);
