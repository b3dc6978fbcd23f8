source [file join [file dirname [info script]] .. sta.tcl]

# register to register, apart from the port budgets
set paths [find_timing_paths -path_delay max -from [all_registers] -to [all_registers] \
             -sort_by_slack]
if {[llength $paths] == 0} {
  error "no register to register path"
}
set path [lindex $paths 0]
puts [format "register to register: %.1f %s %s" [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
