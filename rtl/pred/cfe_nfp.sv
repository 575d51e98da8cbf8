// Next-fetch control: micro-BTB, the P0 to P2 prediction pipeline and the override.
module cfe_nfp
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter cfe_cfg_t    Cfg    = CfeDefaultCfg,
    parameter int unsigned SweepW = $clog2(Cfg.sweep_cycles)
) (
    // Shared structs are read in part
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Pipeline control from the fetch target queue
    input  logic                                       adv_i,
    input  logic                                       kill_i,
    input  logic                                       restart_valid_i,
    input  logic          [     VaW-1:0]               restart_pc_i,
    input  logic                                       override_i,
    input  logic          [ FtqIdxW-1:0]               wptr_i,
    input  logic                                       sweep_i,
    input  logic          [  SweepW-1:0]               sweep_addr_i,
    output logic                                       stall_o,
    input  logic                                       read_first_i,
    output logic                                       train_busy_o,
    // P1 write and P2 result
    output logic                                       p1_valid_o,
    output cfe_pred_blk_t                              p1_blk_o,
    output logic                                       p2_valid_o,
    output logic          [ FtqIdxW-1:0]               p2_idx_o,
    output cfe_pred_blk_t                              p2_blk_o,
    output logic                                       p2_override_o,
    output logic                                       p2_fire_o,
    output logic                                       p0_go_o,
    output logic                                       p1_go_o,
    // Direction predictor
    output logic          [     VaW-1:0]               p0_pc_o,
    output logic                                       p0_req_o,
    output logic                                       p0_en_o,
    input  logic                                       p0_loop_exit_i,
    input  logic          [   SlotW-1:0]               p0_loop_slot_i,
    output logic                                       p0_loop_reach_o,
    output logic          [ PushMax-1:0][   SlotW-1:0] p2_cond_slot_o,
    input  logic          [ PushMax-1:0][WinSlots-1:0] p2_slot_taken_i,
    input  logic          [WinSlots-1:0]               p2_slot_loop_i,
    output logic          [         1:0]               p2_push_cnt_o,
    output logic          [ PushMax-1:0]               p2_push_bits_o,
    // Return stack and indirect table
    input  logic          [     VaW-1:0]               ras_top_i,
    input  logic          [     VaW-1:0]               ras_below_i,
    input  logic          [     VaW-1:0]               ras_third_i,
    input  logic                                       itt_hit_i,
    input  logic          [     VaW-1:0]               itt_target_i,
    // Training
    input  logic                                       train_rd_i,
    input  logic          [ FtqIdxW-1:0]               train_rd_idx_i,
    input  cfe_train_t                                 train_i
    // verilator lint_on UNUSEDSIGNAL
);

  // SWEEP COPY
  // The FTQ's sweep flag arrives late, so the P0 request is formed from a copy
  // of it held here. The copy steps with the FTQ's count and clears with it.
  // The BTB keeps sweep_i, because its paths from the port have ample slack.
  logic sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
    end else begin
      sweep_q <= sweep_i && (sweep_addr_i != SweepW'(Cfg.sweep_cycles - 1));
    end
  end

  // P0
  logic                    p0_valid_q;
  logic                    p0_idle_q;
  logic                    p1_idle_q;
  logic          [VaW-1:0] p0_pc_q;
  cfe_pred_blk_t           ubtb_pred;
  logic          [VaW-1:0] ubtb_next_pc;
  cfe_pred_blk_t           p0_blk;
  logic                    p0_go;

  logic                    ubtb_update_q;
  logic                    ubtb_fix_q;
  cfe_pred_blk_t           ubtb_update_blk_q;
  logic          [VaW-1:0] p0_ras_top;

  cfe_ubtb #(
      .Cfg(Cfg)
  ) u_ubtb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lookup_pc_i (p0_pc_q),
      .ras_top_i   (p0_ras_top),
      .lookup_go_i (p0_go),
      .exit_i      (p0_loop_exit_i),
      .exit_slot_i (p0_loop_slot_i),
      .pred_o      (ubtb_pred),
      .next_pc_o   (ubtb_next_pc),
      .exit_reach_o(p0_loop_reach_o),
      .update_i    (ubtb_update_q),
      .update_fix_i(ubtb_fix_q),
      .update_blk_i(ubtb_update_blk_q)
  );

  // The loop exit mark takes the loop branch out of the micro-BTB lookup, so
  // the block goes on past it to the next entry or the window end.
  assign p0_blk   = ubtb_pred;

  assign p0_pc_o  = p0_pc_q;
  assign p0_req_o = p0_valid_q && !sweep_q;
  assign p0_en_o  = p0_req_o && adv_i;
  assign p0_go    = !p0_idle_q && adv_i && !kill_i && !override_i;

  // P1
  logic                    p1_valid_q;
  cfe_pred_blk_t           p1_blk_q;
  logic          [VaW-1:0] p1_ras_top_q;  // P0 top of the block
  logic                    p1_go;

  // A not-taken block sends the FTQ the return stack top at its start, which a
  // return first in the block goes to. It is formed after the P1 flops to keep the
  // mux off the micro-BTB lookup.
  always_comb begin
    p1_blk_o = p1_blk_q;
    if (!p1_blk_q.taken) begin
      p1_blk_o.target = p1_ras_top_q;
    end
  end

  assign p1_valid_o = p1_valid_q;
  assign p1_go      = !p1_idle_q && adv_i && !kill_i && !override_i;

  assign p0_go_o    = p0_valid_q && adv_i && !kill_i && !override_i;
  assign p1_go_o    = p1_valid_q && adv_i && !kill_i && !override_i;

  // P2
  logic                        p2_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  cfe_pred_blk_t               p2_ubtb_q;  // the block as written at P1
  // verilator lint_on UNUSEDSIGNAL
  logic          [FtqIdxW-1:0] p2_idx_q;
  cfe_pred_blk_t               p2_final;
  logic          [    VaW-1:0] p2_ftq_target;  // return stack top if not taken

  always_comb begin
    p2_blk_o        = p2_final;
    p2_blk_o.target = p2_ftq_target;
  end

  assign p2_valid_o = p2_valid_q;
  assign p2_idx_o   = p2_idx_q;
  assign p2_fire_o  = p2_valid_q && adv_i && !kill_i;

  // P0 RETURN STACK TOP
  // The stack moves when a block leaves P2, so P0 applies the calls and
  // returns that the micro-BTB gave the blocks in P1 and P2. If P2 changes one
  // of them, the P0 block is dropped by the override.
  logic           p1_call;
  logic           p1_return;
  logic           p2_call;
  logic           p2_return;
  logic [VaW-1:0] p1_return_addr;
  logic [VaW-1:0] p2_return_addr;

  assign p1_call = p1_valid_q && p1_blk_q.taken && p1_blk_q.taken_kind == BrCall;
  assign p1_return = p1_valid_q && p1_blk_q.taken && p1_blk_q.taken_kind == BrRet;
  assign p2_call = p2_valid_q && p2_ubtb_q.taken && p2_ubtb_q.taken_kind == BrCall;
  assign p2_return = p2_valid_q && p2_ubtb_q.taken && p2_ubtb_q.taken_kind == BrRet;
  assign p1_return_addr = {p1_blk_q.pc[VaW-1:5], p1_blk_q.end_slot, 1'b0} +
                          (p1_blk_q.taken_rvc ? VaW'(2) : VaW'(4));
  assign p2_return_addr = {p2_ubtb_q.pc[VaW-1:5], p2_ubtb_q.end_slot, 1'b0} +
                          (p2_ubtb_q.taken_rvc ? VaW'(2) : VaW'(4));

  always_comb begin
    if (p1_call) begin
      p0_ras_top = p1_return_addr;
    end else if (p1_return) begin
      p0_ras_top = p2_call ? ras_top_i : p2_return ? ras_third_i : ras_below_i;
    end else if (p2_call) begin
      p0_ras_top = p2_return_addr;
    end else if (p2_return) begin
      p0_ras_top = ras_below_i;
    end else begin
      p0_ras_top = ras_top_i;
    end
  end

  // PIPELINE REGISTERS
  // p0_idle_q and p1_idle_q hold the inverted P0 and P1 valid bits. They drive
  // the wide P1 and P2 register enables, so that synthesis cannot share those
  // enables with p0_go_o and p1_go_o, which carry the late override to the ports.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p0_idle_q  <= 1'b1;
      p1_idle_q  <= 1'b1;
    end else begin
      if (kill_i) begin
        p0_valid_q <= restart_valid_i;
        p1_valid_q <= 1'b0;
        p2_valid_q <= 1'b0;
        p0_idle_q  <= !restart_valid_i;
        p1_idle_q  <= 1'b1;
      end else if (override_i) begin
        p0_valid_q <= 1'b1;
        p1_valid_q <= 1'b0;
        p2_valid_q <= 1'b0;
        p0_idle_q  <= 1'b0;
        p1_idle_q  <= 1'b1;
      end else if (adv_i) begin
        p1_valid_q <= p0_valid_q;
        p2_valid_q <= p1_valid_q;
        p1_idle_q  <= p0_idle_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (kill_i) begin
      p0_pc_q <= restart_pc_i;
    end else if (override_i) begin
      p0_pc_q <= blk_next_pc(p2_final);
    end else if (p0_go) begin
      p0_pc_q <= ubtb_next_pc;
    end
    if (p0_go) begin
      p1_blk_q     <= p0_blk;
      p1_ras_top_q <= p0_ras_top;
    end
    if (p1_go) begin
      p2_ubtb_q <= p1_blk_q;
      p2_idx_q  <= wptr_i;
    end
  end

  // MAIN BTB
  logic [PushMax-1:0] p2_cond_valid;
  logic [PushMax-1:0] p2_cond_loop;

  cfe_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adv_i          (adv_i),
      .sweep_i        (sweep_i),
      .sweep_addr_i   (sweep_addr_i),
      .stall_o        (stall_o),
      .read_first_i   (read_first_i),
      .train_busy_o   (train_busy_o),
      .p0_pc_i        (p0_pc_q),
      .p0_req_i       (p0_req_o),
      .p0_en_i        (p0_en_o),
      .p1_pc_i        (p1_blk_q.pc),
      .p1_go_i        (p1_go),
      .p2_valid_i     (p2_valid_q),
      .p2_pc_i        (p2_ubtb_q.pc),
      .p2_cond_valid_o(p2_cond_valid),
      .p2_cond_slot_o (p2_cond_slot_o),
      .p2_slot_taken_i(p2_slot_taken_i),
      .p2_push_cnt_o  (p2_push_cnt_o),
      .p2_push_bits_o (p2_push_bits_o),
      .ras_top_i      (ras_top_i),
      .itt_hit_i      (itt_hit_i),
      .itt_target_i   (itt_target_i),
      .p2_blk_o       (p2_final),
      .p2_ftq_target_o(p2_ftq_target),
      .p2_fire_i      (p2_fire_o),
      .p2_idx_i       (p2_idx_q),
      .train_rd_i     (train_rd_i),
      .train_rd_idx_i (train_rd_idx_i),
      .train_i        (train_i)
  );

  assign p2_override_o = p2_valid_q && (
      p2_final.end_slot != p2_ubtb_q.end_slot || p2_final.taken != p2_ubtb_q.taken ||
      p2_final.taken_kind != p2_ubtb_q.taken_kind || p2_final.taken_rvc != p2_ubtb_q.taken_rvc ||
      (p2_final.taken && p2_final.target != p2_ubtb_q.target));

  // MICRO-BTB UPDATE
  // Every P2 block trains the micro-BTB with the final prediction one cycle
  // later, so the two agree on hot blocks. A block with a loop exit decided by
  // the loop predictor is left out, so the back edge stays taken for the next
  // pass and the exit mark covers the exit.
  logic p2_loop_exit;

  for (genvar k = 0; k < PushMax; k++) begin : g_cond_loop
    assign p2_cond_loop[k] = p2_cond_valid[k] && p2_slot_loop_i[p2_cond_slot_o[k]];
  end

  always_comb begin
    p2_loop_exit = 1'b0;
    for (int k = 0; k < PushMax; k++) begin
      if (k < int'(p2_push_cnt_o) && p2_cond_loop[k] && !p2_push_bits_o[k]) begin
        p2_loop_exit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ubtb_update_q <= 1'b0;
      ubtb_fix_q    <= 1'b0;
    end else begin
      ubtb_update_q <= p2_fire_o && !p2_loop_exit;
      ubtb_fix_q    <= override_i && p2_override_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_fire_o) begin
      ubtb_update_blk_q <= p2_final;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The FTQ also drops P0 and P1 this way when it is full and P2 holds a block
  a_override_from_p2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) override_i |-> p2_valid_q);
  a_push_within_conds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p2_fire_o && p2_push_cnt_o != 2'd0 |-> p2_cond_valid[0]);
  a_idle_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p0_idle_q == !p0_valid_q && p1_idle_q == !p1_valid_q);
  a_no_read_in_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall_o |-> !adv_i);
  a_sweep_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_q == sweep_i);
`endif

endmodule
