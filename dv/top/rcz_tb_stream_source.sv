// Frame source on a 512-bit stream

module rcz_tb_stream_source #(
    parameter string NAME = "source",
    parameter int USER_W = 1,
    parameter bit USER_WHOLE_FRAME = 1'b0
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              m_tvalid,
    input  logic              m_tready,
    output logic [     511:0] m_tdata,
    output logic [      63:0] m_tkeep,
    output logic              m_tlast,
    output logic [USER_W-1:0] m_tuser,
    output logic [       1:0] m_tmark
);

  import rcz_tb_pkg::*;

  // Model state is updated in program order within an edge; only ports are assigned nonblocking
  /* verilator lint_off BLKSEQ */

  // Knobs
  int unsigned gap_permille;
  bit gap_next;
  bit break_keep_next;

  int unsigned cycle;
  int unsigned frames_sent;
  int unsigned frames_reset;
  int unsigned stall_cycles;
  int unsigned first_cycles[$];

  rcz_tb_rand rng;
  rcz_tb_frame pending[$];
  rcz_tb_frame current;
  int unsigned beat;
  bit keep_broken;

  initial begin
    rng = new(instance_seed(NAME));
    m_tvalid = 1'b0;
    m_tdata = '0;
    m_tkeep = '0;
    m_tlast = 1'b0;
    m_tuser = '0;
    m_tmark = '0;
  end

  function automatic void send(byte_q_t bytes, bit [3:0] user = 4'd0, bit [1:0] mark = 2'd0);
    rcz_tb_frame frame = new();
    frame.bytes = bytes;
    frame.user  = user;
    frame.mark  = mark;
    pending.push_back(frame);
  endfunction

  function automatic void set_gap(int unsigned permille);
    gap_permille = permille;
  endfunction

  // Drop tvalid for one cycle after the first beat of the next frame
  function automatic void inject_gap();
    gap_next = 1'b1;
  endfunction

  // Punch a hole in the tkeep of the next frame's first beat
  function automatic void inject_broken_keep();
    break_keep_next = 1'b1;
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && current == null;
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (current != null) frames_reset++;
      current = null;
      m_tvalid <= 1'b0;
      m_tlast  <= 1'b0;
    end else begin

      // Retire the beat taken at this edge
      if (m_tvalid && m_tready === 1'b1) begin
        if (beat == 0) first_cycles.push_back(cycle);
        beat++;
        if (beat == frame_beats(current.bytes)) begin
          current = null;
          frames_sent++;
        end
      end
      if (m_tvalid && m_tready !== 1'b1) stall_cycles++;

      // Present the next beat
      if (!(m_tvalid && m_tready !== 1'b1)) begin
        if (current == null && pending.size() > 0 && !rng.permille(gap_permille)) begin
          current = pending.pop_front();
          beat = 0;
          keep_broken = break_keep_next;
          break_keep_next = 1'b0;
        end
        if (current != null && gap_next && beat == 1) begin
          gap_next = 1'b0;
          m_tvalid <= 1'b0;
          m_tlast  <= 1'b0;
        end else if (current != null) begin
          m_tvalid <= 1'b1;
          m_tdata <= frame_beat_data(current.bytes, beat);
          m_tkeep <= frame_beat_keep(
              current.bytes, beat
          ) & ~{58'd0, keep_broken && beat == 0, 5'd0};
          m_tlast <= beat + 1 == frame_beats(current.bytes);
          m_tuser <= USER_WHOLE_FRAME || beat + 1 == frame_beats(
              current.bytes
          ) ? USER_W'(current.user) : '0;
          m_tmark <= current.mark;
        end else begin
          m_tvalid <= 1'b0;
          m_tlast  <= 1'b0;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
