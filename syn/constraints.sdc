# Banksia-GNSS timing constraints (units: ps)
#
# One file serves bk_top and every unit that is laid out as its own top. Ports are found by name, so
# each top gets the same clocks and port delays.

# Clocks, 572.88 MHz and 20.46 MHz with the periods rounded down to the femtosecond
create_clock -name clk -period 1745.566 [get_ports clk]
set sample_clock [get_ports -quiet fe_clk]
if {[llength $sample_clock] > 0} {
  create_clock -name fe_clk -period 48875.855 $sample_clock
}

# Clocks of the port delays
# At bk_top the ports are timed against the clocks themselves. A unit laid out alone stands for a
# block whose ports face registers of its neighbours, which sit behind a clock tree like its own, so
# its port delays count from the clock at its own registers. Against the ideal edge a port would
# launch some 400 ps before its sinks' clock, and hold repair would fill that gap with buffers.
# In layout (PORT_CLOCK_REFERENCE in config.mk) the core port delays count from clk at the clock pin
# of one register (-reference_pin), the first flop of clk by name, so each corner sees its own
# tree. A virtual clock that follows the tree has one latency for all corners, soonest arrival at BC
# and latest at WC, which would charge every output some 140 ps at WC setup and again at BC hold.
# Synthesis has no tree and times the same delays against a virtual clock (clk_ports).
# The port budgets below count from these clocks, that is from the clock at the registers on
# either side of a crossing.
proc port_reference_pin {} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock clk -clock_pins] {
    if {![get_property [get_cells -of_objects $pin] is_memory]} {
      lappend names [get_full_name $pin]
    }
  }
  if {[llength $names] == 0} {
    error "no register of clk to count the port delays from on $::env(DESIGN_NAME)"
  }
  return [get_pins [lindex [lsort $names] 0]]
}

set unit_alone [expr {$::env(DESIGN_NAME) ne "bk_top"}]
set port_reference {}
if {$unit_alone && [info exists ::env(PORT_CLOCK_REFERENCE)] && $::env(PORT_CLOCK_REFERENCE)} {
  set port_reference [port_reference_pin]
  set core_port_clock clk
} elseif {$unit_alone} {
  create_clock -name clk_ports -period 1745.566
  set core_port_clock clk_ports
} else {
  set core_port_clock clk
}
set core_port_timing [list -clock $core_port_clock]
if {$port_reference ne ""} {
  lappend core_port_timing -reference_pin $port_reference
}
set sample_port_clock fe_clk
if {[llength $sample_clock] > 0 && $unit_alone} {
  create_clock -name fe_clk_ports -period 48875.855
  set sample_port_clock fe_clk_ports
}

# Every crossing between the two domains goes through bk_async_fifo or bk_sync, so no path between
# them is timed
if {[llength $sample_clock] > 0} {
  set_clock_groups -asynchronous -group [get_clocks [lsort -unique [list clk $core_port_clock]]] \
    -group [get_clocks [lsort -unique [list fe_clk $sample_port_clock]]]
}

# Port groups
# The sample port (fe_valid, fe_data and its reset) belongs to fe_clk, every other port to clk. A top
# without fe_clk has only core ports, even where a name starts with fe_ (the ingress flags and
# interrupt sources that bk_integ and bk_host_regs take in the core domain).
set core_inputs {}
set sample_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name eq "clk" || $name eq "fe_clk"} {
    continue
  }
  if {[llength $sample_clock] > 0 && [string match "fe_*" $name]} {
    lappend sample_inputs $port
  } else {
    lappend core_inputs $port
  }
}
set core_outputs [all_outputs]

# Core port budgets
# A crossing path between two units runs from the sender's register to its output, over the wire
# between the units, and from the receiver's input to its register, and the three shares must fit
# one period, because each unit is laid out alone against its own share. The sender gets 350 ps
# from the clock at its registers to the output pin, which holds a flop, its output buffer and a
# few gates. The wire gets 150 ps, above the worst crossing wire of the full-size synthesis
# estimate (Timing, Port budgets). The receiver gets the remaining 1,245.566 ps, which holds
# its input logic up to the register's setup.
set core_period 1745.566
set sender_share 350
set wire_allowance 150
set receiver_share [expr {$core_period - $sender_share - $wire_allowance}]

# For hold the sender guarantees at least 30 ps from the clock at its registers to the output pin,
# and the receiver takes that as its earliest input, with no credit for the wire. Every output is
# held to it by a minimum delay of -30, in layout, in synthesis and at bk_top.
set sender_hold 30
set output_hold [expr {-$sender_hold}]

set_input_delay {*}$core_port_timing -max [expr {$core_period - $receiver_share}] $core_inputs
set_input_delay {*}$core_port_timing -min $sender_hold $core_inputs
set_output_delay {*}$core_port_timing -max [expr {$core_period - $sender_share}] $core_outputs
set_output_delay {*}$core_port_timing -min $output_hold $core_outputs

# Port loads and drivers
# Outputs carry five receiving port buffers, the most unit inputs that one crossing net reaches,
# and the longest crossing wire that the wire allowance holds without a repeater, found from the
# Elmore delay of the PDK's signal wire (kohm and fF per um) into those buffers. Every input but the
# clocks is driven by the buffer that layout leaves on most loaded output pins. The ports of bk_top
# face an integrator and get the same (Timing, Port loads and drivers).
set port_driver BUFx4_ASAP7_75t_R
set receiver_pins [expr {5 * 0.51}]
set wire_resistance 0.0323
set wire_capacitance 0.173
set elmore_square [expr {0.5 * $wire_resistance * $wire_capacitance}]
set elmore_linear [expr {$wire_resistance * $receiver_pins}]
set crossing_wire [expr {(sqrt($elmore_linear ** 2 + 4 * $elmore_square * $wire_allowance) \
  - $elmore_linear) / (2 * $elmore_square)}]
set port_load [expr {$receiver_pins + $crossing_wire * $wire_capacitance}]
set_load $port_load $core_outputs
set_driving_cell -lib_cell $port_driver -pin Y [concat $core_inputs $sample_inputs]

# Port budget exceptions
# Each row is a port path of the audit (Timing, Port audit) that keeps its logic, with its
# figure in ps and the ports of the neighbour that must give up the same time:
#   sender      unit ports S          the unit's outputs get a sender's share of S, and the
#                                     neighbour's inputs start S + wire after the edge
#   receiver    unit ports R          the unit's inputs get a receiver's share of R, and the
#                                     neighbour's outputs keep period - R - wire as their share
#   feedthrough unit {from to} F      the input to output path gets F, and the neighbour's inputs
#                                     start sender + wire + F + wire after the edge
# A row's neighbour columns are empty where the ports face blocks that only the whole bk_corr times.
# The shares of each crossing still add up to one period. bk_top is timed whole and uses none.
set port_exceptions {
  {bk_lock     sender      nav_packet                          360  bk_host_dma  record}
  {bk_code     sender      lane_chips                          395  bk_corr_lane code_chips}
  {bk_code     receiver    acq_code_restart                   1275  bk_snap      replay_start}
  {bk_corr     receiver    acq_code_restart                   1275  {}           {}}
  {bk_integ    sender      band_ready                          405  bk_meas      band_ready}
  {bk_integ    receiver    corr_event                         1260  bk_corr      event_out}
  {bk_corr     sender      state_error_valid                   455  bk_integ     state_error_valid}
  {bk_corr_lane sender     fifo_data                           455  {}           {}}
}

proc exception_ports {names} {
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if {[llength $found] == 0} {
      error "port budget exception: no port $name on $::env(DESIGN_NAME)"
    }
    lappend ports {*}$found
  }
  return $ports
}

set plain_input_delay [expr {$sender_share + $wire_allowance}]
set plain_output_delay [expr {$core_period - $sender_share}]
foreach row $port_exceptions {
  lassign $row unit kind ports figure neighbour neighbour_ports
  if {$::env(DESIGN_NAME) eq $unit} {
    switch $kind {
      sender {
        set_output_delay {*}$core_port_timing -max [expr {$core_period - $figure}] \
          [exception_ports $ports]
      }
      receiver {
        set_input_delay {*}$core_port_timing -max [expr {$core_period - $figure}] \
          [exception_ports $ports]
      }
      feedthrough {
        # Path delays count the input and output delays, so they are added to the figure
        lassign $ports from to
        set_max_delay [expr {$plain_input_delay + $figure + $plain_output_delay}] \
          -from [exception_ports $from] -to [exception_ports $to]
      }
      default {
        error "port budget exception: unknown kind $kind"
      }
    }
  }
  if {$neighbour ne "" && $::env(DESIGN_NAME) eq $neighbour} {
    switch $kind {
      sender {
        set_input_delay {*}$core_port_timing -max [expr {$figure + $wire_allowance}] \
          [exception_ports $neighbour_ports]
      }
      receiver {
        set_output_delay {*}$core_port_timing -max [expr {$figure + $wire_allowance}] \
          [exception_ports $neighbour_ports]
      }
      feedthrough {
        set_input_delay {*}$core_port_timing -max \
          [expr {$plain_input_delay + $figure + $wire_allowance}] [exception_ports $neighbour_ports]
      }
    }
  }
}

# Sample port budget
# The sample port faces the front end, whose timing the fe_clk period leaves far from critical.
if {[llength $sample_inputs] > 0} {
  set_input_delay -clock $sample_port_clock -max 12000 $sample_inputs
  set_input_delay -clock $sample_port_clock -min 1000 $sample_inputs
}

# Reset ports
# At bk_top the reset ports reach only the reset synchronizers, whose first stage is allowed to go
# metastable, so their release is not timed from the port. A unit's rst_n carries the synchronized
# core reset into its registered reset stage and stays timed like any other core input.
if {$::env(DESIGN_NAME) eq "bk_top"} {
  set_false_path -from [get_ports {rst_n fe_rst_n}]
}

# In bk_fe laid out alone fe_rst_n, the output of the sample-side synchronizer at bk_top, enters
# the core domain only at the data input of two synchronizers (the unit's own and the FIFO's read
# side), whose first stage may go metastable, so it is not timed from the port. Synthesis times such
# an entry even across the clock groups and ignores a false path that ends at a clock, so the path
# is cut at the port. That also leaves its release into the sample-side write registers
# untimed here. bk_top times it from the register of that synchronizer.
if {[llength $sample_clock] > 0 && $unit_alone} {
  set_false_path -from [get_ports fe_rst_n]
}
