# Liberty timing model of one kept block at the ASAP7 slow corner, for a unit
# that is timed with its blocks abstracted (times in ps).
# Environment: SYN_MODULE, SYN_OUT, SYN_LIB_DIR, SYN_MACRO_LIBS and
# SYN_CLOCK_PS.

set module $::env(SYN_MODULE)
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
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty $lib_dir/$lib
}
read_verilog $out/$module.v
link_design $module

# The model holds the block's own delays only, so its ports get no external
# delay here. The unit run adds the delays and the loads of the unit around it.
create_clock -name clk -period $period [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

write_timing_model -library_name ${module}_model -cell_name $module $out/$module.lib

# Gate and flop counts, so that the unit run can report the whole unit
set cells 0
set flops 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  incr cells
  set ref [get_property $cell ref_name]
  if {[string match DFF* $ref] || [string match ASYNC_DFF* $ref]} {
    incr flops
  }
}
set count [open $out/$module.count w]
puts $count "cells $cells flops $flops"
close $count

puts "$module model cells $cells flops $flops"
