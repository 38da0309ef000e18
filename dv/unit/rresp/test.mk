# Read response engine test settings

SEEDS := 1 2 3
DUT := rcz_rresp
