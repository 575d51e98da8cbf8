// Directed checks of the indirect target table, the return stack and one banked predictor table.
module tb_pred_parts
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
(
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam cfe_cfg_t Cfg = CfeDefaultCfg;
  localparam int unsigned SweepW = $clog2(Cfg.sweep_cycles);
  localparam logic [VaW-1:0] IndirPc = 48'h0000_8001_2340;
  localparam logic [VaW-1:0] IndirTarget = 48'h0000_8004_5678;
  localparam cfe_fold_t IndirFold = 10'h2b3;

  localparam int unsigned TableDepth = 16;
  localparam int unsigned TableW = 8;
  localparam int unsigned TableAddrW = $clog2(TableDepth);
  localparam logic [TableW-1:0] TableSweep = 8'h5a;
  localparam int unsigned TableRounds = 200;

  logic                        rst_n;
  int                          errors;

  // RETURN AND INDIRECT PREDICTOR
  logic                        sweep;
  logic          [ SweepW-1:0] sweep_addr;
  logic          [    VaW-1:0] p0_pc;
  logic                        p0_req;
  logic                        p0_en;
  logic                        p0_go;
  logic                        p1_go;
  cfe_fold_t                   fold;
  logic                        p2_fire;
  logic          [FtqIdxW-1:0] p2_idx;
  cfe_pred_blk_t               p2_blk;
  logic                        itt_hit;
  logic          [    VaW-1:0] itt_target;
  logic                        train_rd;
  logic          [FtqIdxW-1:0] train_rd_idx;
  cfe_train_t                  train;
  logic          [    VaW-1:0] ras_top;
  logic          [    VaW-1:0] ras_below;
  logic          [    VaW-1:0] ras_third;
  logic                        kill;
  cfe_repair_t                 repair;
  logic                        ckpt_rd;
  logic          [FtqIdxW-1:0] ckpt_rd_idx;
  logic          [    VaW-1:0] ckpt_top;

  cfe_rasind #(
      .Cfg(Cfg)
  ) u_rasind (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .sweep_i       (sweep),
      .sweep_addr_i  (sweep_addr),
      .stall_o       (),
      .read_first_i  (1'b0),
      .train_busy_o  (),
      .p0_pc_i       (p0_pc),
      .p0_req_i      (p0_req),
      .p0_en_i       (p0_en),
      .p0_go_i       (p0_go),
      .p1_go_i       (p1_go),
      .itt_fold_i    (fold),
      .ras_top_o     (ras_top),
      .ras_below_o   (ras_below),
      .ras_third_o   (ras_third),
      .p2_fire_i     (p2_fire),
      .p2_idx_i      (p2_idx),
      .p2_blk_i      (p2_blk),
      .itt_hit_o     (itt_hit),
      .itt_target_o  (itt_target),
      .kill_i        (kill),
      .repair_i      (repair),
      .ckpt_rd_i     (ckpt_rd),
      .ckpt_rd_idx_i (ckpt_rd_idx),
      .ckpt_top_o    (ckpt_top),
      .train_rd_i    (train_rd),
      .train_rd_idx_i(train_rd_idx),
      .train_i       (train)
  );

  task automatic rasind_idle();
    p0_req   = 1'b0;
    p0_en    = 1'b0;
    p0_go    = 1'b0;
    p1_go    = 1'b0;
    p2_fire  = 1'b0;
    train_rd = 1'b0;
    train    = '0;
    repair   = '0;
    ckpt_rd  = 1'b0;
  endtask

  // One block through P0 to P2, with the P2 result checked before it leaves
  task automatic indirect_lookup(input cfe_fold_t lookup_fold, input logic expect_hit,
                                 input string what);
    rasind_idle();
    p0_pc  = IndirPc;
    fold   = lookup_fold;
    p0_req = 1'b1;
    p0_en  = 1'b1;
    p0_go  = 1'b1;
    @(negedge clk_i);
    rasind_idle();
    p1_go = 1'b1;
    @(negedge clk_i);
    rasind_idle();
    if (itt_hit !== expect_hit || (expect_hit && itt_target !== IndirTarget)) begin
      errors++;
      $display("ERROR indirect table %s: hit %b target %h, expected hit %b target %h", what,
               itt_hit, itt_target, expect_hit, IndirTarget);
    end
    p2_fire           = 1'b1;
    p2_idx            = FtqIdxW'(5);
    p2_blk            = '0;
    p2_blk.pc         = IndirPc;
    p2_blk.end_slot   = SlotW'(3);
    p2_blk.taken      = 1'b1;
    p2_blk.taken_kind = BrIndir;
    p2_blk.target     = 48'h0000_8000_0100;
    @(negedge clk_i);
    rasind_idle();
  endtask

  // Commit of the block with its resolved target after a mispredict
  task automatic indirect_train();
    rasind_idle();
    train_rd     = 1'b1;
    train_rd_idx = FtqIdxW'(5);
    @(negedge clk_i);
    rasind_idle();
    train.valid          = 1'b1;
    train.ftq_idx        = FtqIdxW'(5);
    train.blk.pc         = IndirPc;
    train.blk.end_slot   = SlotW'(3);
    train.blk.taken      = 1'b1;
    train.blk.taken_kind = BrIndir;
    train.blk.target     = IndirTarget;
    train.corrected      = 1'b1;
    train.mispredict     = 1'b1;
    @(negedge clk_i);
    rasind_idle();
    repeat (4) @(negedge clk_i);
  endtask

  // RETURN STACK
  // The model keeps the predicted path's stack as its entries by depth, each
  // with the P2 number of the block that pushed it, and a full copy of them as
  // the checkpoint of every block. A plain 32-entry stack is written at commit
  // at the depth of the committing call. An entry of a committed block may read
  // either its own value or the plain stack's value at its depth, an entry of a
  // block dropped without repair may read anything, and every other entry must
  // read its own value.
  localparam int RasDepth = int'(Cfg.ras_entries);
  localparam int FtqN = int'(Cfg.ftq_entries);
  localparam int RasCycles = 30000;

  typedef struct {
    logic [VaW-1:0] value;
    longint         seq;
  } ras_item_t;

  typedef struct {
    int idx;
    longint seq;
    logic [VaW-1:0] pc;
    int slot;
    logic rvc;
    cfe_br_e kind;
    ras_item_t stack[int];
    int depth;
    int fired;  // cycle of its P2
    logic goal;  // committed by the back end, so it survives a redirect without repair
    logic training;
  } ras_blk_t;

  typedef struct {
    logic           care;
    logic [VaW-1:0] value;
    logic [VaW-1:0] plain;
    logic           committed;
  } ras_expect_t;

  ras_item_t ras_stack[int];  // by depth, valid below ras_depth
  ras_item_t ras_saved[int];
  int ras_depth;
  int ras_saved_depth;
  ras_blk_t ras_blocks[$];
  logic [VaW-1:0] ras_plain[RasDepth];
  bit ras_dropped[longint];
  longint ras_seq;
  longint ras_committed;
  int ras_next_idx;
  int ras_repair_wait;  // cycles left before P2 may fire again
  logic ras_restored;  // the cycle after a repair, only the top is checked
  logic ras_train_due;
  logic ras_train_hold;  // commits go on, training waits
  ras_blk_t ras_train_blk;
  logic ras_ckpt_due;
  ras_expect_t ras_ckpt_expect;
  int ras_last_repair;  // cycle of the latest repair
  longint ras_last_repair_seq;
  int ras_cycle;

  int ras_checks;
  int ras_first_checks[3];  // P0 top in the repair cycle: no replay, call, return
  int ras_three_ret_call;  // wrong paths that returned three times and then called
  int ras_deep_checks;  // entries more than 32 below the top
  int ras_nested;  // repairs of an older block soon after another repair
  int ras_kills;
  int ras_ckpt_checks;

  // The return address of a call ending a block
  function automatic logic [VaW-1:0] ras_return_of(logic [VaW-1:0] pc, int slot, logic rvc);
    return {pc[VaW-1:5], 4'(slot), 1'b0} + (rvc ? VaW'(2) : VaW'(4));
  endfunction

  // Committed stack entry of a depth, which wraps below zero like the stack
  function automatic int ras_index(int depth);
    return ((depth % RasDepth) + RasDepth) % RasDepth;
  endfunction

  function automatic ras_expect_t ras_expect_at(int pos);
    ras_expect_t result;
    ras_item_t   item;
    int          depth;
    result = '{care: 1'b0, value: '0, plain: '0, committed: 1'b0};
    depth  = ras_depth - 1 - pos;
    if (!ras_stack.exists(depth)) begin
      return result;
    end
    item             = ras_stack[depth];
    result.care      = !ras_dropped.exists(item.seq);
    result.value     = item.value;
    result.committed = (item.seq <= ras_committed);
    result.plain     = ras_plain[ras_index(depth)];
    return result;
  endfunction

  task automatic ras_compare(input logic [VaW-1:0] actual, input ras_expect_t expect_value,
                             input string what);
    if (!expect_value.care) begin
      return;
    end
    ras_checks++;
    if (actual !== expect_value.value &&
        !(expect_value.committed && actual === expect_value.plain)) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR return stack cycle %0d: %s %h, expected %h%s", ras_cycle, what, actual,
                 expect_value.value, expect_value.committed ? " or the committed stack's" : "");
      end
    end
  endtask

  task automatic ras_check_outputs();
    ras_compare(ras_top, ras_expect_at(0), "top");
    if (!ras_restored) begin
      ras_compare(ras_below, ras_expect_at(1), "second entry");
      ras_compare(ras_third, ras_expect_at(2), "third entry");
      if (ras_depth > RasDepth) begin
        ras_deep_checks++;
      end
    end
    if (ras_ckpt_due) begin
      ras_ckpt_checks++;
      ras_compare(ckpt_top, ras_ckpt_expect, "checkpoint top read by the FTQ");
    end
  endtask

  // P2 block with a call, a return or neither
  task automatic ras_fire(input cfe_br_e kind);
    ras_blk_t blk;
    blk.idx      = ras_next_idx;
    blk.seq      = ras_seq;
    blk.pc       = {16'h0000, 8'h80, 4'(ras_seq % 7), 15'($urandom()), 5'd0};
    blk.slot     = (kind == BrNone) ? WinSlots - 1 : $urandom_range(0, WinSlots - 1);
    blk.rvc      = $urandom_range(0, 1);
    blk.kind     = kind;
    blk.stack    = ras_stack;
    blk.depth    = ras_depth;
    blk.fired    = ras_cycle;
    blk.goal     = 1'b0;
    blk.training = 1'b0;
    ras_seq++;
    ras_next_idx = (ras_next_idx + 1) % FtqN;
    ras_blocks.push_back(blk);

    p2_fire           = 1'b1;
    p2_idx            = FtqIdxW'(blk.idx);
    p2_blk            = '0;
    p2_blk.pc         = blk.pc;
    p2_blk.end_slot   = SlotW'(blk.slot);
    p2_blk.taken      = (kind != BrNone);
    p2_blk.taken_rvc  = blk.rvc;
    p2_blk.taken_kind = kind;
    if (kind == BrCall) begin
      ras_stack[ras_depth] = '{value: ras_return_of(blk.pc, blk.slot, blk.rvc), seq: blk.seq};
      ras_depth++;
    end else if (kind == BrRet) begin
      ras_depth--;
    end
  endtask

  // Repair of a held block, replaying a call, a return or neither
  task automatic ras_repair(input int pos, input cfe_br_e kind);
    ras_blk_t blk;
    int       depth;
    int       low;
    logic     returned;
    blk = ras_blocks[pos];

    // Three returns below the checkpoint and then a call on the dropped path
    depth = blk.depth;
    low = depth;
    returned = 1'b0;
    for (int b = pos; b < ras_blocks.size(); b++) begin
      if (ras_blocks[b].kind == BrRet) begin
        depth--;
        low = (depth < low) ? depth : low;
        returned = returned || (low <= blk.depth - 3);
      end else if (ras_blocks[b].kind == BrCall) begin
        if (returned) begin
          ras_three_ret_call++;
          break;
        end
        depth++;
      end
    end
    if (ras_cycle - ras_last_repair < 8 && blk.seq < ras_last_repair_seq) begin
      ras_nested++;
    end
    ras_last_repair = ras_cycle;
    ras_last_repair_seq = blk.seq;

    while (ras_blocks.size() > pos + 1) begin
      void'(ras_blocks.pop_back());
    end
    blk.kind        = kind;
    blk.slot        = $urandom_range(0, WinSlots - 1);
    blk.rvc         = $urandom_range(0, 1);
    ras_stack       = blk.stack;
    ras_depth       = blk.depth;
    repair          = '0;
    repair.valid    = 1'b1;
    repair.ftq_idx  = FtqIdxW'(blk.idx);
    repair.slot     = SlotW'(blk.slot);
    repair.ras_push = (kind == BrCall);
    repair.ras_pop  = (kind == BrRet);
    repair.ras_addr = ras_return_of(blk.pc, blk.slot, blk.rvc);
    if (kind == BrCall) begin
      ras_stack[ras_depth] = '{value: repair.ras_addr, seq: blk.seq};
      ras_depth++;
      ras_first_checks[1]++;
    end else if (kind == BrRet) begin
      ras_depth--;
      ras_first_checks[2]++;
    end else begin
      ras_first_checks[0]++;
    end
    ras_blocks[pos] = blk;
    ras_next_idx = (blk.idx + 1) % FtqN;
    ras_repair_wait = 2;
  endtask

  // Back-end redirect on a block the FTQ does not hold: every block not yet
  // committed is dropped without a repair
  task automatic ras_kill();
    int keep;
    keep = 0;
    while (keep < ras_blocks.size() && ras_blocks[keep].goal) begin
      keep++;
    end
    if (keep < ras_blocks.size()) begin
      ras_next_idx = ras_blocks[keep].idx;
    end
    while (ras_blocks.size() > keep) begin
      ras_dropped[ras_blocks[$].seq] = 1'b1;
      void'(ras_blocks.pop_back());
    end
    for (longint s = ras_committed + 1; s < ras_seq; s++) begin
      if (!ras_dropped.exists(s)) begin
        ras_dropped[s] = 1'b1;
      end
    end
    kill = 1'b1;
    ras_kills++;
    ras_repair_wait = 2;
  endtask

  // Commit of the next block by the back end, never in the cycle of its P2
  task automatic ras_commit();
    for (int b = 0; b < ras_blocks.size(); b++) begin
      if (!ras_blocks[b].goal && ras_blocks[b].fired < ras_cycle) begin
        ras_blocks[b].goal = 1'b1;
        break;
      end
    end
  endtask

  // Training of the oldest committed block: metadata read, then the request
  task automatic ras_commit_read();
    if (ras_blocks.size() == 0 || !ras_blocks[0].goal || ras_blocks[0].training ||
        ras_train_due || ras_train_hold) begin
      return;
    end
    ras_blocks[0].training = 1'b1;
    train_rd               = 1'b1;
    train_rd_idx           = FtqIdxW'(ras_blocks[0].idx);
  endtask

  task automatic ras_commit_train();
    ras_blk_t blk;
    blk                  = ras_blocks.pop_front();
    train                = '0;
    train.valid          = 1'b1;
    train.ftq_idx        = FtqIdxW'(blk.idx);
    train.blk.pc         = blk.pc;
    train.blk.end_slot   = SlotW'(blk.slot);
    train.blk.taken      = (blk.kind != BrNone);
    train.blk.taken_rvc  = blk.rvc;
    train.blk.taken_kind = blk.kind;
    ras_committed        = blk.seq;
    if (blk.kind == BrCall) begin
      ras_plain[ras_index(blk.depth)] = ras_return_of(blk.pc, blk.slot, blk.rvc);
    end
  endtask

  task automatic ras_begin_cycle();
    ras_check_outputs();
    ras_restored = 1'b0;
    ras_ckpt_due = 1'b0;
    rasind_idle();
    kill = 1'b0;
    if (ras_train_due) begin
      ras_commit_train();
      ras_train_due = 1'b0;
    end
    if (ras_repair_wait > 0) begin
      ras_repair_wait--;
    end
  endtask

  // Commit, and a checkpoint top read as for a missed return
  task automatic ras_end_cycle(input int commit_pct);
    int pos;
    if ($urandom_range(0, 99) < commit_pct) begin
      ras_commit();
    end
    ras_commit_read();
    ras_train_due = train_rd;
    // The entry written at P2 in this cycle is not read before the next
    if (!repair.valid && ras_blocks.size() > int'(p2_fire) && $urandom_range(0, 3) == 0) begin
      pos             = $urandom_range(0, ras_blocks.size() - 1 - int'(p2_fire));
      ckpt_rd         = 1'b1;
      ckpt_rd_idx     = FtqIdxW'(ras_blocks[pos].idx);
      ras_saved       = ras_stack;
      ras_saved_depth = ras_depth;
      ras_stack       = ras_blocks[pos].stack;
      ras_depth       = ras_blocks[pos].depth;
      ras_ckpt_expect = ras_expect_at(0);
      ras_stack       = ras_saved;
      ras_depth       = ras_saved_depth;
      ras_ckpt_due    = 1'b1;
    end
    ras_cycle++;
    @(negedge clk_i);
  endtask

  // Oldest block a repair may name: the youngest committed one if its training
  // has not started, else the oldest one not committed. A committed block stays
  // in the FTQ, and so can be redirected, until its training request.
  function automatic int ras_first_held();
    int pos;
    pos = 0;
    while (pos < ras_blocks.size() && ras_blocks[pos].goal) begin
      pos++;
    end
    if (pos > 0 && !ras_blocks[pos-1].training) begin
      pos--;
    end
    return pos;
  endfunction

  // One cycle of random traffic, weights in percent
  task automatic ras_step(input int call_pct, input int ret_pct, input int repair_pct,
                          input int commit_pct, input int kill_permille);
    int pick;
    int pos;
    ras_begin_cycle();
    pick = $urandom_range(0, 99);
    pos  = ras_first_held();
    if (ras_repair_wait > 0) begin
    end else if ($urandom_range(0, 999) < kill_permille) begin
      ras_kill();
    end else if (pick < repair_pct && pos < ras_blocks.size()) begin
      pick = $urandom_range(0, 2);
      ras_repair($urandom_range(pos, ras_blocks.size() - 1),
                 (pick == 0) ? BrNone : (pick == 1) ? BrCall : BrRet);
      ras_restored = 1'b1;
    end else if (ras_blocks.size() < FtqN) begin
      pick = $urandom_range(0, 99);
      ras_fire((pick < call_pct) ? BrCall : (pick < call_pct + ret_pct) ? BrRet : BrNone);
    end
    ras_end_cycle(commit_pct);
  endtask

  // One directed cycle: a P2 block, or a repair of the block pos places from
  // the youngest, or nothing
  task automatic ras_fire_cycle(input cfe_br_e kind, input int commit_pct = 0);
    while (ras_blocks.size() >= FtqN) begin
      ras_idle_cycles(1, 100);
    end
    ras_begin_cycle();
    ras_fire(kind);
    ras_end_cycle(commit_pct);
  endtask

  task automatic ras_repair_cycle(input int from_youngest, input cfe_br_e kind);
    ras_begin_cycle();
    ras_repair(ras_blocks.size() - 1 - from_youngest, kind);
    ras_restored = 1'b1;
    ras_end_cycle(0);
  endtask

  task automatic ras_idle_cycles(input int cycles, input int commit_pct = 0);
    for (int c = 0; c < cycles; c++) begin
      ras_begin_cycle();
      ras_end_cycle(commit_pct);
    end
  endtask

  // Directed cases, then random traffic
  task automatic ras_run();
    ras_seq            = 0;
    ras_depth = 0;
    ras_committed      = -1;
    ras_next_idx       = 0;
    ras_repair_wait    = 0;
    ras_restored       = 1'b0;
    ras_train_due      = 1'b0;
    ras_train_hold     = 1'b0;
    ras_ckpt_due       = 1'b0;
    ras_last_repair    = -100;
    ras_cycle          = 0;
    ras_checks         = 0;
    ras_first_checks   = '{0, 0, 0};
    ras_three_ret_call = 0;
    ras_deep_checks    = 0;
    ras_nested         = 0;
    ras_kills          = 0;
    ras_ckpt_checks    = 0;
    for (int i = 0; i < RasDepth; i++) begin
      ras_plain[i] = '0;
    end

    // Six committed calls under the cases below
    for (int i = 0; i < 6; i++) begin
      ras_fire_cycle(BrCall);
    end
    ras_idle_cycles(20, 100);

    // Wrong path that returns three times and then calls
    ras_fire_cycle(BrNone);
    ras_fire_cycle(BrRet);
    ras_fire_cycle(BrRet);
    ras_fire_cycle(BrRet);
    ras_fire_cycle(BrCall);
    ras_fire_cycle(BrNone);
    ras_repair_cycle(5, BrNone);
    ras_idle_cycles(2);
    for (int i = 0; i < 5; i++) begin
      ras_fire_cycle(BrRet);
    end

    // Repairs whose replay pops and pushes, with returns right behind them
    for (int i = 0; i < 4; i++) begin
      ras_fire_cycle(BrCall);
    end
    ras_fire_cycle(BrNone);
    ras_fire_cycle(BrCall);
    ras_repair_cycle(1, BrRet);
    ras_idle_cycles(2);
    ras_fire_cycle(BrRet);
    ras_fire_cycle(BrRet);
    ras_fire_cycle(BrCall);
    ras_repair_cycle(0, BrCall);
    ras_idle_cycles(2);
    ras_fire_cycle(BrRet);
    ras_fire_cycle(BrRet);
    ras_fire_cycle(BrRet);

    // Nested: a younger block repaired, then an older one in the next cycle
    for (int i = 0; i < 6; i++) begin
      ras_fire_cycle((i % 2 == 0) ? BrCall : BrNone);
    end
    for (int i = 0; i < 4; i++) begin
      ras_fire_cycle(BrRet);
    end
    ras_repair_cycle(1, BrCall);
    ras_repair_cycle(4, BrRet);
    ras_idle_cycles(2);
    ras_fire_cycle(BrRet);
    ras_fire_cycle(BrCall);
    ras_fire_cycle(BrRet);
    ras_fire_cycle(BrRet);

    // A repair, then a redirect without repair in the next cycle
    for (int i = 0; i < 5; i++) begin
      ras_fire_cycle(BrCall);
    end
    ras_repair_cycle(2, BrCall);
    ras_begin_cycle();
    ras_kill();
    ras_end_cycle(0);
    ras_idle_cycles(2);
    for (int i = 0; i < 6; i++) begin
      ras_fire_cycle((i < 3) ? BrCall : BrRet, 50);
    end
    ras_idle_cycles(20, 100);

    // A redirect without repair, then a repair of a committed block that has
    // not started training, whose checkpoint lies below the freed entries
    ras_train_hold = 1'b1;
    for (int i = 0; i < 7; i++) begin
      ras_fire_cycle(BrCall, (i < 4) ? 100 : 0);
    end
    ras_begin_cycle();
    ras_kill();
    ras_end_cycle(0);
    ras_repair_cycle(0, BrCall);
    ras_train_hold = 1'b0;
    ras_idle_cycles(2);
    for (int i = 0; i < 12; i++) begin
      ras_fire_cycle((i % 3 == 2) ? BrRet : BrCall, 50);
    end
    for (int i = 0; i < 12; i++) begin
      ras_fire_cycle(BrRet, 50);
    end
    ras_idle_cycles(60, 100);

    // Recursion past the committed stack and back, commits trailing by up to 48
    for (int i = 0; i < 90; i++) begin
      ras_fire_cycle(BrCall, 60);
    end
    for (int i = 0; i < 90; i++) begin
      ras_fire_cycle(BrRet, 60);
    end
    ras_idle_cycles(60, 100);

    // Random traffic, with a deep phase and redirects without repair
    for (int c = 0; c < RasCycles; c++) begin
      if ((c / 2000) % 3 == 1) begin
        ras_step(50, 30, 4, 45, 1);
      end else if ((c / 2000) % 3 == 2) begin
        ras_step(30, 50, 4, 45, 1);
      end else begin
        ras_step(35, 35, 6, 60, 1);
      end
    end
    ras_idle_cycles(70, 100);

    if (ras_first_checks[0] == 0 || ras_first_checks[1] == 0 || ras_first_checks[2] == 0 ||
        ras_three_ret_call == 0 || ras_deep_checks == 0 || ras_nested == 0 || ras_kills == 0 ||
        ras_ckpt_checks == 0) begin
      errors++;
      $display("ERROR return stack: a case was never exercised");
    end
  endtask

  // BANKED TABLE
  // Reads run beside the training writes so that the write buffer fills and
  // drains in every order. After each round the table is left idle until the
  // buffer is empty and every row is read back against the model. Short
  // windows with reads first stand for the restart window, and no read may be
  // blocked in them. As from the FTQ, no write follows a window cycle with a
  // read while the buffer was busy.
  logic                  tbl_sweep;
  logic [TableAddrW-1:0] tbl_sweep_addr;
  logic                  tbl_rd_req;
  logic                  tbl_rd_en;
  logic [TableAddrW-1:0] tbl_rd_addr;
  logic [    TableW-1:0] tbl_rd_data;
  logic                  tbl_rd_block;
  logic                  tbl_read_first;
  logic                  tbl_held_read;  // a read in a window cycle
  logic                  tbl_wr_room;
  logic                  tbl_wr_busy;
  int                    tbl_window;
  int                    tbl_force_windows;  // window cycles that would force a write
  int                    tbl_spare;  // cycles with the third entry in use
  logic                  tbl_wr;
  logic [TableAddrW-1:0] tbl_wr_addr;
  logic [    TableW-1:0] tbl_wr_data;
  logic [    TableW-1:0] tbl_model      [TableDepth];
  int                    tbl_checks;

  cfe_pred_table #(
      .Depth    (TableDepth),
      .Width    (TableW),
      .SweepData(TableSweep)
  ) u_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .sweep_i     (tbl_sweep),
      .sweep_addr_i(tbl_sweep_addr),
      .rd_req_i    (tbl_rd_req),
      .rd_en_i     (tbl_rd_en),
      .rd_addr_i   (tbl_rd_addr),
      .rd_data_o   (tbl_rd_data),
      .rd_block_o  (tbl_rd_block),
      .read_first_i(tbl_read_first),
      .wr_valid_i  (tbl_wr),
      .wr_addr_i   (tbl_wr_addr),
      .wr_data_i   (tbl_wr_data),
      .wr_room_o   (tbl_wr_room),
      .wr_busy_o   (tbl_wr_busy)
  );

  task automatic table_idle();
    tbl_rd_req     = 1'b0;
    tbl_rd_en      = 1'b0;
    tbl_wr         = 1'b0;
    tbl_read_first = 1'b0;
  endtask

  task automatic table_round();
    int cycles;
    cycles = $urandom_range(4, 24);
    for (int c = 0; c < cycles; c++) begin
      table_idle();
      tbl_rd_req  = ($urandom_range(0, 3) != 0);
      tbl_rd_addr = TableAddrW'($urandom_range(0, TableDepth - 1));
      if (tbl_window == 0 && $urandom_range(0, 7) == 0) begin
        tbl_window = 3;
      end
      if (tbl_window > 0) begin
        tbl_window--;
        tbl_read_first = 1'b1;
        tbl_rd_req     = ($urandom_range(0, 7) != 0);
        if (u_table.count_q >= 2) begin
          tbl_force_windows++;
        end
      end
      if (!tbl_wr_room) begin
        tbl_spare++;
      end
      if (!tbl_held_read && $urandom_range(0, 1) == 0) begin
        tbl_wr                 = 1'b1;
        tbl_wr_addr            = TableAddrW'($urandom_range(0, TableDepth - 1));
        tbl_wr_data            = TableW'($urandom());
        tbl_model[tbl_wr_addr] = tbl_wr_data;
      end
      #1;
      tbl_rd_en = tbl_rd_req && !tbl_rd_block;
      if (tbl_read_first && tbl_rd_block) begin
        errors++;
        $display("ERROR banked table: read blocked with reads first");
      end
      tbl_held_read = tbl_read_first && tbl_wr_busy && tbl_rd_en;
      @(negedge clk_i);
    end
    table_idle();
    tbl_window = 0;
    tbl_held_read = 1'b0;
    repeat (3) @(negedge clk_i);
    for (int a = 0; a < int'(TableDepth); a++) begin
      tbl_rd_req  = 1'b1;
      tbl_rd_en   = 1'b1;
      tbl_rd_addr = TableAddrW'(a);
      @(negedge clk_i);
      table_idle();
      tbl_checks++;
      if (tbl_rd_data !== tbl_model[a]) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR banked table row %0d: read %h, last written %h", a, tbl_rd_data,
                   tbl_model[a]);
        end
      end
    end
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    done_o = 1'b0;
    tbl_checks = 0;
    tbl_window = 0;
    tbl_held_read = 1'b0;
    tbl_force_windows = 0;
    tbl_spare = 0;
    rst_n = 1'b0;
    sweep = 1'b1;
    sweep_addr = '0;
    p0_pc = '0;
    fold = '0;
    p2_idx = '0;
    p2_blk = '0;
    train_rd_idx = '0;
    repair = '0;
    kill = 1'b0;
    ckpt_rd_idx = '0;
    rasind_idle();
    tbl_sweep = 1'b1;
    tbl_sweep_addr = '0;
    tbl_rd_addr = '0;
    tbl_wr_addr = '0;
    tbl_wr_data = '0;
    table_idle();
    for (int a = 0; a < int'(TableDepth); a++) begin
      tbl_model[a] = TableSweep;
    end
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    // Reset sweep
    for (int i = 0; i < int'(Cfg.sweep_cycles); i++) begin
      sweep_addr = SweepW'(i);
      tbl_sweep_addr = TableAddrW'(i);
      tbl_sweep = (i < int'(TableDepth));
      @(negedge clk_i);
    end
    sweep = 1'b0;
    tbl_sweep = 1'b0;

    // Indirect target learned at commit, then hit with the same history only
    indirect_lookup(IndirFold, 1'b0, "before training");
    indirect_train();
    indirect_lookup(IndirFold, 1'b1, "after training");
    indirect_lookup(IndirFold ^ 10'h155, 1'b0, "with another history");
    ras_run();

    for (int r = 0; r < int'(TableRounds); r++) begin
      table_round();
    end
    if (tbl_force_windows == 0 || tbl_spare == 0) begin
      errors++;
      $display("ERROR banked table: no window met a buffer that forces, or no third entry used");
    end

    $display(
        "pred parts: indirect table lookups 3, return stack checks %0d, banked table rows checked %0d, window cycles that would force %0d, cycles with a third entry %0d, errors %0d",
        ras_checks, tbl_checks, tbl_force_windows, tbl_spare, errors);
    $display(
        "pred parts: return stack repairs replaying nothing, a call, a return %0d %0d %0d, three returns and a call %0d, nested %0d, deep %0d, without repair %0d, checkpoint reads %0d",
        ras_first_checks[0], ras_first_checks[1], ras_first_checks[2], ras_three_ret_call,
        ras_nested, ras_deep_checks, ras_kills, ras_ckpt_checks);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
