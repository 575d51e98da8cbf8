// Types and constants shared by the prediction units and the fetch target queue.
package cfe_pred_pkg;
  import cfe_pkg::*;

  // GLOBAL HISTORY
  localparam int unsigned GhistN = 512;  // circular buffer bits
  localparam int unsigned GhistPtrW = $clog2(GhistN);
  localparam int unsigned TageMaxTables = 6;
  localparam int unsigned TagW = 8;
  localparam int unsigned FoldN = 3;  // index fold, two tag folds
  localparam int unsigned FoldW = 10;  // widest fold
  localparam int unsigned PushMax = 2;  // conditional branches per block

  // History lengths in 256ths of the longest history
  localparam int unsigned HistFrac[TageMaxTables] = '{5, 10, 22, 48, 110, 256};

  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned hist_len(int unsigned max_hist, int unsigned table_idx);
    int unsigned len;
    len = (HistFrac[table_idx] * max_hist) / 256;
    return (len < 2) ? 2 : len;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Fold widths: row index, first tag fold, second tag fold
  function automatic int unsigned fold_width(int unsigned row_w, int unsigned fold_idx);
    case (fold_idx)
      0: return row_w;
      1: return TagW;
      default: return TagW - 1;
    endcase
  endfunction

  typedef logic [FoldW-1:0] cfe_fold_t;
  typedef cfe_fold_t [TageMaxTables-1:0][FoldN-1:0] cfe_folds_t;

  typedef struct packed {
    logic [GhistPtrW-1:0] ptr;
    cfe_folds_t folds;
  } cfe_hist_ckpt_t;

  // PREDICTED BLOCK
  typedef struct packed {
    logic [VaW-1:0]                pc;
    logic [SlotW-1:0]              end_slot;
    logic                          taken;
    logic                          taken_rvc;
    cfe_br_e                       taken_kind;
    logic [VaW-1:0]                target;
    logic [PushMax-1:0]            cond_valid;  // conditional branches up to the end, in order
    logic [PushMax-1:0][SlotW-1:0] cond_slot;
  } cfe_pred_blk_t;

  // Next fetch address after a block
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [VaW-1:0] blk_next_pc(cfe_pred_blk_t blk);
    logic [VaW-1:0] end_pc;
    end_pc = {blk.pc[VaW-1:5], blk.end_slot, 1'b0};
    if (blk.taken) begin
      return blk.target;
    end else if (blk.end_slot == SlotW'(WinSlots - 1) && blk.taken_kind == BrNone) begin
      return {blk.pc[VaW-1:5] + 1'b1, 5'd0};
    end else begin
      return end_pc + (blk.taken_rvc ? VaW'(2) : VaW'(4));
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // REPAIR REQUEST
  // Sent in the cycle a redirect acts; predictors read their checkpoint of entry
  // ftq_idx and apply the replay in the next cycle.
  typedef struct packed {
    logic               valid;
    logic [FtqIdxW-1:0] ftq_idx;
    logic [1:0]         hist_cnt;   // history bits replayed after the checkpoint
    logic [PushMax-1:0] hist_bits;  // bit 0 pushed first
    logic [SlotW-1:0]   slot;       // redirecting instruction
    logic               is_cond;
    logic               taken;
    logic               ras_push;
    logic               ras_pop;
    logic [VaW-1:0]     ras_addr;
  } cfe_repair_t;

  // TRAINING REQUEST
  // The entry being freed, with its final outcome. Sent one cycle after the
  // predictors were asked to read their metadata of ftq_idx.
  typedef struct packed {
    logic valid;
    logic [FtqIdxW-1:0] ftq_idx;
    cfe_pred_blk_t blk;
    logic corrected;  // rewritten by a back-end or pre-decode redirect
    logic mispredict;  // rewritten by a back-end mispredict
    logic no_branch;  // pre-decode found no control transfer at the predicted end
    logic [SlotW-1:0] no_branch_slot;
    logic exit_override;  // P2 found the micro-BTB's taken conditional branch not taken
    logic [SlotW-1:0] exit_slot;
    logic [WinSlots-1:0] pd_cond_mask;
    logic [WinSlots-1:0] pd_cond_rvc;
    logic [WinSlots-1:0] pd_other_mask;
  } cfe_train_t;

endpackage
