# Scheduler testbench, alone in the phase where a WQE read fails after its slot was given back
SEEDS := 1 2 3
PARAMS := default
ARGS := +phase=fetch_error_giveback
DUT := rcz_sq_sched
