yosys -import

set top $::env(SYNTH_TOP)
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
read_slang {*}$slang_args --top $top -f rtl/cfe_ifu.f
setattr -unset init
hierarchy -check -top $top

# UNITS
# Each instance of the top stays a module of its own, so its cells, area and
# paths can be reported apart.
foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
  if {[regexp "^\[^\$\]+\\\$$top\\.\[^.\]+\$" $module]} {
    setattr -mod -set keep_hierarchy 1 $module
  }
}

# GENERIC
# The steps of synth without its check pass, whose loop search is slow on the
# flattened units and is covered by the elaboration check.
set extra_map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
yosys proc
flatten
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
  lassign [split $path /] module cell
  set bits [expr {[rtlil::get_param -uint $module $cell WIDTH] * [rtlil::get_param -uint $module $cell SIZE]}]
  lappend memories [list $bits $path]
}
set report [open $out/memories.txt w]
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
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# One round of the flow's ABC speed script without its choice step, because
# the full script is too slow on the largest units.
set script [open $out/abc.script w]
puts $script "&get -n\n&st\n&syn2\n&if -g -K 6\n&synch2\n&nf\n&put"
puts $script "buffer -c\ntopo\nstime -c\nupsize -c\ndnsize -c"
close $script
abc -script $out/abc.script {*}$lib_args {*}$dont_use_args -constr $out/abc.constr -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# REPORTS
tee -q -o $out/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
