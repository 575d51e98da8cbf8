# Top-level testbench build, the test list and the test run with its summary.

TB_DIR        := $(BUILD)/tb
TB_BIN        := $(TB_DIR)/Vcfe_tb_top
TB_ROM        := $(TB_DIR)/rom.hex
TB_FILES      := dv/tb/files.f
TB_JOBS       ?= 2
TB_TIMEOUT    ?= 900
KNOWN_FAILURES := dv/tests/known_failures.txt

# Instructions retired before a random test stops
TB_INSTS      ?= 20000

# PROGRAM GROUPS
# A group left empty by the programs present still gets a test, which fails on the
# missing program rather than being skipped.
LOOP_PROGS    := $(or $(filter loop_%,$(CASE_PROGS)),missing_loop_program)
VECTOR_PROG   := $(or $(firstword $(filter vec%,$(CASE_PROGS))),missing_vector_program)
STRADDLE_PROG := $(or $(firstword $(filter straddl%,$(CASE_PROGS))),missing_straddler_program)
PATCH_PROG    := $(or $(filter patch_midflight,$(CASE_PROGS)),$(VECTOR_PROG))
ENC_PROG      := $(or $(filter enc_match,$(CASE_PROGS)),$(firstword $(LOOP_PROGS)))
RESET_PROGS   := $(firstword $(LOOP_PROGS)) $(firstword $(RANDOM_PROGS))

# TEST LIST
# One line per test: name, testbench test, program, seed.
TOP_TESTS :=
define top_test
TOP_TESTS += $(1)
TEST_ARGS_$(1) := +test=$(2) +prog=$(PROG_DIR)/$(3).hex +seed=$(4) +verilator+seed+$(4)
endef

$(eval $(call top_test,smoke,smoke,$(firstword $(LOOP_PROGS)),1))
$(foreach p,$(PROGRAMS),$(eval $(call top_test,random_$(p),random,$(p),11)))
$(foreach p,$(PROGRAMS),$(eval $(call top_test,redirects_$(p),redirects,$(p),23)))
$(foreach p,$(RESET_PROGS),$(eval $(call top_test,reset_$(p),reset,$(p),37)))
$(eval $(call top_test,patch_mid,patch_mid,$(PATCH_PROG),41))
$(eval $(call top_test,patch_jump,patch_jump,$(PATCH_PROG),43))
$(eval $(call top_test,enc_match_xori,enc_match,$(ENC_PROG),47))
$(eval $(call top_test,enc_match_cslli,enc_match,$(ENC_PROG),53))
TEST_ARGS_enc_match_xori += +enc_value=5a57c793
TEST_ARGS_enc_match_cslli += +enc_value=00571713
$(foreach p,$(LOOP_PROGS),$(eval $(call top_test,rate_$(p),rate,$(p),5)))
$(eval $(call top_test,latency_loop,latency,$(firstword $(LOOP_PROGS)),7))
$(eval $(call top_test,latency_vector,latency,$(VECTOR_PROG),7))
$(eval $(call top_test,latency_straddler,latency,$(STRADDLE_PROG),7))
$(eval $(call top_test,latency_patched,latency,$(PATCH_PROG),7))
TEST_ARGS_latency_patched += +patched
$(eval $(call top_test,patch_cost,patch_cost,$(PATCH_PROG),3))
$(eval $(call top_test,patch_latency,patch_latency,$(PATCH_PROG),3))

# DESIGN REVIEW CASES
# Each program also runs in the random and redirects tests above.
REVIEW_PROG    = $(or $(filter $(1),$(CASE_PROGS)),missing_$(1))
FETCH_ERROR_ARGS := +l2_error_base=80080000 +l2_error_limit=8008003f +expect_bus_error

$(eval $(call top_test,override_after_redirect,smoke,$(call REVIEW_PROG,override_redirect),61))
TEST_ARGS_override_after_redirect += +min_overrides=1
$(eval $(call top_test,straddle_fast,smoke,$(STRADDLE_PROG),61))
$(eval $(call top_test,uc_one_window_fast,smoke,$(call REVIEW_PROG,uc_one_window),61))
$(eval $(call top_test,ras_nested_leaf_fast,smoke,$(call REVIEW_PROG,ras_nested_leaf),61))
TEST_ARGS_ras_nested_leaf_fast += +max_ret_mispredicts=10 +max_ret_excess=0
$(eval $(call top_test,ras_overflow_fast,smoke,$(call REVIEW_PROG,ras_overflow),61))
TEST_ARGS_ras_overflow_fast += +max_ret_excess=0
$(eval $(call top_test,smc_slow_line,smc_slow,$(call REVIEW_PROG,smc_fencei),61))
$(eval $(call top_test,fetch_error_prefetch,smoke,$(call REVIEW_PROG,fetch_error),61))
TEST_ARGS_fetch_error_prefetch += $(FETCH_ERROR_ARGS)
TEST_ARGS_random_fetch_error += $(FETCH_ERROR_ARGS)
TEST_ARGS_redirects_fetch_error += $(FETCH_ERROR_ARGS)
$(eval $(call top_test,user_kernel_window_fast,smoke,$(call REVIEW_PROG,user_kernel_window),61))
$(eval $(call top_test,patch_redirect_sweep,patch_sweep,$(PATCH_PROG),61))
$(eval $(call top_test,routine_rate_vector,routine_rate,$(VECTOR_PROG),3))
$(eval $(call top_test,routine_rate_patch,routine_rate,$(PATCH_PROG),3))
$(eval $(call top_test,patch_detour_w1,patch_cost,$(PATCH_PROG),3))
TEST_ARGS_patch_detour_w1 += +detour_word=1
$(eval $(call top_test,asid_stale_btb_fast,smoke,$(call REVIEW_PROG,asid_stale_btb),61))
$(eval $(call top_test,shared_window_share,rate,$(call REVIEW_PROG,shared_window),61))
TEST_ARGS_shared_window_share += +min_uc_share=85 +rate_warmup=2000

# SELECTIVE FENCES AND RESETS
SFENCE_PROG    = $(call REVIEW_PROG,sfence_select)
$(eval $(call top_test,sfence_select_forms,sfence,$(SFENCE_PROG),71))
$(eval $(call top_test,sfence_select_in_walk,sfence,$(SFENCE_PROG),73))
TEST_ARGS_sfence_select_in_walk += +fence_in_walk
$(eval $(call top_test,sfence_page_split,sfence,$(call REVIEW_PROG,page_split_sv39),71))
$(eval $(call top_test,reset_walk_page_split,reset,$(call REVIEW_PROG,page_split_sv39),79))
$(eval $(call top_test,reset_stale_walk_page_split,reset,$(call REVIEW_PROG,page_split_sv39),83))
TEST_ARGS_reset_walk_page_split += +reset_in_walk
TEST_ARGS_reset_stale_walk_page_split += +reset_in_walk +stale_walk

# UNIT SEEDS
# Unit tests again on other seeds, run from the binary that the unit's own test
# builds so that the two never build it at once.
define unit_seed_test
TOP_TESTS += unit_$(1)_seed$(2)
$(TB_DIR)/results/unit_$(1)_seed$(2).result: | $(TB_DIR)/results/unit_$(1).result
	@mkdir -p $$(@D) $(TB_DIR)/logs
	@cd $(BUILD)/unit/$(1) && timeout $(TB_TIMEOUT) ./Vtb_$(1) +verilator+rand+reset+2 \
	  +verilator+seed+$(2) > $(abspath $(TB_DIR))/logs/unit_$(1)_seed$(2).log 2>&1; rc=$$$$?; \
	  if [ $$$$rc -eq 0 ] && grep -q '^PASS' $(abspath $(TB_DIR))/logs/unit_$(1)_seed$(2).log; \
	  then echo pass > $$(abspath $$@); else echo fail > $$(abspath $$@); fi
endef

$(eval $(call unit_seed_test,dirp,8))
$(foreach seed,9 11 22,$(eval $(call unit_seed_test,decode,$(seed))))

# COVERAGE CLOSURE
# Fences injected at a high rate meet micro-op cache fills and pending patch commits,
# and the new programs each bring the fault or eviction that names them.
FENCE_MIX_ARGS := +inject_fencei=40 +inject_sfence=40

$(eval $(call top_test,fence_mix_fill,redirects,$(call REVIEW_PROG,redirect_fill),89))
TEST_ARGS_fence_mix_fill += $(FENCE_MIX_ARGS)
$(eval $(call top_test,fence_mix_commit,patch_sweep,$(call REVIEW_PROG,patch_mispredict),89))
$(eval $(call top_test,fence_mix_commit_b,patch_sweep,$(call REVIEW_PROG,patch_mispredict),97))
TEST_ARGS_fence_mix_commit += $(FENCE_MIX_ARGS)
TEST_ARGS_fence_mix_commit_b += $(FENCE_MIX_ARGS)
$(eval $(call top_test,fetch_error_upper_fast,smoke,$(call REVIEW_PROG,fetch_error_upper),89))
TEST_ARGS_fetch_error_upper_fast += $(FETCH_ERROR_ARGS)
TEST_ARGS_random_fetch_error_upper += $(FETCH_ERROR_ARGS)
TEST_ARGS_redirects_fetch_error_upper += $(FETCH_ERROR_ARGS)
$(eval $(call top_test,walk_access_fault_fast,smoke,$(call REVIEW_PROG,walk_access_fault),89))
$(eval $(call top_test,back_inval_set_fast,smoke,$(call REVIEW_PROG,back_inval_set),89))

# REQUIREMENT TRACE
# Redirects held until a commit is pending, every PSLVERR case, masked CAM and
# encoding entries, resets with a patch image, DECERR and single-beat errors, walker
# and ITLB faults on every page size, 2 MiB page ends, the direction, loop and indirect
# predictors, commits held until the FTQ is full, long rename stalls, and the port
# checks of +check_ports.
MIX_PROG       = $(call REVIEW_PROG,patch_mispredict)
ERROR_PROG     = $(call REVIEW_PROG,fetch_error)
JUMP_PROG      = $(call REVIEW_PROG,fetch_error_jump)
WALK_PROG      = $(call REVIEW_PROG,walk_faults)

$(eval $(call top_test,commit_redirect_mix,commit_redirect,$(MIX_PROG),101))
$(eval $(call top_test,commit_redirect_mid,commit_redirect,$(PATCH_PROG),103))
$(eval $(call top_test,commit_redirect_swap_cycle,commit_redirect,$(MIX_PROG),101))
TEST_ARGS_commit_redirect_swap_cycle += +check_swap_cycle
$(eval $(call top_test,apb_errors,apb_errors,$(PATCH_PROG),107))
$(eval $(call top_test,patch_mask,patch_mask,$(PATCH_PROG),109))
$(eval $(call top_test,reset_patch,reset_patch,$(PATCH_PROG),113))

$(eval $(call top_test,fetch_error_decerr,smoke,$(ERROR_PROG),127))
$(eval $(call top_test,fetch_error_decerr_random,random,$(ERROR_PROG),131))
$(eval $(call top_test,fetch_error_upper_decerr,smoke,$(call REVIEW_PROG,fetch_error_upper),137))
$(eval $(call top_test,fetch_error_beat0,smoke,$(ERROR_PROG),139))
$(eval $(call top_test,fetch_error_beat1,smoke,$(ERROR_PROG),149))
$(eval $(call top_test,fetch_error_jump_fast,smoke,$(JUMP_PROG),193))
$(eval $(call top_test,fetch_error_jump_beat1,smoke,$(JUMP_PROG),197))
$(eval $(call top_test,fetch_error_jump_decerr,smoke,$(JUMP_PROG),199))
TEST_ARGS_fetch_error_decerr += $(FETCH_ERROR_ARGS) +l2_error_decerr
TEST_ARGS_fetch_error_decerr_random += $(FETCH_ERROR_ARGS) +l2_error_decerr
TEST_ARGS_fetch_error_upper_decerr += $(FETCH_ERROR_ARGS) +l2_error_decerr
TEST_ARGS_fetch_error_beat0 += $(FETCH_ERROR_ARGS) +l2_error_beat=0
TEST_ARGS_fetch_error_beat1 += $(FETCH_ERROR_ARGS) +l2_error_beat=1
TEST_ARGS_fetch_error_jump_fast += $(FETCH_ERROR_ARGS)
TEST_ARGS_fetch_error_jump_beat1 += $(FETCH_ERROR_ARGS) +l2_error_beat=1
TEST_ARGS_fetch_error_jump_decerr += $(FETCH_ERROR_ARGS) +l2_error_decerr
TEST_ARGS_random_fetch_error_jump += $(FETCH_ERROR_ARGS)
TEST_ARGS_redirects_fetch_error_jump += $(FETCH_ERROR_ARGS)

$(eval $(call top_test,enc_match_add_masked,enc_match,$(ENC_PROG),251))
TEST_ARGS_enc_match_add_masked += +enc_value=00000033 +enc_mask=fe00707f

$(eval $(call top_test,walk_faults_fast,smoke,$(WALK_PROG),151))
$(eval $(call top_test,page_split_mega_fast,smoke,$(call REVIEW_PROG,page_split_mega),257))
$(eval $(call top_test,sfence_page_split_mega,sfence,$(call REVIEW_PROG,page_split_mega),263))
$(eval $(call top_test,itlb_capacity_fast,smoke,$(call REVIEW_PROG,itlb_capacity),281))
TEST_ARGS_itlb_capacity_fast += +max_walks=82
$(eval $(call top_test,reset_walk_faults,reset,$(WALK_PROG),157))
TEST_ARGS_reset_walk_faults += +reset_in_walk +stale_walk

$(eval $(call top_test,trip_count_fast,smoke,$(call REVIEW_PROG,trip_count),163))
TEST_ARGS_trip_count_fast += +max_insts=100000 +mispredict_from=18000 +max_mispredicts=4
$(eval $(call top_test,branch_pattern_fast,smoke,$(call REVIEW_PROG,branch_pattern),239))
TEST_ARGS_branch_pattern_fast += +max_insts=100000 +mispredict_from=20000 +max_mispredicts=160
$(eval $(call top_test,indirect_pattern_fast,smoke,$(call REVIEW_PROG,indirect_pattern),167))
TEST_ARGS_indirect_pattern_fast += +max_insts=100000 +max_ind_mispredicts=150
$(eval $(call top_test,ftq_hold_loop,ftq_hold,$(firstword $(LOOP_PROGS)),181))
$(eval $(call top_test,ftq_hold_calls,ftq_hold,$(call REVIEW_PROG,call_heavy),191))
TEST_ARGS_ftq_hold_loop += +max_insts=200000
TEST_ARGS_ftq_hold_calls += +max_insts=200000
$(eval $(call top_test,stall_bursts_patch,stall_bursts,$(PATCH_PROG),211))
$(eval $(call top_test,stall_bursts_vector,stall_bursts,$(VECTOR_PROG),223))
$(eval $(call top_test,stall_bursts_loop,stall_bursts,$(firstword $(LOOP_PROGS)),227))
$(eval $(call top_test,stall_bursts_detour,stall_bursts,$(PATCH_PROG),229))
$(eval $(call top_test,stall_bursts_detour_mix,stall_bursts,$(MIX_PROG),233))
TEST_ARGS_stall_bursts_detour += +stall_detour
TEST_ARGS_stall_bursts_detour_mix += +stall_detour

$(eval $(call top_test,wrong_path_rand,random,$(firstword $(RANDOM_PROGS)),269))
$(eval $(call top_test,wrong_path_calls,random,$(call REVIEW_PROG,call_heavy),271))
$(eval $(call top_test,wrong_path_mix,random,$(MIX_PROG),277))
$(foreach t,wrong_path_rand wrong_path_calls wrong_path_mix,$(eval TEST_ARGS_$(t) += +wrong_path=50))

$(eval $(call top_test,ports_page_split_sv48,random,$(call REVIEW_PROG,page_split_sv48),173))
$(eval $(call top_test,reset_ports_loop,reset,$(firstword $(LOOP_PROGS)),179))
$(foreach t,commit_redirect_mix commit_redirect_mid commit_redirect_swap_cycle apb_errors \
  patch_mask reset_patch walk_faults_fast itlb_capacity_fast reset_walk_faults \
  ports_page_split_sv48 reset_ports_loop,$(eval TEST_ARGS_$(t) += +check_ports))

# MICRO-OP QUEUE ROUTINE FLUSH
# The directed test of the queue's wait for a discarded routine, run alone from
# the binary of the micro-op cache unit test.
TOP_TESTS += unit_uop_cache_routine_flush
$(TB_DIR)/results/unit_uop_cache_routine_flush.result: | $(TB_DIR)/results/unit_uop_cache.result
	@mkdir -p $(@D) $(TB_DIR)/logs
	@cd $(BUILD)/unit/uop_cache && timeout $(TB_TIMEOUT) ./Vtb_uop_cache +verilator+rand+reset+2 \
	  +routine_flush_only > $(abspath $(TB_DIR))/logs/unit_uop_cache_routine_flush.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS' $(abspath $(TB_DIR))/logs/unit_uop_cache_routine_flush.log; \
	  then echo pass > $(abspath $@); else echo fail > $(abspath $@); fi

# LONG ROUTINE SHOWN EARLY
# Fetch-side flushes and redirects around a routine that the queue shows before
# its end, run alone from the binary of the micro-op cache unit test.
TOP_TESTS += unit_uop_cache_long_show
$(TB_DIR)/results/unit_uop_cache_long_show.result: | $(TB_DIR)/results/unit_uop_cache.result
	@mkdir -p $(@D) $(TB_DIR)/logs
	@cd $(BUILD)/unit/uop_cache && timeout $(TB_TIMEOUT) ./Vtb_uop_cache +verilator+rand+reset+2 \
	  +long_show_only > $(abspath $(TB_DIR))/logs/unit_uop_cache_long_show.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS' $(abspath $(TB_DIR))/logs/unit_uop_cache_long_show.log; \
	  then echo pass > $(abspath $@); else echo fail > $(abspath $@); fi

# KEPT HEAD OF A PRE-DECODE REDIRECT
KEPT_PROG      = $(call REVIEW_PROG,kept_head)
$(eval $(call top_test,kept_head_fast,smoke,$(KEPT_PROG),283))
$(eval $(call top_test,kept_head_stalls,stall_bursts,$(KEPT_PROG),287))
$(eval $(call top_test,kept_head_detour,stall_bursts,$(KEPT_PROG),293))
TEST_ARGS_kept_head_fast += +min_pd_redirects=200
TEST_ARGS_kept_head_detour += +stall_detour

# DIRECTED WINDOWS, ROUTINES AND RETURNS
# Compressed transfers in every window position, routines under rename stalls of 1 to
# 10 cycles, chains of one- and two-micro-op windows, and a return stack wrong path.
# Each program also runs in the random and redirects tests above.
RVC_PROG       = $(call REVIEW_PROG,rvc_windows)
SEQ_PROG       = $(call REVIEW_PROG,seq_back_to_back)
CHAIN_PROG     = $(call REVIEW_PROG,jump_chain)
RAS_WP_PROG    = $(call REVIEW_PROG,ras_wrong_path)
STALL_RUN_ARGS := +stall_run=10

$(eval $(call top_test,rvc_windows_fast,smoke,$(RVC_PROG),301))
$(eval $(call top_test,rvc_windows_random,random,$(RVC_PROG),307))
$(eval $(call top_test,rvc_windows_redirects,redirects,$(RVC_PROG),311))
$(eval $(call top_test,rvc_windows_redirects_b,redirects,$(RVC_PROG),313))
$(foreach t,rvc_windows_fast rvc_windows_random rvc_windows_redirects rvc_windows_redirects_b,\
  $(eval TEST_ARGS_$(t) += +max_insts=100000))

$(eval $(call top_test,seq_stall_runs,random,$(SEQ_PROG),317))
$(eval $(call top_test,seq_stall_runs_b,random,$(SEQ_PROG),319))
$(eval $(call top_test,seq_stall_runs_heavy,random,$(SEQ_PROG),331))
$(eval $(call top_test,seq_stall_runs_vector,random,$(VECTOR_PROG),337))
$(eval $(call top_test,seq_stall_runs_detour,stall_bursts,$(SEQ_PROG),347))
$(eval $(call top_test,seq_stall_runs_redirects,redirects,$(SEQ_PROG),349))
$(foreach t,seq_stall_runs seq_stall_runs_b seq_stall_runs_heavy seq_stall_runs_vector \
  seq_stall_runs_detour seq_stall_runs_redirects,$(eval TEST_ARGS_$(t) += $(STALL_RUN_ARGS)))
$(eval $(call top_test,seq_stall_runs_copies,stall_bursts,$(SEQ_PROG),373))
$(eval $(call top_test,seq_stall_runs_copies_b,stall_bursts,$(SEQ_PROG),379))
TEST_ARGS_seq_stall_runs_heavy += +stall_pct=50
TEST_ARGS_seq_stall_runs_detour += +stall_detour
TEST_ARGS_seq_stall_runs_copies += $(STALL_RUN_ARGS) +stall_detour +detour_entry=140 +detour_words=5
TEST_ARGS_seq_stall_runs_copies_b += $(STALL_RUN_ARGS) +stall_detour +detour_entry=140 +detour_words=6

$(eval $(call top_test,queue_fill_chain,queue_fill,$(CHAIN_PROG),353))
TEST_ARGS_queue_fill_chain += +max_insts=100000

$(eval $(call top_test,ras_wrong_path_fast,smoke,$(RAS_WP_PROG),359))
$(eval $(call top_test,ras_wrong_path_random,random,$(RAS_WP_PROG),367))
TEST_ARGS_ras_wrong_path_fast += +max_insts=100000 +max_ret_excess=0
TEST_ARGS_ras_wrong_path_random += +max_insts=100000

# COMPRESSED BRANCH FALL-THROUGH
# Blocks that end at a compressed conditional branch, the second of their window,
# and fall through it.
CFALL_PROG     = $(call REVIEW_PROG,cond_fall)
$(eval $(call top_test,cond_fall_redirects,redirects,$(CFALL_PROG),1))
$(eval $(call top_test,cond_fall_fence,redirects,$(CFALL_PROG),89))
TEST_ARGS_cond_fall_fence += $(FENCE_MIX_ARGS)

# SEED SWEEP
# Bus, walker and rename stress past the random test's figures, and branch-heavy random
# programs. rand_d101 ends blocks at compressed branches that fall through.
$(eval $(call top_test,sweep_rvc_fall,random,rand_d101,11))
$(eval $(call top_test,sweep_dense_fence_mix,redirects,rand_b101,1))
TEST_ARGS_sweep_dense_fence_mix += $(FENCE_MIX_ARGS)
$(eval $(call top_test,sweep_rename_stall,random,$(call REVIEW_PROG,switch_table),51))
TEST_ARGS_sweep_rename_stall += +stall_pct=95
$(eval $(call top_test,sweep_l2_slow,random,rand_s3,53))
TEST_ARGS_sweep_l2_slow += +l2_lat_min=300 +l2_lat_max=500 +max_insts=8000
$(eval $(call top_test,sweep_bus_stalls,random,$(call REVIEW_PROG,page_split_sv48),55))
TEST_ARGS_sweep_bus_stalls += +l2_ar_stall=90 +l2_r_stall=90 +ptw_stall=90
$(eval $(call top_test,sweep_l2_in_order,redirects,rand_s3,35))
TEST_ARGS_sweep_l2_in_order += +l2_lat_min=1 +l2_lat_max=2 +l2_r_stall=0 +l2_ar_stall=0 +l2_in_order
$(eval $(call top_test,sweep_heavy_injection,redirects,$(call REVIEW_PROG,call_heavy),57))
TEST_ARGS_sweep_heavy_injection += +inject_interrupt=100 +inject_resume=100 +inject_fencei=20 \
  +inject_sfence=20 +wrong_path=100 +max_insts=8000

# REDIRECT LATENCY BY TARGET
# Indirect calls to cold and hot targets of each kind. The whole-register load routine
# (0x100) of the patched kind is patched in place before the calls start.
TARGETS_PROG   = $(call REVIEW_PROG,redirect_targets)
$(eval $(call top_test,latency_targets_uc,latency_targets,$(TARGETS_PROG),401))
$(eval $(call top_test,latency_targets_ic,latency_targets,$(TARGETS_PROG),409))
TEST_ARGS_latency_targets_uc += +patch_entry=100 +target_path=uc
TEST_ARGS_latency_targets_ic += +patch_entry=100 +target_path=ic

# RETURN STACK, BLOCK-END LENGTHS AND QUEUE SHAPES
# A wrong path that returns three times and calls, a resume repeated 1 to 7 cycles
# later so that it meets a return in P0, P1 and P2, calls and jumps rewritten to the
# other length at every halfword of a window, and the queue behind rename stalls on
# chains of one- and two-micro-op windows and on a loop streamed from the micro-op cache.
RAS_DEEP_PROG  = $(call REVIEW_PROG,ras_deep_wrong_path)
END_SWAP_PROG  = $(call REVIEW_PROG,end_length_swap)

$(eval $(call top_test,ras_deep_wrong_path_fast,smoke,$(RAS_DEEP_PROG),389))
$(eval $(call top_test,ras_deep_wrong_path_random,random,$(RAS_DEEP_PROG),397))
$(eval $(call top_test,ras_deep_wrong_path_resume,random,$(RAS_DEEP_PROG),401))
TEST_ARGS_ras_deep_wrong_path_resume += +wrong_path=50
$(eval $(call top_test,ras_stage_sweep,ras_stage,$(call REVIEW_PROG,ras_stage_sweep),409))
$(foreach t,ras_deep_wrong_path_fast ras_deep_wrong_path_random ras_deep_wrong_path_resume \
  ras_stage_sweep,$(eval TEST_ARGS_$(t) += +max_insts=100000 +exact_returns))

$(eval $(call top_test,end_length_swap_fast,smoke,$(END_SWAP_PROG),419))
$(eval $(call top_test,end_length_swap_random,random,$(END_SWAP_PROG),421))
$(foreach t,end_length_swap_fast end_length_swap_random,\
  $(eval TEST_ARGS_$(t) += +max_insts=100000 +max_ret_excess=0 +exact_returns))

$(eval $(call top_test,queue_fill_one,queue_fill,$(call REVIEW_PROG,queue_chain_one),431))
$(eval $(call top_test,queue_fill_two,queue_fill,$(call REVIEW_PROG,queue_chain_two),433))
$(eval $(call top_test,queue_fill_mixed,queue_fill,$(call REVIEW_PROG,queue_chain_mixed),439))
$(eval $(call top_test,queue_fill_loop,queue_fill,$(firstword $(LOOP_PROGS)),443))
$(foreach t,queue_fill_one queue_fill_two queue_fill_mixed queue_fill_loop,\
  $(eval TEST_ARGS_$(t) += +max_insts=100000))

# RETURN STACK AGAINST A PLAIN STACK
# Every redirects_ and ras_ test, including those added above, fails when more returns
# go to a wrong target than a plain 32-entry stack gets wrong on the same trace.
$(foreach t,$(filter redirects_% ras_%,$(TOP_TESTS)),$(eval TEST_ARGS_$(t) += +max_ret_excess=0))

# LONG PATCHED ROUTINES
# The move routine patched to 61 to 519 micro-ops, and to 4,096 with copies, behind
# mispredicting branches, in blocks that the micro-op cache streams and that the
# decoders build, with rename stall bursts, cold return windows that pre-decode flushes
# in full, P2 overrides, slow L2 answers and injected fences and interrupts. In
# long_routine_commit_held the patch is committed while rename has held everything
# since reset, behind the serializing CSR writes of the start-up code.
LONG_PROG      = $(call REVIEW_PROG,long_routine)

$(eval $(call top_test,long_routine_61,long_routine,$(LONG_PROG),457))
$(eval $(call top_test,long_routine_61_b,long_routine,$(LONG_PROG),5))
$(eval $(call top_test,long_routine_61_c,long_routine,$(LONG_PROG),1))
$(eval $(call top_test,long_routine_120,long_routine,$(LONG_PROG),461))
$(eval $(call top_test,long_routine_250_slow,long_routine,$(LONG_PROG),463))
$(eval $(call top_test,long_routine_max,long_routine,$(LONG_PROG),467))
$(eval $(call top_test,long_routine_max_slow,long_routine,$(LONG_PROG),479))
$(eval $(call top_test,long_routine_copies,long_routine,$(LONG_PROG),487))
$(eval $(call top_test,long_routine_copies_loop,long_routine,$(LONG_PROG),487))
$(eval $(call top_test,long_routine_inject,long_routine,$(LONG_PROG),491))
$(eval $(call top_test,long_routine_commit_held,long_routine,$(LONG_PROG),499))
TEST_ARGS_long_routine_61 += +long_words=60
TEST_ARGS_long_routine_commit_held += +long_words=60 +long_stage_at=0 +max_insts=6000
TEST_ARGS_long_routine_61_b += +long_words=60
TEST_ARGS_long_routine_61_c += +long_words=60
TEST_ARGS_long_routine_120 += +long_words=120
TEST_ARGS_long_routine_250_slow += +long_words=250 +l2_lat_min=40 +l2_lat_max=160
TEST_ARGS_long_routine_max += +long_words=511
TEST_ARGS_long_routine_max_slow += +long_words=511 +l2_lat_min=40 +l2_lat_max=160
TEST_ARGS_long_routine_copies += +long_words=511 +long_copies +max_insts=1200 +max_cycles=400000
TEST_ARGS_long_routine_copies_loop += +long_words=511 +long_copies +max_insts=6000 \
  +max_cycles=3000000
TEST_ARGS_long_routine_inject += +long_words=200 +inject_interrupt=40 +inject_fencei=30 \
  +inject_sfence=30 +wrong_path=50
$(foreach t,long_routine_61 long_routine_61_b long_routine_61_c long_routine_120 long_routine_250_slow long_routine_max \
  long_routine_max_slow long_routine_inject,$(eval TEST_ARGS_$(t) += +max_insts=6000 +max_cycles=400000))

# PATCHED ROUTINES WITH NO END WORD
# The move routine patched into a loop of 2 to 90 words with no end word, which the
# back-end model abandons after 1 to 240 micro-ops with a resume or an interrupt at the
# next instruction. Each round commits another loop, written before the show, while the
# routine is shown or after its last micro-op taken (in turn in the mix tests), beside
# the pre-decode redirects and P2 overrides of the long routine program.
ENDLESS_TESTS  := endless_commit_before endless_commit_show endless_commit_end \
  endless_commit_flush endless_commit_stall_runs endless_commit_end_resume \
  endless_commit_stall_resume endless_commit_interrupt

$(eval $(call top_test,endless_commit_before,endless_routine,$(LONG_PROG),563))
$(eval $(call top_test,endless_commit_show,endless_routine,$(LONG_PROG),569))
$(eval $(call top_test,endless_commit_end,endless_routine,$(LONG_PROG),571))
$(eval $(call top_test,endless_commit_flush,endless_routine,$(LONG_PROG),577))
$(eval $(call top_test,endless_commit_stall_runs,endless_routine,$(LONG_PROG),587))
TEST_ARGS_endless_commit_before += +endless_commit=before
TEST_ARGS_endless_commit_show += +endless_commit=show +min_endless_held=4
TEST_ARGS_endless_commit_end += +endless_commit=end
TEST_ARGS_endless_commit_flush += +endless_commit=mix +min_endless_flush=4
TEST_ARGS_endless_commit_stall_runs += +endless_commit=mix +stall_run=10 +min_endless_held=2

# As the end and stall tests, with resumes only and no interrupt
$(eval $(call top_test,endless_commit_end_resume,endless_routine,$(LONG_PROG),571))
$(eval $(call top_test,endless_commit_stall_resume,endless_routine,$(LONG_PROG),587))
TEST_ARGS_endless_commit_end_resume += +endless_commit=end +endless_trap=0
TEST_ARGS_endless_commit_stall_resume += +endless_commit=mix +stall_run=10 +min_endless_held=2 \
  +endless_trap=0

# COMMIT written around an interrupt redirect that follows an ordinary instruction
$(eval $(call top_test,endless_commit_interrupt,endless_routine,$(LONG_PROG),593))
TEST_ARGS_endless_commit_interrupt += +endless_commit=interrupt +endless_trap=0 \
  +inject_interrupt=40
$(foreach t,$(ENDLESS_TESTS),$(eval TEST_ARGS_$(t) += +max_insts=6000 +max_cycles=400000 \
  +min_endless_commits=4))

# RELEASE TRACE
# Return stack overflow against a plain 32-entry stack, also on wrong paths and under
# rename stall bursts, block ends of the wrong length under stall bursts and in windows
# that the micro-op cache streams under another ASID than the BTB entry's, and the port
# shape: a mid-cycle flip of uop_ready_i that no output may follow, the prediction
# fields only on the first micro-op of a predicted transfer, and cracked instructions
# split across output groups.
RAS_OVF_PROG   = $(call REVIEW_PROG,ras_overflow)
PORT_ARGS      := +probe_ready +check_pred_fields

$(eval $(call top_test,ras_overflow_exact,smoke,$(RAS_OVF_PROG),503))
$(eval $(call top_test,ras_overflow_wrong_path,random,$(RAS_OVF_PROG),509))
$(eval $(call top_test,ras_overflow_stalls,stall_bursts,$(RAS_OVF_PROG),521))
$(eval $(call top_test,end_length_swap_stalls,stall_bursts,$(END_SWAP_PROG),523))
TEST_ARGS_ras_overflow_wrong_path += +wrong_path=50
$(foreach t,ras_overflow_exact ras_overflow_wrong_path ras_overflow_stalls end_length_swap_stalls,\
  $(eval TEST_ARGS_$(t) += +max_insts=100000 +max_ret_excess=0 +exact_returns +check_pred_fields))

$(eval $(call top_test,asid_call_length_fast,smoke,$(call REVIEW_PROG,asid_call_length),527))
$(eval $(call top_test,asid_call_length_random,random,$(call REVIEW_PROG,asid_call_length),533))
$(foreach t,asid_call_length_fast asid_call_length_random,\
  $(eval TEST_ARGS_$(t) += +max_insts=100000 +max_ret_excess=0 +exact_returns +check_pred_fields))

$(eval $(call top_test,port_shape_calls,random,$(call REVIEW_PROG,call_heavy),541))
$(eval $(call top_test,port_shape_vector,stall_bursts,$(VECTOR_PROG),547))
$(eval $(call top_test,port_shape_redirects,redirects,rvc_windows_x3,557))
TEST_ARGS_port_shape_calls += $(PORT_ARGS) +min_crack_splits=100
TEST_ARGS_port_shape_vector += $(PORT_ARGS) +min_crack_splits=5 +stall_detour
TEST_ARGS_port_shape_redirects += $(PORT_ARGS) +min_crack_splits=5 +max_insts=200000 \
  +max_cycles=450000

# MISSED JUMPS
# Loops closed by a c.j behind a straddler or by the fifth branch of a window, which the
# BTB never holds, and a mid-window branch that falls through on every other lap, with
# rename always ready and under random stalls and bus latency. Returns that the BTB
# misses in streamed windows of the straddler and one-window programs. These tests and
# those without a missed jump today fail on any correct-path jump or return that reaches
# the back end without a prediction.
MISSED_PROG    = $(call REVIEW_PROG,missed_jump)
$(eval $(call top_test,missed_jump_fast,smoke,$(MISSED_PROG),563))
$(eval $(call top_test,missed_jump_random,random,$(MISSED_PROG),569))
$(eval $(call top_test,missed_jump_stalls,stall_bursts,$(MISSED_PROG),571))
# Empty patch commits swept over the laps, so that patch restarts meet picked and
# waiting redirects of jumps already delivered.
$(eval $(call top_test,missed_jump_patch,patch_drop,$(MISSED_PROG),573))
$(eval $(call top_test,missed_return_straddle,smoke,$(STRADDLE_PROG),577))
$(eval $(call top_test,missed_return_one_window,smoke,$(call REVIEW_PROG,uc_one_window),587))
$(foreach t,missed_jump_fast missed_jump_random missed_jump_stalls missed_jump_patch \
  missed_return_straddle \
  missed_return_one_window smoke latency_loop patch_mid patch_jump queue_fill_loop \
  $(filter rate_%,$(TOP_TESTS)),$(eval TEST_ARGS_$(t) += +max_missed_jumps=0))

# FEATURE TRACE
# Micro-op cache sets filled to 7 of 8 ways with groups of 3 ways, an instruction cache
# loop of 48 KiB that must stop reading L2 after its first lap and decode 6 per cycle,
# a burst of misses with prefetches, the history repair under resumes, redirects that
# meet a fill, the last CAM and encoding entries, 48 pages in the 48-entry ITLB, and the
# targets that the rate, cost and commit tests only print, which fail here when their
# own test reports a miss.
$(eval $(call top_test,uc_capacity_share,rate,$(call REVIEW_PROG,uc_capacity),601))
TEST_ARGS_uc_capacity_share += +min_uc_share=85 +rate_warmup=3000
$(eval $(call top_test,ic_capacity_hold,smoke,$(call REVIEW_PROG,ic_capacity),607))
TEST_ARGS_ic_capacity_hold += +max_insts=40000 +feature_from=13000 +max_reads_after=16 \
  +min_decode_peak=6 +min_decode_full=1000
$(eval $(call top_test,miss_burst_in_flight,smoke,$(call REVIEW_PROG,miss_burst),613))
TEST_ARGS_miss_burst_in_flight += +l2_lat_min=200 +l2_lat_max=240 +min_reads_in_flight=8 \
  +min_prefetches=8
$(eval $(call top_test,branch_pattern_repair,repair_resume,$(call REVIEW_PROG,branch_pattern),617))
TEST_ARGS_branch_pattern_repair += +max_insts=100000 +mispredict_from=20000 +max_mispredicts=160
$(eval $(call top_test,redirect_fill_meet,smoke,$(call REVIEW_PROG,redirect_fill),619))
TEST_ARGS_redirect_fill_meet += +min_redirect_fills=20
$(eval $(call top_test,patch_last_entries,last_entries,$(PATCH_PROG),631))
$(eval $(call top_test,itlb_full_fast,smoke,itlb_full,641))
TEST_ARGS_itlb_full_fast += +max_walks=96 +check_ports
$(eval $(call top_test,rate_ubtb_chain,rate,$(call REVIEW_PROG,ubtb_chain),643))

# A target test passes when its own test passed and printed at least one TARGET line,
# none of them missed
define target_met_test
TOP_TESTS += target_met_$(1)
$(TB_DIR)/results/target_met_$(1).result: $(TB_DIR)/results/$(1).result
	@mkdir -p $$(@D) $(TB_DIR)/logs
	@log=$(TB_DIR)/logs/$(1).log; out=$(TB_DIR)/logs/target_met_$(1).log; \
	  grep -h '^TARGET' $$$$log > $$$$out 2>/dev/null; \
	  if grep -q '^pass' $$< && [ -s $$$$out ] && ! grep -q 'MISSED' $$$$out; \
	  then echo PASS >> $$$$out; echo pass > $$@; \
	  else echo "FAIL target missed, not measured or its test failed" >> $$$$out; echo fail > $$@; fi
endef

$(foreach t,$(filter rate_%,$(TOP_TESTS)) patch_cost patch_detour_w1 patch_latency,\
  $(eval $(call target_met_test,$(t))))

# A back end that reports each block in the cycle after the commit rule allows it,
# on programs whose returns the BTB misses at first and on patch swaps inside blocks.
$(eval $(call top_test,commit_asap_ras,smoke,$(call REVIEW_PROG,ras_nested_leaf),601))
$(eval $(call top_test,commit_asap_ras_redirects,redirects,$(RAS_WP_PROG),607))
$(eval $(call top_test,commit_asap_straddle,smoke,$(STRADDLE_PROG),613))
$(eval $(call top_test,commit_asap_patch,patch_mid,$(PATCH_PROG),617))
$(foreach t,commit_asap_ras commit_asap_ras_redirects commit_asap_straddle commit_asap_patch,\
  $(eval TEST_ARGS_$(t) += +commit_asap))
TEST_ARGS_commit_asap_ras += +min_cut_returns=20
TEST_ARGS_commit_asap_ras_redirects += +min_cut_returns=8
# DROPPED REDIRECTS AND EARLY COMMITS
# Jumps the BTB never holds beside loops that P2 overrides and bursts of indirect and
# conditional training, with empty patch commits swept from the first pre-decode
# redirect and commits held and released in bursts, so that a picked redirect meets a
# patch restart or a younger override. The stream-order check fails on a dropped one.
DROP_PROG      = $(call REVIEW_PROG,drop_mix)
$(eval $(call top_test,drop_mix_fast,smoke,$(DROP_PROG),601))
$(eval $(call top_test,drop_mix_random,random,$(DROP_PROG),607))
$(eval $(call top_test,drop_mix_stalls,stall_bursts,$(DROP_PROG),613))
$(eval $(call top_test,drop_mix_swaps,drop_sweep,$(DROP_PROG),617))
$(eval $(call top_test,drop_mix_bursts,drop_sweep,$(DROP_PROG),619))
$(eval $(call top_test,drop_mix_swap_bursts,drop_sweep,$(DROP_PROG),631))
$(eval $(call top_test,drop_mix_fence,random,$(DROP_PROG),643))
$(eval $(call top_test,drop_jump_swap_bursts,drop_sweep,$(MISSED_PROG),641))
TEST_ARGS_drop_mix_swaps += +swaps=200
TEST_ARGS_drop_mix_bursts += +commit_bursts=60
TEST_ARGS_drop_mix_swap_bursts += +swaps=200 +commit_bursts=60 +drop_random
TEST_ARGS_drop_mix_fence += +inject_fencei=20
TEST_ARGS_drop_jump_swap_bursts += +swaps=200 +commit_bursts=60

# Blocks reported on commit_o as early as the commit rule allows, on the programs with
# returns that pre-decode or the micro-op cache cut from their blocks and with patch
# swaps behind straddlers.
$(eval $(call top_test,early_commit_straddle,smoke,$(STRADDLE_PROG),653))
$(eval $(call top_test,early_commit_one_window,smoke,$(call REVIEW_PROG,uc_one_window),659))
$(eval $(call top_test,early_commit_ras_wrong_path,random,$(RAS_WP_PROG),661))
$(eval $(call top_test,early_commit_ras_nested_leaf,smoke,$(call REVIEW_PROG,ras_nested_leaf),673))
$(eval $(call top_test,early_commit_ras_overflow,stall_bursts,$(RAS_OVF_PROG),677))
$(eval $(call top_test,early_commit_drop_mix,drop_sweep,$(DROP_PROG),683))
$(eval $(call top_test,early_commit_redirects,redirects,$(STRADDLE_PROG),691))
$(eval $(call top_test,early_commit_straddle_swaps,drop_sweep,$(STRADDLE_PROG),701))
$(eval $(call top_test,drop_straddle_swaps,drop_sweep,$(STRADDLE_PROG),701))
$(eval $(call top_test,early_commit_straddle_swaps_random,drop_sweep,$(STRADDLE_PROG),709))
TEST_ARGS_early_commit_straddle_swaps += +swaps=200
TEST_ARGS_early_commit_straddle_swaps_random += +swaps=200 +drop_random
TEST_ARGS_drop_straddle_swaps += +swaps=200
TEST_ARGS_early_commit_ras_wrong_path += +max_insts=100000
TEST_ARGS_early_commit_drop_mix += +swaps=200 +drop_random
$(foreach t,$(filter early_commit_%,$(TOP_TESTS)),$(eval TEST_ARGS_$(t) += +commit_asap))

# RESETS BESIDE AN L2 THAT RUNS ON
# One reset while a read on ID 0 is in flight, the L2 keeping its bursts and returning
# them before it takes the first AR after the reset; the second test has the first
# beat sent before the reset.
$(eval $(call top_test,reset_l2_stale_burst,reset_l2,$(firstword $(LOOP_PROGS)),811))
$(eval $(call top_test,reset_l2_half_burst,reset_l2,$(firstword $(LOOP_PROGS)),821))
TEST_ARGS_reset_l2_half_burst += +reset_half_burst

# WALKS ACROSS A SATP WRITE
# The back end shows M mode and satp bare on csr_i while each satp write of the chain
# program serializes, and fetch has run on into the next page, which misses the TLB.
# Every walk must carry the state of the lookup, and the second run of the VAs, under
# ASID 0, must walk for its own pages. The first test has a walker latency of 20 to 40
# cycles.
$(eval $(call top_test,satp_detour_slow_walk,smoke,$(call REVIEW_PROG,satp_chain),823))
$(eval $(call top_test,satp_detour_random,random,$(call REVIEW_PROG,satp_chain),827))
TEST_ARGS_satp_detour_slow_walk += +ptw_lat_min=20 +ptw_lat_max=40
$(foreach t,satp_detour_slow_walk satp_detour_random,\
  $(eval TEST_ARGS_$(t) += +satp_detour +check_walk_state))

# REPEATED REPORTS, FTQ CAPACITY AND RESUMES ON BRANCHES
# A block reported in the cycle of the resume that names it and again 120 cycles later,
# while delivery waits 600 cycles for the target's line. Commits held from reset on
# straight code, alone and followed by a mispredict or a resume on the youngest
# delivered instruction. Resumes on conditional branches after mispredicts on them,
# and the same run with mispredicts in both phases.
STRAIGHT_PROG  = $(call REVIEW_PROG,straight_code)
PERIODS_PROG   = $(call REVIEW_PROG,branch_periods)
$(eval $(call top_test,report_again_reuse,report_again,$(STRAIGHT_PROG),701))
$(eval $(call top_test,ftq_capacity,ftq_capacity,$(STRAIGHT_PROG),709))
$(eval $(call top_test,ftq_capacity_mispredict,ftq_capacity,$(STRAIGHT_PROG),709))
$(eval $(call top_test,ftq_capacity_resume,ftq_capacity,$(STRAIGHT_PROG),711))
TEST_ARGS_ftq_capacity_mispredict += +capacity_redirect=mispredict
TEST_ARGS_ftq_capacity_resume += +capacity_redirect=resume
$(eval $(call top_test,repair_resume_branches,repair_kinds,$(PERIODS_PROG),727))
$(eval $(call top_test,repair_mispredict_branches,repair_kinds,$(PERIODS_PROG),727))
TEST_ARGS_repair_mispredict_branches += +second_kind=mispredict

# ENCODING MATCH ON A CONTROL TRANSFER
# A direct jump and an always-taken conditional branch, each predicted taken, matched
# exactly and replaced by a one-word routine, so the adds they skipped run from then
# on. The patch is committed once the loop is trained, and for the jump also before
# the loop first runs.
ENC_JUMP_PROG  = $(call REVIEW_PROG,enc_match_jump)
$(eval $(call top_test,enc_match_jump,enc_match,$(ENC_JUMP_PROG),701))
$(eval $(call top_test,enc_match_jump_cold,enc_match,$(ENC_JUMP_PROG),703))
$(eval $(call top_test,enc_match_branch,enc_match,$(ENC_JUMP_PROG),707))
TEST_ARGS_enc_match_jump += +enc_value=00c0006f
TEST_ARGS_enc_match_jump_cold += +enc_value=00c0006f +enc_wait=0
TEST_ARGS_enc_match_branch += +enc_value=00055663
$(foreach t,enc_match_jump enc_match_jump_cold enc_match_branch,\
  $(eval TEST_ARGS_$(t) += +min_matched_transfers=100))

# FAULT MICRO-OP FOLLOWED BY NOTHING
# A window of an add, the illegal word 0xffffffff and six adds, called 400 times, with
# rename always ready and under stall bursts. Any lane after the fault micro-op before
# the next redirect fails (+check_fault_quiet).
FAULT_PROG     = $(call REVIEW_PROG,fault_follow)
$(eval $(call top_test,fault_follow_fast,smoke,$(FAULT_PROG),711))
$(eval $(call top_test,fault_follow_stalls,stall_bursts,$(FAULT_PROG),713))
$(foreach t,fault_follow_fast fault_follow_stalls,\
  $(eval TEST_ARGS_$(t) += +check_fault_quiet +min_faults=100))

# TARGET 2 ON REFETCHED TARGETS
# Six branches on random bits, each in its own window, taken to windows that start
# with a segment load, with rename always ready and the mispredict sent 2 cycles after
# the branch. An sfence.vma on every pass keeps the targets out of the micro-op cache
# while the instruction cache holds them, and latency_refetch_hot leaves it out.
$(eval $(call top_test,latency_refetch_ic,latency_targets,$(call REVIEW_PROG,latency_refetch),719))
$(eval $(call top_test,latency_refetch_uc,latency_targets,latency_refetch_hot,719))
TEST_ARGS_latency_refetch_ic += +target_path=ic
TEST_ARGS_latency_refetch_uc += +target_path=uc
$(foreach t,latency_refetch_ic latency_refetch_uc,\
  $(eval TEST_ARGS_$(t) += +min_target_samples=0 +mispredict_delay_min=2 +max_insts=40000))

# TARGET 2 ON TARGETS AT A WINDOW END
# Eight branches on random bits taken to byte 30 of a window, where a segment load, a
# plain 32-bit addi or a c.addi starts, one of them on the last window of a page. The
# fence keeps the targets out of the micro-op cache, and latency_window_end_hot leaves
# it out. The target kind of each program must reach 300 samples.
WINDOW_END_PROG = $(call REVIEW_PROG,latency_window_end)
$(eval $(call top_test,latency_window_end_ic,latency_targets,$(WINDOW_END_PROG),727))
$(eval $(call top_test,latency_window_end_uc,latency_targets,latency_window_end_hot,727))
$(eval $(call top_test,latency_window_end_plain_ic,latency_targets,latency_window_end_plain,727))
$(eval $(call top_test,latency_window_end_short_ic,latency_targets,latency_window_end_short,727))
TEST_ARGS_latency_window_end_ic += +target_path=ic +target_kind=microcoded
TEST_ARGS_latency_window_end_uc += +target_path=uc +target_kind=microcoded
TEST_ARGS_latency_window_end_plain_ic += +target_path=ic +target_kind=straddler
TEST_ARGS_latency_window_end_short_ic += +target_path=ic +target_kind=plain
$(foreach t,latency_window_end_ic latency_window_end_uc latency_window_end_plain_ic \
  latency_window_end_short_ic,\
  $(eval TEST_ARGS_$(t) += +min_target_samples=300 +mispredict_delay_min=2 +max_insts=40000))

# TARGET 2 ON OVERRIDDEN FIRST BLOCKS
# Indirect calls on random bits to 256 targets of three kinds, each returning within
# its window, with rename always ready and the whole-register load routine (0x100)
# patched in place. The micro-BTB holds too few blocks to keep the targets, so P2
# changes the end of the first block after most mispredicts. An sfence.vma on every
# pass keeps the targets out of the micro-op cache, and latency_override_hot leaves it
# out.
$(eval $(call top_test,latency_override_ic,latency_targets,$(call REVIEW_PROG,latency_override),727))
$(eval $(call top_test,latency_override_uc,latency_targets,latency_override_hot,727))
TEST_ARGS_latency_override_ic += +target_path=ic
TEST_ARGS_latency_override_uc += +target_path=uc
$(foreach t,latency_override_ic latency_override_uc,\
  $(eval TEST_ARGS_$(t) += +patch_entry=100 +min_target_samples=0))

# TARGET 2 WITH A MISSED JUMP BEHIND A ROUTINE
# A segment load at the mispredict target with a direct jump behind it that the BTB
# does not hold, so that a missed-jump redirect follows the routine on every sample.
# On the micro-op cache path the jump is the fifth branch of its window, right after
# the load. On the instruction cache path the load heads a line that only next-line
# prefetch has brought in, and the jump heads its second window.
$(eval $(call top_test,latency_fifth_jump_uc,latency_targets,$(call REVIEW_PROG,latency_fifth_jump),733))
$(eval $(call top_test,latency_skipped_line_ic,latency_targets,$(call REVIEW_PROG,latency_skipped_line),739))
TEST_ARGS_latency_fifth_jump_uc += +target_path=uc
TEST_ARGS_latency_skipped_line_ic += +target_path=ic
$(foreach t,latency_fifth_jump_uc latency_skipped_line_ic,\
  $(eval TEST_ARGS_$(t) += +min_target_samples=0 +mispredict_delay_min=2))

# TARGET 2 WITH A MISSED JUMP PAST THE FIRST DECODE GROUP
# Skipped lines as in latency_skipped_line, whose first window holds the head, five
# 32-bit adds and a jump back that the BTB does not hold, at halfword 12 as the 7th
# instruction. The builds put a plain addi at the head or one that straddles into the
# window, move the jump to halfword 14 behind six adds or to halfword 8 behind six
# c.addi, or call the line and end it in a missed return. The head's kind needs 120
# samples.
LATE_JUMP_PROG = $(call REVIEW_PROG,latency_late_jump)
LATE_JUMP_TESTS := latency_late_jump_ic latency_late_jump_plain_ic \
  latency_late_jump_straddler_ic latency_late_jump_last_ic latency_late_jump_last_plain_ic \
  latency_late_jump_short_ic latency_late_jump_short_plain_ic latency_late_return_ic \
  latency_late_return_plain_ic
$(eval $(call top_test,latency_late_jump_ic,latency_targets,$(LATE_JUMP_PROG),741))
$(eval $(call top_test,latency_late_jump_plain_ic,latency_targets,latency_late_jump_plain,741))
$(eval $(call top_test,latency_late_jump_straddler_ic,latency_targets,latency_late_jump_straddler,741))
$(eval $(call top_test,latency_late_jump_last_ic,latency_targets,latency_late_jump_last,743))
$(eval $(call top_test,latency_late_jump_last_plain_ic,latency_targets,latency_late_jump_last_plain,743))
$(eval $(call top_test,latency_late_jump_short_ic,latency_targets,latency_late_jump_short,747))
$(eval $(call top_test,latency_late_jump_short_plain_ic,latency_targets,latency_late_jump_short_plain,747))
$(eval $(call top_test,latency_late_return_ic,latency_targets,latency_late_return,751))
$(eval $(call top_test,latency_late_return_plain_ic,latency_targets,latency_late_return_plain,751))
$(foreach t,latency_late_jump_ic latency_late_jump_last_ic latency_late_jump_short_ic \
  latency_late_return_ic,$(eval TEST_ARGS_$(t) += +target_kind=microcoded))
$(foreach t,latency_late_jump_plain_ic latency_late_jump_last_plain_ic \
  latency_late_jump_short_plain_ic latency_late_return_plain_ic,\
  $(eval TEST_ARGS_$(t) += +target_kind=plain))
TEST_ARGS_latency_late_jump_straddler_ic += +target_kind=straddler
$(foreach t,$(LATE_JUMP_TESTS),\
  $(eval TEST_ARGS_$(t) += +target_path=ic +min_target_samples=120 +mispredict_delay_min=2))

# TARGET 2 BEHIND RANDOM BRANCHES WITH A FENCE EVERY SIX ITERATIONS
# Six branches on random bits, each skipping three ALU instructions of both lengths,
# two of them taken to segment loads, in a loop of six iterations followed by an
# sfence.vma and a jump back, so that one run samples both paths. The L2 answers in 10
# to 30 cycles and the mispredict is sent 2 cycles after the branch. The training
# traffic of so many mispredicts often finds the predictor's training buffers full
# when a redirect comes. latency_stall_plain has no microcoded target.
STALL_PROG     = $(call REVIEW_PROG,latency_stall)
$(eval $(call top_test,latency_stall_uc,latency_targets,$(STALL_PROG),743))
$(eval $(call top_test,latency_stall_ic,latency_targets,$(STALL_PROG),743))
$(eval $(call top_test,latency_stall_plain_uc,latency_targets,latency_stall_plain,743))
$(eval $(call top_test,latency_stall_plain_ic,latency_targets,latency_stall_plain,743))
TEST_ARGS_latency_stall_uc += +target_path=uc +target_kind=microcoded +min_target_samples=2000
TEST_ARGS_latency_stall_ic += +target_path=ic +target_kind=microcoded +min_target_samples=500
TEST_ARGS_latency_stall_plain_uc += +target_path=uc +target_kind=plain +min_target_samples=10000
TEST_ARGS_latency_stall_plain_ic += +target_path=ic +target_kind=plain +min_target_samples=3000
$(foreach t,latency_stall_uc latency_stall_ic latency_stall_plain_uc latency_stall_plain_ic,\
  $(eval TEST_ARGS_$(t) += +mispredict_delay_min=2 +l2_lat_min=10 +l2_lat_max=30 \
  +max_insts=400000 +max_cycles=1000000))

# TARGET 2 ON MISPREDICTS TO A RETURN
# Calls on random bits to 200 functions, each a bne always taken over 2 to 6 adds to
# its return in the same window. Every such branch gets a mispredict 2 to 14 cycles
# after it arrives, with the return as target, and the L2 answers in 10 to 30 cycles.
# About 190 of the 600 calls are the first of their function, whose return the BTB
# does not hold yet. Only the samples that redirect to a return count, and each test
# needs 100 of them on its path.
RETURN_PROG    = $(call REVIEW_PROG,latency_return)
$(eval $(call top_test,latency_return_uc,latency_targets,latency_return_hot,757))
$(eval $(call top_test,latency_return_ic,latency_targets,$(RETURN_PROG),757))
TEST_ARGS_latency_return_uc += +target_path=uc
TEST_ARGS_latency_return_ic += +target_path=ic
$(foreach t,latency_return_uc latency_return_ic,\
  $(eval TEST_ARGS_$(t) += +target_return +target_kind=plain +min_target_samples=100 \
  +force_mispredict_lo=80002000 +force_mispredict_hi=80004000 +mispredict_delay_min=2 \
  +mispredict_delay_max=14 +l2_lat_min=10 +l2_lat_max=30))

# CARRIED ENDS UNDER FTQ WRAPS
# A loop over three windows, each with a branch in its first half taken forward every
# third pass and a straddler between the second and third, so that streamed heads end
# at the branches and a carried halfword is left. Commits are held in stretches, so
# that the FTQ fills and its indices wrap while the loop streams. The back-end model
# fails on a lost instruction.
CARRIED_PROG   = $(call REVIEW_PROG,carried_end)
$(eval $(call top_test,carried_end_bursts,drop_sweep,$(CARRIED_PROG),2001))
$(eval $(call top_test,carried_end_bursts_random,drop_sweep,$(CARRIED_PROG),2003))
$(eval $(call top_test,carried_end_hold,ftq_hold,$(CARRIED_PROG),3001))
TEST_ARGS_carried_end_bursts += +commit_bursts=300
TEST_ARGS_carried_end_bursts_random += +commit_bursts=150 +drop_random
TEST_ARGS_carried_end_hold += +holds=30
$(foreach t,carried_end_bursts carried_end_bursts_random carried_end_hold,\
  $(eval TEST_ARGS_$(t) += +max_insts=96000 +max_cycles=2000000))

# CLAIMED ROUTINES AND FIRST-BLOCK REFETCH
# Two routines in one window ahead of a jump the BTB never keeps, entered by
# mispredicts, under rename stalls. Routines in hot windows whose return lands on a cold
# jump that pre-decode redirects with its head kept. A jal x0, 12 at a taken block end,
# straddling halfword 15 or at halfword 12, turned into a routine by an encoding match
# once trained. Empty and in-place patch commits, fills and fences beside mispredicts
# into the 256 overridden first blocks of latency_override, with +strict_stale. Random
# runs of the mix of routines, missed jumps and missed returns.
CLAIM_PAIR_PROG = $(call REVIEW_PROG,claim_pair)
CLAIM_KEPT_PROG = $(call REVIEW_PROG,claim_kept)
CLAIM_MIX_PROG  = $(call REVIEW_PROG,claim_mix)
ENC_END_PROG    = $(call REVIEW_PROG,enc_jal_end)
OVERRIDE_PROG   = $(call REVIEW_PROG,latency_override)

$(eval $(call top_test,claim_pair_fast,smoke,$(CLAIM_PAIR_PROG),3011))
$(eval $(call top_test,claim_pair_stalls,random,$(CLAIM_PAIR_PROG),3013))
$(eval $(call top_test,claim_pair_heavy,random,$(CLAIM_PAIR_PROG),3019))
$(eval $(call top_test,claim_pair_bursts,stall_bursts,$(CLAIM_PAIR_PROG),3023))
TEST_ARGS_claim_pair_stalls += $(STALL_RUN_ARGS)
TEST_ARGS_claim_pair_heavy += $(STALL_RUN_ARGS) +stall_pct=50
$(foreach t,claim_pair_fast claim_pair_stalls claim_pair_heavy claim_pair_bursts,\
  $(eval TEST_ARGS_$(t) += +max_missed_jumps=0 +min_seq_flushes=100))

$(eval $(call top_test,claim_kept_fast,smoke,$(CLAIM_KEPT_PROG),3029))
$(eval $(call top_test,claim_kept_stalls,random,$(CLAIM_KEPT_PROG),3031))
$(eval $(call top_test,claim_kept_bursts,stall_bursts,$(CLAIM_KEPT_PROG),3037))
TEST_ARGS_claim_kept_stalls += $(STALL_RUN_ARGS)
$(foreach t,claim_kept_fast claim_kept_stalls claim_kept_bursts,\
  $(eval TEST_ARGS_$(t) += +max_missed_jumps=0 +min_pd_redirects=200 +min_seq_flushes=200))

$(eval $(call top_test,enc_jal_end_match,enc_match,$(ENC_END_PROG),3041))
$(eval $(call top_test,enc_jal_end_stalls,enc_match,$(ENC_END_PROG),3043))
TEST_ARGS_enc_jal_end_stalls += $(STALL_RUN_ARGS)
$(foreach t,enc_jal_end_match enc_jal_end_stalls,\
  $(eval TEST_ARGS_$(t) += +enc_value=00c0006f +min_matched_transfers=100 +max_insts=40000))

$(eval $(call top_test,first_block_swaps,drop_sweep,latency_override_hot,3047))
$(eval $(call top_test,first_block_swaps_random,drop_sweep,latency_override_hot,3049))
$(eval $(call top_test,first_block_swaps_fence,drop_sweep,$(OVERRIDE_PROG),3053))
$(eval $(call top_test,first_block_patch,patch_sweep,latency_override_hot,3059))
TEST_ARGS_first_block_swaps += +swaps=1500 +min_early_swaps=20 +min_swap_overrides=20
TEST_ARGS_first_block_swaps_random += +swaps=1500 +drop_random +min_early_swaps=20
TEST_ARGS_first_block_swaps_fence += +swaps=1500 +min_early_swaps=20 +min_first_fills=20
$(foreach t,first_block_swaps first_block_swaps_random first_block_swaps_fence \
  first_block_patch,\
  $(eval TEST_ARGS_$(t) += +strict_stale +max_insts=40000))

$(eval $(call top_test,first_block_fills,smoke,$(OVERRIDE_PROG),3067))
$(eval $(call top_test,first_block_fills_random,random,$(OVERRIDE_PROG),3071))
$(foreach t,first_block_fills first_block_fills_random,\
  $(eval TEST_ARGS_$(t) += +min_redirect_fills=20 +min_first_fills=50 +max_insts=40000))

$(eval $(call top_test,stale_patch_mid,patch_mid,$(PATCH_PROG),3073))
$(eval $(call top_test,stale_drop_mix_swaps,drop_sweep,$(DROP_PROG),3079))
$(eval $(call top_test,stale_commit_redirect_mix,commit_redirect,$(MIX_PROG),3061))
TEST_ARGS_stale_patch_mid += +strict_stale
TEST_ARGS_stale_drop_mix_swaps += +swaps=200 +strict_stale
TEST_ARGS_stale_commit_redirect_mix += +strict_stale

CLAIM_MIX_SEEDS := 3083 3089 3091 3097
$(foreach s,$(CLAIM_MIX_SEEDS),$(eval $(call top_test,claim_mix_random_$(s),random,$(CLAIM_MIX_PROG),$(s))))
$(foreach s,$(CLAIM_MIX_SEEDS),$(eval $(call top_test,claim_mix_redirects_$(s),redirects,$(CLAIM_MIX_PROG),$(s))))
$(foreach s,$(CLAIM_MIX_SEEDS),$(eval TEST_ARGS_claim_mix_random_$(s) += $(STALL_RUN_ARGS) \
  +max_insts=40000 +min_seq_flushes=100))
$(foreach s,$(CLAIM_MIX_SEEDS),$(eval TEST_ARGS_claim_mix_redirects_$(s) += $(STALL_RUN_ARGS) \
  +max_insts=40000 +max_ret_excess=0 +min_seq_flushes=100))

# HEADS KEPT AND PREDICTOR RESTARTS UNDER LOAD
# Missed jumps, calls and returns as the 1st to 16th instruction of a redirect target,
# behind a plain, compressed, straddling, microcoded or patched first instruction, in
# cold sites entered once (head_kept_cold), behind a straddler that the BTB often
# misses (head_kept_hot), and block ends of the wrong length after the code is rewritten
# (head_kept_length), under rename stalls, L2 latency, injected redirects and patch
# swaps. Loops of random branches and indirect jumps whose commits are held and let go
# in bursts, so that training is busy when mispredicts restart the predictor, and the
# return stack, loop and pattern programs under the same bursts with their own bounds.
# P2 overrides of first blocks with the FTQ nearly full behind held commits.
HEAD_COLD_PROG = $(call REVIEW_PROG,head_kept_cold)
HEAD_HOT_PROG  = $(call REVIEW_PROG,head_kept_hot)
HEAD_LENGTH_PROG = $(call REVIEW_PROG,head_kept_length)
TRAINING_PROG  = $(call REVIEW_PROG,restart_training)
HEAD_TESTS     :=

define head_test
$(eval $(call top_test,$(1),$(2),$(3),$(4)))
HEAD_TESTS += $(1)
endef

$(eval $(call head_test,head_kept_cold_fast,smoke,$(HEAD_COLD_PROG),4001))
$(eval $(call head_test,head_kept_cold_stalls,random,$(HEAD_COLD_PROG),4003))
$(eval $(call head_test,head_kept_cold_bursts,stall_bursts,$(HEAD_COLD_PROG),4007))
$(eval $(call head_test,head_kept_cold_slow,random,$(HEAD_COLD_PROG),4013))
$(eval $(call head_test,head_kept_cold_redirects,redirects,$(HEAD_COLD_PROG),4019))
$(eval $(call head_test,head_kept_cold_swaps,drop_sweep,$(HEAD_COLD_PROG),4021))
$(eval $(call head_test,head_kept_cold_detour,stall_bursts,$(HEAD_COLD_PROG),4027))
TEST_ARGS_head_kept_cold_stalls += $(STALL_RUN_ARGS) +stall_pct=50 +min_busy_pd=100
TEST_ARGS_head_kept_cold_bursts += +max_insts=10000
TEST_ARGS_head_kept_cold_slow += $(STALL_RUN_ARGS) +l2_lat_min=30 +l2_lat_max=90 \
  +max_insts=8500
TEST_ARGS_head_kept_cold_redirects += +inject_resume=60 +inject_interrupt=20 +wrong_path=50 \
  +min_met_pd=50
TEST_ARGS_head_kept_cold_swaps += +drop_random +swaps=400 +patch_entry=140 +strict_stale \
  +min_met_pd=50
TEST_ARGS_head_kept_cold_detour += +stall_detour +detour_entry=140 +max_insts=8500
$(foreach t,$(filter head_kept_cold_%,$(HEAD_TESTS)),\
  $(eval TEST_ARGS_$(t) += +min_first_pd=300 +min_pd_redirects=800))

$(eval $(call head_test,head_kept_hot_stalls,random,$(HEAD_HOT_PROG),4031))
$(eval $(call head_test,head_kept_hot_bursts,stall_bursts,$(HEAD_HOT_PROG),4033))
$(eval $(call head_test,head_kept_hot_redirects,redirects,$(HEAD_HOT_PROG),4037))
$(eval $(call head_test,head_kept_hot_swaps,drop_sweep,$(HEAD_HOT_PROG),4039))
$(eval $(call head_test,head_kept_hot_detour,stall_bursts,$(HEAD_HOT_PROG),4049))
$(eval $(call head_test,head_kept_hot_uc_stalls,random,head_kept_hot_uc,4051))
$(eval $(call head_test,head_kept_hot_uc_swaps,drop_sweep,head_kept_hot_uc,4057))
TEST_ARGS_head_kept_hot_stalls += $(STALL_RUN_ARGS) +stall_pct=50 +min_busy_pd=100
TEST_ARGS_head_kept_hot_redirects += +inject_resume=60 +inject_interrupt=20 +wrong_path=50 \
  +min_met_pd=50
TEST_ARGS_head_kept_hot_swaps += +drop_random +swaps=400 +commit_bursts=60 +patch_entry=140 \
  +strict_stale +min_met_pd=50
TEST_ARGS_head_kept_hot_detour += +stall_detour +detour_entry=140
TEST_ARGS_head_kept_hot_uc_stalls += $(STALL_RUN_ARGS) +stall_pct=50
TEST_ARGS_head_kept_hot_uc_swaps += +drop_random +swaps=400 +patch_entry=140 +strict_stale
$(foreach t,head_kept_hot_stalls head_kept_hot_bursts head_kept_hot_redirects head_kept_hot_detour \
  head_kept_hot_uc_stalls,$(eval TEST_ARGS_$(t) += +max_insts=15000))
$(foreach t,$(filter head_kept_hot_%,$(HEAD_TESTS)),\
  $(eval TEST_ARGS_$(t) += +min_first_pd=300 +min_pd_redirects=500))

$(eval $(call head_test,head_kept_length_fast,smoke,$(HEAD_LENGTH_PROG),4081))
$(eval $(call head_test,head_kept_length_stalls,random,$(HEAD_LENGTH_PROG),4083))
$(eval $(call head_test,head_kept_length_swaps,drop_sweep,$(HEAD_LENGTH_PROG),4087))
TEST_ARGS_head_kept_length_stalls += $(STALL_RUN_ARGS) +max_insts=32000
TEST_ARGS_head_kept_length_swaps += +drop_random +swaps=400 +patch_entry=100 +strict_stale \
  +max_insts=36000
$(foreach t,head_kept_length_fast head_kept_length_stalls head_kept_length_swaps,\
  $(eval TEST_ARGS_$(t) += +min_first_pd=400 +min_pd_redirects=600 +max_insts=50000))

$(eval $(call head_test,restart_training_fast,drop_sweep,$(TRAINING_PROG),4061))
$(eval $(call head_test,restart_training_bursts,drop_sweep,$(TRAINING_PROG),4063))
$(eval $(call head_test,restart_training_hold,drop_sweep,$(TRAINING_PROG),4067))
$(eval $(call head_test,restart_training_swaps,drop_sweep,$(TRAINING_PROG),4073))
$(eval $(call head_test,restart_training_redirects,redirects,$(TRAINING_PROG),4079))
$(eval $(call head_test,restart_training_uc_bursts,drop_sweep,restart_training_uc,4091))
TEST_ARGS_restart_training_fast += +commit_bursts=40
TEST_ARGS_restart_training_bursts += +drop_random +commit_bursts=60
TEST_ARGS_restart_training_hold += +commit_bursts=400 +min_full_overrides=50
TEST_ARGS_restart_training_swaps += +drop_random +commit_bursts=60 +swaps=400 +patch_entry=100 \
  +strict_stale
TEST_ARGS_restart_training_redirects += +inject_resume=60 +wrong_path=50 +max_insts=20000
TEST_ARGS_restart_training_uc_bursts += +drop_random +commit_bursts=60

$(eval $(call head_test,restart_training_returns,drop_sweep,$(RAS_DEEP_PROG),4113))
$(eval $(call head_test,restart_training_calls,drop_sweep,$(call REVIEW_PROG,call_heavy),4117))
$(eval $(call head_test,restart_training_trip,drop_sweep,$(call REVIEW_PROG,trip_count),4119))
$(eval $(call head_test,restart_training_pattern,drop_sweep,$(call REVIEW_PROG,branch_pattern),4127))
TEST_ARGS_restart_training_returns += +drop_random +commit_bursts=60 +wrong_path=50
TEST_ARGS_restart_training_calls += +drop_random +commit_bursts=60 +inject_resume=40
$(foreach t,restart_training_returns restart_training_calls,\
  $(eval TEST_ARGS_$(t) += +exact_returns +max_ret_excess=0))
TEST_ARGS_restart_training_trip += +commit_bursts=60 +max_insts=100000 +mispredict_from=18000 \
  +max_mispredicts=4
TEST_ARGS_restart_training_pattern += +commit_bursts=60 +max_insts=100000 \
  +mispredict_from=20000 +max_mispredicts=160

$(eval $(call head_test,first_override_full,drop_sweep,latency_override_hot,4093))
$(eval $(call head_test,first_override_full_ic,drop_sweep,$(OVERRIDE_PROG),4099))
$(eval $(call head_test,first_override_full_random,drop_sweep,latency_override_hot,4111))
TEST_ARGS_first_override_full += +commit_bursts=400 +patch_entry=100
TEST_ARGS_first_override_full_ic += +commit_bursts=400 +patch_entry=100
TEST_ARGS_first_override_full_random += +drop_random +commit_bursts=400 +swaps=400 \
  +patch_entry=100 +strict_stale
$(foreach t,first_override_full first_override_full_ic first_override_full_random,\
  $(eval TEST_ARGS_$(t) += +min_full_overrides=50))

$(eval $(call head_test,first_block_late_window_end,drop_sweep,$(WINDOW_END_PROG),4129))
$(eval $(call head_test,first_block_late_window_end_uc,drop_sweep,latency_window_end_hot,4133))
$(eval $(call head_test,first_block_late_refetch,drop_sweep,$(call REVIEW_PROG,latency_refetch),4139))
TEST_ARGS_first_block_late_window_end += +commit_bursts=400 +min_full_overrides=20
TEST_ARGS_first_block_late_window_end_uc += +drop_random +commit_bursts=60 +swaps=400 \
  +strict_stale
TEST_ARGS_first_block_late_refetch += +commit_bursts=400 +min_full_overrides=20
$(foreach t,$(HEAD_TESTS),$(eval TEST_ARGS_$(t) += +max_missed_jumps=0 +max_insts=25000))

# RESUME OF THE FIRST BLOCK AFTER RESET
# A satp write as the first instruction, whose routine the sequencer writes in the flush
# cycle of a pre-decode redirect that keeps the head, then the resume after the routine.
# No micro-op after the resume may carry the index of the block it names. The reduced
# configuration runs the same test through the gate-level build that swaps no unit.
$(eval $(call top_test,resume_first_block,random,$(call REVIEW_PROG,resume_first_block),4219))
TEST_ARGS_resume_first_block += +check_blocks +expect_boot_flush

# SEED SWEEPS
# make seeds-NAME runs a listed test on SEED_COUNT seeds from SEED_BASE, two at a time,
# with logs in $(TB_DIR)/seeds, and fails if any seed fails
SEED_COUNT    ?= 20
SEED_BASE     ?= 1001
seeds-%: | $(TB_BIN) $(TB_ROM)
	@dv/scripts/seed_sweep.sh $(TB_DIR)/seeds/$* $(SEED_BASE) $(SEED_COUNT) \
	  timeout $(TB_TIMEOUT) $(TB_BIN) $(filter-out +seed=% +verilator+seed+%,$(TEST_ARGS_$*)) \
	  +rom=$(TB_ROM) +max_insts=$(TB_INSTS) +verilator+rand+reset+2

UNIT_TESTS    := $(addprefix unit_,$(UNITS))
ALL_TESTS     := $(UNIT_TESTS) $(TOP_TESTS)

# DENSER PROGRAMS FOR COUNTED EVENTS
# Tests whose counted events sat close to their floors run on a program built with
# more of them: a scalar store, which decode cracks, in every pass of the vector loop,
# and sixteen calls to the 2 MiB page in every round of the page-split program, so
# that the micro-op cache is in use at each fence.
TEST_PROG      = $(eval TEST_ARGS_$(1) := $(patsubst +prog=%,+prog=$(PROG_DIR)/$(2).hex,$(TEST_ARGS_$(1))))
$(call TEST_PROG,port_shape_vector,vector_seg_stores)
$(call TEST_PROG,sfence_page_split,page_split_sv39_calls)

.PHONY: test tb test-list

test-list:
	@for t in $(ALL_TESTS); do echo $$t; done

# BUILD
$(TB_ROM): ucode/ucasm.py ucode/cfe_microcode.uasm
	@mkdir -p $(@D)
	$(PYTHON) ucode/ucasm.py --no-sv --hex $@

$(TB_BIN): $(shell cat $(RTL_F)) $(shell cat $(TB_FILES)) $(RTL_F) $(TB_FILES)
	@mkdir -p $(TB_DIR)
	$(VL_SIM) --Mdir $(TB_DIR) -o Vcfe_tb_top --top-module cfe_tb_top \
	  -f $(RTL_F) -f $(TB_FILES) > $(TB_DIR)/build.log 2>&1 || (tail -n 30 $(TB_DIR)/build.log; false)

tb: $(TB_BIN) $(TB_ROM)

# RUN
$(TB_DIR)/results/unit_%.result:
	@mkdir -p $(@D) $(TB_DIR)/logs
	@if $(MAKE) --no-print-directory JOBS=1 unit-$* > $(TB_DIR)/logs/unit_$*.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi

$(TB_DIR)/results/%.result: | $(TB_BIN) $(TB_ROM)
	@mkdir -p $(@D) $(TB_DIR)/logs
	@timeout $(TB_TIMEOUT) $(TB_BIN) $(TEST_ARGS_$*) +rom=$(TB_ROM) +max_insts=$(TB_INSTS) \
	  +verilator+rand+reset+2 > $(TB_DIR)/logs/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS' $(TB_DIR)/logs/$*.log; \
	  then echo pass > $@; else echo fail > $@; fi

# The testbench builds inside the parallel run, beside the unit models
test: programs
	@rm -rf $(TB_DIR)/results
	@$(MAKE) --no-print-directory -k -j$(TB_JOBS) \
	  $(foreach t,$(ALL_TESTS),$(TB_DIR)/results/$(t).result) || true
	@pass=0; fail=0; bad=0; \
	for t in $(ALL_TESTS); do \
	  r=$$(cat $(TB_DIR)/results/$$t.result 2>/dev/null || echo fail); \
	  known=$$(grep -E "^$$t( |$$)" $(KNOWN_FAILURES) 2>/dev/null | head -n 1); \
	  if [ "$$r" = pass ]; then pass=$$((pass+1)); echo "PASS $$t"; \
	  else fail=$$((fail+1)); \
	    why=$$(grep -h -m 1 '^FAIL' $(TB_DIR)/logs/$$t.log 2>/dev/null | cut -c1-200); \
	    if [ -n "$$known" ]; then echo "FAIL $$t (known) $$why"; \
	    else bad=$$((bad+1)); echo "FAIL $$t $$why"; fi; \
	  fi; \
	done; \
	echo "Measured targets:"; \
	for t in $(TOP_TESTS); do grep -h '^TARGET' $(TB_DIR)/logs/$$t.log 2>/dev/null; done; \
	echo "test: $$pass passed, $$fail failed"; \
	[ $$bad -eq 0 ]
