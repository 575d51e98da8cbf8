// Random test of the micro-op queue against a program-order model of its three sources.
module tb_uq_check
  import cfe_pkg::*;
#(
    parameter int unsigned Cycles = 20000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam cfe_cfg_t Cfg = CfeDefaultCfg;

  `include "tb_uq_dut.svh"

  int errors;
  int cycle;

  task automatic fail(string msg);
    errors++;
    $display("ERROR queue test cycle %0d: %s", cycle, msg);
  endtask

  // PROGRAM
  // An instruction has 1 or 2 micro-ops, or is microcoded with a routine of 1 to 10
  // micro-ops. imm holds the instruction number and the micro-op number.
  typedef struct {
    int                 id;
    logic [FtqIdxW-1:0] ftq_idx;
    logic [SlotW-1:0]   slot;
    logic               rvc;
    logic [VaW-1:0]     pc;
    logic               taken;
    logic [VaW-1:0]     target;
    int                 uops;
    logic               ucode;
    logic               stops;    // serializing routine or fault
    logic               trap;
  } inst_t;

  inst_t prog[$];  // not yet fully written, in order
  int next_id;
  logic [FtqIdxW-1:0] cur_ftq;
  int cur_slot;
  logic [VaW-6:0] cur_window;

  // Queue fill phase: every instruction has a window and an FTQ entry of its own and
  // is predicted taken, and a group holds fill_group_insts of them.
  logic fill_mode;
  logic fill_redirect;  // empty the queue with a redirect in the next cycle
  logic fill_stall;
  logic fill_offer;
  int fill_window_uops;  // 0: one micro-op in the first window and two in every other
  int fill_group_insts;
  int fill_windows;
  int fill_written;
  int fill_counted;  // micro-ops written by the count of the queue's events
  int fill_last_id;
  logic [31:0] fill_lfsr;

  // The fill phase draws from a generator of its own, because $urandom would shift
  // the random sequence of the micro-op cache test that runs beside it.
  function automatic logic [31:0] fill_random();
    fill_lfsr = fill_lfsr ^ (fill_lfsr << 13);
    fill_lfsr = fill_lfsr ^ (fill_lfsr >> 17);
    fill_lfsr = fill_lfsr ^ (fill_lfsr << 5);
    return fill_lfsr;
  endfunction

  // Expected PC and predicted target of every instruction by number
  logic [VaW-1:0] pc_of[int];
  logic [VaW-1:0] target_of[int];

  function automatic cfe_uop_t make_uop(inst_t in, int u, logic from_seq);
    cfe_uop_t m;
    m = '0;
    m.unit = UnitAlu;
    m.imm = {in.id[23:0], 8'(u)};
    m.ftq_idx = in.ftq_idx;
    m.slot = in.slot;
    m.rvc = in.rvc;
    m.pc = in.pc;
    if (in.taken && (u == 0) && !from_seq) begin
      m.pred_taken  = 1'b1;
      m.pred_target = in.target;
    end
    m.first = (u == 0);
    m.last = (u == in.uops - 1);
    m.from_rom = from_seq;
    if (in.stops && (u == in.uops - 1)) begin
      if (from_seq) begin
        m.serialize = 1'b1;
      end else begin
        m.fault = FaultIllegal;
        m.unit  = UnitNone;
      end
    end
    return m;
  endfunction

  // Half the redirects that restart fetch land on a routine of two or more
  // sequencer groups, which the queue shows at its first write.
  logic target_ucode;

  task automatic gen_inst();
    inst_t in;
    int r;
    r = fill_mode ? 99 : $urandom_range(0, 99);
    in.id = next_id++;
    if (fill_mode) begin
      cur_ftq = (cur_ftq == FtqIdxW'(Cfg.ftq_entries - 1)) ? '0 : cur_ftq + 1'b1;
      cur_slot = int'(fill_random() % 15);
      cur_window = (VaW - 5)'({fill_random(), fill_random()});
    end else if ($urandom_range(0, 99) < 30) begin
      cur_ftq = (cur_ftq == FtqIdxW'(Cfg.ftq_entries - 1)) ? '0 : cur_ftq + 1'b1;
      cur_slot = $urandom_range(0, 3);
      cur_window = ($urandom_range(0, 3) == 0) ? cur_window : (VaW - 5)'({$urandom(), $urandom()});
    end
    in.ftq_idx = cur_ftq;
    in.rvc = fill_mode ? ((fill_random() % 2) == 0) : ($urandom_range(0, 1) == 0);
    in.slot = 4'(cur_slot % 16);
    in.pc = {cur_window, in.slot, 1'b0};
    cur_slot = cur_slot + (in.rvc ? 1 : 2);
    in.ucode = !fill_mode && (r < 10);
    if (fill_mode) begin
      in.uops = (fill_window_uops != 0) ? fill_window_uops : ((fill_windows == 0) ? 1 : 2);
      fill_windows++;
    end else begin
      in.uops = in.ucode ? $urandom_range(1, 10) : $urandom_range(1, 2);
    end
    in.stops = !fill_mode && ($urandom_range(0, 999) < 8);
    in.trap  = 1'b0;
    if (target_ucode) begin
      in.ucode = 1'b1;
      in.uops  = $urandom_range(SeqLanes + 1, 10);
      target_ucode = 1'b0;
    end
    in.taken = fill_mode || (!in.ucode && ($urandom_range(0, 99) < 15));
    if (fill_mode) begin
      in.target = VaW'({fill_random(), fill_random()});
    end else begin
      in.target = in.taken ? VaW'({$urandom(), $urandom()}) : '0;
    end
    pc_of[in.id] = in.pc;
    target_of[in.id] = in.target;
    prog.push_back(in);
  endtask

  // SOURCES
  // The testbench keeps one presentation pointer for the fetch sources and one for
  // the routine that the sequencer is delivering.
  int   present;  // index in prog of the next instruction to present
  int   group_n;  // instructions in the group on offer, 0 when none
  int   group_done;  // leading instructions of that group already written in part writes
  int   group_lanes;  // lanes of that group written by part writes, by the queue's counts
  logic group_on_uc;
  int   routine;  // index in prog of the routine on offer, -1 when none
  int   routine_uop;
  int   routine_take;
  logic seq_held;  // the offered sequencer group holds until taken or flushed
  logic sampled_keep;  // seq_keep in the last cycle
  logic pending_mode_build;
  logic stopped;
  logic boundary_seen;
  int   resume_at;

  task automatic build_group(output cfe_uop_group_t g, output int n);
    int lane;
    g = '0;
    n = 0;
    lane = 0;
    while (present + n < prog.size()) begin
      inst_t in;
      int need;
      if (fill_mode && (n == fill_group_insts)) begin
        break;
      end
      in   = prog[present+n];
      need = in.ucode ? 1 : in.uops;
      if (lane + need > DeliverW) begin
        break;
      end
      if (in.ucode) begin
        g.valid[lane] = 1'b1;
        g.uop[lane] = make_uop(in, 0, 1'b0);
        g.uop[lane].unit = UnitUcode;
        g.uop[lane].imm = {in.id[23:0], 8'hff};
        n++;
        break;
      end
      for (int u = 0; u < in.uops; u++) begin
        g.valid[lane] = 1'b1;
        g.uop[lane]   = make_uop(in, u, 1'b0);
        lane++;
      end
      n++;
      if (in.stops) begin
        break;
      end
    end
  endtask

  task automatic build_seq(output cfe_seq_group_t g, output int n);
    inst_t in;
    g  = '0;
    n  = 0;
    in = prog[routine];
    for (int k = 0; k < SeqLanes; k++) begin
      if (routine_uop + k < in.uops) begin
        g.valid[k] = 1'b1;
        g.uop[k]   = make_uop(in, routine_uop + k, 1'b1);
        n++;
      end
    end
  endtask

  // EXPECTED OUTPUT
  // Output micro-ops must come in program order, each once.
  int out_id;
  int out_uop;
  int delivered;

  task automatic expect_out(cfe_uop_t m);
    int id;
    int u;
    id = int'(m.imm[31:8]);
    u  = int'(m.imm[7:0]);
    if ((id != out_id) || (u != out_uop)) begin
      fail($sformatf(
           "delivered instruction %0d micro-op %0d, expected %0d %0d", id, u, out_id, out_uop));
      out_id  = id;
      out_uop = u;
    end
    if (m.unit == UnitUcode) begin
      fail("placeholder delivered");
    end
    if (pc_of.exists(id) && (m.pc != pc_of[id])) begin
      fail($sformatf("instruction %0d has PC %h, expected %h", id, m.pc, pc_of[id]));
    end
    if (target_of.exists(id) && (m.pred_target != ((u == 0) ? target_of[id] : '0))) begin
      fail($sformatf("instruction %0d micro-op %0d has target %h", id, u, m.pred_target));
    end
    if (m.last) begin
      out_id  = id + 1;
      out_uop = 0;
    end else begin
      out_uop = u + 1;
    end
    delivered++;
  endtask

  // Instructions whose micro-ops will never arrive are skipped in the expected order
  // only at a back-end redirect, which empties the queue.
  task automatic restart_program(logic trap);
    prog.delete();
    target_ucode = !trap && !fill_mode && ($urandom_range(0, 1) == 0);
    present = 0;
    group_n = 0;
    group_done = 0;
    group_lanes = 0;
    routine = -1;
    seq_held = 1'b0;
    stopped = 1'b0;
    if (trap) begin
      inst_t in;
      in.id = next_id++;
      in.ftq_idx = '0;
      in.slot = 4'($urandom_range(0, 15));
      in.rvc = 1'b0;
      in.pc = VaW'({$urandom(), $urandom()}) & ~VaW'(1);
      in.taken = 1'b0;
      in.target = '0;
      pc_of[in.id] = in.pc;
      target_of[in.id] = '0;
      in.uops = $urandom_range(2, 9);
      in.ucode = 1'b1;
      in.stops = 1'b0;
      in.trap = 1'b1;
      prog.push_back(in);
      routine = 0;
      routine_uop = 0;
    end
    out_id  = next_id - (trap ? 1 : 0);
    out_uop = 0;
  endtask

  // MAIN
  logic [1:0] flush_kind;
  int stat_writes[3];
  int stat_redirects;
  int stat_flushes;
  int stat_boundaries;
  int stat_rollbacks;
  int stat_parts;  // cycles that wrote part of a fetch-side group
  int stat_seq_parts;
  int stat_part_flushes;  // flush or redirect in the cycle after a part write
  int stat_part_redirects;
  int stat_crack_parts;  // part writes that end inside an instruction
  int stat_crack_flushes;  // fetch-side flushes while such a half is hidden
  int stat_kept_flushes;  // fetch-side flushes that keep a shown routine
  logic stall_bursts;  // rename stalls in runs of cycles
  int stall_left;
  logic part_last;  // the last cycle wrote part of a fetch group

  initial begin
    done_o = 1'b0;
    errors = 0;
    errors_o = 0;
    rst_n = 1'b0;
    redirect = '0;
    flush = '0;
    p2_done = '0;
    fe_build = 1'b0;
    uc_idle = 1'b1;
    uc_valid = 1'b0;
    uc_group = '0;
    dec_valid = 1'b0;
    dec_group = '0;
    seq_valid = 1'b0;
    seq_group = '0;
    seq_idle = 1'b1;
    dec_idle = 1'b1;
    commit_pending = 1'b0;
    uop_ready = 1'b0;
    next_id = 0;
    cur_ftq = '0;
    cur_slot = 0;
    cur_window = '0;
    pending_mode_build = 1'b0;
    boundary_seen = 1'b0;
    fill_mode = 1'b0;
    fill_redirect = 1'b0;
    fill_stall = 1'b0;
    fill_offer = 1'b0;
    fill_written = 0;
    fill_last_id = 0;
    fill_lfsr = 32'h2545f491;
    fill_windows = 0;
    fill_counted = 0;
    stall_bursts = 1'b0;
    stall_left = 0;
    part_last = 1'b0;
    stat_parts = 0;
    stat_seq_parts = 0;
    stat_part_flushes = 0;
    stat_part_redirects = 0;
    stat_crack_parts = 0;
    stat_crack_flushes = 0;
    stat_kept_flushes = 0;
    sampled_keep = 1'b0;
    resume_at = -1;
    delivered = 0;
    restart_program(1'b0);
    wait (start_i);
    repeat (3) @(posedge clk_i);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      step();
    end
    $display(
        "queue test: %0d micro-ops delivered, writes uc %0d dec %0d seq %0d, redirects %0d, flushes %0d (%0d keep a shown routine), boundaries %0d",
        delivered, stat_writes[0], stat_writes[1], stat_writes[2], stat_redirects, stat_flushes,
        stat_kept_flushes, stat_boundaries);
    if (delivered < 20000 || stat_boundaries == 0 || stat_writes[2] == 0 || stat_kept_flushes == 0)
        begin
      fail("queue test did not reach its stimulus targets");
    end

    // Rename stalls in runs, so the queue fills and writes groups in part
    stall_bursts = 1'b1;
    for (int c = 0; c < Cycles; c++) begin
      step();
      cycle++;
    end
    stall_bursts = 1'b0;
    $display(
        "queue test with stall runs: %0d part writes (%0d of the sequencer, %0d inside an instruction), %0d flushes and %0d redirects in the next cycle, %0d flushes with a hidden half",
        stat_parts, stat_seq_parts, stat_crack_parts, stat_part_flushes, stat_part_redirects,
        stat_crack_flushes);
    if (stat_parts == 0 || stat_seq_parts == 0 || stat_crack_parts == 0 || stat_part_flushes == 0
        || stat_part_redirects == 0) begin
      fail("queue test with stall runs did not reach its stimulus targets");
    end

    // Window shapes behind a rename stall
    fill_shape(1, 1);
    fill_shape(1, 8);
    fill_shape(2, 1);
    fill_shape(2, 4);
    fill_shape(1, 3);
    fill_shape(2, 3);
    fill_shape(0, 4);
    fill_shape(0, 3);
    errors_o = errors;
    done_o   = 1'b1;
  end

  task automatic step();
    drive();
    @(negedge clk_i);
    sample ();
    @(posedge clk_i);
    #1;
    update();
  endtask

  // The queue writes a group in part when it does not fit, so it fills to its depth
  // whatever the group. A write that ends inside an instruction of two micro-ops
  // keeps the first one hidden, so written instructions may hold one fewer.
  task automatic fill_shape(int window_uops, int group_insts);
    int   expected;
    int   held;
    int   counted;
    logic pair_next;
    expected = Cfg.uop_queue_entries;
    fill_mode = 1'b1;
    fill_window_uops = window_uops;
    fill_group_insts = group_insts;
    fill_windows = 0;
    fill_counted = 0;
    fill_redirect = 1'b1;
    fill_stall = 1'b1;
    fill_offer = 1'b1;
    for (int c = 0; c < 200; c++) begin
      step();
      cycle++;
    end
    held = fill_written;
    counted = fill_counted;
    pair_next = (group_n != 0) && (prog[present+group_done].uops == 2);
    if ((held != expected) && !(pair_next && (held == expected - 1))) begin
      fail($sformatf(
           "windows of %0d micro-ops, %0d to a group: queue took %0d, expected %0d",
           window_uops,
           group_insts,
           held,
           expected
           ));
    end
    if (counted != expected) begin
      fail($sformatf(
           "windows of %0d micro-ops, %0d to a group: queue counted %0d written, expected %0d",
           window_uops,
           group_insts,
           counted,
           expected
           ));
    end

    // Drain, which checks order, PC and target of every micro-op
    fill_offer = 1'b0;
    fill_stall = 1'b0;
    for (int c = 0; c < 40; c++) begin
      step();
      cycle++;
    end
    if ((out_id != fill_last_id + 1) || (out_uop != 0)) begin
      fail($sformatf(
           "windows of %0d micro-ops, %0d to a group: next delivery %0d.%0d, last written %0d",
           window_uops,
           group_insts,
           out_id,
           out_uop,
           fill_last_id
           ));
    end
    $display("queue fill: windows of %0d micro-ops, %0d to a group, %0d micro-ops held",
             window_uops, group_insts, counted);
  endtask

  // Values offered in this cycle
  logic fire_uc;
  logic fire_dec;
  logic fire_seq;
  int seq_n;
  cfe_deliver_t deliver_expect;

  task automatic drive();
    cfe_uop_group_t g;
    cfe_seq_group_t sg;
    int n;

    while (prog.size() < present + 12) begin
      gen_inst();
    end

    redirect = '0;
    flush = '0;

    // Back-end redirects and fetch-side flushes
    if (fill_mode) begin
      redirect.valid = fill_redirect;
      redirect.kind  = RedirMispredict;
      fill_redirect  = 1'b0;
    end else if (resume_at == cycle) begin
      redirect.valid = 1'b1;
      redirect.kind = ($urandom_range(0, 3) == 0) ? RedirException : RedirResume;
      resume_at = -1;
    end else if (boundary_seen) begin
      flush.valid = 1'b1;
      flush.src   = FlushPatch;
    end else if (stall_bursts && part_last && ($urandom_range(0, 9) < 3)) begin
      // A redirect right behind a part write of a fetch group
      redirect.valid = 1'b1;
      redirect.kind  = RedirMispredict;
    end else if ($urandom_range(0, 999) < 5) begin
      redirect.valid = 1'b1;
      redirect.kind  = RedirMispredict;
    end else if (((routine < 0) || !prog[routine].trap) && ($urandom_range(0, 999) < 15)) begin
      flush.valid = 1'b1;
      flush.src   = ($urandom_range(0, 1) == 0) ? FlushPredecode : FlushOverride;
    end else if (sampled_keep && ((routine < 0) || !prog[routine].trap)
        && ($urandom_range(0, 99) < 30)) begin
      flush.valid = 1'b1;
      flush.src   = ($urandom_range(0, 1) == 0) ? FlushPredecode : FlushOverride;
    end

    // Mode changes at group boundaries
    if (fill_mode) begin
      pending_mode_build = 1'b0;
    end else if ((group_n == 0) && ($urandom_range(0, 99) < 5)) begin
      pending_mode_build = !pending_mode_build;
    end
    fe_build = pending_mode_build;

    // Fetch source group
    if (group_n == 0) begin
      logic can_offer;
      can_offer = !(prog.size() > 0 && prog[0].trap);
      if (fill_mode ? (fill_offer && !redirect.valid) : (can_offer && ($urandom_range(
              0, 99
          ) < 80))) begin
        build_group(g, n);
        if (n != 0) begin
          group_n = n;
          group_on_uc = !fe_build;
          if (group_on_uc) begin
            uc_group = g;
          end else begin
            dec_group = g;
          end
        end
      end
    end
    uc_valid  = (group_n != 0) && group_on_uc;
    dec_valid = (group_n != 0) && !group_on_uc;
    uc_idle   = !uc_valid;
    dec_idle  = !dec_valid;

    // The sequencer starts a routine once its placeholder is on offer or written,
    // but no new one while a commit is pending.
    if ((routine < 0) && !commit_pending) begin
      for (int i = 0; i < present + group_n && i < prog.size(); i++) begin
        if (prog[i].ucode) begin
          routine = i;
          routine_uop = 0;
          break;
        end
      end
    end
    seq_valid = 1'b0;
    seq_n = 0;
    if (routine >= 0) begin
      build_seq(sg, seq_n);
      seq_group = sg;
      seq_valid = (seq_n != 0) && !fill_mode && (($urandom_range(0, 99) < 85) || seq_held);
    end
    seq_idle = (routine < 0);

    if (fill_mode) begin
      p2_done   = '1;
      uop_ready = !fill_stall;
      return;
    end

    // Commit requests
    if (!commit_pending && ($urandom_range(0, 999) < 4)) begin
      commit_pending = 1'b1;
    end

    for (int e = 0; e < Cfg.ftq_entries; e++) begin
      p2_done[e] = ($urandom_range(0, 99) < 90);
    end
    uop_ready = ($urandom_range(0, 99) < 75);
    if (stall_bursts) begin
      if (stall_left == 0) begin
        stall_left = -int'(fill_random() % 40) - 1;
      end else if (stall_left == -1) begin
        stall_left = int'(fill_random() % 120) + 1;
      end
      if (stall_left > 0) begin
        uop_ready  = 1'b0;
        stall_left = stall_left - 1;
      end else begin
        stall_left = stall_left + 1;
      end
    end
  endtask

  logic sampled_boundary;
  cfe_uop_group_t sampled_out;
  logic sampled_take;
  cfe_deliver_t sampled_deliver;

  logic part_fetch;  // part of the offered cache or decoder group written now

  function automatic int lanes_done();
    int n;
    n = 0;
    for (int i = 0; i < group_done; i++) begin
      n += prog[present+i].uops;
    end
    return n;
  endfunction

  task automatic sample ();
    // Writes of the last cycle, by the queue's counts
    if (rst_n) begin
      logic fetch_wrote;
      logic seq_wrote;
      fetch_wrote = (int'(events.from_uc) + int'(events.from_decode)) != 0;
      seq_wrote   = events.from_seq != 0;
      if (fill_mode) begin
        fill_counted += int'(events.from_uc) + int'(events.from_decode);
      end
      if (fetch_wrote && !fire_uc && !fire_dec) begin
        stat_parts++;
        group_lanes += int'(events.from_uc) + int'(events.from_decode);
        if (group_lanes > lanes_done()) begin
          stat_crack_parts++;
        end
      end
      if (seq_wrote && !fire_seq) begin
        stat_parts++;
        stat_seq_parts++;
      end
      if ((fetch_wrote && !fire_uc && !fire_dec) || (seq_wrote && !fire_seq)) begin
        if (redirect.valid) begin
          stat_part_redirects++;
        end else if (flush.valid) begin
          stat_part_flushes++;
        end
      end
    end

    fire_uc = uc_valid && uc_ready;
    fire_dec = dec_valid && dec_ready;
    fire_seq = seq_valid && seq_ready;
    sampled_boundary = commit_boundary;
    sampled_out = uop;
    sampled_take = uop_ready;
    sampled_deliver = deliver;
    sampled_keep = seq_keep;
    part_fetch = ((uc_valid && !uc_ready) || (dec_valid && !dec_ready)) && !fire_seq
        && deliver.valid;
    part_last = part_fetch;
    if (deliver.valid && (stopped || boundary_seen || commit_boundary)) begin
      fail("instruction written after a serializing or fault micro-op or the commit boundary");
    end
    seq_held = seq_valid && !fire_seq;
    if ((fire_uc || fire_dec || fire_seq) && stopped) begin
      fail("write taken after a serializing or fault micro-op");
    end
    if ((fire_uc || fire_dec || fire_seq) && (boundary_seen || commit_boundary)) begin
      fail("write taken after the commit boundary");
    end
    if ((fire_uc && !stream) || (fire_dec && stream)) begin
      fail("write from the source of the other mode");
    end
    if (fire_uc || fire_dec) begin
      cfe_uop_group_t gg;
      gg = fire_uc ? uc_group : dec_group;
      for (int k = 0; k < DeliverW; k++) begin
        if (gg.valid[k] && !p2_done[gg.uop[k].ftq_idx]) begin
          fail("write of a micro-op whose block has not passed P2");
        end
      end
    end
  endtask

  task automatic update();
    // Output side
    if (sampled_take && !redirect.valid) begin
      for (int k = 0; k < DeliverW; k++) begin
        if (sampled_out.valid[k]) begin
          expect_out(sampled_out.uop[k]);
        end
      end
    end

    if (redirect.valid) begin
      fill_written = 0;
      fill_counted = 0;
      stat_redirects++;
      commit_pending = 1'b0;
      boundary_seen  = 1'b0;
      restart_program(redirect.kind == RedirException);
      return;
    end

    // Part writes name the youngest instruction they finish
    if (part_fetch) begin
      int found;
      found = -1;
      for (int i = group_done; i < group_n; i++) begin
        inst_t in;
        in = prog[present+i];
        if (!in.ucode && (in.ftq_idx == sampled_deliver.ftq_idx) &&
            (sampled_deliver.end_byte == 6'({in.slot, 1'b0} + (in.rvc ? 2 : 4)))) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail("part write names no instruction of the group on offer");
      end else begin
        for (int i = group_done; i <= found; i++) begin
          fill_written += prog[present+i].uops;
          fill_last_id = prog[present+i].id;
        end
        group_done = found + 1;
      end
    end

    // Writes
    if (fire_uc || fire_dec) begin
      logic  ends_in_ph;
      inst_t last_in;
      stat_writes[fire_uc?0 : 1]++;
      last_in = prog[present+group_n-1];
      for (int i = group_done; i < group_n; i++) begin
        if (!prog[present+i].ucode) begin
          fill_written += prog[present+i].uops;
        end
      end
      fill_last_id = last_in.id;
      ends_in_ph   = last_in.ucode;
      for (int i = 0; i < group_n; i++) begin
        if (!prog[present+i].ucode && prog[present+i].stops) begin
          stopped   = 1'b1;
          resume_at = cycle + $urandom_range(3, 20);
        end
      end
      // Drop fully written instructions from the front
      present = present + group_n;
      group_n = 0;
      group_done = 0;
      group_lanes = 0;
      if (!ends_in_ph || (sampled_deliver.valid && !ends_in_ph)) begin
        if (!sampled_deliver.valid || (sampled_deliver.ftq_idx != last_in.ftq_idx)
            || (sampled_deliver.end_byte != 6'({last_in.slot, 1'b0} + (last_in.rvc ? 2 : 4)))) begin
          fail("delivery point does not name the youngest written instruction");
        end
      end
      while ((present > 0) && !prog[0].ucode) begin
        void'(prog.pop_front());
        present--;
        if (routine >= 0) begin
          routine--;
        end
      end
    end
    if (fire_seq) begin
      inst_t in;
      stat_writes[2]++;
      in = prog[routine];
      routine_uop = routine_uop + seq_n;
      if (routine_uop >= in.uops) begin
        if (!in.trap && (!sampled_deliver.valid || (sampled_deliver.ftq_idx != in.ftq_idx))) begin
          fail("delivery point missing at the end of a routine");
        end
        if (in.stops) begin
          stopped   = 1'b1;
          resume_at = cycle + $urandom_range(3, 20);
        end
        // The routine's instruction is now written
        prog.delete(routine);
        if (present > routine) begin
          present--;
        end
        routine = -1;
        while ((present > 0) && !prog[0].ucode) begin
          void'(prog.pop_front());
          present--;
        end
      end
    end

    if (sampled_boundary) begin
      boundary_seen = 1'b1;
      stat_boundaries++;
    end

    // A fetch-side flush drops what the fetch side and the sequencer hold, and the
    // fetch side presents again from the first instruction not fully written.
    if (flush.valid) begin
      stat_flushes++;
      if (flush.src == FlushPatch) begin
        commit_pending = 1'b0;
        boundary_seen  = 1'b0;
      end
      if ((routine >= 0) && (routine_uop != 0) && !prog[routine].trap && !sampled_keep) begin
        stat_rollbacks++;
      end
      if ((group_n != 0) && (group_lanes > lanes_done())) begin
        stat_crack_flushes++;
      end
      // A routine shown to rename stays with the sequencer, and fetch presents
      // again from the instruction after it. Only the first routine after a
      // redirect is shown here, and nothing older is left to write.
      if (sampled_keep && (routine >= 0) && !prog[routine].trap) begin
        stat_kept_flushes++;
        if ((routine != 0) || (routine_uop == 0)) begin
          fail("flush kept a routine that is not the oldest or not yet written");
        end
        present = routine + 1;
        group_n = 0;
        group_done = 0;
        group_lanes = 0;
      end else if ((routine < 0) || !prog[routine].trap) begin
        // Instructions that part writes finished stay written
        for (int i = 0; i < group_done; i++) begin
          prog.delete(present);
        end
        routine = -1;
        present = 0;
        group_n = 0;
        group_done = 0;
        group_lanes = 0;
        seq_held = 1'b0;
      end
    end
  endtask

  // Micro-ops of a rolled-back routine were never visible, so the expected order
  // does not move back.

endmodule
