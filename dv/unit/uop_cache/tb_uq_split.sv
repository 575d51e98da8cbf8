// Directed test of the micro-op queue: groups written in part behind a rename stall.
module tb_uq_split
  import cfe_pkg::*;
(
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam cfe_cfg_t Cfg = CfeDefaultCfg;
  localparam int unsigned Depth = Cfg.uop_queue_entries;
  localparam logic [FtqIdxW-1:0] Entry = FtqIdxW'(9);
  localparam logic [VaW-1:0] Window = 48'h0000_8000_2200;
  localparam int unsigned PlainSlot = 0;
  localparam int unsigned UcodeSlot = 2;
  localparam int unsigned TakeWait = 4;  // cycles a group that fits may wait

  `include "tb_uq_dut.svh"
  `include "tb_uq_steps.svh"

  task automatic fail(string msg);
    errors++;
    $display("ERROR queue split test (%s) step %0d: %s", scene, step_count, msg);
  endtask

  // MICRO-OPS
  function automatic cfe_uop_t plain_uop(int id, int u, int length);
    cfe_uop_t m;
    m       = window_uop(id, u, PlainSlot);
    m.first = (u == 0);
    m.last  = (u == length - 1);
    return m;
  endfunction

  function automatic cfe_uop_t placeholder(int id);
    cfe_uop_t m;
    m      = plain_uop(id, 255, 1);
    m.unit = UnitUcode;
    m.pc   = Window + VaW'(2 * UcodeSlot);
    m.slot = SlotW'(UcodeSlot);
    return m;
  endfunction

  function automatic cfe_uop_t routine_uop(int id, int u, int length);
    cfe_uop_t m;
    m          = plain_uop(id, u, length);
    m.pc       = Window + VaW'(2 * UcodeSlot);
    m.slot     = SlotW'(UcodeSlot);
    m.from_rom = 1'b1;
    return m;
  endfunction

  // EXPECTED STREAM
  logic [31:0] want_imm[$];

  // Rename stalled while the scene fills the queue
  task automatic reset_scene();
    reset_queue(1'b1, 1'b0, 2);
    want_imm.delete();
  endtask

  // Group of single micro-op instructions first_id and on
  function automatic cfe_uop_group_t plain_group(int first_id, int count);
    cfe_uop_group_t g;
    g = '0;
    for (int k = 0; k < count; k++) begin
      g.valid[k] = 1'b1;
      g.uop[k]   = plain_uop(first_id + k, 0, 1);
    end
    return g;
  endfunction

  task automatic expect_plain(int first_id, int count);
    for (int i = 0; i < count; i++) begin
      want_imm.push_back({24'(first_id + i), 8'd0});
    end
  endtask

  // Decode offers a group until the queue takes it
  task automatic offer(cfe_uop_group_t g, string what);
    int waited;
    waited = 0;
    forever begin
      dec_valid = 1'b1;
      dec_group = g;
      @(negedge clk_i);
      if (dec_ready) begin
        finish_step();
        break;
      end
      waited++;
      if (waited > TakeWait) begin
        fail($sformatf("queue refused %s for %0d cycles", what, waited));
        finish_step();
        break;
      end
      finish_step();
    end
  endtask

  // Single micro-op instructions 0 to count-1 into the stalled queue
  task automatic fill_plain(int count);
    for (int first = 0; first < count; first += DeliverW) begin
      int n;
      n = (count - first < DeliverW) ? count - first : DeliverW;
      offer(plain_group(first, n), "a fill group");
      expect_plain(first, n);
    end
  endtask

  // Offers a group that does not fit and checks the part write of that cycle. The
  // group stays offered in the next cycle, where the caller may add a flush.
  task automatic offer_part(cfe_uop_group_t g, logic delivers);
    dec_valid = 1'b1;
    dec_group = g;
    @(negedge clk_i);
    if (dec_ready) begin
      fail("group taken although it does not fit");
    end
    if (deliver.valid !== delivers) begin
      fail($sformatf(
           "delivery point valid %b after the part write, expected %b", deliver.valid, delivers));
    end
    finish_step();
    dec_valid = 1'b1;
    dec_group = g;
  endtask

  // Lanes of the part write one cycle back, from the queue's write count
  task automatic expect_part_lanes(int lanes);
    @(negedge clk_i);
    if (int'(events.from_decode) != lanes) begin
      fail($sformatf("part write took %0d lanes, expected %0d", events.from_decode, lanes));
    end
  endtask

  // Rename takes everything, which must be the expected stream once each
  task automatic expect_rename();
    uop_ready = 1'b1;
    repeat (16) finish_step();
    if (seen_imm.size() != want_imm.size()) begin
      fail($sformatf("%0d micro-ops reached rename, expected %0d", seen_imm.size(), want_imm.size()
           ));
    end
    for (int i = 0; i < seen_imm.size() && i < want_imm.size(); i++) begin
      if (seen_imm[i] !== want_imm[i]) begin
        fail($sformatf("micro-op %0d at rename is %h, expected %h", i, seen_imm[i], want_imm[i]));
        break;
      end
    end
  endtask

  // SCENE A
  // One free entry: one lane is written, the rest waits in decode until rename
  // frees entries.
  task automatic scene_one_free();
    scene = "one free entry";
    reset_scene();
    fill_plain(Depth - 1);
    offer_part(plain_group(Depth - 1, DeliverW), 1'b1);
    expect_part_lanes(1);
    finish_step();
    for (int c = 0; c < 3; c++) begin
      dec_valid = 1'b1;
      dec_group = plain_group(Depth - 1, DeliverW);
      @(negedge clk_i);
      if (dec_ready || events.from_decode != 0 || deliver.valid) begin
        fail("write into the full queue");
      end
      finish_step();
    end
    uop_ready = 1'b1;
    offer(plain_group(Depth - 1, DeliverW), "the rest of the group");
    expect_plain(Depth - 1, DeliverW);
    expect_rename();
  endtask

  // SCENE B
  // A cracked pair meets the one free entry. Its first micro-op stays hidden, and
  // a fetch-side flush or the commit boundary with its patch flush removes it, so
  // the pair presented again reaches rename once.
  task automatic scene_cracked(logic boundary);
    cfe_uop_group_t g;
    scene = boundary ? "cracked pair at the split, commit boundary" :
        "cracked pair at the split, fetch-side flush";
    reset_scene();
    fill_plain(Depth - 1);
    g = '0;
    g.valid[0] = 1'b1;
    g.uop[0] = plain_uop(Depth - 1, 0, 2);
    g.valid[1] = 1'b1;
    g.uop[1] = plain_uop(Depth - 1, 1, 2);
    g.valid[2] = 1'b1;
    g.uop[2] = plain_uop(Depth, 0, 1);
    offer_part(g, 1'b0);

    if (boundary) begin
      commit_pending = 1'b1;
      expect_part_lanes(1);
      if (!commit_boundary) begin
        fail("no commit boundary with the sequencer idle");
      end
      finish_step();
      dec_valid = 1'b1;
      dec_group = g;
      @(negedge clk_i);
      if (dec_ready || events.from_decode != 0) begin
        fail("write after the commit boundary");
      end
      finish_step();
      commit_pending = 1'b0;
      flush.valid = 1'b1;
      flush.src = FlushPatch;
      @(negedge clk_i);
    end else begin
      flush.valid = 1'b1;
      flush.src   = FlushPredecode;
      expect_part_lanes(1);
    end
    finish_step();
    finish_step();

    uop_ready = 1'b1;
    offer(g, "the pair presented again");
    want_imm.push_back({24'(Depth - 1), 8'd0});
    want_imm.push_back({24'(Depth - 1), 8'd1});
    expect_plain(Depth, 1);
    expect_rename();
    if (boundaries != (boundary ? 1 : 0)) begin
      fail($sformatf("commit boundary raised %0d times", boundaries));
    end
  endtask

  // SCENE C
  // A back-end redirect in the cycle after a part write empties the queue, and
  // only the new path reaches rename.
  task automatic scene_redirect();
    scene = "part write, then back-end redirect";
    reset_scene();
    fill_plain(Depth - 4);
    offer_part(plain_group(Depth - 4, DeliverW), 1'b1);
    redirect.valid = 1'b1;
    redirect.kind  = RedirMispredict;
    expect_part_lanes(4);
    finish_step();
    want_imm.delete();
    uop_ready = 1'b1;
    offer(plain_group(200, 4), "the first group after the redirect");
    expect_plain(200, 4);
    expect_rename();
  endtask

  // SCENE D
  // The sequencer group with the routine's last micro-op is written in part, and
  // the group that holds only the next placeholder is taken beside its rest.
  task automatic scene_routine_end();
    cfe_uop_group_t g;
    logic both;
    scene = "routine end written in part";
    reset_scene();
    fill_plain(Depth - 6);
    g = '0;
    g.valid[0] = 1'b1;
    g.uop[0] = plain_uop(Depth - 6, 0, 1);
    g.valid[1] = 1'b1;
    g.uop[1] = placeholder(300);
    offer(g, "the group ending in a placeholder");
    expect_plain(Depth - 6, 1);

    // First four micro-ops of a routine of six fit, the last two find one entry
    seq_idle  = 1'b0;
    seq_valid = 1'b1;
    for (int k = 0; k < SeqLanes; k++) begin
      seq_group.valid[k] = 1'b1;
      seq_group.uop[k]   = routine_uop(300, k, 6);
    end
    @(negedge clk_i);
    if (!seq_ready) begin
      fail("first routine group not taken");
    end
    finish_step();

    both = 1'b0;
    for (int c = 0; c < 6 && !both; c++) begin
      seq_valid = 1'b1;
      for (int k = 0; k < 2; k++) begin
        seq_group.valid[k] = 1'b1;
        seq_group.uop[k]   = routine_uop(300, 4 + k, 6);
      end
      dec_valid          = 1'b1;
      dec_group.valid[0] = 1'b1;
      dec_group.uop[0]   = placeholder(301);
      uop_ready          = (c == 3);
      @(negedge clk_i);
      if (c == 0 && seq_ready) begin
        fail("routine end taken although it does not fit");
      end
      if (dec_ready != seq_ready) begin
        fail("placeholder group not taken beside the routine end");
      end
      both = seq_ready && dec_ready;
      finish_step();
    end
    if (!both) begin
      fail("routine end never taken");
    end
    for (int u = 0; u < 6; u++) begin
      want_imm.push_back({24'd300, 8'(u)});
    end

    // The next routine, of two micro-ops
    seq_valid = 1'b1;
    for (int k = 0; k < 2; k++) begin
      seq_group.valid[k] = 1'b1;
      seq_group.uop[k]   = routine_uop(301, k, 2);
    end
    @(negedge clk_i);
    if (!seq_ready) begin
      fail("second routine not taken");
    end
    finish_step();
    seq_idle = 1'b1;
    want_imm.push_back({24'd301, 8'd0});
    want_imm.push_back({24'd301, 8'd1});
    expect_rename();
  endtask

  // MAIN
  initial begin
    start_test();
    scene_one_free();
    scene_cracked(1'b0);
    scene_cracked(1'b1);
    scene_redirect();
    scene_routine_end();
    end_test("queue split", 5);
  end

endmodule
