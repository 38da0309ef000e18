-F ../../rtl/rcz_check.f
-F testbench.f
