-F common.f
rcz_crc32_table_pkg.sv
rcz_icrc.sv
rcz_ipv4_csum.sv
rcz_dma_rd_split.sv
rcz_dma_rd_issue.sv
rcz_dma_rd_deliver.sv
rcz_dma_rd.sv
