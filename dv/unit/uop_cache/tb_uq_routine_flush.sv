// Directed test of the micro-op queue: a fetch-side flush ends the wait for a placeholder's routine.
module tb_uq_routine_flush
  import cfe_pkg::*;
(
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam cfe_cfg_t Cfg = CfeDefaultCfg;
  localparam logic [FtqIdxW-1:0] Entry = FtqIdxW'(5);
  localparam logic [VaW-1:0] Window = 48'h0000_8000_1040;
  localparam int unsigned PlainSlot = 0;  // 4-byte instruction at byte 0
  localparam int unsigned UcodeSlot = 2;  // microcoded instruction at byte 4
  localparam int unsigned RefetchWait = 8;  // progress bound of the pipeline model
  localparam int unsigned TrapLength = 13;  // micro-ops of the trap-entry routine

  `include "tb_uq_dut.svh"
  `include "tb_uq_steps.svh"

  task automatic fail(string msg);
    errors++;
    $display("ERROR routine flush test (%s) step %0d: %s", scene, step_count, msg);
  endtask

  // MICRO-OPS
  function automatic cfe_uop_t plain_uop(int id);
    return window_uop(id, 0, PlainSlot);
  endfunction

  function automatic cfe_uop_t placeholder(int id);
    cfe_uop_t m;
    m      = window_uop(id, 255, UcodeSlot);
    m.unit = UnitUcode;
    return m;
  endfunction

  function automatic cfe_uop_t routine_uop(int id, int u, int length, logic [GenW-1:0] gen);
    cfe_uop_t m;
    m          = window_uop(id, u, UcodeSlot);
    m.first    = (u == 0);
    m.last     = (u == length - 1);
    m.from_rom = 1'b1;
    m.gen      = gen;
    return m;
  endfunction

  // PLACEHOLDERS
  always @(negedge clk_i) begin
    if (rst_n && uop_ready) begin
      for (int k = 0; k < DeliverW; k++) begin
        if (uop.valid[k] && uop.uop[k].unit == UnitUcode) begin
          fail("placeholder reached rename");
        end
      end
    end
  end

  task automatic expect_delivery(logic valid, int end_byte, string what);
    if (deliver.valid !== valid || (valid && (deliver.ftq_idx !== Entry ||
                                              deliver.end_byte !== 6'(end_byte)))) begin
      fail($sformatf(
           "delivery point after %s: valid %b entry %0d end byte %0d, expected %b %0d %0d",
           what,
           deliver.valid,
           deliver.ftq_idx,
           deliver.end_byte,
           valid,
           Entry,
           end_byte
           ));
    end
  endtask

  // Decode offers the refetched placeholder until the queue takes it
  task automatic refetch_placeholder(int id);
    int waited;
    waited = 0;
    forever begin
      dec_valid          = 1'b1;
      dec_group.valid[0] = 1'b1;
      dec_group.uop[0]   = placeholder(id);
      @(negedge clk_i);
      if (dec_ready) begin
        expect_delivery(1'b0, 0, "the refetched placeholder");
        finish_step();
        break;
      end
      waited++;
      if (waited > RefetchWait) begin
        fail($sformatf("queue refused the refetched placeholder for %0d cycles", waited));
        finish_step();
        break;
      end
      finish_step();
    end
  endtask

  // The sequencer delivers a whole routine once its start is taken
  task automatic run_routine(int id, int length, logic [GenW-1:0] gen);
    int u;
    int waited;
    u        = 0;
    waited   = 0;
    seq_idle = 1'b0;
    while (u < length && waited <= RefetchWait) begin
      seq_valid = 1'b1;
      seq_group = '0;
      for (int k = 0; k < SeqLanes && u + k < length; k++) begin
        seq_group.valid[k] = 1'b1;
        seq_group.uop[k]   = routine_uop(id, u + k, length, gen);
      end
      @(negedge clk_i);
      if (seq_ready) begin
        u = u + SeqLanes;
        waited = 0;
        if (u >= length) begin
          expect_delivery(1'b1, 2 * UcodeSlot + 4, "the routine end");
        end
      end else begin
        waited++;
      end
      finish_step();
    end
    if (u < length) begin
      fail("queue refused the routine");
    end
    seq_idle = 1'b1;
  endtask

  // Micro-ops at rename against the program order of the scene
  task automatic expect_rename(int plain_id, int routine_id, int length, logic [GenW-1:0] gen);
    repeat (4) finish_step();
    if (seen_imm.size() != 1 + length) begin
      fail($sformatf("%0d micro-ops reached rename, expected %0d", seen_imm.size(), 1 + length));
    end
    for (int i = 0; i < seen_imm.size(); i++) begin
      logic [31:0] want;
      want = (i == 0) ? {plain_id[23:0], 8'd0} : {routine_id[23:0], 8'(i - 1)};
      if (seen_imm[i] !== want || (i > 0 && seen_gen[i] !== gen)) begin
        fail($sformatf(
             "micro-op %0d at rename is %h generation %0d, expected %h generation %0d",
             i,
             seen_imm[i],
             seen_gen[i],
             want,
             gen
             ));
      end
    end
  endtask

  // SCENE A
  // The pipeline model's trace: the placeholder is written while the commit
  // write sets pending, so its routine never starts before the swap.
  task automatic scene_pending_start();
    scene = "start held by a pending commit";
    reset_queue(1'b1, 1'b1, 2);

    // Slot 0 of the window
    dec_valid          = 1'b1;
    dec_group.valid[0] = 1'b1;
    dec_group.uop[0]   = plain_uop(1);
    @(negedge clk_i);
    if (!dec_ready) begin
      fail("first instruction not taken");
    end
    expect_delivery(1'b1, 2 * PlainSlot + 4, "the first instruction");
    finish_step();

    // Placeholder, with the commit write in the same cycle
    dec_valid          = 1'b1;
    dec_group.valid[0] = 1'b1;
    dec_group.uop[0]   = placeholder(2);
    @(negedge clk_i);
    if (!dec_ready) begin
      fail("placeholder not taken");
    end
    expect_delivery(1'b0, 0, "the placeholder");
    finish_step();

    // Pending seen, sequencer idle with the start held
    commit_pending = 1'b1;
    @(negedge clk_i);
    if (!commit_boundary) begin
      fail("no commit boundary with the sequencer idle and no routine written");
    end
    finish_step();

    // Swap
    @(negedge clk_i);
    finish_step();
    commit_pending = 1'b0;

    // FlushPatch drops the held start
    flush.valid = 1'b1;
    flush.src = FlushPatch;
    @(negedge clk_i);
    finish_step();

    // Refetch of the microcoded instruction under the new image
    finish_step();
    refetch_placeholder(2);
    run_routine(2, 6, GenW'(1));
    expect_rename(1, 2, 6, GenW'(1));
    if (boundaries != 1) begin
      fail($sformatf("commit boundary raised %0d times, expected once", boundaries));
    end
  endtask

  // SCENE B
  // The routine has started and is partly written, still hidden from rename,
  // when a fetch-side flush discards it.
  task automatic scene_hidden_routine(cfe_flush_src_e src);
    scene = (src == FlushPredecode) ? "hidden routine, pre-decode flush" :
        "hidden routine, override flush";
    reset_queue(1'b1, 1'b1, 2);

    // Group ending in the placeholder
    dec_valid          = 1'b1;
    dec_group.valid[0] = 1'b1;
    dec_group.uop[0]   = plain_uop(11);
    dec_group.valid[1] = 1'b1;
    dec_group.uop[1]   = placeholder(12);
    @(negedge clk_i);
    if (!dec_ready) begin
      fail("group ending in the placeholder not taken");
    end
    expect_delivery(1'b1, 2 * PlainSlot + 4, "the group ending in the placeholder");
    finish_step();

    // First sequencer group of a ten micro-op routine
    seq_idle  = 1'b0;
    seq_valid = 1'b1;
    for (int k = 0; k < SeqLanes; k++) begin
      seq_group.valid[k] = 1'b1;
      seq_group.uop[k]   = routine_uop(12, k, 10, GenW'(0));
    end
    @(negedge clk_i);
    if (!seq_ready) begin
      fail("first routine group not taken");
    end
    finish_step();

    // Flush with the routine open, the sequencer drops it
    seq_idle    = 1'b1;
    flush.valid = 1'b1;
    flush.src   = src;
    @(negedge clk_i);
    finish_step();

    // Refetch and a full routine
    finish_step();
    refetch_placeholder(12);
    run_routine(12, 10, GenW'(0));
    expect_rename(11, 12, 10, GenW'(0));
    if (boundaries != 0) begin
      fail("commit boundary without a commit");
    end
  endtask

  // SCENE C
  // The commit write sets pending in the cycle after an exception redirect. The
  // sequencer holds the trap start, so the boundary and the swap come first and
  // the trap-entry routine follows the FlushPatch flush under the new generation.
  task automatic scene_trap_after_swap();
    int u;
    int waited;
    scene = "trap start held by a commit after the redirect";
    reset_queue(1'b1, 1'b1, 2);

    // Exception redirect
    redirect.valid = 1'b1;
    redirect.kind  = RedirException;
    @(negedge clk_i);
    finish_step();

    // Pending seen in the back-end flush cycle
    flush.valid    = 1'b1;
    flush.src      = FlushBackend;
    commit_pending = 1'b1;
    @(negedge clk_i);
    if (!commit_boundary) begin
      fail("no commit boundary with the trap start held");
    end
    finish_step();

    // Swap
    @(negedge clk_i);
    finish_step();
    commit_pending = 1'b0;

    // FlushPatch while the trap start is still held
    flush.valid = 1'b1;
    flush.src = FlushPatch;
    @(negedge clk_i);
    finish_step();

    // Trap-entry routine
    u        = 0;
    waited   = 0;
    seq_idle = 1'b0;
    while (u < TrapLength && waited <= RefetchWait) begin
      seq_valid = 1'b1;
      seq_group = '0;
      for (int k = 0; k < SeqLanes && u + k < TrapLength; k++) begin
        seq_group.valid[k] = 1'b1;
        seq_group.uop[k]   = routine_uop(21, u + k, TrapLength, GenW'(1));
      end
      @(negedge clk_i);
      if (seq_ready) begin
        u      = u + SeqLanes;
        waited = 0;
        expect_delivery(1'b0, 0, "a trap-entry group");
      end else begin
        waited++;
      end
      finish_step();
    end
    seq_idle = 1'b1;
    if (u < TrapLength) begin
      fail("queue refused the trap-entry routine after the swap");
    end

    // Rename sees the routine once
    repeat (4) finish_step();
    if (seen_imm.size() != TrapLength) begin
      fail($sformatf("%0d micro-ops reached rename, expected %0d", seen_imm.size(), TrapLength));
    end
    for (int i = 0; i < seen_imm.size(); i++) begin
      if (seen_imm[i] !== {24'd21, 8'(i)} || seen_gen[i] !== GenW'(1)) begin
        fail($sformatf("micro-op %0d at rename is %h generation %0d", i, seen_imm[i], seen_gen[i]));
      end
    end
    if (boundaries != 1) begin
      fail($sformatf("commit boundary raised %0d times, expected once", boundaries));
    end
  endtask

  // MAIN
  initial begin
    start_test();
    scene_pending_start();
    scene_hidden_routine(FlushPredecode);
    scene_hidden_routine(FlushOverride);
    scene_trap_after_swap();
    end_test("routine flush", 4);
  end

endmodule
