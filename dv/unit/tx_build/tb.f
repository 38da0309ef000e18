-F ../../../rtl/common.f
../../../rtl/rcz_crc32_table_pkg.sv
../../../rtl/rcz_tx_pkg.sv
../../../rtl/rcz_icrc.sv
../../../rtl/rcz_ipv4_csum.sv
../../../rtl/rcz_tx_epoch.sv
../../../rtl/rcz_tx_arbiter.sv
../../../rtl/rcz_tx_payload.sv
../../../rtl/rcz_tx_sequencer.sv
../../../rtl/rcz_tx_former.sv
../../../rtl/rcz_tx_output.sv
../../../rtl/rcz_tx_fence.sv
../../../rtl/rcz_tx_build.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_tx_mark_fifo_chk.sv
../../../rtl/check/rcz_tx_mark_fifo_bind.sv
../../../rtl/check/rcz_icrc_chk.sv
../../../rtl/check/rcz_icrc_bind.sv
../../../rtl/check/rcz_tx_build_chk.sv
../../../rtl/check/rcz_tx_build_bind.sv
tb.sv
