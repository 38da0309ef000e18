# A failed read of WQEs that late ACKs complete, on the scheduler's own testbench

SEEDS := 1 2
PARAMS := default
ARGS := +phase=late_ack_read_error
DUT := rcz_sq_sched
