source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_1_pre_repair_hold_setup.odb 4_1_pre_repair_hold_setup.sdc
estimate_parasitics -placement

set margin $::env(HOLD_SLACK_MARGIN)
set report [open $::env(REPORTS_DIR)/4_hold_before_repair.txt w]

# PIN CLASSES
proc clock_arrival {pin} {
  if {$pin eq "" || $pin eq "NULL"} {
    return ""
  }
  return [get_property $pin arrival_min_rise]
}

proc clock_pin_of {pin} {
  set inst [get_cells -of_objects $pin]
  foreach name {CLK A_CLK B_CLK} {
    set clock_pin [get_pins -quiet [get_full_name $inst]/$name]
    if {[llength $clock_pin] == 1} {
      return $clock_pin
    }
  }
  return ""
}

proc is_macro_pin {pin} {
  set inst [get_cells -quiet -of_objects $pin]
  if {[llength $inst] == 0} {
    return 0
  }
  return [string match RM_* [get_property $inst ref_name]]
}

proc pin_kind {pin} {
  if {[llength [get_ports -quiet [get_full_name $pin]]] == 1} {
    return port
  }
  if {[is_macro_pin $pin]} {
    return macro
  }
  return register
}

# PATH CLASSES
# Cells between start and end, apart from the buffers and inverters that
# placement has already put on the net
proc logic_depth {path_end} {
  set logic 0
  foreach point [lrange [get_property $path_end points] 1 end-1] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set ref [get_property [get_cells -of_objects $pin] ref_name]
    if {![regexp {^sg13g2_(buf|inv|dlygate)} $ref]} {
      incr logic
    }
  }
  return $logic
}

proc path_group {path_end start start_kind end end_kind} {
  if {$start_kind eq "port"} {
    set from [expr {[get_full_name $start] eq "i_rst_n" ? "port i_rst_n" : "data input"}]
  } else {
    set from $start_kind
  }
  set to [expr {$end_kind eq "port" ? "output port" : $end_kind}]
  set logic [logic_depth $path_end]
  if {$start_kind eq "register" && $end_kind eq "register"
      && [get_full_name [get_cells -of_objects $start]] eq [get_full_name [get_cells -of_objects $end]]} {
    set shape "own loop"
  } elseif {$logic == 0} {
    set shape "no logic"
  } else {
    set shape "logic"
  }
  return "$from|$to|$shape"
}

# Latency difference between capture and launch, or the capture latency for a port
proc path_skew {path_end start start_kind end_kind} {
  if {$end_kind eq "port"} {
    return ""
  }
  set capture [clock_arrival [get_property $path_end endpoint_clock_pin]]
  if {$start_kind eq "port"} {
    return $capture
  }
  set launch [clock_arrival [clock_pin_of $start]]
  if {$launch eq "" || $capture eq ""} {
    return ""
  }
  return [expr {$capture - $launch}]
}

proc report_corner {report corner margin} {
  set path_ends [find_timing_paths -path_delay min -corner $corner -slack_max $margin \
    -group_path_count 1000000 -endpoint_path_count 1]
  array set count {}
  array set failing {}
  array set worst {}
  array set skews {}
  array set example {}
  array set owners {}

  # GROUP ENDPOINTS
  foreach path_end $path_ends {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    set slack [get_property $path_end slack]
    set start_kind [pin_kind $start]
    set end_kind [pin_kind $end]
    set key [path_group $path_end $start $start_kind $end $end_kind]
    if {![info exists count($key)]} {
      set count($key) 0
      set failing($key) 0
      set worst($key) $slack
      set skews($key) {}
      set example($key) "[get_full_name $start] -> [get_full_name $end]"
    }
    incr count($key)
    if {$slack < 0.0} {
      incr failing($key)
    }
    if {$slack < $worst($key)} {
      set worst($key) $slack
      set example($key) "[get_full_name $start] -> [get_full_name $end]"
    }
    set skew [path_skew $path_end $start $start_kind $end_kind]
    if {$skew ne ""} {
      lappend skews($key) $skew
    }
    if {[lindex [split $key |] 2] eq "no logic" && $start_kind eq "register"} {
      regsub {(\[[0-9]+\])*(\$.*)?/[A-Z_]+$} [get_full_name $end] "" owner
      if {![info exists owners($owner)]} {
        set owners($owner) 0
      }
      incr owners($owner)
    }
  }

  # TABLE
  puts $report [format "%s corner: %d endpoints with hold slack under %.3f ns before repair" \
    $corner [llength $path_ends] $margin]
  puts $report [format "%-12s %-12s %-9s %9s %9s %8s %9s %9s  %s" from to shape endpoints \
    "below 0" worst "skew min" "skew med" "worst path"]
  foreach key [lsort [array names count]] {
    lassign [split $key |] from to shape
    set sorted [lsort -real $skews($key)]
    set skew_min -
    set skew_median -
    if {[llength $sorted] > 0} {
      set skew_min [format %.3f [lindex $sorted 0]]
      set skew_median [format %.3f [lindex $sorted [expr {[llength $sorted] / 2}]]]
    }
    puts $report [format "%-12s %-12s %-9s %9d %9d %8.3f %9s %9s  %s" $from $to $shape \
      $count($key) $failing($key) $worst($key) $skew_min $skew_median $example($key)]
  }

  # REGISTERS WITHOUT LOGIC BETWEEN
  set ranked {}
  foreach {owner number} [array get owners] {
    lappend ranked [list $owner $number]
  }
  puts $report "register-to-register endpoints without logic, by capturing register:"
  foreach entry [lrange [lsort -integer -decreasing -index 1 $ranked] 0 29] {
    puts $report [format "  %6d  %s" [lindex $entry 1] [lindex $entry 0]]
  }
  puts $report ""
}

# REPORT
foreach corner $::env(CORNERS) {
  report_corner $report $corner $margin
}
puts $report "Skew is the capture clock latency less the launch latency, and for a port the capture latency."
close $report
