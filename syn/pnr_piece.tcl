# Cuts one layout piece out of its unit in the flow's synthesis.
set unit $::env(DESIGN_NAME)
set path [expr {[info exists ::env(CFE_PIECE_PATH)] ? $::env(CFE_PIECE_PATH) : ""}]
set cut [expr {[info exists ::env(CFE_PIECE_CUT)] ? $::env(CFE_PIECE_CUT) : ""}]

proc plain_name {name} {
  regsub -all {[^A-Za-z0-9_]} $name _ plain
  return $plain
}

proc list_of {args} {
  set text [string trim [tee -q -s result.string select {*}$args]]
  return [expr {$text eq "" ? {} : [split $text "\n"]}]
}

proc base_of {module} {
  return [lindex [split $module \$] 0]
}

# PIECE MODULE
# The flow reads the whole unit as the top, because a piece takes its
# parameters and types from the unit. The module of the piece's instance
# then takes the unit's name, so that the later steps find their top.
if {$path ne ""} {
  set suffix "\$$unit.$path"
  set piece ""
  foreach module [list_of -list-mod *] {
    if {[string range $module end-[expr {[string length $suffix] - 1}] end] eq $suffix} {
      set piece $module
    }
  }
  if {$piece eq ""} {
    error "no instance $path in $unit"
  }
  yosys rename $unit ${unit}__unit
  yosys rename $piece $unit
  hierarchy -top $unit
}

# CUT INSTANCES
# Everything but the cut sub-modules is flattened into the piece, and each
# cut module is flattened and mapped to gates on its own.
set cut_modules {}
foreach module [list_of -list-mod *] {
  if {$module ne $unit && [base_of $module] in $cut} {
    lappend cut_modules $module
  }
}
if {[llength $cut_modules] == 0} {
  if {[llength $cut] > 0} {
    error "none of $cut in $unit"
  }
  return
}
foreach module $cut_modules {
  setattr -mod -set keep_hierarchy 1 $module
}
yosys proc
flatten
set cells {}
foreach module $cut_modules {
  lappend cells {*}[list_of -list $unit/t:$module]
}
# The cut modules are mapped to gates with the generic steps of a synthesis,
# and the piece is optimized with the constants, unused pins and tied pins of
# the cut instances, as a flat synthesis of the unit would be. Two rounds let a
# constant go into a cut instance and come back out. The decode lanes fill
# only some fields of their micro-ops, and without this the decode logic keeps
# the zero fields in its registers and merge logic (51,328 cells against
# 44,010 for the whole unit).
set extra_map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
foreach step [list "opt -full" wreduce peepopt "opt -full" "memory -nomap" memory_map "opt -full" \
                "techmap -map +/techmap.v -map $extra_map" "opt -full"] {
  yosys {*}$step {*}$cut_modules
}
foreach round {1 2} {
  opt -full $unit
  opt_hier
  opt -full
}

# The pins of the cut instances become ports named after the instance and pin.
# Their clock and reset are the piece's own.
set before [list_of -list $unit/x:*]
expose -evert -sep . {*}$cells
set after [list_of -list $unit/x:*]
yosys cd $unit
foreach port $after {
  if {$port in $before} continue
  set name [string range $port [expr {[string length $unit] + 1}] end]
  yosys rename $name [plain_name $name]
}
yosys cd ..
foreach cell $cells {
  set instance [plain_name [string range $cell [expr {[string length $unit] + 1}] end]]
  foreach port {clk_i rst_ni} {
    delete -port $unit/w:${instance}_$port
  }
}
opt_clean
hierarchy -top $unit
