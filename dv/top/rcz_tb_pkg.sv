// Testbench package: reporting, random numbers, frames, ICRC

package rcz_tb_pkg;

  // The package holds the testbench classes, and the lint cannot follow class members that
  // models set and read through handles, nor constants kept for the tests that use them.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDPARAM */

  typedef bit [7:0] byte_q_t[$];

  // BTH opcodes of the reliable-connection transport
  localparam bit [7:0] OPC_SEND_FIRST = 8'h00;
  localparam bit [7:0] OPC_SEND_MIDDLE = 8'h01;
  localparam bit [7:0] OPC_SEND_LAST = 8'h02;
  localparam bit [7:0] OPC_SEND_LAST_IMM = 8'h03;
  localparam bit [7:0] OPC_SEND_ONLY = 8'h04;
  localparam bit [7:0] OPC_SEND_ONLY_IMM = 8'h05;
  localparam bit [7:0] OPC_WRITE_FIRST = 8'h06;
  localparam bit [7:0] OPC_WRITE_MIDDLE = 8'h07;
  localparam bit [7:0] OPC_WRITE_LAST = 8'h08;
  localparam bit [7:0] OPC_WRITE_LAST_IMM = 8'h09;
  localparam bit [7:0] OPC_WRITE_ONLY = 8'h0a;
  localparam bit [7:0] OPC_WRITE_ONLY_IMM = 8'h0b;
  localparam bit [7:0] OPC_READ_REQUEST = 8'h0c;
  localparam bit [7:0] OPC_READ_RESPONSE_FIRST = 8'h0d;
  localparam bit [7:0] OPC_READ_RESPONSE_MIDDLE = 8'h0e;
  localparam bit [7:0] OPC_READ_RESPONSE_LAST = 8'h0f;
  localparam bit [7:0] OPC_READ_RESPONSE_ONLY = 8'h10;
  localparam bit [7:0] OPC_ACKNOWLEDGE = 8'h11;

  // AETH syndrome classes (bits 6:5 of the syndrome)
  localparam int AETH_CLASS_ACK = 0;
  localparam int AETH_CLASS_RNR = 1;
  localparam int AETH_CLASS_NAK = 3;

  localparam bit [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam bit [15:0] ROCE_UDP_PORT = 16'd4791;
  localparam int ETH_HEADER_BYTES = 14;
  localparam int BTH_BYTES = 12;
  localparam int RETH_BYTES = 16;
  localparam int AETH_BYTES = 4;
  localparam int ICRC_BYTES = 4;
  localparam int BEAT_BYTES = 64;

  localparam bit [1:0] AXI_RESP_OKAY = 2'b00;
  localparam bit [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam bit [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam bit [1:0] AXI_RESP_DECERR = 2'b11;
  localparam bit [1:0] AXI_BURST_FIXED = 2'b00;
  localparam bit [1:0] AXI_BURST_INCR = 2'b01;
  localparam bit [1:0] AXI_BURST_WRAP = 2'b10;

  // Reporting

  int unsigned error_count;
  int unsigned max_errors = 20;
  bit finished;

  function automatic void tb_note(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  function automatic void tb_fail(string message);
    error_count++;
    $display("[%0t] ERROR: %s", $time, message);
    if (error_count >= max_errors && !finished) begin
      $display("[%0t] too many errors, stopping", $time);
      tb_finish("error limit");
    end
  endfunction

  function automatic void tb_check(bit condition, string message);
    if (!condition) tb_fail(message);
  endfunction

  // Print the verdict and end the run; a failure exits non-zero
  function automatic void tb_finish(string test_name);
    finished = 1'b1;
    if (error_count == 0) begin
      $display("[%0t] PASS: %s", $time, test_name);
      $finish;
    end else begin
      $display("[%0t] FAIL: %s (%0d errors)", $time, test_name, error_count);
      $fatal(1, "test failed");
    end
  endfunction

  // Model logging, on with +tb_verbose
  function automatic bit verbose_default();
    return $test$plusargs("tb_verbose") != 0;
  endfunction

  // Seeds

  bit seed_known;
  longint unsigned base_seed_value;

  // Take the base seed from +tb_seed=N, else from the simulator's own seed
  function automatic longint unsigned base_seed();
    longint unsigned value;
    if (!seed_known) begin
      if ($value$plusargs("tb_seed=%d", value)) base_seed_value = value;
      else base_seed_value = longint'($urandom());
      seed_known = 1'b1;
      $display("[%0t] testbench seed %0d", $time, base_seed_value);
    end
    return base_seed_value;
  endfunction

  function automatic longint unsigned instance_seed(string name);
    longint unsigned hash = 64'hcbf29ce484222325 ^ base_seed();
    for (int i = 0; i < name.len(); i++) begin
      hash = hash ^ longint'(name[i]);
      hash = hash * 64'h00000100000001b3;
    end
    return hash;
  endfunction

  // xorshift64* generator, so every simulator draws the same numbers
  class rcz_tb_rand;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e3779b97f4a7c15;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next64());
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545f4914f6cdd1d;
    endfunction

    function int unsigned next32();
      return 32'(next64() >> 32);
    endfunction

    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return next32() % bound;
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(below($unsigned(high - low + 1)));
    endfunction

    function bit permille(int unsigned chance);
      return below(1000) < chance;
    endfunction
  endclass

  // Violations that a model reports, and those a self-test expects
  class rcz_tb_checker;
    string name;
    string expected[$];
    int unsigned violations;
    int unsigned expected_seen;

    function new(string checker_name);
      name = checker_name;
    endfunction

    function void expect_kind(string kind);
      expected.push_back(kind);
    endfunction

    function void report(string kind, string message);
      violations++;
      foreach (expected[i]) begin
        if (expected[i] == kind) begin
          expected.delete(i);
          expected_seen++;
          tb_note($sformatf("%s: expected %s violation seen: %s", name, kind, message));
          return;
        end
      end
      tb_fail($sformatf("%s: %s violation: %s", name, kind, message));
    endfunction
  endclass

  // AXI burst addressing

  function automatic longint unsigned axi_beat_address(longint unsigned address, bit [2:0] size,
                                                       int unsigned beat);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned aligned = address & ~(bytes - 1);
    if (beat == 0) return address;
    return aligned + longint'(beat) * bytes;
  endfunction

  // Byte lanes a beat may write, from its address and size
  function automatic bit [63:0] axi_beat_lanes(longint unsigned address, bit [2:0] size,
                                               int unsigned beat);
    longint unsigned beat_address = axi_beat_address(address, size, beat);
    longint unsigned aligned = beat_address & ~((64'd1 << size) - 1);
    int unsigned lower = 32'(beat_address[5:0]);
    int unsigned upper = 32'(aligned[5:0]) + (32'd1 << size) - 1;
    bit [63:0] lanes = '0;
    for (int unsigned lane = lower; lane <= upper && lane < BEAT_BYTES; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  function automatic longint unsigned axi_last_byte(longint unsigned address, bit [2:0] size,
                                                    bit [7:0] len);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned aligned = address & ~(bytes - 1);
    return aligned + (longint'(len) + 1) * bytes - 1;
  endfunction

  // Read beat that returned an error response, with the cycles of its AR and of its R beat
  typedef struct {
    longint unsigned address;
    int unsigned accept_cycle;
    int unsigned return_cycle;
  } read_error_t;

  class rcz_tb_axi_burst;
    int unsigned sequence_number;
    bit [3:0] id;
    bit [63:0] address;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [1:0] resp;
    bit [1:0] beat_resp[$];
    int unsigned accept_cycle;
    int unsigned ready_cycle;
    int unsigned beat;
    bit [511:0] data[$];
    bit [63:0] strobe[$];
  endclass


  // Sparse host memory of 64-byte lines, with the cycle each byte last landed
  class rcz_tb_host_memory;
    bit [511:0] lines[bit [57:0]];
    bit [63:0][31:0] stamps[bit [57:0]];

    // Give unwritten bytes a value that depends on the address
    function bit [7:0] fill_byte(longint unsigned address);
      bit [7:0] value = 8'h5a;
      for (int i = 0; i < 8; i++) value ^= address[8*i+:8];
      return value;
    endfunction

    function bit [511:0] read_line(bit [57:0] line);
      bit [511:0] data;
      if (lines.exists(line)) return lines[line];
      for (int i = 0; i < BEAT_BYTES; i++) data[8*i+:8] = fill_byte({line, 6'(i)});
      return data;
    endfunction

    function void write_line(bit [57:0] line, bit [511:0] data, bit [63:0] strobe);
      bit [511:0] value = read_line(line);
      for (int i = 0; i < BEAT_BYTES; i++) if (strobe[i]) value[8*i+:8] = data[8*i+:8];
      lines[line] = value;
    endfunction

    function void stamp_line(bit [57:0] line, bit [63:0] strobe, int unsigned cycle);
      bit [63:0][31:0] value = '0;
      if (stamps.exists(line)) value = stamps[line];
      for (int i = 0; i < BEAT_BYTES; i++) if (strobe[i]) value[i] = cycle;
      stamps[line] = value;
    endfunction

    // Cycle the byte last landed from the bus, 0 if never
    function int unsigned stamp(longint unsigned address);
      bit [57:0] line = address[63:6];
      if (!stamps.exists(line)) return 0;
      return stamps[line][address[5:0]];
    endfunction

    function bit written(longint unsigned address);
      return lines.exists(58'(address >> 6));
    endfunction

    function bit [7:0] read8(longint unsigned address);
      bit [511:0] data = read_line(address[63:6]);
      return data[8*address[5:0]+:8];
    endfunction

    function void write8(longint unsigned address, bit [7:0] value);
      bit [511:0] data = '0;
      data[8*address[5:0]+:8] = value;
      write_line(address[63:6], data, 64'd1 << address[5:0]);
    endfunction

    function bit [31:0] read32(longint unsigned address);
      bit [31:0] value;
      for (int i = 0; i < 4; i++) value[8*i+:8] = read8(address + longint'(i));
      return value;
    endfunction

    function void write32(longint unsigned address, bit [31:0] value);
      for (int i = 0; i < 4; i++) write8(address + longint'(i), value[8*i+:8]);
    endfunction

    function bit [63:0] read64(longint unsigned address);
      return {read32(address + 4), read32(address)};
    endfunction

    function void write64(longint unsigned address, bit [63:0] value);
      write32(address, value[31:0]);
      write32(address + 4, value[63:32]);
    endfunction

    function byte_q_t read_bytes(longint unsigned address, int unsigned length);
      byte_q_t data;
      for (int unsigned i = 0; i < length; i++) data.push_back(read8(address + longint'(i)));
      return data;
    endfunction

    function void write_bytes(longint unsigned address, byte_q_t data);
      foreach (data[i]) write8(address + longint'(i), data[i]);
    endfunction
  endclass

  // CRC-32 (reflected 0xEDB88320), as Ethernet and the ICRC use it

  bit [31:0] crc_table[256];
  bit crc_table_ready;

  function automatic void crc_table_build();
    bit [31:0] value;
    for (int i = 0; i < 256; i++) begin
      value = 32'(i);
      repeat (8) value = value[0] ? (value >> 1) ^ 32'hedb88320 : value >> 1;
      crc_table[i] = value;
    end
    crc_table_ready = 1'b1;
  endfunction

  function automatic bit [31:0] crc32_update(bit [31:0] crc, bit [7:0] data);
    if (!crc_table_ready) crc_table_build();
    return (crc >> 8) ^ crc_table[crc[7:0]^data];
  endfunction

  // Ones' complement sum over an IPv4 header
  function automatic bit [15:0] ipv4_checksum(byte_q_t frame, int unsigned offset,
                                              int unsigned header_bytes);
    bit [31:0] sum = 0;
    for (int unsigned i = 0; i < header_bytes; i += 2) begin
      if (i != 10) sum += 32'({frame[offset+i], frame[offset+i+1]});
    end
    while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
    return ~sum[15:0];
  endfunction

  // ICRC of a RoCEv2 IPv4 frame whose last four bytes hold the ICRC
  function automatic bit [31:0] roce_icrc(byte_q_t frame);
    bit [31:0] crc = 32'hffffffff;
    int unsigned ip = ETH_HEADER_BYTES;
    int unsigned ip_header_bytes = 4 * int'(frame[ip][3:0]);
    int unsigned udp = ip + ip_header_bytes;
    int unsigned bth = udp + 8;
    bit [7:0] value;

    // Mask the variant fields, behind eight bytes of ones for the LRH
    repeat (8) crc = crc32_update(crc, 8'hff);
    for (int unsigned i = ip; i + ICRC_BYTES < frame.size(); i++) begin
      value = frame[i];
      if (i == ip + 1 || i == ip + 8 || i == ip + 10 || i == ip + 11) value = 8'hff;
      if (i == udp + 6 || i == udp + 7) value = 8'hff;
      if (i == bth + 4) value = 8'hff;
      crc = crc32_update(crc, value);
    end
    return ~crc;
  endfunction

  function automatic bit opcode_has_reth(bit [7:0] opcode);
    return opcode inside {OPC_WRITE_FIRST, OPC_WRITE_ONLY, OPC_WRITE_ONLY_IMM, OPC_READ_REQUEST};
  endfunction

  function automatic bit opcode_has_aeth(bit [7:0] opcode);
    return opcode inside {OPC_READ_RESPONSE_FIRST, OPC_READ_RESPONSE_LAST,
                          OPC_READ_RESPONSE_ONLY, OPC_ACKNOWLEDGE};
  endfunction

  function automatic string opcode_name(bit [7:0] opcode);
    case (opcode)
      OPC_SEND_FIRST: return "SEND_FIRST";
      OPC_SEND_MIDDLE: return "SEND_MIDDLE";
      OPC_SEND_LAST: return "SEND_LAST";
      OPC_SEND_ONLY: return "SEND_ONLY";
      OPC_WRITE_FIRST: return "WRITE_FIRST";
      OPC_WRITE_MIDDLE: return "WRITE_MIDDLE";
      OPC_WRITE_LAST: return "WRITE_LAST";
      OPC_WRITE_ONLY: return "WRITE_ONLY";
      OPC_READ_REQUEST: return "READ_REQUEST";
      OPC_READ_RESPONSE_FIRST: return "READ_RESP_FIRST";
      OPC_READ_RESPONSE_MIDDLE: return "READ_RESP_MIDDLE";
      OPC_READ_RESPONSE_LAST: return "READ_RESP_LAST";
      OPC_READ_RESPONSE_ONLY: return "READ_RESP_ONLY";
      OPC_ACKNOWLEDGE: return "ACK";
      default: return $sformatf("OPC_%02x", opcode);
    endcase
  endfunction

  // Frames

  typedef struct {
    int unsigned length;
    bit [47:0] dst_mac;
    bit [47:0] src_mac;
    bit [15:0] ethertype;
    bit is_ipv4;
    bit [31:0] src_ip;
    bit [31:0] dst_ip;
    bit [7:0] ip_protocol;
    bit [15:0] ip_total_length;
    bit ip_checksum_ok;
    bit is_udp;
    bit [15:0] udp_src_port;
    bit [15:0] udp_dst_port;
    bit is_roce;
    bit [7:0] opcode;
    bit solicited;
    bit [1:0] pad_count;
    bit [15:0] pkey;
    bit [23:0] dqpn;
    bit ack_request;
    bit [23:0] psn;
    bit has_reth;
    bit [63:0] reth_va;
    bit [31:0] reth_rkey;
    bit [31:0] reth_dma_length;
    bit has_aeth;
    bit [7:0] aeth_syndrome;
    bit [23:0] aeth_msn;
    int unsigned payload_offset;
    int unsigned payload_length;
    bit [31:0] icrc_wire;
    bit icrc_ok;
  } frame_info_t;

  function automatic bit [15:0] get16(byte_q_t frame, int unsigned offset);
    return {frame[offset], frame[offset+1]};
  endfunction

  function automatic bit [23:0] get24(byte_q_t frame, int unsigned offset);
    return {frame[offset], frame[offset+1], frame[offset+2]};
  endfunction

  function automatic bit [31:0] get32(byte_q_t frame, int unsigned offset);
    return {frame[offset], frame[offset+1], frame[offset+2], frame[offset+3]};
  endfunction

  function automatic frame_info_t parse_frame(byte_q_t frame);
    frame_info_t info;
    int unsigned ip = ETH_HEADER_BYTES;
    int unsigned ip_header_bytes;
    int unsigned udp;
    int unsigned bth;
    int unsigned cursor;
    int unsigned roce_end;

    info = '{default: 0};
    info.length = frame.size();
    if (frame.size() < ETH_HEADER_BYTES) return info;
    for (int i = 0; i < 6; i++) begin
      info.dst_mac = {info.dst_mac[39:0], frame[i]};
      info.src_mac = {info.src_mac[39:0], frame[6+i]};
    end
    info.ethertype = get16(frame, 12);

    // Decode IPv4 and UDP
    if (info.ethertype != ETHERTYPE_IPV4 || frame.size() < ip + 20) return info;
    if (frame[ip][7:4] != 4'd4 || frame[ip][3:0] < 4'd5) return info;
    ip_header_bytes = 4 * int'(frame[ip][3:0]);
    if (frame.size() < ip + ip_header_bytes) return info;
    info.is_ipv4 = 1'b1;
    info.ip_total_length = get16(frame, ip + 2);
    info.ip_protocol = frame[ip+9];
    info.src_ip = get32(frame, ip + 12);
    info.dst_ip = get32(frame, ip + 16);
    info.ip_checksum_ok = ipv4_checksum(frame, ip, ip_header_bytes) == get16(frame, ip + 10);
    udp = ip + ip_header_bytes;
    if (info.ip_protocol != 8'd17 || frame.size() < udp + 8) return info;
    info.is_udp = 1'b1;
    info.udp_src_port = get16(frame, udp);
    info.udp_dst_port = get16(frame, udp + 2);

    // Decode BTH and extension headers
    bth = udp + 8;
    roce_end = ip + int'(info.ip_total_length);
    if (roce_end > frame.size()) roce_end = frame.size();
    if (info.udp_dst_port != ROCE_UDP_PORT || roce_end < bth + BTH_BYTES + ICRC_BYTES) return info;
    info.is_roce = 1'b1;
    info.opcode = frame[bth];
    info.solicited = frame[bth+1][7];
    info.pad_count = frame[bth+1][5:4];
    info.pkey = get16(frame, bth + 2);
    info.dqpn = get24(frame, bth + 5);
    info.ack_request = frame[bth+8][7];
    info.psn = get24(frame, bth + 9);
    cursor = bth + BTH_BYTES;
    if (opcode_has_reth(info.opcode) && cursor + RETH_BYTES + ICRC_BYTES <= roce_end) begin
      info.has_reth = 1'b1;
      info.reth_va = {get32(frame, cursor), get32(frame, cursor + 4)};
      info.reth_rkey = get32(frame, cursor + 8);
      info.reth_dma_length = get32(frame, cursor + 12);
      cursor += RETH_BYTES;
    end
    if (opcode_has_aeth(info.opcode) && cursor + AETH_BYTES + ICRC_BYTES <= roce_end) begin
      info.has_aeth = 1'b1;
      info.aeth_syndrome = frame[cursor];
      info.aeth_msn = get24(frame, cursor + 1);
      cursor += AETH_BYTES;
    end
    info.payload_offset = cursor;
    if (roce_end >= cursor + ICRC_BYTES + int'(info.pad_count))
      info.payload_length = roce_end - cursor - ICRC_BYTES - int'(info.pad_count);
    info.icrc_wire = {frame[roce_end-1], frame[roce_end-2], frame[roce_end-3], frame[roce_end-4]};
    if (roce_end == frame.size()) info.icrc_ok = roce_icrc(frame) == info.icrc_wire;
    else begin
      byte_q_t trimmed = frame[0:roce_end-1];
      info.icrc_ok = roce_icrc(trimmed) == info.icrc_wire;
    end
    return info;
  endfunction

  function automatic string frame_summary(frame_info_t info);
    string text;
    if (!info.is_roce)
      return $sformatf("non-RoCE len=%0d ethertype=0x%04x", info.length, info.ethertype);
    text = $sformatf(
        "%s qp=0x%06x psn=0x%06x len=%0d",
        opcode_name(
            info.opcode
        ),
        info.dqpn,
        info.psn,
        info.length
    );
    if (info.has_aeth)
      text = {text, $sformatf(" syndrome=0x%02x msn=0x%06x", info.aeth_syndrome, info.aeth_msn)};
    if (!info.icrc_ok) text = {text, " bad-icrc"};
    return text;
  endfunction

  typedef struct {
    bit [47:0] dst_mac;
    bit [47:0] src_mac;
    bit [31:0] src_ip;
    bit [31:0] dst_ip;
    bit [7:0] ip_tos;
    bit [7:0] ip_ttl;
    bit [15:0] ip_id;
    bit [15:0] udp_src_port;
    bit [7:0] opcode;
    bit solicited;
    bit migreq;
    bit [15:0] pkey;
    bit [23:0] dqpn;
    bit ack_request;
    bit [23:0] psn;
    bit [63:0] reth_va;
    bit [31:0] reth_rkey;
    bit [31:0] reth_dma_length;
    bit [7:0] aeth_syndrome;
    bit [23:0] aeth_msn;
  } roce_header_t;

  function automatic roce_header_t default_header();
    roce_header_t header;
    header = '{default: 0};
    header.dst_mac = 48'h02_00_00_00_00_02;
    header.src_mac = 48'h02_00_00_00_00_01;
    header.src_ip = 32'h0a_00_00_01;
    header.dst_ip = 32'h0a_00_00_02;
    header.ip_ttl = 8'd64;
    header.udp_src_port = 16'hc000;
    header.pkey = 16'hffff;
    return header;
  endfunction

  function automatic void put16(ref byte_q_t frame, input bit [15:0] value);
    frame.push_back(value[15:8]);
    frame.push_back(value[7:0]);
  endfunction

  function automatic void put32(ref byte_q_t frame, input bit [31:0] value);
    put16(frame, value[31:16]);
    put16(frame, value[15:0]);
  endfunction

  // Build Ethernet/IPv4/UDP/BTH[/RETH|AETH]/payload/pad/ICRC
  function automatic byte_q_t build_roce_frame(roce_header_t header, byte_q_t payload);
    byte_q_t frame;
    int unsigned pad = (4 - payload.size() % 4) % 4;
    int unsigned extension = 0;
    int unsigned ip_total;
    bit [15:0] checksum;
    bit [31:0] icrc;

    if (opcode_has_reth(header.opcode)) extension += RETH_BYTES;
    if (opcode_has_aeth(header.opcode)) extension += AETH_BYTES;
    ip_total = 20 + 8 + BTH_BYTES + extension + payload.size() + pad + ICRC_BYTES;

    // Ethernet
    for (int i = 5; i >= 0; i--) frame.push_back(header.dst_mac[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.push_back(header.src_mac[8*i+:8]);
    put16(frame, ETHERTYPE_IPV4);

    // IPv4 with don't-fragment set
    frame.push_back(8'h45);
    frame.push_back(header.ip_tos);
    put16(frame, 16'(ip_total));
    put16(frame, header.ip_id);
    put16(frame, 16'h4000);
    frame.push_back(header.ip_ttl);
    frame.push_back(8'd17);
    put16(frame, 16'h0000);
    put32(frame, header.src_ip);
    put32(frame, header.dst_ip);
    checksum = ipv4_checksum(frame, ETH_HEADER_BYTES, 20);
    frame[ETH_HEADER_BYTES+10] = checksum[15:8];
    frame[ETH_HEADER_BYTES+11] = checksum[7:0];

    // UDP without checksum
    put16(frame, header.udp_src_port);
    put16(frame, ROCE_UDP_PORT);
    put16(frame, 16'(ip_total - 20));
    put16(frame, 16'h0000);

    // BTH
    frame.push_back(header.opcode);
    frame.push_back({header.solicited, header.migreq, 2'(pad), 4'd0});
    put16(frame, header.pkey);
    frame.push_back(8'h00);
    frame.push_back(header.dqpn[23:16]);
    put16(frame, header.dqpn[15:0]);
    frame.push_back({header.ack_request, 7'd0});
    frame.push_back(header.psn[23:16]);
    put16(frame, header.psn[15:0]);

    // Extension headers
    if (opcode_has_reth(header.opcode)) begin
      put32(frame, header.reth_va[63:32]);
      put32(frame, header.reth_va[31:0]);
      put32(frame, header.reth_rkey);
      put32(frame, header.reth_dma_length);
    end
    if (opcode_has_aeth(header.opcode)) begin
      frame.push_back(header.aeth_syndrome);
      frame.push_back(header.aeth_msn[23:16]);
      put16(frame, header.aeth_msn[15:0]);
    end

    // Payload, pad and ICRC, least significant byte first
    foreach (payload[i]) frame.push_back(payload[i]);
    repeat (pad) frame.push_back(8'h00);
    repeat (ICRC_BYTES) frame.push_back(8'h00);
    icrc = roce_icrc(frame);
    for (int i = 0; i < 4; i++) frame[frame.size()-4+i] = icrc[8*i+:8];
    return frame;
  endfunction

  // Stream beats

  function automatic bit [511:0] frame_beat_data(byte_q_t frame, int unsigned beat);
    bit [511:0] data = '0;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      if (beat * BEAT_BYTES + i < frame.size()) data[8*i+:8] = frame[beat*BEAT_BYTES+i];
    end
    return data;
  endfunction

  function automatic bit [63:0] frame_beat_keep(byte_q_t frame, int unsigned beat);
    bit [63:0] keep = '0;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) keep[i] = beat * BEAT_BYTES + i < frame.size();
    return keep;
  endfunction

  function automatic int unsigned frame_beats(byte_q_t frame);
    return (frame.size() + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic bit frames_equal(byte_q_t left, byte_q_t right);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[i]) if (left[i] != right[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Number of differing bits, or -1 when the lengths differ
  function automatic int bit_distance(byte_q_t left, byte_q_t right);
    int distance = 0;
    if (left.size() != right.size()) return -1;
    foreach (left[i]) distance += $countones(left[i] ^ right[i]);
    return distance;
  endfunction

  // A frame in flight through a stream model
  class rcz_tb_frame;
    byte_q_t bytes;
    frame_info_t info;
    bit [3:0] user;
    bit [1:0] mark;
    int unsigned index;
    int unsigned first_cycle;
    int unsigned last_cycle;
    int unsigned ready_cycle;
    int unsigned hold_frames;
    int unsigned hold_deadline;

    function rcz_tb_frame copy();
      rcz_tb_frame twin = new();
      twin.bytes = bytes;
      twin.info = info;
      twin.user = user;
      twin.mark = mark;
      twin.index = index;
      twin.first_cycle = first_cycle;
      twin.last_cycle = last_cycle;
      twin.ready_cycle = ready_cycle;
      return twin;
    endfunction
  endclass

  // Marks carried beside a frame for the capture's exemption list
  localparam bit [1:0] MARK_NON_ROCE = 2'b01;
  localparam bit [1:0] MARK_CORRUPTED = 2'b10;

  typedef enum int {
    LINK_PASS,
    LINK_DROP,
    LINK_DUPLICATE,
    LINK_DELAY,
    LINK_CORRUPT,
    LINK_ABORTED
  } link_action_e;

  function automatic string link_action_name(link_action_e action);
    case (action)
      LINK_PASS: return "pass";
      LINK_DROP: return "drop";
      LINK_DUPLICATE: return "duplicate";
      LINK_DELAY: return "delay";
      LINK_CORRUPT: return "corrupt";
      default: return "aborted";
    endcase
  endfunction

  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
