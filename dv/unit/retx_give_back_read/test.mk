# Give-back requests taken while a Read is outstanding, on the tracker's own testbench

SEEDS := 1 2 3
ARGS := +scenario=give_back
DUT := rcz_retx
