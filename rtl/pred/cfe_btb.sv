// Main BTB: set-associative read, tag match, final block walk and training.
module cfe_btb
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter cfe_cfg_t    Cfg    = CfeDefaultCfg,
    parameter int unsigned SweepW = $clog2(Cfg.sweep_cycles)
) (
    // Shared structs are read in part
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      adv_i,
    input  logic                                      sweep_i,
    input  logic          [ SweepW-1:0]               sweep_addr_i,
    output logic                                      stall_o,
    input  logic                                      read_first_i,
    output logic                                      train_busy_o,
    // P0 read and P1 tag match
    input  logic          [    VaW-1:0]               p0_pc_i,
    input  logic                                      p0_req_i,
    input  logic                                      p0_en_i,
    input  logic          [    VaW-1:0]               p1_pc_i,
    input  logic                                      p1_go_i,
    // P2 final block
    input  logic                                      p2_valid_i,
    input  logic          [    VaW-1:0]               p2_pc_i,
    output logic          [PushMax-1:0]               p2_cond_valid_o,
    output logic          [PushMax-1:0][   SlotW-1:0] p2_cond_slot_o,
    input  logic          [PushMax-1:0][WinSlots-1:0] p2_slot_taken_i,
    output logic          [        1:0]               p2_push_cnt_o,
    output logic          [PushMax-1:0]               p2_push_bits_o,
    input  logic          [    VaW-1:0]               ras_top_i,
    input  logic                                      itt_hit_i,
    input  logic          [    VaW-1:0]               itt_target_i,
    output cfe_pred_blk_t                             p2_blk_o,
    output logic          [    VaW-1:0]               p2_ftq_target_o,
    // Metadata and training
    input  logic                                      p2_fire_i,
    input  logic          [FtqIdxW-1:0]               p2_idx_i,
    input  logic                                      train_rd_i,
    input  logic          [FtqIdxW-1:0]               train_rd_idx_i,
    input  cfe_train_t                                train_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned Sets = Cfg.btb_sets;
  localparam int unsigned Ways = Cfg.btb_ways;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned BtbTagW = 16;
  localparam int unsigned BtbBrs = 2;
  localparam int unsigned WinBrs = 2 * BtbBrs;  // branches of a window over its two entries

  // BTB ENTRY
  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
    cfe_br_e          kind;
    logic             rvc;
    logic [VaW-1:1]   target;
  } btb_br_t;

  // A window's third and fourth branches sit in a second entry of the same set
  // and tag, flagged as second. Its branches lie above those of the first.
  typedef struct packed {
    logic                 valid;
    logic [BtbTagW-1:0]   tag;
    logic                 second;
    btb_br_t [BtbBrs-1:0] br;      // br[0] has the lower slot
  } btb_entry_t;

  typedef btb_br_t [WinBrs-1:0] btb_list_t;  // a window's branches in slot order

  localparam int unsigned BtbEntryW = $bits(btb_entry_t);

  typedef struct packed {
    logic            hit;
    logic [WayW-1:0] way;
    btb_entry_t      entry;
    logic            second_hit;
    logic [WayW-1:0] second_way;
    btb_entry_t      second_entry;
  } btb_meta_t;

  // Helpers take the whole address and read a field of it
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SetW-1:0] btb_set(logic [VaW-1:0] pc);
    return pc[5+:SetW];
  endfunction

  function automatic logic [BtbTagW-1:0] btb_tag(logic [VaW-1:0] pc);
    return pc[5+SetW+:BtbTagW] ^ BtbTagW'(pc[VaW-1:5+SetW+BtbTagW]);
  endfunction

  // Adds one branch to a window's list, keeping the lowest slots in order
  function automatic btb_list_t btb_insert(btb_list_t list, logic [SlotW-1:0] slot, cfe_br_e kind,
                                           logic rvc, logic rvc_known, logic [VaW-1:0] target,
                                           logic target_known);
    btb_list_t result;
    btb_br_t   item;
    logic      placed;
    int        below;
    result = list;
    placed = 1'b0;
    below  = 0;
    for (int b = 0; b < WinBrs; b++) begin
      if (!placed && list[b].valid && list[b].slot == slot) begin
        result[b].kind = kind;
        if (rvc_known) begin
          result[b].rvc = rvc;
        end
        if (target_known) begin
          result[b].target = target[VaW-1:1];
        end
        placed = 1'b1;
      end
      if (list[b].valid && list[b].slot < slot) begin
        below++;
      end
    end
    if (!placed) begin
      item.valid  = 1'b1;
      item.slot   = slot;
      item.kind   = kind;
      item.rvc    = rvc_known ? rvc : 1'b0;
      item.target = target_known ? target[VaW-1:1] : '0;
      for (int b = 0; b < WinBrs; b++) begin
        if (b == below) begin
          result[b] = item;
        end else if (b > below) begin
          result[b] = list[b-1];
        end
      end
    end
    return result;
  endfunction

  // Removes the branch at a slot and closes the gap
  function automatic btb_list_t btb_remove(btb_list_t list, logic [SlotW-1:0] slot);
    btb_list_t result;
    logic      found;
    result = list;
    found  = 1'b0;
    for (int b = 0; b < WinBrs; b++) begin
      if (list[b].valid && list[b].slot == slot) begin
        found = 1'b1;
      end
      if (found) begin
        result[b] = (b + 1 < WinBrs) ? list[(b+1)%WinBrs] : '0;
      end
    end
    return result;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // BTB READ
  logic       [Ways-1:0] btb_block;
  logic       [Ways-1:0] btb_room;
  logic       [Ways-1:0] btb_busy;
  btb_entry_t [Ways-1:0] btb_rdata;
  logic       [Ways-1:0] btb_wr;
  logic       [SetW-1:0] btb_wr_set;
  btb_entry_t [Ways-1:0] btb_wr_entry;

  for (genvar w = 0; w < Ways; w++) begin : g_btb_way
    cfe_pred_table #(
        .Depth(Sets),
        .Width(BtbEntryW)
    ) u_way (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .sweep_i     (sweep_i),
        .sweep_addr_i(SetW'(sweep_addr_i)),
        .rd_req_i    (p0_req_i),
        .rd_en_i     (p0_en_i),
        .rd_addr_i   (btb_set(p0_pc_i)),
        .rd_data_o   (btb_rdata[w]),
        .rd_block_o  (btb_block[w]),
        .read_first_i(read_first_i),
        .wr_valid_i  (btb_wr[w]),
        .wr_addr_i   (btb_wr_set),
        .wr_data_i   (btb_wr_entry[w]),
        .wr_room_o   (btb_room[w]),
        .wr_busy_o   (btb_busy[w])
    );
  end

  assign stall_o      = |btb_block;
  assign train_busy_o = |btb_busy;

  // P1 TAG MATCH
  btb_meta_t            p2_btb_q;
  logic      [Ways-1:0] p1_match;
  logic      [Ways-1:0] p1_empty;
  btb_meta_t            p1_btb;
  logic                 p1_sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_sweep_q <= 1'b1;
    end else if (adv_i) begin
      p1_sweep_q <= sweep_i;
    end
  end

  logic [Ways-1:0] p1_tag_match;
  logic [Ways-1:0] p1_second_match;

  for (genvar w = 0; w < Ways; w++) begin : g_match
    assign p1_tag_match[w] = btb_rdata[w].valid && (btb_rdata[w].tag == btb_tag(p1_pc_i));
    assign p1_match[w] = p1_tag_match[w] && !btb_rdata[w].second;
    assign p1_second_match[w] = p1_tag_match[w] && btb_rdata[w].second;
    assign p1_empty[w] = !btb_rdata[w].valid;
  end

  // Victim: the first empty way, else a rotating way
  logic [WayW-1:0] victim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= '0;
    end else if (train_i.valid) begin
      victim_q <= (victim_q == WayW'(Ways - 1)) ? '0 : victim_q + 1'b1;
    end
  end

  // The second entry's victim is any way but the first entry's, and the
  // first entry's rotating victim steps past a second entry that hit
  always_comb begin
    logic [WayW-1:0] rotate;
    logic            empty_found;
    empty_found         = 1'b0;
    p1_btb.second_hit   = |p1_second_match && !p1_sweep_q;
    p1_btb.second_way   = '0;
    p1_btb.second_entry = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (p1_second_match[w]) begin
        p1_btb.second_way   = WayW'(w);
        p1_btb.second_entry = btb_rdata[w];
      end
    end
    if (!p1_btb.second_hit) begin
      p1_btb.second_entry = '0;
    end

    rotate = victim_q;
    if (p1_btb.second_hit && rotate == p1_btb.second_way) begin
      rotate = (rotate == WayW'(Ways - 1)) ? '0 : rotate + 1'b1;
    end
    p1_btb.hit   = |p1_match && !p1_sweep_q;
    p1_btb.way   = rotate;
    p1_btb.entry = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (p1_empty[w]) begin
        p1_btb.way = WayW'(w);
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (p1_match[w]) begin
        p1_btb.way   = WayW'(w);
        p1_btb.entry = btb_rdata[w];
      end
    end
    if (!p1_btb.hit) begin
      p1_btb.entry = '0;
    end

    if (!p1_btb.second_hit) begin
      rotate = victim_q;
      if (rotate == p1_btb.way) begin
        rotate = (rotate == WayW'(Ways - 1)) ? '0 : rotate + 1'b1;
      end
      p1_btb.second_way = rotate;
      for (int w = 0; w < Ways; w++) begin
        if (!empty_found && p1_empty[w] && WayW'(w) != p1_btb.way) begin
          empty_found = 1'b1;
          p1_btb.second_way = WayW'(w);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_go_i) begin
      p2_btb_q <= p1_btb;
    end
  end

  // P2 FINAL PREDICTION
  btb_list_t              p2_list;
  logic      [WinBrs-1:0] p2_cand;

  // A second entry left from an older split can hold slots at or below the
  // first entry's, so those are passed over to keep the walk in slot order
  logic                   p2_first_any;
  logic      [ SlotW-1:0] p2_first_last;

  assign p2_list = {p2_btb_q.second_entry.br, p2_btb_q.entry.br};
  assign p2_first_any = p2_btb_q.hit && p2_btb_q.entry.br[0].valid;
  assign p2_first_last = p2_btb_q.entry.br[1].valid ? p2_btb_q.entry.br[1].slot :
                                                      p2_btb_q.entry.br[0].slot;

  for (genvar b = 0; b < WinBrs; b++) begin : g_cand
    if (b < BtbBrs) begin : g_first
      assign p2_cand[b] = p2_btb_q.hit && p2_list[b].valid && (p2_list[b].slot >= p2_pc_i[4:1]);
    end else begin : g_second
      assign p2_cand[b] = p2_btb_q.second_hit && p2_list[b].valid &&
                          (p2_list[b].slot >= p2_pc_i[4:1]) &&
                          !(p2_first_any && p2_list[b].slot <= p2_first_last);
    end
  end

  // Conditional branches in slot order, for the direction predictor
  always_comb begin
    int unsigned n;
    n = 0;
    p2_cond_valid_o = '0;
    p2_cond_slot_o = '0;
    for (int b = 0; b < WinBrs; b++) begin
      if (p2_cand[b] && p2_list[b].kind == BrCond && n < PushMax) begin
        p2_cond_valid_o[n] = 1'b1;
        p2_cond_slot_o[n]  = p2_list[b].slot;
        n++;
      end
    end
  end

  // The walk is built once for every outcome of the conditional branches, and
  // the directions pick one late. The directions arrive late in the cycle and
  // must not wait for the walk.
  typedef struct packed {
    cfe_pred_blk_t      blk;
    logic [1:0]         push_cnt;
    logic [PushMax-1:0] push_bits;
  } btb_walk_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic btb_walk_t btb_walk(btb_list_t list, logic [WinBrs-1:0] cand,
                                         logic [PushMax-1:0] cond_taken, logic [VaW-1:0] pc,
                                         logic [VaW-1:0] ras_top, logic itt_hit,
                                         logic [VaW-1:0] itt_target);
    btb_walk_t   walk;
    int unsigned n;
    logic        done;
    logic        take;
    btb_br_t     br;
    n                   = 0;
    done                = 1'b0;
    take                = 1'b0;
    br                  = '0;
    walk                = '0;
    walk.blk.pc         = pc;
    walk.blk.end_slot   = SlotW'(WinSlots - 1);
    walk.blk.taken_kind = BrNone;
    for (int b = 0; b < WinBrs; b++) begin
      br = list[b];
      if (cand[b] && !done) begin
        if (br.kind == BrCond) begin
          take                   = cond_taken[n];
          walk.blk.cond_valid[n] = 1'b1;
          walk.blk.cond_slot[n]  = br.slot;
          walk.push_bits[n]      = take;
          walk.push_cnt          = 2'(n + 1);
          if (take || n == PushMax - 1) begin
            done                = 1'b1;
            walk.blk.end_slot   = br.slot;
            walk.blk.taken      = take;
            walk.blk.taken_rvc  = br.rvc;
            walk.blk.taken_kind = BrCond;
            walk.blk.target     = {br.target, 1'b0};
          end
          n++;
        end else begin
          done                = 1'b1;
          walk.blk.end_slot   = br.slot;
          walk.blk.taken      = 1'b1;
          walk.blk.taken_rvc  = br.rvc;
          walk.blk.taken_kind = br.kind;
          walk.blk.target     = {br.target, 1'b0};
          // Targets are halfword aligned, as the return stack and indirect
          // table give them, so bit 0 is not taken from those ports
          if (br.kind == BrRet) begin
            walk.blk.target = {ras_top[VaW-1:1], 1'b0};
          end else if ((br.kind == BrIndir || br.kind == BrCall) && itt_hit) begin
            walk.blk.target = {itt_target[VaW-1:1], 1'b0};
          end
        end
      end
    end
    return walk;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The n-th conditional branch of the walk is the n-th of p2_cond_slot_o
  btb_walk_t [2**PushMax-1:0] p2_walk;
  logic      [  PushMax-1:0]  p2_taken;

  for (genvar t = 0; t < 2 ** PushMax; t++) begin : g_walk
    assign p2_walk[t] = btb_walk(p2_list, p2_cand, PushMax'(t), p2_pc_i, ras_top_i, itt_hit_i,
                                 itt_target_i);
  end

  for (genvar k = 0; k < PushMax; k++) begin : g_taken
    assign p2_taken[k] = p2_slot_taken_i[k][p2_cond_slot_o[k]];
  end

  assign p2_blk_o       = p2_walk[p2_taken].blk;
  assign p2_push_cnt_o  = p2_walk[p2_taken].push_cnt;
  assign p2_push_bits_o = p2_walk[p2_taken].push_bits;

  // Target for the FTQ
  // A not-taken block carries the return stack top at its start instead of its
  // branch target. The choice is made for every walk, so the late directions
  // still select last, and the override and the micro-BTB keep the walk's target.
  logic [2**PushMax-1:0][VaW-1:0] p2_ftq_target;

  for (genvar t = 0; t < 2 ** PushMax; t++) begin : g_ftq_target
    assign p2_ftq_target[t] = p2_walk[t].blk.taken ? p2_walk[t].blk.target :
                                                     {ras_top_i[VaW-1:1], 1'b0};
  end

  assign p2_ftq_target_o = p2_ftq_target[p2_taken];

  // METADATA
  btb_meta_t train_meta;

  cfe_ram_1r1w #(
      .Depth(Cfg.ftq_entries),
      .Width($bits(btb_meta_t))
  ) u_meta (
      .clk_i  (clk_i),
      .re_i   (train_rd_i),
      .raddr_i(train_rd_idx_i[$clog2(Cfg.ftq_entries)-1:0]),
      .rdata_o(train_meta),
      .we_i   (p2_fire_i),
      .waddr_i(p2_idx_i[$clog2(Cfg.ftq_entries)-1:0]),
      .wdata_i(p2_btb_q)
  );

  // BTB TRAINING
  // The training request and the metadata read for it are registered first,
  // because the chained inserts of the merge do not fit behind the FTQ's
  // request logic in one cycle.
  logic       train_wait;  // the merged entries wait for a way buffer
  logic       train_req_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  cfe_train_t train_req_q;
  // verilator lint_on UNUSEDSIGNAL
  btb_meta_t  train_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_req_valid_q <= 1'b0;
    end else if (!train_wait) begin
      train_req_valid_q <= train_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_i.valid) begin
      train_req_q  <= train_i;
      train_read_q <= train_meta;
    end
  end

  // The window's entries read at prediction are merged with the block's
  // outcome as one list of branches in slot order, split again into the first
  // and second entry, and each is written back only when it changes. The merge
  // and the write take one cycle each, because the chained inserts and the
  // compare do not fit in one. A window's fifth branch is not kept.
  btb_list_t  train_old;
  btb_list_t  train_new;
  btb_entry_t train_first_old;
  btb_entry_t train_second_old;
  btb_entry_t train_first;
  btb_entry_t train_second;

  always_comb begin
    cfe_pred_blk_t blk;
    logic [SlotW-1:0] pd_slot;
    logic pd_found;
    logic [WinSlots-1:0] held;
    logic end_rvc;
    btb_br_t [BtbBrs-1:0] second_kept;
    logic [SlotW-1:0] first_last;
    blk = train_req_q.blk;
    first_last = '0;
    train_first_old = train_read_q.hit ? train_read_q.entry : '0;
    train_second_old = train_read_q.second_hit ? train_read_q.second_entry : '0;
    // The first entry can change while its second entry is away, so second
    // entry branches at or below the first entry's last one are dropped and
    // the list is closed up before the merge
    second_kept = train_second_old.br;
    if (train_first_old.br[0].valid) begin
      first_last = train_first_old.br[1].valid ? train_first_old.br[1].slot :
                                                 train_first_old.br[0].slot;
      if (second_kept[0].valid && second_kept[0].slot <= first_last) begin
        second_kept[0] = second_kept[1];
        second_kept[1] = '0;
      end
      if (second_kept[0].valid && second_kept[0].slot <= first_last) begin
        second_kept[0] = '0;
      end
    end
    train_old = '0;
    if (train_first_old.br[1].valid) begin
      train_old = {second_kept, train_first_old.br};
    end else if (train_first_old.br[0].valid) begin
      train_old[BtbBrs:0] = {second_kept, train_first_old.br[0]};
    end else begin
      train_old[BtbBrs-1:0] = second_kept;
    end
    train_new = train_old;
    if (train_req_q.no_branch) begin
      train_new = btb_remove(train_new, train_req_q.no_branch_slot);
    end
    // Conditional branch lengths come from pre-decode, when it checked the block
    for (int k = 0; k < PushMax; k++) begin
      if (blk.cond_valid[k] && !(blk.taken_kind == BrCond && blk.cond_slot[k] == blk.end_slot)) begin
        train_new = btb_insert(
          train_new,
          blk.cond_slot[k],
          BrCond,
          train_req_q.pd_cond_rvc[blk.cond_slot[k]],
          train_req_q.pd_cond_mask[blk.cond_slot[k]],
          '0,
          1'b0
        );
      end
    end
    end_rvc = blk.taken_rvc;
    if (blk.taken_kind == BrCond && train_req_q.pd_cond_mask[blk.end_slot]) begin
      end_rvc = train_req_q.pd_cond_rvc[blk.end_slot];
    end
    if (blk.taken_kind != BrNone) begin
      train_new =
          btb_insert(train_new, blk.end_slot, blk.taken_kind, end_rvc, 1'b1, blk.target, blk.taken);
    end

    // Slots held after the merge
    // The mask is built from the old list and the block's own slots, beside the
    // insert chain, so the pick does not wait for the chain. It matches the merged
    // list unless the list overflowed, and a full list takes no insert.
    held = '0;
    for (int b = 0; b < WinBrs; b++) begin
      if (train_old[b].valid) begin
        held[train_old[b].slot] = 1'b1;
      end
    end
    if (train_req_q.no_branch) begin
      held[train_req_q.no_branch_slot] = 1'b0;
    end
    for (int k = 0; k < PushMax; k++) begin
      if (blk.cond_valid[k]) begin
        held[blk.cond_slot[k]] = 1'b1;
      end
    end
    if (blk.taken_kind != BrNone) begin
      held[blk.end_slot] = 1'b1;
    end

    // Lowest pre-decode branch not held
    pd_found = 1'b0;
    pd_slot  = '0;
    for (int s = WinSlots - 1; s >= 0; s--) begin
      if (train_req_q.pd_cond_mask[s] && !held[s] && SlotW'(s) >= blk.pc[4:1] &&
          SlotW'(s) < blk.end_slot) begin
        pd_found = 1'b1;
        pd_slot  = SlotW'(s);
      end
    end
    if (pd_found && !train_new[WinBrs-1].valid) begin
      train_new =
          btb_insert(train_new, pd_slot, BrCond, train_req_q.pd_cond_rvc[pd_slot], 1'b1, '0, 1'b0);
    end

    // Split
    train_first         = train_first_old;
    train_first.valid   = 1'b1;
    train_first.tag     = btb_tag(blk.pc);
    train_first.second  = 1'b0;
    train_first.br      = train_new[BtbBrs-1:0];
    train_second        = train_second_old;
    train_second.valid  = train_new[BtbBrs].valid;
    train_second.tag    = btb_tag(blk.pc);
    train_second.second = 1'b1;
    train_second.br     = train_new[WinBrs-1:BtbBrs];
  end

  // Merged entries
  // After a restart a way buffer can fill, because no write is forced. The
  // merged entries then wait in place, and the request stage waits behind
  // them. No request arrives while they wait, because a buffer fills only
  // after a cycle of the restart window in which P0 read the tables while
  // some buffer was busy, and the FTQ reads no training in such a cycle.
  logic                  train_valid_q;
  logic                  train_hit_q;
  logic                  train_second_hit_q;
  logic       [WayW-1:0] train_way_q;
  logic       [WayW-1:0] train_second_way_q;
  logic       [SetW-1:0] train_set_q;
  btb_entry_t            train_first_old_q;
  btb_entry_t            train_first_q;
  btb_entry_t            train_second_old_q;
  btb_entry_t            train_second_q;
  logic                  train_write;
  logic                  train_second_write;

  assign train_wait = train_valid_q && (!btb_room[train_way_q] || !btb_room[train_second_way_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_valid_q <= 1'b0;
    end else if (!train_wait) begin
      train_valid_q <= train_req_valid_q && !sweep_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_req_valid_q && !train_wait) begin
      train_hit_q        <= train_read_q.hit;
      train_second_hit_q <= train_read_q.second_hit;
      train_way_q        <= train_read_q.way;
      train_second_way_q <= train_read_q.second_way;
      train_set_q        <= btb_set(train_req_q.blk.pc);
      train_first_old_q  <= train_first_old;
      train_first_q      <= train_first;
      train_second_old_q <= train_second_old;
      train_second_q     <= train_second;
    end
  end

  // Write back
  assign train_write = train_valid_q && !sweep_i && !train_wait &&
                       (train_first_q != train_first_old_q || !train_hit_q) &&
                       (train_first_q.br[0].valid || train_hit_q);
  assign train_second_write = train_valid_q && !sweep_i && !train_wait && Ways > 1 &&
                              (train_second_q != train_second_old_q || !train_second_hit_q) &&
                              (train_second_q.valid || train_second_hit_q);

  for (genvar w = 0; w < Ways; w++) begin : g_btb_wr
    assign btb_wr[w] = (train_write && train_way_q == WayW'(w)) ||
                       (train_second_write && train_second_way_q == WayW'(w));
    assign btb_wr_entry[w] = (train_write && train_way_q == WayW'(w)) ? train_first_q :
                             train_second_q;
  end
  assign btb_wr_set = train_set_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_btb_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p2_valid_i && p2_btb_q.hit && p2_btb_q.entry.br[1].valid |->
      p2_btb_q.entry.br[0].valid && p2_btb_q.entry.br[0].slot < p2_btb_q.entry.br[1].slot);
  a_btb_second_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p2_valid_i && p2_btb_q.second_hit && p2_btb_q.second_entry.br[1].valid |->
      p2_btb_q.second_entry.br[0].valid &&
      p2_btb_q.second_entry.br[0].slot < p2_btb_q.second_entry.br[1].slot);
  a_btb_entries_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_write && train_second_write |-> train_way_q != train_second_way_q);
  a_btb_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(btb_wr) <= 2);
  a_btb_no_request_in_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_wait |-> !train_i.valid);
  a_btb_no_stall_read_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_first_i |-> !stall_o);
`endif

endmodule
