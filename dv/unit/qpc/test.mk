# Command engine test settings

# The default build and both ends of the QP range
PARAMS := default NUM_QP=64 NUM_QP=4096
SEEDS := 1 2
DUT := rcz_qpc
