# Run the default build and both ends of the QP range
PARAMS := default NUM_QP=64 NUM_QP=4096
DUT := rcz_qpc_slice
