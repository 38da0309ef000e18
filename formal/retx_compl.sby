# Tracker completions: every completion of the watched QP names its oldest started WQE that
# has not completed (SSN order), and one with success status only follows an ACK or a Read
# response that acknowledged that WQE's last PSN. Completions are checked as the state stage
# pushes them into the completion queue; the queue's own order is checked in simulation. The
# real front, PSN ring, state stage and output queues run at a 5-bit PSN, 4 QPs and 4 WQEs in
# flight, over the serial read-modify-write that qpc_slice.sby proves each slice equal to, with
# any stall pattern. Timer events, responses, the completion queue's drain and every output's
# ready are free. The watched QP follows the context unit's state machine with at most three
# row resets, and may also go straight from RST or INIT to RTS, which only adds cases and
# shortens the search. It follows the scheduler's rules: new WQEs start in RTS or SQD in index order on PSNs
# that follow on, within the 8-packet window and the ring, and flushed WQEs are handed over in
# ERR once every completion has left. Other QPs, and the scheduler's started end that a change
# into SQD waits for, are unconstrained. Tags, MSNs, slots, addresses
# and the upper length bits are tied to zero, and the arrival tag is 0 or 1, so a change into ERR
# flushes at once or waits and a waiting flush may start in any cycle. The tracker completes on
# PSN coverage alone, so the MSN takes no part. Bounded: checked by BMC to a depth of 10 cycles
# (steps 0 to 9). Reset, the first issue slot and the change to RTS take the first 3, a start
# and its ACK follow, and the ACK's completions enter the queue 4 cycles after it issues, so
# completions are checked in steps 8 and 9 only, after at most two responses behind the first
# starts. A single run to 11 cycles also passed, but its last step took longer than the first
# ten together.
# Property-directed reachability did not close the proof: without abstraction it was stopped
# at 50 minutes in frame 8, and with abstraction (-t) at 41 minutes in frame 8, neither having
# proved any assertion.

[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D RCZ_PSN_W=5 rcz_pkg.sv rcz_retx_pkg.sv rcz_fifo.sv rcz_retx_front.sv rcz_retx_ring.sv rcz_retx_step.sv rcz_retx_track.sv rcz_retx_emit.sv rcz_retx_compl_proof.sv --top rcz_retx_compl_proof
prep -top rcz_retx_compl_proof

[files]
../rtl/rcz_pkg.sv
../rtl/rcz_retx_pkg.sv
../rtl/rcz_fifo.sv
../rtl/rcz_retx_front.sv
../rtl/rcz_retx_ring.sv
../rtl/rcz_retx_step.sv
../rtl/rcz_retx_track.sv
../rtl/rcz_retx_emit.sv
rcz_retx_compl_proof.sv
