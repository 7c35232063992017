# Before the final report writes the routed netlist: unit inputs that no net of the top drives go
# back onto their recorded drivers' nets (msh_pnr_unit_inputs.tcl).
source [file join [file dirname [info script]] msh_pnr_unit_inputs.tcl]
msh_restore_unit_inputs
