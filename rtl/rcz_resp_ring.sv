// Responder request ring with replay

module rcz_resp_ring
  import rcz_pkg::*;
  import rcz_resp_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ring_enable,
    input  logic                         rx_resp_req_valid,
    output logic                         resp_rx_req_ready,
    input  qpn_t                         rx_resp_req_qpn,
    input  tag_t                         rx_resp_req_tag,
    output logic                         ring_decode_valid,
    output logic      [RING_INDEX_W-1:0] ring_decode_slot,
    input  logic                         decode_ring_valid,
    input  logic      [RING_INDEX_W-1:0] decode_ring_slot,
    input  req_info_t                    decode_ring_info,
    output logic                         ring_issue_valid,
    output qpn_t                         ring_issue_qpn,
    output logic      [RING_INDEX_W-1:0] ring_issue_slot,
    output logic                         ring_epoch,
    input  logic                         issue_ring_take,
    input  logic      [RING_INDEX_W-1:0] load_ring_slot,
    output req_info_t                    ring_load_info,
    input  logic                         modify_ring_commit,
    output logic                         ring_commit_valid,
    output tag_t                         ring_commit_tag,
    input  logic                         modify_ring_squash,
    input  qpn_t                         modify_ring_squash_qpn,
    input  logic                         modify_ring_wake,
    input  qpn_t                         modify_ring_wake_qpn,
    output logic                         ring_stalled
);

  localparam int IndexWidth = $clog2(DEPTH);
  localparam int PointerWidth = IndexWidth + 1;

  // Check parameters
  if (DEPTH < 2 || DEPTH > (1 << RING_INDEX_W) || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("DEPTH must be a power of two from 2 to 16");
  end

  logic      [PointerWidth-1:0] write_q;
  logic      [PointerWidth-1:0] issue_q;
  logic      [PointerWidth-1:0] commit_q;
  logic                         accept;
  logic                         epoch_q;
  logic                         stall_q;
  qpn_t                         stall_qpn_q;
  qpn_t                         ring_qpn    [DEPTH];
  tag_t                         ring_tag    [DEPTH];
  req_info_t                    ring_info   [DEPTH];

  // Take headers while a slot is free
  assign resp_rx_req_ready = ring_enable && (PointerWidth'(write_q - commit_q) != PointerWidth'(DEPTH));
  assign accept = rx_resp_req_valid && resp_rx_req_ready;

  assign ring_decode_valid = accept;
  assign ring_decode_slot = RING_INDEX_W'(write_q[IndexWidth-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
    end else if (accept) begin
      write_q <= write_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      ring_qpn[write_q[IndexWidth-1:0]] <= rx_resp_req_qpn;
      ring_tag[write_q[IndexWidth-1:0]] <= rx_resp_req_tag;
    end
  end

  // Store the decoded request two cycles later
  always_ff @(posedge clk) begin
    if (decode_ring_valid) begin
      ring_info[decode_ring_slot[IndexWidth-1:0]] <= decode_ring_info;
    end
  end

  // Offer the next request unless a Send or Read waits
  assign ring_issue_valid = (issue_q != write_q) && !stall_q;
  assign ring_issue_qpn = ring_qpn[issue_q[IndexWidth-1:0]];
  assign ring_issue_slot = RING_INDEX_W'(issue_q[IndexWidth-1:0]);
  assign ring_epoch = epoch_q;

  // A squashed request is the oldest one not committed, so issue restarts from it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else if (modify_ring_squash) begin
      issue_q <= commit_q;
    end else if (issue_ring_take) begin
      issue_q <= issue_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
    end else if (modify_ring_commit) begin
      commit_q <= commit_q + 1'b1;
    end
  end

  // Oldest request not committed yet
  assign ring_commit_valid = commit_q != write_q;
  assign ring_commit_tag   = ring_tag[commit_q[IndexWidth-1:0]];

  // Flip the epoch so younger request ops already issued are ignored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
    end else if (modify_ring_squash) begin
      epoch_q <= !epoch_q;
    end
  end

  // Hold requests until an op of the waiting QP may have changed its row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else if (modify_ring_squash) begin
      stall_q <= 1'b1;
    end else if (modify_ring_wake && modify_ring_wake_qpn == stall_qpn_q) begin
      stall_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (modify_ring_squash) begin
      stall_qpn_q <= modify_ring_squash_qpn;
    end
  end

  assign ring_stalled = stall_q;

  // Hand the decoded request to the op one stage before modify
  always_comb begin
    if (decode_ring_valid && decode_ring_slot == load_ring_slot) begin
      ring_load_info = decode_ring_info;
    end else begin
      ring_load_info = ring_info[load_ring_slot[IndexWidth-1:0]];
    end
  end

endmodule
