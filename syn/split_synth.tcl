# Synthesis of one unit with its layout pieces kept as hierarchy.
yosys -import

set unit $::env(SPLIT_UNIT)
set keep $::env(SPLIT_KEEP)
set out $::env(SPLIT_OUT)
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
foreach {name value} $::env(SPLIT_PARAMS) {
  lappend slang_args -G $name=$value
}
read_slang {*}$slang_args --top $unit -f rtl/cfe_ifu.f syn/cfe_layout_pkg.sv
setattr -unset init
hierarchy -check -top $unit

# KEPT MODULES
# Every instance of a piece keeps a module of its own, named after its
# instance path, and everything else is flattened into the piece around it.
proc plain_name {name} {
  regsub -all {[^A-Za-z0-9_]} $name _ plain
  return $plain
}

proc list_of {args} {
  set text [string trim [tee -q -s result.string select {*}$args]]
  return [expr {$text eq "" ? {} : [split $text "\n"]}]
}

set kept {}
set report [open $out/modules.txt w]
foreach module [list_of -list-mod *] {
  if {![regexp {^([^$]+)\$[^.]+\.(.+)$} $module -> base path] || $base ni $keep} {
    continue
  }
  set name ${base}__[plain_name $path]
  set users [list_of -list t:$module]
  yosys rename $module $name
  foreach cell $users {
    chtype -set $name $cell
  }
  setattr -mod -set keep_hierarchy 1 $name
  lappend kept $name
  puts $report [list $name $base $path]
}
close $report

# GENERIC
# The steps of syn/synth.tcl, with flattening stopped at the kept modules
set extra_map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
yosys proc
flatten

# The kept instances take plain names, so that the netlist needs no escapes
foreach name $kept {
  foreach cell [list_of -list t:$name] {
    set parent [string range $cell 0 [expr {[string first / $cell] - 1}]]
    set instance [string range $cell [expr {[string length $parent] + 1}] end]
    if {[plain_name $instance] ne $instance} {
      yosys cd $parent
      yosys rename $instance [plain_name $instance]
      yosys cd ..
    }
  }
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
opt -fast -full
memory_map
opt -full
techmap -map +/techmap.v -map $extra_map
opt -fast

# Constants, unused pins and tied pins cross the kept boundaries, as they do
# when a piece is cut in the layout flow
opt_hier
opt -fast
chformal -remove
delete t:\$print
opt -purge
yosys rename -wire

# MAPPING
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set script [open $out/abc.script w]
puts $script "&get -n\n&st\n&syn2\n&if -g -K 6\n&synch2\n&nf\n&put"
puts $script "buffer -c\ntopo\nstime -c\nupsize -c\ndnsize -c"
close $script
abc -script $out/abc.script {*}$lib_args {*}$dont_use_args -constr $out/abc.constr -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# REPORTS
# Cells of each module without those of the modules it instantiates
set report [open $out/counts.txt w]
foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
  if {[rtlil::has_attr -mod $module blackbox]} continue
  set line [tee -q -s result.string select -count $module/t:*_ASAP7_75t_R]
  regexp {^(\d+) objects} [string trim $line] -> cells
  set line [tee -q -s result.string select -count $module/t:fakeram* $module/t:fakeregfile*]
  regexp {^(\d+) objects} [string trim $line] -> macros
  puts $report "$module cells $cells macros $macros"
}
close $report
tee -q -o $out/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
