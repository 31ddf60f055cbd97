# ============================================================================
# bol_demod.sdc : clocks, port delays and exceptions
# ============================================================================
# Times are in picoseconds and loads in femtofarads, the units of the first
# library read. The same file constrains the top level and every unit, so
# ports are found by name and a port that a unit lacks is skipped.

# ============================================================================
# Budgets
# ============================================================================
set core_period      2500.0
set adc_period       20833.0

# shares of each clock period outside the block
set input_max_share  0.30
set input_min_share  0.02
set output_max_share 0.30
set output_min_share -0.02

set setup_margin     50.0
set hold_margin      10.0

set port_driver      BUFx2_ASAP7_75t_R
set port_load        4.0

# ============================================================================
# Clocks
# ============================================================================
create_clock -name clk -period $core_period [get_ports clk]

# ADC clocks are adc_clk at a unit and adc_clk[c] at the top level
set adc_clocks {}
set adc_channels 0
set adc_bus 0
if {[llength [get_ports -quiet {adc_clk[0]}]] > 0} {
  for {set channel 0} {$channel < 4} {incr channel} {
    set port [get_ports -quiet "adc_clk\[$channel\]"]
    if {[llength $port] == 0} {
      break
    }
    create_clock -name adc_clk$channel -period $adc_period $port
    lappend adc_clocks adc_clk$channel
    incr adc_channels
  }
  set adc_bus 1
} elseif {[llength [get_ports -quiet adc_clk]] > 0} {
  create_clock -name adc_clk0 -period $adc_period [get_ports adc_clk]
  lappend adc_clocks adc_clk0
  set adc_channels 1
}

set_clock_uncertainty -setup $setup_margin [all_clocks]
set_clock_uncertainty -hold $hold_margin [all_clocks]

# ============================================================================
# ADC ports
# ============================================================================
proc full_names {ports} {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return $names
}

set adc_inputs {}
for {set channel 0} {$channel < $adc_channels} {incr channel} {
  if {!$adc_bus} {
    set names [full_names [get_ports -quiet {adc_rst_n adc_i[*] adc_q[*]}]]
  } else {
    set width [expr {[llength [get_ports -quiet {adc_i[*]}]] / $adc_channels}]
    set names [list "adc_rst_n\[$channel\]"]
    for {set bit 0} {$bit < $width} {incr bit} {
      set index [expr {$channel * $width + $bit}]
      lappend names "adc_i\[$index\]" "adc_q\[$index\]"
    }
  }
  set ports [get_ports $names]
  set_input_delay -clock adc_clk$channel -max [expr {$input_max_share * $adc_period}] $ports
  set_input_delay -clock adc_clk$channel -min [expr {$input_min_share * $adc_period}] $ports
  set adc_inputs [concat $adc_inputs [full_names $ports]]
}

# ============================================================================
# Core ports
# ============================================================================
set skipped [concat $adc_inputs [full_names [get_ports -quiet {clk adc_clk adc_clk[*]}]]]
set core_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $skipped [get_full_name $port]] < 0} {
    lappend core_inputs $port
  }
}

# A neighbouring unit launches and captures these signals at the leaves of
# the core clock tree, one insertion delay after the edge at the clk port.
# The delays therefore count from the clock's arrival at a register clock
# pin of this unit. While clocks are ideal that is the port edge, and once
# the tree is built it carries the tree's insertion delay at each corner.
set core_leaves [lsort [full_names [all_registers -clock clk -clock_pins]]]
set core_reference {}
if {[llength $core_leaves] > 0} {
  set core_reference [list -reference_pin [get_pins [lindex $core_leaves 0]]]
}

set_input_delay -clock clk {*}$core_reference -max [expr {$input_max_share * $core_period}] $core_inputs
set_input_delay -clock clk {*}$core_reference -min [expr {$input_min_share * $core_period}] $core_inputs
set_output_delay -clock clk {*}$core_reference -max [expr {$output_max_share * $core_period}] [all_outputs]
set_output_delay -clock clk {*}$core_reference -min [expr {$output_min_share * $core_period}] [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# ============================================================================
# Exceptions
# ============================================================================
# Each ADC domain reaches the core only through its FIFO, whose Gray pointers
# pass two-flop synchronizers. The limit of one core period bounds the skew
# of each pointer and the settling of the FIFO word it points at. Hold has no
# meaning between unrelated clocks.
foreach clock $adc_clocks {
  set_max_delay $core_period -from [get_clocks $clock] -to [get_clocks clk]
  set_max_delay $core_period -from [get_clocks clk] -to [get_clocks $clock]
  set_false_path -hold -from [get_clocks $clock] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks $clock]
}

# Reset synchronizers (instances named u_rst_*) take their reset
# asynchronously and release it through their own two flops, so the reset
# pins of their flops are never timed.
set synchronizer_resets {}
foreach pin [all_registers -async_pins] {
  if {[string match *u_rst_* [get_full_name $pin]]} {
    lappend synchronizer_resets $pin
  }
}
if {[llength $synchronizer_resets] > 0} {
  set_false_path -to $synchronizer_resets
}

# Reset nets are unbuffered until placement, so before it only data pins are
# timed. The layout lifts this cut before the clock tree is built.
set_false_path -to [all_registers -async_pins]
