../../../rtl/rcz_pkg.sv
tb.sv
