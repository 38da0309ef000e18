Rochlitz-RDMA interface specification
=====================================

Rochlitz-RDMA is a RoCEv2 transport engine for reliable-connection (RC) queue pairs. It
sits between a host AXI4 fabric and a 100G Ethernet MAC and carries Send, RDMA Write and
RDMA Read for 1,024 queue pairs (QPs). You post work queue elements (WQEs) in host memory,
ring doorbells over AXI4-Lite, and read the completion queue entries (CQEs) that the engine
writes back. The engine segments messages into packets, builds the Ethernet, IPv4, UDP and
InfiniBand transport headers, tracks acknowledgements, retransmits with go-back-N and serves
the responder side of every QP, duplicate Read replay included.

This document specifies what is visible at the ports and registers, so that a reference
model and its tests can be written from it alone. The queue-pair model and its state
machine follow "RDMA: Queue Pair" (sections "QP Number" and "QP state machine"). Reliable
delivery, PSN checks, MSN and end-to-end credits follow "RDMA Service Types: Reliable and
Unreliable" (sections "Reliable service", "Reliable connection (RC)", "MSN" and "End-to-end
flow control").


Overview
--------

The engine implements a subset of RC. Each QP has a send queue (SQ), a receive queue (RQ), a
send completion queue and a receive completion queue in host memory. QPN 0 and QPN 1 are
reserved and never allocated. Frames for them go to an exception stream for firmware, as do
frames the engine does not handle.

The engine runs on one clock, ``clk``, at 400 MHz. The MAC transmit and receive streams
each move one 512-bit beat per cycle. The host port is an AXI4 master with 512-bit data, and
the control port is an AXI4-Lite slave with 32-bit data.

.. code-block:: text

                        +------------------------------+
      s_axil_* -------->|  registers, commands,        |----> irq
                        |  doorbells, events           |
                        |                              |
      m_axi_ar/r <----->|  WQE fetch, payload reads    |----> mac_tx_*
      m_axi_aw/w/b <--->|  payload and CQE writes      |<---- mac_rx_*
                        |                              |----> exc_*
                        +------------------------------+

.. list-table:: Build parameters
   :header-rows: 1
   :widths: 18 12 28 42

   * - Parameter
     - Default
     - Legal values
     - Effect
   * - ``NUM_QP``
     - 1,024
     - powers of two from 64 to 4,096
     - Number of QPs. QPNs 2 to ``NUM_QP`` - 1 can be allocated.
   * - ``PMTU_MAX``
     - 4,096
     - 256, 512, 1,024, 2,048 or 4,096
     - Largest path MTU a QP may be given.
   * - ``WQE_INFLIGHT``
     - 16
     - 4, 8, 16, 32 or 64
     - Largest number of send WQEs of one QP started and not yet completed.

An illegal parameter value stops elaboration. Every other size is fixed.

.. list-table:: Fixed sizes
   :header-rows: 1
   :widths: 40 20 40

   * - Quantity
     - Value
     - Notes
   * - PSN width
     - 24 bits
     - All PSN comparisons are modulo 2\ :sup:`24`.
   * - Packet window per QP
     - 64 PSNs
     - See "Requester".
   * - WQE pool
     - 256 WQEs
     - Shared by all QPs. See "WQE pool".
   * - Memory regions
     - 1,024
     - Indexed by the upper rkey bits.
   * - Host read IDs
     - 16
     - At most 16 read bursts outstanding.
   * - Receive buffer
     - 16 KiB
     - Store-and-forward.
   * - Largest frame
     - 4,224 bytes (66 beats)
     - Larger received frames are dropped.
   * - Exception FIFO
     - 66 beats
     - One largest frame.
   * - Async event FIFO
     - 64 events
     -
   * - Read jobs per QP
     - 32
     - New and duplicate Reads together. See "Duplicates".
   * - Timer tick
     - 1,024 cycles
     - 2.56 us at 400 MHz.
   * - Counters
     - 24
     - 32 bits each.


Ports
-----

Every port name, direction and width is listed below. Output ports are driven by the
engine, input ports by its environment.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Active-low asynchronous reset. It is synchronized inside the engine.
   * - ``irq``
     - out
     - 1
     - Level interrupt. High while ``CONTROL.IRQ_ENABLE`` is 1 and either the async event
       FIFO holds an event or ``STATUS.FATAL`` is 1.

.. list-table:: MAC transmit, AXI4-Stream master
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mac_tx_tvalid``
     - out
     - 1
     - Beat valid.
   * - ``mac_tx_tready``
     - in
     - 1
     - MAC accepts the beat.
   * - ``mac_tx_tdata``
     - out
     - 512
     - Frame bytes, without FCS.
   * - ``mac_tx_tkeep``
     - out
     - 64
     - Byte valid, one bit per byte.
   * - ``mac_tx_tlast``
     - out
     - 1
     - Last beat of the frame.
   * - ``mac_tx_tuser``
     - out
     - 1
     - On the last beat, 1 marks an aborted frame that the MAC must send with a bad FCS.
       Always 0 on other beats.

.. list-table:: MAC receive, AXI4-Stream slave
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mac_rx_tvalid``
     - in
     - 1
     - Beat valid.
   * - ``mac_rx_tready``
     - out
     - 1
     - Engine accepts the beat. Low in reset, during the init sweep and while the receive
       buffer is full.
   * - ``mac_rx_tdata``
     - in
     - 512
     - Frame bytes, without FCS.
   * - ``mac_rx_tkeep``
     - in
     - 64
     - Byte valid.
   * - ``mac_rx_tlast``
     - in
     - 1
     - Last beat of the frame.
   * - ``mac_rx_tuser``
     - in
     - 1
     - On the last beat, 1 marks a frame the MAC found bad. Ignored on other beats.

.. list-table:: Exception stream, AXI4-Stream master
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``exc_tvalid``
     - out
     - 1
     - Beat valid.
   * - ``exc_tready``
     - in
     - 1
     - Firmware accepts the beat.
   * - ``exc_tdata``
     - out
     - 512
     - Frame bytes exactly as received.
   * - ``exc_tkeep``
     - out
     - 64
     - Byte valid.
   * - ``exc_tlast``
     - out
     - 1
     - Last beat of the frame.
   * - ``exc_tuser``
     - out
     - 4
     - Reason code from the table below, the same on every beat of the frame.

.. list-table:: Exception reason codes (``exc_tuser``)
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Frame
   * - 1
     - ``NOT_IPV4``
     - EtherType is not 0x0800. VLAN-tagged, IPv6, ARP and RoCEv1 frames land here.
   * - 2
     - ``IP_HEADER``
     - IPv4 version is not 4, the header has options (IHL not 5), or the packet is a fragment
       (MF set or fragment offset not 0).
   * - 3
     - ``NOT_ROCE``
     - IPv4 protocol is not UDP, or the UDP destination port is not 4791.
   * - 4
     - ``NOT_LOCAL``
     - IPv4 destination address differs from ``LOCAL_IP``.
   * - 5
     - ``MALFORMED``
     - Lengths do not agree (see "Receive classification").
   * - 6
     - ``QP0``
     - BTH destination QP is 0.
   * - 7
     - ``QP1``
     - BTH destination QP is 1.
   * - 8
     - ``BTH``
     - BTH header version is not 0, or the PKey does not match ``PKEY``.
   * - 9
     - ``OPCODE``
     - BTH opcode is neither an RC request (0x00 to 0x0C) nor an RC response (0x0D to 0x12).
       UC, UD, RD, CNP and atomic request opcodes land here.
   * - 10
     - ``UNKNOWN_QP``
     - BTH destination QP is at least ``NUM_QP`` or is not allocated.

Codes 0 and 11 to 15 are never used.

.. list-table:: Host memory, AXI4 master
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Value or meaning
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - Write address handshake.
   * - ``m_axi_awaddr``
     - out
     - 64
     - Burst address, always a multiple of 64.
   * - ``m_axi_awid``
     - out
     - 4
     - Always 0.
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus one, 0 to 63.
   * - ``m_axi_awsize``
     - out
     - 3
     - Always 6 (64 bytes).
   * - ``m_axi_awburst``
     - out
     - 2
     - Always 1 (INCR).
   * - ``m_axi_awcache``
     - out
     - 4
     - Always 0b0011 (normal, non-cacheable, bufferable).
   * - ``m_axi_awprot``
     - out
     - 3
     - Always 0b010 (unprivileged, non-secure, data).
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - Write data handshake.
   * - ``m_axi_wdata``
     - out
     - 512
     - Byte i is address (beat address + i).
   * - ``m_axi_wstrb``
     - out
     - 64
     - Bytes written. Only payload or CQE bytes are ever strobed.
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of the burst.
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - Write response handshake.
   * - ``m_axi_bid``
     - in
     - 4
     - Ignored.
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY or EXOKAY is success. SLVERR or DECERR is a write error.
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - Read address handshake.
   * - ``m_axi_araddr``
     - out
     - 64
     - Burst address, always a multiple of 64.
   * - ``m_axi_arid``
     - out
     - 4
     - 0 to 15. An ID is not reused until the last beat of its burst has returned.
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``, ``m_axi_arcache``,
       ``m_axi_arprot``
     - out
     - 8, 3, 2, 4, 3
     - As on the write channel.
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - Read data handshake.
   * - ``m_axi_rdata``
     - in
     - 512
     - Byte i is address (beat address + i).
   * - ``m_axi_rid``
     - in
     - 4
     - ID of the burst the beat belongs to.
   * - ``m_axi_rresp``
     - in
     - 2
     - OKAY or EXOKAY is success. SLVERR or DECERR marks the beat as a read error.
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of the burst.

.. list-table:: Control, AXI4-Lite slave
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - Write address handshake.
   * - ``s_axil_awaddr``
     - in
     - 16
     - Byte address. Bits 1 and 0 are ignored.
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored.
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - Write data handshake.
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - Write data and byte strobes.
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1, 1
     - Write response handshake.
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2).
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1, 1
     - Read address handshake.
   * - ``s_axil_araddr``, ``s_axil_arprot``
     - in
     - 16, 3
     - Byte address (bits 1 and 0 ignored) and protection (ignored).
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1, 1
     - Read data handshake.
   * - ``s_axil_rdata``, ``s_axil_rresp``
     - out
     - 32, 2
     - Read data, and OKAY (0). Reads never fail.

Stream rules
~~~~~~~~~~~~

The three streams share these rules:

* Byte 0 of a frame is ``tdata[7:0]`` of its first beat, and byte i of a beat is
  ``tdata[8i+7:8i]``. Multi-byte header fields are in network order, so their most
  significant byte comes first.
* ``tkeep`` is contiguous from bit 0. Every beat but the last has all 64 bits set, and the
  last beat has at least one bit set.
* Frames carry no FCS.
* A beat transfers when ``tvalid`` and ``tready`` are both high.

The engine holds ``mac_tx_tvalid`` and ``exc_tvalid`` high from the first beat of a frame to
its last. It never sends a frame shorter than 60 bytes. A frame that would be shorter (a
zero-length Send Only, 58 bytes) is padded with zero bytes after the ICRC, and the IPv4 total
length does not count the padding. The largest frame the engine sends is 4,170 bytes (an RDMA
Write First at PMTU 4,096).

If the host stalls a payload read after the engine has started a frame and a payload beat is
missing when it is due, the engine ends the frame at once. It does the same when a payload
beat returns with a read error. The ending beat has ``mac_tx_tlast`` and ``mac_tx_tuser``
set, all ``tkeep`` bits set and undefined data. The MAC must send such a frame with a bad
FCS, so that the peer drops it. After a stall the engine sends the packet again (see "Aborted
frame" under "Ordering"). After a read error the QP goes to ERR (see "Host errors").

The MAC may drop ``mac_rx_tvalid`` between beats of a frame. The engine accepts received
frames of any length from 1 byte. A frame longer than 4,224 bytes is dropped and counted in
``RX_BUF_DROPS``. The engine judges ``mac_rx_tuser`` on the last beat only.

Host memory rules
~~~~~~~~~~~~~~~~~

* Every burst is INCR with 64-byte beats, starts at a multiple of 64, has at most 64 beats and
  never crosses a 4 KiB boundary. Payload reads (send payload and Read response data) are cut
  into bursts of at most 32 beats.
* Reads fetch whole 64-byte lines. A read can therefore touch up to 63 bytes before or after
  a WQE, ring or buffer, always within the same 4 KiB page. Those bytes must be readable.
* Each outstanding read burst has its own ARID, so at most 16 read bursts are outstanding.
  Read data of different IDs may return in any order and may be interleaved beat by beat.
* Every write uses AWID 0. Write data follows the address order and bursts are never
  interleaved. Any number of writes may be outstanding.
* Host memory is little-endian. AXI data byte i belongs to address (beat address + i).

The engine relies on two properties of the fabric and host memory:

* Writes with the same AWID become visible in the order they were issued. A PCIe bridge gives
  this for posted writes. The engine depends on it so that no CQE is visible before the
  payload it covers.
* A read issued after a write's B response returns the written data.

Control port rules
~~~~~~~~~~~~~~~~~~

The AXI4-Lite port serves one write and one read at a time. Each RW register takes the bytes
whose ``wstrb`` bit is set. A write to ``SQ_DOORBELL``, ``RQ_DOORBELL`` or ``CMD_CTRL`` must
set all four strobes, and any other strobe value gets SLVERR and has no effect. A write to an
unlisted address or to a read-only register is ignored and answered OKAY. Unlisted addresses
and write-only registers read 0. Register bits outside the fields below read 0 and ignore
writes.


Reset and the init sweep
------------------------

``rst_n`` resets the whole engine. The engine has one clock domain, so this reset is the
reset of that domain. While ``rst_n`` is low, and until the internal synchronized reset is
released at most three cycles after ``rst_n`` rises, no port accepts a transfer. The table
gives each port's state in reset.

.. list-table:: Ports in reset
   :header-rows: 1
   :widths: 30 70

   * - Port
     - In reset
   * - MAC transmit
     - ``mac_tx_tvalid`` is 0. A frame in progress is cut off without ``tlast``.
   * - MAC receive
     - ``mac_rx_tready`` is 0. A frame in progress is abandoned.
   * - Exception stream
     - ``exc_tvalid`` is 0. A frame in progress is cut off.
   * - AXI4 master
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready`` and
       ``m_axi_rready`` are 0. Outstanding bursts are forgotten.
   * - AXI4-Lite slave
     - All ready and valid outputs are 0. An outstanding request is forgotten.
   * - ``irq``
     - Low.

The engine drives every valid and ready output, and ``irq``, low asynchronously when ``rst_n``
falls. Its environment must be reset with it. The MAC must discard a frame that is open in
either direction when ``rst_n`` falls, and after reset it must present received frames from
their first beat. The AXI4 fabric and the AXI4-Lite master must have no transaction outstanding
with the engine when ``rst_n`` rises, as AXI requires.

After the synchronized reset is released, the engine runs an init sweep. It writes every
context row, clears the memory-region table and fills the QPN free list with 2, 3, ...,
``NUM_QP`` - 1 in that order. The sweep ends no later than ``max(NUM_QP, 1024) + 64`` cycles
after ``rst_n`` rises. The table gives each port's behaviour during the sweep.

.. list-table:: Ports during the init sweep
   :header-rows: 1
   :widths: 30 70

   * - Port
     - During the sweep
   * - AXI4-Lite slave
     - Accepts every access. ``STATUS.INIT_BUSY`` reads 1. Reads return register values.
       Writes to ``SQ_DOORBELL``, ``RQ_DOORBELL`` and ``CMD_CTRL`` get SLVERR and have no
       effect. Other writes take effect.
   * - MAC receive
     - ``mac_rx_tready`` stays 0.
   * - MAC transmit and exception stream
     - Idle.
   * - AXI4 master
     - Idle. ``m_axi_arvalid`` and ``m_axi_awvalid`` stay 0.
   * - ``irq``
     - 0, because no event exists and ``FATAL`` is 0.

An access presented in the first cycle after ``rst_n`` rises is held by its ready signal until
the synchronized reset is released, then served under the sweep rules above. A read of
``STATUS`` at that time returns ``INIT_BUSY`` = 1. A frame presented on MAC receive at that
time waits until the sweep has ended and is then received whole.

All registers take the reset values in the register tables. Counters are 0, the event FIFO is
empty, no QP is allocated and every memory region is invalid.


Registers
---------

Registers are 32 bits wide at byte addresses on the AXI4-Lite port. The address space is
64 KiB.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 20 8 14 46

   * - Address
     - Name
     - Access
     - Reset
     - Purpose
   * - 0x0000
     - ``ID``
     - RO
     - 0x52435A01
     - Identifies the engine.
   * - 0x0004
     - ``CAPS``
     - RO
     - build
     - Build parameters.
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x00000001
     - Engine status.
   * - 0x000C
     - ``CONTROL``
     - RW
     - 0
     - Interrupt enable and fatal clear.
   * - 0x0010
     - ``LOCAL_MAC_LO``
     - RW
     - 0
     - Source MAC address, bytes 2 to 5.
   * - 0x0014
     - ``LOCAL_MAC_HI``
     - RW
     - 0
     - Source MAC address, bytes 0 and 1.
   * - 0x0018
     - ``LOCAL_IP``
     - RW
     - 0
     - IPv4 address of the engine.
   * - 0x001C
     - ``PKEY``
     - RW
     - 0x0000FFFF
     - Partition key.
   * - 0x0020
     - ``DRR_QUANTUM``
     - RW
     - 0x00001000
     - Scheduler quantum in bytes.
   * - 0x0024
     - ``TX_START``
     - RW
     - 0x00000008
     - Transmit start threshold in payload beats.
   * - 0x0028
     - ``IP_FIELDS``
     - RW
     - 0x00000040
     - IPv4 TTL and DSCP/ECN byte.
   * - 0x0040
     - ``SQ_DOORBELL``
     - WO
     -
     - Send queue producer index.
   * - 0x0044
     - ``RQ_DOORBELL``
     - WO
     -
     - Receive queue producer index.
   * - 0x0080
     - ``CMD_CTRL``
     - WO
     -
     - Starts a command.
   * - 0x0084
     - ``CMD_STATUS``
     - RO
     - 0
     - Command result.
   * - 0x0088
     - ``CMD_QPN``
     - RW
     - 0
     - QPN of the command.
   * - 0x008C
     - ``CMD_MASK``
     - RW
     - 0
     - Attribute mask of Modify.
   * - 0x0090
     - ``CMD_STATE``
     - RW
     - 0
     - Target state of Modify, current state after Query.
   * - 0x00A0 to 0x00C8
     - ``ATTR_*``
     - RW
     - 0
     - QP attributes for Modify and Query.
   * - 0x00D0 to 0x00F4
     - ``Q_*``
     - RW
     - 0
     - QP queues for Create and Query.
   * - 0x0100 to 0x0120
     - ``MR_*``
     - RW
     - 0
     - Memory region for the MR commands.
   * - 0x0140
     - ``EVENT``
     - RO
     - 0
     - Pops one async event.
   * - 0x0144
     - ``EVENT_COUNT``
     - RO
     - 0
     - Events waiting, and overflow.
   * - 0x0200 + 4i
     - ``COUNTER[i]``
     - RO
     - 0
     - Counter i, for i from 0 to 23.

The reset value of ``STATUS`` is read during the init sweep. It reads 0 once the sweep has
ended.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 20 48

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``CAPS``
     - 3:0
     - ``LOG2_NUM_QP``
     - log2(``NUM_QP``), 6 to 12.
   * -
     - 6:4
     - ``PMTU_MAX``
     - Path MTU code of ``PMTU_MAX`` (see "Path MTU codes").
   * -
     - 15:8
     - ``WQE_INFLIGHT``
     - ``WQE_INFLIGHT``.
   * -
     - 23:16
     - ``POOL_SLOTS_DIV16``
     - WQE pool size divided by 16, so 16.
   * - ``STATUS``
     - 0
     - ``INIT_BUSY``
     - The init sweep is running.
   * -
     - 1
     - ``FATAL``
     - A CQE write got an error response. Sticky until ``CONTROL.FATAL_CLEAR``.
   * -
     - 2
     - ``CMD_BUSY``
     - A command is running. Same as ``CMD_STATUS.BUSY``.
   * -
     - 3
     - ``EVENT_PENDING``
     - The async event FIFO is not empty.
   * - ``CONTROL``
     - 0
     - ``IRQ_ENABLE``
     - Enables ``irq``.
   * -
     - 1
     - ``FATAL_CLEAR``
     - Writing 1 clears ``STATUS.FATAL``. Reads 0.
   * - ``LOCAL_MAC_LO``
     - 31:0
     -
     - MAC bytes 2, 3, 4 and 5 in bits 31:24, 23:16, 15:8 and 7:0. Byte 0 is the first on
       the wire.
   * - ``LOCAL_MAC_HI``
     - 15:0
     -
     - MAC bytes 0 and 1 in bits 15:8 and 7:0.
   * - ``LOCAL_IP``
     - 31:0
     -
     - IPv4 address. Bits 31:24 hold the first byte on the wire.
   * - ``PKEY``
     - 15:0
     -
     - PKey sent in every BTH and matched on receive.
   * - ``DRR_QUANTUM``
     - 15:0
     -
     - Bytes one scheduler visit may send. A visit always sends at least one packet.
   * - ``TX_START``
     - 6:0
     -
     - Payload beats that must be buffered before a frame starts. A payload shorter than
       this starts once it is whole.
   * - ``IP_FIELDS``
     - 7:0
     - ``TTL``
     - IPv4 time to live of every frame sent.
   * -
     - 15:8
     - ``DSCP_ECN``
     - IPv4 DSCP/ECN byte of every frame sent.

For the MAC address 02:00:00:00:00:01 you write 0x0200 to ``LOCAL_MAC_HI`` and 0x00000001 to
``LOCAL_MAC_LO``. For 10.0.0.1 you write 0x0A000001 to ``LOCAL_IP``. A change of a global
register affects frames built or received after the write response. A frame whose last beat
arrives from 8 cycles before the write is accepted until its write response may be received
with either value.

Doorbells
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 20 48

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``SQ_DOORBELL``
     - 15:0
     - ``PRODUCER_INDEX``
     - Count of WQEs posted to the SQ since the QP left RST, modulo 2\ :sup:`16`.
   * -
     - 27:16
     - ``QPN``
     - QP.
   * - ``RQ_DOORBELL``
     - 15:0
     - ``PRODUCER_INDEX``
     - Count of WQEs posted to the RQ since the QP left RST, modulo 2\ :sup:`16`.
   * -
     - 27:16
     - ``QPN``
     - QP.

A doorbell sets the queue's producer index to the value written. The WQEs between the old and
the new producer index are posted. You must write the WQEs to host memory before you write
the doorbell, and you must never have more WQEs posted and not completed than the queue has
entries. If you do, the result for that QP is undefined and other QPs are not affected.

An SQ doorbell is accepted only while the QP is in RTS or SQD. Otherwise, and also for a QPN
that is out of range, reserved or not allocated, it is refused. A refused SQ doorbell leaves
the producer index unchanged, increments ``SQ_DB_REFUSED`` and pushes an ``SQ_DB_REFUSED``
event with the QPN written. An RQ doorbell is accepted in every state but RST. An RQ doorbell
for a QP in RST, or for a QPN that is out of range, reserved or not allocated, is ignored
without a count or event.

Command registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 20 48

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``CMD_CTRL``
     - 3:0
     - ``OP``
     - Command code. A write starts the command.
   * - ``CMD_STATUS``
     - 3:0
     - ``STATUS``
     - Result code of the last command.
   * -
     - 8
     - ``DONE``
     - Set when a command completes. Cleared when the next command starts.
   * -
     - 31
     - ``BUSY``
     - A command is running.
   * - ``CMD_QPN``
     - 11:0
     -
     - QPN for Modify, Query and Destroy. Create writes the allocated QPN here.
   * - ``CMD_MASK``
     - 12:0
     -
     - Attribute mask of Modify, one bit per attribute (see "Commands").
   * - ``CMD_STATE``
     - 2:0
     -
     - Target state of Modify. Query writes the current state here.

A write to ``CMD_CTRL`` while a command is running, or during the init sweep, gets SLVERR and
starts nothing. A command samples all its input registers when it starts, so later writes to
them do not affect it. Create and Query write their results into the registers when they
complete, over any value you wrote meanwhile.

QP attribute registers
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 24 10 56

   * - Address
     - Register
     - Bits
     - Meaning
   * - 0x00A0
     - ``ATTR_ACCESS``
     - 0, 1
     - Bit 0 allows remote Writes to this QP, bit 1 allows remote Reads.
   * - 0x00A4
     - ``ATTR_DMAC_LO``
     - 31:0
     - Destination MAC bytes 2 to 5, laid out as ``LOCAL_MAC_LO``.
   * - 0x00A8
     - ``ATTR_DMAC_HI``
     - 15:0
     - Destination MAC bytes 0 and 1, laid out as ``LOCAL_MAC_HI``.
   * - 0x00AC
     - ``ATTR_DIP``
     - 31:0
     - Destination IPv4 address, laid out as ``LOCAL_IP``.
   * - 0x00B0
     - ``ATTR_SPORT``
     - 15:0
     - UDP source port of every frame of the QP.
   * - 0x00B4
     - ``ATTR_PMTU``
     - 2:0
     - Path MTU code.
   * - 0x00B8
     - ``ATTR_DEST_QPN``
     - 23:0
     - Peer QPN, sent as the BTH destination QP.
   * - 0x00BC
     - ``ATTR_RQ_PSN``
     - 23:0
     - First PSN the responder expects.
   * - 0x00C0
     - ``ATTR_SQ_PSN``
     - 23:0
     - First PSN the requester sends.
   * - 0x00C4
     - ``ATTR_TIMERS``
     - 4:0
     - ``timeout``, the local ACK timeout code. 0 disables the timeout.
   * -
     -
     - 10:8
     - ``retry_cnt``, retries after a timeout or sequence error, 0 to 7.
   * -
     -
     - 14:12
     - ``rnr_retry``, retries after an RNR NAK, 0 to 6, or 7 for unlimited.
   * -
     -
     - 20:16
     - ``min_rnr_timer``, the RNR timer code this QP sends in its RNR NAKs.
   * - 0x00C8
     - ``ATTR_RD_ATOMIC``
     - 4:0
     - ``max_rd_atomic``, Reads this QP may have outstanding as requester, 0 to 16.
   * -
     -
     - 12:8
     - ``max_dest_rd_atomic``, Reads this QP serves at once as responder, 0 to 16.

.. list-table:: Path MTU codes
   :header-rows: 1
   :widths: 20 20 60

   * - Code
     - PMTU (bytes)
     - Notes
   * - 1
     - 256
     -
   * - 2
     - 512
     -
   * - 3
     - 1,024
     -
   * - 4
     - 2,048
     -
   * - 5
     - 4,096
     -
   * - 0, 6, 7
     -
     - Illegal. Modify answers ``BAD_ATTR``.

Queue registers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 26 10 52

   * - Address
     - Register
     - Bits
     - Meaning
   * - 0x00D0, 0x00D4
     - ``Q_SQ_BASE_LO``, ``_HI``
     - 31:0
     - SQ base address, bits 31:0 and 63:32. Must be a multiple of 128.
   * - 0x00D8
     - ``Q_SIZES``
     - 3:0
     - ``sq_log_size``. The SQ and the send CQ have 2\ :sup:`n` entries, n from 0 to 15.
   * -
     -
     - 7:4
     - ``rq_log_size``. The RQ and the receive CQ have 2\ :sup:`n` entries, n from 0 to 15.
   * - 0x00DC, 0x00E0
     - ``Q_RQ_BASE_LO``, ``_HI``
     - 31:0
     - RQ base address. Must be a multiple of 16.
   * - 0x00E4, 0x00E8
     - ``Q_SCQ_BASE_LO``, ``_HI``
     - 31:0
     - Send CQ base address. Must be a multiple of 32.
   * - 0x00EC, 0x00F0
     - ``Q_RCQ_BASE_LO``, ``_HI``
     - 31:0
     - Receive CQ base address. Must be a multiple of 32.
   * - 0x00F4
     - ``Q_PD``
     - 15:0
     - Protection domain of the QP.

Memory region registers
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 26 10 52

   * - Address
     - Register
     - Bits
     - Meaning
   * - 0x0100
     - ``MR_INDEX``
     - 9:0
     - Entry of the memory-region table.
   * - 0x0104
     - ``MR_KEY``
     - 7:0
     - Key tag. The region's rkey is ``MR_INDEX * 256 + MR_KEY``.
   * - 0x0108
     - ``MR_PD``
     - 15:0
     - Protection domain.
   * - 0x010C
     - ``MR_ACCESS``
     - 0, 1
     - Bit 0 allows remote Writes, bit 1 allows remote Reads.
   * - 0x0110, 0x0114
     - ``MR_VA_LO``, ``_HI``
     - 31:0
     - Start of the region as the peer addresses it.
   * - 0x0118
     - ``MR_LENGTH``
     - 31:0
     - Length of the region in bytes.
   * - 0x011C, 0x0120
     - ``MR_HOST_LO``, ``_HI``
     - 31:0
     - Host address of the region start. The region is contiguous in host memory.

Event registers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 20 48

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``EVENT``
     - 31
     - ``VALID``
     - The read returned an event and removed it from the FIFO.
   * -
     - 19:16
     - ``TYPE``
     - Event code.
   * -
     - 11:0
     - ``QPN``
     - QP the event is about.
   * - ``EVENT_COUNT``
     - 6:0
     - ``COUNT``
     - Events in the FIFO, 0 to 64.
   * -
     - 31
     - ``OVERFLOW``
     - An event was dropped because the FIFO was full. Cleared when ``EVENT_COUNT`` is
       read.

A read of ``EVENT`` with the FIFO empty returns 0. Events leave the FIFO in the order they
entered it.

.. list-table:: Async event codes
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Raised when
   * - 1
     - ``QP_FATAL``
     - A host read or write error moved the QP to ERR (see "Host errors").
   * - 2
     - ``QP_REQ_ERR``
     - The responder found an invalid request and moved the QP to ERR. Its invalid request
       NAK can leave after the event (see "Responder errors").
   * - 3
     - ``QP_ACCESS_ERR``
     - The responder found a memory-region violation and moved the QP to ERR. Its remote
       access error NAK can leave after the event.
   * - 4
     - ``SQ_DRAINED``
     - The QP is in SQD and no send WQE is in flight. Raised once per entry into SQD, no
       earlier than the Modify's completion.
   * - 5
     - ``SQ_DB_REFUSED``
     - An SQ doorbell was refused. The QPN is the one written.
   * - 6
     - ``QP_ERR``
     - The requester moved the QP to ERR because of a completion error (error NAK received,
       retry or RNR retry exceeded, bad response or bad WQE).
   * - 7
     - ``DEVICE_FATAL``
     - A CQE write got an error response. The QPN is that of the lost CQE.
   * - 8
     - ``CMD_DONE``
     - A Modify into ERR or RST completed with ``OK``.

A QP that enters ERR because of the datapath raises exactly one of events 1, 2, 3 and 6. An
error found while the QP is already in ERR or RST raises no further event. When several errors
of one QP are found before it is in ERR, the event is that of the first to reach the command
engine. Errors that different units find within a few cycles of each other can reach it in
either order, because each unit hands its errors over through a queue of its own. Datapath
errors never wait for a command, however many are found while one runs, and the errors of
different QPs take effect in any order (see "Modify" for errors found while a Modify waits).

Counters
~~~~~~~~

Each counter is 32 bits, wraps, and is cleared only by reset. Every event counts, also when
several units count events of one kind in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 20 74

   * - i
     - Name
     - Counts
   * - 0
     - ``TX_FRAMES``
     - Frames completed on MAC transmit, aborted frames included.
   * - 1
     - ``TX_ABORTS``
     - Frames ended with ``mac_tx_tuser`` set.
   * - 2
     - ``RX_FRAMES``
     - Frames completed on MAC receive, whatever their fate.
   * - 3
     - ``RX_ICRC_DROPS``
     - RoCE frames dropped for a bad ICRC.
   * - 4
     - ``RX_CSUM_DROPS``
     - IPv4 frames dropped for a bad header checksum.
   * - 5
     - ``RX_MAC_BAD``
     - Frames dropped because the MAC marked them bad.
   * - 6
     - ``RX_STATE_DROPS``
     - RoCE frames dropped because their QP's state does not take them.
   * - 7
     - ``EXC_FRAMES``
     - Frames sent on the exception stream.
   * - 8
     - ``EXC_DROPS``
     - Exception frames dropped for lack of FIFO space.
   * - 9
     - ``SQ_DB_REFUSED``
     - Refused SQ doorbells.
   * - 10
     - ``SEQ_NAKS_SENT``
     - PSN sequence error NAKs sent.
   * - 11
     - ``RNR_NAKS_SENT``
     - RNR NAKs sent.
   * - 12
     - ``DUP_REQUESTS``
     - Duplicate Send and Write packets received.
   * - 13
     - ``RETRANSMITS``
     - Rewinds taken by the requester, whatever their cause.
   * - 14
     - ``TIMEOUTS``
     - Local ACK timeouts.
   * - 15
     - ``RNR_NAKS_RCVD``
     - RNR NAKs received for a QP in RTS or SQD.
   * - 16
     - ``SEQ_NAKS_RCVD``
     - PSN sequence error NAKs received for a QP in RTS or SQD.
   * - 17
     - ``STALE_EVENTS``
     - Internal events discarded because their QP had been reset or reused since. Its value
       depends on timing.
   * - 18
     - ``HOST_RD_ERRS``
     - Read bursts with at least one error beat.
   * - 19
     - ``HOST_WR_ERRS``
     - Write responses with an error.
   * - 20
     - ``ACKS_SENT``
     - ACK frames sent (syndrome ACK, Read responses not included).
   * - 21
     - ``DUP_READS``
     - Duplicate Read requests executed again.
   * - 22
     - ``RX_BUF_DROPS``
     - Received frames longer than 4,224 bytes.
   * - 23
     - ``TX_STALE_DROPS``
     - Request packets discarded before transmission because a rewind, an RNR wait or a
       change of their QP into ERR or RST made them stale.

A frame of a QP that arrives after a datapath error and before the QP is in ERR is dropped or
ignored, and whether ``RX_STATE_DROPS``, ``RNR_NAKS_RCVD`` or ``SEQ_NAKS_RCVD`` counts it is
free.


Commands
--------

You configure QPs and memory regions with commands. The engine runs one command at a time.
To run one, you write its input registers, then write the command code to ``CMD_CTRL``, then
poll ``CMD_STATUS`` until ``DONE`` is 1 and read the result code. A read issued after the
``CMD_CTRL`` write response shows ``BUSY`` or ``DONE``.

.. list-table:: Command codes
   :header-rows: 1
   :widths: 8 18 30 44

   * - Code
     - Command
     - Inputs
     - Effect
   * - 0
     - NOP
     -
     - Completes with ``OK``.
   * - 1
     - Create
     - ``Q_*``
     - Allocates a QPN, writes it to ``CMD_QPN`` and puts the QP in RST.
   * - 2
     - Modify
     - ``CMD_QPN``, ``CMD_STATE``, ``CMD_MASK``, ``ATTR_*``
     - Changes state and attributes.
   * - 3
     - Query
     - ``CMD_QPN``
     - Writes the state to ``CMD_STATE``, the attributes to ``ATTR_*`` and the queues to
       ``Q_*``.
   * - 4
     - Destroy
     - ``CMD_QPN``
     - Frees a QP in RST.
   * - 5
     - MR write
     - ``MR_*``
     - Writes and validates a memory-region entry.
   * - 6
     - MR invalidate
     - ``MR_INDEX``
     - Invalidates a memory-region entry.

.. list-table:: Command result codes (``CMD_STATUS.STATUS``)
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Returned when
   * - 0
     - ``OK``
     - The command took effect.
   * - 1
     - ``BAD_OP``
     - The command code is 7 to 15.
   * - 2
     - ``BAD_QPN``
     - Modify, Query or Destroy names a QPN below 2, at least ``NUM_QP``, or not allocated.
   * - 3
     - ``BAD_STATE``
     - Modify asks for a transition not in the table below, Modify targets SQEr or a state
       code of 7, or Destroy finds the QP outside RST.
   * - 4
     - ``BAD_ATTR``
     - Modify lacks a required mask bit, sets a bit that the transition does not allow, or
       gives an illegal value. Create gives a misaligned base address.
   * - 5
     - ``NO_QPN``
     - Create finds the free list empty.
   * - 6
     - ``BAD_MR``
     - MR write gives a region whose ``MR_VA`` plus ``MR_LENGTH`` or ``MR_HOST`` plus
       ``MR_LENGTH`` exceeds 2\ :sup:`64`.
   * - 7
     - ``BUSY``
     - Modify from SQD to SQD changes attributes before the SQ has drained.

A command that returns anything but ``OK`` changes nothing. Checks are made in the order of
the table, and the first that fails gives the code.

Create
~~~~~~

Create takes the QPN at the head of the free list. After the init sweep the list holds 2, 3,
..., ``NUM_QP`` - 1 in that order, and Destroy appends to its tail, so a freed QPN is reused
as late as possible. The new QP is in RST. Its attributes are all 0 and its queues are those
in the ``Q_*`` registers, which no later command changes. Create checks that the four base
addresses are aligned as the queue register table requires.

Modify
~~~~~~

Modify moves a QP between states and sets attributes. ``CMD_MASK`` bit 0 (``STATE``) says
that ``CMD_STATE`` holds a target state. Without it the target is the current state and only
attributes change. Each other mask bit names an attribute to take from the ``ATTR_*``
registers. Attributes whose bit is clear keep their values.

.. list-table:: Attribute mask bits (``CMD_MASK``)
   :header-rows: 1
   :widths: 8 26 66

   * - Bit
     - Name
     - Attribute registers
   * - 0
     - ``STATE``
     - ``CMD_STATE``
   * - 1
     - ``ACCESS``
     - ``ATTR_ACCESS``
   * - 2
     - ``PATH``
     - ``ATTR_DMAC_LO``, ``ATTR_DMAC_HI``, ``ATTR_DIP``, ``ATTR_SPORT``
   * - 3
     - ``PMTU``
     - ``ATTR_PMTU``
   * - 4
     - ``DEST_QPN``
     - ``ATTR_DEST_QPN``
   * - 5
     - ``RQ_PSN``
     - ``ATTR_RQ_PSN``
   * - 6
     - ``SQ_PSN``
     - ``ATTR_SQ_PSN``
   * - 7
     - ``TIMEOUT``
     - ``ATTR_TIMERS.timeout``
   * - 8
     - ``RETRY_CNT``
     - ``ATTR_TIMERS.retry_cnt``
   * - 9
     - ``RNR_RETRY``
     - ``ATTR_TIMERS.rnr_retry``
   * - 10
     - ``MIN_RNR_TIMER``
     - ``ATTR_TIMERS.min_rnr_timer``
   * - 11
     - ``MAX_RD_ATOMIC``
     - ``ATTR_RD_ATOMIC.max_rd_atomic``
   * - 12
     - ``MAX_DEST_RD_ATOMIC``
     - ``ATTR_RD_ATOMIC.max_dest_rd_atomic``

.. list-table:: QP state codes (``CMD_STATE``)
   :header-rows: 1
   :widths: 8 12 80

   * - Code
     - State
     - Meaning
   * - 0
     - RST
     - Reset. The QP exists and does nothing.
   * - 1
     - INIT
     - Initialized. Receive WQEs can be posted.
   * - 2
     - RTR
     - Ready to receive. The responder works.
   * - 3
     - RTS
     - Ready to send. Requester and responder work.
   * - 4
     - SQD
     - Send queue drain.
   * - 5
     - SQEr
     - Send queue error. Part of the encoding only. An RC QP never enters it, because RC send
       errors move the QP to ERR, and Modify refuses it.
   * - 6
     - ERR
     - Error. Every WQE is flushed.
   * - 7
     -
     - Illegal.

The legal transitions follow the QP state machine of "RDMA: Queue Pair" with the verbs rules
for an RC QP. Besides ``STATE``, each transition requires the mask bits in the third column
and allows those in the fourth. Transitions not listed are refused with ``BAD_STATE``.

.. list-table:: Legal transitions
   :header-rows: 1
   :widths: 10 10 40 40

   * - From
     - To
     - Required bits
     - Optional bits
   * - RST
     - INIT
     - ``ACCESS``
     -
   * - INIT
     - INIT
     -
     - ``ACCESS``
   * - INIT
     - RTR
     - ``PATH``, ``PMTU``, ``DEST_QPN``, ``RQ_PSN``, ``MAX_DEST_RD_ATOMIC``,
       ``MIN_RNR_TIMER``
     - ``ACCESS``
   * - RTR
     - RTS
     - ``SQ_PSN``, ``TIMEOUT``, ``RETRY_CNT``, ``RNR_RETRY``, ``MAX_RD_ATOMIC``
     - ``ACCESS``, ``MIN_RNR_TIMER``
   * - RTS
     - RTS
     -
     - ``ACCESS``, ``MIN_RNR_TIMER``
   * - RTS
     - SQD
     -
     -
   * - SQD
     - RTS
     -
     - ``ACCESS``, ``MIN_RNR_TIMER``
   * - SQD
     - SQD
     -
     - ``ACCESS``, ``PATH``, ``TIMEOUT``, ``RETRY_CNT``, ``RNR_RETRY``, ``MAX_RD_ATOMIC``,
       ``MAX_DEST_RD_ATOMIC``, ``MIN_RNR_TIMER``
   * - any
     - RST
     -
     -
   * - any
     - ERR
     -
     -

A transition without ``STATE`` is current to current. It is legal only where the table has
that row (INIT, RTS or SQD, and RST or ERR with an empty mask). SQD to SQD with any attribute
bit returns ``BUSY`` until the QP has raised ``SQ_DRAINED``.

Values are checked only for the attributes named in the mask. ``ATTR_PMTU`` must be 1 to 5
and no larger than the ``PMTU_MAX`` code, and ``max_rd_atomic`` and ``max_dest_rd_atomic``
must be at most 16. Every other value that fits its field is legal.

The transitions have these effects:

* Into INIT, RTR, RTS or SQD the new attributes and the new state take effect together when
  the command completes.
* INIT to RTR sets the responder's expected PSN to ``rq_psn`` and its MSN to 0.
* RTR to RTS sets the requester's next PSN to ``sq_psn``. The first WQE started after it gets
  SSN 1 and the LSN is 0, so the first Send is a credit probe.
* RTS to SQD stops the start of new WQEs (see "QP states").
* Into RST the QP starts afresh. Its producer and consumer indices, PSNs, SSN, MSN, timers
  and completion queue positions restart, and its attributes and queues are kept. You must
  zero both CQ rings before the QP leaves RST (see "Host memory formats").
* Into ERR the QP flushes (see "QP states").

A Modify into ERR or into RST completes only after three conditions hold. The receive drain
must have passed every frame that arrived before the state changed, every host write queued
up to then must have its write response, and every frame of the QP started or queued for
``mac_tx`` before the change must have left, so a long hold of ``mac_tx_tready`` delays the
completion. It then pushes a ``CMD_DONE`` event. RST to
RST and ERR to ERR are Modifies of this kind too. RST to RST restarts the QP once more, and
ERR to ERR waits again for the frames that arrived before it. Every other command completes
without waiting for traffic. While a Modify waits, the engine still moves other QPs to ERR on
datapath errors and raises their events, so those events can enter the FIFO before its
``CMD_DONE``.

Query
~~~~~

Query writes the QP's state to ``CMD_STATE``, its attributes to the ``ATTR_*`` registers and
its queues to the ``Q_*`` registers. The attributes are the values last set by Modify (0
after Create), not the live PSNs.

Destroy
~~~~~~~

Destroy accepts only a QP in RST. It returns the QPN to the tail of the free list. Frames and
doorbells for the QPN are then treated as for an unallocated QP.

MR write and MR invalidate
~~~~~~~~~~~~~~~~~~~~~~~~~~

MR write fills entry ``MR_INDEX`` of the memory-region table from the ``MR_*`` registers and
marks it valid. MR invalidate marks the entry invalid and always returns ``OK``. A request
whose first packet is checked after the command's completion uses the new entry. A request
checked before may still use the old one, and a Write message that passed its check keeps its
host address for all its packets.


QP states
---------

The table gives the behaviour of each state. "Dropped" frames are counted in
``RX_STATE_DROPS``.

.. list-table::
   :header-rows: 1
   :widths: 10 15 15 15 15 30

   * - State
     - SQ doorbell
     - RQ doorbell
     - Received requests
     - Received responses
     - Requester
   * - RST
     - refused
     - ignored
     - dropped
     - dropped
     - idle
   * - INIT
     - refused
     - accepted
     - dropped
     - dropped
     - idle
   * - RTR
     - refused
     - accepted
     - served
     - dropped
     - idle. The responder sends ACKs, NAKs and Read responses.
   * - RTS
     - accepted
     - accepted
     - served
     - served
     - sends
   * - SQD
     - accepted
     - accepted
     - served
     - served
     - finishes started WQEs, starts none
   * - ERR
     - refused
     - accepted, then flushed
     - dropped
     - dropped
     - flushes

In SQD the requester sends the remaining packets of every WQE it has started, retransmissions
included, but starts no new WQE. Posted WQEs that have not started wait for the return to
RTS. Once no started WQE is left incomplete, the engine raises ``SQ_DRAINED``.

In ERR the engine flushes both queues. Every send WQE not yet completed, started or only
posted, completes with ``WR_FLUSH_ERR`` in SSN order. Every receive WQE not yet completed
completes with ``WR_FLUSH_ERR`` in RQ order, those posted while the QP is in ERR included. A
flush CQE is written only once the receive drain has passed every frame that arrived before the
state changed, so every payload write of the QP is issued ahead of it on AWID 0 and becomes
visible first. It does not wait for write responses or for the QP's frames on ``mac_tx``, so it
can be visible before the Modify's ``DONE`` and before the QP's last frame has left. A
QP that enters ERR because of an error tied to send WQE k completes its send WQEs as follows,
in SSN order:

* Each WQE before k completes with ``SUCCESS`` if the engine processed its covering ACK or
  last Read response before the QP entered ERR, and with ``WR_FLUSH_ERR`` otherwise. The
  successes form an unbroken prefix.
* WQE k completes with the error status.
* Every WQE after k completes with ``WR_FLUSH_ERR``.

A Modify into ERR by software follows the same rule with no WQE k. The send CQEs and the
receive CQEs are independent and may interleave in any order.

A Modify into ERR or RST, also one from ERR, stops the QP's Read responses at the next packet
boundary, so no response frame is cut short, and its queued read jobs send nothing. When an
error moves the QP into ERR, its outstanding read jobs still send all their responses unless
such a Modify stops them (see "Responder errors").

In RST no completion is generated for outstanding WQEs. CQEs generated before the change may
still be written, always as an in-order prefix. After the Modify into RST has completed, the
engine makes no host write for the QP and sends no frame for it until the QP is next in RTR.
After a Modify into ERR has completed, the engine sends no frame for the QP until it is next
in RTR, and only flush CQEs are still written.


Host memory formats
-------------------

Host memory structures are little-endian. Offsets are in bytes from the start of the
structure.

Rings
~~~~~

The SQ holds 2\ :sup:`sq_log_size` WQEs of 128 bytes, the RQ 2\ :sup:`rq_log_size` WQEs of
16 bytes. The send CQ has as many 32-byte entries as the SQ, and the receive CQ as many as
the RQ. WQE number c of a queue, counted from 0 since the QP left RST, sits at index
c mod 2\ :sup:`n`. Its CQE is the c-th CQE of the matching CQ and sits at the same index, at
address base + 32 * index. Because each WQE produces exactly one CQE and CQEs are written in
WQE order, a CQ cannot overflow. You must read a WQE's CQE before you post a new WQE in the
same slot.

The engine writes the CQE phase bit as 1 on the first pass through a CQ ring, 0 on the second
pass, and so on, that is the inverse of bit n of c. You zero each CQ ring before the QP
leaves RST, so an entry whose phase bit differs from the expected one has not been written
yet.

Send queue WQE
~~~~~~~~~~~~~~

A send WQE is 128 bytes. Bytes 0 to 63 are the control segment, bytes 64 to 127 the inline
segment.

.. list-table::
   :header-rows: 1
   :widths: 12 10 22 56

   * - Offset
     - Size
     - Field
     - Meaning
   * - 0
     - 1
     - ``opcode``
     - 0 RDMA Write, 2 Send, 4 RDMA Read. Other codes complete with ``LOC_QP_OP_ERR``.
   * - 1
     - 1
     - ``flags``
     - Bit 0 is ``INLINE``. Other bits are ignored.
   * - 2
     - 2
     - reserved
     - Ignored.
   * - 4
     - 4
     - ``length``
     - Message length in bytes, 0 to 2\ :sup:`31`.
   * - 8
     - 8
     - ``local_addr``
     - Host address of the payload (Send, Write) or of the Read's destination buffer.
   * - 16
     - 8
     - ``remote_addr``
     - Peer virtual address (Write, Read). Ignored for Send.
   * - 24
     - 4
     - ``rkey``
     - Peer rkey (Write, Read). Ignored for Send.
   * - 28
     - 36
     - reserved
     - Ignored.
   * - 64
     - 64
     - inline data
     - Payload of an inline Send or Write, byte i at offset 64 + i.

A Send or Write with ``INLINE`` set takes its payload from the inline segment and needs no
payload read. Its length must be at most 64. ``INLINE`` is ignored on a Read. Each WQE
describes one contiguous local buffer.

The engine checks a WQE when it starts it. A WQE with an unknown opcode, or a Read on a QP
whose ``max_rd_atomic`` is 0, completes with ``LOC_QP_OP_ERR``. A WQE longer than
2\ :sup:`31` bytes or than 2\ :sup:`22` packets at the QP's PMTU (1 GiB at PMTU 256), or an
inline WQE longer than 64 bytes, completes with ``LOC_LEN_ERR``. The packet limit keeps every
outstanding PSN range within a quarter of the PSN space, so modular compares stay exact.
Either moves the QP to ERR with a ``QP_ERR`` event.

The engine may read a posted WQE more than once, and reads it again after an RNR NAK or an ACK
timeout. You must not change a posted WQE before its CQE.

Receive queue WQE
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 10 22 56

   * - Offset
     - Size
     - Field
     - Meaning
   * - 0
     - 8
     - ``addr``
     - Host address of the receive buffer.
   * - 8
     - 4
     - ``length``
     - Buffer length in bytes.
   * - 12
     - 4
     - reserved
     - Ignored.

Completion queue entry
~~~~~~~~~~~~~~~~~~~~~~

A CQE is 32 bytes, written in one beat with exactly its 32 bytes strobed. Reserved bytes are
written as 0.

.. list-table::
   :header-rows: 1
   :widths: 12 10 22 56

   * - Offset
     - Size
     - Field
     - Meaning
   * - 0
     - 2
     - ``wqe_index``
     - Ring index of the WQE that completed.
   * - 2
     - 2
     - ``qpn``
     - QPN, upper 4 bits 0.
   * - 4
     - 1
     - ``opcode``
     - Completion opcode.
   * - 5
     - 1
     - ``status``
     - Completion status.
   * - 6
     - 1
     - ``flags``
     - Bit 0 is the phase bit. Other bits are 0.
   * - 7
     - 1
     - reserved
     -
   * - 8
     - 4
     - ``byte_len``
     - Message length for a send CQE, bytes received for a receive CQE.
   * - 12
     - 20
     - reserved
     -

A CQE whose status is not ``SUCCESS`` carries ``byte_len`` 0 and the opcode 0 in the send CQ
or 128 in the receive CQ.

.. list-table:: Completion opcodes
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Name
     - Completes
   * - 0
     - ``SEND``
     - a Send WQE
   * - 1
     - ``RDMA_WRITE``
     - an RDMA Write WQE
   * - 2
     - ``RDMA_READ``
     - an RDMA Read WQE
   * - 128
     - ``RECV``
     - a receive WQE

.. list-table:: Completion status codes
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Produced when
   * - 0
     - ``SUCCESS``
     - A Send or Write is covered by an ACK, a Read's last response is written, or a receive
       WQE holds a complete Send.
   * - 1
     - ``LOC_LEN_ERR``
     - A send WQE is too long (see "Send queue WQE"), or a Send is longer than the receive
       WQE it consumes.
   * - 2
     - ``LOC_QP_OP_ERR``
     - A send WQE has an unknown opcode or is a Read on a QP whose ``max_rd_atomic`` is 0.
   * - 4
     - ``LOC_PROT_ERR``
     - Never produced. Local buffers need no key.
   * - 5
     - ``WR_FLUSH_ERR``
     - The WQE was flushed in ERR.
   * - 7
     - ``BAD_RESP_ERR``
     - A response inside the window does not fit (see "Requester").
   * - 9
     - ``REM_INV_REQ_ERR``
     - An invalid request NAK named a PSN of the WQE.
   * - 10
     - ``REM_ACCESS_ERR``
     - A remote access error NAK named a PSN of the WQE.
   * - 11
     - ``REM_OP_ERR``
     - A remote operational error NAK named a PSN of the WQE.
   * - 12
     - ``RETRY_EXC_ERR``
     - The retry counter ran out on the WQE.
   * - 13
     - ``RNR_RETRY_EXC_ERR``
     - The RNR retry counter ran out on the WQE.
   * - 21
     - ``HOST_ERR``
     - A host read of the WQE or its payload returned an error.

Every status but ``SUCCESS`` and ``WR_FLUSH_ERR`` moves the QP to ERR.


Wire formats
------------

Every frame the engine sends or accepts is Ethernet II, IPv4 without options, UDP to port 4791,
the base transport header (BTH), an optional RDMA extended transport header (RETH) or ACK
extended transport header (AETH), the payload, 0 to 3 pad bytes and the 4-byte ICRC. Byte
offsets below count from the first byte of the frame.

Each field was checked against the scapy RoCE layer (``scapy.contrib.roce``, scapy 2.8.0) and
the tshark InfiniBand dissector (tshark 4.4). The cross-check built every opcode, every AETH
syndrome and every credit and timer code with scapy, decoded the capture with both tools and
compared the field values, and recomputed every ICRC from the rule below. The last two columns
give each tool's name for the field.

Ethernet
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 15 22 22 14 18

   * - Offset
     - Field
     - Sent
     - Checked on receive
     - scapy
     - tshark
   * - 0
     - destination MAC
     - ``ATTR_DMAC`` of the QP
     - not checked
     - ``Ether.dst``
     - ``eth.dst``
   * - 6
     - source MAC
     - ``LOCAL_MAC``
     - not checked
     - ``Ether.src``
     - ``eth.src``
   * - 12
     - EtherType
     - 0x0800
     - must be 0x0800
     - ``Ether.type``
     - ``eth.type``

IPv4
~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 15 22 22 14 18

   * - Offset
     - Field
     - Sent
     - Checked on receive
     - scapy
     - tshark
   * - 14
     - version, IHL
     - 4, 5 (byte 0x45)
     - must be 4, 5
     - ``IP.version``, ``IP.ihl``
     - ``ip.version``, ``ip.hdr_len``
   * - 15
     - DSCP/ECN
     - ``IP_FIELDS.DSCP_ECN``
     - ignored
     - ``IP.tos``
     - ``ip.dsfield``
   * - 16
     - total length
     - IPv4 packet length
     - see "Receive classification"
     - ``IP.len``
     - ``ip.len``
   * - 18
     - identification
     - 0
     - ignored
     - ``IP.id``
     - ``ip.id``
   * - 20
     - flags, fragment offset
     - DF set, offset 0 (0x4000)
     - MF and offset must be 0
     - ``IP.flags``, ``IP.frag``
     - ``ip.flags``, ``ip.frag_offset``
   * - 22
     - TTL
     - ``IP_FIELDS.TTL``
     - ignored
     - ``IP.ttl``
     - ``ip.ttl``
   * - 23
     - protocol
     - 17
     - must be 17
     - ``IP.proto``
     - ``ip.proto``
   * - 24
     - header checksum
     - computed
     - must be correct
     - ``IP.chksum``
     - ``ip.checksum``
   * - 26
     - source address
     - ``LOCAL_IP``
     - not checked
     - ``IP.src``
     - ``ip.src``
   * - 30
     - destination address
     - ``ATTR_DIP`` of the QP
     - must equal ``LOCAL_IP``
     - ``IP.dst``
     - ``ip.dst``

UDP
~~~

.. list-table::
   :header-rows: 1
   :widths: 9 15 22 22 14 18

   * - Offset
     - Field
     - Sent
     - Checked on receive
     - scapy
     - tshark
   * - 34
     - source port
     - ``ATTR_SPORT`` of the QP
     - not checked
     - ``UDP.sport``
     - ``udp.srcport``
   * - 36
     - destination port
     - 4791
     - must be 4791
     - ``UDP.dport``
     - ``udp.dstport``
   * - 38
     - length
     - IPv4 total length - 20
     - must equal IPv4 total length - 20
     - ``UDP.len``
     - ``udp.length``
   * - 40
     - checksum
     - 0
     - ignored
     - ``UDP.chksum``
     - ``udp.checksum``

Base transport header
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 15 26 18 14 18

   * - Offset, bits
     - Field
     - Sent
     - Checked on receive
     - scapy
     - tshark
   * - 42
     - opcode
     - see "Opcodes"
     - see "Receive classification"
     - ``BTH.opcode``
     - ``infiniband.bth.opcode``
   * - 43, 7
     - solicited event
     - 0
     - ignored
     - ``BTH.solicited``
     - ``infiniband.bth.se``
   * - 43, 6
     - MigReq
     - 1 (no alternate path, so the path is always migrated)
     - ignored
     - ``BTH.migreq``
     - ``infiniband.bth.m``
   * - 43, 5:4
     - pad count
     - (4 - payload length mod 4) mod 4
     - used to find the payload end
     - ``BTH.padcount``
     - ``infiniband.bth.padcnt``
   * - 43, 3:0
     - header version
     - 0
     - must be 0
     - ``BTH.version``
     - ``infiniband.bth.tver``
   * - 44
     - PKey
     - ``PKEY``
     - must match ``PKEY``
     - ``BTH.pkey``
     - ``infiniband.bth.p_key``
   * - 46
     - FECN, BECN, reserved
     - 0
     - ignored
     - ``BTH.fecn``, ``BTH.becn``, ``BTH.resv6``
     - ``infiniband.reserved`` (one 8-bit field)
   * - 47
     - destination QP
     - ``ATTR_DEST_QPN`` of the QP
     - selects the QP
     - ``BTH.dqpn``
     - ``infiniband.bth.destqp``
   * - 50, 7
     - AckReq
     - see below
     - ignored
     - ``BTH.ackreq``
     - ``infiniband.bth.a``
   * - 50, 6:0
     - reserved
     - 0
     - ignored
     - ``BTH.resv7``
     - ``infiniband.bth.reserved7``
   * - 51
     - PSN
     - see "Requester" and "Responder"
     - see "Requester" and "Responder"
     - ``BTH.psn``
     - ``infiniband.bth.psn``

A received PKey matches when its low 15 bits equal those of ``PKEY`` and bit 15 is set in at
least one of the two.

The engine sets AckReq on a request packet that is the last or only packet of its message,
on every Read request, and on every other request packet whose PSN mod 16 is 15. Responses
carry AckReq 0. The engine's own responder acknowledges whether or not AckReq is set.

RETH and AETH
~~~~~~~~~~~~~

The extended header follows the BTH at offset 54.

.. list-table::
   :header-rows: 1
   :widths: 14 16 30 16 24

   * - Offset
     - Field
     - Meaning
     - scapy
     - tshark
   * - RETH 54
     - virtual address
     - Peer address of the message start, 64 bits.
     - not decoded
     - ``infiniband.reth.va``
   * - RETH 62
     - rkey
     - Bits 31:8 the region index, bits 7:0 the key tag.
     - not decoded
     - ``infiniband.reth.r_key``
   * - RETH 66
     - DMA length
     - Message length in bytes.
     - not decoded
     - ``infiniband.reth.dmalen``
   * - AETH 54
     - syndrome
     - Bit 7 reserved (0), bits 6:5 the type, bits 4:0 the value.
     - ``AETH.syndrome`` (after Acknowledge only)
     - ``infiniband.aeth.syndrome``, ``.reserved``, ``.opcode``
   * - AETH 55
     - MSN
     - 24 bits.
     - ``AETH.msn`` (after Acknowledge only)
     - ``infiniband.aeth.msn``

.. list-table:: AETH syndrome types (bits 6:5)
   :header-rows: 1
   :widths: 10 20 30 40

   * - Type
     - Meaning
     - Bits 4:0
     - tshark value field
   * - 0
     - ACK
     - credit code
     - ``infiniband.aeth.syndrome.credit_count``
   * - 1
     - RNR NAK
     - RNR timer code
     - ``infiniband.aeth.syndrome.timer``
   * - 2
     - reserved
     - reserved
     - ``infiniband.aeth.syndrome.reserved_value``
   * - 3
     - NAK
     - NAK code
     - ``infiniband.aeth.syndrome.error_code``

.. list-table:: NAK codes
   :header-rows: 1
   :widths: 8 30 22 40

   * - Code
     - Meaning
     - tshark text
     - Engine
   * - 0
     - PSN sequence error
     - PSN Sequence Error
     - sent and handled
   * - 1
     - invalid request
     - Invalid Request
     - sent and handled
   * - 2
     - remote access error
     - Remote Access Error
     - sent and handled
   * - 3
     - remote operational error
     - Remote Operational Error
     - handled, never sent
   * - 4
     - invalid RD request
     - Invalid RD Request
     - RD only, never sent, a bad response on receive
   * - 5 to 31
     - reserved
     - none
     - never sent, a bad response on receive

The credit code of an ACK gives the number of free receive WQEs, rounded down to a value of
the table below. Code 31 means the count is invalid. The RNR timer code of an RNR NAK gives
the time the requester must wait. tshark prints the credit code as a bare number and decodes
the timer codes to the times in the table. The engine counts RNR time in timer ticks of
1,024 cycles, rounded up. Neither tool decodes the credit counts, which come from the
InfiniBand credit table.

.. list-table:: Credit and RNR timer codes
   :header-rows: 1
   :widths: 10 20 30 40

   * - Code
     - Credits
     - RNR time (tshark)
     - RNR wait in ticks
   * - 0
     - 0
     - 655.36 ms
     - 256,000
   * - 1
     - 1
     - 0.01 ms
     - 4
   * - 2
     - 2
     - 0.02 ms
     - 8
   * - 3
     - 3
     - 0.03 ms
     - 12
   * - 4
     - 4
     - 0.04 ms
     - 16
   * - 5
     - 6
     - 0.06 ms
     - 24
   * - 6
     - 8
     - 0.08 ms
     - 32
   * - 7
     - 12
     - 0.12 ms
     - 47
   * - 8
     - 16
     - 0.16 ms
     - 63
   * - 9
     - 24
     - 0.24 ms
     - 94
   * - 10
     - 32
     - 0.32 ms
     - 125
   * - 11
     - 48
     - 0.48 ms
     - 188
   * - 12
     - 64
     - 0.64 ms
     - 250
   * - 13
     - 96
     - 0.96 ms
     - 375
   * - 14
     - 128
     - 1.28 ms
     - 500
   * - 15
     - 192
     - 1.92 ms
     - 750
   * - 16
     - 256
     - 2.56 ms
     - 1,000
   * - 17
     - 384
     - 3.84 ms
     - 1,500
   * - 18
     - 512
     - 5.12 ms
     - 2,000
   * - 19
     - 768
     - 7.68 ms
     - 3,000
   * - 20
     - 1,024
     - 10.24 ms
     - 4,000
   * - 21
     - 1,536
     - 15.36 ms
     - 6,000
   * - 22
     - 2,048
     - 20.48 ms
     - 8,000
   * - 23
     - 3,072
     - 30.72 ms
     - 12,000
   * - 24
     - 4,096
     - 40.96 ms
     - 16,000
   * - 25
     - 6,144
     - 61.44 ms
     - 24,000
   * - 26
     - 8,192
     - 81.92 ms
     - 32,000
   * - 27
     - 12,288
     - 122.88 ms
     - 48,000
   * - 28
     - 16,384
     - 163.84 ms
     - 64,000
   * - 29
     - 24,576
     - 245.76 ms
     - 96,000
   * - 30
     - 32,768
     - 327.68 ms
     - 128,000
   * - 31
     - invalid
     - 491.52 ms
     - 192,000

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 14 24 14 18

   * - Code
     - Packet
     - Extra header
     - Payload
     - scapy
     - tshark
   * - 0x00
     - Send First
     -
     - PMTU
     - ``RC_SEND_FIRST``
     - RC - SEND First
   * - 0x01
     - Send Middle
     -
     - PMTU
     - ``RC_SEND_MIDDLE``
     - RC - SEND Middle
   * - 0x02
     - Send Last
     -
     - 1 to PMTU
     - ``RC_SEND_LAST``
     - RC - SEND Last
   * - 0x04
     - Send Only
     -
     - 0 to PMTU
     - ``RC_SEND_ONLY``
     - RC - SEND Only
   * - 0x06
     - RDMA Write First
     - RETH
     - PMTU
     - ``RC_RDMA_WRITE_FIRST``
     - RC - RDMA WRITE First
   * - 0x07
     - RDMA Write Middle
     -
     - PMTU
     - ``RC_RDMA_WRITE_MIDDLE``
     - RC - RDMA WRITE Middle
   * - 0x08
     - RDMA Write Last
     -
     - 1 to PMTU
     - ``RC_RDMA_WRITE_LAST``
     - RC - RDMA WRITE Last
   * - 0x0A
     - RDMA Write Only
     - RETH
     - 0 to PMTU
     - ``RC_RDMA_WRITE_ONLY``
     - RC - RDMA WRITE Only
   * - 0x0C
     - RDMA Read Request
     - RETH
     - none
     - ``RC_RDMA_READ_REQUEST``
     - RC - RDMA READ Request
   * - 0x0D
     - RDMA Read Response First
     - AETH
     - PMTU
     - ``RC_RDMA_READ_RESPONSE_FIRST``
     - RC - RDMA READ response First
   * - 0x0E
     - RDMA Read Response Middle
     -
     - PMTU
     - ``RC_RDMA_READ_RESPONSE_MIDDLE``
     - RC - RDMA READ response Middle
   * - 0x0F
     - RDMA Read Response Last
     - AETH
     - 1 to PMTU
     - ``RC_RDMA_READ_RESPONSE_LAST``
     - RC - RDMA READ response Last
   * - 0x10
     - RDMA Read Response Only
     - AETH
     - 0 to PMTU
     - ``RC_RDMA_READ_RESPONSE_ONLY``
     - RC - RDMA READ response Only
   * - 0x11
     - Acknowledge
     - AETH
     - none
     - ``RC_ACKNOWLEDGE``
     - RC - Acknowledge

The RC opcodes 0x03, 0x05, 0x09 and 0x0B (with immediate) reach the responder, which answers
them with an invalid request NAK. The RC opcode 0x12 (Atomic Acknowledge) reaches the
requester, which treats it as a bad response. Every other opcode goes to the exception
stream.

ICRC
~~~~

The ICRC is the CRC-32 of IEEE 802.3 (the Ethernet FCS polynomial, reflected, initial value
and final XOR 0xFFFFFFFF) over these bytes in order:

#. Eight bytes of 0xFF.
#. The 20-byte IPv4 header with the DSCP/ECN byte, the TTL and the header checksum set to all
   ones.
#. The 8-byte UDP header with the checksum set to 0xFFFF.
#. The BTH with byte 4 (FECN, BECN and reserved) set to 0xFF.
#. The rest of the packet as sent, extended headers, payload and pad bytes.

The 32-bit result c is placed in the four bytes after the pad, least significant byte first.
The IPv4 total length and UDP length include the ICRC. Ethernet padding after the ICRC is
outside the IPv4 packet and outside the ICRC.

Checking captures
~~~~~~~~~~~~~~~~~

tshark hands Send payloads to heuristic upper-layer dissectors, which misread arbitrary bytes.
In the cross-check a zero-length Send Only was reported as malformed by the RPC-over-RDMA
dissector, and about one in twelve random short Send payloads was flagged the same way. When
you check a capture of the engine's traffic for malformed packets, disable the heuristic
dissectors of ``infiniband.payload`` (those listed by ``tshark -G heuristic-decodes``). With
them disabled the cross-check capture showed no malformed packet or expert warning. tshark
does not check the ICRC, so recompute it with the rule above.


Receive classification
----------------------

The engine stores each received frame whole in its receive buffer and checks it as it
arrives. When the last beat has arrived, it applies the rules below in order, and the first
rule that matches decides the frame.

.. list-table::
   :header-rows: 1
   :widths: 6 54 40

   * - Step
     - Condition
     - Outcome
   * - 1
     - ``mac_rx_tuser`` set on the last beat
     - dropped, ``RX_MAC_BAD``
   * - 2
     - longer than 4,224 bytes
     - dropped, ``RX_BUF_DROPS``
   * - 3
     - frame shorter than 14 bytes, or EtherType not 0x0800
     - exception ``NOT_IPV4``
   * - 4
     - version not 4, IHL not 5, MF set or fragment offset not 0
     - exception ``IP_HEADER``
   * - 5
     - frame shorter than 34 bytes, IPv4 total length below 20, or frame shorter than
       14 + IPv4 total length
     - exception ``MALFORMED``
   * - 6
     - IPv4 header checksum wrong
     - dropped, ``RX_CSUM_DROPS``
   * - 7
     - protocol not 17 or UDP destination port not 4791
     - exception ``NOT_ROCE``
   * - 8
     - destination address not ``LOCAL_IP``
     - exception ``NOT_LOCAL``
   * - 9
     - UDP length not IPv4 total length - 20, or the packet is too short for the BTH, the
       extended header of its opcode and the ICRC, or the pad count exceeds the payload
     - exception ``MALFORMED``
   * - 10
     - ICRC wrong
     - dropped, ``RX_ICRC_DROPS``
   * - 11
     - destination QP 0, or destination QP 1
     - exception ``QP0`` or ``QP1``
   * - 12
     - header version not 0, or PKey does not match
     - exception ``BTH``
   * - 13
     - opcode not 0x00 to 0x12
     - exception ``OPCODE``
   * - 14
     - destination QP at least ``NUM_QP`` or not allocated
     - exception ``UNKNOWN_QP``
   * - 15
     - request opcode (0x00 to 0x0C) for a QP in RTR, RTS or SQD
     - responder
   * - 16
     - response opcode (0x0D to 0x12) for a QP in RTS or SQD
     - requester
   * - 17
     - anything else (a QP in RST, INIT or ERR, or a response for a QP in RTR)
     - dropped, ``RX_STATE_DROPS``

Bytes after the IPv4 packet, such as Ethernet padding, are ignored. Frames that go to the
exception stream at steps 3 to 9 are not ICRC-checked.

Step 9 takes the extended header length of each opcode from the Opcodes table. For the RC
opcodes that table leaves out, it uses the standard InfiniBand lengths: 4 bytes for 0x03,
0x05 and 0x09 (immediate data), 20 bytes for 0x0B (RETH and immediate data) and 12 bytes for
0x12 (AETH and atomic acknowledge header). Opcodes above 0x12 count as having none.

An exception frame is copied whole, with its reason code, into the exception FIFO of 66 beats
when it is classified, so it never waits for the receive drain. A frame that does not fit in the
free space when it is classified is dropped and counted in ``EXC_DROPS``, so the exception
stream can never stall reception. With ``exc_tready`` held high no exception frame is dropped.
Exception frames leave in arrival order and ``EXC_FRAMES`` counts them.

Every frame passes through the receive drain in arrival order. The drain writes payloads to
host memory, and anything that depends on a frame (its ACK, the CQE it completes, a Read
response it asks for) waits until the drain has passed the frame.


Requester
---------

The requester side of a QP in RTS or SQD sends the WQEs of its SQ in order, tracks their
acknowledgement and completes them in order.

Segmentation and PSNs
~~~~~~~~~~~~~~~~~~~~~

A WQE of length L becomes max(1, ceil(L / PMTU)) packets, each carrying PMTU bytes of payload
except the last, which carries the rest. A one-packet message uses the Only opcode, a longer
one First, Middle and Last. A Write carries a RETH on its First or Only packet with the WQE's
``remote_addr``, ``rkey`` and ``length``. A Read is a single Read Request packet with a RETH,
and it uses as many PSNs as it has response packets, max(1, ceil(L / PMTU)).

Each packet gets the next PSN, starting from ``sq_psn``, modulo 2\ :sup:`24`. Each WQE gets
the next SSN, starting from 1 after the QP left RST, modulo 2\ :sup:`24`. A WQE that is sent
again keeps its PSNs and its SSN. Request packets of one QP leave with consecutive PSNs
between rewinds, and a rewind to PSN p makes p the PSN of the QP's next request packet. If ACKs
or Read responses move the oldest unacknowledged PSN u past p before that packet is built, the
next packet takes PSN u instead.

Limits
~~~~~~

The requester starts the next WQE of a QP only when every limit below allows it. A WQE that
cannot start holds back every later WQE of the QP.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Limit
     - Rule
   * - ring
     - At most ``WQE_INFLIGHT`` WQEs are started and not completed.
   * - window
     - A packet may be sent only while fewer than 64 PSNs lie between the oldest
       unacknowledged PSN and the next PSN. A Read takes its whole response range at once
       and may start whenever the window is not full.
   * - Reads
     - A Read starts only while fewer than ``max_rd_atomic`` Reads are started and not
       completed.
   * - LSN
     - A Send with SSN s starts only if s is not after the LSN, or if no started WQE is
       incomplete. The second case is the single credit probe.
   * - RNR wait
     - No request packet is sent until the RNR timer expires.
   * - SQD
     - No new WQE starts.

The LSN starts at 0 when the QP enters RTS. An ACK or Read response AETH with a credit code
from 0 to 30 gives the value MSN + credits, and the LSN moves to it if that is after the
current LSN. Code 31 leaves the LSN unchanged. Only Sends consume receive WQEs, so only Sends
wait for the LSN.

The scheduler serves QPs with work by deficit round robin. A visit sends packets for as long
as its payload bytes, the next packet included, stay at or below ``DRR_QUANTUM``, so a visit
whose packets fill the quantum exactly sends all of them. The first packet of a visit is sent
whatever its length. A visit ends early only when the QP has no fetched work left, a limit
blocks it, or a rewind or command aimed at that QP stops it. A QP that still has work then
goes to the tail of the round.

WQE pool
~~~~~~~~

The requester reads WQEs from the host SQ ahead of their start into a pool of 256 WQEs that
all QPs share, and one QP holds at most 240 of them. While no other QP waits for a pool slot, a
QP may keep up to 240, which the one-QP figure of "Performance" needs.

A QP waits for its peer alone when the ring, window, Reads or LSN limit stops it, or when some
of its started WQEs are incomplete and it has nothing left to send (every posted WQE has
started, or it is in SQD with no packet of a started WQE left). While another QP waits for a
pool slot, such a QP gives its slots back in two steps. In the first, a QP that holds more than
16 WQEs read and not started gives all of those back, unless it stopped while sending a WQE
again after a rewind. Up to 16 of them can be read again from the host SQ at once, while the
limit still stops the QP, and the rest are read again once the limit lifts. In the second, a QP
that has waited for its peer without a break since the first step, for 768 cycles or more, with
no response since that acknowledged a new PSN or moved the LSN and no rewind, gives back every
slot it holds, started WQEs included, if another QP still waits. A QP that gave back its slots
reads nothing from its SQ until a response, a rewind or, for a QP that had nothing left to send,
a doorbell lets it go on. A WQE inside which the window stopped it is read again before its next
packet is sent, and the other started WQEs are read again only if a rewind re-enters them.
Outstanding Reads keep no slot, because the requester keeps their local addresses, and their
responses are written to host memory as usual when they arrive. A QP whose peer no longer
answers, with its ACK timeout off, thus ends up holding no pool slot while another QP waits,
whatever WQEs it has started.

Acknowledgement and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let u be the oldest unacknowledged PSN and n the next PSN of a QP. An ACK with PSN a
acknowledges a and everything before it. A NAK with PSN p acknowledges everything before p. A
Read response acknowledges every request PSN before the Read it belongs to.

.. list-table:: Received responses
   :header-rows: 1
   :widths: 30 70

   * - Response
     - Effect
   * - ACK, a from u to n - 1
     - WQEs up to a are acknowledged and the LSN is updated.
   * - ACK, a before u (ghost)
     - Only the LSN is updated.
   * - ACK, a at n or later
     - Dropped.
   * - PSN sequence error NAK, p from u to n - 1
     - Everything before p is acknowledged, then a rewind to p. The retry counter is
       decremented.
   * - RNR NAK, p from u to n - 1
     - Everything before p is acknowledged, and the QP enters RNR wait for the time of the
       NAK's timer code (see "RNR wait"). The RNR retry counter is decremented unless
       ``rnr_retry`` is 7.
   * - Invalid request, remote access or remote operational error NAK, p from u to n - 1
     - Everything before p is acknowledged. The WQE holding p completes with
       ``REM_INV_REQ_ERR``, ``REM_ACCESS_ERR`` or ``REM_OP_ERR`` and the QP goes to ERR.
   * - NAK with code 4 to 31 or syndrome type 2, p from u to n - 1
     - As an error NAK, with ``BAD_RESP_ERR``.
   * - any NAK with p outside u to n - 1
     - Dropped.
   * - Read response at the expected response PSN of the oldest incomplete Read
     - The payload is written to the Read's ``local_addr`` plus its offset in the message.
   * - Read response before the expected response PSN
     - Dropped. It is a duplicate.
   * - Read response after the expected response PSN and before n
     - Rewind to the expected response PSN, which counts as a sequence error.
   * - Response from u to n - 1 that does not fit its WQE (a Read response at the expected
       PSN with the wrong opcode or payload length, a Read response or Atomic Acknowledge for
       a PSN of a Send or Write, or an Acknowledge with payload)
     - The WQE holding the PSN completes with ``BAD_RESP_ERR`` and the QP goes to ERR.

A Read response at the expected PSN fits its Read when its payload is PMTU bytes, or the rest
of the message at the Read's last PSN, and its opcode suits its position.

.. list-table:: Read response opcodes accepted
   :header-rows: 1
   :widths: 40 60

   * - Position in the Read
     - Opcodes
   * - only PSN of a one-packet Read
     - Only
   * - first PSN of a longer Read
     - First
   * - between the first and the last PSN
     - First or Middle
   * - last PSN of a longer Read
     - Last or Only

First and Only are accepted past the first PSN because the responses to a Read Request re-sent
by go-back-N start again with First, or with Only when one packet remains.

While a Read is outstanding, only its own responses acknowledge its PSNs and those after it. Let
x be the expected response PSN of the oldest incomplete Read. An ACK whose PSN is at or after x,
or a NAK whose PSN is after x, acknowledges only the PSNs before x, and the rest of its effect
applies at x. A sequence NAK then rewinds to x, an RNR NAK starts the RNR wait at x, and an
error NAK completes the Read with its error status. The WQEs after the Read, the one holding p
included, then complete with ``WR_FLUSH_ERR`` as the QP goes to ERR. An ACK at or after the Read's last PSN also
rewinds to x, which counts as a sequence error. An ACK inside the Read's range does not rewind.

Both retry counters are reloaded from ``retry_cnt`` and ``rnr_retry`` whenever a new PSN is
acknowledged. A response that acknowledges a new PSN and also counts a retry reloads the
counters first. A counter that is already 0 when it would be decremented completes the oldest
incomplete WQE, which holds the rewind PSN, with ``RETRY_EXC_ERR`` or ``RNR_RETRY_EXC_ERR``
and moves the QP to ERR instead of rewinding (see "QP states" for the other WQEs). With
``retry_cnt`` r, the requester sends a packet at most r + 1 times before it gives up.

After a rewind the requester ignores further rewind causes for the same PSN (a sequence NAK,
an out-of-order Read response or an ACK passing the Read), without another rewind or retry
count, until an ACK or Read response moves u past that PSN. A timeout rewinds in any case.

Send and Write WQEs complete with ``SUCCESS`` once their last PSN is acknowledged. A Read
completes once its last response has been written to host memory. Completions are written in
SSN order, so an acknowledged WQE waits for every earlier WQE. No send CQE is written before
the ACK, NAK or Read response that covers the WQE's last PSN.

Go-back-N
~~~~~~~~~

A rewind to PSN p re-enters the WQE holding p at packet offset o = p minus the WQE's first
PSN. A Send or Write continues with packet o, whose opcode is Middle or Last (First or Only
when o is 0), and its payload starts at ``o * PMTU`` in the message. A Read sends a new Read
Request with PSN p whose RETH address is ``remote_addr + o * PMTU`` and length
``length - o * PMTU``, and its responses land at ``local_addr + o * PMTU``. Every later WQE is
sent again from its first packet with its original PSNs. Request packets built before the
rewind that have not left are discarded and counted in ``TX_STALE_DROPS``. This holds however
long such a packet waits for its payload read and however many rewinds, RNR waits and Modifies
of its QP come meanwhile, and neither a rewind nor a Modify waits for that read.

After an ACK timeout or an RNR wait, and after a rewind into WQEs given back (see "WQE pool"),
the WQEs from the rewind PSN onward are read again from the host SQ, with their SSNs and PSNs
unchanged. A Read response at the expected response PSN is taken as usual while its WQE is
being read again. A WQE that an ACK completes before it is read
again is not read again, and sending resumes at the oldest unacknowledged PSN. A read already
issued when the completion reaches the requester still returns, but no packet is sent from it,
and a read error in it is only counted in ``HOST_RD_ERRS``.

RNR wait
~~~~~~~~

During RNR wait the requester sends no request packet, its ACK timer is stopped, and it ignores
sequence and RNR NAKs. It still processes ACKs. When the RNR timer expires, the requester
rewinds to u, which is the NAKed PSN unless an ACK has moved it since. This rewind counts no
retry, because the RNR NAK was counted when it arrived.

Timeouts
~~~~~~~~

The local ACK timer of a QP runs while any PSN is unacknowledged or any Read response is
outstanding, except in RNR wait. A PSN counts from when the engine assigns it to a packet, which
can be before its frame leaves, for example while ``mac_tx_tready`` is low. The timer restarts
whenever a new PSN is acknowledged and at every rewind. With code ``timeout`` = t from 1 to 31
it expires after ceil(2\ :sup:`t+3` / 5) ticks (4.096 us times 2\ :sup:`t`, rounded up to ticks
of 1,024 cycles). Code 0 disables it. The timer is checked twice per tick, so it fires between T
and T + 2 ticks after its last restart, where T is the tick count, also when the expiry meets
completions of the QP that are still being issued. The RNR wait has the same resolution. On
expiry the engine counts ``TIMEOUTS`` and rewinds to u, which counts as a sequence error.


Responder
---------

The responder side of a QP in RTR, RTS or SQD serves Sends, Writes and Reads from the peer.

PSN checks
~~~~~~~~~~

Let e be the expected PSN. A request with PSN p is:

* expected, if p equals e,
* a duplicate, if p is in the half of the PSN space behind e ((p - e) mod 2\ :sup:`24` is at
  least 2\ :sup:`23`),
* out of sequence otherwise.

An expected packet is executed and moves e past its PSNs (one PSN, or the whole response
range of a Read). The first out-of-sequence packet after an expected one draws one PSN
sequence error NAK with PSN e. Further out-of-sequence packets are dropped silently until e
advances, so each gap draws exactly one NAK.

Sends
~~~~~

A Send First or Only consumes the oldest posted receive WQE of the QP, and its payload is
written to the WQE's ``addr`` onward. The receive WQE completes with ``RECV``, ``SUCCESS`` and
the message length once the Last or Only packet is executed. If no receive WQE is posted, the
packet draws an RNR NAK with PSN e and timer code ``min_rnr_timer``, and e does not move.
Every Send First or Only at e that finds no receive WQE draws its own RNR NAK, also while an
earlier NAK keeps the QP silent. Out-of-sequence packets that follow draw no NAK until e
advances.

Writes and Reads
~~~~~~~~~~~~~~~~

A Write First or Only, and every Read Request, is checked against the memory-region table on
its RETH. The rkey's bits 31:8 select the entry and bits 7:0 must equal its key tag. A Write
or Read of length 0 skips these checks and touches no host memory.

.. list-table:: Memory-region checks
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Failure
   * - rkey bits 31:18 are 0
     - remote access error
   * - entry valid
     - remote access error
   * - key tag equal
     - remote access error
   * - entry PD equal to the QP's ``Q_PD``
     - remote access error
   * - entry allows the operation (write or read)
     - remote access error
   * - [VA, VA + length) inside [``MR_VA``, ``MR_VA`` + ``MR_LENGTH``)
     - remote access error

The host address of VA is ``MR_HOST`` + (VA - ``MR_VA``). A Write keeps a host address cursor,
so its Middle and Last packets, and packets sent again after go-back-N, land where they
belong. A Read becomes a read job. The job waits until the drain has passed the request and
every host write queued before it has its write response, so the Read sees every Write that
arrived before it, on any QP. It then reads the data and sends responses with PSNs from the
request's PSN onward, First, Middle and Last or Only, with an AETH on the First, Last and Only
packets. That AETH carries the ACK syndrome with the MSN and with the credit code as it stood
when the Read Request was executed.

Acknowledgements
~~~~~~~~~~~~~~~~

The MSN starts at 0 and increments when the last or only packet of a Send or Write is
executed and when a Read Request is executed. Read responses carry the MSN that includes
their Read.

ACKs are coalesced. Each executed or duplicate Send or Write packet marks the QP for an ACK.
An executed Read Request marks no ACK, because its responses carry their own. An ACK carries
PSN e - 1 and the MSN as they stood right after one of the frames that marked the QP, or after
a Read Request executed later, whose responses then all leave before the ACK. If frames marked
the QP after that one, a further ACK follows with their state, so a continuous stream of
requests on one QP keeps drawing ACKs. The PSN and MSN of a QP's successive ACKs never go
backwards. The credit code counts the receive WQEs posted and not consumed when the ACK is
built.

Every NAK carries the value of e at the time it leaves. A sequence or RNR NAK that has not left
when e advances is cancelled, and the ACK that follows carries the new e. When a NAK and an ACK
are both due for a QP, only the NAK is sent. An ACK already made when the NAK becomes due may
still leave, before or after it. ACKs and NAKs of a QP never leave before a Read response of
that QP with a lower PSN.

Duplicates
~~~~~~~~~~

A duplicate Send or Write packet is not executed again and only marks the QP for an ACK. It is
counted in ``DUP_REQUESTS``. A duplicate Read Request is executed again from its own RETH as a
new read job, with the memory-region checks and responses from its own PSN that carry the
current MSN. It is counted in ``DUP_READS``. The earlier job is not cancelled. Duplicates are
not counted against ``max_dest_rd_atomic``.

A QP holds at most 32 read jobs, new and duplicate together. A Read Request that finds 32 jobs
outstanding waits until one of them finishes. It is never dropped or NAKed for this.

Responder errors
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Condition
     - NAK
     - QP
   * - out of sequence
     - PSN sequence error, once per gap
     - unchanged
   * - Send with no posted receive WQE
     - RNR, for each such Send at e
     - unchanged
   * - opcode with immediate, opcode out of sequence (a Middle or Last without a First, a
       First, Only or Read Request inside a Send or Write message, a Middle or Last of the
       other kind of message), payload length not allowed for the opcode, Write total not
       equal to its RETH length, Read length above 2\ :sup:`31`
     - invalid request
     - ERR, ``QP_REQ_ERR``
   * - Write on a QP without remote write access, Read on a QP without remote read access
     - invalid request
     - ERR, ``QP_REQ_ERR``
   * - new Read Request while ``max_dest_rd_atomic`` read jobs are outstanding
     - invalid request
     - ERR, ``QP_REQ_ERR``
   * - Send longer than its receive WQE
     - invalid request
     - ERR, ``QP_REQ_ERR``. The receive WQE completes with ``LOC_LEN_ERR``.
   * - memory-region check failed
     - remote access error
     - ERR, ``QP_ACCESS_ERR``
   * - host error (see "Host errors")
     - none
     - ERR, ``QP_FATAL``

From a request that draws an error NAK or meets a host error on, the QP's later requests are
dropped without a response, also before the QP has reached ERR. The error NAK leaves after the
responses of the QP's outstanding read jobs. A read job stays outstanding until it has sent its
last response and each of its response frames aborted for a missing payload beat has been sent
again whole, so such a frame is sent again before the NAK (see "Aborted frame" under
"Ordering"). A response frame aborted for a host read error counts as sent, so the NAK can
follow a Read with that response missing (see "Host errors"). If a Modify into ERR or RST
completes first, the error NAK is not sent. A receive WQE that a failing Send had consumed,
other than for a length error, completes with ``WR_FLUSH_ERR``.


Ordering
--------

This section states the outcome wherever two requests meet on one address or resource.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Write then Read from the peer, same QP
     - The Read returns the written data.
   * - Write then Read from the peer, different QPs
     - The Read returns the written data if the Write's last packet arrived before the Read
       Request.
   * - Read then Write from the peer on overlapping addresses
     - Order free. The Read may return data of the later Write. A requester that needs the
       old data must wait for the Read's completion before it posts the Write.
   * - Two frames writing the same host bytes, any QPs
     - Host writes are made in frame arrival order, so each byte ends with the value of the
       last frame to arrive. Which frame arrives last is free across QPs. A host reader may
       see a mix of old and new bytes while a message lands, and AXI alone sets the
       atomicity.
   * - Payload and its CQE
     - No CQE is visible before the payload it covers, on the send side (Read data) and the
       receive side (Send data).
   * - Send CQE and acknowledgement
     - No send CQE is written before the acknowledgement that covers its WQE.
   * - Two doorbells for one queue
     - They take effect in AXI4-Lite write order. The later producer index wins.
   * - SQ doorbell and a Modify of the same QP
     - A doorbell whose write response came before the ``CMD_CTRL`` write is judged in the
       old state, and one written after ``DONE`` in the new state. One written in between is
       judged in either. A WQE posted by an accepted doorbell is sent or flushed, and one
       behind a refused doorbell is neither.
   * - RQ doorbell and a Send First or Only of the same QP that needs the WQE it posts
     - A Send whose last beat arrives after the doorbell's write response uses the WQE. One
       that arrives before may use it or draw an RNR NAK.
   * - Modify into ERR or RST during traffic
     - Frames that arrive after the change are dropped. Frames that arrived before are
       executed or dropped. No payload write of the QP is made after its first flush CQE or
       after ``DONE``. No beat of any frame of the QP (request, Read response, ACK or NAK) is
       on ``mac_tx`` after ``DONE``. A frame already started when the change is made is sent
       whole first. An ACK or NAK still owed when the change is made is either sent before
       ``DONE`` or never sent.
   * - Destroy and QPN reuse
     - After the Modify into RST has completed, nothing of the old QP (CQE, payload write,
       event, frame) reaches the new QP with the reused QPN.
   * - MR write or invalidate during traffic
     - See "MR write and MR invalidate".
   * - Software changing a posted WQE
     - Not allowed before its CQE. The engine may fetch it again.
   * - Retransmissions and new packets of one QP
     - Request packets leave with consecutive PSNs between rewinds. A rewind restarts them
       at the rewind PSN, or at u if ACKs or Read responses move u past it first (see
       "Segmentation and PSNs"). New packets never overtake the re-sent ones.
   * - Aborted frame
     - A request frame aborted for a missing payload beat is recovered by go-back-N. A Read
       response frame aborted for a missing payload beat is sent again by the engine itself,
       without a new Read Request. The Read responses start again at the aborted frame and
       follow in their first order: the rest of that Read from the aborted PSN, whose packet
       goes out as First (Only if it is the Read's last), then every later Read response of any
       QP, each Read again from its first packet. Every Read response that left after the
       aborted frame thus leaves once more, and the peer drops the packets it already holds as
       duplicates. A QP that a Modify stops meanwhile sends nothing more. After an abort of
       either kind the engine raises its start threshold, doubling it up to the whole payload.
       While the threshold is raised, a re-sent request packet starts only with its whole
       payload buffered, so it cannot be aborted again. A Read response sent again can be
       aborted again and is then sent once more. After 64 frames without such an abort the
       threshold steps back toward ``TX_START``. An abort for a read error leaves the
       threshold unchanged and starts no such resending (see "Host errors").
   * - RNR wait, ACK timeouts and the WQE pool
     - See "Go-back-N".
   * - WQE fetch and completion
     - Every posted WQE completes exactly once.


Host errors
-----------

A host error is an AXI response of SLVERR or DECERR. The engine never reports a host error to
the peer with a NAK. The peer of a QP that a host error moved to ERR sees its requests go
unanswered and runs out of retries.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Error
     - Effect
     - Event and counter
   * - Read of send WQE k
     - The error takes effect when k would start. k then completes with ``HOST_ERR`` (see "QP
       states" for the others) and the QP goes to ERR. If the QP enters ERR for another reason
       first, k completes with ``WR_FLUSH_ERR`` and no ``QP_FATAL`` is raised. A failed read
       of k made to send it again changes nothing if an ACK completes k before the re-send
       reaches it.
     - ``QP_FATAL``, ``HOST_RD_ERRS`` (the counter in every case)
   * - Read of the payload of send WQE k, first send or re-send
     - The packet is not sent, or its frame is aborted if it has started. k completes with
       ``HOST_ERR`` and the QP goes to ERR. This holds also for a beat that returns after its
       frame was aborted for a missing beat, and for a packet that a rewind dropped before it
       was sent, unless the PSN has been acknowledged when the error is reported (see below).
     - ``QP_FATAL``, ``HOST_RD_ERRS``
   * - Read of a receive WQE
     - That receive WQE completes with ``HOST_ERR`` and the others not yet completed flush.
       The QP goes to ERR when the read fails, also if the WQE was read ahead and no Send has
       needed it yet. The Send that needed it, and every later request, is dropped without a
       response. If reads of several receive WQEs fail, each of them completes with
       ``HOST_ERR`` or ``WR_FLUSH_ERR``, at least the one whose error returned first with
       ``HOST_ERR``, and one ``QP_FATAL`` is raised.
     - ``QP_FATAL``, ``HOST_RD_ERRS``
   * - Read of data for a Read response
     - The response packet is not sent, or its frame is aborted if it has started. The QP
       goes to ERR. This holds also for a beat in the rest of a response frame that was aborted
       for a missing beat, and that frame is still sent again from a new read (see "Aborted
       frame" under "Ordering"). The QP's read jobs still send their later response packets. If
       an earlier response frame was aborted for a missing beat, the packet is read again with
       the responses sent again after that frame, and it can then leave whole.
     - ``QP_FATAL``, ``HOST_RD_ERRS``
   * - Write of payload (received Send or Write data, or Read response data)
     - The QP goes to ERR. CQEs already queued stand, even ``SUCCESS`` for the failed
       buffer, and the rest flush. Requests that arrive before the QP is in ERR may still be
       executed.
     - ``QP_FATAL``, ``HOST_WR_ERRS``
   * - Write of a CQE
     - The CQE is lost. ``STATUS.FATAL`` is set. The QP's state is unchanged and the engine
       keeps running. You should reset the engine.
     - ``DEVICE_FATAL``, ``HOST_WR_ERRS``

A payload read error on a packet whose PSN has been acknowledged when the error is reported
changes nothing, because the peer holds that packet's data from another send. This covers a
re-sent packet, and also a packet that a rewind dropped, whose error is reported when its
discarded payload returns. The order of that report and the acknowledgement of the packets sent
again in its place is free. If the report comes first, the WQE completes with ``HOST_ERR`` and
the QP goes to ERR, and otherwise the WQE can complete with ``SUCCESS``.

A payload write that the engine splits into several bursts raises at most one ``QP_FATAL``,
however many of its write responses carry an error, and ``HOST_WR_ERRS`` counts each of those
responses. A lost CQE keeps its place in the ring. The CQ's later CQEs are written to the
following entries, so the lost entry keeps its old contents and its old phase bit, and software
that polls the ring stops there. Each lost CQE raises its own ``DEVICE_FATAL`` event.

The engine acknowledges a Write once its payload is queued for the host, before the write
response, so a ``SUCCESS`` CQE or an ACK does not prove that a payload write succeeded. A
later ``QP_FATAL`` event for the QP reports a failed payload write.


Performance
-----------

The targets are measured in cycles at the stream ports, with two engines connected back to
back through a link model of 2 cycles delay in each direction and no loss, and with no
backpressure on MAC transmit or receive.

.. list-table:: Performance targets
   :header-rows: 1
   :widths: 22 20 58

   * - Figure
     - Target
     - Conditions and measurement
   * - 4 KiB Writes on 64 QPs
     - at least 237 payload bits per cycle
     - PMTU 4,096, WQEs not inline, at least 16 WQEs posted per QP, host read latency 400
       cycles. Write payload bytes in frames on the sender's ``mac_tx`` times 8, over 50,000
       cycles after the first frame.
   * - 64-byte Writes on 256 QPs
     - at least one Write frame per 4 cycles in each direction
     - Both engines send to each other. Inline WQEs, at least 16 WQEs posted per QP per
       doorbell, host read latency 400 cycles. Write frames on each ``mac_tx`` over 20,000
       cycles after the first 2,000.
   * - 64-byte Writes on one QP
     - as above
     - One QP in each direction, ``WQE_INFLIGHT`` 16, at least 240 WQEs posted and not
       completed on each QP throughout, otherwise as above. The test also reports the round
       trip, from the first beat of PSN n on ``mac_tx`` to the first beat of PSN n + 16, which
       must not exceed 64 cycles.
   * - Sequence NAK to first re-sent packet
     - at most 464 cycles (64 plus one host read latency)
     - A 20 KiB Write at PMTU 4,096 (five packets), WQE not inline, the link drops the third
       packet, no other QP sending, ``TX_START`` 8, host read latency 400 cycles. From the
       cycle the NAK's last beat is accepted on ``mac_rx`` to the cycle the re-sent packet's
       first beat is accepted on ``mac_tx``.

Non-inline 64-byte Writes need one payload read per packet, and 16 read IDs at a 400-cycle
latency allow one read per 25 cycles. Such traffic is bounded to about one packet per 25
cycles, and this bound is not a target. Under full load a re-sent packet's payload read can
also wait up to one frame time (about 124 cycles) for reorder buffer space.

Per-QP context sits in banks of single-port RAM selected by the low QPN bits. Operations on
one QP, back to back, are served by forwarding at full rate. Operations on different QPs
reach full rate only when the QPs in use are spread over the banks, as QPNs taken in order
from the free list are. Many active QPs whose QPNs share their low bits can run below the
figures above.

One-QP round trip budget
~~~~~~~~~~~~~~~~~~~~~~~~

The one-QP 64-byte figure holds only if the round trip from sending PSN n to sending
PSN n + 16 fits in 64 cycles. Each 64-byte Write is one inline 138-byte frame (3 beats) and
each ACK one 62-byte frame (1 beat). The table is the budget for that loop, and each unit's
RTL must meet its lines. Steps 8 and 9 may overlap.

.. list-table::
   :header-rows: 1
   :widths: 5 55 16 10 14

   * - Step
     - Action
     - Unit
     - Cycles
     - Running total
   * - 1
     - Segmenter assigns PSN n and hands the descriptor to the builder
     - ``rcz_sq_sched``
     - 1
     - 1
   * - 2
     - Builder arbitrates, reads the TX header table, builds headers and checksum, first
       beat valid on ``mac_tx``
     - ``rcz_tx_build``
     - 6
     - 7
   * - 3
     - Builder sends beats 2 and 3, ICRC in the last beat
     - ``rcz_tx_build``
     - 2
     - 9
   * - 4
     - MAC and link to the peer
     - link
     - 2
     - 11
   * - 5
     - Peer stores the last beat, completes ICRC and checksum, releases the header
     - ``rcz_rx``
     - 3
     - 14
   * - 6
     - Peer parses, reads the RX state table, classifies, passes the request header
     - ``rcz_rx``
     - 3
     - 17
   * - 7
     - Peer responder op (PSN, memory-region and cursor checks, ACK mark, disposition)
     - ``rcz_resp``
     - 6
     - 23
   * - 8
     - Peer drain executes the disposition and reserves the host write queue entry, the
       drain passes the frame
     - ``rcz_rx``, ``rcz_dma_wr``
     - 3
     - 26
   * - 9
     - Peer ACK generator reads e, MSN and credits and hands the ACK descriptor to the
       builder
     - ``rcz_resp``
     - 4
     - 30
   * - 10
     - Peer builder sends the one-beat ACK frame, ACK queue first
     - ``rcz_tx_build``
     - 6
     - 36
   * - 11
     - MAC and link back
     - link
     - 2
     - 38
   * - 12
     - Local store, ICRC and checksum
     - ``rcz_rx``
     - 3
     - 41
   * - 13
     - Local classification, response header to the tracker
     - ``rcz_rx``
     - 3
     - 44
   * - 14
     - Tracker op, window compare in two stages, WQE n completes, progress event
     - ``rcz_retx``
     - 6
     - 50
   * - 15
     - Scheduler applies progress in the SQ slice and passes the new ring and window limits
       to the segmenter, which still holds the QP at its full ring
     - ``rcz_sq_sched``
     - 3
     - 53
   * - 16
     - Segmenter assigns PSN n + 16
     - ``rcz_sq_sched``
     - 1
     - 54

The loop takes 54 cycles, 10 under the limit. Steps 15 and 16 hold only because the segmenter
keeps a QP whose ring is full and waits for its progress, as long as no other visit waits in
its loader, its quantum lasts and no other QP waits for pool slots while it holds more than 16
WQEs read and not started. A QP that leaves the segmenter at its ring limit instead takes
a write-back, a pass through the active list and a new visit, up to 10 cycles. On one busy QP
this happens once per quantum (64 Writes of 64 bytes at the default 4,096), and the spare
cycles absorb it. The segmenter also needs the
WQEs fetched far enough ahead to cover the host read latency, about 124 of them, which the 240
pool slots that one QP may hold cover (see "WQE pool").

The builder's lines assume a free port. At the figure's rate each port carries a Write frame
and, with ACKs coalesced, about 0.53 ACK frames per 4 cycles, so it is busy about 88% of the
time. The waits for the port take the spare cycles. The table below gives the resulting
budget of each unit.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Unit
     - From
     - Budget
   * - ``rcz_sq_sched``
     - PSN assigned to descriptor at the builder
     - 1 cycle
   * - ``rcz_sq_sched``
     - progress event accepted to the next PSN assigned, for a QP held by the segmenter at
       its ring limit
     - 3 cycles
   * - ``rcz_sq_sched``
     - the same, for a QP held only by the ring limit whose visit ended there
     - 10 cycles
   * - ``rcz_tx_build``
     - descriptor at the head of its queue, payload inline or buffered, to first beat valid
     - 6 cycles
   * - ``rcz_rx``
     - last beat accepted on ``mac_rx`` to header at the responder or tracker
     - 6 cycles
   * - ``rcz_resp``
     - request header to disposition and ACK mark
     - 6 cycles
   * - ``rcz_rx`` and ``rcz_dma_wr``
     - disposition to the drain passing the frame
     - 3 cycles
   * - ``rcz_resp``
     - drain passing a marked frame to ACK descriptor at the builder
     - 4 cycles
   * - ``rcz_retx``
     - response header to progress event
     - 6 cycles


Subset limits
-------------

The engine is an RC subset. These are the specification's limits:

* IPv4 only. VLAN tags, IP options, fragments, IPv6 and RoCEv1 go to the exception stream.
* RC only. UC, UD, RD and XRC opcodes go to the exception stream.
* One scatter/gather entry per WQE, and inline data of at most 64 bytes.
* No immediate data, no invalidate, no atomics, no shared receive queue and no shared CQs.
* One global PKey, no alternate path (MigReq is always 1) and no source address check on
  receive.
* No congestion control. ECN marks, FECN and BECN are ignored and sent as 0.
* No address translation. A memory region is one contiguous host range, and local addresses
  in WQEs are host addresses.
* Messages of at most 2\ :sup:`31` bytes and 2\ :sup:`22` packets.
* A peer that returns the invalid credit code (for example one with a shared receive queue)
  gets Sends one at a time through the credit probe.
* A Send whose receive WQE is posted but not yet fetched stalls the QP's responder until the
  fetch returns, so back-to-back small Sends on one QP are slower than Writes.
* Host errors are never reported to the peer.
* The cross-check excluded NAK code 4 (invalid RD request, RD only), the reserved AETH
  syndrome type 2 and the solicited event bit. tshark decodes all three, and the engine never
  sends them. The Variant CRC that tshark knows is not part of RoCEv2 and is never sent.
