source $::env(SCRIPTS_DIR)/load.tcl
if { [env_var_equals PNR_STAGE cts] } {
  load_design 4_cts.odb 4_cts.sdc
  estimate_parasitics -placement
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
}
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/pnr_summary.rpt w]

# logic cells and macros
set physical {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST}
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if { [string match BLOCK* $type] } {
    incr macros
  } elseif { [lsearch -exact $physical $type] < 0 } {
    incr cells
  }
}
puts $out "stage [expr {[env_var_equals PNR_STAGE cts] ? "cts" : "finish"}]"
puts $out "cells $cells"
puts $out "macros $macros"

# signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if { [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# worst and total negative slack of every corner and check
foreach scene {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -scenes $scene -path_delay $delay \
      -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $out "$scene $check none"
      continue
    }
    set worst [get_property [lindex $paths 0] slack]
    set total 0.0
    foreach path $paths {
      set slack [get_property $path slack]
      if { $slack < 0 } {
        set total [expr {$total + $slack}]
      }
    }
    puts $out [format "%s %s wns %.1f tns %.1f endpoints %d" \
      $scene $check $worst $total [llength $paths]]
  }
}

# register to register, apart from the port budgets
set paths [find_timing_paths -scenes WC -path_delay max -from [all_registers] \
  -to [all_registers] -sort_by_slack]
if { [llength $paths] > 0 } {
  puts $out [format "WC setup internal wns %.1f" [get_property [lindex $paths 0] slack]]
}

# five worst paths of each corner and check
foreach scene {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -scenes $scene -path_delay $delay \
      -group_path_count 5 -endpoint_path_count 1 -sort_by_slack]
    foreach path $paths {
      puts $out [format "path %s %s %.1f %s %s" $scene $check \
        [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

close $out
