# Before the first layout step. laypnr's repairs keep to one side of each module port and add no
# ports, so that the routed netlist holds the units with the ports of the text. The stock
# floorplan step also removes logic that nothing reads, which takes away the drivers of unit
# outputs that the top leaves unread and leaves those ports undriven, so it is skipped here.
set_opt_config -keep_module_ports 1
proc eliminate_dead_logic {args} {
  puts "eliminate_dead_logic skipped: unit outputs keep their drivers"
}

# The cells of the top that drive a unit port are kept as they are (dont_touch), and the driver
# of every unit input is recorded for msh_pnr_restore_inputs.tcl. Without dont_touch the
# floorplan's setup repair took out inverter pairs in front of the units and its tie repair
# replaced the top's tie cell, so that the recorded drivers of some inputs were gone. The nets
# stay free, so buffers and hold cells still go in on either side of a port, and a kept tie keeps
# all its loads.
proc msh_keep_unit_port_drivers {} {
  set top [[ord::get_db_block] getTopModule]
  set kept [dict create]
  foreach unit [$top getModInsts] {
    foreach port [$unit getModITerms] {
      set net [$port getModNet]
      if {$net eq "NULL"} {
        continue
      }
      foreach pin [$net getITerms] {
        set cell [$pin getInst]
        if {![$pin isOutputSignal] || [dict exists $kept [$cell getName]]} {
          continue
        }
        $cell setDoNotTouch 1
        dict set kept [$cell getName] 1
      }
    }
  }
  puts "dont_touch on [dict size $kept] cells of the top that drive unit ports"
}
msh_keep_unit_port_drivers

source [file join [file dirname [info script]] msh_pnr_unit_inputs.tcl]
msh_record_unit_inputs
