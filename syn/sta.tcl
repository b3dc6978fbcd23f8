# post-synthesis timing at the slow corner; the netlist path comes from the environment
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
foreach lib [list \
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    fakeregfile_128x64.lib fakeregfile_32x46.lib fakeram7_256x256.lib] {
  read_liberty $lib_dir/$lib
}
read_verilog $::env(NETLIST)
link_design [expr {[info exists ::env(STA_DESIGN)] ? $::env(STA_DESIGN) : "dcb_top"}]
read_sdc $::env(SDC_FILE)
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout} -digits 1
report_wns
report_tns

# worst endpoints with their start points, for sorting by unit
puts "worst paths: slack start end"
foreach path [find_timing_paths -path_delay max -group_path_count 200 -endpoint_path_count 1 \
                  -sort_by_slack] {
  puts [format "%.1f %s %s" [get_property $path slack] \
            [get_full_name [get_property $path startpoint]] \
            [get_full_name [get_property $path endpoint]]]
}

# units along the ten worst paths, taken from the instance path of every pin
puts "worst ten paths: slack start end units"
foreach path [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
                  -sort_by_slack] {
  set units {}
  foreach point [get_property $path points] {
    set unit [join [lrange [split [get_full_name [get_property $point pin]] /] 0 end-2] /]
    if {$unit eq ""} {
      set unit dcb_top
    }
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  puts [format "%.1f %s %s %s" [get_property $path slack] \
            [get_full_name [get_property $path startpoint]] \
            [get_full_name [get_property $path endpoint]] [join $units " > "]]
}
