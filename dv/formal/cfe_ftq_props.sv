// FTQ pointer order and redirect resume checks, shared by the proof and the top-level testbench.
module cfe_ftq_props
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input cfe_redirect_t                redirect_i,
    input logic                         p1_valid_i,
    input cfe_pred_blk_t                p1_blk_i,
    input logic                         adv_o,
    input logic                         kill_o,
    input logic                         override_o,
    input logic [FtqIdxW-1:0]           wptr_o,
    input cfe_flush_t                   flush_o,
    input logic                         restart_valid_o,
    input logic [VaW-1:0]               restart_pc_o,
    input logic [$clog2(Cfg.ftq_entries):0] wptr_q,  // pointers as {wrap, index}
    input logic [$clog2(Cfg.ftq_entries):0] fptr_q,
    input logic [$clog2(Cfg.ftq_entries):0] cptr_q,
    input logic [$clog2(Cfg.ftq_entries):0] tptr_q,
    input logic [$clog2(Cfg.ftq_entries):0] goal_q,
    input logic                         be_held,   // back-end redirect on an entry the FTQ holds
    input logic                         patch_restart_i,
    input logic                         flush_keep_o,
    input logic                         claim_o,
    input logic [$clog2(Cfg.ftq_entries)-1:0] claim_idx_q,
    input logic [5:0]                   claim_end_q,
    input logic                         fstart_valid_q,
    input logic [VaW-1:0]               fstart_pc_q
);

  localparam int unsigned N = Cfg.ftq_entries;
  localparam int unsigned IdxW = $clog2(N);
  localparam int unsigned CntW = $clog2(N + 1);

  typedef logic [IdxW:0] ptr_t;

  // Entries from one pointer up to another, with the wrap bit on top
  function automatic logic [CntW-1:0] span(ptr_t from, ptr_t to);
    logic [IdxW:0] ahead;
    if (from[IdxW] == to[IdxW]) begin
      ahead = {1'b0, to[IdxW-1:0]} - {1'b0, from[IdxW-1:0]};
    end else begin
      ahead = {1'b0, to[IdxW-1:0]} + (IdxW + 1)'(N) - {1'b0, from[IdxW-1:0]};
    end
    return CntW'(ahead);
  endfunction

  // POINTER ORDER
  // Commit, train, goal and write pointers, in that order, and the fetch pointer
  // between commit and write except in the flush cycle.
  logic order_bad;
  logic fetch_bad;

  assign order_bad = (span(cptr_q, wptr_q) > CntW'(N)) || (span(cptr_q, goal_q) > span(cptr_q, wptr_q))
      || (span(cptr_q, tptr_q) > span(cptr_q, goal_q));
  assign fetch_bad = !flush_o.valid && (span(cptr_q, fptr_q) > span(cptr_q, wptr_q));

  // ENTRY START ADDRESSES
  logic             p1_write;
  logic [VaW-1:0]   pc_q[N];

  assign p1_write = p1_valid_i && adv_o && !kill_o && !override_o;

  always_ff @(posedge clk_i) begin
    if (p1_write) begin
      pc_q[wptr_o[IdxW-1:0]] <= p1_blk_i.pc;
    end
  end

  // REDIRECT ON A HELD ENTRY
  // Fetch restarts at the target for a taken branch and the serializing kinds, and
  // otherwise behind the redirecting instruction in the entry's own window.
  logic [IdxW-1:0] held_idx;
  logic [VaW-1:0]  slot_pc;
  logic [VaW-1:0]  resume_pc;
  logic            to_target;
  logic            resume_bad;
  logic            held_q;
  logic [IdxW-1:0] held_idx_q;
  logic            wptr_bad;

  assign held_idx = redirect_i.ftq_idx[IdxW-1:0];
  assign slot_pc = {pc_q[held_idx][VaW-1:5], redirect_i.slot, 1'b0};
  assign to_target = (redirect_i.kind == RedirMispredict) ? redirect_i.taken : 1'b1;
  assign resume_pc = to_target ? redirect_i.target : slot_pc + (redirect_i.rvc ? VaW'(2) : VaW'(4));
  assign resume_bad = be_held && ((redirect_i.kind == RedirException) ? restart_valid_o
      : (!restart_valid_o || (restart_pc_o != resume_pc)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= 1'b0;
      held_idx_q <= '0;
    end else begin
      held_q     <= be_held;
      held_idx_q <= held_idx;
    end
  end

  assign wptr_bad = held_q && (wptr_o[IdxW-1:0] != ((held_idx_q == IdxW'(N - 1)) ? '0 : held_idx_q + 1'b1));

  // CLAIM
  // A claim is taken outside flushes and falls on a back-end redirect or a patch
  // restart. A pre-decode or override flush under it fetches again from the end of
  // the claimed instruction, inside its entry or from the next one.
  logic            claim_flush_q;
  logic [IdxW-1:0] claim_idx_flush_q;
  logic [5:0]      claim_end_flush_q;
  logic            claim_rise_bad;
  logic            claim_rewind_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_flush_q <= 1'b0;
    end else begin
      claim_flush_q <= claim_o && flush_o.valid && !flush_keep_o && !redirect_i.valid
          && (flush_o.src == FlushPredecode || flush_o.src == FlushOverride);
    end
  end

  always_ff @(posedge clk_i) begin
    claim_idx_flush_q <= claim_idx_q;
    claim_end_flush_q <= claim_end_q;
  end

  assign claim_rewind_bad = claim_flush_q && !(
      (fptr_q[IdxW-1:0] == claim_idx_flush_q && fstart_valid_q
       && fstart_pc_q[4:0] == claim_end_flush_q[4:0])
      || (fptr_q[IdxW-1:0] == ((claim_idx_flush_q == IdxW'(N - 1)) ? '0 : claim_idx_flush_q + 1'b1)
       && (claim_end_flush_q > 6'd32) == fstart_valid_q));

  logic claim_q;
  logic flush_q;
  logic drop_q;  // back-end redirect or patch restart in the last cycle
  logic claim_kept_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= 1'b0;
      flush_q <= 1'b0;
      drop_q  <= 1'b0;
    end else begin
      claim_q <= claim_o;
      flush_q <= flush_o.valid;
      drop_q  <= redirect_i.valid || patch_restart_i;
    end
  end

  assign claim_rise_bad = claim_o && !claim_q && flush_q;
  assign claim_kept_bad = claim_o && drop_q;

  // ASSERTIONS
  a_ftq_claim_outside_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !claim_rise_bad);

  a_ftq_claim_falls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !claim_kept_bad);

  a_ftq_claim_rewind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !claim_rewind_bad);

  a_ftq_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_bad);

  a_ftq_fetch_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fetch_bad);

  a_ftq_resume_from_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !resume_bad);

  a_ftq_write_after_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wptr_bad);

endmodule

`ifndef CFE_GATE
bind cfe_ftq cfe_ftq_props #(
    .Cfg(Cfg)
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .redirect_i     (redirect_i),
    .p1_valid_i     (p1_valid_i),
    .p1_blk_i       (p1_blk_i),
    .adv_o          (adv_o),
    .kill_o         (kill_o),
    .override_o     (override),
    .wptr_o         (wptr_o),
    .flush_o        (flush_o),
    .restart_valid_o(restart_valid_o),
    .restart_pc_o   (restart_pc_o),
    .wptr_q         (wptr_q),
    .fptr_q         (fptr_q),
    .cptr_q         (cptr_q),
    .tptr_q         (tptr_q),
    .goal_q         (goal_q),
    .be_held        (be_held),
    .patch_restart_i(patch_restart_i),
    .flush_keep_o   (flush_keep_o),
    .claim_o        (claim_o),
    .claim_idx_q    (claim_idx_q),
    .claim_end_q    (claim_end_q),
    .fstart_valid_q (fstart_valid_q),
    .fstart_pc_q    (fstart_pc_q)
);
`endif
