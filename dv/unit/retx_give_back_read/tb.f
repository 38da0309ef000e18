-F ../../../rtl/common.f
../../../rtl/rcz_retx_pkg.sv
../../../rtl/rcz_retx_front.sv
../../../rtl/rcz_retx_ring.sv
../../../rtl/rcz_retx_step.sv
../../../rtl/rcz_retx_track.sv
../../../rtl/rcz_retx_address.sv
../../../rtl/rcz_retx_emit.sv
../../../rtl/rcz_retx_compl.sv
../../../rtl/rcz_retx_timer.sv
../../../rtl/rcz_retx.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_qpc_slice_chk.sv
../../../rtl/check/rcz_qpc_slice_bind.sv
../../../rtl/check/rcz_retx_chk.sv
../../../rtl/check/rcz_retx_bind.sv
../../../rtl/check/rcz_retx_compl_chk.sv
../../../rtl/check/rcz_retx_compl_bind.sv
../retx/tb_retx_model.sv
../retx/tb_retx_peer.sv
../retx/tb.sv
