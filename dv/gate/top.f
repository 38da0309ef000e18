-F netlist.f
-F ../top/testbench.f
