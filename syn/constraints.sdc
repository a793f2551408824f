# Banksia-GNSS timing constraints (units: ps)
#
# One file serves bk_top and every unit that is laid out as its own top. Ports are found by name, so
# each top gets the same clocks and port delays.

# Clocks
create_clock -name clk -period 1745.6 [get_ports clk]

set sample_clock [get_ports -quiet fe_clk]
if {[llength $sample_clock] > 0} {
  create_clock -name fe_clk -period 48876 $sample_clock

  # Every crossing between the two goes through bk_async_fifo or bk_sync, so no path between them is
  # timed
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks fe_clk]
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

# Port delays
set_input_delay -clock clk -max 500 $core_inputs
set_input_delay -clock clk -min 50 $core_inputs
set_output_delay -clock clk -max 500 $core_outputs
set_output_delay -clock clk -min 50 $core_outputs
if {[llength $sample_inputs] > 0} {
  set_input_delay -clock fe_clk -max 12000 $sample_inputs
  set_input_delay -clock fe_clk -min 1000 $sample_inputs
}

# At bk_top the reset ports reach only the reset synchronizers, whose first stage is allowed to go
# metastable, so their release is not timed from the port. A unit's reset ports carry the
# synchronized resets and stay timed.
if {$::env(DESIGN_NAME) eq "bk_top"} {
  set_false_path -from [get_ports {rst_n fe_rst_n}]
}
