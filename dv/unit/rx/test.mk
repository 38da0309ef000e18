# Read receive path test settings

# Build the scapy frames for both QP counts in the run folder, where the testbench reads them
PREPARE := python3 $(HERE)/model.py --output-dir .
PARAMS := default NUM_QP=64
SEEDS := 1 2
DUT := rcz_rx
