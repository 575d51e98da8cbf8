yosys -import

set top $::env(SYNTH_TOP)
set unit $::env(SYNTH_UNIT)
set out $::env(SYNTH_OUT)
set stdcell_libs $::env(SYNTH_STDCELL_LIBS)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set period $::env(SYNTH_PERIOD)

set lib_args {}
foreach lib [concat $stdcell_libs $macro_libs] {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

# READ
read_liberty -overwrite -setattr liberty_cell -lib {*}$stdcell_libs {*}$macro_libs
set slang_args {-D SYNTHESIS --keep-hierarchy --ignore-assertions}
foreach lib $macro_libs {
  lappend slang_args --blackboxed-module [file rootname [file tail $lib]]
}
set sources [list -f rtl/cfe_ifu.f]
if {[file exists syn/$top.sv]} {
  lappend sources syn/$top.sv
}
read_slang {*}$slang_args --top $top {*}$sources
setattr -unset init
hierarchy -check -top $top

# UNIT SELECTION
# Every unit instance is mapped by a run of its own. Its module gets the
# plain name of its source module in every run, so that the netlists link.
# A wrapper that holds nothing but a single instance (cfe_ifu_small) is
# passed through, so that the units are the instances inside it.
set module_list [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]
set parent $top
set path $top
set direct [lsearch -all -inline -regexp $module_list "^\[^\$\]+\\\$$top\\.\[^.\]+\$"]
set top_cells [tee -q -s result.string select -count $top/c:* $top/p:*]
if {[llength $direct] == 1 && [regexp {^1 objects} [string trim $top_cells]]} {
  set parent [lindex $direct 0]
  regexp {\$(.*)$} $parent -> path
}
set unit_sources [dict create]
foreach module $module_list {
  if {[regexp "^(\[^\$\]+)\\\$[string map {. \\.} $path]\\.(\[^.\]+)\$" $module -> base instance]} {
    dict set unit_sources $instance [list $module $base]
  }
}

# Two instances of one source module (the RAM wrappers of a predictor, for
# example) differ in their parameters, so each keeps its instance name in its
# module name to avoid a clash.
set base_count [dict create]
dict for {instance entry} $unit_sources {
  dict incr base_count [lindex $entry 1]
}
set unit_modules [dict create]
dict for {instance entry} $unit_sources {
  lassign $entry module base
  if {[dict get $base_count $base] > 1} {
    set base ${base}_$instance
  }
  yosys rename $module $base
  chtype -set $base $parent/$instance
  dict set unit_modules $instance $base
}

if {$unit eq $top} {
  set report [open $out/units.txt w]
  dict for {instance base} $unit_modules {
    puts $report "$instance $base"
  }
  close $report
  if {[dict size $unit_modules] > 0} {
    blackbox {*}[dict values $unit_modules]
  }
  set module $top
} elseif {[dict exists $unit_modules $unit]} {
  set module [dict get $unit_modules $unit]
} else {
  error "$unit is not an instance of $top"
}
hierarchy -top $module

# GENERIC
# The steps of synth without its check pass, whose loop search is slow on the
# flattened units and is covered by the elaboration check.
set extra_map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
yosys proc
flatten

# Flattening the wrapper prefixes its unit instances with the name of its own
# instance, so they get their plain names back for the netlists to link.
if {$unit eq $top && $parent ne $top} {
  set prefix [string range $path [string length $top.] end]
  yosys cd $top
  foreach instance [dict keys $unit_modules] {
    yosys rename $prefix.$instance $instance
  }
  yosys cd ..
}
opt_expr
opt_clean
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
alumacc
share
opt
memory -nomap
opt_clean

# Arrays left to flops, the largest first
set memories {}
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} continue
  lassign [split $path /] mem_module cell
  set bits [expr {[rtlil::get_param -uint $mem_module $cell WIDTH] * [rtlil::get_param -uint $mem_module $cell SIZE]}]
  lappend memories [list $bits $unit/$cell]
}
set report [open $out/memories/$unit.txt w]
foreach entry [lsort -integer -decreasing -index 0 $memories] {
  puts $report [format "%8d %s" {*}$entry]
}
close $report
opt -fast -full
memory_map
opt -full
techmap -map +/techmap.v -map $extra_map
opt -fast
chformal -remove
delete t:\$print
opt -purge
yosys rename -wire

# MAPPING
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
set constr [open $out/abc/$unit.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# One round of the flow's ABC speed script without its choice step, because
# the full script takes over 10 minutes on each of the largest units.
set script [open $out/abc/$unit.script w]
puts $script "&get -n\n&st\n&syn2\n&if -g -K 6\n&synch2\n&nf\n&put"
puts $script "buffer -c\ntopo\nstime -c\nupsize -c\ndnsize -c"
close $script
abc -script $out/abc/$unit.script {*}$lib_args {*}$dont_use_args \
  -constr $out/abc/$unit.constr -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# REPORTS
proc count_cells {args} {
  set line [tee -q -s result.string select -count {*}$args]
  if {![regexp {^(\d+) objects} [string trim $line] -> count]} {
    error "unexpected select output: $line"
  }
  return $count
}
set macros [count_cells $module/t:fakeram* $module/t:fakeregfile*]
set flops [count_cells $module/t:DFF* $module/t:ASYNC_DFF*]
set cells [count_cells $module/t:*_ASAP7_75t_R]
set report [open $out/counts/$unit.txt w]
puts $report "$unit cells $cells flops $flops macros $macros"
close $report

tee -q -o $out/stat/$unit.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist/$unit.v
