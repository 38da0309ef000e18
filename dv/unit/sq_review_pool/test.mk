# A QP at its ring limit beside a QP that needs slots, on the scheduler's own testbench

SEEDS := 1 2
PARAMS := default WQE_INFLIGHT=4 WQE_INFLIGHT=64
ARGS := +phase=hold_pool
DUT := rcz_sq_sched
