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

.PHONY: gate gate-netlist gate-test gate-xstart

gate: gate-test gate-xstart

gate-netlist: $(GATE_NETLIST)

# NETLIST
# A negative slack fails make synth, but the netlist is still complete then, so
# only a run that ended before the timing result is an error here. Every unit
# listed by the top run must have its own netlist.
$(GATE_NETLIST): $(shell cat $(RTL_F)) syn/$(GATE_TOP).sv syn/synth.tcl
	@mkdir -p $(@D)
	$(MAKE) --no-print-directory synth TOP=$(GATE_TOP) SYNTH_DIR=$(GATE_SYNTH_DIR) \
	  > $(GATE_DIR)/synth.log 2>&1 || grep -q '^result ' $(GATE_SYNTH_DIR)/summary.txt
	test -s $(GATE_SYNTH_DIR)/units.txt
	rm -rf $(GATE_UNITS_DIR)
	mkdir -p $(GATE_UNITS_DIR)
	cat $(GATE_SYNTH_DIR)/netlist/$(GATE_TOP).v > $@.tmp
	while read unit module; do \
	  test -s $(GATE_SYNTH_DIR)/netlist/$$unit.v || { echo "no netlist for $$unit"; exit 1; }; \
	  cat $(GATE_SYNTH_DIR)/netlist/$$unit.v >> $@.tmp; \
	  cp $(GATE_SYNTH_DIR)/netlist/$$unit.v $(GATE_UNITS_DIR)/$$module.v; \
	done < $(GATE_SYNTH_DIR)/units.txt
	mv $@.tmp $@

# TOP-LEVEL TEST
# The testbench's checkers and bound property modules are left out under
# CFE_GATE, because they reach into RTL signals the netlist no longer has.
# Every unit is Verilated alone into a library with a wrapper module of its
# name, because the whole netlist in one Verilator run ran out of memory on
# this machine. The C++ is compiled without optimization, which takes a fifth
# of the time. The clock gate stays in the top build with the glue logic.
GATE_LIB_DIR   := $(GATE_DIR)/lib
GATE_LIB_JOBS  ?= 2
GATE_LIB_FLAGS := --cc --build -j 1 --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style \
                  -Wno-SPECIFYIGN --x-assign unique --x-initial unique \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
GATE_UNIT_LIBS  = $$(awk '$$2 != "cfe_clock_gate" { printf " $(GATE_LIB_DIR)/%s.log", $$2 }' \
                  $(GATE_SYNTH_DIR)/units.txt)
GATE_UNIT_FILES = $$(awk '$$2 == "cfe_clock_gate" { printf " $(GATE_UNITS_DIR)/%s.v", $$2; next } \
                  { printf " $(GATE_LIB_DIR)/%s/%s.sv $(abspath $(GATE_LIB_DIR))/%s/lib%s.a", $$2, $$2, $$2, $$2 }' \
                  $(GATE_SYNTH_DIR)/units.txt)

$(GATE_LIB_DIR)/%.log: $(GATE_UNITS_DIR)/%.v $(GATE_MACROS)
	rm -rf $(GATE_LIB_DIR)/$*
	mkdir -p $(GATE_LIB_DIR)
	$(VERILATOR) $(GATE_LIB_FLAGS) --lib-create $* --top-module $* --Mdir $(GATE_LIB_DIR)/$* \
	  $(GATE_CELLS) $(GATE_MACROS) $< > $@.tmp 2>&1 || { tail -n 30 $@.tmp; false; }
	mv $@.tmp $@

$(GATE_TB_BIN): $(GATE_NETLIST) $(shell cat $(TB_FILES)) $(TB_FILES) $(GATE_MACROS)
	$(MAKE) --no-print-directory -j $(GATE_LIB_JOBS) $(GATE_UNIT_LIBS)
	rm -rf $(GATE_TB_DIR)
	mkdir -p $(GATE_TB_DIR)
	$(VL_SIM) -DCFE_GATE --timescale 1ps/1ps -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --Mdir $(GATE_TB_DIR) -o Vcfe_tb_top --top-module cfe_tb_top \
	  $(GATE_PKGS) $(GATE_CELLS) $(GATE_SYNTH_DIR)/netlist/$(GATE_TOP).v $(GATE_UNIT_FILES) \
	  -f $(TB_FILES) > $(GATE_TB_DIR)/build.log 2>&1 || (tail -n 30 $(GATE_TB_DIR)/build.log; false)

gate-test: $(GATE_TB_BIN) $(TB_ROM) $(PROG_DIR)/$(firstword $(LOOP_PROGS)).hex \
           $(PROG_DIR)/$(firstword $(LOOP_PROGS)).trace
	@mkdir -p $(GATE_DIR)/logs
	timeout $(TB_TIMEOUT) $(GATE_TB_BIN) $(TEST_ARGS_$(GATE_TEST)) +rom=$(TB_ROM) \
	  +max_insts=$(TB_INSTS) +verilator+rand+reset+2 > $(GATE_DIR)/logs/$(GATE_TEST).log 2>&1; \
	  rc=$$?; tail -n 4 $(GATE_DIR)/logs/$(GATE_TEST).log; \
	  [ $$rc -eq 0 ] && grep -q '^PASS' $(GATE_DIR)/logs/$(GATE_TEST).log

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
