# Synthesis of one receiver build at the slow corner, with its timing reports.
# Words: build folder, top module, file list, constraints, thread count, and optionally a folder for
# the inner stages, which also writes the reference for an equivalence check (ref.v).
# The Liberty and LEF files come from the environment (MSH_LIBS, MSH_LEFS), standard cells first.
# MSH_KEEP_MODULES, where set, names the modules that stay whole with the ports of the text.

lassign $argv out_dir top file_list sdc_file threads stages_dir

# File lists: -f nesting, +define+, +incdir+, // comments
proc read_file_list {list_path} {
  global rtl_files rtl_defines rtl_includes
  set handle [open $list_path r]
  set text [read $handle]
  close $handle
  regsub -all -line {//.*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      read_file_list [lindex $words $i]
    } elseif {[string match "+define+*" $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} { lappend rtl_defines $define }
      }
    } elseif {[string match "+incdir+*" $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} { lappend rtl_includes $folder }
      }
    } else {
      lappend rtl_files $word
    }
  }
}

set rtl_files {}
set rtl_defines {MSH_SYNTHESIS}
set rtl_includes {}
read_file_list $file_list

# Libraries and layout views
set_thread_count $threads
read_liberty $::env(MSH_LIBS)
read_lef $::env(MSH_LEFS)

# Design
set read_options [list -top $top]
foreach define $rtl_defines { lappend read_options -define $define }
foreach folder $rtl_includes { lappend read_options -include $folder }
read_rtl {*}$read_options $rtl_files
if {[info exists ::env(MSH_KEEP_MODULES)] && $::env(MSH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -in_place $::env(MSH_KEEP_MODULES)
}
set_reset_inputs rst_n
set_design_rules -same_polarity
link_design $top
read_sdc $sdc_file

# gatesyn spends every slack of its layout estimate on area, and its own report of the netlist
# before repair (report_checks, fan-out wires) runs about 30% longer on arithmetic paths than that
# estimate. A derate of the estimate alone keeps that room; the reports are timed unchanged.
set_layout_estimate -figures {derate 0.3}

if {$stages_dir ne ""} {
  write_reference -findings $out_dir/ref.findings $out_dir/ref.v
  synthesize -stages $stages_dir
} else {
  synthesize
}
write_netlist $out_dir/$top.v

# Reports
report_results > $out_dir/results.rpt
report_memories > $out_dir/memories.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -group_path_count 20 -format end > $out_dir/worst_ends.rpt
report_checks -group_path_count 20 > $out_dir/worst_paths.rpt
report_check_types > $out_dir/design_rules.rpt
report_checks -slack_max 0 -group_path_count 1000000 -format end > $out_dir/failing_ends.rpt
