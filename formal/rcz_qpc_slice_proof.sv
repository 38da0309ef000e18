// Context slice proof harness

module rcz_qpc_slice_proof #(
    parameter int ROW_W = 4,
    parameter int NUM_QP = 4,
    parameter int BANKS = 2,
    parameter int TAG_W = 2,
    parameter int WBB_DEPTH = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [         ROW_W-1:0] init_row,
    input logic                      op_valid,
    input logic [rcz_pkg::QPN_W-1:0] op_qpn,
    input logic [         TAG_W-1:0] op_tag,
    input logic                      mod_write,
    input logic [         ROW_W-1:0] mod_row_new
);

  localparam int QpAddrWidth = $clog2(NUM_QP);
  localparam int RowsPerBank = NUM_QP / BANKS;
  // Same bound as the simulation checker
  localparam int StallBound = 4;

  typedef logic [QpAddrWidth-1:0] qp_index_t;

  logic                           init_done;
  logic                           op_ready;
  logic                           mod_valid;
  logic      [rcz_pkg::QPN_W-1:0] mod_qpn;
  logic      [         TAG_W-1:0] mod_tag;
  logic      [         ROW_W-1:0] mod_row;

  // Harness state starts known; the design gets a reset in the first cycle
  // verilator lint_off PROCASSINIT
  // The proof starts from this value, which formal tools take from the declaration.
  logic                           first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT
  logic      [         ROW_W-1:0] init_row_q;
  logic      [         ROW_W-1:0] shadow             [NUM_QP];
  logic                           fire_q1;
  logic                           fire_q2;
  logic                           fire_q3;
  logic      [rcz_pkg::QPN_W-1:0] qpn_q1;
  logic      [rcz_pkg::QPN_W-1:0] qpn_q2;
  qp_index_t                      qpn_q3;
  logic      [         TAG_W-1:0] tag_q1;
  logic      [         TAG_W-1:0] tag_q2;
  logic                           init_done_q;
  logic      [               3:0] stall_run;
  logic      [               7:0] sweep_cycles;
  logic                           op_fire;
  logic                           in_flight;

  rcz_qpc_slice #(
      .ROW_W    (ROW_W),
      .NUM_QP   (NUM_QP),
      .BANKS    (BANKS),
      .TAG_W    (TAG_W),
      .WBB_DEPTH(WBB_DEPTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_row   (init_row),
      .init_done  (init_done),
      .op_valid   (op_valid),
      .op_ready   (op_ready),
      .op_qpn     (op_qpn),
      .op_tag     (op_tag),
      .mod_valid  (mod_valid),
      .mod_qpn    (mod_qpn),
      .mod_tag    (mod_tag),
      .mod_row    (mod_row),
      .mod_write  (mod_write),
      .mod_row_new(mod_row_new)
  );

  assign op_fire = op_valid && op_ready;

  // Reset first, and hold the init row during the sweep
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    init_row_q  <= init_row;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (!first_cycle && !init_done) begin
      assume (init_row == init_row_q);
    end
  end

  // Serial read-modify-write reference, updated at modify time
  always_ff @(posedge clk) begin
    if (!init_done) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        shadow[qp] <= init_row;
      end
    end else if (mod_valid && mod_write) begin
      shadow[qp_index_t'(mod_qpn)] <= mod_row_new;
    end
  end

  // Track accepted ops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q1 <= 1'b0;
      fire_q2 <= 1'b0;
      fire_q3 <= 1'b0;
    end else begin
      fire_q1 <= op_fire;
      fire_q2 <= fire_q1;
      fire_q3 <= fire_q2;
    end
  end

  always_ff @(posedge clk) begin
    qpn_q1 <= op_qpn;
    qpn_q2 <= qpn_q1;
    qpn_q3 <= qp_index_t'(qpn_q2);
    tag_q1 <= op_tag;
    tag_q2 <= tag_q1;
  end

  // Count sweep and stall cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      sweep_cycles <= '0;
      stall_run <= '0;
    end else begin
      init_done_q <= init_done;
      if (!init_done && sweep_cycles != '1) begin
        sweep_cycles <= sweep_cycles + 1'b1;
      end
      if (init_done && op_valid && !op_ready) begin
        if (stall_run != '1) begin
          stall_run <= stall_run + 1'b1;
        end
      end else begin
        stall_run <= '0;
      end
    end
  end

  assign in_flight = (fire_q1 && qp_index_t'(qpn_q1) == qp_index_t'(op_qpn)) ||
      (fire_q2 && qp_index_t'(qpn_q2) == qp_index_t'(op_qpn)) ||
      (fire_q3 && qpn_q3 == qp_index_t'(op_qpn));

  always_comb begin
    if (rst_n && !first_cycle) begin
      // Every presented row equals the serial copy
      if (mod_valid) begin
        assert (mod_row == shadow[qp_index_t'(mod_qpn)]);
      end

      // Fixed latency, nothing lost or duplicated
      assert (mod_valid == fire_q2);
      if (mod_valid) begin
        assert (mod_qpn == qpn_q2 && mod_tag == tag_q2);
      end

      // Sweep
      if (!init_done) begin
        assert (!op_ready && !mod_valid);
      end
      assert (!init_done_q || init_done);
      assert (sweep_cycles <= 8'(RowsPerBank));

      // An op on a QP in flight never stalls, and no stall lasts long
      if (init_done && in_flight) begin
        assert (op_ready);
      end
      assert (stall_run <= 4'(StallBound));

      // Reach a full buffer and the longest stall
      cover (init_done && op_valid && !op_ready);
      cover (stall_run == 4'(StallBound));
    end
  end

endmodule
