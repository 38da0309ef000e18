-F netlist.f
tb_reset.sv
