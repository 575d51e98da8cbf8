// Loop predictor with speculative iteration counts and an early exit mark for P0.
module cfe_loop_pred
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter int unsigned Entries = 8,
    parameter int unsigned CountW  = 10,
    parameter int unsigned IdxW    = $clog2(Entries)
) (
    // Shared structs are read in part
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // P0 lookup and the exit mark
    input  logic       [     VaW-1:0]             p0_pc_i,
    input  logic                                  p0_go_i,
    input  logic                                  p1_go_i,
    input  logic                                  flush_i,             // blocks dropped last cycle
    input  logic                                  p0_reach_i,          // P0 block holds the branch
    output logic                                  p0_exit_o,
    output logic       [   SlotW-1:0]             p0_slot_o,
    // P2 prediction per slot and speculative update
    input  logic       [ PushMax-1:0][ SlotW-1:0] p2_cond_slot_i,
    output logic       [WinSlots-1:0]             p2_use_o,
    output logic       [WinSlots-1:0]             p2_taken_o,
    input  logic                                  p2_fire_i,
    input  logic       [         1:0]             p2_push_cnt_i,
    input  logic       [ PushMax-1:0]             p2_push_bits_i,
    // Checkpoint of the speculative counts before the P2 block
    output logic       [ Entries-1:0][CountW-1:0] ckpt_counts_o,
    output logic                                  ckpt_hit_o,
    output logic       [    IdxW-1:0]             ckpt_idx_o,
    output logic       [   SlotW-1:0]             ckpt_slot_o,
    input  logic                                  repair_i,
    input  logic       [ Entries-1:0][CountW-1:0] repair_counts_i,
    input  logic                                  repair_hit_i,
    input  logic       [    IdxW-1:0]             repair_idx_i,
    input  logic       [   SlotW-1:0]             repair_ckpt_slot_i,
    input  logic       [   SlotW-1:0]             repair_slot_i,
    input  logic                                  repair_is_cond_i,
    input  logic                                  repair_taken_i,
    // Training at commit
    input  cfe_train_t                            train_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned LtagW = 14;
  localparam logic [1:0] ConfMax = 2'd3;

  typedef struct packed {
    logic [LtagW-1:0]  tag;
    logic [SlotW-1:0]  slot;
    logic [CountW-1:0] trip;          // taken outcomes before the exit
    logic [1:0]        conf;
    logic [CountW-1:0] commit_count;
  } entry_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LtagW-1:0] tag_of(logic [VaW-1:0] pc);
    return pc[5+:LtagW] ^ LtagW'(pc[VaW-1:5+LtagW]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // STORAGE
  logic   [Entries-1:0]              valid_q;
  entry_t                            entry_q  [Entries];
  logic   [Entries-1:0][ CountW-1:0] spec_q;
  logic   [   IdxW-1:0]              victim_q;

  // P0 LOOKUP
  logic   [Entries-1:0]              p0_match;
  logic                              p0_hit;
  logic   [   IdxW-1:0]              p0_idx;

  logic   [Entries-1:0][Entries-1:0] ahead;
  logic   [Entries-1:0]              p0_first;

  for (genvar i = 0; i < Entries; i++) begin : g_p0_match
    assign p0_match[i] = valid_q[i] && entry_q[i].tag == tag_of(
        p0_pc_i
    ) && entry_q[i].slot >= p0_pc_i[4:1];
  end

  // Slot order of the entries
  // Bit j of ahead[i] is set when entry j lies before entry i. The order comes
  // from registers alone, so that the match only masks it, and equal slots fall
  // back to the entry index to keep the choice one-hot.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        ahead[i][j] = entry_q[j].slot < entry_q[i].slot ||
                      (entry_q[j].slot == entry_q[i].slot && j < i);
      end
    end
  end

  always_comb begin
    p0_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      p0_first[i] = p0_match[i] && !(|(p0_match & ahead[i]));
      if (p0_first[i]) begin
        p0_idx = IdxW'(i);
      end
    end
  end

  assign p0_hit = |p0_match;

  // In-flight iterations and marked exits in P1 and P2 that the counts do
  // not hold yet
  logic            p1_hit_q;
  logic [IdxW-1:0] p1_idx_q;
  logic            p1_iter_q;
  logic            p1_exit_q;
  logic            p2_hit_q;
  logic [IdxW-1:0] p2_idx_q;
  logic            p2_iter_q;
  logic            p2_exit_q;
  logic            p1_hit;
  logic            p2_hit;

  // The flush comes registered from the top and masks the flags in the cycle
  // after the blocks were dropped, which gives the same flags as clearing
  // them. P2 is empty in that cycle, so the P2 outputs, the count update and
  // the checkpoint take p2_hit_q and keep flush_i off the P2 paths.
  assign p1_hit = p1_hit_q && !flush_i;
  assign p2_hit = p2_hit_q && !flush_i;

  // Exit estimate per entry
  // Every entry compares its own estimate with its trip count from registers
  // alone, so that the P0 tag match only selects the result. Selecting the
  // count first and comparing after the match failed timing.
  logic [Entries-1:0][CountW-1:0] estimate;
  logic [Entries-1:0]             exit_ready;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      estimate[i] = spec_q[i];
      if (p2_hit && p2_idx_q == IdxW'(i)) begin
        if (p2_exit_q) begin
          estimate[i] = '0;
        end else if (p2_iter_q) begin
          estimate[i] = estimate[i] + 1'b1;
        end
      end
      if (p1_hit && p1_idx_q == IdxW'(i)) begin
        if (p1_exit_q) begin
          estimate[i] = '0;
        end else if (p1_iter_q) begin
          estimate[i] = estimate[i] + 1'b1;
        end
      end
      exit_ready[i] = entry_q[i].conf == ConfMax && estimate[i] == entry_q[i].trip;
    end
  end

  always_comb begin
    p0_exit_o = 1'b0;
    p0_slot_o = '0;
    for (int i = 0; i < Entries; i++) begin
      p0_exit_o = p0_exit_o | (p0_first[i] && exit_ready[i]);
      p0_slot_o = p0_slot_o | (p0_first[i] ? entry_q[i].slot : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_hit_q <= 1'b0;
      p2_hit_q <= 1'b0;
    end else begin
      if (p0_go_i) begin
        p1_hit_q <= p0_hit;
      end else if (p1_go_i) begin
        p1_hit_q <= 1'b0;
      end else begin
        p1_hit_q <= p1_hit;
      end
      if (p1_go_i || p2_fire_i) begin
        p2_hit_q <= p1_go_i && p1_hit;
      end else begin
        p2_hit_q <= p2_hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p0_go_i) begin
      p1_idx_q  <= p0_idx;
      p1_iter_q <= p0_reach_i && !p0_exit_o;
      p1_exit_q <= p0_reach_i && p0_exit_o;
    end
    if (p1_go_i) begin
      p2_idx_q  <= p1_idx_q;
      p2_iter_q <= p1_iter_q;
      p2_exit_q <= p1_exit_q;
    end
  end

  // P2 PREDICTION
  // verilator lint_off UNUSEDSIGNAL
  entry_t p2_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic   p2_confident;

  assign p2_entry     = entry_q[p2_idx_q];
  assign p2_confident = p2_hit_q && valid_q[p2_idx_q] && p2_entry.conf == ConfMax;

  // The slots of the block come from the BTB late in P2, so the prediction is
  // given for every slot and the BTB selects it.
  for (genvar s = 0; s < WinSlots; s++) begin : g_p2
    assign p2_use_o[s]   = p2_confident && p2_entry.slot == SlotW'(s);
    assign p2_taken_o[s] = (spec_q[p2_idx_q] != p2_entry.trip);
  end

  // Outcome of the loop branch in the P2 block, if the block reaches it
  logic p2_reached;
  logic p2_outcome;

  always_comb begin
    p2_reached = 1'b0;
    p2_outcome = 1'b0;
    for (int k = 0; k < PushMax; k++) begin
      if (k < int'(p2_push_cnt_i) && p2_cond_slot_i[k] == p2_entry.slot) begin
        p2_reached = 1'b1;
        p2_outcome = p2_push_bits_i[k];
      end
    end
  end

  assign ckpt_counts_o = spec_q;
  assign ckpt_hit_o    = p2_hit_q && valid_q[p2_idx_q];
  assign ckpt_idx_o    = p2_idx_q;
  assign ckpt_slot_o   = p2_entry.slot;

  // TRAINING AT COMMIT
  logic [Entries-1:0] train_match;
  logic               train_hit;
  logic [   IdxW-1:0] train_idx;
  logic               train_reached;
  logic               train_outcome;
  logic               allocate;
  logic [  SlotW-1:0] train_slot;
  logic [Entries-1:0] train_present;
  logic               victim_kept;

  for (genvar i = 0; i < Entries; i++) begin : g_train_match
    assign train_match[i] = valid_q[i] && entry_q[i].tag == tag_of(
        train_i.blk.pc
    ) && entry_q[i].slot >= train_i.blk.pc[4:1];
  end

  // Training follows the same first entry as P0
  always_comb begin
    train_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      if (train_match[i] && !(|(train_match & ahead[i]))) begin
        train_idx = IdxW'(i);
      end
    end
  end

  assign train_hit = train_i.valid && |train_match;

  always_comb begin
    train_reached = 1'b0;
    train_outcome = 1'b0;
    for (int k = 0; k < PushMax; k++) begin
      if (train_i.blk.cond_valid[k] && train_i.blk.cond_slot[k] == entry_q[train_idx].slot) begin
        train_reached = 1'b1;
        train_outcome = train_i.blk.taken && train_i.blk.end_slot == train_i.blk.cond_slot[k];
      end
    end
  end

  // A loop exit candidate is a mispredicted fall-through of a conditional
  // branch, or a conditional branch that P2 turned from taken to not taken.
  // A confident victim loses one step of confidence instead of its place.
  logic mispredict_exit;

  assign mispredict_exit = train_i.mispredict && !train_i.blk.taken &&
                           train_i.blk.taken_kind == BrCond;
  assign train_slot = mispredict_exit ? train_i.blk.end_slot : train_i.exit_slot;

  for (genvar i = 0; i < Entries; i++) begin : g_present
    assign train_present[i] = valid_q[i] && entry_q[i].tag == tag_of(
        train_i.blk.pc
    ) && entry_q[i].slot == train_slot;
  end

  assign allocate = train_i.valid && (mispredict_exit || train_i.exit_override) &&
                    !(|train_present);
  assign victim_kept = valid_q[victim_q] && entry_q[victim_q].conf == ConfMax;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      if (allocate) begin
        valid_q[victim_q] <= 1'b1;
        victim_q <= (victim_q == IdxW'(Entries - 1)) ? '0 : victim_q + 1'b1;
      end else if (train_hit && train_reached && train_outcome &&
                   &entry_q[train_idx].commit_count) begin
        valid_q[train_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate && victim_kept) begin
      entry_q[victim_q].conf <= entry_q[victim_q].conf - 1'b1;
    end else if (allocate) begin
      entry_q[victim_q] <= '{
          tag: tag_of(train_i.blk.pc),
          slot: train_slot,
          trip: '0,
          conf: '0,
          commit_count: '0
      };
    end else if (train_hit && train_reached) begin
      if (train_outcome) begin
        entry_q[train_idx].commit_count <= entry_q[train_idx].commit_count + 1'b1;
      end else begin
        entry_q[train_idx].commit_count <= '0;
        if (entry_q[train_idx].commit_count == entry_q[train_idx].trip) begin
          if (entry_q[train_idx].conf != ConfMax) begin
            entry_q[train_idx].conf <= entry_q[train_idx].conf + 1'b1;
          end
        end else begin
          entry_q[train_idx].trip <= entry_q[train_idx].commit_count;
          entry_q[train_idx].conf <= '0;
        end
      end
    end
  end

  // SPECULATIVE COUNTS
  // A repair restores the counts before the block and replays the loop
  // branch if it lies before or at the redirecting instruction.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
    end else if (repair_i) begin
      spec_q <= repair_counts_i;
      if (repair_hit_i && repair_ckpt_slot_i < repair_slot_i) begin
        spec_q[repair_idx_i] <= '0;
      end else if (repair_hit_i && repair_ckpt_slot_i == repair_slot_i && repair_is_cond_i) begin
        spec_q[repair_idx_i] <= repair_taken_i ? repair_counts_i[repair_idx_i] + 1'b1 : '0;
      end
    end else begin
      if (p2_fire_i && p2_hit_q && p2_reached) begin
        spec_q[p2_idx_q] <= p2_outcome ? spec_q[p2_idx_q] + 1'b1 : '0;
      end
      if (allocate && !victim_kept) begin
        spec_q[victim_q] <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_use_needs_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |p2_use_o |-> p2_hit_q);
  a_exit_needs_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_exit_o |-> p0_hit);
  a_one_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      p0_first
  ) && (p0_hit == |p0_first));
  a_flush_empties_p2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !p1_go_i && !p2_fire_i);
  a_flush_clears_p1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && !p0_go_i |=> !p1_hit_q);
  a_flush_clears_p2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !p2_hit_q);
  a_no_fire_in_repair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_i |-> !p2_fire_i);
`endif

endmodule
