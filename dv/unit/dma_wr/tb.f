-F ../../../rtl/common.f
../../../rtl/rcz_dma_wr.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_dma_wr_chk.sv
../../../rtl/check/rcz_dma_wr_bind.sv
tb.sv
