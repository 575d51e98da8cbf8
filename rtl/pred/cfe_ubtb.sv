// Fully associative micro-BTB giving the next block address in the lookup cycle.
module cfe_ubtb
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Lookup
    input  logic          [  VaW-1:0] lookup_pc_i,
    input  logic          [  VaW-1:0] ras_top_i,
    input  logic                      lookup_go_i,
    output cfe_pred_blk_t             pred_o,
    output logic          [  VaW-1:0] next_pc_o,
    // Loop exit mark for the branch at exit_slot_i
    input  logic                      exit_i,
    input  logic          [SlotW-1:0] exit_slot_i,
    output logic                      exit_reach_o,  // the block reaches exit_slot_i
    // Update from P2, with update_fix_i when the block overrode
    input  logic                      update_i,
    input  logic                      update_fix_i,
    // verilator lint_off UNUSEDSIGNAL
    input  cfe_pred_blk_t             update_blk_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned Entries = Cfg.ubtb_entries;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned UtagW = 16;
  localparam int unsigned OffW = 20;  // target bits kept, above them the target equals the block
  localparam logic [1:0] AltMax = 2'd3;

  typedef struct packed {
    logic [UtagW-1:0] tag;
    logic [SlotW-1:0] slot;
    logic             second;  // second conditional branch, ends the block when not taken
    logic             rvc;
    cfe_br_e          kind;
    logic [OffW-1:1]  target;
  } entry_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [UtagW-1:0] tag_of(logic [VaW-1:0] pc);
    return pc[UtagW+4:5] ^ UtagW'(pc[VaW-1:UtagW+5]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // STORAGE
  logic [Entries-1:0] valid_q;
  entry_t entry_q[Entries];
  logic [IdxW-1:0] victim_q;
  logic [1:0] ctr_q[Entries];  // direction of a conditional entry
  logic [1:0] alt_q[Entries];  // P2 direction changes in a row
  logic [Entries-1:0] last_q;  // latest P2 direction
  logic [Entries-1:0] phase_q;  // latest lookup direction

  // DIRECTION
  // A conditional entry whose P2 direction changed three times in a row is
  // taken as alternating and predicts the opposite of its latest lookup. The
  // lookup phase is speculative. An override puts back the P2 direction, and
  // the lookup in the cycle of that write sees it through the bypass.
  logic [Entries-1:0] fix;
  logic [Entries-1:0] fix_dir;
  logic [Entries-1:0] phase;
  logic [Entries-1:0] dir;

  for (genvar i = 0; i < Entries; i++) begin : g_dir
    assign phase[i] = fix[i] ? fix_dir[i] : phase_q[i];
    assign dir[i]   = (alt_q[i] == AltMax) ? !phase[i] : ctr_q[i][1];
  end

  // LOOKUP
  // A window can hold several entries, one per branch slot. The entry with the
  // lowest slot at or after the block start ends the block. The loop exit mark
  // can only remove that lowest entry, so the lowest and the next lowest are
  // both looked up without it and the mark picks one of them at the end.
  logic   [   UtagW-1:0] lookup_tag;
  logic   [   SlotW-1:0] start_slot;
  logic   [ Entries-1:0] taken_match;
  logic   [WinSlots-1:0] slot_hit;
  logic                  first_found;
  logic                  second_found;
  logic   [   SlotW-1:0] first_slot;
  logic   [   SlotW-1:0] second_slot;
  logic   [ Entries-1:0] first_sel;
  logic   [ Entries-1:0] second_sel;
  logic   [    IdxW-1:0] first_idx;
  logic   [    IdxW-1:0] second_idx;
  entry_t                first_entry;
  entry_t                second_entry;
  logic                  skip_first;
  logic                  hit;
  logic   [   SlotW-1:0] end_slot;

  assign lookup_tag = tag_of(lookup_pc_i);
  assign start_slot = lookup_pc_i[4:1];

  for (genvar i = 0; i < Entries; i++) begin : g_match
    assign taken_match[i] = valid_q[i] && (entry_q[i].tag == lookup_tag) &&
        (entry_q[i].slot >= start_slot) &&
        (entry_q[i].kind != BrCond || dir[i] || entry_q[i].second);
  end

  always_comb begin
    slot_hit = '0;
    for (int i = 0; i < Entries; i++) begin
      if (taken_match[i]) begin
        slot_hit[entry_q[i].slot] = 1'b1;
      end
    end
    first_found  = 1'b0;
    second_found = 1'b0;
    first_slot   = '0;
    second_slot  = '0;
    for (int s = 0; s < WinSlots; s++) begin
      if (slot_hit[s] && first_found && !second_found) begin
        second_found = 1'b1;
        second_slot  = SlotW'(s);
      end
      if (slot_hit[s] && !first_found) begin
        first_found = 1'b1;
        first_slot  = SlotW'(s);
      end
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_first
    assign first_sel[i]  = taken_match[i] && (entry_q[i].slot == first_slot);
    assign second_sel[i] = taken_match[i] && second_found && (entry_q[i].slot == second_slot);
  end

  always_comb begin
    first_idx  = '0;
    second_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (first_sel[i]) begin
        first_idx = IdxW'(i);
      end
      if (second_sel[i]) begin
        second_idx = IdxW'(i);
      end
    end
  end

  assign first_entry  = entry_q[first_idx];
  assign second_entry = entry_q[second_idx];

  // Block ending at each candidate
  // verilator lint_off UNUSEDSIGNAL
  function automatic cfe_pred_blk_t block_of(logic [VaW-1:0] pc, logic [VaW-1:0] ras_top,
                                             logic found, entry_t entry, logic taken);
    cfe_pred_blk_t blk;
    blk            = '0;
    blk.pc         = pc;
    blk.end_slot   = SlotW'(WinSlots - 1);
    blk.taken_kind = BrNone;
    if (found) begin
      blk.end_slot   = entry.slot;
      blk.taken      = (entry.kind != BrCond) || taken;
      blk.taken_rvc  = entry.rvc;
      blk.taken_kind = entry.kind;
      blk.target     = {pc[VaW-1:OffW], entry.target, 1'b0};
      if (entry.kind == BrRet) begin
        blk.target = ras_top;
      end
      if (entry.kind == BrCond) begin
        blk.cond_valid[0] = 1'b1;
        blk.cond_slot[0]  = entry.slot;
      end
    end
    return blk;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  cfe_pred_blk_t first_blk;
  cfe_pred_blk_t second_blk;
  logic [VaW-1:0] first_next_pc;
  logic [VaW-1:0] second_next_pc;

  assign first_blk = block_of(lookup_pc_i, ras_top_i, first_found, first_entry, dir[first_idx]);
  assign second_blk = block_of(lookup_pc_i, ras_top_i, second_found, second_entry, dir[second_idx]);
  assign first_next_pc = blk_next_pc(first_blk);
  assign second_next_pc = blk_next_pc(second_blk);

  // Late exit select
  assign skip_first = exit_i && first_found && first_entry.kind == BrCond &&
                      (first_slot == exit_slot_i);
  assign hit = skip_first ? second_found : first_found;
  assign end_slot = skip_first ? second_slot : first_slot;
  assign pred_o = skip_first ? second_blk : first_blk;
  assign next_pc_o = skip_first ? second_next_pc : first_next_pc;

  // Loop exit reach
  // The block reaches the exit slot unless it ends before it. An entry below
  // the exit slot is never the exit branch itself, so the test is made per
  // entry beside the tag match and stays off the end slot choice.
  logic [Entries-1:0] ends_before_exit;

  for (genvar i = 0; i < Entries; i++) begin : g_reach
    assign ends_before_exit[i] = taken_match[i] && (entry_q[i].slot < exit_slot_i);
  end

  assign exit_reach_o = !(|ends_before_exit);

  // Conditional entries the lookup passed or ended at
  logic [Entries-1:0] seen;

  for (genvar i = 0; i < Entries; i++) begin : g_seen
    assign seen[i] = valid_q[i] && (entry_q[i].tag == lookup_tag) && entry_q[i].kind == BrCond &&
        (entry_q[i].slot >= start_slot) && (!hit || entry_q[i].slot <= end_slot);
  end

  // UPDATE
  // The block's own end is written or refreshed. Entries of the window
  // between the block start and that end ended the block too early: a
  // conditional one turns toward not taken, any other is dropped. A block whose
  // target leaves the kept range is not stored.
  logic   [  UtagW-1:0] update_tag;
  logic   [  SlotW-1:0] update_start;
  logic   [Entries-1:0] update_same;
  logic   [Entries-1:0] update_stale;
  logic   [   IdxW-1:0] update_idx;
  logic                 update_hit;
  logic                 update_cond;
  logic                 storable;
  entry_t               update_entry;
  logic   [        1:0] update_ctr;
  logic   [        1:0] update_alt;

  assign update_tag   = tag_of(update_blk_i.pc);
  assign update_start = update_blk_i.pc[4:1];
  assign update_cond  = (update_blk_i.taken_kind == BrCond);

  for (genvar i = 0; i < Entries; i++) begin : g_update_match
    assign update_same[i] = valid_q[i] && (entry_q[i].tag == update_tag) &&
                            (entry_q[i].slot == update_blk_i.end_slot);
    assign update_stale[i] = valid_q[i] && (entry_q[i].tag == update_tag) &&
                             (entry_q[i].slot >= update_start) &&
                             (entry_q[i].slot < update_blk_i.end_slot ||
                              (entry_q[i].slot == update_blk_i.end_slot && !storable));
  end

  always_comb begin
    update_idx = victim_q;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (update_same[i]) begin
        update_idx = IdxW'(i);
      end
    end
  end

  assign update_hit = |update_same;
  assign storable = (update_blk_i.taken_kind != BrNone) &&
      (!update_blk_i.taken || update_blk_i.taken_kind == BrRet ||
       update_blk_i.target[VaW-1:OffW] == update_blk_i.pc[VaW-1:OffW]);

  always_comb begin
    update_entry.tag    = update_tag;
    update_entry.slot   = update_blk_i.end_slot;
    update_entry.second = update_cond && !update_blk_i.taken;
    update_entry.rvc    = update_blk_i.taken_rvc;
    update_entry.kind   = update_blk_i.taken_kind;
    update_entry.target = update_blk_i.target[OffW-1:1];
    update_ctr          = update_blk_i.taken ? 2'b10 : 2'b01;
    update_alt          = '0;
    if (update_hit && update_cond && entry_q[update_idx].kind == BrCond) begin
      update_ctr = ctr_q[update_idx];
      if (update_blk_i.taken && update_ctr != 2'b11) begin
        update_ctr = update_ctr + 1'b1;
      end else if (!update_blk_i.taken && update_ctr != 2'b00) begin
        update_ctr = update_ctr - 1'b1;
      end
      if (last_q[update_idx] != update_blk_i.taken) begin
        update_alt = (alt_q[update_idx] == AltMax) ? AltMax : alt_q[update_idx] + 1'b1;
      end
    end
  end

  // Phase put back by an override
  for (genvar i = 0; i < Entries; i++) begin : g_fix
    assign fix[i] = update_i && update_fix_i && entry_q[i].kind == BrCond &&
                    (update_stale[i] || update_same[i]);
    assign fix_dir[i] = update_same[i] && storable && update_blk_i.taken;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else if (update_i) begin
      for (int i = 0; i < Entries; i++) begin
        if (update_stale[i] && entry_q[i].kind != BrCond) begin
          valid_q[i] <= 1'b0;
        end
      end
      if (storable) begin
        valid_q[update_idx] <= 1'b1;
        if (!update_hit) begin
          victim_q <= (victim_q == IdxW'(Entries - 1)) ? '0 : victim_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_i) begin
      for (int i = 0; i < Entries; i++) begin
        if (update_stale[i] && entry_q[i].kind == BrCond) begin
          entry_q[i].second <= 1'b0;
          if (ctr_q[i] != 2'b00) begin
            ctr_q[i] <= ctr_q[i] - 1'b1;
          end
          alt_q[i]  <= !last_q[i] ? '0 : (alt_q[i] == AltMax) ? AltMax : alt_q[i] + 1'b1;
          last_q[i] <= 1'b0;
        end
      end
      if (storable) begin
        entry_q[update_idx] <= update_entry;
        ctr_q[update_idx]   <= update_ctr;
        alt_q[update_idx]   <= update_alt;
        last_q[update_idx]  <= update_blk_i.taken;
      end
    end
  end

  // Lookup phase, newest writer last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (lookup_go_i && seen[i]) begin
          phase_q[i] <= dir[i];
        end else if (fix[i]) begin
          phase_q[i] <= fix_dir[i];
        end else if (update_i && storable && !update_hit && IdxW'(i) == update_idx) begin
          phase_q[i] <= update_blk_i.taken;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_entry_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      first_sel
  ) && $onehot0(
      second_sel
  ));
  a_next_pc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_pc_o == blk_next_pc(pred_o));
  a_exit_passes_branch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exit_i && hit && pred_o.taken_kind == BrCond |-> pred_o.end_slot != exit_slot_i);
  a_reach_matches_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exit_reach_o == (pred_o.end_slot >= exit_slot_i));
  a_fix_only_on_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |fix |-> update_i && update_fix_i);
`endif

endmodule
