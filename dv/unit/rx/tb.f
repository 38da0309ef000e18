-F ../../../rtl/common.f
../../../rtl/rcz_crc32_table_pkg.sv
../../../rtl/rcz_icrc.sv
../../../rtl/rcz_ipv4_csum.sv
../../../rtl/rcz_rx_pkg.sv
../../../rtl/rcz_rx_ingress.sv
../../../rtl/rcz_rx_classify.sv
../../../rtl/rcz_rx_exc.sv
../../../rtl/rcz_rx_disp.sv
../../../rtl/rcz_rx_drain.sv
../../../rtl/rcz_rx.sv
../../../rtl/check/rcz_fifo_chk.sv
../../../rtl/check/rcz_fifo_bind.sv
../../../rtl/check/rcz_icrc_chk.sv
../../../rtl/check/rcz_icrc_bind.sv
../../../rtl/check/rcz_rx_chk.sv
../../../rtl/check/rcz_rx_bind.sv
tb.sv
