# Read DMA test settings

SEEDS := 1 2 3
