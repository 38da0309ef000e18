Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and
the plan. They worked concrete cases through it step by step, recomputed its budgets, and
reported only faults they could show with a failing case. Each fault below was fixed in the plan,
and "Rochlitz-RDMA architecture" describes the fixed design. A second review covered the changes
that the first one caused, in the same way.

Most units are not built yet. A test marked planned does not exist yet, and "Rochlitz-RDMA
verification plan" tracks its status.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A Read (PSN 10) and then a Write (PSN 11) on one QP. The read job counted as done when
       its descriptor was queued, so ACK 11 left while the response frame still waited for its
       payload. The requester saw an ACK pass a Read with missing responses and rewound, and
       ordinary mixed traffic caused retransmissions and replayed Reads.
     - high
     - An accepted Read request sets no ACK-pending. A read job stays outstanding until the
       builder has sent its last response frame, and the QP's ACKs and NAKs are held until then.
     - planned: top-level test mixed_order (no link faults, responses and ACKs in PSN order,
       no rewinds, retries or duplicate Reads)
   * - 2
     - Sixteen QPs each fetch 16 WQEs into the 256-slot pool and then block on zero credits, RNR
       wait with unlimited retries or SQD. The next visit is queued although no slot is free, and
       the segmenter waits for data that was never requested. The whole send side hangs.
     - high
     - A visit is queued only if the QP's next WQE is in the pool or being fetched. A QP holds at
       most 128 unstarted WQEs and fetches only what it could start. A QP that blocks returns its
       unstarted WQEs and rolls its fetch index back.
     - planned: top-level test pool_blocked (many QPs blocked on credits and in SQD while
       others keep full rate, then released)
   * - 3
     - The final ACK of a transfer is lost. The timeout rewinds to the first packet of the newest
       WQE, which the segmenter treats as new. The WQE gets a second SSN, a second ring entry and
       a second CQE, and SSN stays one ahead of MSN from then on.
     - high
     - The SQ slice records the newest WQE ever started, and only a WQE past it gets an SSN and
       a WQE started event. A rewind keeps the SSN.
     - planned: top-level test lost_final_ack (one CQE per WQE, later Sends not held at LSN)
   * - 4
     - Response 100 of a 16-packet Read is lost. Responses 101 to 115 each start a rewind, 15
       duplicate Read requests go out, and the responder's too-many-Reads check can move the QP
       to ERR.
     - high
     - A rewind-pending flag in the tracker slice suppresses further rewinds and retry counts
       for the same PSN until it is answered or the timer fires.
     - planned: top-level test lost_read_response (one duplicate Read request, one retry count)
   * - 5
     - An RQ WQE fetch return is written straight into the responder slice while a Send op of
       the same QP holds the row. The Send writes back the old row and the fetched WQE is lost.
       The next Send hangs or lands in the wrong buffer.
     - high
     - RQ WQE fetch returns are ops of the responder pipeline. A Send waiting for a WQE stalls
       only new request ops.
     - planned: rcz_resp unit test rq_fetch_collision (fetch returns at each pipeline offset
       from a Send of the same QP)
   * - 6
     - A Write frame with tag 100 waits for the responder while Modify to RST gives the QP a new
       generation. The responder drops the stale event without a disposition, and the in-order
       drain waits on tag 100 forever. A stale request descriptor likewise leaves payload in the
       ROB that blocks all later frames.
     - high
     - A stale event loses only its effect on the context. It still gets a drop disposition, its
       ROB beats are read out and discarded, and its pool slots and read jobs are freed.
     - planned: top-level test reset_mid_traffic (Modify to RST and to ERR, Destroy with QPN
       reuse, in both directions, then full traffic), and the rcz_rx checker assertion of one
       disposition per released tag
   * - 7
     - A QP with three Read response frames still in the receive buffer moves to ERR. The flush
       CQEs carry no tag and are written before the drain writes the three payloads, which then
       land in buffers that software already got back. A partly received Send does the same at
       an RQ flush.
     - high
     - On a change into ERR or RST the command engine records the newest arrival tag. Flush
       completions and the command's own completion wait until the drain has passed it.
     - planned: top-level test err_flush_16 with payload frames held behind write backpressure,
       the memory model flagging any write after its buffer's CQE
   * - 8
     - A Write's payload is queued, the ACK leaves and the requester writes a success CQE. About
       400 cycles later the host answers the payload write with SLVERR. A remote operational NAK
       for a PSN already acknowledged would be discarded by the peer as a ghost.
     - high
     - A payload write error moves the QP to ERR with an async event and sends no NAK. A CQE
       write error sets STATUS.FATAL.
     - planned: top-level test host_errors (error responses on WQE fetch, payload read, payload
       write and CQE write, each against the specified outcome)
   * - 9
     - An 8 KiB Send sent as a credit probe. PSN 20 draws an RNR NAK and PSN 21 then draws a
       sequence NAK for PSN 20. The sequence NAK ends the RNR wait and costs a retry, every
       round, and the QP reaches retry exceeded in about 2 us without waiting out its RNR timer.
     - high
     - An RNR NAK sets the responder's NAK silence flag. In RNR wait the tracker ignores
       sequence NAKs for the waiting PSN.
     - planned: top-level test rnr_multi_packet_send (retry_cnt 1, rnr_retry 7, receives posted
       later, the Send completes without error)
   * - 10
     - A NAK names the third packet of a five-packet 4 KiB Write. A store-and-forward builder
       waits for all 64 beats, and the first beat leaves after about 25 + 400 + 63 = 488 cycles
       against 464. Under load the rewound QP also waits a DRR round and behind frames already
       in the ROB.
     - high
     - Frames start at a start threshold (8 beats) and end with abort on an underrun. Rewinds
       have a queue ahead of the visit FIFO, re-sent packets a descriptor queue and a read
       client of their own, and a send epoch drops stale descriptors. The figure is measured
       with no other QP sending.
     - planned: top-level tests perf_nak_latency and read_stall_abort (host read stalls force
       aborted frames, recovery checked)
   * - 11
     - 64-byte Writes on one QP. Sixteen WQEs in flight at one per 4 cycles allow a 64-cycle
       round trip, but a stage-by-stage count with RAM output registers and FIFO cycles gives
       about 66, or one packet per 4.1 cycles.
     - medium
     - The interface specification carries a cycle-by-cycle budget of the loop. The active list
       and visit FIFO bypass when empty, and the drain tag advances when the write-queue entry
       is reserved.
     - planned: top-level test perf_write64_one_qp, reporting the round trip beside the rate
   * - 12
     - The tracker needs about 0.75 ops per cycle (ACKs at one per 2 cycles and WQE started
       events at one per 4), but the plan issued one op per 2 cycles.
     - medium
     - One op per cycle across QPs, a same-QP follower held only for the window compare, and up
       to four WQEs per started event.
     - planned: rcz_retx unit test ack_rate, and the 64-byte performance tests
   * - 13
     - 64-byte Writes over 256 QPs with a 400-cycle read latency. Non-inline Writes need one
       payload read per packet, six times what 16 read IDs allow, and inline WQEs fetched fewer
       than 7 at a time also run out of IDs.
     - medium
     - The figure is specified with inline WQEs, at least 16 posted per QP per doorbell and a
       400-cycle latency, and the specification states the non-inline bound.
     - planned: top-level test perf_write64_256qp under those conditions

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - The ROB is full of new-request payload and a NAK queues a retransmission. The builder
       starts no new request while the retransmit queue holds a descriptor, so no frame drains
       the ROB, the retransmit read never gets space, and transmission stops.
     - high
     - The retransmit queue gets priority only once its head frame can start. Until then the
       builder serves new requests and read responses. A rewinding QP sends all its packets
       through the retransmit queue up to the send position it had at the rewind, and its stale
       new-request descriptors are dropped by epoch. The retransmit read client keeps issue
       priority.
     - planned: top-level test retx_rob_full (NAK while other QPs fill the ROB behind a slow
       host), and a checker assertion of per-QP PSN order on the transmit stream
   * - 15
     - An ACK arrives late, after a timeout has already rewound the WQE. The tracker completes
       the WQE, its slot is freed and refilled by another QP's fetch, and the segmenter still
       sends from it, so the re-sent packet carries another WQE's fields.
     - high
     - Only the scheduler frees slots, in SQ order, for WQEs that are both completed and behind
       the send position. Progress carries the oldest incomplete WQE and the oldest
       unacknowledged PSN with its offset, and a send position that progress has overtaken
       jumps forward to it.
     - planned: top-level test late_ack_rewind (link delay longer than the ACK timeout), and an
       rcz_sq_sched checker assertion that the segmenter reads only FILLED slots of its QP
   * - 16
     - Sixteen QPs enter RNR wait with unlimited RNR retries. Each holds its 16 started WQEs in
       pool slots, because blocking returned only unstarted ones, so the whole pool stays taken
       and no other QP can fetch.
     - high
     - Entering RNR wait releases the slots of every WQE from the NAKed one onward, started or
       not, and rolls the fetch index back. The rewind after the RNR timer fetches them again
       and binds them to their tracker entries, which keep SSN, first PSN and opcode. A rewind
       after an ACK timeout releases slots the same way, so a dead peer holds none while it
       waits.
     - planned: top-level test rnr_pool_hold (16 QPs to empty RQs while others keep full rate,
       receives posted later, each Send completes once)
   * - 17
     - A QP resets or blocks while a WQE fetch is in flight. Its slots are freed and handed to
       another QP, then the late data overwrites the new owner's WQE, and the slot is freed a
       second time.
     - high
     - Slots have four states: FREE, FETCHING, FILLED and CANCELLED. Reset or blocking frees
       only FILLED slots and marks FETCHING ones CANCELLED. The return of a CANCELLED fetch
       discards its data and frees the slot once.
     - planned: top-level test reset_during_fetch (Modify to RST and LSN blocking with fetches
       held by host latency), and an rcz_sq_sched checker assertion of one free per allocation
   * - 18
     - Modify to RST completes while payload writes of the QP are still queued for the host.
       Software reuses the buffers and the old writes land afterwards. The drain tag only
       ensures that writes were queued, not that they reached memory.
     - high
     - A change into ERR or RST completes only after the drain has passed the recorded tag and
       every host write queued until then has its write response, using the write-fence
       counters of the read-response engine.
     - planned: top-level test rst_write_fence (Modify to RST under heavy write backpressure,
       the memory model flagging writes after the command completes)
   * - 19
     - The host delivers read data slower than one beat per cycle. Every frame longer than the
       start threshold underruns and aborts, and its retransmission starts at the same
       threshold and aborts again, so large frames never get through.
     - high
     - After an abort the builder doubles its start threshold up to the whole payload, and
       re-sent packets start only with their whole payload buffered. After 64 frames without an
       underrun the threshold steps back toward TX_START.
     - planned: top-level test slow_host (read data at one beat per two cycles, 4 KiB Writes
       complete, aborts stay bounded)
