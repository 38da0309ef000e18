# QPs stopped for silent peers fill the pool with started WQEs, and a QP that needs slots must
# get every one of them, on the scheduler's own testbench

SEEDS := 1 2
PARAMS := default NUM_QP=64 WQE_INFLIGHT=4 WQE_INFLIGHT=64
ARGS := +phase=give_back_all
DUT := rcz_sq_sched
