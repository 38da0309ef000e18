# SQD, timeouts and ERR while the segmenter holds a QP at its ring, on the scheduler's own testbench

SEEDS := 1 2
PARAMS := default WQE_INFLIGHT=4 WQE_INFLIGHT=64
ARGS := +phase=hold_abort
DUT := rcz_sq_sched
