// Host read request splitter

module rcz_dma_rd_split
  import rcz_pkg::*;
#(
    parameter int BURST_BEATS = 64
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        run,
    input  logic                                        client_split_req_valid,
    output logic                                        split_client_req_ready,
    input  dma_rd_req_t                                 client_split_req,
    output logic                                        split_issue_valid,
    input  logic                                        issue_split_take,
    output logic        [ADDR_W-$clog2(BEAT_BYTES)-1:0] split_issue_line,
    output logic        [                          6:0] split_issue_beats,
    output logic        [                          5:0] split_issue_beat_index,
    output logic        [                 RD_TAG_W-1:0] split_issue_tag,
    output logic                                        split_issue_last
);

  localparam int OffsetWidth = $clog2(BEAT_BYTES);
  localparam int LineWidth = ADDR_W - OffsetWidth;
  localparam int BurstWidth = $clog2(BURST_BEATS);

  // Check parameters
  localparam bit BurstBad = BURST_BEATS < 2 || BURST_BEATS > 64 ||
      (BURST_BEATS & (BURST_BEATS - 1)) != 0;

  if (BurstBad) begin : g_bad_burst
    $error("BURST_BEATS must be a power of two from 2 to 64");
  end

  logic                   load;
  logic [  LineWidth-1:0] load_line;
  logic [OffsetWidth+7:0] load_span;
  logic [            6:0] load_total;
  logic [            6:0] load_room;
  logic [            6:0] load_beats;
  logic [            6:0] next_remaining;
  logic [            6:0] next_beats;
  logic [  LineWidth-1:0] next_line;
  logic                   hold_valid_q;
  logic [  LineWidth-1:0] hold_line_q;
  logic [            6:0] hold_remaining_q;
  logic [            6:0] hold_beats_q;
  logic [            5:0] hold_beat_index_q;
  logic [   RD_TAG_W-1:0] hold_tag_q;

  assign split_client_req_ready = run && !hold_valid_q;
  assign load = client_split_req_valid && split_client_req_ready;

  // Count the lines of the request and cut the first burst at the burst boundary
  assign load_span = (OffsetWidth + 8)'(client_split_req.addr[OffsetWidth-1:0]) +
      (OffsetWidth + 8)'(client_split_req.length) + (OffsetWidth + 8)'(BEAT_BYTES - 1);
  assign load_total = 7'(load_span >> OffsetWidth);
  assign load_line = client_split_req.addr[ADDR_W-1:OffsetWidth];
  assign load_room = 7'(BURST_BEATS) - 7'(load_line[BurstWidth-1:0]);
  assign load_beats = (load_total < load_room) ? load_total : load_room;

  // Step to the next burst, which starts on a burst boundary
  assign next_remaining = hold_remaining_q - hold_beats_q;
  assign next_beats = (next_remaining < 7'(BURST_BEATS)) ? next_remaining : 7'(BURST_BEATS);
  assign next_line = {hold_line_q[LineWidth-1:BurstWidth] + 1'b1, BurstWidth'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (load) begin
      hold_valid_q <= 1'b1;
    end else if (issue_split_take && split_issue_last) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      hold_line_q       <= load_line;
      hold_remaining_q  <= load_total;
      hold_beats_q      <= load_beats;
      hold_beat_index_q <= '0;
      hold_tag_q        <= client_split_req.tag;
    end else if (issue_split_take) begin
      hold_line_q       <= next_line;
      hold_remaining_q  <= next_remaining;
      hold_beats_q      <= next_beats;
      hold_beat_index_q <= hold_beat_index_q + hold_beats_q[5:0];
    end
  end

  assign split_issue_valid = hold_valid_q;
  assign split_issue_line = hold_line_q;
  assign split_issue_beats = hold_beats_q;
  assign split_issue_beat_index = hold_beat_index_q;
  assign split_issue_tag = hold_tag_q;
  assign split_issue_last = hold_beats_q == hold_remaining_q;

endmodule
