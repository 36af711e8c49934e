# Worst setup path between named groups of a flat netlist at one corner (make synth-proxy).
#
# Environment: as syn/sta.tcl (FA_STA_TOP, FA_STA_NETLIST, FA_STA_SDC, FA_STA_LIBS,
# FA_STA_OUT), and FA_STA_PAIRS: a list of "name from to" triples, from and to being patterns
# of cell or port names (instance paths stay in the flat names, so u_port.u_core.u_cmd.*
# are the flops of that unit). Writes <prefix>_paths.rpt: one line per pair with the worst
# setup slack in ps and the start and end point of that path.
suppress_msg 1110 1170 1211 1212

foreach lib $::env(FA_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FA_STA_NETLIST)
link_design $::env(FA_STA_TOP)
read_sdc $::env(FA_STA_SDC)
sta::set_recovery_removal_checks_enabled 0

proc fa_points {pattern} {
  set objs [get_cells -quiet $pattern]
  if {[llength $objs] == 0} {
    set objs [get_ports -quiet $pattern]
  }
  return $objs
}

set fh [open $::env(FA_STA_OUT)_paths.rpt w]
puts $fh "worst setup path per pair (ps): name, slack, start -> end"
foreach {name from to} $::env(FA_STA_PAIRS) {
  set f [fa_points $from]
  set t [fa_points $to]
  if {[llength $f] == 0 || [llength $t] == 0} {
    puts $fh [format "%-28s no such points" $name]
    continue
  }
  set pes [find_timing_paths -from $f -to $t -path_delay max -group_path_count 1]
  if {[llength $pes] == 0} {
    puts $fh [format "%-28s no path" $name]
    continue
  }
  set pe [lindex $pes 0]
  # The slack property is already in the user's time unit (ps).
  puts $fh [format "%-28s %8.1f  %s -> %s" $name [get_property $pe slack] \
    [get_full_name [get_property $pe startpoint]] [get_full_name [get_property $pe endpoint]]]
}
close $fh
