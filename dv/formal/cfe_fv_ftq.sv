// Proof harness for the FTQ at the small configuration.
module cfe_fv_ftq
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [VaW-1:0]   boot_addr_i,
    input cfe_redirect_t    redirect_i,
    input cfe_commit_t      commit_i,
    input cfe_pd_redirect_t pd_redirect_i,
    input cfe_pd_redirect_t uc_redirect_i,
    input cfe_slot_wb_t     slot_wb_i,
    input logic             patch_restart_i,
    input cfe_deliver_t     deliver_i,
    input cfe_deliver_t     claim_offer_i,
    input logic             fetch_ready_i,
    input logic             stall_i,
    input logic             train_hold_i,
    input logic             p1_valid_i,
    input cfe_pred_blk_t    p1_blk_i,
    input logic             p2_valid_i,
    input cfe_pred_blk_t    p2_blk_i,
    input logic             p2_override_i,
    input logic [VaW-1:0]   ckpt_top_i
);

  localparam cfe_cfg_t Cfg = CfeSmallCfg;

  logic                         fetch_valid;
  cfe_fetch_block_t             fetch_blk;
  cfe_flush_t                   flush;
  logic [Cfg.ftq_entries-1:0]   p2_done;
  cfe_pred_events_t             events;
  logic                         adv;
  logic                         kill;
  logic                         restart_valid;
  logic [VaW-1:0]               restart_pc;
  logic                         override;
  logic                         ov_enable;
  logic                         ov_drop;

  assign override = (p2_override_i && ov_enable) || ov_drop;
  logic [FtqIdxW-1:0]           wptr;
  logic                         sweep;
  logic [$clog2(Cfg.sweep_cycles)-1:0] sweep_addr;
  cfe_repair_t                  repair;
  logic                         ckpt_rd;
  logic [FtqIdxW-1:0]           ckpt_rd_idx;
  logic                         train_rd;
  logic [FtqIdxW-1:0]           train_rd_idx;
  cfe_train_t                   train;
  logic [FtqIdxW-1:0]           p2_idx;
  logic                         refetch;

  cfe_ftq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .boot_addr_i    (boot_addr_i),
      .redirect_i     (redirect_i),
      .commit_i       (commit_i),
      .pd_redirect_i  (pd_redirect_i),
      .uc_redirect_i  (uc_redirect_i),
      .slot_wb_i      (slot_wb_i),
      .patch_restart_i(patch_restart_i),
      .deliver_i      (deliver_i),
      .claim_offer_i  (claim_offer_i),
      .claim_o        (),
      .fetch_valid_o  (fetch_valid),
      .fetch_blk_o    (fetch_blk),
      .fetch_ready_i  (fetch_ready_i),
      .pd_keep_i      (1'b0),
      .pd_straddler_i (1'b0),
      .flush_keep_o   (),
      .keep_idx_o     (),
      .keep_slot_o    (),
      .first_valid_o  (),
      .first_blk_o    (),
      .first_pc_o     (),
      .refetch_o      (refetch),
      .first_p2_o     (),
      .flush_o        (flush),
      .p2_done_o      (p2_done),
      .events_o       (events),
      .adv_o          (adv),
      .kill_o         (kill),
      .restart_valid_o(restart_valid),
      .restart_pc_o   (restart_pc),
      .ov_enable_o    (ov_enable),
      .ov_drop_o      (ov_drop),
      .wptr_o         (wptr),
      .sweep_o        (sweep),
      .sweep_addr_o   (sweep_addr),
      .stall_i        (stall_i),
      .train_hold_i   (train_hold_i),
      .p1_valid_i     (p1_valid_i),
      .p1_blk_i       (p1_blk_i),
      .p2_valid_i     (p2_valid_i),
      .p2_idx_i       (p2_idx),
      .p2_blk_i       (p2_blk_i),
      .p2_override_i  (p2_override_i),
      .repair_o       (repair),
      .ckpt_rd_o      (ckpt_rd),
      .ckpt_rd_idx_o  (ckpt_rd_idx),
      .ckpt_top_i     (ckpt_top_i),
      .train_rd_o     (train_rd),
      .train_rd_idx_o (train_rd_idx),
      .train_o        (train)
  );

  // PREDICTION PIPELINE
  // P2 holds the block that P1 wrote until the pipeline advances, unless that block
  // was killed or overridden.
  logic                p1_wrote_q;
  logic [FtqIdxW-1:0]  p1_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_wrote_q <= 1'b0;
      p1_idx_q   <= '0;
    end else if (kill || override) begin
      p1_wrote_q <= 1'b0;
    end else if (adv) begin
      p1_wrote_q <= p1_valid_i;
      p1_idx_q   <= wptr;
    end
  end

  assign p2_idx = p1_idx_q;

  // ENVIRONMENT
  // Commits move forward, and no redirect names a block older than the last commit, and neither delivery nor pre-decode names a committed one. Only fetched blocks are delivered, a block commits once delivery has moved to a
  // younger block, and pre-decode
  // redirects only blocks that are not yet delivered past. A commit never meets a
  // pending pre-decode redirect, because that redirect puts the delivered blocks after
  // it on the wrong path, and a back-end redirect likewise ends the committed blocks
  // at its own. The harness reads the FTQ's own pointers for this.
  localparam int unsigned IdxW = $clog2(Cfg.ftq_entries);

  function automatic logic [IdxW:0] age(logic [FtqIdxW-1:0] idx);
    return {1'b0, IdxW'(idx) - u_dut.cptr_q.idx};
  endfunction

  logic [IdxW:0] fetched;
  logic [IdxW:0] delivered;
  logic [IdxW:0] committed;

  assign fetched   = age(FtqIdxW'(u_dut.fptr_q.idx)) + ((u_dut.fptr_q.wrap != u_dut.cptr_q.wrap
      && u_dut.fptr_q.idx == u_dut.cptr_q.idx) ? (IdxW + 1)'(Cfg.ftq_entries) : '0);
  assign committed = age(FtqIdxW'(u_dut.goal_q.idx)) + ((u_dut.goal_q.wrap != u_dut.cptr_q.wrap
      && u_dut.goal_q.idx == u_dut.cptr_q.idx) ? (IdxW + 1)'(Cfg.ftq_entries) : '0);
  assign delivered = u_dut.dp_fresh_q ? '0 : age(FtqIdxW'(u_dut.dp_idx_q)) + 1'b1;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (!p2_valid_i || (p1_wrote_q && !kill));
    assume (!deliver_i.valid || (deliver_i.ftq_idx < FtqIdxW'(Cfg.ftq_entries)
        && age(deliver_i.ftq_idx) < fetched && age(deliver_i.ftq_idx) + 1'b1 >= delivered
        && age(deliver_i.ftq_idx) >= committed));
    assume (!deliver_i.valid || (deliver_i.end_byte >= 6'd2 && deliver_i.end_byte <= 6'd34));
    assume (!commit_i.valid || (age(commit_i.ftq_idx) + 1'b1 < delivered));
    assume (!commit_i.valid || (age(commit_i.ftq_idx) + 1'b1 >= committed));
    assume (!redirect_i.valid || (age(redirect_i.ftq_idx) + 1'b1 >= committed));
    assume (!commit_i.valid || !(u_dut.u_redirect.pd_held_q.valid || u_dut.u_redirect.pd_rw_q.valid
        || pd_redirect_i.valid || uc_redirect_i.valid));
    assume (!commit_i.valid || !redirect_i.valid || (age(commit_i.ftq_idx) <= age(redirect_i.ftq_idx)));
    assume (!pd_redirect_i.valid || (age(pd_redirect_i.ftq_idx) + 1'b1 >= delivered));
    assume (!pd_redirect_i.valid || (age(pd_redirect_i.ftq_idx) >= committed));
    assume (!uc_redirect_i.valid || (age(uc_redirect_i.ftq_idx) >= committed));
    assume (!deliver_i.valid || !pd_redirect_i.valid || (age(deliver_i.ftq_idx) <= age(pd_redirect_i.ftq_idx)));
    assume (!deliver_i.valid || !uc_redirect_i.valid || (age(deliver_i.ftq_idx) <= age(uc_redirect_i.ftq_idx)));
    assume (!deliver_i.valid || !u_dut.u_redirect.pd_held_q.valid
        || (age(deliver_i.ftq_idx) <= age(u_dut.u_redirect.pd_held_q.ftq_idx)));
    assume (!deliver_i.valid || !u_dut.u_redirect.pd_rw_q.valid
        || (age(deliver_i.ftq_idx) <= age(u_dut.u_redirect.pd_rw_q.idx)));
    assume (!uc_redirect_i.valid || (age(uc_redirect_i.ftq_idx) + 1'b1 >= delivered));
    // The queue offers a fetched instruction past the delivery point, inside its entry
    assume (!claim_offer_i.valid || (claim_offer_i.ftq_idx < FtqIdxW'(Cfg.ftq_entries)
        && age(claim_offer_i.ftq_idx) < fetched && age(claim_offer_i.ftq_idx) + 1'b1 >= delivered
        && age(claim_offer_i.ftq_idx) >= committed));
    assume (!claim_offer_i.valid || u_dut.dp_fresh_q || claim_offer_i.ftq_idx != FtqIdxW'(u_dut.dp_idx_q)
        || claim_offer_i.end_byte > u_dut.dp_end_q);
    assume (!claim_offer_i.valid || (claim_offer_i.end_byte >= 6'd2 && claim_offer_i.end_byte
        <= {1'b0, u_dut.entry_q[IdxW'(claim_offer_i.ftq_idx)].end_slot, 1'b0} + 6'd4));
    // Every lane before a claimed instruction is written, so pre-decode and the
    // micro-op cache name only later instructions while the claim is held
    assume (!u_dut.claim_q || !pd_redirect_i.valid || age(pd_redirect_i.ftq_idx) > age(u_dut.claim_idx_q)
        || (pd_redirect_i.ftq_idx == FtqIdxW'(u_dut.claim_idx_q)
        && {1'b0, pd_redirect_i.slot, 1'b0} >= u_dut.claim_end_q));
    assume (!u_dut.claim_q || !uc_redirect_i.valid || age(uc_redirect_i.ftq_idx) > age(u_dut.claim_idx_q)
        || (uc_redirect_i.ftq_idx == FtqIdxW'(u_dut.claim_idx_q)
        && {1'b0, uc_redirect_i.slot, 1'b0} >= u_dut.claim_end_q));
    // Under a claim the queue delivers only the claimed instruction
    assume (!deliver_i.valid || !u_dut.claim_q || (deliver_i.ftq_idx == FtqIdxW'(u_dut.claim_idx_q)
        && deliver_i.end_byte == u_dut.claim_end_q));
  end

  // REACHABILITY
  c_held_mispredict :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.be_held && (redirect_i.kind == RedirMispredict) && !redirect_i.taken);

  c_held_resume :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.be_held && (redirect_i.kind == RedirResume));

  c_refetch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refetch && !redirect_i.valid);

  // A fast refetch after the first block's P2 was held
  logic p2_held_q;
  logic p2_held_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_held_q      <= 1'b0;
      p2_held_done_q <= 1'b0;
    end else begin
      p2_held_q      <= u_dut.first_p2_q && !adv;
      p2_held_done_q <= p2_held_q && u_dut.first_p2_q;
    end
  end

  c_refetch_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      p2_held_done_q && refetch && !redirect_i.valid);
  c_claim_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.claim_flush);

  c_ftq_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.ftq_full);

  // Training goes on through a hold while P1 waits for a full FTQ
  c_train_through_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) train_hold_i && train_rd);

  // A back-end redirect on the youngest entry of a full FTQ, then its flush
  logic full_redirect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_redirect_q <= 1'b0;
    end else begin
      full_redirect_q <= u_dut.be_held && events.ftq_full && (IdxW'(redirect_i.ftq_idx) ==
          ((u_dut.wptr_q.idx == '0) ? IdxW'(Cfg.ftq_entries - 1) : u_dut.wptr_q.idx - 1'b1));
    end
  end

  c_full_redirect_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_redirect_q && flush.valid);

endmodule
