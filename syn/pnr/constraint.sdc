# Clock and boundary constraints of one unit, in ps. The unit is the design
# name less its _syn suffix, and the link tables follow syn/README.rst.

set clk_period 2353
set period $clk_period

create_clock -name clk -period $clk_period [get_ports clk]

# Link budget
#
# A link between two units is the driver's share, a wire allowance and the
# receiver's share. Every unit's tree hangs off one balanced clock at the
# top, so the flop on the far side of a pin sees the clock when the unit's
# own flops do. The pin delays are therefore taken from the clock at one flop
# of the unit (the first clock pin in name order), which is the ideal clock
# before the tree is built and that flop's insertion delay at each corner
# after. The unit's own skew against that flop is timed like any other.
set wire 235
set registered 150
# Links whose far side is not listed keep the synthesis budget of 20 % of
# the period outside the unit, plus the wire
set unlisted 470

# Link names driven from a flop, at most 150 ps after the clock (the chip
# pins are taken as registered outside the chip)
set registered_links {
  cell_beat_* cell_info* cell_abort cell_drop_credit_*
  lookup_queue* verdict_* rx_*
  commit_* no_buffer inc_* readout_beat* head_addr* head_fanout* order_*
  advance_* claim_* remove_* issue_*
  hold hold_* early_uc_* early_valid late_valid late_*_free
  req_class* req_level* req_count*
  xbar_beat* beat_* cell_poison bp* flush_done* flush_*_done*
  tx_* cfg_* port_up* flush_request* events_*
  paddr* psel penable pwrite pwdata* pstrb* pprot* pready prdata* pslverr irq*
}

# Links with logic on both sides: driver share and receiver share
set shared_links {
  lost_valid   {789 221}
  lookup_len*  {606 371}
  cell_avail*  {351 729}
  read_ready   {180 919}
  read_valid   {290 481}
  read_class*  {290 481}
  head_valid*  {166 258}
  free_*       {1143 0}
}

proc link_ports {direction patterns} {
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      if {[get_property $port direction] eq $direction} {
        lappend ports $port
      }
    }
  }
  return $ports
}

set clk_port [get_ports clk]
set resets [get_ports -quiet *rst_n]
set static_inputs [get_ports -quiet port_id*]

# Maximum delays, from the unlisted default down to the listed links
set inputs [delete_from_list [all_inputs] [concat $clk_port $static_inputs]]
set reference {}
set clock_pins {}
foreach pin [get_pins -quiet -of_objects [all_registers] -filter "is_clock==1"] {
  lappend clock_pins [get_full_name $pin]
}
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]
}

set_input_delay -max [expr {$unlisted + $wire}] -clock clk {*}$reference $inputs
set_output_delay -max [expr {$unlisted + $wire}] -clock clk {*}$reference [all_outputs]

# The reset pins are registered links too. In the switch top every unit's
# reset pin is driven by its own reset register placed beside the unit, and
# the net from the synchronizer to those registers is a whole-cycle path at
# the top.
set registered_inputs [concat [link_ports input $registered_links] $resets]
if {[llength $registered_inputs] > 0} {
  set_input_delay -max [expr {$registered + $wire}] -clock clk {*}$reference $registered_inputs
}
set registered_outputs [link_ports output $registered_links]
if {[llength $registered_outputs] > 0} {
  set_output_delay -max [expr {$period - $registered}] -clock clk {*}$reference $registered_outputs
}

foreach {pattern shares} $shared_links {
  lassign $shares driver receiver
  set shared_inputs [link_ports input [list $pattern]]
  if {[llength $shared_inputs] > 0} {
    set_input_delay -max [expr {$driver + $wire}] -clock clk {*}$reference $shared_inputs
  }
  set shared_outputs [link_ports output [list $pattern]]
  if {[llength $shared_outputs] > 0} {
    set_output_delay -max [expr {$receiver + $wire}] -clock clk {*}$reference $shared_outputs
  }
}

# Minimum delays. An input may change at the far flop's clock edge, which
# takes the driver's clock-to-output and logic as zero, and an output must
# hold until that edge.
set_input_delay -min 0 -clock clk {*}$reference $inputs
set_output_delay -min 0 -clock clk {*}$reference [all_outputs]

# port_id is tied to a constant at every per-port instance, so no path
# starts at it. It still takes the unlisted delays, so that every port but
# the clock has both a minimum and a maximum delay.
if {[llength $static_inputs] > 0} {
  set_input_delay -max [expr {$unlisted + $wire}] -clock clk {*}$reference $static_inputs
  set_input_delay -min 0 -clock clk {*}$reference $static_inputs
  set_false_path -from $static_inputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
