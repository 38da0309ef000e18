// Software model that drives one engine

// The file is named for the software class, not for its package
/* verilator lint_off DECLFILENAME */
package rcz_tb_sw_pkg;

  import rcz_tb_pkg::*;
  import rcz_tb_spec_pkg::*;
  import rcz_tb_ref_pkg::*;

  // Members are set and read through handles that the lint cannot follow, and the port's pure
  // virtual prototypes use no arguments
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  // Host buffers and rings
  localparam longint unsigned RING_REGION = 64'h0000_0001_0000_0000;
  localparam longint unsigned BUFFER_REGION = 64'h0000_0002_0000_0000;
  localparam longint unsigned BUFFER_REGION_BYTES = 64'h0000_0000_4000_0000;
  localparam longint unsigned REMOTE_VA_BASE = 64'h0000_7000_0000_0000;
  localparam int BUFFER_MR_INDEX = 1;
  localparam bit [7:0] BUFFER_MR_KEY = 8'h5c;
  localparam bit [15:0] DEFAULT_PD = 16'd1;

  // Access to one engine's register port, host memory and clock
  virtual class rcz_tb_port;
    pure virtual task reg_write(input bit [15:0] address, input bit [31:0] data,
                                output bit [1:0] resp);
    pure virtual task reg_read(input bit [15:0] address, output bit [31:0] data,
                               output bit [1:0] resp);
    pure virtual function void mem_write_line(bit [57:0] line, bit [511:0] data, bit [63:0] strobe);
    pure virtual function bit [511:0] mem_read_line(bit [57:0] line);
    pure virtual function int unsigned landed_cycle(longint unsigned address);
    pure virtual function int fence_add(longint unsigned address, longint unsigned length,
                                        int unsigned since_cycle);
    pure virtual function void fence_remove(int handle);
    pure virtual function rcz_tb_host_memory memory();
    pure virtual function int unsigned cycle();
    pure virtual task wait_cycles(int unsigned count);
  endclass

  // QP attributes for Modify
  typedef struct {
    bit [1:0] access;
    bit [47:0] dmac;
    bit [31:0] dip;
    bit [15:0] sport;
    bit [2:0] pmtu;
    int dest_qpn;
    bit [23:0] rq_psn;
    bit [23:0] sq_psn;
    bit [4:0] timeout;
    bit [2:0] retry_cnt;
    bit [2:0] rnr_retry;
    bit [4:0] min_rnr_timer;
    bit [4:0] max_rd_atomic;
    bit [4:0] max_dest_rd_atomic;
  } qp_attr_t;

  function automatic qp_attr_t default_attributes();
    qp_attr_t attr;
    attr = '{default: 0};
    attr.access = ACCESS_REMOTE_WRITE | ACCESS_REMOTE_READ;
    attr.pmtu = 3'd5;
    attr.sport = 16'hc000;
    attr.timeout = 5'd4;
    attr.retry_cnt = 3'd7;
    attr.rnr_retry = 3'd7;
    attr.min_rnr_timer = 5'd1;
    attr.max_rd_atomic = 5'd16;
    attr.max_dest_rd_atomic = 5'd16;
    return attr;
  endfunction

  // A send WQE as software writes it
  class rcz_sw_wqe;
    bit [7:0] opcode;
    bit [7:0] flags;
    int unsigned length;
    longint unsigned local_address;
    longint unsigned remote_address;
    bit [31:0] rkey;
    byte_q_t inline_data;

    function bit is_inline();
      return flags[0] && opcode != WQE_OP_READ;
    endfunction
  endclass

  typedef struct {
    longint unsigned address;
    longint unsigned length;
    int unsigned since;
    string what;
  } fence_t;

  // One QP as software sees it
  class rcz_sw_qp;
    int qpn;
    int peer_qpn;
    int unsigned sq_log;
    int unsigned rq_log;
    longint unsigned sq_base;
    longint unsigned rq_base;
    longint unsigned scq_base;
    longint unsigned rcq_base;
    bit [15:0] pd;
    qp_state_e state;
    qp_attr_t attr;
    int unsigned sq_written;
    int unsigned sq_posted;
    int unsigned rq_written;
    int unsigned rq_posted;
    int unsigned scq_next;
    int unsigned rcq_next;
    rcz_sw_wqe sq_pending[$];
    rcz_sw_wqe sq_outstanding[int];
    longint unsigned rq_address[int];
    int unsigned rq_length[int];
    int unsigned last_cqe_cycle;

    function int unsigned sq_entries();
      return 32'd1 << sq_log;
    endfunction

    function int unsigned rq_entries();
      return 32'd1 << rq_log;
    endfunction

    // Free SQ slots: a slot is reused only after its CQE was read
    function int unsigned sq_free();
      return sq_entries() - (sq_written - scq_next);
    endfunction

    function int unsigned rq_free();
      return rq_entries() - (rq_written - rcq_next);
    endfunction
  endclass

  class rcz_tb_sw;
    string name;
    int side;
    rcz_tb_port port;
    rcz_tb_ref model;
    rcz_tb_rand rng;
    bit verbose;

    bit [47:0] mac;
    bit [31:0] ip;
    rcz_sw_qp qps[int];
    fence_t fences[$];
    bit fences_on = 1'b1;
    longint unsigned ring_next = RING_REGION;
    longint unsigned buffer_next = BUFFER_REGION;
    bit [31:0] cache[bit [15:0]];
    int unsigned command_timeout = 200000;
    int unsigned poll_interval = 8;
    bit polling;
    bit stop_polling;
    int unsigned events_seen;
    int unsigned cqes_seen;
    bit [31:0] counters[NUM_COUNTERS];
    int unsigned last_status_cycle;

    function new(int index, string engine_name, rcz_tb_port engine_port, rcz_tb_ref shared_model);
      side = index;
      name = engine_name;
      port = engine_port;
      model = shared_model;
      rng = new(instance_seed({engine_name, ".sw"}));
      verbose = verbose_default();
    endfunction

    function void note(string message);
      if (verbose) tb_note({name, ": ", message});
    endfunction

    // Registers

    task automatic write(bit [15:0] address, bit [31:0] data);
      bit [1:0] resp;
      port.reg_write(address, data, resp);
      if (resp != AXI_RESP_OKAY)
        tb_fail($sformatf("%s: write 0x%04x = 0x%08x got resp %0d", name, address, data, resp));
    endtask

    // Write a read-write register only when its value changes
    task automatic write_cached(bit [15:0] address, bit [31:0] data);
      if (cache.exists(address) && cache[address] == data) return;
      write(address, data);
      cache[address] = data;
    endtask

    task automatic read(bit [15:0] address, output bit [31:0] data);
      bit [1:0] resp;
      port.reg_read(address, data, resp);
      if (resp != AXI_RESP_OKAY)
        tb_fail($sformatf("%s: read 0x%04x got resp %0d", name, address, resp));
    endtask

    function void forget_registers();
      cache.delete();
    endfunction

    // The engine was reset: its QPs, registers and counters are gone
    function void reset_state();
      qps.delete();
      cache.delete();
      foreach (counters[i]) counters[i] = 0;
    endfunction

    // Host memory

    function void memory_write(longint unsigned address, byte_q_t data);
      bit [511:0] line_data;
      bit [63:0] strobe;
      longint unsigned line_address;
      int unsigned index = 0;
      while (index < data.size()) begin
        line_address = (address + longint'(index)) & ~64'd63;
        line_data = '0;
        strobe = '0;
        for (
            int lane = int'((address + longint'(index)) & 64'd63);
            lane < 64 && index < data.size();
            lane++
        ) begin
          line_data[8*lane+:8] = data[index];
          strobe[lane] = 1'b1;
          index++;
        end
        port.mem_write_line(58'(line_address >> 6), line_data, strobe);
      end
      model.memory_write(side, address, data);
    endfunction

    function byte_q_t memory_read(longint unsigned address, int unsigned length);
      byte_q_t data;
      bit [511:0] line_data;
      longint unsigned byte_address;
      for (int unsigned i = 0; i < length; i++) begin
        byte_address = address + longint'(i);
        if (i == 0 || byte_address[5:0] == 0)
          line_data = port.mem_read_line(58'(byte_address >> 6));
        data.push_back(line_data[8*byte_address[5:0]+:8]);
      end
      return data;
    endfunction

    function void memory_zero(longint unsigned address, int unsigned length);
      byte_q_t zeros;
      for (int unsigned i = 0; i < length; i++) zeros.push_back(8'd0);
      memory_write(address, zeros);
    endfunction

    function byte_q_t random_bytes(int unsigned length);
      byte_q_t data;
      bit [31:0] word;
      for (int unsigned i = 0; i < length; i++) begin
        if (i % 4 == 0) word = rng.next32();
        data.push_back(word[8*(i%4)+:8]);
      end
      return data;
    endfunction

    // Buffer with random contents at a random byte offset
    function longint unsigned alloc_buffer(int unsigned length, int unsigned align = 1,
                                           bit fill = 1'b1);
      longint unsigned address;
      int unsigned skew = align > 1 ? 0 : rng.below(64);
      address = (buffer_next + longint'(skew) + longint'(align) - 1) & ~(longint'(align) - 1);
      buffer_next = address + longint'(length) + 64;
      if (buffer_next > BUFFER_REGION + BUFFER_REGION_BYTES)
        tb_fail($sformatf("%s: buffer region exhausted", name));
      if (fill && length > 0) memory_write(address, random_bytes(length));
      return address;
    endfunction

    function longint unsigned alloc_ring(longint unsigned length);
      longint unsigned address = (ring_next + 4095) & ~64'd4095;
      ring_next = address + length;
      return address;
    endfunction

    function longint unsigned remote_va(longint unsigned host);
      return REMOTE_VA_BASE + (host - BUFFER_REGION);
    endfunction

    // Bring-up

    // Wait for the init sweep, then set the engine's addresses and the buffer region
    task automatic init(bit [47:0] local_mac, bit [31:0] local_ip, int unsigned num_qp,
                        int unsigned pmtu_max, int unsigned wqe_inflight);
      bit [31:0] value;
      int unsigned waited = 0;
      read(REG_STATUS, value);
      while (value[STATUS_INIT_BUSY]) begin
        port.wait_cycles(16);
        waited += 16;
        if (waited > 20000) begin
          tb_fail($sformatf("%s: init sweep still busy after %0d cycles", name, waited));
          return;
        end
        read(REG_STATUS, value);
      end
      tb_check(value == 32'd0, $sformatf("%s: STATUS 0x%08x after the sweep", name, value));
      read(REG_ID, value);
      tb_check(value == ID_VALUE, $sformatf("%s: ID 0x%08x", name, value));
      read(REG_CAPS, value);
      tb_check(value == {8'd0, 8'(POOL_SLOTS / 16), 8'(wqe_inflight), 1'b0, 3'(pmtu_code(pmtu_max
               )), 4'($clog2(num_qp))}, $sformatf(
               "%s: CAPS 0x%08x for NUM_QP %0d, PMTU_MAX %0d, WQE_INFLIGHT %0d",
               name,
               value,
               num_qp,
               pmtu_max,
               wqe_inflight
               ));
      mac = local_mac;
      ip  = local_ip;
      write(REG_LOCAL_MAC_HI, {16'd0, local_mac[47:32]});
      write(REG_LOCAL_MAC_LO, local_mac[31:0]);
      write(REG_LOCAL_IP, local_ip);
      model.set_local(side, local_mac, local_ip);
      mr_write(BUFFER_MR_INDEX, BUFFER_MR_KEY, DEFAULT_PD, ACCESS_REMOTE_WRITE | ACCESS_REMOTE_READ,
               REMOTE_VA_BASE, BUFFER_REGION_BYTES, BUFFER_REGION);
    endtask

    function bit [31:0] buffer_rkey();
      return {14'd0, 10'(BUFFER_MR_INDEX), BUFFER_MR_KEY};
    endfunction

    // Commands

    task automatic command(cmd_op_e op, output cmd_status_e status);
      bit [31:0] value;
      bit [1:0] resp;
      int unsigned waited = 0;
      port.reg_write(REG_CMD_CTRL, {28'd0, op}, resp);
      if (resp != AXI_RESP_OKAY) begin
        tb_fail($sformatf("%s: CMD_CTRL %s got resp %0d", name, op.name(), resp));
        status = CMD_BUSY;
        return;
      end
      read(REG_CMD_STATUS, value);
      while (!value[CMD_STATUS_DONE]) begin
        waited++;
        if (waited > command_timeout) begin
          tb_fail($sformatf(
                  "%s: command %s never completed (CMD_STATUS 0x%08x)", name, op.name(), value));
          status = CMD_BUSY;
          return;
        end
        read(REG_CMD_STATUS, value);
      end
      if (value[CMD_STATUS_BUSY])
        tb_fail($sformatf("%s: CMD_STATUS 0x%08x has DONE and BUSY", name, value));
      status = cmd_status_e'(value[3:0]);
      last_status_cycle = port.cycle();
      note($sformatf("command %s: %s", op.name(), status.name()));
    endtask

    task automatic command_ok(cmd_op_e op, string what);
      cmd_status_e status;
      command(op, status);
      if (status != CMD_OK) tb_fail($sformatf("%s: %s returned %s", name, what, status.name()));
    endtask

    task automatic mr_write(int index, bit [7:0] key, bit [15:0] pd, bit [1:0] access,
                            longint unsigned va, longint unsigned length, longint unsigned host);
      write_cached(REG_MR_INDEX, 32'(index));
      write_cached(REG_MR_KEY, {24'd0, key});
      write_cached(REG_MR_PD, {16'd0, pd});
      write_cached(REG_MR_ACCESS, {30'd0, access});
      write_cached(REG_MR_VA_LO, va[31:0]);
      write_cached(REG_MR_VA_HI, va[63:32]);
      write_cached(REG_MR_LENGTH, 32'(length));
      write_cached(REG_MR_HOST_LO, host[31:0]);
      write_cached(REG_MR_HOST_HI, host[63:32]);
      command_ok(CMD_MR_WRITE, $sformatf("MR write %0d", index));
      model.mr_write(side, index, key, pd, access, va, length, host);
    endtask

    // Create a QP with its rings; the CQ rings start zeroed
    task automatic create_qp(int unsigned sq_log, int unsigned rq_log, output int qpn,
                             input bit [15:0] pd = DEFAULT_PD);
      rcz_sw_qp entry = new();
      cmd_status_e status;
      bit [31:0] value;
      entry.sq_log = sq_log;
      entry.rq_log = rq_log;
      entry.pd = pd;
      entry.sq_base = alloc_ring(longint'(SQ_WQE_BYTES) << sq_log);
      entry.rq_base = alloc_ring(longint'(RQ_WQE_BYTES) << rq_log);
      entry.scq_base = alloc_ring(longint'(CQE_BYTES) << sq_log);
      entry.rcq_base = alloc_ring(longint'(CQE_BYTES) << rq_log);
      zero_rings(entry);
      write_cached(REG_Q_SQ_BASE_LO, entry.sq_base[31:0]);
      write_cached(REG_Q_SQ_BASE_HI, entry.sq_base[63:32]);
      write_cached(REG_Q_SIZES, {24'd0, 4'(rq_log), 4'(sq_log)});
      write_cached(REG_Q_RQ_BASE_LO, entry.rq_base[31:0]);
      write_cached(REG_Q_RQ_BASE_HI, entry.rq_base[63:32]);
      write_cached(REG_Q_SCQ_BASE_LO, entry.scq_base[31:0]);
      write_cached(REG_Q_SCQ_BASE_HI, entry.scq_base[63:32]);
      write_cached(REG_Q_RCQ_BASE_LO, entry.rcq_base[31:0]);
      write_cached(REG_Q_RCQ_BASE_HI, entry.rcq_base[63:32]);
      write_cached(REG_Q_PD, {16'd0, pd});
      command(CMD_CREATE, status);
      cache.delete(REG_CMD_QPN);
      if (status != CMD_OK) begin
        tb_fail($sformatf("%s: Create returned %s", name, status.name()));
        qpn = -1;
        return;
      end
      read(REG_CMD_QPN, value);
      qpn = int'(value[11:0]);
      cache[REG_CMD_QPN] = value;
      entry.qpn = qpn;
      entry.state = QPS_RST;
      qps[qpn] = entry;
      model.qp_create(side, qpn, sq_log, rq_log, entry.sq_base, entry.rq_base, entry.scq_base,
                      entry.rcq_base, pd);
      note($sformatf("created qpn %0d", qpn));
    endtask

    // Zero both CQ rings, as required before a QP leaves RST
    function void zero_rings(rcz_sw_qp entry);
      for (
          longint unsigned offset = 0; offset < (longint'(CQE_BYTES) << entry.sq_log); offset += 64
      )
      port.mem_write_line(58'((entry.scq_base + offset) >> 6), '0, '1);
      for (
          longint unsigned offset = 0; offset < (longint'(CQE_BYTES) << entry.rq_log); offset += 64
      )
      port.mem_write_line(58'((entry.rcq_base + offset) >> 6), '0, '1);
    endfunction

    // Modify; the model learns the change only when it took effect
    task automatic modify(int qpn, bit [12:0] mask, qp_state_e target, qp_attr_t attr,
                          output cmd_status_e status);
      rcz_sw_qp  entry = qps.exists(qpn) ? qps[qpn] : null;
      qp_state_e next_state;
      if ((mask & MASK_ACCESS) != 0) write_cached(REG_ATTR_ACCESS, {30'd0, attr.access});
      if ((mask & MASK_PATH) != 0) begin
        write_cached(REG_ATTR_DMAC_HI, {16'd0, attr.dmac[47:32]});
        write_cached(REG_ATTR_DMAC_LO, attr.dmac[31:0]);
        write_cached(REG_ATTR_DIP, attr.dip);
        write_cached(REG_ATTR_SPORT, {16'd0, attr.sport});
      end
      if ((mask & MASK_PMTU) != 0) write_cached(REG_ATTR_PMTU, {29'd0, attr.pmtu});
      if ((mask & MASK_DEST_QPN) != 0) write_cached(REG_ATTR_DEST_QPN, {8'd0, 24'(attr.dest_qpn)});
      if ((mask & MASK_RQ_PSN) != 0) write_cached(REG_ATTR_RQ_PSN, {8'd0, attr.rq_psn});
      if ((mask & MASK_SQ_PSN) != 0) write_cached(REG_ATTR_SQ_PSN, {8'd0, attr.sq_psn});
      if ((mask & (MASK_TIMEOUT | MASK_RETRY_CNT | MASK_RNR_RETRY | MASK_MIN_RNR_TIMER)) != 0)
        write_cached(REG_ATTR_TIMERS, {
                     11'd0,
                     attr.min_rnr_timer,
                     1'b0,
                     attr.rnr_retry,
                     1'b0,
                     attr.retry_cnt,
                     3'd0,
                     attr.timeout
                     });
      if ((mask & (MASK_MAX_RD_ATOMIC | MASK_MAX_DEST_RD_ATOMIC)) != 0)
        write_cached(REG_ATTR_RD_ATOMIC, {19'd0, attr.max_dest_rd_atomic, 3'd0, attr.max_rd_atomic
                     });
      write_cached(REG_CMD_QPN, 32'(qpn));
      write_cached(REG_CMD_MASK, {19'd0, mask});
      write_cached(REG_CMD_STATE, {29'd0, target});

      // Flush CQEs may appear before DONE is read
      if ((mask & MASK_STATE) != 0 && target == QPS_ERR) model.allow_flush(side, qpn);
      command(CMD_MODIFY, status);
      if (status != CMD_OK || entry == null) return;
      next_state = (mask & MASK_STATE) != 0 ? target : entry.state;
      model.qp_attributes(side, qpn, mask, attr.access, attr.dmac, attr.dip, attr.sport, attr.pmtu,
                          attr.dest_qpn, attr.rq_psn, attr.sq_psn, attr.timeout,
                          32'(attr.retry_cnt), 32'(attr.rnr_retry), attr.min_rnr_timer,
                          32'(attr.max_rd_atomic), 32'(attr.max_dest_rd_atomic));
      // RST to RST and ERR to ERR without the STATE bit are Modifies into RST and ERR too
      if ((mask & MASK_STATE) != 0 || next_state inside {QPS_RST, QPS_ERR}) begin
        if (next_state == QPS_RST) begin
          // CQEs written before the change stay valid; collect them, then restart the rings
          poll_qp(entry, 1'b1);
          model.qp_state(side, qpn, next_state, port.cycle());
          restart(entry);
        end else begin
          model.qp_state(side, qpn, next_state, port.cycle());
        end
      end
      if ((mask & MASK_DEST_QPN) != 0) entry.peer_qpn = attr.dest_qpn;
      entry.attr  = attr;
      entry.state = next_state;
    endtask

    task automatic modify_ok(int qpn, bit [12:0] mask, qp_state_e target, qp_attr_t attr);
      cmd_status_e status;
      modify(qpn, mask, target, attr, status);
      if (status != CMD_OK)
        tb_fail($sformatf(
                "%s: Modify of qpn %0d to %s (mask 0x%04x) returned %s",
                name,
                qpn,
                target.name(),
                mask,
                status.name()
                ));
    endtask

    // Counts restart in RST; pending WQEs are dropped
    function void restart(rcz_sw_qp entry);
      entry.sq_written = 0;
      entry.sq_posted  = 0;
      entry.rq_written = 0;
      entry.rq_posted  = 0;
      entry.scq_next   = 0;
      entry.rcq_next   = 0;
      entry.sq_pending.delete();
      entry.sq_outstanding.delete();
      entry.rq_address.delete();
      entry.rq_length.delete();
      zero_rings(entry);
    endfunction

    task automatic destroy_qp(int qpn);
      write_cached(REG_CMD_QPN, 32'(qpn));
      command_ok(CMD_DESTROY, $sformatf("Destroy of qpn %0d", qpn));
      model.qp_destroy(side, qpn);
      qps.delete(qpn);
    endtask

    task automatic query(int qpn, output qp_state_e state);
      bit [31:0] value;
      write_cached(REG_CMD_QPN, 32'(qpn));
      command_ok(CMD_QUERY, $sformatf("Query of qpn %0d", qpn));
      read(REG_CMD_STATE, value);
      state = qp_state_e'(value[2:0]);

      // Query writes the attribute and queue registers
      begin
        bit [15:0] stale[$];
        foreach (cache[address])
        if (address >= REG_CMD_STATE && address <= REG_Q_PD) stale.push_back(address);
        foreach (stale[i]) cache.delete(stale[i]);
      end
    endtask

    // Posting work

    function void write_sq_wqe(rcz_sw_qp entry, rcz_sw_wqe wqe);
      byte_q_t bytes;
      longint unsigned slot;
      bit [511:0] line_data;
      for (int i = 0; i < SQ_WQE_BYTES; i++) bytes.push_back(8'd0);
      bytes[0] = wqe.opcode;
      bytes[1] = wqe.flags;
      for (int i = 0; i < 4; i++) bytes[4+i] = 8'(wqe.length >> (8 * i));
      for (int i = 0; i < 8; i++) bytes[8+i] = 8'(wqe.local_address >> (8 * i));
      for (int i = 0; i < 8; i++) bytes[16+i] = 8'(wqe.remote_address >> (8 * i));
      for (int i = 0; i < 4; i++) bytes[24+i] = 8'(wqe.rkey >> (8 * i));
      foreach (wqe.inline_data[i]) if (i < 64) bytes[64+i] = wqe.inline_data[i];
      slot = entry.sq_base + longint'(SQ_WQE_BYTES) * longint'(32'(entry.sq_written % entry.sq_entries()));
      for (int line = 0; line < 2; line++) begin
        for (int i = 0; i < 64; i++) line_data[8*i+:8] = bytes[64*line+i];
        port.mem_write_line(58'((slot >> 6) + line), line_data, '1);
      end
    endfunction

    // Write a WQE into the SQ ring; the doorbell posts it
    function bit post_send(int qpn, rcz_sw_wqe wqe);
      rcz_sw_qp entry = qps[qpn];
      if (entry.sq_free() == 0) return 1'b0;
      write_sq_wqe(entry, wqe);
      entry.sq_outstanding[int'(entry.sq_written)] = wqe;
      entry.sq_written++;
      entry.sq_pending.push_back(wqe);
      return 1'b1;
    endfunction

    // Ring the SQ doorbell; the model learns the WQEs an accepted doorbell posts
    task automatic ring_sq(int qpn);
      rcz_sw_qp entry = qps[qpn];
      rcz_sw_wqe wqe;
      bit accepted = entry.state inside {QPS_RTS, QPS_SQD};
      if (accepted) begin
        while (entry.sq_pending.size() > 0) begin
          wqe = entry.sq_pending.pop_front();
          void'(model.post_send(
              side,
              qpn,
              entry.sq_posted,
              wqe.opcode,
              wqe.flags,
              wqe.length,
              wqe.local_address,
              wqe.remote_address,
              wqe.rkey,
              wqe.inline_data,
              port.cycle()
          ));
          entry.sq_posted++;
        end
      end else begin
        model.sq_doorbell_refused(side, qpn);
      end
      write(REG_SQ_DOORBELL, {4'd0, 12'(qpn), 16'(entry.sq_written)});
    endtask

    function bit post_receive(int qpn, longint unsigned address, int unsigned length);
      rcz_sw_qp entry = qps[qpn];
      byte_q_t bytes;
      longint unsigned slot;
      if (entry.rq_free() == 0) return 1'b0;
      for (int i = 0; i < 8; i++) bytes.push_back(8'(address >> (8 * i)));
      for (int i = 0; i < 4; i++) bytes.push_back(8'(length >> (8 * i)));
      for (int i = 0; i < 4; i++) bytes.push_back(8'd0);
      slot = entry.rq_base + longint'(RQ_WQE_BYTES) * longint'(32'(entry.rq_written % entry.rq_entries()));
      memory_write(slot, bytes);
      entry.rq_address[int'(entry.rq_written)] = address;
      entry.rq_length[int'(entry.rq_written)]  = length;
      entry.rq_written++;
      return 1'b1;
    endfunction

    task automatic ring_rq(int qpn);
      rcz_sw_qp entry = qps[qpn];
      if (entry.state != QPS_RST) begin
        while (entry.rq_posted < entry.rq_written) begin
          model.post_receive(side, qpn, entry.rq_posted, entry.rq_address[int'(entry.rq_posted)],
                             entry.rq_length[int'(entry.rq_posted)], port.cycle());
          entry.rq_posted++;
        end
      end
      write(REG_RQ_DOORBELL, {4'd0, 12'(qpn), 16'(entry.rq_written)});
    endtask

    // Completions

    function bit cqe_ready(longint unsigned base, int unsigned log_size, int unsigned count,
                           output cqe_t cqe);
      int unsigned index = count % (32'd1 << log_size);
      longint unsigned address = base + longint'(CQE_BYTES) * longint'(index);
      bit [511:0] line_data = port.mem_read_line(58'(address >> 6));
      cqe_bytes_t bytes;
      bit phase = ((count >> log_size) & 32'd1) == 0;
      for (int i = 0; i < CQE_BYTES; i++) bytes[i] = line_data[8*(int'(address[5:0])+i)+:8];
      cqe = cqe_unpack(bytes);
      return cqe.flags[0] == phase;
    endfunction

    function void add_fence(longint unsigned address, longint unsigned length, string what);
      fence_t fence;
      if (!fences_on || length == 0) return;
      fence.address = address;
      fence.length = length;
      fence.since = port.cycle();
      fence.what = what;
      fences.push_back(fence);
    endfunction

    // Read every new CQE of one QP
    function void poll_qp(rcz_sw_qp entry, bit final_pass = 1'b0);
      cqe_t cqe;
      rcz_sw_wqe wqe;
      rcz_ref_qp model_qp = model.qp(side, entry.qpn);
      while (entry.scq_next < entry.sq_posted && cqe_ready(
          entry.scq_base, entry.sq_log, entry.scq_next, cqe
      )) begin
        model.observe_cqe(side, entry.qpn, 1'b0, cqe, port.cycle(), model_qp);
        if (entry.sq_outstanding.exists(int'(entry.scq_next))) begin
          wqe = entry.sq_outstanding[int'(entry.scq_next)];
          if (!wqe.is_inline())
            add_fence(wqe.local_address, longint'(wqe.length), $sformatf(
                      "qpn %0d send WQE %0d buffer", entry.qpn, entry.scq_next));
          entry.sq_outstanding.delete(int'(entry.scq_next));
        end
        entry.scq_next++;
        entry.last_cqe_cycle = port.cycle();
        cqes_seen++;
      end
      while (entry.rcq_next < entry.rq_posted && cqe_ready(
          entry.rcq_base, entry.rq_log, entry.rcq_next, cqe
      )) begin
        model.observe_cqe(side, entry.qpn, 1'b1, cqe, port.cycle(), model_qp);
        add_fence(entry.rq_address[int'(entry.rcq_next)],
                  longint'(entry.rq_length[int'(entry.rcq_next)]), $sformatf(
                  "qpn %0d receive WQE %0d buffer", entry.qpn, entry.rcq_next));
        entry.rq_address.delete(int'(entry.rcq_next));
        entry.rq_length.delete(int'(entry.rcq_next));
        entry.rcq_next++;
        entry.last_cqe_cycle = port.cycle();
        cqes_seen++;
      end

      // A CQE beyond the posted count, or a ring entry written twice, is caught here
      if (final_pass && entry.scq_next == entry.sq_posted && cqe_ready(
              entry.scq_base, entry.sq_log, entry.scq_next, cqe
          ))
        tb_fail($sformatf(
                "%s: qpn %0d send CQE %0d written for no posted WQE: %s",
                name,
                entry.qpn,
                entry.scq_next,
                cqe_text(
                    cqe
                )
                ));
      if (final_pass && entry.rcq_next == entry.rq_posted && cqe_ready(
              entry.rcq_base, entry.rq_log, entry.rcq_next, cqe
          ))
        tb_fail($sformatf(
                "%s: qpn %0d receive CQE %0d written for no posted WQE: %s",
                name,
                entry.qpn,
                entry.rcq_next,
                cqe_text(
                    cqe
                )
                ));
    endfunction

    function void poll_all(bit final_pass = 1'b0);
      foreach (qps[qpn]) poll_qp(qps[qpn], final_pass);
    endfunction

    // Poll the CQ rings in the background
    task automatic poller();
      polling = 1'b1;
      stop_polling = 1'b0;
      while (!stop_polling) begin
        port.wait_cycles(poll_interval);
        poll_all();
      end
      polling = 1'b0;
    endtask

    // Events and counters

    task automatic drain_events();
      bit [31:0] count;
      bit [31:0] value;
      read(REG_EVENT_COUNT, count);
      if (count[31]) tb_fail($sformatf("%s: event FIFO overflowed", name));
      for (int i = 0; i < int'(count[6:0]); i++) begin
        read(REG_EVENT, value);
        if (!value[31]) begin
          tb_fail($sformatf("%s: EVENT read 0x%08x with EVENT_COUNT %0d", name, value, count[6:0]));
          break;
        end
        model.observe_event(side, event_e'(value[19:16]), int'(value[11:0]));
        events_seen++;
      end
      read(REG_EVENT, value);
      if (value != 0) tb_fail($sformatf("%s: EVENT 0x%08x after the FIFO drained", name, value));
    endtask

    task automatic read_counters();
      for (int i = 0; i < NUM_COUNTERS; i++) read(REG_COUNTER_BASE + 16'(4 * i), counters[i]);
    endtask

    task automatic read_counter(counter_e index, output bit [31:0] value);
      read(REG_COUNTER_BASE + 16'(4 * int'(index)), value);
      counters[index] = value;
    endtask

    function string counters_text();
      string text = "";
      for (int i = 0; i < NUM_COUNTERS; i++)
      if (counters[i] != 0) text = {text, $sformatf(" %s=%0d", counter_name(i), counters[i])};
      return text;
    endfunction

    // Fenced bytes must not have landed after their CQE
    function void check_fences();
      int unsigned landed;
      foreach (fences[i]) begin
        for (longint unsigned offset = 0; offset < fences[i].length; offset++) begin
          landed = port.landed_cycle(fences[i].address + offset);
          if (landed > fences[i].since) begin
            tb_fail($sformatf(
                    "%s: %s byte 0x%0h landed at cycle %0d, after its CQE was read at cycle %0d",
                    name,
                    fences[i].what,
                    fences[i].address + offset,
                    landed,
                    fences[i].since
                    ));
            break;
          end
        end
      end
    endfunction

    function int unsigned outstanding();
      int unsigned count = 0;
      foreach (qps[qpn]) count += qps[qpn].sq_posted - qps[qpn].scq_next;
      return count;
    endfunction
  endclass

  // Bring up a connected pair of QPs on two engines

  localparam bit [12:0] RTR_MASK = MASK_STATE | MASK_PATH | MASK_PMTU | MASK_DEST_QPN |
      MASK_RQ_PSN | MASK_MAX_DEST_RD_ATOMIC | MASK_MIN_RNR_TIMER;
  localparam bit [12:0] RTS_MASK = MASK_STATE | MASK_SQ_PSN | MASK_TIMEOUT | MASK_RETRY_CNT |
      MASK_RNR_RETRY | MASK_MAX_RD_ATOMIC;

  task automatic bring_to_rtr(rcz_tb_sw sw, int qpn, qp_attr_t attr);
    sw.modify_ok(qpn, MASK_STATE | MASK_ACCESS, QPS_INIT, attr);
    sw.modify_ok(qpn, RTR_MASK, QPS_RTR, attr);
  endtask

  // Modify both ends through RST, INIT, RTR and RTS with each other's PSNs
  task automatic connect_pair(rcz_tb_sw sw_a, rcz_tb_sw sw_b, int qpn_a, int qpn_b,
                              qp_attr_t attr_a, qp_attr_t attr_b);
    qp_attr_t attr[2];
    rcz_tb_sw sw[2];
    int qpn[2];
    sw[0] = sw_a;
    sw[1] = sw_b;
    qpn[0] = qpn_a;
    qpn[1] = qpn_b;
    attr[0] = attr_a;
    attr[1] = attr_b;
    attr[0].dmac = sw_b.mac;
    attr[0].dip = sw_b.ip;
    attr[0].dest_qpn = qpn_b;
    attr[0].rq_psn = attr_b.sq_psn;
    attr[1].dmac = sw_a.mac;
    attr[1].dip = sw_a.ip;
    attr[1].dest_qpn = qpn_a;
    attr[1].rq_psn = attr_a.sq_psn;
    sw_a.model.connect(sw_a.side, qpn_a, qpn_b);
    fork
      bring_to_rtr(sw[0], qpn[0], attr[0]);
      bring_to_rtr(sw[1], qpn[1], attr[1]);
    join

    // Both ends answer before either sends
    fork
      sw[0].modify_ok(qpn[0], RTS_MASK, QPS_RTS, attr[0]);
      sw[1].modify_ok(qpn[1], RTS_MASK, QPS_RTS, attr[1]);
    join
  endtask

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on DECLFILENAME */
