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
    // Loop exit mark for the branch at exit_slot_i
    input  logic                      exit_i,
    input  logic          [SlotW-1:0] exit_slot_i,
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
  // lowest slot at or after the block start ends the block.
  logic   [   UtagW-1:0] lookup_tag;
  logic   [   SlotW-1:0] start_slot;
  logic   [ Entries-1:0] match;
  logic                  hit;
  logic   [WinSlots-1:0] slot_hit;
  logic   [   SlotW-1:0] first_slot;
  logic   [ Entries-1:0] lowest_match;
  logic   [    IdxW-1:0] match_idx;
  // verilator lint_off UNUSEDSIGNAL
  entry_t                match_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign lookup_tag = tag_of(lookup_pc_i);
  assign start_slot = lookup_pc_i[4:1];

  for (genvar i = 0; i < Entries; i++) begin : g_match
    assign match[i] = valid_q[i] && (entry_q[i].tag == lookup_tag) &&
        (entry_q[i].slot >= start_slot) &&
        (entry_q[i].kind != BrCond || ((dir[i] || entry_q[i].second) &&
                                        !(exit_i && entry_q[i].slot == exit_slot_i)));
  end

  always_comb begin
    slot_hit = '0;
    for (int i = 0; i < Entries; i++) begin
      if (match[i]) begin
        slot_hit[entry_q[i].slot] = 1'b1;
      end
    end
    first_slot = '0;
    for (int s = WinSlots - 1; s >= 0; s--) begin
      if (slot_hit[s]) begin
        first_slot = SlotW'(s);
      end
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_first
    assign lowest_match[i] = match[i] && (entry_q[i].slot == first_slot);
  end

  always_comb begin
    match_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (lowest_match[i]) begin
        match_idx = IdxW'(i);
      end
    end
  end

  assign match_entry = entry_q[match_idx];
  assign hit = |match;

  always_comb begin
    pred_o            = '0;
    pred_o.pc         = lookup_pc_i;
    pred_o.end_slot   = SlotW'(WinSlots - 1);
    pred_o.taken_kind = BrNone;
    if (hit) begin
      pred_o.end_slot   = match_entry.slot;
      pred_o.taken      = (match_entry.kind != BrCond) || dir[match_idx];
      pred_o.taken_rvc  = match_entry.rvc;
      pred_o.taken_kind = match_entry.kind;
      pred_o.target     = {lookup_pc_i[VaW-1:OffW], match_entry.target, 1'b0};
      if (match_entry.kind == BrRet) begin
        pred_o.target = ras_top_i;
      end
      if (match_entry.kind == BrCond) begin
        pred_o.cond_valid[0] = 1'b1;
        pred_o.cond_slot[0]  = match_entry.slot;
      end
    end
  end

  // Conditional entries the lookup passed or ended at
  logic [Entries-1:0] seen;

  for (genvar i = 0; i < Entries; i++) begin : g_seen
    assign seen[i] = valid_q[i] && (entry_q[i].tag == lookup_tag) && entry_q[i].kind == BrCond &&
        (entry_q[i].slot >= start_slot) && (!hit || entry_q[i].slot <= first_slot);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lowest_match));
  a_exit_passes_branch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exit_i && hit && pred_o.taken_kind == BrCond |-> pred_o.end_slot != exit_slot_i);
  a_fix_only_on_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |fix |-> update_i && update_fix_i);
`endif

endmodule
