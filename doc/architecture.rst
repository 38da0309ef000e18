Rochlitz-RDMA architecture
==========================

Rochlitz-RDMA is a RoCEv2 reliable-connection transport engine. It sits between a host AXI4
fabric and an Ethernet MAC, keeps the context of up to 4,096 queue pairs (1,024 in the default
build) in banked RAM, and moves one 512-bit beat per cycle on each stream at 400 MHz. The
Rochlitz-RDMA interface specification defines everything you see at the ports and registers.
This document explains how the engine is built inside: which unit owns which state, what passes
between the units, and how per-QP order survives when several units work on one QP at once.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Unit
     - Job
     - State it owns
   * - rcz_csr
     - AXI4-Lite slave, global registers and counters, command mailbox, SQ and RQ doorbells,
       async event FIFO
     - registers, event FIFO
   * - rcz_qpc
     - command engine, QP state machine, QPN free list, generation numbers, init sweep
     - TX header table, RX state table, free list
   * - rcz_sq_sched
     - SQ producer indices, active list with deficit round robin, WQE fetch, segmentation into
       packets, PSN and SSN assignment, transmit limits, rewinds, pool slot freeing
     - SQ slice, WQE pool, active list, visit FIFO
   * - rcz_tx_build
     - arbitration of four descriptor queues, Ethernet, IPv4, UDP, BTH, RETH and AETH headers,
       IPv4 checksum, payload alignment, ICRC, underrun abort
     - send epoch table
   * - rcz_rx
     - store-and-forward receive buffer, ICRC and IPv4 checksum check, header parse,
       classification, exception stream, receive drain
     - receive buffer, disposition table
   * - rcz_retx
     - retransmission tracker: WQE ring, packet window, ACK, NAK and Read response processing,
       go-back-N, ACK timeout and RNR timer, retry counters, send completions, send flush
     - tracker slice, timer table
   * - rcz_resp
     - responder: PSN checks, duplicates, NAKs, RQ WQE cache, memory-key and bounds checks, MSN
       and credits, coalesced ACKs, receive completions, receive flush
     - responder slice, MR table
   * - rcz_rresp
     - read-response engine: read jobs, write fence, segmentation of responses, duplicate replay,
       replay after an underrun abort
     - job FIFO, job store
   * - rcz_dma_rd
     - AXI4 read master with 16 IDs and a 16 KiB reorder buffer (ROB), five read clients
     - ROB
   * - rcz_dma_wr
     - AXI4 write master with one write ID, in-order payload and CQE writes, byte alignment,
       write-response counters
     - write queue
   * - rcz_cq
     - send and receive completion rings per QP, CQE format, phase bit
     - CQ slice
   * - rcz_top
     - wiring, reset synchronizer, parameter checks, bound assertion checkers
     - none

Storage goes through four wrappers: rcz_ram_sp (single-port RAM), rcz_ram_1r1w (one read and
one write port), rcz_fifo and rcz_reset_sync. Any array larger than 4,096 bits sits behind a RAM
wrapper.

Block diagram
-------------

The diagram shows the main flows. The table in `Events between units`_ lists every connection.

::

                                          AXI4-Lite
                                              |
                               +-----------------------------+
                               | rcz_csr        rcz_qpc      |--> context to every slice owner
                               | registers,     commands,    |<-- QP errors
                               | doorbells      QP states    |
                               +-----------------------------+
                                  | SQ doorbells     | RQ doorbells
                                  v                  |
   AXI4   +------------+  WQEs  +--------------+     |     requests      +--------------+
   read <>| rcz_dma_rd |------->| rcz_sq_sched |-----|------------------>|              |
          |            |        +--------------+     |                   |              |
          | 16 IDs,    |    WQE    |        ^        |                   |              |
          | 16 KiB ROB |    start  |        | rewind,|                   |              |
          |            |           v        | progress                   | rcz_tx_build |--> MAC
          |            |        +--------------+     v      ACK, NAK     |              |  transmit
          |            |        |   rcz_retx   |  +----------+---------->|              |
          |            |        +--------------+  | rcz_resp |           |              |
          |            | RQ WQEs   ^     |     +->|          |  read     |              |
          |            |-----------|-----|-----+  +----------+  resp. +->|              |
          |            |           |     |         ^  |    |          |  |              |
          |            | payload   |     |         |  |    v          |  +--------------+
          |            |-----------|-----|---------|--|-------------------------->^
          +------------+           |     | send    |  |  +-----------+  |
                                   |     v         |  |  | rcz_rresp |--+
   AXI4   +------------+  CQEs     | +--------+    |  |  +-----------+
   write<>| rcz_dma_wr |<----------|-| rcz_cq |<---|--+ recv
          +------------+           | +--------+    |
                ^                  |               |
                |       responses  |               | requests
                |         +--------|---------------|-------------------------+
                +---------| rcz_rx   buffer, checks, classify, drain          |<-- MAC receive
            payload writes|                                                   |--> exception
                          +---------------------------------------------------+

Clock, reset and parameters
---------------------------

The engine runs on one clock (``clk``, 400 MHz, 2,500 ps) with one active-low asynchronous reset
(``rst_n``). Only rcz_top synchronizes the reset, and the units receive the synchronized copy.
While reset is asserted no port accepts a transfer.

After reset an init sweep writes each context row, fills the QPN free list and clears the
builder's send epoch table, which takes about NUM_QP cycles. During the sweep STATUS.INIT_BUSY
is set, register reads work, writes to SQ_DOORBELL, RQ_DOORBELL and CMD_CTRL answer SLVERR, the
receive stream holds tready low, and the DMA ports stay idle. Context RAMs have no reset, and
the sweep is what makes their contents known.

.. list-table::
   :header-rows: 1
   :widths: 20 14 22 44

   * - Parameter
     - Default
     - Range
     - Notes
   * - NUM_QP
     - 1,024
     - 64 to 4,096
     - QP0 and QP1 are never allocated
   * - PMTU_MAX
     - 4,096
     - 256 to 4,096
     - each QP's PMTU attribute must not exceed it
   * - WQE_INFLIGHT
     - 16
     - 4 to 64
     - tracker ring depth per QP
   * - PSN_W
     - 24
     - 5 in proofs
     - every PSN compare is modular in this width
   * - WINDOW_PKTS
     - 64
     - fixed
     - unacknowledged packets per QP (8 at PSN_W 5)
   * - POOL_SLOTS
     - 256
     - fixed
     - SQ WQE pool, 128 bytes per slot
   * - NUM_MR
     - 1,024
     - fixed
     - memory-region table entries

Event structs between units are sized for the top of each range (12-bit QPN, 16-bit WQE index),
and their layout does not change with the parameters.

Context slices
--------------

Per-QP state is split by owner into slices. Each dynamic field has one writer, the owner's
read-modify-write (RMW) pipeline. Another unit changes it only by sending an event that the
owner applies in its own pipeline. The command engine copies into each slice the static
attributes its owner needs. A datapath operation is then one row read and one row write.

.. list-table::
   :header-rows: 1
   :widths: 34 20 26 20

   * - Slice
     - Owner
     - Rate to sustain
     - Row width (approx.)
   * - SQ slice
     - rcz_sq_sched
     - 1 op per cycle in bursts, 0.5 sustained
     - 533 bits
   * - tracker PSN slice (first PSN of each ring entry)
     - rcz_retx
     - 1 op per cycle
     - 430 bits at WQE_INFLIGHT 16
   * - tracker state slice (ring entries and QP state)
     - rcz_retx
     - 1 op per cycle
     - 1,170 bits at WQE_INFLIGHT 16
   * - timer table
     - rcz_retx
     - NUM_QP entries per 512 cycles at most, plus updates
     - 42 bits per QP
   * - tracker Read address table
     - rcz_retx
     - 1 write of up to 4 addresses and 1 read per cycle
     - 1,024 bits at WQE_INFLIGHT 16
   * - responder slice
     - rcz_resp
     - 0.5 op per cycle
     - 550 bits
   * - CQ slice
     - rcz_cq
     - 0.5 op per cycle
     - 170 bits
   * - TX header table
     - rcz_qpc, read by rcz_tx_build
     - 1 read per packet
     - 140 bits
   * - RX state table
     - rcz_qpc, read by rcz_rx
     - 1 read per packet
     - 8 bits
   * - pending table (error events and drained reports)
     - rcz_qpc
     - 1 event per cycle
     - 17 bits, and a pending flag per QP in flops

The Read address table holds min(16, WQE_INFLIGHT) local addresses of 64 bits per QP (see
`Retransmission tracker`_). That is 1,048,576 bits at the default parameters, 65,536 at NUM_QP
64, 4,194,304 at NUM_QP 4,096, 262,144 at WQE_INFLIGHT 4 and 1,048,576 at WQE_INFLIGHT 64, in
four one-read one-write banks.

The slice primitive
~~~~~~~~~~~~~~~~~~~

Every slice owner instantiates rcz_qpc_slice. It splits the rows into banks on the low QPN bits,
each bank a single-port RAM, and runs an operation through four stages at a fixed latency.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Action
   * - s0
     - accept the op, compare its QPN with the ops in s1 to s3 and with the write-back buffers,
       and read the RAM only if nothing matches
   * - s1
     - take the RAM data, or the newest copy of the row from a later stage or a buffer
   * - s2
     - present the row to the owner, whose modify logic returns the new row in the same cycle
   * - s3
     - write the row back, or park it in the bank's write-back buffer if a read holds the port

The row reaches the owner two cycles after the op is accepted, whatever its source. The owner sees
its ops in issue order and needs no tags for them. An op that follows an op on the same QP takes
that op's result straight from the modify output. Back-to-back ops on one QP therefore issue every
cycle without a stall. The owner works out its write flag late in the cycle, so the flag only
decides whether s2 keeps its row, and s3 holds both the presented and the new row and picks one
by the registered flag. The flag steers no row multiplexer on the modify path.

A bank port serves, in order of priority, an op read, a write-back and a drain of the bank's
write-back buffer (two entries by default). A write-back that loses the port to a read goes into
the buffer, which later reads search like the pipeline stages. The buffer drains in any cycle in
which the port has no read and no write-back, such as when an op is served by forwarding. Only s0
can stall, and only for an op that needs a RAM read while its bank's buffer is full. The slice also
performs the init sweep of its rows after reset.

An op that misses forwarding and writes back uses its bank's port twice, so a bank sustains one
such op per two cycles. A slice therefore sustains one op per cycle only when consecutive ops
hit different banks or forward. The scheduler and the tracker, which need more than the others,
use 8 banks, and the responder and the completion rings use 4. QPNs come from the free list in
order, which spreads them over the banks in normal use.

Generations and stale events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slice row carries an 8-bit generation. An event between units carries the generation of the
row that produced it. Create and Modify to RST give the QP a new generation in all slices. An
event from before a reset, or from a destroyed QP whose QPN was reused, is then stale.

A stale event loses its effect on the context, but everything it holds is still released, and
CNT_STALE_EVENTS counts it.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Stale item
     - What is still done
   * - received frame
     - a drop disposition is written for its arrival tag
   * - request descriptor
     - its payload beats are read out of the ROB and discarded
   * - WQE fetch
     - its pool slots are freed
   * - rewind or progress
     - nothing. The change that moved the generation on already released the QP's slots, so a
       stale rewind frees no slot, even one that another QP has filled since
   * - read job
     - it is retired and its job slot freed

Nothing waits for stale events, and none can touch the new context.

The generation comes round after 256 row resets, and a host read can be held longer than those
take, because no command waits for a request payload read, for a send or receive WQE fetch, or
for the rest of a frame that an underrun cut and the builder discards. Such a read would then
carry the generation of the new QP. A read of these kinds that a row reset of its QP has made
stale therefore reports no read error, whatever generation it carries, and a receive WQE that
it returns is not used. Its holder keeps a reset mark, which the row reset sets and nothing
clears. A flush hand-over that waits for the tracker's start port keeps the same mark, because
it can wait as long (see below).

.. list-table::
   :header-rows: 1
   :widths: 36 32 32

   * - Holder
     - Mark set by
     - Effect
   * - request descriptor in the segmenter's new-request or retransmit queue or in the
       builder's new-request queue
     - the row reset's epoch update (see `Rewinds and the send epoch`_)
     - the builder drops the descriptor and reports no read error of its payload
   * - frame that the builder starts or runs, and the discard of the rest of a cut frame
     - the same update, while the frame starts or runs or while the discard waits
     - no read error of the discarded payload is reported, and for a Read response frame the
       builder's retirement hold ends
   * - send WQE fetch in flight
     - the row reset's release of the QP's fetches (see `WQE pool`_)
     - the wake carries no read error, and the fetch entry is freed when its last beat lands
   * - receive WQE fetch command in the responder's fetch queue (8 entries), or read of a
       receive WQE by its read ID (16) until its fetch op is taken
     - the row reset's op in the responder's modify stage, also for the command that enters the
       queue in the same cycle
     - the modify stage drops the fetch op as stale, so it neither fills the receive WQE cache
       nor reports a read error, and the read ID is freed as usual
   * - flush hand-over job in the scheduler's flush unit job queue (4 entries)
     - the row reset's epoch update at the flush unit, for every job of the QP in the queue and
       for the job that leaves it in that cycle, but not for a job pushed in that cycle, which
       the scheduler made after the reset
     - the job is dropped as it leaves the queue and issues no flush event

``HOST_RD_ERRS`` still counts every such error, because the read DMA counts each error
response. A Read response descriptor carries no reset mark, so its frame does not see a row
reset that finds it queued in the builder. That reset alone makes the frame's reports stale by
generation, and every later row reset of the QP comes after the frame has been reported (see
`Read-response engine`_), so it finds the frame's discard waiting. A receive WQE fetch op
that enters the responder pipeline behind a row reset's op, but leaves the fetch unit before
that op has passed the modify stage, carries no mark of the reset. It reaches the modify stage
at most two cycles after the reset's op, before the next row reset of the QP, so it is stale by
generation.

A read job of rcz_rresp can be held as long, because the builder's retirement hold lasts until
the host has returned the discarded rest of a cut Read response frame, and a job of any QP can
wait behind it for a job slot or to report itself done. No command waits for that hold, because
a command's row reset waits only until the Read response frames handed out before it have been
reported (see `Read-response engine`_), and the cut frame was reported when it aborted.
rcz_rresp therefore keeps a reset mark on every job it holds. In the cycle it takes a row reset,
it marks each job of that QP, and a job that enters in that cycle is marked as it enters. The
marks sit in flops, so no RAM is searched: a ring of QPN and mark beside the job queue
(JOB_DEPTH entries, 8 by default), a register in the tag stage and one in the fence stage, and a
register for each of the 32 job slots, which also covers the slot's record in the replay's job
store. A marked job sends no response, also not in a replay after an underrun. It takes a job
slot and retires in order, but without a done report, because the row reset has cleared the
responder's count of the QP's read jobs. Its slot drops a read error that waits there and takes
no later one. A done report that was already offered when the mark was set is still handed
over, and an error already in the two-entry error queue still leaves. The responder and the
command engine take both within a few cycles, and find them stale by generation.

A new read job waits in the responder's output queue for rcz_rresp (8 entries) while rcz_rresp's
job queue is full, so it can wait behind the same hold. That queue keeps a reset mark and the
QPN of each entry in flops beside it. The mark is set on every job of a QP in the queue, and on
every job of that QP pushed into it, from the first cycle a row reset of the QP is offered to the
responder until the reset's op has passed the modify stage. The job hands its mark to rcz_rresp
(resp_rresp_job_reset), which treats a job that comes in marked as one of its own marked jobs.
The mark starts with the offer, because rcz_rresp takes the broadcast in that cycle and the
responder may take it later. rcz_rresp itself marks a job that enters in that first cycle, so
the responder's flops are set on the next edge. The mark ends once the op has passed the modify
stage, because every op ahead of the reset's op has pushed its job by then, and an op behind it
finds the QP in RST and makes no job.

The tracker's start port can stay held for as long as the tracker's outputs lack room, and no
command waits for it (see `WQE pool`_), so a started event, give-back request or hand-over group
could wait for it while its QP is reset 256 times. The scheduler's row reset therefore drops the
QP's event from the segmenter's group register and the QP's request from the flush unit's request
register, ends the QP's hand-over under way, and marks the QP's hand-overs in the job queue (see
the table above). The event in the output register cannot be withdrawn, so the tracker marks it
when it takes a row reset of its QP to another generation and issues a marked event as stale. An
event passes at most one row reset unmarked, on its way from the group register to the output
register, because the command engine starts a broadcast only once every owner has taken the one
before.

The responder's other queues need no mark, because 256 row resets cannot pass what they hold, or
what they hold does not act on the new QP.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Queue
     - Why it needs no reset mark
   * - outstanding read jobs in the slice row, done reports (2 entries)
     - the row reset clears the row, and the done reports are taken ahead of every op but
       broadcasts and WQE fetch returns
   * - ACK and NAK descriptors for the builder (8 entries)
     - a command's row reset has the builder's report wait until the descriptors built before
       the reset's op have left (see `Responder`_)
   * - dispositions (8 entries)
     - the command waits until the receive drain has passed its flush tag, which needs the
       disposition of every earlier frame
   * - receive completions (8 entries)
     - a completion waits only for rcz_cq's intake, which holds it until the drain has passed a
       tag before the command's flush tag, or for room that only queued host writes give, which
       the command's write fence waits for too. No host read holds it
   * - QP errors (8 entries)
     - the command engine takes every error within a few cycles, also while a command waits,
       and a row reset discards what waits in its QP's row of the pending table
   * - QPNs with a response to send, QPNs whose receive queue flushes
     - an entry holds no event of the QP, only its QPN (and a tag for a response), and its op
       works from the QP's row as it stands

Command engine
--------------

rcz_qpc runs one command at a time, because commands carry no throughput target. The commands
and their registers are listed under "Commands" in the Rochlitz-RDMA interface specification.

A command writes the attributes into the slices through the context broadcast (``qp_cfg_t``) and
writes the state last, so no datapath unit sees a half-configured QP. Create and Modify to RST
use a row reset, which sets the new generation, clears the dynamic fields and writes the
attributes and state together. RST to RST is a full Modify with a row reset and a new
generation, and ERR to ERR a full Modify with a fresh flush tag. Destroy sends no broadcast. MR
invalidate writes an all-zero entry into the MR table.

Datapath units do not write the state field. They send an error event (QPN, generation, cause)
to the command engine, which moves the QP to ERR, broadcasts the new state and pushes one async
event chosen by the cause. The broadcast's ``by_command`` flag is set when a command made the
change and clear when an error event did, so the responder can tell whether a Modify waits on
the change (see `Responder`_), and the read-response engine whether to stop the QP's read jobs
(see `Read-response engine`_).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Error cause
     - Async event
   * - HOST_READ, HOST_WRITE
     - EV_QP_FATAL
   * - LOC_INV_REQ
     - EV_QP_REQ_ERR
   * - LOC_ACCESS
     - EV_QP_ACCESS_ERR
   * - every other cause
     - EV_QP_ERR

The command engine takes error events and the tracker's SQ drained reports at any time, also
during a broadcast or a command's wait, because a unit whose event waited for the engine could
hold up the very broadcast or drain that the engine waits for. The events go into a pending
table (rcz_qpc_pending) that has one row per QP, so it cannot overflow. One event enters per
cycle, in round robin over six sources: the error ports of the scheduler, the responder, the
read-response engine, the tracker and the write DMA, and the tracker's drained port. The
engine's own writes and takes of rows come first. rcz_qpc_chk asserts that no source waits 24
cycles (four rounds of the six sources) or more. The rules of the table are these:

* A row holds the QP's allocation and generation, and whether it is in ERR or RST, as the
  engine last wrote them into the RX state table. An event of another generation, of a free QP
  or of a QPN beyond the table is discarded and counted in STALE_EVENTS. An error of a QP in ERR
  or RST raises nothing and is dropped, so a stream of such errors cannot keep a command of the
  QP waiting (see below).
* An error joins its QP's row. The cause of the first error to reach the table stays, and a
  later error of the same generation changes nothing.
* A write of a new generation or a free QP into the row (Create, Modify into RST, Destroy)
  discards what waits and counts it in STALE_EVENTS.
* A drained report that came before the QP's error is applied first, and the error waits for
  the next take of the row. A drained report that came after the error is moot.

Between jobs the engine alternates commands with pending QPs. It finds the next pending QP with
a flag per QP and a search in four pipelined steps (a flag per group of 32 QPs, the group, its
word, the lowest flag) that starts after the QP taken last, so every pending QP is taken within
one round of the QPNs. A taken error moves the QP to ERR with ``by_command`` clear and pushes the
cause's event, unless the QP is already in ERR or RST. A command that names a QP with a row
waiting takes that QP first, so every event in the table when a command starts applies before
that command.

On a change into ERR or RST the command engine records a flush tag, arrival_next - 1 sampled
after the RX state table write, so it names the last frame that can still have been classified
in the old state. The state broadcast carries it, also when an error event caused the change.
The command's own completion waits for four things:

* the receive drain has passed the recorded tag,
* every host write queued up to then has received its write response,
* the builder has reported that its frames started before the change have left, and
* the read-response engine has reported that its Read response frames handed out before the
  change have left (see `Read-response engine`_).

The second condition uses the same write-fence counters as the read-response engine. Together
they make sure that no payload write lands in a buffer that software already got back with a
reset completion. The engine records the fence once the drain has passed the tag and rcz_cq's
report (cq_qpc_cqe_busy) has fallen, so a Modify into RST completes only after every CQE of the
old QP that passed rcz_cq's slice before the reset has been written. Completions of the old QP
that reach the slice later are stale and never written (see `Completions`_).
The command waits parked beside the engine, with its QPN and tag in registers of
their own, and the engine goes on applying pending error events and SQ drained reports
meanwhile. It takes no new command until the parked one has pushed CMD_DONE and responded.
The builder also receives the broadcast, once the scheduler has taken it and moved
the QP's send epoch on, and once the responder's op for it has passed the modify stage. The
builder takes every broadcast at once. After a command's row reset or change into ERR or RST it
reports when every frame it started before the change has left on mac_tx. ACK and NAK
descriptors count too, because they carry no epoch to drop them by. These are the descriptors
in the builder's ACK queue and those that the responder built before its op and has not handed
over yet, whose number the responder gives the builder with the broadcast (see `Responder`_).
The builder waits until the last of them has started and then until that frame has left. The
parked command waits for that report and for the read-response engine's, so no frame of the QP
follows the completion, and the engine's job never waits on mac_tx. A change made by an error
event needs no completion and waits for no frame.

An owner must never hold a row reset or a change into ERR for room at its outputs, because that
room can depend on host writes or frames that are held for as long as the host or the link
likes, and the engine's job, with every command and error behind it, would wait as long. rcz_cq
thus takes a row reset while the CQEs ahead of it wait for the host, and reports them (see
`Completions`_). Each owner takes the change at once and does the work that needs room later, in
ops of its own. The builder and rcz_rresp report their frames, the responder leaves its waiting
ACKs and NAKs to the builder's report, the tracker and the responder start the QP's flush when
their outputs have room, the scheduler lists the QP's hand-over until its job queue has room
(see `Flush`_), and it takes the change while events of the QP still wait for the tracker's start
port (see `WQE pool`_).

The owners of the flush completions (rcz_retx and rcz_resp) start a QP's flush only once they
have taken every frame of their own up to the broadcast's tag. Each flush completion carries a
tag at or after it, and rcz_cq holds it until the drain has passed that tag (see
`Receive path`_). That is the only wait of a flush completion. Every payload write of the QP is
then queued ahead of its CQE on AWID 0, which the host makes visible in order, so rcz_cq needs
no write fence, and a flush CQE can be written before the command's write responses or frames. A change from ERR to ERR gives the command a fresh tag to wait for, but
neither owner changes the QP's flush, so a flush under way goes on.

Transitions follow "RDMA: Queue Pair", section "QP state machine".

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - From
     - To
     - Notes
   * - RST
     - INIT
     - Modify writes the attributes
   * - INIT
     - INIT, RTR
     -
   * - RTR
     - RTS
     -
   * - RTS
     - RTS, SQD
     - in SQD a started WQE finishes and no new one starts
   * - SQD
     - RTS, SQD
     - the tracker reports the SQ drained to the command engine once nothing is in flight,
       and the command engine raises EV_SQ_DRAINED. SQD to SQD with attributes answers BUSY
       until then
   * - any state
     - RST, ERR
     - completes after the drain tag, the write fence and the builder's report above
   * - any state
     - SQEr
     - refused, because an RC send error moves the QP to ERR

A change into ERR or RST also releases the QP's pool slots (see `WQE pool`_). SQ doorbells are
refused outside RTS and SQD. The producer index stays put, CNT_SQ_DB_REFUSED counts the refusal
and EV_SQ_DB_REFUSED reports it. RQ doorbells are accepted in every state except RST. Destroy is
accepted only in RST and puts the QPN at the tail of the free list, so a QPN is reused as late as
possible.

Transmit path
-------------

An SQ WQE is 128 bytes: a 64-byte control segment (opcode, flags, length, remote address, rkey,
local address) and a 64-byte inline segment. A Send or Write with the inline flag carries up to
64 bytes of payload in the WQE and needs no payload read. A WQE has one scatter/gather entry.

Active list and deficit round robin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler keeps an active list of QPNs, a FIFO in RAM that holds each QP at most once. A QP
is active while it has posted or partly sent WQEs and no limit blocks it. Deficit round robin
pops one QP per visit and grants it up to DRR_QUANTUM bytes (4,096 after reset). A QP is popped
only while the visit FIFO has a place for its visit beside the visits still in the op pipeline,
so a QP that is ready to send is never sent back to the tail for want of room. A QP that still
has work after its visit returns to the tail of the list. The list and the visit FIFO bypass
their RAM when empty, which the one-QP 64-byte figure needs. The modify stage decides a push
onto the active list or the slot-wait list late in its cycle, so the push is registered before
it reaches the list. While the list is empty, the registered QP can be popped at once, and it
enters the list only if it is not, so the register adds no cycle to a QP's return into the
round.

A visit may issue one fetch of up to 16 consecutive WQEs into free pool slots. The fetch index
advances when the fetch is issued, which lets several fetches of one QP be in flight. A QP
fetches only WQEs it could start under its current limits, and its chain of slots (completed
WQEs not freed yet, started and unstarted WQEs) never grows past POOL_SLOTS less one batch (240
slots). One QP thus never takes the last batch of the pool, even while the segmenter holds it at
a full ring and its peer has stopped answering. While any QP waits on the slot-wait list, every
QP fetches at most one batch ahead of its started WQEs, and a QP that waits for its peer gives
back what it holds (see `WQE pool`_). The visit enters the visit FIFO only if the QP's next WQE is in
the pool or on its way. Otherwise the QP leaves the list and waits for a free slot. A QP whose
next WQE is still being fetched when the segmenter reaches it parks, and the landing of the
fetch batch wakes it.

WQE pool
~~~~~~~~

The pool holds 256 WQEs of 128 bytes. A WQE stays in its slot after it starts, because a rewind
re-enters the WQE without reading the host SQ again. The tracker reads nothing from the pool,
because it keeps each started Read's local address itself (see `Retransmission tracker`_). The
slots of each QP form a linked chain in SQ order, which freeing and release walk one slot per
cycle. Each slot is in one of four states.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - State
     - Meaning
     - Leaves the state when
   * - FREE
     - unused
     - a fetch is issued into it (to FETCHING)
   * - FETCHING
     - the host read is in flight
     - the data returns (to FILLED), or its QP is reset or blocks (to CANCELLED)
   * - FILLED
     - holds a WQE
     - the scheduler frees it (to FREE)
   * - CANCELLED
     - its QP let go while the read was in flight
     - the read returns, its data is discarded and the slot is freed (to FREE)

Each slot is freed once. In normal operation the scheduler frees slots in SQ order, and only for
WQEs that are both completed (as tracker progress reports) and behind the QP's send position.
These cases release slots as well:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Slots released
   * - blocking on LSN or SQD
     - the fetched but unstarted WQEs, and the fetch index rolls back
   * - waiting for its peer (see below) with more than one batch of fetched WQEs not
       started, while another QP waits on the slot-wait list (first give-back)
     - the fetched but unstarted WQEs, and the fetch index rolls back (see below)
   * - still waiting for its peer at a give-back 4 ticks or more after the first, with no
       progress, wake or rewind since, while another QP waits (second give-back)
     - the whole chain, started or not, once the tracker has released it. The fetch index
       rolls back to the send WQE, and nothing is sent again (see below)
   * - RNR wait, or a rewind after an ACK timeout
     - the whole chain from the rewind point onward, started or not, and the fetch index rolls
       back to that WQE
   * - a sequence NAK or Read rewind into a WQE whose tracker entry has no bound slot yet
     - as for a timeout
   * - a change into ERR or RST
     - every slot of the QP, at once. The flush then hands the unstarted WQEs to the tracker
       by index alone

In each case FILLED slots become FREE and FETCHING slots become CANCELLED. When the QP is sent
again, the released WQEs are fetched again from the host SQ, and a WQE started event with the
rebind flag gives their tracker entries the new slots. The entries keep their SSN, first PSN and
opcode, and a Read's responses are written to the host whether or not its entry has a slot (see
`ACK and NAK processing`_). A QP whose peer has died therefore holds no pool
slots once its ACK timer has expired, and software must leave a posted WQE unchanged until its
CQE arrives.

A QP in RTS or SQD, not in RNR wait or failed, waits for its peer when it is parked at its ring,
window, Read or LSN limit, or when it is out of the round with nothing to send (every posted WQE
started, or in SQD no packet of a started WQE left) and no rewind queued. Only tracker progress
lifts these limits and completes the started WQEs of an idle QP, and it never comes while the
peer has stopped answering and the ACK timeout is off. Such a QP may hold up to 240 slots,
fetched while no other QP waited, or the slots of every WQE it has started. It therefore goes on
the give-back list, a FIFO in RAM that holds each QP at most once, whenever it parks at one of
these limits, whenever a visit or write-back leaves it idle with a started WQE in its chain, and
whenever a slot wake fetches for it while it is parked at a limit. While any QP waits on the
slot-wait list, the scheduler pops the head with a priority just below slot wakes, at most once
every 16 cycles. A pop that other ops have held back for 16 more cycles goes ahead of every op,
so the list turns at least once every 32 cycles times its length. A pop does nothing unless the
QP still waits for its peer, outside the segmenter. When the head is the only QP that waits on
the slot-wait list, its pop gives nothing back and only lists it again, so that the head cannot
hold up the QPs behind it.

The first pop of a QP that waits for its peer is the first give-back. If the QP has more than
one batch of WQEs fetched and not started, it gives all of them back. The walk starts at the
send slot when the QP stopped at a new WQE, and at the send slot's link when the window stopped
it inside its newest started WQE. A QP stopped elsewhere, in a re-send after a rewind, keeps
them. The fetch index rolls back to the first WQE given back, the QP's fetches in flight are
marked as given back as for every release, and the WQEs are fetched again once progress lifts
the limit and wakes the QP. A slot wake can fetch the first batch of them again at once, while
the QP is still parked, because every QP may keep one batch fetched ahead. The pop then marks
the QP with the scheduler's 10-bit tick count (a tick is 256 cycles) and lists it again.
Progress, wakes and rewinds of the QP clear the mark, so the mark of an idle QP that a doorbell
sets going is not carried into its next wait. The list holds at most NUM_QP QPs (4,096 at the
largest size), because a QP stays listed when progress wakes it and can then wait for slots
itself. Two pops of one QP thus come at most 131,072 cycles (512 ticks) apart while a QP waits
for slots and the walk unit has room, and the mark never wraps between them. A longer pause of
the pops, while no QP waits or the walk unit has no room, can make one mark read young once,
which only delays the second give-back by up to 4 ticks.

A pop that finds the mark 4 ticks old or more is the second give-back, which takes every slot of
the QP, started WQEs included. A younger mark lists the QP again, which the spacing of pops
keeps cheap. A QP whose peer answers within 768 cycles thus keeps its started WQEs, and one
whose peer has stopped answering ends up holding no slot at all while another QP waits, whatever
its started WQEs are. A rewind names the pool slot of its WQE from the tracker's entry, so the
scheduler frees a started WQE's slot only after the tracker has unbound its entry. If the chain
holds a WQE before the started end, the pop puts a give-back request for the tracker in the flush unit's request
register (a WQE started event with the give-back flag, no WQEs and the row's bind epoch). The
register holds one request, and a pop that finds it taken lists the QP again. Otherwise the pop
releases the chain at once. Either way it sets the QP's given-back flag, with which slot wakes
fetch nothing for the QP and no further request is made. Wakes and rewinds of the QP clear the
flag, so a doorbell that gives an idle QP new WQEs lets it fetch and send them at once.

The tracker takes a give-back request of the current bind epoch for a QP in RTS or SQD that has
not failed and is not in RNR wait. It then unbinds every live entry, moves the bind epoch on and
sends the give-back release, a rewind event with the release and give-back flags, through the
rewind queue, so that it cannot overtake a rewind decided before it. A request that the tracker
does not take needs no answer, because each reason to decline comes with a release of its own
on the way to the scheduler: the change into ERR or RST, a release of a newer bind epoch, or the
entry into RNR wait. Outstanding Reads do not hold a QP's slots, because their responses need
only the tracker's entries and its Read address table. A peer that answers after the give-back,
however late, completes the Reads from there.

The scheduler applies a give-back release of its newest bind epoch to a QP that still waits
for its peer, outside the segmenter. It releases the whole chain, and the fetch index and
the chain's head roll back to the send WQE. The send position and the send epoch stay as they
are, because nothing is sent again. Started WQEs before the send WQE keep no slot. They
complete from the tracker's own entries, and a later rewind into one of them finds its entry
unbound and releases and fetches again as for a timeout. When the window stopped the QP inside
its newest started WQE, the rebind range from the send WQE to the started end makes the
segmenter rebind that WQE at its next packet, once the WQE has been fetched again. A give-back
release that finds its QP woken or in the segmenter only moves the bind epoch. The QP then keeps
its slots while its entries stay unbound, which is safe, because a rewind into an unbound entry
releases.

The batch that a parked QP keeps is the one that every QP may fetch ahead of its started WQEs
while others wait (see `Active list and deficit round robin`_), so a QP that parks at its ring
in normal traffic, with a peer that answers within the 4 ticks, gives nothing back and its WQEs
are not read again. Only another QP's wait
counts, because a QP that waits on the slot-wait list to fetch further ahead for itself must
keep the 240 slots that the one-QP figure needs. The segmenter's hold of a full ring ends for
the same reason (see `Segmenter`_).

A host read error on a WQE fetch marks the slot of that WQE alone, because the read DMA hands
each WQE beat its own response. The segmenter fails a marked WQE with HOST_ERR where it judges
the WQE's errors (see `Segmenter`_).

The mark alone would be lost when a release gives the slot back before the segmenter judges
the WQE, and a second read may succeed. The fetch issue therefore carries the end of the QP's
started WQEs (started_end), and the fetch unit reports with the batch's wake two WQEs: the first
read in error among those started at the issue, and the first read in error among the others.
The scheduler keeps each in a record of its own in the QP's row (fetch_err_started_wqe and
fetch_err_wqe, each with a valid bit), and a wake of an older QP generation records nothing.
The segmenter treats the WQE of either record as read in error whenever it reaches it, new or
sent again, whatever its slot holds. A release drops neither record, so a failed read of a
started WQE takes effect when the re-send reaches it, unless an ACK completes it first, and an
unstarted WQE read in error in the same fetch still fails the QP when it would start.

An unstarted WQE read in error ends the QP when it would start, and nothing can complete it
before, so its record gives way only to an earlier unstarted WQE. The record of a started WQE
gives way only to an earlier started one, which the re-send reaches first. Progress past the WQE
of a record drops that record, and no record is made for a WQE that progress has completed, so
a record can never match the same index after a wrap. Each fetch entry keeps the two WQEs as
offsets in its batch, and its wake carries them with the batch's first WQE. A later started WQE
read in error in the same fetch keeps only its slot mark. If a release gives that slot back and
an ACK then completes the first started WQE before the re-send reaches it, the later one is sent
again from a clean read.

The record only helps if it reaches the row before a second read of the WQE can be sent. Each
release therefore marks the QP's fetches still in flight as given back, and a fetch entry whose
batch had a read error stays taken until the scheduler has applied that batch's wake. While the QP has such an entry, the fetch plan gives it a batch of zero, as for a
full fetch table, and the QP waits on the slot-wait list. A WQE read again after a release is
thus never read before an earlier read of it has landed and its error, if any, is in the row.
A release made by a row reset also sets a reset mark on those fetches, and a marked fetch reports
no error with its wake (see `Generations and stale events`_), because its WQEs are gone.
No visit of the QP can hold an older copy of the row meanwhile, because a release aborts the
visit and clears the send slot, so no visit loads until the new fetch lands.

The tracker decides each release. It marks the rewind (release_slots) on a timeout or RNR
rewind and on a rewind into a WQE whose ring entry has no bound slot, and every WQE before the
rewind point completes in the same op. Entering RNR wait releases too, and so does a give-back
request that the tracker takes. Each release moves the
QP's 4-bit bind epoch on in the tracker, and the rewind or the progress that enters RNR wait
carries the new value. The scheduler keeps the bind epoch of the last release it took (never
an older one, because a rewind can reach it after a later RNR entry) and stamps every start and
rebind event with it. The tracker binds a new entry only from a start of the current bind
epoch and takes only rebinds of the current bind epoch. A start or rebind that the scheduler
sent before it saw a release carries slots given back since, so its entries stay unbound until
the rebinds of the new epoch arrive. The check does not depend on which WQE a rebind names, so
a WQE completed by a late ACK after the rewind, or a second timeout while a rebind is on its
way, leaves no entry waiting. A timeout or sequence rewind that reaches the scheduler after a
later RNR entry moves the send epoch and the send position but leaves the RNR wait in place.
Only the rewind after the RNR timer ends it, so the QP sends nothing until then.

A rewind whose PSN tracker progress has already passed changes only the scheduler's bind epoch,
unless it asks for a release of the current bind epoch. Such a rewind is applied in full, because
the tracker has already unbound its entries, but from the oldest incomplete WQE at the packet
offset of the oldest unacknowledged PSN (both from the last progress), never from the WQE it
names. That WQE may have completed, had its slot freed and refilled by another QP, and had its
CQE written. The release walk always starts at the head of the QP's own chain, and the bound
checker asserts that a walk frees only slots of its own QP.

Progress can also pass the fetch index after a release was applied, when ACKs that were already
on their way complete WQEs the scheduler has not fetched again yet. The next progress, walk
report, write-back or visit of the QP then gives back what is left of the chain and moves the
fetch index and the send position to the oldest incomplete WQE and the oldest unacknowledged
PSN, so the SQ entry of a completed WQE is never read again.

Starts and rebinds are matched to the 4-bit bind epoch by equality, so a start that waits while
16 releases of its QP pass it would look current again. A start waits only in the segmenter's
group register and in the output register of the flush unit, and both wait only for the
tracker's start port. The port alternates starts with responses, so at most one response passes
a waiting start, and only commands, drains, host errors and timer events go ahead of it. Each
release after the first needs a new NAK, a timer expiry or a give-back request of the QP, and a
NAK at a new PSN needs re-sent packets that the scheduler sends only after it took the previous
release. A give-back request of the current bind epoch can only be sent after the scheduler took
every earlier release. It is sent only for a QP outside the segmenter, and it leaves through the
flush unit's output register behind any start of the QP in the group register or the output
register, so no give-back release passes a waiting start. The request register goes to the
output register ahead of the groups of a flush hand-over, so a request waits only for the
tracker's start port, which takes a start at least every few ops while it issues any, and the
tracker makes no release while it issues none. A flush hand-over or give-back
request carries the bind epoch of the QP's row when the scheduler queues it. The tracker does
not match a flush hand-over, no release follows the change into ERR, and a request of an older
epoch is declined, so both trail by no more than the releases still on their way to the
scheduler and the few that a request's wait for the start port allows. The tracker's bound
checker asserts that every event at the tracker's port, flush hand-overs and give-back requests
included, trails its QP's bind epoch by fewer than 8 releases.

The tracker takes no start while its outputs lack room, and that room can depend on host writes
held for as long as the host likes. The scheduler therefore takes a context broadcast of a QP
while a started event, give-back request or hand-over group of the QP waits in the group register,
the request register, the job queue or the output register, and waits only until no visit of the
QP is loaded or in the segmenter. Such an event reaches the tracker after the change. A start that
finds the QP in ERR is appended to the ring and flushed with it, at once if the ring has already
been reported flushed, so its WQEs complete after the ring's and before the hand-over's, which
follows it through the output register. A give-back request that finds the QP in ERR or RST is
declined without an answer. An event that a row reset of its QP has passed is stale (see
`Generations and stale events`_).

A started event can thus still wait for the port when the tracker takes a change into SQD, and
the tracker cannot judge the SQ drained from its ring alone. In the cycle the scheduler takes a
change into SQD, it reports the QP's started end (the index one past its newest started WQE) to
the tracker. The tracker's front holds it in a register and takes the change only together with
it. The command engine offers no further broadcast until every owner has taken this one, so one
register serves, and the command gains no wait on traffic, because it waits for the scheduler
anyway. The tracker keeps the started end in the QP's row and reports the SQ drained
in the first op that leaves the ring empty with its next WQE index at the started end. Every
WQE started before the change has then reached the ring and completed. The report clears the
wait, which makes it once per entry into SQD, and a later entry sets a new started end.

The scheduler starts no WQE in SQD, so the next WQE index stops at the started end, and with at
most WQE_INFLIGHT WQEs in flight the 16-bit indexes cannot wrap past each other. A start of an
older bind epoch is appended unbound and counts like any other. A stale or marked start (see
`Generations and stale events`_) is never appended, and the started end never counts one,
because the scheduler's row reset sets its started end to 0 as the tracker's sets the next WQE
index to 0 and clears the wait. A change into ERR or RST before the report ends the wait
without one, because no report is made outside SQD.

Segmenter
~~~~~~~~~

The segmenter serves the rewind queue first and the visit FIFO second, in order. It resumes a QP
from the position in its SQ slice (current WQE and byte offset) rather than from the batch a
visit fetched. The WQEs of a QP thus leave in SQ order whichever visit sends them. It loads the
QP's SQ row once per visit, sends up to one packet per cycle from its own copy and writes the
row back once when the visit ends. The write-back changes only the fields the segmenter owns
(send position, next and highest PSN, started WQEs, SSN and Reads started). A doorbell or
tracker progress that the slice applies during the visit therefore stands. The segmenter acts
on it from the next visit, which the write-back schedules if the QP has work. The exception is
tracker progress: the scheduler passes every progress event it applies to the segmenter, which
takes the oldest incomplete WQE, the oldest unacknowledged PSN and its packet offset, the LSN
and the completed Reads of its own QP from it, for the visit and for a row waiting in the
loader. Every limit and the skip of completed WQEs thus see the same values as the row. A visit
that reaches a full ring waits for that progress, rather than ending, as long as no other visit
waits in the loader and its quantum lasts. It ends as well once another QP waits on the
slot-wait list while the QP holds more than one batch of WQEs not started, so its write-back
can put it on the give-back list. The periodic write-back is needed,
because the slice frees the slots of completed WQEs only up to the written-back send position. A single busy QP thus sends the cycle after its ring
opens, and a loaded visit of another QP ends the wait. A rewind, entry
into RNR wait, and a change into ERR or RST bump the QP's send epoch and abort a visit in
progress. The segmenter sends only from a FILLED slot. For each packet it assigns the PSN,
updates the SQ slice, sends a descriptor to the builder and, for a payload that is not inline,
issues a payload read. A Read WQE consumes as
many PSNs as it has response packets. A visit ends when its quantum is spent or a limit blocks
the QP. Its last WQE started event can still wait in the group register after its write-back, and
the next visit starts a group of its own only once that event has left. A visit that has waited
15 cycles behind such an event ends, as if its quantum were spent, when a broadcast waits for the
visit loaded behind it (see `WQE pool`_).

The SQ slice keeps the index of the newest WQE ever started. Only a WQE past that index gets a
new SSN and goes to the tracker in a WQE started event, which carries up to four WQEs of one QP.
The segmenter sends the event once no WQE has joined it for a cycle, so with the tracker ready
the event arrives at most four cycles after the first packet descriptor of its newest WQE reaches
the builder. The tracker drops an ACK at or past the next PSN it knows of. Holding the event for
a long visit would therefore lose the ACK of a packet already on the wire, and the ACK timeout
would then rewind to a PSN that was already acknowledged.
A WQE re-entered by a rewind keeps its SSN and its ring entry.

When tracker progress overtakes the send position (an ACK covers packets the segmenter has not
yet re-sent), the send position jumps forward to the oldest unacknowledged PSN and its packet
offset. The segmenter passes each WQE before the oldest incomplete one without looking at its
data, and enters the oldest incomplete one at its first PSN, the oldest unacknowledged PSN less
the packet offset.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Limit
     - Blocks
     - Released by
   * - ring full (WQE_INFLIGHT WQEs in flight)
     - starting a new WQE
     - tracker progress
   * - window (64 unacknowledged PSNs)
     - any new packet. A Read counts its whole response range and may start whenever the window
       is not full
     - tracker progress
   * - LSN
     - starting a Send whose SSN is past LSN, unless nothing is unacknowledged (one credit probe)
     - progress with a new LSN
   * - max_rd_atomic Reads outstanding
     - starting a Read
     - tracker progress
   * - RNR wait
     - the whole QP
     - the rewind after the RNR timer
   * - SQD
     - starting a new WQE
     - Modify to RTS

Only Sends consume receive WQEs, so only Sends are gated at LSN, as the end-to-end flow control
part of "RDMA Service Types: Reliable and Unreliable" describes. LSN is MSN plus the decoded AETH
credit count. The credit probe keeps a QP that learned of zero credits from waiting forever once
the peer posts receives.

The segmenter judges a new WQE's errors only where it would start the WQE, after the SQD, ring,
LSN, Read and window checks of the table above. A WQE that one of them holds ends the visit at
that limit, as a good WQE does, so the WQEs ahead of it can still complete. Only then does a
read error (the slot's mark or one of the row's fetch error records, see `WQE pool`_), an
unknown opcode, a Read on a QP whose max_rd_atomic is 0 or a length error end the QP with the
WQE's status. The limits read the WQE's fields as they landed, also after a read error. The
Read limit is not applied while max_rd_atomic is 0, because it would hold such a Read forever.
A started WQE read in error fails as soon as the re-send reaches it, ahead of the limits,
because the tracker fails it in its own ring (see `Host read errors of requests`_). A WQE that
progress has completed is skipped before any error is looked at, because nothing is sent from
it.

Rewinds and the send epoch
~~~~~~~~~~~~~~~~~~~~~~~~~~

A rewind from the tracker names a WQE, its pool slot, a PSN and a packet offset. The segmenter
re-enters the WQE at that offset. A Write or Send resumes with a middle or last opcode, and a
Read with a new Read request whose address and length are advanced by the offset.

Each rewind increments the QP's 4-bit send epoch and sends the new value to the builder's epoch
table. The send epoch is separate from the bind epoch of `WQE pool`_. Request descriptors carry
the epoch, and the builder drops those of an older epoch, reading out and discarding their
payload beats (CNT_TX_STALE_DROPS). A row reset also moves the epoch on, and descriptors from
before a reset are dropped in the same way.

The epoch alone cannot find every stale descriptor, because it comes round after 16 moves and a
descriptor waits for its payload as long as the host takes to return it. Each queue between the
segmenter and the builder's epoch check therefore keeps a stale mark beside every descriptor. These
are the segmenter's new-request and retransmit queues and the builder's new-request queue. Every
epoch update that goes to the builder's table also goes to these queues, and it marks each queued
descriptor of its QP whose epoch differs from the new one. A mark is never cleared, and the builder
drops a marked descriptor like one of an older epoch. An update made by a row reset carries a flag,
and it also sets a reset mark on every queued descriptor of its QP, whatever its epoch, because a
row reset leaves the QP in RST, so every descriptor then queued was built before it (see
`Generations and stale events`_). The builder drops a descriptor with either mark. A descriptor that
moves from the segmenter's queue into the builder's in the cycle of an update is marked as it
enters. The retransmit head stays in the segmenter's queue until its frame starts, so the builder
reads its mark there. A move aborts the QP's visit in the cycle the scheduler makes it, and its
update reaches the queues one cycle later, so by then every descriptor of the old epoch has either
started or is marked. No move waits for a descriptor, so neither a rewind nor a Modify into RST
waits for a request frame that has not started.

A packet goes to the retransmit descriptor queue if its PSN is below the highest PSN the QP has
ever sent, or if the QP's previous packet went there and the retransmit queue is not empty yet.
Its stale new-request descriptors are dropped by epoch. Because the builder leaves a retransmit
descriptor in the scheduler's queue until its frame starts, per-QP PSN order holds across the
two queues, and no new packet of the QP overtakes a re-sent one. Every packet in the retransmit
queue, a new one that follows re-sent ones included, reads its payload through the retransmit
read client, which keeps issue priority in the read DMA. The builder pairs a frame with the
beats of its own queue's client, so a new packet of another QP on the new-request queue never
takes the payload of a re-sent one.

An epoch update that the builder accepts in cycle t applies to every request frame that starts
in cycle t or later.

Transmit builder
~~~~~~~~~~~~~~~~

The builder serves four descriptor queues.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Queue
     - Filled by
     - Priority
   * - ACK and NAK
     - rcz_resp
     - first
   * - retransmit
     - rcz_sq_sched
     - second, but only once its head frame can start (start threshold met, or inline)
   * - new request
     - rcz_sq_sched
     - round robin with read responses
   * - read response
     - rcz_rresp
     - round robin with new requests

While the retransmit head waits for its payload, the builder keeps serving new requests and read
responses. Their frames drain the ROB, the retransmit read finds space in the end, and a
full ROB cannot deadlock the retransmission. The builder takes a retransmit descriptor from its
port only in the cycle it starts that frame. It registers the frame derived from the offered
descriptor one cycle after the offer, without taking it, and judges the start threshold on that
register. A retransmit without host payload can still start straight from the port.

A frame with a host payload starts once its first TX_START beats (8 after reset), or the whole
payload if shorter, are in the ROB. If the host then stalls and a beat is missing when due, the
builder ends the frame at once with tuser set, so the MAC sends it with a bad FCS. It counts the
abort in CNT_TX_ABORTS and discards the rest of that payload as it arrives. The peer does not
accept the aborted frame. Go-back-N recovers a request frame like a lost packet. For a Read
response frame the builder marks its report to rcz_rresp, which sends the responses again from
that frame on (see `Read-response engine`_).

While a frame runs, no other client takes beats from the read DMA, neither into its two-beat
buffer nor for a discard of stale and aborted payload. The read DMA keeps its ROB read on the
client that has taken beats the longest, so a client that starts to take beats beside a running
frame would slow only itself, but one that started just before the frame would keep the ROB
read while the frame starts and break the ready count the frame started on. Discard beats
already buffered drain before the next frame with host payload starts.

After a frame aborted by an underrun the builder doubles its working start threshold, up to the
whole payload. While the threshold is raised, a re-sent packet waits for its whole payload
before it starts, so a retry cannot abort again. Otherwise re-sent packets use the register
threshold. After 64 frames without an underrun the threshold steps back toward TX_START. A host
slower than one beat per cycle therefore costs latency but still lets large frames through.

The builder takes every context broadcast at once. It counts the frames that will reach mac_tx,
a request frame once its epoch check has passed, and the frames that have left. When it takes a
command's row reset or change into ERR or RST, it raises its report to the command engine
(build_qpc_tx_busy) until the frames counted then have all left, which costs at most the frames
already in the builder. The ACK and NAK descriptors that the responder still owes it at the take
(see `Responder`_) must start first, and the count moves on until they have. A later such change
moves the count on, so one report covers both. The QP's later request frames are dropped by
epoch.

A payload beat marked with a host read error also aborts the frame and counts in CNT_TX_ABORTS,
but leaves the threshold alone, because a read error says nothing about the host's speed. For a
read-response frame the builder reports the abort to rcz_rresp, which moves the QP to ERR with
cause HOST_READ. For a request frame it reports the abort to the tracker (see `Host read errors
of requests`_).

A read error can also come on a beat that no frame takes: in the rest of a payload that the builder
discards after an underrun, or in the payload of a request frame found stale as it starts. The
builder reports the first such error of a frame in the same form as above, with the QPN, generation
and PSN of a request frame to the tracker, and with the QPN, generation and job of a Read response
frame to rcz_rresp. A frame that ended on a read error of its own gets no second report, and neither
does one whose QP has had a row reset since its descriptor was built (see `Generations and stale
events`_). The report waits in a register of its payload client until a cycle in which no frame of
its kind is reported, and the client starts no frame while it waits, so a second report of the
client cannot overwrite it. A response error comes after its frame's report, so the builder raises
build_rresp_error_hold from the underrun abort of a response frame until the discard of its rest has
ended without a read error or a row reset of its QP has disarmed it, or, if an error is found, up to
and including the cycle in which rcz_rresp receives it. rcz_rresp retires no job meanwhile (see
`Read-response engine`_).

For each frame the builder reads the TX header table (destination MAC, IPv4 address, UDP source
port, destination QPN), builds the headers, computes the IPv4 checksum, shifts the payload behind
the headers with one byte rotator that also removes the host address offset, pads to four bytes
and appends the ICRC over the masked fields. The header table's read address comes straight
from the descriptor, and the table answers one cycle later. Inline payload starts at byte 0 of
the descriptor's inline data, and the payload offset is ignored for it. The ICRC and the
checksum adder tree are split over two stages. The ICRC is inserted on the output side of the
builder's output queue, so mac_tx_tdata is not registered at the port. The builder reports
every response frame to rcz_rresp as it leaves (see `Read-response engine`_).

A new-request or response descriptor with host payload always passes through its queue before
it starts, so its first beat is valid 7 cycles after the descriptor is accepted, 6 after it
reaches the queue head. A retransmit descriptor with host payload is accepted as its frame
starts, 6 cycles before its first beat and at least one cycle after it was offered. Frames
without host payload start 6 cycles after acceptance.

Receive path
------------

rcz_rx writes every frame into a 16 KiB store-and-forward buffer and checks the ICRC and the IPv4
checksum as the frame arrives. mac_rx_tready falls only while the buffer is full. A frame the MAC
marked bad, or one longer than 66 beats, is removed by rewinding the buffer's write pointer and
gets no tag. Every other frame reaches classification after its last beat has been checked and
gets a 16-bit arrival tag there, whatever its fate. This one check serves both the responder and
the requester side. Classification reads the RX state table.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - Frame
     - Goes to
   * - RC request (Send, Write, Read request) for a QP in RTR, RTS or SQD
     - rcz_resp
   * - RC response (ACK, NAK, Read response) for a QP in RTS or SQD
     - rcz_retx
   * - bad ICRC or bad IPv4 checksum
     - dropped, CNT_RX_ICRC_DROPS or CNT_RX_CSUM_DROPS
   * - any frame for a QP in RST, INIT or ERR, or a response for a QP in RTR
     - dropped, CNT_RX_STATE_DROPS
   * - QP0, QP1, a QPN not allocated or at least NUM_QP, a non-RC opcode, a frame that is not
       IPv4 and UDP port 4791, or one not addressed to LOCAL_IP
     - exception stream

The unit that takes a frame writes its disposition into the disposition table, indexed by tag.
rcz_rx writes DISP_DROP for the frames it drops or sends to the exception stream itself. The
responder and the tracker each have a valid and ready disposition port. After both ports deliver
DISP_WRITE in the same cycle, their ready falls for one cycle. A DISP_WRITE with zero payload
length is treated as DISP_NO_PAYLOAD.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Disposition
     - Drain action
   * - DISP_WRITE
     - write the payload to the given host address
   * - DISP_NO_PAYLOAD
     - release the frame (ACK, NAK, Read request, duplicate)
   * - DISP_DROP
     - discard the frame, including a stale one

The receive drain executes dispositions in arrival order. It publishes drain_next, the oldest tag
not yet drained, beside arrival_next, the next tag to be given, and tag_passed in rcz_pkg decides
from the two exactly whether the drain has passed a tag that arrived less than 65,536 frames ago.
The drain moves past a frame when the write-queue entry of its payload is reserved, not when the
write finishes, and that move is the commit point of the receive side. An ACK, a receive
completion, a read job or a send completion that depends on a frame carries that frame's tag and is
held until the drain has passed it. No completion, ACK or Read can therefore overtake the data it
covers.

These waits never close a cycle with the drain, because a unit hands over an item that waits
for the drain only once it has taken every frame of its own up to the item's tag. The tracker has
taken a frame once its op has issued, since an issued op waits for no output, and the responder
once the request has committed, since a stalled request issues again. An item that a frame
causes carries that frame's tag and meets the rule at once. A unit's frontier is the oldest frame
it has not taken: the oldest uncommitted request in the responder's request ring, else the head
of the unit's header queue, which is valid whenever the queue holds a header, else the one
arrival_next will name. A unit tells whether a tag lies before its frontier with tag_passed, the
frontier taking the place of drain_next, so any tag outside the span from the frontier to
arrival_next counts as before it, however old.

An item can wait far longer than 65,536 frames, for example a completion behind CQE writes that
the host stalls while dropped frames keep arriving, and its tag then names a new frame. Every
frame not yet drained holds a beat of the receive buffer, so arrival_next runs at most 256 tags
ahead of drain_next, and a tag that arrived more than 256 frames ago has been passed for
certain. Every unit that holds waiting items therefore marks them passed by their age, before
their number can come round, and never holds mac_rx_tready back for them:

* A queue of waiting items (rcz_tag_age beside it) counts the entries from its head that have
  seen arrival_next cross one and two multiples of 256 since they were queued. Entries leave in
  the order they came, so these form two runs from the head, and two counters per queue hold
  them. An entry that has seen two crossings has passed, whatever its tag now names.
* A unit hands such an entry on with an aged flag beside it (retx_cq_cpl_aged,
  resp_cq_cmp_aged, resp_rresp_job_aged), which the next queue keeps with the entry. The flag
  can rise while the entry waits at the port, and the entry itself stays as it was offered.
* A single register that holds a waiting tag compares it in every cycle and keeps the first
  pass: the read job at rcz_rresp's tag stage, the newest flush tag in the tracker and the
  responder, a broadcast's flush tag while it waits at their inputs, and the command engine's
  flush tag from the moment it is recorded.
* No item takes a tag that may already be old. A drain op takes the tag just before the
  tracker's frontier when it issues. An ACK queued again after its entry aged in the queue, or
  queued when its QP's last read job is done, takes the tag just before the responder's frontier
  when it is queued, because the mark kept in the slice row can then be any age. Each waits for
  at least the frames its response covers, and for none that its unit has not taken.

A flush completion must wait until the drain has passed the QP's flush tag, which can name a frame
still waiting at the unit's input, and one flush can make up to 2\ :sup:`15` completions, more than
any queue in front of the completion writer holds. The tracker and the responder therefore start a
QP's flush only once the newest flush tag they have taken lies before their frontier, which covers
the QP's own, and take other frames meanwhile. A flush can also run long after its change into ERR,
because receive WQEs posted in ERR flush whenever they are posted and a long hand-over takes time.
After 65,536 more frames the 16-bit flush tag names a new frame, which may wait at the unit's
input. A flush completion therefore carries the tag just before the unit's frontier when its op
issued, not the flush tag, and the flush start keeps that tag at or after the flush tag. When the
drain waits for a frame that its unit has not taken, every item of that unit is thus already
passed, the unit's outputs empty, and it takes the frame.

An exception frame is copied out of the buffer into the exception FIFO when it is classified,
not in drain order. The FIFO holds one maximum frame. A frame that does not fit is dropped and
counted (CNT_EXC_DROPS), so firmware cannot stall the receive path. With exc_tready high,
back-to-back maximum exception frames are never dropped.

The headers handed to the responder and the tracker give payload_offset as the offset of the
first payload byte within its beat, and carry zero in the RETH and AETH fields of opcodes that
have no such header.

Responder
---------

The responder does one responder-slice op per request. PSN checks are modular against the
expected PSN (ePSN).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - PSN
     - Action
   * - equal to ePSN
     - execute and advance ePSN
   * - in the half of the PSN space behind ePSN
     - duplicate. A Send or Write is not executed again and only sets ACK-pending. A Read is
       executed again from its own RETH as a new read job, and responses of the first job are not
       cancelled
   * - any other value
     - out of sequence. The first one of a gap sends one PSN sequence error NAK and sets a flag
       that silences further NAKs until ePSN advances

Sends consume the RQ WQE at the head of a two-entry cache in the responder slice. RQ WQE fetches
refill it on doorbells and after each consumption. Fetch returns are ops in the responder
pipeline like any other, and the cache has one writer. A Send at ePSN that finds the RQ empty
gives an RNR NAK carrying min_rnr_timer, even while silenced, and sets the same silence flag, so
out-of-sequence packets behind it stay silent. A Send whose WQE is posted but not yet fetched
stalls new request ops, but not fetch returns, until the WQE arrives. This limits back-to-back
small Sends on one QP.

Writes and Read requests check the rkey against the MR table: valid, key tag, PD, access right,
and bounds over the whole message. An MR write stores the region's end and its host offset,
computed once at the write, and a request checked in the cycle after the MR write sees the new
entry. A Write keeps its host address cursor in the slice. Middle and last packets land at the
right place, including those re-sent after go-back-N.

Each QP has a ring of 32 read jobs in its slice row, new and duplicate together. A Read request
that finds the ring full stalls new request ops like a Send waiting for its WQE, and is neither
dropped nor NAKed. A read job carries the credit code of the moment it was made, which its
responses put in their AETH.

MSN advances when a message completes. The credit count is the number of free RQ WQEs, encoded with
the AETH credit table. ACKs are coalesced. An accepted or duplicate Send or Write sets an
ACK-pending flag and queues the QPN once, with a snapshot of ePSN, MSN and NAK state as of that
frame. When the drain has passed the frame, the ACK op sends the snapshot if newer frames have
marked the QP since, and queues the QP again with the newer state, to wait for the drain to pass
the newest frame that marked it, or every request committed before the op if the entry had aged in
the queue. If none has, it sends the state as it stands when the ACK is built, which can include a
Read request executed after the frame, and the hold behind read jobs below keeps that ACK behind
the Read's responses. A continuous stream on one QP thus still gets ACKs. A sequence or RNR NAK
snapshot that newer state has superseded is dropped, and a pending NAK takes the place of a pending
ACK. The credit code is taken from the free RQ WQEs when the ACK is built. An accepted Read request
sets no ACK-pending, because its responses carry their own AETH. While a QP has read jobs
outstanding, its ACKs and NAKs are held in its slice row, and the ACK op builds them only once the
last of those jobs is done, so they cannot leave ahead of read responses with lower PSNs. The QP is
then queued to wait for the drain to pass every request committed before the last job's done
report. A read job stays outstanding until rcz_rresp reports it done, which waits for the frames
sent again after an underrun (see `Read-response engine`_).

After a responder error, or a read error on an RQ WQE, the responder drops the QP's later
requests until the broadcast of its ERR state arrives. An error NAK is still sent, after the
QP's outstanding read jobs.

A broadcast runs through the responder's pipeline as an op. An ACK op that follows it finds the QP
out of RTR, RTS and SQD and sends only an error NAK. A change into RST, a command's change into ERR
and a change from ERR into ERR clear that NAK as well. Only a change into ERR made by an error event
keeps it, because no command waits on that change, and the NAK is how the peer learns of the error.
A command's change into ERR that meets a responder error a few cycles earlier would otherwise let
the NAK leave after ``DONE``.

The responder takes a broadcast whatever the room at its outputs, and holds it back from the
builder only until the op has passed the modify stage, a few cycles later. From then on it gives
the builder the number of ACK and NAK descriptors built before the op that wait in its output queue
(resp_build_ack_owed), at most its 8 entries, and counts it down as the builder takes them.
Descriptors built after the op see the new state, and a QP that a command stopped builds none. A
command's change into ERR or RST has the builder's report wait until the owed descriptors have
started and left (see `Command engine`_). A response still held in the row behind read jobs is not
owed, and a command's change clears it. The ACK or NAK of a frame classified just before a
command's change into ERR or RST therefore either leaves before the command completes or is never
sent. Receive completions carry the RQ ring index of their WQE, as send completions carry the SQ
ring index.

.. list-table::
   :header-rows: 1
   :widths: 44 30 26

   * - Responder error
     - NAK
     - QP
   * - out of sequence
     - PSN sequence error, once per gap
     - unchanged
   * - no RQ WQE
     - RNR with min_rnr_timer
     - unchanged
   * - unsupported opcode, bad opcode sequence, length error, too many Reads
     - invalid request
     - ERR
   * - rkey, PD, access or bounds failure
     - remote access error
     - ERR
   * - host write error on a payload
     - none, the ACK may have left
     - ERR, with EV_QP_FATAL

In ERR the responder completes the posted receive WQEs with flush status, one QP at a time, one
WQE per op and at the lowest priority. A flush op issues only once the newest flush tag the
responder has taken, that of a change from ERR to ERR included, lies before its frontier (see
`Receive path`_). Every request up to the QP's own flush tag has then committed, and the op's
completion carries the tag just before that frontier. The op carries the flush tag it tries,
first the newest one, and completes nothing if the QP's row holds another one, as after a Modify
into RST and a new change into ERR. The flush then tries the row's tag. A change from ERR to ERR
leaves the row's flush tag as it is.

Retransmission tracker
----------------------

The tracker keeps a QP in two slices. The PSN slice holds the first PSN of each of the
WQE_INFLIGHT ring entries and the QP's next PSN. The state slice holds the rest of each entry
(pool slot, opcode, WQE index, length) and the QP's tracking state. An op reads the PSN slice
first and compares the response PSN with every entry there, in stage 1. It reads the state slice
one cycle later and applies the result in stage 2. One op therefore sees all WQEs in flight, and
each slice forwards its own result to a same-QP follower, so the tracker takes one op per cycle
on one QP as on many. The last PSN of an entry is the next entry's first PSN minus one, or the
QP's next PSN for the newest entry.

The Read address table holds the local address of each outstanding Read. The WQE started event
carries every WQE's local address, and the tracker numbers the Reads it appends to a QP's ring
(a 5-bit Read ordinal, kept in the state slice with the ordinal of the oldest outstanding Read).
In the cycle after stage 2 it writes each new Read's address at the QP and the ordinal's low
bits, whether the entry is bound or not. A Read response at the expected response PSN reads the
address of the oldest outstanding Read in that same cycle of its own op, as the disposition is
built, so the writes of every earlier op have landed. The max_rd_atomic limit keeps at most 16 Reads outstanding, and
the ring at most WQE_INFLIGHT, so the table has min(16, WQE_INFLIGHT) entries per QP. It is
split into four banks by the ordinal's two low bits, so the up to four Reads of one started event
are written in one cycle.

One op completes at most 4 WQEs. When more complete at once (a coalesced ACK over more than 4
WQEs, or an ERR flush of up to 64), the tracker issues internal drain ops through the same
pipeline, which finish them in SSN order. Completions carry the tag of the frame they depend on,
and rcz_cq holds them until the drain has passed it. The tracker never waits on the drain, and
the order under `Flush`_ keeps the drain from waiting on the tracker in turn.

ACK and NAK processing
~~~~~~~~~~~~~~~~~~~~~~

An ACK or NAK is processed in one op. WQEs whose last PSN it covers complete in SSN order. A Read
WQE completes only with its last response packet, whose tag its completion carries. A Read
response is checked against the expected response PSN of the oldest outstanding Read, and its
payload goes to the Read's local address (from the Read address table) plus the offset. A Read
re-requested in mid-message gets its responses starting again with First, so the tracker takes
First at any offset but the last, and Only at the last. The response needs no pool slot, so it
is taken whether or not the Read's entry is bound, also while a rewind, an RNR wait or a
give-back has released the Read's WQE. The AETH updates LSN. A ghost ACK, behind the oldest
unacknowledged PSN, only updates LSN.

A response never moves the oldest unacknowledged PSN past an outstanding Read's expected
response PSN. An ACK inside the Read's range completes only the WQEs before the Read and does not
rewind. A NAK whose PSN lies past the Read's first PSN acts at the Read's expected response PSN.

Go-back-N
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Trigger
     - Rewinds to
     - Counter
   * - PSN sequence error NAK for PSN p (everything before p completes)
     - p
     - retry
   * - Read response past the expected response PSN
     - the expected response PSN
     - retry
   * - ACK that passes a Read whose responses are missing
     - the expected response PSN
     - retry
   * - ACK timeout
     - the oldest unacknowledged PSN
     - retry
   * - RNR NAK
     - the NAKed PSN, after the RNR timer
     - RNR retry

The tracker finds the ring entry that contains the target PSN and sends a rewind with the WQE
index, slot, PSN and packet offset to the scheduler. Forward progress reloads both counters. An
RNR retry count of 7 means unlimited. Forward progress in an op reloads both counters before
that op decrements one. A counter that has reached zero completes the oldest incomplete WQE with
WC_RETRY_EXC_ERR or WC_RNR_RETRY_EXC_ERR, and the rest flush in SSN order as the QP moves to
ERR. A remote access, invalid request or remote operational NAK completes the WQE with its error
status and moves the QP to ERR.

A rewind sets a rewind-pending flag in the tracker slice. The flag clears when an ACK or Read
response moves past the PSN it rewound to. A timeout rewinds regardless and sets the flag again.
While it is set, further out-of-sequence Read responses, ACKs that pass the Read and sequence
NAKs for the same PSN are dropped without another rewind or retry count. A single lost Read
response therefore costs one duplicate Read request.

RNR wait
~~~~~~~~

An RNR NAK puts the QP into RNR wait. The timer table is armed in RNR mode with the NAK's timer
value, and the scheduler releases the pool slots of all WQEs from the NAKed one onward, started
or not, and rolls the fetch index back to the NAKed WQE. While the QP waits, the ACK timer is off
and sequence and RNR NAKs are ignored, while ACKs are still processed. Only the RNR timer
releases the QP, and the rewind that follows counts no retry.

When the timer expires, the tracker sends a rewind. The scheduler fetches the WQEs again from the
host SQ and binds them again to their tracker entries, which keep their SSN, first PSN and
opcode. You must therefore not change a posted WQE before its CQE has been written.

Timer scan
~~~~~~~~~~

The timer table holds, per QP, an armed flag, a mode (ACK timeout or RNR wait), a 6-bit arming
sequence and a deadline in scan ticks (34 bits wide, so the longest ACK timeout fits a modular
compare). A tick is a free-running count of 1,024 cycles (2.56 us), not a scan pass. A row
holds 4 QPs, or NUM_QP/256 from 1,024 QPs up, so there are at most 256 rows. The scan reads one
row every other cycle without pause, so a pass takes at most 512 cycles and visits every QP
twice per tick, on half of the table's read bandwidth. Timeouts are rounded up to whole ticks,
and a timeout code of 0 disables the ACK timer. An expired entry queues a timer event with its
arming sequence for the tracker pipeline, which discards the event if the QP has been armed
again since. An expiry that meets a completion drain of its QP is put off to the next visit of
the scan, at most half a tick later. A timer therefore fires between T and T + 1.5 ticks after
its restart, and by T + 2 ticks when it meets a drain.

Host read errors of requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a payload read of a request frame returns an error, the builder ends the frame with abort and
reports the QPN, generation and PSN of the frame (host_error_t) to the tracker. An error on a beat
that the builder discards, or on the payload of a stale frame, is reported the same way (see
`Transmit builder`_), unless a row reset of the QP has come since the frame's descriptor was built.
The report has no backpressure, so the tracker queues it (8 entries) and takes it ahead of timers,
responses and starts. If the PSN is still unacknowledged, the WQE that holds it fails with HOST_ERR
and the tracker sends the command engine a QP error with cause HOST_READ. The flush that follows
completes that WQE with HOST_ERR and the others with WC_WR_FLUSH_ERR, in SSN order. A report for an
acknowledged PSN, for a QP that has already failed, or of an older generation changes nothing.

A WQE read of a started WQE can fail too, when the WQE is read again to be sent again (see `WQE
pool`_). When the segmenter reaches such a WQE, it sends the tracker a fail event that names the
WQE, behind the WQEs it has collected for the start port, and ends the visit. The tracker fails
the WQE with HOST_ERR and sends the QP error with cause HOST_READ, as for a payload read error,
so the flush gives the WQE its status. A fail event whose WQE an ACK has completed in the
meantime changes nothing, and the scheduler lets the QP go on once progress passes the WQE.

Flush
~~~~~

In ERR the tracker completes every ring entry with WC_WR_FLUSH_ERR in SSN order. The front takes
a broadcast ahead of every other op and waits only for room in the queue of SQ drained reports,
which a change into SQD can push and which the command engine empties at any time, and, for a
change into SQD, for the scheduler's started end (see `WQE pool`_). A change into
ERR from another state flushes at once if its flush tag lay before the front's frontier when the
front took it (see `Receive path`_) and its op issued with room at every output for the ops in
flight. Otherwise the change moves the QP to ERR, marks its flush as waiting and queues its QPN,
which needs no room at the outputs. The front starts the waiting flushes, each with an op of its
own that issues only with that room, once the newest flush tag it has taken lies before its
frontier, that of a change from ERR to ERR included. A QP is queued at most once, also across a
row reset, so the queue of NUM_QP entries never fills. The ring is reported flushed only once
the flush has started, so the scheduler's hand-over comes after it. The scheduler then hands
each remaining fetched or posted WQE to the tracker in flush events, and those complete at once.
The change into ERR and the ring-flushed report, whichever the scheduler takes second, only mark
the hand-over due and put the QP on the hand-over list, a FIFO in RAM that holds each QP once,
also across a row reset. A pop of that list, which issues only with room in the flush unit's job
queue, pushes the hand-over, so neither the broadcast nor the report waits for room while
earlier hand-overs wait behind a tracker with no output room. All send flush completions thus
leave from one source in SSN order, each with the tag just before the front's frontier when its
op issued. A change from ERR to ERR leaves the tracker's row as it is, so a flush under way,
with its hand-over, goes on and does not wait.

The change into ERR stops the QP's ACK and RNR timers, whether its flush starts at once or
waits. The tracker acts on a response or a timer event only while the QP is in RTS or SQD. In ERR
a response, also one taken while the flush waits, gets DISP_DROP. A timer event only stops the timer, so no rewind, release or retry count follows the change.

Read-response engine
--------------------

rcz_rresp takes read jobs in order, up to 32 in flight, and retires them in order. A job first
waits until the drain has passed its tag and then for the write fence, so a Read sees every
earlier Write. It then issues payload reads through the response read client and emits response
descriptors (first, middle, last or only, with an AETH on first, last and only). The builder
reports every response frame as it leaves, aborted ones included, in order, with its PSN and a
mark on a frame cut by an underrun. Once a job has emitted its last descriptor and every one of
its frames is reported, the engine reports the job done to the responder, which then releases
the held ACKs of that QP. A job that a row reset of its QP has found in the engine retires
without the report, and so does a job that the responder hands over with a reset mark (see
`Generations and stale events`_).

rcz_rresp also receives the context broadcast and takes every broadcast at once. Every broadcast
that a command makes with a state other than RTR, RTS or SQD stops the QP's jobs from its first
cycle, at the next packet boundary. For a QP that can have jobs, that is a row reset or a Modify
into ERR, also one from ERR into ERR. After a command's row reset or change into ERR or RST,
rcz_rresp raises its report to the command engine (rresp_qpc_tx_busy) until the builder has
reported every response frame handed out before the change, of any QP, which costs at most the 127
frames that may be outstanding. A later such change moves the count on, so one report covers both.
The parked command waits for the report (see `Command engine`_), so it completes only after the
QP's last response frame has left, and no Read response of the QP follows the completion. A Create
raises the report too but does not wait for it, and a change out of RST or INIT raises none. A
change into ERR made by an error event stops no job and raises no report, because the responder
holds its error NAK until the jobs that the error found have sent every response. When the builder reports a response frame aborted by a host read error,
rcz_rresp marks the frame's job slot, and the mark becomes a QP error with cause HOST_READ to the
command engine. The builder cannot be held, so the mark is kept in the slot, and the slot is not
retired until the error has been queued. An error on discarded payload of a response frame comes
after that frame's report and names its job, unless a row reset of the QP has come first (see
`Generations and stale events`_). While the builder holds the retirement
(build_rresp_error_hold, see `Transmit builder`_), rcz_rresp retires no job, and offers none to
the responder unless the offer had already begun. At most one mark per slot can wait, so no error is lost while the
command engine is busy with a long command. A marked slot is handed on into a two-entry error
queue, so a third marked job waits at retirement until the command engine takes an error, which
it does within a few cycles at any time (see `Command engine`_).

A marked report of a frame cut by an underrun rewinds the segmenter. rcz_rresp drops the job in
the segmenter and segments again the cut frame's job from the reported PSN, whose packet then
goes out as First or Only, and after it every later job in slot order from its first packet. It
reads these jobs from a store of 32 job records, written as each job leaves the fence stage, at
a few cycles per job, and the fence stage loads no new job until the replay has caught up.
rcz_rresp rewinds on every such report, not only for a QP whose error NAK the responder holds.
The error can arrive after the cut frame's report while the peer's duplicate Read Request is
still on its way, and the responder drops that request. The frames handed out after the cut one
go out again as well, because a go-back-N requester drops those of the cut frame's QP, and
replaying that QP alone would need a search of the slots. The frames in flight at the rewind,
at most the 127 that may be outstanding, thus leave twice, and the peers drop the second copies
as duplicates.

The frame count runs on across a rewind. Frames handed out before it are stale. Their reports
still count, which keeps the end counts of the jobs and the mark of a reported stop valid, but a
cut among them starts no rewind, because the replay covers it. rcz_rresp keeps the count at the
rewind and treats reports as stale until the report count reaches it. The slots from the cut frame's job up
to the newest lose their finished mark, so none of them is done before its frames of the replay
have been reported, and the responder's held ACKs and error NAK wait for them. Each slot keeps
whether its job may still send, cleared by the same rule that stops the segmenter, and a replay
sends nothing of a QP that a command has stopped.

The write fence uses two counters in rcz_dma_wr, writes issued and write responses received. A
write counts as issued when its request is taken into the write queue, on the same edge as the
drain moves past its frame, so a fence sampled when a tag passes covers every write queued
before it. A waiter records the issued count when its condition begins and waits until the
response count reaches it. The command engine uses the same fence for changes into ERR and RST.

Host DMA
--------

rcz_dma_rd serves five clients.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Client
     - Requested by
     - Data goes to
   * - SQ WQE
     - rcz_sq_sched
     - the WQE's pool slot, tagged, no ROB space
   * - RQ WQE
     - rcz_resp
     - an op of the responder pipeline, tagged, no ROB space
   * - request payload
     - rcz_sq_sched
     - rcz_tx_build through the ROB
   * - retransmit payload
     - rcz_sq_sched
     - rcz_tx_build through the ROB, issued ahead of other payload reads
   * - response payload
     - rcz_rresp
     - rcz_tx_build through the ROB

Bursts are INCR and never cross a 4 KiB boundary. Each outstanding burst has its own ARID, 16 in
all. WQE reads go up to 64 beats a burst. Payload reads are cut at 32 beats
(PAYLOAD_BURST_BEATS), because with 64-beat bursts a new burst waits for a whole 4 KiB of free
ROB space, and aligned 4 KiB reads then fell to 279 bits per cycle.

Issue arbitration serves the retransmit payload client strictly first and the other four
clients round robin. A payload burst reserves ROB space for all its beats when it is issued.
Its beats take their slots as they arrive and free them as the builder reads them out, and the
ROB delivers data in issue order per client. A payload client short of space takes a token that
keeps the other payload clients out of freed space until it issues, and the retransmit client
can take the token over.

WQE data takes no ROB space. Each WQE client has an output queue two entries deep, and while one
is full the read DMA holds m_axi_rready low, so payload beats behind a stalled WQE consumer wait
as well. The WQE consumers (the scheduler and the responder) must therefore drain in bounded
time. The last flag of a WQE beat marks the burst's highest-numbered beat, which is not always
the last one delivered. Payload beat indices wrap at 64.

For a payload client an error response marks the affected beat and every later beat of the
request, in request order, and a packet with bad payload is not sent or is aborted. A WQE beat
carries only its own response, so the scheduler fails only the WQEs of a batch whose own reads
failed (see `WQE pool`_). The consumer completes such a WQE with an error and moves the QP to
ERR.

Each payload client also gets a registered ready-beat count, the number of beats the read DMA
will deliver on consecutive cycles, saturating at 127. The builder uses it to decide when a frame
may start. To keep the count true, a client whose consumer took a beat in the previous cycle is
served first by the ROB read. Among such clients the one that has taken beats for the most
consecutive cycles keeps the ROB read, and the others get only the picks it cannot use. A
frame that started on its count therefore keeps one beat per cycle even when another client's
consumer, such as the builder's buffer for a waiting re-sent packet, starts to take beats
beside it. When two clients start to take beats in the same cycle, the first one picked keeps
the ROB read, and the count of the other does not hold.

The count must also promise that the rest of the payload follows at one beat per cycle once the
host returns it at that rate, or the builder starts a frame at its threshold and aborts it. The
read DMA therefore neither counts nor reads out the beats of a payload read until every burst of
that read is issued, so a read whose later burst still waits for ROB space shows nothing. It
also times each later burst of a read against its first one. The burst's data cannot arrive
sooner after the first burst's data than the cycles between their issues, nor sooner than the
beats of every burst issued in between, of any client, because the read data channel carries
one beat per cycle. Where that span exceeds the read's own beats before the burst, the burst
returns after a gap even from a host at one beat per cycle and a fixed latency. The read's
beats then wait until that burst starts to arrive, or until the first burst has delivered the
span less those beats, plus one, which covers the gap. Reads whose bursts issue back to back
are counted as their first beats arrive.

rcz_dma_wr takes payload writes from the receive drain and CQE writes from rcz_cq into one
in-order queue and issues them on AWID 0, aligning bytes with WSTRB. Because the fabric keeps
same-ID writes in order, as a PCIe bridge does with posted writes, a CQE is never visible before
its payload. The ACK for a Write leaves once its payload is in this queue, not after the write
response. A later payload write error therefore cannot be reported to the peer. rcz_dma_wr sends
it to the command engine as a QP error with cause HOST_WRITE instead, which moves the QP to ERR
with EV_QP_FATAL. A CQE write error sets STATUS.FATAL, and rcz_dma_wr raises EV_DEVICE_FATAL
itself. A CQE request carries the whole 32-byte CQE in one handshake and becomes one write of 32
aligned bytes.

Completions
-----------

rcz_cq keeps a send and a receive completion ring per QP, each as deep as its work queue. One
CQE per WQE cannot overflow a ring as long as software reuses a WQE slot only after reading its
CQE. Completions arrive from rcz_retx (send side) and rcz_resp (receive side), each with the tag
of the frame it depends on, and rcz_cq holds each one until the drain has passed that tag.
A CQE is 32 bytes, written in one beat, and carries the WQE index, QPN, opcode, status, byte
count and a phase bit. Its layout is given under "Host memory formats" in the Rochlitz-RDMA
interface specification.

rcz_cq takes a row reset at once, whatever the room toward the write DMA, as an op of its slice
ahead of the completions that wait at its intake. The CQEs that passed the slice before the
reset keep the ring positions of the old row and go to the write DMA in their order, and the new
row counts both rings from 0. A completion of the old generation that reaches the slice after
the reset is stale. From the cycle after the take, rcz_cq raises its report to the command engine
(cq_qpc_cqe_busy) until every CQE that passed the slice ahead of the reset has been taken into
the write queue. It counts the CQEs of every QP, which costs at most the CQEs of its 8-entry output
queue, and a later row reset moves the count on, so one report covers both. The parked command
records its write fence only once the report has fallen (see `Command engine`_).

Events between units
--------------------

Every event is a packed struct from rcz_pkg. Events carry the producer's generation where they
can meet a reset QP. Unless the table says otherwise, a transfer is a valid and ready handshake,
and the producer holds the struct stable while valid is high and ready is low.

.. list-table::
   :header-rows: 1
   :widths: 20 22 22 36

   * - Struct
     - Producer
     - Consumer
     - Handshake and notes
   * - cmd_req_t
     - rcz_csr
     - rcz_qpc
     - valid and ready, one command at a time
   * - cmd_rsp_t
     - rcz_qpc
     - rcz_csr
     - valid, once per command
   * - qp_cfg_t
     - rcz_qpc
     - every slice owner and rcz_tx_build
     - valid and ready per owner. The command engine waits for all owners before the next step
   * - rx_state_t
     - rcz_qpc (RX state table)
     - rcz_rx
     - table read port, fixed latency
   * - tx_hdr_t
     - rcz_qpc (TX header table)
     - rcz_tx_build
     - table read port. The address comes combinationally from the descriptor, and the data
       one cycle later
   * - global_cfg_t
     - rcz_csr
     - all units
     - level, register contents
   * - qp_err_t
     - rcz_sq_sched, rcz_retx, rcz_resp, rcz_rresp, rcz_dma_wr
     - rcz_qpc
     - valid and ready per producer, arbitrated in rcz_qpc
   * - SQ drained report (QPN and generation)
     - rcz_retx
     - rcz_qpc
     - valid and ready. rcz_qpc raises EV_SQ_DRAINED
   * - started end at a change into SQD (QPN and WQE index)
     - rcz_sq_sched
     - rcz_retx
     - valid alone, in the cycle the scheduler takes the change. The tracker holds it until it
       takes the change
   * - async_event_t
     - rcz_qpc, rcz_sq_sched, rcz_dma_wr
     - rcz_csr
     - valid and ready into the event FIFO, which drops and counts on overflow
   * - doorbell_t
     - rcz_csr
     - rcz_sq_sched (SQ), rcz_resp (RQ)
     - valid and ready
   * - dma_rd_req_t
     - each read client
     - rcz_dma_rd
     - valid and ready per client (rd_client_e)
   * - dma_rd_beat_t
     - rcz_dma_rd
     - each read client
     - valid and ready per client. Payload in issue order with a ready-beat count per
       client, WQE beats tagged
   * - dma_wr_req_t, dma_wr_beat_t
     - rcz_rx (drain), rcz_cq
     - rcz_dma_wr
     - valid and ready. A payload request comes before its beats, and a CQE request carries
       its 32 bytes in one handshake
   * - write fence counters
     - rcz_dma_wr
     - rcz_rresp, rcz_qpc
     - level, writes issued and write responses received
   * - cq_qpc_cqe_busy
     - rcz_cq
     - rcz_qpc
     - level, from the cycle after a row reset is taken until the CQEs ahead of it are in the
       write queue
   * - counter strobes
     - rcz_rx, rcz_resp, rcz_retx, rcz_cq, rcz_dma_wr, rcz_qpc and the other units together
     - rcz_csr
     - one strobe vector per source, a pulse per event. rcz_csr registers the number of
       strobes of each counter in the cycle and adds it one cycle later
   * - drain_next, arrival_next
     - rcz_rx
     - rcz_qpc, rcz_resp, rcz_rresp, rcz_cq, and rcz_retx (arrival_next only)
     - level, oldest tag not yet drained and next tag to be given
   * - tx_req_desc_t
     - rcz_sq_sched
     - rcz_tx_build
     - valid and ready, new-request and retransmit queues, carrying the generation. Inline
       payload starts at byte 0 of inline_data. The stale and reset marks beside the descriptor
       (see `Rewinds and the send epoch`_) can rise while it is offered, and the builder reads
       them in the cycle it takes the descriptor. The descriptor itself stays as it was offered
   * - host_error_t
     - rcz_tx_build
     - rcz_retx
     - valid only, one cycle after the last beat of a request frame cut by a payload read
       error. A read error on discarded or stale request payload waits in its payload client's
       register and comes in a cycle in which no request frame ends on its own read error
   * - epoch_update_t
     - rcz_sq_sched
     - rcz_tx_build
     - valid, with a flag on the update of a row reset, written into the epoch table and the
       marks of the queued descriptors before any descriptor of the new epoch
   * - tx_ack_desc_t
     - rcz_resp
     - rcz_tx_build
     - valid and ready, ACK and NAK queue
   * - resp_build_ack_owed
     - rcz_resp
     - rcz_tx_build
     - level, the ACK and NAK descriptors built before the responder's last broadcast op that
       the builder has not taken by the start of the cycle. Valid whenever the builder is
       offered a broadcast
   * - tx_rsp_desc_t
     - rcz_rresp
     - rcz_tx_build
     - valid and ready, read-response queue, carrying the generation. The builder reports
       every response frame back to rcz_rresp (next row)
   * - response frame report and read error
     - rcz_tx_build
     - rcz_rresp
     - valid only, in descriptor order, with QPN, generation, job and PSN. A frame cut by an
       underrun carries a mark that has rcz_rresp send it again. A frame ended by its own
       read error carries the error with its report. A read error on the discarded rest of an
       aborted response frame comes after that frame's report, in a cycle with no frame report,
       and names the same job
   * - build_rresp_error_hold
     - rcz_tx_build
     - rcz_rresp
     - level, from a response frame's underrun abort until its discard ends without a read
       error or until the cycle of that error's report. rcz_rresp starts no job done offer
       while it is high
   * - wqe_start_t
     - rcz_sq_sched
     - rcz_retx
     - valid and ready, up to four WQEs of one QP with their local addresses, flush entries, a give-back request with no
       WQEs, or a fail event with one started WQE read in error, with the bind epoch of the
       last release the scheduler took
   * - rewind_t
     - rcz_retx
     - rcz_sq_sched
     - valid and ready into the rewind queue, with the release flag and the bind epoch. A
       give-back release has the give-back flag and moves no send position
   * - progress_t
     - rcz_retx
     - rcz_sq_sched
     - valid and ready. Completed WQEs, oldest incomplete WQE, oldest unacknowledged PSN and
       offset, LSN, RNR wait, bind epoch
   * - rx_req_hdr_t
     - rcz_rx
     - rcz_resp
     - valid and ready, in arrival order. Valid whenever a header waits
   * - rx_rsp_hdr_t
     - rcz_rx
     - rcz_retx
     - valid and ready, in arrival order. Valid whenever a header waits
   * - disposition_t
     - rcz_resp, rcz_retx, rcz_rx
     - rcz_rx (disposition table)
     - valid and ready, exactly one per tag
   * - read_job_t
     - rcz_resp
     - rcz_rresp
     - valid and ready into the job FIFO, with the aged flag and the reset mark beside it (see
       `Receive path`_ and `Generations and stale events`_), either of which may rise while the
       job waits
   * - read_job_done_t
     - rcz_rresp
     - rcz_resp
     - valid and ready, after the builder has reported every frame of the job
   * - completion_t
     - rcz_retx (send), rcz_resp (receive)
     - rcz_cq
     - valid and ready, held in rcz_cq until the drain passes its tag or the completion has
       aged. The aged flag beside it may rise while the completion waits. wqe_idx is the ring
       index on both sides

Budgets
-------

The figures below were recomputed from the rates above. All are measured at the stream ports.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Figure
     - Target
     - Budget
   * - 4 KiB Writes, PMTU 4,096, 64 QPs, 400-cycle host read latency
     - 237 payload bits per cycle
     - A beat holds ROB space from issue to read-out, about 400 + 8 + 30 = 440 cycles, so the
       16 KiB ROB (131,072 bits) carries about 298 bits per cycle. With the threshold raised to a
       whole 64-beat payload it is about 494 cycles and 265 bits per cycle. No ROB space is
       reserved for retransmission, because that would miss the figure. Payload bursts of 32
       beats keep a new burst from waiting for a whole 4 KiB of free space. The second burst of
       a read still often waits for space and returns after a gap, and the frame then starts
       only once the gap is covered, which lengthens the hold. 239.2 bits per cycle are
       measured, with no frame aborted
   * - 64-byte Writes, 256 QPs
     - 1 packet per 4 cycles per direction
     - A Write Only frame is 138 bytes (3 beats) and an ACK 62 bytes (1 beat), so 4 beats per
       packet fill the transmit port. Measured with inline WQEs, at least 16 posted per QP per
       doorbell. A 2 KiB fetch lasts 64 cycles, so a 400-cycle latency needs about 7 fetches in
       flight and about 116 pool slots. Non-inline Writes need one payload read per packet and
       are bounded by the 16 read IDs to about one packet per 25 cycles
   * - 64-byte Writes, one QP
     - 1 packet per 4 cycles
     - 16 WQEs in flight at 4 cycles each allow a 64-cycle loopback round trip with a 2-cycle link
       each way. This is the tightest figure. Its cycle-by-cycle budget is under "Performance"
       in the Rochlitz-RDMA interface specification
   * - sequence NAK to first re-sent packet
     - 64 cycles plus one host read latency (464)
     - About 25 cycles through receive, tracker, rewind, segmenter and builder, the 400-cycle
       read and the 8-beat threshold give about 433 cycles. The five-packet Write case with no
       other QP sending measures 437. Inline WQEs need no read. Under full load the read may also
       wait up to one frame time (about 124 cycles at line rate) for ROB space
   * - ACK and NAK processing
     - one per two cycles
     - one op per cycle across QPs and on one QP, against a need of 0.75 op per cycle with WQE
       started events included
   * - timer scan
     - every QP each 1,024 cycles
     - one row every other cycle on half of the read port, which is NUM_QP / 512 entries per
       cycle from 1,024 QPs up (8 at 4,096 QPs) and a pass of at most 512 cycles
   * - clock
     - 400 MHz in ASAP7
     - A 32-bit add takes about 1.1 ns of the 2.5 ns period. Byte rotators, the 512-bit CRC, the
       checksum adder tree and the tracker's window compares are each split over two stages

The unit testbenches measure these figures of the units alone, each against its line of the
one-QP round trip budget in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Unit
     - Figure
     - Measured
   * - rcz_rx
     - last beat accepted to header at the responder or tracker, ICRC check included
     - 6 cycles
   * - rcz_rx
     - disposition to the drain moving past the frame
     - 3 cycles
   * - rcz_retx
     - response header to progress event
     - 5 cycles
   * - rcz_retx
     - ACK ops
     - 1 per cycle across QPs and on one QP
   * - rcz_sq_sched
     - PSN assigned to descriptor at the builder
     - 1 cycle
   * - rcz_sq_sched
     - progress event to the next PSN assigned
     - at most 8 cycles
   * - rcz_sq_sched
     - 64-byte inline Writes, on one QP and on 256 QPs
     - 0.25 packets per cycle, the limit of the test's builder model
   * - rcz_tx_build
     - descriptor accepted to first beat valid
     - 7 cycles with host payload, 6 without

Limits
------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Area
     - Limit
   * - network
     - IPv4 only, no VLAN tags and no IP options (such frames go to the exception stream), one
       global PKey
   * - transport
     - RC only. No immediate data, invalidate, atomics or SRQ
   * - work requests
     - one scatter/gather entry per WQE, inline payload up to 64 bytes
   * - completions
     - one send and one receive CQ per QP, no shared CQs
   * - memory
     - one contiguous host address range per memory region, no address translation
   * - small Sends on one QP
     - a Send whose RQ WQE is posted but not fetched waits for the fetch
   * - congestion control
     - none. Congestion control and pacing come later as a separate block
