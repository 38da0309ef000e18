# Scheduler testbench, alone in the phase where the give-back list's head is the only QP that
# waits for slots
SEEDS := 1 2
PARAMS := default NUM_QP=64 WQE_INFLIGHT=4 WQE_INFLIGHT=64
ARGS := +phase=give_back_order
DUT := rcz_sq_sched
