// Speculative global history: circular bit buffer, folded histories and checkpoint repair.
module cfe_ghist
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         push_i,
    input  logic           [        1:0] push_cnt_i,
    input  logic           [PushMax-1:0] push_bits_i,
    output cfe_hist_ckpt_t               ckpt_o,
    input  logic                         repair_i,
    input  cfe_hist_ckpt_t               repair_ckpt_i,
    input  logic           [        1:0] repair_cnt_i,
    input  logic           [PushMax-1:0] repair_bits_i,
    output cfe_folds_t                   folds_o
);

  localparam int unsigned Tables = Cfg.tage_tables;
  localparam int unsigned RowW = $clog2(Cfg.tage_entries / 2);

  // Shifts one bit into a fold of width w over a history of length len. The
  // bit leaving the history is taken out at position len mod w.
  function automatic cfe_fold_t fold_push(cfe_fold_t fold, logic in_bit, logic out_bit,
                                          int unsigned w, int unsigned len);
    logic      [FoldW:0] shifted;
    cfe_fold_t           result;
    shifted = {fold, in_bit};
    result = shifted[FoldW-1:0];
    result[0] = result[0] ^ shifted[w];
    result[len%w] = result[len%w] ^ out_bit;
    for (int i = 0; i < FoldW; i++) begin
      if (i >= int'(w)) begin
        result[i] = 1'b0;
      end
    end
    return result;
  endfunction

  // STATE
  logic       [   GhistN-1:0] hist_q;
  logic       [GhistPtrW-1:0] ptr_q;  // newest bit
  cfe_folds_t                 folds_q;

  assign ckpt_o.ptr   = ptr_q;
  assign ckpt_o.folds = folds_q;

  // PUSH AND REPAIR
  // A repair restores the checkpoint and replays up to two bits. The push and
  // the replay shift their folds apart and are selected at the end, so that
  // the P2 walk does not reach the folds that index the tables after a repair.
  logic       [GhistPtrW-1:0] base_ptr;
  logic                       update;
  logic       [          1:0] cnt;
  logic       [  PushMax-1:0] bits;
  cfe_folds_t                 push_folds;
  cfe_folds_t                 repair_folds;
  cfe_folds_t                 folds_d;
  logic       [GhistPtrW-1:0] ptr_d;

  assign update   = repair_i || push_i;
  assign base_ptr = repair_i ? repair_ckpt_i.ptr : ptr_q;
  assign cnt      = repair_i ? repair_cnt_i : push_cnt_i;
  assign bits     = repair_i ? repair_bits_i : push_bits_i;
  assign ptr_d    = base_ptr - GhistPtrW'(cnt);
  assign folds_d  = repair_i ? repair_folds : push_folds;

  for (genvar t = 0; t < TageMaxTables; t++) begin : g_table
    localparam int unsigned Len = hist_len(Cfg.tage_max_hist, t);
    logic push_out_first;
    logic push_out_second;
    logic repair_out_first;
    logic repair_out_second;

    assign push_out_first    = hist_q[GhistPtrW'(ptr_q+GhistPtrW'(Len-1))];
    assign push_out_second   = hist_q[GhistPtrW'(ptr_q+GhistPtrW'(Len-2))];
    assign repair_out_first  = hist_q[GhistPtrW'(repair_ckpt_i.ptr+GhistPtrW'(Len-1))];
    assign repair_out_second = hist_q[GhistPtrW'(repair_ckpt_i.ptr+GhistPtrW'(Len-2))];

    for (genvar f = 0; f < FoldN; f++) begin : g_fold
      localparam int unsigned W = fold_width(RowW, f);
      cfe_fold_t push_once;
      cfe_fold_t push_twice;
      cfe_fold_t repair_once;
      cfe_fold_t repair_twice;

      assign push_once = fold_push(folds_q[t][f], push_bits_i[0], push_out_first, W, Len);
      assign push_twice = fold_push(push_once, push_bits_i[1], push_out_second, W, Len);
      assign repair_once = fold_push(
          repair_ckpt_i.folds[t][f], repair_bits_i[0], repair_out_first, W, Len
      );
      assign repair_twice = fold_push(repair_once, repair_bits_i[1], repair_out_second, W, Len);

      always_comb begin
        if (t >= Tables) begin
          push_folds[t][f]   = '0;
          repair_folds[t][f] = '0;
        end else begin
          case (push_cnt_i)
            2'd0:    push_folds[t][f] = folds_q[t][f];
            2'd1:    push_folds[t][f] = push_once;
            default: push_folds[t][f] = push_twice;
          endcase
          case (repair_cnt_i)
            2'd0:    repair_folds[t][f] = repair_ckpt_i.folds[t][f];
            2'd1:    repair_folds[t][f] = repair_once;
            default: repair_folds[t][f] = repair_twice;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q  <= '0;
      ptr_q   <= '0;
      folds_q <= '0;
    end else if (update) begin
      ptr_q   <= ptr_d;
      folds_q <= folds_d;
      if (cnt != 2'd0) begin
        hist_q[GhistPtrW'(base_ptr-1'b1)] <= bits[0];
      end
      if (cnt == 2'd2) begin
        hist_q[GhistPtrW'(base_ptr-2'd2)] <= bits[1];
      end
    end
  end

  // The first lookup after a repair already sees the repaired history
  assign folds_o = repair_i ? repair_folds : folds_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (Cfg.tage_max_hist + 2 * Cfg.ftq_entries + 2 * PushMax <= GhistN);
  initial assert (Tables <= TageMaxTables);
  initial assert (RowW <= FoldW);
  a_no_push_in_repair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_i |-> !push_i);
  a_push_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update |-> cnt <= 2'(PushMax));
`endif

endmodule
