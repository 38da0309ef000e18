# Tracker test settings: both ends of the QP and ring ranges, flops from random values
SEEDS := 1 2 3
PARAMS := default WQE_INFLIGHT=4 WQE_INFLIGHT=64 NUM_QP=64 NUM_QP=4096
DUT := rcz_retx
