-F ../../../rtl/common.f
../../../rtl/rcz_tx_pkg.sv
../../../rtl/rcz_dma_rd_split.sv
../../../rtl/rcz_dma_rd_issue.sv
../../../rtl/rcz_dma_rd_deliver.sv
../../../rtl/rcz_dma_rd.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_dma_rd_chk.sv
../../../rtl/check/rcz_dma_rd_bind.sv
tb.sv
