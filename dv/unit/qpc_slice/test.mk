# Run the default build, both ends of the QP range and a one-entry write-back buffer
PARAMS := default NUM_QP=64 NUM_QP=4096 WBB_DEPTH=1
DUT := rcz_qpc_slice
