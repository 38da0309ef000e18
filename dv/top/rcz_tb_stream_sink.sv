// Frame sink on a 512-bit stream

module rcz_tb_stream_sink #(
    parameter string NAME = "sink",
    parameter int USER_W = 1,
    parameter bit USER_WHOLE_FRAME = 1'b0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              s_tvalid,
    output logic              s_tready,
    input  logic [     511:0] s_tdata,
    input  logic [      63:0] s_tkeep,
    input  logic              s_tlast,
    input  logic [USER_W-1:0] s_tuser
);

  import rcz_tb_pkg::*;

  // Model state is updated in program order within an edge; only ports are assigned nonblocking
  /* verilator lint_off BLKSEQ */

  // Knobs
  int unsigned ready_gap_permille;
  bit verbose;

  int unsigned cycle;
  int unsigned frames_received;
  int unsigned reset_discards;
  int unsigned stall_cycles;

  rcz_tb_frame frames[$];
  rcz_tb_checker checks;
  rcz_tb_rand rng;
  rcz_tb_frame current;
  bit waiting;
  bit [512+64+1+USER_W-1:0] saved;

  initial begin
    checks = new(NAME);
    rng = new(instance_seed(NAME));
    verbose = verbose_default();
    s_tready = 1'b0;
  end

  function automatic void set_ready_gap(int unsigned permille);
    ready_gap_permille = permille;
  endfunction

  function automatic void set_verbose(bit enable);
    verbose = enable;
  endfunction

  function automatic int unsigned count();
    return frames.size();
  endfunction

  function automatic rcz_tb_frame pop();
    return frames.pop_front();
  endfunction

  function automatic void expect_violation(string kind);
    checks.expect_kind(kind);
  endfunction

  function automatic void take_beat();
    int unsigned bytes = 0;
    if (current == null) begin
      current = new();
      current.first_cycle = cycle;
      current.user = 4'(s_tuser);
    end
    if ($isunknown({s_tkeep, s_tlast, s_tuser}))
      checks.report("x", "unknown tkeep, tlast or tuser");
    while (bytes < BEAT_BYTES && s_tkeep[bytes]) bytes++;
    if (bytes == 0 || (s_tkeep >> bytes) != 0 || (!s_tlast && bytes != BEAT_BYTES))
      checks.report("keep", $sformatf("tkeep 0x%016h", s_tkeep));
    if (USER_WHOLE_FRAME && 4'(s_tuser) != current.user)
      checks.report("user", "tuser changed inside a frame");
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (s_tkeep[i]) begin
        if ($isunknown(s_tdata[8*i+:8])) checks.report("x", $sformatf("unknown byte %0d", i));
        current.bytes.push_back(s_tdata[8*i+:8]);
      end
    end
    if (s_tlast) begin
      current.user = 4'(s_tuser);
      current.last_cycle = cycle;
      current.index = frames_received++;
      current.info = parse_frame(current.bytes);
      if (verbose) tb_note($sformatf("%s: got %s", NAME, frame_summary(current.info)));
      frames.push_back(current);
      current = null;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (current != null) reset_discards++;
      current = null;
      waiting = 1'b0;
      s_tready <= 1'b0;
    end else begin
      if ($isunknown(s_tvalid)) checks.report("x", "unknown tvalid");
      if (waiting && s_tvalid !== 1'b1) checks.report("stable", "tvalid dropped before tready");
      else if (waiting && {s_tdata, s_tkeep, s_tlast, s_tuser} !== saved)
        checks.report("stable", "beat changed before tready");
      if (s_tvalid === 1'b1 && s_tready) take_beat();
      if (s_tvalid === 1'b1 && !s_tready) stall_cycles++;
      waiting = s_tvalid === 1'b1 && !s_tready;
      saved   = {s_tdata, s_tkeep, s_tlast, s_tuser};
      s_tready <= !rng.permille(ready_gap_permille);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
