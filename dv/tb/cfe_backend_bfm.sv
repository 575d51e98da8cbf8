// Back-end model: takes micro-ops, checks them against the reference model and drives redirects and commits.
module cfe_backend_bfm
  import cfe_pkg::*;
  import cfe_ref_decode_pkg::*;
  import cfe_ref_model_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  cfe_uop_group_t uop_i,
    output logic           uop_ready_o,
    output cfe_redirect_t  redirect_o,
    output cfe_commit_t    commit_o,
    output cfe_csr_t       csr_o,
    input  cfe_events_t    events_i
);

  // A swap leaves at most a full queue and one output group of older micro-ops
  localparam int unsigned StaleBound = Cfg.uop_queue_entries + DeliverW;
  localparam int unsigned MaxCommitLag = 4;

  typedef enum int {
    CurNone,
    CurInst,
    CurTrap
  } cur_e;

  typedef struct {
    bit            valid;
    int unsigned   delay;
    cfe_redirect_t redir;
    int unsigned   next_ptr;
    bit            expect_trap;
    bit            csr_update;
    cfe_csr_t      csr;
    int unsigned   again_after;
    string         why;
  } pending_t;

  cfe_ref_model model = new();

  // KNOBS
  int unsigned stall_pct = 0;  // rename not ready, percent of cycles
  int unsigned stall_run_max = 0;  // a stall lasts 1 to this many cycles, 0 for single cycles
  int unsigned mispredict_delay_min = 1;
  int unsigned mispredict_delay_max = 1;
  int unsigned serial_delay_max = 3;
  int unsigned inject_interrupt_pm = 0;  // per thousand instructions
  int unsigned inject_fencei_pm = 0;
  int unsigned inject_sfence_pm = 0;
  int unsigned inject_resume_pm = 0;
  int unsigned watchdog_cycles = 4000;
  int unsigned force_next = 0;  // 1 interrupt, 2 resume, 3 sfence.vma, at the next instruction end
  // 4 mispredict at the next control transfer, 5 fence.i at the next instruction end,
  // 6 resume with its outcome at the next correctly predicted conditional branch
  bit force_hold = 0;  // a forced redirect waits for release_held
  bit commit_hold = 0;  // no block is reported on commit_o
  bit commit_asap = 0;  // a complete block is reported with no lag
  bit commit_open = 0;  // the current block is reported at every instruction end, against the rule
  int unsigned wrong_path_pct = 0;  // resume on a dropped branch ahead of the pending redirect
  cfe_redirect_t force_sfence;  // fence fields of a forced sfence.vma
  bit record_starts = 0;  // keep the trace line of every instruction start in start_q
  bit satp_detour = 0;  // csr_o shows M mode and satp bare while a satp write serializes
  logic [VaW-1:0] force_mispredict_lo = '0;  // conditional branches in [lo, hi) always
  logic [VaW-1:0] force_mispredict_hi = '0;  // mispredict, none while hi is 0
  longint unsigned max_insts = 0;  // stop after this many instructions, 0 for the whole trace
  bit enabled = 0;
  bit verbose = 0;

  // ROUTINES WITH NO END WORD
  // With endless_take_max set, such a routine is taken for endless_take_min to
  // endless_take_max micro-ops and then abandoned by a resume to the next instruction,
  // or by an interrupt there in endless_trap_pct percent of cases.
  int unsigned endless_take_min = 1;
  int unsigned endless_take_max = 0;
  int unsigned endless_trap_pct = 0;
  bit cur_endless;  // the routine in progress has no end word
  bit endless_open;  // from its first micro-op taken to the redirect that ends it
  int unsigned endless_taken;
  longint unsigned n_endless;
  longint unsigned n_endless_traps;
  int unsigned endless_taken_max;

  // RETURN STACK STIMULUS
  bit force_at_pc = 0;  // a forced event waits for the end of the instruction at force_pc
  logic [VaW-1:0] force_pc;
  int unsigned repeat_after = 0;  // the next redirect is sent again this many cycles later
  bit exact_returns = 0;  // +exact_returns, set by start_test
  bit check_pred_fields = 0;  // +check_pred_fields, set by start_test

  // REPEATED REPORT
  // With report_again_after set, the block named by the next forced redirect is reported in
  // the redirect's own cycle and again this many cycles later, if nothing was taken since.
  int unsigned report_again_after = 0;
  int unsigned again_left;
  logic [FtqIdxW-1:0] again_idx;
  longint unsigned again_uops;
  longint unsigned again_cycle;  // cycle of the last repeated report
  longint unsigned n_reports_again;
  longint unsigned n_again_skipped;  // repeats not sent because a micro-op was taken first

  // STATE
  int unsigned ptr;
  cur_e cur;
  int unsigned cur_idx;
  int unsigned cur_count;
  cfe_uop_t exp_q[$];
  cfe_uop_t cur_first;
  bit cur_pred_taken;
  logic [VaW-1:0] cur_pred_target;
  cfe_trap_e trap_cls;
  logic [VaW-1:0] trap_pc;
  bit trap_rvc;
  logic [SlotW-1:0] trap_slot;
  int unsigned trap_resume_ptr;
  cfe_redirect_t trap_redir;
  pending_t pend;
  bit redirect_now;
  bit discard_prev;
  bit have_blk;
  logic [FtqIdxW-1:0] cur_blk;
  bit closed_valid;  // a younger block has started since closed_blk, with no redirect since
  cfe_uop_t last_end;  // last micro-op of the youngest finished instruction
  bit last_end_rvc;
  logic [FtqIdxW-1:0] closed_blk;
  bit commit_want;
  logic [FtqIdxW-1:0] commit_idx;
  int unsigned commit_due;
  logic [7:0] last_gen;
  int unsigned stale_after_swap;
  bit swapped;
  cfe_uop_group_t prev_group;
  bit prev_held;
  int unsigned stall_left;

  int unsigned repeat_left;
  cfe_redirect_t repeat_redir;
  int unsigned repeat_ptr;
  longint unsigned repeat_second;  // cycle of the last repeated redirect
  logic [63:0] ret_expect[int unsigned];  // plain-stack target by trace line

  store_t store_q[$];
  int unsigned start_q[$];
  time start_time_q[$];
  logic [63:0] satp_q[$];

  // RESULT
  bit failed;
  string fail_reason;
  bit done;
  longint unsigned cycle;
  longint unsigned last_progress;

  // STATISTICS
  longint unsigned n_uops;
  longint unsigned n_insts;
  longint unsigned n_dropped;
  longint unsigned n_mispredicts;
  longint unsigned n_ret_mispredicts;  // returns predicted to a wrong target
  longint unsigned n_ret_unpredicted;  // returns the BTB did not find
  longint unsigned n_ind_mispredicts;  // indirect jumps and calls predicted to a wrong target
  longint unsigned n_forced_mispredicts;  // branches in the forced range predicted right
  longint unsigned n_redirects;
  longint unsigned n_traps;
  longint unsigned n_fused;
  longint unsigned n_ucode;
  longint unsigned n_patched_uops;
  longint unsigned n_matched_transfers;  // control transfers replaced by a routine
  longint unsigned n_ready_cycles;
  longint unsigned last_redirect_cycle;
  longint unsigned last_swap_cycle;
  logic [7:0] first_gen;  // generation of the first correct-path micro-op after a redirect
  bit first_gen_seen;
  longint unsigned n_held;  // forced redirects held for release_held
  int unsigned live_blocks;  // correct-path blocks started after the last reported one
  int unsigned max_live_blocks;
  longint unsigned n_wrong_path_redirects;
  longint unsigned n_blocks;  // correct-path blocks delivered
  longint unsigned n_ret_checked;  // returns compared with the plain stack
  longint unsigned n_ret_exact_wrong;  // of those, predicted to another target
  longint unsigned n_ret_exact_missed;  // of those, not found by the BTB
  longint unsigned n_jumps_checked;  // correct-path direct jumps and returns
  longint unsigned n_missed_jumps;  // of those, delivered without pred_taken
  longint unsigned n_satp_detours;

  // Redirect-to-first-micro-op samples
  bit lat_open;
  bit lat_clean;
  longint unsigned lat_start;
  cfe_redir_kind_e lat_kind;
  int lat_source;  // 0 none yet, 1 micro-op cache, 2 decode, 3 sequencer
  int lat_samples[$];
  int lat_class[$];  // source + 4 * target kind (0 plain, 1 microcoded, 2 patched, 3 straddler)
  int lat_kind_of[$];  // target kind of each sample from the reference model, same numbering

  // Cycles and target of each sample, for the instruction cache hit check
  typedef struct {
    longint unsigned start;
    longint unsigned stop;
    logic [VaW-1:0]  pc;
    int unsigned     len;
    bit              to_return;
  } lat_detail_t;
  lat_detail_t lat_detail[$];

  function automatic void fail(string why);
    if (!failed) begin
      failed = 1;
      fail_reason = $sformatf("cycle %0d: %s", cycle, why);
      $display("[backend] FAIL %s", fail_reason);
    end
  endfunction

  // The lag draw is skipped with commit_asap only, so other runs keep their random sequence
  function automatic void want_commit(logic [FtqIdxW-1:0] idx);
    if (!commit_want) commit_due = commit_asap ? 0 : 1 + ($urandom % MaxCommitLag);
    commit_want = 1;
    commit_idx  = idx;
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic void reset_state();
    ptr = 0;
    cur = CurNone;
    exp_q.delete();
    cur_endless = 0;
    endless_open = 0;
    pend.valid = 0;
    redirect_now = 0;
    have_blk = 0;
    closed_valid = 0;
    commit_want = 0;
    live_blocks = 0;
    last_gen = '0;
    stale_after_swap = 0;
    swapped = 0;
    prev_held = 0;
    stall_left = 0;
    discard_prev = 0;
    lat_open = 0;
    repeat_left = 0;
    again_left = 0;
    last_progress = cycle;
    model.reset_images();
  endfunction

  function automatic cfe_csr_t csr_of(int unsigned idx, logic [63:0] satp);
    cfe_csr_t c;
    c.priv = model.trace[idx].priv;
    c.satp_mode = cfe_satp_mode_e'(satp[63:60]);
    c.asid = satp[59:44];
    return c;
  endfunction

  function automatic void start_test();
    verbose = $test$plusargs("verbose");
    exact_returns = $test$plusargs("exact_returns");
    check_pred_fields = $test$plusargs("check_pred_fields");
    if (exact_returns) model.ret_stack_targets(ret_expect);
    reset_state();
    done = 0;
    failed = 0;
    enabled = 1;
    csr_o = csr_of(0, 64'h0);
  endfunction

  // A resume to the boot address in the first cycle after reset
  function automatic void redirect_first_cycle(logic [VaW-1:0] target);
    cfe_redirect_t r = '0;
    r.valid  = 1;
    r.kind   = RedirResume;
    r.target = target;
    redirect_o  <= r;
    uop_ready_o <= 1'b1;
    redirect_now = 1;
  endfunction

  // A held redirect leaves at the next clock edge
  function automatic void release_held();
    if (pend.valid) pend.delay = 0;
  endfunction

  function automatic bit redirect_held();
    return pend.valid && pend.delay > 1000;
  endfunction

  // REDIRECTS
  function automatic void schedule(cfe_redir_kind_e kind, cfe_uop_t named, bit named_rvc,
                                   logic [VaW-1:0] target, int unsigned next_ptr,
                                   int unsigned delay, string why);
    pend = '{default: 0};
    pend.valid = 1;
    pend.delay = delay;
    pend.redir = '0;
    pend.redir.valid = 1;
    pend.redir.kind = kind;
    pend.redir.ftq_idx = named.ftq_idx;
    pend.redir.slot = named.slot;
    pend.redir.rvc = named_rvc;
    pend.redir.target = target;
    pend.next_ptr = next_ptr;
    pend.why = why;
  endfunction

  function automatic void issue_redirect();
    if (verbose)
      $display(
          "[backend] %0d redirect kind %0d ftq %0d slot %0d target %0h (%s)",
          cycle,
          pend.redir.kind,
          pend.redir.ftq_idx,
          pend.redir.slot,
          pend.redir.target,
          pend.why
      );
    redirect_o <= pend.redir;
    redirect_now = 1;
    n_redirects++;
    last_redirect_cycle = cycle;
    if (pend.csr_update) csr_o <= pend.csr;
    ptr = pend.next_ptr;
    exp_q.delete();
    cur = CurNone;
    cur_endless = 0;
    endless_open = 0;
    if (pend.expect_trap) begin
      cur = CurTrap;
      trap_resume_ptr = pend.next_ptr;
      trap_redir = pend.redir;
    end
    // The block of a trapping instruction is reported only after the resume that
    // ends the trap-entry routine, because that redirect names it too
    if (have_blk && !pend.expect_trap) begin
      want_commit(cur_blk);
      if (pend.again_after != 0) begin
        commit_due = 0;
        again_idx = cur_blk;
        again_left = pend.again_after;
        again_uops = n_uops;
      end
      have_blk = 0;
    end
    closed_valid = 0;
    first_gen_seen = 0;
    lat_open   = 1;
    lat_clean  = 1;
    lat_start  = cycle;
    lat_kind   = pend.redir.kind;
    lat_source = 0;
    if (repeat_after != 0) begin
      repeat_redir = pend.redir;
      repeat_ptr   = pend.next_ptr;
      repeat_left  = repeat_after;
      repeat_after = 0;
    end
    pend.valid = 0;
  endfunction

  // The same redirect again, with nothing taken since the first
  function automatic void repeat_redirect();
    redirect_o <= repeat_redir;
    redirect_now = 1;
    n_redirects++;
    last_redirect_cycle = cycle;
    repeat_second = cycle;
    ptr = repeat_ptr;
    exp_q.delete();
    cur = CurNone;
    cur_endless = 0;
    endless_open = 0;
    lat_open = 0;
  endfunction

  // A redirect that names the youngest finished instruction and restarts at the next one,
  // with no outcome
  function automatic void redirect_after_last(cfe_redir_kind_e kind, string why);
    if (!have_blk || ptr >= model.trace.size()) begin
      fail($sformatf("%s: no finished instruction to name", why));
      return;
    end
    schedule(kind, last_end, last_end_rvc, model.trace[ptr].pc[VaW-1:0], ptr, 0, why);
  endfunction

  // A correct-path return predicted taken must go to the plain stack's entry. One that
  // the BTB did not find is only counted, as for +max_ret_mispredicts.
  function automatic void check_return(int unsigned idx);
    if (!exact_returns || !ret_expect.exists(idx)) return;
    n_ret_checked++;
    if (!cur_pred_taken) begin
      n_ret_exact_missed++;
      return;
    end
    if (cur_pred_target == ret_expect[idx][VaW-1:0]) return;
    n_ret_exact_wrong++;
    if (n_ret_exact_wrong <= 5)
      $display(
          "[backend] %0d return at %0h (trace line %0d) predicted to %0h, plain stack %0h",
          cycle,
          model.trace[idx].pc,
          idx,
          cur_pred_target,
          ret_expect[idx]
      );
  endfunction

  // Pre-decode, or the micro-op cache on a hit, catches a direct jump or a return that the
  // prediction missed, so none should arrive here without pred_taken
  function automatic void check_missed_jump(int unsigned idx, cfe_br_e kind);
    bit direct = model.trace[idx].len == 4 ? model.trace[idx].insn[6:0] == 7'h6f :
        model.trace[idx].insn[1:0] == 2'b01 && model.trace[idx].insn[15:13] == 3'b101;
    string what = direct ? "direct jump" : "return";
    if (!direct && kind != BrRet) return;
    n_jumps_checked++;
    if (cur_pred_taken) return;
    n_missed_jumps++;
    if (n_missed_jumps <= 5)
      $display(
          "[backend] %0d missed jump: %s at %0h (trace line %0d) delivered without pred_taken, next %0h",
          cycle,
          what,
          model.trace[idx].pc,
          idx,
          model.trace[idx].next
      );
  endfunction

  // Software, timer or external interrupt. Below M mode half of them are S-level causes,
  // delegated through mideleg, because M mode never takes a delegated interrupt.
  function automatic void set_interrupt();
    cfe_priv_e from = (pend.next_ptr < model.trace.size()) ? model.trace[pend.next_ptr].priv : PrivM;
    bit to_s = (from != PrivM) && rand_range(0, 1) == 1;
    pend.redir.trap       = cfe_trap_e'(4'(4 * rand_range(0, 2) + (to_s ? 1 : 3)));
    pend.redir.trap_intr  = 1'b1;
    pend.redir.trap_priv  = to_s ? PrivS : PrivM;
    pend.redir.trap_value = '0;
  endfunction

  // csrrw, csrrs, csrrc and their immediate forms on satp
  function automatic bit writes_satp(int unsigned idx);
    logic [31:0] insn = model.trace[idx].insn;
    return model.trace[idx].len == 4 && insn[6:0] == 7'h73 && insn[13:12] != 2'b00 &&
        insn[31:20] == 12'h180;
  endfunction

  // jalr, c.jr and c.jalr
  function automatic bit is_indirect(int unsigned idx);
    logic [31:0] insn = model.trace[idx].insn;
    if (model.trace[idx].len == 4) return insn[6:0] == 7'h67;
    return insn[1:0] == 2'b10 && insn[15:13] == 3'b100 && insn[11:7] != 0 && insn[6:2] == 0;
  endfunction

  // A redirect that names a transfer carries its outcome, as a mispredict would
  function automatic void set_outcome(int unsigned idx);
    if (!model.transfer_at(idx, cur_first.gen)) return;
    pend.redir.br_kind = model.br_kind(idx);
    pend.redir.taken = (pend.redir.br_kind != BrCond) ||
        (model.trace[idx].next != model.fallthrough(idx));
  endfunction

  // Every lane after a held redirect is dropped, as after any redirecting instruction
  function automatic void hold_forced();
    pend.again_after = report_again_after;
    report_again_after = 0;
    if (force_hold) begin
      pend.delay = 32'hffff_ffff;
      n_held++;
    end
    force_next = 0;
  endfunction

  // INSTRUCTION END
  function automatic void finish_instruction(cfe_uop_t last_uop);
    int unsigned idx = cur_idx + cur_count - 1;
    trace_entry_t t = model.trace[idx];
    int unsigned next_ptr = idx + 1;
    logic [VaW-1:0] next_pc = t.next[VaW-1:0];
    bit rvc = model.is_rvc(idx);
    int unsigned forced = force_next;
    bit forced_range;

    // A matched transfer goes on at its fall-through
    if (model.is_ctrl(idx) && model.enc_matched(idx, cur_first.gen) && t.cause == NoTrap) begin
      string why;
      if (!model.follow_fallthrough(idx, why)) begin
        fail(why);
        return;
      end
      t = model.trace[idx];
      next_pc = t.next[VaW-1:0];
      n_matched_transfers++;
    end

    n_insts += cur_count;
    if (cur_count == 2) n_fused++;
    for (int unsigned k = cur_idx; k <= idx; k++) begin
      if (model.trace[k].st_size != 0)
        store_q.push_back('{model.trace[k].st_addr, model.trace[k].st_data, model.trace[k].st_size
                          });
      if (k > 0 && model.trace[k].satp != model.trace[k-1].satp)
        satp_q.push_back(model.trace[k].satp);
    end

    // Block accounting
    if (closed_valid && (cur_first.ftq_idx == closed_blk || last_uop.ftq_idx == closed_blk))
      fail($sformatf(
           "instruction at %0h arrived in block %0d after a younger block had started",
           t.pc,
           closed_blk
           ));
    if (!have_blk || cur_blk != last_uop.ftq_idx) begin
      n_blocks++;
      live_blocks++;
      if (live_blocks > max_live_blocks) max_live_blocks = live_blocks;
    end
    if (have_blk && cur_blk != cur_first.ftq_idx) begin
      want_commit(cur_blk);
      closed_valid = 1;
      closed_blk   = cur_blk;
    end
    have_blk = 1;
    cur_blk  = last_uop.ftq_idx;
    last_end = last_uop;
    last_end_rvc = rvc;
    if (commit_open) want_commit(cur_blk);

    // Trap taken by this instruction
    if (t.cause != NoTrap) begin
      schedule(RedirException, last_uop, rvc, t.pc[VaW-1:0], next_ptr, 1, "trap in trace");
      pend.redir.trap = cfe_trap_e'(t.cause[3:0]);
      pend.redir.trap_priv = (next_ptr < model.trace.size()) ? model.trace[next_ptr].priv : PrivM;
      pend.redir.trap_value = t.tval;
      pend.expect_trap = 1;
      trap_cls = cfe_trap_e'(t.cause[3:0]);
      trap_pc = t.pc[VaW-1:0];
      trap_rvc = rvc;
      trap_slot = last_uop.slot;
      n_traps++;
      return;
    end
    if (last_uop.fault != FaultNone) begin
      fail($sformatf("fault micro-op at %0h where the trace takes no trap", t.pc));
      return;
    end

    // Serializing routine
    if (last_uop.serialize) begin
      cfe_redir_kind_e kind = RedirResume;
      if (model.is_fence_i(idx)) kind = RedirFenceI;
      else if (model.is_sfence(idx)) kind = RedirSfenceVma;
      schedule(kind, last_uop, rvc, next_pc, next_ptr, rand_range(0, serial_delay_max),
               "serializing micro-op");
      if (kind == RedirSfenceVma) pend.redir = model.sfence_fields(idx, pend.redir);
      if (next_ptr < model.trace.size()) begin
        pend.csr_update = 1;
        pend.csr = csr_of(next_ptr, t.satp);
      end

      // A detour through a state where fetch is untranslated, while fetch is stopped.
      // The trace's own state is back on csr_o with the resume.
      if (satp_detour && writes_satp(idx) && t.priv != PrivM) begin
        csr_o <= '{priv: PrivM, satp_mode: SatpBare, asid: '0};
        pend.delay = rand_range(4, 20);
        n_satp_detours++;
      end
      return;
    end

    // Control transfer outcome
    if (model.transfer_at(idx, cur_first.gen)) begin
      bit taken = (next_pc != model.fallthrough(idx));
      cfe_br_e kind = model.br_kind(idx);
      if (kind == BrRet) check_return(idx);
      check_missed_jump(idx, kind);
      if (kind == BrCond && model.branch_target(idx) == model.fallthrough(idx))
        taken = cur_pred_taken;
      if (kind != BrCond) taken = 1;
      forced_range = kind == BrCond && t.pc[VaW-1:0] >= force_mispredict_lo &&
          t.pc[VaW-1:0] < force_mispredict_hi;
      if (cur_pred_taken != taken || (taken && cur_pred_target != next_pc) || forced_range) begin
        if (cur_pred_taken == taken && (!taken || cur_pred_target == next_pc))
          n_forced_mispredicts++;
        schedule(RedirMispredict, last_uop, rvc, taken ? next_pc : model.fallthrough(idx), next_ptr,
                 rand_range(mispredict_delay_min, mispredict_delay_max), "mispredict");
        pend.redir.taken   = taken;
        pend.redir.br_kind = kind;
        n_mispredicts++;
        if (kind == BrRet && cur_pred_taken) n_ret_mispredicts++;
        if (kind == BrRet && !cur_pred_taken) n_ret_unpredicted++;
        if (is_indirect(idx) && kind != BrRet) n_ind_mispredicts++;
        if (force_next == 4 || force_next == 6) hold_forced();
        return;
      end

      if (force_next == 6 && kind == BrCond && next_ptr < model.trace.size()) begin
        schedule(RedirResume, last_uop, rvc, next_pc, next_ptr, 0, "forced resume on a branch");
        pend.redir.taken   = taken;
        pend.redir.br_kind = kind;
        hold_forced();
        return;
      end

      // A forced mispredict repeats the actual outcome of a correctly predicted transfer
      if (force_next == 4 && next_ptr < model.trace.size()) begin
        schedule(RedirMispredict, last_uop, rvc, taken ? next_pc : model.fallthrough(idx),
                 next_ptr, 0, "forced mispredict");
        pend.redir.taken   = taken;
        pend.redir.br_kind = kind;
        hold_forced();
        return;
      end
    end else if (cur_pred_taken) begin
      fail($sformatf("pred_taken on %0h, which is not a control transfer", t.pc));
      return;
    end

    // Injected events
    if (force_at_pc && t.pc[VaW-1:0] != force_pc) forced = 0;
    if (next_ptr < model.trace.size() && forced == 1) begin
      schedule(RedirException, last_uop, rvc, next_pc, next_ptr, 0, "forced interrupt");
      set_interrupt();
      pend.expect_trap = 1;
      trap_cls = pend.redir.trap;
      trap_pc = next_pc;
      trap_rvc = rvc;
      trap_slot = last_uop.slot;
      n_traps++;
      hold_forced();
    end else if (next_ptr < model.trace.size() && forced == 2) begin
      schedule(RedirResume, last_uop, rvc, next_pc, next_ptr, 0, "forced resume");
      hold_forced();
    end else if (next_ptr < model.trace.size() && forced == 3) begin
      schedule(RedirSfenceVma, last_uop, rvc, next_pc, next_ptr, 0, "forced sfence.vma");
      pend.redir.sfence_va = force_sfence.sfence_va;
      pend.redir.sfence_asid = force_sfence.sfence_asid;
      pend.redir.sfence_all_va = force_sfence.sfence_all_va;
      pend.redir.sfence_all_asid = force_sfence.sfence_all_asid;
      hold_forced();
    end else if (next_ptr < model.trace.size() && forced == 5) begin
      schedule(RedirFenceI, last_uop, rvc, next_pc, next_ptr, 0, "forced fence.i");
      hold_forced();
    end else if (next_ptr < model.trace.size()) begin
      // An interrupt names an instruction that has not run, so it never follows a
      // transfer, whose push or pop the resume would otherwise drop
      if (rand_range(0, 999) < inject_interrupt_pm && !model.transfer_at(idx, cur_first.gen)) begin
        schedule(RedirException, last_uop, rvc, next_pc, next_ptr, rand_range(0, 3),
                 "injected interrupt");
        set_interrupt();
        pend.expect_trap = 1;
        trap_cls = pend.redir.trap;
        trap_pc = next_pc;
        trap_rvc = rvc;
        trap_slot = last_uop.slot;
        n_traps++;
      end else if (rand_range(0, 999) < inject_fencei_pm) begin
        schedule(RedirFenceI, last_uop, rvc, next_pc, next_ptr, rand_range(0, 3),
                 "injected fence.i");
        set_outcome(idx);
      end else if (rand_range(0, 999) < inject_sfence_pm) begin
        schedule(RedirSfenceVma, last_uop, rvc, next_pc, next_ptr, rand_range(0, 3),
                 "injected sfence.vma");
        pend.redir.sfence_all_va   = 1;
        pend.redir.sfence_all_asid = 1;
        set_outcome(idx);
      end else if (rand_range(0, 999) < inject_resume_pm) begin
        schedule(RedirResume, last_uop, rvc, next_pc, next_ptr, rand_range(0, 3),
                 "injected resume");
        set_outcome(idx);
      end
    end
    ptr = next_ptr;
  endfunction

  // The instruction counts as done once its routine is abandoned, and the redirect
  // goes to the instruction after it
  function automatic void end_endless(cfe_uop_t u);
    int unsigned idx = cur_idx;
    bit rvc = model.is_rvc(idx);
    logic [VaW-1:0] next_pc = model.trace[idx].next[VaW-1:0];
    n_ucode++;
    n_endless++;
    if (endless_taken > endless_taken_max) endless_taken_max = endless_taken;
    finish_instruction(u);
    if (pend.valid || failed) return;
    if (ptr >= model.trace.size()) begin
      fail($sformatf("routine with no end word at %0h on the last trace line", u.pc));
      return;
    end
    if (rand_range(0, 99) < endless_trap_pct) begin
      schedule(RedirException, u, rvc, next_pc, ptr, rand_range(0, serial_delay_max),
               "interrupt in a routine with no end word");
      set_interrupt();
      pend.expect_trap = 1;
      trap_cls = pend.redir.trap;
      trap_pc = next_pc;
      trap_rvc = rvc;
      trap_slot = u.slot;
      n_traps++;
      n_endless_traps++;
    end else begin
      schedule(RedirResume, u, rvc, next_pc, ptr, rand_range(0, serial_delay_max),
               "routine with no end word");
    end
  endfunction

  // Rename holds part of a microcoded instruction, its last micro-op not yet taken
  function automatic bit routine_open();
    return cur == CurInst && exp_q.size() != 0 && (cur_first.from_rom || cur_first.from_patch);
  endfunction

  // GENERATION RULES
  function automatic void check_gen(cfe_uop_t u);
    if (u.gen != cur_first.gen)
      fail($sformatf("generation changes inside an instruction at %0h", u.pc));
    if (!u.first) return;
    // Generations only step forward in program order and never pass the active one
    if (8'(u.gen - last_gen) > 8'(model.gen - last_gen))
      fail($sformatf(
           "generation %0d at %0h after %0d with %0d active", u.gen, u.pc, last_gen, model.gen));
    last_gen = u.gen;
  endfunction

  // A branch behind the pending redirect gets a resume of its own first, as a back end
  // that resolves a younger wrong-path branch early would send. The pending redirect
  // follows in a later cycle and must win.
  function automatic void wrong_path_redirect(cfe_uop_t u);
    cfe_redirect_t r = '0;
    if (wrong_path_pct == 0 || redirect_now || pend.delay == 0 || u.unit != UnitBranch) return;
    if (rand_range(0, 99) >= wrong_path_pct) return;
    r.valid = 1;
    r.kind = RedirResume;
    r.ftq_idx = u.ftq_idx;
    r.slot = u.slot;
    r.rvc = u.rvc;
    r.target = u.pc + (u.rvc ? 48'd2 : 48'd4);
    redirect_o <= r;
    redirect_now = 1;
    n_wrong_path_redirects++;
  endfunction

  // ONE DELIVERED MICRO-OP
  function automatic void take(cfe_uop_t u);
    string why;
    cfe_uop_t e;
    if (u.unit == UnitUcode) fail($sformatf("placeholder delivered at %0h", u.pc));
    if (u.pred_taken && u.unit != UnitBranch)
      fail($sformatf("pred_taken on a non-branch micro-op at %0h", u.pc));
    if (check_pred_fields && !u.pred_taken && u.pred_target != '0)
      fail($sformatf("pred_target %0h without pred_taken at %0h", u.pred_target, u.pc));
    if (check_pred_fields && u.pred_taken && !u.first)
      fail($sformatf("pred_taken on a micro-op after the first at %0h", u.pc));

    if (pend.valid || ptr >= model.trace.size() && cur == CurNone) begin
      n_dropped++;
      if (pend.valid) wrong_path_redirect(u);
      return;
    end

    // Start of an instruction or routine
    if (exp_q.size() == 0) begin
      cur_first = u;
      cur_pred_taken = 0;
      if (cur == CurTrap) begin
        if (!model.expand_trap(trap_redir, u.gen, exp_q, why)) begin
          fail(why);
          return;
        end
      end else begin
        cfe_uop_t f;
        // A fused micro-op carries the second instruction's address
        bit fused_ok = u.fused && ptr + 1 < model.trace.size() &&
            u.pc == model.trace[ptr+1].pc[VaW-1:0];
        if (u.pc != model.trace[ptr].pc[VaW-1:0] && !fused_ok) begin
          fail($sformatf(
               "delivery left the correct path: expected %0h (trace line %0d), seen %s",
               model.trace[ptr].pc,
               ptr,
               uop_str(
                   u
               )
               ));
          return;
        end
        cur = CurInst;
        cur_idx = ptr;
        cur_endless = 0;
        if (record_starts) begin
          start_q.push_back(ptr);
          start_time_q.push_back($time);
        end
        cur_count = 1;
        if (u.fused) begin
          if (!model.can_fuse(ptr, u.gen, f)) begin
            fail($sformatf(
                 "fused micro-op at %0h for a pair the decode table does not fuse: %s",
                 u.pc,
                 uop_str(
                     u
                 )
                 ));
            return;
          end
          exp_q.push_back(f);
          cur_count = 2;
        end else if (endless_take_max != 0 && model.inst_endless(ptr, u.gen)) begin
          cur_endless = 1;
          endless_open = 1;
          endless_taken = 0;
          if (!model.expand_endless(ptr, u.gen, rand_range(endless_take_min, endless_take_max),
                                    exp_q, why)) begin
            fail(why);
            return;
          end
        end else if (!model.expand_inst(ptr, u.gen, exp_q, why)) begin
          fail(why);
          return;
        end
      end
      if (u.gen != model.gen) stale_after_swap += swapped ? 1 : 0;
    end

    // Body and flags
    begin
      e = exp_q.pop_front();
      if (cur == CurInst && cur_count == 2 && u.pc != model.trace[ptr+1].pc[VaW-1:0])
        fail($sformatf(
             "fused micro-op carries pc %0h, second instruction is at %0h",
             u.pc,
             model.trace[ptr+1].pc
             ));
      if (!model.compare(u, e, !(cur == CurInst && cur_count == 2), why)) begin
        fail($sformatf(
             "micro-op mismatch (seen/expected)%s\n  seen     %s\n  expected %s",
             why,
             uop_str(
                 u
             ),
             uop_str(
                 e
             )
             ));
        return;
      end
    end
    check_gen(u);
    if (swapped && stale_after_swap > StaleBound)
      fail($sformatf(
           "%0d micro-ops of an older generation delivered after the swap", stale_after_swap));
    if (u.gen == model.gen) begin
      swapped = 0;
      stale_after_swap = 0;
    end
    if (u.pred_taken) begin
      cur_pred_taken  = 1;
      cur_pred_target = u.pred_target;
    end
    if (u.from_patch) n_patched_uops++;
    n_uops++;
    last_progress = cycle;

    // Measured redirect latency ends at the first correct-path micro-op
    if (lat_open) begin
      int target_kind = 0;
      int model_kind = 0;
      if (u.from_patch) target_kind = 2;
      else if (u.from_rom) target_kind = 1;
      else if (!u.rvc && u.slot == 4'hf) target_kind = 3;
      if (e.from_patch) model_kind = 2;
      else if (e.from_rom) model_kind = 1;
      else if (model.trace[cur_idx].len == 4 && model.trace[cur_idx].pc[4:1] == 4'hf)
        model_kind = 3;
      if (lat_clean && lat_kind inside {RedirMispredict, RedirResume}) begin
        lat_samples.push_back(int'(cycle - lat_start) - 1);
        lat_class.push_back(lat_source + 4 * target_kind);
        lat_kind_of.push_back(model_kind);
        lat_detail.push_back('{lat_start, cycle, model.trace[cur_idx].pc[VaW-1:0],
                               model.trace[cur_idx].len,
                               model.transfer_at(cur_idx, u.gen) && model.br_kind(cur_idx) == BrRet});
      end
      lat_open = 0;
    end
    if (!first_gen_seen) begin
      first_gen = u.gen;
      first_gen_seen = 1;
    end

    if (cur_endless) begin
      endless_taken++;
      if (exp_q.size() == 0) begin
        cur_endless = 0;
        end_endless(u);
      end
      return;
    end

    if (!u.last) return;
    if (exp_q.size() != 0) begin
      fail($sformatf("instruction at %0h ended early", u.pc));
      return;
    end

    // End of a trap-entry routine
    if (cur == CurTrap) begin
      if (!u.serialize) begin
        fail("trap-entry routine ended without serialize");
        return;
      end
      schedule(RedirResume, u, trap_rvc,
               (trap_resume_ptr < model.trace.size()) ? model.trace[trap_resume_ptr].pc[VaW-1:0] :
               trap_pc,
               trap_resume_ptr, rand_range(0, serial_delay_max), "trap entry done");
      if (trap_resume_ptr < model.trace.size()) begin
        pend.csr_update = 1;
        pend.csr =
            csr_of(trap_resume_ptr, model.trace[trap_resume_ptr>0?trap_resume_ptr-1 : 0].satp);
      end
      cur = CurNone;
      return;
    end
    if (cur_first.from_rom || cur_first.from_patch) n_ucode++;
    finish_instruction(u);
    if (!pend.valid) cur = CurNone;
    if (ptr >= model.trace.size() && !pend.valid) done = 1;
    if (max_insts != 0 && n_insts >= max_insts && !pend.valid) done = 1;
  endfunction

  // CYCLE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_ready_o <= 1'b0;
      redirect_o  <= '0;
      commit_o    <= '0;
      if (enabled) begin
        reset_state();
        csr_o <= csr_of(0, 64'h0);
      end
    end else if (enabled) begin
      bit discard;
      bit after_redirect;
      bit reported;
      discard = redirect_now;
      after_redirect = discard_prev;
      discard_prev = discard;
      cycle++;
      redirect_now = 0;
      redirect_o <= '0;
      commit_o   <= '0;

      // Patch swap seen on the event port
      if (events_i.seq.commit) begin
        last_swap_cycle = cycle;
        model.swap();
        swapped = 1;
        stale_after_swap = 0;
      end

      // Redirect-latency path: the first micro-op cache lookup after the redirect
      // decides, and the first queue write where no lookup was reported
      if (lat_open && lat_source == 0 && !discard) begin
        if (events_i.uc.hit) lat_source = 1;
        else if (events_i.uc.miss) lat_source = 2;
        else if (events_i.uq.from_uc != 0) lat_source = 1;
        else if (events_i.uq.from_decode != 0) lat_source = 2;
      end
      if (lat_open && !uop_ready_o) lat_clean = 0;

      if (verbose && (events_i.uq.from_uc != 0 || events_i.uq.from_decode != 0 ||
                      events_i.uq.from_seq != 0))
        $display(
            "[backend] %0d queue write uc %0d decode %0d sequencer %0d stream %0d",
            cycle,
            events_i.uq.from_uc,
            events_i.uq.from_decode,
            events_i.uq.from_seq,
            events_i.uq.stream_mode
        );
      if (verbose && uop_i.valid[0])
        $display(
            "[backend] %0d out valid %b ready %0d lane0 %s",
            cycle,
            uop_i.valid,
            uop_ready_o,
            uop_str(
                uop_i.uop[0]
            )
        );

      // Held group must stay stable
      // Only the valid lanes and the valid mask carry meaning
      if (prev_held && !discard && !after_redirect) begin
        bit same;
        string diff;
        same = (uop_i.valid == prev_group.valid);
        diff = "";
        for (int l = 0; l < DeliverW; l++)
        if (prev_group.valid[l] && uop_i.uop[l] != prev_group.uop[l]) begin
          same = 0;
          diff = {
            diff,
            $sformatf(
                "\n  lane %0d was %h\n  lane %0d now %h", l, prev_group.uop[l], l, uop_i.uop[l]
            )
          };
        end
        if (!same) fail({"uop_o changed while uop_ready_i was low", diff});
      end
      prev_held  = uop_i.valid[0] && !uop_ready_o;
      prev_group = uop_i;

      // Valid prefix
      for (int l = 1; l < DeliverW; l++)
      if (uop_i.valid[l] && !uop_i.valid[l-1]) fail("uop_o.valid is not a valid prefix");

      // Handshake
      if (uop_ready_o) n_ready_cycles++;
      if (uop_ready_o && uop_i.valid[0] && !done) begin
        for (int l = 0; l < DeliverW; l++) begin
          if (!uop_i.valid[l]) break;
          if (verbose)
            $display(
                "[backend] %0d lane %0d%s %s",
                cycle,
                l,
                discard ? " discarded" : "",
                uop_str(
                    uop_i.uop[l]
                )
            );
          if (discard) n_dropped++;
          else take(uop_i.uop[l]);
        end
      end

      // Redirect issue
      if (pend.valid && !done) begin
        if (pend.delay == 0) issue_redirect();
        else pend.delay--;
      end
      if (repeat_left != 0 && !redirect_now) begin
        repeat_left--;
        if (repeat_left == 0) repeat_redirect();
      end

      // Commit
      reported = 0;
      if (commit_want && !commit_hold) begin
        if (commit_due == 0) begin
          commit_o.valid   <= 1'b1;
          commit_o.ftq_idx <= commit_idx;
          commit_want = 0;
          reported = 1;
          live_blocks = (have_blk && commit_idx != cur_blk) ? 1 : 0;
        end else commit_due--;
      end

      // Repeated report, allowed while no micro-op of a younger block has been taken
      if (again_left != 0) begin
        again_left--;
        if (again_left == 0) begin
          if (n_uops != again_uops || reported) n_again_skipped++;
          else begin
            commit_o.valid   <= 1'b1;
            commit_o.ftq_idx <= again_idx;
            again_cycle = cycle;
            n_reports_again++;
            if (verbose) $display("[backend] %0d block %0d reported again", cycle, again_idx);
          end
        end
      end

      // Rename backpressure for the next cycle
      if (repeat_left != 0) begin
        uop_ready_o <= 1'b0;
      end else if (stall_left != 0) begin
        stall_left--;
        uop_ready_o <= 1'b0;
      end else if (($urandom % 100) >= stall_pct) begin
        uop_ready_o <= 1'b1;
      end else begin
        if (stall_run_max > 1) stall_left = rand_range(1, stall_run_max) - 1;
        uop_ready_o <= 1'b0;
      end

      // Watchdog
      if (!done && !failed && cycle - last_progress > watchdog_cycles)
        fail($sformatf(
             "no correct-path micro-op for %0d cycles, waiting for trace line %0d at %0h",
             watchdog_cycles,
             ptr,
             (ptr < model.trace.size()) ? model.trace[ptr].pc : 0
             ));
    end
  end

endmodule
