// Fetch target queue storage, pointers, fetch rewind and commit training.
module cfe_ftq
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
  import cfe_ftq_pkg::*;
#(
    parameter cfe_cfg_t    Cfg    = CfeDefaultCfg,
    parameter int unsigned SweepW = $clog2(Cfg.sweep_cycles)
) (
    // Shared structs are read in part
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic             [            VaW-1:0] boot_addr_i,
    input  cfe_redirect_t                          redirect_i,
    input  cfe_commit_t                            commit_i,
    input  cfe_pd_redirect_t                       pd_redirect_i,
    input  logic                                   pd_keep_i,
    input  logic                                   pd_straddler_i,
    input  cfe_pd_redirect_t                       uc_redirect_i,
    input  cfe_slot_wb_t                           slot_wb_i,
    input  logic                                   patch_restart_i,
    input  cfe_deliver_t                           deliver_i,
    input  cfe_deliver_t                           claim_offer_i,
    output logic                                   claim_o,
    output logic                                   fetch_valid_o,
    output cfe_fetch_block_t                       fetch_blk_o,
    output logic                                   first_valid_o,
    output cfe_fetch_block_t                       first_blk_o,
    output logic             [            VaW-1:0] first_pc_o,
    output logic                                   refetch_o,
    output logic                                   first_p2_o,
    input  logic                                   fetch_ready_i,
    output cfe_flush_t                             flush_o,
    output logic                                   flush_keep_o,
    output logic             [        FtqIdxW-1:0] keep_idx_o,
    output logic             [          SlotW-1:0] keep_slot_o,
    output logic             [Cfg.ftq_entries-1:0] p2_done_o,
    output cfe_pred_events_t                       events_o,
    // Prediction pipeline
    output logic                                   adv_o,
    output logic                                   kill_o,
    output logic                                   restart_valid_o,
    output logic             [            VaW-1:0] restart_pc_o,
    output logic                                   ov_enable_o,
    output logic                                   ov_drop_o,
    output logic             [        FtqIdxW-1:0] wptr_o,
    output logic                                   sweep_o,
    output logic             [         SweepW-1:0] sweep_addr_o,
    input  logic                                   stall_i,
    input  logic                                   p1_valid_i,
    input  cfe_pred_blk_t                          p1_blk_i,
    input  logic                                   p2_valid_i,
    input  logic             [        FtqIdxW-1:0] p2_idx_i,
    input  cfe_pred_blk_t                          p2_blk_i,
    input  logic                                   p2_override_i,
    // Repair and training
    output cfe_repair_t                            repair_o,
    output logic                                   ckpt_rd_o,
    output logic             [        FtqIdxW-1:0] ckpt_rd_idx_o,
    input  logic             [            VaW-1:0] ckpt_top_i,
    input  logic                                   train_hold_i,
    output logic                                   train_rd_o,
    output logic             [        FtqIdxW-1:0] train_rd_idx_o,
    output cfe_train_t                             train_o
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned N = Cfg.ftq_entries;
  localparam int unsigned IdxW = $clog2(N);
  localparam int unsigned CntW = $clog2(N + 1);

  typedef struct packed {
    logic            wrap;
    logic [IdxW-1:0] idx;
  } ptr_t;

  function automatic ptr_t ptr_inc(ptr_t ptr);
    ptr_t result;
    result = ptr;
    if (ptr.idx == IdxW'(N - 1)) begin
      result.idx  = '0;
      result.wrap = !ptr.wrap;
    end else begin
      result.idx = ptr.idx + 1'b1;
    end
    return result;
  endfunction

  // STORAGE
  cfe_ftq_entry_t                entry_q                                          [N];
  logic           [     VaW-1:1] target_q                                         [N];
  logic           [WinSlots-1:0] pd_cond_q                                        [N];
  logic           [WinSlots-1:0] pd_cond_rvc_q                                    [N];
  logic           [WinSlots-1:0] pd_other_q                                       [N];
  logic           [       N-1:0] p2_done_q;
  ptr_t                          wptr_q;
  ptr_t                          fptr_q;
  ptr_t                          cptr_q;
  ptr_t                          tptr_q;  // next entry to train
  ptr_t                          goal_q;  // one past the youngest committed entry

  // POINTER ARITHMETIC
  logic           [    CntW-1:0] count;
  logic                          full;

  // Helpers read only the fields they need
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [IdxW-1:0] age_of(logic [IdxW-1:0] idx, ptr_t base);
    return idx - base.idx + ((idx >= base.idx) ? '0 : IdxW'(N));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic ptr_t ptr_of(logic [IdxW-1:0] idx, ptr_t base);
    ptr_t result;
    result.idx  = idx;
    result.wrap = (idx >= base.idx) ? base.wrap : !base.wrap;
    return result;
  endfunction

  function automatic logic [CntW-1:0] ptr_age(ptr_t ptr, ptr_t base);
    return (ptr.wrap == base.wrap) ? CntW'(ptr.idx) - CntW'(base.idx)
                                   : CntW'(ptr.idx) - CntW'(base.idx) + CntW'(N);
  endfunction

  assign count = (wptr_q.wrap == cptr_q.wrap) ? CntW'(wptr_q.idx - cptr_q.idx)
                                              : CntW'(wptr_q.idx) - CntW'(cptr_q.idx) + CntW'(N);
  assign full = (wptr_q.idx == cptr_q.idx) && (wptr_q.wrap != cptr_q.wrap);

  logic [N-1:0] valid_mask;

  for (genvar i = 0; i < N; i++) begin : g_valid
    assign valid_mask[i] = CntW'(age_of(IdxW'(i), cptr_q)) < count;
  end

  function automatic logic in_queue(logic [FtqIdxW-1:0] idx, logic [CntW-1:0] cnt, ptr_t base);
    return (idx < FtqIdxW'(N)) && (CntW'(age_of(IdxW'(idx), base)) < cnt);
  endfunction

  // RESET STATE AND SWEEP
  logic              boot_q;
  logic              idle_q;
  logic              sweep_q;
  logic [SweepW-1:0] sweep_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q      <= 1'b1;
      sweep_q     <= 1'b1;
      sweep_cnt_q <= '0;
    end else begin
      boot_q <= 1'b0;
      if (sweep_q) begin
        sweep_cnt_q <= sweep_cnt_q + 1'b1;
        if (sweep_cnt_q == SweepW'(Cfg.sweep_cycles - 1)) begin
          sweep_q <= 1'b0;
        end
      end
    end
  end

  assign sweep_o      = sweep_q;
  assign sweep_addr_o = sweep_cnt_q;

  // FLUSH REGISTER
  cfe_flush_t               flush_q;
  cfe_flush_t               flush_d;
  logic                     keep_q;
  logic       [FtqIdxW-1:0] keep_idx_q;
  logic       [  SlotW-1:0] keep_slot_q;
  logic                     keep_act;  // pre-decode redirect that keeps its block's head
  logic                     keep_ret;  // ... and fetches its missed return again
  logic       [    VaW-1:0] keep_ret_pc;

  assign flush_o = flush_q;

  // REDIRECT ARBITER
  // A back-end redirect reads its entry on its own port, and this read serves
  // the registered redirect
  // verilator lint_off UNUSEDSIGNAL
  logic           [FtqIdxW-1:0] pd_idx;
  // verilator lint_on UNUSEDSIGNAL
  cfe_ftq_entry_t               pd_old;

  assign pd_old = entry_q[IdxW'(pd_idx)];

  // The back-end redirect's entry is selected by AND-OR. An indexed read here
  // is merged by synthesis with the one above behind an index multiplexer,
  // because the two are never used in the same cycle.
  cfe_ftq_entry_t be_old;

  always_comb begin
    be_old = '0;
    for (int i = 0; i < N; i++) begin
      be_old = be_old |
          (entry_q[i] & {$bits(cfe_ftq_entry_t) {IdxW'(redirect_i.ftq_idx) == IdxW'(i)}});
    end
  end

  // The back-end redirect's index arrives late, so the terms of its entry are
  // formed for every entry and the index only picks one
  logic [N-1:0]          be_end_kept;  // entry's call or return ends where fetch leaves it
  logic [N-1:0][VaW-1:5] be_window_next;

  for (genvar i = 0; i < N; i++) begin : g_be_terms
    assign be_end_kept[i] = entry_q[i].taken && entry_q[i].end_slot == redirect_i.slot &&
        (entry_q[i].taken_kind == BrCall || entry_q[i].taken_kind == BrRet) &&
        redirect_i.target != {entry_q[i].pc[VaW-1:5], redirect_i.slot, 1'b0};
    assign be_window_next[i] = entry_q[i].pc[VaW-1:5] + 1'b1;
  end

  logic                       be_act;
  logic                       be_held;
  logic                       patch_act;
  logic                       override;  // P2 override or full-FTQ drop
  logic                       pd_act;
  logic                       ov_act;
  logic                       ov_flush;
  // verilator lint_off UNUSEDSIGNAL
  cfe_ftq_rewrite_t           rewrite;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  cfe_ftq_entry_t             rw_new;
  // verilator lint_on UNUSEDSIGNAL
  logic             [VaW-1:0] fall_pc;
  ptr_t                       be_next;  // write and fetch pointer after a back-end redirect
  ptr_t                       goal_d;
  ptr_t                       goal_passed;  // goal from a report of an entry delivery has passed
  logic             [  N-1:0] named_mask;
  logic                       claim_after;
  logic                       deliver_ok;  // delivery the delivery point counts

  cfe_ftq_redirect #(
      .Cfg(Cfg)
  ) u_redirect (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .redirect_i     (redirect_i),
      .pd_redirect_i  (pd_redirect_i),
      .pd_keep_i      (pd_keep_i),
      .pd_straddler_i (pd_straddler_i),
      .uc_redirect_i  (uc_redirect_i),
      .patch_restart_i(patch_restart_i),
      .deliver_i      (deliver_i),
      .deliver_ok_i   (deliver_ok),
      .claim_offer_i  (claim_offer_i),
      .be_old_i       (be_old),
      .be_end_kept_i  (be_end_kept[IdxW'(redirect_i.ftq_idx)]),
      .be_next_i      (be_window_next[IdxW'(redirect_i.ftq_idx)]),
      .pd_old_i       (pd_old),
      .p2_done_i      (p2_done_q),
      .named_i        (named_mask),
      .count_i        ((FtqIdxW + 1)'(count)),
      .base_i         (FtqIdxW'(cptr_q.idx)),
      .full_i         (full),
      .flush_i        (flush_q.valid),
      .idle_i         (idle_q),
      .boot_i         (boot_q),
      .ov_flush_i     (ov_flush),
      .stall_i        (stall_i),
      .p1_valid_i     (p1_valid_i),
      .p2_valid_i     (p2_valid_i),
      .p2_override_i  (p2_override_i),
      .adv_o          (adv_o),
      .kill_o         (kill_o),
      .override_o     (override),
      .ov_enable_o    (ov_enable_o),
      .ov_drop_o      (ov_drop_o),
      .be_act_o       (be_act),
      .be_held_o      (be_held),
      .patch_act_o    (patch_act),
      .pd_act_o       (pd_act),
      .ov_act_o       (ov_act),
      .rewrite_o      (rewrite),
      .pd_idx_o       (pd_idx),
      .rewrite_entry_o(rw_new),
      .fall_pc_o      (fall_pc),
      .claim_after_o  (claim_after),
      .repair_o       (repair_o),
      .ckpt_rd_o      (ckpt_rd_o),
      .ckpt_rd_idx_o  (ckpt_rd_idx_o),
      .ckpt_top_i     (ckpt_top_i)
  );

  // A flush already under way drops decode as well, so it ends any keeping
  assign keep_act = pd_act && rewrite.keep && !flush_q.valid;
  assign keep_ret = keep_act && !rewrite.straddler && rewrite.cut_ret;
  assign keep_ret_pc = {pd_old.pc[VaW-1:5], rewrite.slot, 1'b0};

  // Pipeline writes
  logic p1_write;
  logic p2_write;
  logic fetch_take;
  logic fetch_bypass;

  assign p1_write = p1_valid_i && adv_o && !kill_o && !override;
  assign p2_write = p2_valid_i && adv_o && !kill_o;
  assign wptr_o   = FtqIdxW'(wptr_q.idx);

  // The override flushes the fetch side only if it took the overridden block.
  // Both outcomes of the fetch handshake are decided from flops and fetch_take
  // picks one last, because fetch_ready_i arrives late in the cycle.
  ptr_t fptr_next;
  logic ov_flush_stay;
  logic ov_flush_take;

  function automatic logic fetched_past(ptr_t fetch, logic [IdxW-1:0] idx, ptr_t base);
    return CntW'(age_of(fetch.idx, base)) > CntW'(age_of(idx, base)) ||
        (fetch.wrap != base.wrap && fetch.idx == base.idx);
  endfunction

  assign fptr_next = ptr_inc(fptr_q);
  assign ov_flush_stay = ov_act && fetched_past(fptr_q, IdxW'(p2_idx_i), cptr_q);
  assign ov_flush_take = ov_act && fetched_past(fptr_next, IdxW'(p2_idx_i), cptr_q);
  assign ov_flush = fetch_take ? ov_flush_take : ov_flush_stay;

  // RESTART
  // The boot address strap arrives late, so the redirect address is formed and
  // masked without it, and the strap joins it in the last gate before the port.
  // Both kept signals stop synthesis from folding the strap back into the
  // priority multiplexer.
  (* keep *) logic           restart_act;  // back-end redirect or pre-decode rewrite
  (* keep *) logic [VaW-1:0] redirect_masked;
  logic            [VaW-1:0] redirect_pc;

  always_comb begin
    restart_valid_o = 1'b0;
    redirect_pc     = rewrite.taken ? rewrite.target : fall_pc;
    if (be_act) begin
      restart_valid_o = (redirect_i.kind != RedirException);
      redirect_pc     = redirect_i.target;
      if (redirect_i.kind == RedirMispredict && !redirect_i.taken) begin
        redirect_pc = fall_pc;
      end
    end else if (pd_act) begin
      restart_valid_o = 1'b1;
    end else if (boot_q) begin
      restart_valid_o = 1'b1;
    end
  end

  assign restart_act     = be_act || pd_act;
  assign redirect_masked = redirect_pc & {VaW{restart_act}};
  assign restart_pc_o    = redirect_masked | (boot_addr_i & {VaW{!restart_act}});

  // Override that found the micro-BTB's taken conditional branch not taken
  // verilator lint_off UNUSEDSIGNAL
  cfe_ftq_entry_t p2_old;
  // verilator lint_on UNUSEDSIGNAL
  logic p2_exit_override;

  assign p2_old = entry_q[IdxW'(p2_idx_i)];
  assign p2_exit_override = p2_override_i && p2_old.taken && p2_old.taken_kind == BrCond &&
      (p2_blk_i.end_slot > p2_old.end_slot ||
       (p2_blk_i.end_slot == p2_old.end_slot && !p2_blk_i.taken));

  // ENTRY WRITES
  always_ff @(posedge clk_i) begin
    if (p1_write) begin
      entry_q[wptr_q.idx].pc            <= p1_blk_i.pc;
      entry_q[wptr_q.idx].end_slot      <= p1_blk_i.end_slot;
      entry_q[wptr_q.idx].taken         <= p1_blk_i.taken;
      entry_q[wptr_q.idx].taken_rvc     <= p1_blk_i.taken_rvc;
      entry_q[wptr_q.idx].taken_kind    <= p1_blk_i.taken_kind;
      entry_q[wptr_q.idx].cond_valid    <= p1_blk_i.cond_valid;
      entry_q[wptr_q.idx].cond_slot     <= p1_blk_i.cond_slot;
      entry_q[wptr_q.idx].corrected     <= 1'b0;
      entry_q[wptr_q.idx].mispredict    <= 1'b0;
      entry_q[wptr_q.idx].no_branch     <= 1'b0;
      entry_q[wptr_q.idx].exit_override <= 1'b0;
      target_q[wptr_q.idx]              <= p1_blk_i.target[VaW-1:1];
      pd_cond_q[wptr_q.idx]             <= '0;
      pd_cond_rvc_q[wptr_q.idx]         <= '0;
      pd_other_q[wptr_q.idx]            <= '0;
    end
    if (p2_write) begin
      entry_q[IdxW'(p2_idx_i)].end_slot      <= p2_blk_i.end_slot;
      entry_q[IdxW'(p2_idx_i)].taken         <= p2_blk_i.taken;
      entry_q[IdxW'(p2_idx_i)].taken_rvc     <= p2_blk_i.taken_rvc;
      entry_q[IdxW'(p2_idx_i)].taken_kind    <= p2_blk_i.taken_kind;
      entry_q[IdxW'(p2_idx_i)].cond_valid    <= p2_blk_i.cond_valid;
      entry_q[IdxW'(p2_idx_i)].cond_slot     <= p2_blk_i.cond_slot;
      entry_q[IdxW'(p2_idx_i)].exit_override <= p2_exit_override;
      entry_q[IdxW'(p2_idx_i)].exit_slot     <= p2_old.end_slot;
      target_q[IdxW'(p2_idx_i)]              <= p2_blk_i.target[VaW-1:1];
    end
    if (rewrite.valid) begin
      entry_q[IdxW'(rewrite.idx)].end_slot       <= rw_new.end_slot;
      entry_q[IdxW'(rewrite.idx)].taken          <= rw_new.taken;
      entry_q[IdxW'(rewrite.idx)].taken_rvc      <= rw_new.taken_rvc;
      entry_q[IdxW'(rewrite.idx)].taken_kind     <= rw_new.taken_kind;
      entry_q[IdxW'(rewrite.idx)].cond_valid     <= rw_new.cond_valid;
      entry_q[IdxW'(rewrite.idx)].cond_slot      <= rw_new.cond_slot;
      entry_q[IdxW'(rewrite.idx)].corrected      <= rw_new.corrected;
      entry_q[IdxW'(rewrite.idx)].mispredict     <= rw_new.mispredict;
      entry_q[IdxW'(rewrite.idx)].no_branch      <= rw_new.no_branch;
      entry_q[IdxW'(rewrite.idx)].no_branch_slot <= rw_new.no_branch_slot;
    end
    // A rewrite that leaves the entry not taken keeps the target of its P2 write,
    // the return stack top unless P2 predicted a taken jump other than a return.
    // A missed return handed on from the refetched head takes it as its target.
    if (rewrite.valid && rw_new.taken) begin
      target_q[IdxW'(rewrite.idx)] <= rewrite.target[VaW-1:1];
    end
    if (slot_wb_i.valid && slot_wb_i.ftq_idx < FtqIdxW'(N)) begin
      pd_cond_q[IdxW'(slot_wb_i.ftq_idx)]  <= pd_cond_q[IdxW'(slot_wb_i.ftq_idx)] |
                                              slot_wb_i.cond_mask;
      pd_cond_rvc_q[IdxW'(slot_wb_i.ftq_idx)] <= pd_cond_rvc_q[IdxW'(slot_wb_i.ftq_idx)] |
                                                 slot_wb_i.cond_rvc;
      pd_other_q[IdxW'(slot_wb_i.ftq_idx)] <= pd_other_q[IdxW'(slot_wb_i.ftq_idx)] |
                                              slot_wb_i.other_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_done_q <= '0;
    end else begin
      if (p1_write) begin
        p2_done_q[wptr_q.idx] <= 1'b0;
      end
      if (p2_write) begin
        p2_done_q[IdxW'(p2_idx_i)] <= 1'b1;
      end
      if (rewrite.valid) begin
        p2_done_q[IdxW'(rewrite.idx)] <= 1'b1;
      end
    end
  end

  assign p2_done_o = p2_done_q & valid_mask;

  // DELIVERY POINT
  // The wrap bit tells a fresh point on the write pointer of a full FTQ from
  // one on the oldest entry.
  logic [IdxW-1:0] dp_idx_q;
  logic            dp_wrap_q;
  logic [     5:0] dp_end_q;
  logic            dp_fresh_q;  // nothing delivered from dp_idx_q yet
  ptr_t            dp_ptr;
  logic [CntW-1:0] dp_age;
  logic            claim_q;
  logic            claim_flush;  // flush that keeps the claimed routine

  // The queue writes only the claimed routine in a flush, and only in one that
  // keeps it, so that delivery counts. Any other delivery in a flush is stale.
  // The redirect unit and the first block count deliveries by this rule too.
  assign claim_flush = claim_q && flush_q.valid && !keep_q &&
      (flush_q.src inside {FlushPredecode, FlushOverride});
  assign deliver_ok = deliver_i.valid && (!(flush_q.valid && !keep_q) || claim_flush);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_idx_q   <= '0;
      dp_wrap_q  <= 1'b0;
      dp_end_q   <= '0;
      dp_fresh_q <= 1'b1;
    end else if (be_act) begin
      dp_idx_q   <= be_next.idx;
      dp_wrap_q  <= be_next.wrap;
      dp_end_q   <= '0;
      dp_fresh_q <= 1'b1;
    end else if (deliver_ok) begin
      dp_idx_q   <= IdxW'(deliver_i.ftq_idx);
      dp_wrap_q  <= ptr_of(IdxW'(deliver_i.ftq_idx), cptr_q).wrap;
      dp_end_q   <= deliver_i.end_byte;
      dp_fresh_q <= 1'b0;
    end
  end

  assign dp_ptr = '{wrap: dp_wrap_q, idx: dp_idx_q};
  assign dp_age = ptr_age(dp_ptr, cptr_q);

  // Entries older than the delivery point are complete and can be reported.
  // A back-end redirect can also name the entry of the delivery point and the
  // one after it, whose instruction may be partly written.
  logic [   N-1:0] passed_mask;
  logic [CntW-1:0] named_limit;

  assign named_limit = dp_fresh_q ? dp_age : dp_age + 1'b1;

  for (genvar i = 0; i < N; i++) begin : g_passed
    assign passed_mask[i] = valid_mask[i] && (CntW'(age_of(IdxW'(i), cptr_q)) < dp_age);
    assign named_mask[i]  = valid_mask[i] && (CntW'(age_of(IdxW'(i), cptr_q)) <= named_limit);
  end

  // CLAIMED ROUTINE
  // The queue offers the routine that it waits for. The claim is taken only when
  // no redirect older than the routine can still act, and it falls with the next
  // delivery, which is the routine's last write or its show. An override before
  // the first delivery after a redirect refuses it too, because its flush may
  // send the first block again from the delivery point.
  logic [IdxW-1:0] claim_idx_q;
  logic            claim_wrap_q;
  logic [     5:0] claim_end_q;
  logic            claim_entry;  // offered entry is held and has passed P2
  logic            claim_take;

  assign claim_entry = in_queue(
      claim_offer_i.ftq_idx, count, cptr_q
  ) && p2_done_q[IdxW'(claim_offer_i.ftq_idx)];
  assign claim_take = claim_offer_i.valid && !claim_q && !flush_q.valid && !be_act
      && !patch_restart_i && !(ov_act && dp_fresh_q) && !deliver_i.valid && claim_entry
      && claim_after;

  // The claim's fields follow every offer while no claim is held, and are read
  // only under claim_q, so the late delivery and redirect inputs reach only the
  // one flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q      <= 1'b0;
      claim_idx_q  <= '0;
      claim_wrap_q <= 1'b0;
      claim_end_q  <= '0;
    end else begin
      if (be_act || patch_act || deliver_i.valid) begin
        claim_q <= 1'b0;
      end else if (claim_take) begin
        claim_q <= 1'b1;
      end
      if (claim_offer_i.valid && !claim_q) begin
        claim_idx_q  <= IdxW'(claim_offer_i.ftq_idx);
        claim_wrap_q <= ptr_of(IdxW'(claim_offer_i.ftq_idx), cptr_q).wrap;
        claim_end_q  <= claim_offer_i.end_byte;
      end
    end
  end

  assign claim_o = claim_q;

  // REWIND
  // A flush presents again from the delivery point, or from the claim in a flush
  // that keeps the claimed routine: inside its entry at the end of the
  // instruction, else from the next entry, less the carried halfword of a
  // straddler when that entry is sequential.
  // verilator lint_off UNUSEDSIGNAL
  cfe_ftq_entry_t            dp_entry;  // entry of the rewind point
  // verilator lint_on UNUSEDSIGNAL
  logic           [IdxW-1:0] rw_idx;
  logic                      rw_fresh;
  logic           [     5:0] rw_end;
  ptr_t                      rw_ptr;
  logic                      rw_inside;
  logic                      rw_valid;
  ptr_t                      rewind_ptr;
  logic                      rewind_start_valid;
  logic                      rewind_start_cond;
  logic           [ VaW-1:0] rewind_start_pc;

  assign rw_idx    = claim_flush ? claim_idx_q : dp_idx_q;
  assign rw_fresh  = dp_fresh_q && !claim_flush;
  assign rw_end    = claim_flush ? claim_end_q : dp_end_q;
  assign rw_ptr    = claim_flush ? '{wrap: claim_wrap_q, idx: claim_idx_q} : dp_ptr;
  assign dp_entry  = entry_q[rw_idx];
  assign rw_valid  = ptr_age(rw_ptr, cptr_q) < count;
  assign rw_inside = (rw_end <= {1'b0, dp_entry.end_slot, 1'b0});

  always_comb begin
    rewind_ptr         = rw_ptr;
    rewind_start_valid = 1'b0;
    rewind_start_cond  = 1'b0;
    rewind_start_pc    = {dp_entry.pc[VaW-1:5], rw_end[4:0]};
    if (rw_fresh) begin
      rewind_ptr = (rw_valid || rw_ptr == wptr_q) ? rw_ptr : wptr_q;
    end else if (!rw_valid) begin
      rewind_ptr = cptr_q;
    end else if (rw_inside) begin
      rewind_start_valid = 1'b1;
    end else begin
      rewind_ptr = ptr_inc(rw_ptr);
      if (rw_end > 6'(WinBytes)) begin
        rewind_start_valid = 1'b1;
        rewind_start_cond  = 1'b1;
        rewind_start_pc    = {dp_entry.pc[VaW-1:5] + 1'b1, 5'd2};
      end
    end
  end

  // FIRST BLOCK AFTER A REDIRECT
  // The restart address is given to the fetch side a cycle ahead of its block, so
  // that the micro-op cache reads the tags while the block is still in P1. Every
  // later block is held until its P2 has written it, as long as nothing has been
  // delivered since the redirect, because an override of it would otherwise flush
  // the first block as well.
  logic                       first_q;
  logic             [VaW-1:0] first_pc_take_q;
  logic             [VaW-1:0] first_pc_stay_q;
  logic                       first_took_q;  // fetch took a block in the restart cycle
  logic                       lead_q;  // the next block taken is the first after a redirect
  logic                       second_q;  // the next block taken is the second
  logic                       waiting_q;  // nothing delivered since the redirect
  logic                       first_p2_q;  // fetch took the first block, its P2 is still to finish
  logic                       first_p2_d;
  logic                       refetch;  // override flush that sends the first block again
  logic                       refetch_fast;  // ... in the flush cycle itself
  logic                       refetch_q;
  logic                       refetch_fast_q;
  logic                       from_copy_q;  // first block comes from first_copy_q, not P1
  logic                       keep_ret_q;
  cfe_fetch_block_t           first_copy_q;

  // An override of the first block before delivery rewinds to its entry. Its
  // start is known then, so the tags are read early again as after the redirect.
  logic                       refetch_base;  // every term of refetch but the override flush
  logic                       ov_first;  // an override flush would have the top priority
  logic             [VaW-1:0] first_pc_other;  // restart or kept return
  logic             [VaW-1:0] first_pc_take;
  logic             [VaW-1:0] first_pc_stay;

  assign refetch_base = waiting_q && dp_fresh_q && !deliver_ok && !claim_q;
  assign refetch = flush_d.valid && (flush_d.src == FlushOverride) && refetch_base;

  // The restart address takes both outcomes of the fetch handshake, because
  // fetch_ready_i arrives late
  assign ov_first = !be_act && !patch_act && !pd_act && !boot_q && refetch_base;
  assign first_pc_other = keep_ret ? keep_ret_pc : restart_pc_o;
  assign first_pc_take = (ov_first && ov_flush_take) ? dp_entry.pc : first_pc_other;
  assign first_pc_stay = (ov_first && ov_flush_stay) ? dp_entry.pc : first_pc_other;

  // From the take of the first block until its P2 finishes, the micro-op cache reads
  // the block's tags and the copy follows the P2 block, so both are those of the P2
  // cycle however long P2 is held. They serve only an override flush straight after
  // that P2 with no flush since the take. Any other override reads the tags in its
  // flush cycle and sends the block a cycle later.
  assign refetch_fast = refetch && first_p2_q;

  // The first block leaves from P1, so the next P2 to finish is its own
  assign first_p2_d = !flush_d.valid
      && ((first_p2_q && !p2_write) || (lead_q && fetch_take && fetch_bypass));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q         <= 1'b0;
      first_pc_take_q <= '0;
      first_pc_stay_q <= '0;
      first_took_q    <= 1'b0;
      first_p2_q      <= 1'b0;
      refetch_q       <= 1'b0;
      refetch_fast_q  <= 1'b0;
      from_copy_q     <= 1'b0;
      keep_ret_q      <= 1'b0;
      first_copy_q    <= '0;
      lead_q          <= 1'b0;
      second_q        <= 1'b0;
      waiting_q       <= 1'b0;
    end else begin
      first_q         <= (be_act && restart_valid_o) || (refetch && !refetch_fast) || keep_ret;
      first_pc_take_q <= first_pc_take;
      first_pc_stay_q <= first_pc_stay;
      first_took_q    <= fetch_take;
      first_p2_q      <= first_p2_d;
      refetch_q       <= refetch && !refetch_fast;
      refetch_fast_q  <= refetch_fast;
      keep_ret_q      <= keep_ret;

      // Entry of the refetched block, read in the flush cycle, the rewritten entry of
      // a kept return, or the P2 block
      if (keep_ret) begin
        first_copy_q.ftq_idx    <= FtqIdxW'(rewrite.idx);
        first_copy_q.pc         <= keep_ret_pc;
        first_copy_q.end_slot   <= rw_new.end_slot;
        first_copy_q.taken      <= rw_new.taken;
        first_copy_q.taken_rvc  <= rw_new.taken_rvc;
        first_copy_q.taken_kind <= rw_new.taken_kind;
        first_copy_q.target     <= {rewrite.target[VaW-1:1], 1'b0};
      end else if (refetch_q) begin
        first_copy_q.ftq_idx    <= FtqIdxW'(dp_idx_q);
        first_copy_q.pc         <= dp_entry.pc;
        first_copy_q.end_slot   <= dp_entry.end_slot;
        first_copy_q.taken      <= dp_entry.taken;
        first_copy_q.taken_rvc  <= dp_entry.taken_rvc;
        first_copy_q.taken_kind <= dp_entry.taken_kind;
        first_copy_q.target     <= {target_q[dp_idx_q], 1'b0};
      end else if (first_p2_q) begin
        first_copy_q.ftq_idx    <= p2_idx_i;
        first_copy_q.pc         <= p2_old.pc;
        first_copy_q.end_slot   <= p2_blk_i.end_slot;
        first_copy_q.taken      <= p2_blk_i.taken;
        first_copy_q.taken_rvc  <= p2_blk_i.taken_rvc;
        first_copy_q.taken_kind <= p2_blk_i.taken_kind;
        first_copy_q.target     <= p2_blk_i.target;
      end
      if (first_q) begin
        from_copy_q <= refetch_q || keep_ret_q;
      end

      if (be_act) begin
        waiting_q <= restart_valid_o;
      end else if (deliver_ok) begin
        waiting_q <= 1'b0;
      end

      if (be_act) begin
        lead_q   <= restart_valid_o;
        second_q <= 1'b0;
      end else if (flush_q.valid && (flush_q.src != FlushBackend)) begin
        lead_q   <= 1'b0;
        second_q <= 1'b0;
      end else if (fetch_take) begin
        lead_q   <= 1'b0;
        second_q <= lead_q;
      end
    end
  end

  assign first_valid_o = first_q;
  assign refetch_o     = refetch_fast_q;
  assign first_p2_o    = first_p2_q;

  // The first block comes from P1 or a copy alone, so the micro-op cache's compare
  // in its arrival cycle does not wait for the entry read
  always_comb begin
    first_blk_o            = '0;
    first_blk_o.ftq_idx    = FtqIdxW'(fptr_q.idx);
    first_blk_o.pc         = p1_blk_i.pc;
    first_blk_o.end_slot   = p1_blk_i.end_slot;
    first_blk_o.taken      = p1_blk_i.taken;
    first_blk_o.taken_rvc  = p1_blk_i.taken_rvc;
    first_blk_o.taken_kind = p1_blk_i.taken_kind;
    first_blk_o.target     = p1_blk_i.target;
    if (from_copy_q || refetch_fast_q) begin
      first_blk_o = first_copy_q;
    end
  end

  // fetch_ready_i arrives too late to steer the 48 address bits, so both
  // addresses are registered and the handshake picks one after the flops
  assign first_pc_o = first_took_q ? first_pc_take_q : first_pc_stay_q;

  // FETCH PRESENTATION
  logic                     fstart_valid_q;
  logic                     fstart_cond_q;
  logic           [VaW-1:0] fstart_pc_q;
  logic                     fetch_idle;
  // verilator lint_off UNUSEDSIGNAL
  cfe_ftq_entry_t           fetch_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic           [VaW-1:0] fetch_target;
  logic           [VaW-1:0] fetch_pc;

  assign fetch_bypass = (fptr_q == wptr_q);
  assign fetch_idle   = idle_q || boot_q || flush_q.valid;

  always_comb begin
    fetch_entry  = entry_q[fptr_q.idx];
    fetch_target = {target_q[fptr_q.idx], 1'b0};
    if (fetch_bypass) begin
      fetch_entry.pc         = p1_blk_i.pc;
      fetch_entry.end_slot   = p1_blk_i.end_slot;
      fetch_entry.taken      = p1_blk_i.taken;
      fetch_entry.taken_rvc  = p1_blk_i.taken_rvc;
      fetch_entry.taken_kind = p1_blk_i.taken_kind;
      fetch_target           = p1_blk_i.target;
    end
    fetch_pc = fetch_entry.pc;
    if (fstart_valid_q && (!fstart_cond_q || fetch_entry.pc == {fstart_pc_q[VaW-1:5], 5'd0})) begin
      fetch_pc = fstart_pc_q;
    end
  end

  assign fetch_valid_o = !fetch_idle && (!fetch_bypass || (p1_valid_i && adv_o && !full))
      && !((second_q || (waiting_q && !lead_q)) && (fetch_bypass || !p2_done_q[fptr_q.idx]));
  assign fetch_take = fetch_valid_o && fetch_ready_i;

  always_comb begin
    fetch_blk_o            = '0;
    fetch_blk_o.ftq_idx    = FtqIdxW'(fptr_q.idx);
    fetch_blk_o.pc         = fetch_pc;
    fetch_blk_o.end_slot   = fetch_entry.end_slot;
    fetch_blk_o.taken      = fetch_entry.taken;
    fetch_blk_o.taken_rvc  = fetch_entry.taken_rvc;
    fetch_blk_o.taken_kind = fetch_entry.taken_kind;
    fetch_blk_o.target     = fetch_target;
  end

  // POINTERS
  ptr_t rewrite_next;

  assign rewrite_next = ptr_inc(ptr_of(IdxW'(rewrite.idx), cptr_q));

  // A redirect on no held block drops every entry not yet committed
  assign be_next = be_held ? rewrite_next : goal_passed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q         <= '0;
      fptr_q         <= '0;
      idle_q         <= 1'b0;
      fstart_valid_q <= 1'b0;
      fstart_cond_q  <= 1'b0;
      fstart_pc_q    <= '0;
    end else begin
      // Write pointer
      if (be_act) begin
        wptr_q <= be_next;
      end else if (rewrite.valid) begin
        wptr_q <= rewrite_next;
      end else if (ov_act) begin
        wptr_q <= ptr_inc(ptr_of(IdxW'(p2_idx_i), cptr_q));
      end else if (p1_write) begin
        wptr_q <= ptr_inc(wptr_q);
      end

      // Fetch pointer
      if (be_act) begin
        fptr_q         <= be_next;
        fstart_valid_q <= 1'b0;
      end else if (keep_act && rewrite.straddler) begin
        // Only the straddler of the entry before is kept. Its carried halfword is
        // skipped here, because pre-decode drops the carried end in the flush.
        fptr_q         <= ptr_of(IdxW'(rewrite.idx), cptr_q);
        fstart_valid_q <= 1'b1;
        fstart_cond_q  <= 1'b1;
        fstart_pc_q    <= {pd_old.pc[VaW-1:5], 5'd2};
      end else if (keep_ret) begin
        fptr_q         <= ptr_of(IdxW'(rewrite.idx), cptr_q);
        fstart_valid_q <= 1'b1;
        fstart_cond_q  <= 1'b0;
        fstart_pc_q    <= keep_ret_pc;
      end else if (keep_act) begin
        fptr_q         <= rewrite_next;
        fstart_valid_q <= 1'b0;
      end else if (flush_q.valid && !keep_q && refetch_fast_q) begin
        // The micro-op cache takes the refetched block in the flush cycle
        fptr_q         <= ptr_inc(rewind_ptr);
        fstart_valid_q <= 1'b0;
      end else if (flush_q.valid && !keep_q) begin
        fptr_q         <= rewind_ptr;
        fstart_valid_q <= rewind_start_valid;
        fstart_cond_q  <= rewind_start_cond;
        fstart_pc_q    <= rewind_start_pc;
      end else if (fetch_take) begin
        fptr_q         <= fptr_next;
        fstart_valid_q <= 1'b0;
      end

      // Idle after an exception until another redirect
      if (be_act) begin
        idle_q <= (redirect_i.kind == RedirException);
      end
    end
  end

  // FLUSH
  always_comb begin
    flush_d = '0;
    if (be_act) begin
      flush_d = '{valid: 1'b1, src: FlushBackend};
    end else if (patch_act) begin
      flush_d = '{valid: 1'b1, src: FlushPatch};
    end else if (pd_act) begin
      flush_d = '{valid: 1'b1, src: FlushPredecode};
    end else if (ov_flush && !boot_q) begin
      flush_d = '{valid: 1'b1, src: FlushOverride};
    end
  end

  // A pre-decode flush that keeps stops at the fetch side's front, because decode
  // and everything after it hold only the block's instructions up to the slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q     <= '0;
      keep_q      <= 1'b0;
      keep_idx_q  <= '0;
      keep_slot_q <= '0;
    end else begin
      flush_q     <= flush_d;
      keep_q      <= keep_act;
      keep_idx_q  <= FtqIdxW'(rewrite.idx);
      keep_slot_q <= rewrite.cut_ret ? rewrite.slot - 1'b1 : rewrite.slot;
      if (rewrite.straddler) begin
        keep_idx_q  <= (rewrite.idx == '0) ? FtqIdxW'(N - 1) : FtqIdxW'(rewrite.idx - 1'b1);
        keep_slot_q <= SlotW'(WinSlots - 1);
      end
    end
  end

  assign flush_keep_o = keep_q;
  assign keep_idx_o   = keep_idx_q;
  assign keep_slot_o  = keep_slot_q;

  // COMMIT AND TRAINING
  // An entry is freed in the cycle after its metadata read, once its
  // training request has gone out.
  logic            train_q;
  logic [IdxW-1:0] train_idx_q;
  logic            train_go;

  // A report counts only for an entry that delivery has passed, or for the
  // entry of a back-end redirect in the same cycle. Any other report repeats
  // the last one, whose freed index may already name a younger entry.
  logic            commit_held;
  logic            commit_passed;
  logic            commit_own;
  ptr_t            commit_goal;

  assign commit_held   = commit_i.valid && in_queue(commit_i.ftq_idx, count, cptr_q);
  assign commit_passed = commit_held && passed_mask[IdxW'(commit_i.ftq_idx)];
  assign commit_own    = commit_held && be_held && (commit_i.ftq_idx == redirect_i.ftq_idx);
  assign commit_goal   = ptr_inc(ptr_of(IdxW'(commit_i.ftq_idx), cptr_q));
  assign goal_passed   = commit_passed ? commit_goal : goal_q;
  assign goal_d        = commit_own ? commit_goal : goal_passed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      goal_q <= '0;
    end else begin
      goal_q <= goal_d;
    end
  end

  // A hold gives way while P1 waits for a full FTQ, whose entries training frees
  assign train_go = (tptr_q != goal_q) && (!train_hold_i || (full && p1_valid_i && !p2_valid_i));
  assign train_rd_o = train_go;
  assign train_rd_idx_o = FtqIdxW'(tptr_q.idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tptr_q      <= '0;
      cptr_q      <= '0;
      train_q     <= 1'b0;
      train_idx_q <= '0;
    end else begin
      train_q <= train_go;
      if (train_go) begin
        tptr_q      <= ptr_inc(tptr_q);
        train_idx_q <= tptr_q.idx;
      end
      if (train_q) begin
        cptr_q <= ptr_inc(cptr_q);
      end
    end
  end

  always_comb begin
    cfe_ftq_entry_t ent;
    ent                    = entry_q[train_idx_q];
    train_o                = '0;
    train_o.valid          = train_q && !sweep_q;
    train_o.ftq_idx        = FtqIdxW'(train_idx_q);
    train_o.blk.pc         = ent.pc;
    train_o.blk.end_slot   = ent.end_slot;
    train_o.blk.taken      = ent.taken;
    train_o.blk.taken_rvc  = ent.taken_rvc;
    train_o.blk.taken_kind = ent.taken_kind;
    train_o.blk.target     = {target_q[train_idx_q], 1'b0};
    train_o.blk.cond_valid = ent.cond_valid;
    train_o.blk.cond_slot  = ent.cond_slot;
    train_o.corrected      = ent.corrected;
    train_o.mispredict     = ent.mispredict;
    train_o.no_branch      = ent.no_branch;
    train_o.no_branch_slot = ent.no_branch_slot;
    train_o.exit_override  = ent.exit_override;
    train_o.exit_slot      = ent.exit_slot;
    train_o.pd_cond_mask   = pd_cond_q[train_idx_q];
    train_o.pd_cond_rvc    = pd_cond_rvc_q[train_idx_q];
    train_o.pd_other_mask  = pd_other_q[train_idx_q];
  end

  // EVENTS
  always_comb begin
    events_o               = '0;
    events_o.overrides     = override && ov_act;
    events_o.ftq_full      = full;
    events_o.pd_redirect   = pd_act;
    events_o.be_mispredict = be_act && (redirect_i.kind == RedirMispredict);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_train_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_hold_i && !(full && p1_valid_i && !p2_valid_i) |-> !train_rd_o);
  // Pointer order: commit, train and fetch stay within the written entries
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= CntW'(N));
  a_fetch_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) CntW'(age_of(
      fptr_q.idx, cptr_q
  )) <= count || flush_q.valid);
  a_train_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) CntW'(age_of(
      tptr_q.idx, cptr_q
  )) <= count);
  // A block is reported only once a younger one has been delivered or a redirect
  // has named it. Delivery can pause inside a block (a cut missed return, a patch
  // restart) and go on under the same index, so an earlier report would free the
  // entry under the refetch. The FTQ ignores such a report, which the rule allows
  // only as a repeat of the last one.
  logic [IdxW-1:0] last_reported;

  assign last_reported = (goal_q.idx == '0) ? IdxW'(N - 1) : goal_q.idx - 1'b1;

  a_commit_behind_delivery :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_held && !commit_passed && !commit_own |-> IdxW'(commit_i.ftq_idx) == last_reported);
  a_commit_not_past_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_held && be_held |-> age_of(
      IdxW'(commit_i.ftq_idx), cptr_q
  ) <= age_of(
      IdxW'(redirect_i.ftq_idx), cptr_q
  ));
  // Only a full FTQ drops a P1 block outside an override
  a_drop_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      override && !ov_act |-> full && p1_valid_i && p2_valid_i);
  a_no_write_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_write |-> !full);
  a_p2_done_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (p2_done_o & ~valid_mask) == '0);
  a_p2_in_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_write |-> in_queue(
      p2_idx_i, count, cptr_q
  ));
  // An offered block changes only when an override rewrites it before fetch takes it
  a_fetch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_valid_o && !fetch_ready_i && !ov_act |=>
      flush_q.valid || (fetch_valid_o && $stable(
      fetch_blk_o
  )));
  a_keep_idx_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_keep_o |-> keep_idx_o < FtqIdxW'(N));
  a_first_bypass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_q ##1 fetch_valid_o |-> fetch_blk_o == first_blk_o);
  // The block refetched in the flush cycle is the entry that the flush rewinds to,
  // as its P2 wrote it
  a_refetch_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refetch_o |-> flush_q.valid && (flush_q.src == FlushOverride) && !keep_q
      && (IdxW'(first_copy_q.ftq_idx) == rewind_ptr.idx) && (first_copy_q.pc == dp_entry.pc)
      && (first_copy_q.end_slot == dp_entry.end_slot) && (first_copy_q.taken == dp_entry.taken)
      && (first_copy_q.taken_rvc == dp_entry.taken_rvc)
      && (first_copy_q.taken_kind == dp_entry.taken_kind)
      && (!first_copy_q.taken || (first_copy_q.target[VaW-1:1] == target_q[dp_idx_q])));
  // Only an override in the P2 cycle that ends the first block's P2 flag refetches fast
  a_refetch_after_p2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refetch_o |-> $past(first_p2_q));
  // The first block is first offered from P1, so only a refused offer leaves it in an
  // entry, and its P2 flag then stays low. While the flag is high, P2 holds the block
  // and nothing has flushed since the take.
  logic            lead_refused_q;
  logic [IdxW-1:0] lead_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_refused_q <= 1'b0;
      lead_idx_q     <= '0;
    end else begin
      lead_refused_q <= lead_q && !be_act && !flush_q.valid
          && (lead_refused_q || (fetch_valid_o && !fetch_ready_i));
      if (lead_q && fetch_take) begin
        lead_idx_q <= fptr_q.idx;
      end
    end
  end

  a_first_offer_from_p1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lead_q && fetch_valid_o && !lead_refused_q |-> fetch_bypass);
  // The split restart address is the one the flush decision picks
  a_first_pc_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fetch_take ? first_pc_take : first_pc_stay)
      == (refetch ? dp_entry.pc : keep_ret ? keep_ret_pc : restart_pc_o));
  a_first_p2_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_p2_q |-> !flush_q.valid && p2_valid_i && (IdxW'(p2_idx_i) == lead_idx_q)
      && !p2_done_q[lead_idx_q]);
  // A claim names an instruction that its entry holds, at or after the delivery
  // point, and falls on a back-end redirect and a patch restart
  a_claim_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_q |-> in_queue(
      FtqIdxW'(claim_idx_q), count, cptr_q
  ) && p2_done_q[claim_idx_q] && claim_end_q <= {1'b0, entry_q[claim_idx_q].end_slot, 1'b0} + 6'd4);
  a_claim_after_delivery :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_q && !dp_fresh_q |-> ptr_age(
      '{wrap: claim_wrap_q, idx: claim_idx_q}, cptr_q
  ) > dp_age || (claim_idx_q == dp_idx_q && claim_end_q > dp_end_q));
  // Every lane before the claimed instruction is written, so a pre-decode or
  // micro-op cache redirect that comes later names an instruction after it
  function automatic logic after_claim(logic [IdxW-1:0] idx, logic [SlotW-1:0] slot);
    return CntW'(age_of(idx, cptr_q)) > CntW'(age_of(claim_idx_q, cptr_q)) ||
        (idx == claim_idx_q && {1'b0, slot, 1'b0} >= claim_end_q);
  endfunction

  a_claim_no_older_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_q && !flush_q.valid |->
      (!pd_redirect_i.valid || !in_queue(
      pd_redirect_i.ftq_idx, count, cptr_q
  ) || after_claim(
      IdxW'(pd_redirect_i.ftq_idx), pd_redirect_i.slot
  )) && (!uc_redirect_i.valid || !in_queue(
      uc_redirect_i.ftq_idx, count, cptr_q
  ) || after_claim(
      IdxW'(uc_redirect_i.ftq_idx), uc_redirect_i.slot
  )));
  a_claim_falls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) be_act || patch_act |=> !claim_q);
  a_claim_no_refetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_flush |-> !refetch_q);
  // A claimed taken end rewinds to the next entry's own start
  a_claim_taken_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_flush && dp_entry.taken && !rw_inside |-> rewind_ptr == ptr_inc(
      rw_ptr
  ) && (!rewind_start_valid || rewind_start_cond));
  // The block after a back-end redirect is offered two cycles later
  a_redirect_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_act && redirect_i.kind != RedirException ##1 !be_act && !patch_act && !stall_i
      ##1 !be_act && adv_o |-> fetch_valid_o && fetch_blk_o.pc == $past(
      restart_pc_o, 2
  ));
  // The redirect unit counts a delivery by the same rule as the delivery point
  a_delivered_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dp_fresh_q |-> u_redirect.delivered_q);
`endif

endmodule
