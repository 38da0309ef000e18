-F ../../../rtl/common.f
../../../rtl/rcz_sq_pkg.sv
../../../rtl/rcz_sq_pool.sv
../../../rtl/rcz_sq_fetch.sv
../../../rtl/rcz_sq_walk.sv
../../../rtl/rcz_sq_emit.sv
../../../rtl/rcz_sq_flush.sv
../../../rtl/rcz_sq_plan.sv
../../../rtl/rcz_sq_modify.sv
../../../rtl/rcz_sq_lists.sv
../../../rtl/rcz_sq_sched.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_tx_mark_fifo_chk.sv
../../../rtl/check/rcz_tx_mark_fifo_bind.sv
../../../rtl/check/rcz_qpc_slice_chk.sv
../../../rtl/check/rcz_qpc_slice_bind.sv
../../../rtl/check/rcz_sq_sched_chk.sv
../../../rtl/check/rcz_sq_sched_bind.sv
../../../rtl/check/rcz_sq_flush_bind.sv
tb.sv
