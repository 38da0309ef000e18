-F ../../../rtl/common.f
../../../rtl/rcz_rresp.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_rresp_chk.sv
../../../rtl/check/rcz_rresp_bind.sv
../rresp/tb.sv
