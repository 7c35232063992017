# Before the first layout step. laypnr's repairs keep to one side of each module port and add no
# ports, so that the routed netlist holds the units with the ports of the text. The stock
# floorplan step also removes logic that nothing reads, which takes away the drivers of unit
# outputs that the top leaves unread and leaves those ports undriven, so it is skipped here.
set_opt_config -keep_module_ports 1
proc eliminate_dead_logic {args} {
  puts "eliminate_dead_logic skipped: unit outputs keep their drivers"
}
