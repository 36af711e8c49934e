# Fife-AHCI timing constraints for the ASAP7 flow (times in ps, capacitances in fF).
#
# One file for both shipped tops and for any unit synthesized on its own: the clock ports and
# the clock of every other port are found by name (tables below), the crossing exceptions by
# the instance names of the common cells. The core clock period comes first in this file
# because the flow takes its mapping target from the first period it finds here.
set clk_period 2000.0
set link_clk_period 6667.0

# Boundary budget. The SoC registers both sides of every interface of the block (AXI register
# slices towards the interconnect, the PCS flops of the PHY), so the outside part of each
# boundary path is a clock-to-output or a setup time plus top-level wiring: 20% of the period
# of the port's clock. The block keeps 80% for its own logic on a registered boundary and 60%
# on a path that goes straight from an input to an output.
set io_fraction 0.2
set io_driver_cell BUFx2_ASAP7_75t_R
set io_driver_pin Y
set io_load 3.9 ;# four minimum buffer inputs, the load the flow's mapping assumes

set fa_design [current_design]

# Number of bits of bus port <bus> (0 if it is not a bus). Patterns of the form bus[*] are
# avoided: OpenROAD fails on them when no such bus exists.
proc fa_bus_width {bus} {
  set n 0
  foreach p [get_ports -quiet ${bus}*] {
    set re "^$bus"
    append re {\[[0-9]+\]$}
    if {[regexp $re [get_full_name $p]]} {
      incr n
    }
  }
  return $n
}

# ---------------------------------------------------------------------------------------------
# Clocks
# ---------------------------------------------------------------------------------------------
# Units of the link domain: their clk port is the port's phy_clk.
set fa_link_domain_units {fa_link fa_link_* fa_oob}
set fa_is_link_unit 0
foreach u $fa_link_domain_units {
  if {[string match $u $fa_design]} {
    set fa_is_link_unit 1
  }
}

set fa_core_clocks {}
set fa_link_clocks {}
set fa_clock_ports {}
set fa_num_ports 0
if {$fa_is_link_unit} {
  create_clock -name phy_clk -period $link_clk_period [get_ports clk]
  lappend fa_link_clocks phy_clk
  lappend fa_clock_ports clk
} else {
  if {[llength [get_ports -quiet clk]]} {
    create_clock -name clk -period $clk_period [get_ports clk]
    lappend fa_core_clocks clk
    lappend fa_clock_ports clk
  }
  # phy_clk of the tops (one bit per port), of fa_port (one bit), link_clk of fa_port_cdc.
  # Synthesis flattens the tops' unpacked port arrays into buses with element p in bit (or
  # chunk) NP-1-p; the clocks are named after the element, phy_clk_<p>.
  set fa_num_ports [fa_bus_width phy_clk]
  foreach p [get_ports -quiet {phy_clk* link_clk}] {
    set pname [get_full_name $p]
    if {[regexp {^phy_clk\[([0-9]+)\]$} $pname -> bit]} {
      set cname phy_clk_[expr {$fa_num_ports - 1 - $bit}]
    } else {
      set cname $pname
    }
    create_clock -name $cname -period $link_clk_period $p
    lappend fa_link_clocks $cname
    lappend fa_clock_ports $pname
  }
}
# The element order is checked: the registers that phy_clk_<p> clocks are those of port p.
foreach c $fa_link_clocks {
  if {[regexp {^phy_clk_([0-9]+)$} $c -> p]} {
    set regs [all_registers -clock [get_clocks $c] -cells]
    if {[llength $regs] && [string first "g_port\[$p\]" [get_full_name [lindex $regs 0]]] < 0} {
      error "fa_ahci.sdc: $c clocks [get_full_name [lindex $regs 0]], not port $p"
    }
  }
}
if {[llength $fa_core_clocks] + [llength $fa_link_clocks] == 0} {
  error "fa_ahci.sdc: no clock port found in $fa_design"
}

# clk and every phy_clk come from different sources with no phase relation. OpenSTA drops
# every path between asynchronous groups, exceptions included, unless -allow_paths is given:
# with it the groups still mark the clocks as unrelated while the paths stay timed, so that
# the crossings below get their maximum delays. A crossing path outside the common cells is
# then timed against the closest pair of edges of the two clocks, which leaves it almost no
# time: it fails and shows up in the reports, as it should.
set fa_all_clocks [concat $fa_core_clocks $fa_link_clocks]
if {[llength $fa_all_clocks] > 1} {
  set group_args {}
  foreach c $fa_all_clocks {
    lappend group_args -group [get_clocks $c]
  }
  set_clock_groups -name fa_async_clocks -asynchronous -allow_paths {*}$group_args
}

# ---------------------------------------------------------------------------------------------
# Boundary: input and output delays on every port but the clocks
# ---------------------------------------------------------------------------------------------
# Ports in a link domain, as name prefixes with the clock they belong to; every other port
# belongs to the core clock (or, in a link-domain unit, to its only clock).
set fa_port_rules {}
if {$fa_design eq "fa_port" || $fa_design eq "fa_port_proxy_syn"} {
  lappend fa_port_rules phy_tx_o phy_clk phy_rx_i phy_clk
} elseif {$fa_design eq "fa_port_cdc"} {
  foreach pfx {link_rst_n lrx_ ltx_ ltxs_ levt_i lsts_i lctl_o} {
    lappend fa_port_rules $pfx link_clk
  }
}
set fa_default_clock [lindex $fa_all_clocks 0]

# The PHY bundles of the tops, phy_tx_o and phy_rx_i, are buses of NP equal chunks, chunk k
# being port NP-1-k (see the clocks above) in phy_clk_<NP-1-k>.
proc fa_port_clock {name rules default} {
  global fa_num_ports
  if {$fa_num_ports > 0 && [regexp {^(phy_tx_o|phy_rx_i)\[([0-9]+)\]$} $name -> bus bit]} {
    global fa_bus_widths
    if {![dict exists $fa_bus_widths $bus]} {
      dict set fa_bus_widths $bus [fa_bus_width $bus]
    }
    set chunk [expr {[dict get $fa_bus_widths $bus] / $fa_num_ports}]
    return phy_clk_[expr {$fa_num_ports - 1 - $bit / $chunk}]
  }
  foreach {pfx clock} $rules {
    if {[string equal -length [string length $pfx] $pfx $name]} {
      return $clock
    }
  }
  return $default
}

set fa_bus_widths [dict create]
set fa_in_ports [dict create]
set fa_out_ports [dict create]
foreach p [all_inputs] {
  set pname [get_full_name $p]
  if {[lsearch -exact $fa_clock_ports $pname] < 0} {
    dict lappend fa_in_ports [fa_port_clock $pname $fa_port_rules $fa_default_clock] $p
  }
}
foreach p [all_outputs] {
  dict lappend fa_out_ports [fa_port_clock [get_full_name $p] $fa_port_rules \
    $fa_default_clock] $p
}
dict for {c ports} $fa_in_ports {
  set period [get_property [get_clocks $c] period]
  set_input_delay [expr {$io_fraction * $period}] -clock [get_clocks $c] $ports
  set_driving_cell -lib_cell $io_driver_cell -pin $io_driver_pin $ports
}
dict for {c ports} $fa_out_ports {
  set period [get_property [get_clocks $c] period]
  set_output_delay [expr {$io_fraction * $period}] -clock [get_clocks $c] $ports
  set_load $io_load $ports
}

# ---------------------------------------------------------------------------------------------
# Reset
# ---------------------------------------------------------------------------------------------
# rst_n is asserted asynchronously and released through fa_rst_sync in every domain (the core
# reset synchronizer in the top, one link reset synchronizer per port, driven by the core
# reset). Those synchronizers have a constant D input, so the only paths into them end at
# their asynchronous reset pins, and their two flops take up the metastability of the release:
# no path into a reset synchronizer is timed. The synchronized resets they drive are timed as
# recovery and removal checks in their own domain once the reset trees are buffered; before
# placement only data pins are timed (the reset nets are still unbuffered then).
set fa_rst_sync_cells [get_cells -quiet {*u_core_rst.* *u_link_rst.*}]
if {[llength $fa_rst_sync_cells]} {
  set_false_path -to $fa_rst_sync_cells
}

# ---------------------------------------------------------------------------------------------
# Clock-domain crossings
# ---------------------------------------------------------------------------------------------
# Every crossing goes through a common cell. Each crossing path gets a maximum delay of one
# period of the destination clock, without clock latency (OpenSTA's -ignore_clock_latency
# stands for -datapath_only), so that the data settles within one destination cycle:
# - into the first flop (meta_q) of every fa_sync_2ff: levels, toggles and gray pointers. The
#   gray pointers of fa_async_fifo (u_sync_wr_ptr, u_sync_rd_ptr) get the shorter of the two
#   periods, so that the skew between their bits stays below one source cycle and the
#   destination never sees two pointer steps out of order;
# - out of the holding registers of fa_event_sync (src_xfer_q) and fa_bus_sync (src_hold_q),
#   which the destination reads only after the synchronized request shows them stable;
# - out of the flop array of the fa_async_fifo RAM (u_ram.g_flops.mem_q), which the read side
#   reads only after the synchronized write pointer has passed the word. A RAM mapped to a
#   register-file macro needs no exception: the macro's read data is timed from its read
#   clock only.
# Hold checks between unrelated clocks have no meaning (no fixed edge pair exists); the first
# synchronizer flop takes whatever arrives, so they are not timed.
proc fa_cell_clock {cell} {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
    set clocks [get_property $pin clocks]
    if {[llength $clocks]} {
      return [get_name [lindex $clocks 0]]
    }
  }
  return ""
}

# Cells matching a pattern, by the clock that clocks them: a dict clock -> cells.
proc fa_cells_by_clock {patterns exclude} {
  set by_clock [dict create]
  foreach cell [get_cells -quiet $patterns] {
    set skip 0
    foreach x $exclude {
      if {[string match $x [get_full_name $cell]]} {
        set skip 1
      }
    }
    if {!$skip} {
      dict lappend by_clock [fa_cell_clock $cell] $cell
    }
  }
  return $by_clock
}

set fa_gray_sync_patterns {*.u_sync_wr_ptr.meta_q* *.u_sync_rd_ptr.meta_q*}
set fa_meta_cells [fa_cells_by_clock {*.meta_q*} \
  [concat $fa_gray_sync_patterns {*u_core_rst.* *u_link_rst.*}]]
set fa_gray_cells [fa_cells_by_clock $fa_gray_sync_patterns {}]
set fa_hold_cells [fa_cells_by_clock {*.src_xfer_q* *.src_hold_q* *.u_ram.*mem_q*} {}]

# Crossings exist only between the core clock and a link clock; a path between two link
# clocks would be a design error and stays timed (and failing) against the edge pairs.
foreach src $fa_all_clocks {
  foreach dst $fa_all_clocks {
    set src_is_core [expr {[lsearch -exact $fa_core_clocks $src] >= 0}]
    set dst_is_core [expr {[lsearch -exact $fa_core_clocks $dst] >= 0}]
    if {$src_is_core == $dst_is_core} {
      continue
    }
    set src_period [get_property [get_clocks $src] period]
    set dst_period [get_property [get_clocks $dst] period]
    set gray_period [expr {min($src_period, $dst_period)}]
    if {[dict exists $fa_meta_cells $dst]} {
      set_max_delay -ignore_clock_latency -from [get_clocks $src] \
        -to [dict get $fa_meta_cells $dst] $dst_period
    }
    if {[dict exists $fa_gray_cells $dst]} {
      set_max_delay -ignore_clock_latency -from [get_clocks $src] \
        -to [dict get $fa_gray_cells $dst] $gray_period
    }
    if {[dict exists $fa_hold_cells $src]} {
      set_max_delay -ignore_clock_latency -from [dict get $fa_hold_cells $src] \
        -to [get_clocks $dst] $dst_period
    }
    set_false_path -hold -from [get_clocks $src] -to [get_clocks $dst]
  }
}
