// Unit testbench of the micro-op cache against a model of the program, the instruction cache and decode.
module tb_uop_cache;
  import cfe_pkg::*;

  localparam cfe_cfg_t Cfg = CfeDefaultCfg;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Windows = 256;  // 8 KiB of code, four windows per set
  localparam logic [VaW-1:0] CodeBase = 48'h0000_8000_0000;
  localparam int unsigned MaxInst = 16;
  localparam int unsigned MaxTokens = 1 << 20;
  localparam int unsigned IcSets = 256;
  localparam int unsigned IcWays = 4;
  localparam int unsigned Alive = 32'h7fff_ffff;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;
  // Delivery mode as the queue keeps it: build once the cache path is empty,
  // stream as soon as the front end leaves build.
  always @(posedge clk) begin
    if (!rst_n) begin
      fe_build_q <= 1'b0;
    end else if (!fe_build_q && fe_build && uc_idle && !uc_valid) begin
      fe_build_q <= 1'b1;
    end else if (fe_build_q && !fe_build) begin
      fe_build_q <= 1'b0;
    end
  end

  // DUT PORTS
  cfe_csr_t                      csr;
  cfe_redirect_t                 redirect;
  cfe_flush_t                    flush;
  logic                          patch_swap;
  logic                          fetch_valid;
  cfe_fetch_block_t              fetch_blk;
  logic                          fetch_ready;
  logic                          ic_req_valid;
  cfe_fetch_block_t              ic_req_blk;
  logic                          ic_req_extra;
  logic                          ic_req_refetch;
  logic                          ic_req_ready;
  logic                          first_valid;
  cfe_fetch_block_t              first_blk;
  logic             [   VaW-1:0] first_pc;
  logic                          refetch;
  logic                          first_p2;
  cfe_binv_t                     binv;
  logic                          fill_valid;
  cfe_uc_fill_t                  fill;
  logic             [EpochW-1:0] epoch;
  logic                          uc_valid;
  cfe_uop_group_t                uc_group;
  logic                          uc_ready;
  logic                          start_valid;
  cfe_seq_start_t                start;
  logic                          start_ready;
  cfe_pd_redirect_t              uc_redirect;
  cfe_deliver_t                  deliver;
  logic                          dec_idle;
  logic                          fe_build;
  logic                          fe_build_q;  // delivery mode of a queue that follows at once
  logic                          streamed;
  logic                          uc_idle;
  cfe_uc_events_t                events;

  cfe_uop_cache #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .csr_i         (csr),
      .redirect_i    (redirect),
      .flush_i       (flush),
      .patch_swap_i  (patch_swap),
      .fetch_valid_i (fetch_valid),
      .fetch_blk_i   (fetch_blk),
      .fetch_ready_o (fetch_ready),
      .flush_keep_i  (1'b0),
      .keep_idx_i    ('0),
      .keep_slot_i   ('0),
      .first_valid_i (first_valid),
      .first_blk_i   (first_blk),
      .first_pc_i    (first_pc),
      .refetch_i     (refetch),
      .first_p2_i    (first_p2),
      .ic_req_valid_o(ic_req_valid),
      .ic_req_blk_o  (ic_req_blk),
      .ic_req_extra_o(ic_req_extra),
      .ic_req_refetch_o(ic_req_refetch),
      .ic_req_ready_i(ic_req_ready),
      .binv_i        (binv),
      .fill_valid_i  (fill_valid),
      .fill_i        (fill),
      .epoch_o       (epoch),
      .uc_valid_o    (uc_valid),
      .uc_group_o    (uc_group),
      .uc_ready_i    (uc_ready),
      .start_valid_o (start_valid),
      .start_o       (start),
      .start_ready_i (start_ready),
      .uc_redirect_o (uc_redirect),
      .deliver_i     (deliver),
      .dec_idle_i    (dec_idle),
      .stream_i      (!fe_build_q),
      .fe_build_o    (fe_build),
      .streamed_o    (streamed),
      .uc_idle_o     (uc_idle),
      .events_o      (events)
  );

  // QUEUE TEST
  logic uq_done;
  int   uq_errors;

  tb_uq_check #(
      .Cycles(20000)
  ) u_uq_check (
      .clk_i   (clk),
      .start_i (1'b1),
      .done_o  (uq_done),
      .errors_o(uq_errors)
  );

  // ROUTINE FLUSH TEST
  logic routine_flush_done;
  int   routine_flush_errors;

  tb_uq_routine_flush u_routine_flush (
      .clk_i   (clk),
      .start_i (1'b1),
      .done_o  (routine_flush_done),
      .errors_o(routine_flush_errors)
  );

  // SPLIT GROUP TEST
  logic split_done;
  int   split_errors;

  tb_uq_split u_split (
      .clk_i   (clk),
      .start_i (1'b1),
      .done_o  (split_done),
      .errors_o(split_errors)
  );

  // LONG ROUTINE SHOWN EARLY
  logic long_show_done;
  int   long_show_errors;

  tb_uq_long_show u_long_show (
      .clk_i   (clk),
      .start_i (1'b1),
      .done_o  (long_show_done),
      .errors_o(long_show_errors)
  );

  // Run alone for their own entries in the test list
  task automatic finish_alone(string name, int scene_errors);
    if (scene_errors == 0) begin
      $display("PASS tb_uop_cache %s", name);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_uop_cache %s: %0d errors", name, scene_errors);
    end
  endtask

  initial begin
    if ($test$plusargs("long_show_only")) begin
      wait (long_show_done);
      finish_alone("long show", long_show_errors);
    end
  end

  initial begin
    if ($test$plusargs("routine_flush_only")) begin
      wait (routine_flush_done);
      finish_alone("routine flush", routine_flush_errors);
    end
  end

  // ERRORS
  int errors;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // PROGRAM MODEL
  // Every window has a layout of instructions for the current memory version. A
  // version ends at a flash event, when the testbench rewrites the code.
  int n_inst[Windows];
  int inst_off[Windows][MaxInst];
  int inst_len[Windows][MaxInst];  // halfwords
  int inst_uops[Windows][MaxInst];
  cfe_unit_e inst_unit[Windows][MaxInst];
  int mem_version;
  int version_death[int];

  function automatic logic [VaW-1:0] win_base(int w);
    return CodeBase + VaW'(w * 32);
  endfunction

  task automatic make_layout();
    int carry;
    carry = 0;
    for (int w = 0; w < Windows; w++) begin
      int off;
      off = carry;
      n_inst[w] = 0;
      while (off < 16) begin
        int r;
        r = $urandom_range(0, 99);
        inst_off[w][n_inst[w]] = off;
        inst_len[w][n_inst[w]] = ($urandom_range(0, 1) == 0) ? 1 : 2;
        if ((w == Windows - 1) && (off == 15)) begin
          // The region ends without a straddler so the layout wraps cleanly.
          inst_len[w][n_inst[w]] = 1;
        end
        if (r < 4) begin
          inst_unit[w][n_inst[w]] = UnitUcode;
          inst_uops[w][n_inst[w]] = 1;
        end else if (r < 20) begin
          inst_unit[w][n_inst[w]] = UnitBranch;
          inst_uops[w][n_inst[w]] = 1;
        end else begin
          inst_unit[w][n_inst[w]] = ($urandom_range(0, 1) == 0) ? UnitAlu : UnitLoad;
          inst_uops[w][n_inst[w]] = ($urandom_range(0, 99) < 15) ? 2 : 1;
        end
        off = off + inst_len[w][n_inst[w]];
        n_inst[w]++;
      end
      carry = off - 16;
    end
  endtask

  function automatic int inst_at(int w, int off);
    for (int i = 0; i < n_inst[w]; i++) begin
      if (inst_off[w][i] == off) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int first_inst_from(int w, int off);
    for (int i = 0; i < n_inst[w]; i++) begin
      if (inst_off[w][i] >= off) begin
        return i;
      end
    end
    return n_inst[w];
  endfunction

  // INSTRUCTION CACHE MODEL
  int ic_line[IcSets][IcWays];  // line number held, -1 when empty
  int ic_serial[IcSets][IcWays];
  int serial_death[int];
  int next_serial;

  typedef struct packed {
    logic [7:0] set;
    logic [1:0] way;
    int         serial;
  } binv_item_t;

  binv_item_t binv_q[$];

  function automatic int line_of(int w);
    return int'((win_base(w) >> 6) & 48'hffff_ffff);
  endfunction

  function automatic int ic_find(int line);
    int set;
    set = line % IcSets;
    for (int way = 0; way < IcWays; way++) begin
      if (ic_line[set][way] == line) begin
        return way;
      end
    end
    return -1;
  endfunction

  task automatic ic_install(int line);
    int set;
    int way;
    binv_item_t item;
    set = line % IcSets;
    if (ic_find(line) >= 0) begin
      return;
    end
    way = $urandom_range(0, IcWays - 1);
    item.set = 8'(set);
    item.way = 2'(way);
    item.serial = ic_serial[set][way];
    binv_q.push_back(item);
    ic_line[set][way] = line;
    ic_serial[set][way] = next_serial;
    serial_death[next_serial] = Alive;
    next_serial++;
  endtask

  task automatic ic_evict_random();
    int set;
    int way;
    binv_item_t item;
    set = line_of($urandom_range(0, Windows - 1)) % IcSets;
    way = $urandom_range(0, IcWays - 1);
    if (ic_line[set][way] < 0) begin
      return;
    end
    item.set = 8'(set);
    item.way = 2'(way);
    item.serial = ic_serial[set][way];
    binv_q.push_back(item);
    ic_line[set][way] = -1;
  endtask

  // TOKENS
  // Each micro-op that decode hands to the fill path carries a token in imm, naming
  // where it came from, so a streamed micro-op can be traced to its source.
  typedef struct {
    int               window;
    int               inst;
    int               uop;
    int               version;
    int               serial0;
    int               serial1;
    cfe_priv_e        priv;
    logic [AsidW-1:0] asid;
    int               made;
  } token_t;

  token_t tokens[int];
  int next_token;

  // BLOCK RECORDS
  typedef struct {
    int               seq;
    cfe_fetch_block_t blk;
    int               window;
    int               accept;
    int               cursor;         // next instruction expected from the stream
    int               cursor_uop;
    int               start_inst;
    int               end_inst;       // last instruction of the block
    logic             ic_seen;
    int               ic_off;
    logic             redirect_seen;
    logic             bad_end;
    logic             wrong_end;
    logic             pair;           // warm block of the pair phase
  } block_t;

  block_t blocks[$];
  int block_seq;

  function automatic int find_block(logic [FtqIdxW-1:0] idx);
    for (int i = 0; i < blocks.size(); i++) begin
      if (blocks[i].blk.ftq_idx == idx) begin
        return i;
      end
    end
    return -1;
  endfunction

  // STATISTICS
  int stat_hit_uops;
  int stat_ic_blocks;
  int stat_blocks;
  int stat_redirects;
  int stat_fills;
  int stat_binv;
  int stat_flash;
  int stat_starts;
  int stat_same_set;
  int stat_stale_kill;

  // PROGRAM WALK
  int walk_window;
  int walk_off;
  int hot[8];
  logic [FtqIdxW-1:0] next_ftq;
  logic walk_valid;
  int bad_block_pct;

  task automatic walk_restart();
    walk_window = hot[$urandom_range(0, 7)];
    walk_off = inst_off[walk_window][$urandom_range(0, n_inst[walk_window]-1)];
    walk_valid = 1'b1;
  endtask

  // PAIR PHASE
  // The run starts by alternating between two blocks of one window at disjoint
  // offsets. The head ends at a taken branch, the tail starts one instruction
  // later and jumps back to the head. Once warm, both have to stream.
  localparam int unsigned PairCycles = 1500;
  localparam int unsigned PairWarm = 500;
  int   pair_window;
  int   pair_head_end;
  int   pair_tail_start;
  int   pair_tail_end;
  logic pair_mode;
  logic pair_next_tail;
  int   stat_pair_blocks;
  int   stat_pair_misses;

  task automatic make_pair_layout();
    pair_window = -1;
    for (int w = 0; w < Windows - 1; w++) begin
      if ((pair_window < 0) && (n_inst[w] >= 7) && (inst_off[w][0] == 0)) begin
        pair_window = w;
      end
    end
    if (pair_window < 0) begin
      fail("no window for the pair phase");
      return;
    end
    pair_head_end   = 1;
    pair_tail_start = 3;
    pair_tail_end   = n_inst[pair_window] - 1;
    if (inst_off[pair_window][pair_tail_end] + inst_len[pair_window][pair_tail_end] > 16) begin
      pair_tail_end--;
    end
    for (int i = 0; i < n_inst[pair_window]; i++) begin
      inst_uops[pair_window][i] = 1;
      inst_unit[pair_window][i] = ((i == pair_head_end) || (i == pair_tail_end)) ? UnitBranch
          : UnitAlu;
    end
  endtask

  task automatic make_pair_block(output cfe_fetch_block_t blk, output int w);
    int first;
    int last;
    int next;
    w = pair_window;
    first = pair_next_tail ? pair_tail_start : 0;
    last = pair_next_tail ? pair_tail_end : pair_head_end;
    next = pair_next_tail ? 0 : pair_tail_start;
    blk = '0;
    blk.ftq_idx = next_ftq;
    blk.pc = win_base(w) + VaW'(inst_off[w][first] * 2);
    blk.end_slot = 4'(inst_off[w][last]);
    blk.taken = 1'b1;
    blk.taken_rvc = (inst_len[w][last] == 1);
    blk.taken_kind = BrJump;
    blk.target = win_base(w) + VaW'(inst_off[w][next] * 2);
    pair_next_tail = !pair_next_tail;
    next_ftq = next_ftq + 1'b1;
  endtask

  task automatic make_block(output cfe_fetch_block_t blk, output int w);
    int first;
    int last;
    int r;
    if (pair_mode) begin
      make_pair_block(blk, w);
      return;
    end
    w = walk_window;
    first = first_inst_from(w, walk_off);
    blk = '0;
    blk.ftq_idx = next_ftq;
    blk.pc = win_base(w) + VaW'(walk_off * 2);
    blk.end_slot = 4'd15;
    last = n_inst[w] - 1;
    for (int i = first; i < n_inst[w]; i++) begin
      if ((inst_unit[w][i] == UnitBranch) && ($urandom_range(0, 99) < 60)) begin
        last = i;
        break;
      end
    end
    r = $urandom_range(0, 99);
    if ((inst_unit[w][last] == UnitBranch) || (r < bad_block_pct)) begin
      int tw;
      blk.taken = 1'b1;
      blk.end_slot = 4'(inst_off[w][last]);
      if (r < bad_block_pct) begin
        // Predicted-taken end on a slot that holds no branch or no instruction start
        blk.end_slot = 4'($urandom_range(inst_off[w][first], 15));
      end
      blk.taken_rvc = (inst_len[w][last] == 1);
      blk.taken_kind = BrJump;
      tw = ($urandom_range(0, 99) < 85) ? hot[$urandom_range(0, 7)] :
          $urandom_range(0, Windows - 1);
      blk.target = win_base(tw) + VaW'(inst_off[tw][$urandom_range(0, n_inst[tw]-1)] * 2);
      walk_window = tw;
      walk_off = int'(blk.target[4:1]);
    end else begin
      walk_window = (w + 1) % Windows;
      walk_off = 0;
    end
    next_ftq = next_ftq + 1'b1;
  endtask

  // BUILD PATH MODEL
  typedef struct {
    int                 due;
    int                 seq;
    cfe_fetch_block_t   blk;
    int                 window;
    int                 epoch;
    logic               installed;
    int                 serial0;
    int                 serial1;
    logic [1:0]         line_valid;
    cfe_line_id_t [1:0] line;
  } build_t;

  build_t build_q[$];
  cfe_uc_fill_t fill_q[$];
  cfe_deliver_t deliver_q[$];
  int deliver_seq_q[$];
  bit built_open[int];  // blocks sent to the instruction cache, not yet delivered

  task automatic build_accept(cfe_fetch_block_t blk, int seq);
    build_t b;
    int w;
    int l0;
    int l1;
    int first;
    int last;
    w = int'((blk.pc - CodeBase) >> 5);
    b.due = cycle + $urandom_range(2, 8);
    b.seq = seq;
    built_open[seq] = 1'b1;
    b.blk = blk;
    b.window = w;
    b.epoch = int'(epoch);
    b.installed = ($urandom_range(0, 99) < 95);
    l0 = line_of(w);
    ic_install(l0);
    b.line_valid = 2'b01;
    b.line[0].set = 8'(l0 % IcSets);
    b.line[0].way = 2'(ic_find(l0));
    b.serial0 = ic_serial[l0%IcSets][ic_find(l0)];
    b.serial1 = b.serial0;
    first = first_inst_from(w, int'(blk.pc[4:1]));
    last = first;
    for (int i = first; i < n_inst[w]; i++) begin
      if (inst_off[w][i] <= int'(blk.end_slot)) begin
        last = i;
      end
    end
    if ((first < n_inst[w]) && (inst_off[w][last] + inst_len[w][last] > 16)
        && (w + 1 < Windows) && (line_of(
            w + 1
        ) != l0)) begin
      l1 = line_of(w + 1);
      ic_install(l1);
      b.line_valid = 2'b11;
      b.line[1].set = 8'(l1 % IcSets);
      b.line[1].way = 2'(ic_find(l1));
      b.serial1 = ic_serial[l1%IcSets][ic_find(l1)];
    end
    build_q.push_back(b);
  endtask

  task automatic build_emit(build_t b);
    int w;
    int first;
    int last;
    cfe_uc_fill_t g;
    int lane;
    logic cacheable;
    w = b.window;
    first = first_inst_from(w, int'(b.blk.pc[4:1]));
    last = -1;
    for (int i = first; i < n_inst[w]; i++) begin
      if (inst_off[w][i] <= int'(b.blk.end_slot)) begin
        last = i;
      end
    end
    if (last < first) begin
      built_open.delete(b.seq);
      return;
    end
    cacheable = ($urandom_range(0, 99) < 97);
    g = '0;
    lane = 0;
    g.block_first = 1'b1;
    for (int i = first; i <= last; i++) begin
      if (lane + inst_uops[w][i] > DeliverW) begin
        fill_q.push_back(g);
        g.group = '0;
        g.block_first = 1'b0;
        lane = 0;
      end
      if (lane == 0) begin
        g.start_slot = SlotW'(inst_off[w][i]);
      end
      for (int u = 0; u < inst_uops[w][i]; u++) begin
        cfe_uop_t uop;
        token_t   t;
        t.window = w;
        t.inst = i;
        t.uop = u;
        t.version = mem_version;
        t.serial0 = b.serial0;
        t.serial1 = b.serial1;
        t.priv = csr.priv;
        t.asid = csr.asid;
        t.made = cycle;
        tokens[next_token] = t;
        uop = '0;
        uop.unit = inst_unit[w][i];
        uop.imm = 32'(next_token);
        uop.aux = 16'(12'h100 + i);
        uop.pc = win_base(w) + VaW'(inst_off[w][i] * 2);
        uop.rvc = (inst_len[w][i] == 1);
        uop.ftq_idx = b.blk.ftq_idx;
        uop.slot = 4'(inst_off[w][i]);
        uop.first = (u == 0);
        uop.last = (u == inst_uops[w][i] - 1);
        uop.pred_taken = b.blk.taken && (inst_off[w][i] == int'(b.blk.end_slot))
            && (inst_unit[w][i] == UnitBranch);
        uop.pred_target = uop.pred_taken ? b.blk.target : '0;
        next_token++;
        g.group.valid[lane] = 1'b1;
        g.group.uop[lane]   = uop;
        lane++;
      end
      if (inst_unit[w][i] == UnitUcode) begin
        fill_q.push_back(g);
        g.group = '0;
        g.block_first = 1'b0;
        lane = 0;
      end
    end
    if (lane != 0) begin
      fill_q.push_back(g);
    end
    // Stamp the shared fields on every group of the block
    for (int k = fill_q.size() - 1; k >= 0; k--) begin
      if (fill_q[k].window != '0) begin
        break;
      end
      fill_q[k].window = win_base(w) [VaW-1:5];
      fill_q[k].line_valid = b.line_valid;
      fill_q[k].line = b.line;
      fill_q[k].installed = b.installed;
      fill_q[k].epoch = EpochW'(b.epoch);
      fill_q[k].cacheable = cacheable;
      fill_q[k].block_last = 1'b0;
    end
    fill_q[fill_q.size()-1].block_last = 1'b1;
    begin
      cfe_deliver_t d;
      d.valid = 1'b1;
      d.ftq_idx = b.blk.ftq_idx;
      d.end_byte = 6'((inst_off[w][last] + inst_len[w][last]) * 2);
      deliver_q.push_back(d);
      deliver_seq_q.push_back(b.seq);
    end
  endtask

  // STREAM CHECK
  typedef struct {
    logic [VaW-1:0] pc;
    logic [11:0]    entry;
  } ph_t;

  ph_t ph_stream_q[$];
  ph_t ph_start_q [$];

  task automatic check_uop(cfe_uop_t uop);
    int b;
    int w;
    int i;
    token_t t;
    b = find_block(uop.ftq_idx);
    if (b < 0) begin
      fail($sformatf("streamed micro-op for unknown FTQ entry %0d", uop.ftq_idx));
      return;
    end
    for (int k = 0; k < b; k++) begin
      if (blocks[k].cursor <= blocks[k].end_inst && !blocks[k].ic_seen) begin
        fail($sformatf(
             "micro-op of block %0d before older block %0d finished", blocks[b].seq, blocks[k].seq
             ));
      end
    end
    foreach (built_open[k]) begin
      if (k < blocks[b].seq) begin
        fail($sformatf(
             "block %0d streamed while older block %0d is still in the build path", blocks[b].seq, k
             ));
      end
    end
    w = blocks[b].window;
    i = blocks[b].cursor;
    if (i > blocks[b].end_inst) begin
      fail($sformatf("block %0d streamed past its end", blocks[b].seq));
      return;
    end
    if (!tokens.exists(int'(uop.imm))) begin
      fail("streamed micro-op without a token");
      return;
    end
    t = tokens[int'(uop.imm)];
    if ((t.window != w) || (t.inst != i) || (t.uop != blocks[b].cursor_uop)) begin
      fail($sformatf(
           "block %0d: got window %0d inst %0d uop %0d, expected %0d %0d %0d",
           blocks[b].seq,
           t.window,
           t.inst,
           t.uop,
           w,
           i,
           blocks[b].cursor_uop
           ));
    end
    if (version_death[t.version] < blocks[b].accept) begin
      fail($sformatf("stale code version %0d streamed for block %0d", t.version, blocks[b].seq));
      stat_stale_kill++;
    end
    if ((serial_death[t.serial0] < blocks[b].accept)
        || (serial_death[t.serial1] < blocks[b].accept)) begin
      fail($sformatf(
           "micro-op from an evicted line streamed for block %0d (made %0d, deaths %0d %0d, accept %0d)",
           blocks[b].seq,
           t.made,
           serial_death[t.serial0],
           serial_death[t.serial1],
           blocks[b].accept
           ));
    end
    if ((t.priv != csr.priv) || (t.asid != csr.asid)) begin
      fail($sformatf("micro-op filled in another context hit for block %0d", blocks[b].seq));
    end
    if (uop.pc != win_base(w) + VaW'(inst_off[w][i] * 2)) begin
      fail("streamed pc wrong");
    end
    if (uop.pred_taken != (blocks[b].blk.taken && (inst_off[w][i] == int'(blocks[b].blk.end_slot))
                           && (inst_unit[w][i] == UnitBranch))) begin
      fail("streamed pred_taken wrong");
    end
    if (uop.pred_taken && (uop.pred_target != blocks[b].blk.target)) begin
      fail("streamed pred_target wrong");
    end
    if ((uop.unit != inst_unit[w][i]) || (uop.rvc != (inst_len[w][i] == 1))
        || (uop.last != (blocks[b].cursor_uop == inst_uops[w][i] - 1))) begin
      fail("streamed micro-op body wrong");
    end
    if (uop.unit == UnitUcode) begin
      ph_t p;
      p.pc = uop.pc;
      p.entry = uop.aux[11:0];
      ph_stream_q.push_back(p);
    end
    stat_hit_uops++;
    if (blocks[b].cursor_uop == inst_uops[w][i] - 1) begin
      blocks[b].cursor++;
      blocks[b].cursor_uop = 0;
    end else begin
      blocks[b].cursor_uop++;
    end
  endtask

  task automatic finalize(int b);
    int w;
    w = blocks[b].window;
    if (blocks[b].pair) begin
      stat_pair_blocks++;
      stat_pair_misses += int'(blocks[b].ic_seen);
    end
    if (blocks[b].ic_seen) begin
      int expect_off;
      expect_off = (blocks[b].cursor <= blocks[b].end_inst) ? inst_off[w][blocks[b].cursor] : 16;
      if (blocks[b].cursor == blocks[b].start_inst) begin
        if ((blocks[b].ic_off != expect_off) && (blocks[b].ic_off != int'(blocks[b].blk.pc[4:1]))) begin
          fail($sformatf(
               "block %0d sent to the instruction cache at %0d, expected %0d",
               blocks[b].seq,
               blocks[b].ic_off,
               expect_off
               ));
        end
      end else if (blocks[b].ic_off != expect_off) begin
        fail($sformatf(
             "block %0d split at %0d, stream ended at %0d (pc %h end %0d taken %0d)",
             blocks[b].seq,
             blocks[b].ic_off,
             expect_off,
             blocks[b].blk.pc,
             blocks[b].blk.end_slot,
             blocks[b].blk.taken
             ));
      end
    end else if (blocks[b].cursor <= blocks[b].end_inst) begin
      fail($sformatf("block %0d lost: neither streamed nor fetched", blocks[b].seq));
    end else if (blocks[b].bad_end && !blocks[b].redirect_seen) begin
      fail($sformatf("block %0d streamed with a bad predicted end and no redirect", blocks[b].seq));
    end
  endtask

  // STIMULUS CONTROL
  localparam int FlushFetch = 0;
  localparam int FlushMispredict = 1;
  localparam int FlushFenceI = 2;
  localparam int FlushSfenceVma = 3;
  localparam int FlushPatchSwap = 4;

  int   flush_at;
  int   flush_kind;
  int   halt_flush_at;
  int   flush_pct_x1000;
  int   evict_pct;
  logic ctx_user;

  // One flush, redirect or patch swap
  task automatic drive_flush(int kind);
    case (kind)
      FlushFetch: flush.valid = 1'b1;
      FlushMispredict: begin
        redirect.valid = 1'b1;
        redirect.kind  = RedirMispredict;
      end
      FlushFenceI: begin
        redirect.valid = 1'b1;
        redirect.kind  = RedirFenceI;
      end
      FlushSfenceVma: begin
        redirect.valid = 1'b1;
        redirect.kind  = RedirSfenceVma;
      end
      default: patch_swap = 1'b1;
    endcase
  endtask

  task automatic drop_in_flight();
    blocks.delete();
    build_q.delete();
    deliver_q.delete();
    deliver_seq_q.delete();
    built_open.delete();
    ph_stream_q.delete();
    ph_start_q.delete();
  endtask

  // The old code dies at the flash. The new layout is made at the flush that follows,
  // once no block of the old layout is in flight.
  logic bump_pending;

  task automatic bump_version();
    mem_version++;
    version_death[mem_version] = Alive;
    make_layout();
  endtask

  // MAIN LOOP
  cfe_fetch_block_t pending_blk;
  int pending_w;
  logic pending_valid;

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    csr = '0;
    csr.priv = PrivS;
    csr.satp_mode = SatpSv39;
    csr.asid = 16'd1;
    redirect = '0;
    flush = '0;
    patch_swap = 1'b0;
    fetch_valid = 1'b0;
    fetch_blk = '0;
    first_valid = 1'b0;
    first_blk = '0;
    first_pc = '0;
    refetch = 1'b0;
    first_p2 = 1'b0;
    ic_req_ready = 1'b0;
    binv = '0;
    fill_valid = 1'b0;
    fill = '0;
    uc_ready = 1'b0;
    start_ready = 1'b0;
    deliver = '0;
    dec_idle = 1'b1;
    next_ftq = '0;
    next_token = 1;
    next_serial = 1;
    serial_death[0] = Alive;
    mem_version = 0;
    version_death[0] = Alive;
    block_seq = 0;
    dir_active = 1'b0;
    dir_fills = 0;
    dir_hits = 0;
    dir_misses = 0;
    dir_redirects = 0;
    dir_uc_groups = 0;
    dir_stray_binv = 0;
    dir_handovers = 0;
    dir_handover_steps = 0;
    dir_waiting_steps = 0;
    bump_pending = 1'b0;
    pending_valid = 1'b0;
    flush_at = -1;
    halt_flush_at = -1;
    bad_block_pct = 2;
    flush_pct_x1000 = 0;
    evict_pct = 0;
    pair_mode = 1'b1;
    pair_next_tail = 1'b0;
    for (int s = 0; s < IcSets; s++) begin
      for (int w = 0; w < IcWays; w++) begin
        ic_line[s][w]   = -1;
        ic_serial[s][w] = 0;
      end
    end
    make_layout();
    make_pair_layout();
    for (int h = 0; h < 8; h++) begin
      hot[h] = $urandom_range(0, Windows - 1);
    end
    walk_restart();

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int c = 0; c < Cycles; c++) begin
      // Phases: the pair, a warm loop with few disturbances, then everything random
      if (c == PairCycles) begin
        pair_mode = 1'b0;
        flush_pct_x1000 = 4;
        evict_pct = 2;
      end
      if (c == 4000) begin
        flush_pct_x1000 = 12;
        evict_pct = 8;
      end
      if (c == Cycles / 2) begin
        for (int h = 0; h < 8; h++) begin
          hot[h] = $urandom_range(0, Windows - 1);
        end
      end
      drive_cycle();
      @(posedge clk);
      #1;
    end

    // Drain
    fetch_valid = 1'b0;
    redirect = '0;
    flush = '0;
    patch_swap = 1'b0;
    binv = '0;
    fill_valid = 1'b0;
    uc_ready = 1'b1;
    start_ready = 1'b1;
    ic_req_ready = 1'b1;
    repeat (40) begin
      observe_after_edge();
      @(posedge clk);
      #1;
    end

    $display("blocks %0d, streamed micro-ops %0d, build blocks %0d, fills %0d, back-inval %0d",
             stat_blocks, stat_hit_uops, stat_ic_blocks, stat_fills, stat_binv);
    $display("flashes %0d, stream redirects %0d, sequencer starts %0d, fill/lookup set clashes %0d",
             stat_flash, stat_redirects, stat_starts, stat_same_set);
    $display("build-mode cycles %0d, hits waiting for the build path %0d", stat_build_cycles,
             stat_wait_cycles);
    $display("pair phase: window %0d, warm blocks %0d, sent to the instruction cache %0d",
             pair_window, stat_pair_blocks, stat_pair_misses);
    run_directed();
    wait (uq_done);
    errors += uq_errors;
    wait (routine_flush_done);
    errors += routine_flush_errors;
    wait (split_done);
    errors += split_errors;
    wait (long_show_done);
    errors += long_show_errors;
    if (stat_hit_uops < 10000) begin
      fail($sformatf("too few hits (%0d micro-ops streamed)", stat_hit_uops));
    end
    if ((stat_pair_blocks < 100) || (stat_pair_misses != 0)) begin
      fail("two blocks at disjoint offsets of one window do not both hit");
    end
    if (stat_redirects == 0 || stat_starts == 0 || stat_binv == 0 || stat_flash == 0) begin
      fail("a stimulus class never happened");
    end
    if (errors == 0) begin
      $display("PASS tb_uop_cache");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_uop_cache: %0d errors", errors);
    end
  end

  // DIRECTED TESTS
  // Run after the random phase from a fresh reset. Each drives the ports directly and
  // checks the fill writes and lookups that the events report.
  logic dir_active;
  int   dir_fills;
  int   dir_hits;
  int   dir_misses;
  int   dir_redirects;
  int   dir_uc_groups;
  int   dir_stray_binv;
  int   dir_handovers;
  int   dir_handover_steps;  // epoch steps in a hand-over cycle
  int   dir_waiting_steps;  // epoch steps while the write entry holds a fill

  always @(posedge clk) begin
    if (rst_n && dir_active) begin
      dir_fills      <= dir_fills + int'(events.fill);
      dir_hits       <= dir_hits + int'(events.hit);
      dir_misses     <= dir_misses + int'(events.miss && ic_req_ready);
      dir_redirects  <= dir_redirects + int'(uc_redirect.valid);
      dir_uc_groups  <= dir_uc_groups + int'(uc_valid && uc_ready);
      dir_stray_binv <= dir_stray_binv + int'(events.back_inval && !binv.valid);
    end
  end

  cfe_pd_redirect_t dir_last_redirect;  // latest stream redirect
  int               dir_last_redirect_cycle;

  function automatic string redirect_text(string name, cfe_pd_redirect_t seen);
    return $sformatf(
        "%s: redirect kind %s ftq %0d slot %0d rvc %b br_kind %s taken %b target %h",
        name,
        seen.kind.name(),
        seen.ftq_idx,
        seen.slot,
        seen.rvc,
        seen.br_kind.name(),
        seen.taken,
        seen.target
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n && dir_active && uc_redirect.valid) begin
      dir_last_redirect       <= uc_redirect;
      dir_last_redirect_cycle <= cycle;
    end
  end

  // Fill buffer probes, to place the steps of the epoch-age tests
  always @(posedge clk) begin
    if (rst_n && dir_active) begin
      dir_handovers <= dir_handovers + int'(u_dut.u_store.u_fill_buffer.asm_to_wr);
      dir_handover_steps <= dir_handover_steps
          + int'(u_dut.u_store.u_fill_buffer.asm_to_wr && (binv.valid || patch_swap));
      dir_waiting_steps <= dir_waiting_steps
          + int'(u_dut.u_store.u_fill_buffer.wr_q.valid && (binv.valid || patch_swap));
    end
  end

  task automatic dir_step(int n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic dir_quiet();
    redirect     = '0;
    flush        = '0;
    patch_swap   = 1'b0;
    fetch_valid  = 1'b0;
    fetch_blk    = '0;
    first_valid  = 1'b0;
    first_blk    = '0;
    first_pc     = '0;
    refetch      = 1'b0;
    first_p2     = 1'b0;
    binv         = '0;
    fill_valid   = 1'b0;
    fill         = '0;
    deliver      = '0;
    dec_idle     = 1'b1;
    uc_ready     = 1'b1;
    start_ready  = 1'b1;
    ic_req_ready = 1'b1;
  endtask

  task automatic dir_reset();
    dir_active = 1'b0;
    rst_n = 1'b0;
    dir_quiet();
    dir_step(3);
    rst_n = 1'b1;
    dir_step(2);
    dir_active = 1'b1;
  endtask

  task automatic dir_flush();
    flush.valid = 1'b1;
    dir_step(1);
    flush.valid = 1'b0;
    dir_step(2);
  endtask

  task automatic dir_binv(int set, int way);
    binv.valid    = 1'b1;
    binv.line.set = IcSetW'(set);
    binv.line.way = IcWayW'(way);
    dir_step(1);
    binv = '0;
  endtask

  function automatic cfe_line_id_t dir_line(int set, int way);
    cfe_line_id_t line;
    line.set = IcSetW'(set);
    line.way = IcWayW'(way);
    return line;
  endfunction

  // One fill group of 16-bit ALU instructions at consecutive slots
  function automatic cfe_uc_fill_t dir_group(int w, int first_slot, int count, logic block_first,
                                             logic block_last, int group_epoch, cfe_line_id_t line);
    cfe_uc_fill_t g;
    g = '0;
    for (int k = 0; k < count; k++) begin
      g.group.valid[k]     = 1'b1;
      g.group.uop[k].unit  = UnitAlu;
      g.group.uop[k].imm   = 32'(first_slot + k);
      g.group.uop[k].pc    = win_base(w) + VaW'((first_slot + k) * 2);
      g.group.uop[k].rvc   = 1'b1;
      g.group.uop[k].slot  = SlotW'(first_slot + k);
      g.group.uop[k].first = 1'b1;
      g.group.uop[k].last  = 1'b1;
    end
    g.window      = win_base(w) [VaW-1:5];
    g.start_slot  = SlotW'(first_slot);
    g.block_first = block_first;
    g.block_last  = block_last;
    g.line_valid  = 2'b01;
    g.line[0]     = line;
    g.installed   = 1'b1;
    g.epoch       = EpochW'(group_epoch);
    g.cacheable   = 1'b1;
    return g;
  endfunction

  task automatic dir_fill(cfe_uc_fill_t g);
    fill       = g;
    fill_valid = 1'b1;
    dir_step(1);
    fill_valid = 1'b0;
  endtask

  function automatic cfe_fetch_block_t dir_block(int w, int first_slot, int end_slot);
    cfe_fetch_block_t blk;
    blk          = '0;
    blk.ftq_idx  = next_ftq;
    blk.pc       = win_base(w) + VaW'(first_slot * 2);
    blk.end_slot = SlotW'(end_slot);
    next_ftq     = next_ftq + 1'b1;
    return blk;
  endfunction

  // Hands a block to the front end and returns once it is accepted
  task automatic dir_fetch(cfe_fetch_block_t blk);
    fetch_blk   = blk;
    fetch_valid = 1'b1;
    for (int c = 0; c < 50; c++) begin
      @(posedge clk);
      if (fetch_ready) begin
        break;
      end
      #1;
    end
    #1;
    fetch_valid = 1'b0;
  endtask

  // Looks a block up from a flushed front end and reports a hit, a miss or neither
  task automatic dir_lookup(cfe_fetch_block_t blk, output int outcome);
    int hits;
    int misses;
    dir_flush();
    hits   = dir_hits;
    misses = dir_misses;
    dir_fetch(blk);
    dir_step(12);
    outcome = (dir_hits > hits) ? 1 : ((dir_misses > misses) ? 0 : -1);
    dir_flush();
  endtask

  task automatic dir_expect_lookup(string name, int w, int first_slot, int end_slot, int expected);
    int outcome;
    string seen;
    dir_lookup(dir_block(w, first_slot, end_slot), outcome);
    seen = (outcome == 1) ? "hit" : ((outcome == 0) ? "missed" : "neither hit nor missed");
    if (outcome != expected) begin
      fail($sformatf("%s: lookup of window %0d at slot %0d %s", name, w, first_slot, seen));
    end
  endtask

  // A window that waits in decode while its line is replaced, and then 15 more
  // back-invalidations bring the epoch round to its stamp again.
  task automatic dir_epoch_wrap(int binvs);
    int w;
    int set;
    int e0;
    int fills;
    cfe_fetch_block_t blk;
    string name;
    name = $sformatf("epoch wrap with %0d back-invalidations", binvs);
    dir_reset();
    w   = 40;
    set = line_of(w) % IcSets;
    blk = dir_block(w, 0, 3);
    dir_fetch(blk);
    dec_idle = 1'b0;
    dir_step(4);
    e0 = int'(epoch);
    for (int k = 0; k < binvs; k++) begin
      dir_binv((k == 0) ? set : ((set + 1 + k) % IcSets), (k == 0) ? 1 : 2);
    end
    if (int'(epoch) != ((e0 + binvs) % (1 << EpochW))) begin
      fail($sformatf("%s: epoch %0d, expected %0d", name, epoch, (e0 + binvs) % (1 << EpochW)));
    end
    fills = dir_fills;
    dir_fill(dir_group(w, 0, 4, 1'b1, 1'b1, e0, dir_line(set, 1)));
    deliver.valid    = 1'b1;
    deliver.ftq_idx  = blk.ftq_idx;
    deliver.end_byte = 6'd8;
    dec_idle         = 1'b1;
    dir_step(1);
    deliver = '0;
    dir_step(8);
    if ((binvs == 0) && (dir_fills == fills)) begin
      fail($sformatf("%s: the fill was not written", name));
    end
    if ((binvs != 0) && (dir_fills != fills)) begin
      fail($sformatf("%s: a fill read before its line was replaced was written", name));
    end
    dir_expect_lookup(name, w, 0, 3, (binvs == 0) ? 1 : 0);
  endtask

  // Complete fill of slots 0 to 3 of a window, with a branch at branch_slot
  task automatic dir_fill_window(int w, int branch_slot, cfe_line_id_t line);
    cfe_uc_fill_t g;
    g = dir_group(w, 0, 4, 1'b1, 1'b1, int'(epoch), line);
    if (branch_slot >= 0) begin
      g.group.uop[branch_slot].unit = UnitBranch;
    end
    dir_fill(g);
    dir_step(6);
  endtask

  // First block after a redirect, taken in +2 with the micro-BTB's end and offered
  // again in the override flush cycle +4 with its P2 end. It streams in +2 and in +4,
  // against the tags read in +1 and +3, when its window is cached, and goes to the
  // instruction cache in +4 with the refetch flag when it is not. A missing block runs
  // to the window end, so it asks for the next window. A fill that would take the tag
  // port from fill_lead cycles after its group, counted back from the redirect,
  // writes only after the reads of the first block (no fill below zero). With late,
  // P1 sends the block that many cycles later, and with held its P2 takes that many
  // more cycles, which moves the take and the flush but changes nothing else.
  task automatic dir_refetch_first(logic cached, int fill_lead, int late, int held);
    int w;
    int fills;
    int misses;
    logic taken_first;
    logic hit_first;
    logic extra_first;
    logic acted;
    logic group_seen;
    cfe_fetch_block_t blk;
    string name;
    string action;
    name   = cached ? "refetch of a cached first block" : "refetch of a missing first block";
    action = cached ? "streamed" : "sent to the instruction cache";
    if (fill_lead >= 0) begin
      name = {name, $sformatf(" with a fill %0d cycles ahead", fill_lead)};
    end
    if (late > 0) begin
      name = {name, $sformatf(" sent %0d cycles late", late)};
    end
    if (held > 0) begin
      name = {name, $sformatf(" with its P2 held %0d cycles", held)};
    end
    dir_reset();
    w = 70;
    if (cached) begin
      dir_fill_window(w, -1, dir_line(line_of(w) % IcSets, 0));
    end
    dir_flush();
    fills = dir_fills;
    blk = dir_block(w, 0, cached ? 1 : 15);
    blk.taken_rvc = 1'b1;

    // Fill, redirect and flush
    fill = dir_group(w + 1, 0, 4, 1'b1, 1'b1, int'(epoch), dir_line(line_of(w + 1) % IcSets, 1));
    if (fill_lead > 0) begin
      dir_fill(fill);
      dir_step(fill_lead - 1);
    end
    redirect.valid = 1'b1;
    fill_valid     = (fill_lead == 0);
    dir_step(1);
    redirect    = '0;
    fill_valid  = 1'b0;
    flush       = '{valid: 1'b1, src: FlushBackend};
    first_valid = 1'b1;
    first_pc    = blk.pc;
    dir_step(1);
    flush       = '0;
    first_valid = 1'b0;
    dir_step(late);

    // First block, then its P2 cycles
    first_blk   = blk;
    fetch_blk   = blk;
    fetch_valid = 1'b1;
    @(posedge clk);
    taken_first = fetch_ready;
    hit_first   = events.hit;
    extra_first = ic_req_valid && ic_req_ready && ic_req_extra;
    #1;
    fetch_valid  = 1'b0;
    blk.end_slot = SlotW'(3);
    first_p2     = 1'b1;
    dir_step(1 + held);
    first_p2     = 1'b0;

    // Override flush with the refetched block
    misses    = dir_misses;
    flush     = '{valid: 1'b1, src: FlushOverride};
    refetch   = 1'b1;
    first_blk = blk;
    @(posedge clk);
    if (cached) begin
      acted = events.hit;
    end else begin
      acted = ic_req_valid && ic_req_ready && ic_req_refetch && (ic_req_blk.pc == blk.pc)
          && (ic_req_blk.end_slot == blk.end_slot) && (ic_req_blk.ftq_idx == blk.ftq_idx);
    end
    #1;
    flush = '0;
    refetch = 1'b0;

    group_seen = 1'b0;
    for (int c = 0; c < 10; c++) begin
      @(posedge clk);
      if (uc_valid && uc_ready && (uc_group.valid[3:0] == 4'hf)
          && (uc_group.uop[0].ftq_idx == blk.ftq_idx) && (uc_group.uop[3].slot == SlotW'(3))) begin
        group_seen = 1'b1;
      end
      #1;
    end

    if (!taken_first || (cached && !hit_first) || (!cached && !extra_first)) begin
      string missed;
      if (!taken_first) begin
        missed = "taken";
      end else if (cached) begin
        missed = "streamed";
      end else begin
        missed = "sent with the next window";
      end
      fail($sformatf("%s: the first block was not %s in its arrival cycle", name, missed));
    end
    if (!acted) begin
      fail($sformatf("%s: the refetched block was not %s in the flush cycle", name, action));
    end
    if (cached && (!group_seen || (dir_misses != misses))) begin
      fail($sformatf("%s: the refetched block's group did not follow", name));
    end
    if ((fill_lead >= 0) && (dir_fills == fills)) begin
      fail($sformatf("%s: the waiting fill was not written", name));
    end
    dir_flush();
  endtask

  // A buffered fill whose source line is back-invalidated before it completes, and a
  // window read just before the back-invalidation (offset below zero).
  task automatic dir_binv_buffered(int offset);
    int w;
    int set;
    int e0;
    int fills;
    string name;
    name = $sformatf("back-invalidation at offset %0d of a buffered fill", offset);
    dir_reset();
    w = 41;
    set = line_of(w) % IcSets;
    e0 = int'(epoch);
    fills = dir_fills;
    dec_idle = 1'b0;
    for (int c = -2; c <= 2; c++) begin
      if (c == offset) begin
        binv.valid = 1'b1;
        binv.line  = dir_line(set, 3);
      end
      if (c == 0) begin
        fill       = dir_group(w, 0, 2, 1'b1, 1'b0, e0, dir_line(set, 3));
        fill_valid = 1'b1;
      end
      dir_step(1);
      binv       = '0;
      fill_valid = 1'b0;
    end
    dir_fill(dir_group(w, 2, 2, 1'b0, 1'b1, e0, dir_line(set, 3)));
    dec_idle = 1'b1;
    dir_step(8);
    if (dir_fills != fills) begin
      fail($sformatf("%s: the fill was written", name));
    end
    dir_expect_lookup(name, w, 0, 3, 0);
  endtask

  // The two windows of a straddler's fill carry epochs one step apart
  task automatic dir_split_epoch(logic older_first);
    int w;
    int set;
    int e1;
    int fills;
    string name;
    name = older_first ? "straddler fill, older epoch first" : "straddler fill, older epoch second";
    dir_reset();
    w   = 42;
    set = line_of(w) % IcSets;
    dir_binv((set + 9) % IcSets, 0);
    e1 = int'(epoch);
    fills = dir_fills;
    dec_idle = 1'b0;
    dir_fill(dir_group(w, 0, 2, 1'b1, 1'b0, older_first ? e1 - 1 : e1, dir_line(set, 0)));
    dir_fill(dir_group(w, 2, 2, 1'b0, 1'b1, older_first ? e1 : e1 - 1, dir_line(set, 0)));
    dec_idle = 1'b1;
    dir_step(8);
    if (dir_fills != fills) begin
      fail($sformatf("%s: the fill was written", name));
    end
    dir_expect_lookup(name, w, 0, 3, 0);
  endtask

  // A flash some cycles after a complete fill arrives
  task automatic dir_flash_buffered(int kind, int delay);
    int w;
    int e0;
    int fills;
    string name;
    name = $sformatf("flash of kind %0d, %0d cycles after a complete fill", kind, delay);
    dir_reset();
    w = 43;
    e0 = int'(epoch);
    fills = dir_fills;
    fill = dir_group(w, 0, 4, 1'b1, 1'b1, e0, dir_line(line_of(w) % IcSets, 0));
    fill_valid = 1'b1;
    for (int c = 0; c <= delay; c++) begin
      if (c == delay) begin
        drive_flush(kind);
      end
      dir_step(1);
      fill_valid = 1'b0;
      redirect   = '0;
      patch_swap = 1'b0;
    end
    dir_step(8);
    if ((delay <= 3) && (dir_fills != fills)) begin
      fail($sformatf("%s: the fill was written", name));
    end
    if (int'(epoch) != ((e0 + 1) % (1 << EpochW))) begin
      fail($sformatf("%s: epoch %0d, expected %0d", name, epoch, (e0 + 1) % (1 << EpochW)));
    end
    dir_expect_lookup(name, w, 0, 3, 0);
  endtask

  // Waits for the W1 cycle of the buffered fill
  task automatic dir_wait_w1(string name);
    for (int c = 0; (c < 20) && !u_dut.u_store.w1_q; c++) begin
      dir_step(1);
    end
    if (!u_dut.u_store.w1_q) begin
      fail($sformatf("%s: the fill never reached W1", name));
    end
  endtask

  // A fill from another line takes the way of an older group of its window, and the
  // older group's line is back-invalidated in the W1 cycle.
  task automatic dir_binv_in_w1();
    int w;
    int set;
    int fills;
    string name;
    name = "back-invalidation of an older group's line in W1";
    dir_reset();
    w   = 45;
    set = line_of(w) % IcSets;
    dir_fill_window(w, -1, dir_line(set, 1));
    fills = dir_fills;
    dec_idle = 1'b0;
    dir_fill(dir_group(w, 0, 8, 1'b1, 1'b0, int'(epoch), dir_line(set, 2)));
    dir_fill(dir_group(w, 8, 4, 1'b0, 1'b1, int'(epoch), dir_line(set, 2)));
    dec_idle = 1'b1;
    dir_wait_w1(name);
    binv.valid = 1'b1;
    binv.line  = dir_line(set, 1);
    dir_step(1);
    binv = '0;
    dir_step(4);
    if (dir_fills != fills + 1) begin
      fail($sformatf("%s: the fill was not written", name));
    end
    dir_expect_lookup(name, w, 0, 11, 1);
    dir_binv(set, 2);
    dir_expect_lookup(name, w, 0, 11, 0);
  endtask

  // A flash in the W1 cycle of a fill suppresses the write
  task automatic dir_flash_in_w1(int kind);
    int w;
    int fills;
    string name;
    name = $sformatf("flash of kind %0d in W1", kind);
    dir_reset();
    w = 46;
    fills = dir_fills;
    dir_fill(dir_group(w, 0, 4, 1'b1, 1'b1, int'(epoch), dir_line(line_of(w) % IcSets, 0)));
    dir_wait_w1(name);
    drive_flush(kind);
    dir_step(1);
    redirect   = '0;
    patch_swap = 1'b0;
    dir_step(4);
    if (dir_fills != fills) begin
      fail($sformatf("%s: the fill was written", name));
    end
    dir_expect_lookup(name, w, 0, 3, 0);
  endtask

  // A streamed block whose predicted-taken end holds no branch raises a redirect, and
  // the front end takes nothing more until the flush.
  task automatic dir_halt_after_redirect();
    int w;
    int set;
    int redirects;
    int hits;
    int misses;
    int accepted;
    cfe_fetch_block_t blk;
    string name;
    name = "halt after a stream redirect";
    dir_reset();
    w   = 44;
    set = line_of(w) % IcSets;
    dir_fill_window(w, 3, dir_line(set, 0));
    dir_flush();
    redirects = dir_redirects;
    blk = dir_block(w, 0, 2);
    blk.taken = 1'b1;
    blk.taken_rvc = 1'b1;
    blk.taken_kind = BrJump;
    blk.target = win_base(w + 5);
    dir_fetch(blk);
    fetch_blk   = dir_block(w + 5, 0, 3);
    fetch_valid = 1'b1;
    for (int c = 0; (c < 20) && (dir_redirects == redirects); c++) begin
      dir_step(1);
    end
    if (dir_redirects == redirects) begin
      fail($sformatf("%s: no redirect for a block that ends on an ALU instruction", name));
    end
    hits = dir_hits;
    misses = dir_misses;
    accepted = 0;
    for (int c = 0; c < 12; c++) begin
      @(posedge clk);
      accepted += int'(fetch_valid && fetch_ready);
      #1;
    end
    fetch_valid = 1'b0;
    if ((accepted != 0) || (dir_hits != hits) || (dir_misses != misses)) begin
      fail($sformatf(
           "%s: %0d blocks taken and %0d looked up before the flush",
           name,
           accepted,
           dir_hits + dir_misses - hits - misses
           ));
    end
    dir_flush();
  endtask

  // A streamed block that ends on its branch raises no redirect
  task automatic dir_branch_at_end();
    int w;
    int redirects;
    int hits;
    cfe_fetch_block_t blk;
    dir_reset();
    w = 45;
    dir_fill_window(w, 2, dir_line(line_of(w) % IcSets, 1));
    dir_flush();
    redirects = dir_redirects;
    hits = dir_hits;
    blk = dir_block(w, 0, 2);
    blk.taken = 1'b1;
    blk.taken_rvc = 1'b1;
    blk.taken_kind = BrJump;
    blk.target = win_base(w);
    dir_fetch(blk);
    dir_step(12);
    if (dir_hits == hits) begin
      fail("branch at the block end: the block did not hit");
    end
    if (dir_redirects != redirects) begin
      fail("branch at the block end: stream redirect for a block that ends on its branch");
    end
    dir_flush();
  endtask

  // Block end of the wrong or the right length
  // The 16-bit branch at slot 2 ends the block and is predicted as 16 or 32 bits.
  // The wrong length must redirect with the block's kind and taken bit and the
  // given target, the fall-through of the real instruction when not taken. The
  // right length raises nothing.
  task automatic dir_end_length(string name, logic wrong, int w, int way, cfe_br_e kind,
                                logic taken, logic [VaW-1:0] target);
    int redirects;
    int hits;
    cfe_fetch_block_t blk;
    cfe_pd_redirect_t seen;
    dir_reset();
    dir_fill_window(w, 2, dir_line(line_of(w) % IcSets, way));
    dir_flush();
    redirects = dir_redirects;
    hits = dir_hits;
    blk = dir_block(w, 0, 2);
    blk.taken = taken;
    blk.taken_kind = kind;
    blk.taken_rvc = !wrong;
    if (taken) begin
      blk.target = target;
    end
    dir_fetch(blk);
    dir_step(12);
    if (dir_hits == hits) begin
      fail($sformatf("%s: the block did not hit", name));
    end
    if (!wrong) begin
      if (dir_redirects != redirects) begin
        fail($sformatf("%s: stream redirect for a block of the right length", name));
      end
    end else if (dir_redirects != redirects + 1) begin
      fail($sformatf("%s: %0d stream redirects, expected 1", name, dir_redirects - redirects));
    end else begin
      seen = dir_last_redirect;
      if (seen.kind != PdWrongEnd || seen.ftq_idx != blk.ftq_idx || seen.slot != SlotW'(2) ||
          !seen.rvc || seen.br_kind != kind || seen.taken != taken || seen.target != target) begin
        fail(redirect_text(name, seen));
      end
    end
    dir_flush();
  endtask

  // Nothing leaves the data stage after a flush when nothing was fetched
  task automatic dir_quiet_after_flush();
    int w;
    int groups;
    int outcome;
    dir_reset();
    w = 46;
    dir_fill_window(w, -1, dir_line(line_of(w) % IcSets, 2));
    dir_lookup(dir_block(w, 0, 3), outcome);
    if (outcome != 1) begin
      fail("flush with an empty front end: the filled window did not hit");
    end
    groups = dir_uc_groups;
    dir_flush();
    dir_step(10);
    if (dir_uc_groups != groups) begin
      fail("flush with an empty front end: micro-ops delivered after the flush");
    end
  endtask

  // MISSED JUMPS
  localparam cfe_op_t DirOpJal = 8'h08;
  localparam cfe_op_t DirOpJalr = 8'h09;
  localparam cfe_op_t DirOpLink = 8'h22;

  localparam int MissJump = 0;
  localparam int MissCall = 1;
  localparam int MissCallUcode = 2;
  localparam int MissRet = 3;
  localparam int MissRetAtStart = 4;
  localparam int TakenJump = 5;
  localparam int OtherJalr = 6;
  localparam int MissTwo = 7;
  localparam int MissBeforeNoBranch = 8;
  localparam int MissJump15 = 9;
  localparam int MissRet15 = 10;
  localparam int SplitJump = 11;
  localparam int SplitJumpBusy = 12;
  localparam int MissRetAtStartTaken = 13;
  localparam int MissRetLinkAtStart = 14;
  localparam int MissRet15AtStart = 15;

  cfe_uop_t dir_seen      [$];  // micro-ops delivered by the cache
  int       dir_seen_cycle[$];  // cycle each of them was taken
  int       dir_starts;
  int       dir_ic_reqs;

  always @(posedge clk) begin
    if (rst_n && dir_active) begin
      dir_starts  <= dir_starts + int'(start_valid && start_ready);
      dir_ic_reqs <= dir_ic_reqs + int'(ic_req_valid);
      if (uc_valid && uc_ready) begin
        for (int k = 0; k < DeliverW; k++) begin
          if (uc_group.valid[k]) begin
            dir_seen.push_back(uc_group.uop[k]);
            dir_seen_cycle.push_back(cycle);
          end
        end
      end
    end
  end

  function automatic cfe_reg_t dir_reg(int idx);
    cfe_reg_t r;
    r.cls = RegInt;
    r.idx = 6'(idx);
    return r;
  endfunction

  // One micro-op of the missed-jump window
  function automatic cfe_uop_t dir_uop(int w, int slot, cfe_unit_e unit, cfe_op_t op, logic rvc,
                                       logic first, logic last);
    cfe_uop_t uop;
    uop       = '0;
    uop.unit  = unit;
    uop.op    = op;
    uop.imm   = 32'(slot);
    uop.pc    = win_base(w) + VaW'(slot * 2);
    uop.rvc   = rvc;
    uop.slot  = SlotW'(slot);
    uop.first = first;
    uop.last  = last;
    return uop;
  endfunction

  // A window of 16-bit ALU instructions at slots 0 to 7 holds a control transfer at
  // slot 2 (slots 2 and 3 for a 32-bit one, a jalr through x6 in the OtherJalr
  // case, jalr x6, 0(ra) in the MissRetLinkAtStart case). Slot 4 holds
  // jalr ra, 0(ra) in the OtherJalr case and a second c.j in the MissTwo case, and
  // slot 7 a placeholder in the MissCallUcode case. The straddler cases fill slots 8
  // to 15 of an upper window instead, with a 32-bit jal or jalr x0, 0(ra) at slot
  // 15. The block runs from the first slot to slot 7 (15) not taken, ends taken at
  // slot 2 (TakenJump) or at the ALU instruction of slot 5 (MissBeforeNoBranch,
  // MissRetAtStartTaken), or runs to slot 12 over the group of slots 0 to 7 (split).
  // A not-taken block carries a return address of its own in its target.
  // Expected: a PdMissedJump redirect for the missed cases, and the micro-ops up to
  // the jump or call, which is predicted taken to its target, or before the return.
  // A return that starts a not-taken block raises PdFirstReturn instead and is
  // delivered, predicted taken to the block's target.
  task automatic dir_missed_jump(string name, int shape, int w, int way, logic [31:0] imm);
    cfe_uc_fill_t               g;
    cfe_uop_t                   uops       [$];
    cfe_fetch_block_t           blk;
    cfe_pd_redirect_t           seen;
    logic                       missed;
    logic                       wide;
    logic                       high;
    logic                       split;
    logic                       lead_ret;
    logic             [VaW-1:0] target;
    cfe_br_e                    kind;
    int                         jump_slot;
    int                         first_slot;
    int                         end_slot;
    int                         redirects;
    int                         hits;
    int                         starts;
    int                         ic_reqs;
    int                         fills;
    int                         n;

    dir_reset();
    wide = (shape == MissCall) || (shape == MissCallUcode) || (shape == OtherJalr)
        || (shape == MissRetLinkAtStart);
    high = (shape == MissJump15) || (shape == MissRet15) || (shape == MissRet15AtStart);
    split = (shape == SplitJump) || (shape == SplitJumpBusy);
    jump_slot = high ? 15 : 2;
    for (int slot = high ? 8 : 0; slot < (high ? 16 : 8); slot++) begin
      if ((slot == 2) || ((shape == MissTwo) && (slot == 4))) begin
        case (shape)
          MissCall, MissCallUcode: begin
            uops.push_back(dir_uop(w, 2, UnitBranch, DirOpJal, 1'b0, 1'b1, 1'b0));
            uops[$].imm = imm;
            uops.push_back(dir_uop(w, 2, UnitAlu, DirOpLink, 1'b0, 1'b0, 1'b1));
            uops[$].rd  = dir_reg(1);
            uops[$].imm = 32'd4;
          end
          MissRet, MissRetAtStart, MissRetAtStartTaken: begin
            uops.push_back(dir_uop(w, 2, UnitBranch, DirOpJalr, 1'b1, 1'b1, 1'b1));
            uops[$].rs1 = dir_reg(1);
            uops[$].imm = '0;
          end
          MissRetLinkAtStart: begin
            uops.push_back(dir_uop(w, 2, UnitBranch, DirOpJalr, 1'b0, 1'b1, 1'b0));
            uops[$].rs1 = dir_reg(1);
            uops[$].imm = '0;
            uops.push_back(dir_uop(w, 2, UnitAlu, DirOpLink, 1'b0, 1'b0, 1'b1));
            uops[$].rd  = dir_reg(6);
            uops[$].imm = 32'd4;
          end
          OtherJalr: begin
            uops.push_back(dir_uop(w, 2, UnitBranch, DirOpJalr, 1'b0, 1'b1, 1'b1));
            uops[$].rs1 = dir_reg(6);
            uops[$].imm = '0;
          end
          default: begin
            uops.push_back(dir_uop(w, slot, UnitBranch, DirOpJal, 1'b1, 1'b1, 1'b1));
            uops[$].imm = imm;
          end
        endcase
      end else if (wide && (slot == 3)) begin
        continue;
      end else if ((shape == OtherJalr) && (slot == 4)) begin
        uops.push_back(dir_uop(w, 4, UnitBranch, DirOpJalr, 1'b1, 1'b1, 1'b0));
        uops[$].rs1 = dir_reg(1);
        uops[$].imm = '0;
        uops.push_back(dir_uop(w, 4, UnitAlu, DirOpLink, 1'b1, 1'b0, 1'b1));
        uops[$].rd  = dir_reg(1);
        uops[$].imm = 32'd2;
      end else if ((shape == MissCallUcode) && (slot == 7)) begin
        uops.push_back(dir_uop(w, 7, UnitUcode, '0, 1'b1, 1'b1, 1'b1));
        uops[$].aux = 16'h0040;
      end else if (high && (slot == 15)) begin
        uops.push_back(
            dir_uop(
            w, 15, UnitBranch, (shape == MissJump15) ? DirOpJal : DirOpJalr, 1'b0, 1'b1, 1'b1));
        uops[$].imm = (shape == MissJump15) ? imm : '0;
        uops[$].rs1 = (shape == MissJump15) ? '0 : dir_reg(1);
      end else begin
        uops.push_back(dir_uop(w, slot, UnitAlu, '0, 1'b1, 1'b1, 1'b1));
      end
    end
    g = dir_group(w, high ? 8 : 0, 0, 1'b1, 1'b1, int'(epoch), dir_line(line_of(w) % IcSets, way));
    if (high) begin
      g.line_valid = 2'b11;
      g.line[1]    = dir_line(line_of(w + 1) % IcSets, way);
    end
    for (int k = 0; k < uops.size(); k++) begin
      g.group.valid[k] = 1'b1;
      g.group.uop[k]   = uops[k];
    end
    fills = dir_fills;
    dir_fill(g);
    dir_step(6);
    if (dir_fills == fills) begin
      fail($sformatf("%s: the fill was not written", name));
    end
    dir_flush();

    // Expected outcome, from the instructions placed above
    missed = (shape != TakenJump) && (shape != OtherJalr);
    first_slot = high ? 8 : 0;
    if ((shape == MissRetAtStart) || (shape == MissRetAtStartTaken)
        || (shape == MissRetLinkAtStart) || (shape == MissRet15AtStart)) begin
      first_slot = jump_slot;
    end
    end_slot = high ? 15 : (split ? 12 : 7);
    if (shape == TakenJump) begin
      end_slot = 2;
    end else if ((shape == MissBeforeNoBranch) || (shape == MissRetAtStartTaken)) begin
      end_slot = 5;
    end
    target = '0;
    kind   = BrJump;
    if ((shape == MissRet) || (shape == MissRetAtStart) || (shape == MissRet15)
        || (shape == MissRetAtStartTaken) || (shape == MissRetLinkAtStart)
        || (shape == MissRet15AtStart)) begin
      kind = BrRet;
    end else if (shape == MissCall || shape == MissCallUcode) begin
      kind = BrCall;
    end
    if ((kind != BrRet) && (shape != OtherJalr)) begin
      target = win_base(w) + VaW'(jump_slot * 2) + VaW'({{(VaW - 32) {imm[31]}}, imm});
    end

    redirects = dir_redirects;
    hits = dir_hits;
    starts = dir_starts;
    ic_reqs = dir_ic_reqs;
    dir_seen.delete();
    dir_seen_cycle.delete();
    blk = dir_block(w, first_slot, end_slot);
    blk.taken_rvc = !high;
    blk.target = win_base(w + 11) + VaW'(6);
    if ((shape == TakenJump) || (shape == MissBeforeNoBranch) || (shape == MissRetAtStartTaken)) begin
      blk.taken      = 1'b1;
      blk.taken_kind = BrJump;
      blk.target     = (shape == TakenJump) ? target : win_base(w + 9);
    end
    lead_ret = missed && (kind == BrRet) && (first_slot == jump_slot) && !blk.taken;
    if (lead_ret) begin
      target = blk.target;
    end
    ic_req_ready = (shape != SplitJumpBusy);
    dir_fetch(blk);
    dir_step(12);
    ic_req_ready = 1'b1;

    if (dir_hits == hits) begin
      fail($sformatf("%s: the block did not hit", name));
    end
    if (!missed && (dir_redirects != redirects)) begin
      fail($sformatf("%s: stream redirect for a block with no missed jump", name));
    end
    if (missed && (dir_redirects != redirects + 1)) begin
      fail($sformatf("%s: %0d stream redirects, expected 1", name, dir_redirects - redirects));
    end
    if (missed && (dir_redirects == redirects + 1)) begin
      seen = dir_last_redirect;
      if (seen.kind != (lead_ret ? PdFirstReturn : PdMissedJump) || seen.ftq_idx != blk.ftq_idx
          || seen.slot != SlotW'(jump_slot) || seen.rvc != !(wide || high)
          || seen.br_kind != kind || !seen.taken || seen.target != target) begin
        fail(redirect_text(name, seen));
      end
    end
    if (split && (dir_ic_reqs != ic_reqs)) begin
      fail($sformatf("%s: the rest of the split block was requested", name));
    end

    // Delivered micro-ops: those up to a missed jump, call or leading return and
    // before any other missed return, or up to the taken end. The jump leaves with
    // its new prediction, and the FTQ must have its redirect by then.
    n = 0;
    for (int k = 0; k < uops.size(); k++) begin
      logic jump_uop;
      if ((int'(uops[k].slot) < first_slot) || (int'(uops[k].slot) > end_slot)
          || (missed && (kind == BrRet) && !lead_ret && (int'(uops[k].slot) >= jump_slot))
          || (missed && (int'(uops[k].slot) > jump_slot))) begin
        continue;
      end
      if (n >= dir_seen.size()) begin
        fail($sformatf("%s: micro-op %0d at slot %0d not delivered", name, k, uops[k].slot));
        break;
      end
      jump_uop = ((shape == TakenJump) || (missed && ((kind != BrRet) || lead_ret)))
          && (uops[k].unit == UnitBranch) && (uops[k].slot == SlotW'(jump_slot));
      if (jump_uop && missed && (dir_redirects == redirects + 1)
          && (dir_seen_cycle[n] < dir_last_redirect_cycle)) begin
        fail($sformatf(
             "%s: the jump was delivered %0d cycles before its redirect",
             name,
             dir_last_redirect_cycle - dir_seen_cycle[n]
             ));
      end
      if (dir_seen[n].slot != uops[k].slot || dir_seen[n].unit != uops[k].unit
          || dir_seen[n].imm != uops[k].imm || dir_seen[n].ftq_idx != blk.ftq_idx
          || dir_seen[n].pred_taken != jump_uop
          || dir_seen[n].pred_target != (jump_uop ? target : '0)) begin
        fail($sformatf(
             "%s: micro-op %0d is slot %0d unit %s pred_taken %b target %h, expected slot %0d",
             name,
             n,
             dir_seen[n].slot,
             dir_seen[n].unit.name(),
             dir_seen[n].pred_taken,
             dir_seen[n].pred_target,
             uops[k].slot
             ));
      end
      n++;
    end
    if (dir_seen.size() > n) begin
      fail($sformatf("%s: %0d micro-ops delivered, expected %0d", name, dir_seen.size(), n));
    end
    if ((shape == MissCallUcode) && (dir_starts != starts)) begin
      fail($sformatf("%s: the placeholder behind the call started the sequencer", name));
    end
    dir_flush();
  endtask

  // A fill that begins with a fused pair. The pair is two 16-bit instructions
  // (c.slli, c.srli) or two 32-bit ones (lui, addi), and a 16-bit ALU instruction
  // follows it.
  task automatic dir_fused_head(logic wide);
    int w;
    int fills;
    int next_slot;
    cfe_uc_fill_t g;
    string name;
    name = wide ? "fill headed by lui and addi" : "fill headed by c.slli and c.srli";
    dir_reset();
    w = 47;
    next_slot = wide ? 4 : 2;
    g = dir_group(w, 0, 2, 1'b1, 1'b1, int'(epoch), dir_line(line_of(w) % IcSets, 1));
    g.group.uop[0].slot = SlotW'(wide ? 2 : 1);
    g.group.uop[0].rvc = !wide;
    g.group.uop[0].pc = win_base(w) + VaW'(wide ? 4 : 2);
    g.group.uop[0].fused = 1'b1;
    g.group.uop[1].slot = SlotW'(next_slot);
    g.group.uop[1].pc = win_base(w) + VaW'(next_slot * 2);
    fills = dir_fills;
    dir_fill(g);
    dir_step(6);
    if (dir_fills == fills) begin
      fail($sformatf("%s: the fill was not written", name));
    end
    dir_expect_lookup(name, w, 0, next_slot, 1);
  endtask

  // A complete fill reaches the write entry with a count of 15. Its window was read
  // either before the 15 steps or just before it arrived, and one more step comes in
  // the hand-over cycle, in the W0 cycle, or not at all. W0 is the one cycle a fill
  // waits, because fills win the tag port over lookups.
  localparam int StepNone = -1;
  localparam int StepHandover = 0;
  localparam int StepWaiting = 1;

  task automatic dir_fill_age(logic late_read, logic with_flashes, int step_at);
    int w;
    int set;
    int e0;
    int stamp;
    int read_steps;
    int later_steps;
    int write_epoch;
    logic expect_write;
    int fills;
    int handovers;
    int handover_steps;
    int waiting_steps;
    cfe_fetch_block_t blk;
    string read;
    string steps;
    string last;
    string name;
    read  = late_read ? "late" : "early";
    steps = with_flashes ? "back-invalidations and patch swaps" : "back-invalidations";
    last  = "absent";
    if (step_at == StepHandover) begin
      last = "at the hand-over";
    end else if (step_at == StepWaiting) begin
      last = "in W0";
    end
    name = $sformatf("fill of count 15, %s read, %s, last step %s", read, steps, last);
    dir_reset();
    w   = 48;
    set = line_of(w) % IcSets;
    blk = dir_block(w, 0, 3);
    dir_fetch(blk);
    dec_idle = 1'b0;
    dir_step(4);
    e0 = int'(epoch);

    // Fifteen steps, none of them on the fill line
    for (int k = 0; k < 15; k++) begin
      if (with_flashes && (k % 3 == 1)) begin
        patch_swap = 1'b1;
        dir_step(1);
        patch_swap = 1'b0;
      end else begin
        dir_binv((set + 1 + k) % IcSets, 2);
      end
    end
    if (int'(epoch) != ((e0 + 15) % (1 << EpochW))) begin
      fail($sformatf("%s: epoch %0d, expected %0d", name, epoch, (e0 + 15) % (1 << EpochW)));
    end
    if (u_dut.age_q != 5'd15) begin
      fail($sformatf("%s: the fill arrives with age %0d instead of 15", name, u_dut.age_q));
    end

    // Expected outcome
    // The fill may be written only if its stamp is the epoch of its write cycle and
    // fewer than 16 steps passed since the read.
    read_steps = late_read ? 0 : 15;
    stamp = (e0 + 15 - read_steps) % (1 << EpochW);
    later_steps = (step_at == StepNone) ? 0 : 1;
    write_epoch = (e0 + 15 + later_steps) % (1 << EpochW);
    expect_write = (stamp == write_epoch) && (read_steps + later_steps < 16);

    // Arrival, hand-over, W0, W1
    fills = dir_fills;
    handovers = dir_handovers;
    handover_steps = dir_handover_steps;
    waiting_steps = dir_waiting_steps;
    dir_fill(dir_group(w, 0, 4, 1'b1, 1'b1, stamp, dir_line(set, 1)));
    deliver.valid    = 1'b1;
    deliver.ftq_idx  = blk.ftq_idx;
    deliver.end_byte = 6'd8;
    dec_idle         = 1'b1;
    if (step_at == StepHandover) begin
      binv.valid = 1'b1;
      binv.line  = dir_line((set + 100) % IcSets, 0);
    end
    dir_step(1);
    deliver = '0;
    binv    = '0;
    if (step_at == StepWaiting) begin
      binv.valid = 1'b1;
      binv.line  = dir_line((set + 100) % IcSets, 0);
    end
    dir_step(1);
    binv = '0;
    dir_step(8);

    // The steps must have met the fill where intended
    if (dir_handovers != handovers + 1) begin
      fail($sformatf("%s: %0d hand-overs, expected one", name, dir_handovers - handovers));
    end
    if ((dir_handover_steps - handover_steps) != int'(step_at == StepHandover)) begin
      fail($sformatf("%s: the step missed the hand-over cycle", name));
    end
    if ((dir_waiting_steps - waiting_steps) != int'(step_at == StepWaiting)) begin
      fail($sformatf("%s: the step missed the W0 cycle", name));
    end

    if (expect_write && (dir_fills == fills)) begin
      fail($sformatf("%s: the fill was not written", name));
    end
    if (!expect_write && (dir_fills != fills)) begin
      fail($sformatf(
           "%s: the fill was written with stamp %0d after %0d steps",
           name,
           stamp,
           read_steps + later_steps
           ));
    end
    dir_expect_lookup(name, w, 0, 3, int'(expect_write));
  endtask

  task automatic run_directed();
    logic [VaW-1:0] fall_through;
    dir_epoch_wrap(0);
    dir_epoch_wrap(16);
    dir_epoch_wrap(17);
    dir_epoch_wrap(32);
    for (int step_at = StepNone; step_at <= StepWaiting; step_at++) begin
      dir_fill_age(1'b0, 1'b0, step_at);
      dir_fill_age(1'b0, 1'b1, step_at);
      dir_fill_age(1'b1, 1'b0, step_at);
    end
    for (int offset = -2; offset <= 2; offset++) begin
      dir_binv_buffered(offset);
    end
    dir_split_epoch(1'b1);
    dir_split_epoch(1'b0);
    for (int kind = FlushFenceI; kind <= FlushPatchSwap; kind++) begin
      for (int delay = 0; delay < 6; delay++) begin
        dir_flash_buffered(kind, delay);
      end
    end
    dir_binv_in_w1();
    for (int kind = FlushFenceI; kind <= FlushPatchSwap; kind++) begin
      dir_flash_in_w1(kind);
    end
    dir_halt_after_redirect();
    dir_branch_at_end();
    for (int late = 0; late <= 3; late++) begin
      for (int held = 0; held <= 2; held++) begin
        dir_refetch_first(1'b1, -1, late, held);
        dir_refetch_first(1'b0, -1, late, held);
      end
    end
    for (int lead = 0; lead <= 3; lead++) begin
      dir_refetch_first(1'b1, lead, 0, 0);
      dir_refetch_first(1'b1, lead, 2, 1);
    end
    // Not-taken ends at a conditional branch fall through to byte 6, and taken
    // ends at a call keep the block's own target
    fall_through = win_base(49) + VaW'(6);
    dir_end_length("not-taken end of the right length", 1'b0, 49, 3, BrCond, 1'b0, fall_through);
    fall_through = win_base(48) + VaW'(6);
    dir_end_length("not-taken end of the wrong length", 1'b1, 48, 3, BrCond, 1'b0, fall_through);
    dir_end_length("taken end of the right length", 1'b0, 51, 2, BrCall, 1'b1, win_base(58));
    dir_end_length("taken end of the wrong length", 1'b1, 50, 2, BrCall, 1'b1, win_base(57));
    dir_quiet_after_flush();
    dir_fused_head(1'b0);
    dir_fused_head(1'b1);
    dir_missed_jump("missed c.j", MissJump, 52, 0, 32'h0000_0040);
    dir_missed_jump("missed c.j backwards", MissJump, 53, 1, 32'hffff_ffe0);
    dir_missed_jump("missed jal ra", MissCall, 54, 2, 32'h0001_0000);
    dir_missed_jump("missed jal ra before a placeholder", MissCallUcode, 55, 3, 32'h0000_0100);
    dir_missed_jump("missed c.jr ra", MissRet, 56, 0, '0);
    dir_missed_jump("missed c.jr ra at the block start", MissRetAtStart, 57, 1, '0);
    dir_missed_jump("missed c.jr ra at the start of a taken block", MissRetAtStartTaken, 69, 2, '0);
    dir_missed_jump("missed jalr x6, 0(ra) at the block start", MissRetLinkAtStart, 70, 3, '0);
    dir_missed_jump("c.j at the taken end", TakenJump, 58, 2, 32'h0000_0080);
    dir_missed_jump("jalr through x6 and jalr ra, 0(ra)", OtherJalr, 59, 3, '0);
    dir_missed_jump("two missed c.j", MissTwo, 60, 0, 32'h0000_0200);
    dir_missed_jump("missed c.j before a taken ALU end", MissBeforeNoBranch, 61, 1, 32'h0000_0020);
    dir_missed_jump("missed jal at halfword 15", MissJump15, 63, 2, 32'hffff_f000);
    dir_missed_jump("missed return at halfword 15", MissRet15, 65, 3, '0);
    dir_missed_jump("missed return at halfword 15 at the block start", MissRet15AtStart, 71, 0, '0);
    dir_missed_jump("missed c.j in a split head", SplitJump, 66, 0, 32'h0000_0040);
    dir_missed_jump("missed c.j in a split head, cache busy", SplitJumpBusy, 68, 1, 32'h0000_0040);
    if (dir_stray_binv != 0) begin
      fail($sformatf(
           "back-invalidation event in %0d cycles without a back-invalidation", dir_stray_binv));
    end
    dir_active = 1'b0;
  endtask

  // Signals are driven after each edge and sampled just before the next one.
  logic [31:0] sampled_cycle;

  task automatic drive_cycle();
    // Settle the handshakes of the previous edge first
    observe_after_edge();

    redirect = '0;
    flush = '0;
    patch_swap = 1'b0;

    if (flush_at == cycle) begin
      drive_flush(flush_kind);
      if (flush_kind == FlushPatchSwap) begin
        flush_at   = cycle + 1;
        flush_kind = FlushFetch;
      end else begin
        flush_at = -1;
      end
    end else if ((flush_at < 0) && ($urandom_range(0, 999) < flush_pct_x1000)) begin
      flush_at = cycle + 1;
      flush_kind = ($urandom_range(0, 99) < 80) ? $urandom_range(FlushFetch, FlushMispredict) :
          $urandom_range(FlushFenceI, FlushPatchSwap);
    end

    // Back-invalidations, one per cycle
    binv = '0;
    if ($urandom_range(0, 99) < evict_pct) begin
      ic_evict_random();
    end
    if (binv_q.size() != 0) begin
      binv_item_t item;
      item = binv_q.pop_front();
      binv.valid = 1'b1;
      binv.line.set = item.set;
      binv.line.way = item.way;
      serial_death[item.serial] = cycle;
      stat_binv++;
    end

    // Fill groups and delivery point from the build path
    fill_valid = 1'b0;
    deliver = '0;
    while ((build_q.size() != 0) && (build_q[0].due <= cycle)) begin
      build_emit(build_q.pop_front());
    end
    if (fill_q.size() != 0 && ($urandom_range(0, 99) < 80)) begin
      fill = fill_q.pop_front();
      fill_valid = 1'b1;
      stat_fills++;
    end
    if (deliver_q.size() != 0 && fill_q.size() == 0) begin
      deliver = deliver_q.pop_front();
      built_open.delete(deliver_seq_q.pop_front());
    end
    dec_idle = (build_q.size() == 0) && (fill_q.size() == 0) && (deliver_q.size() == 0);

    // Fetch blocks
    if (!pending_valid && walk_valid && (blocks.size() < 40)) begin
      make_block(pending_blk, pending_w);
      pending_valid = 1'b1;
    end
    fetch_valid = pending_valid && (flush_at != cycle) && !flush.valid && !redirect.valid
        && !patch_swap && ($urandom_range(0, 99) < 90);
    fetch_blk = pending_blk;

    uc_ready = ($urandom_range(0, 99) < 85) && !fe_build_q;
    start_ready = ($urandom_range(0, 99) < 70);
    ic_req_ready = ($urandom_range(0, 99) < 80);

    if (halt_flush_at == cycle) begin
      flush.valid   = 1'b1;
      halt_flush_at = -1;
    end
  endtask

  // Called after the edge with the values that were sampled at it
  cfe_fetch_block_t prev_fetch_blk;
  logic prev_fetch_fire;
  logic prev_ic_fire;
  cfe_fetch_block_t prev_ic_blk;
  logic prev_uc_fire;
  cfe_uop_group_t prev_uc_group;
  logic prev_start_fire;
  cfe_seq_start_t prev_start;
  logic prev_kill;
  logic prev_flash;
  logic prev_user_switch;
  cfe_pd_redirect_t prev_uc_redirect;
  int prev_w;

  // Cycles the front end spends in build mode, and hits that wait for the build path
  int stat_build_cycles;
  int stat_wait_cycles;

  always @(negedge clk) begin
    if (rst_n) begin
      stat_build_cycles += int'(u_dut.u_lookup.route_build_q);
      stat_wait_cycles += int'(u_dut.u_lookup.route_build_q && u_dut.u_lookup.full_hit && (u_dut.u_lookup.s1_act == 0));
    end
  end

  always @(negedge clk) begin
    prev_fetch_fire <= fetch_valid && fetch_ready;
    prev_fetch_blk <= fetch_blk;
    prev_w <= pending_w;
    prev_ic_fire <= ic_req_valid && ic_req_ready;
    prev_ic_blk <= ic_req_blk;
    prev_uc_fire <= uc_valid && uc_ready && !flush.valid && !redirect.valid;
    prev_uc_group <= uc_group;
    prev_start_fire <= start_valid && start_ready;
    prev_start <= start;
    prev_kill <= flush.valid || redirect.valid;
    prev_flash <= patch_swap || (redirect.valid && (redirect.kind inside {RedirFenceI, RedirSfenceVma}));
    prev_uc_redirect <= uc_redirect;
    if (rst_n && u_dut.u_store.w1_write && u_dut.u_lookup.s1_valid_q && (u_dut.u_store.fill_set == u_dut.u_lookup.s1_set)) begin
      stat_same_set <= stat_same_set + 1;
    end
  end

  task automatic observe_after_edge();
    if (!rst_n) begin
      return;
    end

    // A block can go to the instruction cache in the cycle it is accepted, so it is
    // recorded first.
    if (prev_fetch_fire && !prev_kill) begin
      block_t r;
      int w;
      int e;
      w = int'((prev_fetch_blk.pc - CodeBase) >> 5);
      r.seq = block_seq++;
      r.blk = prev_fetch_blk;
      r.window = w;
      r.accept = cycle - 1;
      r.start_inst = first_inst_from(w, int'(prev_fetch_blk.pc[4:1]));
      r.cursor = r.start_inst;
      r.cursor_uop = 0;
      r.end_inst = r.start_inst - 1;
      for (int i = r.start_inst; i < n_inst[w]; i++) begin
        if (inst_off[w][i] <= int'(prev_fetch_blk.end_slot)) begin
          r.end_inst = i;
        end
      end
      r.ic_seen = 1'b0;
      r.ic_off = 0;
      r.redirect_seen = 1'b0;
      e = inst_at(w, int'(prev_fetch_blk.end_slot));
      r.wrong_end = prev_fetch_blk.taken && ((e < 0) || ((inst_unit[w][e] == UnitBranch)
          && (inst_len[w][e] != (prev_fetch_blk.taken_rvc ? 1 : 2))));
      r.bad_end = prev_fetch_blk.taken && ((e < 0) || (inst_unit[w][e] != UnitBranch) ||
                                           r.wrong_end);
      r.pair = pair_mode && (cycle >= PairWarm);
      blocks.push_back(r);
      pending_valid = 1'b0;
      stat_blocks++;
    end

    // Streamed micro-ops, then instruction cache requests, in the order they left
    if (prev_uc_fire && !prev_kill) begin
      for (int k = 0; k < DeliverW; k++) begin
        if (prev_uc_group.valid[k]) begin
          check_uop(prev_uc_group.uop[k]);
        end
      end
    end

    if (prev_start_fire && !prev_kill) begin
      ph_t p;
      p.pc = prev_start.pc;
      p.entry = prev_start.entry;
      ph_start_q.push_back(p);
      stat_starts++;
    end
    while ((ph_start_q.size() != 0) && (ph_stream_q.size() != 0)) begin
      ph_t a;
      ph_t s;
      a = ph_start_q.pop_front();
      s = ph_stream_q.pop_front();
      if ((a.pc != s.pc) || (a.entry != s.entry)) begin
        fail("sequencer start does not match the streamed placeholder");
      end
    end

    if (prev_ic_fire && !prev_kill) begin
      int b;
      b = find_block(prev_ic_blk.ftq_idx);
      if (b < 0) begin
        fail("instruction cache request for an unknown block");
      end else begin
        if (blocks[b].ic_seen) begin
          fail("block sent to the instruction cache twice");
        end
        blocks[b].ic_seen = 1'b1;
        blocks[b].ic_off  = int'(prev_ic_blk.pc[4:1]);
        if ((prev_ic_blk.end_slot != blocks[b].blk.end_slot)
            || (prev_ic_blk.taken != blocks[b].blk.taken)) begin
          fail("instruction cache request changed the block end");
        end
        stat_ic_blocks++;
        build_accept(prev_ic_blk, blocks[b].seq);
      end
    end

    if (prev_uc_redirect.valid && !prev_kill) begin
      int b;
      b = find_block(prev_uc_redirect.ftq_idx);
      stat_redirects++;
      if (b < 0) begin
        fail("stream redirect for an unknown block");
      end else begin
        if (!blocks[b].bad_end) begin
          fail($sformatf("stream redirect for block %0d whose end is fine", blocks[b].seq));
        end else if ((prev_uc_redirect.kind == PdWrongEnd) != blocks[b].wrong_end) begin
          fail("stream redirect of the wrong kind");
        end
        blocks[b].redirect_seen = 1'b1;
      end
      halt_flush_at = cycle + 2;
    end

    if (prev_flash) begin
      version_death[mem_version] = cycle - 1;
      bump_pending = 1'b1;
      stat_flash++;
    end
    if (prev_kill) begin
      if (bump_pending) begin
        bump_version();
        bump_pending = 1'b0;
      end
      drop_in_flight();
      fill_q.delete();
      pending_valid  = 1'b0;
      pair_next_tail = 1'b0;
      // Context changes only at a flush, as a real mode change does.
      if ($urandom_range(0, 99) < 20) begin
        csr.priv = ($urandom_range(0, 1) == 0) ? PrivU : PrivS;
        csr.asid = 16'($urandom_range(1, 2));
      end
      walk_restart();
    end

    // Retire finished blocks in order
    while (blocks.size() != 0) begin
      if ((blocks[0].cursor > blocks[0].end_inst) && uc_idle) begin
        finalize(0);
        void'(blocks.pop_front());
      end else if (blocks[0].ic_seen && uc_idle) begin
        finalize(0);
        void'(blocks.pop_front());
      end else begin
        break;
      end
    end
  endtask

endmodule
