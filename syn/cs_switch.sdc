set clk_period 2500
set pclk_period 2500
set io_share 0.2
set input_min 50
set output_min -25

# clocks
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  # a combinational part on its own is timed against a virtual clock
  create_clock -name clk -period $clk_period
}
set_clock_uncertainty -setup 125 [get_clocks clk]
set_clock_uncertainty -hold 25 [get_clocks clk]

# pclk has no phase relation to clk and may run at any rate up to that of
# clk, so it is timed at its fastest.
set has_pclk [llength [get_ports -quiet pclk]]
if {$has_pclk} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  set_clock_uncertainty -setup 125 [get_clocks pclk]
  set_clock_uncertainty -hold 25 [get_clocks pclk]
}

# port groups
proc ports_named {names} {
  set found {}
  foreach name $names {
    foreach port [get_ports -quiet $name] {
      lappend found $port
    }
  }
  return $found
}

proc ports_except {ports names} {
  set kept {}
  foreach port $ports {
    if {[lsearch -exact $names [get_name $port]] < 0} {
      lappend kept $port
    }
  }
  return $kept
}

set reset_names {rst_n presetn}
set apb_names {psel penable pwrite paddr pwdata pstrb prdata pready pslverr}

set reset_ports [ports_named $reset_names]
set clk_inputs [ports_except [all_inputs -no_clocks] [concat $reset_names $apb_names]]
set clk_outputs [ports_except [all_outputs] $apb_names]

# core ports
set_load 2 [all_outputs]

# The slot sideband inputs (ds_present, ds_attn_button, ds_mrl_open,
# ds_pwr_fault) are asynchronous but keep clk delays, so that a path that
# goes around their synchronizer is still timed.
if {[llength $clk_inputs]} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $clk_inputs
  set_input_delay -clock clk -max [expr {$io_share * $clk_period}] $clk_inputs
  set_input_delay -clock clk -min $input_min $clk_inputs
}
if {[llength $clk_outputs]} {
  set_output_delay -clock clk -max [expr {$io_share * $clk_period}] $clk_outputs
  set_output_delay -clock clk -min $output_min $clk_outputs
}

# apb ports
if {$has_pclk} {
  set pclk_inputs [ports_named {psel penable pwrite paddr pwdata pstrb}]
  set pclk_outputs [ports_named {prdata pready pslverr}]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $pclk_inputs
  set_input_delay -clock pclk -max [expr {$io_share * $pclk_period}] $pclk_inputs
  set_input_delay -clock pclk -min $input_min $pclk_inputs
  set_output_delay -clock pclk -max [expr {$io_share * $pclk_period}] $pclk_outputs
  set_output_delay -clock pclk -min $output_min $pclk_outputs
}

# The reset ports of cs_switch are asserted and released asynchronously, and
# their synchronizers are inside, so no path from them is timed. A unit's
# resets come from those synchronizers and are released on a clock edge, but
# they are unbuffered until placement, so their paths stay false until
# layout/reset_delays.tcl times them as inputs of their clock.
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}

# The first stage of every synchronizer wrapper (cs_sync, cs_rst_sync) samples
# another clock domain or an asynchronous slot input, and the second stage
# resolves its metastability. No path into a first stage is timed.
proc registers_named {pattern clocks} {
  set found {}
  foreach clock $clocks {
    foreach cell [all_registers -cells -clock $clock] {
      if {[regexp "(^|\[./\])($pattern)" [get_full_name $cell]]} {
        lappend found $cell
      }
    }
  }
  return $found
}

set first_stages [registers_named {sync_meta_q|rst_meta_q} [all_clocks]]
if {[llength $first_stages]} {
  set_false_path -to $first_stages
}

# The reset input of cs_rst_sync also clears its second stage at once. Where
# that reset comes from the other domain, its recovery check there is not
# timed, because the release reaches the domain through the first stage.
foreach clock [all_clocks] {
  set others {}
  foreach other [all_clocks] {
    if {[get_name $other] ne [get_name $clock]} {
      lappend others $other
    }
  }
  set second_stages [registers_named rst_out_q [list $clock]]
  if {[llength $others] && [llength $second_stages]} {
    set_false_path -from $others -to $second_stages
  }
}
