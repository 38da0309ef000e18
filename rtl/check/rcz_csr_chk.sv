// Control register checker

module rcz_csr_chk
  import rcz_pkg::*;
#(
    parameter int NUM_EVENT_PORTS = 3
) (
    input logic                            clk,
    // verilator lint_off SYNCASYNCNET
    // The design resets asynchronously on rst_n and the properties only use it to disable.
    input logic                            rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                            s_axil_awvalid,
    input logic                            s_axil_awready,
    input logic                            s_axil_wvalid,
    input logic                            s_axil_wready,
    input logic                            s_axil_bvalid,
    input logic                            s_axil_bready,
    input logic      [                1:0] s_axil_bresp,
    input logic                            s_axil_arvalid,
    input logic                            s_axil_arready,
    input logic                            s_axil_rvalid,
    input logic                            s_axil_rready,
    input logic      [               31:0] s_axil_rdata,
    input logic      [                1:0] s_axil_rresp,
    input logic                            csr_sched_sq_db_valid,
    input logic                            sched_csr_sq_db_ready,
    input doorbell_t                       csr_sched_sq_db,
    input logic                            csr_resp_rq_db_valid,
    input logic                            resp_csr_rq_db_ready,
    input doorbell_t                       csr_resp_rq_db,
    input logic                            csr_qpc_cmd_valid,
    input logic                            qpc_csr_cmd_ready,
    input cmd_req_t                        csr_qpc_cmd,
    input logic                            qpc_csr_rsp_valid,
    input logic                            qpc_csr_init_busy,
    input logic      [NUM_EVENT_PORTS-1:0] unit_csr_event_valid,
    input logic      [NUM_EVENT_PORTS-1:0] csr_unit_event_ready,
    input logic                            irq,
    input logic                            port_ready,
    input logic                            cmd_busy,
    input logic                            irq_enable,
    input logic                            fatal,
    input logic                            event_hold_valid,
    input logic                            event_push_ready,
    input logic      [                6:0] event_count,
    input logic                            event_overflow
);

  logic write_started;
  logic data_started;
  logic read_started;
  int   writes_open;
  int   data_open;
  int   reads_open;

  // Count open transactions on each channel pair
  assign write_started = s_axil_awvalid && s_axil_awready;
  assign data_started  = s_axil_wvalid && s_axil_wready;
  assign read_started  = s_axil_arvalid && s_axil_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 0;
      data_open   <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(write_started) - int'(s_axil_bvalid && s_axil_bready);
      data_open   <= data_open + int'(data_started) - int'(s_axil_bvalid && s_axil_bready);
      reads_open  <= reads_open + int'(read_started) - int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Closed port in the first cycle after reset
  ready_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !port_ready |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
        !s_axil_rvalid && csr_unit_event_ready == '0);

  // At most one request waits behind the one being answered, and responses hold until taken
  one_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 2);

  one_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) data_open <= 2);

  one_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 2);

  b_after_aw_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> writes_open >= 1 && data_open >= 1);

  r_after_ar_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open >= 1);

  b_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  r_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  bresp_code_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);

  rresp_okay_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // Doorbells and commands held until taken
  sq_db_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_sched_sq_db_valid && !sched_csr_sq_db_ready |=> csr_sched_sq_db_valid && $stable(
      csr_sched_sq_db
  ));

  rq_db_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_resp_rq_db_valid && !resp_csr_rq_db_ready |=> csr_resp_rq_db_valid && $stable(
      csr_resp_rq_db
  ));

  cmd_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_qpc_cmd_valid && !qpc_csr_cmd_ready |=> csr_qpc_cmd_valid && $stable(
      csr_qpc_cmd
  ));

  cmd_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) csr_qpc_cmd_valid |-> cmd_busy);

  rsp_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) qpc_csr_rsp_valid |-> cmd_busy);

  no_cmd_in_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    qpc_csr_init_busy |-> !csr_qpc_cmd_valid && !csr_sched_sq_db_valid && !csr_resp_rq_db_valid);

  // Event ports and FIFO
  event_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      csr_unit_event_ready
  ) && (csr_unit_event_ready & ~unit_csr_event_valid) == '0);

  event_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) event_count <= 7'd64);

  event_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_hold_valid && !event_push_ready |=> event_overflow);

  event_drop_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_hold_valid && !event_push_ready |-> event_count == 7'd64);

  // Interrupt follows the registered status
  irq_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_ready |=> irq == $past(
      irq_enable && (event_count != '0 || fatal)
  ));

  // Known control outputs
  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        csr_sched_sq_db_valid,
        csr_resp_rq_db_valid,
        csr_qpc_cmd_valid,
        csr_unit_event_ready,
        irq
      }
  ));

endmodule
