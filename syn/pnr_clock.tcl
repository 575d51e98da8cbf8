source $::env(SCRIPTS_DIR)/load.tcl

set report_file $::env(REPORTS_DIR)/cfe_clock.txt
file delete -force $report_file
if { ![file exists $::env(RESULTS_DIR)/4_cts.odb] } {
  puts "missing $::env(RESULTS_DIR)/4_cts.odb"
  exit 1
}
load_design 4_cts.odb 4_cts.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -placement

# INSERTION DELAY PER CORNER
# The earliest and latest arrival of the rising clock edge over every flop and
# macro clock pin, read from the latency report.
set channel [open $report_file w]
set design $::env(DESIGN_NAME)
if {[info exists ::env(CFE_PIECE)] && $::env(CFE_PIECE) ne ""} {
  set design $::env(CFE_PIECE)
}
puts $channel "design $design"
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -include_internal_latency -digits 1
  set text [sta::redirect_string_end]
  if { ![regexp {rise -> rise.*?\n\s*([-\d.]+)\s+([-\d.]+) latency\n} $text -> first last] } {
    close $channel
    puts "cannot parse the clock latency report at corner $corner"
    puts $text
    exit 1
  }
  puts $channel [format "  %-3s clock insertion %7.1f to %7.1f ps" $corner $first $last]
}
close $channel
