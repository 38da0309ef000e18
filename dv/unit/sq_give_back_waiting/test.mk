# Silent QPs idle with started WQEs fill the pool exactly, then each posts one more Write and
# waits for a slot, and a QP that needs slots must still get every one of them

SEEDS := 1 2
PARAMS := default
ARGS := +phase=give_back_waiting
DUT := rcz_sq_sched
