// Responder expected PSN proof harness

module rcz_resp_proof
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
#(
    parameter int NUM_QP = 4,
    parameter int BANKS  = 2
) (
    input logic      clk,
    input logic      rst_n,
    input logic      op_valid,
    input resp_op_t  op_in,
    input req_info_t info_in,
    input qp_cfg_t   cfg_in,
    input logic      ring_epoch
);

  localparam int RowWidth = $bits(resp_row_t);
  localparam int KindWidth = $bits(op_kind_e);
  localparam int QpIndexWidth = $clog2(NUM_QP);
  // Longest message in packets, from the team's message limit
  localparam int MessagePacketsMax = 1 << (PSN_W - 2);

  typedef logic [QpIndexWidth-1:0] qp_index_t;

  // The proof is meant for the reduced width
  if (PSN_W != 5) begin : g_bad_width
    $error("define RCZ_PSN_W to 5 for this proof");
  end

  // Slice and modify stage
  logic                      slice_init_done;
  logic                      op_ready;
  logic                      op_fire;
  logic                      valid_s1_q;
  resp_op_t                  op_s1_q;
  logic                      valid_s2_q;
  resp_op_t                  op_s2_q;
  logic                      mod_valid;
  logic      [    QPN_W-1:0] mod_qpn;
  logic      [KindWidth-1:0] mod_tag;
  logic      [ RowWidth-1:0] mod_row;
  resp_row_t                 row_s2;
  resp_row_t                 row_new_s2;
  logic                      write_s2;
  // Only the disposition fields tell a commit
  /* verilator lint_off UNUSEDSIGNAL */
  resp_fx_t                  fx_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      ring_commit_s2;
  logic                      ring_squash_s2;
  // The flush queue is outside the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      flush_continue_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Harness state starts known; the design gets a reset in the first cycle
  // verilator lint_off PROCASSINIT
  // The proof starts from this value, which formal tools take from the declaration.
  logic                      first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  // Reference state per QP, written only by configuration and commits
  psn_t                      shadow_epsn        [NUM_QP];
  qp_state_e                 shadow_state       [NUM_QP];
  pmtu_e                     shadow_pmtu        [NUM_QP];
  qp_index_t                 qp_s2;
  psn_t                      epsn_s2;
  logic                      serving_s2;
  logic                      pmtu_valid_s2;
  psn_t                      step_s2;
  psn_t                      epsn_next_s2;
  logic                      commit_s2;
  logic                      is_config_s2;
  logic                      commit_q;
  qp_index_t                 commit_qp_q;
  logic      [      PSN_W:0] advance            [NUM_QP];
  logic      [      PSN_W:0] advance_next_s2;

  rcz_qpc_slice #(
      .ROW_W (RowWidth),
      .NUM_QP(NUM_QP),
      .BANKS (BANKS),
      .TAG_W (KindWidth)
  ) u_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_row   ('0),
      .init_done  (slice_init_done),
      .op_valid   (op_valid),
      .op_ready   (op_ready),
      .op_qpn     (op_in.qpn),
      .op_tag     (op_in.kind),
      .mod_valid  (mod_valid),
      .mod_qpn    (mod_qpn),
      .mod_tag    (mod_tag),
      .mod_row    (mod_row),
      .mod_write  (write_s2),
      .mod_row_new(row_new_s2)
  );

  // Carry the op beside the slice as the responder does
  assign op_fire = op_valid && op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= op_fire;
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_fire) begin
      op_s1_q <= op_in;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      op_s2_q <= op_s1_q;
    end
  end

  assign row_s2 = resp_row_t'(mod_row);

  rcz_resp_modify u_modify (
      .modify_valid         (valid_s2_q),
      .modify_op            (op_s2_q),
      .modify_row           (row_s2),
      .modify_info          (info_in),
      .modify_cfg           (cfg_in),
      .ring_epoch           (ring_epoch),
      .modify_row_new       (row_new_s2),
      .modify_write         (write_s2),
      .modify_fx            (fx_s2),
      .modify_ring_commit   (ring_commit_s2),
      .modify_ring_squash   (ring_squash_s2),
      .modify_flush_continue(flush_continue_s2)
  );

  // Reset first, then keep ops within the QP range
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (op_valid) begin
      assume ((QPN_W + 1)'(op_in.qpn) < (QPN_W + 1)'(NUM_QP));
    end
  end

  // Decoded requests advance by one packet, Reads by their packet count within the limit
  always_comb begin
    for (int code = 0; code < PMTU_CODES; code++) begin
      if (info_in.is_read) begin
        assume (psn_in_window(info_in.psn_next[code], psn_add(info_in.psn, PSN_W'(1)),
                              PSN_W'(MessagePacketsMax)));
      end else begin
        assume (info_in.psn_next[code] == psn_add(info_in.psn, PSN_W'(1)));
      end
    end
  end

  // The context unit gives every serving QP a legal path MTU
  always_comb begin
    if (valid_s2_q && op_s2_q.kind == KIND_CONFIG &&
        cfg_in.state inside {QPS_RTR, QPS_RTS, QPS_SQD}) begin
      assume (cfg_in.attr.pmtu inside {PMTU_256, PMTU_512, PMTU_1024, PMTU_2048, PMTU_4096});
    end
  end

  // Look up the reference for the op in the modify stage
  assign qp_s2 = qp_index_t'(op_s2_q.qpn);
  assign epsn_s2 = shadow_epsn[qp_s2];
  assign serving_s2 = shadow_state[qp_s2] inside {QPS_RTR, QPS_RTS, QPS_SQD};
  assign pmtu_valid_s2 = shadow_pmtu[qp_s2] inside {PMTU_256, PMTU_512, PMTU_1024, PMTU_2048,
                                                     PMTU_4096};
  assign is_config_s2 = valid_s2_q && op_s2_q.kind == KIND_CONFIG;

  // A commit is a request the responder accepts as the expected one
  assign commit_s2 = valid_s2_q && op_s2_q.kind == KIND_REQUEST && fx_s2.disp_valid &&
      fx_s2.disp_kind != DISP_DROP && !fx_s2.count_dup_read && !fx_s2.count_dup_request;

  // Step a Read by its packet count at the QP's path MTU, anything else by one
  always_comb begin
    step_s2 = PSN_W'(1);
    if (info_in.is_read) begin
      step_s2 = '0;
      for (int code = 0; code < PMTU_CODES; code++) begin
        if (shadow_pmtu[qp_s2] == pmtu_e'(code + 1)) begin
          step_s2 = psn_diff(info_in.psn_next[code], info_in.psn);
        end
      end
    end
  end

  assign epsn_next_s2 = psn_add(epsn_s2, step_s2);

  // Set the expected PSN on a row reset and on entry to RTR, advance it on a commit
  always_ff @(posedge clk) begin
    if (!slice_init_done) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        shadow_epsn[qp]  <= '0;
        shadow_state[qp] <= QPS_RST;
        shadow_pmtu[qp]  <= pmtu_e'(0);
      end
    end else if (is_config_s2) begin
      if (cfg_in.kind == CFG_ROW_RESET ||
          (shadow_state[qp_s2] == QPS_INIT && cfg_in.state == QPS_RTR)) begin
        shadow_epsn[qp_s2] <= psn_t'(cfg_in.attr.rq_psn);
      end
      shadow_state[qp_s2] <= cfg_in.state;
      shadow_pmtu[qp_s2]  <= cfg_in.attr.pmtu;
    end else if (commit_s2) begin
      shadow_epsn[qp_s2] <= epsn_next_s2;
    end
  end

  // Count the PSNs each QP commits after its configuration, up to one full PSN space
  assign advance_next_s2 = advance[qp_s2] + (PSN_W + 1)'(step_s2);

  always_ff @(posedge clk) begin
    if (!slice_init_done) begin
      for (int qp = 0; qp < NUM_QP; qp++) begin
        advance[qp] <= '0;
      end
    end else if (is_config_s2) begin
      advance[qp_s2] <= '0;
    end else if (commit_s2 && !advance[qp_s2][PSN_W]) begin
      advance[qp_s2] <= advance_next_s2;
    end
  end

  // Remember the last commit for the covers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit_s2;
    end
  end

  always_ff @(posedge clk) begin
    commit_qp_q <= qp_s2;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      // The row in the modify stage carries the reference expected PSN
      if (valid_s2_q) begin
        assert (row_s2.epsn == epsn_s2);
        assert (mod_valid && mod_qpn == op_s2_q.qpn && mod_tag == op_s2_q.kind);
      end

      // A commit takes the expected PSN of a serving QP, once, and advances past it
      if (commit_s2) begin
        assert (info_in.psn == epsn_s2);
        assert (serving_s2 && pmtu_valid_s2);
        assert (step_s2 != '0);
        assert (write_s2 && row_new_s2.epsn == epsn_next_s2);
        assert (ring_commit_s2 && !ring_squash_s2);
      end

      // Nothing else moves the expected PSN
      if (valid_s2_q && write_s2 && !is_config_s2 && !commit_s2) begin
        assert (row_new_s2.epsn == row_s2.epsn);
      end

      // Reach Write and Send commits, back-to-back commits on one QP and a QP that commits its
      // whole PSN space
      cover (commit_s2 && info_in.is_write && !info_in.is_read);
      cover (commit_s2 && info_in.is_send && !info_in.is_write && !info_in.is_read);
      cover (commit_s2 && commit_q && commit_qp_q == qp_s2);
      cover (commit_s2 && !advance[qp_s2][PSN_W] && advance_next_s2[PSN_W]);
    end
  end

endmodule
