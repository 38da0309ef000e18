# Responder test settings

SEEDS := 1 2 3 19 27 28
# Run the default build, both ends of the QP range and both bank counts
PARAMS := default NUM_QP=64 NUM_QP=4096 BANKS=8
DUT := rcz_resp
