Rochlitz-RDMA verification plan
===============================

Rochlitz-RDMA is verified against one transaction-level reference model. The model and the tests
are written from the Rochlitz-RDMA interface specification and the two reference articles, without
reference to the RTL. Expected values come from that model or from an independent implementation
(scapy for frames, ICRC and checksums, a serial model for the context slice, a reference model in
each unit testbench), never from the design. Where the model and the RTL disagree, the
specification decides which one is fixed.

Simulation runs on the simulator with assertions on. The testbenches are plain SystemVerilog so
that Verilator can build them for coverage. Formal proofs run in SymbiYosys at PSN_W 5 and 4
QPs (8 QPs for one slice proof), and the protocol is model-checked in Murphi.

In the tables below, "exists" means the item is in the repository, "passes" means it ran to a
pass under make test on every seed it lists, "in progress" means it is written but has no result
against the engine yet, and "planned" means it is not written yet. Nothing marked in progress or
planned has been run to a result. Measured results go in the
README.

Status
------

The table says what has been run and what has not.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Check
     - State
   * - unit testbenches
     - 15 exist under dv/unit, the 15th checking the PSN functions with the PSN proof's
       properties as concurrent assertions. make test runs each at its seeds and parameter
       sets, and make ci runs make test. All 13 RTL unit testbenches are listed for make
       mutants.
   * - bound checkers
     - 15 exist in rtl/check, one per unit and wrapper that has a testbench or sits in one, and
       a second one for the tracker's completion order. Each unit testbench binds the checkers
       of everything it contains.
   * - proofs
     - All six required properties exist in formal/, with cover searches. make formal runs them
       as part of make ci. Five are unbounded and the completion proof is bounded.
   * - protocol models
     - Both Murphi models exist in model/. make model runs them outside CI, and their results
       are recorded in the README of model/.
   * - mutants
     - The table exists with 30 active rows, and make ci runs make mutants.
   * - top-level testbench
     - The reference model, the models of the host, link and MAC, and the tests listed below
       exist. make test runs every test of dv/top/top.mk at its seeds, and six of them at
       the parameter ends. The runs that fail today are listed by test and seed in the
       Makefile and in the README's known issues.
   * - coverage
     - make coverage exists and builds the top-level parameter ends. Its full run passes, with
       98.5% of lines, 97.2% of branches and every cover point hit, and the README names the
       files under 90% in one measure. make ci runs it.
   * - synthesis and layout
     - make synth synthesizes the whole default build at the slow corner with the RAM macros and
       times it against syn/rcz_top.sdc. make pnr lays out each unit alone against
       syn/rcz_unit.sdc, checks the routed layouts at the slow and fast corners and proves each
       routed netlist equal to its RTL, and every unit passes. The README gives the sizes and
       figures.
   * - gate-level checks
     - make gate runs one top-level test and the reset check on the synthesized netlist, and
       both pass. No routed netlist has been simulated.

Reference model
---------------

The reference model is dv/top/rcz_tb_ref.sv. It models two connected engines from the register
writes, the posted work and the frames each engine sends and receives.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Part
     - Predicts
     - Status
   * - QP state machine and commands
     - state after each command, refused doorbells, the events software must see
     - exists, used by every top-level test
   * - requester
     - send completions (order, status, byte count, no Send or Write succeeding before a
       response covering its last PSN has reached the engine), flush completions in SSN order,
       SUCCESS for a Read whose last response arrived before an error NAK and for every WQE
       that the error NAK acknowledges
     - exists, used by every top-level test
   * - responder
     - receive completions, remote access and invalid request outcomes, RNR behaviour
     - exists, used by every top-level test
   * - wire
     - headers and payload of every request, Read response and acknowledgement sent, aborted
       frames, rewinds seen on the wire, no error NAK before a read job that has started has
       sent its last response and sent again whole each response aborted for a missing beat (a
       response cut by a host read error counts as sent), no Read response, NAK or ACK at or
       past the NAK's PSN from a QP after its error NAK, and no frame of a QP, aborted or whole,
       ending after its Modify into ERR or RST has completed
     - exists, used by every top-level test
   * - receive classification
     - the fate of every received frame, exception frames with their reason codes
     - exists, used by every top-level test
   * - memory
     - final host memory contents after Writes, Reads and Sends, and the ranges that no write
       may touch after a CQE or a completed reset
     - exists, used by every top-level test
   * - counters
     - the counters that a test's traffic and faults determine
     - exists, used by every top-level test

The model predicts outcomes, not cycle timing. Where the specification leaves an order free (for
example between completions of different QPs), the model compares per QP.

A QP that gives back its slots keeps its outstanding Reads, and their responses are written to
the host as usual ("WQE pool" in the interface specification), so the model allows no rewind
for a give-back.

The wire does not show why a frame was aborted, so the host memory model reports every read
beat that returns an error to the model. The model takes an aborted Read response frame as cut
by a read error when an error beat in the frame's data returned before the frame ended, from a
read made after the previous frame of that PSN ended. An error in the discarded rest of a frame
cut for a missing beat returns after that frame, so that frame stays owed.

Unit testbenches
----------------

Only the hardest units get a testbench of their own. Each folder under dv/unit holds a tb.f and a
top module ``tb``, and an optional test.mk gives its seeds, parameter sets and generator step. A
run starts the unit's flops from random values. Every testbench prints its progress and ends with
a PASS or FAIL line, and a run passes only on exit status 0 with PASS and without FAIL in its
output.

.. list-table::
   :header-rows: 1
   :widths: 14 36 32 18

   * - Unit
     - Stimulus
     - Checked against
     - Runs
   * - rcz_qpc_slice (dv/unit/qpc_slice)
     - random ops, same-QP bursts, bank conflicts, small QP sets, the slice model's counterexample
       sequences, reset in mid-traffic
     - serial read-modify-write model in the testbench
     - NUM_QP 64, 1,024 and 4,096, a one-entry write-back buffer
   * - rcz_fifo (dv/unit/fifo)
     - flop and RAM builds at a power-of-two and an odd depth, fill, drain, streaming, random
       rates, reset in mid-traffic
     - queue model in the testbench
     - one seed
   * - rcz_icrc, rcz_ipv4_csum (dv/unit/icrc)
     - RoCEv2 frames of every length up to 66 beats, frames with one bit flipped, idle noise,
       reset in mid-frame and a frame in the first cycle after it
     - ICRC and IPv4 checksum computed by scapy
     - one seed
   * - rcz_dma_rd (dv/unit/dma_rd)
     - five clients at random, random latency, ID reordering, error responses, consumer stalls,
       reset under traffic, two-burst WQE reads, a payload read whose second burst waits for
       buffer space, a second payload client taking beats beside a running frame, aligned and
       unaligned 4 KiB runs
     - memory contents and error map as functions of the address, per-client order, burst
       rules and attributes, ROB accounting, ready-beat counts, payload rate
     - three seeds
   * - rcz_tx_build (dv/unit/tx_build)
     - descriptors of every queue and opcode, queue order, underruns, stale epochs, read errors,
       read errors on discarded and stale payload, random traffic with backpressure,
       reset, a new packet passing re-sent ones of another QP, a command's change into ERR while
       a frame of the QP is on the MAC port and while ACKs of the QP wait behind a stalled MAC,
       an error event's change, which raises no report, a new request and a retransmit held for
       their payload while 16 epoch updates bring their QPs' epochs round, requests that the
       scheduler marked stale, and requests and frames cut by an underrun whose QP has a row
       reset while they wait, every one with error beats in its payload
     - frames predicted with scapy by the testbench's model and checked in the capture, latency,
       frame rates, queue order, abort reports with the PSN and the underrun mark, no read
       error report after a row reset
     - one seed
   * - rcz_rx (dv/unit/rx)
     - scapy frames of every classification, minimum frames, drain rate, stalled write queue,
       largest and back-to-back exception frames, full buffer, reset
     - expected fate of each frame from the testbench's model, header fields, dispositions,
       drain writes, exception frames, counters, latency
     - NUM_QP 64 and 1,024, two seeds
   * - rcz_resp (dv/unit/resp)
     - requests with duplicates, gaps, empty RQ, bad rkeys and lengths, each error, RQ fetch returns
       at 17 offsets around a Send, WQE read errors, stale events, a receive WQE read held across
       256 row resets with and without a read error, read jobs held in the queue for rcz_rresp
       across 256 row resets, a row reset of a QP whose jobs leave that queue or whose Read is in
       the pipeline, a command's change into ERR 0 to 23 cycles after a request that draws an error
       NAK, an error NAK held behind a Read job across an error event's change into ERR, a Write ACK
       and an error NAK held behind a Read job while changes into ERR reach the builder, changes
       into ERR and RST while the builder takes no response and ACKs of five QPs wait, a change into
       ERR while a model of the completion writer holds completions and Sends to other QPs wait,
       receive WQEs flushed 40,000 frames after the change and again once the tags have wrapped,
       receive completions held by that model while 65,536 frames pass one per cycle, responses held
       at the builder while as many frames pass and a stalled Send takes the number of the oldest
       queued one, rates
     - responder model in the testbench (PSN class, NAK once per gap, ACK state judged by arrival
       numbers, MSN and credits, read jobs and their reset marks, completions, dispositions,
       counters, the hold of each change and the responses owed to the builder after it). Each
       directed error case is also held to the specification's AETH syndrome byte, error cause
       and receive completion codes, written as literals
     - NUM_QP 64, 1,024 and 4,096, 8 banks, six seeds
   * - rcz_retx (dv/unit/retx)
     - a peer and link model with loss and delay, mid-message NAK, RNR waits, lost ACK and Read
       response, error NAK, ghost ACKs, flush with a full ring, row reset, retry exhaustion,
       SQD, SQD taken while the QP's started event waits at the start port, full-rate ACKs,
       reset in mid-traffic, stale starts and rebinds around releases,
       timer bounds against a completion drain, request payload read errors, an 8-entry SQ
       through three passes, a change into ERR while a model of the completion writer holds
       completions and ACKs of other QPs wait, Read responses and an ACK timer deadline while
       such a flush waits, a change from ERR to ERR during a long hand-over, changes into ERR
       and SQD taken within 100 cycles while that model holds completions and the outputs are
       full, a hand-over run once the tags have wrapped, completions held by that model while
       65,534 frames pass one per cycle, give-back requests taken before and in the middle of
       a Read, the responses of a Read stamped before such a release, random give-back requests
       beside traffic with and without loss, responses of Reads with no slot bound after a
       timeout, an RNR wait or a stale start or rebind, landing at the address of the start.
       With ``+scenario=give_back`` (dv/unit/retx_give_back_read) it runs only give-back
       requests of the current and an older bind epoch and in RNR wait, taken while a Read is
       outstanding, Read responses for given-back Reads with and without a rewind under way,
       and a request taken between two late responses of a Read's first copy
     - go-back-N model of the ring, window, counters and timers
     - NUM_QP 64, 1,024 and 4,096, WQE_INFLIGHT 4, 16 and 64, three seeds
   * - rcz_sq_sched (dv/unit/sq_sched)
     - doorbells on 1 to 256 QPs, every limit, credits, drops with RNR waits and timeouts, SQD,
       ERR flush and slot release in ERR, bad WQEs and host read errors, refused doorbells and
       RTS after them, a doorbell in mid-visit, stale rewinds, starts and rebinds of an old bind
       epoch, a releasing rewind that progress overtook, also after a late ACK completed its
       WQE, a timeout rewind overtaken by an RNR entry, row reset, reset in mid-traffic, the lag
       of a WQE started event behind the WQE's first packet and the local address it carries, 60 QPs sending one packet per visit
       behind a full visit FIFO, read errors on WQEs read again after a timeout with SQD during
       that read, two QPs stopped for silent peers at the ring, window or Read limit beside a
       QP that needs slots, enough such QPs to fill the pool beside as many QPs that need slots,
       also QPs idle with every WQE started or stopped at the LSN limit
       (+phase=give_back_all in dv/unit/sq_give_back_all), idle silent QPs that then all wait
       for slots (+phase=give_back_waiting in dv/unit/sq_give_back_waiting), a give-back list whose head is the only QP waiting for slots,
       and a give-back request beside two hand-overs of 16,384 WQEs while its QP's timer
       releases (+phase=give_back_order in dv/unit/sq_give_back_order), a change into ERR
       while a start or a give-back request waits at a held start port
       (+phase=bcast_hold in dv/unit/sq_review_bcast), a hand-over queued behind another at a
       held start port while its QP is created again 256 times (+phase=flush_queue_wrap in
       dv/unit/sq_review_flush_wrap), new and re-sent
       descriptors held in
       the segmenter's queues while 16 Creates bring their QPs' send epochs round, latency and
       rate phases
     - independent segmentation of each WQE, a tracker and peer model in the testbench, no read
       of the SQ entry of a completed WQE, no QP with fetched work passed over in a round, no
       stopped QP holding more than its started WQEs and a batch once another QP has waited,
       and none holding any slot while others keep waiting, no slot freed while the tracker
       model holds it bound, a started end reported with each change into SQD that the QP's
       started events reach exactly, rate and latency targets
     - NUM_QP 64, 1,024 and 4,096, WQE_INFLIGHT 4, 16 and 64, three seeds
   * - rcz_qpc, rcz_csr (dv/unit/qpc)
     - every register, doorbells, every command and transition, SQD drain, flush wait on the
       drain, the write fence and the reports of the builder and the read-response engine, the
       write fence recorded only once the completion writer's report has fallen, an
       error event taken while a flush waits, a NOP and a Modify that do not wait for those
       reports, Destroy and QPN
       reuse, every refusal followed by a Query,
       error causes, a Modify into ERR behind an error event of the same QP, error events and
       drained notices on every port in every cycle of a held broadcast (two errors of one QP
       with different causes, errors of an older generation, free and out-of-range QPNs), a
       drained notice ahead of an error and behind one, a Modify into RST and a Destroy of QPs
       with an error waiting, Queries beside errors of their QP in ERR on every port, MR
       commands, counters with same-cycle strobes from four sources, events and irq, reset in
       mid-traffic, access in the first cycle after reset
     - register and command model in the testbench, every event taken while the broadcast
       waits, round-robin QPN order of the QPs moved to ERR after it
     - NUM_QP 64, 1,024 and 4,096, two seeds
   * - rcz_dma_wr (dv/unit/dma_wr)
     - payload and CQE writes of random length and alignment, backpressure, error responses,
       reset in mid-traffic
     - byte-level memory model, burst shapes and attributes, status order, error reports, fence
       counters, beat rate
     - three seeds
   * - rcz_cq (dv/unit/cq)
     - both producers with backpressure, failures, stale generations, ring wraps, a frozen
       drain, row resets, a row reset taken at once behind stalled CQEs of its QP and others,
       completions held behind stalled CQEs
       while 65,536 frames pass one per cycle, completions marked aged whose numbers lie among
       the tags still to drain
     - ring model per QP (address, phase bit, CQE fields), drain order by arrival number, the
       CQE report against the CQEs taken before the reset, rate
     - three seeds
   * - rcz_rresp (dv/unit/rresp)
     - random jobs, frozen drain and fence, a command's change into ERR in mid-job, an error
       event's change into ERR in mid-job and in the cycle a job is judged, which stops no job,
       read errors on such a job while another QP's change is taken, a command's change from ERR
       into ERR, row reset, read errors from the builder on four QPs while the error port is held,
       back-to-back one-packet Reads with nothing held, the builder's hold on job retirement
       raised at random, frames cut by an underrun at random (also cuts of frames queued before a
       replay, and with reports far behind), the first response of a four-packet Read cut, a cut
       while a command's stop is reported, every change taken at once, and the stop report held
       while the QP's earlier frames are in the builder or queued in the engine. With
       ``+phase=retire_held`` (dv/unit/rresp_review_retire) it runs only eight jobs with read
       errors, each of which must retire while the error port is held. The reset marks phase
       (alone with ``+phase=reset_marks``) holds the retirement while a QP goes through 256 row
       resets with jobs of it waiting in every holder, two of them with read errors beyond the
       error queue, and then opens the QP again at the same generation. The intake marks phase
       (alone with ``+phase=intake_marks``) offers jobs of two QPs, a third of them with the
       responder's reset mark
     - expected packets of each job, the replay from a cut frame on before any job it covers
       is done, fence order, done order, QP errors, the stop report against the frames
       outstanding, no done report from a job that a row reset of its QP found and no response
       from it once the QP's stop report has fallen, no response, payload read or done report
       from a job that comes in marked, rate
     - three seeds
   * - top-level models (dv/unit/dvinfra)
     - the memory, register, link and stream models of dv/top driven against each other, bad
       bursts, link faults, pcap captures
     - expected counts and contents in the testbench. The capture check must pass a good
       capture and fail a corrupted one
     - two seeds

The parameters are run at both ends of their ranges where a unit has them: NUM_QP at 64 and
4,096 and WQE_INFLIGHT at 4 and 64, as listed. PMTU_MAX is simulated at 256 and 4,096 by the
top-level tests run at the parameter ends.

Top-level testbench
-------------------

The top-level testbench in dv/top connects two engines through a link model and gives each its
own host memory model and register driver. dv/top/top.mk runs each test in its own folder, and
make test runs them all.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Component
     - Job
     - Status
   * - link model
     - drops, duplicates, delays and corrupts frames in each direction at set rates, and marks
       frames bad through tuser
     - exists
   * - host memory model
     - AXI4 slave with random read and write latency, ready backpressure, per-ID interleaving,
       injected error responses, and AWREADY or BVALID held low on command. It holds every AR
       and AW burst to the 64-byte alignment, size, burst type, cache and protection values of
       the host memory port table
     - exists
   * - register driver
     - AXI4-Lite master for commands, doorbells, counter reads and event pops
     - exists
   * - stream source and sink
     - MAC-side frame streams with random valid gaps and ready backpressure
     - exists
   * - pcap writer and check
     - dumps both wire directions into one capture. scapy then recomputes every ICRC and tshark
       must report no malformed packet
     - exists
   * - software model
     - sets up connections, posts work, rings doorbells and reads CQEs and events
     - exists
   * - two-engine top
     - two rcz_top instances, their models, the reference model and the tests below
     - exists

Every test runs on fixed seeds, with backpressure on every port. Reset is applied alone in
mid-traffic, and the first access after reset comes in the first cycle after it ends.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Status
   * - send_write_read_basic
     - single and multi-packet Send, Write and Read on one QP, inline and not
     - passes
   * - many_qps
     - many connections with mixed traffic in both directions
     - passes
   * - psn_wrap
     - Write, Read and Send across the PSN wrap from 0xFFFFFF to 0, in both directions
     - passes
   * - exception_stream
     - frames for firmware and frames the receive rules drop, injected on the wire during
       traffic, and exception drops behind a slow exception port
     - passes
   * - random_traffic
     - random mix, lengths and QPs, backpressure on every port, clean link, six seeds
     - passes
   * - mixed_order
     - Reads and Writes on one QP, responses and ACKs in PSN order, no rewind on a clean link
     - passes
   * - pool_blocked
     - QPs blocked on credits and in SQD beside QPs that keep sending, then released
     - passes
   * - lost_final_ack
     - the peer's ACKs come after the ACK timeout, one CQE per WQE, later Sends not held at LSN
     - passes
   * - reset_mid_traffic
     - Modify to RST and ERR, Destroy and QPN reuse in mid-traffic, nothing of the old QP
       reaches the new one
     - passes at seeds 1 to 6
   * - first_cycle_after_reset
     - accesses on every port in the first cycle after each reset, and one engine reset alone
       in mid-traffic
     - passes
   * - modify_err_16_inflight
     - Modify to ERR with 16 Reads in flight and their payloads held behind host writes, flush
       CQEs in order, no payload write after the first flush CQE or DONE
     - passes
   * - nak_third_of_five
     - the link drops the third packet of a five-packet Write, re-entry at packet 3, one CQE
     - passes
   * - lost_read_response
     - the link drops a Read response, one duplicate Read request, data correct
     - passes
   * - lost_final_ack_timeout
     - the link drops the final ACK, one timeout and a duplicate ACK
     - passes
   * - random_faults
     - random traffic with drops, duplicates, delays and corruption in both directions, four
       seeds
     - passes
   * - retx_rob_full
     - the ROB is full of new-request payload behind a slow MAC when a sequence NAK arrives,
       transmission goes on and the lost packet is re-sent without a timeout
     - passes
   * - slow_host
     - 4 KiB Writes on 8 QPs with host read data at 0.7 beats per cycle, every Write completes
       with success
     - passes
   * - read_stall_abort
     - host read data stops for 800 cycles in the middle of a payload, the frame ends with
       abort, the packet is re-sent and the Write lands
     - passes
   * - retx_follower
     - QP A is rewound and the re-read of its first re-sent payload is 400 cycles late, QP B's
       new Write is rung after the NAK and must leave with its own payload, and no frame may
       abort because the host returns every beat
     - passes
   * - late_ack_rewind
     - every response to a QP after the first is held until an ACK timeout has rewound into a
       64-packet Write, then released, and later Reads, Writes and Sends complete
     - passes
   * - read_double_timeout
     - the responder's reads of one Read's data are 14,000 and 12,000 cycles late, so the
       requester times out twice with a re-sent Read in flight, while other QPs fetch
     - passes
   * - rnr_pool_hold
     - 16 QPs wait in RNR wait with unlimited retries, each with 16 started WQEs, while 8 QPs
       keep sending, then receives are posted
     - passes
   * - reset_during_fetch
     - Modify to RST of a QP whose WQE fetches are held by the host and whose ACK timer fires,
       while other QPs fetch, then the QP is reconnected
     - passes
   * - rnr_multi_packet_send
     - an 8 KiB Send to an empty RQ with retry_cnt 1 and rnr_retry 7, four RNR NAKs and no
       sequence NAK, then a receive is posted and the Send succeeds
     - passes
   * - long_visit_doorbell
     - 16 inline Writes more are posted and rung six times while a QP's earlier Writes leave
     - passes
   * - err_pool_release
     - two busy QPs go to ERR while a third recovers from an ACK timeout after its final ACK
       was lost
     - passes
   * - host_err_discard
     - a Write's second packet is cut by an 800-cycle read stall, and a beat of its discarded
       rest returns a read error. The WQE completes with HOST_ERR and the QP goes to ERR. A
       Read's second response meets the same at the responder, whose QP goes to ERR. The
       responder sends that response again from a new read, and the Read completes
     - passes
   * - modify_err_nak_race
     - 48 Writes with a bad rkey, each met by a Modify of the responder's QP into ERR started
       one cycle later than the one before, across the Write's arrival. No error NAK leaves
       after DONE, and the sweep sees NAKs both sent and not sent
     - passes
   * - rnr_release_walk
     - six QPs send a Send to an empty RQ and up to 40 Writes behind it, with slow, uneven host
       reads or a slow wire and one doorbell per WQE, and take two or four RNR NAKs a round
       over six rounds, so RNR releases meet WQE fetches, starts and rebinds in flight
     - passes
   * - lsn_release_walk
     - four QPs post 40 WQEs, mostly Sends, while the responder posts one receive at a time,
       so each LSN block gives back WQEs whose fetch is still landing
     - passes
   * - sq_wrap
     - an 8-entry SQ and RQ wrap six times in batches, and 192 Writes stream into a 64-entry
       SQ, with every CQE's ring index checked
     - passes
   * - flush_wait_send
     - five QPs at PMTU 256, X and Y1 to Y4. The link loses X's eight one-packet Writes, the
       host holds AWREADY low, Y1 to Y4 post 16 one-packet Writes each that are acknowledged at
       once, X is modified into ERR 1,500 cycles later and AWREADY rises 200 cycles after that.
       The Modify completes with OK and ``CMD_DONE``, X's Writes flush in order, the other 64
       succeed, all within 60,000 cycles of the release
     - passes
   * - flush_wait_recv
     - X posts 8 receive WQEs and Y1 to Y4 16 each, one Write to each Y gives the peer 16
       credits, the host holds AWREADY low, the peer sends 16 Send Only packets of 16 to 64 bytes to each Y, X is modified into ERR 1,500
       cycles later and AWREADY rises 200 cycles after that. X's receive WQEs flush in order,
       every Send completes with ``RECV`` and ``SUCCESS``, all within 60,000 cycles of the
       release
     - passes
   * - flush_wait_error
     - as flush_wait_recv, but X has eight lost Writes in flight and 16 receive WQEs, and a
       Write with a bad rkey reaches X between the Sends to Y1 and Y2 and those to Y3 and Y4
       while AWREADY is low. X goes to ERR on the remote access error and flushes all 24 WQEs,
       the peer's Write fails with ``REM_ACCESS_ERR``, and every Send succeeds, all within
       60,000 cycles of the release
     - passes
   * - drr_round_fairness
     - 60 QPs at PMTU 4,096 with a quantum of one packet post four 4 KiB Writes each and ring
       in turn. Between two Writes of a QP whose next WQE has been read, the other QPs send at
       most one round and 10 frames at the edges (69), and no other QP more than 2
     - passes, also at every parameter end
   * - drr_rewind_fairness
     - 64 QPs (62 at NUM_QP 64) send 4 KiB Writes with retry_cnt 1, and eight lose their last
       Write to the link. Once the WQE that the ACK timeout reads again has landed, its QP
       re-sends within the same bound, no loss takes a second timeout, and every WQE succeeds
     - passes at seeds 1 to 4
   * - read_then_responder_error
     - a 2,000-byte Read at PMTU 256 with a request right behind it that draws an invalid
       request NAK: a second Read while the responder's max_dest_rd_atomic is 1, a Send longer
       than its receive WQE, and a Write Middle without a First. All 8 Read responses leave
       before the NAK, the Read completes with SUCCESS and its data, the failing WQE with
       REM_INV_REQ_ERR, and both QPs end in ERR with their events
     - passes
   * - read_then_access_error
     - as read_then_responder_error, with a Write with a bad rkey and a Read past the end of
       its region behind the Read, each drawing a remote access error NAK
     - passes
   * - flush_err_to_err
     - as flush_wait_send, but X has a 1,024-entry SQ with 1,000 one-packet Writes posted and
       the link holds every request of X. After the first Modify into ERR completes, the host
       holds AWREADY low again while X's flush runs, Y1 to Y4 post 16 more Writes each, and
       1,500 cycles later X is modified from ERR to ERR, with AWREADY rising 200 cycles after
       that. Both Modifies complete with OK and ``CMD_DONE``, all 1,000 WQEs of X complete once
       with ``WR_FLUSH_ERR`` in order and the 128 Writes of Y1 to Y4 with ``SUCCESS``
     - passes
   * - flush_read_slot
     - X posts sixteen 4 KiB Reads at PMTU 1,024 and the link holds their responses. The host
       holds AWREADY low and Y1 to Y4 post 16 Writes each, then W1 (300 Writes) and W2 (32 Writes
       of 4 KiB) fill the WQE pool with requests that the link holds, and Z posts 16 Writes of
       4 KiB. X's responses then reach A behind the ACKs, X is modified into ERR 500 cycles
       later, and AWREADY rises 1,000 cycles after that. The Modify completes within 20,000
       cycles of the rise with no further frame arriving, X's Reads end in a ``SUCCESS`` prefix
       and ``WR_FLUSH_ERR``, every other WQE succeeds, and the source buffers of W2 and Z are
       part of the memory comparison, so a stray write of X's data there fails the test
     - passes. Z's first WQE is read after the Modify at seed 2 and before it at seed 1
   * - flush_timer_expiry
     - as flush_wait_send, but X has retry_cnt 0 and timeout code 1, and is modified into ERR
       3,600 cycles after its doorbell, before its ACK timer can expire. AWREADY stays low until
       8,000 cycles after the doorbell, past the latest expiry. X's eight Writes complete with
       ``WR_FLUSH_ERR``, ``TIMEOUTS`` stays 0 and no ``QP_ERR`` event is raised for X
     - passes
   * - review_pool_two_stuck
     - QPs A and B at PMTU 256 with their ACK timeouts off, their peers in ERR and a 10-cycle
       host read latency. A has a 256-entry SQ and posts 250 inline Writes of 64 bytes with one
       doorbell, and B, 3,000 cycles later, has a 64-entry SQ and posts 32. After another 5,000
       cycles QP C, with timeout code 3, posts 8 such Writes, and they must complete within
       5,000 cycles. A and B then go to ERR and every one of their WQEs completes with
       ``WR_FLUSH_ERR``
     - passes at seeds 1 and 2 and at every parameter end
   * - review_reread_error
     - Writes 0 to 7 of 16 packets at PMTU 256, timeout code 1 and a 100-cycle host read
       latency. The link holds every frame to A, so 0 to 3 fill the window and the ACK timeout
       rewinds. The second read of the WQEs returns SLVERR on the beats of WQE 2 and is held
       2,000 cycles, and the held ACKs reach A while it is. All eight complete with
       ``SUCCESS``, ``HOST_RD_ERRS`` is 1 and the QP stays in RTS
     - passes
   * - review_two_read_errors
     - as review_reread_error, with SLVERR on the beats of WQE 6 in the same read and a Modify
       into SQD while the read is held, and back to RTS once it has landed and 0 to 3 have
       completed. 0 to 5 complete with ``SUCCESS``, 6 with ``HOST_ERR`` and 7 with
       ``WR_FLUSH_ERR``, and the QP ends in ERR
     - fails at seeds 1 and 2, known issue: 5 completes with ``WR_FLUSH_ERR``, which the
       specification allows
   * - read_abort_after_error
     - a 4-PMTU Read at the largest PMTU with ``TX_START`` 1, and a second Read right behind it
       while the responder's max_dest_rd_atomic is 1, so that it draws an invalid request NAK.
       The responder's host holds its read data for 3,000 cycles once the Read's first data
       beat is in, so a response frame is aborted for a missing beat. Every response PSN leaves
       whole before the NAK, in an order the requester takes, nothing follows the NAK, the Read
       completes with SUCCESS and its data and the second Read with REM_INV_REQ_ERR
     - passes at seeds 1 and 2: the four responses leave again after the aborted first one,
       then the NAK
   * - broadcast_read_errors
     - at PMTU 256 and a host read latency of 10 cycles, four QPs S1 to S4 of engine A send 16
       one-packet Writes each and the link loses B's ACKs. B's Reads then reach A back to back:
       64 KiB on R0, two one-packet Reads on each of R1 to R3 whose data A's host answers with
       SLVERR, and fifteen on each of R4 to R7. 200 cycles later one ACK for each S arrives, and
       200 cycles after that an idle QP X of A is modified into ERR. The Modify completes within
       60,000 cycles, R1 to R3 end in ERR with ``QP_FATAL``, all 64 Writes complete with
       ``SUCCESS`` and every valid Read with its data. It needs ``WQE_INFLIGHT`` of 16 or more
     - passes at seeds 1 and 2, and at seed 1 at NUM_QP 64, PMTU_MAX 256 and WQE_INFLIGHT 64
       (run by hand with ``TOP_PARAM_TESTS=broadcast_read_errors``)
   * - tag_wrap_cqe_stall
     - QPs Z1 and Z2 at PMTU 256 each have 16 one-packet Writes unanswered, and QP Y, with its
       ACK timeout off, four Writes of four packets. The link drops every frame of B to A. The
       host holds AWREADY low, one injected coalesced ACK for each Z completes its Writes, then
       65,529 one-beat frames with a bad IPv4 checksum, one every three cycles, and 16 ACKs of
       Y, one per packet, reach A, so the receive drain passes more than 65,536 frames while the
       32 CQEs wait. AWREADY rises once all have arrived. No checker fires, every Write
       completes with ``SUCCESS`` within 20,000 cycles of the rise, and ``RX_CSUM_DROPS`` is
       65,529. Below WQE_INFLIGHT 16, more Z QPs with fewer Writes each keep 32 CQEs waiting
     - passes at seeds 1 and 2, and at seed 1 at NUM_QP 64 and 4,096, PMTU_MAX 256 and
       WQE_INFLIGHT 4 and 64
   * - tag_wrap_recv_cqe
     - QPs Z1 and Z2 of B at PMTU 256, with their ACK timeouts off, each send 12 one-packet
       Sends to A, the first with 100 bytes and the rest empty, while A's host holds AWREADY
       low, so the 24 receive CQEs wait. Then 65,512 one-beat frames with a bad IPv4 checksum,
       one every three cycles, a Send of B's QP S, whose receive WQE read the host holds back
       for 30,000 cycles, and 23 more such frames reach A. S's Send and the frames behind it
       thus stay undrained in the tags of the 24 Sends. AWREADY rises once all have arrived. No
       checker fires, every Send completes with ``SUCCESS``, and every receive CQE of Z1 and Z2
       is read with ``SUCCESS``, its length and its data before S's receive WQE returns. More
       Sends would fill the completion path, which stops the receive drain
     - passes at seeds 1 and 2, and at seed 1 at NUM_QP 64
   * - tag_wrap_read_fence
     - B's QP X at PMTU 256 writes 512 bytes to A and reads them back, and eight other B QPs
       each read 256 bytes of A, while A's host holds BVALID low. Then 65,527 frames with a bad
       checksum, S's Send and 8 more such frames reach A, as in tag_wrap_recv_cqe, in the tags
       of the nine Read requests. BVALID rises once all have arrived. No Read response leaves
       before the rise, every Read completes with ``SUCCESS`` before S's receive WQE returns, and
       X's Read returns the data of its Write
     - passes at seeds 1 and 2, and at seed 1 at NUM_QP 64
   * - tag_wrap_modify_fence
     - A's QP M at PMTU 256, with its ACK timeout off, has four Writes whose responses the link
       drops and eight receive WQEs. A's host holds BVALID low, B's QP P writes 512 bytes to A,
       and M is modified into ERR. Then 65,535 frames with a bad checksum and S's Send, in the
       flush tag, reach A, and two receive WQEs are posted on M. BVALID rises once all have
       arrived. The Modify ends with OK and ``CMD_DONE`` before S's receive WQE returns, and
       M's four Writes and ten receive WQEs complete with ``WR_FLUSH_ERR``
     - passes at seeds 1 and 2 and at NUM_QP 64
   * - tag_wrap_ack_hold
     - After a Write that gives it credits, B's QP X at PMTU 256 writes 256 bytes to A, reads
       them back, sends 64 bytes and writes three packets, while A's host holds BVALID low and
       the link drops the middle packet. The Send's ACK and the sequence NAK of the third packet
       wait behind the Read. Then 65,532 frames with a bad checksum, S's Send and 3 more such
       frames reach A, in the tags of the Read, the Send and the two Write packets. BVALID rises
       once all have arrived. The Read response leaves after the rise and the NAK after it,
       before S's receive WQE returns, and after B's re-send every WQE completes with
       ``SUCCESS``
     - passes at seeds 1 and 2, and at seed 1 at NUM_QP 64
   * - tagage_fill_drops
     - A's drain waits at a Send of QP S whose receive WQE read the host holds for 30,000
       cycles, QP R's 256-byte Read response lands behind it, and 600 one-beat frames with a
       bad IPv4 checksum follow. R's Read completes with ``SUCCESS`` and its CQE is read only
       after S's receive WQE has returned
     - passes at seeds 1 and 2
   * - tagage_fill_exceptions
     - as tagage_fill_drops, with frames for an unallocated QPN, which go to the exception
       stream
     - passes at seeds 1 and 2
   * - errq_command_tx_hold
     - B holds ``mac_tx_tready`` low under a 4 KiB Write frame of QP P, with ACK timeouts off. A
       NOP and a Query of P complete at once. A Write with a bad rkey from A then moves B's QP E
       to ERR, and a NOP on B must complete within 5,000 cycles while the hold lasts
     - passes
   * - errq_modify_tx_hold
     - as errq_command_tx_hold, but software moves P into ERR under the hold and the Modify
       waits for P's frame. The bad Write to E comes while it waits, and E's ``QP_ACCESS_ERR``
       must be in the event FIFO within 5,000 cycles, before the hold ends
     - passes
   * - rresp_mac_hold_command
     - as errq_modify_tx_hold, but the frame under the hold is B's Read response to a Read of QP
       C from A, and software moves another QP P into ERR. The Modify waits for C's frame, and
       E's ``QP_ACCESS_ERR`` must be in the event FIFO within 5,000 cycles, before the hold ends.
       A NOP completes within 5,000 cycles before the Modify and after its completion, and C's
       Read completes with SUCCESS
     - passes at seeds 1 and 2
   * - errq_drained_error_query
     - B's QP X is in SQD with one Write whose ACK the link holds, and an error of QP Y holds B's
       command engine behind a held ``mac_tx``. X's ACK is released, so X drains, and a Write
       with a bad rkey then finds a responder error on X. A Query of X written meanwhile returns
       ERR once ``mac_tx`` is released, and X raises ``SQ_DRAINED`` and ``QP_ACCESS_ERR``
     - fails at seeds 1 and 2 at its setup check, as a change into ERR no longer holds the
       engine behind ``mac_tx``. The Query returns ERR
   * - errq_modify_rst_race
     - as modify_err_nak_race, with B's QP moved into RST, in 48 rounds swept one cycle apart
       around the bad Write's arrival. The error NAK leaves before ``DONE`` or never, both
       outcomes occur, and no frame of the QP starts after ``DONE``. Every pair is then
       connected again, its new Writes in both directions succeed, and B's QPs stay in RTS
     - passes
   * - errq_every_qp
     - every QPN of both engines is connected, and A posts one inline Write with a bad rkey on
       each while the link holds its Write frames, 64 at most, before A's ``mac_tx`` waits.
       After the release every QP of B and of A
       ends in ERR with one event, both engines' events are read as they come, and a NOP or a
       Query on B every 100 to 400 cycles during the storm takes at most 2,000 cycles
     - passes, also at NUM_QP 64 and 4,096 (seed 1, run by hand)
   * - errq_generation_wrap
     - B's data for the second response frame of an 8 KiB Read at PMTU 4,096 is held after
       2 KiB for 100,000 cycles, with SLVERR in the discarded rest, and A's ACK timeout is off.
       A's QP is flushed and reset, B's QP goes through 256 Modifies into RST, and the pair is
       connected again. When the held data returns, B's QP is still in RTS, raises no
       ``QP_FATAL``, and new Writes in both directions succeed
     - fails at seeds 1 and 2, known issue: at its setup check, because the first Modify into
       RST now waits until the held data has returned, so the 256 Modifies end after the hold
   * - review_abort_last_frame
     - as read_abort_after_error at the largest PMTU, with the Only frame of a one-packet Read
       and then the Last frame of a four-packet Read cut by a 3,000-cycle hold. Every response
       PSN leaves whole before the NAK, and each Read completes with SUCCESS and its data
     - passes at seeds 1 and 2
   * - review_abort_psn_wrap
     - as review_abort_last_frame, with a four-packet Read from PSN 0xFFFFFE cut at PSN 0
     - passes at seeds 1 and 2
   * - review_abort_cut_twice
     - as review_abort_last_frame, with a six-packet Read whose second response is cut, and
       cut again when it is sent again, at beat 48
     - passes at seeds 1 and 2
   * - review_abort_several_qps
     - three QPs at PMTU 1,024, each with a three-packet Read and a second Read behind it that
       draws an invalid request NAK. The first QP's second response is cut, and the second
       QP's first response while it is stale. Each NAK follows every response PSN of its QP
     - passes at seeds 1 and 2
   * - review_abort_modify
     - QP Y's three-packet Read at PMTU 1,024 is cut, with Reads of X and Z behind it, and B's
       X is moved into ERR or RST at 16 delays around the end of the hold, then A's X into ERR.
       No frame of X follows the Modify's DONE, and the Reads of Y and Z complete with SUCCESS
     - passes at seeds 1 and 2
   * - review_abort_modify_mid
     - as review_abort_modify with a 24-packet Read of X whose third packet is held again in
       the replay, and B's X moved into ERR, RST or SQD during that hold. After SQD X's Read
       completes with SUCCESS as well
     - passes at seeds 1 and 2
   * - review_abort_dup_job
     - the link drops the second response of a six-packet Read, and the third frame of the
       duplicate job is cut. Every response on the wire carries the data of its PSN, and the
       Read completes with SUCCESS
     - passes at seeds 1 and 2
   * - review_abort_error_nak
     - a four-packet Read at PMTU 1,024 whose second response ends on a host read error, with
       a second Read behind it that draws an invalid request NAK. The NAK follows the other
       three responses. The first Read completes with REM_INV_REQ_ERR, because the NAK acts at its
       expected response PSN, and the second flushes
     - passes at seeds 1 and 2
   * - review_abort_command_wait
     - a Create, or a Modify from RST into INIT, on B while another QP's Read response frame
       waits for held host data, after a cut or not, or for mac_tx_tready held low. Each
       command completes before the hold ends, and every Read completes with SUCCESS
     - passes at seeds 1 and 2
   * - review_abort_read_error
     - a four-packet Read at PMTU 1,024 whose second response is cut and whose third ends on a
       host read error. The third is sent whole again, the Read completes with SUCCESS, and B's
       QP goes to ERR with one host read error counted
     - passes at seeds 1 and 2
   * - review_abort_queue_full
     - B's MAC ready on 40% of cycles, and a frame of a 16-packet Read at PMTU 256 cut, with
       Reads of two more QPs, a zero-length Read and a one-byte Read behind it. Every Read
       completes with SUCCESS and its data
     - passes at seeds 1 and 2
   * - review_abort_slots_full
     - eight QPs at PMTU 256 post eight one-packet Reads each beside Writes into B, and the
       first Read's response is cut. Every WQE completes with SUCCESS
     - passes at seeds 1 and 2
   * - review_abort_slow_host
     - B's host returns read data at 0.7 beats per cycle under Reads on eight QPs, at PMTU 4,096
       with ``TX_START`` 127 and 8 and at PMTU 256 with ``TX_START`` 127 and 1. Every Read
       completes with SUCCESS, and the test reports the time of each round and the frames cut
     - passes at seeds 1 and 2. The results are in row 13 of the design review's "Review of
       the Read response replay"
   * - review_abort_stress
     - random Reads, Writes and Sends in both directions on 4 to 8 QPs with read data valid
       gaps of 30 to 60%, ``TX_START`` 1 and random mac_tx ready gaps. Both engines cut frames,
       and every completion and all memory are as predicted
     - passes at seeds 1 to 4
   * - give_back_silent_fill
     - ceil(256 / (``WQE_INFLIGHT`` + 16)) QPs at PMTU 256, 8 at the default, with their ACK
       timeouts off and their peers in ERR, each post ``WQE_INFLIGHT`` + 16 inline Writes of 64
       bytes at a 10-cycle host read latency. QP C, with timeout code 3, then posts 8 such
       Writes, and they must complete within 5,000 cycles. The stopped QPs then go to ERR and
       flush. +silent_qps=N sets the number of stopped QPs
     - passes at seeds 1 and 2 and at every parameter end
   * - give_back_reread_parked
     - QP A at PMTU 256, with its ACK timeout off and its peer in ERR, posts 250 inline Writes
       and fetches 240 with no QP waiting. QP C then posts 48 Writes, four times, each after the
       last has completed, and waits for slots each time. At most 16 of A's SQ entries are read
       a second time, and every Write of C succeeds
     - passes: WQEs 16 to 31 of A are read again in the first wait, nothing in the others
   * - give_back_fetch_error
     - QP A at PMTU 256, with its ACK timeout off and its requests held on the link, posts 250
       inline Writes. The read of the batch that holds WQE 226 is held for 3,000 cycles and
       answers SLVERR on that WQE, and QP C waits for slots meanwhile, so A gives that batch
       back in flight. After the read has landed, the link lets A's requests through. 226
       completes with ``HOST_ERR``, the later WQEs with ``WR_FLUSH_ERR``, and the earlier ones
       with ``SUCCESS`` or, for the at most ``WQE_INFLIGHT`` still in flight, ``WR_FLUSH_ERR``
     - passes
   * - give_back_busy_qp
     - QP A at PMTU 256 sends 1,200 inline Writes of 64 bytes with a 400-cycle host read
       latency, and once 150 have completed QP C posts 48 Writes and waits for slots. None of
       A's SQ entries is read twice. The test reports A's Write frames per 1,000 cycles
     - passes: about one frame per 4 cycles throughout, C done in about 1,200 cycles
   * - give_back_release_race
     - QP A at PMTU 256, with its peer in ERR, posts 250 inline Writes and fetches 240, and QP
       C then posts 32 and waits for slots, so A gives back. In 48 rounds A is moved into ERR,
       RST, or SQD and back, or posts four more Writes, at 0 to 280 cycles after C's doorbell,
       A's timeout (code 1) expires across the give-back, or a QP E whose first request was
       lost and whose others the link held gets them at that delay and is rewound by a
       sequence NAK. After each round C and a QP D with 64 Writes complete, and E's 250 Writes
       all succeed
     - passes
   * - give_back_window_walk
     - QP A at PMTU 256, with its ACK timeout off and its requests held on the link, posts 40
       Writes of 10 packets, so the window stops it inside WQE 6, and in a second round of 8
       packets, so it stops right after WQE 7. Two QPs with silent peers then post 120 and 240
       Writes, the second waits for slots and takes the slots that A gives back, and the link
       lets A's requests through. All 40 Writes of A succeed with their data
     - passes
   * - give_back_read_return
     - 15 QPs at PMTU 256, with their ACK timeouts off, max_rd_atomic 2 and their requests held
       on the link, each post 18 Reads of 512 bytes at a 10-cycle host read latency and start
       two, which fills the pool. QP C, with timeout code 3, then posts 8 inline Writes, and
       they must complete within 5,000 cycles. The link then lets the Read requests through, and
       every Read succeeds with its data
     - passes at seeds 1 and 2, C's Writes in 160 cycles and the Reads 3,536 cycles after the
       link lets them through (seed 1)
   * - give_back_stress
     - twelve QPs at PMTU 256, timeout code 2 and max_rd_atomic 2 send random Sends, Writes
       and Reads, 40 per QP in each of three rounds, with random host latency, a few dropped,
       duplicated, delayed and corrupted frames, and every frame to one QP held for 500 to
       3,000 cycles every 1,000 to 2,000 cycles
     - passes at seeds 1 to 8, of which ``make test`` runs 1 and 2
   * - give_back_reset_list
     - QP A at PMTU 256, with its peer in ERR, parks at its full ring and goes on the give-back
       list while no QP waits, then goes into RST and back to RTS, NUM_QP + 8 times. Two
       stopped QPs then fill the pool, and a third QP's 8 Writes complete within 5,000 cycles
     - passes at NUM_QP 64, the only size it runs at
   * - give_back_read_late_peer
     - 24 busy QPs at PMTU 256 keep other QPs waiting for slots. QP X at PMTU 4,096, with its
       ACK timeout off, posts a 512 KiB Read and a Write, so the Read stops it at its window,
       and B serves the Read after QP Y's 1 MiB Read, about 20,000 cycles after X's request.
       In a second round the link holds QP X2's Read Request for 4,500 cycles, with timeout
       code 2. Every WQE completes with SUCCESS and its data
     - passes at seeds 1 and 2, with one Read Request each of X and X2, because the responses of
       a given-back Read land from the tracker's Read address table. When a given-back Read's
       first response rewound to it, X sent 5 Read Requests and X2 9, and the model found 8
       rewinds it could not predict (seed 1), as row 2 of the design review's "Review of the
       give-back of started WQEs" says
   * - give_back_mark_wrap
     - 136 QPs at PMTU 256, with their ACK timeouts off and their peers in ERR, each post a
       16 KiB Read and a Write behind it, so 128 of them stop at their windows with two slots
       each and fill the pool. QP C's 8 Writes must complete within 30,000 cycles.
       +stopped_qps=N sets the number of stopped QPs
     - passes at seeds 1 and 2, C's Writes in 160 cycles (seed 1). It failed before the mark was
       widened to 10 bits, and while the tracker declined give-back requests of QPs with a Read
       outstanding
   * - reread_error_release
     - QP A at PMTU 256 with timeout code 1 sends Writes 0 to 3 of 1, 4, 2 and 1 packets, and
       the link drops the first copy of every request after WQE 0, so the ACK timeout rewinds
       into WQE 1 after it has started and been sent. The read of 1 to 3 made to send them
       again returns SLVERR on WQE 1 and is held 7,000 cycles, and the second timeout gives the
       slots back while it is in flight. The next read is clean and no ACK covers WQE 1, so 0
       completes with ``SUCCESS``, 1 with ``HOST_ERR`` and 2 and 3 with ``WR_FLUSH_ERR``, and
       the QP ends in ERR
     - passes at seeds 1 and 2. Before the record kept started WQEs, WQE 1 was sent again and
       all four completed with ``SUCCESS``
   * - txhold_modify_response_hold
     - as errq_modify_tx_hold, but the frame held on B's ``mac_tx`` is a Read response of QP R
       and software moves R into ERR. E's ``QP_ACCESS_ERR`` must be in the event FIFO within
       5,000 cycles, before the hold ends
     - passes at seeds 1 and 2
   * - txhold_create_tx_hold
     - B holds ``mac_tx_tready`` low under a 16 KiB Write frame of QP P, and a Create on B must
       complete within 5,000 cycles while the hold lasts
     - passes
   * - send_epoch_wrap
     - the host holds the first payload read of A's 256-byte Write for 250,000 cycles behind an
       inline Send to an empty RQ, with the ACK timeout off and unlimited RNR retries, so the QP
       goes through 16 RNR waits and rewinds before a receive is posted. The first reads of two
       more Writes are held for 30,000 cycles while their QPs go through 16 and 15 Modifies into
       RST. When the held data returns, no stale frame may leave: the QP's PSNs stay in order,
       no frame of a reset QP follows its Modify's ``DONE``, and ``TX_STALE_DROPS`` is at least 1
     - passes at seeds 1 and 2
   * - tracker_err_hold_query
     - A's write responses are held until inline Writes of 8 QPs stop for want of completion
       room, and a NOP and a Query complete at once. A Write with a bad rkey from B then finds a
       responder error on A's QP X, which has four Writes in flight. A Query of another QP
       returns RTS and a Query of X returns ERR, each within 5,000 cycles while the hold lasts,
       in both orders over two rounds
     - passes at seeds 1 and 2, each Query within 32 cycles. It failed before the tracker took
       a change into ERR without room at its outputs: the first Query after the error completed
       32 cycles after the write responses were released, 5,032 cycles after its ``CMD_CTRL``
       write
   * - handover_hold_query
     - three QPs of A with 8,192 inline Writes each posted in SQD move into ERR, and A's write
       responses are then held, so their flush hand-overs stop behind the tracker's full
       completion output. A Write with a bad rkey from B moves A's QP V into ERR, and Queries of
       another QP and of V must complete within 5,000 cycles while the hold lasts
     - passes at seeds 1 and 2, each Query within 30 cycles. It failed before the scheduler took
       a change into ERR without room in its hand-over queue: the Query after the error took
       12,832 cycles, 7,768 after the release
   * - bcast_start_modify_err
     - A's write responses are held while QP X sends 256 inline Writes, until their CQEs fill the
       tracker's outputs and X's newest starts wait for the tracker's start port. Software moves
       X into ERR, and a Write with a bad rkey from B then finds a responder error on A's QP E,
       whose ``QP_ACCESS_ERR`` must be in the event FIFO within 5,000 cycles while the hold lasts
     - passes at seeds 1 and 2, the event 52 cycles after E's Write arrived (seed 1). It failed
       at both seeds before the scheduler took a broadcast while the QP's starts waited, with
       the event 41 cycles after the release
   * - bcast_start_error_query
     - as bcast_start_modify_err, but X moves into ERR by its own responder error, and Queries
       of Y and of X must complete within 5,000 cycles while the hold lasts
     - passes at seeds 1 and 2, each Query within 36 cycles (seed 1). It failed at both seeds
       before the same fix, with the Query of Y done 5,040 cycles after its ``CMD_CTRL`` write
   * - resp_ack_hold_command
     - as errq_command_tx_hold, with inline Writes from A to eight more QPs of B under the hold,
       whose ACKs wait in B's responder. A Write with a bad rkey then finds a responder error on
       B's QP E, and a NOP on B must complete within 5,000 cycles while the hold lasts
     - passes at seeds 1 and 2, the NOP within 18 cycles. It failed before the responder
       handed the builder a broadcast without handing over the waiting ACKs first: the NOP
       completed 80 cycles after ``mac_tx`` was released, 5,080 cycles after its ``CMD_CTRL``
       write
   * - rsmall_stale_error_generation
     - the host holds the first payload read of A's 256-byte Write on QP X for 40,000 cycles and
       returns SLVERR on its data, while X goes to ERR and through 256 Modifies into RST. X is
       connected again with the Write's send PSN, and a new inline Write waits for its ACK,
       which the link holds, when the data returns. The new Write must complete with
       ``SUCCESS`` and X stay in RTS. +resets=N sets the number of Modifies
     - passes at seeds 1 and 2. Before the reset mark the new Write completed with
       ``HOST_ERR`` and X went to ERR
   * - rsmall_retx_epoch_wrap
     - A's three-packet Write at PMTU 256 loses its first packet, and the host holds the
       re-send's payload read for 30,000 cycles while X goes through 16 Modifies into RST. No
       frame of X may leave after the first ``DONE``, and ``TX_STALE_DROPS`` counts the three
       re-sent packets. +resets=N sets the number of Modifies
     - passes at seeds 1 and 2. Before the stale marks the three re-sent packets left when the
       data returned
   * - rsmall_epoch_wrap_idle
     - A's QP X sends four Writes, goes through 16 Modifies into RST with nothing queued, and is
       connected again with a send PSN 4,096 behind its old one for four more Writes. No
       checker may fire. +resets=N sets the number of Modifies
     - passes at seeds 1 and 2. Before the builder's checker counted epoch moves it reported
       the new PSN as out of order within one send epoch
   * - rsmall_fetch_error_generation
     - the host holds the fetch of A's WQE W on QP X for 40,000 cycles and returns SLVERR on it,
       while X goes to ERR and through 256 Modifies into RST. X is connected again and a new
       inline Write at W's SQ index is fetched after the held read. It must complete with
       ``SUCCESS`` and X stay in RTS. +resets=N sets the number of Modifies
     - passes at seeds 1 and 2. Before the fetch's reset mark the new Write completed with
       ``HOST_ERR`` and X went to ERR
   * - rsmall_response_error_generation
     - B's data for a 4 KiB Read response frame of QP Y is held after 2 KiB for 100,000 cycles
       with SLVERR in the rest, and B's ``mac_tx`` is held while software moves Y into ERR. Once
       it is released the frame aborts, and Y goes through 256 Modifies into RST and is
       connected again. When the held data returns, Y must be in RTS, raise no ``QP_FATAL``,
       and complete new Writes and a Read. +resets=N sets the number of Modifies
     - passes at seeds 1 and 2. Before a row reset disarmed the discard of a response frame Y
       went to ERR with ``QP_FATAL``
   * - rsmall_recv_fetch_error_generation
     - B's host holds the read of receive WQE R on QP Y for 40,000 cycles with SLVERR, while Y
       goes to ERR and through 256 Modifies into RST. Y is connected again, and the read of its
       new receive WQE at R's index is held until after R's has returned. Y must stay in RTS,
       and a Send from A must then complete with ``SUCCESS`` into the new buffer. +resets=N sets
       the number of Modifies, and +error=0 returns R's read without the error
     - passes at seeds 1 and 2, and at seed 1 with +error=0. Before the responder's fetch unit
       kept a reset mark R's error marked the new slot and Y went to ERR, and with +error=0 the
       Send landed in R's buffer
   * - rsmall_ack_hold_command
     - B holds ``mac_tx_tready`` low while one inline Write of A reaches B on each of 48 QPs. A
       Query after a WQE fetch error has moved B's QP F to ERR, and in a second round a Modify
       of QP Q from RTS to RTS, must each complete within 5,000 cycles while the hold lasts.
       +ackers=N sets the number of QPs
     - passes at seeds 1 and 2. It failed while the responder handed the builder a broadcast
       only after the ACKs built before it: both completed 20 to 36 cycles after ``mac_tx`` was
       released
   * - rsmall_recv_cqe_hold_command
     - B's host holds BVALID low while A sends 64-byte Sends on 8 QPs until B's receive
       completions back up. The commands of rsmall_ack_hold_command must complete within 5,000
       cycles while the hold lasts
     - passes at seeds 1 and 2
   * - rsmall_cq_reset_hold
     - A's host holds AWREADY low after QP X's 16 inline Writes are acknowledged. A Query after
       a WQE fetch error of QP Z must complete within 5,000 cycles, and while a Modify of X into
       RST waits, a responder error of QP E must raise ``QP_ACCESS_ERR`` within 5,000 cycles
     - passes at seeds 1 and 2. It failed while rcz_cq took a row reset only once the QP's
       CQEs had gone: E's event came 42 cycles after AWREADY was released
   * - rsmall_flush_waiting_starts
     - as tracker_err_hold_query, with A's requests stopped short of the rings of 8 QPs, and
       then Writes with a bad rkey from B on all 8, so that all move to ERR while A's write
       responses are held. Every send WQE completes once and in SSN order after the release
     - passes at seeds 1 and 2
   * - rhold_read_job_race
     - A sends one Read to each of 64 QPs of B, and B's QP is moved into ERR one cycle later in
       each round, across the Read's arrival. No Read response may end after ``DONE`` is read,
       and the sweep must see Reads both answered and not answered
     - passes at seeds 1 and 2
   * - rhold_ack_entry_reset
     - B's ``mac_tx`` is held while one inline Write of A reaches B on each of 64 QPs. With
       ``mac_tx`` at a trickle, QP X, whose Write came last, goes into RST, is destroyed and
       created again with the same QPN, and is connected again, and A's new Write on X arrives
       while X's old ACK entry still waits. Every ACK of X after the Modify must carry the new
       Write's PSN and MSN 1. +reuse=0 leaves out the Destroy and Create, +ackers=N sets the
       number of QPs
     - passes at seeds 1 and 2
   * - rhold_ack_fence_event
     - B's ``mac_tx`` is held while one inline Write of A reaches B on each of 24 QPs, and B's QP
       X, whose ACK waits in the responder, is moved into ERR. A responder error of QP E must
       raise ``QP_ACCESS_ERR`` within 5,000 cycles while the Modify waits, and no frame of X may
       end after ``DONE`` is read. +ackers=N sets the number of QPs
     - passes at seeds 1 and 2. It failed while the responder handed the builder a broadcast
       only after the ACKs built before it: E's event came 40 to 46 cycles after ``mac_tx`` was
       released
   * - rhold_ack_build_race
     - in 48 rounds B's ``mac_tx`` is held while the ACKs of four filler QPs fill the builder,
       and B's QP X is moved into ERR one cycle later each round across the arrival of A's
       Write on X, with ``mac_tx`` released 1,500 cycles after the Modify starts. No ACK of X
       may end after ``DONE`` is read, and the sweep must see ACKs both sent and not sent
     - passes at seeds 1 and 2
   * - rhold_cq_reset_fence
     - A's host holds AWREADY low behind the CQEs of QP X, and a payload of B stops A's drain
       ahead of the ACK of X's last Write. While X's Modify into RST waits, a responder error of
       QP E must raise its event within 5,000 cycles. With the CQEs of QP Y held, four Creates
       must each complete within 5,000 cycles, and while X goes from RST to RST a responder
       error of QP E2 must raise its event in time. No CQE of X may land in its rings after
       either ``DONE``, and X, Y and the new QPs then run past the end of their rings
     - passes at seeds 1 and 2. It failed while rcz_cq took a row reset only once the CQEs ahead
       of it had gone: E's event came after the release, and the first Create 28 to 32 cycles
       after it
   * - rhold_create_hold
     - A's host holds AWREADY low, first behind the payload of B's 4 KiB Writes to A's QP P,
       then behind the CQEs of A's QP Y as well. Each time two Creates must complete within
       5,000 cycles, and the second time a Modify of P from RTS to RTS first
     - passes at seeds 1 and 2. It failed while rcz_cq took a row reset only once the CQEs ahead
       of it had gone: the Create behind Y's CQEs completed 28 cycles after AWREADY was
       released
   * - rhold_rq_fetch_hold
     - B's host holds the fetch of a receive WQE of B's QP S for 30,000 cycles while A's Send to
       S waits for it. The commands of rsmall_ack_hold_command must complete within 5,000 cycles
       during the hold
     - passes at seeds 1 and 2
   * - resp_ack_owed_modify
     - as resp_ack_hold_command without E, and software on B moves the QP whose ACK was built
       last into ERR while the hold lasts, so that ACK waits in B's responder beyond the
       builder's ACK queue. ``mac_tx`` is then released for 5% of the cycles. No frame of the
       QP may end after the Modify's ``DONE`` is read
     - passes at seeds 1 and 2, with the QP's ACK sent before ``DONE``
   * - rreset_job_done_generation
     - B's data for a 4 KiB Read response frame of QP Z is held after 2 KiB for 100,000 cycles
       and B's ``mac_tx`` is held while software moves Z into ERR, with A's zero-length Read J
       on B's QP Y behind it. Once it is released the frame aborts and J is answered, and Y goes
       through 256 Modifies into RST and is connected again. A 12 KiB Read and an inline Write
       on the new Y follow. No ACK of Y may leave before the Read's last response, and A counts
       no retransmission. +resets=N sets the number of Modifies
     - passes at seeds 1 and 2. It failed while rcz_rresp's jobs kept no reset mark: J's done
       report, held behind Z's discard, released the Write's ACK between the Read's responses
   * - rreset_queued_job_generation
     - as rreset_job_done_generation, with 31 zero-length Reads on two more QPs taking the
       other job slots, so A's 64-byte Read J on Y waits for a slot. Y is connected again with
       J's PSN, and a new 64-byte Read at that PSN must get exactly one response, with its own
       data. +resets=N sets the number of Modifies
     - passes at seeds 1 and 2. It failed while rcz_rresp's jobs kept no reset mark: J ran on
       the new Y and its old data landed in the new Read's buffer
   * - rreset_responder_job_generation
     - as rreset_queued_job_generation, with ten more zero-length Reads on a third QP behind
       the others, so that J waits in B's responder, beyond rcz_rresp's full job queue. A moves
       the third QP into ERR before Y's Modifies. +resets=N sets the number of Modifies
     - passes at seeds 1 and 2. It failed while the responder's queue of new read jobs kept no
       reset mark: J ran on the new Y and its old data landed in the new Read's buffer
   * - rreset_stale_discard_generation
     - the first payload burst of A's 4 KiB Write on QP X is held for 3,000 cycles and the
       second for 40,000 with SLVERR, and X goes to ERR while the descriptor waits, so the Write
       is dropped as stale and the rest of its payload is discarded. X goes through 256
       Modifies into RST and is connected again with the Write's PSN, and a new Write waits for
       its ACK when the error returns. It must complete with ``SUCCESS`` and X stay in RTS.
       +resets=N sets the number of Modifies
     - passes at seeds 1 and 2
   * - rreset_cut_discard_generation
     - as rreset_stale_discard_generation, with the first burst not held, so the Write's frame
       is cut by an underrun and the rest of its payload is discarded while X goes through the
       Modifies straight from RTS
     - passes at seeds 1 and 2
   * - rreset_retx_error_generation
     - as rsmall_retx_epoch_wrap, with SLVERR on the held read of the re-sent payload and 256
       Modifies into RST. X is connected again with the Write's first PSN, and a new Write waits
       for its ACK when the error returns. It must complete with ``SUCCESS`` and X stay in RTS.
       +resets=N sets the number of Modifies
     - passes at seeds 1 and 2
   * - rreset_neighbour_resets
     - eight QPs of A send Writes of up to 4 KiB both ways, with a fetch error on one WQE of one
       of them, while A's idle QP X goes through 128 Modifies from RST to RST. Every other Write
       must complete with ``SUCCESS`` and no retransmission, and the failed fetch's WQE with
       ``HOST_ERR``. +resets=N sets the number of Modifies
     - passes at seeds 1 and 2
   * - give_back_slow_peer
     - QP X at PMTU 256, with its ACK timeout off, posts a 16 KiB Read and a Write behind it,
       while 24 busy QPs keep other QPs waiting for slots, and B's host returns one read beat
       every 1,000 cycles (+read_rate=N beats per 1,000 cycles), so B answers one response
       about every 5,000 cycles. X's Read and Write must complete with ``SUCCESS`` within three
       times the nominal time of one pass of the Read's responses
     - passes at seed 1, with one Read Request and 64 responses. It runs at seed 1 only, because
       one run takes about 15 minutes. When a given-back Read's first response rewound to it, X
       sent 4 Read Requests, received 161 responses in 808,000 cycles and completed nothing
   * - handover_list_reset
     - three QPs of A with 8,192 Writes each posted in SQD move into ERR and A's write responses
       are held. QPs V and W, each with 64 Writes posted in SQD, move into ERR by error events,
       and after the release V is reset, connected again and given 64 new Writes in SQD, and W
       changes from ERR to ERR. Once the long hand-overs have run V returns to RTS. V's new
       Writes must succeed and W's complete once with ``WR_FLUSH_ERR``
     - passes at seeds 1 and 2
   * - cmdhold_write, cmdhold_write_response, cmdhold_read_address, cmdhold_read_data,
       cmdhold_mac_tx
     - one channel of B and then of A (AWREADY and WREADY, BVALID, ARREADY, RVALID or
       mac_tx_tready) is held for 24,000 cycles while Sends, Writes and Reads run both ways with
       link faults, RNR NAKs, a payload read error, a payload write error and a bad rkey. NOP,
       Query and Modifies into SQD and back to RTS, on busy and idle QPs, must each complete
       within 5,000 cycles during the hold, and Modifies of an idle and a busy QP into ERR and
       then RST within 30,000 cycles after it. The read channels are held once more while only A
       sends requests, and then those Modifies into ERR and RST must also complete within 5,000
       cycles during the hold. The model then checks every CQE, byte and frame
     - cmdhold_write_response passes at seeds 1 and 2 and cmdhold_write at seed 2. The other
       runs fail because a Modify of a busy QP into SQD or back to RTS waits for the held
       channel (see "Known issues" in the README)
   * - reread_error_two_wqes
     - as reread_error_release, with Writes 0 to 4 of 1, 4, 2, 58 and 1 packets, so that 1 to 3
       fill the 64-PSN window and 4 is fetched but not started. The read of 1 to 4 made after
       the first timeout returns SLVERR on WQE 1, started, and on WQE 4, not started, and the
       second timeout gives the slots back while it is in flight. No ACK covers WQE 1, so 0
       completes with ``SUCCESS``, 1 with ``HOST_ERR`` and 2 to 4 with ``WR_FLUSH_ERR``, and
       the QP ends in ERR
     - passes at seeds 1 and 2. With one fetch error record per QP, 1 to 3 were sent again,
       1 and 2 completed with ``SUCCESS``, 4 failed the QP with ``HOST_ERR`` when it started,
       and 3 completed with ``WR_FLUSH_ERR``
   * - reread_error_two_started
     - QP A at PMTU 256 with timeout code 1 sends one-packet Writes 0 to 2. The link holds B's
       ACK of 1 and drops the first copy of 2, so the ACK timeout rewinds into WQE 1. The read
       of 1 and 2 made to send them again returns SLVERR on both and is held past the second
       timeout, and the held ACK is then let through and completes 1 before that read lands.
       No ACK covers WQE 2, so 0 and 1 complete with ``SUCCESS`` and 2 with ``HOST_ERR``, and
       the QP ends in ERR
     - fails at seeds 1 and 2, known issue: the row records only the first started WQE read in
       error, so 2 is sent again from the clean read and completes with ``SUCCESS``
   * - readpool_stopped_reads
     - QPs at PMTU 256, with their ACK timeouts off and their requests held on the link, each
       start a Read and stop, so that together they hold the whole pool: two at the ring with
       ``WQE_INFLIGHT`` started and 16 read ahead (one at ``WQE_INFLIGHT`` 64) and the rest with
       16 WQEs each at the Reads limit or the window, 14 QPs at the default. QP C's 8 inline
       Writes must complete within 5,000 cycles. The link then lets the requests through, and
       every WQE succeeds with its data
     - passes at seeds 1 and 2 and at both ``WQE_INFLIGHT`` ends, with C done in 1,088 to 1,264
       cycles. It failed before the tracker kept the local address of each Read
   * - readpool_idle_reads
     - as readpool_stopped_reads, with QPs that have started every WQE they posted, a Read and
       fewer than ``WQE_INFLIGHT`` Writes (at most 14), so that no limit stops them, 18 QPs at
       the default and 86 at ``WQE_INFLIGHT`` 4
     - passes at seeds 1 and 2 and at both ``WQE_INFLIGHT`` ends, with C done in 1,136 to
       1,680 cycles. It failed before a QP idle with started WQEs went on the give-back list
   * - readpool_slot_reuse
     - the pool full as in readpool_stopped_reads, QP D, with its requests held as well, posts
       240 one-packet Reads of 64 bytes and must read all 240 WQEs within 10,000 cycles, which
       it can only with the slots that the stopped QPs give back. The link then lets every
       request through, so the stopped QPs' Read responses arrive while D's WQEs sit in their
       old slots. Every WQE succeeds and every Read lands at its own local address
     - passes at seeds 1 and 2, with D's WQEs read in 1,536 to 1,600 cycles. It failed before
       the tracker kept the local address of each Read
   * - readpool_modify_late
     - as readpool_slot_reuse, and once D holds the slots, the two QPs stopped at the ring go
       into ERR and RST with their given-back four-packet Reads outstanding, before the link
       lets the requests through. Their Read responses arrive after the Modifies and must write
       nothing. The QP in ERR flushes, and every other WQE succeeds
     - passes at seeds 1 and 2, with four responses reaching each of the two QPs after its
       Modify
   * - readpool_slow_read
     - QP X at PMTU 1,024, with its ACK timeout off and max_rd_atomic 1, posts a 16 KiB Read, a
       one-packet Read and a Write, while six busy QPs keep other QPs waiting for slots and B's
       host returns 6 read beats per 1,000 cycles with ``TX_START`` 127, a response about every
       2,700 cycles. X's second Read must be read again from its SQ, which shows a give-back,
       X must send exactly two Read Requests and receive 17 responses, and its WQEs must
       succeed within 17 response times and 20,000 cycles
     - passes at seeds 1 and 2, done in about 49,400 cycles

Every top-level test also checks the request PSNs on the wire. A QP's PSN may move back only to
a PSN that a rewind cause allows: a sequence NAK, an RNR NAK, a Read response past the expected
response PSN, an ACK past an incomplete Read, or an ACK timeout after at least T - 1 ticks
without progress. A Read Request sent again at offset o makes the model expect that Read's
responses from o again, because the engine may have taken the earlier ones after it built the
request. The ACK timeout test also measures the expiry in scan ticks against T to
T + 2.

The test names of the design review and of the corner cases below are accepted as aliases
(err_flush_16, and the perf\_ names of the performance table).

Directed corner cases
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Unit test
     - Top-level test
   * - PSN wrap from 0xFFFFFF to 0 in the middle of a message
     - dv/unit/retx scenario traffic and dv/unit/resp, whose QPs start just below the wrap
     - psn_wrap, passes
   * - NAK naming the third packet of a five-packet Write
     - dv/unit/retx scenario nak_mid (one rewind at offset 2)
     - nak_third_of_five, passes
   * - lost Read response, forcing a duplicate Read
     - dv/unit/retx scenario lost_read (one rewind, one retry count)
     - lost_read_response, passes
   * - lost final ACK, forcing a timeout and a duplicate ACK
     - dv/unit/retx scenario lost_ack (one timeout rewind)
     - lost_final_ack_timeout, passes
   * - Modify to ERR with 16 WQEs in flight
     - dv/unit/retx scenario flush (a full ring flushed in order)
     - modify_err_16_inflight, passes

Design review tests
~~~~~~~~~~~~~~~~~~~

Each row of "Design review" names the unit and top-level tests that cover it. The top-level tests
that the review asks for and that are not written yet are host_errors and rst_write_fence. They
are planned. Runs at the parameter ends are planned for the top level too.

Performance
~~~~~~~~~~~

Each performance test measures at the stream ports and fails below its target.

.. list-table::
   :header-rows: 1
   :widths: 30 24 30 16

   * - Figure
     - Test
     - Condition
     - Status
   * - 237 payload bits per cycle
     - perf_4k_64qp (perf_write4k_64qp)
     - 4 KiB Writes, PMTU 4,096, 64 QPs, 400-cycle read latency, 50,000 cycles
     - measured 239.2 with no frame aborted, meets the target
   * - 1 packet per 4 cycles per direction
     - perf_64b_256qp (perf_write64_256qp)
     - 64-byte inline Writes, 256 QPs, 16 WQEs per doorbell
     - measured 1.11 per 4 cycles, meets the target
   * - 1 packet per 4 cycles on one QP
     - perf_64b_1qp (perf_write64_one_qp)
     - 64-byte inline Writes, 2-cycle link each way, round trip reported
     - measured 1.09 per 4 cycles, round trip 58.7 mean and 64 worst (budget 64), meets the target
   * - 64 cycles plus one read latency
     - perf_nak_retransmit (perf_nak_latency)
     - five-packet Write, NAK for packet 3, no other QP sending
     - measured 437 cycles, meets the target
   * - none, reported only
     - perf_nak_loaded
     - as perf_nak_retransmit, with 63 other QPs sending 4 KiB Writes
     - measured 727 and 735 cycles (seeds 1 and 2)

The unit testbenches of the read DMA, the builder, the receive unit, the responder, the tracker
and the scheduler measure their own parts of these figures, and the README gives the results.

Assertions
----------

Handshakes, FIFOs and invariants carry concurrent assertions in checker modules (rtl/check),
bound to each unit. Every unit testbench runs with its checkers bound, and lint reads them with
the whole design.

.. list-table::
   :header-rows: 1
   :widths: 24 58 18

   * - Checker
     - Main invariants
     - Status
   * - rcz_qpc_slice_chk
     - init sweep length, fixed latency and order, serial read-modify-write, stall only for a
       read at a full buffer, known outputs
     - exists
   * - rcz_fifo_chk
     - occupancy bounds, head word held until taken, known outputs
     - exists
   * - rcz_tx_mark_fifo_chk
     - stale and reset marks of each popped descriptor against a queue model, each mark kept
       while its descriptor waits
     - exists
   * - rcz_icrc_chk
     - input controls, result timing
     - exists
   * - rcz_dma_rd_chk
     - AXI address rules, burst table, ROB space, ready-beat counts, the ROB read kept on the
       longest-taking client
     - exists
   * - rcz_dma_wr_chk
     - input handshakes, request shapes, address and data channels, responses, error reports
     - exists
   * - rcz_tx_build_chk
     - MAC stream rules, per-QP PSN order between request frames with no epoch update of the QP
       between their starts, counted in 32 bits, request frames on the MAC port in the order
       they passed their epoch check, output queue and ICRC results, ready-beat counts, queue
       selection, retransmit descriptors taken only as their frames start, no request beat of a
       QP after the builder took a change that stops it, a request with a stale or reset mark
       dropped
     - exists
   * - rcz_rx_chk
     - known controls, output handshakes, no queue overflow, exactly one disposition per tag,
       the drain moving one tag at a time
     - exists
   * - rcz_resp_chk
     - handshakes, sweep, one WQE per fetch, credit-bounded output queues, the expected PSN
       moving only by commits (each PSN once and in order), MSN steps, read job ring bounds,
       commits in acceptance order, completions naming only committed requests unless marked
       aged, and marked aged only after more than 256 arrivals in the output queue, a WQE return
       changing the row only if no row reset of its QP came after its fetch command (counted in
       32 bits) and kept if none came
     - exists
   * - rcz_retx_chk
     - producer rules, sweep, handshakes, failed completions without opcode or length, op
       record aligned with both slices, exactly one disposition per response, ring invariants,
       a waiting start fewer than 8 releases behind its QP's bind epoch, completions naming
       only headers taken unless marked aged, and marked aged only after more than 256 arrivals
       in the completion queue, a broadcast that does not flush at once pushing nothing but a
       drained report or a waiting flush
     - exists
   * - rcz_rresp_chk
     - handshakes, reads within what the read DMA takes, no job past the fence before its
       writes are answered, job slots, rewinds naming a held job, no frame, new done report or
       QP error from a job that a row reset of its QP has passed (by a count of row resets per
       QP stamped on each job as it enters)
     - exists
   * - rcz_sq_sched_chk
     - handshakes, sweep, whole-WQE reads, payload reads within one packet, each QP once on
       its lists, one free per slot allocation, at most 240 chained slots per QP, slot states
       on walks and fetch returns, walks freeing only slots of their own QP, the segmenter
       sending only from FILLED slots of its QP
     - exists
   * - rcz_cq_chk
     - held completions and their aged flags, row reset taken at once, the CQE report raised
       while a CQE ahead of a row reset is on its way, slice latency, CQE writes
     - exists
   * - rcz_qpc_chk
     - command handshake, nothing leaves before the sweep ends, held events and MR writes, free
       list bounds, every error event and drained notice taken within the bound that
       "Command engine" in the architecture gives, no stale count lost, known outputs
     - exists
   * - rcz_csr_chk
     - closed port in the first cycle after reset, one request waiting behind the one answered,
       held doorbells and commands, event FIFO, irq, known outputs
     - exists

Proofs
------

make formal runs every .sby file in formal/. A proof that ends undecided fails, and each bounded
proof or cover search states its depth. The slice, responder, scheduler and completion
properties are also concurrent assertions in rcz_qpc_slice_chk, rcz_resp_chk, rcz_sq_sched_chk
and rcz_retx_compl_chk, so every simulation of those units, and every top-level test, checks
them. The PSN comparison properties are concurrent assertions in dv/unit/psn_cmp, which drives
the package's PSN functions at the full 24-bit width with random unwrapped counts, often near
zero, half the space and the whole space.

.. list-table::
   :header-rows: 1
   :widths: 34 22 28 16

   * - Property
     - Unit and files
     - Method and depth
     - Status
   * - PSN window comparison is correct across wrap
     - rcz_pkg PSN functions (psn_cmp.sby)
     - complete at depth 1 over all inputs, because the harness has no state
     - exists
   * - the forwarded slice pipeline equals a serial read-modify-write
     - rcz_qpc_slice at 4 QPs and at 8 QPs in 2 banks (qpc_slice.sby, qpc_slice_8qp.sby)
     - unbounded (property-directed reachability). A cover search to depth 30
       (qpc_slice_cover.sby) reaches a read at a full buffer and the longest stall
     - exists
   * - the responder commits each PSN at most once and in order
     - rcz_resp slice and modify stage at 4 QPs in 2 banks (resp_epsn.sby)
     - unbounded (property-directed reachability with abstraction). A cover search to depth 12
       (resp_epsn_cover.sby) reaches back-to-back commits on one QP and commits across the
       wrap
     - exists
   * - no completion precedes an ACK or MSN covering the WQE's last PSN, and completions leave in
       SSN order
     - rcz_retx front, PSN ring, state stage and output queues at 4 QPs and 4 WQEs in flight,
       over the serial read-modify-write, checked where completions enter the completion queue
       (retx_compl.sby). The completion queue's own order is checked only in simulation.
     - bounded, 10 cycles (BMC), which checks the completions of steps 8 and 9 only. A cover
       search to depth 12 (retx_compl_cover.sby) reaches success completions of a Write, a
       Send and a Read, a third completion in order, a flush and a WQE across the PSN wrap
     - exists
   * - no new Send is started past LSN, except the credit probe
     - rcz_sq_sched segmenter at the start decision (sq_lsn_gate.sby) and the modify stage's
       SSN, start count and LSN bookkeeping at 4 QPs (sq_lsn.sby)
     - sq_lsn_gate.sby unbounded (property-directed reachability), sq_lsn.sby unbounded
       (k-induction, depth stated in the file) over the serial read-modify-write that
       qpc_slice.sby proves the slice equal to. A cover search (sq_lsn_gate_cover.sby) reaches
       a Send start and a credit probe
     - exists
   * - Post Send is refused outside RTS and SQD
     - rcz_sq_sched slice, modify stage and lists at 4 QPs in 2 banks (sq_post_state.sby)
     - unbounded (property-directed reachability with abstraction). A cover search
       (sq_post_state_cover.sby) reaches refused and accepted doorbells
     - exists

Protocol models
---------------

make model compiles each Murphi model in model/ with rumur and runs it with a time limit of five
minutes. The models check ownership, data, order and deadlock at the smallest size at which
requests collide. The decisions the models forced are stated in the interface specification, and
the README of model/ says what each model leaves out.

.. list-table::
   :header-rows: 1
   :widths: 20 38 24 18

   * - Model
     - Contents
     - Leaves out
     - Status
   * - RC message protocol (rc_protocol.m)
     - one QP with requester and responder, a 2-packet Write, a Send and a 2-packet Read, a
       3-bit PSN with window 4, a link that drops, duplicates and reorders, coalesced ACK,
       sequence and RNR NAK, timeout, Read replay, retry exhaustion with flush
     - more QPs, the WQE pool, the drain tag and write fence, resets and Modify
     - exists, run
   * - slice pipeline (slice_pipeline.m)
     - rcz_qpc_slice cycle by cycle at six QPs in two banks, with write-back buffers of one or
       two entries and forwarding, and only the stalls and bypasses the architecture states
     - the owner's modify logic, commands and the init sweep, generations
     - exists, run

Each counterexample becomes a test. The slice model's four counterexample sequences (a buffered
write landing over a newer one, a read beside a full one-entry buffer, the longest stall, and a
buffer full of other QPs' writes) are replayed on QPs of one bank by dv/unit/qpc_slice, after
reset and inside traffic. The traces of the RC model are not replayed one by one. The rules they
forced are checked where a unit sees them, by the reference models in dv/unit/resp (NAK silence,
RNR NAKs, ACK state) and dv/unit/retx (RNR wait, rewind-pending, Read capping, retry counters,
ghost responses).

Coverage
--------

make coverage builds every unit testbench, once per parameter set, and the two-engine testbench
under Verilator with line coverage and the cover points on. The two-engine testbench is built
once at the default parameters and once at each parameter end of dv/top/top.mk. make coverage
runs each unit test at the seeds and parameter sets of make test, and each top-level test at the
seeds and parameter ends of make test, every run of one build sharing its binary and taking the
test and seed as plusargs. Flops start from random values drawn from the run's seed, as under
make test. Verilator draws its own random numbers, so a seed does not give the same stimulus as
on the simulator.

Verilator splits each build into C++ files of at most 20,000 statements and functions of at most
5,000, and the files are compiled by make's own job slots, so make -j bounds every compiler of
every build at once. Generated code is compiled at -O1 and code that runs once at -O0.

dv/coverage.py merges the counts with verilator_coverage and reports, for every RTL file of
rtl/rcz.f and in total, the lines and branches that ran. The bound checkers and the testbench are
not counted. A line counts when any coverage point that spans it ran. A branch is one arm of an
if, a case or a conditional operator, the implied else of an if included, as Verilator's line
coverage marks them. A point counts when it ran in any instance of its module. make coverage
fails below 90% of lines or of branches, on any run that fails (other than a known issue listed
by test and seed in the Makefile's TOP_KNOWN_FAIL, as for make test), on a cover point that never ran and is not a listed known
issue, and on an exclusion that no longer matches anything. dv/coverage_exclude.txt holds every
exclusion with its reason. The report is written to build/coverage/report.txt, with every line
and branch that did not run.

Verilator inlines a module task at each of its calls, functions and nested tasks included, and
it cannot split a process that waits. A testbench whose tasks call one another from many tests
therefore keeps them as methods of a class declared inside the testbench module, where each is
compiled once. The command engine, responder and scheduler testbenches do this. The simulator
seeds each process, and each static initializer, from the module's seed in the order they are
declared, and a new object takes a draw from the process that makes it. The responder and
scheduler testbenches therefore make their steps object in the clock's process, which draws
nothing, so every other process makes the same random draws as with module tasks, and every
seed gives the same log under the simulator.

Verilator applies two nonblocking writes of one variable in one time step in the order of their
statements, not in the order they ran. A testbench process that waits must therefore write a
handshake signal at most once a time step, or a valid dropped after one transfer and raised for
the next stays low under Verilator.

The cover points are cover properties in dv/cover, one file per unit, each bound into its unit.
A unit build takes the files of the units it contains, and the top-level build takes them all.
The cover properties of the checker modules count as well.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - Area
     - Cover points
     - Status
   * - context slice
     - forwarding from each stage and from the buffer, full buffer stall, same-bank conflict
     - exists
   * - PSN
     - wrap inside a message in the segmenter, responder and tracker
     - exists
   * - pool
     - each slot state transition, FETCHING to CANCELLED to FREE, RNR release of started WQEs
     - exists
   * - builder
     - each queue served, retransmit priority taken and deferred, underrun abort, threshold
       raised and stepped back, stale descriptor dropped, marked descriptor dropped
     - exists
   * - receive
     - each classification, each disposition kind, exception FIFO full
     - exists
   * - responder
     - each PSN class, each NAK code, duplicate Read replay, RQ fetch return meeting a Send
     - exists
   * - tracker
     - each rewind reason, rewind-pending suppression, RNR wait entered and left, retry and RNR
       counters at zero, ghost ACK
     - exists
   * - host DMA
     - all 16 read IDs in flight, the whole ROB allocated, an error delivered to each read
       client, a Read response waiting at the write fence
     - exists
   * - commands
     - Create, Query and Destroy completed, Modify into each state, a refused Modify, a bad QPN,
       bad attributes, no free QPN, a command during the init sweep, Destroy and QPN reuse
     - exists

Mutants
-------

make mutants applies one-line faults to a copy of the tree, one at a time, and runs each against
the unit test named for it. dv/mutants/draw.py drew the lines with shuf across the units, half of
them in control logic, and picked each fault from a fixed list of operators. dv/mutants/run.py
first checks that each named test passes unmutated, and fails if any mutant that is not waived
survives, or if more than two rows are waived.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operator
     - Change
   * - invert_if
     - the condition of an ``if`` becomes its negation
   * - drop_not
     - a ``!`` is removed
   * - swap_equality
     - ``==`` and ``!=`` exchanged
   * - swap_relational
     - ``<`` and ``<=``, or ``>`` and ``>=``, exchanged
   * - and_to_or
     - ``&&`` becomes ``||``
   * - drop_or_term
     - one term of an ``||`` removed
   * - off_by_one
     - a constant or a part-select bound changed by one
   * - swap_add_sub
     - ``+`` and ``-`` exchanged
   * - stuck_enable
     - a valid, enable or write strobe tied to 0 or 1

The table dv/mutants/table.csv holds each row's file, line, kind, operator, old text, new text and
catching test. It has 31 rows. One left it because it does not build, so 30 are active, 15 in
control logic and 15 in data. Two of them are waived as equivalent, each with its reason in the
table, and make mutants-equiv (dv/mutants/equiv.py) proves both. It applies each waived row to a
copy and compares it with the original in eqy, M29 in rcz_csr and M15 in the responder's modify
stage over a serial row store, and fails unless every partition is proved. The M29 run proves all
1,303 of its partitions, about 26 minutes on 4 jobs. The M15 run leaves the write enable unmatched,
because the mutant changes that net by design. It also leaves the read row, the new row and the
modify stage's own nets unmatched, and amends the outputs that alias fields of the read row with
their gold logic, so each stored row bit is proved with its whole read-modify-write loop. It proves
all 202 of its partitions in 79 minutes on 3 jobs, on a machine busy with other runs (82 minutes of
processor time). A row leaves the table only if it does not build or its line is gone, and later
draws only add rows. A survivor gets a new test or is proved equivalent with eqy or mcy. make ci
runs every active row, because all 13 RTL unit testbenches are listed. The results of the runs are
not kept in the repository.

Gate-level checks
-----------------

make gate runs the netlist that make synth writes, synthesizing it again first if the RTL, the
constraints or the synthesis script has changed since. The netlist runs under the simulator in
four states with the ASAP7 cell models and the RAM macro models of dv/asap7, without timing, so
every flop and RAM row starts at X. Its top module is renamed rcz_top_netlist, and
dv/gate/rcz_top.sv stands in for rcz_top with the RTL top's parameters. It refuses any values
but the defaults, at which the netlist is synthesized, and passes every port through.

The top-level test send_write_read_basic runs unchanged in the two-engine testbench
(dv/gate/top.f) with both engines as the netlist, at seeds 1 and 2. It passes under the rules of
make test, with every completion, the host memory and the capture checked.

The reset check (dv/gate/tb_reset.sv) holds the environment idle, with no valid input, every
ready input high and every data input at X. It runs four cycles with ``rst_n`` high and requires
at least one control output to be unknown, so a run that does not start from X fails. It then
applies reset as "Reset and the init sweep" in the interface specification gives. ``rst_n`` falls
between edges, and every control output must be 0 before the next edge and in each of the 8
cycles of reset. After ``rst_n`` rises, every control output must be 0 or 1 in each cycle up to
the sweep bound of max(NUM_QP, 1024) + 64 = 1,088 cycles. The outputs that an idle engine keeps
low must stay 0, ``mac_rx_tready`` must stay 0 until the synchronized reset is released, and it
must rise before the bound. The check prints each output at the release and at the end.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Outputs
     - Checked as
   * - ``mac_tx_tvalid``, ``exc_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
       ``m_axi_arvalid``, ``s_axil_bvalid``, ``s_axil_rvalid``, ``irq``
     - control, 0 in reset and known and 0 after it
   * - ``mac_rx_tready``, ``m_axi_bready``, ``m_axi_rready``, ``s_axil_awready``,
       ``s_axil_wready``, ``s_axil_arready``
     - control, 0 in reset and known after it
   * - ``tdata``, ``tkeep``, ``tlast`` and ``tuser`` of MAC transmit and the exception stream,
       the AW, W and AR fields of the AXI4 master, ``s_axil_bresp``, ``s_axil_rdata`` and
       ``s_axil_rresp``
     - data, which may be unknown while its valid is low. The check prints how many bits are
       unknown.

Neither check simulates timing, and both take the netlist before placement, so buffers and the
clock tree that layout adds are not simulated.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 14 52 18 16

   * - Target
     - Runs
     - When
     - Status
   * - lint
     - Verilator -Wall and slang on the whole design at each parameter end, checkers included,
       waivers with reasons
     - make ci
     - exists
   * - test
     - every unit testbench at its seeds and parameter sets, and every top-level test
     - make ci
     - exists
   * - elab
     - synthesis elaboration of the whole design, refusing latches, loops, undriven and multiply
       driven nets
     - make ci
     - exists
   * - mutants
     - the active rows of the mutant table
     - make ci
     - exists
   * - mutants-equiv
     - eqy equivalence of the waived mutant rows
     - by hand, outside CI
     - exists. M29 and M15 proved
   * - formal
     - every proof and cover search in formal/
     - make ci
     - exists
   * - model
     - the Murphi models
     - outside CI
     - exists
   * - coverage
     - the unit and top-level tests under Verilator against the coverage goal, and the cover
       points
     - make ci
     - exists
   * - synth
     - synthesis and timing of the full-size design
     - release
     - exists
   * - gate
     - a top-level test on the synthesized netlist, and its reset check from X
     - release
     - exists. Both pass
   * - pnr
     - synthesis, place and route of each unit, the checks of the routed layouts, the
       equivalence of each routed netlist, then make gate
     - release
     - exists. Every unit passes
