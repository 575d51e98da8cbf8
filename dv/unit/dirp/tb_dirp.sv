// Direction predictor testbench: speculative history against a correct-path model.
module tb_dirp;
  import cfe_pkg::*;
  import cfe_pred_pkg::*;

  localparam cfe_cfg_t Cfg = CfeDefaultCfg;
  localparam int unsigned SweepW = $clog2(Cfg.sweep_cycles);
  localparam int unsigned FtqN = Cfg.ftq_entries;
  localparam int unsigned Tables = 6;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned LoopCycles = 12000;
  localparam int unsigned LenCycles = 20000;
  localparam int unsigned CallCycles = 8000;
  localparam int unsigned PairCycles = 4000;

  // History lengths and fold widths of the specification
  localparam int HistLen[Tables] = '{5, 10, 22, 48, 110, 256};
  localparam int FoldWidth[3] = '{9, 8, 7};
  localparam int MaxHist = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic                                     sweep;
  logic        [  SweepW-1:0]               sweep_addr;
  logic                                     stall;
  logic                                     buf_full;
  logic        [     VaW-1:0]               p0_pc;
  logic                                     p0_req;
  logic                                     p0_en;
  logic                                     p0_go;
  logic                                     p1_go;
  logic                                     flush;
  logic                                     flush_q;
  logic                                     p0_loop_exit;
  logic        [   SlotW-1:0]               p0_loop_slot;
  cfe_fold_t                                itt_fold;
  logic                                     p2_fire;
  logic        [ FtqIdxW-1:0]               p2_idx;
  logic        [ PushMax-1:0][   SlotW-1:0] p2_cond_slot;
  logic        [ PushMax-1:0][WinSlots-1:0] p2_slot_taken;
  logic        [WinSlots-1:0]               p2_slot_loop;
  logic        [         1:0]               p2_push_cnt;
  logic        [ PushMax-1:0]               p2_push_bits;
  cfe_repair_t                              repair;
  logic                                     train_rd;
  logic        [ FtqIdxW-1:0]               train_rd_idx;
  cfe_train_t                               train;
  logic                                     p0_want;
  logic                                     p0_reach;
  logic                                     read_first;
  logic                                     train_busy;
  logic                                     held_lookup;  // window read with a busy buffer
  logic                                     held_lookup_q;
  int                                       window_left;
  int                                       n_window_force;  // window cycles that would force
  int                                       n_spare;  // cycles with a buffer in its third entry

  assign p0_req = p0_want && !sweep;
  assign p0_en  = p0_req && !stall;
  assign stall  = buf_full && p0_req;

  // The flush reaches the unit a cycle late, registered as in the top
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  cfe_dirp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sweep_i        (sweep),
      .sweep_addr_i   (sweep_addr),
      .stall_o        (buf_full),
      .read_first_i   (read_first),
      .train_busy_o   (train_busy),
      .p0_pc_i        (p0_pc),
      .p0_req_i       (p0_req),
      .p0_en_i        (p0_en),
      .p0_go_i        (p0_go),
      .p1_go_i        (p1_go),
      .flush_i        (flush_q),
      .p0_loop_reach_i(p0_reach),
      .p0_loop_exit_o (p0_loop_exit),
      .p0_loop_slot_o (p0_loop_slot),
      .itt_fold_o     (itt_fold),
      .p2_fire_i      (p2_fire),
      .p2_idx_i       (p2_idx),
      .p2_cond_slot_i (p2_cond_slot),
      .p2_slot_taken_o(p2_slot_taken),
      .p2_slot_loop_o (p2_slot_loop),
      .p2_push_cnt_i  (p2_push_cnt),
      .p2_push_bits_i (p2_push_bits),
      .repair_i       (repair),
      .train_rd_i     (train_rd),
      .train_rd_idx_i (train_rd_idx),
      .train_i        (train)
  );

  // WHOLE PREDICTION SIDE
  logic side_done;
  int   side_errors;
  int   side_retired;
  int   side_blocks;
  int   side_overrides;
  logic small_done;
  int   small_errors;
  int   small_retired;
  int   small_blocks;
  int   small_overrides;
  logic loop_done;
  int   loop_errors;
  int   loop_retired;
  int   loop_blocks;
  int   loop_overrides;
  int   loop_mispredicts;
  int   side_mispredicts;
  int   loop_runs;
  int   loop_exit_overrides;
  logic len_done;
  int   len_errors;
  int   len_retired;
  logic pair_done;
  int   pair_errors;
  int   pair_retired;

  tb_pred_side #(
      .Cfg(CfeDefaultCfg)
  ) u_side (
      .clk_i           (clk),
      .done_o          (side_done),
      .errors_o        (side_errors),
      .retired_o       (side_retired),
      .blocks_o        (side_blocks),
      .overrides_o     (side_overrides),
      .mispredicts_o   (side_mispredicts),
      .exit_runs_o     (),
      .exit_overrides_o(),
      .ret_overrides_o ()
  );

  tb_pred_side #(
      .Cfg(CfeSmallCfg)
  ) u_small (
      .clk_i           (clk),
      .done_o          (small_done),
      .errors_o        (small_errors),
      .retired_o       (small_retired),
      .blocks_o        (small_blocks),
      .overrides_o     (small_overrides),
      .mispredicts_o   (),
      .exit_runs_o     (),
      .exit_overrides_o(),
      .ret_overrides_o ()
  );

  // Pre-decode slot write-back, with the length check of each block end
  tb_pred_side #(
      .Cfg   (CfeDefaultCfg),
      .Cycles(LenCycles),
      .SlotWb(1'b1)
  ) u_len (
      .clk_i           (clk),
      .done_o          (len_done),
      .errors_o        (len_errors),
      .retired_o       (len_retired),
      .blocks_o        (),
      .overrides_o     (),
      .mispredicts_o   (),
      .exit_runs_o     (),
      .exit_overrides_o(),
      .ret_overrides_o ()
  );

  // Two never-taken branches in one window, both learned from pre-decode
  tb_pred_side #(
      .Cfg     (CfeDefaultCfg),
      .Cycles  (PairCycles),
      .PairProg(1'b1),
      .SlotWb  (1'b1)
  ) u_pair (
      .clk_i           (clk),
      .done_o          (pair_done),
      .errors_o        (pair_errors),
      .retired_o       (pair_retired),
      .blocks_o        (),
      .overrides_o     (),
      .mispredicts_o   (),
      .exit_runs_o     (),
      .exit_overrides_o(),
      .ret_overrides_o ()
  );

  // Loop kernel: counted loop exits must cost no override after warm-up
  tb_pred_side #(
      .Cfg     (CfeDefaultCfg),
      .Cycles  (LoopCycles),
      .LoopProg(1'b1)
  ) u_loop (
      .clk_i           (clk),
      .done_o          (loop_done),
      .errors_o        (loop_errors),
      .retired_o       (loop_retired),
      .blocks_o        (loop_blocks),
      .overrides_o     (loop_overrides),
      .mispredicts_o   (loop_mispredicts),
      .exit_runs_o     (loop_runs),
      .exit_overrides_o(loop_exit_overrides),
      .ret_overrides_o ()
  );

  // Call kernel: a return right behind its call must cost no override
  logic call_done;
  int   call_errors;
  int   call_retired;
  int   call_mispredicts;
  int   call_ret_overrides;

  tb_pred_side #(
      .Cfg     (CfeDefaultCfg),
      .Cycles  (CallCycles),
      .CallProg(1'b1)
  ) u_call (
      .clk_i           (clk),
      .done_o          (call_done),
      .errors_o        (call_errors),
      .retired_o       (call_retired),
      .blocks_o        (),
      .overrides_o     (),
      .mispredicts_o   (call_mispredicts),
      .exit_runs_o     (),
      .exit_overrides_o(),
      .ret_overrides_o (call_ret_overrides)
  );

  // INDIRECT TABLE AND BANKED TABLE
  logic parts_done;
  int   parts_errors;

  tb_pred_parts u_parts (
      .clk_i   (clk),
      .done_o  (parts_done),
      .errors_o(parts_errors)
  );

  // Rate budget: each override costs 2 bubbles and each mispredict about 10
  // cycles, so steady loop code must keep both rare to reach 5.5 micro-ops per
  // cycle. The synthetic program overflows the micro-BTB and gets a loose bound.
  localparam int LoopOverrideLimit = 20;
  localparam int LoopMispredictLimit = 20;
  localparam int SideMispredictLimit = 80;

  function automatic int per_thousand(int count, int total);
    return (count * 1000 + total / 2) / ((total > 0) ? total : 1);
  endfunction

  // CORRECT-PATH MODEL
  // Every block that passed P2 and was not dropped, oldest first, with the
  // conditional branches it holds and the bits it pushed.
  typedef struct {
    int idx;
    int n;
    int slot[2];
    bit bits[2];
    int end_slot;
  } block_t;

  block_t blocks     [$];
  bit     hist       [$];  // index 0 is the newest bit
  int     next_idx;
  int     errors;
  int     checks;
  int     n_fire;
  int     n_repair;
  int     n_override;
  int     n_commit;

  function automatic bit [FoldW-1:0] model_fold(int len, int width);
    bit [FoldW-1:0] result;
    result = '0;
    for (int i = 0; i < len && i < hist.size(); i++) begin
      result[i%width] ^= hist[i];
    end
    return result;
  endfunction

  function automatic void model_push(bit value);
    hist.push_front(value);
    if (hist.size() > 4 * MaxHist) begin
      void'(hist.pop_back());
    end
  endfunction

  // Drops blocks younger than position pos and the bits of block pos itself
  function automatic void model_truncate(int pos);
    while (blocks.size() > pos) begin
      block_t b;
      b = blocks.pop_back();
      for (int k = 0; k < b.n; k++) begin
        void'(hist.pop_front());
      end
    end
  endfunction

  task automatic check_state(string where);
    bit [FoldW-1:0] expect_fold;
    checks++;
    for (int t = 0; t < Tables; t++) begin
      for (int f = 0; f < 3; f++) begin
        expect_fold = model_fold(HistLen[t], FoldWidth[f]);
        if (u_dut.u_ghist.folds_q[t][f] !== expect_fold) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR %s cycle %0t table %0d fold %0d: rtl %h model %h", where, $time, t, f,
                     u_dut.u_ghist.folds_q[t][f], expect_fold);
          end
        end
      end
    end
    for (int i = 0; i < MaxHist && i < hist.size(); i++) begin
      if (u_dut.u_ghist.hist_q[9'(u_dut.u_ghist.ptr_q+9'(i))] !== hist[i]) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR %s cycle %0t history bit %0d: rtl %b model %b", where, $time, i,
                   u_dut.u_ghist.hist_q[9'(u_dut.u_ghist.ptr_q+9'(i))], hist[i]);
        end
        break;
      end
    end
  endtask

  // The lookup in the cycle after a repair request sees the repaired folds
  task automatic check_bypass();
    bit [FoldW-1:0] expect_fold;
    checks++;
    for (int t = 0; t < Tables; t++) begin
      for (int f = 0; f < 3; f++) begin
        expect_fold = model_fold(HistLen[t], FoldWidth[f]);
        if (u_dut.u_ghist.folds_o[t][f] !== expect_fold) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR bypass cycle %0t table %0d fold %0d: rtl %h model %h", $time, t, f,
                     u_dut.u_ghist.folds_o[t][f], expect_fold);
          end
        end
      end
    end
  endtask

  // STIMULUS
  task automatic idle_inputs();
    p0_want      = 1'b0;
    p0_reach     = 1'b0;
    p0_go        = 1'b0;
    p1_go        = 1'b0;
    flush        = 1'b0;
    p2_fire      = 1'b0;
    p2_cond_slot = '0;
    p2_push_cnt  = '0;
    p2_push_bits = '0;
    repair       = '0;
    train_rd     = 1'b0;
    train        = '0;
  endtask

  // A random block: up to two conditional branches, ending at a taken one or
  // at the second one
  task automatic fire_block();
    block_t b;
    int     n_cond;
    int     s0;
    int     s1;
    n_cond = $urandom_range(0, 2);
    s0 = $urandom_range(0, 14);
    s1 = $urandom_range(s0 + 1, 15);
    b.idx = next_idx;
    b.n = 0;
    b.end_slot = WinSlots - 1;
    p2_cond_slot = '0;
    p2_push_bits = '0;
    for (int k = 0; k < n_cond; k++) begin
      b.slot[k] = (k == 0) ? s0 : s1;
      b.bits[k] = $urandom_range(0, 1);
      p2_cond_slot[k] = SlotW'(b.slot[k]);
      p2_push_bits[k] = b.bits[k];
      b.n++;
      if (b.bits[k] || k == 1) begin
        b.end_slot = b.slot[k];
        break;
      end
    end
    p2_fire     = 1'b1;
    p2_idx      = FtqIdxW'(b.idx);
    p2_push_cnt = 2'(b.n);
    blocks.push_back(b);
    for (int k = 0; k < b.n; k++) begin
      model_push(b.bits[k]);
    end
    next_idx = (next_idx + 1) % FtqN;
    n_fire++;
  endtask

  // Redirect on a random live block at a random instruction of it: the
  // branches before the instruction keep their not-taken bit, the instruction
  // pushes its actual direction if it is a conditional branch.
  task automatic repair_block();
    int     pos;
    int     slot;
    bit     is_cond;
    bit     taken;
    block_t b;
    int     cnt;
    bit     bits    [2];
    int     slots   [2];
    pos = $urandom_range(0, blocks.size() - 1);
    b = blocks[pos];
    slot = $urandom_range(0, b.end_slot);
    is_cond = $urandom_range(0, 1);
    taken = $urandom_range(0, 1);
    cnt = 0;
    for (int k = 0; k < b.n; k++) begin
      if (b.slot[k] < slot) begin
        bits[cnt]  = 1'b0;
        slots[cnt] = b.slot[k];
        cnt++;
      end
    end
    if (is_cond && cnt < 2) begin
      bits[cnt]  = taken;
      slots[cnt] = slot;
      cnt++;
    end
    repair          = '0;
    repair.valid    = 1'b1;
    repair.ftq_idx  = FtqIdxW'(b.idx);
    repair.hist_cnt = 2'(cnt);
    repair.slot     = SlotW'(slot);
    repair.is_cond  = is_cond;
    repair.taken    = taken;
    for (int k = 0; k < cnt; k++) begin
      repair.hist_bits[k] = bits[k];
    end
    model_truncate(pos);
    b.n = cnt;
    for (int k = 0; k < cnt; k++) begin
      b.bits[k] = bits[k];
      b.slot[k] = slots[k];
    end
    b.end_slot = slot;
    blocks.push_back(b);
    for (int k = 0; k < cnt; k++) begin
      model_push(bits[k]);
    end
    next_idx = (b.idx + 1) % FtqN;
    n_repair++;
  endtask

  // LOOP PREDICTOR DIRECTED
  // A loop entry trained at commit alone, right after a reset that found the
  // P2 stage holding an iteration of entry 0, and then a loop that runs past
  // the committed count's range.
  localparam logic [VaW-1:0] LoopPc = 48'h0000_8003_0040;
  localparam int LoopSlot = 6;
  localparam int LoopCountMax = 1023;
  int loop_directed_errors;

  task automatic loop_train_at(logic [VaW-1:0] pc, int slot, logic mispredict, logic taken);
    train                  = '0;
    train.valid            = 1'b1;
    train.blk.pc           = pc;
    train.blk.cond_valid   = 2'b01;
    train.blk.cond_slot[0] = SlotW'(slot);
    train.blk.end_slot     = SlotW'(slot);
    train.blk.taken_kind   = BrCond;
    train.blk.taken        = taken;
    train.mispredict       = mispredict;
    @(negedge clk);
    train = '0;
  endtask

  task automatic loop_train(logic mispredict, logic taken);
    loop_train_at(LoopPc, LoopSlot, mispredict, taken);
  endtask

  task automatic loop_expect_exit(logic expect_exit, string what);
    p0_pc = LoopPc;
    #1;
    if (p0_loop_exit !== expect_exit || (expect_exit && p0_loop_slot !== SlotW'(LoopSlot))) begin
      loop_directed_errors++;
      $display("ERROR loop predictor %s: exit mark %b slot %0d, expected %b slot %0d", what,
               p0_loop_exit, p0_loop_slot, expect_exit, LoopSlot);
    end
    @(negedge clk);
  endtask

  task automatic loop_expect_at(logic [VaW-1:0] pc, logic expect_exit, int expect_slot,
                                string what);
    p0_pc = pc;
    #1;
    if (p0_loop_exit !== expect_exit || (expect_exit && p0_loop_slot !== SlotW'(expect_slot))) begin
      loop_directed_errors++;
      $display("ERROR loop predictor %s: exit mark %b slot %0d, expected %b slot %0d", what,
               p0_loop_exit, p0_loop_slot, expect_exit, expect_slot);
    end
    @(negedge clk);
  endtask

  // Two loop branches of one window
  // The far branch takes entry 0 and the near one entry 1, so that entry
  // order and slot order disagree. Both reach full confidence with a trip
  // count of zero, and a block must follow the first branch it reaches.
  localparam int NearSlot = 3;
  localparam int FarSlot = 10;

  task automatic loop_two_in_window();
    idle_inputs();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    loop_train_at(LoopPc, FarSlot, 1'b1, 1'b0);
    loop_train_at(LoopPc, NearSlot, 1'b1, 1'b0);
    for (int i = 0; i < 3; i++) begin
      loop_train_at(LoopPc + VaW'(2 * (NearSlot + 1)), FarSlot, 1'b0, 1'b0);
    end
    for (int i = 0; i < 3; i++) begin
      loop_train_at(LoopPc, NearSlot, 1'b0, 1'b0);
    end

    loop_expect_at(LoopPc, 1'b1, NearSlot, "from the window start");
    loop_expect_at(LoopPc + VaW'(2 * NearSlot), 1'b1, NearSlot, "from the near branch");
    loop_expect_at(LoopPc + VaW'(2 * (NearSlot + 1)), 1'b1, FarSlot, "past the near branch");
    loop_expect_at(LoopPc + VaW'(2 * (FarSlot + 1)), 1'b0, 0, "past both branches");
  endtask

  task automatic loop_directed();
    idle_inputs();
    sweep = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Leave an iteration of entry 0 in P2
    p0_pc    = LoopPc;
    p0_reach = 1'b1;
    p0_go    = 1'b1;
    @(negedge clk);
    idle_inputs();
    p1_go = 1'b1;
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Exit that allocates, then three exits at the trip count of zero
    loop_train(1'b1, 1'b0);
    for (int i = 0; i < 3; i++) begin
      loop_train(1'b0, 1'b0);
    end
    loop_expect_exit(1'b1, "after reset with a confident trip count of zero");

    // Taken outcomes past the count range drop the entry
    for (int i = 0; i <= LoopCountMax; i++) begin
      loop_train(1'b0, 1'b1);
    end
    loop_expect_exit(1'b0, "after more taken outcomes than the count holds");
  endtask

  initial begin
    int quiet;
    errors   = 0;
    checks   = 0;
    next_idx = 0;
    quiet    = 0;
    idle_inputs();
    p0_pc      = '0;
    p2_idx     = '0;
    sweep      = 1'b1;
    sweep_addr = '0;
    read_first = 1'b0;
    held_lookup = 1'b0;
    held_lookup_q = 1'b0;
    window_left = 0;
    n_window_force = 0;
    n_spare = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset sweep with the pipeline running fall-through
    for (int i = 0; i < Cfg.sweep_cycles; i++) begin
      sweep_addr = SweepW'(i);
      @(negedge clk);
    end
    sweep = 1'b0;
    check_state("after sweep");

    // Repairs and overrides open a window of three cycles with reads first, as
    // the top does after a restart. The unit must not stall in it. As from the
    // FTQ, no request follows a window cycle in which P0 read the tables while
    // a buffer was busy.
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      idle_inputs();
      read_first = (window_left > 0);
      for (int t = 0; t <= Tables; t++) begin
        if (read_first && u_dut.buf_count_q[t] >= 2) begin
          n_window_force++;
        end
      end
      if (|u_dut.buf_full) begin
        n_spare++;
      end
      if (window_left > 0) begin
        window_left--;
      end
      p0_want = ($urandom_range(0, 3) != 0);
      p0_reach = ($urandom_range(0, 1) != 0);
      held_lookup = read_first && train_busy && p0_want;  // no stall in the window
      p0_pc = {$urandom_range(0, 32'hffff), 5'($urandom_range(0, 31) & ~1)};

      if (quiet > 0) begin
        quiet--;
      end else if (blocks.size() > 0 && $urandom_range(0, 15) == 0) begin
        repair_block();
        flush = 1'b1;
        quiet = 2;
      end else if (blocks.size() < FtqN - 1 && !stall && $urandom_range(0, 2) != 0) begin
        fire_block();
        if ($urandom_range(0, 7) == 0) begin
          flush = 1'b1;
          quiet = 1;
          n_override++;
        end else begin
          p0_go = p0_want;
          p1_go = 1'b1;
        end
      end else if (blocks.size() > 8 && $urandom_range(0, 1) == 0) begin
        void'(blocks.pop_front());
        n_commit++;
      end
      if (stall) begin
        p0_go = 1'b0;
      end

      if (flush) begin
        window_left = 3;
      end

      // Training traffic to exercise the write buffers
      if (!read_first && $urandom_range(0, 3) == 0) begin
        train_rd     = 1'b1;
        train_rd_idx = FtqIdxW'($urandom_range(0, FtqN - 1));
      end
      if (!held_lookup_q && $urandom_range(0, 3) == 0) begin
        train.valid = 1'b1;
        train.blk.pc = {$urandom_range(0, 32'hffff), 5'd0};
        train.blk.cond_valid = 2'b01;
        train.blk.cond_slot[0] = SlotW'($urandom_range(0, 15));
        train.blk.end_slot = train.blk.cond_slot[0];
        train.blk.taken_kind = BrCond;
        train.blk.taken = $urandom_range(0, 1);
        train.mispredict = $urandom_range(0, 1);
      end

      @(posedge clk);
      held_lookup_q = held_lookup;
      #1;
      if (repair.valid) begin
        check_bypass();
      end else begin
        check_state(p2_fire ? "push" : "idle");
      end
      @(negedge clk);
    end

    read_first = 1'b0;
    $display("fires %0d repairs %0d overrides %0d commits %0d checks %0d errors %0d", n_fire,
             n_repair, n_override, n_commit, checks, errors);
    $display("restart window: table cycles that would force %0d, cycles with a third entry %0d",
             n_window_force, n_spare);
    loop_directed_errors = 0;
    loop_directed();
    loop_two_in_window();
    $display("loop predictor directed: errors %0d", loop_directed_errors);
    wait (side_done && small_done && loop_done && call_done && parts_done && len_done && pair_done);
    $display("overrides per thousand blocks: synthetic %0d, small %0d, loop kernel %0d",
             per_thousand(side_overrides, side_blocks), per_thousand(small_overrides, small_blocks
             ), per_thousand(loop_overrides, loop_blocks));
    $display("loop exit: %0d runs, %0d overrides at the exit after warm-up", loop_runs,
             loop_exit_overrides);
    $display("mispredicts per thousand instructions: synthetic %0d, loop kernel %0d", per_thousand(
             side_mispredicts, side_retired), per_thousand(loop_mispredicts, loop_retired));
    $display("call kernel: retired %0d, mispredicts %0d, return overrides after warm-up %0d",
             call_retired, call_mispredicts, call_ret_overrides);
    if (errors == 0 && n_repair > 1000 && n_fire > 10000 && n_window_force > 50 && n_spare > 0 &&
        side_errors == 0 &&
        side_retired > 10000 && small_errors == 0 && small_retired > 10000 &&
        len_errors == 0 && len_retired > 10000 &&
        pair_errors == 0 && pair_retired > 1000 &&
        loop_errors == 0 && loop_runs >= 50 && loop_exit_overrides == 0 &&
        loop_directed_errors == 0 && parts_errors == 0 &&
        call_errors == 0 && call_retired > 5000 && call_ret_overrides == 0 &&
        per_thousand(
            loop_overrides, loop_blocks
        ) <= LoopOverrideLimit && per_thousand(
            loop_mispredicts, loop_retired
        ) <= LoopMispredictLimit && per_thousand(
            side_mispredicts, side_retired
        ) <= SideMispredictLimit) begin
      $display("PASS tb_dirp");
      $finish;
    end else begin
      $display("FAIL tb_dirp");
      $fatal(1, "history mismatch or too little stimulus");
    end
  end

endmodule
