# Setup timing of one synthesized unit at the ASAP7 slow corner (times in ps).
# Environment: SYN_TOP, SYN_UNIT, SYN_OUT, SYN_LIB_DIR, SYN_MACRO_LIBS,
# SYN_CLOCK_PS, SYN_STATIC_INPUTS and SYN_ABSTRACT.

set top $::env(SYN_TOP)
set unit $::env(SYN_UNIT)
set out $::env(SYN_OUT)
set lib_dir $::env(SYN_LIB_DIR)
set period $::env(SYN_CLOCK_PS)

# Wall-clock marks in the log show where a long run spends its time
proc mark {text} {
  puts "mark [clock format [clock seconds] -format %H:%M:%S] $text"
}

mark "libraries"

foreach lib [list \
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib \
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] {
  read_liberty $lib_dir/$lib
}
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty $lib_dir/$lib
}
# Kept blocks listed in SYN_ABSTRACT are read as the timing models that
# syn/sta_model.tcl wrote, and the unit's own netlist around them
set abstract {}
if {[info exists ::env(SYN_ABSTRACT)]} {
  set abstract $::env(SYN_ABSTRACT)
}
set block_cells [dict create]
set block_flops [dict create]
foreach module $abstract {
  read_liberty $out/$module.lib
  set count [open $out/$module.count r]
  set fields [split [string trim [read $count]]]
  close $count
  dict set block_cells $module [lindex $fields 1]
  dict set block_flops $module [lindex $fields 3]
}
if {[llength $abstract] > 0} {
  read_verilog $out/top_netlist.v
} else {
  read_verilog $out/netlist.v
}
mark "link"
link_design $top

# Every data port gets 20 % of the period outside the unit, as the maximum
# delay, and none as the minimum
set io_delay [expr {0.2 * $period}]
mark "constraints"
create_clock -name clk -period $period [get_ports clk]
set resets [get_ports -quiet *rst_n]
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $resets]]
set_input_delay -max $io_delay -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# The synchronous resets come from the reset synchronizers and reach every
# flop, so their trees are built in layout. We time data pins only before
# placement and leave the resets to the layout flow.
if {[llength $resets] > 0} {
  set_false_path -from $resets
}

# The port number of a per-port unit is a constant at its instance
foreach name $::env(SYN_STATIC_INPUTS) {
  set static [get_ports -quiet $name]
  if {[llength $static] == 0} {
    set static [get_ports -quiet "$name\\\[*\\\]"]
  }
  if {[llength $static] > 0} {
    set_false_path -from $static
  }
}

mark "search"
set worst [worst_slack -max]
mark "count"
set cells 0
set flops 0
set macros 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {[dict exists $block_cells $ref]} {
    incr cells [dict get $block_cells $ref]
    incr flops [dict get $block_flops $ref]
    continue
  }
  incr cells
  if {[string match DFF* $ref] || [string match ASYNC_DFF* $ref]} {
    incr flops
  } elseif {[string match fake* $ref]} {
    incr macros
  }
}

set report [open $out/timing.rpt w]
puts $report "unit $unit"
puts $report "clock_period_ps $period"
puts $report "io_delay_ps $io_delay"
puts $report "worst_setup_slack_ps [format %.1f $worst]"
puts $report "cells $cells"
puts $report "flops $flops"
puts $report "macros $macros"
close $report

mark "reports"
report_checks -path_delay max -format full_clock_expanded -digits 1 \
    -fields {fanout cap slew} >> $out/timing.rpt
report_tns -digits 1 >> $out/timing.rpt
report_check_types -max_slew -max_capacitance -violators >> $out/timing.rpt

# Logic between each port and the nearest flop, per bus, from the worst slack
# through the bus: an input's figure is the period less its external delay
# and slack, and so includes the setup of the capturing flop or the internal
# delay of a block model. A port with at most 150 ps (a clock-to-output and a
# buffer or two) is counted as registered, so the unit on the other side of
# it has the whole period less its own share.
#
# The slack of a port is that of the worst path starting or ending there,
# with the port's own delay, and comes from the search behind the worst slack
# above. A search per bus with -from or -to redid the whole search each time
# and did not finish at 32 ports on the match engine and request aggregation.
# A port that reaches no flop and no output has an infinite slack.
mark "boundary"
set bus_ports [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  if {$name ne "clk" && ![string match *rst_n $name]} {
    dict lappend bus_ports $name $port
  }
}
set boundary [open $out/boundary.rpt w]
puts $boundary [format "%-28s %-6s %10s %s" port dir "logic_ps" kind]
foreach name [lsort [dict keys $bus_ports]] {
  set ports [dict get $bus_ports $name]
  set direction [get_property [lindex $ports 0] direction]
  set bus_slack {}
  foreach port $ports {
    # OpenSTA gives an input that drives nothing a slack of minus its input
    # delay, so a port whose net has no pin is passed over.
    set net [get_nets -quiet [get_full_name $port]]
    if {[llength $net] == 0 || [llength [get_pins -quiet -of_objects $net]] == 0} {
      continue
    }
    set slack [get_property $port slack_max]
    if {$slack ne "INF" && ($bus_slack eq "" || $slack < $bus_slack)} {
      set bus_slack $slack
    }
  }
  if {$bus_slack eq ""} {
    puts $boundary [format "%-28s %-6s %10s %s" $name $direction - unconstrained]
    continue
  }
  set logic [expr {$period - $io_delay - $bus_slack}]
  set kind [expr {$logic <= 150.0 ? "registered" : "logic"}]
  puts $boundary [format "%-28s %-6s %10.1f %s" $name $direction $logic $kind]
}
close $boundary

puts "$unit WNS [format %.0f $worst] cells $cells flops $flops macros $macros"
