// Directed test of the micro-op queue: fetch-side flushes after a routine is shown early.
module tb_uq_long_show
  import cfe_pkg::*;
(
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam cfe_cfg_t Cfg = CfeDefaultCfg;
  localparam logic [FtqIdxW-1:0] Entry = FtqIdxW'(9);
  localparam logic [VaW-1:0] Window = 48'h0000_8000_1160;
  localparam int unsigned PlainSlot = 0;  // 4-byte instruction at byte 0
  localparam int unsigned UcodeSlot = 2;  // microcoded instruction at byte 4
  localparam int unsigned NextSlot = 4;  // 4-byte instruction at byte 8
  localparam int unsigned Limit = Cfg.uop_queue_entries - SeqLanes;  // hidden micro-ops
  localparam int unsigned Length = 70;
  localparam int unsigned WaitBound = 200;

  `include "tb_uq_dut.svh"
  `include "tb_uq_steps.svh"

  task automatic fail(string msg);
    errors++;
    $display("ERROR long show test (%s) cycle %0d: %s", scene, cycle, msg);
  endtask

  int cycle;
  always @(posedge clk_i) cycle <= cycle + 1;

  // MICRO-OPS
  function automatic cfe_uop_t plain_uop(int id, int slot);
    return window_uop(id, 0, slot);
  endfunction

  function automatic cfe_uop_t placeholder(int id);
    cfe_uop_t m;
    m      = window_uop(id, 255, UcodeSlot);
    m.unit = UnitUcode;
    return m;
  endfunction

  function automatic cfe_uop_t routine_uop(int id, int u, int fault_at);
    cfe_uop_t m;
    m            = window_uop(id, u, UcodeSlot);
    m.first      = (u == 0);
    m.last       = (u == Length - 1);
    m.from_patch = 1'b1;
    if (u == fault_at) begin
      m.unit  = UnitNone;
      m.fault = FaultIllegal;
    end
    return m;
  endfunction

  // DELIVERY SIDE
  int deliveries  [$];  // end byte of each delivery
  int keep_cycles;

  always @(negedge clk_i) begin
    if (rst_n && deliver.valid) begin
      if (deliver.ftq_idx !== Entry) begin
        fail($sformatf("delivery in entry %0d", deliver.ftq_idx));
      end
      deliveries.push_back(int'(deliver.end_byte));
    end
    if (rst_n && seq_keep) begin
      keep_cycles++;
    end
  end

  task automatic reset_scene(logic build);
    reset_queue(build, 1'b1, 3);
    deliveries.delete();
    keep_cycles = 0;
  endtask

  // The fetch source offers a group of the plain instruction and the placeholder
  task automatic offer_head(logic build);
    cfe_uop_group_t g;
    g          = '0;
    g.valid[0] = 1'b1;
    g.uop[0]   = plain_uop(1, PlainSlot);
    g.valid[1] = 1'b1;
    g.uop[1]   = placeholder(2);
    if (build) begin
      dec_valid = 1'b1;
      dec_group = g;
    end else begin
      uc_valid = 1'b1;
      uc_group = g;
    end
    @(negedge clk_i);
    if (!(build ? dec_ready : uc_ready)) begin
      fail("group with the placeholder not taken");
    end
    finish_step();
  endtask

  // SCENE
  // The sequencer model offers the routine group by group and keeps its group
  // across a flush only while seq_keep is high. The refetched instruction after
  // the routine is offered from the cycle after the flush. Events are given as
  // cycles after the show write (show_at), or after the offer of the last group
  // (end_at), -1 for none.
  typedef enum int {
    EvNone,
    EvFlush,
    EvRedirect
  } event_e;

  task automatic run_scene(string name, logic build, event_e what, cfe_flush_src_e src, int show_at,
                           logic at_end, logic stall_start, int fault_at, logic pending);
    int   u;
    int   waited;
    int   since_show;
    logic shown;
    logic flushed;
    logic dropped;
    logic next_taken;
    int   shown_len;

    scene = name;
    reset_scene(build);
    if (stall_start) begin
      uop_ready = 1'b0;
    end
    offer_head(build);

    u          = 0;
    waited     = 0;
    since_show = -1;
    shown      = 1'b0;
    flushed    = 1'b0;
    dropped    = 1'b0;
    next_taken = 1'b0;
    shown_len  = 0;
    seq_idle   = 1'b0;
    while (!dropped && (u < Length || (flushed && !next_taken)) && waited < WaitBound) begin
      logic is_last;
      logic hit;
      is_last = (u + SeqLanes >= Length);

      // Event of this cycle
      hit = 1'b0;
      if (!flushed && (what != EvNone)) begin
        hit = at_end ? (shown && is_last) : (since_show == show_at);
      end
      if (hit && (what == EvFlush)) begin
        flush.valid = 1'b1;
        flush.src   = src;
        flushed     = 1'b1;
        if (!seq_keep) begin
          fail("flush after the show with seq_keep low");
        end
      end
      if (hit && (what == EvRedirect)) begin
        redirect.valid = 1'b1;
        redirect.kind  = RedirMispredict;
        dropped        = 1'b1;
      end
      if (pending && shown) begin
        commit_pending = 1'b1;
      end

      // Sequencer group
      if (u < Length) begin
        seq_valid = 1'b1;
        seq_group = '0;
        for (int k = 0; k < SeqLanes && u + k < Length; k++) begin
          seq_group.valid[k] = 1'b1;
          seq_group.uop[k]   = routine_uop(2, u + k, fault_at);
        end
      end

      // Refetched instruction after the routine
      if (flushed && !flush.valid && !next_taken) begin
        dec_valid          = build;
        uc_valid           = !build;
        dec_group          = '0;
        dec_group.valid[0] = 1'b1;
        dec_group.uop[0]   = plain_uop(3, NextSlot);
        uc_group           = dec_group;
      end

      @(negedge clk_i);
      if (seq_valid && seq_ready) begin
        u = u + SeqLanes;
        waited = 0;
      end else begin
        waited++;
      end
      if ((dec_valid && dec_ready) || (uc_valid && uc_ready)) begin
        next_taken = 1'b1;
        if (u < Length) begin
          fail("instruction after the routine taken while the routine is open");
        end
      end
      if (!shown && deliver.valid && (deliver.end_byte == 6'(2 * UcodeSlot + 4))) begin
        shown      = 1'b1;
        since_show = 0;
        shown_len  = u;
      end else if (shown) begin
        since_show++;
      end
      if (stall_start && shown) begin
        uop_ready = 1'b1;
      end

      finish_step();
    end
    seq_valid = 1'b0;
    seq_idle  = 1'b1;
    repeat (24) finish_step();

    // Checks
    if (!shown) begin
      fail("routine never shown early");
    end
    if (waited >= WaitBound && fault_at < 0) begin
      fail($sformatf("no progress at micro-op %0d", u));
    end
    if (deliveries.size() < 2 || deliveries[0] != 2 * PlainSlot + 4 ||
        deliveries[1] != 2 * UcodeSlot + 4) begin
      fail($sformatf(
           "deliveries %p, expected %0d then %0d at the show",
           deliveries,
           2 * PlainSlot + 4,
           2 * UcodeSlot + 4
           ));
    end
    if (dropped) begin
      if (keep_cycles == 0 || seq_keep || uop.valid != '0) begin
        fail("redirect did not empty the queue and drop seq_keep");
      end
    end else if (fault_at >= 0) begin
      // The fault micro-op is the last one at rename
      int want_n;
      want_n = 1 + fault_at + 1;
      if (seen_imm.size() != want_n) begin
        fail(
            $sformatf(
            "%0d micro-ops at rename, expected %0d up to the fault", seen_imm.size(), want_n
            ));
      end
    end else begin
      int want_n;
      want_n = 1 + Length + (flushed ? 1 : 0);
      if (seen_imm.size() != want_n) begin
        fail($sformatf("%0d micro-ops at rename, expected %0d", seen_imm.size(), want_n));
      end
      for (int i = 0; i < seen_imm.size() && i < want_n; i++) begin
        logic [31:0] want;
        want = (i == 0) ? {24'd1, 8'd0} : (i <= Length) ? {24'd2, 8'(i - 1)} : {24'd3, 8'd0};
        if (seen_imm[i] !== want) begin
          fail($sformatf("micro-op %0d at rename is %h, expected %h", i, seen_imm[i], want));
          break;
        end
      end
      if (deliveries[deliveries.size()-1] != (flushed ? 2 * NextSlot + 4 : 2 * UcodeSlot + 4)) begin
        fail($sformatf("last delivery at byte %0d", deliveries[deliveries.size()-1]));
      end
      if (shown_len <= Limit - SeqLanes) begin
        fail($sformatf("shown after %0d micro-ops", shown_len));
      end
    end
    if (pending && !dropped && fault_at < 0 && boundaries != 1) begin
      fail($sformatf("%0d commit boundaries, expected one after the routine", boundaries));
    end
    commit_pending = 1'b0;
  endtask

  // SCENE BESIDE THE END
  // A placeholder-only group is taken beside the long routine's last group and its
  // short routine opens in the next cycle. A flush then meets an ordinary hidden
  // routine: the queue closes it, and it is delivered once after the refetch.
  localparam int unsigned ShortLength = 6;

  function automatic cfe_uop_t short_uop(int u);
    cfe_uop_t m;
    m       = window_uop(4, u, NextSlot);
    m.first = (u == 0);
    m.last  = (u == ShortLength - 1);
    return m;
  endfunction

  task automatic offer_short(int from);
    seq_valid = 1'b1;
    seq_group = '0;
    for (int k = 0; k < SeqLanes && from + k < ShortLength; k++) begin
      seq_group.valid[k] = 1'b1;
      seq_group.uop[k]   = short_uop(from + k);
    end
  endtask

  task automatic scene_beside_end(cfe_flush_src_e src, int flush_after);
    int u;
    int waited;
    scene = $sformatf("flush %0d cycles after the end, routine opened beside it", flush_after);
    reset_scene(1'b1);
    offer_head(1'b1);
    seq_idle = 1'b0;

    // Long routine, with the next placeholder offered beside its last group
    u = 0;
    waited = 0;
    while (u < Length && waited < WaitBound) begin
      seq_valid = 1'b1;
      seq_group = '0;
      for (int k = 0; k < SeqLanes && u + k < Length; k++) begin
        seq_group.valid[k] = 1'b1;
        seq_group.uop[k]   = routine_uop(2, u + k, -1);
      end
      if (u + SeqLanes >= Length) begin
        dec_valid             = 1'b1;
        dec_group             = '0;
        dec_group.valid[0]    = 1'b1;
        dec_group.uop[0]      = placeholder(4);
        dec_group.uop[0].pc   = Window + VaW'(2 * NextSlot);
        dec_group.uop[0].slot = SlotW'(NextSlot);
      end
      @(negedge clk_i);
      if (seq_ready) begin
        u = u + SeqLanes;
        waited = 0;
        if (u >= Length && !dec_ready) begin
          fail("placeholder-only group not taken beside the routine end");
        end
      end else begin
        waited++;
      end
      finish_step();
    end

    // Short routine opens, then the flush
    for (int c = 0; c <= flush_after; c++) begin
      if (c == 0 && seq_keep) begin
        fail("seq_keep high after the routine's last write");
      end
      if (c == flush_after) begin
        flush.valid = 1'b1;
        flush.src   = src;
      end
      offer_short(0);
      @(negedge clk_i);
      finish_step();
    end

    // Refetch of the placeholder after the long routine, then the short routine
    u = 0;
    waited = 0;
    while (waited < WaitBound) begin
      dec_valid             = 1'b1;
      dec_group             = '0;
      dec_group.valid[0]    = 1'b1;
      dec_group.uop[0]      = placeholder(4);
      dec_group.uop[0].pc   = Window + VaW'(2 * NextSlot);
      dec_group.uop[0].slot = SlotW'(NextSlot);
      @(negedge clk_i);
      if (dec_ready) begin
        finish_step();
        break;
      end
      waited++;
      finish_step();
    end
    while (u < ShortLength && waited < WaitBound) begin
      offer_short(u);
      @(negedge clk_i);
      if (seq_ready) begin
        u = u + SeqLanes;
      end else begin
        waited++;
      end
      finish_step();
    end
    seq_idle = 1'b1;
    repeat (24) finish_step();

    if (seen_imm.size() != 1 + Length + ShortLength) begin
      fail($sformatf(
           "%0d micro-ops at rename, expected %0d", seen_imm.size(), 1 + Length + ShortLength));
    end
    for (int i = 0; i < seen_imm.size(); i++) begin
      logic [31:0] want;
      want = (i == 0) ? {24'd1, 8'd0} : (i <= Length) ? {24'd2, 8'(i - 1)} :
          {24'd4, 8'(i - 1 - Length)};
      if (seen_imm[i] !== want) begin
        fail($sformatf("micro-op %0d at rename is %h, expected %h", i, seen_imm[i], want));
        break;
      end
    end
  endtask

  // SCENE AFTER A REDIRECT
  // The first routine after a back-end redirect is shown at its first write when
  // its placeholder is the first lane taken, and a flush in the next cycle keeps
  // it. With a plain instruction ahead of the placeholder the routine stays hidden,
  // and the flush removes its first group.
  localparam int unsigned FirstLength = 6;

  function automatic cfe_uop_t first_uop(int u);
    cfe_uop_t m;
    m       = window_uop(2, u, UcodeSlot);
    m.first = (u == 0);
    m.last  = (u == FirstLength - 1);
    return m;
  endfunction

  task automatic offer_first(int from);
    seq_valid = 1'b1;
    seq_group = '0;
    for (int k = 0; k < SeqLanes && from + k < FirstLength; k++) begin
      seq_group.valid[k] = 1'b1;
      seq_group.uop[k]   = first_uop(from + k);
    end
  endtask

  task automatic take_group(cfe_uop_group_t g, logic build, string what);
    int waited;
    waited = 0;
    while (waited < WaitBound) begin
      dec_valid = build;
      uc_valid  = !build;
      dec_group = g;
      uc_group  = g;
      @(negedge clk_i);
      if (dec_ready || uc_ready) begin
        finish_step();
        return;
      end
      waited++;
      finish_step();
    end
    fail($sformatf("%s not taken", what));
  endtask

  task automatic scene_after_redirect(logic build, logic head, int flush_at, logic pending);
    cfe_uop_group_t g;
    int u;
    int waited;
    logic [31:0] want[$];
    scene = $sformatf("first routine after a redirect, %s, %s, flush %0d after the first write%s",
                      build ? "build" : "stream", head ? "plain instruction ahead" :
                      "placeholder first", flush_at, pending ? ", patch restart before it" : "");
    reset_scene(build);
    redirect.valid = 1'b1;
    redirect.kind  = RedirResume;
    finish_step();
    flush.valid = 1'b1;
    flush.src   = FlushBackend;
    finish_step();
    deliveries.delete();
    seen_imm.delete();

    // A commit that swaps while the sequencer holds the start drops the taken
    // placeholder, and the flag must survive that flush.
    if (pending) begin
      g = '0;
      g.valid[0] = 1'b1;
      g.uop[0] = placeholder(2);
      take_group(g, build, "placeholder before the swap");
      commit_pending = 1'b1;
      waited = 0;
      while (boundaries == 0 && waited < 8) begin
        @(negedge clk_i);
        waited++;
        finish_step();
      end
      if (boundaries == 0) begin
        fail("no commit boundary while the start is held");
      end
      commit_pending = 1'b0;
      flush.valid = 1'b1;
      flush.src = FlushPatch;
      finish_step();
      if (deliveries.size() != 0) begin
        fail("delivery before the routine's first write");
      end
    end
    seq_idle = 1'b0;

    g = '0;
    g.valid[0] = 1'b1;
    g.uop[0] = head ? plain_uop(1, PlainSlot) : placeholder(2);
    g.valid[1] = head;
    g.uop[1] = placeholder(2);
    take_group(g, build, "group with the placeholder");

    // First group, then a flush in the next cycle
    offer_first(0);
    @(negedge clk_i);
    if (!seq_ready) begin
      fail("first group not taken");
    end
    if (deliver.valid != !head) begin
      fail($sformatf("delivery %0d in the first write", deliver.valid));
    end
    finish_step();
    // The sequencer holds back the last group until the flush
    for (int c = 1; c <= flush_at; c++) begin
      if (c == flush_at) begin
        flush.valid = 1'b1;
        flush.src   = FlushOverride;
        offer_first(SeqLanes);
      end
      @(negedge clk_i);
      if ((seq_keep != !head) || ((c == 1) && (uop.valid[0] != !head))) begin
        fail($sformatf("seq_keep %0d and output %0d %0d cycles after the first write", seq_keep,
                       uop.valid[0], c));
      end
      finish_step();
    end

    // The rest of the routine, or all of it again from the refetch
    if (head) begin
      g = '0;
      g.valid[0] = 1'b1;
      g.uop[0] = placeholder(2);
      take_group(g, build, "refetched placeholder");
    end
    u = head ? 0 : SeqLanes;
    waited = 0;
    while (u < FirstLength && waited < WaitBound) begin
      offer_first(u);
      @(negedge clk_i);
      if (seq_ready) begin
        u = u + SeqLanes;
      end else begin
        waited++;
      end
      finish_step();
    end
    seq_idle = 1'b1;
    g = '0;
    g.valid[0] = 1'b1;
    g.uop[0] = plain_uop(3, NextSlot);
    take_group(g, build, "instruction after the routine");
    repeat (8) finish_step();

    if (head) begin
      want.push_back({24'd1, 8'd0});
    end
    for (int i = 0; i < FirstLength; i++) begin
      want.push_back({24'd2, 8'(i)});
    end
    want.push_back({24'd3, 8'd0});
    if (seen_imm != want) begin
      fail($sformatf("micro-ops at rename %p, expected %p", seen_imm, want));
    end
    if (deliveries.size() == 0 || deliveries[deliveries.size()-1] != 2 * NextSlot + 4) begin
      fail($sformatf("deliveries %p", deliveries));
    end
  endtask

  // An exception redirect right behind a resume clears the flag, so its trap-entry
  // routine is hidden until its end and delivers nothing.
  localparam int unsigned TrapLength = 13;

  task automatic scene_trap_after_resume();
    int u;
    int waited;
    int keeps;
    scene = "exception redirect in the cycle after a resume";
    reset_scene(1'b1);
    redirect.valid = 1'b1;
    redirect.kind  = RedirResume;
    finish_step();
    redirect.valid = 1'b1;
    redirect.kind  = RedirException;
    finish_step();
    flush.valid = 1'b1;
    flush.src   = FlushBackend;
    finish_step();
    deliveries.delete();
    seen_imm.delete();
    seq_idle = 1'b0;
    u = 0;
    waited = 0;
    keeps = 0;
    while (u < TrapLength && waited < WaitBound) begin
      seq_valid = 1'b1;
      seq_group = '0;
      for (int k = 0; k < SeqLanes && u + k < TrapLength; k++) begin
        seq_group.valid[k] = 1'b1;
        seq_group.uop[k]   = window_uop(5, u + k, UcodeSlot);
        seq_group.uop[k].first = (u + k == 0);
        seq_group.uop[k].last = (u + k == TrapLength - 1);
      end
      @(negedge clk_i);
      if (seq_keep) begin
        keeps++;
      end
      if ((u + SeqLanes < TrapLength) && (uop.valid != '0)) begin
        fail("trap-entry routine visible before its last write");
      end
      if (seq_ready) begin
        u = u + SeqLanes;
      end else begin
        waited++;
      end
      finish_step();
    end
    seq_idle = 1'b1;
    repeat (8) finish_step();
    if (keeps != 0 || deliveries.size() != 0) begin
      fail($sformatf("seq_keep in %0d cycles and %0d deliveries", keeps, deliveries.size()));
    end
    if (seen_imm.size() != TrapLength) begin
      fail($sformatf("%0d micro-ops at rename, expected %0d", seen_imm.size(), TrapLength));
    end
  endtask

  // MAIN
  initial begin
    start_test();
    run_scene("pre-decode flush after the show, build", 1, EvFlush, FlushPredecode, 1, 0, 0, -1, 0);
    run_scene("override flush after the show, build", 1, EvFlush, FlushOverride, 1, 0, 0, -1, 0);
    run_scene("pre-decode flush after the show, stream", 0, EvFlush, FlushPredecode, 1, 0, 0, -1,
              0);
    run_scene("override flush after the show, stream", 0, EvFlush, FlushOverride, 1, 0, 0, -1, 0);
    run_scene("pre-decode flush in the last write cycle", 1, EvFlush, FlushPredecode, 0, 1, 0, -1,
              0);
    run_scene("override flush in the last write cycle", 0, EvFlush, FlushOverride, 0, 1, 0, -1, 0);
    run_scene("flush three cycles after the show", 1, EvFlush, FlushPredecode, 3, 0, 0, -1, 0);
    run_scene("part write at the show", 1, EvFlush, FlushPredecode, 1, 0, 1, -1, 0);
    run_scene("back-end redirect after the show", 1, EvRedirect, FlushBackend, 2, 0, 0, -1, 0);
    run_scene("commit pending after the show", 1, EvFlush, FlushOverride, 1, 0, 0, -1, 1);
    run_scene("fault after the show", 1, EvFlush, FlushPredecode, 4, 0, 0, 66, 0);
    run_scene("no flush", 1, EvNone, FlushPredecode, 0, 0, 0, -1, 1);
    scene_beside_end(FlushOverride, 0);
    scene_beside_end(FlushPredecode, 1);
    scene_after_redirect(1'b1, 1'b0, 1, 1'b0);
    scene_after_redirect(1'b0, 1'b0, 1, 1'b0);
    scene_after_redirect(1'b0, 1'b0, 3, 1'b0);
    scene_after_redirect(1'b1, 1'b0, 1, 1'b1);
    scene_after_redirect(1'b1, 1'b1, 1, 1'b0);
    scene_after_redirect(1'b0, 1'b1, 1, 1'b0);
    scene_trap_after_resume();
    end_test("long show", 21);
  end

endmodule
