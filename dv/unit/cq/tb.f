-F ../../../rtl/common.f
../../../rtl/rcz_cq.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_qpc_slice_chk.sv
../../../rtl/check/rcz_qpc_slice_bind.sv
../../../rtl/check/rcz_cq_chk.sv
../../../rtl/check/rcz_cq_bind.sv
tb.sv
