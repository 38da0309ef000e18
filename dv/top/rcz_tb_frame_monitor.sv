// Frame monitor on a 512-bit stream

module rcz_tb_frame_monitor #(
    parameter string NAME = "monitor"
) (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [511:0] tdata,
    input logic [ 63:0] tkeep,
    input logic         tlast,
    input logic         tuser,
    input logic [  1:0] tmark
);

  import rcz_tb_pkg::*;

  // Knob for logs that name the monitor
  bit verbose;

  initial verbose = verbose_default();

  // Model state is updated in program order within an edge
  /* verilator lint_off BLKSEQ */

  // Knobs
  bit keep_log = 1'b1;
  bit keep_pending = 1'b1;

  int unsigned cycle;
  int unsigned frames;
  int unsigned aborted;
  int unsigned beats;
  int unsigned reset_discards;

  // Frames for the consumer, and the record of every frame
  rcz_tb_frame pending[$];
  rcz_tb_frame frame_log[$];

  byte_q_t capture;
  bit capturing;
  bit [1:0] capture_mark;
  int unsigned capture_first_cycle;

  function automatic void clear_log();
    frame_log.delete();
  endfunction

  // First record at or after a cycle that matches; null if none
  function automatic rcz_tb_frame find(int unsigned from_cycle, int opcode, int psn,
                                       int syndrome_class = -1);
    foreach (frame_log[i]) begin
      if (frame_log[i].first_cycle < from_cycle || !frame_log[i].info.is_roce) continue;
      if (opcode >= 0 && frame_log[i].info.opcode != 8'(opcode)) continue;
      if (psn >= 0 && frame_log[i].info.psn != 24'(psn)) continue;
      if (syndrome_class >= 0 && int'(frame_log[i].info.aeth_syndrome[6:5]) != syndrome_class)
        continue;
      return frame_log[i];
    end
    return null;
  endfunction

  function automatic void finish_frame(bit bad);
    rcz_tb_frame frame = new();
    frame.bytes = capture;
    frame.info = parse_frame(capture);
    frame.user = {3'd0, bad};
    frame.mark = capture_mark;
    frame.index = frames++;
    frame.first_cycle = capture_first_cycle;
    frame.last_cycle = cycle;
    if (bad) aborted++;
    if (verbose) tb_note($sformatf("%s: %s", NAME, frame_summary(frame.info)));
    if (keep_pending) pending.push_back(frame);
    if (keep_log) frame_log.push_back(frame);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (capturing) reset_discards++;
      capturing = 1'b0;
    end else if (tvalid === 1'b1 && tready === 1'b1) begin
      beats++;
      if (!capturing) begin
        capture.delete();
        capture_mark = '0;
        capture_first_cycle = cycle;
        capturing = 1'b1;
      end
      for (int i = 0; i < BEAT_BYTES; i++) if (tkeep[i]) capture.push_back(tdata[8*i+:8]);
      capture_mark |= tmark;
      if (tlast === 1'b1) begin
        capturing = 1'b0;
        finish_frame(tuser === 1'b1);
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
