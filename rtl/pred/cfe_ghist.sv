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

  // PUSH OR REPAIR
  // A repair restores the checkpoint and replays up to two bits through the
  // same path as a push, so both read the buffer at one pointer.
  logic       [GhistPtrW-1:0] base_ptr;
  cfe_folds_t                 base_folds;
  logic                       update;
  logic       [          1:0] cnt;
  logic       [  PushMax-1:0] bits;
  cfe_folds_t                 folds_d;
  logic       [GhistPtrW-1:0] ptr_d;

  assign update     = repair_i || push_i;
  assign base_ptr   = repair_i ? repair_ckpt_i.ptr : ptr_q;
  assign base_folds = repair_i ? repair_ckpt_i.folds : folds_q;
  assign cnt        = repair_i ? repair_cnt_i : push_cnt_i;
  assign bits       = repair_i ? repair_bits_i : push_bits_i;
  assign ptr_d      = base_ptr - GhistPtrW'(cnt);

  for (genvar t = 0; t < TageMaxTables; t++) begin : g_table
    localparam int unsigned Len = hist_len(Cfg.tage_max_hist, t);
    logic out_first;
    logic out_second;

    assign out_first  = hist_q[GhistPtrW'(base_ptr+GhistPtrW'(Len-1))];
    assign out_second = hist_q[GhistPtrW'(base_ptr+GhistPtrW'(Len-2))];

    for (genvar f = 0; f < FoldN; f++) begin : g_fold
      localparam int unsigned W = fold_width(RowW, f);
      cfe_fold_t once;
      cfe_fold_t twice;

      assign once  = fold_push(base_folds[t][f], bits[0], out_first, W, Len);
      assign twice = fold_push(once, bits[1], out_second, W, Len);

      always_comb begin
        if (t >= Tables) begin
          folds_d[t][f] = '0;
        end else if (cnt == 2'd0) begin
          folds_d[t][f] = base_folds[t][f];
        end else if (cnt == 2'd1) begin
          folds_d[t][f] = once;
        end else begin
          folds_d[t][f] = twice;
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
  assign folds_o = repair_i ? folds_d : folds_q;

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
