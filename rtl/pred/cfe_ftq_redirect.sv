// Redirect arbiter of the fetch target queue and the rewrite of the redirected entry.
module cfe_ftq_redirect
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
  import cfe_ftq_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    // Shared structs are read in part
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cfe_redirect_t                          redirect_i,
    input  cfe_pd_redirect_t                       pd_redirect_i,
    input  logic                                   pd_keep_i,
    input  logic                                   pd_straddler_i,
    input  cfe_pd_redirect_t                       uc_redirect_i,
    input  logic                                   patch_restart_i,
    input  cfe_deliver_t                           deliver_i,
    input  logic                                   deliver_ok_i,     // delivery counted by the FTQ
    input  cfe_deliver_t                           claim_offer_i,
    // Queue state
    input  cfe_ftq_entry_t                         be_old_i,         // entry named by redirect_i
    input  logic                                   be_end_kept_i,    // its call or return is kept
    input  logic             [            VaW-1:5] be_next_i,        // its window plus one
    input  cfe_ftq_entry_t                         pd_old_i,         // entry named by pd_idx_o
    input  logic             [Cfg.ftq_entries-1:0] p2_done_i,
    input  logic             [Cfg.ftq_entries-1:0] named_i,          // entries a redirect can name
    input  logic             [          FtqIdxW:0] count_i,
    input  logic             [        FtqIdxW-1:0] base_i,           // oldest entry
    input  logic                                   full_i,
    input  logic                                   flush_i,
    input  logic                                   idle_i,
    input  logic                                   boot_i,
    input  logic                                   ov_flush_i,
    // Prediction pipeline
    input  logic                                   stall_i,
    input  logic                                   p1_valid_i,
    input  logic                                   p2_valid_i,
    input  logic                                   p2_override_i,
    output logic                                   adv_o,
    output logic                                   kill_o,
    output logic                                   override_o,
    output logic                                   ov_enable_o,
    output logic                                   ov_drop_o,
    // Winners
    output logic                                   be_act_o,
    output logic                                   be_held_o,
    output logic                                   patch_act_o,
    output logic                                   pd_act_o,
    output logic                                   ov_act_o,
    output cfe_ftq_rewrite_t                       rewrite_o,
    output logic             [        FtqIdxW-1:0] pd_idx_o,         // registered redirect's entry
    output cfe_ftq_entry_t                         rewrite_entry_o,
    output logic             [            VaW-1:0] fall_pc_o,
    output logic                                   claim_after_o,    // no redirect before the offer
    // Repair
    output cfe_repair_t                            repair_o,
    output logic                                   ckpt_rd_o,
    output logic             [        FtqIdxW-1:0] ckpt_rd_idx_o,
    input  logic             [            VaW-1:0] ckpt_top_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned N = Cfg.ftq_entries;
  localparam int unsigned IdxW = $clog2(N);

  function automatic logic in_queue(logic [FtqIdxW-1:0] idx);
    return ftq_held(idx, count_i, base_i, N);
  endfunction

  // ARBITER
  // Back end, then patch restart, then pre-decode, then P2 override.
  logic             be_act;
  logic             patch_act;
  logic             pd_act;
  logic             pd_pick;
  logic             ov_act;
  cfe_pd_redirect_t pd_held_q;
  cfe_pd_redirect_t pd_held;  // held candidate while its entry is in the queue
  cfe_ftq_rewrite_t pd_rw_q;  // picked redirect
  cfe_pd_redirect_t pd_new;
  cfe_pd_redirect_t pd_cand;
  logic             pd_cand_keep;
  logic             pd_cand_straddler;

  assign be_act    = redirect_i.valid;
  assign patch_act = patch_restart_i && !be_act;

  // Back-end redirect on a block the FTQ holds
  // Before the first delivery after reset, or once its block has been freed,
  // a redirect only restarts fetch at its target. A freed block's index can
  // already name a younger entry that nothing was delivered from, so only the
  // entries up to the one after the delivery point count. A delivery counts here
  // by the delivery point's rule, so one in a flush that keeps a head or the
  // claimed routine counts as well.
  logic be_held;
  logic delivered_q;

  assign be_held = be_act && delivered_q && in_queue(
      redirect_i.ftq_idx
  ) && p2_done_i[IdxW'(redirect_i.ftq_idx)] && named_i[IdxW'(redirect_i.ftq_idx)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q <= 1'b0;
    end else if (deliver_ok_i) begin
      delivered_q <= 1'b1;
    end
  end

  function automatic cfe_pd_redirect_t pd_older(cfe_pd_redirect_t a, cfe_pd_redirect_t b);
    if (!a.valid) begin
      return b;
    end else if (!b.valid) begin
      return a;
    end
    return (ftq_age(b.ftq_idx, base_i, N) < ftq_age(a.ftq_idx, base_i, N)) ? b : a;
  endfunction

  // Pre-decode redirects seen in the flush cycle describe discarded work. A held
  // one is dropped once an override of an older block has freed its entry.
  always_comb begin
    cfe_pd_redirect_t pd_in;
    cfe_pd_redirect_t uc_in;
    pd_held       = pd_held_q;
    pd_held.valid = pd_held_q.valid && in_queue(pd_held_q.ftq_idx);
    pd_in         = pd_redirect_i;
    uc_in         = uc_redirect_i;
    pd_in.valid   = pd_redirect_i.valid && in_queue(pd_redirect_i.ftq_idx) && !flush_i && !idle_i;
    uc_in.valid   = uc_redirect_i.valid && in_queue(uc_redirect_i.ftq_idx) && !flush_i && !idle_i;
    pd_new        = pd_older(pd_in, uc_in);
    pd_cand       = pd_older(pd_held, pd_new);
  end

  // A missed return cut from its block comes without a target. One that starts a
  // not-taken block is handed on with the block's target and acts as a missed jump.
  logic pd_cut;
  logic uc_cut;
  logic held_cut;
  logic cand_cut;

  assign pd_cut   = pd_redirect_i.br_kind == BrRet && pd_redirect_i.kind != PdFirstReturn;
  assign uc_cut   = uc_redirect_i.br_kind == BrRet && uc_redirect_i.kind != PdFirstReturn;
  assign held_cut = pd_held.br_kind == BrRet && pd_held.kind != PdFirstReturn;
  assign cand_cut = pd_cand.br_kind == BrRet && pd_cand.kind != PdFirstReturn;

  // A pre-decode redirect spares decode only when it is picked at once, or a cycle
  // late for a cut return's checkpoint read. A redirect that waits longer could see
  // younger blocks streamed past it, and those need the full flush. A patch restart
  // or an override flush while it waits has dropped decode already, so it ends the
  // keeping as well.
  logic pd_new_keep;
  logic pd_held_keep_q;
  logic pd_held_straddler_q;

  assign pd_new_keep = pd_keep_i && pd_redirect_i.valid && !uc_redirect_i.valid;
  assign pd_cand_keep = pd_held.valid ? (pd_held_keep_q && !pd_new.valid) : pd_new_keep;
  assign pd_cand_straddler = pd_held.valid ? pd_held_straddler_q : pd_straddler_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_held_keep_q      <= 1'b0;
      pd_held_straddler_q <= 1'b0;
    end else if (ov_flush_i) begin
      pd_held_keep_q      <= 1'b0;
      pd_held_straddler_q <= 1'b0;
    end else begin
      pd_held_keep_q <= !pd_held.valid && pd_new_keep && pd_cut && !patch_act && !pd_rw_q.valid;
      pd_held_straddler_q <= !pd_held.valid && pd_new_keep && pd_cut
                             && pd_straddler_i && !patch_act && !pd_rw_q.valid;
    end
  end

  // Return stack checkpoint read
  // The target of a cut return is the top of the return stack at the block
  // start, read from the entry's checkpoint in the cycle before the redirect is
  // picked. The read is issued from the held candidate or the raw inputs, ahead
  // of the age compare, and counts only if the entry had passed P2 by then.
  logic               held_ret;
  logic               pd_ret;
  logic               ret_rd;
  logic [FtqIdxW-1:0] ret_rd_idx;
  logic               ret_ready;
  logic               ret_rd_q;
  logic [FtqIdxW-1:0] ret_idx_q;

  assign held_ret = pd_held.valid && held_cut;
  assign pd_ret = pd_redirect_i.valid && pd_cut;
  assign ret_rd = held_ret || pd_ret || (uc_redirect_i.valid && uc_cut);
  assign ret_rd_idx = held_ret ? pd_held.ftq_idx :
                      pd_ret ? pd_redirect_i.ftq_idx : uc_redirect_i.ftq_idx;
  assign ret_ready = ret_rd_q && ret_idx_q == pd_cand.ftq_idx;
  assign ckpt_rd_o = ret_rd;
  assign ckpt_rd_idx_o = ret_rd_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_rd_q  <= 1'b0;
      ret_idx_q <= '0;
    end else begin
      ret_rd_q  <= ret_rd && p2_done_i[IdxW'(ret_rd_idx)] && !repair_o.valid;
      ret_idx_q <= ret_rd_idx;
    end
  end

  // REGISTERED INTERNAL REDIRECT
  // The winner is picked in one cycle and acts from flops in the next. Its
  // instruction may already be delivered, so the refetch after a flush need not
  // raise it again. A patch restart therefore holds it for another cycle, and only
  // a back-end redirect, or an override of an older block that frees its entry,
  // drops it.
  cfe_ftq_rewrite_t pd_rw_d;
  logic             pd_rw_hold;

  assign pd_rw_hold = pd_rw_q.valid && patch_act && in_queue(pd_rw_q.idx);

  assign pd_pick = pd_cand.valid && !be_act && !patch_act && !pd_rw_q.valid &&
                   p2_done_i[IdxW'(pd_cand.ftq_idx)] && (!cand_cut || ret_ready);

  always_comb begin
    pd_rw_d           = '0;
    pd_rw_d.valid     = pd_pick;
    pd_rw_d.idx       = pd_cand.ftq_idx;
    pd_rw_d.slot      = pd_cand.slot;
    pd_rw_d.rvc       = pd_cand.rvc;
    pd_rw_d.kind      = pd_cand.br_kind;
    pd_rw_d.taken     = pd_cand.taken;
    pd_rw_d.target    = cand_cut ? ckpt_top_i : pd_cand.target;
    pd_rw_d.no_branch = (pd_cand.kind == PdNoBranch);
    pd_rw_d.keep      = pd_cand_keep;
    pd_rw_d.straddler = pd_cand_keep && pd_cand_straddler;
    pd_rw_d.cut_ret   = cand_cut;
    if (pd_rw_hold) begin
      pd_rw_d           = pd_rw_q;
      pd_rw_d.keep      = 1'b0;
      pd_rw_d.straddler = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_rw_q <= '0;
    end else begin
      pd_rw_q <= pd_rw_d;
    end
  end

  assign pd_act = pd_rw_q.valid && !be_act && !patch_act && in_queue(pd_rw_q.idx);

  // A candidate not yet picked waits through a patch restart and an override. One
  // that arrives behind a picked redirect is dropped unless its entry is older,
  // because the act flushes the fetch side and nothing younger was handed over.
  cfe_pd_redirect_t pd_held_d;
  logic             pd_cand_older;

  assign pd_cand_older = ftq_age(pd_cand.ftq_idx, base_i, N) < ftq_age(pd_rw_q.idx, base_i, N);
  assign pd_held_d = (be_act || pd_pick || (pd_rw_q.valid && !pd_cand_older)) ? '0 : pd_cand;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_held_q <= '0;
    end else begin
      pd_held_q <= pd_held_d;
    end
  end

  // REDIRECTS BEHIND A CLAIM
  // A claim may be taken only when every internal redirect that can still act
  // names a younger entry, or an instruction at or after the claimed one's end.
  function automatic logic after_offer(logic valid, logic [FtqIdxW-1:0] idx,
                                       logic [SlotW-1:0] slot);
    return !valid || ftq_age(idx, base_i, N) > ftq_age(claim_offer_i.ftq_idx, base_i, N) ||
        (idx == claim_offer_i.ftq_idx && {1'b0, slot, 1'b0} >= claim_offer_i.end_byte);
  endfunction

  logic pd_in_held;
  logic uc_in_held;
  logic raw_after;
  logic stored_after;

  assign pd_in_held = pd_redirect_i.valid && in_queue(pd_redirect_i.ftq_idx);
  assign uc_in_held = uc_redirect_i.valid && in_queue(uc_redirect_i.ftq_idx);
  assign raw_after = after_offer(
      pd_in_held, pd_redirect_i.ftq_idx, pd_redirect_i.slot
  ) && after_offer(
      uc_in_held, uc_redirect_i.ftq_idx, uc_redirect_i.slot
  );
  assign stored_after = after_offer(
      pd_held.valid, pd_held.ftq_idx, pd_held.slot
  ) && after_offer(
      pd_rw_q.valid, pd_rw_q.idx, pd_rw_q.slot
  );
  assign claim_after_o = raw_after && stored_after;

  // PIPELINE ADVANCE AND THE OVERRIDE
  // An override still acts in the cycle a redirect is picked, because the
  // redirect can wait behind a patch restart in the next cycle.
  // A full FTQ holds the P1 block only once P2 is empty. A P2 block must still
  // write the youngest entry, so the P1 block is then dropped as by an override
  // and predicted again. Both come from flops alone.
  logic full_hold;
  logic full_drop;

  // p2_override_i arrives late, so the FTQ's users form the override from it and
  // the two terms here (an override in P2 would act, a full FTQ drops the P1
  // block), and it does not pass through the unit
  assign full_hold   = p1_valid_i && full_i && !p2_valid_i;
  assign full_drop   = p1_valid_i && full_i && p2_valid_i;
  assign adv_o       = !stall_i && !full_hold && !patch_act;
  assign kill_o      = be_act || pd_act || boot_i;
  assign ov_enable_o = p2_valid_i && adv_o && !kill_o;
  assign ov_drop_o   = full_drop && adv_o && !kill_o;
  assign ov_act      = p2_valid_i && p2_override_i && adv_o && !be_act && !pd_act;
  assign override_o  = (p2_override_i && ov_enable_o) || ov_drop_o;

  // REWRITE OF THE REDIRECTED ENTRY
  // The fields follow any back-end redirect, else the registered one, and only
  // the valid bit waits for the held check and the arbitration. This keeps both
  // off the entry read and the fall-through adder. A mispredict always names a
  // held block.
  cfe_ftq_rewrite_t rewrite;

  always_comb begin
    rewrite       = pd_rw_q;
    rewrite.valid = pd_act;
    if (be_act) begin
      rewrite            = '0;
      rewrite.valid      = be_held;
      rewrite.idx        = redirect_i.ftq_idx;
      rewrite.slot       = redirect_i.slot;
      rewrite.rvc        = redirect_i.rvc;
      rewrite.target     = redirect_i.target;
      rewrite.mispredict = (redirect_i.kind == RedirMispredict);
      rewrite.resume     = !rewrite.mispredict && (redirect_i.kind != RedirException);
      // Every kind but an exception names the instruction's outcome for the repair
      if (redirect_i.kind != RedirException) begin
        rewrite.kind  = redirect_i.br_kind;
        rewrite.taken = redirect_i.taken;
      end
    end
  end

  cfe_ftq_entry_t           rw_old;
  cfe_ftq_entry_t           rw_new;
  logic           [VaW-1:5] rw_window;
  logic           [VaW-1:5] rw_window_next;
  logic           [    5:0] rw_fall_low;
  logic           [VaW-1:0] rw_fall_pc;

  // The entry is read once by each index and picked after the read, so the
  // late back-end redirect does not steer the index of the read
  assign rw_old         = be_act ? be_old_i : pd_old_i;

  // Fall-through address, carry-select on the window
  assign rw_window      = rw_old.pc[VaW-1:5];
  assign rw_window_next = be_act ? be_next_i : pd_old_i.pc[VaW-1:5] + 1'b1;
  assign rw_fall_low    = {1'b0, rewrite.slot, 1'b0} + (rewrite.rvc ? 6'd2 : 6'd4);
  assign rw_fall_pc     = {rw_fall_low[5] ? rw_window_next : rw_window, rw_fall_low[4:0]};

  // Call or return kept by a redirect that is not a mispredict
  // The back end names the last instruction that ran. When that is the entry's
  // call or return and fetch does not restart at it, its push or pop stays in
  // the entry and the repair, or the return stack would lose it.
  logic    be_keeps_end;
  cfe_br_e rw_kind;

  // Only a back-end redirect keeps an end, so the terms of its own entry are used
  assign be_keeps_end = be_act && redirect_i.kind != RedirMispredict && be_end_kept_i;
  assign rw_kind = be_keeps_end ? be_old_i.taken_kind : rewrite.kind;

  always_comb begin
    int unsigned n;
    rw_new            = rw_old;
    rw_new.end_slot   = rewrite.slot;
    rw_new.taken      = rewrite.taken || (rewrite.resume && rewrite.kind == BrNone) || be_keeps_end;
    rw_new.taken_rvc  = rewrite.rvc;
    rw_new.taken_kind = rw_kind;
    rw_new.corrected  = !rewrite.resume;
    rw_new.mispredict = rewrite.mispredict;
    if (rewrite.no_branch) begin
      rw_new.no_branch      = 1'b1;
      rw_new.no_branch_slot = rewrite.slot;
    end
    rw_new.cond_valid = '0;
    rw_new.cond_slot  = '0;
    repair_o          = '0;
    n                 = 0;
    for (int k = 0; k < PushMax; k++) begin
      if (rw_old.cond_valid[k] && rw_old.cond_slot[k] < rewrite.slot && n < PushMax) begin
        rw_new.cond_valid[n] = 1'b1;
        rw_new.cond_slot[n]  = rw_old.cond_slot[k];
        n++;
      end
    end
    if (rewrite.kind == BrCond && n < PushMax) begin
      rw_new.cond_valid[n]  = 1'b1;
      rw_new.cond_slot[n]   = rewrite.slot;
      repair_o.hist_bits[n] = rewrite.taken;
      n++;
    end
    repair_o.valid    = rewrite.valid;
    repair_o.ftq_idx  = rewrite.idx;
    repair_o.hist_cnt = 2'(n);
    repair_o.slot     = rewrite.slot;
    repair_o.is_cond  = (rewrite.kind == BrCond);
    repair_o.taken    = rewrite.taken;
    repair_o.ras_push = (rw_kind == BrCall);
    repair_o.ras_pop  = (rw_kind == BrRet);
    repair_o.ras_addr = rw_fall_pc;
  end

  assign be_act_o        = be_act;
  assign be_held_o       = be_held;
  assign patch_act_o     = patch_act;
  assign pd_act_o        = pd_act;
  assign ov_act_o        = ov_act;
  assign rewrite_o       = rewrite;
  assign pd_idx_o        = pd_rw_q.idx;
  assign rewrite_entry_o = rw_new;
  assign fall_pc_o       = rw_fall_pc;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {be_act, patch_act, pd_act, override_o}
  ));
  a_mispredict_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_act && redirect_i.kind == RedirMispredict |-> be_held);
  // A cut return is picked on the checkpoint read of its own entry
  a_ret_target_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pd_pick && cand_cut |-> ret_rd_q && ret_idx_q == pd_cand.ftq_idx);
  // A picked redirect acts in the next cycle unless something older wins
  a_pick_acts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pd_pick |=> pd_act || be_act || patch_act || !in_queue(
      pd_rw_q.idx
  ));
  // A stored redirect leaves only by acting, a back-end redirect or the loss of its entry
  a_picked_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pd_rw_q.valid && !pd_act && !be_act && in_queue(
      pd_rw_q.idx
  ) |=> pd_rw_q.valid && pd_rw_q.idx == $past(
      pd_rw_q.idx
  ));
  a_held_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pd_held.valid && !pd_pick && !be_act && !pd_rw_q.valid |=> pd_held_q.valid);
  // A held candidate is gone in the cycle after its entry leaves the queue
  a_held_in_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pd_held_q.valid && !in_queue(
      pd_held_q.ftq_idx
  ) |=> !pd_held_q.valid || in_queue(
      pd_held_q.ftq_idx
  ));
  // A redirect held through a flush acts before the refetch hands anything over
  logic stored_flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_flushed_q <= 1'b0;
    end else begin
      stored_flushed_q <= (pd_held_d.valid || pd_rw_d.valid) && !be_act &&
          (stored_flushed_q || flush_i || patch_act || ov_flush_i || pd_act);
    end
  end

  function automatic logic delivered_past(logic [FtqIdxW-1:0] idx, logic [SlotW-1:0] slot,
                                          logic rvc);
    return ftq_age(deliver_i.ftq_idx, base_i, N) > ftq_age(idx, base_i, N) ||
        (deliver_i.ftq_idx == idx && deliver_i.end_byte > {1'b0, slot, 1'b0} + (rvc ? 6'd2 : 6'd4));
  endfunction

  a_act_before_refetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stored_flushed_q && !flush_i && deliver_i.valid |->
      !(pd_rw_q.valid && delivered_past(
      pd_rw_q.idx, pd_rw_q.slot, pd_rw_q.rvc
  )) && !(pd_held.valid && delivered_past(
      pd_held.ftq_idx, pd_held.slot, pd_held.rvc
  )));
  // A redirect held through a flush never keeps its head
  a_held_no_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      patch_act || ov_flush_i |=> !pd_held_keep_q);
  a_picked_no_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pd_rw_hold |=> !pd_rw_q.keep);
  a_override_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      override_o == ((ov_act || (full_drop && adv_o)) && !kill_o));
`endif

endmodule
