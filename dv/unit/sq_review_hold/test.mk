# SQD, timeouts, ERR and a row reset while the segmenter holds a QP at its ring, on the scheduler's own testbench

SEEDS := 1 2
PARAMS := default NUM_QP=64 NUM_QP=4096 WQE_INFLIGHT=4 WQE_INFLIGHT=64
ARGS := +phase=hold_abort
DUT := rcz_sq_sched
