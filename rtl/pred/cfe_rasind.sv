// Return stack with per-block checkpoints and the history-tagged indirect target table.
module cfe_rasind
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter cfe_cfg_t    Cfg    = CfeDefaultCfg,
    parameter int unsigned SweepW = $clog2(Cfg.sweep_cycles)
) (
    // Shared structs are read in part
    // verilator lint_off UNUSEDSIGNAL
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        sweep_i,
    input  logic          [ SweepW-1:0] sweep_addr_i,
    output logic                        stall_o,
    // P0
    input  logic          [    VaW-1:0] p0_pc_i,
    input  logic                        p0_req_i,
    input  logic                        p0_en_i,
    input  logic                        p0_go_i,
    input  logic                        p1_go_i,
    input  cfe_fold_t                   itt_fold_i,
    output logic          [    VaW-1:0] ras_top_o,
    output logic          [    VaW-1:0] ras_below_o,
    // P2
    input  logic                        p2_fire_i,
    input  logic          [FtqIdxW-1:0] p2_idx_i,
    input  cfe_pred_blk_t               p2_blk_i,
    output logic                        itt_hit_o,
    output logic          [    VaW-1:0] itt_target_o,
    // Repair and training
    input  cfe_repair_t                 repair_i,
    input  logic                        ckpt_rd_i,
    input  logic          [FtqIdxW-1:0] ckpt_rd_idx_i,
    output logic          [    VaW-1:0] ckpt_top_o,
    input  logic                        train_rd_i,
    input  logic          [FtqIdxW-1:0] train_rd_idx_i,
    input  cfe_train_t                  train_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned RasN = Cfg.ras_entries;
  localparam int unsigned RasPtrW = $clog2(RasN);
  localparam int unsigned IttN = Cfg.itt_entries;
  localparam int unsigned IttIdxW = $clog2(IttN);
  localparam int unsigned IttTagW = 10;
  localparam int unsigned FtqW = $clog2(Cfg.ftq_entries);

  typedef struct packed {
    logic [RasPtrW-1:0] ptr;
    logic [VaW-1:1]     top;
  } ras_ckpt_t;

  typedef struct packed {
    logic               valid;
    logic [IttTagW-1:0] tag;
    logic [1:0]         ctr;
    logic [VaW-1:1]     target;
  } itt_entry_t;

  typedef struct packed {
    logic [IttIdxW-1:0] idx;
    logic [IttTagW-1:0] tag;
    logic               hit;
    itt_entry_t         entry;
  } itt_meta_t;

  // RETURN STACK
  // Overflow wraps onto the oldest entry. A checkpoint holds the top pointer
  // and the top two values, so a repair restores both, and entries further
  // down stay as the wrong path left them.
  logic        [    VaW-1:1] stack_q       [RasN];
  logic        [RasPtrW-1:0] ptr_q;
  ras_ckpt_t                 ras_ckpt_rd;
  logic        [    VaW-1:1] below_ckpt_rd;
  logic                      repair_q;
  // verilator lint_off UNUSEDSIGNAL
  cfe_repair_t               repair_info_q;
  // verilator lint_on UNUSEDSIGNAL

  // The P2 push is written to the stack a cycle late from a register, so the
  // walk does not drive the write enables of every entry. Reads bypass it.
  logic                      push_wr_q;
  logic        [RasPtrW-1:0] push_ptr_q;
  logic        [    VaW-1:1] push_addr_q;
  logic        [    VaW-1:1] top;
  logic        [    VaW-1:1] below;

  // A pending push always lands on the top, so the entry below needs no bypass
  assign top         = (push_wr_q && push_ptr_q == ptr_q) ? push_addr_q : stack_q[ptr_q];
  assign below       = stack_q[RasPtrW'(ptr_q-1'b1)];
  assign ras_top_o   = {top, 1'b0};
  assign ras_below_o = {below, 1'b0};

  logic           p2_push;
  logic           p2_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic [VaW-1:0] p2_ret_addr;
  // verilator lint_on UNUSEDSIGNAL

  assign p2_push = p2_fire_i && p2_blk_i.taken && p2_blk_i.taken_kind == BrCall;
  assign p2_pop = p2_fire_i && p2_blk_i.taken && p2_blk_i.taken_kind == BrRet;
  assign p2_ret_addr = {p2_blk_i.pc[VaW-1:5], p2_blk_i.end_slot, 1'b0} +
                       (p2_blk_i.taken_rvc ? VaW'(2) : VaW'(4));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (repair_q) begin
      if (repair_info_q.ras_push) begin
        ptr_q <= ras_ckpt_rd.ptr + 1'b1;
      end else if (repair_info_q.ras_pop) begin
        ptr_q <= ras_ckpt_rd.ptr - 1'b1;
      end else begin
        ptr_q <= ras_ckpt_rd.ptr;
      end
    end else if (p2_push) begin
      ptr_q <= ptr_q + 1'b1;
    end else if (p2_pop) begin
      ptr_q <= ptr_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_wr_q <= 1'b0;
    end else begin
      push_wr_q <= p2_push && !repair_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_push) begin
      push_ptr_q  <= RasPtrW'(ptr_q + 1'b1);
      push_addr_q <= p2_ret_addr[VaW-1:1];
    end
  end

  // A repair in the cycle after a push comes after it, so its writes win
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RasN; i++) begin
        stack_q[i] <= '0;
      end
    end else begin
      if (push_wr_q) begin
        stack_q[push_ptr_q] <= push_addr_q;
      end
      if (repair_q) begin
        stack_q[RasPtrW'(ras_ckpt_rd.ptr-1'b1)] <= below_ckpt_rd;
        stack_q[ras_ckpt_rd.ptr] <= ras_ckpt_rd.top;
        if (repair_info_q.ras_push) begin
          stack_q[RasPtrW'(ras_ckpt_rd.ptr+1'b1)] <= repair_info_q.ras_addr[VaW-1:1];
        end
      end
    end
  end

  ras_ckpt_t            ras_ckpt_wr;
  logic      [FtqW-1:0] ras_ckpt_raddr;

  assign ras_ckpt_wr.ptr = ptr_q;
  assign ras_ckpt_wr.top = top;

  // The FTQ reads the checkpoint top ahead of a pre-decode return redirect. A
  // repair read wins the port, and every repair drops that redirect anyway.
  assign ras_ckpt_raddr = repair_i.valid ? repair_i.ftq_idx[FtqW-1:0] : ckpt_rd_idx_i[FtqW-1:0];
  assign ckpt_top_o = {ras_ckpt_rd.top, 1'b0};

  cfe_ram_1r1w #(
      .Depth(Cfg.ftq_entries),
      .Width($bits(ras_ckpt_t))
  ) u_ras_ckpt (
      .clk_i  (clk_i),
      .re_i   (repair_i.valid || ckpt_rd_i),
      .raddr_i(ras_ckpt_raddr),
      .rdata_o(ras_ckpt_rd),
      .we_i   (p2_fire_i),
      .waddr_i(p2_idx_i[FtqW-1:0]),
      .wdata_i(ras_ckpt_wr)
  );

  // The entry below the top has an array of its own, so that both arrays stay
  // small enough for flops and the top keeps its read timing
  cfe_ram_1r1w #(
      .Depth(Cfg.ftq_entries),
      .Width(VaW - 1)
  ) u_ras_below (
      .clk_i  (clk_i),
      .re_i   (repair_i.valid),
      .raddr_i(repair_i.ftq_idx[FtqW-1:0]),
      .rdata_o(below_ckpt_rd),
      .we_i   (p2_fire_i),
      .waddr_i(p2_idx_i[FtqW-1:0]),
      .wdata_i(below)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_q <= 1'b0;
    end else begin
      repair_q <= repair_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (repair_i.valid) begin
      repair_info_q <= repair_i;
    end
  end

  // INDIRECT TARGET TABLE
  logic       [IttIdxW-1:0] p0_itt_idx;
  logic       [IttTagW-1:0] p0_itt_tag;
  itt_entry_t               itt_rdata;
  logic                     itt_wr;
  itt_entry_t               itt_wr_entry;
  itt_meta_t                train_meta;

  // The block's start slot enters index and tag, so that calls that end
  // blocks of one window under the same history keep their own targets
  assign p0_itt_idx = p0_pc_i[5+:IttIdxW] ^ IttIdxW'(itt_fold_i) ^
                      (IttIdxW'(p0_pc_i[4:1]) << (IttIdxW - SlotW));
  assign p0_itt_tag = p0_pc_i[5+IttIdxW+:IttTagW] ^ IttTagW'(itt_fold_i >> 1) ^
                      IttTagW'(p0_pc_i[4:1]);

  cfe_pred_table #(
      .Depth(IttN),
      .Width($bits(itt_entry_t))
  ) u_itt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sweep_i     (sweep_i),
      .sweep_addr_i(IttIdxW'(sweep_addr_i)),
      .rd_req_i    (p0_req_i),
      .rd_en_i     (p0_en_i),
      .rd_addr_i   (p0_itt_idx),
      .rd_data_o   (itt_rdata),
      .rd_block_o  (stall_o),
      .wr_valid_i  (itt_wr),
      .wr_addr_i   (train_meta.idx),
      .wr_data_i   (itt_wr_entry)
  );

  logic      [IttIdxW-1:0] p1_idx_q;
  logic      [IttTagW-1:0] p1_tag_q;
  logic                    p1_sweep_q;
  itt_meta_t               p2_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_sweep_q <= 1'b1;
    end else if (p0_go_i) begin
      p1_sweep_q <= sweep_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p0_go_i) begin
      p1_idx_q <= p0_itt_idx;
      p1_tag_q <= p0_itt_tag;
    end
    if (p1_go_i) begin
      p2_meta_q.idx   <= p1_idx_q;
      p2_meta_q.tag   <= p1_tag_q;
      p2_meta_q.hit   <= !p1_sweep_q && itt_rdata.valid && itt_rdata.tag == p1_tag_q;
      p2_meta_q.entry <= itt_rdata;
    end
  end

  assign itt_hit_o    = p2_meta_q.hit;
  assign itt_target_o = {p2_meta_q.entry.target, 1'b0};

  cfe_ram_1r1w #(
      .Depth(Cfg.ftq_entries),
      .Width($bits(itt_meta_t))
  ) u_meta (
      .clk_i  (clk_i),
      .re_i   (train_rd_i),
      .raddr_i(train_rd_idx_i[FtqW-1:0]),
      .rdata_o(train_meta),
      .we_i   (p2_fire_i),
      .waddr_i(p2_idx_i[FtqW-1:0]),
      .wdata_i(p2_meta_q)
  );

  // ITT TRAINING
  // A wrong target first lowers the confidence of a hit entry and replaces it
  // once the confidence is gone; a right one raises it.
  logic train_indirect;

  assign train_indirect = train_i.valid && train_i.blk.taken &&
                          (train_i.blk.taken_kind == BrIndir || train_i.blk.taken_kind == BrCall);

  always_comb begin
    itt_wr_entry = train_meta.entry;
    if (train_i.mispredict) begin
      if (train_meta.hit && train_meta.entry.ctr != 2'b00) begin
        itt_wr_entry.ctr = train_meta.entry.ctr - 1'b1;
      end else begin
        itt_wr_entry.valid  = 1'b1;
        itt_wr_entry.tag    = train_meta.tag;
        itt_wr_entry.ctr    = 2'b01;
        itt_wr_entry.target = train_i.blk.target[VaW-1:1];
      end
    end else if (train_meta.hit && train_meta.entry.ctr != 2'b11) begin
      itt_wr_entry.ctr = train_meta.entry.ctr + 1'b1;
    end
  end

  assign itt_wr = train_indirect && (train_i.mispredict || train_meta.hit) &&
                  (itt_wr_entry != train_meta.entry);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_pop_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p2_push && p2_pop));
  a_no_fire_in_repair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_q |-> !p2_fire_i);
  a_push_on_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_wr_q |-> push_ptr_q == ptr_q);
  a_repair_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      repair_i.valid |-> !(repair_i.ras_push && repair_i.ras_pop));
`endif

endmodule
