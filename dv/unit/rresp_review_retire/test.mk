# Jobs with payload read errors retiring while the command engine holds its error port, on the read response engine's own testbench

SEEDS := 1 2 3
ARGS := +phase=retire_held
DUT := rcz_rresp
