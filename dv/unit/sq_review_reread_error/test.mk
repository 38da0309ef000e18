# Read errors on WQEs read again after a timeout, one of them unstarted, and SQD during that read, on the scheduler's own testbench

SEEDS := 1 2
PARAMS := default NUM_QP=64 NUM_QP=4096 WQE_INFLIGHT=4 WQE_INFLIGHT=64
ARGS := +phase=reread_errors
DUT := rcz_sq_sched
