-F ../../../rtl/common.f
../../../rtl/rcz_resp_pkg.sv
../../../rtl/rcz_resp_decode.sv
../../../rtl/rcz_resp_ring.sv
../../../rtl/rcz_resp_fetch.sv
../../../rtl/rcz_resp_modify.sv
../../../rtl/rcz_resp_out.sv
../../../rtl/rcz_resp.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_qpc_slice_chk.sv
../../../rtl/check/rcz_qpc_slice_bind.sv
../../../rtl/check/rcz_resp_chk.sv
../../../rtl/check/rcz_resp_bind.sv
tb.sv
