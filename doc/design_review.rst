Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and
the plan. They worked concrete cases through it step by step, recomputed its budgets, and
reported only faults they could show with a failing case. Each fault below was fixed in the plan,
and "Rochlitz-RDMA architecture" describes the fixed design. A second review covered the changes
that the first one caused, in the same way.

Most units have a testbench of their own under dv/unit, and the last column names the unit tests
that check each fix. Each row also says whether its top-level test in dv/top passes under make
test. A test marked planned is not written yet.
"Rochlitz-RDMA verification plan" tracks the status of each.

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
     - dv/unit/resp (an accepted Read marks no ACK, and no ACK leaves before the QP's earlier
       read jobs are reported done) and dv/unit/rresp (a job is reported done only after the
       builder reports its last frame sent). Top-level test mixed_order, passes
   * - 2
     - Sixteen QPs each fetch 16 WQEs into the 256-slot pool and then block on zero credits, RNR
       wait with unlimited retries or SQD. The next visit is queued although no slot is free, and
       the segmenter waits for data that was never requested. The whole send side hangs.
     - high
     - A visit is queued only if the QP's next WQE is in the pool or being fetched. A QP's chain
       holds at most 240 slots and the QP fetches only what it could start. A QP that blocks
       returns its unstarted WQEs and rolls its fetch index back.
     - dv/unit/sq_sched phases limits, credits and sqd (QPs held by the ring, window, Read,
       LSN and SQD limits, then released), with the rcz_sq_sched checker bounding each QP's
       chain at 240 slots. The full pool itself: top-level test pool_blocked, in
       progress
   * - 3
     - The final ACK of a transfer is lost. The timeout rewinds to the first packet of the newest
       WQE, which the segmenter treats as new. The WQE gets a second SSN, a second ring entry and
       a second CQE, and SSN stays one ahead of MSN from then on.
     - high
     - The SQ slice records the newest WQE ever started, and only a WQE past it gets an SSN and
       a WQE started event. A rewind keeps the SSN.
     - dv/unit/retx scenario lost_ack (final ACK lost, one timeout rewind, one completion per
       WQE) and dv/unit/sq_sched phases seq_naks and rnr_timeouts (timeout rewinds, and the
       bench fails a WQE started twice). Top-level tests lost_final_ack and
       lost_final_ack_timeout, passes
   * - 4
     - Response 100 of a 16-packet Read is lost. Responses 101 to 115 each start a rewind, 15
       duplicate Read requests go out, and the responder's too-many-Reads check can move the QP
       to ERR.
     - high
     - A rewind-pending flag in the tracker slice suppresses further rewinds and retry counts
       for the same PSN until it is answered or the timer fires.
     - dv/unit/retx scenario lost_read (one response of a 16-packet Read lost, exactly one
       rewind and one retry count). Top-level test lost_read_response, passes
   * - 5
     - An RQ WQE fetch return is written straight into the responder slice while a Send op of
       the same QP holds the row. The Send writes back the old row and the fetched WQE is lost.
       The next Send hangs or lands in the wrong buffer.
     - high
     - RQ WQE fetch returns are ops of the responder pipeline. A Send waiting for a WQE stalls
       only new request ops.
     - dv/unit/resp phase rq fetch collision (fetch returns at 17 offsets around a Send of the
       same QP, and Sends waiting for a WQE not yet fetched)
   * - 6
     - A Write frame with tag 100 waits for the responder while Modify to RST gives the QP a new
       generation. The responder drops the stale event without a disposition, and the in-order
       drain waits on tag 100 forever. A stale request descriptor likewise leaves payload in the
       ROB that blocks all later frames.
     - high
     - A stale event loses only its effect on the context. It still gets a drop disposition, its
       ROB beats are read out and discarded, and its pool slots and read jobs are freed.
     - events of an old generation or send epoch in dv/unit/retx scenario reset, dv/unit/resp
       phase stale events, dv/unit/sq_sched phase row_reset, dv/unit/rresp and the
       dv/unit/tx_build rewind phase (stale descriptors with payload). The rcz_rx checker
       asserts exactly one disposition per tag. Top-level test reset_mid_traffic, seeds 1 to 6
   * - 7
     - A QP with three Read response frames still in the receive buffer moves to ERR. The flush
       CQEs carry no tag and are written before the drain writes the three payloads, which then
       land in buffers that software already got back. A partly received Send does the same at
       an RQ flush.
     - high
     - On a change into ERR or RST the command engine records the newest arrival tag. Flush
       completions and the command's own completion wait until the drain has passed it.
     - dv/unit/cq (CQEs held behind a frozen drain) and dv/unit/qpc (Modify into ERR and RST
       completes only once the drain has passed the recorded tag). Top-level test
       modify_err_16_inflight, passes, with Read response payloads held behind stalled host
       writes
   * - 8
     - A Write's payload is queued, the ACK leaves and the requester writes a success CQE. About
       400 cycles later the host answers the payload write with SLVERR. A remote operational NAK
       for a PSN already acknowledged would be discarded by the peer as a ghost.
     - high
     - A payload write error moves the QP to ERR with an async event and sends no NAK. A CQE
       write error sets STATUS.FATAL.
     - dv/unit/dma_wr (a payload write error becomes a QP error with cause HOST_WRITE, a CQE
       write error sets the fatal status and raises DEVICE_FATAL) and dv/unit/qpc (each cause
       moves the QP to ERR with its event, fatal status and irq). Top-level test
       host_err_write (also run as host_errors), passes, and host_err_payload,
       host_err_responder and host_err_wqe_fetch for the read side, pass
   * - 9
     - An 8 KiB Send sent as a credit probe. PSN 20 draws an RNR NAK and PSN 21 then draws a
       sequence NAK for PSN 20. The sequence NAK ends the RNR wait and costs a retry, every
       round, and the QP reaches retry exceeded in about 2 us without waiting out its RNR timer.
     - high
     - An RNR NAK sets the responder's NAK silence flag. In RNR wait the tracker ignores
       sequence NAKs for the waiting PSN.
     - responder half in dv/unit/resp phase rnr (a three-packet Send to an empty RQ draws one
       RNR NAK, and its later packets stay silent). The tracker half and the whole case:
       top-level test rnr_multi_packet_send, passes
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
     - dv/unit/tx_build underrun phase (frames aborted on a missing payload beat). Top-level
       test perf_nak_retransmit (perf_nak_latency), passes, and read_stall_abort, passes.
       Under load: perf_nak_loaded, reported only
   * - 11
     - 64-byte Writes on one QP. Sixteen WQEs in flight at one per 4 cycles allow a 64-cycle
       round trip, but a stage-by-stage count with RAM output registers and FIFO cycles gives
       about 66, or one packet per 4.1 cycles.
     - medium
     - The interface specification carries a cycle-by-cycle budget of the loop. The active list
       and visit FIFO bypass when empty, and the drain tag advances when the write-queue entry
       is reserved.
     - each unit's line of the budget in dv/unit/sq_sched (phases latency_one_qp and
       perf_one_qp), dv/unit/tx_build, dv/unit/rx, dv/unit/resp and dv/unit/retx. The loop
       itself: top-level test perf_64b_1qp (make perf-write64-one-qp), passes
   * - 12
     - The tracker needs about 0.75 ops per cycle (ACKs at one per 2 cycles and WQE started
       events at one per 4), but the plan issued one op per 2 cycles.
     - medium
     - One op per cycle across QPs and on one QP. The tracker keeps the ring's first PSNs in a
       slice of their own, read one stage ahead, so the window compares take a stage without
       holding a follower. A started event carries up to four WQEs.
     - dv/unit/retx scenario rate (at least 0.75 ops per cycle with started events
       interleaved, at least one ACK per two cycles on 12 QPs and on one QP). The 64-byte
       top-level performance tests perf_64b_1qp and perf_64b_256qp, pass
   * - 13
     - 64-byte Writes over 256 QPs with a 400-cycle read latency. Non-inline Writes need one
       payload read per packet, six times what 16 read IDs allow, and inline WQEs fetched fewer
       than 7 at a time also run out of IDs.
     - medium
     - The figure is specified with inline WQEs, at least 16 posted per QP per doorbell and a
       400-cycle latency, and the specification states the non-inline bound.
     - dv/unit/sq_sched phase perf_many_qps (one packet per 4 cycles on 256 QPs, inline WQEs,
       400-cycle WQE read latency). Top-level test perf_64b_256qp (make perf-write64-256qp),
       passes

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
     - dv/unit/tx_build phase order_retx_rule (a retransmit waiting for its payload lets other
       frames pass and starts soon after the payload arrives). The rcz_tx_build checker asserts
       per-QP PSN order within a send epoch. The full ROB itself: top-level test retx_rob_full,
       passes. A late re-sent payload beside another QP's new Write: retx_follower,
       passes, and dv/unit/dma_rd phase stream
   * - 15
     - An ACK arrives late, after a timeout has already rewound the WQE. The tracker completes
       the WQE, its slot is freed and refilled by another QP's fetch, and the segmenter still
       sends from it, so the re-sent packet carries another WQE's fields.
     - high
     - Only the scheduler frees slots, in SQ order, for WQEs that are both completed and behind
       the send position. Progress carries the oldest incomplete WQE and the oldest
       unacknowledged PSN with its offset, and a send position that progress has overtaken
       jumps forward to it.
     - the rcz_sq_sched checker assertion that the segmenter sends only from FILLED slots of
       its own QP, in every dv/unit/sq_sched run. Top-level tests late_ack_rewind and
       read_double_timeout, both pass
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
     - dv/unit/sq_sched phase rnr_timeouts (RNR waits give back started WQEs, which are
       fetched and bound again) and dv/unit/retx scenario rnr (a Read response for an entry
       without a slot is dropped). Sixteen QPs holding the pool: top-level test rnr_pool_hold,
       passes, and err_pool_release (QPs moved to ERR beside a timeout), passes
   * - 17
     - A QP resets or blocks while a WQE fetch is in flight. Its slots are freed and handed to
       another QP, then the late data overwrites the new owner's WQE, and the slot is freed a
       second time.
     - high
     - Slots have four states: FREE, FETCHING, FILLED and CANCELLED. Reset or blocking frees
       only FILLED slots and marks FETCHING ones CANCELLED. The return of a CANCELLED fetch
       discards its data and frees the slot once.
     - dv/unit/sq_sched phase row_reset (Modify to RST while WQE fetches are held 100 to 500
       cycles), with the rcz_sq_sched checker asserting one free per allocation and fetch
       returns only into FETCHING or CANCELLED slots. Top-level test reset_during_fetch,
       passes
   * - 18
     - Modify to RST completes while payload writes of the QP are still queued for the host.
       Software reuses the buffers and the old writes land afterwards. The drain tag only
       ensures that writes were queued, not that they reached memory.
     - high
     - A change into ERR or RST completes only after the drain has passed the recorded tag and
       every host write queued until then has its write response, using the write-fence
       counters of the read-response engine.
     - dv/unit/qpc flush wait (Modify into RST and into ERR stays busy until the write
       responses reach the count issued when the drain passed the tag). Top-level test
       rst_write_fence, passes
   * - 19
     - The host delivers read data slower than one beat per cycle. Every frame longer than the
       start threshold underruns and aborts, and its retransmission starts at the same
       threshold and aborts again, so large frames never get through.
     - high
     - After an abort the builder doubles its start threshold up to the whole payload, and
       re-sent packets start only with their whole payload buffered. After 64 frames without an
       underrun the threshold steps back toward TX_START.
     - dv/unit/tx_build underrun phase (the threshold doubles after an abort, a re-sent packet
       waits for its whole payload while it is raised, and the threshold steps back after clean
       frames). Top-level test slow_host, passes

Review of the scheduler, tracker and builder as built
-----------------------------------------------------

A later review worked cases through the send scheduler, the retransmission tracker and the
builder's retransmit queue as "Rochlitz-RDMA architecture" described them. Each case got a
directed unit test or check. Five of the nine were faults and were fixed. The others were
already handled, and their tests stay.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A visit sends 16 inline Writes from its copy of the SQ row. A doorbell with producer
       index 17 and tracker progress land in mid-visit, and the write-back of the copy would
       undo them, so WQE 16 is never fetched.
     - none
     - No fault. The write-back changes only the fields the segmenter owns, so the doorbell and
       the progress stand, and the write-back schedules the next visit.
     - dv/unit/sq_sched phase visit_merge (a doorbell taken while the segmenter holds the QP,
       with Writes and with Sends at few credits, and every WQE completes)
   * - 2
     - The tracker waited for a rebind naming the timeout's WQE. A late ACK that completed that
       WQE left every later WQE unbound, and a rebind sent before a second timeout of the same
       WQE was taken and bound a slot that went back with the second rewind, so a Read response
       could land in another QP's buffer.
     - high
     - Each release moves a bind epoch on in the tracker. Rewinds carry it and a release flag,
       the scheduler stamps starts and rebinds with the epoch of the last release it took, and
       the tracker takes only rebinds of the current epoch, whatever WQE they name.
     - dv/unit/retx scenarios rebind_epoch and stale_start, and dv/unit/sq_sched phase
       stale_binds (timeouts behind a slow start port, so starts and rebinds of an old bind
       epoch reach a tracker model with the same rule, and every bound slot is checked)
   * - 3
     - A timeout rewind of the QP's old generation names slot 17, which Modify to RST released
       and another QP's fetch filled. Freeing it again would let a fetch overwrite that WQE.
     - none
     - No fault. A stale rewind is counted and frees nothing.
     - dv/unit/sq_sched phase stale_rewind (stale rewinds name slots that another QP holds, and
       the checker asserts one free per allocation)
   * - 4
     - Two busy QPs go to ERR. If their slots stayed FILLED until Modify to RST, they could hold
       the pool and a healthy QP could not fetch after a timeout.
     - none
     - No fault. The change into ERR releases every slot of the QP.
     - dv/unit/sq_sched phase err_release (two QPs holding 176 slots go to ERR, the pool is
       whole again before any reset, and a third QP with losses completes)
   * - 5
     - The timer tick could be the 512-cycle scan pass rather than 1,024 cycles. An expiry that
       met a completion drain waited a whole tick and could fire at T + 3 ticks.
     - medium
     - The tick is a 1,024-cycle count. The scan now runs without pause, so an expiry put off
       behind a drain fires half a tick later, within T + 2.
     - dv/unit/retx scenario timer_bound (ACK timeouts from random phases, and RNR expiries
       swept against a drain)
   * - 6
     - A payload read error cuts a request frame of a started WQE. The frame was aborted, but
       the WQE never completed and the QP stayed in RTS.
     - high
     - The builder reports the QPN, generation and PSN of the cut request frame to the
       tracker, which fails the WQE holding that PSN with HOST_ERR and moves the QP to ERR.
     - dv/unit/tx_build (request error reports) and dv/unit/retx scenario host_error. Top-level
       test host_err_payload (first beat, mid-frame and a later packet), passes
   * - 7
     - The scheduler's unit test never moved a QP whose doorbell was refused on to RTS, so it
       would not see a refused doorbell that still moved the producer index.
     - low
     - The test step was added.
     - dv/unit/sq_sched phase doorbells (a doorbell refused in RTR, then RTS, and no WQE read
       or descriptor follows)
   * - 8
     - A timeout rewind asks for a release, but progress from a later ACK reaches the scheduler
       first and passes its PSN. The scheduler dropped the rewind with its release, so the
       entries the tracker had unbound got no rebind, and their Read responses were dropped
       until the next ACK timeout.
     - medium
     - A rewind that asks for a release of the current bind epoch is applied also behind
       progress. The segmenter skips the acknowledged packets and rebinds the WQEs it reaches.
     - dv/unit/sq_sched phase late_release (the rewind is held while one ACK passes its PSN,
       and every entry left in the tracker model's ring is bound again without a timeout)
   * - 9
     - QP A is rewound to PSN p. Packets p to h - 1 and then A's new packet h go to the
       retransmit queue, QP B's new packet N follows on the request client, and p waits 400
       cycles for its payload. If h read its payload on the request client, N could start and
       leave with h's beats and a valid ICRC.
     - high
     - Every packet in the retransmit queue already reads through the retransmit client. The
       builder now also takes a retransmit descriptor only in the cycle its frame starts, so
       no new packet of a QP starts while an earlier re-sent one waits for its payload.
     - dv/unit/tx_build phase followers (N leaves first with its own payload, each re-sent
       descriptor is taken as its frame starts). Top-level test retx_follower (N's payload and
       the ICRC, and no aborted frame), passes

Review of the responder and command periphery as built
------------------------------------------------------

A later review worked cases through the responder, the builder's command fence and the
counter wiring as "Rochlitz-RDMA architecture" described them. Each case got a directed unit
test. The first was a fault and was fixed. The second was already handled, and its test stays.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A duplicate or zero-length Write marks QP A for an ACK, and no host write is
       outstanding. Software moves A to ERR. The builder has no started frame and takes the
       change at once, the drain passes the frame, and CMD_DONE follows. The ACK op fires as
       the drain passes the frame, so its frame leaves after CMD_DONE, and under MAC
       backpressure an ACK queued in the builder can trail CMD_DONE by any amount.
     - medium
     - The responder holds the broadcast from the builder until its op has passed the modify
       stage, and gives the builder the number of ACKs made before it that it has not handed
       over yet. Later ACK ops send nothing but an error NAK, and a change into RST or from ERR
       into ERR clears that too. The builder waits for the ACK and NAK descriptors it had
       queued, and for those the responder still owes it, to start and leave.
     - dv/unit/resp phase "response and stop" (24 duplicate and zero-length Writes just
       before a change into ERR or RST, with the ACK held at the builder port or not, and a
       check on every run that no response of a stopped QP reaches the builder past those
       owed at the change), its phase "error NAK and stop" (an error NAK held behind a Read
       job meets ERR to ERR), and dv/unit/tx_build phase fence_ack (four ACKs queued behind a
       long frame under MAC backpressure)
   * - 2
     - Two events of one counter from one unit in one cycle count once, because each source
       has one strobe per counter. The scheduler could drop a stale fetch return and a stale
       progress in the same cycle.
     - none
     - No fault. Every strobe comes from one pipeline stage that handles one op per cycle. The
       scheduler counts stale events only in its modify stage and checks no generation on
       fetch returns. The register file adds up the strobes of all sources.
     - dv/unit/qpc test of the counters (all seven sources of the top level strobe one
       counter in the same cycle, beside stale errors of the command engine)

Second review of the scheduler and tracker as built
---------------------------------------------------

A second review of the send scheduler and the retransmission tracker, with only the
requirements and "Rochlitz-RDMA architecture", reported four cases. Each got a directed unit
test or a check. One was a fault and was fixed, one was already handled, one is bounded by an
assertion and one was a document error.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A timeout rewind of a 3-packet Write k is held while a late ACK completes k. Progress
       frees k's slot, another QP refills it and k's CQE is written. The release, applied in
       full behind progress, fetched SQ entry k again and sent a rebind of the completed WQE.
       Progress that passed the fetch index after a release also let later visits read the
       entries of completed WQEs.
     - high
     - A release behind progress restarts at the oldest incomplete WQE and the packet offset of
       the oldest unacknowledged PSN. Once progress passes the fetch index, the QP gives back
       what is left of its chain and skips the completed WQEs. The release walk already started
       at the QP's own chain head, and the bound checker now asserts that a walk frees only
       slots of its own QP.
     - dv/unit/sq_sched phase late_complete (another QP fetches while the rewind is held), and
       in every phase the host model fails a read of an SQ entry whose WQE the scheduler has
       known complete for more than 32 cycles
   * - 2
     - A timeout rewind at a Send Only is held, and the peer's late RNR NAK for the same PSN
       enters RNR wait, whose progress (a newer bind epoch) reaches the scheduler first.
     - none
     - No fault. The overtaken rewind frees nothing more, and only a rewind after the RNR timer
       lifts the RNR wait, so the QP sends nothing until then.
     - dv/unit/sq_sched phase rnr_overtake (no current request descriptor between the RNR entry
       and the RNR timer)
   * - 3
     - A start stamped with bind epoch e waits while 16 releases of its QP bring the 4-bit
       epoch back to e, then binds slots given back since.
     - low
     - Not widened. Each release after the first needs a new NAK or timer expiry, and a NAK at
       a new PSN needs packets re-sent after the scheduler took the previous release. The
       tracker's bound checker asserts that every event at its port trails the QP's bind epoch
       by fewer than 8 releases. The event that broke the bound was a flush hand-over, which
       the scheduler built with bind epoch 0 whatever the QP's epoch. A flush hand-over now
       carries the bind epoch of the QP's last release.
     - assertion start_epoch_lag_a in every unit and top-level run, the top-level test
       retry_exhaustion at seeds 1 and 2 (QP 3 flushes after 12 releases),
       dv/unit/sq_sched phase err_after_release and dv/unit/retx scenario rnr_flush
   * - 4
     - The timer budget lines gave NUM_QP / 1,024 entries per cycle and 36 bits per entry.
     - low
     - The scan reads one row every other cycle, NUM_QP / 512 entries per cycle from 1,024 QPs
       up, and an entry holds 42 bits. The architecture's tables were corrected. The interface
       specification already gave two checks per tick.
     - document change

Open findings of the same review
--------------------------------

The same review also reported the case below. It was fixed later.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A request frame of WQE k starts and aborts on an underrun at beat 20, and the builder
       discards the rest of its payload. Beat 40 returns SLVERR. The frame was not cut by the
       read error, so no report reaches the tracker. HOST_RD_ERRS counts the error, but k
       completes with SUCCESS once go-back-N reads the payload again. A stale request payload
       and a response frame already aborted by an underrun behave the same way.
     - medium
     - The builder reports the first error beat found in a discarded payload, or taken by a
       request frame found stale, with the QPN, generation and PSN (request) or job (Read
       response) of its frame, and the tracker's and rcz_rresp's checks filter it like any
       other report. A frame that ended on its own error beat gets no second report. A report
       waits in a register of its payload client until a cycle without a frame report, and the
       client starts no frame meanwhile. The builder holds rcz_rresp's job retirement while a
       response error may still come, so the job slot it names is still held.
     - dv/unit/tx_build phase discard_errors (a request, a re-sent packet and two Read
       responses cut by an underrun with error beats in the discarded rest, stale requests with
       error beats, the retirement hold, and in every phase error beats from the first one to
       the end of the payload), the builder checker's assertions that no report is
       overwritten, and dv/unit/rresp with the hold raised at random. Top-level test
       host_err_discard (a Write at the requester and a Read response at the responder),
       passes

Review of the segmenter hold, the unstarted-WQE limit and the kept WQE read error
---------------------------------------------------------------------------------

Three changes to the send scheduler were made after the reviews above: the segmenter follows tracker
progress and holds a QP whose ring is full, the limit of fetched but unstarted WQEs per QP went from
half to three quarters of the pool (192 slots), and a WQE read error is kept in the QP's row until
that WQE would start. Note that row 2 of the first review now names the chain limit of 240 slots
that replaced the unstarted limit in the fix of rows 1 and 2 below, while that review had fixed
POOL_SLOTS/2 (128). A review with the requirements, "Rochlitz-RDMA architecture" and the RTL worked
cases through the three changes. Rows 1 to 5 were run on the scheduler's unit testbench, in phases
of dv/unit/sq_sched that the folders dv/unit/sq_review_* run by name, row 1 also as a top-level
test, and rows 6 and 7 on existing top-level tests. Row 8 and the second half of row 4 were shown by
reading only. The four faults and the document error were then fixed, as rows 1 to 4 and 8
say, and the fixes have not been reviewed in turn. Rows 4 and 5 pass through the release, skip
and rebind rules that the bind epoch governs, so their runs must be repeated after any change to
those rules.

The budget that the raised limit serves was recomputed. One QP at one 64-byte Write per 4
cycles with a 400-cycle WQE read needs about (400 + 32) / 4 = 108 fetched WQEs ahead, and the
fetch waits for room for a whole batch of 16, so a limit of 128 leaves almost no margin. Run
with the limit at 128 on a copy of the design, perf_64b_1qp still sent 1.04 Write frames per 4
cycles, but its worst round trip was 266 cycles against 64, so the one-QP figure does need more
than half the pool. The limit of 192 passed it (58.6 cycles mean and 62 worst), and
perf_64b_256qp passes with either limit. The chain limit of the fix of rows 1 and 2 counts the
completed WQEs that a held visit has not freed as well, and with it perf_64b_1qp measures 59.0
cycles mean and 64 worst, at the budget. The new path from a progress event at the slice's
second stage into the segmenter's ring compare was not timed in this review, and synthesis has
not been run on the fixes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QP A sends 16-byte inline Writes, so a quantum covers 256 of them. While the segmenter
       holds A at its full ring, the slice frees no slot of a WQE completed in that visit,
       because it frees only behind the written-back send position, and slot wakes keep
       fetching up to 192 WQEs ahead. After about 300 completions A's completed, started and
       unstarted WQEs hold all 256 slots. A's peer then stops answering with A's ACK timeout
       off (code 0). QP B posts 8 Writes, finds no slot and waits on the slot-wait list, so no
       visit reaches the loader and A's hold never ends. B completed none of its Writes in
       20,000 cycles. With the timeout on, B waits for A's timeout rewind. The same run passes
       with the hold disabled, and still fails with the limit at 128, so the hold alone
       causes it.
     - high
     - Fixed. A QP's whole chain (completed WQEs not yet freed, started and unstarted ones)
       is limited to POOL_SLOTS less one batch (240 slots) instead of its unstarted WQEs, so
       another QP always finds a batch of slots. The rcz_sq_sched checker asserts the limit on
       every fetch.
     - dv/unit/sq_review_pool (phase hold_pool, with A stopped once it has completed 200
       WQEs and the pool has at most one batch free), passes at seeds 1 and 2 with the default
       parameters and WQE_INFLIGHT 4. A stops after 192 to 214 completions holding 240 slots,
       and B completes its 8 Writes in 662 to 1,285 cycles. Top-level test review_pool_hold
       (the busy QP's peer moved to ERR after 200 completions), passes at seeds 1 and 2
   * - 2
     - At WQE_INFLIGHT 64 the limit plus a full ring is the whole pool: 64 started and 192
       unstarted WQEs. QP A reaches its ring limit before any ACK, its peer stops answering
       with the timeout off, and QP B never gets a slot, with or without the hold. With the
       timeout on, every QP that needs a slot waits on A's progress. The run passes with the
       limit at 128.
     - high
     - Fixed by the chain limit of row 1, which counts the started WQEs too, so a full ring of
       64 leaves at most 176 unstarted WQEs. The one-QP budget needs about 124.
     - dv/unit/sq_review_pool (phase hold_pool), passes at seeds 1 and 2 with WQE_INFLIGHT
       64, A holding 240 slots. Top-level tests inflight_fill at WQE_INFLIGHT 64 (seeds 1 and
       2) and perf_64b_1qp (seed 1), pass
   * - 3
     - A visit follows the ring and window limits from progress, but keeps the LSN, the
       oldest incomplete WQE and the completed Reads it was loaded with. Sends at one ring of
       receive credits: the ACK that frees a ring entry also raises the LSN by one. The
       segmenter sees the ring open, judges the next Send against the old LSN, ends the visit
       at the LSN limit, and the slice gives back every fetched but unstarted WQE, which is
       then read again. 300 Sends took 9,462 and 9,541 cycles with 154 SQ reads, against
       1,966 and 1,792 cycles with 31 reads at ample credits. With the ring and window taken
       from the loaded row, as before the change, the same Sends took 1,777 cycles with 31
       reads.
     - medium
     - Fixed. The segmenter takes the LSN, the oldest incomplete WQE, the oldest
       unacknowledged PSN with its packet offset and the completed Reads from each progress
       event of its QP, in the visit and in the loader. Proof sq_lsn_gate checks each Send
       start against the newest LSN.
     - dv/unit/sq_review_credits (phase hold_credits), passes at seeds 1 and 2 (300 Sends in
       2,335 and 2,370 cycles with 34 SQ reads, against 2,353 and 2,343 with credits to
       spare)
   * - 4
     - Four Writes go out and their ACKs are late. A timeout releases their slots and the
       scheduler reads the four WQEs again, and that read of WQE 2 returns SLVERR. The late
       ACKs then complete all four WQEs. The next visit walks the completed WQEs to skip them,
       meets the marked slot of WQE 2 before the skip rule, and ends the QP with HOST_ERR. The
       specification says that nothing is sent from a read that a completion overtook, yet the
       QP goes to ERR with a host read error and the ten Writes posted next are flushed. By
       reading, the kept error index also names WQE 2, which never starts again, so it stays
       in the row. It then keeps a later read error of the QP from being recorded, and WQE
       2 + 65,536 would fail at the index wrap.
     - medium
     - Fixed. The segmenter skips a WQE before the oldest incomplete one before it looks at
       the slot's error mark, and enters the oldest incomplete WQE at its first PSN. Progress
       past the kept error index drops it from the row.
     - dv/unit/sq_review_read_error (phase late_ack_read_error), passes at seeds 1 and 2 (all
       14 WQEs complete and the QP stays in RTS). The drop at progress is shown by reading
       only
   * - 5
     - A QP held at its full ring with its ACKs stopped gets, in turn, a Modify to SQD, ACK
       timeouts that release its slots, a Modify to ERR, and a Modify to RST with a new QP on
       the row. A held visit could keep starting WQEs in SQD, bind slots that the release gave
       back, or send after the flush.
     - none
     - No fault. Every command broadcast, rewind and RNR entry for the QP aborts the held
       visit, and the abort is judged before the ring. No WQE starts in SQD, every released
       slot is bound again, the flush is in order, and the new QP completes.
     - dv/unit/sq_review_hold (phase hold_abort), passes at seeds 1 and 2 with the default
       parameters, NUM_QP 64 and 4,096, and WQE_INFLIGHT 4 and 64
   * - 6
     - A held visit starts WQEs after a wait for progress. If the started event of the WQEs
       before the wait stayed in the segmenter, the tracker would drop the ACKs of packets
       already sent, and a later timeout would rewind to acknowledged PSNs.
     - none
     - No fault. A wait at the ring sends the collected started event at once.
     - top-level perf_64b_1qp (6,000 Writes each way, every completion as predicted, no
       rewind) and inflight_fill, pass at seed 1
   * - 7
     - With the raised limit, one QP with a deep SQ takes 192 slots, and QPs that ring their
       doorbells later find few free slots.
     - none
     - No fault beyond rows 1 and 2. While any QP waits on the slot-wait list, every QP
       fetches at most one batch of 16 ahead, so its unstarted WQEs drain to the waiters.
     - top-level pool_blocked and perf_64b_256qp, pass at seed 1
   * - 8
     - By reading. A kept read error of WQE k takes effect only when k would start. If the
       QP enters ERR for another reason first, k completes with WR_FLUSH_ERR and no QP_FATAL
       event is raised, although HOST_RD_ERRS counted the error. The interface specification
       does not say when a read error of a WQE read ahead takes effect.
     - low
     - Fixed in the document. The host errors section of the interface specification states
       that the error takes effect when k would start, that k flushes with WR_FLUSH_ERR if the
       QP enters ERR first, and that HOST_RD_ERRS counts it in every case.
     - none, a document change

Faults found by the top-level tests
-----------------------------------

These faults were found by top-level tests written from the interface specification after the
reviews above, and are kept here with the unit case that now covers each one.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An 8-entry SQ used four WQEs at a time, each batch completed before the next. The
       tracker reduced the WQE after its newest start modulo the SQ size, and reported that as
       the oldest incomplete WQE of an idle QP, while the scheduler counts WQEs in 16 bits. After
       16 WQEs the scheduler saw 16 started and none complete, took the ring as full, and sent
       nothing more. Send completions also carried the WQE count, so from the second pass the
       CQEs named WQE 8, 9 and so on instead of ring indexes 0, 1.
     - high
     - Fixed. The tracker keeps the oldest incomplete WQE as a 16-bit count, and its
       completion queue reduces each completion's WQE to the SQ ring index after the state
       stage, with a mask taken from the SQ size that the completion group carries. The
       rcz_retx checker asserts the ring index of every completion.
     - dv/unit/retx (scenario sq_wrap, 24 WQEs through an 8-entry SQ, each CQE's ring index
       and the progress checked after every batch), passes at seeds 1 to 3 with the default
       parameters, NUM_QP 64 and 4,096, and WQE_INFLIGHT 4 and 64. Top-level sq_wrap passes
       at seeds 1 and 2
   * - 2
     - QP X has 8 Writes in flight that its peer lost, and the host holds AWREADY low while
       four other QPs have 16 Writes each acknowledged at once. Their completions fill the
       completion writer's send intake and the tracker's output, and their later ACKs wait at
       the tracker's input. A Modify of X into ERR then gives X's flush completions a flush tag
       at or after those ACKs. Once the host writes again, the intake's head is X's first flush
       completion, held until the drain passes the flush tag, while the drain waits for an ACK
       that the tracker cannot take with its output full. The whole engine stops. Sends to four
       other QPs behind a flush of X's receive queue stop the receive side the same way.
     - high
     - Fixed. The tracker and the responder start a QP's flush only once they have taken every
       frame of their own up to its flush tag, and take other frames meanwhile. Every item a
       unit hands over that waits for the drain then names a frame the unit has taken. The
       rcz_retx and rcz_resp checkers assert this of every completion.
     - dv/unit/retx (scenario flush_held) and dv/unit/resp (phase flush held), each with a
       model of the completion writer's intake, pass at every seed and parameter set of their
       testbenches and stop without the fix. Top-level flush_wait_send, flush_wait_recv and
       flush_wait_error pass at seeds 1 and 2
   * - 3
     - A 2,000-byte Read at PMTU 256 (eight responses) is followed right behind by a second Read
       while max_dest_rd_atomic is 1. The responder's error moved the QP to ERR at once, the
       read-response engine stopped the first Read's job at the next packet boundary on that
       change, and the stopped job counted as done. Six responses left, then the invalid request
       NAK, which the requester took as acting at the first Read's next response PSN. The valid
       Read completed with REM_INV_REQ_ERR and two packets of its data missing.
     - high
     - Fixed. The jobs that a responder error finds outstanding send all their responses
       before the error NAK, and the QP's later requests stay dropped meanwhile. See the
       review of this change below.
     - dv/unit/rresp (error event's change into ERR in mid-job and as a job is judged), passes
       at seeds 1 to 3. Top-level read_then_responder_error and read_then_access_error (second
       Read, Send longer than its WQE, Write Middle without a First, bad rkey, Read past its
       region) pass at seeds 1 and 2
   * - 4
     - Every read burst carried ARPROT 0b000, a secure access, where the host memory port table
       gives 0b010 as on the write channel.
     - medium
     - Fixed. Read bursts carry 0b010. Every other attribute of both channels was compared
       with the table and matches.
     - dv/unit/dma_rd and dv/unit/dma_wr check the attributes of every burst, pass at seeds 1
       to 3. The top-level host memory model checks alignment, size, burst, cache and
       protection of every AR and AW burst in every top-level test
   * - 5
     - 60 QPs at PMTU 4,096 with a quantum of one packet post four Writes each. A visit op that
       found its QP ready while the segmenter's loader was busy and the visit list was full
       pushed the QP back to the tail of the active list without sending. The active list turns
       over far faster than the visit list frees a place, so some QP waited between two of its
       own Writes while other QPs sent 125 to 179 frames, one of them all four of its Writes.
       With 4 KiB Writes and a lost packet, a QP that had read its WQEs again after an ACK
       timeout waited so long that it timed out again and, with retry_cnt 1, ended in
       RETRY_EXC_ERR.
     - high
     - Fixed. A visit op issues only while the visit list has a place for it beside the visit
       ops still in the pipeline, so a visit that finds its QP ready loads or queues. The
       rcz_sq_sched checker asserts that no visit is pushed into a full list.
     - dv/unit/sq_sched (phase visit_turns, 60 QPs, no QP sends twice between two packets of
       another), passes at every seed and parameter set. Top-level drr_round_fairness passes at
       seeds 1 and 2 and at every parameter end, and drr_rewind_fairness at seeds 1 to 4
   * - 6
     - A's host holds BVALID until the Writes of 8 QPs stop, so CQE writes back up into the
       tracker. A Write with a bad rkey from B then finds a responder error on A's QP X, which
       has 4 Writes in flight. The tracker took a broadcast only with room at every output for
       the flush it might start, so X's change into ERR waited in the command engine's
       broadcast until the host wrote again. The next Query, of X or of another QP, completed
       32 cycles after the write responses were released, 5,032 cycles after its ``CMD_CTRL``
       write, where it took 14 to 30 cycles before the error. "Modify" in the interface
       specification lets only a Modify into ERR or RST wait for traffic.
     - medium
     - Fixed. The tracker takes a broadcast with room for an SQ drained report alone. A change
       into ERR that issued without room at every output queues its flush, which starts with
       an op of its own once the outputs have room. "Command engine" in the architecture
       states that no owner may hold a change into ERR for room at its outputs. The rcz_retx
       checker asserts that a broadcast that does not flush at once pushes nothing but a
       drained report or a waiting flush.
     - dv/unit/retx (scenario err_held, changes into ERR and SQD taken within 100 cycles while
       the completion writer's model holds completions and the outputs are full), passes at
       every seed and parameter set and fails on the design before the fix. Top-level
       tracker_err_hold_query passes at seeds 1 and 2
   * - 7
     - B's ``mac_tx_tready`` is held low under a Write frame, and inline Writes from A to eight
       more QPs of B leave their ACKs waiting in B's responder, more than the builder's
       two-entry ACK queue takes. A Write with a bad rkey then finds a responder error on B's QP
       E. The responder held every broadcast from the builder until it had handed over the ACKs
       and NAKs built before the broadcast's op, which needed room in the builder's queue, so
       E's change into ERR held the command engine until mac_tx was released. A NOP written
       after the error completed 80 cycles after the release, 5,080 cycles after its
       ``CMD_CTRL`` write.
     - medium
     - Fixed. The responder holds a broadcast from the builder only until its op has passed the
       modify stage, and gives the builder the number of ACKs and NAKs built before the op that
       it has not handed over yet. After a command's change into ERR or RST the builder's
       report waits until those have started and left, so the parked command still completes
       after them. The rcz_resp checker asserts that a broadcast reaches the builder within 16
       cycles of its take and that the count never exceeds the responses waiting at the port.
     - dv/unit/resp (phase owed responses: a command's change into ERR, a row reset and an
       error event's change while the builder takes no response, each owing the five waiting
       ACKs, and checks on every run that the count names waiting responses and that a stopped
       QP's later responses are among them), passes at every seed and parameter set and fails
       on the design before the fix. Top-level resp_ack_hold_command passes at seeds 1 and 2,
       and resp_ack_owed_modify (a Modify into ERR of the QP whose ACK waits in the responder,
       with no frame of it after DONE) at seeds 1 and 2
   * - 8
     - The host holds the fetch of A's WQE W on QP X for 40,000 cycles and returns SLVERR on
       it, while X goes to ERR and through 256 Modifies into RST, none of which waits for the
       fetch. The fetch's wake carried the read error with W's generation, which had come round,
       so the scheduler kept it as the row's read error record. X's new Write at W's SQ index,
       fetched after the held read, completed with ``HOST_ERR`` and X went to ERR with
       ``QP_FATAL``.
     - low
     - Fixed. A release made by a row reset sets a reset mark on the QP's fetches in flight,
       and a marked fetch reports no error with its wake and frees its entry at its last beat.
       "Generations and stale events" in the architecture states the rule.
     - top-level rsmall_fetch_error_generation, passes at seeds 1 and 2 and failed at seed 1
       before the fix. No unit case, because the scheduler's testbench holds no fetch across
       row resets
   * - 9
     - B holds ``mac_tx_tready`` low under the 4 KiB Read response frame of QP Y, whose data
       after 2 KiB the host holds for 100,000 cycles and returns with SLVERR. Software moves Y
       into ERR, which waits for the frame. Once ``mac_tx`` is released the frame aborts for the
       missing beat, Y, stopped by the Modify, does not send it again, and the Modify completes.
       Y's 256 Modifies into RST then wait for nothing. The error in the discarded rest came
       back with Y's generation, which had come round, and Y went to ERR with ``QP_FATAL`` after
       it was connected again.
     - low
     - Fixed with row 1 of the review of the stale marks. A row reset's epoch update disarms the
       discard of a frame of its QP, Read responses included, which also ends the builder's
       retirement hold.
     - top-level rsmall_response_error_generation, passes at seeds 1 and 2 and failed at seed 1
       before the fix. dv/unit/tx_build (phase row_reset, Read response frames cut by an
       underrun around a row reset) passes at seeds 1 to 3
   * - 10
     - B's host holds the read of receive WQE R on QP Y for 40,000 cycles and returns SLVERR on
       it, while Y goes to ERR and through 256 Modifies into RST. Y is connected again and posts
       a receive WQE at R's index, whose read the host holds longer. The responder's fetch op of
       R carries a generation that has come round, finds the new slot waiting for its read, and
       marks it in error, so Y goes to ERR with ``QP_FATAL``. Without the error the op fills the
       slot with R's buffer, and A's next Send to Y lands there, where the model expects the new
       buffer (seed 1, run by hand with +error=0). With 254 Modifies the run passes.
     - high
     - Fixed. Each of the 8 entries of the responder's fetch command queue and each of its 16
       read IDs keeps a reset mark, which the row reset of its QP sets in the modify stage, also
       for the command that enters the queue in that cycle. The modify stage drops a marked
       fetch op as stale, and no Modify waits for the read. "Generations and stale events" in
       the architecture states the rule. The rcz_resp checker counts each QP's row resets and
       asserts that a WQE return changes the row only if none came after its fetch command.
     - top-level rsmall_recv_fetch_error_generation, passes at seeds 1 and 2 and at seed 1 with
       +error=0, and failed at both seeds before the fix. dv/unit/resp (phase fetch generation,
       with and without the read error) passes at every seed and parameter set of its
       testbench and fails without the marks
   * - 11
     - QP A at PMTU 256 with timeout code 1 sends Writes 0 to 3 of 1, 4, 2 and 1 packets, and
       the link drops the first copy of every request after WQE 0. The ACK timeout rewinds
       into WQE 1, and the read of 1 to 3 made to send them again returns SLVERR on WQE 1 and
       is held past the second timeout, which gives the slots back. The record of a read error
       covered only WQEs not started at the fetch's issue, so the error lived only in the slot
       and went with it. WQE 1 was sent again from the next, clean read and all four completed
       with ``SUCCESS``. Once the record held it, WQE 1 still completed with ``WR_FLUSH_ERR``,
       because the segmenter's error moved the QP to ERR and the tracker, which owns a started
       WQE's completion, flushed it.
     - medium
     - Fixed. The record also keeps a started WQE read in error, below any unstarted one, and
       the segmenter acts on it whenever it reaches the WQE. For a started WQE the segmenter
       sends the tracker a fail event, and the tracker fails the WQE with HOST_ERR and raises
       the QP error unless an ACK has completed it. "WQE pool" and "Host read errors of
       requests" in the architecture state the rules
     - top-level reread_error_release, passes at seeds 1 and 2 and failed at both before the
       fix. No unit case covers it yet
   * - 12
     - As row 11, with Writes 0 to 4 of 1, 4, 2, 58 and 1 packets, so that 1 to 3 fill the
       window and 4 is fetched but not started. The read of 1 to 4 made after the first timeout
       returns SLVERR on WQEs 1 and 4 and is held past the second timeout. The one record kept
       4, the unstarted WQE, so 1 was sent again from a clean read, 1 and 2 completed with
       ``SUCCESS`` and 4 failed the QP with ``HOST_ERR`` when it started, where "Host errors" in
       the interface specification fails 1 and flushes the rest.
     - medium
     - Fixed. The scheduler keeps two records per QP, the first started WQE read in error and
       the first unstarted one, and the segmenter acts on either. The fetch unit keeps both as
       batch offsets per fetch entry. "WQE pool" in the architecture states the rules. The
       tracker's completion checker took the fail event of a started WQE as a new start, which
       only this case showed, and now skips it as the tracker's ring does. A second started WQE
       read in error in the same fetch still keeps only its slot mark, as the README's known
       issues say
     - top-level reread_error_two_wqes, passes at seeds 1 and 2 and failed at both before the
       fix. reread_error_two_started, which shows the second started WQE's loss, fails at seeds
       1 and 2. No unit case covers either yet
   * - 13
     - A's write responses are held while QP X sends 256 inline Writes, until their CQEs fill
       the tracker's outputs and X's newest starts wait in the segmenter's group register and
       the flush unit's output register. The scheduler took a broadcast of a QP only once none
       of its events waited there, and the tracker takes no start without room, so X's change
       into ERR, by a Modify or by X's own responder error, held the command engine until the
       release. E's ``QP_ACCESS_ERR`` during X's Modify came 41 cycles after the release, and a
       Query of Y after X's error 5,040 cycles after its ``CMD_CTRL`` write (seed 1).
     - medium
     - Fixed. The scheduler waits only for a visit of the QP, and a visit ends without waiting
       for its last event to leave. The scheduler's row reset drops its QP's waiting event and
       request and ends its hand-over, and the tracker issues an event at its start port that a
       row reset passed as stale ("WQE pool", "Segmenter" and "Generations and stale events" in
       the architecture)
     - top-level bcast_start_modify_err and bcast_start_error_query, fail at seeds 1 and 2
       before the fix and pass after it. dv/unit/sq_review_bcast (+phase=bcast_hold) holds the
       tracker's start port under a start and under a give-back request and fails before the
       fix
   * - 14
     - 18 QPs at PMTU 256, with their ACK timeouts off and their requests held on the link, each
       post a 256-byte Read and 14 inline Writes and start all of them, so that together they
       hold all 256 slots. No limit stops them, so they never went on the give-back list and
       kept the slots of their started WQEs, and QP C's 8 Writes got no slot in 60,000 cycles.
       A QP stopped at the LSN limit kept its started WQEs the same way.
     - high
     - Fixed. A visit or write-back that leaves a QP idle with a started WQE in its chain lists
       it for the give-back, the LSN park counts as a park for the peer, and the pop and the
       give-back release take an idle QP as waiting for its peer. A wake clears the give-back
       mark with the given-back flag, so a doorbell lets an idle QP that gave back send its new
       WQEs, and its next wait starts a new mark. "WQE pool" in the architecture and in the
       interface specification state the rule. Silent QPs that each wait for a slot with
       started WQEs still keep them, as the README's known issues say
     - top-level readpool_idle_reads, passes at seeds 1 and 2 and at WQE_INFLIGHT 4 and 64,
       C done in 1,136 to 1,680 cycles, and failed at all six before the fix.
       dv/unit/sq_give_back_all (kinds idle and LSN) passes at every seed and parameter set and
       failed at seed 1 of the default set without the fix. dv/unit/sq_give_back_waiting fails
       at seeds 1 and 2
   * - 15
     - The tracker's start port is held at a group of QP A's flush hand-over, and QP B's
       hand-over waits behind it in the flush unit's job queue (4 entries). B is then created
       again 256 times, so its generation comes round to the one the queued job carries. The fix
       of row 13 ends only the hand-over under way, so once the port was free the 200 flush
       entries of B's old life reached the tracker with B's current generation, as flushes of
       the new QP's WQEs (unit case, seed 1).
     - low
     - Fixed. Each job in the queue keeps a reset mark, which the row reset of its QP sets, and
       a marked job is dropped as it leaves the queue ("Generations and stale events" in the
       architecture states the rule). The queue moved from the shared FIFO into the flush unit
       to reach each job's QPN, and the FIFO checker is bound to it.
     - dv/unit/sq_review_flush_wrap (+phase=flush_queue_wrap), fails before the fix and passes
       at seeds 1 and 2 and every parameter set after it

Review of the read jobs kept in ERR and the visit list place taken at pop
-------------------------------------------------------------------------

This review covers two later changes, with only the requirements and the plan: a change into ERR
made by an error event no longer stops the QP's read jobs, and the scheduler pops the active list
for a visit only while the visit list has a place for it. Rows 1 to 3 were reported as faults of
the first change. They were then run against the RTL: row 1 is no fault, row 2 was a document
error and was fixed in the documents, and row 3 is a fault that was fixed later in the RTL. Rows
4 to 6 are cases that hold.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QP X serves a 1 MiB Read (256 responses at PMTU 4,096), and the peer's next request is a
       Read past max_dest_rd_atomic. With the drain idle it passes that request within a few
       cycles, so the ACK op builds the invalid request NAK and holds it behind the read job
       before the error event's broadcast reaches the responder. The responder hands that
       broadcast to the builder only once every ACK and NAK made before it has gone to the
       builder, and the command engine waits for every owner before its next step. The broadcast
       no longer stops the job, so the engine takes no command and no other error event until
       the job's last response has left. That is at least 86 ms for one 2 GiB job at one frame
       per 66 cycles, and a QP can hold 32 jobs. A Modify of X into ERR or RST, which is how
       software stops the jobs, cannot even start. A Write ACK built before the broadcast and
       held behind a Read job does the same on any error event of X, such as retry exceeded at
       its requester. If a response frame of such a job, or of an earlier job of any QP, then
       meets a payload read error, rcz_rresp keeps that job until the engine takes its HOST_READ
       error, which the engine, still waiting for the builder, never does. Jobs retire and
       report done in order, so the held NAK never leaves, and the command engine and the read-
       response engine hang.
     - high
     - No fault. The responder keeps an ACK or NAK held behind a QP's read jobs in its slice
       row and builds it only when the last job is done. Its hold on a broadcast counts only
       the descriptors built before the broadcast's op, so the error event's change reaches the
       builder a few cycles after the responder takes it. rcz_rresp takes that change at once,
       and a command's stop once the frames already handed to the builder are reported. The
       command engine therefore waits for no read job, and it takes the HOST_READ error of a
       response frame like any other. The architecture's "Responder" section, from which the
       case was read, now says that a held response does not delay the broadcast.
     - dv/unit/resp phase "held responses and hand-over" (a Write ACK and an invalid request NAK
       held behind a Read job kept undone, then the error event's change and another QP's Modify,
       each released to the builder within 4 cycles, and the NAK after the job) and dv/unit/rresp
       (read errors on a job that an error's change let go on while the error port is held, and
       another QP's change taken before the job ends). They pass at seeds 1, 2, 3, 19, 27 and 28
       with the default parameters, NUM_QP 64 and 4,096 and BANKS 8 (resp), and at seeds 1 to 3
       (rresp). A top-level run on a copy of the testbench with a 1,024-packet Read and an invalid
       request injected behind it completed a Modify of another QP in 154 cycles and a Query in 31
       cycles while 1,018 responses were still to come, and with a payload read error at response
       512 all 1,024 frames and then the NAK left
   * - 2
     - A retry exceeded error moves QP X to ERR while a 1 MiB read job of X runs, and software
       then runs a Modify of X into ERR. The stop rule in "Read-response engine" names a row
       reset or a command's change out of RTR, RTS or SQD. This change is ERR to ERR, so the
       job is not stopped and nothing makes the command wait for its frames. The Modify
       completes after the drain and the write fence while the job still sends, although the
       ordering rules of the interface specification put no frame of the QP on mac_tx after
       DONE. A Modify from RTS into ERR that the engine starts just after an error event of
       the QP meets the same rule. The next sentence of the same paragraph ("A later command
       into ERR or RST still stops them") and "QP states" in the interface specification say
       that such a Modify stops the jobs, so the paragraph disagrees with itself and with the
       specification.
     - medium
     - Fixed in the documents. The RTL stops the jobs on every broadcast that a command makes
       with a state other than RTR, RTS or SQD, a Modify from ERR into ERR included, and takes
       it only once the frames already handed to the builder are reported. A Modify that the
       engine runs after an error event of the same QP is such a change from ERR into ERR.
       "Read-response engine" now states this rule once, and "QP states" in the interface
       specification names the Modify from ERR.
     - dv/unit/rresp (a command's change from ERR into ERR stops both jobs that an error's
       change let go on), passes at seeds 1 to 3, and dv/unit/qpc test of error events (a
       Modify into ERR written behind an error event of the same QP broadcasts a command's
       change into ERR), passes at seeds 1 and 2 with the default parameters, NUM_QP 64 and
       4,096
   * - 3
     - QP X serves a 16-packet Read at PSNs 100 to 115, and an invalid request at PSN 116 moves
       X to ERR by an error event. The host slows and response 104 underruns, so the builder
       aborts its frame. The aborted frame counts as reported, so the job is done after
       response 115 and the invalid request NAK follows. The peer rewinds to 104 and sends the
       Read Request again, which X drops because it drops every request after the error and
       every frame in ERR. The NAK for PSN 116, past the Read's expected response PSN, then
       completes the peer's valid Read with REM_INV_REQ_ERR. An underrun is ordinary under a
       slow host, so a responder error behind a Read can still cut the Read short.
     - low
     - Fixed. Only the peer's duplicate Read Request could bring the frame back, and X must
       drop it, because serving requests after the error would race the held NAK. The builder
       now marks the report of a response frame cut by an underrun, and rcz_rresp sends its
       responses again from that frame on before the job is done, for every QP, because the
       error can also come after the cut. "Aborted frame" under "Ordering" in the interface
       specification and "Read-response engine" state the rule.
     - dv/unit/rresp (frames cut at random, also with reports far behind, the first response
       of a four-packet Read cut, a cut while a command's stop waits), passes at seeds 1 to 3,
       and dv/unit/tx_build (the mark on the reports), passes. Top-level test
       read_abort_after_error (a four-packet Read at PMTU 4,096 behind which a second Read
       exceeds max_dest_rd_atomic 1, TX_START 1, the host read of the first response held for
       3,000 cycles), passes at seeds 1 and 2
   * - 4
     - Software's Modify of X from RTS into ERR reaches the command engine a few cycles before
       the error event of an invalid request behind a read job of X.
     - none
     - No fault. The command's change stops the job at the next packet boundary and clears the
       held NAK, rcz_rresp takes the broadcast once the job's frames are reported, and DONE
       follows the last response. The error event then finds X in ERR and raises nothing.
     - none, shown by reading
   * - 5
     - The visit list is full and pops wait, the segmenter holds QP A at its full ring, and a
       command, a rewind or an RNR entry is aimed at QP B, whose visit waits in the list.
     - none
     - No fault. Nothing that empties the visit list waits for a pop. A's hold ends because a
       visit waits in the loader, a visit whose fetch has not landed parks, rewinds have their
       own queue, and B's visit loads the row as the slice now holds it, so it sends nothing
       that the command or the rewind forbids.
     - none, shown by reading
   * - 6
     - QP Z rings its first doorbell while 60 QPs with fetched work keep the visit list full, so
       Z's first fetch waits for Z's pop.
     - none
     - No fault. Z's visit op issues the fetch and takes the place reserved for it. If the
       visits ahead drain before the fetch lands, Z parks and the landing wakes it, so Z sends
       one round later. Z had no fetched work at its turn, which "Limits" in the interface
       specification allows, and the QPs with fetched work still send once per round.
     - none, shown by reading

Review of the flush started at the producer's frontier
------------------------------------------------------

This review covers the later change by which the tracker and the responder start a QP's flush
only once each has taken every frame of its own up to the flush tag, with only the requirements
and the plan. Rows 1 to 4 were reported as faults. They were then run against the RTL: rows 1 to
3 are no fault, and the architecture now states what the RTL does in each, and row 4 is a fault
that was fixed. Rows 5 to 7 are cases that hold.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QP X entered ERR, its flush has started, and the scheduler is handing over 2,000 posted
       WQEs. Their completions keep the tracker's completion output and the completion writer's
       send intake full, so ACKs of other QPs wait at the tracker's input. Software then runs a
       Modify of X from ERR to ERR, whose fresh flush tag comes after some of those ACKs. The
       tracker has not taken them, so the change marks X's flush as waiting, but nothing stops
       the flush events that keep coming from the scheduler or the ring's drain ops, and each
       completion they make carries the broadcast's tag, now the new one. Once the first of them
       heads the intake it is held until the drain passes that tag, the drain waits for an ACK
       that the tracker cannot take with its output full, and the whole engine stops, as in row
       2 of the faults found by the top-level tests. The responder is not exposed, because its
       flush op completes nothing when the row holds another tag.
     - high
     - No fault. The tracker decides whether a flush waits only on a change into ERR from
       another state. A change from ERR to ERR leaves the QP's row as it is, so the hand-over
       goes on and no flush waits. Only the front's newest flush tag moves,
       which can start other waiting flushes later. The hand-over's completions name frames the
       tracker has taken (since the fix of row 4, the one just before the front's frontier when
       their op issued). The architecture's "Flush" section now says what ERR to ERR does.
     - dv/unit/retx scenario flush_again (about 300 WQEs handed over while the host holds the
       completion writes and ACKs of eight QPs wait, then ERR to ERR with a tag after them; no
       flush waits and every WQE completes). Passes at seeds 1 to 3 with the default parameters,
       NUM_QP 64 and 4,096 and WQE_INFLIGHT 4 and 64, and fails with the tracker changed to take
       ERR to ERR as a change into ERR
   * - 2
     - Software runs a Modify of QP X into ERR while the responses of a 4 KiB Read of X at PMTU
       1,024 wait in the receive buffer and the host holds AWREADY low, so the tracker's
       completion output is full and an ACK of QP Y that completes WQEs waits at its input ahead
       of them. The tracker
       takes the change first and has not taken every header up to the flush tag, so X goes to
       ERR with its ring and its slot bindings in place. The scheduler takes the same broadcast
       and frees every pool slot of X, and QP Z, waiting on the slot-wait list, fetches a WQE
       into the Read's slot within one host read latency. When AWREADY rises the tracker takes
       Y's ACK and then X's responses, which it must take before X's flush can start. Nothing in
       the plan drops a response of a QP in ERR at the tracker, and only a release that the
       tracker decides unbinds an entry, so the responses take the local address and length
       from the slot address table, which now holds Z's WQE. X's Read data is written into Z's
       buffer, or X's Read fails with BAD_RESP_ERR where Z's length does not fit. Before the
       change the tracker emptied the ring when it took the change, and these responses found
       no entry.
     - high
     - No fault. The tracker acts on a response only while the QP's row is in RTS or SQD, and
       the change puts the row into ERR when the tracker takes it, whether the flush starts at
       once or waits. X's responses get DISP_DROP, and the Read completes with WR_FLUSH_ERR in
       the flush. The architecture's "Flush" section now says so. The tracker has since taken
       its Read addresses from its own table and reads no slot at all.
     - dv/unit/retx scenario flush_wait_read (the four responses of a 4 KiB Read at PMTU 1,024
       behind ACKs of eight QPs, the change taken alone so the flush waits; each response
       dropped and the Read flushed). Passes at every seed
       and parameter set, and fails with the tracker changed to handle responses while a flush
       waits
   * - 3
     - QP X has 8 Writes in flight that its peer lost, retry_cnt 0 and timeout code 1 (4 ticks).
       Software runs a Modify of X into ERR shortly before the ACK timer expires, while the host
       holds AWREADY low and an ACK of another QP waits at the tracker's input, so X's flush
       waits with its ring in place. The timer expires, and nothing in the plan disarms it or
       discards a timer event of a QP in ERR. When room frees, the timer event goes ahead of the
       waiting ACK and, with the counter at zero, completes X's oldest Write with
       RETRY_EXC_ERR, where "QP states" in the interface specification gives every incomplete
       WQE WR_FLUSH_ERR after a Modify into ERR by software. With retry_cnt above zero each
       expiry in the wait rewinds with a release and counts TIMEOUTS, and an RNR wait that ends
       in it releases too, although the bind epoch bound of the flush hand-over under "WQE pool"
       rests on no release following the change into ERR.
     - medium
     - No fault. The tracker stops the ACK and RNR timers when it takes a change into ERR,
       whether the flush starts at once or waits, and a timer event of a QP outside RTS and SQD
       only stops its timer. No expiry fails a WQE, rewinds, releases or counts TIMEOUTS after
       the change. The architecture's "Flush" section now says so.
     - dv/unit/retx scenario flush_wait_timer (8 lost Writes with timeout code 1 and retry_cnt 0,
       then 3, the change taken half a tick before the earliest expiry and the flush waiting
       until well after the latest; every Write flushed, no rewind and no TIMEOUTS). Passes at
       every seed and parameter set, and fails with the tracker changed to keep the timer and
       handle timer events while a flush waits
   * - 4
     - QP X entered ERR with flush tag T, and its receive flush has finished. About 40,000 frames
       later software posts 64 receive WQEs to X and waits for their flush CQEs, as a driver's
       drain routine does, and the link then goes idle. The responder's flush op carries T from X's
       row and issues only when T lies before the frontier, here arrival_next. The plan does not
       say how a 16-bit tag and the frontier are compared. A modular compare puts T ahead of
       arrival_next once more than 32,768 frames have passed, so the WQEs are never completed.
       Once 65,536 frames have passed, T names a new frame. If X's flush completions then fill
       the completion writer's receive intake behind a host holding AWREADY low, and the frame
       that now has tag T is a Send of another QP, the drain waits for that Send, the Send waits
       for room in the intake, and the whole engine stops. One flush can span 65,536 frames by
       itself, and its later completions then carry a tag that names a new frame. A flush of
       2\ :sup:`15` WQEs next to 64-byte Writes on 256 QPs, whose send completions take half of
       the completion rings' 0.5 op per cycle, needs at least 131,072 cycles, in which a Write
       and an ACK arrive every 4 cycles, and any slowing of the host's writes adds more. A QP
       whose receive flush waits its turn behind such a flush ages its tag the same way.
     - high
     - Fixed. The first part is no fault: tag_passed compares a tag with the span from the
       frontier to arrival_next, so a tag outside it counts as passed however old it is, and
       WQEs posted 40,000 frames after the change flush at once. The rest was a fault, older
       than the flush start at the frontier, because flush completions carried the stored flush
       tag from the first. A flush completion now carries the tag just before its unit's
       frontier when its op issued. The unit has taken every frame up to that tag, and the flush
       starts only once the flush tag lies before the frontier, so the tag is at or after the
       flush tag. An old flush tag can still hold a flush start back until a frame with its
       number is taken, which the stamped completions never wait for. "Receive path" in the
       architecture now says how the tags are compared
     - dv/unit/retx scenario flush_tag_age (a hand-over held back while 65,535 frames of other
       units pass, then run with the writes held and an ACK of another QP taking the flush tag's
       number) and dv/unit/resp phase flush tag age (receive WQEs posted 40,000 frames after the
       change, then 64 more with the writes held once the tags have wrapped, and a Send to
       another QP taking the flush tag's number). Both stop without the fix, and pass at every
       seed and parameter set of their testbenches. Top-level flush_wait_send, flush_wait_recv
       and flush_wait_error still pass at seeds 1 and 2
   * - 5
     - QP A enters ERR with flush tag 100 while an ACK of QP C with tag 90 waits at the
       tracker's input, and QP B enters ERR with tag 140 while ACKs with tags 120 to 130 wait.
     - none
     - No fault. The tracker queues A and B and starts both once it has taken every header up to
       140, so A starts later than it needs to and each of its completions names a frame already
       taken. The responder tries 140 for A first, finds 100 in the row, completes nothing, and
       then flushes A with 100. Completions caused by frames up to each tag leave ahead of the
       same QP's flush completions, in SSN or RQ order.
     - none, shown by reading
   * - 6
     - A flush waits while no frame arrives for 10 ms, within 32,768 frames of its tag.
     - none
     - No fault. With its header queue empty the tracker's frontier is arrival_next, which is
       past every flush tag, and the responder's frontier is the same once its request ring is
       empty, as "Receive path" defines it. The responder section named only the oldest
       uncommitted request in the request ring, which an empty ring does not have, and now
       refers to that definition.
     - none, shown by reading
   * - 7
     - Modify of X into RST, then Destroy and Create of the same QPN, while X's flush waits in
       the tracker's queue, with the new QP reaching ERR before or after the entry is served.
     - none
     - No fault. The row reset clears the waiting mark and the entry stays queued, so its op
       starts nothing, and a change of the new QP into ERR marks its flush without queueing the
       QPN twice. The entry then starts that flush once the frontier has passed the newest flush
       tag, which is at or after the new QP's. In the responder the op finds another tag in the
       row and waits for the row's tag.
     - none, shown by reading

Review of the fetch hold and the segmenter review's fixes
---------------------------------------------------------

This review covers the hold of a QP's WQE fetches while a read it gave back or a batch read in
error is pending, and the fixes of the review of the segmenter hold, the unstarted-WQE limit and
the kept WQE read error, with only the requirements and the plan. Rows 1 to 5 are faults, shown
by reading. Rows 1 to 3 are fixed and rows 4 and 5 are still open. Rows 6 to 8 are cases
that hold.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QPs A and B talk to one peer, which stops answering, and their ACK timeouts are off
       (code 0). A has 300 posted 64-byte inline Writes and, with no QP waiting for slots,
       fetches until its chain holds about 240 slots, 16 started and the rest unstarted. B has
       64 posted Writes and fetches into every slot that is left, so the pool is full. Both
       wait at their full rings, which is not among the release cases of "WQE pool", so
       neither gives a slot back. QP C, whose peer answers, posts 8 Writes, finds no slot and
       waits on the slot-wait list. The one-batch cap stops further fetches but returns no
       fetched slot, so C never completes a Write. This is the failing case of row 1 of the
       review of the segmenter hold, the unstarted-WQE limit and the kept WQE read error, with
       a second stuck QP. With the timeouts on, C waits for the first ACK
       timeout of A or B, and after its rewind A fetches up to 240 slots again as soon as no QP
       waits. A single such QP leaves all other QPs together one batch of 16 slots, which at a
       400-cycle read latency carries about one Write per 35 cycles, where "Budgets" gives
       the 256-QP figure about 116 slots.
     - high
     - Fixed. A QP parked at its ring, window or Read limit goes on a give-back list, and
       while another QP waits on the slot-wait list it gives back its fetched WQEs not
       started if they are more than one batch, to be fetched again once it can send. A
       segmenter hold at a full ring ends for such a QP. One batch stays, because every QP
       may fetch that far ahead while others wait, so a QP that stops at its ring in normal
       traffic reads nothing twice.
       The architecture's "WQE pool" section and the interface specification's "WQE pool"
       state the rule
     - review_pool_two_stuck (A with 250 and B with 32 posted Writes, peers in ERR, then C
       with 8 Writes within 5,000 cycles) passes at seeds 1 and 2 and at every parameter end,
       and failed on the design before the fix. dv/unit/sq_review_give_back (two QPs stopped
       for silent peers
       at the ring, at the window inside a WQE, or at the Read limit, which fill the pool,
       then a third QP with 64 Writes, a read error on a WQE given back, a flush of one
       stopped QP and the other's peer answering again) passes at every seed and parameter
       set and fails on the design before the fix
   * - 2
     - QP A sends four 16-packet Writes (WQEs 0 to 3), which fill the 64-PSN window, and Writes
       4 to 7 wait fetched behind them. The ACKs are late, and the ACK timeout releases 0 to 7.
       The read of 0 to 7 again, one burst, returns SLVERR on the two beats of WQE 2 only, and
       the late ACKs complete 0 to 3 while it is in flight. The read DMA marks every later beat
       of the request, so the slots of 3 to 7 carry the mark too. The segmenter skips 0 to 3,
       meets the mark of WQE 4 with 4 incomplete and ends the QP with HOST_ERR, so 4 completes
       with HOST_ERR, 5 to 7 flush and QP_FATAL is raised. "Host errors" and "Go-back-N" in the
       interface specification expect only the count in HOST_RD_ERRS, because the one WQE
       whose read failed was completed by an ACK and the reads of 4 to 7 returned OKAY. The
       skip before the mark covers only the WQEs that progress completed. With SLVERR on WQE 6
       as well, the plan fails 4 where the specification fails 6.
     - medium
     - Fixed at the cause. The read DMA now hands each WQE beat its own response and marks
       the later beats of a read only for payload clients, so only the slot of WQE 2 is marked,
       and the skip of completed WQEs passes it. The architecture's "Host DMA" and "WQE pool"
       sections say so
     - review_reread_error, passes at seeds 1 and 2. dv/unit/dma_rd now checks each WQE beat
       against its own line's response and counts the clean beats delivered after an error
       beat of the same read, and fails on the design before the fix.
       dv/unit/sq_review_reread_error phase reread_error (the same case on the scheduler's
       testbench, whose read model marks beats as the read DMA does) passes at every seed and
       parameter set
   * - 3
     - As in row 2, with SLVERR on the beats of WQE 2 and of WQE 6, and a Modify into SQD
       taken while the read is in flight. SQD releases the unstarted WQEs 4 to 7, so the read
       is given back and the hold keeps A from reading them again until it lands. Its wake
       carries only the first WQE of the batch read in error, WQE 2, which progress has
       passed, and the marks of 4 to 7 go with their cancelled slots. After the Modify back to
       RTS the next read of 4 to 7 succeeds, and 6, which never started, completes with
       SUCCESS. "Host errors" makes the failed read of 6 take effect when 6 would start, with
       HOST_ERR and QP_FATAL. The hold puts the error of an earlier read in the row before a
       second read only for the first WQE in error of each batch. The second error is lost the
       same way when the first WQE in error had started before, as in the README's known issue
       of that case.
     - low
     - Fixed for WQEs not started yet. The fetch issue carries the QP's started_end, and the
       wake reports the first WQE read in error among those not started at the issue, here 6,
       whose record then survives the give-back and fails 6 with HOST_ERR when it would start.
       One record suffices, because that WQE ends the QP and the later ones flush. The
       segmenter neither starts nor fails a new WQE in SQD, so an error on 4 also waits for
       RTS. The loss for a WQE that had started before stays, as the README's known issue says
     - dv/unit/sq_review_reread_error phases two_read_errors (SLVERR on 2 and 6) and
       two_read_errors_next (on 2 and 4), with SQD during the read. Each passes at every seed and
       parameter set, and fails on the design before the fix (6 starts, or 4 fails in SQD).
       review_two_read_errors now ends with 0 to 4 in ``SUCCESS``, 6 in ``HOST_ERR`` and 7 in
       ``WR_FLUSH_ERR``, but still fails at seeds 1 and 2, known issue, because it expects
       ``SUCCESS`` for 5. The ACK of 5 reaches A after the error of 6 has moved the QP to ERR,
       and "QP states" in the interface specification then gives 5 ``WR_FLUSH_ERR``
   * - 4
     - One QP sends 64-byte inline Writes in the setup of the one-QP figure, with DRR_QUANTUM
       set to 16,384, so a visit may start 256 Writes. The slice frees the slot of a WQE
       completed in a held visit only at the visit's write-back, and the chain limit counts
       such WQEs. Once the previous visit's last 16 WQEs are freed, the chain stays near 240
       slots and no batch is fetched for the rest of the visit. After about 240 starts the
       visit has no fetched work left and ends, its write-back frees about 224 slots one per
       cycle, and the next WQE lands one read latency later. Each visit of about 960 cycles is
       followed by a gap of about 450, so the QP sends about 0.68 Writes per 4 cycles, and the
       round trip across the gap is over 400 cycles. A batch issued with 108 WQEs still ahead
       needs 16 started, 108 unstarted and 16 new slots besides the visit's completed WQEs, so
       the figure holds only while a visit starts at most about 116 WQEs. At the default 4,096
       a visit starts 64, and such a batch needs about 48 + 16 + 108 + 16 = 188 slots.
       "Performance" in the interface specification gives the figure without a quantum, and
       the architecture's "Segmenter" calls for "the periodic write-back" but describes no
       write-back before a visit ends.
     - low
     - open
     - open
   * - 5
     - The one-QP round trip budget in the interface specification gives the scheduler 3
       cycles from a progress event to the next PSN of a QP held at its full ring (step 15) and
       totals 54 cycles, 10 under the limit. The architecture's table of unit figures, each
       measured against its line of that budget, gives the scheduler's progress event to the
       next PSN as at most 8 cycles, and the README reports perf_64b_1qp at 59.0 cycles mean
       and 64 worst. With 8 cycles at step 15 the loop is 59 cycles, and the new visit once per
       quantum and the port waits take the other 5, so the worst case is at the limit as
       measured. Either the held path misses its 3-cycle line or the unit figure does not
       measure it, and the specification's margin of 10 cycles is not the design's.
     - low
     - open
     - open
   * - 6
     - QP A's ACK timeout or RNR entry releases its chain while a batch of A (WQEs 26 to 41)
       is in flight, and that read returns SLVERR on WQE 30, which has not started.
     - none
     - No fault. The release marks the batch as given back, and the fetch plan gives A no
       batch until it lands. Its wake records WQE 30, so the next read of 26 to 41 issues only
       after the record is in the row, and 30 fails with HOST_ERR when it would start even
       though that read succeeds, as "Host errors" requires.
     - none, shown by reading
   * - 7
     - A Modify into ERR, or into RST followed by Destroy and Create of the same QPN, while A is
       held by a given-back read with an error in it.
     - none
     - No fault. The change into ERR releases every slot and the flush hands over the
       unstarted WQEs by index, so nothing is read again, and the kept error gives
       WR_FLUSH_ERR as "Host errors" states. After a row reset the read and its wake are
       stale, so their slots are freed, the record carries the old generation and never
       matches, and nothing waits for a stale event.
     - none, shown by reading
   * - 8
     - An SQ of one entry. WQE k is read again after an ACK timeout, a late ACK completes k and
       its CQE is written while that read is in flight, and software posts k + 1 into the
       same entry.
     - none
     - No fault. The read of k lands in the slot of a completed WQE, which is skipped before
       its mark and freed, so its data, possibly already that of k + 1, is never sent. A
       record of k never matches k + 1, and progress past k drops it long before the 16-bit
       index returns to k.
     - none, shown by reading

Review of the flush completion tag, the by_command flag and the builder's discarded-payload reports
---------------------------------------------------------------------------------------------------

This review covers three later changes with only the requirements and the plan: flush completions
stamped with the tag just before their unit's frontier, the ``by_command`` flag of the context
broadcast, and the builder's reports of read errors on discarded and stale payload with its hold
on job retirement. Rows 1 to 5 are faults, and rows 6 to 8 are cases that hold.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QP X is in ERR and the scheduler hands its 2,000 posted WQEs to the tracker, whose flush
       completions fill rcz_cq's send intake and the tracker's output, each stamped with a tag
       the tracker has taken. The host then holds AWREADY low. During the hold 65,535 frames for
       QPs in ERR or RST arrive, which rx drops and the drain passes without a host write. Once
       the tags have come round, the frame that gets the number t of the completion at the
       intake's head is an ACK of QP Y that completes a WQE, and the tracker cannot issue its op
       while its output is full. When AWREADY rises, t lies again in the span from drain_next to
       arrival_next, so rcz_cq holds the head until the drain passes Y's ACK, the drain waits for
       the tracker, and the tracker waits for room behind the head. The receive path stops for
       good. "Receive path" says that every item of a unit has passed when the drain waits for
       one of the unit's frames, but a 16-bit tag cannot tell an item passed 65,536 frames ago
       from a new frame, so this holds only while no item waits that long between its op and
       rcz_cq's check. A write channel held that long (about 440 us of minimum frames at line
       rate) is legal at the host port. The receive flush, with a Send in place of the ACK, and
       ordinary completions fail the same way.
     - low
     - Fixed. Confirmed by reading: the interface specification bounds neither the write
       address stall nor the wait of a completion, and the drain passes dropped frames and ACKs
       that complete nothing without a host write, so a completion held behind stalled CQE
       writes can see 65,536 frames pass. A wider tag only moves the limit, and holding
       mac_rx_tready back would make the receive stream wait on the host's writes. Every queue
       and register that holds a waiting tag now marks its items passed once they have seen
       more arrivals than tags can be in flight, as "Receive path" in the architecture states,
       and no item takes a tag that may already be old.
     - top-level tag_wrap_cqe_stall, tag_wrap_recv_cqe, tag_wrap_read_fence,
       tag_wrap_modify_fence and tag_wrap_ack_hold, dv/unit/cq phase aged, dv/unit/retx
       scenario cpl_tag_age and dv/unit/resp phases completion tag age and ack tag age. All
       but tag_wrap_modify_fence fail without the fix
   * - 2
     - Software runs a Modify of X into ERR while the host delays the write response of a
       payload write of a Write that X received by 5,000 cycles, and the MAC holds
       mac_tx_tready low under one of X's request frames. The tracker flushes X's three ring
       entries once its frontier passes the flush tag. rcz_cq holds a completion only until the
       drain passes its tag and receives no write-fence counters ("Events between units"), so
       it issues the three flush CQEs on AWID 0 behind the payload write, before its write
       response and while X's frame still waits on mac_tx. "QP states" in the interface
       specification says that flush completions wait for "the same two conditions as a Modify
       into ERR", and "Modify" lists three, the write responses and the QP's frames leaving
       mac_tx among them. The architecture's "Command engine" section says that they wait for
       the drain to pass the recorded tag and for the write responses, and later in the same
       section that they wait for the drain to pass a later tag. A testbench written from the
       specification fails on this run, and the documents do not agree on what it should check.
     - low
     - Documents. Confirmed by reading rcz_cq, which holds a completion only for the drain and
       receives no write-fence counters. "QP states" in the interface specification now says
       that a flush CQE waits only for the drain past the frames that arrived before the
       change, so the QP's payload writes are issued ahead of it on AWID 0, and that it waits
       for neither write responses nor mac_tx. "Command engine" gives the write fence to the
       command alone.
     - shown by reading, flush_wait_send, flush_wait_recv and flush_wait_error pass
   * - 3
     - rcz_rresp holds 32 jobs, and the last response frame of job J1 of QP A at their head
       aborts on an underrun. The builder raises build_rresp_error_hold while it discards the
       rest of the payload, which the slow host returns over 2,000 cycles, so no job retires.
       The responder cannot hand over the job of the next Read Request, takes no further
       request, and the drain stops at the first request it has not taken. ACKs of other QPs
       behind that frame complete WQEs, rcz_cq holds their completions for the drain, and the
       tracker's output queues fill. Software now runs a Modify of QP X into ERR, and an error
       event of any QP does the same. As the README's known issues state, the command engine
       takes no error event while the broadcast is in progress, and the tracker accepts a change
       into ERR only with room in its output queues, so the broadcast waits. A beat of J1's
       discarded rest then returns SLVERR. rcz_rresp marks J1's slot and keeps it until its
       HOST_READ error is queued, which the engine refuses during the broadcast, so no job
       retires after the hold drops. The command engine, rcz_rresp, the responder, the drain,
       rcz_cq and the tracker wait on each other, and the engine hangs after one read error.
       "Command engine" rules out such a wait ("Units must be able to hand over their error
       events at any time"), and the known issue names only a cycle through the responder's
       error queue. A response frame cut by its own read error closes the same cycle when the
       broadcast already waits at the tracker, for example behind CQE writes slowed by the host.
     - medium
     - Confirmed, with more errors than the case gives, and fixed in the command engine. A queue
       of any fixed depth would only raise the count. The engine takes error events and SQ
       drained reports at any time into a pending table with a row per QP (see "Command engine"
       in the architecture), so rcz_rresp's error queue and slot hold wait only a few cycles.
       The tracker's need for output room no longer closes a cycle through the engine either,
       because its error and drained queues empty into the same table. The rresp testbench
       holds the port for 3,000 cycles, which the engine never does, and the README's known
       issues list that test.
     - dv/unit/qpc (events in every cycle of a held broadcast), passes. dv/unit/rresp_review_retire
       fails at every seed (2 of 8 jobs retire)
   * - 4
     - QP X sends a three-packet Write k at PSNs 10 to 12. Packet 10 is lost and packet 11 draws
       a sequence NAK for 10, while the host holds the first read of packet 12's payload for
       3,000 cycles and then returns SLVERR. The rewind makes 12's descriptor stale. The
       retransmit client reads 10 to 12 again within one host read latency, the re-sent packets
       leave ahead of the stale one, and the peer's ACK for 12 completes k with SUCCESS. When
       the stale payload's error beat is discarded, the builder reports PSN 12, which the
       tracker ignores as acknowledged. "Host errors" in the interface specification gives k
       HOST_ERR and the QP ERR for "a packet that a rewind dropped before it was sent", and for
       a beat that returns after an underrun abort, and its exception for acknowledged PSNs
       names only re-sent packets, so a testbench written from it fails. If the error beat
       returns before the ACK, k does complete with HOST_ERR, so the specification must give
       both outcomes or say that the order is free. Its row for Read response data does not say
       that an error in the discarded rest of an aborted response frame moves the QP to ERR.
     - low
     - Documents. Confirmed by reading: the tracker drops a report for an acknowledged PSN, and
       the dropped packet's report comes only when its discarded payload returns. "Host errors"
       now says that the order of that report and the acknowledgement is free and names both
       outcomes, and its Read response row covers a beat in the discarded rest of an aborted
       response frame.
     - shown by reading, host_err_payload and host_err_discard pass
   * - 5
     - A response frame aborts on an underrun and the rest of its payload returns without
       error. "Transmit builder" raises build_rresp_error_hold "from the abort until rcz_rresp
       has seen the error", which never comes, so read as written no job retires again and
       every Read of every QP stops. "Read-response engine" holds retirement only "while the
       builder may still send one", which ends with the discard. "Events between units" still
       says that host_error_t comes one cycle after the last beat of a cut frame, where a
       report of discarded or stale payload waits in its client's register, and it lists
       neither the discard reports on the read-response port nor build_rresp_error_hold.
     - low
     - Documents. Confirmed by reading rcz_tx_payload: the hold ends when the discard ends
       without a read error, or after the cycle in which rcz_rresp receives the error. "Transmit
       builder" and "Read-response engine" now say so once, and "Events between units" lists
       the response frame reports with their discard errors, the request side's discard
       reports and build_rresp_error_hold.
     - shown by reading, read_stall_abort and host_err_discard pass
   * - 6
     - A flush of 2\ :sup:`15` send WQEs of X runs next to 64-byte Writes on 256 QPs, with X's
       receive flush beside it, QP Y moved to ERR by an error event while it runs, and the
       arrival tags wrapping twice.
     - none
     - No fault while the completion writer keeps up. Each completion is stamped when its op
       issues with a tag its unit has taken, and it reaches rcz_cq's check within the time its
       queues take to drain, far below 65,536 frames. The flush takes at least 131,072 cycles
       at the completion rings' 0.5 op per cycle shared with the Writes, and the new tag adds no
       wait beyond the drain's lag behind the unit's frontier, which the 16 KiB receive buffer
       bounds. Y's flush tag, the tracker's newest, lies after X's. Completions caused by frames
       that arrived before each change leave ahead of that QP's flush completions in SSN or RQ
       order, and each flush CQE waits for the drain past a tag at or after its flush tag, so no
       payload write of either QP follows it.
     - none, shown by reading
   * - 7
     - The responder finds an invalid request of X behind a Read job and owes an error NAK, and
       software's Modify of X into ERR reaches the command engine just before or just after the
       responder's error event, while QP Z is moved to ERR by an error event during the parked
       Modify.
     - none
     - No fault. Modify first: its broadcast has ``by_command`` set, clears the NAK and stops the
       job, DONE follows the job's last frame, and the error event finds X in ERR and raises
       nothing. Error event first: the flag is clear, the NAK stays behind the job, and the
       Modify runs as ERR to ERR and clears it, unless the NAK was built before the broadcast's
       op, in which case the builder sends it before it takes the change. Z's broadcast carries
       the flag clear and keeps Z's NAK. In every order the NAK leaves before DONE or never.
     - none, shown by reading
   * - 8
     - A response frame of job J of QP A aborts on an underrun, and software's Modify of A into
       RST completes before a beat of the discarded rest returns SLVERR.
     - none
     - No fault. rcz_rresp takes the row reset once the aborted frame is reported, the hold
       keeps J's slot until the report arrives, and the report carries A's old generation, so
       its HOST_READ error is dropped as stale and nothing reaches a new QP on the QPN.
     - none, shown by reading

Review of the pending error table
---------------------------------

This review covers the command engine's pending error table with only the requirements and the
plan: error events and the tracker's SQ drained reports taken at any time into one row per QP,
and pending QPs moved to ERR between commands. Rows 1 and 2 are faults, rows 3 and 4 are faults
of the documents, and rows 5 to 8 are cases that hold.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The MAC holds ``mac_tx_tready`` low under a 4 KiB Write frame of B's QP P, as it may for
       a pause. The builder takes a change into ERR only once every frame it started before
       has left on mac_tx, and the engine stays in a job until every owner has taken its
       broadcast ("Command engine"), so any change into ERR keeps the engine for as long as
       the hold lasts. In the first case a Write with a bad rkey from A draws a remote access
       error on B's QP E, whose change into ERR the engine starts from the table. A NOP written
       then is not done after 5,000 cycles and completes 80 cycles after the hold ends, while
       the same NOP and a Query of P took 14 to 32 cycles before the error. "Modify" in the
       interface specification lets only a Modify into ERR or RST wait for traffic ("Every
       other command completes without waiting for traffic"). In the second case software
       moves P into ERR, which may wait for P's frame, and E's error comes while it waits. The
       specification says that the engine still moves other QPs to ERR and raises their events
       while a Modify waits, but the engine parks a command only after its broadcast, so E's
       ``QP_ACCESS_ERR`` is not raised during the 5,000 cycles of the hold and comes 107 cycles
       after its end, behind P's ``DONE``. Alternating commands with pending QPs bounds neither
       wait.
     - medium
     - Fixed. The builder takes every broadcast at once and reports when the last of its
       frames started before a command's change into ERR or RST, and of the ACK and NAK
       descriptors queued before it, has left. The command's completion waits for that report
       while parked, beside the drain tag and the write fence. A change made by an error event
       waits for no frame.
     - errq_command_tx_hold and errq_modify_tx_hold, the fence phases of the builder's unit
       test, the flush waits of the command engine's unit test
   * - 2
     - B's QP X serves an 8 KiB Read at PMTU 4,096. The host holds the data of the second
       response frame after 2 KiB for 100,000 cycles, so the frame aborts, and the held rest,
       which the builder discards, returns SLVERR. Meanwhile X goes through 256 Modifies into
       RST and is connected again to RTS, in about 10,000 cycles. rcz_rresp keeps the job's
       slot until the discard ends and then queues HOST_READ with the generation of X before
       its first reset ("Read-response engine"). After 256 row resets the 8-bit generation
       ("Generations and stale events") has come round to that value, so the table takes the
       error as current and X goes to ERR with ``QP_FATAL`` in its new life, and its new
       Writes are dropped. "Ordering" (Destroy and QPN reuse) says that nothing of the old QP
       reaches the new one, and row 8 of the previous review held this case as stale. With
       255 Modifies the error is dropped and X stays in RTS.
     - low
     - Open. A wider generation only raises the count. A sound mend keeps a Modify into RST
       from completing while an error of the QP can still come from the host, for example
       until the builder's discard of the QP's aborted response frame has ended. Other events
       that wait on the host across row resets (a WQE fetch, stale request payload) were not
       tried. Listed in the README's known issues. Since the builder and rcz_rresp report the
       frames started before a command's change, the first Modify into RST waits until the held
       data has returned and the frame's discard has ended, so this case can no longer be set
       up. The other routes remain untried.
     - errq_generation_wrap, fails at seeds 1 and 2 at its setup check (the 256 Modifies end
       only after the hold). It failed with ``QP_FATAL`` before the builder's report
   * - 3
     - "Event registers" in the interface specification says that when several errors of one
       QP are found before it is in ERR, the event is that of the first. The table keeps the
       first error to reach it, and errors reach it one per cycle in round robin over the
       ports, each unit's own queue first (the tracker's error queue, rcz_rresp's two-entry
       queue). With many QPs erring at once, X's retry exhaustion can wait in the tracker's
       queue behind errors of other QPs while the responder finds an invalid request of X one
       cycle later and hands it over on an idle port. X then raises ``QP_REQ_ERR``, where a
       testbench written from the specification expects ``QP_ERR``. For two errors found in
       the same cycle the specification names no first at all.
     - low
     - Fixed, documents. "Event registers" now says that the event is that of the first error
       to reach the command engine, and that errors different units find within a few cycles
       of each other can reach it in either order. The architecture's table rule says the same.
     - none, shown by reading
   * - 4
     - The bound of 4 × (NUM_ERR_PORTS + 1) cycles on an error port's wait cannot be
       recomputed from the documents. No document defines NUM_ERR_PORTS ("Events between
       units" lists five producers of qp_err_t), and the engine's own accesses come first at a
       rate that "Command engine" does not give, so the factor 4 rests on nothing stated.
     - low
     - Fixed, documents. "Command engine" now names the six sources and states the bound as
       what rcz_qpc_chk asserts (under 24 cycles). How often the engine's own accesses come is
       still not stated, so the bound rests on the assertion in the tests run, not on a
       derivation.
     - none, shown by reading. The bound is checked by rcz_qpc_chk in every test
   * - 5
     - B's QP X is in SQD with one Write whose ACK the link holds, and QP Y's change into ERR
       holds B's engine behind a held mac_tx. X's ACK is released, so X's drained report enters
       the table, and then a Write with a bad rkey finds a responder error on X. A Query of X
       is written while both wait, and it starts once mac_tx is released.
     - none
     - No fault. The Query takes X's row first and finds X in ERR. X raises ``SQ_DRAINED``
       and then ``QP_ACCESS_ERR``, as the drained report came before the error.
     - errq_drained_error_query, fails at seeds 1 and 2 at its setup check, because a change
       into ERR no longer holds the engine behind mac_tx (row 1). The Query still returns ERR.
       The tracker, which held a change made by an error event for room at its outputs, now
       takes it with room for a drained report alone (row 6 of "Faults found by the top-level
       tests"), and the responder no longer holds a broadcast for room in the builder's ACK
       queue (row 7 there), so no hold is left in which X can drain. A command cannot be the
       hold, because the Query's write to ``CMD_CTRL`` would get SLVERR, and a parked command
       lets the engine take X's row
   * - 6
     - Every QP errs at once. All 1,022 QPNs of both engines are connected, and A posts one
       inline Write with a bad rkey on each, held on the link until every doorbell is rung.
       B's responder finds an error on every QP, and A's requester one on every QP as the NAKs
       return, while software on B runs a NOP or a Query every 100 to 400 cycles and reads the
       events of both engines as they come.
     - none
     - No fault. The table takes one row per QP, so nothing overflows or waits outside it. Every
       QP of both engines ends in ERR with its one event, 17,792 cycles after the release.
       The slowest of 64 commands during the storm took 60 cycles, so neither starves the other.
       At NUM_QP 4,096 the 4,094 QPs finish in 75,136 cycles and the slowest of 278 commands
       takes 58 cycles.
     - errq_every_qp, passes, also at NUM_QP 64 and 4,096 when run by hand
   * - 7
     - A Write with a bad rkey draws a remote access error at B, and software moves B's QP into
       RST at a delay swept one cycle at a time around the Write's arrival, so the error meets
       the Modify before its start, between its start and its state write, and after it. Each
       QP is then connected again and sends new Writes.
     - none
     - No fault. An error in the row when the Modify starts moves the QP to ERR first, and one
       that joins the row later is discarded by the new generation. The error NAK leaves before
       ``DONE`` or never, no frame of the QP starts after ``DONE``, and the new Writes succeed.
     - errq_modify_rst_race, passes
   * - 8
     - An error of X meets a Modify of X into SQD or ERR, a Query, a Destroy or a Create that
       reuses the QPN in each order, and the change into ERR made from the table needs its
       flush tag and event.
     - none
     - No fault, by the rules of the table. An error already in the row applies before the
       command. One that joins during a Modify into SQD applies after its completion, one
       found after the state write of a Modify into ERR raises nothing, and Destroy accepts
       only a QP in RST, whose errors are dropped. A Create gives the QPN a new generation, so
       an error of its last life is stale, short of the wrap in row 2. The take records its flush tag after its own
       RX state write, so the tag covers every frame classified in the old state however long
       the error waited, and the row keeps the first error's cause for the event.
     - none, shown by reading. modify_err_nak_race passes

Review of the Read response replay
----------------------------------

This review covers the replay of Read responses cut by an underrun, with only the requirements
and the plan. Every row was run at the top level in dv/top. Row 1 is a fault that is older than
the replay, which only adds to the frames it waits for. Rows 2 to 4 are document errors, and
their wording is fixed in the documents. Rows 5 to 14 are cases that hold.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QP C has a one-packet Read at PMTU 4,096, and B takes a command while C's response frame
       waits: a Create while the frame is cut and its rest is held for 2,000 cycles, a Modify of
       another QP from RST into INIT while the frame sent again waits 12,000 cycles for its
       data, a Create while an uncut frame waits 12,000 cycles for its first beat, and a Create
       while the MAC holds mac_tx_tready low for 12,000 cycles. "Modify" in the interface
       specification says that every command other than a Modify into ERR or RST completes
       without waiting for traffic, yet each of these completes only after C's frame has left.
       rcz_rresp takes a broadcast into a state other than RTR, RTS or SQD only once every
       response frame handed out before it has been reported, and the builder takes a row reset
       only once every frame it started has left, whatever the QP of the frame. A MAC that
       pauses transmission thus holds every Create and every change into INIT, and the command
       engine takes no other command meanwhile.
     - medium
     - Fixed. rcz_rresp takes every broadcast at once, as the builder does. After a command's
       row reset or change into ERR or RST it reports to the command engine until every
       response frame handed out before the change has been reported, and a parked Modify
       completes only once that report and the builder's have fallen. A Create and a change
       out of RST or INIT are not parked, so they wait for neither.
     - top-level review_abort_command_wait and rresp_mac_hold_command, the stop phases of the
       read-response engine's unit test, the flush waits of the command engine's unit test
   * - 2
     - A four-packet Read at PMTU 1,024, behind which a second Read exceeds max_dest_rd_atomic 1.
       B's data for the second response returns SLVERR in mid-frame, so that frame ends on the
       read error and is not sent again, and B sends the invalid request NAK after the other
       three responses, as "Read-response engine" gives. "Responder errors" in the interface
       specification said that a read job stays outstanding until each of its responses has
       left in a whole frame, which would hold the NAK for good. The reference model kept that
       rule and failed the run, with every completion as the specification gives (the Read with
       REM_INV_REQ_ERR from the NAK past its expected response PSN, and the second Read, which
       holds the NAK's PSN, with REM_INV_REQ_ERR as well).
     - low
     - Documents. "Responder errors" now says that a response frame aborted for a host read
       error counts as sent. The wire does not show why a frame was aborted, so the testbench's
       host memory model reports each read error to the reference model, which counts a
       response frame that the error cut as sent.
     - top-level review_abort_error_nak, passes at seeds 1 and 2
   * - 3
     - A four-packet Read's second response is cut by an underrun, and its third, handed out
       before the rewind, ends on SLVERR. The replay reads the third packet again and sends it
       whole, so A's Read completes with SUCCESS while B's QP goes to ERR with QP_FATAL. "Host
       errors" in the interface specification said that such a packet is not sent, and "Aborted
       frame" that a read error sends nothing again.
     - low
     - Documents. The Read response row of "Host errors" now says that the packet is read again
       and can leave whole when an earlier response frame was cut, and "Aborted frame" that a
       read error starts no resending of its own.
     - top-level review_abort_read_error, passes at seeds 1 and 2
   * - 4
     - "Responder" in the architecture said that a read job stays outstanding until the builder
       has sent its last response frame, and "Transmit builder" that the builder reports the
       last frame of a read job. Both predate the reports of every frame and the replay.
     - low
     - Documents. Both now refer to the job done report and the per-frame reports of
       "Read-response engine".
     - none, shown by reading
   * - 5
     - The last frame of a job is cut: the Only frame of a one-packet Read and the Last frame
       of a four-packet Read at PMTU 4,096, each with an invalid request NAK held behind it.
     - none
     - No fault. The frame goes out again, Last as Only, and the NAK follows it.
     - top-level review_abort_last_frame, passes at seeds 1 and 2
   * - 6
     - A four-packet Read whose PSNs wrap from 0xFFFFFF to 0 is cut at PSN 0.
     - none
     - No fault. The replay starts at offset 2 with First and the data of that offset.
     - top-level review_abort_psn_wrap, passes at seeds 1 and 2
   * - 7
     - The frame sent again is cut once more, by a second hold at beat 48, above the start
       threshold of 16 that the first cut left.
     - none
     - No fault. A second replay starts at the same PSN, its frames leave whole and the NAK
       follows them.
     - top-level review_abort_cut_twice, passes at seeds 1 and 2
   * - 8
     - Three QPs each have a three-packet Read and an invalid request NAK behind it. The first
       QP's second response is cut, and the second QP's first response, handed out before that
       rewind, is cut while the report count is still behind it.
     - none
     - No fault. The stale cut starts no rewind, the replay sends the second QP's Read again
       from its first packet, and each NAK follows its own QP's responses.
     - top-level review_abort_several_qps, passes at seeds 1 and 2
   * - 9
     - QP Y's Read is cut while X and Z have Reads behind it. B's X goes into ERR or RST at 16
       delays around the end of the hold, which stops X's job before, during or after its
       replay, and in a second test into ERR, RST or SQD while the replay waits for X's data in
       the middle of a 24-packet Read.
     - none
     - No fault. Nothing of X leaves after the Modify's DONE, Y and Z complete, and after SQD,
       which stops no job, X's Read completes too.
     - top-level review_abort_modify and review_abort_modify_mid, pass at seeds 1 and 2
   * - 10
     - The link drops the second response of a six-packet Read, and the third frame of the job
       made by A's duplicate Read Request is cut.
     - none
     - No fault. The replay starts at the duplicate job's PSN, from its own address.
     - top-level review_abort_dup_job, passes at seeds 1 and 2
   * - 11
     - B's MAC is ready on 40% of cycles, so the read-response queue is full, when a frame of a
       16-packet Read at PMTU 256 is cut, with a zero-length and a one-byte Read among the later
       jobs.
     - none
     - No fault. Every Read completes with its data.
     - top-level review_abort_queue_full, passes at seeds 1 and 2
   * - 12
     - Eight QPs post eight one-packet Reads each beside Writes into B, so every job slot is
       taken and more jobs wait, and the first Read's response is cut.
     - none
     - No fault. The replay runs with every slot taken and every Read completes.
     - top-level review_abort_slots_full, passes at seeds 1 and 2
   * - 13
     - Throughput after cuts. B's host returns read data at 0.7 beats per cycle under Reads on
       eight QPs. 512 KiB of 16 KiB Reads at PMTU 4,096 take 12,215 cycles with TX_START 127,
       where no frame is cut, and 14,104 with TX_START 8 (4 cuts, 23 more frames). 128 KiB of
       4 KiB Reads at PMTU 256 take 9,946 cycles with TX_START 127 and 11,195 with TX_START 1
       (10 cuts, 70 more frames).
     - none
     - No fault. The requirements and the interface specification give no figure for Read
       responses, and no stated figure meets a cut. A cut costs the frames in flight and the
       duplicate job that the peer's rewind asks for.
     - top-level review_abort_slow_host, passes at seeds 1 and 2
   * - 14
     - Random Reads, Writes and Sends in both directions on 4 to 8 QPs, read data with 30 to 60%
       valid gaps, TX_START 1 and random mac_tx ready gaps, so that frames are cut during
       replays and beside the write fence.
     - none
     - No fault. 7 to 9 frames are cut on each side, and every completion and all memory are as
       the model predicts.
     - top-level review_abort_stress, passes at seeds 1 to 4

Review of the WQE pool give-back
--------------------------------

This review covers the give-back of fetched WQEs with only the requirements and the plan. A QP
parked at its ring, window or Read limit goes on a give-back list, and while another QP waits
for a pool slot it gives back the WQEs it has fetched and not started, if they are more than one
batch. A segmenter hold at a full ring ends for such a QP. Every case was run as a top-level
test. Row 1 is a fault, rows 2 and 3 are faults of the documents, and rows 4 to 9 are cases
that hold.

The figures were run again on the merged design. perf_64b_1qp sends 1.08 Write frames per 4
cycles in each direction with a round trip of 59.0 cycles mean and 64 worst, perf_64b_256qp
sends 1.11 frames per 4 cycles, and perf_4k_64qp carries 239.21 payload bits per cycle, so all
three targets are met. In none of the three does a QP stop at a limit while another waits. On
256 QPs each QP sends a packet about every 1,000 cycles and on 64 QPs a 4 KiB Write about every
8,800 cycles, while a WQE stays started for less than one host read latency and a round trip,
so no ring fills, and the one-QP figure has no second QP. The one-QP round trip budget
therefore stays at 54 cycles, and its worst measured round trip is still at the limit, as row
5 of the review of the fetch hold and the segmenter review's fixes says.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QPs whose peers stop answering, with their ACK timeouts off, each post WQE_INFLIGHT + 16
       inline Writes. Each fetches them while no QP waits, starts WQE_INFLIGHT of them, parks
       at its full ring and keeps the other 16, which the give-back leaves alone because they
       are one batch. ceil(256 / (WQE_INFLIGHT + 16)) such QPs hold the whole pool, 8 at the
       default WQE_INFLIGHT of 16, 4 at 64 and 13 at 4. QP C, whose peer answers, then posts
       8 Writes and completes none of them in 5,000 cycles. With one stopped QP fewer, C
       completes in 160 cycles. A stopped QP that had fetched further ahead gives back every
       WQE not started and then reads one batch again (row 2), so it ends with the same
       slots. The give-back has raised the number of stopped QPs that starve every other QP
       from two (row 1 of the review of the fetch hold and the segmenter review's fixes) to
       eight, but cannot bound their sum. "Ordering" in the interface specification says that
       every posted WQE completes exactly once, and its "WQE pool" states what one stopped QP
       holds but not what that leaves the others.
     - high
     - Fixed. A QP still parked at its limit, with no progress or rewind since, at a give-back
       4 ticks of 256 cycles or more after the first gives back every slot, started WQEs
       included. The tracker unbinds them first, on a give-back request from the scheduler,
       and its release reaches the scheduler through the rewind queue. A Read's responses
       need no slot, because the tracker keeps the Read's local address in its Read address
       table (row 1 of "Review of the give-back fixes and the reset marks of the responder and
       rcz_rresp").
     - give_back_silent_fill, passes at seeds 1 and 2 and at every parameter end.
       give_back_read_return (15 QPs stopped at their Read limits, whose Reads complete once
       their peers answer again), passes at seeds 1 and 2. dv/unit/sq_give_back_all and the
       give_back scenarios of dv/unit/retx. All of them failed on the design before the fix
   * - 2
     - QP A, whose peer is silent and whose ACK timeout is off, fetches 240 of 250 Writes
       with no QP waiting and starts 16 of them. QP C posts 48 Writes and waits for slots, so
       A gives back its 224 WQEs not started. Between 105 and 135 cycles after C's doorbell,
       while C still waits and A's ring is still full, A reads WQEs 16 to 31 again. Three
       later waits of C read nothing more of A. The interface specification's "WQE pool" says
       that A gives back all of them and reads them again once the limit lifts, and so does
       the architecture's "WQE pool", while its "Active list and deficit round robin" says
       that A gives back what it fetched beyond one batch. A ends with its started WQEs and
       one batch, as all three also say, but reads that batch twice and takes it from the
       slots that C waits for.
     - low
     - Fixed in the documents, which now say that one batch can be read again at once while
       the limit holds. A walk that kept the first batch would save those 16 reads of 128
       bytes per give-back, which is left to the design.
     - give_back_reread_parked (at most 16 of A's SQ entries read again over four waits of
       C), passes at seeds 1 and 2
   * - 3
     - The verification plan lists review_pool_two_stuck, the test of the fault that the
       give-back fixed, as failing at seeds 1 and 2 and at every parameter end, while row 1
       of the review of the fetch hold and the segmenter review's fixes gives it as passing.
     - low
     - Fixed in the verification plan. The test passes at seeds 1 and 2 and at all six
       parameter ends.
     - review_pool_two_stuck, passes
   * - 4
     - QP A, with its ACK timeout off and its requests held on the link, parks at its ring
       after fetching WQEs 0 to 239. The host holds the read of the batch that holds WQE 226
       for 3,000 cycles and answers SLVERR on that WQE. QP C waits for slots, so A gives back
       its WQEs not started with that read in flight, and the link then lets A's requests
       through.
     - none
     - No fault. As the architecture's "WQE pool" describes, the read lands in cancelled slots
       and its wake records WQE 226 before A reads it again. The second read succeeds, yet 226
       completes with HOST_ERR when it would start, every later WQE flushes, and the earlier
       ones succeed except those still in flight (7 at seed 1), which flush, as "Host errors"
       and "QP states" in the interface specification require.
     - give_back_fetch_error, passes at seeds 1 and 2
   * - 5
     - A release of a stopped QP's chain meets its give-back walk of 224 slots. At a delay
       swept from 0 to 280 cycles after the doorbell of the waiting QP C, A is modified into
       ERR, RST, or SQD and back to RTS, or rings its doorbell for four more Writes. A's ACK
       timeout (code 1) expires while C's doorbell is swept over 2,240 cycles around it. QP E,
       whose first request the link drops and whose others it holds, gets them released at the
       swept delay, so a sequence NAK rewinds E into its started WQEs during its give-back.
     - none
     - No fault. Each slot is freed once. After every round C and a QP D, whose 64 Writes the
       reference model checks to the byte, complete, A flushes in order, and E completes all
       250 of its Writes, reading the given-back ones again after the NAK.
     - give_back_release_race (48 rounds), passes at seeds 1 and 2
   * - 6
     - QP A parks at its full ring and goes on the give-back list while no QP waits, so it is
       never popped, and is then moved into RST and connected again, 72 times at NUM_QP 64.
       The list, which holds each QP at most once, has 64 entries.
     - none
     - No fault. No checker fires, and after the rounds two stopped QPs that fill the pool
       still give back to a third within 5,000 cycles.
     - give_back_reset_list at NUM_QP 64, passes at seeds 1 and 2
   * - 7
     - Twelve QPs send random Sends, Writes and Reads at PMTU 256, 480 WQEs per round against
       256 slots, with max_rd_atomic 2, ACK timeout code 2 and a few dropped frames, and every
       1,000 to 2,000 cycles the link holds every frame to one of them for 500 to 3,000 cycles.
       QPs stop at their ring, window and Read limits and give back while ACKs, NAKs,
       duplicate Reads and timeouts reach them.
     - none
     - No fault. Every completion and all memory match the reference model over three
       rounds.
     - give_back_stress, passes at seeds 1 and 2
   * - 8
     - QP A sends 64-byte inline Writes at the one-QP rate with a 400-cycle host read latency
       and has fetched 240 WQEs ahead with no QP waiting, and QP C then posts 48 Writes and
       waits for slots.
     - none
     - No fault. A gives nothing back and reads none of its 1,200 WQEs twice, as the
       architecture's "WQE pool" says for a QP that parks at its ring in normal traffic. It
       keeps sending about one Write frame per 4 cycles, and C completes in about 1,200 cycles.
     - give_back_busy_qp, passes at seeds 1 and 2
   * - 9
     - QP A, with its ACK timeout off and its requests held on the link, posts 40 Writes of P
       packets at PMTU 256, so the 64-PSN window stops it inside its newest started WQE 6 for
       P = 10 and right after the last packet of WQE 7 for P = 8. Two QPs with silent peers
       post 120 and 240 Writes, so the second waits for slots, A and the first give back, and
       the waiting QP's fetches take the slots given back. The link then lets A's requests
       through.
     - none
     - No fault. The walk starts behind A's newest started WQE in both cases, so A reads
       WQEs 7 (or 8) to 39 again, sends the rest of that WQE from its own slot, and all 40
       Writes land with their data.
     - give_back_window_walk, passes at seeds 1 and 2

Review of the tags marked passed by age
---------------------------------------

This review covers the marking of held items as passed by their age, with only the requirements
and the plan. Rows 1 and 2 were run at the top level in dv/top, and rows 3 to 5 were worked
through on the plan. No row is a fault.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A's drain waits at a Send of QP S whose receive WQE read the host holds for 30,000
       cycles. QP R's 256-byte Read response lands behind the Send, and 600 one-beat frames with
       a bad IPv4 checksum follow. If more than 256 tags could be given while the Send waits, R's
       completion would be marked passed and its CQE written before the Read's data.
     - none
     - No fault. A takes 249 of the frames, the buffer then holds mac_rx_tready low, and R's CQE
       is read only after S's receive WQE has returned.
     - top-level tagage_fill_drops, passes at seeds 1 and 2
   * - 2
     - As row 1, with 600 one-beat frames for an unallocated QPN, which go to the exception
       stream as they are classified. A frame copied out early could free its beat before the
       drain passes it.
     - none
     - No fault. A again takes 249 of the frames, so an exception frame keeps its beat until
       the drain passes it.
     - top-level tagage_fill_exceptions, passes at seeds 1 and 2
   * - 3
     - The margin of the two crossings. An entry has seen two crossings only after at least 257
       tags were given since it was queued, and its own tag was given before that, so at least
       258 tags follow it. With at most 256 frames in the buffer, the drain has passed it with
       one tag to spare for the drain's pipeline.
     - none
     - No fault.
     - none, shown by reading
   * - 4
     - Items that move between queues (a completion from the tracker's or the responder's output
       into rcz_cq, a job into rcz_rresp's job FIFO and tag stage). The next queue keeps the
       aged flag and counts its crossings afresh, so an item can only wait longer than its age.
     - none
     - No fault.
     - none, shown by reading
   * - 5
     - Items that take a tag long after their frame: drain ops, flush completions, an ACK queued
       again after it aged or after its QP's last read job. Each takes the tag just before its
       unit's frontier. An ACK queued again without aging takes the newest mark in the row,
       which a frame set after the entry was queued, so that mark is fewer than 512 frames old.
     - none
     - No fault.
     - none, shown by reading

Review of the builder's report of a change
------------------------------------------

This review covers the builder's report to the command engine, with only the requirements and
the plan. The builder takes every context broadcast at once, and a command's change into ERR or
RST waits parked for the report that its earlier frames have left. Each row was run at the top
level in dv/top. Row 1 is a fault, and rows 2 and 3 are document errors whose wording is fixed in
the documents.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The case of row 1 of the review of the pending error table, with a Read response in place
       of the request frame. B's ``mac_tx_tready`` is held low while B serves A's 16 KiB Read on
       QP R, and software moves B's R into ERR, so the Modify waits for R's response frame. A
       Write with a bad rkey then reaches B's QP E. E's ``QP_ACCESS_ERR`` is not raised in the
       5,000 cycles that follow. It comes 309 cycles after the release, behind R's ``DONE``
       (seed 1). rcz_rresp accepts the stop only once its response frames have left, and the
       command engine's job waits for that, where "Modify" in the interface specification has
       the engine move other QPs to ERR while a Modify waits.
     - medium
     - Fixed. rcz_rresp takes every broadcast at once and reports, until the response frames
       handed out before a command's change have been reported, and the parked command waits
       for that report beside the builder's ("Read-response engine" and "Command engine" in the
       architecture).
     - top-level txhold_modify_response_hold and rresp_mac_hold_command, pass at seeds 1 and 2,
       and failed on the design before the fix
   * - 2
     - The transition table of "Command engine" in the architecture said that a change into RST
       or ERR completes after the drain tag and the write fence, without the builder's report
       that the text above it adds.
     - low
     - Fixed in the wording. The row names the builder's report too.
     - document
   * - 3
     - The README's known issue of ``review_abort_command_wait`` said that a Create also waits
       for every frame the builder has started, of any QP. With ``mac_tx_tready`` held low under
       a 16 KiB Write frame, a Create on B completes in 74 cycles. The builder's report of its
       row reset does not hold it, and only the read-response engine's wait remains.
     - low
     - Fixed in the wording of the known issue.
     - top-level txhold_create_tx_hold, passes at seeds 1 and 2

Review of the stale marks on request descriptors
------------------------------------------------

This review covers the stale marks on request descriptors, with only the requirements and the
plan. Each queue between the segmenter and the builder's epoch check keeps a mark beside every
descriptor, set by every epoch update of its QP, and no rewind or Modify waits for a
descriptor's payload. The RTL of the marks was not available, so every run below used the design
without them, and the tests are to be run again on the marked design. Row 1 is a fault, rows 2
and 3 are faults of the documents, row 4 is a fault of a bound checker, and rows 5 to 8 are cases
that hold.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The host holds the first payload read of A's 256-byte Write W on QP X for 40,000 cycles
       and returns SLVERR on its data. Software moves X into ERR, so W flushes, and then
       through 256 Modifies into RST, which take about 9,400 cycles because none waits for the
       read. X's 8-bit generation has then come round. X is connected again with the send PSN
       that W had, and its new inline Write W2 waits for its ACK, which the link holds. When the
       data returns, the builder discards W's payload as stale (``TX_STALE_DROPS`` is 1) and
       reports the read error with W's generation and PSN. The tracker takes the report as
       current, W2 completes with ``HOST_ERR`` and X goes to ERR with ``QP_FATAL``, where
       "Ordering" in the interface specification (Destroy and QPN reuse) lets nothing of the
       old QP reach the new one. With 254 Modifies the report is dropped and W2 succeeds. The
       marks do not change this, because the builder drops and reports a marked descriptor like
       one of an older epoch, and "Go-back-N" now rules out a Modify that waits for the read.
       The discarded rest of a request frame cut by an underrun can outlast the Modifies in the
       same way. This is the route of stale request payload that the known issue of
       ``errq_generation_wrap`` left untried.
     - low
     - Fixed. A wider generation would only raise the count. An update made by a row reset
       carries a flag and sets a reset mark beside every queued descriptor of its QP. The
       builder drops a descriptor with either mark and reports no read error of its payload,
       nor of the discarded rest of a frame whose QP has a row reset while the frame runs or
       its rest waits. ``HOST_RD_ERRS`` still counts the error. "Generations and stale events"
       in the architecture states the rule, which also covers WQE fetches and Read response
       frames (rows 8 and 9 of "Faults found by the top-level tests").
     - rsmall_stale_error_generation, passes at seeds 1 and 2, and failed on the marked design
       without the reset mark. dv/unit/tx_build (phase row_reset) passes at seeds 1 to 3 and
       reports the errors without the fix
   * - 2
     - "Events between units" in the architecture has the producer hold a transfer's struct
       stable while valid is high and ready is low, and the row of tx_req_desc_t makes no
       exception. A stale mark can rise on the head of the segmenter's new-request queue while
       the builder's queue is full, and on the retransmit head, which the builder takes only in
       the cycle its frame starts. A handshake checker written from the table flags the change,
       and a builder that keeps the descriptor it registered a cycle after the offer misses the
       mark.
     - low
     - Fixed in the wording. The row of tx_req_desc_t says that the mark can rise while the
       descriptor is offered and that the builder reads it in the cycle it takes the descriptor,
       and the row of epoch_update_t names the builder's queue that it marks.
     - document
   * - 3
     - "Counters" in the interface specification counts in ``TX_STALE_DROPS`` the request packets
       that a rewind made stale, but a change into ERR or RST also makes them stale, and
       "Go-back-N" now drops such packets however many Modifies come meanwhile. In row 1, W is
       dropped after Modifies alone and the counter reads 1, where a testbench written from the
       counter table expects 0.
     - low
     - Fixed in the wording. The counter takes the packets made stale by a rewind, an RNR wait
       or a change of their QP into ERR or RST.
     - rsmall_stale_error_generation reports the count
   * - 4
     - A's QP X sends four Writes, which complete, goes through 16 Modifies into RST with
       nothing queued, and is connected again with a send PSN 4,096 behind its old one. Every
       step is legal, but the builder's bound checker (rcz_tx_build_chk), which checks per-QP
       PSN order within a send epoch, keys the order on the 4-bit epoch value. That value has
       come round to the one of X's last frames, so the checker reports that X sent a PSN
       behind its last one in one epoch and the run fails. The marks make 16 moves between two
       frames of a QP a normal case. With 15 Modifies, or with a new PSN ahead of the old one,
       the run passes. The same report ends row 5 with a rewind and 15 Modifies.
     - low
     - Fixed in the checker, which counts each QP's epoch updates in 32 bits and follows every
       request frame from its epoch check to the MAC port. It compares the PSNs of two frames
       of a QP only when no update of the QP came between their starts, and it now also asserts
       that request frames reach the MAC port in the order they passed the check. Forgetting
       the last PSN at each update would have compared a frame of the new epoch with one that
       passed its check before the update and left after it.
     - rsmall_epoch_wrap_idle, passes at seeds 1 and 2, and failed before
   * - 5
     - The case of ``send_epoch_wrap`` in the retransmit queue. A's three-packet Write at PMTU
       256 loses its first packet on the link, B's sequence NAK rewinds X, and the host holds the
       re-send's read of the first packet's payload for 30,000 cycles, so that descriptor waits
       at the head of the segmenter's retransmit queue while X goes through 16 Modifies into
       RST.
     - none
     - No fault in the plan. The head stays in the segmenter's queue until its frame starts, so
       each update marks it there, and the builder must take the mark from the port (row 2). On
       the design without the marks the three re-sent packets leave after the first ``DONE``,
       as in ``send_epoch_wrap``. With 15 Modifies none leaves and all three are counted as
       stale.
     - rsmall_retx_epoch_wrap, passes at seeds 1 and 2 on the marked design, and failed at both
       on the design without the marks
   * - 6
     - Updates and descriptors that move between queues in the same cycle, a row reset and a
       rewind of one QP in consecutive cycles, and descriptors of many QPs in one queue.
     - none
     - No fault. A stale descriptor leaves only if it misses the first update that makes it
       stale and each of the 15 after it, so it would have to stay outside the three queues
       for all of them. A descriptor leaves the queues only by starting or by being dropped.
       One that enters in the cycle of an update is checked against the table, whose epoch then
       differs from its own, and the next update of its QP marks it. Each of two consecutive
       updates marks what is queued then. The plan gives no depth for the three queues. Each
       entry needs its QPN, epoch and mark in flops beside the queue's RAM, because the compare
       of every entry in one cycle cannot search a RAM.
     - none, shown by reading
   * - 7
     - The builder's payload pairing when a marked descriptor is dropped, and the reports of
       the builder and rcz_rresp of the frames started before a command's change.
     - none
     - No fault. A marked descriptor is dropped where an epoch drop is, at its queue's head, and
       its beats are the next ones of its own client in issue order, so they are read out and
       discarded before that client's next frame starts. It never passes the epoch check, so
       the builder never counts it and no report waits for it, and rcz_rresp counts only
       response frames. In row 1 the 256 Modifies complete while the read is held.
     - rsmall_stale_error_generation (its setup), send_epoch_wrap
   * - 8
     - A descriptor past the epoch check but not yet started.
     - none
     - No fault. An update that the builder accepts in cycle t applies to every frame that
       starts in cycle t or later, so the check is made as the frame starts and no descriptor
       waits between them. A frame counted at its check has started, leaves whole, and is
       covered by the report of a later change.
     - none, shown by reading

Review of the tracker's change into ERR
---------------------------------------

This review covers the tracker's change into ERR taken whatever its output room, with only the
requirements and the plan, and the rule of "Command engine" in the architecture that no owner
holds a change into ERR for room at its outputs. The RTL of the change was not available, so
every run below used the design in which the tracker still holds the change, where
``tracker_err_hold_query`` fails as the README says. Rows 1 and 2 are faults of the rule in other
owners, row 3 is a gap in the documents, and rows 4 to 7 are cases that hold. Row 8 is a fault of
the rule in the scheduler, found later on the built design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - B's ``mac_tx_tready`` is held low while one inline Write of A reaches B on each of 48
       QPs, so B's responder builds more ACKs than the builder's ACK queue takes. A WQE fetch
       error then moves B's QP F to ERR by an error event, and a Query of QP Q completes 5,036
       cycles after its ``CMD_CTRL`` write, 36 after ``mac_tx`` is released (seed 1). In a second
       round a Modify of Q from RTS to RTS takes 5,020 cycles, 20 after the release. With 16
       QPs owed an ACK both take under 50 cycles, and with 24 they wait. "Responder" in the
       architecture holds every broadcast back from the builder until each ACK and NAK built
       before it has gone to the builder, whose ACK queue drains only onto ``mac_tx``, and the
       command engine's job waits for every owner. "Command engine" now says that no owner may
       hold a change into ERR for such room, and "Modify" in the interface specification lets
       no other command wait for traffic.
     - medium
     - Fixed, as suggested. The responder holds a broadcast only until its op has passed the
       modify stage and passes the builder the count of ACK and NAK descriptors still owed
       (resp_build_ack_owed), and the builder's report of a fenced change waits until those
       have left (see "Command engine" and "Responder" in the architecture).
     - rsmall_ack_hold_command, failed at seeds 1 and 2 before the fix and passes at both
   * - 2
     - A's host holds AWREADY low after the 16 inline Writes of A's QP X have been acknowledged,
       so their CQEs wait between the completion writer and the write DMA. A WQE fetch error
       moves A's QP Z to ERR, and a Query of QP Y completes in 20 cycles, so every owner takes
       that change. Software then moves X into RST, which may wait for the write responses, and
       a Write with a bad rkey from B finds a responder error on A's QP E. E's
       ``QP_ACCESS_ERR`` is not raised in the 5,000 cycles that follow, and comes 42 cycles
       after AWREADY is released (seed 1). "Completions" in the architecture has rcz_cq take a
       row reset only once no CQE of the QP is between its slice and the write DMA, so the
       command engine's job waits for the host before the command is parked, where "Modify" in
       the interface specification has the engine move other QPs to ERR and raise their events
       while a Modify waits. A row reset is not a change into ERR, but it holds the engine for
       host writes in the way the new rule forbids.
     - medium
     - Fixed. rcz_cq takes the row reset at once and reports until every CQE ahead of it has
       been taken by the write DMA, and the parked command records its write fence only once
       that report has fallen (see "Completions" and "Command engine" in the architecture).
     - rsmall_cq_reset_hold, fails before the fix and passes at seeds 1 and 2
   * - 3
     - A start of QP X waits in the segmenter's group register for the tracker's start port
       while CQE writes are held, and X moves to ERR. The changed tracker takes X's change at
       once and queues its flush, so the start reaches the tracker while the flush waits, or
       after it has started. The plan says neither what the tracker does with a start of a QP in
       ERR nor how the start port orders it against the waiting flush's op and the scheduler's
       hand-over. Its WQEs must complete after the ring's entries and before the WQEs handed
       over, and each exactly once ("QP states" and "Ordering" in the interface specification).
     - low
     - Fixed, documents. "WQE pool" in the architecture states that a start which finds its QP
       in ERR is appended to the ring and flushed with it, at once if the ring has already been
       reported flushed, so its WQEs complete after the ring's and before the hand-over's. Eight
       QPs whose requests had stopped at 88 of 512 Writes, short of their rings, and which all
       moved to ERR at once, complete every WQE once and in SSN order.
     - rsmall_flush_waiting_starts, passes at seeds 1 and 2 on the changed tracker
   * - 4
     - A change into ERR taken without room, with the flush queued: the flush order, the SSN
       order and tags of its completions, the drain, and ACKs, Read responses and timer events
       of the QP taken while the flush waits.
     - none
     - No fault. The waiting flush is the one a change takes today when its tag lies after the
       frontier. Its op issues with room once the newest flush tag has passed, and its
       completions carry the tag just before the frontier at issue, which is at or after the
       flush tag. Completions of frames taken before the change leave ahead of them in SSN
       order, and frames taken after it get DISP_DROP and read no slot. The broadcast's own op
       counts against the room only when it flushes at once, which it decides as it issues.
     - tracker_err_hold_query, which fails at seeds 1 and 2 on the design in this branch and is
       to pass on the changed tracker, and rsmall_flush_waiting_starts
   * - 5
     - A change from ERR to ERR, and a Modify into RST while the flush waits, with the QP
       created again and moved to ERR with and without room.
     - none
     - No fault, as in rows 1, 5 and 7 of the review of the flush started at the producer's
       frontier. ERR to ERR moves only the newest flush tag. A row reset clears the waiting mark
       and the entry stays queued, so its op starts nothing. A change of the new QP that flushes
       at once leaves the old entry with nothing to start, and one that waits marks the flush
       again without queueing the QPN twice.
     - none, shown by reading
   * - 6
     - A change into SQD, which can push a drained report, while the tracker's outputs are full.
     - none
     - No fault. The broadcast waits only for room in the queue of drained reports, which the
       command engine's pending table empties within the bound that rcz_qpc_chk asserts, so no
       host write or frame holds it.
     - none, shown by reading
   * - 7
     - Every QP changes into ERR at once while CQE writes are held, and the queue of NUM_QP
       waiting flushes.
     - none
     - No fault. A QP is queued at most once, also across a row reset, so the NUM_QP - 2 QPs
       that can be allocated fit. The responder takes a change with its completion output full.
       With B's write responses held behind receive completions of eight QPs, a Query after an
       error event's change into ERR takes 26 cycles and a Modify from RTS to RTS 48 cycles.
     - rsmall_recv_cqe_hold_command and rsmall_flush_waiting_starts, pass at seeds 1 and 2
   * - 8
     - Three QPs of A with 8,192 WQEs each posted in SQD move into ERR, so A's scheduler queues
       three flush hand-overs, and A's write responses are then held, so the flush completions
       back up into the tracker and the hand-overs stop. The scheduler took a context broadcast
       only while its hand-over queue had at most one job waiting, so a responder error's change
       into ERR of A's QP V waited, and with it the command engine. A Query of another QP took
       12,832 cycles, 7,768 after the responses were released (seed 1).
     - medium
     - Fixed. The change into ERR and the tracker's ring-flushed report only mark the
       hand-over due and put the QP on a hand-over list of NUM_QP entries that holds each QP
       once, and a pop of the list pushes the job once the queue has room (see "Flush" in the
       architecture).
     - handover_hold_query, fails at seed 1 before the fix and passes at seeds 1 and 2 after
       it, with the Query done in 30 cycles while the responses stay held

Review of the give-back of started WQEs
---------------------------------------

This review covers the second give-back, in which a QP still stopped at its ring, window or
Read limit 768 cycles after its first give-back gives back its started WQEs too, with only the
requirements and the plan. The RTL of the change was not written yet, so every row was worked
through the text, and the two tests were run on the design before the change, which has no
second give-back. Rows 1 to 3 are faults, rows 4 and 5 are faults of the documents, and rows 6
to 9 are cases that hold. Rows 1, 2, 3 and 5 were then mended on the built design, and their
last column gives the runs before and after.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - 136 QPs at PMTU 256, with silent peers and their ACK timeouts off, each post a 16 KiB
       Read, whose 64 PSNs fill the window, and a Write behind it. 128 of them stop at their
       windows holding two slots each, which fills the pool, and the other 8 wait for slots.
       QP C then posts eight Writes and waits. With 128 QPs on the give-back list and a pop
       every 16 cycles, as nothing else takes those cycles, each QP is popped every 2,048
       cycles, exactly 8 ticks, so its 3-bit mark always reads 0 ticks old and the QP is only
       listed again. From 128 to 176 listed QPs the mark reads 0 to 3 ticks at every pop, and
       so it does from 256 to 304 and in the same span above each further multiple of 128, so
       no second give-back ever comes and C waits for good, as in row 1 of the review of the
       WQE pool give-back. "WQE pool" in the interface specification says that such QPs end
       up holding no slot.
     - high
     - Fixed. The mark is a 10-bit count of ticks, and a pop that other ops have held back for
       16 cycles past its spacing goes ahead of every op, so two pops of one QP come at most
       32 cycles times NUM_QP apart while a QP waits for slots and the walk unit has room
       (512 ticks at 4,096 QPs), half the mark's range. The list's head was popped only while
       another QP waited, so a head that was itself the only QP waiting for slots held up every
       QP behind it. It is now popped too, and only listed again.
     - give_back_mark_wrap, fails at seeds 1 and 2 on the design before the change, where C
       completes none of its Writes, and passes after it. With +stopped_qps=100 the pool is
       not full and C completes in 160 cycles. dv/unit/sq_give_back_order (give_back_head),
       where a QP behind such a head kept 88 slots beyond its started WQEs and a batch before
       the fix of the head (seed 1)
   * - 2
     - QP X at PMTU 4,096, with its ACK timeout off, posts a 512 KiB Read and a Write, so the
       Read's 128 PSNs stop X at its window, while busy QPs keep other QPs waiting for slots.
       B serves X's Read after QP Y's 1 MiB Read, so X's first response comes 20,652 cycles
       after its request (seed 1). After at least 769 cycles the second give-back unbinds the
       Read. Its first response then finds it given back, is dropped and rewinds to x without
       a retry, and the rest of B's first job, about 8,400 cycles of responses, is dropped as
       out of sequence while the rewind is pending. B serves the re-sent Read only after that
       job, so X, stopped at its window again, is given back again before the new responses
       arrive, and the first of them rewinds once more. Each round costs B a whole duplicate
       Read and X completes nothing. With the timeout off the Read never completes. With it
       on, the timer restarts at each rewind, so the Read never completes when T is longer
       than a round, and ends with RETRY_EXC_ERR when it is shorter. Any peer whose first
       response takes more than about 1,000 cycles (2.5 us) starts the loop, such as one that
       serves other QPs' Reads first, and for Reads of more than about 100 KiB the loop never
       ends. "Ordering" in the interface specification says that every posted WQE completes
       once.
     - high
     - Fixed by the second choice, widened to every response. The tracker keeps a heard flag
       per QP, set by each response that sends the scheduler neither progress nor a rewind,
       and declines a give-back request while it is set, with an answer that releases nothing.
       The scheduler then stamps the mark afresh, so the QP tries again 4 ticks later. The
       dropped rest of the first job keeps X from a second give-back, and a peer that dies
       again lets the second try after its last response through. The flag, the answer and the
       response's rewind are gone since row 1 of "Review of the give-back fixes and the reset
       marks of the responder and rcz_rresp": a given-back Read's responses now land, so no
       round starts.
     - give_back_read_late_peer (a second round holds X2's Read Request on the link for 4,500
       cycles with timeout code 2), passes at seeds 1 and 2 on the design before the change,
       which gives no Read back and sends each Read Request once. On the design before the fix
       X sent 5 Read Requests and X2 9, and the model found 8 rewinds it could not predict
       (seed 1). After it X sends 2 and X2 3, the third after X2's ACK timeout, and the test
       passes at seeds 1 and 2 with 600 Writes per busy QP in place of 400, because the re-sent
       Read lengthens each round.
       dv/unit/retx_give_back_read (the late first copy's responses of a given-back Read land,
       and a request between two of them is taken again), and dv/unit/sq_give_back_all
   * - 3
     - QPs Y and Z, each with 32,768 WQEs posted, move into ERR, so the flush unit hands
       65,536 WQEs to the tracker, whose flush CQEs take at least 65,536 cycles to write.
       QP A, with timeout code 1 and a silent peer, has its give-back request queued in the
       flush unit behind them. A's timer expires every 4,096 to 5,632 cycles, and each expiry
       is a release, so the request reaches the tracker at least 11 releases behind A's bind
       epoch. The bound checker's "fewer than 8 releases" then fires, and after 16 releases
       the request looks current and is taken. "WQE pool" in the architecture argues that a
       request trails by no more than the releases still on their way to the scheduler, which
       counts only the releases made before it was queued. After each rewind A stops again
       and can queue a further request while the first one waits, and no bound is given for
       the requests that the flush unit holds.
     - medium
     - Fixed otherwise. A request waits in a register of its own in the flush unit, which goes
       to the output register ahead of hand-over groups, so it waits only for the tracker's
       start port, and the tracker makes no release while it takes no op. A pop that finds the
       register taken lists its QP again, and the given-back flag keeps a QP from a second
       request, so no request needs to be dropped.
     - dv/unit/sq_give_back_order (give_back_lag), with two hand-overs of 16,384 WQEs and A's
       timer releasing every 500 cycles. The request reached the tracker 18 releases after it
       was sent before the fix (seed 1), and it reaches it before any release after it
   * - 4
     - "WQE pool" in the architecture said that slot wakes fetch nothing for a QP whose
       given-back flag is set and that every wake of the QP clears the flag. A slot wake is a
       wake, so the first one cleared the flag and the next one fetched a batch for the
       stopped QP, while the interface specification says that the QP reads nothing from its
       SQ until a response or a rewind lets it go on. The text also did not say that the
       rewind of a release that made the tracker decline a request clears the flag, which the
       QP needs so that it can fetch its WQEs again.
     - low
     - Fixed in the wording. Progress and rewinds of the QP clear the flag, as they clear the
       mark.
     - document
   * - 5
     - "Rochlitz-RDMA verification plan" lists the rewind causes that the testbench's wire
       check allows, and the reference model predicts only those. The Read response at the
       expected response PSN of a Read given back is not among them, so on a design built to
       the text every test in which a given-back Read is answered fails with "request PSN
       moves back without a predicted rewind", give_back_read_late_peer included.
     - low
     - Fixed in the model, as far as the ports allow. It allows a rewind to the PSN of a Read
       response only if the response belongs to the oldest open Read at or before the model's
       expected response PSN, it follows a stretch of at least 512 cycles in which the QP
       received no response (768 cycles less 256 for a response's wait before the tracker takes
       it), after the Read was posted and after the response that caused the QP's latest rewind,
       and another QP of the engine had a posted WQE that was neither on the wire nor complete
       at the end of that stretch, and only at that exact PSN. Once the wire shows such a
       rewind, the model counts the responses of that Read from its PSN on as dropped. The
       allowance is gone since row 1 of "Review of the give-back fixes and the reset marks of
       the responder and rcz_rresp", because a given-back Read's response no longer rewinds.
     - give_back_stress, where the allowance matched 125 rewinds at seed 2 with 3 real before
       the change, and matches 1 after it, where the design gives back 2 Reads and one of them
       is answered. give_back_read_late_peer, whose timeout rewind after a given-back Read the
       model rejected before it learnt that the dropped responses made no progress. No test
       fails on the design before this change, because only the model changed
   * - 6
     - The give-back request meets, within a few cycles, a sequence NAK rewind, an RNR entry,
       an ACK timeout, a Modify into SQD, ERR or RST, or a doorbell of its QP.
     - none
     - No fault. A release that the tracker makes first moves the bind epoch, so the request
       is declined, and that release reaches the scheduler. A request taken first sends its
       release through the rewind queue behind every rewind decided before it. An RNR entry
       that overtakes it as progress leaves the give-back release older than the row's bind
       epoch, so the scheduler ignores it. A release that finds the QP woken only moves the
       bind epoch, and the entries it unbound are bound again or released by the next rewind
       into them. A doorbell only moves the producer index of a QP that a limit blocks,
       because such a QP is not active ("Active list and deficit round robin").
     - none, shown by reading
   * - 7
     - QP A sends ten-packet Sends and Writes at PMTU 256. The window stops it inside the
       fourth packet of its newest started WQE, W6, and it is given back a second time. Its
       peer then answers with an ACK, a sequence NAK inside W2, an RNR NAK for the Send W3, or
       an error NAK, and in a further case the read of W6 made again returns SLVERR.
     - none
     - No fault. An ACK completes W0 to W5 from the tracker's entries, and its progress wakes
       A, which fetches from W6, sends W6's fifth packet from the new slot and binds it again.
       The NAK finds W2's entry unbound, so it releases and fetches again from W2 as after a
       timeout. The RNR NAK releases from its WQE and the RNR timer's rewind fetches again.
       The error NAK moves A to ERR, and the hand-over starts at the started end. The SLVERR
       marks W6's slot, and W6 completes with HOST_ERR when the segmenter reaches it, as
       after a timeout.
     - none, shown by reading
   * - 8
     - The 4-bit bind epoch and the starts that wait for the tracker's port. The rewind that a
       Read response starts after a give-back is a new kind of release.
     - none
     - No fault. That rewind needs a response and the flag of a taken request, whose release
       cannot pass a waiting start, and at most one response passes a waiting start, so a
       waiting start still meets far fewer than 8 releases. Requests are row 3.
     - none, shown by reading
   * - 9
     - The throughput figures, the one-QP round trip budget, and a live QP under contention.
     - none
     - No fault. Pops and their listing again happen only while one QP waits for slots and
       another is stopped at a limit, which none of the figures' tests has (see the review of
       the WQE pool give-back), and they take at most one SQ slice op in 16 cycles. The one-QP
       figure has no second QP, so its budget stays at 54 cycles. A live QP whose Writes are
       acknowledged after more than 768 cycles while another QP waits loses its started slots,
       which costs reads again of at most one batch and of the WQE that the window stopped it
       in, and nothing on the wire. Reads are row 2.
     - none, shown by reading

Review of the broadcasts taken at once by the responder and rcz_cq
------------------------------------------------------------------

This review covers two changes of the plan, with only the requirements and the plan. The builder
takes a broadcast without waiting for the responder to hand over the ACKs and NAKs built before
it, which the responder reports as a count of owed descriptors (resp_build_ack_owed). rcz_cq
takes a row reset at once and reports the CQEs ahead of it (cq_qpc_cqe_busy), and the parked
command records its write fence only once that report has fallen. The RTL of neither change was
available, so every run below used the design in this branch, in which the responder still
hands over its ACKs before the builder takes a broadcast and rcz_cq still holds a row reset.
Row 1 is a fault of that design which the second change removes, row 2 is a document error
whose wording is fixed, and rows 3 to 9 are cases that hold.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A's host holds AWREADY low after the 16 inline Writes of A's QP Y are acknowledged, so
       their CQEs wait for the write DMA. A Modify of QP P from RTS to RTS completes in 44
       cycles, but a Create on A is not done 5,000 cycles after its ``CMD_CTRL`` write and
       completes 28 cycles after AWREADY is released (seeds 1 and 2). With only the payload of
       B's 4 KiB Writes to P waiting for AWREADY, two Creates complete in 68 and 70 cycles. The
       Create's QPN is free, so no CQE can belong to it, yet its row reset waits for the CQEs of
       another QP. "Completions" in the architecture said before this change that rcz_cq waits
       only for the CQEs of the QP it resets, and "Modify" in the interface specification lets
       no command but a Modify into ERR or RST wait for traffic. The command engine's job, with
       every command and error event behind it, waits for the host.
     - medium
     - Fixed by the second change. rcz_cq takes every row reset at once, a Create's included,
       and only a parked command waits for cq_qpc_cqe_busy.
     - rhold_create_hold and rhold_cq_reset_fence (its Creates), fail before the change and
       pass at seeds 1 and 2
   * - 2
     - "Command engine" in the architecture said that the write fence recorded after rcz_cq's
       report makes a Modify into RST complete only after every CQE of the old QP has been
       written. A completion of the old QP that waits at rcz_cq's intake when the reset is
       taken is stale when it reaches the slice and is never written. In rhold_cq_reset_fence
       the ACK of X's 17th Write reaches A behind a payload that stops the receive drain, and
       16 of X's 17 CQEs are written before ``DONE``, which "QP states" in the interface
       specification allows as an in-order prefix.
     - low
     - Fixed in the wording. The sentence names the CQEs that passed rcz_cq's slice before the
       reset.
     - document
   * - 3
     - B's ``mac_tx_tready`` is held low while one inline Write of A reaches B on each of 24 QPs,
       and software moves B's QP X, whose ACK was built fifth and waits in the responder behind
       the builder's full ACK queue, into ERR. A Write with a bad rkey then finds a responder
       error on B's QP E while the Modify waits.
     - none
     - No fault in the plan. The builder takes X's change with the descriptors owed, so the
       parked Modify waits for X's ACK while the engine applies E's error. On the design in
       this branch E's ``QP_ACCESS_ERR`` is not raised in 5,000 cycles and comes 40 cycles
       after the release, as in ``rsmall_ack_hold_command``. X's ACK leaves 29 cycles before
       ``DONE`` is read (seed 1) and 31 (seed 2).
     - rhold_ack_fence_event, failed at seeds 1 and 2 on the design before the change and
       passes at both on the changed design
   * - 4
     - An ACK built in the cycle of the broadcast. In 48 rounds B's ``mac_tx`` is held while the
       ACKs of four filler QPs fill the builder, and B's QP X is moved into ERR one cycle later
       each round across the arrival of A's Write on X, so X's ACK is built just before, in the
       cycle of or after the responder's broadcast op, and one built before it waits in the
       responder. ``mac_tx`` is released 1,500 cycles after each Modify starts.
     - none
     - No fault. resp_build_ack_owed counts the descriptors built before the op that the builder
       has not taken by the start of the cycle, so one taken in the cycle of the take is among
       them, and one built after the op finds X out of RTS and builds nothing. On the design in
       this branch 17 ACKs leave before ``DONE`` and 31 are never sent (seed 1, 19 and 29 at
       seed 2), with the outcome changing between two consecutive cycles, and ``DONE`` comes
       13 cycles after the release in every round.
     - rhold_ack_build_race, passes at seeds 1 and 2
   * - 5
     - Coalesced ACKs across a row reset and a Create of the same QPN. With B's ``mac_tx`` held,
       one Write of A reaches B on each of 64 QPs, so most QPs wait in the responder's ACK queue
       with their snapshots, X last. With ``mac_tx`` let through at a trickle, B's X goes into
       RST, is destroyed and created again with the same QPN (every other QPN is taken), and is
       connected again. A's new Write reaches it while 17 QPs ahead of X are still unacknowledged
       (seed 1), so X's old entry still waits when the new Write queues X again.
     - none
     - No fault. A QP that a command stopped builds no ACK, and X's old entry meets a row of a
       new generation. On the design in this branch the only ACK of the new X carries the new
       Write's PSN and MSN 1, also without the Destroy and Create (+reuse=0). An entry queued
       again after a reset does not overflow the queue, because a Modify into RST completes
       only once its owed descriptors have left, and each that leaves lets one more entry
       build its ACK.
     - rhold_ack_entry_reset, passes at seeds 1 and 2
   * - 6
     - A Read Request that the responder commits just ahead of its broadcast op, so that its read
       job reaches rcz_rresp after rcz_rresp took the change, and duplicate Reads, which take
       the same path as new read jobs. A sends one Read to each of 64 QPs of B, and B's QP is
       moved into ERR one cycle later each round across the Read's arrival.
     - none
     - No fault. On the design in this branch 18 Reads are answered and 46 are not (seed 1), 23
       and 41 (seed 2), and every answered Read's response ends 8 to 10 cycles before ``DONE``
       is read, so the Modify waits for it. Change 1 leaves read jobs as they were.
     - rhold_read_job_race, passes at seeds 1 and 2
   * - 7
     - A's host holds AWREADY low behind X's 16 CQEs, and a payload of B to A's QP P stops the
       receive drain with the completion of X's 17th Write behind it. Software moves X into RST
       while a responder error hits QP E, then, with the CQEs of QP Y waiting, makes four
       Creates and moves X from RST to RST while a responder error hits QP E2. X, Y and the new
       QPs then run 40 Writes and 4 Sends each, past the end of their 32-entry rings.
     - none
     - No fault in the plan. The report covers every CQE ahead of the reset, of any QP, which
       is at most the 8 of rcz_cq's output queue, and no row reset moves it on while a command
       is parked, because the engine takes no new command meanwhile. The report rises from the
       cycle after rcz_cq's take, and the engine records the fence only after every owner has
       taken the broadcast, so it never reads the report before it rises. On the design in this
       branch E's event comes after the release and a Create waits (row 1), while no CQE of X
       lands in its rings in the 3,000 cycles after either ``DONE`` and the new rings start at
       index 0 with phase bit 1.
     - rhold_cq_reset_fence, fails at seeds 1 and 2 on the design in this branch, and is to
       pass on the changed design
   * - 8
     - The fetch of a receive WQE of B's QP S is held by the host for 30,000 cycles, and A's Send
       to S stalls B's new request ops meanwhile. A Query after a WQE fetch error has moved B's
       QP F to ERR, and a Modify of QP Q from RTS to RTS, run during the hold.
     - none
     - No fault. A broadcast is no request op and passes the stall. The Queries take 22 and 30
       cycles and the Modify 48.
     - rhold_rq_fetch_hold, passes at seeds 1 and 2
   * - 9
     - The builder's and rcz_rresp's own reports, and many QPs owed ACKs at once.
     - none
     - No fault, shown by reading. The builder is offered one broadcast at a time, since the
       engine waits for every owner before the next, so the owed count always belongs to the
       broadcast on offer. The owed descriptors leave the responder's queue in order, so the
       first ones the builder takes after the take are those owed, and a later change moves the
       count on over both. At most the 8 entries of the responder's queue and the 2 of the
       builder's are owed, whatever the number of QPs, and the descriptors built later are of
       other QPs. rcz_rresp's report is unchanged, and a read job reaching it after the change
       is row 6.
     - none, shown by reading

Review of the reset marks
-------------------------

This review covers the reset marks, with only the requirements and the plan. An epoch update made
by a row reset carries a flag and marks every queued request descriptor of its QP, the builder
reports no read error of a marked descriptor's payload nor of the discarded rest of a frame whose
QP had a row reset while it ran, and a release made by a row reset marks the QP's WQE fetches in
flight, which then report no error. Each host read or long wait that carries a generation was
worked through for whether 256 row resets can pass it while it is held. In the runs below the 256
Modifies into RST take 9,000 to 9,400 cycles (about 35 cycles each), so any hold longer than
about 10,000 cycles that no command waits for lets the generation come round. Every run used the
design in this branch, which has the marks. Rows 1 and 2 are faults, row 3 is a fault of the
documents, and rows 4 to 9 are cases that hold. Row 10 is a fault that the mend of rows 1 and 2
left. The responder's receive WQE fetch had no mark when this review was made. It is row 10 of
"Faults found by the top-level tests", was not run again here, and has had its own mark since.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - B's data for A's 4 KiB Read on B's QP Z stops after 2 KiB, and the host holds the rest for
       100,000 cycles. B's ``mac_tx`` is held while the frame runs, A's zero-length Read J on
       B's QP Y arrives behind it, and software moves Z into ERR. Once ``mac_tx`` is released,
       Z's frame aborts for the missing beat and J's response, which needs no host payload,
       leaves. The builder's retirement hold (build_rresp_error_hold) now lasts until the rest
       of Z's payload has been discarded, and rcz_rresp offers no job done meanwhile, so J's
       done report waits behind Z's slot. No command waits for that hold, and Y goes through 256
       Modifies into RST, so its generation comes round to J's. Y is connected again, and A
       sends a 12 KiB Read J2 and an inline Write W3. When the hold ends, the responder takes
       J's done report as one of the new Y, and B sends W3's ACK at cycle 102,075, before J2's
       last response at cycle 102,205 (seed 1). "Acknowledgements" in the interface
       specification lets no ACK leave before a Read response of the QP with a lower PSN. A
       takes the ACK as passing its Read, rewinds and counts a retry (``RETRANSMITS`` 1, B's
       ``DUP_READS`` 1). With 255 Modifies the ACK follows J2's last response.
     - medium
     - Fixed. rcz_rresp keeps a reset mark on every job it holds (the job queue, the tag and
       fence stages and the job slots), set by a row reset of the job's QP in the cycle
       rcz_rresp takes the broadcast. The job queue keeps the QPN and mark of its 8 entries in
       flops, and each of the 32 slots has a mark register. A marked job sends nothing, raises
       no error and retires without a done report, because the row reset has cleared the
       responder's row ("Generations and stale events" in the architecture). No command waits
       for the hold, as before. In the run J retires without a report, and W3's ACK follows
       J2's last response
     - top-level rreset_job_done_generation, passes at seeds 1 and 2. The reset marks phase of
       dv/unit/rresp, which fails without the marks
   * - 2
     - As in row 1, Z's aborted frame holds the retirement. Zero-length Reads of A on B's QPs F
       and G, 16 and 15, then take the other 31 job slots, and A's 64-byte Read J on B's QP Y
       waits behind them for a slot. Y goes through 256 Modifies into RST and is connected again
       with J's PSN, and A's new 64-byte Read J3 at that PSN waits behind J. When the hold ends,
       rcz_rresp runs J as a job of the new Y, and B sends J's old data as the response at J3's
       PSN (cycle 102,569, seed 1). A writes it into J3's buffer and completes J3 with
       ``SUCCESS``, so the buffer holds 64 bytes of another buffer, and J3's own response
       follows as a duplicate. "QP states" in the interface specification says that the queued
       read jobs of a QP that a Modify into RST stops send nothing, and "Ordering" (Destroy and
       QPN reuse) lets no frame of the old QP reach the new one. With 255 Modifies only J3's
       response leaves.
     - high
     - Fixed by the marks of row 1. J is marked in the fence stage, takes a slot when the hold
       ends and sends nothing, so only J3's response leaves
     - top-level rreset_queued_job_generation, passes at seeds 1 and 2, and the reset marks
       phase of dv/unit/rresp
   * - 3
     - "Generations and stale events" in the architecture named only the request payload
       reads, the send WQE fetches and the rest of a cut frame as waits that no command waits
       for, and the receive WQE fetch as the one holder without a mark. rcz_rresp's read jobs
       wait behind the discard of another QP's cut Read response frame, which no command waits
       for either (rows 1 and 2).
     - low
     - Fixed in the wording. The section gives the reset marks of the read jobs in rcz_rresp
       (rows 1 and 2) and in the responder's queue of new read jobs (row 10).
     - document
   * - 4
     - Request payload reads, new and sent again. The first payload burst of A's 4 KiB Write W
       on QP X is held for 3,000 cycles and the second for 40,000 with SLVERR in it, and X goes
       to ERR while W's descriptor waits, so W is dropped as stale once its first beats are in
       (``TX_STALE_DROPS`` 1 before the Modifies) and the rest of its payload is discarded as it
       comes. In a second case W's frame starts and an underrun cuts it at its second burst. In
       a third, the read made to send again the first packet of a three-packet Write at PMTU 256
       after a sequence NAK is held for 40,000 cycles with SLVERR, so the descriptor waits at
       the retransmit head. Each time X goes through 256 Modifies into RST and is connected
       again with W's PSN, and a new Write waits for its ACK when the error returns.
     - none
     - No fault. In every case X stays in RTS, the new Write completes with ``SUCCESS`` and
       ``HOST_RD_ERRS`` counts the error once. A descriptor held whole in a queue is the case
       of rsmall_stale_error_generation.
     - rreset_stale_discard_generation, rreset_cut_discard_generation and
       rreset_retx_error_generation, pass at seeds 1 and 2
   * - 5
     - WQE fetches, first reads and reads made again after a release or a give-back.
     - none
     - No fault, shown by reading and by rsmall_fetch_error_generation. A fetch made again is in
       flight like a first one, and a release marks every fetch of its QP then in flight, so a
       row reset's release marks it whatever marks it had. Its wake reports no error, and the
       row reset has cleared the row's read error record and cancelled the QP's slots, so
       nothing of it reaches the new QP.
     - none, shown by reading
   * - 6
     - Payload reads of the read-response engine and its replay after an underrun.
     - none
     - No fault. A command's row reset waits until every response frame handed out before it
       has been reported, of any QP, so a payload read of a handed-out frame cannot outlast the
       first Modify, which is why the setup of errq_generation_wrap fails. A frame cut before
       the reset or running at it leaves its discard waiting, and the later row resets disarm
       it (rsmall_response_error_generation). A replay sends nothing of a stopped QP, and its
       frames are handed out and waited for like the others. The jobs themselves are rows 1
       and 2.
     - none, shown by reading
   * - 7
     - CQE and payload writes in flight, and completions waiting for their tags.
     - none
     - No fault, shown by reading. A Modify into RST records its write fence once the drain has
       passed its flush tag and rcz_cq's report has fallen, and completes only when every write
       queued by then has its response, so a payload write of the old QP, a CQE ahead of the
       reset and the errors they raise come before the first ``DONE``. A completion at rcz_cq's
       intake waits for a tag that the drain passes before that ``DONE``, or for room that only
       host writes give, and then the fence of the first Modify waits as well. It reaches the
       slice after one row reset and is stale.
     - none, shown by reading
   * - 8
     - Error events, the command engine's pending table and the tracker's host error queue.
     - none
     - No fault found. A row reset discards what waits in its QP's row of the pending table. The
       tracker takes its host error queue ahead of every other op, the write DMA's errors come
       from write responses that the fence waits for, a fetch error acts through the row's
       record, which the reset clears, and the command engine takes rcz_rresp's error queue
       within a few cycles. A job slot's mark of a read error waits for retirement, so behind
       the hold of row 1, but only a frame ahead of the frame that raises the hold can set it,
       and no case was found in which that slot is still unretired when the hold rises. The
       reset mark of row 1 drops such an error.
     - none, shown by reading
   * - 9
     - A row reset and a new descriptor or fetch in the same cycle, and row resets in a row.
       Eight QPs of A send Writes of up to 4 KiB both ways, and the fetch of one WQE of one of
       them returns SLVERR, while A's idle QP X goes through 128 Modifies from RST to RST.
     - none
     - No fault. A reset mark comes only from a row reset, which leaves its QP in RST, and the
       QP sends nothing until three more commands have passed the scheduler, so every
       descriptor or fetch of the QP queued at the mark is older than the reset. A descriptor
       built in the cycle of the move belongs to the visit it aborts ("Rewinds and the send
       epoch"), and items of other QPs are told apart by QPN. In the run every Write of the
       other QPs completes with no retransmission and the failed fetch's WQE with ``HOST_ERR``.
     - rreset_neighbour_resets, passes at seeds 1 and 2
   * - 10
     - As in row 2, with ten more zero-length Reads of A on B's QP F3 behind the fillers, so
       that rcz_rresp's job queue and its tag and fence stages are full as well, and A's
       64-byte Read J on Y waits in the responder's queue of new read jobs. A moves F3 into
       ERR, Y goes through 256 Modifies into RST and is connected again with J's PSN, and A's
       new 64-byte Read J3 queues behind J. When the hold ends, J enters rcz_rresp with no
       reset mark and with the generation of the new Y, and B sends J's old data as the
       response at J3's PSN (cycle 102,801, seed 1). A writes it into J3's buffer and completes
       J3 with ``SUCCESS``, 64 bytes wrong. With 255 Modifies only J3's response leaves.
     - high
     - Fixed. The responder's queue of new read jobs keeps a reset mark and the QPN of each of
       its 8 entries in flops. The mark is set on every job of the QP in the queue or pushed
       into it from the first cycle the row reset is offered to the responder until its op has
       passed the modify stage, and goes to rcz_rresp with the job, which sends nothing for it
       and retires it without a done report ("Generations and stale events" in the
       architecture). The responder's other queues were checked and need no mark, for the
       reasons given there. In the run only J3's response leaves, with J3's data
     - top-level rreset_responder_job_generation, passes at seeds 1 and 2. The job generation
       phase of dv/unit/resp and the intake marks phase of dv/unit/rresp, which fail without
       the marks

Review of the give-back fixes and the reset marks of the responder and rcz_rresp
--------------------------------------------------------------------------------

This review covers the fixes of the second give-back (the 10-bit mark and the pop that goes
first after 16 cycles, the pop of a head that waits alone, the tracker's heard flag, the request
register and the hand-over list) and the reset marks of the responder's receive WQE fetch and
of every job that rcz_rresp holds, with only the requirements and the plan. Every run used the
design in this branch, which has all of these changes. Row 1 is a fault, row 2 is a fault of the
documents, and rows 3 to 7 are cases that hold.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QP X at PMTU 256, with its ACK timeout off, posts a 16 KiB Read, whose 64 PSNs fill the
       window, and a Write behind it, while 24 busy QPs keep other QPs waiting for slots. B's
       host returns one read beat every 1,000 cycles, so B answers the Read in sequence, one
       response about every 5,000 cycles. A try of the second give-back comes 769 to 1,024
       cycles after the mark is stamped, and each try clears the heard flag, so every gap
       between two responses holds a try that finds the flag clear and is taken. The first
       response after it finds the Read given back and rewinds to it, the rest of B's job is
       dropped while the rewind is under way, and B serves the re-sent Read only after that
       job. Before its first response comes, X is given back again, so each copy of the Read is
       lost the same way. In 808,000 cycles X sends 4 Read Requests and receives 161 responses
       and completes nothing (seed 1). With one response about every 1,250 cycles it sends 4
       and receives 185 in 232,000 cycles. With one about every 1,030 cycles the flag holds,
       and X completes after one Read Request. "WQE pool" in the interface specification calls
       such a peer "still answering", and "Ordering" has every posted WQE complete once. With
       the ACK timeout on, the rewinds of a give-back count no retry, so the loop does not end
       either.
     - high
     - Fixed. The WQE started event carries each WQE's local address, and the tracker keeps
       every outstanding Read's address in its Read address table, so a Read's responses need
       no pool slot. A give-back then takes every slot of a QP whatever its Reads, a response
       that arrives after it lands at the tracker's copy with no drop and no rewind of its own,
       and a slow peer's Read completes however many give-backs fall between its responses
       ("WQE pool" and "Retransmission tracker" in the architecture). The heard flag, the
       answer that releases nothing and the given-back Read's rewind are gone, and so is the
       pool's slot address table.
     - top-level give_back_slow_peer at seed 1, which failed before the heard flag and the
       interim rule. give_back_read_return and give_back_mark_wrap at seeds 1 and 2, which
       failed under the interim rule. dv/unit/retx_give_back_read and the dv/unit/retx
       scenario give_back_read_taken, which fail on the tracker with the interim rule
   * - 2
     - "WQE pool" in the architecture said that the give-back list holds fewer than 4,096 QPs.
       A QP stays on the list when progress wakes it and can then wait on the slot-wait list
       itself, so with NUM_QP at 4,096 every QP can be listed while pops run.
     - low
     - Fixed in the wording. The list holds at most NUM_QP QPs, which still gives two pops of
       one QP at most 131,072 cycles (512 ticks) apart, half the mark's range.
     - document
   * - 3
     - Three QPs of A with 8,192 Writes each posted in SQD move into ERR and fill the scheduler's
       job queue with their hand-overs, and A's write responses are held. QPs V and W, each with
       64 Writes posted in SQD, move into ERR by error events, so their hand-overs wait on the
       hand-over list. After the release V is moved into RST, connected again and given 64 new
       Writes in SQD, and W gets a Modify from ERR to ERR, both while the list still holds them.
     - none
     - No fault. The entry of V that the list still holds after the row reset hands nothing of
       the new V to the tracker, and V's new Writes succeed once it returns to RTS. W's Writes
       each complete once with ``WR_FLUSH_ERR``.
     - top-level handover_list_reset, passes at seeds 1 and 2
   * - 4
     - A peer that dies right after the heard flag made the tracker decline a request, and the
       decline's answer meeting progress of the same QP.
     - none
     - No fault, shown by reading. The declined request clears the flag, the answer stamps the
       mark again, and the next try 769 to 1,024 cycles later finds the flag clear and is
       taken, which row 1 shows on the wire. An answer that comes after progress stamps a mark
       no older than that progress, so a second give-back still needs 769 cycles without it.
       The flag and the answer are gone since the fix of row 1, so the case no longer arises.
     - none, shown by reading
   * - 5
     - Every QP of NUM_QP stopped at a limit at once, and pops held back by slot wakes for long
       stretches.
     - none
     - No fault, shown by reading. While every QP is stopped, none waits for slots and nothing
       is popped. A pop that slot wakes hold back goes first after 16 more cycles, so the list
       turns within 32 cycles times NUM_QP while the walk unit has room. A pop that finds the
       request register taken lists its QP again, so a request that waits for the tracker's
       start port stops only the other second give-backs. A pause of the pops past 1,024 ticks
       makes a mark read young once and delays the second give-back by up to 4 ticks.
     - none, shown by reading
   * - 6
     - A receive WQE read and a read job of rcz_rresp whose QP is reset once, twice and 256
       times, and is created again with a new receive WQE at the same index in the cycle in
       which the old read returns.
     - none
     - No fault in these marks, shown by reading. One or two row resets make the read or job
       stale by generation, and 256 leave its mark set. The new QP's doorbell cannot come
       before its Modify out of RST, so the command it queues enters after the reset's op and
       is not marked, and the old read's op is dropped in the modify stage without touching
       the receive WQE cache, which the row reset has cleared. The job that waits in the
       responder's queue of new read jobs is row 10 of "Review of the reset marks", still
       open.
     - rsmall_recv_fetch_error_generation, rreset_job_done_generation and
       rreset_queued_job_generation (not run again), and none for the same cycle
   * - 7
     - The throughput figures with the urgent pop and the pop of a head that waits alone.
     - none
     - No fault, shown by reading. Pops run only while a QP waits for slots and the list holds
       a QP, and they take at most one SQ slice op in 16 cycles. No figure's test stops a QP at
       a limit while another waits, so the figures do not change. The performance tests were
       not run again.
     - none, shown by reading

Review of the re-read error, the responder's job mark and the tracker's Read addresses
--------------------------------------------------------------------------------------

This review covers three changes, with only the requirements and the plan: the fail event by
which the tracker fails a started WQE whose read made to send it again failed, the reset mark of
the responder's queue of new read jobs, and the table in which the tracker keeps the local
address of each started Read, so that the second give-back takes every slot of a QP whatever its
Reads. The cases were worked from the documents first and then run. Rows 1 and 2 are faults of
the WQE read error rules, rows 3 and 4 are cases that hold, and rows 5 to 9 cover the Read
address table, where no fault was found. The last rows were run on the design with the table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QP A at PMTU 256 with max_rd_atomic 1 posts Read 0 and Read 1 of 256 bytes, and the
       first read of 1 returns SLVERR. Read 0 starts, and the Read limit keeps 1 from starting
       until 0's response has arrived. The segmenter meets the read error of 1 as soon as it
       reaches 1, ahead of the ring, LSN, Read and window limits, and ends the QP, so 0
       completes with ``WR_FLUSH_ERR`` 180 cycles after the doorbell although B answers it
       (seed 1). "Host errors" in the interface specification has the error take effect when 1
       would start, which gives 0 ``SUCCESS`` and 1 ``HOST_ERR``. A Read 1 longer than
       2\ :sup:`31` bytes does the same with ``LOC_LEN_ERR``, where "Send queue WQE" checks a
       WQE when it starts. "WQE pool" in the architecture says that the segmenter ends the QP
       when it reaches a marked slot, which is the design's rule and not the specification's.
       The in-flight WQEs that flushed in row 4 of "Review of the WQE pool give-back" are the
       same rule at the ring limit.
     - medium
     - Fixed. The segmenter judges a new WQE's read error and local error only where it would
       start the WQE, after the SQD, ring, LSN, Read and window checks, as "Segmenter" in the
       architecture now states. The Read limit is not applied at max_rd_atomic 0, so a Read on
       such a QP still fails with ``LOC_QP_OP_ERR`` instead of waiting at the limit.
     - top-level rthree_read_limit_error and rthree_read_limit_local, pass at seeds 1 and 2
   * - 2
     - QP A at PMTU 256 with timeout code 1 and max_rd_atomic 1 posts Write 0, Write 1 (4
       packets) and Reads 2 and 3. The link drops the first copy of 1 and 2, so 3 waits fetched
       behind the Read limit. The first timeout reads 1 to 3 again in one burst, which returns
       SLVERR on 1 and on 3 and is held past the second timeout, which gives the slots back. The
       record keeps only 3, the first unstarted WQE in error, so the clean read after it sends 1
       again, and with row 1 the segmenter ends the QP at 3 at once. 1 and 2 complete with
       ``WR_FLUSH_ERR`` and 3 with ``HOST_ERR``, where "Host errors" fails 1 with ``HOST_ERR``
       and flushes 2 and 3. This is the known issue of one record per QP, which had no test.
     - low
     - Fixed by the two fetch error records of each QP ("WQE pool" in the architecture). 1 is
       kept in the record of started WQEs and 3 in the other, so the re-send fails 1 with
       ``HOST_ERR`` and 2 and 3 flush.
     - top-level rthree_reread_two_errors, passes at seeds 1 and 2
   * - 3
     - The fail event of a started WQE meets a release of a newer bind epoch, the entry into RNR
       wait, a change into ERR, or an ACK that completes the WQE, and a rewind aborts the visit
       that sent it.
     - none
     - No fault, shown by reading. The tracker takes a fail event of any bind epoch and fails
       the live ring entry of its WQE unless the QP has failed or left RTS and SQD. The
       scheduler holds the QP by the error recorded at the write-back, which progress past the
       WQE or the change into ERR ends. A fail sent by a visit that a rewind aborted records
       nothing, so the re-send reaches the WQE again, and its second fail finds the QP failed.
       No event of a row reset's generation matches the old record.
     - reread_error_release, not run again, and none for the races
   * - 4
     - B's QP Y has A's 64-byte Read J waiting behind the held discard of another QP's cut Read
       response frame, either for a job slot of rcz_rresp or, with rcz_rresp's job queue full,
       in the responder's queue of new read jobs. Software moves Y into ERR with one Modify,
       which makes no row reset, so neither reset mark is set, and J enters rcz_rresp about
       100,000 cycles after ``DONE``.
     - none
     - No fault. rcz_rresp judges every job at its fence stage against its own view of the QP,
       the generation and whether a command has stopped it, so J sends nothing, and no frame of
       Y leaves after ``DONE``. The marks are needed only once the generation comes round. A
       row reset is offered to every owner in one cycle and rcz_rresp takes it in that cycle,
       so the responder's marks from the offer on leave no gap, also when the responder takes
       the broadcast later.
     - top-level rthree_job_modify_err and rthree_queued_job_modify_err, pass at seeds 1 and
       2. With rcz_rresp's view left live in ERR, the reference model reports J's response
       after ``DONE``
   * - 5
     - QP X of A at PMTU 256 with max_rd_atomic 4 starts Reads R0 to R3 of 2 KiB and stops at its
       Read limit with R4 fetched, while 24 busy QPs keep other QPs waiting for slots. The link
       holds every frame from B to X for 8,000 cycles, so X gives back every slot, its started
       Reads included, and the busy QPs fill those slots before B's responses arrive.
     - none
     - No fault. The responses are written from the tracker's table whether the entries are
       bound or not, every Read completes with its data, and R4 is read again from the host SQ,
       which shows the give-back. Before the table the tracker declined the request and R4 was
       read once.
     - top-level rthree_give_back_read_held, passes at seeds 1 and 2, and failed at its
       give-back check on the design before the table
   * - 6
     - As in row 5, with X's Read Requests held instead, so B serves them after the give-back,
       and the link drops R0's second response once. The third response finds the gap and
       rewinds into R0, whose entry the give-back unbound.
     - none
     - No fault. The rewind releases and R0 is read again and requested again from its second
       packet. One retry is counted and every Read completes once with its data.
     - top-level rthree_give_back_read_gap, passes at seeds 1 and 2
   * - 7
     - As in row 5, with X's ACK timeout on (code 3) and the hold past it, so the timeout
       rewinds into R0 after the give-back, X sends R0 to R3 again and rebinds them, and B serves
       both copies of each Read. Also a Modify of X into ERR after the give-back, with B's
       responses let through after ``DONE``, then X reset, connected again and given five new
       Reads.
     - none
     - No fault. After the timeout the first copies complete the Reads, the second copies are
       dropped as duplicates, and R4, appended after the rebinds, lands in its own buffer. After
       the Modify the late responses are dropped and no byte of X's buffers is written after
       its flush CQEs. The row reset restarts both Read ordinals, and the new Reads complete
       with their data.
     - top-level rthree_give_back_read_timeout and rthree_give_back_read_modify, pass at seeds
       1 and 2
   * - 8
     - Read numbering and the table's depth. Rebind, fail, flush and give-back events carry WQE
       entries of Reads, and the Read limit alone keeps a QP within the min(16, WQE_INFLIGHT)
       entries. Four connections with max_rd_atomic 16 and timeout code 2 carry 200 random WQEs
       from A, seven in ten of them Reads of up to two packets, under link drops, duplicates,
       delays and corruption, at WQE_INFLIGHT 16 and 64.
     - none
     - No fault. Only a start event of new WQEs appends entries and numbers their Reads, and
       the bound checker asserts that the table holds every outstanding Read. Every completion
       and every byte of host memory match the reference model.
     - top-level rthree_read_table_stress, passes at seeds 1 and 2 and at WQE_INFLIGHT 64
   * - 9
     - A give-back that meets a Read response of the same QP, a rewind decided just before a
       give-back request is taken, and the 4-bit bind epoch with give-backs now taken while
       a peer answers.
     - none
     - No fault, shown by reading. The release goes through the rewind queue behind the rewind,
       and whichever of the release and the response's progress the scheduler takes first,
       the QP either gives back and fetches again or keeps its slots with unbound entries,
       and no response needs a slot. A give-back request still waits only behind the starts
       in the flush unit's register and is sent only for a QP outside the segmenter, so no
       release passes a waiting start. The response that used to start a rewind after a
       give-back is gone, which removes a release rather than adding one.
     - none, shown by reading

Review of the idle give-back and of broadcasts that pass waiting starts
-----------------------------------------------------------------------

This review covers two changes, with only the requirements and the plan. The first widens the
give-back list to QPs that are idle with started WQEs outstanding and to QPs at their LSN limit,
and lets wakes clear the given-back flag. Its RTL was not written yet, so its rows were worked
through the text and its test was run on the design before the change, where such a QP is never
given back. The second lets the scheduler take a context broadcast while a started event,
give-back request or hand-over group of the QP waits for the tracker's start port. Its rows were
run on the design with the change. Row 1 is a fault of the design, rows 2 and 3 are faults of
the text, and rows 4 to 9 are cases that hold. Every test below holds A's write responses until
the CQEs of six filler QPs fill the tracker's outputs, after every filler start has reached
the tracker, so that only the starts of QP X wait at the port.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - X, with no WQE in the tracker's ring, starts two Writes once the tracker has stalled.
       Their requests leave and the link holds the ACKs, while their started event waits for
       the start port. Software moves X into SQD. The scheduler takes the broadcast at once, and
       the tracker takes it ahead of every op, finds X's ring empty and reports X drained, so
       ``SQ_DRAINED`` of X is read 42 cycles after the Modify (seeds 1 and 2), while both Writes
       are incomplete. "QP states" in the interface specification raises it only once no
       started WQE is incomplete. Software that then changes the QP's path or timeout with SQD
       to SQD, which ``SQ_DRAINED`` allows, does so under WQEs in flight. On the design before
       the change the Modify into SQD itself waited for the write responses.
     - medium
     - Fixed. The scheduler reports the QP's started end as it takes a change into SQD, the
       tracker takes the change only with it, and reports the SQ drained once its ring is empty
       and holds every WQE up to that end ("WQE pool" in the architecture)
     - top-level rfour_sqd_start_drained, seeds 1 and 2, and unit retx scenario
       sqd_start_waits
   * - 2
     - The idle give-back sets the given-back flag, with which slot wakes fetch nothing, and
       "WQE pool" in the architecture now lets wakes and rewinds clear it. A slot wake is a
       wake, so the first slot wake after the second give-back clears the flag and the next
       one reads a batch for a QP that still waits for its peer, as in row 4 of "Review of the
       give-back of started WQEs". Each QP then holds a batch again after every give-back, and
       16 such QPs fill the pool.
     - low
     - Open. The text should name the wakes that clear the flag (a doorbell, progress that
       lifts a limit, a return to RTS) and exclude slot wakes
     - document
   * - 3
     - X stops at its ring with 8 WQEs not started, its peer silent and its ACK timeout off,
       and software moves it into SQD while busy QPs keep others waiting for slots. In SQD with
       no packet left X waits for its peer, so both give-backs take its slots and set its flag.
       The peer then answers. Progress in SQD lifts no limit and wakes nothing, and progress
       no longer clears the flag. Software moves X back to RTS after ``SQ_DRAINED``, which the
       text does not count as a wake, and the interface specification lets only a response, a
       rewind or a doorbell end the wait, so X reads none of the 8 WQEs and they never
       complete. "QP states" has them wait only for the return to RTS.
     - medium
     - Open. The return to RTS must clear the given-back flag and the mark, and "WQE pool" in
       the interface specification should say so
     - top-level rfour_sqd_give_back_rts, passes at seeds 1 and 2 on the design before the
       change, where X in SQD is not given back and its 8 WQEs are read again after the return
       to RTS. It must keep passing once the change is built
   * - 4
     - X has four Writes in the tracker's ring, its peer in ERR, and eight more started while
       their events wait for the start port, with 16 posted behind them. Software moves X into
       ERR, and the write responses are released 1,000 cycles later, so the tracker's flush,
       the waiting starts and the hand-over meet.
     - none
     - No fault. All 28 complete once with ``WR_FLUSH_ERR`` in SSN order, the waiting starts
       after the ring and before the hand-over
     - top-level rfour_err_start_ring, passes at seeds 1 and 2
   * - 5
     - As row 4, with a Modify of X into RST, then X and its peer connected again and given 8
       new Writes. A start that moves from the group register to the output register between
       the scheduler's and the tracker's take of the row reset is neither dropped nor marked.
     - none
     - No fault. The waiting events are stale, and the 8 Writes complete within 256 cycles. An
       unmarked start carries the old generation, which the tracker compares for every start,
       and the next row reset finds it at the port and marks it, so the 8-bit generation cannot
       come round under it. The row reset restarts the bind epoch, and a stale start binds
       nothing
     - top-level rfour_rst_start_rts, passes at seeds 1 and 2. The transit case is shown by
       reading
   * - 6
     - An idle QP's give-back request meets a doorbell that gives it new WQEs, its ACK timeout,
       a sequence NAK, or a Modify into SQD, ERR or RST.
     - none
     - No fault. The doorbell's WQEs start behind the request's register only if the visit ends
       first, and their start leaves ahead of the request, so a taken request unbinds them and
       a release that finds the QP woken only moves the bind epoch. A release that finds it idle
       again takes its new WQEs' slots, which costs a read again only on a rewind. A timeout or
       NAK release moves the bind epoch, so the request is declined, and the rewind clears the
       flag. ERR and RST release every slot, and the row reset clears the flag and the mark
     - none, shown by reading
   * - 7
     - A QP at its LSN limit is given back, and credits arrive after the request, in an ACK
       that completes WQEs or in a ghost ACK.
     - none
     - No fault. Progress with a new LSN lifts the limit and wakes the QP, which clears the flag,
       and a later release finds it woken or takes its slots while its entries stay unbound
     - none, shown by reading
   * - 8
     - The one-QP figure, and the bound of the list now that a QP is listed at nearly every
       visit that leaves it idle.
     - none
     - No fault. Only another QP's wait for slots makes a pop give back, so a QP alone keeps
       its 240 slots. The list still holds each QP once, and pops still take at most one SQ
       slice op in 16 cycles
     - none, shown by reading
   * - 9
     - "WQE pool" in the architecture defines an idle QP that waits for its peer without
       requiring an incomplete started WQE, where the interface specification requires one.
     - low
     - Open. Harmless, because the pop finds no chain before the started end to give back, but
       the two texts should agree
     - document
