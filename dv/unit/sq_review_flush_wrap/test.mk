# A flush hand-over queued behind another QP's, held at the tracker's start port while its QP is
# created again 256 times, on the scheduler's own testbench
SEEDS := 1 2
PARAMS := default NUM_QP=64 WQE_INFLIGHT=4 WQE_INFLIGHT=64
ARGS := +phase=flush_queue_wrap
DUT := rcz_sq_sched
