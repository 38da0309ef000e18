# Rochlitz-RDMA unit timing constraints

# Clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Count port delays from the clock at one register of the unit, which stands for the registers of
# the neighbouring units on the same clock tree. Delays counted from the clock port would see
# every register here a whole tree latency late, and every input would be padded for hold.
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# Give the logic outside every data port at most a fifth of the period and at least 50 ps
set port_delay_max [expr {$clock_period * 0.2}]
set port_delay_min 50
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_delay_max -clock clk -reference_pin $port_reference $data_inputs
set_input_delay -min $port_delay_min -clock clk -reference_pin $port_reference $data_inputs
set_output_delay -max $port_delay_max -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $port_delay_min -clock clk -reference_pin $port_reference [all_outputs]

# Leave reset recovery and removal untimed only in synthesis before placement, which sets
# rcz_pre_placement, because the reset tree is not built until placement
if {[info exists rcz_pre_placement] && $rcz_pre_placement} {
  set_false_path -to [all_registers -async_pins]
}
