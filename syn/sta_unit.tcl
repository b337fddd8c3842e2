# Setup timing of one synthesized unit at the ASAP7 slow corner (times in ps).
# Environment: SYN_TOP, SYN_UNIT, SYN_OUT, SYN_LIB_DIR, SYN_MACRO_LIBS,
# SYN_CLOCK_PS, SYN_STATIC_INPUTS, SYN_KEEP, SYN_ABSTRACT and SYN_INPUT_GROUP.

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
  # Kept blocks that are not abstracted are read as netlists, and may contain
  # abstracted ones
  set keep_modules {}
  if {[info exists ::env(SYN_KEEP)]} {
    set keep_modules $::env(SYN_KEEP)
  }
  foreach module $keep_modules {
    if {[lsearch -exact $abstract $module] < 0} {
      read_verilog $out/$module.v
    }
  }
  read_verilog $out/top_netlist.v
} else {
  read_verilog $out/netlist.v
}
mark "link"
link_design $top

# Every data port gets 20 % of the period outside the unit, as the maximum
# delay, and none as the minimum
set io_delay [expr {0.2 * $period}]
set resets [get_ports -quiet *rst_n]
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $resets]]

# OpenSTA tags the arrival at each input port with the port's own input
# delay, and its search grows with the square of the number of such ports. A
# unit with SYN_INPUT_GROUP set is therefore searched once per group of that
# many inputs, from a cleared state, with the other inputs unconstrained.
# Every path from a flop is timed in every group and every path from an input
# in its own, so the worst slack and each port's slack are those of a single
# search with every input constrained.
set group_size [llength $data_inputs]
if {[info exists ::env(SYN_INPUT_GROUP)] && $::env(SYN_INPUT_GROUP) ne ""} {
  set group_size $::env(SYN_INPUT_GROUP)
}
set groups {}
for {set first 0} {$first < [llength $data_inputs]} {incr first $group_size} {
  lappend groups [lrange $data_inputs $first [expr {$first + $group_size - 1}]]
}

proc constrain {group_inputs} {
  global period io_delay resets data_inputs
  create_clock -name clk -period $period [get_ports clk]
  set_input_delay -max $io_delay -clock clk $group_inputs
  set_input_delay -min 0 -clock clk $group_inputs
  set_output_delay -max $io_delay -clock clk [all_outputs]
  set_output_delay -min 0 -clock clk [all_outputs]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
  set_load 3.898 [all_outputs]

  # The synchronous reset comes from the unit's own reset register in the
  # switch top and reaches every flop, so its tree is built in layout. We time
  # data pins only before placement and leave the resets to the layout flow.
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
}

# Search per group, keeping the worst slack and each port's slack
set worst {}
set worst_group 0
set port_slack [dict create]
set index 0
foreach group $groups {
  mark "search [expr {$index + 1}] of [llength $groups]"
  if {$index > 0} {
    sta::clear_sta
  }
  constrain $group
  set slack [worst_slack -max]
  if {$worst eq "" || $slack < $worst} {
    set worst $slack
    set worst_group $index
  }
  foreach port [concat $group [all_outputs]] {
    set name [get_full_name $port]
    set value [get_property $port slack_max]
    if {$value eq "INF"} {
      continue
    }
    if {![dict exists $port_slack $name] || $value < [dict get $port_slack $name]} {
      dict set port_slack $name $value
    }
  }
  incr index
}

# The path and violation reports come from the group with the worst slack
if {[llength $groups] > 1} {
  mark "search of group [expr {$worst_group + 1}] for the reports"
  sta::clear_sta
  constrain [lindex $groups $worst_group]
}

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
puts $report "input_groups [llength $groups]"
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
# with the port's own delay, and comes from the searches behind the worst
# slack above. A search per bus with -from or -to redid the whole search each
# time and did not finish at 32 ports on request aggregation. A port that
# reaches no flop and no output has an infinite slack.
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
    set port_name [get_full_name $port]
    if {[dict exists $port_slack $port_name]} {
      set slack [dict get $port_slack $port_name]
      if {$bus_slack eq "" || $slack < $bus_slack} {
        set bus_slack $slack
      }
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
