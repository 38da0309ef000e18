-F ../../../rtl/common.f
../../../rtl/rcz_crc32_table_pkg.sv
../../../rtl/rcz_icrc.sv
../../../rtl/rcz_ipv4_csum.sv
../../../rtl/check/rcz_icrc_chk.sv
../../../rtl/check/rcz_icrc_bind.sv
tb.sv
