# Send scheduler test settings

SEEDS := 1 2 3
PARAMS := default NUM_QP=64 NUM_QP=4096 WQE_INFLIGHT=4 WQE_INFLIGHT=64
DUT := rcz_sq_sched
