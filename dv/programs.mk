PROG_SRC      := dv/tests/cases
PROG_LIB      := $(PROG_SRC)/lib
PROG_DIR      := $(BUILD)/programs
PROG_CC       ?= riscv64-unknown-elf-gcc
PROG_OBJCOPY  ?= riscv64-unknown-elf-objcopy
PROG_OBJDUMP  ?= riscv64-unknown-elf-objdump
QEMU          ?= qemu-system-riscv64
PYTHON        ?= python3
comma         := ,

PROG_CFLAGS   := -march=rv64gcv -mabi=lp64d -mcmodel=medany -O2 -nostdlib -nostartfiles \
                 -ffreestanding -fno-builtin -Wall -Werror -Wl,--no-warn-rwx-segments \
                 -I$(PROG_LIB) -T $(PROG_LIB)/link.ld
PROG_DEPS     := $(wildcard $(PROG_LIB)/*)

# QEMU stops a program that has not reached the finisher after this many seconds
QEMU_TIMEOUT  ?= 120
QEMU_FLAGS    := -M virt -cpu rv64,v=true,vlen=128,elen=64 -m 128M -smp 1 -bios none \
                 -display none -serial none -monitor none \
                 -accel tcg,one-insn-per-tb=on
QEMU_LOG      := in_asm,exec,nochain,int

RANDOM_SEEDS  := 1 2 3 4 5 6 7 8
RANDOM_PROGS  := $(addprefix rand_s,$(RANDOM_SEEDS))

# Programs that store to code or page tables, or write satp, need the register dumps
FULL_TRACE    := smc_fencei page_split_sv39 page_split_sv48 user_kernel_window asid_stale_btb \
                 sfence_select walk_access_fault walk_faults page_split_mega itlb_capacity \
                 end_length_swap asid_call_length satp_chain head_kept_length

CASE_PROGS    := $(sort $(basename $(notdir $(wildcard $(PROG_SRC)/*.c $(PROG_SRC)/*.S))))
PROGRAMS      := $(CASE_PROGS) $(RANDOM_PROGS)

# Branch-heavy random programs, built for their own tests only
BRANCH_PROGS  := rand_b101 rand_d101

# rvc_windows at three times its iterations, built for its own tests only
LONG_CASES    := rvc_windows_x3

.PHONY: programs
programs: $(foreach p,$(PROGRAMS) $(BRANCH_PROGS) $(LONG_CASES),$(PROG_DIR)/$(p).hex $(PROG_DIR)/$(p).trace)

$(PROG_DIR)/%.elf: $(PROG_SRC)/%.c $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/%.elf: $(PROG_SRC)/%.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/rvc_windows_x3.elf: $(PROG_SRC)/rvc_windows.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DITERATIONS=192 $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/rand_s%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --output $@

$(PROG_DIR)/rand_s%.elf: $(PROG_DIR)/rand_s%.S $(PROG_DEPS)
	$(PROG_CC) $(PROG_CFLAGS) $(PROG_LIB)/crt0.S $< -o $@

# Runs of dense 32-bit branches (rand_b), compressed branches and loops (rand_c), and both
# (rand_d)
$(PROG_DIR)/rand_b%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --dense-branches --output $@

$(PROG_DIR)/rand_c%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --compressed-branches --output $@

$(PROG_DIR)/rand_d%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --compressed-branches --dense-branches --output $@

$(PROG_DIR)/rand_b%.elf: $(PROG_DIR)/rand_b%.S $(PROG_DEPS)
	$(PROG_CC) $(PROG_CFLAGS) $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/rand_c%.elf: $(PROG_DIR)/rand_c%.S $(PROG_DEPS)
	$(PROG_CC) $(PROG_CFLAGS) $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/rand_d%.elf: $(PROG_DIR)/rand_d%.S $(PROG_DEPS)
	$(PROG_CC) $(PROG_CFLAGS) $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/%.hex: $(PROG_DIR)/%.elf
	$(PROG_OBJCOPY) -O verilog --verilog-data-width=1 $< $@
	$(PROG_OBJDUMP) -d $< > $(PROG_DIR)/$*.dis

# The QEMU log is removed once it is converted
$(PROG_DIR)/%.trace: $(PROG_DIR)/%.elf dv/scripts/qemu_trace.py
	timeout $(QEMU_TIMEOUT) $(QEMU) $(QEMU_FLAGS) -kernel $< \
	  -d $(QEMU_LOG)$(if $(filter $*,$(FULL_TRACE)),$(comma)cpu) -D $(PROG_DIR)/$*.qemu.log
	$(PYTHON) dv/scripts/qemu_trace.py $(if $(filter $*,$(FULL_TRACE)),--full) \
	  $(PROG_DIR)/$*.qemu.log $@.tmp
	mv $@.tmp $@
	rm -f $(PROG_DIR)/$*.qemu.log

.PRECIOUS: $(PROG_DIR)/%.elf $(PROG_DIR)/rand_s%.S $(PROG_DIR)/rand_b%.S $(PROG_DIR)/rand_c%.S \
            $(PROG_DIR)/rand_d%.S

# DENSER CASE PROGRAMS
# Case programs built again with a define that adds calls or stores to their loops,
# for the tests whose event counts would otherwise sit close to their floors.
DENSE_CASE_PROGS := vector_seg_stores page_split_sv39_calls itlb_full
FULL_TRACE       += page_split_sv39_calls itlb_full

$(PROG_DIR)/vector_seg_stores.elf: $(PROG_SRC)/vector_seg.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DLOOP_STORE $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/page_split_sv39_calls.elf: $(PROG_SRC)/page_split_sv39.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DLEAF_CALLS=16 $(PROG_LIB)/crt0.S $< -o $@

# 47 leaf pages and the loop's own page fill the 48-entry ITLB exactly
$(PROG_DIR)/itlb_full.elf: $(PROG_SRC)/itlb_capacity.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DPAGES=47 $(PROG_LIB)/crt0.S $< -o $@

programs: $(foreach p,$(DENSE_CASE_PROGS),$(PROG_DIR)/$(p).hex $(PROG_DIR)/$(p).trace)

# latency_refetch without its fence, so that its targets hit in the micro-op cache
$(PROG_DIR)/latency_refetch_hot.elf: $(PROG_SRC)/latency_refetch.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DNO_FENCE $(PROG_LIB)/crt0.S $< -o $@

programs: $(PROG_DIR)/latency_refetch_hot.hex $(PROG_DIR)/latency_refetch_hot.trace

# latency_window_end without its fence, and with a plain 32-bit or a 16-bit first
# instruction at each target
$(PROG_DIR)/latency_window_end_hot.elf: $(PROG_SRC)/latency_window_end.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DNO_FENCE $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/latency_window_end_plain.elf: $(PROG_SRC)/latency_window_end.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DPLAIN_HEAD $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/latency_window_end_short.elf: $(PROG_SRC)/latency_window_end.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DSHORT_HEAD $(PROG_LIB)/crt0.S $< -o $@

programs: $(foreach p,latency_window_end_hot latency_window_end_plain latency_window_end_short,\
  $(PROG_DIR)/$(p).hex $(PROG_DIR)/$(p).trace)

# latency_override without its fence, so that its targets hit in the micro-op cache
$(PROG_DIR)/latency_override_hot.elf: $(PROG_SRC)/latency_override.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DNO_FENCE $(PROG_LIB)/crt0.S $< -o $@

programs: $(PROG_DIR)/latency_override_hot.hex $(PROG_DIR)/latency_override_hot.trace

# latency_late_jump with a plain addi head, with a head that straddles into the
# window, with the jump at halfword 14 or behind c.addi, and with a missed return in
# place of the jump
LATE_JUMP_BUILDS := latency_late_jump_plain:-DPLAIN_HEAD \
                    latency_late_jump_straddler:-DSTRADDLE_HEAD,-DLAST_SLOT \
                    latency_late_jump_last:-DLAST_SLOT \
                    latency_late_jump_last_plain:-DLAST_SLOT,-DPLAIN_HEAD \
                    latency_late_jump_short:-DSHORT_FILL \
                    latency_late_jump_short_plain:-DSHORT_FILL,-DPLAIN_HEAD \
                    latency_late_return:-DMISSED_RETURN \
                    latency_late_return_plain:-DMISSED_RETURN,-DPLAIN_HEAD

define late_jump_build
$(PROG_DIR)/$(1).elf: $(PROG_SRC)/latency_late_jump.S $(PROG_DEPS)
	@mkdir -p $$(@D)
	$(PROG_CC) $(PROG_CFLAGS) $(subst $(comma), ,$(2)) $(PROG_LIB)/crt0.S $$< -o $$@

programs: $(PROG_DIR)/$(1).hex $(PROG_DIR)/$(1).trace
endef

$(foreach b,$(LATE_JUMP_BUILDS),\
  $(eval $(call late_jump_build,$(word 1,$(subst :, ,$(b))),$(word 2,$(subst :, ,$(b))))))

# latency_stall with a plain 32-bit addi in place of each segment load
$(PROG_DIR)/latency_stall_plain.elf: $(PROG_SRC)/latency_stall.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DPLAIN_HEAD $(PROG_LIB)/crt0.S $< -o $@

programs: $(PROG_DIR)/latency_stall_plain.hex $(PROG_DIR)/latency_stall_plain.trace

# head_kept_hot and restart_training without their fences, so that the micro-op cache
# holds their code
$(PROG_DIR)/head_kept_hot_uc.elf: $(PROG_SRC)/head_kept_hot.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DNO_FENCE $(PROG_LIB)/crt0.S $< -o $@

$(PROG_DIR)/restart_training_uc.elf: $(PROG_SRC)/restart_training.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DNO_FENCE $(PROG_LIB)/crt0.S $< -o $@

programs: $(foreach p,head_kept_hot_uc restart_training_uc,$(PROG_DIR)/$(p).hex $(PROG_DIR)/$(p).trace)

# latency_return without its fence, so that its returns hit in the micro-op cache
$(PROG_DIR)/latency_return_hot.elf: $(PROG_SRC)/latency_return.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) -DNO_FENCE $(PROG_LIB)/crt0.S $< -o $@

programs: $(PROG_DIR)/latency_return_hot.hex $(PROG_DIR)/latency_return_hot.trace

# resume_first_block has no start-up code, because its first instruction must be at the
# boot address, and its satp write needs the register dumps
FULL_TRACE += resume_first_block

$(PROG_DIR)/resume_first_block.elf: $(PROG_SRC)/resume_first_block.S $(PROG_DEPS)
	@mkdir -p $(@D)
	$(PROG_CC) $(PROG_CFLAGS) $< -o $@
