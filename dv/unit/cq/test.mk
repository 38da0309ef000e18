# Completion queue test settings

SEEDS := 1 2 3
DUT := rcz_cq
