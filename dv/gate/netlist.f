../../rtl/rcz_pkg.sv
rcz_top.sv
-F ../asap7/macros.f
