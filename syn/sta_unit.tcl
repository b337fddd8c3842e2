# Setup timing of one synthesized unit at the ASAP7 slow corner (times in ps).
# Environment: SYN_TOP, SYN_UNIT, SYN_OUT, SYN_LIB_DIR and SYN_CLOCK_PS.

set top $::env(SYN_TOP)
set unit $::env(SYN_UNIT)
set out $::env(SYN_OUT)
set lib_dir $::env(SYN_LIB_DIR)
set period $::env(SYN_CLOCK_PS)

foreach lib [list \
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib \
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] {
  read_liberty $lib_dir/$lib
}
read_verilog $out/netlist.v
link_design $top

# Every data port gets 20 % of the period outside the unit
set io_delay [expr {0.2 * $period}]
create_clock -name clk -period $period [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# The synchronous reset comes from the reset synchronizer and reaches every
# flop, so its tree is built in layout. We time data pins only before
# placement and leave the reset to the layout flow.
set_false_path -from [get_ports rst_n]

set worst [worst_slack -max]
set cells 0
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    incr cells
  }
}

set report [open $out/timing.rpt w]
puts $report "unit $unit"
puts $report "clock_period_ps $period"
puts $report "io_delay_ps $io_delay"
puts $report "worst_setup_slack_ps [format %.1f $worst]"
puts $report "cells $cells"
close $report

report_checks -path_delay max -format full_clock_expanded -digits 1 \
    -fields {fanout cap slew} >> $out/timing.rpt
report_tns -digits 1 >> $out/timing.rpt
report_check_types -max_slew -max_capacitance -violators >> $out/timing.rpt

puts "$unit WNS [format %.0f $worst] cells $cells"
