# Read ICRC test settings

# Build the scapy frames in the run folder, where the testbench reads them
PREPARE := python3 $(HERE)/model.py --output frames.hex
ARGS := +frames=frames.hex
DUT := rcz_icrc
