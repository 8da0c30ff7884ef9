# worst slack of every path group, or of the group named, which must itself
# be in the report
proc worst_of {delay corner {group ""}} {
  set options {}
  if {$group ne ""} {
    set options [list -path_group $group]
  }
  sta::redirect_string_begin
  report_checks -path_delay $delay -corner $corner -format slack_only {*}$options
  set text [sta::redirect_string_end]
  set worst ""
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(\S+)\s+(-?[0-9.]+)\s*$} $line -> name slack]} {
      if {$group ne "" && $name ne $group} {
        continue
      }
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$worst eq ""} {
    return none
  }
  return $worst
}

set out [open $::env(REPORTS_DIR)/signoff.txt w]
foreach corner $::env(CORNERS) {
  puts $out "setup_slack $corner [worst_of max $corner]"
  puts $out "hold_slack $corner [worst_of min $corner]"
  puts $out "recovery_slack $corner [worst_of max $corner asynchronous]"
  puts $out "removal_slack $corner [worst_of min $corner asynchronous]"
}

# Every asynchronous set or clear that no tie cell holds must have a recovery
# and a removal check, except in the synchronizer wrappers, whose paths are
# false by the constraints.
set checked 0
set unchecked 0
foreach pin [all_registers -async_pins] {
  if {[regexp {(^|[./])(sync_meta_q|rst_meta_q|rst_out_q)} [get_full_name $pin]]} {
    continue
  }
  set tied 0
  foreach net [get_nets -quiet -of_objects $pin] {
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
        set tied 1
      }
    }
  }
  if {[get_property $pin slack_max] ne "INF" && [get_property $pin slack_min] ne "INF"} {
    incr checked
  } elseif {!$tied} {
    incr unchecked
  }
}
puts $out "checked_resets $checked"
puts $out "unchecked_resets $unchecked"

# a net with more than one pin and no wire is not routed
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
puts $out "instances [llength [$block getInsts]]"
close $out
