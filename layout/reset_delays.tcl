# The reset ports of a unit are driven by the reset synchronizers of
# cs_switch, which release them on an edge of their clock. Now that they are
# buffered, their false paths are lifted and they are timed as inputs of that
# clock, recovery and removal at every asynchronous clear included. The reset
# ports of cs_switch itself are asynchronous and stay false.
if {[current_design] ne "cs_switch"} {
  foreach {name clock} {rst_n clk presetn pclk} {
    set port [get_ports -quiet $name]
    set domain [get_clocks -quiet $clock]
    if {[llength $port] && [llength $domain]} {
      set period [get_property $domain period]
      unset_path_exceptions -from $port
      set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port
      set_input_delay -clock $domain -max [expr {0.2 * $period}] $port
      set_input_delay -clock $domain -min 50 $port
    }
  }
}
