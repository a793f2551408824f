# Netlist with its standard cells replaced by their Liberty functions, for a two-state simulator
#
# The environment gives GATE_NETLIST_IN, GATE_NETLIST_OUT, GATE_LIBS (the standard-cell Liberty
# files) and GATE_MACROS (the macro declarations, which stay black boxes for the simulation models).

yosys -import
set netlist_in $::env(GATE_NETLIST_IN)
set netlist_out $::env(GATE_NETLIST_OUT)

# Cells as logic from their Liberty functions. A cell without one (the clock gates) is left out, so
# hierarchy -check stops on a netlist that uses it.
foreach lib $::env(GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}
setattr -mod -set gate_cell 1 *
read_verilog -lib $::env(GATE_MACROS)

# The netlist's modules keep their ports, which the top-level tests watch
read_verilog $netlist_in
hierarchy -check -top bk_top
setattr -mod -set keep_hierarchy 1 A:gate_cell %n

# Cells become plain expressions and registers inside the kept modules
flatten -noscopeinfo
opt_clean -purge
stat
write_verilog -noattr $netlist_out
