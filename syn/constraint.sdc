# =============================================================================
# constraint.sdc : clocks, port delays and exceptions for fzo_top and its units
# =============================================================================

# Times in picoseconds
set clk_period          2600
set pclk_period         1040

# Port delays as fractions of the clock period
set io_max_fraction     0.20
set io_min_fraction     0.05

# =============================================================================
# Clocks
# =============================================================================

create_clock -name clk -period $clk_period [get_ports clk]

# Only the top and the host block have the APB clock
set host_present [expr {[llength [get_ports -quiet pclk]] > 0}]
if {$host_present} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
}

# The top takes rst_n straight from the pins into its reset synchronizer.
# A unit takes it from that synchronizer, released on clk.
set top_present [expr {[llength [get_cells -quiet -hierarchical *u_core_rst_sync*]] > 0}]

# =============================================================================
# Port groups
# =============================================================================

set clock_ports         {clk pclk}
set reset_ports         {rst_n presetn}
set host_input_ports    {psel penable pwrite paddr pwdata pstrb pprot}
set host_output_ports   {pready prdata pslverr}

proc fzo_bus_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

set core_inputs  {}
set host_inputs  {}
foreach port [all_inputs] {
  set name [fzo_bus_name $port]
  if {[lsearch -exact [concat $clock_ports $reset_ports] $name] >= 0} {
    continue
  }
  if {$host_present && [lsearch -exact $host_input_ports $name] >= 0} {
    lappend host_inputs $port
  } else {
    lappend core_inputs $port
  }
}
if {!$top_present} {
  lappend core_inputs [get_ports rst_n]
}

set core_outputs {}
set host_outputs {}
foreach port [all_outputs] {
  if {$host_present && [lsearch -exact $host_output_ports [fzo_bus_name $port]] >= 0} {
    lappend host_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# =============================================================================
# Port delays
# =============================================================================

set_input_delay  -clock clk  -max [expr {$io_max_fraction * $clk_period}]  $core_inputs
set_input_delay  -clock clk  -min [expr {$io_min_fraction * $clk_period}]  $core_inputs
set_output_delay -clock clk  -max [expr {$io_max_fraction * $clk_period}]  $core_outputs
set_output_delay -clock clk  -min [expr {$io_min_fraction * $clk_period}]  $core_outputs

if {$host_present} {
  set_input_delay  -clock pclk -max [expr {$io_max_fraction * $pclk_period}] $host_inputs
  set_input_delay  -clock pclk -min [expr {$io_min_fraction * $pclk_period}] $host_inputs
  set_output_delay -clock pclk -max [expr {$io_max_fraction * $pclk_period}] $host_outputs
  set_output_delay -clock pclk -min [expr {$io_min_fraction * $pclk_period}] $host_outputs
}

# =============================================================================
# Resets
# =============================================================================

# An asynchronous reset pin carries no timed path, because it reaches the
# logic only through a reset synchronizer. The released core reset of a unit
# has the port delays above, so its recovery and removal are timed.
set async_resets [get_ports -quiet presetn]
if {$top_present} {
  lappend async_resets [get_ports rst_n]
}
if {[llength $async_resets] > 0} {
  set_false_path -from $async_resets
}

# =============================================================================
# Clock crossing
# =============================================================================

proc fzo_pins {pattern names} {
  set pins {}
  foreach pin [get_pins -quiet -of_objects [get_cells -quiet -hierarchical $pattern]] {
    if {[lsearch -exact $names [get_property $pin lib_pin_name]] >= 0} {
      lappend pins $pin
    }
  }
  if {[llength $pins] == 0} {
    error "constraint.sdc: no pin $names on a cell matching $pattern"
  }
  return $pins
}

# The domains meet in the host block only, at the two synchronizers, the
# reset synchronizer of the host half and the two handshake buses.
if {$host_present} {
  # First flop of the request and acknowledge synchronizers
  set_false_path -to [fzo_pins *u_req_sync.stage_q?0?* D]
  set_false_path -to [fzo_pins *u_ack_sync.stage_q?0?* D]

  # The core reset asserts into every flop of this synchronizer at any time
  set_false_path -to [fzo_pins *u_link_rst_sync.stage_q* {RESETN SETN}]

  # The only other paths are the handshake buses, the command hold registers
  # into the core's command registers and the answer into PRDATA and PSLVERR.
  # Each bus is stable for two receiving cycles before its qualifier leaves
  # the synchronizer, so one receiving period bounds its skew. OpenSTA has no
  # -datapath_only, and -ignore_clock_latency does the same.
  set_max_delay  -ignore_clock_latency $clk_period  -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay  -ignore_clock_latency $pclk_period -from [get_clocks clk]  -to [get_clocks pclk]

  # Hold has no meaning between unrelated clocks
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk]  -to [get_clocks pclk]
}
