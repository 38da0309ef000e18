// Test environment of the two-engine testbench

// The file is named for the environment class, not for its package
/* verilator lint_off DECLFILENAME */
package rcz_tb_env_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;
  import rcz_tb_sw_pkg::*;

  typedef rcz_tb_frame frame_q_t[$];

  // Port signals in the first cycle after a reset
  typedef struct packed {
    bit axil_arvalid;
    bit axil_awvalid;
    bit axil_wvalid;
    bit mac_rx_tvalid;
    bit mac_tx_tready;
    bit exc_tready;
    bit axi_arready;
    bit axi_awready;
    bit axi_wready;
  } first_cycle_t;

  // What waits at a port: stall cycles so far on AR, AW, W and mac_tx, and the reads and write
  // responses the host owes now
  typedef enum int {
    WAIT_AR,
    WAIT_AW,
    WAIT_W,
    WAIT_R,
    WAIT_B,
    WAIT_TX
  } port_wait_e;

  // What a test sees of the testbench; side 0 is engine A, side 1 engine B
  // Prototypes of pure virtual methods use no arguments
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  virtual class rcz_tb_env;
    rcz_tb_sw sw[2];
    rcz_tb_ref model;
    int unsigned num_qp;
    int unsigned pmtu_max;
    int unsigned wqe_inflight;
    string test_name;

    // Clock
    pure virtual function int unsigned cycle();
    pure virtual task wait_cycles(int unsigned count);
    pure virtual function void set_timeout(int unsigned cycles);

    // Link; direction 0 carries A to B, direction 1 B to A
    pure virtual function int link_rule(int direction, link_action_e action, int opcode, int dqpn,
                                        int psn, int nth, int syndrome_class);
    pure virtual function int link_rule_fired(int direction, int handle);
    pure virtual function void link_faults(int direction, int unsigned drop, int unsigned duplicate,
                                           int unsigned delay, int unsigned corrupt);
    pure virtual function void link_latency(int unsigned cycles);
    pure virtual function int unsigned link_count(int direction, link_action_e action, int opcode,
                                                  int dqpn, int psn);
    pure virtual function bit link_idle();
    pure virtual function int link_hold_rule(int direction, int opcode, int dqpn, int psn, int nth,
                                             int syndrome_class);
    pure virtual function void link_release(int direction, int handle, bit discard);
    pure virtual function void link_queue_limit(int direction, int unsigned frames);

    // Stream backpressure: ready gaps on mac_tx and exc, valid gaps on mac_rx
    pure virtual function void tx_ready_gap(int side, int unsigned permille);
    pure virtual function void rx_valid_gap(int side, int unsigned permille);
    pure virtual function void exc_ready_gap(int side, int unsigned permille);

    // Host memory
    pure virtual function void mem_fixed(int side, int unsigned read_latency,
                                         int unsigned write_latency);
    pure virtual function void mem_random(int side, int unsigned ready_gap, int unsigned valid_gap,
                                          int unsigned latency_min, int unsigned latency_max);
    pure virtual function void mem_write_gap(int side, int unsigned permille);
    pure virtual function void mem_aw_hold(int side, bit enable);
    pure virtual function void mem_b_hold(int side, bit enable);
    pure virtual function void mem_ar_hold(int side, bit enable);
    pure virtual function int unsigned port_waits(int side, port_wait_e what);
    pure virtual function int mem_arm_error(int side, bit is_write, longint unsigned address,
                                            longint unsigned length, bit [1:0] resp);
    pure virtual function void mem_read_interleave(int side, bit enable);
    pure virtual function int mem_arm_read_beats(int side, longint unsigned address,
                                                 longint unsigned length, bit [1:0] resp);
    pure virtual function bit mem_error_fired(int side, int handle);
    pure virtual function void mem_read_rate(int side, int unsigned permille);
    pure virtual function int mem_arm_read_hold(int side, longint unsigned address,
                                                int unsigned nth, int unsigned cycles);
    pure virtual function int unsigned mem_read_hold_fired(int side, int handle);
    pure virtual function void mem_watch_read(int side, longint unsigned address);
    pure virtual function int unsigned mem_read_cycle(int side, longint unsigned address,
                                                      int unsigned nth);

    // Register port
    pure virtual function void axil_delay(int side, int unsigned cycles);
    pure virtual task axil_access(int side, bit is_write, bit [15:0] address, bit [31:0] data,
                                  output bit [31:0] read_data, output bit [1:0] resp);

    // Exception stream and frame injection on mac_rx
    pure virtual function int unsigned exc_received(int side);
    pure virtual function void inject(int side, byte_q_t bytes, bit bad);
    pure virtual function bit inject_idle(int side);

    // Frame records at the engine ports
    pure virtual function frame_q_t tx_log(int side);
    pure virtual function frame_q_t rx_log(int side);
    pure virtual function int unsigned tx_frames(int side);
    pure virtual function int unsigned rx_frames(int side);
    pure virtual function void keep_logs(bit enable);

    // Reset of one engine and its models; hold is the cycles rst_n stays low
    pure virtual task reset_engine(int side, int unsigned hold);
    pure virtual function int unsigned reset_release_cycle(int side);
    pure virtual function int unsigned rx_ready_first_cycle(int side);
    pure virtual function int unsigned host_valid_cycles_since(int side, int unsigned from_cycle);
    pure virtual function bit irq(int side);
    pure virtual function first_cycle_t first_cycle_ports(int side);

    // Bring up both engines after the first reset
    pure virtual task start();

    // Close the capture and check it; a missing tool or script fails
    pure virtual task capture_check(output bit ok);
  endclass
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
