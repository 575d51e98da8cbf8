# GATE-LEVEL SIMULATION (outside CI)
GATE_TOP       := cfe_ifu_small
GATE_DIR       := $(BUILD)/gate
GATE_SYNTH_DIR := $(GATE_DIR)/synth
GATE_NETLIST   := $(GATE_DIR)/$(GATE_TOP).v
GATE_UNITS_DIR := $(GATE_DIR)/units
GATE_TB_DIR    := $(GATE_DIR)/tb
GATE_TB_BIN    := $(GATE_TB_DIR)/Vcfe_tb_top
GATE_TEST      ?= smoke
GATE_RESET     ?= 8
GATE_CHECK     ?= 200
ASAP7_CELLS    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     := $(wildcard $(ASAP7_CELLS)/asap7sc7p5t_*_RVT_*.v) $(ASAP7_CELLS)/empty.v
GATE_MACROS    := $(patsubst %,rtl/common/%.sv,$(SYNTH_MACROS))
GATE_PKGS      := $(filter %_pkg.sv,$(shell cat $(RTL_F)))

.PHONY: gate gate-netlist gate-test gate-xstart gate-force

gate: gate-test gate-xstart

gate-netlist: $(GATE_NETLIST)

# SOURCE STAMPS
# The netlist, the testbench builds and the results depend on checksums of their
# sources, not on the times of the source files, because the build folder is
# copied into other trees, whose files have times of their own. A stamp is
# written again only when its text changed. Each writer takes a file of its own
# (the shell's process number) because two make runs can check a stamp at once.
GATE_STAMP_DIR := $(GATE_DIR)/stamps

define gate_stamp
$(GATE_STAMP_DIR)/$(1).sum: $(2) gate-force
	@mkdir -p $$(@D)
	@part=$$@.$$$$$$$$; { echo '$(3)'; sha256sum $(2); } > $$$$part; \
	  if cmp -s $$$$part $$@; then rm -f $$$$part; else mv $$$$part $$@; fi
endef

gate-force:

# NETLIST
# A negative slack fails make synth, but the netlist is still complete then, so
# only a run that ended before the timing result is an error here. Every unit
# listed by the top run must have its own netlist. A unit netlist is copied to
# GATE_UNITS_DIR only when its text changed, so that the testbench builds of the
# units that synthesis left unchanged are kept.
$(eval $(call gate_stamp,synth,$(shell cat $(RTL_F)) syn/$(GATE_TOP).sv syn/synth.tcl,$(SYNTH_MACROS)))

$(GATE_NETLIST): $(GATE_STAMP_DIR)/synth.sum
	@mkdir -p $(@D)
	start=$$(date +%s); \
	  $(MAKE) --no-print-directory synth TOP=$(GATE_TOP) SYNTH_DIR=$(GATE_SYNTH_DIR) \
	  > $(GATE_DIR)/synth.log 2>&1 || grep -q '^result ' $(GATE_SYNTH_DIR)/summary.txt; \
	  rc=$$?; echo $$(( $$(date +%s) - start )) > $(GATE_DIR)/synth.seconds; exit $$rc
	test -s $(GATE_SYNTH_DIR)/units.txt
	mkdir -p $(GATE_UNITS_DIR)
	cat $(GATE_SYNTH_DIR)/netlist/$(GATE_TOP).v > $@.tmp
	while read unit module; do \
	  test -s $(GATE_SYNTH_DIR)/netlist/$$unit.v || { echo "no netlist for $$unit"; exit 1; }; \
	  cat $(GATE_SYNTH_DIR)/netlist/$$unit.v >> $@.tmp; \
	  cmp -s $(GATE_SYNTH_DIR)/netlist/$$unit.v $(GATE_UNITS_DIR)/$$module.v || \
	    cp $(GATE_SYNTH_DIR)/netlist/$$unit.v $(GATE_UNITS_DIR)/$$module.v; \
	done < $(GATE_SYNTH_DIR)/units.txt
	mv $@.tmp $@

$(GATE_UNITS_DIR)/%.v: $(GATE_NETLIST)
	test -s $@

# TOP-LEVEL TEST
# Verilator runs out of memory on the whole netlist on this machine, so the test
# runs once per unit, with that unit's netlist in place of its RTL and the rest of
# the design in RTL. The decoder build also takes the netlist of its clock gate.
# A unit with a laid-out netlist (6_final.v under one of GATE_PNR_DIRS) runs that
# netlist, and any other unit its synthesis netlist. The checkers and bound
# property modules are left out under CFE_GATE, because they reach into RTL
# signals that a netlist no longer has. Every selected unit runs before the verdict.
#
# The build named rtl swaps no unit. It must pass, and it gives the cycle count
# of the RTL at the reduced size, which the summary sets beside each unit's count.
#
# GATE_UNITS narrows the run to some units, by module name (cfe_ftq). A unit build
# depends on the checksum of its own netlist and on the testbench, not on the RTL
# of the other units, so a unit whose netlist text did not change keeps its build
# and a passed result, and the summary marks that result as kept. GATE_JOBS
# builds run at a time, the largest netlists first.
#
# The PDK flop and latch models are replaced by dv/gate/cfe_gate_seq_cells.sv. Verilator
# updates the table primitives of the PDK models ahead of every always_ff block, so a
# netlist flop would change before the RTL flops and the macro models that sample it.
# The C++ is compiled without optimization, which takes a fifth of the time.
GATE_PNR_DIRS  ?= $(BUILD)/pnr/results/asap7
GATE_UNITS     ?=
GATE_JOBS      ?= 1
GATE_TOP_DIR   := $(GATE_DIR)/top
GATE_SEQ_CELLS := dv/gate/cfe_gate_seq_cells.sv
GATE_VL_CELLS  := $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) $(GATE_SEQ_CELLS)
GATE_RTL       := $(shell cat $(RTL_F))
GATE_MODULES    = $$(awk '$$2 != "cfe_clock_gate" { print $$2 }' $(GATE_SYNTH_DIR)/units.txt)
GATE_VL_FLAGS  := -DCFE_GATE --timescale 1ps/1ps -Wno-lint -Wno-style -Wno-SPECIFYIGN \
                  -Wno-PINNOTFOUND -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

gate_pnr_netlist = $(firstword $(wildcard $(addsuffix /$(1)/base/6_final.v,$(GATE_PNR_DIRS))))
gate_netlist     = $(or $(call gate_pnr_netlist,$(1)),$(GATE_UNITS_DIR)/$(1).v)
gate_swapped     = $(if $(filter-out rtl,$(1)),$(1) $(if $(filter cfe_decode,$(1)),cfe_clock_gate))

$(eval $(call gate_stamp,tb,$(RTL_F) syn/cfe_ifu_small.sv $(shell cat $(TB_FILES)) $(TB_FILES) \
  $(GATE_SEQ_CELLS) $(GATE_MACROS),$(GATE_VL_FLAGS)))
$(eval $(call gate_stamp,rtl,$(GATE_RTL),rtl))
GATE_PROG      := $(patsubst +prog=%.hex,%,$(filter +prog=%,$(TEST_ARGS_$(GATE_TEST))))
$(eval $(call gate_stamp,test_$(GATE_TEST),$(TB_ROM) $(GATE_PROG).hex $(GATE_PROG).trace, \
  $(TEST_ARGS_$(GATE_TEST)) +max_insts=$(TB_INSTS)))

.PRECIOUS: $(GATE_TOP_DIR)/%/Vcfe_tb_top $(GATE_STAMP_DIR)/netlist_%.sum
.SECONDEXPANSION:
$(GATE_STAMP_DIR)/netlist_%.sum: $$(foreach m,$$(call gate_swapped,$$*),$$(call gate_netlist,$$(m))) gate-force
	@mkdir -p $(@D)
	@part=$@.$$$$; sha256sum $(foreach m,$(call gate_swapped,$*),$(call gate_netlist,$(m))) > $$part; \
	  if cmp -s $$part $@; then rm -f $$part; else mv $$part $@; fi

$(GATE_TOP_DIR)/%/Vcfe_tb_top: $(GATE_STAMP_DIR)/tb.sum \
                                $$(if $$(filter rtl,$$*),$(GATE_STAMP_DIR)/rtl.sum,$(GATE_STAMP_DIR)/netlist_$$*.sum)
	rm -rf $(@D)
	mkdir -p $(@D)
	echo "$(or $(foreach m,$(call gate_swapped,$*),$(call gate_netlist,$(m))),none)" > $(@D)/netlists.txt
	start=$$(date +%s); \
	  $(VL_SIM) $(GATE_VL_FLAGS) --Mdir $(@D) -o Vcfe_tb_top --top-module cfe_tb_top \
	  $(filter-out $(addprefix %/,$(addsuffix .sv,$(call gate_swapped,$*))),$(GATE_RTL)) \
	  syn/cfe_ifu_small.sv $(GATE_VL_CELLS) $(GATE_MACROS) \
	  $(foreach m,$(call gate_swapped,$*),$(call gate_netlist,$(m))) \
	  -f $(TB_FILES) > $(@D)/build.log 2>&1; \
	  rc=$$?; echo $$(( $$(date +%s) - start )) > $(@D)/build.seconds; \
	  [ $$rc -eq 0 ] || { tail -n 30 $(@D)/build.log; false; }

$(GATE_TOP_DIR)/%/$(GATE_TEST).result: $(GATE_TOP_DIR)/%/Vcfe_tb_top $(GATE_STAMP_DIR)/test_$(GATE_TEST).sum
	start=$$(date +%s); \
	  timeout $(TB_TIMEOUT) $< $(TEST_ARGS_$(GATE_TEST)) +rom=$(TB_ROM) +max_insts=$(TB_INSTS) \
	  +verilator+rand+reset+2 > $(@D)/$(GATE_TEST).log 2>&1; rc=$$?; \
	  echo $$(( $$(date +%s) - start )) > $(@D)/$(GATE_TEST).seconds; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS' $(@D)/$(GATE_TEST).log; \
	  then echo pass > $@; else echo fail > $@; fi

# A failed result always runs again, a passed one only when its build or test changed
gate-test: $(GATE_NETLIST)
	@all=" $$(echo $(GATE_MODULES)) "; \
	  for m in $(GATE_UNITS); do \
	    [[ "$$all" == *" $$m "* ]] || { echo "$$m is not a unit of $(GATE_TOP)"; exit 1; }; \
	  done
	mkdir -p $(GATE_TOP_DIR)
	touch $(GATE_TOP_DIR)/started
	for m in rtl $(or $(GATE_UNITS),$(GATE_MODULES)); do \
	  grep -qx pass $(GATE_TOP_DIR)/$$m/$(GATE_TEST).result 2>/dev/null || \
	    rm -f $(GATE_TOP_DIR)/$$m/$(GATE_TEST).result; \
	done
	$(MAKE) --no-print-directory -k -j $(GATE_JOBS) \
	  $$(for m in $(or $(GATE_UNITS),$(GATE_MODULES)); do \
	    echo "$$(stat -c %s $(GATE_UNITS_DIR)/$$m.v) $$m"; done | sort -rn | \
	    awk -v dir=$(GATE_TOP_DIR) -v test=$(GATE_TEST) \
	    'BEGIN { print dir "/rtl/" test ".result" } { print dir "/" $$2 "/" test ".result" }') || true
	@fail=0; \
	cycles() { sed -n 's/^\[tb\] \([0-9]*\) cycles,.*/\1/p' $(GATE_TOP_DIR)/$$1/$(GATE_TEST).log 2>/dev/null; }; \
	reference=$$(cycles rtl); \
	r=$$(cat $(GATE_TOP_DIR)/rtl/$(GATE_TEST).result 2>/dev/null || echo fail); \
	[ "$$r" = pass ] || fail=1; \
	echo "RTL of $(GATE_TOP): $$r, $${reference:-no} cycles"; \
	for m in $(or $(GATE_UNITS),$(GATE_MODULES)); do \
	  dir=$(GATE_TOP_DIR)/$$m; \
	  r=$$(cat $$dir/$(GATE_TEST).result 2>/dev/null || echo fail); \
	  [ "$$r" = pass ] || fail=1; \
	  when=run; [ $$dir/$(GATE_TEST).result -nt $(GATE_TOP_DIR)/started ] || when=kept; \
	  count=$$(cycles $$m); same=same; [ "$$count" = "$$reference" ] || same=differs; \
	  printf '%-14s %-4s %-4s %6s cycles (%s), build %s s, run %s s, %s\n' $$m $$r $$when \
	    "$${count:-no}" $$same "$$(cat $$dir/build.seconds 2>/dev/null)" \
	    "$$(cat $$dir/$(GATE_TEST).seconds 2>/dev/null)" "$$(cat $$dir/netlists.txt 2>/dev/null)"; \
	  grep -h '^FAIL' $$dir/$(GATE_TEST).log 2>/dev/null | head -n 1; \
	done; \
	[ $$fail -eq 0 ]

# RESET FROM X
# Port widths are read from the netlist header, as -P options named after the
# ports (axi_resp_i gives AxiRespW), because Icarus cannot read the package.
GATE_WIDTHS := awk '/^module $(GATE_TOP)\(/ { top = 1 } top && /^endmodule/ { exit } \
  top && $$1 ~ /^(input|output)$$/ && $$2 ~ /^\[/ { \
    msb = $$2; sub(/:.*/, "", msb); sub(/\[/, "", msb); name = $$3; sub(/_[io];$$/, "", name); \
    count = split(name, parts, "_"); param = ""; \
    for (i = 1; i <= count; i++) param = param toupper(substr(parts[i], 1, 1)) substr(parts[i], 2); \
    printf " -P cfe_gate_xstart.%sW=%d", param, msb + 1 }'
gate_pkg_value = $(shell sed -n 's/^ *localparam int unsigned $(1) = \([0-9]*\);.*/\1/p' rtl/pkg/cfe_pkg.sv)

gate-xstart: $(GATE_NETLIST) dv/gate/cfe_gate_xstart.sv $(GATE_MACROS)
	@mkdir -p $(GATE_DIR)
	widths="$$($(GATE_WIDTHS) $(GATE_NETLIST))"; \
	  [ $$(echo $$widths | wc -w) -eq 24 ] || { echo "port widths not found: $$widths"; exit 1; }; \
	  iverilog -g2012 -gno-specify -o $(GATE_DIR)/xstart.vvp -s cfe_gate_xstart $$widths \
	  -P cfe_gate_xstart.DeliverW=$(call gate_pkg_value,DeliverW) \
	  -P cfe_gate_xstart.AxiIdW=$(call gate_pkg_value,AxiIdW) \
	  -P cfe_gate_xstart.AxiDataW=$(call gate_pkg_value,AxiDataW) \
	  -P cfe_gate_xstart.PaW=$(call gate_pkg_value,PaW) \
	  -P cfe_gate_xstart.ResetCycles=$(GATE_RESET) -P cfe_gate_xstart.CheckCycles=$(GATE_CHECK) \
	  dv/gate/cfe_gate_xstart.sv $(GATE_MACROS) $(GATE_NETLIST) $(GATE_CELLS) \
	  > $(GATE_DIR)/xstart_build.log 2>&1 || (tail -n 30 $(GATE_DIR)/xstart_build.log; false)
	vvp -n $(GATE_DIR)/xstart.vvp > $(GATE_DIR)/xstart.log 2>&1; rc=$$?; \
	  tail -n 20 $(GATE_DIR)/xstart.log; \
	  [ $$rc -eq 0 ] && grep -q '^PASS' $(GATE_DIR)/xstart.log
