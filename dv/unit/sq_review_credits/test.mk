# Sends at one ring of receive credits against Sends with credits to spare, on the scheduler's own testbench

SEEDS := 1 2
PARAMS := default
ARGS := +phase=hold_credits
DUT := rcz_sq_sched
