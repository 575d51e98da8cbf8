# Setup slack of a piece's flow netlist against its port budgets, before layout.
foreach lib [concat $::env(SYNTH_STDCELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc syn/constraints.sdc

# The reset net has no buffer tree before placement
set_false_path -from [get_ports rst_ni]
report_checks -path_delay max -digits 1 -format end -group_path_count 3
report_worst_slack -max -digits 1
report_tns -digits 1
