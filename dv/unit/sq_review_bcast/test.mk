# A start and a give-back request held at the tracker's start port while their QPs change into
# ERR, on the scheduler's own testbench
SEEDS := 1 2
PARAMS := default NUM_QP=64 WQE_INFLIGHT=4 WQE_INFLIGHT=64
ARGS := +phase=bcast_hold
DUT := rcz_sq_sched
