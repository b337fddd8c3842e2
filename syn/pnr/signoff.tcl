# Sign-off figures of a finished layout, read by syn/pnr_report.py. Runs as
# the flow's RUN_SCRIPT on 6_final.odb and the extracted parasitics, so it
# can be run again without the flow (syn/pnr.mk).

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(PNR_SIGNOFF) w]

# Cells of the netlist, without fill, tap and decap cells
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
puts $report "cells $cells"
puts $report "macros $macros"

foreach clock [all_clocks] {
  puts $report [format "clock %s period %.2f" [get_name $clock] [get_property $clock period]]
}

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -scene $corner]
  set hold [sta::worst_slack -min -scene $corner]
  puts $report [format "corner %s setup %.2f hold %.2f" $corner $setup $hold]
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# Port delays
#
# OpenSTA has no command that reads an input or output delay back, so the
# constraints it holds are written out with write_sdc and its delay commands
# are replayed in an interpreter of their own, which records the edges and
# min/max of every port. Every other command of the file is ignored there.
set sdc_copy $::env(OBJECTS_DIR)/signoff_ports.sdc
write_sdc -no_timestamp $sdc_copy

# Objects named in a delay command, as port/<name> or pin/<name>
proc delay_objects {word} {
  set objects {}
  foreach item $word {
    if {[string match port/* $item] || [string match pin/* $item]} {
      lappend objects $item
    } elseif {[llength $item] == 1 && [lindex $item 0] eq $item} {
      error "signoff: cannot read object $item of a delay command"
    } else {
      lappend objects {*}[delay_objects $item]
    }
  }
  return $objects
}

proc record_delay {kind args} {
  global port_delays
  set edges {rise fall}
  set bounds {min max}
  set words {}
  for {set index 0} {$index < [llength $args]} {incr index} {
    set word [lindex $args $index]
    switch -- $word {
      -rise { set edges rise }
      -fall { set edges fall }
      -min { set bounds min }
      -max { set bounds max }
      -clock - -reference_pin { incr index }
      -add_delay - -clock_fall - -network_latency_included - -source_latency_included {}
      default {
        if {[string index $word 0] eq "-"} {
          error "signoff: unknown option $word of set_${kind}_delay"
        }
        lappend words $word
      }
    }
  }
  if {[llength $words] != 2} {
    error "signoff: cannot read set_${kind}_delay $args"
  }
  foreach object [delay_objects [lindex $words 1]] {
    if {![string match port/* $object]} {
      error "signoff: set_${kind}_delay on $object, not on a port"
    }
    foreach edge $edges {
      foreach bound $bounds {
        dict set port_delays [string range $object 5 end] $kind $edge $bound 1
      }
    }
  }
}

set port_delays [dict create]
set replay [interp create]
$replay eval {
  proc unknown {args} {}
  proc get_ports {args} {
    return [lmap name [lindex $args end] {string cat port/ $name}]
  }
  proc get_pins {args} {
    return [lmap name [lindex $args end] {string cat pin/ $name}]
  }
}
$replay alias set_input_delay record_delay input
$replay alias set_output_delay record_delay output
$replay eval [list source $sdc_copy]
interp delete $replay

set ports 0
set missing {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {$name eq "clk" || [$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  incr ports
  switch [$bterm getIoType] {
    INPUT { set kinds input }
    OUTPUT { set kinds output }
    default { set kinds {input output} }
  }
  set lacks {}
  foreach kind $kinds {
    foreach edge {rise fall} {
      foreach bound {min max} {
        if {![dict exists $port_delays $name $kind $edge $bound]} {
          lappend lacks $kind-$edge-$bound
        }
      }
    }
  }
  if {[llength $lacks] > 0} {
    lappend missing [list $name $lacks]
  }
}
puts $report "ports $ports without_delay [llength $missing]"
foreach entry [lrange $missing 0 19] {
  puts $report "without_delay [lindex $entry 0] [join [lindex $entry 1] ,]"
}

puts $report "end"
close $report
