// ICRC engine assertions

module rcz_icrc_chk
  import rcz_pkg::KEEP_W;
  import rcz_crc32_table_pkg::CRC32_W;
#(
    parameter int LATENCY = 5
) (
    input logic               clk,
    // verilator lint_off SYNCASYNCNET
    // The reset clears the frame tracker asynchronously and only disables the properties.
    input logic               rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic               frame_valid,
    input logic [ KEEP_W-1:0] frame_keep,
    input logic               frame_first,
    input logic               frame_last,
    input logic               icrc_valid,
    input logic [CRC32_W-1:0] icrc_value,
    input logic               icrc_match
);

  localparam int ICRC_BYTES = CRC32_W / 8;

  logic inside_frame;
  logic accepted;
  logic last_beat;
  logic controls_known;
  logic keep_contiguous;
  logic result_known;

  // Qualify beats with the sampled reset, because the disable condition already sees the
  // released reset at the edge that still ignores the beat.
  assign accepted = rst_n && frame_valid;
  assign last_beat = accepted && frame_last;
  assign controls_known = !$isunknown({frame_keep, frame_first, frame_last});
  assign keep_contiguous = frame_keep[0] && ((frame_keep & (frame_keep + 1'b1)) == '0);
  assign result_known = !$isunknown({icrc_value, icrc_match});

  // Track frame boundaries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_frame <= 1'b0;
    end else if (frame_valid) begin
      inside_frame <= !frame_last;
    end
  end

  // Check input controls
  assert_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(frame_valid))
  else $error("frame_valid is unknown");

  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> controls_known)
  else $error("frame controls are unknown on a valid beat");

  assert_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> keep_contiguous)
  else $error("frame_keep is not contiguous from byte 0");

  assert_inner_beat_full :
  assert property (@(posedge clk) disable iff (!rst_n) accepted && !frame_last |-> &frame_keep)
  else $error("beat before the last one is partial");

  assert_first_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> frame_first == !inside_frame)
  else $error("frame_first does not match the frame boundary");

  // Check result timing
  assert_result_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n) last_beat |-> ##LATENCY icrc_valid)
  else $error("no result %0d cycles after a last beat", LATENCY);

  assert_result_has_last :
  assert property (@(posedge clk) disable iff (!rst_n) icrc_valid |-> $past(last_beat, LATENCY))
  else $error("result without a last beat %0d cycles before", LATENCY);

  assert_result_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(icrc_valid))
  else $error("icrc_valid is unknown");

  assert_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) icrc_valid |-> result_known)
  else $error("result is unknown");

  // Cover stream corners
  cover_single_beat_frames :
  cover property (@(posedge clk) disable iff (!rst_n)
                  last_beat && frame_first ##1 last_beat && frame_first);

  cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
                  last_beat ##1 accepted && frame_first && !frame_last);

  cover_short_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
                  last_beat && !frame_first && !frame_keep[ICRC_BYTES-1]);

  cover_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) icrc_valid && !icrc_match);

endmodule
