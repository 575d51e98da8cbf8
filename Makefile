# Cefalonia-IFU build, lint, elaboration, tests and model checking

SHELL       := /bin/bash
BUILD       ?= build
TOP         := cfe_ifu_top
RTL_F       := rtl/cfe_ifu.f
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= 4

LINT_WAIVERS := rtl/lint_waivers.vlt
VL_LINT     := $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS)
VL_SIM      := $(VERILATOR) --binary --timing --assert -Wno-fatal -j $(JOBS) \
               --x-assign unique --x-initial unique $(LINT_WAIVERS)

UNITS       := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint elab test unit mutants model ucode clean

all: lint elab test

# LINT
lint:
	$(VL_LINT) -f $(RTL_F) --top-module $(TOP)
	$(VL_LINT) -f $(RTL_F) syn/cfe_ifu_small.sv --top-module cfe_ifu_small
	$(SLANG) --quiet -f $(RTL_F) --top $(TOP)
	$(SLANG) --quiet -f $(RTL_F) syn/cfe_ifu_small.sv --top cfe_ifu_small

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# UNIT TESTS
# Each folder dv/unit/NAME holds tb_NAME.sv and an optional files.f.
$(BUILD)/unit/%/Vtb_%: $(shell cat $(RTL_F)) $(wildcard dv/unit/*/*.sv) $(wildcard dv/unit/*/*.f)
	mkdir -p $(BUILD)/unit/$*
	$(VL_SIM) --Mdir $(BUILD)/unit/$* -o Vtb_$* --top-module tb_$* \
	  -f $(RTL_F) $(if $(wildcard dv/unit/$*/files.f),-f dv/unit/$*/files.f) dv/unit/$*/tb_$*.sv

unit-%: $(BUILD)/unit/%/Vtb_%
	cd $(BUILD)/unit/$* && ./Vtb_$* +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1; \
	  rc=$$?; tail -n 5 run.log; grep -q '^PASS' run.log && [ $$rc -eq 0 ]

build-unit-%: $(BUILD)/unit/%/Vtb_%
	@true

unit: $(addprefix unit-,$(UNITS))

# MUTANTS
# MUTANT_UNITS lists the units whose own tests pass; their rows of the table run.
MUTANT_UNITS ?=
mutants:
	dv/mutants/run.sh $(MUTANT_UNITS)

-include dv/programs.mk
-include dv/tests.mk

# MICROCODE IMAGE
ucode: $(BUILD)/ucode/rom.hex

$(BUILD)/ucode/rom.hex: ucode/cfe_microcode.uasm ucode/ucasm.py
	mkdir -p $(dir $@)
	python3 ucode/ucasm.py --no-sv --hex $@

# MODEL CHECKING (outside CI)
model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
