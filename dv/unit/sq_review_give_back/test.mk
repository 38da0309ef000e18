# Two QPs stopped for silent peers at their ring, window or Read limits beside a QP that needs slots, on the scheduler's own testbench

SEEDS := 1 2
PARAMS := default NUM_QP=64 NUM_QP=4096 WQE_INFLIGHT=4 WQE_INFLIGHT=64 NUM_QP=64,WQE_INFLIGHT=64
ARGS := +phase=give_back
DUT := rcz_sq_sched
