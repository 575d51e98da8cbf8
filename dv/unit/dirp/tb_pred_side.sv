// Whole prediction side run on test programs with fetch, queue and back-end models.
module tb_pred_side
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t    Cfg      = CfeDefaultCfg,
    parameter int unsigned Cycles   = 30000,
    parameter bit          LoopProg = 1'b0,           // loop kernel program
    parameter bit          CallProg = 1'b0,           // call kernel program
    parameter bit          PairProg = 1'b0,           // two never-taken branches in one window
    parameter bit          SlotWb   = 1'b0            // pre-decode writes back branch slots
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o,
    output int   retired_o,
    output int   blocks_o,
    output int   overrides_o,
    output int   mispredicts_o,
    output int   exit_runs_o,
    output int   exit_overrides_o,
    output int   ret_overrides_o
);
  import cfe_pred_pkg::*;

  localparam int unsigned SweepW = $clog2(Cfg.sweep_cycles);
  localparam int NMain = 320;
  localparam int NFunc = 4;
  localparam int FuncLen = 25;
  localparam int NChain = 40;  // nested calls, deeper than the return stack
  localparam int ChainStart = NMain + NFunc * FuncLen;
  localparam int ChainLen = 12;  // call, padding, return
  localparam int NInst = ChainStart + ChainLen * NChain;
  localparam logic [VaW-1:0] Base = 48'h0000_8000_0000;
  localparam int FetchLatency = 3;
  localparam int LoopBranch = 11;  // trip count 10 in the loop kernel
  localparam int LoopTrip = 10;
  localparam int WarmRuns = 10;
  localparam int CheckRuns = 50;
  localparam int PdLatency = 2;
  localparam int ResumeIdx = 40;  // resume target in the first cycle after the mid-run reset
  localparam int WarmCycles = 2000;  // return overrides are counted after this cycle
  localparam bit Kernel = LoopProg || CallProg || PairProg;  // no exceptions, patch restarts or mid-run reset
  localparam int PairFirst = 1;
  localparam int PairSecond = 3;
  localparam int PairWarm = 20;  // passes after the sweep before both branches must be held

  // PROGRAM
  typedef enum int {
    KPlain,
    KCond,
    KJump,
    KCall,
    KRet,
    KIndir   // alternates between target and target + 3
  } kind_e;

  typedef struct {
    logic [VaW-1:0] addr;
    int    len;
    kind_e kind;
    int    target;
    int    period;
  } inst_t;

  inst_t prog [NInst];
  int    exec_count [NInst];
  int    addr_index [logic [VaW-1:0]];
  int    seed_state;

  function automatic int rnd(int lo, int hi);
    seed_state = seed_state * 1103515245 + 12345;
    return lo + int'((seed_state >>> 8) & 32'h7fffff) % (hi - lo + 1);
  endfunction

  task automatic build_program();
    logic [VaW-1:0] addr;
    int func_len;
    int func_start;
    seed_state = 7;
    addr = Base;
    func_len = FuncLen;
    for (int i = 0; i < NInst; i++) begin
      prog[i].addr   = addr;
      prog[i].len    = (rnd(0, 2) == 0) ? 2 : 4;
      prog[i].kind   = KPlain;
      prog[i].target = i + 1;
      prog[i].period = 1;
      addr = addr + VaW'(prog[i].len);
      addr_index[prog[i].addr] = i;
    end
    for (int i = 0; i < NMain - 1; i++) begin
      int pick;
      pick = rnd(0, 99);
      if (pick < 12) begin
        prog[i].kind   = KCond;
        prog[i].target = i + rnd(2, 10);
        prog[i].period = rnd(1, 4);
      end else if (pick < 18 && i > 6) begin
        prog[i].kind   = KCond;
        prog[i].target = i - rnd(1, 6);
        prog[i].period = rnd(2, 9);
      end else if (pick < 22) begin
        prog[i].kind   = KJump;
        prog[i].target = i + rnd(2, 12);
      end else if (pick < 28 && i < NMain - 8) begin
        prog[i].kind   = KIndir;
        prog[i].target = i + rnd(2, 4);
      end else if (pick < 32) begin
        prog[i].kind   = KCall;
        prog[i].target = NMain + func_len * rnd(0, NFunc - 1);
      end
      if (prog[i].kind != KCall && prog[i].target >= NMain - 1) begin
        prog[i].target = NMain - 1;
      end
    end
    prog[NMain/2].kind   = KCall;
    prog[NMain/2].target = ChainStart;
    for (int k = 0; k < NChain; k++) begin
      if (k < NChain - 1) begin
        prog[ChainStart+ChainLen*k].kind   = KCall;
        prog[ChainStart+ChainLen*k].target = ChainStart + ChainLen * (k + 1);
      end
      prog[ChainStart+ChainLen*k+ChainLen-1].kind = KRet;
    end
    prog[NMain-1].kind   = KJump;
    prog[NMain-1].target = 0;
    for (int f = 0; f < NFunc; f++) begin
      func_start = NMain + f * func_len;
      for (int i = func_start; i < func_start + func_len - 1; i++) begin
        if (rnd(0, 9) == 0) begin
          prog[i].kind   = KCond;
          prog[i].target = i + rnd(2, 5);
          prog[i].period = rnd(1, 3);
          if (prog[i].target > func_start + func_len - 1) begin
            prog[i].target = func_start + func_len - 1;
          end
        end
      end
      prog[func_start+func_len-1].kind = KRet;
    end
  endtask

  // Plain instructions in a row, 2 or 4 bytes long at random, or all 4 bytes
  // long but one when short_at names it
  task automatic lay_out_plain(input int seed, input int short_at = -1);
    logic [VaW-1:0] addr;
    seed_state = seed;
    addr = Base;
    for (int i = 0; i < NInst; i++) begin
      prog[i].addr = addr;
      if (short_at < 0) begin
        prog[i].len = (rnd(0, 2) == 0) ? 2 : 4;
      end else begin
        prog[i].len = (i == short_at) ? 2 : 4;
      end
      prog[i].kind = KPlain;
      prog[i].target = i + 1;
      prog[i].period = 1;
      addr = addr + VaW'(prog[i].len);
      addr_index[prog[i].addr] = i;
    end
  endtask

  // Loop kernel: a counted loop of trip count 10 with an alternating branch
  // inside, a loop of trip count 3, and a jump back to the start
  task automatic build_loop_program();
    lay_out_plain(11);
    prog[6].kind            = KCond;
    prog[6].target          = 9;
    prog[6].period          = 2;
    prog[LoopBranch].kind   = KCond;
    prog[LoopBranch].target = 3;
    prog[LoopBranch].period = LoopTrip;
    prog[17].kind           = KCond;
    prog[17].target         = 15;
    prog[17].period         = 3;
    prog[19].kind           = KJump;
    prog[19].target         = 0;
  endtask

  // Call kernel: a loop that calls short functions, so every return follows
  // its call closely. The return of f comes with its call in P1, that of g
  // with its call in P2, and h calls m, which calls a leaf, so the returns of
  // the leaf, m and h follow each other and the last one meets the other two
  // in P1 and P2. The functions lie 16 instructions apart to keep each window
  // within the BTB's four branches.
  localparam int FuncF = 16;
  localparam int FuncG = 32;
  localparam int FuncH = 48;
  localparam int FuncLeaf = 64;
  localparam int FuncM = 80;

  task automatic build_call_program();
    lay_out_plain(13);
    prog[1].kind          = KCall;
    prog[1].target        = FuncF;
    prog[2].kind          = KCall;
    prog[2].target        = FuncG;
    prog[3].kind          = KCall;
    prog[3].target        = FuncH;
    prog[4].kind          = KJump;
    prog[4].target        = 1;
    prog[FuncF+3].kind    = KRet;
    prog[FuncG+1].kind    = KJump;
    prog[FuncG+1].target  = FuncG + 3;
    prog[FuncG+3].kind    = KRet;
    prog[FuncH].kind      = KCall;
    prog[FuncH].target    = FuncM;
    prog[FuncH+1].kind    = KRet;
    prog[FuncM].kind      = KCall;
    prog[FuncM].target    = FuncLeaf;
    prog[FuncM+1].kind    = KRet;
    prog[FuncLeaf+1].kind = KRet;
  endtask

  // Window of 4-byte instructions with never-taken branches at slots 2 and 6
  // and no block start between them, closed by a compressed loop branch.
  task automatic build_pair_program();
    lay_out_plain(0, 10);
    prog[PairFirst].kind    = KCond;
    prog[PairFirst].target  = 5;
    prog[PairSecond].kind   = KCond;
    prog[PairSecond].target = 6;
    prog[10].kind           = KCond;
    prog[10].target         = 0;
    prog[10].period         = 50;
    prog[11].kind           = KJump;
    prog[11].target         = 0;
  endtask

  function automatic cfe_br_e br_kind_of(kind_e kind);
    case (kind)
      KCond:   return BrCond;
      KJump:   return BrJump;
      KCall:   return BrCall;
      KRet:    return BrRet;
      KIndir:  return BrIndir;
      default: return BrNone;
    endcase
  endfunction

  // DUT
  logic                                                 rst_n;
  cfe_redirect_t                                        redirect;
  cfe_commit_t                                          commit;
  cfe_pd_redirect_t                                     pd_redirect;
  cfe_slot_wb_t                                         slot_wb;
  logic                                                 patch_restart;
  cfe_deliver_t                                         deliver;
  logic                                                 fetch_valid;
  cfe_fetch_block_t                                     fetch_blk;
  logic                                                 fetch_ready;
  cfe_fetch_block_t                                     first_blk;
  logic                                                 refetch;
  cfe_flush_t                                           flush;
  logic             [Cfg.ftq_entries-1:0]               p2_done;
  cfe_pred_events_t                                     events;

  logic                                                 pred_adv;
  logic                                                 pred_kill;
  logic                                                 pred_restart_valid;
  logic             [            VaW-1:0]               pred_restart_pc;
  logic                                                 pred_override;
  logic                                                 pred_ov_enable;
  logic                                                 pred_ov_drop;
  logic             [        FtqIdxW-1:0]               pred_wptr;
  logic                                                 pred_sweep;
  logic             [         SweepW-1:0]               pred_sweep_addr;
  logic                                                 nfp_stall;
  logic                                                 dirp_stall;
  logic                                                 rasind_stall;
  logic                                                 pred_flush_q;
  logic                                                 restart_window_q;
  logic                                                 nfp_busy;
  logic                                                 dirp_busy;
  logic                                                 rasind_busy;
  logic                                                 train_hold;
  logic             [                1:0]               window_left_q;
  logic                                                 p1_valid;
  cfe_pred_blk_t                                        p1_blk;
  logic                                                 p2_valid;
  logic             [        FtqIdxW-1:0]               p2_idx;
  cfe_pred_blk_t                                        p2_blk;
  logic                                                 p2_override;
  logic                                                 p2_fire;
  logic                                                 p0_go;
  logic                                                 p1_go;
  logic             [            VaW-1:0]               p0_pc;
  logic                                                 p0_req;
  logic                                                 p0_en;
  logic                                                 p0_loop_exit;
  logic             [          SlotW-1:0]               p0_loop_slot;
  logic                                                 p0_loop_reach;
  cfe_fold_t                                            itt_fold;
  logic             [        PushMax-1:0][   SlotW-1:0] p2_cond_slot;
  logic             [        PushMax-1:0][WinSlots-1:0] p2_slot_taken;
  logic             [       WinSlots-1:0]               p2_slot_loop;
  logic             [                1:0]               p2_push_cnt;
  logic             [        PushMax-1:0]               p2_push_bits;
  logic             [            VaW-1:0]               ras_top;
  logic             [            VaW-1:0]               ras_below;
  logic             [            VaW-1:0]               ras_third;
  logic                                                 itt_hit;
  logic             [            VaW-1:0]               itt_target;
  cfe_repair_t                                          pred_repair;
  logic                                                 ckpt_rd;
  logic             [        FtqIdxW-1:0]               ckpt_rd_idx;
  logic             [            VaW-1:0]               ckpt_top;
  logic                                                 train_rd;
  logic             [        FtqIdxW-1:0]               train_rd_idx;
  cfe_train_t                                           pred_train;

  cfe_ftq #(
      .Cfg(Cfg)
  ) u_ftq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .boot_addr_i    (Base),
      .redirect_i     (redirect),
      .commit_i       (commit),
      .pd_redirect_i  (pd_redirect),
      .uc_redirect_i  ('0),
      .slot_wb_i      (slot_wb),
      .patch_restart_i(patch_restart),
      .deliver_i      (deliver),
      .claim_offer_i  ('0),
      .claim_o        (),
      .fetch_valid_o  (fetch_valid),
      .fetch_blk_o    (fetch_blk),
      .fetch_ready_i  (fetch_ready),
      .pd_keep_i      (1'b0),
      .pd_straddler_i (1'b0),
      .flush_keep_o   (),
      .keep_idx_o     (),
      .keep_slot_o    (),
      .first_valid_o  (),
      .first_blk_o    (first_blk),
      .first_pc_o     (),
      .refetch_o      (refetch),
      .first_p2_o     (),
      .flush_o        (flush),
      .p2_done_o      (p2_done),
      .events_o       (events),
      .adv_o          (pred_adv),
      .kill_o         (pred_kill),
      .restart_valid_o(pred_restart_valid),
      .restart_pc_o   (pred_restart_pc),
      .ov_enable_o    (pred_ov_enable),
      .ov_drop_o      (pred_ov_drop),
      .wptr_o         (pred_wptr),
      .sweep_o        (pred_sweep),
      .sweep_addr_o   (pred_sweep_addr),
      .stall_i        (nfp_stall ||
                       ((dirp_stall || (rasind_stall && !restart_window_q)) && p0_req)),
      .train_hold_i   (train_hold),
      .p1_valid_i     (p1_valid),
      .p1_blk_i       (p1_blk),
      .p2_valid_i     (p2_valid),
      .p2_idx_i       (p2_idx),
      .p2_blk_i       (p2_blk),
      .p2_override_i  (p2_override),
      .repair_o       (pred_repair),
      .ckpt_rd_o      (ckpt_rd),
      .ckpt_rd_idx_o  (ckpt_rd_idx),
      .ckpt_top_i     (ckpt_top),
      .train_rd_o     (train_rd),
      .train_rd_idx_o (train_rd_idx),
      .train_o        (pred_train)
  );

  cfe_nfp #(
      .Cfg(Cfg)
  ) u_nfp (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .adv_i          (pred_adv),
      .kill_i         (pred_kill),
      .restart_valid_i(pred_restart_valid),
      .restart_pc_i   (pred_restart_pc),
      .override_i     (pred_override),
      .wptr_i         (pred_wptr),
      .sweep_i        (pred_sweep),
      .sweep_addr_i   (pred_sweep_addr),
      .stall_o        (nfp_stall),
      .read_first_i   (restart_window_q),
      .train_busy_o   (nfp_busy),
      .p1_valid_o     (p1_valid),
      .p1_blk_o       (p1_blk),
      .p2_valid_o     (p2_valid),
      .p2_idx_o       (p2_idx),
      .p2_blk_o       (p2_blk),
      .p2_override_o  (p2_override),
      .p2_fire_o      (p2_fire),
      .p0_go_o        (p0_go),
      .p1_go_o        (p1_go),
      .p0_pc_o        (p0_pc),
      .p0_req_o       (p0_req),
      .p0_en_o        (p0_en),
      .p0_loop_exit_i (p0_loop_exit),
      .p0_loop_slot_i (p0_loop_slot),
      .p0_loop_reach_o(p0_loop_reach),
      .p2_cond_slot_o (p2_cond_slot),
      .p2_slot_taken_i(p2_slot_taken),
      .p2_slot_loop_i (p2_slot_loop),
      .p2_push_cnt_o  (p2_push_cnt),
      .p2_push_bits_o (p2_push_bits),
      .ras_top_i      (ras_top),
      .ras_below_i    (ras_below),
      .ras_third_i    (ras_third),
      .itt_hit_i      (itt_hit),
      .itt_target_i   (itt_target),
      .train_rd_i     (train_rd),
      .train_rd_idx_i (train_rd_idx),
      .train_i        (pred_train)
  );

  // Flush of the direction predictor, registered as in the top
  // The override meets the late P2 decision here, outside the FTQ
  assign pred_override = (p2_override && pred_ov_enable) || pred_ov_drop;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pred_flush_q <= 1'b0;
    end else begin
      pred_flush_q <= pred_kill || pred_override;
    end
  end

  // Restart window and training hold, as in the top
  assign train_hold = restart_window_q && (nfp_busy || dirp_busy || rasind_busy);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      restart_window_q <= 1'b0;
      window_left_q    <= '0;
    end else if ((pred_kill && pred_restart_valid) || patch_restart) begin
      restart_window_q <= 1'b1;
      window_left_q    <= 2'd2;
    end else if (!(restart_window_q && p1_valid && !p2_valid && events.ftq_full)) begin
      restart_window_q <= window_left_q != '0;
      if (window_left_q != '0) begin
        window_left_q <= window_left_q - 1'b1;
      end
    end
  end

  cfe_dirp #(
      .Cfg(Cfg)
  ) u_dirp (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .sweep_i        (pred_sweep),
      .sweep_addr_i   (pred_sweep_addr),
      .stall_o        (dirp_stall),
      .read_first_i   (restart_window_q),
      .train_busy_o   (dirp_busy),
      .p0_pc_i        (p0_pc),
      .p0_req_i       (p0_req),
      .p0_en_i        (p0_en),
      .p0_go_i        (p0_go),
      .p1_go_i        (p1_go),
      .flush_i        (pred_flush_q),
      .p0_loop_reach_i(p0_loop_reach),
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
      .repair_i       (pred_repair),
      .train_rd_i     (train_rd),
      .train_rd_idx_i (train_rd_idx),
      .train_i        (pred_train)
  );

  // The direction predictor keeps its own copy of the P2 valid bit
  a_dirp_p2_valid :
  assert property (@(posedge clk_i) disable iff (!rst_n) u_dirp.p2_valid == p2_valid);

  cfe_rasind #(
      .Cfg(Cfg)
  ) u_rasind (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .sweep_i       (pred_sweep),
      .sweep_addr_i  (pred_sweep_addr),
      .stall_o       (rasind_stall),
      .read_first_i  (restart_window_q),
      .train_busy_o  (rasind_busy),
      .p0_pc_i       (p0_pc),
      .p0_req_i      (p0_req),
      .p0_en_i       (p0_en),
      .p0_go_i       (p0_go),
      .p1_go_i       (p1_go),
      .itt_fold_i    (itt_fold),
      .ras_top_o     (ras_top),
      .ras_below_o   (ras_below),
      .ras_third_o   (ras_third),
      .p2_fire_i     (p2_fire),
      .p2_idx_i      (p2_idx),
      .p2_blk_i      (p2_blk),
      .itt_hit_o     (itt_hit),
      .itt_target_o  (itt_target),
      .kill_i        (pred_kill),
      .repair_i      (pred_repair),
      .ckpt_rd_i     (ckpt_rd),
      .ckpt_rd_idx_i (ckpt_rd_idx),
      .ckpt_top_o    (ckpt_top),
      .train_rd_i    (train_rd),
      .train_rd_idx_i(train_rd_idx),
      .train_i       (pred_train)
  );

  // FETCH SIDE MODEL
  // Instructions of taken blocks wait a fixed latency, then enter the queue
  // in order while their entry has passed P2.
  typedef struct {
    int             ftq_idx;
    logic [VaW-1:0] pc;
    int             slot;
    int             len;
    int             prog_idx;     // -1 off the program
    logic           pred_taken;
    logic [VaW-1:0] pred_target;
    int             end_byte;
    int             ready;
    logic           first_ret;  // missed return handed on with the block's target
  } finst_t;

  finst_t pend[$];
  finst_t bq[$];
  cfe_pd_redirect_t pd_sched;
  int pd_when;
  logic pd_drop;  // pre-decode redirected, drop until the flush
  logic [VaW-1:0] carry_pc;  // sequential start after a straddler
  int now;

  // Slot write-backs of blocks that pre-decode passed, due after its latency
  typedef struct {
    cfe_slot_wb_t wb;
    int           due;
  } wb_sched_t;

  wb_sched_t wb_sched[$];

  // Instructions a block delivers, with the pre-decode check of its end
  task automatic take_block(cfe_fetch_block_t blk);
    logic      [VaW-1:0] pc;
    logic      [VaW-1:0] win;
    int                  slot;
    finst_t              fi;
    int                  idx;
    bit                  stop;
    bit                  first;
    wb_sched_t           ws;
    pc  = blk.pc;
    win = {blk.pc[VaW-1:5], 5'd0};
    if (pc == {carry_pc[VaW-1:5], 5'd0} && carry_pc[4:0] != 5'd0) begin
      pc = carry_pc;
    end
    carry_pc = '0;
    stop = 1'b0;
    first = 1'b1;
    ws = '{wb: '0, due: now + PdLatency};
    while (!stop && pc < win + 32 && int'(pc[4:1]) <= int'(blk.end_slot)) begin
      slot           = int'(pc[4:1]);
      idx            = addr_index.exists(pc) ? addr_index[pc] : -1;
      fi.ftq_idx     = int'(blk.ftq_idx);
      fi.pc          = pc;
      fi.slot        = slot;
      fi.len         = (idx >= 0) ? prog[idx].len : 4;
      fi.prog_idx    = idx;
      fi.pred_taken  = blk.taken && slot == int'(blk.end_slot);
      fi.pred_target = blk.target;
      fi.end_byte    = slot * 2 + fi.len;
      fi.ready       = now + FetchLatency;
      fi.first_ret   = 1'b0;
      pend.push_back(fi);
      if (idx >= 0 && (prog[idx].kind == KJump || prog[idx].kind == KCall) &&
          !(fi.pred_taken && blk.target == prog[prog[idx].target].addr)) begin
        pd_sched         = '0;
        pd_sched.valid   = 1'b1;
        pd_sched.kind    = PdMissedJump;
        pd_sched.ftq_idx = blk.ftq_idx;
        pd_sched.slot    = SlotW'(slot);
        pd_sched.rvc     = (fi.len == 2);
        pd_sched.br_kind = br_kind_of(prog[idx].kind);
        pd_sched.taken   = 1'b1;
        pd_sched.target  = prog[prog[idx].target].addr;
        pd_when          = now + PdLatency;
        stop             = 1'b1;
      end else if (idx >= 0 && prog[idx].kind == KRet && first && !blk.taken) begin
        // A missed return that starts a not-taken block is handed on, predicted taken
        // to the block's target, and the FTQ goes on from that target
        pend[$].pred_taken = 1'b1;
        pend[$].first_ret  = 1'b1;
        pd_sched           = '0;
        pd_sched.valid     = 1'b1;
        pd_sched.kind      = PdFirstReturn;
        pd_sched.ftq_idx   = blk.ftq_idx;
        pd_sched.slot      = SlotW'(slot);
        pd_sched.rvc       = (fi.len == 2);
        pd_sched.br_kind   = BrRet;
        pd_sched.taken     = 1'b1;
        pd_sched.target    = blk.target;
        pd_when            = now + PdLatency;
        stop               = 1'b1;
      end else if (idx >= 0 && prog[idx].kind == KRet && !fi.pred_taken) begin
        // Pre-decode has no return stack and reports any other missed return
        // without a target
        pd_sched         = '0;
        pd_sched.valid   = 1'b1;
        pd_sched.kind    = PdMissedJump;
        pd_sched.ftq_idx = blk.ftq_idx;
        pd_sched.slot    = SlotW'(slot);
        pd_sched.rvc     = (fi.len == 2);
        pd_sched.br_kind = BrRet;
        pd_sched.taken   = 1'b1;
        pd_when          = now + PdLatency;
        stop             = 1'b1;
      end else if (blk.taken && slot == int'(blk.end_slot) && (idx < 0 || prog[idx].kind == KPlain)) begin
        pd_sched         = '0;
        pd_sched.valid   = 1'b1;
        pd_sched.kind    = PdNoBranch;
        pd_sched.ftq_idx = blk.ftq_idx;
        pd_sched.slot    = SlotW'(slot);
        pd_sched.rvc     = (fi.len == 2);
        pd_sched.br_kind = BrNone;
        pd_when          = now + PdLatency;
        stop             = 1'b1;
      end else if (blk.taken && slot < int'(blk.end_slot) && slot + fi.len / 2 > int'(blk.end_slot)) begin
        pd_sched         = '0;
        pd_sched.valid   = 1'b1;
        pd_sched.kind    = PdWrongEnd;
        pd_sched.ftq_idx = blk.ftq_idx;
        pd_sched.slot    = SlotW'(slot);
        pd_sched.rvc     = (fi.len == 2);
        pd_sched.br_kind = BrNone;
        pd_when          = now + PdLatency;
        stop             = 1'b1;
      end else if (SlotWb && !pd_sched.valid && !blk.taken && slot == int'(blk.end_slot) &&
                   !(blk.end_slot == 4'hF && blk.taken_kind == BrNone) &&
                   blk.taken_rvc != (fi.len == 2)) begin
        // A not-taken end of the wrong length would start the next block inside
        // or behind the next instruction
        pd_sched         = '0;
        pd_sched.valid   = 1'b1;
        pd_sched.kind    = PdWrongEnd;
        pd_sched.ftq_idx = blk.ftq_idx;
        pd_sched.slot    = SlotW'(slot);
        pd_sched.rvc     = (fi.len == 2);
        pd_sched.br_kind = blk.taken_kind;
        pd_sched.target  = pc + VaW'(fi.len);
        pd_when          = now + PdLatency;
        stop             = 1'b1;
        len_redirects++;
      end
      if (idx >= 0 && prog[idx].kind == KCond) begin
        ws.wb.cond_mask[slot] = 1'b1;
        ws.wb.cond_rvc[slot]  = (fi.len == 2);
      end
      pc = pc + VaW'(fi.len);
      first = 1'b0;
    end
    if (SlotWb && !stop && !pd_sched.valid) begin
      ws.wb.valid   = 1'b1;
      ws.wb.ftq_idx = blk.ftq_idx;
      wb_sched.push_back(ws);
    end
    if (!stop && !blk.taken && pc > win + 32) begin
      carry_pc = pc;
    end
    // The FTQ acts on a cut return one cycle later than on other pre-decode
    // redirects, so pre-decode's drop of the window and of younger blocks until
    // the flush is modelled for returns. A return handed on stays in the queue.
    if (stop && pd_sched.br_kind == BrRet) begin
      if (pd_sched.kind != PdFirstReturn) begin
        void'(pend.pop_back());
      end
      pd_drop = 1'b1;
    end
  endtask

  // STIMULUS RANDOM STREAM
  // Each instance draws from its own xorshift stream, seeded once from the
  // simulator seed, so that the stimulus of one program does not depend on
  // how many draws the programs running beside it make
  logic [31:0] stim_state;

  function automatic int unsigned stim_range(int unsigned lo, int unsigned hi);
    stim_state ^= stim_state << 13;
    stim_state ^= stim_state >> 17;
    stim_state ^= stim_state << 5;
    return lo + (stim_state % (hi - lo + 1));
  endfunction

  // BACK-END MODEL
  int     expect_idx;
  int     ret_stack                                                   [$];
  int     errors;
  int     retired;
  int     mispredicts;
  int     exceptions;
  int     pd_count;
  int     len_redirects;
  int     len_checks;
  int     overrides;
  int     blocks;
  int     exit_overrides;
  int     ret_overrides;  // return targets P2 changed after warm-up
  int     sweep_exits;  // loop exits retired before the sweep ended
  logic   swept;
  int     last_ftq;
  logic   idle_wait;
  int     idle_from;
  int     idle_checks;
  int     restart_checks;  // cycles with a restart, all inside a kill
  int     window_cycles;  // cycles of the restart window
  int     hold_cycles;  // cycles of the training hold in it
  int     hold_full_reads;  // training reads in the hold while P1 waits for a full FTQ
  int     idle_until;
  finst_t trap_inst;
  logic   trap_free;  // block freed before the resume
  logic   trap_commit;
  logic   reset_resume;
  int     held_resumes;
  int     freed_resumes;
  int     reset_resumes;
  int     first_ret_done;  // returns handed on by pre-decode that retired
  int     first_ret_wrong;  // ... with a wrong target

  function automatic logic [VaW-1:0] next_of(int i, output logic taken);
    taken = 1'b0;
    case (prog[i].kind)
      KCond: begin
        taken = ((exec_count[i] + 1) % prog[i].period) != 0;
        return taken ? prog[prog[i].target].addr : prog[i].addr + VaW'(prog[i].len);
      end
      KJump, KCall: begin
        taken = 1'b1;
        return prog[prog[i].target].addr;
      end
      KIndir: begin
        taken = 1'b1;
        return prog[prog[i].target+3*(exec_count[i]%2)].addr;
      end
      KRet: begin
        taken = 1'b1;
        return (ret_stack.size() > 0) ? prog[ret_stack[$]].addr : Base;
      end
      default: return prog[i].addr + VaW'(prog[i].len);
    endcase
  endfunction

  task automatic back_end_step();
    int               n;
    finst_t           fi;
    logic             taken;
    logic   [VaW-1:0] next_pc;
    n = stim_range(0, 4);
    for (int k = 0; k < n && bq.size() > 0 && !redirect.valid; k++) begin
      fi = bq.pop_front();
      if (fi.pc != prog[expect_idx].addr) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR pred side cycle %0d: delivered pc %h ftq %0d slot %0d, expected %h", now,
                   fi.pc, fi.ftq_idx, fi.slot, prog[expect_idx].addr);
        end
        bq.delete();
        break;
      end
      if (fi.ftq_idx != last_ftq && last_ftq >= 0) begin
        commit.valid   = 1'b1;
        commit.ftq_idx = FtqIdxW'(last_ftq);
      end
      last_ftq = fi.ftq_idx;

      // Occasional exception: the entry ends here and fetch idles until resumed
      if (!Kernel && stim_range(0, 399) == 0) begin
        redirect         = '0;
        redirect.valid   = 1'b1;
        redirect.kind    = RedirException;
        redirect.ftq_idx = FtqIdxW'(fi.ftq_idx);
        redirect.slot    = SlotW'(fi.slot);
        redirect.rvc     = (fi.len == 2);
        redirect.target  = fi.pc;
        redirect.trap    = TrapIllegal;
        idle_wait        = 1'b1;
        idle_from        = now;
        trap_inst        = fi;
        // The FTQ trains and frees one entry per cycle, so 60 cycles free all 48
        trap_free        = (stim_range(0, 1) == 0);
        trap_commit      = trap_free;
        idle_until       = now + (trap_free ? stim_range(60, 90) : stim_range(5, 30));
        exceptions++;
        last_ftq = -1;
        break;
      end

      next_pc = next_of(expect_idx, taken);
      if (prog[expect_idx].kind == KCall) begin
        ret_stack.push_back(expect_idx + 1);
        if (ret_stack.size() > 64) begin
          void'(ret_stack.pop_front());
        end
      end else if (prog[expect_idx].kind == KRet && ret_stack.size() > 0) begin
        void'(ret_stack.pop_back());
      end
      exec_count[expect_idx]++;
      retired++;
      if (fi.first_ret) begin
        first_ret_done++;
        if (next_pc != fi.pred_target) begin
          first_ret_wrong++;
        end
      end
      if (taken != fi.pred_taken || (taken && next_pc != fi.pred_target)) begin
        redirect         = '0;
        redirect.valid   = 1'b1;
        redirect.kind    = RedirMispredict;
        redirect.ftq_idx = FtqIdxW'(fi.ftq_idx);
        redirect.slot    = SlotW'(fi.slot);
        redirect.rvc     = (fi.len == 2);
        redirect.br_kind = br_kind_of(prog[expect_idx].kind);
        redirect.taken   = taken;
        redirect.target  = next_pc;
        mispredicts++;
      end
      expect_idx = addr_index[next_pc];
    end
    if (redirect.valid) begin
      bq.delete();
    end
  endtask

  // HISTORY MODEL
  // Blocks as the predictor formed them at P2, rewritten by the redirects that
  // act: a rewritten block keeps its conditional branches before the
  // redirecting instruction (not taken) and adds the instruction itself with
  // its actual direction if it is a conditional branch.
  localparam int HistLen[6] = '{5, 10, 22, 48, 110, 256};
  localparam int FoldWidth[3] = '{$clog2(Cfg.tage_entries / 2), 8, 7};

  typedef struct {
    int n;
    int slot[2];
  } hblock_t;

  hblock_t hblocks     [$];
  int      hblock_idx  [$];
  bit      hist        [$];
  int      hist_checks;
  logic    repair_seen;

  function automatic bit [FoldW-1:0] model_fold(int len, int width);
    bit [FoldW-1:0] result;
    result = '0;
    for (int i = 0; i < len && i < hist.size(); i++) begin
      result[i%width] ^= hist[i];
    end
    return result;
  endfunction

  task automatic observe_history();
    hblock_t b;
    int      pos;
    int      cnt;
    if (u_ftq.rewrite.valid) begin
      pos = -1;
      for (int i = hblocks.size() - 1; i >= 0; i--) begin
        if (hblock_idx[i] == int'(u_ftq.rewrite.idx)) begin
          pos = i;
          break;
        end
      end
      if (pos < 0) begin
        errors++;
        $display("ERROR pred side cycle %0d: redirect on entry %0d that never passed P2", now,
                 u_ftq.rewrite.idx);
      end else begin
        while (hblocks.size() > pos) begin
          b = hblocks.pop_back();
          void'(hblock_idx.pop_back());
          for (int k = 0; k < b.n; k++) begin
            void'(hist.pop_front());
          end
        end
        cnt = 0;
        for (int k = 0; k < b.n; k++) begin
          if (b.slot[k] < int'(u_ftq.rewrite.slot)) begin
            b.slot[cnt] = b.slot[k];
            hist.push_front(1'b0);
            cnt++;
          end
        end
        if (u_ftq.rewrite.kind == BrCond && cnt < 2) begin
          b.slot[cnt] = int'(u_ftq.rewrite.slot);
          hist.push_front(u_ftq.rewrite.taken);
          cnt++;
        end
        b.n = cnt;
        hblocks.push_back(b);
        hblock_idx.push_back(int'(u_ftq.rewrite.idx));
      end
      repair_seen = 1'b1;
    end else if (p2_fire) begin
      b.n = int'(p2_push_cnt);
      for (int k = 0; k < b.n; k++) begin
        b.slot[k] = int'(p2_blk.cond_slot[k]);
        hist.push_front(p2_push_bits[k]);
      end
      hblocks.push_back(b);
      hblock_idx.push_back(int'(p2_idx));
      if (hblocks.size() > 64) begin
        void'(hblocks.pop_front());
        void'(hblock_idx.pop_front());
      end
    end
    if (hist.size() > 1024) begin
      void'(hist.pop_back());
    end
  endtask

  task automatic check_history();
    hist_checks++;
    for (int t = 0; t < 6; t++) begin
      for (int f = 0; f < 3; f++) begin
        if (u_dirp.u_ghist.folds_q[t][f] !== model_fold(HistLen[t], FoldWidth[f])) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR pred side cycle %0d: table %0d fold %0d rtl %h model %h", now, t, f,
                     u_dirp.u_ghist.folds_q[t][f], model_fold(HistLen[t], FoldWidth[f]));
          end
        end
      end
    end
  endtask

  // RETURN STACK MODEL
  // The predicted path's stack as its entries by depth, each with the P2 number
  // of the block that pushed it, and a full copy of them as every block's
  // checkpoint. Commits write a plain 32-entry stack at the depth of the call.
  // An entry of a committed block may read its own value or the plain stack's,
  // an entry of a block dropped without repair may read anything, and every
  // other entry must read its own value. Returns at P2, the micro-BTB's return
  // targets formed at P0, and the restart of a missed return are checked.
  typedef struct {
    logic [VaW-1:0] value;
    longint         seq;
  } ras_item_t;

  typedef struct {
    ras_item_t      stack[int];
    int             depth;
    longint         seq;
    logic [VaW-1:0] pc;
  } ras_ckpt_t;

  ras_item_t ras_stack[int];  // by depth, valid below ras_depth
  int ras_depth;
  ras_ckpt_t ras_ckpts[int];
  logic [VaW-1:0] ras_plain[Cfg.ras_entries];
  bit ras_dropped[longint];
  longint ras_seq;
  longint ras_committed;
  logic ras_train_q;
  int ras_since_restart;  // P2 blocks since the last kill or override
  logic ras_after_repair;  // that restart came with a repair
  cfe_br_e ras_prev_kind[2];  // the two P2 blocks before, latest first
  int ret_checks;
  int ret_targets;
  int ubtb_ret_checks;
  int ubtb_ret_first[3];  // first, second and third block after a repair
  int ubtb_ret_behind_two;  // behind two returns in P1 and P2
  logic [VaW-1:0] p1_hint[Cfg.ftq_entries];  // target of a not-taken block written at P1
  logic p1_hint_valid[Cfg.ftq_entries];
  int hint_checks[2];  // not-taken blocks checked at P1 and at P2

  task automatic ras_reset();
    ras_stack.delete();
    ras_depth = 0;
    ras_ckpts.delete();
    ras_dropped.delete();
    ras_seq           = 0;
    ras_committed     = -1;
    ras_train_q       = 1'b0;
    ras_since_restart = 0;
    ras_after_repair  = 1'b0;
    ras_prev_kind     = '{BrNone, BrNone};
    for (int i = 0; i < int'(Cfg.ras_entries); i++) begin
      ras_plain[i] = '0;
    end
    for (int i = 0; i < int'(Cfg.ftq_entries); i++) begin
      p1_hint_valid[i] = 1'b0;
    end
  endtask

  function automatic logic ras_accepts(logic [VaW-1:0] actual);
    ras_item_t item;
    int        depth;
    depth = ras_depth - 1;
    if (!ras_stack.exists(depth)) begin
      return 1'b1;
    end
    item = ras_stack[depth];
    return ras_dropped.exists(
        item.seq
    ) || actual === item.value || (item.seq <= ras_committed && actual === ras_plain[ras_index(
        depth
    )]);
  endfunction

  // Committed stack entry of a depth, which wraps below zero like the stack
  function automatic int ras_index(int depth);
    return ((depth % int'(Cfg.ras_entries)) + int'(Cfg.ras_entries)) % int'(Cfg.ras_entries);
  endfunction

  function automatic logic [VaW-1:0] ras_model_top();
    return ras_stack.exists(ras_depth - 1) ? ras_stack[ras_depth-1].value : '0;
  endfunction

  task automatic observe_ras();
    ras_ckpt_t           ckpt;
    int                  idx;
    logic      [VaW-1:0] ret_addr;

    // Commit from the training read of the last cycle, during the sweep too
    if (ras_train_q && ras_ckpts.exists(int'(pred_train.ftq_idx))) begin
      ckpt = ras_ckpts[int'(pred_train.ftq_idx)];
      ras_committed = ckpt.seq;
      if (pred_train.blk.taken && pred_train.blk.taken_kind == BrCall) begin
        ras_plain[ras_index(ckpt.depth)] = {pred_train.blk.pc[VaW-1:5], pred_train.blk.end_slot,
                                            1'b0} + (pred_train.blk.taken_rvc ? VaW'(2) : VaW'(4));
      end
    end
    ras_train_q = train_rd;

    if (u_ftq.rewrite.valid) begin
      idx = int'(u_ftq.rewrite.idx);
      ras_since_restart = 0;
      ras_after_repair = 1'b1;
      if (!ras_ckpts.exists(idx)) begin
        return;
      end
      ckpt = ras_ckpts[idx];
      ras_stack = ckpt.stack;
      ras_depth = ckpt.depth;
      if (events.pd_redirect && pred_repair.ras_pop) begin
        ret_checks++;
        if (!pred_restart_valid || !ras_accepts(pred_restart_pc)) begin
          errors++;
          $display(
              "ERROR pred side cycle %0d: missed return in entry %0d restarts at %h, return address %h",
              now, idx, pred_restart_pc, ras_model_top());
        end
      end
      if (pred_repair.ras_push) begin
        ras_stack[ras_depth] = '{value: pred_repair.ras_addr, seq: ckpt.seq};
        ras_depth++;
      end else if (pred_repair.ras_pop) begin
        ras_depth--;
      end
    end else if (pred_kill) begin
      // Redirect without a repair: every block not yet committed is dropped
      for (longint s = ras_committed + 1; s < ras_seq; s++) begin
        ras_dropped[s] = 1'b1;
      end
      ras_since_restart = 0;
      ras_after_repair  = 1'b0;
    end else if (p2_fire) begin
      ckpt.stack = ras_stack;
      ckpt.depth = ras_depth;
      ckpt.seq   = ras_seq;
      ckpt.pc    = p2_blk.pc;
      ras_seq++;

      // A not-taken block carries the top at its start, from P1 and from P2
      if (p1_hint_valid[int'(p2_idx)]) begin
        hint_checks[0]++;
        if (!ras_accepts(p1_hint[int'(p2_idx)])) begin
          errors++;
          if (errors < 10) begin
            $display(
                "ERROR pred side cycle %0d: not-taken block %h in entry %0d carried %h at P1, stack top %h",
                now, p2_blk.pc, p2_idx, p1_hint[int'(p2_idx)], ras_model_top());
          end
        end
      end
      if (!p2_blk.taken) begin
        hint_checks[1]++;
        if (!ras_accepts(p2_blk.target)) begin
          errors++;
          if (errors < 10) begin
            $display(
                "ERROR pred side cycle %0d: not-taken block %h in entry %0d carried %h at P2, stack top %h",
                now, p2_blk.pc, p2_idx, p2_blk.target, ras_model_top());
          end
        end
      end
      if (p2_blk.taken && p2_blk.taken_kind == BrRet) begin
        ret_targets++;
        if (!ras_accepts(p2_blk.target)) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR pred side cycle %0d: return in entry %0d predicted to %h, stack top %h",
                     now, p2_idx, p2_blk.target, ras_model_top());
          end
        end

        // The micro-BTB took its return target from the P0 top
        if (u_nfp.p2_ubtb_q.taken && u_nfp.p2_ubtb_q.taken_kind == BrRet &&
            u_nfp.p2_ubtb_q.end_slot == p2_blk.end_slot) begin
          ubtb_ret_checks++;
          if (ras_after_repair && ras_since_restart < 3) begin
            ubtb_ret_first[ras_since_restart]++;
          end
          if (ras_since_restart >= 2 && ras_prev_kind[0] == BrRet && ras_prev_kind[1] == BrRet) begin
            ubtb_ret_behind_two++;
          end
          if (!ras_accepts(u_nfp.p2_ubtb_q.target)) begin
            errors++;
            if (errors < 10) begin
              $display(
                  "ERROR pred side cycle %0d: micro-BTB return in entry %0d to %h, stack top %h (block %0d after a restart)",
                  now, p2_idx, u_nfp.p2_ubtb_q.target, ras_model_top(), ras_since_restart);
            end
          end
        end
      end
      ras_ckpts[int'(p2_idx)] = ckpt;
      if (p2_blk.taken && p2_blk.taken_kind == BrCall) begin
        ret_addr = {p2_blk.pc[VaW-1:5], p2_blk.end_slot, 1'b0} +
                   (p2_blk.taken_rvc ? VaW'(2) : VaW'(4));
        ras_stack[ras_depth] = '{value: ret_addr, seq: ckpt.seq};
        ras_depth++;
      end else if (p2_blk.taken && p2_blk.taken_kind == BrRet) begin
        ras_depth--;
      end
      ras_prev_kind[1] = ras_prev_kind[0];
      ras_prev_kind[0] = p2_blk.taken ? p2_blk.taken_kind : BrNone;
      ras_since_restart++;
      if (pred_override) begin
        ras_since_restart = 0;
        ras_after_repair  = 1'b0;
      end
    end
  endtask

  // Block written at P1, checked when it leaves P2
  task automatic observe_p1();
    if (p1_valid && pred_adv && !pred_kill && !pred_override) begin
      p1_hint[int'(pred_wptr)]       = p1_blk.target;
      p1_hint_valid[int'(pred_wptr)] = !p1_blk.taken;
    end
  endtask

  // RETURN HANDED ON
  // A return that pre-decode handed on with the block's target must restart
  // prediction at that target, with a pop in the repair. The redirects sent are
  // kept by entry until one acts on the entry or a back-end redirect drops them.
  cfe_pd_redirect_t first_sent     [int];
  int               first_ret_sent;
  int               first_ret_acts;

  task automatic check_first_return();
    cfe_pd_redirect_t sent;
    int               idx;
    if (!events.pd_redirect || !pred_repair.valid) begin
      return;
    end
    idx = int'(pred_repair.ftq_idx);
    if (!first_sent.exists(idx)) begin
      return;
    end
    sent = first_sent[idx];
    first_sent.delete(idx);
    if (sent.slot != pred_repair.slot) begin
      return;
    end
    first_ret_acts++;
    if (!pred_restart_valid || pred_restart_pc !== sent.target || !pred_repair.ras_pop ||
        pred_repair.ras_push) begin
      errors++;
      if (errors < 10) begin
        $display(
            "ERROR pred side cycle %0d: return handed on in entry %0d restarts %b at %h with pop %b, reported target %h",
            now, idx, pred_restart_valid, pred_restart_pc, pred_repair.ras_pop, sent.target);
      end
    end
  endtask

  // A resume on a freed block or right after reset restarts at its target and
  // rewrites nothing; a resume on a held block rewrites it
  task automatic check_resume(logic held);
    if (u_ftq.rewrite.valid !== held || pred_repair.valid !== held || !pred_restart_valid ||
        pred_restart_pc !== redirect.target) begin
      errors++;
      $display(
          "ERROR pred side cycle %0d: resume on entry %0d (%s) rewrite %b repair %b restart %b %h, target %h",
          now, redirect.ftq_idx, held ? "held" : "not held", u_ftq.rewrite.valid,
          pred_repair.valid, pred_restart_valid, pred_restart_pc, redirect.target);
    end
  endtask

  // Reset in mid-traffic: every model starts again from the boot address
  task automatic mid_reset();
    rst_n         = 1'b0;
    redirect      = '0;
    commit        = '0;
    pd_redirect   = '0;
    patch_restart = 1'b0;
    deliver       = '0;
    fetch_ready   = 1'b0;
    pend.delete();
    bq.delete();
    ret_stack.delete();
    hblocks.delete();
    hblock_idx.delete();
    hist.delete();
    pd_sched    = '0;
    pd_drop     = 1'b0;
    carry_pc    = '0;
    expect_idx  = 0;
    last_ftq    = -1;
    idle_wait   = 1'b0;
    trap_commit = 1'b0;
    repair_seen = 1'b0;
    ras_reset();
    first_sent.delete();
    for (int i = 0; i < NInst; i++) begin
      exec_count[i] = 0;
    end
    swept = 1'b0;
    repeat (2) @(negedge clk_i);
    rst_n = 1'b1;
    reset_resume = 1'b1;
  endtask

  // Loop exits after the reset sweep
  // Exits retired during the sweep are not counted, because every block is
  // predicted fall-through then and no exit can allocate a loop entry.
  function automatic int exits_after_sweep();
    return swept ? exec_count[LoopBranch] / LoopTrip - sweep_exits : 0;
  endfunction

  // Override of the loop kernel's exit block, from the 11th to the 50th exit
  function automatic bit exit_override();
    int runs;
    runs = exits_after_sweep();
    if (!LoopProg || !swept || runs < WarmRuns || runs >= CheckRuns) begin
      return 1'b0;
    end
    for (int k = 0; k < PushMax; k++) begin
      if (p2_blk.cond_valid[k] && p2_blk.pc[VaW-1:5] == prog[LoopBranch].addr[VaW-1:5] &&
          p2_blk.cond_slot[k] == prog[LoopBranch].addr[4:1] &&
          !(p2_blk.taken && p2_blk.end_slot == p2_blk.cond_slot[k])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // LENGTH OF THE BLOCK END
  // Pre-decode hands the BTB the length of every conditional branch, so a block
  // that P2 ends at one of the program's conditional branches carries its length.
  task automatic check_end_length();
    logic [VaW-1:0] end_pc;
    int             idx;
    end_pc = {p2_blk.pc[VaW-1:5], p2_blk.end_slot, 1'b0};
    idx    = addr_index.exists(end_pc) ? addr_index[end_pc] : -1;
    if (p2_blk.taken_kind != BrCond || idx < 0 || prog[idx].kind != KCond) begin
      return;
    end
    if (prog[idx].len == 2) begin
      len_checks++;
    end
    if (p2_blk.taken_rvc != (prog[idx].len == 2)) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR pred side cycle %0d: block ends at the %0d-byte branch at %h as %0d bytes",
                 now, prog[idx].len, end_pc, p2_blk.taken_rvc ? 2 : 4);
      end
    end
  endtask

  // SECOND NEVER-TAKEN BRANCH
  // Training adds the lowest pre-decode branch not yet held, so after the warm-up
  // passes the window's not-taken blocks carry both branches.
  int pair_checks;
  int pair_base;  // passes retired before the sweep ended

  task automatic check_pair();
    logic [1:0] seen;
    if (!swept || p2_blk.pc != prog[0].addr || p2_blk.taken ||
        exec_count[PairSecond] - pair_base < PairWarm) begin
      return;
    end
    seen = '0;
    for (int k = 0; k < PushMax; k++) begin
      if (p2_blk.cond_valid[k] && p2_blk.cond_slot[k] == prog[PairFirst].addr[4:1]) begin
        seen[0] = 1'b1;
      end
      if (p2_blk.cond_valid[k] && p2_blk.cond_slot[k] == prog[PairSecond].addr[4:1]) begin
        seen[1] = 1'b1;
      end
    end
    pair_checks++;
    if (seen != 2'b11) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR pred side cycle %0d: block at %h holds the never-taken branches %b", now,
                 p2_blk.pc, seen);
      end
    end
  endtask

  // MAIN LOOP
  initial begin
    finst_t fi;
    int     moved;
    int     width;
    stim_state = $urandom() | 32'h1;
    if (LoopProg) begin
      build_loop_program();
    end else if (CallProg) begin
      build_call_program();
    end else if (PairProg) begin
      build_pair_program();
    end else begin
      build_program();
    end
    rst_n               = 1'b0;
    done_o              = 1'b0;
    errors              = 0;
    retired             = 0;
    mispredicts         = 0;
    exceptions          = 0;
    pd_count            = 0;
    len_redirects       = 0;
    len_checks          = 0;
    pair_checks         = 0;
    pair_base           = 0;
    overrides           = 0;
    blocks              = 0;
    exit_overrides      = 0;
    ret_overrides       = 0;
    sweep_exits         = 0;
    swept               = 1'b0;
    expect_idx          = 0;
    last_ftq            = -1;
    idle_wait           = 1'b0;
    repair_seen         = 1'b0;
    hist_checks         = 0;
    idle_checks         = 0;
    restart_checks      = 0;
    window_cycles       = 0;
    hold_cycles         = 0;
    hold_full_reads     = 0;
    idle_from           = 0;
    ret_checks          = 0;
    ret_targets         = 0;
    ubtb_ret_checks     = 0;
    ubtb_ret_first      = '{0, 0, 0};
    ubtb_ret_behind_two = 0;
    held_resumes        = 0;
    freed_resumes       = 0;
    reset_resumes       = 0;
    first_ret_done      = 0;
    first_ret_wrong     = 0;
    first_ret_sent      = 0;
    first_ret_acts      = 0;
    hint_checks         = '{0, 0};
    trap_free           = 1'b0;
    trap_commit         = 1'b0;
    reset_resume        = 1'b0;
    carry_pc            = '0;
    pd_sched            = '0;
    pd_drop             = 1'b0;
    pd_when             = 0;
    redirect            = '0;
    commit              = '0;
    pd_redirect         = '0;
    slot_wb             = '0;
    patch_restart       = 1'b0;
    deliver             = '0;
    fetch_ready         = 1'b0;
    for (int i = 0; i < NInst; i++) begin
      exec_count[i] = 0;
    end
    ras_reset();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (now = 0; now < int'(Cycles); now++) begin
      @(negedge clk_i);
      if (now == int'(Cycles) / 2 && !Kernel) begin
        mid_reset();
      end
      if (!repair_seen && !pred_sweep) begin
        check_history();
      end
      repair_seen   = 1'b0;
      redirect      = '0;
      commit        = '0;
      pd_redirect   = '0;
      slot_wb       = '0;
      patch_restart = 1'b0;
      deliver       = '0;

      // The fetch side drops all its work in a flush cycle
      if (flush.valid) begin
        pend.delete();
        wb_sched.delete();
        pd_sched = '0;
        pd_drop  = 1'b0;
        carry_pc = '0;
      end

      // Resume in the first cycle after reset, with nothing in the FTQ
      if (reset_resume) begin
        redirect         = '0;
        redirect.valid   = 1'b1;
        redirect.kind    = RedirResume;
        redirect.ftq_idx = '0;
        redirect.target  = prog[ResumeIdx].addr;
        expect_idx       = ResumeIdx;
      end else if (idle_wait) begin
        // Resume after an exception at the trapping instruction
        if (trap_commit) begin
          commit.valid   = 1'b1;
          commit.ftq_idx = FtqIdxW'(trap_inst.ftq_idx);
          trap_commit    = 1'b0;
        end else if (now >= idle_until) begin
          redirect         = '0;
          redirect.valid   = 1'b1;
          redirect.kind    = RedirResume;
          redirect.ftq_idx = FtqIdxW'(trap_inst.ftq_idx);
          redirect.slot    = SlotW'(trap_inst.slot);
          redirect.rvc     = (trap_inst.len == 2);
          redirect.target  = trap_inst.pc;
          idle_wait        = 1'b0;
        end
      end else if (!flush.valid) begin
        back_end_step();
      end

      if (redirect.valid) begin
        pend.delete();
        wb_sched.delete();
        pd_sched = '0;
        pd_drop  = 1'b0;
        first_sent.delete();
      end else if (!flush.valid && !Kernel && stim_range(0, 99) == 0) begin
        patch_restart = 1'b1;
      end

      if (wb_sched.size() > 0 && now >= wb_sched[0].due && !redirect.valid && !flush.valid) begin
        slot_wb = wb_sched.pop_front().wb;
      end

      // Pre-decode redirect after its latency
      if (pd_sched.valid && now >= pd_when && !redirect.valid && !flush.valid) begin
        pd_redirect = pd_sched;
        pd_sched    = '0;
        pd_count++;
        if (pd_redirect.kind == PdFirstReturn) begin
          first_sent[int'(pd_redirect.ftq_idx)] = pd_redirect;
          first_ret_sent++;
        end else begin
          first_sent.delete(int'(pd_redirect.ftq_idx));
        end
      end

      // Queue write
      moved = 0;
      width = stim_range(0, 8);
      if (!redirect.valid && !flush.valid && !patch_restart) begin
        while (pend.size() > 0 && moved < width && pend[0].ready <= now &&
               p2_done[pend[0].ftq_idx] && !(pd_redirect.valid &&
               int'(pd_redirect.ftq_idx) == pend[0].ftq_idx && pend[0].slot > int'(pd_redirect.slot))) begin
          fi = pend.pop_front();
          bq.push_back(fi);
          deliver.valid    = 1'b1;
          deliver.ftq_idx  = FtqIdxW'(fi.ftq_idx);
          deliver.end_byte = 6'(fi.end_byte);
          moved++;
        end
      end

      fetch_ready = (stim_range(0, 3) != 0) && pend.size() < 48;
      #1;

      if (restart_window_q) begin
        window_cycles++;
      end
      if (train_hold) begin
        hold_cycles++;
        if (train_rd) begin
          hold_full_reads++;
        end
      end

      // Restart only inside a kill
      if (pred_restart_valid) begin
        restart_checks++;
        if (!pred_kill) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR pred side cycle %0d: restart to %h without a kill", now,
                     pred_restart_pc);
          end
        end
      end

      if (fetch_valid && fetch_ready && !flush.valid && !pd_drop) begin
        take_block(fetch_blk);
      end
      // The refetched first block is taken in the override flush cycle
      if (refetch && !redirect.valid) begin
        take_block(first_blk);
      end
      if (reset_resume) begin
        check_resume(1'b0);
        reset_resumes++;
        reset_resume = 1'b0;
      end else if (redirect.valid && redirect.kind == RedirResume) begin
        check_resume(!trap_free);
        if (trap_free) begin
          freed_resumes++;
        end else begin
          held_resumes++;
        end
      end

      // Idle after trap entry
      // From the second cycle after an exception until the resume, nothing
      // may leave P2 or be offered to fetch.
      if (idle_wait && now >= idle_from + 2) begin
        idle_checks++;
        if (fetch_valid || p2_fire) begin
          errors++;
          if (errors < 10) begin
            $display(
                "ERROR pred side cycle %0d: fetch offer %b or P2 block %b while idle after the exception of cycle %0d",
                now, fetch_valid, p2_fire, idle_from);
          end
        end
      end

      if (events.overrides) begin
        overrides++;
        if (exit_override()) begin
          exit_overrides++;
        end
        if (now >= WarmCycles && p2_blk.taken && p2_blk.taken_kind == BrRet &&
            u_nfp.p2_ubtb_q.taken && u_nfp.p2_ubtb_q.taken_kind == BrRet &&
            u_nfp.p2_ubtb_q.end_slot == p2_blk.end_slot) begin
          ret_overrides++;
        end
      end
      if (!swept && !pred_sweep) begin
        swept       = 1'b1;
        sweep_exits = exec_count[LoopBranch] / LoopTrip;
        pair_base   = exec_count[PairSecond];
      end
      if (p2_fire && !pred_sweep) begin
        blocks++;
        if (SlotWb) begin
          check_end_length();
        end
        if (PairProg) begin
          check_pair();
        end
      end
      check_first_return();
      observe_ras();
      observe_p1();
      observe_history();
    end

    $display("pred side: retired %0d mispredicts %0d pre-decode %0d overrides %0d", retired,
             mispredicts, pd_count, overrides);
    $display("pred side: blocks %0d overrides per thousand blocks %0d", blocks,
             (overrides * 1000 + blocks / 2) / ((blocks > 0) ? blocks : 1));
    if (LoopProg) begin
      $display(
          "pred side: loop exits %0d (%0d during the sweep), overrides at exits %0d to %0d after it: %0d",
          exec_count[LoopBranch] / LoopTrip, sweep_exits, WarmRuns + 1, CheckRuns, exit_overrides);
    end
    $display("pred side: resumes on held blocks %0d, on freed blocks %0d, after reset %0d",
             held_resumes, freed_resumes, reset_resumes);
    $display("pred side: missed returns checked %0d, return targets checked %0d", ret_checks,
             ret_targets);
    $display(
        "pred side: micro-BTB returns checked %0d, first to third block after a repair %0d %0d %0d, behind two returns %0d",
        ubtb_ret_checks, ubtb_ret_first[0], ubtb_ret_first[1], ubtb_ret_first[2],
        ubtb_ret_behind_two);
    $display("pred side: return overrides after cycle %0d: %0d", WarmCycles, ret_overrides);
    $display("pred side: not-taken block targets checked at P1 %0d, at P2 %0d", hint_checks[0],
             hint_checks[1]);
    $display(
        "pred side: returns handed on sent %0d, acted %0d, retired %0d, retired with a wrong target %0d",
        first_ret_sent, first_ret_acts, first_ret_done, first_ret_wrong);
    if (SlotWb) begin
      $display("pred side: block ends at a compressed branch checked %0d, length redirects %0d",
               len_checks, len_redirects);
      if (len_checks == 0) begin
        errors++;
        $display("ERROR pred side: no block ended at a compressed conditional branch");
      end
    end
    if (PairProg) begin
      $display("pred side: blocks checked for both never-taken branches %0d", pair_checks);
      if (pair_checks == 0) begin
        errors++;
        $display("ERROR pred side: no block of the two-branch window was checked");
      end
    end
    $display("pred side: idle cycles checked after exceptions %0d", idle_checks);
    $display("pred side: restarts checked %0d", restart_checks);
    $display("pred side: restart window cycles %0d, training hold %0d, reads in it for a full FTQ %0d",
             window_cycles, hold_cycles, hold_full_reads);
    if (CallProg && ubtb_ret_behind_two == 0) begin
      errors++;
      $display("ERROR pred side: no micro-BTB return behind two returns was checked");
    end
    if (!Kernel && (held_resumes == 0 || freed_resumes == 0 || reset_resumes == 0 ||
                      ret_checks == 0 || idle_checks == 0 || restart_checks == 0)) begin
      errors++;
      $display("ERROR pred side: a redirect case was never exercised");
    end
    if (!Kernel && (first_ret_acts == 0 || hint_checks[0] == 0 || hint_checks[1] == 0)) begin
      errors++;
      $display("ERROR pred side: no return was handed on or no not-taken block target was checked");
    end
    $display("pred side: exceptions %0d history checks %0d deepest calls %0d errors %0d",
             exceptions, hist_checks, exec_count[ChainStart+ChainLen*(NChain-1)], errors);
    errors_o         = errors;
    retired_o        = retired;
    blocks_o         = blocks;
    overrides_o      = overrides;
    mispredicts_o    = mispredicts;
    exit_runs_o      = exits_after_sweep();
    exit_overrides_o = exit_overrides;
    ret_overrides_o  = ret_overrides;
    done_o           = 1'b1;
    @(negedge clk_i);
    rst_n = 1'b0;
  end

endmodule
