# Rochlitz-RDMA unit timing constraints

# Clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Time the ports against the registers of the neighbouring units, which share this clock
# The virtual clock stands for those registers, so the layout gives it the arrival of the clock
# tree at this unit's own registers. Ports timed against the clock port itself would see every
# capture register a whole tree latency late, which pads each input path for hold.
create_clock -name clk_ports -period $clock_period

# Give the logic outside every data port at most a fifth of the period and at least 50 ps
set port_delay_max [expr {$clock_period * 0.2}]
set port_delay_min 50
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_delay_max -clock clk_ports $data_inputs
set_input_delay -min $port_delay_min -clock clk_ports $data_inputs
set_output_delay -max $port_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $port_delay_min -clock clk_ports [all_outputs]

# Leave reset recovery and removal untimed only in synthesis before placement, which sets
# rcz_pre_placement, because the reset tree is not built until placement
if {[info exists rcz_pre_placement] && $rcz_pre_placement} {
  set_false_path -to [all_registers -async_pins]
}
