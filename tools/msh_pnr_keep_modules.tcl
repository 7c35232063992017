# Before the first layout step: laypnr's repairs keep to one side of each module port and add no
# ports, so that the routed netlist holds the units with the ports of the text.
set_opt_config -keep_module_ports 1
