-F ../../../rtl/common.f
../../../rtl/check/rcz_qpc_slice_chk.sv
../../../rtl/check/rcz_qpc_slice_bind.sv
tb.sv
