-F ../../../rtl/common.f
../../../rtl/rcz_qpc_rules.sv
../../../rtl/rcz_qpc_freelist.sv
../../../rtl/rcz_qpc_pending.sv
../../../rtl/rcz_qpc_engine.sv
../../../rtl/rcz_qpc.sv
../../../rtl/rcz_csr.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_csr_chk.sv
../../../rtl/check/rcz_csr_bind.sv
../../../rtl/check/rcz_qpc_chk.sv
../../../rtl/check/rcz_qpc_bind.sv
tb_qpc_model_pkg.sv
tb.sv
