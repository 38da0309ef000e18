// Receive disposition table

module rcz_rx_disp
  import rcz_pkg::*;
  import rcz_rx_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            resp_rx_disp_valid,
    output logic            rx_resp_disp_ready,
    input  disposition_t    resp_rx_disp,
    input  logic            retx_rx_disp_valid,
    output logic            rx_retx_disp_ready,
    input  disposition_t    retx_rx_disp,
    input  logic            classify_disp_self_valid_s5,
    // verilator lint_off UNUSEDSIGNAL
    // The table is indexed by the low tag bits, which tags in flight never share.
    input  tag_t            classify_disp_self_tag_s5,
    // verilator lint_on UNUSEDSIGNAL
    input  tag_t            drain_disp_issue_tag,
    input  logic            drain_disp_issue,
    output logic            disp_drain_valid,
    output disp_kind_e      disp_drain_kind,
    output rx_disp_target_t disp_drain_target
);

  typedef logic [DISP_INDEX_W-1:0] index_t;

  logic                             ready_q;
  logic                             resp_fire;
  logic                             retx_fire;
  logic                             resp_write;
  logic                             retx_write;
  logic                             collide;
  logic                             hold_valid_q;
  disposition_t                     hold_q;
  logic                             ram_write;
  // verilator lint_off UNUSEDSIGNAL
  // Only write dispositions reach the RAM, so their kind is not stored.
  disposition_t                     ram_disp;
  // verilator lint_on UNUSEDSIGNAL
  rx_disp_target_t                  ram_target;

  logic            [DISP_SLOTS-1:0] entry_valid_q;
  disp_kind_e                       entry_kind_q     [DISP_SLOTS];
  logic            [DISP_SLOTS-1:0] set_resp;
  logic            [DISP_SLOTS-1:0] set_retx;
  logic            [DISP_SLOTS-1:0] set_ram;
  logic            [DISP_SLOTS-1:0] set_self;
  logic            [DISP_SLOTS-1:0] clear;

  index_t                           issue_index;
  index_t                           issue_index_next;
  rx_disp_target_t                  ram_rd_data;
  logic                             last_valid_q;
  tag_t                             last_tag_q;
  rx_disp_target_t                  last_target_q;
  logic                             last_match;

  function automatic logic [DISP_SLOTS-1:0] one_hot(input logic enable, input index_t index);
    return enable ? DISP_SLOTS'(1) << index : '0;
  endfunction

  // Accept dispositions
  // Ready falls for one cycle after both ports sent a write in the same cycle.
  assign rx_resp_disp_ready = ready_q;
  assign rx_retx_disp_ready = ready_q;
  assign resp_fire = resp_rx_disp_valid && ready_q;
  assign retx_fire = retx_rx_disp_valid && ready_q;
  assign resp_write = resp_fire && (resp_rx_disp.kind == DISP_WRITE);
  assign retx_write = retx_fire && (retx_rx_disp.kind == DISP_WRITE);
  assign collide = resp_write && retx_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      ready_q      <= !collide;
      hold_valid_q <= collide;
    end
  end

  always_ff @(posedge clk) begin
    if (collide) begin
      hold_q <= retx_rx_disp;
    end
  end

  // Write one host target per cycle
  assign ram_write = hold_valid_q || resp_write || retx_write;
  assign ram_disp = hold_valid_q ? hold_q : (resp_write ? resp_rx_disp : retx_rx_disp);
  assign ram_target = '{addr: ram_disp.addr, qpn: ram_disp.qpn, gen: ram_disp.gen};

  assign issue_index = index_t'(drain_disp_issue_tag);
  assign issue_index_next = drain_disp_issue ? issue_index + 1'b1 : issue_index;

  rcz_ram_1r1w #(
      .WIDTH($bits(rx_disp_target_t)),
      .DEPTH(DISP_SLOTS),
      .HOLD (1'b0)
  ) u_targets (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(issue_index_next),
      .rd_data(ram_rd_data),
      .wr_en  (ram_write),
      .wr_addr(index_t'(ram_disp.tag)),
      .wr_data(ram_target)
  );

  // Mark entries
  // A write entry becomes valid when its target is in the RAM.
  assign set_resp = one_hot(resp_fire && !resp_write, index_t'(resp_rx_disp.tag));
  assign set_retx = one_hot(retx_fire && !retx_write, index_t'(retx_rx_disp.tag));
  assign set_ram = one_hot(ram_write, index_t'(ram_disp.tag));
  assign set_self = one_hot(classify_disp_self_valid_s5, index_t'(classify_disp_self_tag_s5));
  assign clear = one_hot(drain_disp_issue, issue_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q & ~clear) | set_resp | set_retx | set_ram | set_self;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < DISP_SLOTS; index++) begin
      if (set_resp[index]) begin
        entry_kind_q[index] <= resp_rx_disp.kind;
      end else if (set_retx[index]) begin
        entry_kind_q[index] <= retx_rx_disp.kind;
      end else if (set_ram[index]) begin
        entry_kind_q[index] <= DISP_WRITE;
      end else if (set_self[index]) begin
        entry_kind_q[index] <= DISP_DROP;
      end
    end
  end

  // The RAM is read every cycle at the next issue tag and returns data written before the
  // read. Only a target written in the cycle of that read comes back stale, and it is still
  // the newest write, which is kept aside for the cycle after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (ram_write) begin
      last_valid_q <= 1'b1;
    end else if (drain_disp_issue && last_match) begin
      last_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) begin
      last_tag_q    <= ram_disp.tag;
      last_target_q <= ram_target;
    end
  end

  assign last_match = last_valid_q && (last_tag_q == drain_disp_issue_tag);

  // Show the entry of the tag the drain issues next
  assign disp_drain_valid = entry_valid_q[issue_index];
  assign disp_drain_kind = entry_kind_q[issue_index];
  assign disp_drain_target = last_match ? last_target_q : ram_rd_data;

endmodule
