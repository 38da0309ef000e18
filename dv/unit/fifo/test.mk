# FIFO test settings
DUT := rcz_fifo
