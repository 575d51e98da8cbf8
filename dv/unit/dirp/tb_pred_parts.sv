// Directed checks of the indirect target table and of one banked predictor table.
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
  cfe_repair_t                 repair;

  cfe_rasind #(
      .Cfg(Cfg)
  ) u_rasind (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .sweep_i       (sweep),
      .sweep_addr_i  (sweep_addr),
      .stall_o       (),
      .p0_pc_i       (p0_pc),
      .p0_req_i      (p0_req),
      .p0_en_i       (p0_en),
      .p0_go_i       (p0_go),
      .p1_go_i       (p1_go),
      .itt_fold_i    (fold),
      .ras_top_o     (ras_top),
      .ras_below_o   (),
      .p2_fire_i     (p2_fire),
      .p2_idx_i      (p2_idx),
      .p2_blk_i      (p2_blk),
      .itt_hit_o     (itt_hit),
      .itt_target_o  (itt_target),
      .repair_i      (repair),
      .ckpt_rd_i     (1'b0),
      .ckpt_rd_idx_i ('0),
      .ckpt_top_o    (),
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

  // RETURN STACK REPAIR
  // Two calls, a block that is later redirected, and a wrong path after it
  // that returns twice and calls again. The repair must bring back both
  // entries that the wrong path touched.
  localparam logic [VaW-1:0] OuterCall = 48'h0000_8006_0000;
  localparam logic [VaW-1:0] InnerCall = 48'h0000_8006_1000;
  localparam logic [VaW-1:0] WrongCall = 48'h0000_8006_2000;
  localparam logic [VaW-1:0] PlainPc = 48'h0000_8006_3000;
  localparam int CallSlot = 5;
  localparam int RedirectIdx = 12;

  int ras_checks;

  // The return address of a 4-byte call at CallSlot
  function automatic logic [VaW-1:0] return_of(logic [VaW-1:0] pc);
    return pc + VaW'(2 * CallSlot + 4);
  endfunction

  task automatic ras_block(input int idx, input logic [VaW-1:0] pc, input cfe_br_e kind);
    rasind_idle();
    p2_fire           = 1'b1;
    p2_idx            = FtqIdxW'(idx);
    p2_blk            = '0;
    p2_blk.pc         = pc;
    p2_blk.end_slot   = (kind == BrNone) ? SlotW'(WinSlots - 1) : SlotW'(CallSlot);
    p2_blk.taken      = (kind != BrNone);
    p2_blk.taken_kind = kind;
    @(negedge clk_i);
    rasind_idle();
  endtask

  task automatic ras_expect(input logic [VaW-1:0] top, input string what);
    ras_checks++;
    if (ras_top !== top) begin
      errors++;
      $display("ERROR return stack %s: top %h, expected %h", what, ras_top, top);
    end
  endtask

  task automatic ras_wrong_path_repair();
    ras_block(RedirectIdx - 2, OuterCall, BrCall);
    ras_block(RedirectIdx - 1, InnerCall, BrCall);
    ras_expect(return_of(InnerCall), "after two calls");
    ras_block(RedirectIdx, PlainPc, BrNone);

    // Wrong path
    ras_block(RedirectIdx + 1, InnerCall + 48'h40, BrRet);
    ras_block(RedirectIdx + 2, OuterCall + 48'h40, BrRet);
    ras_block(RedirectIdx + 3, WrongCall, BrCall);
    ras_expect(return_of(WrongCall), "on the wrong path");

    // Redirect on the plain block, which holds no call or return
    rasind_idle();
    repair.valid   = 1'b1;
    repair.ftq_idx = FtqIdxW'(RedirectIdx);
    repair.slot    = SlotW'(CallSlot);
    @(negedge clk_i);
    rasind_idle();
    @(negedge clk_i);
    ras_expect(return_of(InnerCall), "after the repair");

    // The correct path returns
    ras_block(RedirectIdx + 1, InnerCall + 48'h40, BrRet);
    ras_expect(return_of(OuterCall), "after the first return");
  endtask

  // BANKED TABLE
  // Reads run beside the training writes so that the write buffer fills and
  // drains in every order. After each round the table is left idle until the
  // buffer is empty and every row is read back against the model.
  logic                  tbl_sweep;
  logic [TableAddrW-1:0] tbl_sweep_addr;
  logic                  tbl_rd_req;
  logic                  tbl_rd_en;
  logic [TableAddrW-1:0] tbl_rd_addr;
  logic [    TableW-1:0] tbl_rd_data;
  logic                  tbl_rd_block;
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
      .wr_valid_i  (tbl_wr),
      .wr_addr_i   (tbl_wr_addr),
      .wr_data_i   (tbl_wr_data)
  );

  task automatic table_idle();
    tbl_rd_req = 1'b0;
    tbl_rd_en  = 1'b0;
    tbl_wr     = 1'b0;
  endtask

  task automatic table_round();
    int cycles;
    cycles = $urandom_range(4, 24);
    for (int c = 0; c < cycles; c++) begin
      table_idle();
      tbl_rd_req  = ($urandom_range(0, 3) != 0);
      tbl_rd_addr = TableAddrW'($urandom_range(0, TableDepth - 1));
      if ($urandom_range(0, 1) == 0) begin
        tbl_wr                 = 1'b1;
        tbl_wr_addr            = TableAddrW'($urandom_range(0, TableDepth - 1));
        tbl_wr_data            = TableW'($urandom());
        tbl_model[tbl_wr_addr] = tbl_wr_data;
      end
      #1;
      tbl_rd_en = tbl_rd_req && !tbl_rd_block;
      @(negedge clk_i);
    end
    table_idle();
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
    rst_n = 1'b0;
    sweep = 1'b1;
    sweep_addr = '0;
    p0_pc = '0;
    fold = '0;
    p2_idx = '0;
    p2_blk = '0;
    train_rd_idx = '0;
    repair = '0;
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
    ras_checks = 0;
    ras_wrong_path_repair();

    for (int r = 0; r < int'(TableRounds); r++) begin
      table_round();
    end

    $display(
        "pred parts: indirect table lookups 3, return stack checks %0d, banked table rows checked %0d, errors %0d",
        ras_checks, tbl_checks, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
