# units are ps and fF, as in the asap7 libraries
set clock_period 2600
set clock_port [get_ports i_clk]
create_clock -name clk -period $clock_period $clock_port

# Port delays are taken from the clock at a flop of the design rather than at
# i_clk, so that a neighbor on the same tree launches and captures when this
# design's flops do. Against the bare port, a built tree delays every capture by
# its insertion (in wb_ras about 70 at the fast corner and 140 at the slow one),
# which hold repair then fills with buffers at the edge. Before the tree is built
# the reference sees the ideal clock.
set clock_sinks [get_pins -quiet -of_objects [get_nets i_clk] -filter "direction == input"]
set registers [all_registers -edge_triggered -clock_pins]
set reference {}
foreach pin $clock_sinks {
  if {[lsearch -exact $registers $pin] >= 0} {
    set reference $pin
    break
  }
}
if {$reference eq {}} {
  set reference [lindex $registers 0]
}
set port_clock [list -clock clk -reference_pin $reference]

# budgets of the top's ports: neighbors launch from flops and capture into flops,
# and each keeps 30% of the cycle for its own logic and wire
set io_max [expr {0.30 * $clock_period}]
set input_budget {}
set output_budget {}

# The decode queue presents its lanes from flops, so a lane arrives after a
# slow-corner clock-to-Q (about 96) and a short wire, 150 in all. The queue takes
# ready into its next head pointer and next lanes, a five-way select behind a
# buffer tree to about 400 lane flops (about 175 for the tree, 80 for the select,
# 30 setup and 50 of wire), so ready must be valid 350 before the edge.
dict set input_budget i_dec_valid 150
dict set input_budget i_dec_uop 150
dict set output_budget o_dec_ready 350

# fastest launch is a bare fast-corner clock-to-q (about 34), after the tree
set input_min 30

# a capture flop of a neighbor needs up to 10 of hold at the fast corner
set output_min -10

# trees of two units built alone may differ by the fast-corner insertion of the wb_ras tree
set unit_skew 70

# Units laid out alone (DESIGN_NAME other than wb_top) take their port budgets
# from their instance in wb_top. A port tied to a top input keeps that input's
# delay and a port driving a top output keeps that output's delay. A port that
# reads a top output is budgeted like the outside neighbor, with the period
# less that output's delay. A port between two units, possibly through the
# top's glue, takes its point of the cycle from syn/budgets.tcl, bit by bit,
# which make budgets derives from the timing of the reduced build with its units
# kept as modules. The input side sees the point as input delay and the output
# side the rest of the period as output delay. The table also holds a port that
# drives or reads a top output when another unit is at the other end, and there
# it wins, because its point lies inside the top's budget and agrees with the
# other side. A port missing from both keeps half the period on each side. The
# glue of wb_top is timed in the synthesis of the whole build only.
set unit_max [expr {0.50 * $clock_period}]
set design wb_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
set build reduced
if {[info exists ::env(WB_BUILD)] && $::env(WB_BUILD) ne ""} {
  set build $::env(WB_BUILD)
}

# make budgets times the reduced build only, and the instances of another build
# have other port widths and units, so there every port between units keeps
# half the period on each side
set budget_build reduced

proc port_budget {port direction} {
  global io_max input_budget output_budget
  if {$direction eq "input" && [dict exists $input_budget $port]} {
    return [dict get $input_budget $port]
  }
  if {$direction eq "output" && [dict exists $output_budget $port]} {
    return [dict get $output_budget $port]
  }
  return $io_max
}

proc ports_of {name} {
  return [get_ports -quiet [list $name "$name\\\[*\\\]"]]
}

set data_inputs [delete_from_list [all_inputs] $clock_port]
set data_outputs [all_outputs]

if {$design eq "wb_top"} {
  set_input_delay -max $io_max {*}$port_clock $data_inputs
  set_output_delay -max $io_max {*}$port_clock $data_outputs
  dict for {name delay} $input_budget {
    set_input_delay -max $delay {*}$port_clock [ports_of $name]
  }
  dict for {name delay} $output_budget {
    set_output_delay -max $delay {*}$port_clock [ports_of $name]
  }
} else {
  set handle [open $::env(WB_RTL)/wb_top.sv r]
  set lines [split [read $handle] "\n"]
  close $handle

  # directions of the top's ports
  set top_ports {}
  foreach line $lines {
    if {[regexp {^\s*(input|output)\M.*\m([io]_\w+),?\s*$} $line -> direction name]} {
      dict set top_ports $name $direction
    }
    if {[regexp {^\s*\);} $line]} {
      break
    }
  }

  # ports of the unit's instance that connect to a top port
  set inside 0
  set found 0
  set tied {}
  foreach line $lines {
    if {!$inside && [regexp "^\\s*$design\\M" $line]} {
      set inside 1
      set found 1
      continue
    }
    if {$inside && [regexp {^\s*\);} $line]} {
      set inside 0
      continue
    }
    if {$inside && [regexp {^\s*\.(\w+)\s*\(\s*([io]_\w+)\s*([.\[][^()]*)?\)} $line -> pin net]} {
      if {[dict exists $top_ports $net]} {
        dict set tied $pin $net
      }
    }
  }
  if {!$found} {
    error "constraints.sdc: no instance of $design in wb_top"
  }

  # every port starts on the inter-unit rule
  set_input_delay -max $unit_max {*}$port_clock $data_inputs
  set_output_delay -max $unit_max {*}$port_clock $data_outputs
  dict for {pin net} $tied {
    set ports [ports_of $pin]
    if {[llength $ports] == 0 || $pin eq "i_clk"} {
      continue
    }
    set top_direction [dict get $top_ports $net]
    if {[string match i_* $pin] && $top_direction eq "input"} {
      set_input_delay -max [port_budget $net input] {*}$port_clock $ports
    } elseif {[string match i_* $pin]} {
      set_input_delay -max [expr {$clock_period - [port_budget $net output]}] {*}$port_clock $ports
    } else {
      set_output_delay -max [port_budget $net output] {*}$port_clock $ports
    }
  }

  set budgeted 0
  proc budget {unit port low high point} {
    global design clock_period port_clock budgeted
    if {$unit ne $design} {
      return
    }
    set ports {}
    foreach item [ports_of $port] {
      set bit -1
      regexp {\[([0-9]+)\]$} [get_full_name $item] -> bit
      if {$bit >= $low && $bit <= $high} {
        lappend ports $item
      }
    }
    if {[llength $ports] != $high - $low + 1} {
      error "constraints.sdc: $unit has no port $port bits $low to $high"
    }
    if {[string match i_* $port]} {
      set_input_delay -max $point {*}$port_clock $ports
    } else {
      set_output_delay -max [expr {$clock_period - $point}] {*}$port_clock $ports
    }
    incr budgeted
  }
  if {$build eq $budget_build} {
    source [file join $::env(WB_RTL) .. syn budgets.tcl]
    if {$budgeted == 0} {
      error "constraints.sdc: no budgets of $design in syn/budgets.tcl"
    }
  } else {
    puts "constraints.sdc: $design of the $build build, ports between units at half the period (syn/budgets.tcl is of the $budget_build build)"
  }
}

# Between two units laid out alone, the driver holds its output for a bare clock-to-q and
# the receiver takes its input as changing unit_skew earlier, so that the driver's hold
# exceeds the receiver's assumption by the skew of their trees. A port tied to a port of
# wb_top takes the same values, which are stricter than the top's.
if {$design ne "wb_top"} {
  set output_min [expr {-$input_min}]
  set input_min [expr {$input_min - $unit_skew}]
}

# i_rst_n is synchronous and is timed like every other data input
set_input_delay -min $input_min {*}$port_clock $data_inputs
set_output_delay -min $output_min {*}$port_clock $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
