// Capture of two frame streams into one pcap file

module rcz_tb_pcap #(
    parameter string FILE_NAME = "wire.pcap",
    parameter string NAME = "pcap"
) (
    input logic         clk,
    input logic         tap0_rst_n,
    input logic         tap0_tvalid,
    input logic         tap0_tready,
    input logic [511:0] tap0_tdata,
    input logic [ 63:0] tap0_tkeep,
    input logic         tap0_tlast,
    input logic         tap0_tuser,
    input logic [  1:0] tap0_tmark,
    input logic         tap1_rst_n,
    input logic         tap1_tvalid,
    input logic         tap1_tready,
    input logic [511:0] tap1_tdata,
    input logic [ 63:0] tap1_tkeep,
    input logic         tap1_tlast,
    input logic         tap1_tuser,
    input logic [  1:0] tap1_tmark
);

  import rcz_tb_pkg::*;

  // Model state is updated in program order within an edge; only ports are assigned nonblocking
  /* verilator lint_off BLKSEQ */

  // Nanosecond timestamps; one cycle is 2.5 ns
  localparam bit [31:0] PCAP_MAGIC_NANOSECONDS = 32'ha1b23c4d;
  localparam bit [31:0] LINKTYPE_ETHERNET = 32'd1;
  localparam bit [31:0] SNAP_LENGTH = 32'd65535;

  int file;
  bit closed;
  int unsigned cycle;
  int unsigned frames_written;
  int unsigned frames_exempt;
  string exempt_lines[$];

  byte_q_t capture[2];
  bit [1:0] capture_mark[2];

  function automatic void put32(bit [31:0] value);
    $fwrite(file, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  initial begin
    file = $fopen(FILE_NAME, "wb");
    if (file == 0) tb_fail($sformatf("%s: cannot open %s", NAME, FILE_NAME));
    else begin
      put32(PCAP_MAGIC_NANOSECONDS);
      put32({16'd4, 16'd2});
      put32(32'd0);
      put32(32'd0);
      put32(SNAP_LENGTH);
      put32(LINKTYPE_ETHERNET);
    end
  end

  function automatic void write_record(byte_q_t frame, bit aborted, bit [1:0] mark);
    longint unsigned nanoseconds = longint'(cycle) * 5 / 2;
    int unsigned length = frame.size();
    int unsigned index = 0;
    if (file == 0 || closed) return;
    put32(32'(nanoseconds / 1000000000));
    put32(32'(nanoseconds % 1000000000));
    put32(length);
    put32(length);
    while (index + 4 <= length) begin
      $fwrite(file, "%c%c%c%c", frame[index], frame[index+1], frame[index+2], frame[index+3]);
      index += 4;
    end
    while (index < length) begin
      $fwrite(file, "%c", frame[index]);
      index++;
    end
    frames_written++;

    // List frames that the checker must not judge as RoCE
    if (aborted || mark != 0) begin
      frames_exempt++;
      exempt_lines.push_back(
          $sformatf(
          "%0d %s", frames_written, aborted ? "aborted" : mark[1] ? "corrupted" : "non-roce"));
    end
  endfunction

  function automatic void take_beat(bit tap, bit [511:0] data, bit [63:0] keep, bit last, bit user,
                                    bit [1:0] mark);
    for (int i = 0; i < BEAT_BYTES; i++) if (keep[i]) capture[tap].push_back(data[8*i+:8]);
    capture_mark[tap] |= mark;
    if (last) begin
      write_record(capture[tap], user, capture_mark[tap]);
      capture[tap].delete();
      capture_mark[tap] = '0;
    end
  endfunction

  // Write the exemption list beside the capture and close both
  function automatic void close();
    int side;
    if (closed) return;
    closed = 1'b1;
    if (file != 0) $fclose(file);
    side = $fopen({FILE_NAME, ".exempt"}, "w");
    if (side == 0) begin
      tb_fail($sformatf("%s: cannot open %s.exempt", NAME, FILE_NAME));
      return;
    end
    $fwrite(side, "# frame reason\n");
    foreach (exempt_lines[i]) $fwrite(side, "%s\n", exempt_lines[i]);
    $fclose(side);
    tb_note($sformatf(
            "%s: wrote %0d frames to %s, %0d exempt", NAME, frames_written, FILE_NAME, frames_exempt
            ));
  endfunction

  final close();

  always @(posedge clk) begin
    cycle++;

    // A reset on a tap drops the frame it was carrying
    if (!tap0_rst_n) begin
      capture[0].delete();
      capture_mark[0] = '0;
    end else if (tap0_tvalid === 1'b1 && tap0_tready === 1'b1) begin
      take_beat(1'b0, tap0_tdata, tap0_tkeep, tap0_tlast === 1'b1, tap0_tuser === 1'b1, tap0_tmark);
    end
    if (!tap1_rst_n) begin
      capture[1].delete();
      capture_mark[1] = '0;
    end else if (tap1_tvalid === 1'b1 && tap1_tready === 1'b1) begin
      take_beat(1'b1, tap1_tdata, tap1_tkeep, tap1_tlast === 1'b1, tap1_tuser === 1'b1, tap1_tmark);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
