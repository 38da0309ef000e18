# Write DMA test settings

SEEDS := 1 2 3
DUT := rcz_dma_wr
