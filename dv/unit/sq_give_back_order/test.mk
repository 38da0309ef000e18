# Scheduler testbench, alone in the phases where the give-back list's head is the only QP that
# waits for slots, and where a give-back request meets long flush hand-overs while its QP's ACK
# timer releases
SEEDS := 1 2
PARAMS := default NUM_QP=64 WQE_INFLIGHT=4 WQE_INFLIGHT=64
ARGS := +phase=give_back_order
DUT := rcz_sq_sched
