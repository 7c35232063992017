# Driver of every unit input port, recorded before the floorplan and used again before the
# routed netlist is written.
#
# Where laypnr gives a net of the top a new driver net (a buffer or hold cell behind the driver,
# a removed inverter pair, a new tie), it moves the module ports that have loads inside the unit
# and leaves the unit inputs that nothing inside reads on the old net, which then has no driver in
# the written netlist. The equivalence job of the top compares every unit input, so before
# write_verilog each such input is put back on the net of its recorded driver.

set ::msh_unit_inputs_file $::env(RESULTS_DIR)/msh_unit_inputs.txt

proc msh_modnet_driven {net} {
  foreach pin [$net getITerms] {
    if {[$pin isOutputSignal]} {
      return 1
    }
  }
  foreach port [$net getBTerms] {
    if {[$port getIoType] eq "INPUT"} {
      return 1
    }
  }
  foreach unit_pin [$net getModITerms] {
    if {[[$unit_pin getChildModBTerm] getIoType] eq "OUTPUT"} {
      return 1
    }
  }
  return 0
}

proc msh_modnet_driver {net} {
  foreach pin [$net getITerms] {
    if {[$pin isOutputSignal]} {
      return [list cell [[$pin getInst] getName] [[$pin getMTerm] getName]]
    }
  }
  foreach port [$net getBTerms] {
    if {[$port getIoType] eq "INPUT"} {
      return [list port [$port getName] {}]
    }
  }
  foreach unit_pin [$net getModITerms] {
    if {[[$unit_pin getChildModBTerm] getIoType] eq "OUTPUT"} {
      return [list unit [[$unit_pin getParent] getName] [$unit_pin getName]]
    }
  }
  return {}
}

proc msh_unit_inputs {} {
  set top [[ord::get_db_block] getTopModule]
  set inputs {}
  foreach unit [$top getModInsts] {
    foreach unit_pin [$unit getModITerms] {
      set net [$unit_pin getModNet]
      if {$net ne "NULL" && [[$unit_pin getChildModBTerm] getIoType] eq "INPUT"} {
        lappend inputs $unit $unit_pin $net
      }
    }
  }
  return $inputs
}

proc msh_record_unit_inputs {} {
  set records [open $::msh_unit_inputs_file w]
  set count 0
  foreach {unit unit_pin net} [msh_unit_inputs] {
    set driver [msh_modnet_driver $net]
    if {$driver ne {}} {
      puts $records [list [$unit getName] [$unit_pin getName] {*}$driver]
      incr count
    }
  }
  close $records
  puts "recorded the drivers of $count unit inputs"
}

proc msh_driver_modnet {kind name pin_name} {
  set block [ord::get_db_block]
  switch -- $kind {
    cell {
      set cell [$block findInst $name]
      if {$cell eq "NULL"} {
        return NULL
      }
      set pin [$cell findITerm $pin_name]
      return [expr {$pin eq "NULL" ? "NULL" : [$pin getModNet]}]
    }
    port {
      set port [$block findBTerm $name]
      return [expr {$port eq "NULL" ? "NULL" : [$port getModNet]}]
    }
    unit {
      set unit [[$block getTopModule] findModInst $name]
      if {$unit eq "NULL"} {
        return NULL
      }
      set unit_pin [$unit findModITerm $pin_name]
      return [expr {$unit_pin eq "NULL" ? "NULL" : [$unit_pin getModNet]}]
    }
  }
  return NULL
}

# Only inputs that nothing inside reads are moved. One with loads stays and is counted, because
# its loads sit on a net of the database that the move would not follow.
proc msh_restore_unit_inputs {} {
  set top [[ord::get_db_block] getTopModule]
  set drivers [dict create]
  set records [open $::msh_unit_inputs_file r]
  while {[gets $records line] >= 0} {
    dict set drivers [lrange $line 0 1] [lrange $line 2 end]
  }
  close $records

  set moved 0
  set left 0
  foreach {unit unit_pin net} [msh_unit_inputs] {
    if {[msh_modnet_driven $net]} {
      continue
    }
    set inner [[$unit_pin getChildModBTerm] getModNet]
    set read_inside [expr {$inner ne "NULL"
      && [llength [$inner getITerms]] + [llength [$inner getModITerms]] > 0}]
    set key [list [$unit getName] [$unit_pin getName]]
    set driver_net NULL
    if {!$read_inside && [dict exists $drivers $key]} {
      set driver_net [msh_driver_modnet {*}[dict get $drivers $key]]
    }
    # Module nets follow the flat nets in laypnr, so the pin is moved by connect_pin
    if {$driver_net eq "NULL"
        || [catch {connect_pin [$driver_net getName] [join $key /]} connected]
        || !$connected} {
      puts "unit input [join $key /] stays on [$net getName], which has no driver"
      incr left
      continue
    }
    incr moved
  }
  puts "moved $moved unit inputs back to their drivers' nets, $left left without a driver"
}
