// Top-level testbench: the fetch unit with bus models, the back-end model and the test sequences.
module cfe_tb_top;
  import cfe_pkg::*;
  import cfe_tb_mem_pkg::*;
  import cfe_ref_decode_pkg::*;
  import cfe_ref_model_pkg::*;

  localparam int unsigned ClockHalf = 5;
  localparam logic [VaW-1:0] BootAddr = 48'h8000_0000;
  localparam logic [31:0] ApbId = 32'hcfe1_0001;
  localparam int unsigned RateWindow = 20000;
  localparam int unsigned RateWarmup = 0;

  // Requirement figures
  localparam real TargetRate = 5.5;
  localparam real TargetUcShare = 85.0;
  localparam real TargetReadsPerInst = 0.2;
  localparam int TargetLatencyUc = 9;
  localparam int TargetLatencyIc = 13;
  localparam int TargetPatchCost = 2;
  localparam int TargetPatchLatency = 64;

  // APB registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegCommit = 12'h008;
  localparam logic [11:0] RegRamAddr = 12'h010;
  localparam logic [11:0] RegRamLo = 12'h014;
  localparam logic [11:0] RegRamHi = 12'h018;
  localparam logic [11:0] RegCamBase = 12'h100;
  localparam logic [11:0] RegEncBase = 12'h200;

  logic            clk;
  logic            rst_n;

  cfe_csr_t        csr;
  cfe_redirect_t   redirect;
  cfe_commit_t     commit;
  cfe_uop_group_t  uop;
  logic            uop_ready;
  cfe_axi_req_t    axi_req;
  cfe_axi_resp_t   axi_resp;
  cfe_ptw_req_t    ptw_req;
  cfe_ptw_resp_t   ptw_resp;
  cfe_apb_req_t    apb_req;
  cfe_apb_resp_t   apb_resp;
  cfe_events_t     events;

  string           test_name;
  string           label;  // test and program, for the target lines
  string           prog_path;
  string           trace_path;
  string           rom_path;
  int unsigned     seed;
  longint unsigned max_cycles;
  bit              test_failed;
  string           test_reason;
  logic            ready_flip = 1'b0;  // mid-cycle probe of uop_ready_i

  // CLOCK
  initial clk = 1'b0;
  always #(ClockHalf) clk = ~clk;

  // DESIGN
  // The gate-level build takes the netlist of the reduced-size wrapper, which
  // has the small sizes built in.
`ifdef CFE_GATE
  localparam cfe_cfg_t TbCfg = CfeSmallCfg;
  `define CFE_TB_DUT cfe_ifu_small
`else
  localparam cfe_cfg_t TbCfg = CfeDefaultCfg;
  `define CFE_TB_DUT cfe_ifu_top #(.Cfg(TbCfg))
`endif

  `CFE_TB_DUT u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_en_i  (1'b0),
      .boot_addr_i(BootAddr),
      .csr_i      (csr),
      .redirect_i (redirect),
      .commit_i   (commit),
      .uop_o      (uop),
      .uop_ready_i(uop_ready ^ ready_flip),
      .axi_req_o  (axi_req),
      .axi_resp_i (axi_resp),
      .ptw_req_o  (ptw_req),
      .ptw_resp_i (ptw_resp),
      .apb_req_i  (apb_req),
      .apb_resp_o (apb_resp),
      .events_o   (events)
  );

  // MODELS
  cfe_axi_l2_bfm u_l2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .resp_o(axi_resp)
  );

  cfe_ptw_bfm u_ptw (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (ptw_req),
      .resp_o(ptw_resp)
  );

  cfe_apb_bfm u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .resp_i(apb_resp)
  );

  cfe_backend_bfm #(
      .Cfg(TbCfg)
  ) u_backend (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .uop_i      (uop),
      .uop_ready_o(uop_ready),
      .redirect_o (redirect),
      .commit_o   (commit),
      .csr_o      (csr),
      .events_i   (events)
  );

  // FEATURE TRACE COUNTS
  cfe_tb_feature u_feature (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .redirect_i(redirect),
      .axi_req_i (axi_req),
      .axi_resp_i(axi_resp),
      .events_i  (events),
      .insts_i   (u_backend.n_insts)
  );

  // FIRST BLOCK AND ROUTINE COUNTS
  logic uc_redirect_seen;
  logic p0_stall_seen;
`ifndef CFE_GATE
  assign uc_redirect_seen = u_dut.u_ftq.uc_redirect_i.valid;
  assign p0_stall_seen = u_dut.u_ftq.stall_i;
`else
  assign uc_redirect_seen = 1'b0;
  assign p0_stall_seen = 1'b0;
`endif

  cfe_tb_first_block u_first_block (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .redirect_i   (redirect),
      .uop_i        (uop),
      .uop_ready_i  (uop_ready),
      .events_i     (events),
      .uc_redirect_i(uc_redirect_seen),
      .p0_stall_i   (p0_stall_seen),
      .live_blocks_i(u_backend.live_blocks)
  );

  // Committed stores and satp changes go to the memory and walker models
  always @(posedge clk) begin
    while (u_backend.store_q.size() != 0) begin
      store_t s;
      s = u_backend.store_q.pop_front();
      u_l2.apply_store(s.addr, s.data, s.size);
    end
    while (u_backend.satp_q.size() != 0) u_ptw.set_satp(u_backend.satp_q.pop_front());
  end

  // EVENT TOTALS
  longint unsigned ev_uops_out;
  longint unsigned ev_insts_out;
  longint unsigned ev_from_uc;
  longint unsigned ev_from_decode;
  longint unsigned ev_from_seq;
  longint unsigned ev_data_reads;
  longint unsigned ev_overrides;
  longint unsigned ev_mispredicts;
  longint unsigned ev_uc_hits;
  longint unsigned ev_uc_misses;
  longint unsigned ev_pd_redirects;
  longint unsigned ev_cut_returns;  // missed returns cut from a kept head and fetched again

  always @(posedge clk) begin
    if (rst_n) begin
      ev_uops_out += events.uops_out;
      ev_insts_out += events.insts_out;
      ev_from_uc += events.uq.from_uc;
      ev_from_decode += events.uq.from_decode;
      ev_from_seq += events.uq.from_seq;
      ev_data_reads += events.ic.data_reads;
      ev_overrides += events.pred.overrides;
      ev_mispredicts += events.pred.be_mispredict;
      ev_uc_hits += events.uc.hit;
      ev_uc_misses += events.uc.miss;
      ev_pd_redirects += events.pred.pd_redirect;
`ifndef CFE_GATE
      if (u_dut.u_ftq.keep_act && !u_dut.u_ftq.rewrite.straddler
          && u_dut.u_ftq.rewrite.kind == BrRet)
        ev_cut_returns++;
`endif
    end
  end

  typedef struct {
    longint unsigned cycle;
    longint unsigned uops;
    longint unsigned insts;
    longint unsigned from_uc;
    longint unsigned from_decode;
    longint unsigned from_seq;
    longint unsigned data_reads;
    longint unsigned overrides;
    longint unsigned mispredicts;
  } snapshot_t;

  function automatic snapshot_t snap();
    snapshot_t s;
    s.cycle = u_backend.cycle;
    s.uops = u_backend.n_uops;
    s.insts = u_backend.n_insts;
    s.from_uc = ev_from_uc;
    s.from_decode = ev_from_decode;
    s.from_seq = ev_from_seq;
    s.data_reads = ev_data_reads;
    s.overrides = ev_overrides;
    s.mispredicts = u_backend.n_mispredicts;
    return s;
  endfunction

  // Mispredicts before +mispredict_from instructions are left out of +max_mispredicts
  longint unsigned mispredict_from = 0;
  longint unsigned mispredicts_before = 0;
  bit mispredicts_counted = 0;
  initial void'($value$plusargs("mispredict_from=%d", mispredict_from));
  always @(posedge clk)
    if (!mispredicts_counted && u_backend.n_insts >= mispredict_from) begin
      mispredicts_before  = u_backend.n_mispredicts;
      mispredicts_counted = 1;
    end

  // Accepted walks
  longint unsigned walks_accepted = 0;
  always @(posedge clk) if (rst_n && ptw_req.req_valid && ptw_resp.req_ready) walks_accepted++;

  // HELPERS
  function automatic void fail(string why);
    if (!test_failed) begin
      test_failed = 1;
      test_reason = why;
      $display("[tb] FAIL %s", why);
    end
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_pulse(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic string verdict(bit met);
    return met ? "met" : "MISSED";
  endfunction

  // Mirrored APB write: the model sees only writes that the design accepted
  task automatic patch_write(logic [11:0] addr, logic [31:0] data);
    logic err;
    u_apb.apb_write(addr, data, 4'hf, 3'b000, err);
    if (err) fail($sformatf("APB write of %03h got PSLVERR", addr));
    else u_backend.model.apb_write(addr, data);
  endtask

  task automatic patch_read(logic [11:0] addr, output logic [31:0] data);
    logic err;
    u_apb.apb_read(addr, data, err);
    if (err) fail($sformatf("APB read of %03h got PSLVERR", addr));
  endtask

  // Clears every staging table entry, so the image written next is the whole image
  task automatic patch_clear_tables();
    for (int e = 0; e < TbCfg.patch_cam_entries; e++) begin
      patch_write(RegCamBase + 12'(8 * e), 32'h0);
      patch_write(RegCamBase + 12'(8 * e + 4), 32'h0);
    end
    for (int e = 0; e < EncMatchN; e++) begin
      patch_write(RegEncBase + 12'(16 * e), 32'h0);
      patch_write(RegEncBase + 12'(16 * e + 4), 32'h0);
      patch_write(RegEncBase + 12'(16 * e + 8), 32'h0);
    end
  endtask

  task automatic patch_ram(int unsigned index, logic [63:0] words[$]);
    patch_write(RegRamAddr, 32'(index));
    foreach (words[w]) begin
      patch_write(RegRamLo, words[w][31:0]);
      patch_write(RegRamHi, words[w][63:32]);
    end
  endtask

  longint unsigned commit_cycle;

  task automatic patch_commit_and_wait(output int unsigned polls);
    logic [31:0] status;
    logic [ 7:0] gen_before = u_backend.model.gen;
    patch_write(RegCommit, 32'h1);
    commit_cycle = u_backend.cycle;
    polls = 0;
    do begin
      patch_read(RegStatus, status);
      polls++;
    end while (status[0] && polls < 2000 && !test_failed && !u_backend.failed);
    if (u_backend.failed) return;
    if (status[0]) fail("patch commit still pending after 2000 polls");
    wait_cycles(2);
    if (status[15:8] != gen_before + 8'd1)
      fail($sformatf("STATUS.GEN %0d after a commit from generation %0d", status[15:8], gen_before
           ));
    if (u_backend.model.gen != gen_before + 8'd1)
      fail("no commit event seen on events_o.seq.commit for the swap");
  endtask

  // Words up to the first one that ends the routine, without following jumps
  function automatic int unsigned routine_words(logic [11:0] entry);
    for (int unsigned w = 0; w < 64; w++)
    if (u_backend.model.rom[11'(entry+w)][19:18] != 2'd0) return w + 1;
    return 64;
  endfunction

  // Most frequent microcode entry among the trace's instructions, of at least min_words
  function automatic int hot_routine(int unsigned min_words = 1);
    int count[int];
    int best = -1;
    int best_n = 0;
    for (int unsigned i = 0; i < u_backend.model.trace.size(); i++) begin
      dec_result_t r;
      if (u_backend.model.trace[i].len == 0) continue;
      r = u_backend.model.decode_plain(i);
      if (r.kind == KindUcode && routine_words(r.entry) >= min_words) begin
        int e = int'(r.entry);
        if (!count.exists(e)) count[e] = 0;
        count[e]++;
      end
    end
    foreach (count[e])
    if (count[e] > best_n) begin
      best   = e;
      best_n = count[e];
    end
    return best;
  endfunction

  // Most frequent plain 32-bit instruction that is not a control transfer
  function automatic logic [31:0] hot_instruction();
    int count[logic [31:0]];
    logic [31:0] best = '0;
    int best_n = 0;
    for (int unsigned i = 0; i < u_backend.model.trace.size(); i++) begin
      dec_result_t r;
      if (u_backend.model.trace[i].len != 4) continue;
      r = u_backend.model.decode_plain(i);
      if (r.kind != KindUops || u_backend.model.is_ctrl(i)) continue;
      if (!count.exists(r.inst32)) count[r.inst32] = 0;
      count[r.inst32]++;
    end
    foreach (count[k])
    if (count[k] > best_n) begin
      best   = k;
      best_n = count[k];
    end
    return best;
  endfunction

  // Microcode word fields
  function automatic logic [63:0] word_with_seq(logic [63:0] w, logic [1:0] seq,
                                                logic [11:0] value);
    w[19:18] = seq;
    w[11:0]  = value;
    if (seq == 2'd1 && w[13:12] == 2'd1) w[13:12] = 2'd0;
    return w;
  endfunction

  // umov t1 = t1 with the given sequencing
  function automatic logic [63:0] filler_word(logic [1:0] seq, logic [11:0] value);
    logic [63:0] w = '0;
    w[63:60] = UnitAlu;
    w[59:52] = 8'hc0;
    w[51:43] = {2'd1, 1'b0, 6'd33};
    w[42:34] = {2'd1, 1'b0, 6'd33};
    w[19:18] = seq;
    w[11:0]  = value;
    return w;
  endfunction

  // In place: the entry word is replaced by a copy in the patch RAM
  task automatic stage_inplace_patch(logic [11:0] entry);
    logic [8:0] p = {7'd16, entry[1:0]};
    logic [63:0] words[$];
    patch_clear_tables();
    words.push_back(u_backend.model.rom[entry[10:0]]);
    patch_ram(int'(p), words);
    patch_write(RegCamBase, {1'b1, 19'b0, entry});
    patch_write(RegCamBase + 12'd4, {7'b0, p, 16'h0000});
  endtask

  // Detour: the entry word jumps to one added word in the patch RAM, which jumps back
  task automatic stage_jump_patch(logic [11:0] entry);
    logic [8:0] p = {7'd32, entry[1:0]};
    logic [63:0] w0 = u_backend.model.rom[entry[10:0]];
    logic [63:0] words[$];
    bit single = (w0[19:18] >= 2'd2);
    logic [11:0] back = (w0[19:18] == 2'd1) ? w0[11:0] : entry + 12'd1;
    patch_clear_tables();
    words.push_back(word_with_seq(w0, 2'd1, 12'h800 + 12'(p) + 12'd1));
    words.push_back(single ? filler_word(w0[19:18], 12'h0) : filler_word(2'd1, back));
    patch_ram(int'(p), words);
    patch_write(RegCamBase, {1'b1, !single, 2'b00, single ? 12'h0 : back, 4'b0, entry});
    patch_write(RegCamBase + 12'd4, {7'b0, p, 16'h0000});
  endtask

  // Long detour: the entry word keeps its copies and jumps to added single words in the
  // patch RAM, the last of which ends as the entry word did. With a copy count that is
  // not a multiple of 4, a part-filled sequencer group waits ahead of 4 words in Q1.
  task automatic stage_long_detour(logic [11:0] entry, int unsigned added);
    logic [8:0] p = {7'd32, entry[1:0]};
    logic [63:0] w0 = u_backend.model.rom[entry[10:0]];
    logic [63:0] words[$];
    patch_clear_tables();
    words.push_back(word_with_seq(w0, 2'd1, 12'h800 + 12'(p) + 12'd1));
    for (int unsigned k = 1; k < added; k++) words.push_back(filler_word(2'd0, 12'h0));
    words.push_back(filler_word(w0[19:18], 12'h0));
    patch_ram(int'(p), words);
    patch_write(RegCamBase, {1'b1, 19'b0, entry});
    patch_write(RegCamBase + 12'd4, {7'b0, p, 16'h0000});
  endtask

  // Encoding match: inst becomes a one-word routine in the patch RAM. With +enc_mask
  // only the bits of the mask take part in the match.
  task automatic stage_enc_patch(logic [31:0] inst);
    logic [63:0] words[$];
    logic [31:0] mask = 32'hffff_ffff;
    void'($value$plusargs("enc_mask=%h", mask));
    patch_clear_tables();
    words.push_back(filler_word(2'd2, 12'h0));
    patch_ram(64, words);
    patch_write(RegEncBase, inst);
    patch_write(RegEncBase + 12'd4, mask);
    patch_write(RegEncBase + 12'd8, {1'b1, 19'b0, 12'h840});
  endtask

  // RUN UNTIL THE TRACE ENDS
  task automatic run_to_end();
    while (!u_backend.done && !u_backend.failed && !test_failed && u_backend.cycle < max_cycles)
      @(posedge clk);
    if (u_backend.failed) fail(u_backend.fail_reason);
    else if (!u_backend.done && !test_failed)
      fail($sformatf(
           "trace not finished after %0d cycles (line %0d of %0d)",
           max_cycles,
           u_backend.ptr,
           u_backend.model.trace.size()
           ));
  endtask

  // TARGET 1
  task automatic measure_rate();
    snapshot_t a;
    snapshot_t b;
    real rate;
    real share;
    real reads;
    real per_k_over;
    real per_k_mis;
    longint unsigned cycles;
    longint unsigned written;
    int unsigned warmup = RateWarmup;
    int unsigned min_share;
    void'($value$plusargs("rate_warmup=%d", warmup));
    while (u_backend.n_uops == 0 && !u_backend.failed && u_backend.cycle < max_cycles)
      @(posedge clk);
    wait_cycles(warmup);
    a = snap();
    while (!u_backend.done && !u_backend.failed && u_backend.cycle < a.cycle + RateWindow)
      @(posedge clk);
    b = snap();
    cycles = b.cycle - a.cycle;
    if (u_backend.failed || cycles == 0) begin
      $display("TARGET 1 %s: not measured, the run failed at cycle %0d MISSED", label,
               u_backend.cycle);
      return;
    end
    written = (b.from_uc - a.from_uc) + (b.from_decode - a.from_decode) + (b.from_seq - a.from_seq);
    rate = real'(b.uops - a.uops) / real'(cycles);
    share = (written == 0) ? 0.0 : 100.0 * real'(b.from_uc - a.from_uc) / real'(written);
    reads = (b.insts == a.insts) ? 99.0 : real'(b.data_reads - a.data_reads) / real'(b.insts - a.insts);
    per_k_over = (b.insts == a.insts) ? 0.0 : 1000.0 * real'(b.overrides - a.overrides) / real'(b.insts - a.insts);
    per_k_mis = (b.insts == a.insts) ? 0.0 : 1000.0 * real'(b.mispredicts - a.mispredicts) / real'(b.insts - a.insts);
    // Tests that expect every hot window to hit set a floor on the share and report only it
    if ($value$plusargs("min_uc_share=%d", min_share)) begin
      $display(
          "TARGET uc-share %s: %0.1f%% of micro-ops from the micro-op cache after %0d cycles of warm-up (at least %0d%%) %s",
          label, share, warmup, min_share, verdict(share >= real'(min_share)));
      if (share < real'(min_share))
        fail($sformatf(
             "%0.1f%% of micro-ops from the micro-op cache, expected at least %0d%%",
             share,
             min_share
             ));
      return;
    end
    $display("TARGET 1 %s: %0.2f micro-ops per cycle over %0d cycles (at least %0.1f over %0d) %s",
             label, rate, cycles, TargetRate, RateWindow,
             (cycles < RateWindow) ? "MISSED (window short)" : verdict(rate >= TargetRate));
    $display("TARGET 1 %s: %0.1f%% of micro-ops from the micro-op cache (at least %0.0f%%) %s",
             label, share, TargetUcShare, verdict(share >= TargetUcShare));
    $display("TARGET 1 %s: %0.3f data-way reads per instruction (below %0.1f) %s", label, reads,
             TargetReadsPerInst, verdict(reads < TargetReadsPerInst));
    $display("TARGET 1 %s: %0.1f overrides and %0.1f mispredicts per 1000 instructions", label,
             per_k_over, per_k_mis);
  endtask

  // TARGET 2
  // The latency tests check every group that has samples, with the rule of the tests
  // by target below and no floor on the sample count
  function automatic void report_latency();
    report_target_latency(0);
  endfunction

  // TARGET 3
  // Mean cycles from the previous instruction's end to the end of each instance of routine
  // entry, with rename ready
  real routine_uops_mean;  // micro-ops per measured instance, set by routine_time
  real routine_ideal_mean;  // cycles per instance at 4 micro-ops per cycle
  int unsigned routine_slow;  // instances spread over more than ceil(n/4) cycles
  int unsigned routine_worst;  // cycles over ceil(n/4) of the slowest instance

  // Cycles from the first to the last micro-op of each microcoded instruction at
  // the output, by its address. Sampled at the falling edge, so it is complete
  // before the rising edge at which routine_time sees the instruction end.
  longint unsigned out_cycle;
  longint unsigned span_first;
  int unsigned span_count;
  int unsigned span_cycles[logic [VaW-1:0]];
  int unsigned span_uops[logic [VaW-1:0]];

  always @(negedge clk) begin
    out_cycle++;
    if (uop_ready) begin
      for (int unsigned lane = 0; lane < DeliverW; lane++) begin
        if (uop.valid[lane] && (uop.uop[lane].from_rom || uop.uop[lane].from_patch)) begin
          if (uop.uop[lane].first) begin
            span_first = out_cycle;
            span_count = 0;
          end
          span_count++;
          if (uop.uop[lane].last) begin
            span_cycles[uop.uop[lane].pc] = int'(out_cycle - span_first) + 1;
            span_uops[uop.uop[lane].pc]   = span_count;
          end
        end
      end
    end
  end

  task automatic routine_time(logic [11:0] entry, int unsigned instances, output real mean,
                              output int unsigned seen);
    longint unsigned prev_end = 0;
    longint unsigned prev_uops = 0;
    longint unsigned total = 0;
    longint unsigned total_uops = 0;
    longint unsigned total_ideal = 0;
    longint unsigned redirects = u_backend.n_redirects;
    longint unsigned insts = u_backend.n_insts;
    seen = 0;
    routine_slow = 0;
    routine_worst = 0;
    while (seen < instances && !u_backend.done && !u_backend.failed && !test_failed) begin
      @(posedge clk);
      if (u_backend.n_insts != insts) begin
        int unsigned last_idx = u_backend.ptr - 1;
        if (u_backend.n_redirects == redirects && prev_end != 0 && u_backend.cur_first.first &&
            (u_backend.cur_first.from_rom || u_backend.cur_first.from_patch) &&
            u_backend.model.trace[last_idx].len != 0) begin
          dec_result_t r = u_backend.model.decode_plain(last_idx);
          if (r.kind == KindUcode && r.entry == entry) begin
            logic [VaW-1:0] pc = u_backend.model.trace[last_idx].pc[VaW-1:0];
            int unsigned uops = u_backend.n_uops - prev_uops;
            int unsigned ideal = (uops + 3) / 4;
            total += u_backend.cycle - prev_end;
            total_uops += uops;
            total_ideal += ideal;
            if (!span_cycles.exists(pc) || span_uops[pc] != uops) begin
              fail($sformatf("routine 0x%03h at %0h: its %0d micro-ops were not seen at the output",
                             entry, pc, uops));
            end else if (span_cycles[pc] > ideal) begin
              if (routine_slow < 5)
                $display("[tb] routine 0x%03h ending at cycle %0d: %0d micro-ops over %0d cycles",
                         entry, u_backend.cycle, uops, span_cycles[pc]);
              routine_slow++;
              if (span_cycles[pc] - ideal > routine_worst) routine_worst = span_cycles[pc] - ideal;
            end
            seen++;
          end
        end
        prev_end = u_backend.cycle;
        prev_uops = u_backend.n_uops;
        redirects = u_backend.n_redirects;
        insts = u_backend.n_insts;
      end
    end
    mean = (seen == 0) ? 0.0 : real'(total) / real'(seen);
    routine_uops_mean = (seen == 0) ? 0.0 : real'(total_uops) / real'(seen);
    routine_ideal_mean = (seen == 0) ? 0.0 : real'(total_ideal) / real'(seen);
  endtask

  // Micro-ops per cycle of the most frequent routine, with rename ready
  task automatic test_routine_rate();
    int entry = hot_routine();
    real cycles;
    int unsigned seen;
    configure_fast();
    start_backend();
    if (entry < 0) begin
      fail("program has no microcoded instruction");
      return;
    end
    routine_time(12'(entry), 50, cycles, seen);
    if (seen == 0) begin
      fail($sformatf("routine 0x%03h never measured", entry));
      return;
    end
    $display(
        "TARGET routine %s: routine 0x%03h, %0d of %0d instances spread over more than ceil(n/4) cycles (worst by %0d) %s",
        label, entry, routine_slow, seen, routine_worst, verdict(routine_slow == 0));
    $display(
        "TARGET routine %s: routine 0x%03h delivers %0.1f micro-ops in %0.1f cycles after the previous instruction, %0.1f cycles at 4 per cycle %s",
        label, entry, routine_uops_mean, cycles, routine_ideal_mean, verdict(
        cycles <= routine_ideal_mean));
    if (routine_slow != 0)
      fail($sformatf("routine 0x%03h: %0d of %0d instances spread over more than ceil(n/4) cycles",
                     entry, routine_slow, seen));
    run_to_end();
  endtask

  // TESTS
  task automatic configure_random();
    u_backend.stall_pct = 30;
    u_backend.mispredict_delay_min = 1;
    u_backend.mispredict_delay_max = 12;
    u_backend.serial_delay_max = 6;
    u_l2.set_latency(2, 40);
    u_l2.set_r_stall(20);
    u_l2.set_ar_stall(20);
    u_l2.set_order(1, 1);
    u_ptw.set_latency(1, 30);
    u_ptw.set_ready_stall(20);
  endtask

  task automatic configure_fast();
    u_backend.stall_pct = 0;
    u_backend.mispredict_delay_min = 1;
    u_backend.mispredict_delay_max = 1;
    u_backend.serial_delay_max = 0;
    u_l2.set_latency(10, 10);
    u_l2.set_r_stall(0);
    u_l2.set_ar_stall(0);
    u_ptw.set_latency(4, 4);
    u_ptw.set_ready_stall(0);
  endtask

  // Injection rates per thousand instructions, over those the test sets
  task automatic start_backend();
    int unsigned rate;
    if ($value$plusargs("inject_interrupt=%d", rate)) u_backend.inject_interrupt_pm = rate;
    if ($value$plusargs("inject_fencei=%d", rate)) u_backend.inject_fencei_pm = rate;
    if ($value$plusargs("inject_sfence=%d", rate)) u_backend.inject_sfence_pm = rate;
    if ($value$plusargs("inject_resume=%d", rate)) u_backend.inject_resume_pm = rate;
    if ($value$plusargs("wrong_path=%d", rate)) u_backend.wrong_path_pct = rate;
    if ($test$plusargs("satp_detour")) u_backend.satp_detour = 1;
    apply_stress_args();
    u_backend.start_test();
  endtask

  // The bus models read their latency and stall options at time 0, and the test's own
  // settings overwrite them, so they are applied again here.
  task automatic apply_stress_args();
    int unsigned value;
    if ($value$plusargs("stall_pct=%d", value)) u_backend.stall_pct = value;
    if ($value$plusargs("stall_run=%d", value)) u_backend.stall_run_max = value;
    if ($test$plusargs("commit_asap")) u_backend.commit_asap = 1;
    if ($test$plusargs("commit_open")) u_backend.commit_open = 1;
    if ($value$plusargs("mispredict_delay_max=%d", value)) begin
      u_backend.mispredict_delay_max = value;
      if (u_backend.mispredict_delay_min > value) u_backend.mispredict_delay_min = value;
    end
    if ($value$plusargs("mispredict_delay_min=%d", value)) begin
      u_backend.mispredict_delay_min = value;
      if (u_backend.mispredict_delay_max < value) u_backend.mispredict_delay_max = value;
    end
    if ($value$plusargs("serial_delay_max=%d", value)) u_backend.serial_delay_max = value;
    if ($value$plusargs("force_mispredict_lo=%h", value)) u_backend.force_mispredict_lo = VaW'(value);
    if ($value$plusargs("force_mispredict_hi=%h", value)) u_backend.force_mispredict_hi = VaW'(value);

    if ($value$plusargs("l2_lat_min=%d", value)) u_l2.lat_min = value;
    if ($value$plusargs("l2_lat_max=%d", value)) u_l2.lat_max = value;
    if (u_l2.lat_max < u_l2.lat_min) u_l2.lat_max = u_l2.lat_min;
    if ($value$plusargs("l2_r_stall=%d", value)) u_l2.set_r_stall(value);
    if ($value$plusargs("l2_ar_stall=%d", value)) u_l2.set_ar_stall(value);
    if ($test$plusargs("l2_in_order")) u_l2.set_order(0, 0);

    if ($value$plusargs("ptw_lat_min=%d", value)) u_ptw.lat_min = value;
    if ($value$plusargs("ptw_lat_max=%d", value)) u_ptw.lat_max = value;
    if (u_ptw.lat_max < u_ptw.lat_min) u_ptw.lat_max = u_ptw.lat_min;
    if ($value$plusargs("ptw_stall=%d", value)) u_ptw.set_ready_stall(value);
  endtask

  // Random tests may stop before the end of a long trace
  task automatic limit_insts();
    longint unsigned n;
    if ($value$plusargs("max_insts=%d", n)) u_backend.max_insts = n;
  endtask

  // Resets in mid-traffic, each while a read is in flight, or a walk with +reset_in_walk.
  // Even resets come soon after the previous one, while the cold misses are out. The L2
  // model shows a beat of a dropped burst in the first cycle after each reset, and with
  // +stale_walk the walker answers the dropped walk then.
  task automatic test_reset_mid();
    int unsigned resets = 3;
    int unsigned walk_resets = 0;
    bit in_walk = $test$plusargs("reset_in_walk");
    void'($value$plusargs("resets=%d", resets));
    configure_random();
    limit_insts();
    u_l2.set_stale_after_reset(1);
    u_ptw.set_stale_after_reset($test$plusargs("stale_walk"));
    start_backend();

    for (int unsigned k = 0; k < resets; k++) begin
      logic [31:0] id;
      logic err;
      longint unsigned deadline;
      wait_cycles((k % 2 == 0) ? 20 + $urandom % 100 : 300 + $urandom % 2000);
      deadline = u_backend.cycle + 1000;
      while ((in_walk ? u_ptw.walks.size() == 0 : u_l2.outstanding() == 0) &&
             !u_backend.failed && !u_backend.done && u_backend.cycle < deadline)
      @(posedge clk);
      if (u_backend.failed || u_backend.done) break;
      if (u_ptw.walks.size() != 0) walk_resets++;
      $display("[tb] reset at cycle %0d, trace line %0d, %0d reads and %0d walks in flight",
               u_backend.cycle, u_backend.ptr, u_l2.outstanding(), u_ptw.walks.size());
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3 + $urandom % 5) @(negedge clk);

      // Released just after an edge, so the APB setup phase falls in the first cycle
      @(posedge clk);
      #1 rst_n = 1'b1;

      // First cycle after reset: rename ready, a resume to the boot address and an APB
      // read, beside the stale answers of the bus models
      u_backend.redirect_first_cycle(BootAddr);
      u_apb.apb_read(RegId, id, err);
      if (err || id != ApbId)
        fail($sformatf("ID read in the first cycle after reset: %08h err %0d", id, err));
    end

    run_to_end();
    $display("[tb] %0d stale R beats and %0d stale walker answers after %0d resets",
             u_l2.stale_beats, u_ptw.stale_responses, resets);
    if (!in_walk && u_l2.stale_beats == 0) fail("no read was in flight at any reset");
    if (in_walk && walk_resets == 0) fail("no walk was in flight at any reset");
  endtask

  // One reset of two cycles while a read on ID 0 is in flight, with an L2 that runs on
  // through it. The L2 keeps ARREADY low after the reset and returns the old burst (the
  // bytes of another line) once the first AR is up, then takes the AR. With
  // +reset_half_burst the first beat goes out before the reset and the second after.
  task automatic test_reset_l2();
    bit half = $test$plusargs("reset_half_burst");
    logic [63:0] addr = '1;
    longint unsigned deadline;
    configure_fast();
    limit_insts();
    u_l2.set_outlive_reset(1);
    start_backend();

    deadline = u_backend.cycle + 2000;
    while (!u_backend.failed && !u_backend.done && u_backend.cycle < deadline) begin
      @(negedge clk);
      addr = u_l2.burst_at('0, 0);
      if (addr != '1 && (addr & ~64'h3f) != 64'(BootAddr)) begin
        if (!half) break;
        if (axi_resp.r_valid && axi_resp.r.id == '0) begin
          // No beat follows the first one before the reset
          u_l2.set_r_stall(100);
          @(negedge clk);
          addr = u_l2.burst_at('0, 1);
          if (addr != '1) break;
          u_l2.set_r_stall(0);
        end
      end
      addr = '1;
    end
    if (addr == '1) begin
      fail("no read on ID 0 of a line other than the boot line was in flight");
      return;
    end

    $display("[tb] reset at cycle %0d with the read of %0h on ID 0 in flight, %0d of its beats sent",
             u_backend.cycle, addr, half);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    u_l2.set_r_stall(0);

    run_to_end();
    $display("[tb] %0d beats of bursts from before the reset returned after it", u_l2.stale_beats);
    if (u_l2.stale_beats == 0) fail("no beat of a burst from before the reset was returned");
  endtask

  task automatic test_patch_mid(bit jump);
    int entry = hot_routine();
    int unsigned polls;
    configure_random();
    start_backend();
    if (entry < 0) begin
      fail("program has no microcoded instruction to patch");
      return;
    end
    wait_cycles(1500);
    if (jump) stage_jump_patch(12'(entry));
    else stage_inplace_patch(12'(entry));
    patch_commit_and_wait(polls);
    wait_cycles(1000 + $urandom % 1000);
    stage_inplace_patch(12'(entry));
    patch_commit_and_wait(polls);
    run_to_end();
    if (u_backend.n_patched_uops == 0) fail("no patched micro-op was delivered");
  endtask

  task automatic test_enc_match();
    logic [31:0] inst;
    int unsigned polls;
    int unsigned bound;
    int unsigned wait_for = 3000;
    if (!$value$plusargs("enc_value=%h", inst)) inst = hot_instruction();
    void'($value$plusargs("enc_wait=%d", wait_for));
    configure_random();
    start_backend();
    if (inst == 0) begin
      fail("program has no plain 32-bit instruction to divert");
      return;
    end
    $display("[tb] diverting %08h", inst);
    limit_insts();
    wait_cycles(wait_for);
    stage_enc_patch(inst);
    patch_commit_and_wait(polls);
    run_to_end();
    $display("[tb] %0d control transfers replaced by their routine", u_backend.n_matched_transfers);
    if (u_backend.n_patched_uops == 0)
      fail("the diverted instruction never ran from the patch RAM");
    if ($value$plusargs("min_matched_transfers=%d", bound) &&
        u_backend.n_matched_transfers < bound)
      fail($sformatf("%0d control transfers replaced by their routine, expected at least %0d",
                     u_backend.n_matched_transfers, bound));
  endtask

  task automatic test_patch_cost();
    int entry;
    real base;
    real in_place;
    real jump;
    int unsigned n0;
    int unsigned n1;
    int unsigned n2;
    int unsigned polls;
    int unsigned detour = 0;
    void'($value$plusargs("detour_word=%d", detour));
    entry = hot_routine(detour + 1);
    configure_fast();
    start_backend();
    if (entry < 0) begin
      fail("program has no microcoded instruction to patch");
      return;
    end
    routine_time(12'(entry), 20, base, n0);
    stage_inplace_patch(12'(entry));
    patch_commit_and_wait(polls);
    routine_time(12'(entry), 20, in_place, n1);

    // The detour may sit on a later word of the routine
    stage_jump_patch(12'(entry + detour));
    patch_commit_and_wait(polls);
    routine_time(12'(entry), 20, jump, n2);
    if (n0 == 0 || n1 == 0 || n2 == 0) begin
      fail($sformatf("routine 0x%03h measured %0d/%0d/%0d times", entry, n0, n1, n2));
      return;
    end
    $display("TARGET 3 %s: routine 0x%03h takes %0.1f cycles unpatched", label, entry, base);
    $display("TARGET 3 %s: in-place patch costs %0.1f cycles more (at most %0d) %s", label,
             in_place - base, TargetPatchCost, verdict(in_place - base <= real'(TargetPatchCost)));
    $display("TARGET 3 %s: jump patch at word %0d costs %0.1f cycles more (at most %0d) %s", label,
             detour, jump - base, TargetPatchCost, verdict(jump - base <= real'(TargetPatchCost)));
    run_to_end();
  endtask

  task automatic test_patch_latency();
    int entry = hot_routine();
    int unsigned polls;
    longint unsigned patched_before;
    longint unsigned start;
    configure_fast();
    start_backend();
    if (entry < 0) begin
      fail("program has no microcoded instruction to patch");
      return;
    end
    wait_cycles(3000);
    stage_inplace_patch(12'(entry));
    patched_before = u_backend.n_patched_uops;
    patch_write(RegCommit, 32'h1);
    start = u_backend.cycle;
    while (u_backend.n_patched_uops == patched_before && !u_backend.failed && !u_backend.done &&
           u_backend.cycle < start + 5000)
      @(posedge clk);
    if (u_backend.n_patched_uops == patched_before) begin
      fail("no patched micro-op within 5000 cycles of the commit");
      return;
    end
    $display("TARGET 4 %s: commit to first patched micro-op %0d cycles (at most %0d) %s", label,
             u_backend.cycle - start - 1, TargetPatchLatency, verdict(
             u_backend.cycle - start - 1 <= TargetPatchLatency));
    run_to_end();
  endtask

  // Lines that the program stores to and also runs from are read with a long latency,
  // so the old line's read is still in flight when fence.i arrives
  task automatic test_smc_slow();
    bit code_line[logic [63:0]];
    int unsigned slow = 400;
    int unsigned marked = 0;
    void'($value$plusargs("slow_lat=%d", slow));
    for (int unsigned i = 0; i < u_backend.model.trace.size(); i++)
      code_line[u_backend.model.trace[i].pc&~64'h3f] = 1;
    for (int unsigned i = 0; i < u_backend.model.trace.size(); i++) begin
      logic [63:0] line = u_backend.model.trace[i].st_addr & ~64'h3f;
      if (u_backend.model.trace[i].st_size != 0 && code_line.exists(line)) begin
        u_l2.add_slow_line(line, slow);
        marked++;
      end
    end
    if (marked == 0) begin
      fail("program stores to no line it runs from");
      return;
    end
    $display("[tb] %0d stores to code lines, those lines take %0d cycles", marked, slow);
    configure_fast();
    u_backend.watchdog_cycles = 4000 + 4 * slow;
    start_backend();
    run_to_end();
  endtask

  longint unsigned swap_cycle;
  always @(posedge clk) if (rst_n && events.seq.commit) swap_cycle = u_backend.cycle;

  // A back-end redirect at each offset from the commit write: an interrupt, then a resume
  task automatic test_patch_sweep();
    int entry = hot_routine();
    int unsigned offsets = 24;
    int unsigned in_wait = 0;
    logic [31:0] status;
    void'($value$plusargs("sweep=%d", offsets));
    configure_random();
    start_backend();
    if (entry < 0) begin
      fail("program has no microcoded instruction to patch");
      return;
    end
    wait_cycles(500);
    for (int unsigned k = 0; k < 2 * offsets; k++) begin
      logic [7:0] gen_before = u_backend.model.gen;
      longint unsigned traps = u_backend.n_traps;
      longint unsigned redirects = u_backend.n_redirects;
      int unsigned polls = 0;
      if (u_backend.done || u_backend.failed || test_failed) break;
      stage_inplace_patch(12'(entry));
      patch_write(RegCommit, 32'h1);
      wait_cycles(k % offsets);
      u_backend.force_next = (k < offsets) ? 1 : 2;
      do begin
        patch_read(RegStatus, status);
        polls++;
      end while (status[0] && polls < 2000 && !u_backend.failed && !u_backend.done);
      if (u_backend.failed || u_backend.done) break;
      if (status[0]) begin
        fail($sformatf("commit still pending after 2000 polls, redirect at offset %0d", k % offsets
             ));
        break;
      end
      wait_cycles(2);
      if (u_backend.model.gen != gen_before + 8'd1)
        fail($sformatf("no swap for the commit with a redirect at offset %0d", k % offsets));
      while (u_backend.n_redirects == redirects && !u_backend.failed && !u_backend.done)
      @(posedge clk);
      u_backend.force_next = 0;
      if (u_backend.n_redirects != redirects && u_backend.last_redirect_cycle <= swap_cycle)
        in_wait++;
      wait_cycles(50 + $urandom % 50);
    end
    if (u_backend.done && !u_backend.failed) fail("trace ended before the sweep finished");
    $display("[tb] %0d of %0d forced redirects arrived before or in the swap cycle", in_wait,
             2 * offsets);
    if (in_wait == 0 && !test_failed && !u_backend.failed)
      fail("no forced redirect arrived while the commit was pending");
    run_to_end();
  endtask

  // SWAPS AGAINST STORED PRE-DECODE REDIRECTS
  // Empty commits at every offset from the laps of loops whose jump is missed on every
  // pass, so that patch restarts meet picked and waiting redirects. The micro-op cache
  // delivers a missed jump in the cycle its redirect reaches the FTQ, so the commits
  // start once it streams. Each stored redirect met counts once, in the swap cycle.
  int unsigned swap_meets_pick;
  int unsigned swap_meets_act;
  int unsigned uc_redirects_seen;

`ifndef CFE_GATE
  always @(posedge clk)
    if (rst_n) begin
      if (u_dut.u_ftq.uc_redirect_i.valid) uc_redirects_seen++;
      if (u_dut.patch_swap && !redirect.valid && uc_redirects_seen != 0) begin
        if (u_dut.u_ftq.u_redirect.pd_rw_q.valid) swap_meets_act++;
        else if (u_dut.u_ftq.u_redirect.pd_cand.valid) swap_meets_pick++;
      end
    end
`endif

  task automatic test_patch_drop();
    int unsigned rounds = 160;
    int unsigned polls;
    void'($value$plusargs("rounds=%d", rounds));
    configure_fast();
    start_backend();
    while (uc_redirects_seen == 0 && !u_backend.done && !u_backend.failed) @(posedge clk);
    for (int unsigned k = 0; k < rounds; k++) begin
      if (u_backend.done || u_backend.failed || test_failed) break;
      patch_commit_and_wait(polls);
      wait_cycles(k % 17);
    end
    $display("[tb] %0d swaps met a picked redirect, %0d a redirect waiting for its pick",
             swap_meets_act, swap_meets_pick);
    if (!test_failed && !u_backend.failed && (swap_meets_act == 0 || swap_meets_pick == 0))
      fail("the swaps did not meet both a picked and a waiting pre-decode redirect");
    run_to_end();
  endtask

  // COMMIT PENDING AGAINST BACK-END REDIRECTS
  // A forced redirect is held while rename drops everything after it, then rename stops so
  // that the queue fills behind a routine and a commit stays pending. The redirect is let
  // go once STATUS shows the commit pending.
  localparam int unsigned FillCycles = 100;  // rename stopped before the commit write

  longint unsigned pending_redirect_cycle;
  bit check_swap_cycle = 0;
  initial check_swap_cycle = $test$plusargs("check_swap_cycle");

  task automatic hold_redirect(int unsigned kind, output bit held);
    longint unsigned deadline = u_backend.cycle + 3000;
    u_backend.force_hold = 1;
    u_backend.force_next = kind;
    while (!u_backend.redirect_held() && !u_backend.failed && !u_backend.done &&
           u_backend.cycle < deadline)
      @(posedge clk);
    held = u_backend.redirect_held();
    if (!held) u_backend.force_next = 0;
  endtask

  // Commit write behind a held redirect, with rename stopped
  task automatic commit_behind_redirect(output bit pending);
    logic [31:0] status;
    logic [ 7:0] gen_before = u_backend.model.gen;
    u_backend.stall_pct = 100;
    wait_cycles(FillCycles);
    patch_write(RegCommit, 32'h1);
    patch_read(RegStatus, status);
    pending = status[0];
    if (pending && status[15:8] != gen_before)
      fail($sformatf("STATUS.GEN %0d while the commit from %0d is pending", status[15:8],
                     gen_before));
  endtask

  // Release of the held redirect
  task automatic release_redirect(bit pending, int unsigned stall, string what);
    longint unsigned redirects = u_backend.n_redirects;
    logic [7:0] gen_before = u_backend.model.gen;
    longint unsigned deadline = u_backend.cycle + 3000;
    u_backend.release_held();
    while (u_backend.n_redirects == redirects && !u_backend.failed && u_backend.cycle < deadline)
      @(posedge clk);
    pending_redirect_cycle = u_backend.last_redirect_cycle;
    wait_cycles(4);
    u_backend.stall_pct = stall;
    if (!pending) return;

    // The redirect reaches the block one cycle after it is driven, and the swap shows on
    // events_o one cycle after that
    if (u_backend.model.gen == gen_before)
      fail($sformatf("%s redirect at cycle %0d with a commit pending brought no swap", what,
                     pending_redirect_cycle));
    else if (check_swap_cycle && u_backend.last_swap_cycle != pending_redirect_cycle + 2)
      fail($sformatf(
           "%s redirect driven at cycle %0d with a commit pending, swap reported at cycle %0d",
           what,
           pending_redirect_cycle,
           u_backend.last_swap_cycle
           ));
  endtask

  // The first micro-op fetched after the redirect is translated under the new image
  task automatic check_first_gen(string what);
    longint unsigned deadline = u_backend.cycle + 3000;
    while (!u_backend.first_gen_seen && !u_backend.failed && !u_backend.done &&
           u_backend.cycle < deadline)
      @(posedge clk);
    if (u_backend.first_gen_seen && u_backend.first_gen != u_backend.model.gen)
      fail($sformatf("first micro-op after the %s redirect has generation %0d, active is %0d",
                     what, u_backend.first_gen, u_backend.model.gen));
  endtask

  task automatic test_commit_redirect();
    int entry = hot_routine();
    int unsigned rounds = 8;
    int unsigned stall;
    int unsigned kinds[3] = '{4, 5, 3};
    string kind_name[3] = '{"mispredict", "fence.i", "sfence.vma"};
    int unsigned landed[3] = '{0, 0, 0};
    int unsigned tried[3] = '{0, 0, 0};
    int unsigned commits = 0;
    void'($value$plusargs("rounds=%d", rounds));
    configure_random();
    stall = u_backend.stall_pct;
    u_backend.force_sfence = '0;
    u_backend.force_sfence.sfence_all_va = 1;
    u_backend.force_sfence.sfence_all_asid = 1;
    start_backend();
    if (entry < 0) begin
      fail("program has no microcoded instruction to patch");
      return;
    end
    wait_cycles(500);

    // Kinds in turn, each until it meets a pending commit rounds times. Up to half of
    // the tries of a kind can miss the pending commit, so each kind gets four tries a
    // round.
    for (int unsigned k = 0; k < 12 * rounds; k++) begin
      int unsigned kind = k % 3;
      bit held;
      bit pending;
      if (u_backend.done || u_backend.failed || test_failed) break;
      if (landed[kind] >= rounds || tried[kind] >= 4 * rounds) continue;
      tried[kind]++;

      // Images alternate between a detour and an in-place copy, so that the two
      // generations expand the routine differently
      if (commits % 2 == 0) stage_jump_patch(12'(entry));
      else stage_inplace_patch(12'(entry));

      hold_redirect(kinds[kind], held);
      if (!held) begin
        fail($sformatf("forced %s never found its instruction", kind_name[kind]));
        break;
      end
      commit_behind_redirect(pending);
      commits++;
      $display("[tb] cycle %0d: %s held, commit %0d written, pending %0d", u_backend.cycle,
               kind_name[kind], commits, pending);
      release_redirect(pending, stall, kind_name[kind]);
      if (pending) landed[kind]++;
      check_first_gen(kind_name[kind]);
      if (u_backend.model.gen != 8'(commits))
        fail($sformatf("generation %0d after %0d commits", u_backend.model.gen, commits));
      wait_cycles(100 + $urandom % 200);
    end
    u_backend.force_hold = 0;

    $display(
        "[tb] redirects with a commit pending: %0d of %0d mispredicts, %0d of %0d fence.i, %0d of %0d sfence.vma",
        landed[0], tried[0], landed[1], tried[1], landed[2], tried[2]);
    for (int unsigned kind = 0; kind < 3; kind++)
    if (landed[kind] < rounds)
      fail($sformatf("only %0d of %0d %s redirects arrived with the commit pending", landed[kind],
                     tried[kind], kind_name[kind]));
    if (u_backend.n_patched_uops == 0) fail("no patched micro-op was delivered");
    run_to_end();
  endtask

  // APB ERRORS
  int unsigned apb_errors_seen;

  task automatic apb_expect_error(logic write, logic [11:0] addr, logic [31:0] data,
                                  logic [3:0] strb, logic [2:0] prot, string what);
    logic [31:0] rdata;
    logic err;
    u_apb.apb_transfer(write, addr, data, strb, prot, rdata, err);
    if (err) apb_errors_seen++;
    else fail($sformatf("%s at %03h completed without PSLVERR", what, addr));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] data;
    patch_read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("%s: %03h reads %08h, expected %08h under mask %08h", what, addr, data, value,
                     mask));
  endtask

  // Staging registers against the model's staging image
  task automatic expect_staging(string what);
    for (int unsigned e = 0; e < 4; e++) begin
      expect_reg(RegCamBase + 12'(8 * e), 32'h8000_0fff, u_backend.model.staging.cam_addr[e],
                 what);
      expect_reg(RegCamBase + 12'(8 * e + 4), 32'h01ff_0fff, u_backend.model.staging.cam_map[e],
                 what);
    end
    for (int unsigned e = 0; e < 2; e++) begin
      cfe_enc_match_t m = u_backend.model.staging.enc[e];
      expect_reg(RegEncBase + 12'(16 * e), 32'hffff_ffff, m.value, what);
      expect_reg(RegEncBase + 12'(16 * e + 4), 32'hffff_ffff, m.mask, what);
      expect_reg(RegEncBase + 12'(16 * e + 8), 32'h8000_0fff, {m.valid, 19'b0, m.entry}, what);
    end
  endtask

  task automatic test_apb_errors();
    int entry = hot_routine();
    logic [31:0] hot = hot_instruction();
    int unsigned stall;
    int unsigned tries = 0;
    int unsigned pending_rounds = 0;
    logic [31:0] status;
    logic [11:0] unmapped[6] = '{12'h00c, 12'h01c, 12'h0fc, 12'h20c, 12'h280, 12'hffc};
    configure_random();
    stall = u_backend.stall_pct;
    apb_errors_seen = 0;
    start_backend();
    if (entry < 0) begin
      fail("program has no microcoded instruction to patch");
      return;
    end
    wait_cycles(500);

    // Staging RAM read-back, which returns the stored word and not the data register
    patch_write(RegRamAddr, 32'd200);
    patch_write(RegRamLo, 32'h1357_9bdf);
    patch_write(RegRamHi, 32'h2468_ace0);
    expect_reg(RegRamAddr, 32'h0000_01ff, 32'd201, "RAM_ADDR after a RAM_DATA_HI write");
    patch_write(RegRamAddr, 32'd200);
    patch_write(RegRamLo, 32'h0bad_0bad);
    expect_reg(RegRamLo, 32'hffff_ffff, 32'h1357_9bdf, "RAM_DATA_LO read of staging word 200");

    // Known staging contents, so that a write that must change nothing can be seen
    stage_jump_patch(12'(entry));
    patch_write(RegEncBase + 12'd16, 32'h1234_5678);
    patch_write(RegEncBase + 12'd20, 32'h0000_0000);

    // Non-secure, partial and unmapped accesses, and writes to read-only registers
    apb_expect_error(1, RegEncBase + 12'd16, 32'hdead_beef, 4'hf, 3'b010, "non-secure write");
    apb_expect_error(1, RegCamBase + 12'd8, {1'b1, 19'b0, 12'(entry)}, 4'hf, 3'b011,
                     "non-secure write");
    apb_expect_error(0, RegId, 32'h0, 4'h0, 3'b010, "non-secure read");
    apb_expect_error(0, RegStatus, 32'h0, 4'h0, 3'b011, "non-secure read");
    apb_expect_error(1, RegCommit, 32'h1, 4'hf, 3'b010, "non-secure commit");
    apb_expect_error(1, RegEncBase + 12'd16, 32'hdead_beef, 4'h7, 3'b000, "partial write");
    apb_expect_error(1, RegEncBase + 12'd16, 32'hdead_beef, 4'he, 3'b000, "partial write");
    apb_expect_error(1, RegEncBase + 12'd16, 32'hdead_beef, 4'h0, 3'b000, "write without strobes");
    apb_expect_error(1, RegCommit, 32'h1, 4'h1, 3'b000, "partial commit");
    foreach (unmapped[i]) begin
      apb_expect_error(1, unmapped[i], 32'hffff_ffff, 4'hf, 3'b000, "unmapped write");
      apb_expect_error(0, unmapped[i], 32'h0, 4'h0, 3'b000, "unmapped read");
    end
    apb_expect_error(1, RegId, 32'h0, 4'hf, 3'b000, "read-only write");
    apb_expect_error(1, RegStatus, 32'h1, 4'hf, 3'b000, "read-only write");
    expect_reg(RegId, 32'hffff_ffff, ApbId, "ID after the rejected writes");
    expect_reg(RegStatus, 32'h0000_ff01, {16'h0, u_backend.model.gen, 8'h0},
               "STATUS after the rejected writes");
    expect_staging("staging after the rejected writes");

    // COMMIT with bit 0 clear requests nothing
    patch_write(RegCommit, 32'hffff_fffe);
    wait_cycles(50);
    expect_reg(RegStatus, 32'h0000_ff01, {16'h0, u_backend.model.gen, 8'h0},
               "STATUS after a COMMIT write of bit 0 clear");
    if (u_backend.model.gen != 0) fail("COMMIT with bit 0 clear made a swap");

    // Staging writes and a second COMMIT while the commit is pending. Each rejected write
    // would change the image that becomes active, so the stream shows it as well.
    while (pending_rounds < 4 && tries < 12 && !u_backend.failed && !u_backend.done &&
           !test_failed) begin
      bit held;
      bit pending;
      tries++;
      if (tries > 1) begin
        if (tries % 2 == 0) stage_inplace_patch(12'(entry));
        else stage_jump_patch(12'(entry));
      end
      hold_redirect(2, held);
      if (!held) begin
        fail("forced resume never found its instruction");
        break;
      end
      commit_behind_redirect(pending);
      if (pending) begin
        logic [7:0] gen_now = u_backend.model.gen;
        pending_rounds++;
        apb_expect_error(1, RegCommit, 32'h1, 4'hf, 3'b000, "second commit");
        apb_expect_error(1, RegCamBase + 12'd8, {1'b1, 19'b0, 12'(entry)}, 4'hf, 3'b000,
                         "CAM_ADDR write while pending");
        apb_expect_error(1, RegCamBase + 12'd12, 32'h0080_0000, 4'hf, 3'b000,
                         "CAM_MAP write while pending");
        apb_expect_error(1, RegEncBase, hot, 4'hf, 3'b000, "ENC_VALUE write while pending");
        apb_expect_error(1, RegEncBase + 12'd4, 32'hffff_ffff, 4'hf, 3'b000,
                         "ENC_MASK write while pending");
        apb_expect_error(1, RegEncBase + 12'd8, {1'b1, 19'b0, 12'h840}, 4'hf, 3'b000,
                         "ENC_ENTRY write while pending");
        apb_expect_error(1, RegRamAddr, 32'h40, 4'hf, 3'b000, "RAM_ADDR write while pending");
        apb_expect_error(1, RegRamLo, 32'h0, 4'hf, 3'b000, "RAM_DATA_LO write while pending");
        apb_expect_error(1, RegRamHi, 32'h0, 4'hf, 3'b000, "RAM_DATA_HI write while pending");
        patch_read(RegStatus, status);
        if (!status[0] || status[15:8] != gen_now)
          fail($sformatf("STATUS %08h after the rejected writes of a pending commit", status));
      end
      release_redirect(pending, stall, "resume");
      check_first_gen("resume");
      expect_staging("staging after the swap");
      wait_cycles(100 + $urandom % 200);
    end
    u_backend.force_hold = 0;
    $display("[tb] %0d PSLVERR responses, %0d of %0d commits held pending for the write checks",
             apb_errors_seen, pending_rounds, tries);
    if (pending_rounds == 0) fail("no commit stayed pending for the write checks");
    run_to_end();
  endtask

  // PATCH CAM MASKS
  // An aligned block of 2^n words is copied to the patch RAM and matched by one entry with
  // its low n address bits masked. A lower entry that matches the routine's entry word
  // alone maps it to a different word, and must win.
  task automatic stage_block_patch(logic [11:0] entry, int unsigned bits, bit with_override);
    logic [11:0] mask = 12'((1 << bits) - 1);
    logic [11:0] base = entry & ~mask;
    logic [8:0] block = 9'd128;
    logic [63:0] words[$];
    logic [63:0] w0 = u_backend.model.rom[entry[10:0]];
    patch_clear_tables();
    for (int unsigned w = 0; w < (1 << bits); w++)
      words.push_back(u_backend.model.rom[11'(base+12'(w))]);
    patch_ram(int'(block), words);
    patch_write(RegCamBase + 12'd8, {1'b1, 19'b0, base | (entry & 12'h3 & mask)});
    patch_write(RegCamBase + 12'd12, {7'b0, block | 9'(base[1:0]), 4'b0, mask});
    if (with_override) begin
      logic [8:0] single = {7'd100, entry[1:0]};
      words.delete();
      words.push_back(filler_word(w0[19:18], w0[11:0]));
      patch_ram(int'(single), words);
      patch_write(RegCamBase, {1'b1, 19'b0, entry});
      patch_write(RegCamBase + 12'd4, {7'b0, single, 16'h0000});
    end
  endtask

  task automatic test_patch_mask();
    int entry = hot_routine(2);
    int unsigned polls;
    int unsigned bits_list[4] = '{2, 3, 4, 2};
    configure_random();
    start_backend();
    if (entry < 0) begin
      fail("program has no microcoded routine of two words or more");
      return;
    end
    $display("[tb] masked blocks around routine 0x%03h", entry);
    wait_cycles(1000);
    foreach (bits_list[i]) begin
      longint unsigned patched = u_backend.n_patched_uops;
      if (u_backend.done || u_backend.failed || test_failed) break;
      stage_block_patch(12'(entry), bits_list[i], i % 2 == 0);
      patch_commit_and_wait(polls);
      wait_cycles(1500);
      if (u_backend.n_patched_uops == patched && !u_backend.done)
        fail($sformatf("no patched micro-op under a mask of %0d bits", bits_list[i]));
    end
    run_to_end();
  endtask

  // RESET WITH A PATCH IMAGE
  // A reset while a commit is pending and an APB write is in its access phase. The block
  // must return to generation 0 with the ROM in use, and an APB write in the first cycle
  // after the reset is served.
  task automatic reset_in_apb_write(logic [11:0] addr, logic [31:0] data);
    logic err;
    fork
      u_apb.apb_write(addr, data, 4'hf, 3'b000, err);
      begin
        // Setup phase seen at a rising edge, reset from the falling edge that starts the
        // access phase
        @(posedge clk);
        while (!(apb_req.psel && !apb_req.penable)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join
    if (!err) fail($sformatf("APB write to %03h completed although reset came in its access phase",
                             addr));
  endtask

  task automatic test_reset_patch();
    int entry = hot_routine();
    int unsigned polls;
    int unsigned stall;
    int unsigned resets = 3;
    void'($value$plusargs("resets=%d", resets));
    configure_random();
    stall = u_backend.stall_pct;
    u_l2.set_stale_after_reset(1);
    start_backend();
    if (entry < 0) begin
      fail("program has no microcoded instruction to patch");
      return;
    end

    for (int unsigned k = 0; k < resets; k++) begin
      logic [31:0] data;
      logic err;
      bit held;
      bit pending = 0;
      longint unsigned patched;
      wait_cycles(800 + $urandom % 400);
      if (u_backend.failed || u_backend.done) break;
      stage_jump_patch(12'(entry));
      patch_commit_and_wait(polls);
      wait_cycles(300);
      if (u_backend.n_patched_uops == 0) fail("no patched micro-op before the reset");

      // Rounds 1 and 3 reset with a commit pending
      if (k % 2 == 0) begin
        stage_inplace_patch(12'(entry));
        hold_redirect(2, held);
        if (held) commit_behind_redirect(pending);
        u_backend.force_hold = 0;
      end
      $display("[tb] reset at cycle %0d, commit pending %0d, %0d reads in flight", u_backend.cycle,
               pending, u_l2.outstanding());
      reset_in_apb_write(RegEncBase + 12'd16, 32'h1234_5678);
      repeat (3 + $urandom % 5) @(negedge clk);
      u_backend.stall_pct = stall;
      @(posedge clk);
      #1 rst_n = 1'b1;

      // First cycle: a write, beside the resume redirect and the stale R beat
      u_backend.redirect_first_cycle(BootAddr);
      u_apb.apb_write(RegRamAddr, 32'h0000_0155, 4'hf, 3'b000, err);
      if (err) fail("APB write in the first cycle after reset got PSLVERR");
      else u_backend.model.apb_write(RegRamAddr, 32'h0000_0155);
      expect_reg(RegRamAddr, 32'h0000_01ff, 32'h0000_0155, "RAM_ADDR after a first-cycle write");
      expect_reg(RegStatus, 32'h0000_ff01, 32'h0, "STATUS after reset");
      expect_reg(RegEncBase + 12'd16, 32'hffff_ffff, 32'h0,
                 "ENC_VALUE[1] after a write cut by reset");
      expect_staging("staging after reset");

      // The ROM serves every routine until the next commit
      patched = u_backend.n_patched_uops;
      wait_cycles(600);
      if (u_backend.n_patched_uops != patched)
        fail("patched micro-ops delivered after reset, before any commit");
      u_backend.n_patched_uops = 0;
    end
    run_to_end();
  endtask

  // PORT FIELDS AND RESET OUTPUTS
  // With +check_ports, every AR and walk request carries the fields that the interface
  // gives, and while rst_ni is low no port starts or accepts a transfer. The privilege and
  // ASID are compared only once csr_i has been stable for PortSettle cycles, because a
  // miss may wait in its register across a change.
  localparam int unsigned PortSettle = 256;

  bit check_ports = 0;
  int unsigned uops_taken = 0;
  int unsigned event_errors = 0;
  bit rst_seen = 0;
  int unsigned reset_cycles_checked = 0;
  int unsigned ar_checked = 0;
  int unsigned walks_checked = 0;
  cfe_csr_t csr_seen;
  int unsigned csr_stable = 0;

  initial check_ports = $test$plusargs("check_ports");

`ifndef CFE_GATE
  bit trace_swap = 0;
  initial trace_swap = $test$plusargs("trace_swap");
  always @(negedge clk)
    if (trace_swap && rst_n && (u_dut.patch_swap || redirect.valid || events.seq.commit))
      $display("[swap] cycle %0d redirect %0d kind %0d patch_swap %0d commit_pending %0d event %0d",
               u_backend.cycle, redirect.valid, redirect.kind, u_dut.patch_swap,
               u_dut.commit_pending, events.seq.commit);
`endif

  always @(posedge clk) begin
    if (csr != csr_seen) csr_stable = 0;
    else if (csr_stable < PortSettle) csr_stable++;
    csr_seen = csr;

    if (check_ports && !rst_n && $time > 4 * ClockHalf) begin
      reset_cycles_checked++;
      if (uop.valid != '0) fail("uop_o.valid during reset");
      if (axi_req.ar_valid) fail("ar_valid during reset");
      if (ptw_req.req_valid) fail("ptw req_valid during reset");
      if (apb_resp.pready) fail("pready during reset");
    end

    // events_o counts the cycle before the one it is seen in
    if (check_ports && rst_n && rst_seen && events.uops_out != uops_taken) begin
      event_errors++;
      if (event_errors <= 3)
        $display("[tb] events_o.uops_out %0d at cycle %0d, rename took %0d in the cycle before",
                 events.uops_out, u_backend.cycle, uops_taken);
    end
    uops_taken = 0;
    if (rst_n && uop_ready && !redirect.valid)
      for (int unsigned lane = 0; lane < DeliverW; lane++) uops_taken += uop.valid[lane];
    rst_seen = rst_n;

    if (check_ports && rst_n && axi_req.ar_valid && axi_resp.ar_ready) begin
      ar_checked++;
      if (axi_req.ar.len != 8'd1 || axi_req.ar.size != 3'd5 || axi_req.ar.burst != AxiBurstWrap)
        fail($sformatf("AR len %0d size %0d burst %0d, expected 1, 5 and WRAP", axi_req.ar.len,
                       axi_req.ar.size, axi_req.ar.burst));
      if (axi_req.ar.addr[4:0] != '0)
        fail($sformatf("AR address %0h is not 32-byte aligned", axi_req.ar.addr));
      if (axi_req.ar.cache != 4'b0010) fail($sformatf("AR cache %b", axi_req.ar.cache));
      if (!axi_req.ar.prot[2] || axi_req.ar.prot[1])
        fail($sformatf("AR prot %b, expected instruction and secure", axi_req.ar.prot));
      if (csr_stable >= PortSettle && axi_req.ar.prot[0] != (csr.priv != PrivU))
        fail($sformatf("AR prot %b in privilege %0d", axi_req.ar.prot, csr.priv));
    end

    if (check_ports && rst_n && ptw_req.req_valid && ptw_resp.req_ready) begin
      walks_checked++;
      if (csr_stable >= PortSettle && (ptw_req.asid != csr.asid || ptw_req.mode != csr.satp_mode))
        fail($sformatf("walk request with ASID %0d and mode %0d, csr_i holds %0d and %0d",
                       ptw_req.asid, ptw_req.mode, csr.asid, csr.satp_mode));
    end
  end

  // TRANSLATION STATE OF WALKS
  // Fetch takes csr_i as it is in the cycle of a redirect, so a new walk request carries
  // the satp mode and ASID of one of the last two redirects. The older one covers a
  // lookup made just before the last redirect.
  bit check_walk_state = 0;
  cfe_csr_t redirect_csr[2];
  bit walk_waiting = 0;  // a request was offered and not taken in the cycle before
  longint unsigned walk_state_checked = 0;
  initial check_walk_state = $test$plusargs("check_walk_state");

  function automatic bit walk_state_of(cfe_csr_t c);
    return ptw_req.mode == c.satp_mode && ptw_req.asid == c.asid;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      redirect_csr[0] = csr;
      redirect_csr[1] = csr;
    end else if (check_walk_state) begin
      if (ptw_req.req_valid && !walk_waiting) begin
        walk_state_checked++;
        if (!walk_state_of(redirect_csr[0]) && !walk_state_of(redirect_csr[1]))
          fail($sformatf(
               "cycle %0d: walk request for VPN %0h with ASID %0h and mode %0d, fetch runs under ASID %0h and mode %0d",
               u_backend.cycle, ptw_req.vpn, ptw_req.asid, ptw_req.mode, redirect_csr[0].asid,
               redirect_csr[0].satp_mode));
      end
      if (redirect.valid) begin
        redirect_csr[1] = redirect_csr[0];
        redirect_csr[0] = csr;
      end
    end
    walk_waiting = rst_n && ptw_req.req_valid && !ptw_resp.req_ready;
  end

  // FTQ WITHOUT COMMITS
  // With no block reported, fetch must stop once the FTQ holds its 48 entries, and go on
  // when commits come back.
  localparam int unsigned FtqEntries = 48;
  localparam int unsigned HoldCycles = 2500;

  task automatic test_ftq_hold();
    int unsigned holds = 4;
    void'($value$plusargs("holds=%d", holds));
    configure_fast();
    start_backend();
    wait_cycles(1000);
    for (int unsigned k = 0; k < holds; k++) begin
      longint unsigned insts;
      if (u_backend.done || u_backend.failed || test_failed) break;
      u_backend.commit_hold = 1;
      u_backend.max_live_blocks = u_backend.live_blocks;
      wait_cycles(HoldCycles - 1000);
      insts = u_backend.n_insts;
      wait_cycles(1000);
      $display("[tb] commits held at cycle %0d: %0d blocks delivered after the last reported one",
               u_backend.cycle, u_backend.max_live_blocks);
      if (u_backend.max_live_blocks > FtqEntries)
        fail($sformatf("%0d blocks delivered with no commit, the FTQ holds %0d",
                       u_backend.max_live_blocks, FtqEntries));
      if (u_backend.n_insts != insts)
        fail($sformatf("fetch still delivering %0d cycles into a hold of commits", HoldCycles));
      u_backend.commit_hold = 0;
      wait_cycles(500 + $urandom % 500);
    end
    run_to_end();
  endtask

  // DROPPED INTERNAL REDIRECTS
  // Pre-decode redirects seen on events_o, and the P2 overrides and patch swaps that
  // follow one within two cycles, which is where a picked redirect can be dropped.
  // Events come from flops, so a count lands a cycle after its cause on both sides.
  localparam int unsigned MeetCycles = 2;
  longint unsigned drop_swaps;
  longint unsigned drop_swap_meets;
  longint unsigned drop_override_meets;
  longint unsigned drop_last_pd = 0;
  bit drop_pd_seen = 0;
  longint unsigned drop_bursts;
  bit drop_running = 0;

  always @(posedge clk)
    if (rst_n) begin
      if (events.pred.pd_redirect) begin
        drop_pd_seen = 1;
        drop_last_pd = u_backend.cycle;
      end
      if (events.seq.commit) begin
        drop_swaps++;
        if (drop_pd_seen && u_backend.cycle - drop_last_pd <= MeetCycles) drop_swap_meets++;
      end
      if (events.pred.overrides && drop_pd_seen && u_backend.cycle - drop_last_pd <= MeetCycles)
        drop_override_meets++;
    end

  // Commits held for a while and then released in one report, so that training runs one
  // entry per cycle for up to a full queue and the training buffers fill
  task automatic commit_bursts(int unsigned hold_max);
    while (drop_running && !u_backend.done && !u_backend.failed && !test_failed) begin
      wait_cycles(20 + $urandom % 200);
      if (!drop_running) break;
      u_backend.commit_hold = 1;
      wait_cycles(1 + $urandom % hold_max);
      u_backend.commit_hold = 0;
      drop_bursts++;
    end
  endtask

  // Empty patch commits from the first pre-decode redirect on, each a sweep offset after
  // the previous swap, with +swaps=N rounds
  task automatic drop_swap_sweep(int unsigned rounds);
    int unsigned polls;
    while (!drop_pd_seen && !u_backend.done && !u_backend.failed) @(posedge clk);
    for (int unsigned k = 0; k < rounds; k++) begin
      if (u_backend.done || u_backend.failed || test_failed) break;
      patch_commit_and_wait(polls);
      wait_cycles(k % 23);
    end
  endtask

  task automatic test_drop_sweep();
    logic [11:0] entry;
    int unsigned rounds = 0;
    int unsigned hold_max = 0;
    int unsigned bound;
    void'($value$plusargs("swaps=%d", rounds));
    void'($value$plusargs("commit_bursts=%d", hold_max));
    if ($test$plusargs("drop_random")) configure_random();
    else configure_fast();
    limit_insts();
    start_backend();

    // With +patch_entry the first commit patches that routine in place, and every
    // swap after it turns the patch off or on again
    if ($value$plusargs("patch_entry=%h", entry)) begin
      int unsigned polls;
      stage_inplace_patch(entry);
      patch_commit_and_wait(polls);
    end
    drop_running = 1;
    fork
      if (hold_max != 0) commit_bursts(hold_max);
      if (rounds != 0) drop_swap_sweep(rounds);
    join_none
    run_to_end();
    drop_running = 0;
    $display(
        "[tb] drop: %0d pre-decode redirects, %0d P2 overrides, %0d swaps, %0d swaps and %0d overrides within %0d cycles of a pre-decode redirect, %0d commit bursts",
        ev_pd_redirects, ev_overrides, drop_swaps, drop_swap_meets, drop_override_meets,
        MeetCycles, drop_bursts);
    if (rounds != 0 && drop_swaps == 0) fail("no patch swap seen");
    if ($value$plusargs("min_swap_meets=%d", bound) && drop_swap_meets < bound)
      fail($sformatf("%0d swaps near a pre-decode redirect, expected at least %0d",
                     drop_swap_meets, bound));
    if ($value$plusargs("min_override_meets=%d", bound) && drop_override_meets < bound)
      fail($sformatf("%0d overrides near a pre-decode redirect, expected at least %0d",
                     drop_override_meets, bound));
  endtask

  // LONG RENAME STALLS
  // Rename stops for 50 to 400 cycles at a time, so the queue stays full behind routines
  task automatic test_stall_bursts();
    configure_random();
    limit_insts();
    start_backend();

    // With +stall_detour the stalls run under a detour patch of the hot routine
    // With +detour_words=N the detour holds N added words, on the routine of
    // +detour_entry if given
    if ($test$plusargs("stall_detour")) begin
      int entry = hot_routine();
      int unsigned polls;
      int unsigned added = 0;
      void'($value$plusargs("detour_entry=%h", entry));
      if (entry < 0) begin
        fail("program has no microcoded instruction to patch");
        return;
      end
      wait_cycles(500);
      if ($value$plusargs("detour_words=%d", added) && added != 0)
        stage_long_detour(12'(entry), added);
      else stage_jump_patch(12'(entry));
      patch_commit_and_wait(polls);
    end
    while (!u_backend.done && !u_backend.failed && !test_failed && u_backend.cycle < max_cycles)
    begin
      u_backend.stall_pct = 100;
      wait_cycles(50 + $urandom % 351);
      u_backend.stall_pct = 30;
      wait_cycles(100 + $urandom % 401);
    end
    run_to_end();
  endtask

  // ITLB AND FLUSH CHECKS
  // The pages are those that correct-path instructions came from, with the leaf of the
  // latest walk that covered them. A fence that matches a page makes its next use wait
  // for a new walk. A page resident at a fence that does not match it must not walk
  // again before its next use.
  typedef struct {
    logic [VpnW-1:0]  base;
    logic [VpnW-1:0]  count;        // 4 KiB pages covered
    logic [AsidW-1:0] asid;
    bit               global_page;
    bit               renew;        // matched by a fence since its last use
    bit               keep;         // resident at a fence that did not match it
    time              since;        // that fence
  } tlb_page_t;

  tlb_page_t tlb_pages[$];

  typedef struct {
    time              at;
    logic [VpnW-1:0]  vpn;
    logic [AsidW-1:0] asid;
    cfe_page_e        size;
    logic [7:0]       perm;
    bit               fault;
  } walk_seen_t;

  walk_seen_t walk_requests[$];  // accepted requests
  walk_seen_t walk_answers[$];  // answered requests with their leaf

  bit itlb_check = 0;
  bit flush_check = 0;
  bit fence_in_walk = 0;  // force a fence on the page of every walk in flight
  int unsigned fence_gap = 300;  // cycles between forced fences
  walk_seen_t walk_current;
  bit walk_open = 0;
  bit walk_forced = 0;
  time last_forced = 0;
  int unsigned forced_form = 0;
  int unsigned renew_checks = 0;
  int unsigned keep_checks = 0;
  int unsigned flush_checks = 0;
  int unsigned flush_checks_cached = 0;
  int unsigned fences_seen = 0;
  int unsigned fences_in_walk = 0;
  bit flush_open = 0;
  time flush_at;
  bit uc_used = 0;  // micro-op cache hits since the last flush

  function automatic logic [VpnW-1:0] page_count(cfe_page_e size);
    case (size)
      Page2M:  return VpnW'(1) << 9;
      Page1G:  return VpnW'(1) << 18;
      default: return VpnW'(1);
    endcase
  endfunction

  function automatic bit page_holds(tlb_page_t p, logic [VpnW-1:0] vpn);
    return vpn >= p.base && vpn - p.base < p.count;
  endfunction

  function automatic bit fence_hits(cfe_redirect_t r, tlb_page_t p);
    bit va_hit = r.sfence_all_va || page_holds(p, r.sfence_va[VaW-1:12]);
    bit asid_hit = r.sfence_all_asid || !p.global_page && p.asid == r.sfence_asid;
    return va_hit && asid_hit;
  endfunction

  // Walk requests for page p under asid between two times, both excluded
  function automatic int unsigned walks_between(tlb_page_t p, logic [AsidW-1:0] asid, time from,
                                                time upto);
    int unsigned n = 0;
    for (int i = walk_requests.size() - 1; i >= 0 && walk_requests[i].at > from; i--)
    if (walk_requests[i].at < upto && page_holds(
            p, walk_requests[i].vpn
        ) && (p.global_page || walk_requests[i].asid == asid))
      n++;
    return n;
  endfunction

  function automatic void apply_fence(cfe_redirect_t r);
    foreach (tlb_pages[i]) begin
      if (fence_hits(r, tlb_pages[i])) begin
        tlb_pages[i].renew = 1;
        tlb_pages[i].keep  = 0;
        tlb_pages[i].since = $time;
      end else if (!tlb_pages[i].renew && !tlb_pages[i].keep) begin
        tlb_pages[i].keep  = 1;
        tlb_pages[i].since = $time;
      end
    end
  endfunction

  function automatic void use_page(logic [VpnW-1:0] vpn, logic [AsidW-1:0] asid, time at,
                                   logic [63:0] pc);
    foreach (tlb_pages[i]) begin
      if (!page_holds(tlb_pages[i], vpn) || !tlb_pages[i].global_page && tlb_pages[i].asid != asid)
        continue;
      if (tlb_pages[i].renew) begin
        renew_checks++;
        if (walks_between(tlb_pages[i], asid, tlb_pages[i].since, at) == 0)
          fail($sformatf(
               "%0h ran under ASID %0d from a page fenced at %0t without a new walk",
               pc,
               asid,
               tlb_pages[i].since
               ));
      end else if (tlb_pages[i].keep) begin
        keep_checks++;
        if (walks_between(tlb_pages[i], asid, tlb_pages[i].since, at) != 0)
          fail($sformatf(
               "%0h under ASID %0d walked again, its page was kept by the fence at %0t",
               pc,
               asid,
               tlb_pages[i].since
               ));
      end
      tlb_pages[i].renew = 0;
      tlb_pages[i].keep  = 0;
      return;
    end

    // First use: the leaf of the latest answer that covers it
    for (int i = walk_answers.size() - 1; i >= 0; i--) begin
      walk_seen_t w = walk_answers[i];
      tlb_page_t  p = '{default: 0};
      p.count = page_count(w.size);
      p.base = w.vpn & ~(p.count - 1);
      p.asid = w.asid;
      p.global_page = w.perm[5];
      if (w.fault || w.at >= at || !page_holds(p, vpn) || !p.global_page && p.asid != asid)
        continue;
      tlb_pages.push_back(p);
      return;
    end
  endfunction

  // Trace line idx ran translated when it is below M mode with satp set
  function automatic void use_line(int unsigned idx, time at);
    trace_entry_t t = u_backend.model.trace[idx];
    logic [63:0] satp = (idx == 0) ? 64'h0 : u_backend.model.trace[idx-1].satp;
    logic [63:0] last_byte = t.pc + ((t.len == 0) ? 1 : t.len) - 1;
    if (t.priv == PrivM || satp[63:60] == 4'd0 || t.len == 0) return;
    use_page(t.pc[VaW-1:12], satp[59:44], at, t.pc);
    if (last_byte[VaW-1:12] != t.pc[VaW-1:12]) use_page(last_byte[VaW-1:12], satp[59:44], at, t.pc);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tlb_pages.delete();
      walk_open  = 0;
      flush_open = 0;
    end else if (itlb_check || flush_check) begin
      // Instruction starts of earlier cycles come first
      while (u_backend.start_q.size() != 0 && u_backend.start_time_q[0] < $time) begin
        automatic int unsigned idx = u_backend.start_q.pop_front();
        automatic time at = u_backend.start_time_q.pop_front();
        if (itlb_check) use_line(idx, at);
      end

      // First queue write after a flush
      if (flush_open && $time > flush_at + 2 * ClockHalf &&
          (events.uq.from_uc != 0 || events.uq.from_decode != 0 || events.uq.from_seq != 0)) begin
        flush_open = 0;
        if (events.uq.from_uc != 0)
          fail($sformatf(
               "%0d micro-ops from the micro-op cache in the first queue write after the flush at %0t",
               events.uq.from_uc,
               flush_at
               ));
      end
      if (events.uc.hit) uc_used = 1;

      // Fences and flushes
      if (redirect.valid && redirect.kind inside {RedirSfenceVma, RedirFenceI}) begin
        if (redirect.kind == RedirSfenceVma) begin
          fences_seen++;
          if (walk_open) fences_in_walk++;
          apply_fence(redirect);
        end
        if (flush_check) begin
          flush_checks++;
          if (uc_used) flush_checks_cached++;
          flush_open = 1;
          flush_at = $time;
          uc_used = 0;
        end
      end

      // Walks
      if (ptw_resp.resp_valid && walk_open) begin
        walk_current.size  = ptw_resp.size;
        walk_current.perm  = ptw_resp.perm;
        walk_current.fault = ptw_resp.page_fault || ptw_resp.access_fault;
        walk_current.at    = $time;
        walk_answers.push_back(walk_current);
        walk_open = 0;
      end
      if (ptw_req.req_valid && ptw_resp.req_ready) begin
        walk_current.at = $time;
        walk_current.vpn = ptw_req.vpn;
        walk_current.asid = ptw_req.asid;
        walk_current.size = Page4K;
        walk_current.perm = '0;
        walk_current.fault = 0;
        walk_requests.push_back(walk_current);
        walk_open   = 1;
        walk_forced = 0;
      end

      // A fence on the page of the walk in flight, in one of the three selective forms
      if (fence_in_walk && walk_open && !walk_forced && u_backend.force_next == 0 &&
          $time >= last_forced + fence_gap * 2 * ClockHalf) begin
        automatic cfe_redirect_t r = '0;
        r.sfence_va = {walk_current.vpn, 12'h0};
        r.sfence_asid = walk_current.asid;
        r.sfence_all_va = (forced_form % 3 == 1);
        r.sfence_all_asid = (forced_form % 3 == 0);
        u_backend.force_sfence = r;
        u_backend.force_next = 3;
        forced_form++;
        walk_forced = 1;
        last_forced = $time;
      end
    end
  end

  // Selective fences from the trace, with the ITLB and flush checks on
  task automatic test_sfence();
    itlb_check = 1;
    flush_check = 1;
    fence_in_walk = $test$plusargs("fence_in_walk");
    void'($value$plusargs("fence_gap=%d", fence_gap));
    u_backend.record_starts = 1;
    configure_random();
    if (fence_in_walk) u_ptw.set_latency(30, 60);
    start_backend();
    run_to_end();
    $display(
        "[tb] %0d sfence.vma redirects (%0d with a walk in flight), %0d uses after a matching fence, %0d after a fence that kept the page, %0d flushes (%0d with the micro-op cache in use)",
        fences_seen, fences_in_walk, renew_checks, keep_checks, flush_checks, flush_checks_cached);
    if (renew_checks == 0) fail("no page was used after a fence that matched it");
    if (keep_checks == 0) fail("no page was used after a fence that kept it");
    if (flush_checks_cached == 0) fail("no flush found the micro-op cache in use");
    if (fence_in_walk && fences_in_walk == 0) fail("no fence arrived with a walk in flight");
  endtask

  // QUEUE FILL
  // Micro-ops written to the queue and not yet taken by rename, from the events port.
  // The count starts again a few cycles after every back-end redirect, once the queue
  // has emptied and before the first micro-op of the new path can be written.
  localparam int unsigned QueueSettle = 3;
  localparam int unsigned QueueStall = 300;
  localparam int unsigned QueueReady = 1000;
  localparam int unsigned QueueDrain = 150;

  // A routine that a fetch-side flush rolls back stays in the count until the next
  // back-end redirect, so the count is exact only where no routine was rolled back.
  localparam int unsigned QueueNearFull = TbCfg.uop_queue_entries - DeliverW + 1;

  longint queue_written;
  longint queue_taken;
  int unsigned queue_settle;
  longint unsigned queue_redirect_cycle;
  longint queue_peak;
  longint unsigned queue_full_cycles;  // cycles with QueueNearFull or more held
  longint unsigned queue_full_seq_cycles;  // of those, cycles with a sequencer write

  always @(posedge clk) begin
    if (!rst_n || redirect.valid) begin
      queue_settle = QueueSettle;
      queue_redirect_cycle = u_backend.cycle;
    end else if (queue_settle != 0) begin
      queue_settle--;
      queue_written = 0;
      queue_taken = 0;
    end else begin
      queue_written += events.uq.from_uc + events.uq.from_decode + events.uq.from_seq;
      queue_taken += events.uops_out;
      if (queue_written - queue_taken > queue_peak) queue_peak = queue_written - queue_taken;
      if (queue_written - queue_taken >= QueueNearFull) begin
        queue_full_cycles++;
        if (events.uq.from_seq != 0) queue_full_seq_cycles++;
      end
    end
  end

  // Micro-ops that a stalled queue must hold: those of the next blocks on the correct
  // path, as many blocks as the FTQ can hold beside the ones in flight, and at most a
  // full queue. Blocks end at a taken transfer or a window end. The count stops after
  // the first taken transfer that has not run before, because no predictor can know it
  // and fetch redirects there.
  bit queue_taken_seen[logic [63:0]];
  int unsigned queue_seen_upto = 0;

  function automatic int unsigned queue_fill_bound(int unsigned blocks);
    int unsigned uops = 0;
    int unsigned count = 1;
    int unsigned limit = TbCfg.uop_queue_entries;
    for (; queue_seen_upto < u_backend.ptr; queue_seen_upto++) begin
      trace_entry_t t = u_backend.model.trace[queue_seen_upto];
      if (t.len != 0 && t.next != u_backend.model.fallthrough(queue_seen_upto))
        queue_taken_seen[t.pc] = 1'b1;
    end
    for (int unsigned i = u_backend.ptr; i < u_backend.model.trace.size(); i++) begin
      cfe_uop_t q[$];
      string why;
      trace_entry_t t = u_backend.model.trace[i];
      bit taken = t.next != u_backend.model.fallthrough(i);
      if (t.len == 0 || t.cause != NoTrap) break;
      void'(u_backend.model.expand_inst(i, u_backend.model.gen, q, why));
      uops += q.size();
      if (uops >= limit) return limit;
      if (taken && !queue_taken_seen.exists(t.pc)) break;
      if (taken || t.next[63:5] != t.pc[63:5]) count++;
      if (count > blocks) break;
    end
    return uops;
  endfunction

  // Rename alternates between ready periods, in which the fetch rate is measured once
  // the backlog has drained, and long stalls, after which the queue must be nearly full
  task automatic test_queue_fill();
    int unsigned samples = 0;
    int unsigned short_samples = 0;
    int lowest_margin = 1 << 30;
    longint unsigned lowest_held = 0;
    int unsigned lowest_bound = 0;
    longint unsigned ready_uops = 0;
    longint unsigned ready_blocks = 0;
    longint unsigned ready_cycles = 0;
    configure_fast();
    limit_insts();
    start_backend();
    while (!u_backend.done && !u_backend.failed && !test_failed && u_backend.cycle < max_cycles)
    begin
      longint unsigned cycle0;
      longint unsigned uops0;
      longint unsigned blocks0;
      longint unsigned redirects0;

      // Ready period
      u_backend.stall_pct = 0;
      wait_cycles(QueueDrain);
      cycle0 = u_backend.cycle;
      uops0 = u_backend.n_uops;
      blocks0 = u_backend.n_blocks;
      redirects0 = u_backend.n_redirects;
      wait_cycles(QueueReady - QueueDrain);
      if (u_backend.done || u_backend.failed) break;
      if (u_backend.n_redirects == redirects0) begin
        longint unsigned uops = u_backend.n_uops - uops0;
        longint unsigned blocks = u_backend.n_blocks - blocks0;
        longint unsigned cycles = u_backend.cycle - cycle0;
        $display(
            "[tb] ready from cycle %0d: %0d micro-ops in %0d blocks over %0d cycles, %0.2f per cycle, %0.2f per block",
            cycle0, uops, blocks, cycles, real'(uops) / real'(cycles),
            (blocks == 0) ? 0.0 : real'(uops) / real'(blocks));
        ready_uops += uops;
        ready_blocks += blocks;
        ready_cycles += cycles;
      end

      // Stall
      u_backend.stall_pct = 100;
      wait_cycles(QueueStall);
      if (u_backend.done || u_backend.failed) break;
      if (u_backend.cycle - queue_redirect_cycle > QueueStall + QueueDrain && !u_backend.pend.valid)
      begin
        longint held = queue_written - queue_taken;
        int unsigned bound = queue_fill_bound(TbCfg.ftq_entries - 8);
        samples++;
        if (held < 0)
          fail($sformatf("queue count below zero (%0d) at cycle %0d", held, u_backend.cycle));
        if (held < longint'(bound)) begin
          if (short_samples < 5)
            $display("[tb] stall ending at cycle %0d: %0d micro-ops held, at least %0d expected",
                     u_backend.cycle, held, bound);
          short_samples++;
        end
        if (int'(held) - int'(bound) < lowest_margin) begin
          lowest_margin = int'(held) - int'(bound);
          lowest_held = held;
          lowest_bound = bound;
        end
      end
    end
    u_backend.stall_pct = 0;
    run_to_end();
    if (ready_cycles != 0)
      $display(
          "[tb] queue fill %s: %0.2f micro-ops per cycle and %0.2f per block over %0d ready cycles",
          label, real'(ready_uops) / real'(ready_cycles),
          (ready_blocks == 0) ? 0.0 : real'(ready_uops) / real'(ready_blocks), ready_cycles);
    $display(
        "[tb] queue fill %s: %0d of %0d stalls ended with fewer micro-ops held than expected, lowest %0d held against %0d",
        label, short_samples, samples, lowest_held, lowest_bound);
    if (samples == 0) fail("no stall ended clear of a redirect");
    else if (short_samples != 0)
      fail($sformatf(
           "%0d of %0d stalls ended with fewer micro-ops held than expected, lowest %0d against %0d",
           short_samples,
           samples,
           lowest_held,
           lowest_bound
           ));
  endtask

  // Expected micro-ops of every distinct instruction in the trace, for reading
  // against the disassembly
  task automatic decode_dump();
    bit seen[logic [63:0]];
    for (int unsigned i = 0; i < u_backend.model.trace.size(); i++) begin
      cfe_uop_t q[$];
      string why;
      if (seen.exists(u_backend.model.trace[i].pc)) continue;
      seen[u_backend.model.trace[i].pc] = 1;
      void'(u_backend.model.expand_inst(i, 8'd0, q, why));
      $display("%0h: %08h %s", u_backend.model.trace[i].pc, u_backend.model.trace[i].insn, why);
      foreach (q[k]) $display("    %s", uop_str(q[k]));
    end
  endtask

  // REDIRECT LATENCY BY TARGET
  // L2 reads and walks by back-end cycle, so that a sample on the instruction cache path
  // counts as a hit only when no read of a line that holds the target was in flight
  localparam int unsigned LatencyMinSamples = 200;
  localparam int unsigned LineShift = 6;
  localparam int unsigned ReadMargin = 2;  // cycles of slack around a sample for the line fill

  typedef struct {
    logic [63:0]     line;
    longint unsigned issued;
    longint unsigned done;  // last beat, 0 while in flight
  } line_read_t;

  line_read_t      line_reads[$];
  int unsigned     read_of_id[int unsigned];
  longint unsigned walk_starts[$];
  longint unsigned override_cycles[$];  // P2 overrides and pre-decode redirects, for slow samples
  longint unsigned pd_redirect_cycles[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (read_of_id[id]) line_reads[read_of_id[id]].done = u_backend.cycle;
      read_of_id.delete();
    end else begin
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        read_of_id[int'(axi_req.ar.id)] = line_reads.size();
        line_reads.push_back('{64'(axi_req.ar.addr) >> LineShift, u_backend.cycle, 0});
      end
      if (axi_resp.r_valid && axi_req.r_ready && axi_resp.r.last &&
          read_of_id.exists(int'(axi_resp.r.id))) begin
        line_reads[read_of_id[int'(axi_resp.r.id)]].done = u_backend.cycle;
        read_of_id.delete(int'(axi_resp.r.id));
      end
      if (ptw_req.req_valid && ptw_resp.req_ready) walk_starts.push_back(u_backend.cycle);
      if (events.pred.overrides) override_cycles.push_back(u_backend.cycle);
      if (events.pred.pd_redirect) pd_redirect_cycles.push_back(u_backend.cycle);
    end
  end

  // Lines of sample i's target were resident: no read of them and no walk around the
  // sample. Addresses are compared untranslated, so the program must run in M mode.
  function automatic bit target_resident(int i);
    longint unsigned start = u_backend.lat_detail[i].start;
    longint unsigned early = (start > ReadMargin) ? start - ReadMargin : 0;
    longint unsigned late = u_backend.lat_detail[i].stop + ReadMargin;
    logic [63:0] pc = 64'(u_backend.lat_detail[i].pc);
    int unsigned len = (u_backend.lat_detail[i].len == 0) ? 2 : u_backend.lat_detail[i].len;
    logic [63:0] first = pc >> LineShift;
    logic [63:0] last = (pc + 64'(len) - 1) >> LineShift;
    foreach (line_reads[r]) begin
      if (line_reads[r].line != first && line_reads[r].line != last) continue;
      if (line_reads[r].issued <= late && (line_reads[r].done == 0 || line_reads[r].done >= early))
        return 0;
    end
    foreach (walk_starts[w]) if (walk_starts[w] >= early && walk_starts[w] <= late) return 0;
    return 1;
  endfunction

  function automatic int unsigned events_within(ref longint unsigned cycles[$], input int i);
    int unsigned n = 0;
    foreach (cycles[c])
    if (cycles[c] > u_backend.lat_detail[i].start && cycles[c] <= u_backend.lat_detail[i].stop)
      n++;
    return n;
  endfunction

  function automatic void report_target_latency(int unsigned min_samples);
    string path_name[2] = '{"micro-op cache hit", "instruction cache hit"};
    string kind_name[4] = '{"plain", "microcoded", "patched", "straddler"};
    int limit[2] = '{TargetLatencyUc, TargetLatencyIc};
    int worst[2][4];
    int count[2][4];
    longint total[2][4];
    int slow_shown[2][4];
    int slow[2][4];
    int slow_override[2][4];
    int slow_pd_redirect[2][4];
    int unsigned missed_line = 0;
    int unsigned unclassified = 0;
    int unsigned not_return = 0;
    bit return_only = $test$plusargs("target_return");
    int unsigned kind_differs = 0;
    string only = "";
    string floor_name = "";
    int floor_kind = -1;
    int unsigned shown = 3;
    bit checked[2];
    void'($value$plusargs("target_path=%s", only));
    void'($value$plusargs("slow_shown=%d", shown));
    if (only != "" && only != "uc" && only != "ic") begin
      fail($sformatf("+target_path=%s names no path (uc or ic)", only));
      return;
    end
    checked = '{only != "ic", only != "uc"};

    // Sample floor on one kind only
    if ($value$plusargs("target_kind=%s", floor_name)) begin
      foreach (kind_name[k]) if (kind_name[k] == floor_name) floor_kind = k;
      if (floor_kind < 0) begin
        fail($sformatf("+target_kind=%s names no target kind", floor_name));
        return;
      end
    end

    foreach (count[p, k]) begin
      worst[p][k] = 0;
      slow_shown[p][k] = 0;
      slow[p][k] = 0;
      slow_override[p][k] = 0;
      slow_pd_redirect[p][k] = 0;
      count[p][k] = 0;
      total[p][k] = 0;
    end
    foreach (u_backend.lat_samples[i]) begin
      int source = u_backend.lat_class[i] % 4;
      int kind = u_backend.lat_kind_of[i];
      int latency = u_backend.lat_samples[i];
      int path;
      if (return_only && !u_backend.lat_detail[i].to_return) begin
        not_return++;
        continue;
      end
      if (kind != u_backend.lat_class[i] / 4) kind_differs++;
      if (source == 1) path = 0;
      else if (source == 2 && target_resident(i)) path = 1;
      else begin
        if (source == 2) missed_line++;
        else unclassified++;
        continue;
      end
      count[path][kind]++;
      total[path][kind] += latency;
      if (latency > worst[path][kind]) worst[path][kind] = latency;
      if (latency > limit[path]) begin
        slow[path][kind]++;
        if (events_within(override_cycles, i) != 0) slow_override[path][kind]++;
        if (events_within(pd_redirect_cycles, i) != 0) slow_pd_redirect[path][kind]++;
      end
      if (checked[path] && latency > limit[path] && slow_shown[path][kind] < shown) begin
        slow_shown[path][kind]++;
        $display(
            "[tb] %s target %0h on the %s path: redirect at cycle %0d, %0d cycles, %0d P2 overrides and %0d pre-decode redirects in between",
            kind_name[kind], u_backend.lat_detail[i].pc, path_name[path],
            u_backend.lat_detail[i].start, latency, events_within(override_cycles, i),
            events_within(pd_redirect_cycles, i));
      end
    end

    for (int p = 0; p < 2; p++) begin
      if (!checked[p]) continue;
      for (int k = 0; k < 4; k++) begin
        int needed = (floor_kind < 0 || floor_kind == k) ? min_samples : 0;
        bit enough = count[p][k] >= needed;
        bit fast = worst[p][k] <= limit[p];
        real mean = (count[p][k] == 0) ? 0.0 : real'(total[p][k]) / real'(count[p][k]);
        if (needed == 0 && count[p][k] == 0) continue;
        if (needed == 0)
          $display(
              "TARGET 2 %s: redirect to first micro-op, %s path, %s target: worst %0d, mean %0.1f cycles over %0d (at most %0d) %s",
              label, path_name[p], kind_name[k], worst[p][k], mean, count[p][k], limit[p],
              verdict(fast));
        else
          $display(
              "TARGET 2 %s: redirect to first micro-op, %s path, %s target: worst %0d, mean %0.1f cycles over %0d (at most %0d, at least %0d samples) %s",
              label, path_name[p], kind_name[k], worst[p][k], mean, count[p][k], limit[p],
              needed, verdict(enough && fast));
        if (slow[p][k] != 0)
          $display(
              "[tb] %0d %s targets on the %s path over the limit, %0d with a P2 override and %0d with a pre-decode redirect in between",
              slow[p][k], kind_name[k], path_name[p], slow_override[p][k],
              slow_pd_redirect[p][k]);
        if (!enough)
          fail($sformatf("%0d samples of a %s target on the %s path, expected at least %0d",
                         count[p][k], kind_name[k], path_name[p], needed));
        else if (!fast)
          fail($sformatf("a %s target on the %s path took %0d cycles, at most %0d allowed",
                         kind_name[k], path_name[p], worst[p][k], limit[p]));
      end
    end
    $display("[tb] %0d samples left out because the target line was read from L2, %0d unclassified",
             missed_line, unclassified);
    if (return_only) $display("[tb] %0d samples left out because the target is not a return", not_return);
    if (kind_differs != 0)
      $display("[tb] %0d samples where the delivered micro-op gives another target kind than the model",
               kind_differs);
    if ((!checked[0] || count[0].sum() == 0) && (!checked[1] || count[1].sum() == 0))
      fail("no redirect sample on a checked path");
  endfunction

  // Indirect calls to cold and hot targets of every kind, with +patch_entry patched in
  // place before the calls start. +target_path=uc or ic checks one path only.
  // +min_target_samples sets the samples each kind needs, and at 0 a kind with none
  // is left out. +target_kind puts that floor on the named kind alone.
  task automatic test_latency_targets();
    logic [11:0] entry;
    int unsigned polls;
    int unsigned min_samples = LatencyMinSamples;
    void'($value$plusargs("min_target_samples=%d", min_samples));
    configure_fast();
    start_backend();
    if ($value$plusargs("patch_entry=%h", entry)) begin
      stage_inplace_patch(entry);
      patch_commit_and_wait(polls);
    end
    run_to_end();
    if (!test_failed) report_target_latency(min_samples);
  endtask

  // STREAM ORDER
  // Every instruction that rename takes starts at the pred_target of the one before it,
  // or right after it, or at the target of a redirect in between. Wrong-path micro-ops
  // are checked too, because the back-end model drops them unseen. A fused micro-op
  // carries its second instruction's pc, so its start may lie 2 or 4 bytes further on.
  // The order is not followed from a fault or an exception redirect to the next redirect.
  typedef enum int {
    OrderFree,
    OrderNext,
    OrderQuiet
  } order_e;

  localparam int unsigned OrderShown = 5;

  order_e                    order_state = OrderFree;
  logic            [VaW-1:0] order_pc;  // where the next instruction must start
  logic            [VaW-1:0] order_from;  // the instruction or redirect that set order_pc
  bit                        order_by_taken;  // order_pc is a predicted target
  bit                        order_by_redirect;
  bit                        order_taken;  // the open instruction carried pred_taken
  logic            [VaW-1:0] order_target;
  longint unsigned           order_starts;
  longint unsigned           order_after_taken;
  longint unsigned           order_errors;
  string                     order_first_error;

  function automatic void order_error(string why);
    order_errors++;
    if (order_errors == 1) order_first_error = why;
    if (order_errors <= OrderShown)
      $display("[tb] cycle %0d: stream order: %s", u_backend.cycle, why);
  endfunction

  function automatic void order_take(cfe_uop_t u);
    if (order_state == OrderQuiet) begin
      order_error($sformatf(
                  "micro-op at %0h after the serializing routine at %0h, before a redirect",
                  u.pc,
                  order_from
                  ));
      order_state = OrderFree;
    end
    if (u.first) begin
      if (order_state == OrderNext) begin
        bit fused_ok = u.fused && (u.pc == order_pc + 2 || u.pc == order_pc + 4);
        string from = "the instruction at";
        if (order_by_redirect) from = "the redirect to";
        else if (order_by_taken) from = "the predicted-taken transfer at";
        order_starts++;
        if (order_by_taken) order_after_taken++;
        if (u.pc != order_pc && !fused_ok)
          order_error(
              $sformatf(
              "instruction at %0h where %s %0h leads to %0h", u.pc, from, order_from, order_pc));
      end
      order_taken  = 0;
      order_target = '0;
    end
    if (u.pred_taken) begin
      order_taken  = 1;
      order_target = u.pred_target;
    end
    if (u.fault != FaultNone) order_state = OrderFree;
    else if (u.last && u.serialize) begin
      order_state = OrderQuiet;
      order_from  = u.pc;
    end else if (u.last && order_state == OrderNext) begin
      order_pc = order_taken ? order_target : u.pc + (u.rvc ? VaW'(2) : VaW'(4));
      order_from = u.pc;
      order_by_taken = order_taken;
      order_by_redirect = 0;
    end
  endfunction

  // Inputs are read before the edge updates them, as the fetch unit and the back-end
  // model see them
  always @(posedge clk) begin
    if (!rst_n) begin
      order_state = OrderNext;
      order_pc = BootAddr;
      order_from = BootAddr;
      order_by_taken = 0;
      order_by_redirect = 1;
    end else if (redirect.valid) begin
      if (redirect.kind == RedirException) order_state = OrderFree;
      else begin
        order_state = OrderNext;
        order_pc = redirect.target;
        order_from = redirect.target;
        order_by_taken = 0;
        order_by_redirect = 1;
      end
    end else if (uop_ready) begin
      for (int unsigned lane = 0; lane < DeliverW; lane++) begin
        if (!uop.valid[lane]) break;
        order_take(uop.uop[lane]);
      end
    end
  end

  // FAULT MICRO-OP
  // Nothing follows a fault micro-op that rename took, in its own group or later, until
  // a back-end redirect. Lanes in the redirect's own cycle are dropped and not checked.
  // Fetch faults are checked in every test, and illegal instructions with
  // +check_fault_quiet.
  longint unsigned faults_checked = 0;
  bit check_fault_quiet = 0;
  bit fault_open = 0;
  logic [VaW-1:0] fault_pc;
  logic [FtqIdxW-1:0] fault_ftq;
  longint unsigned fault_cycle;

  initial check_fault_quiet = $test$plusargs("check_fault_quiet");

  always @(posedge clk) begin
    if (!rst_n || redirect.valid) begin
      fault_open = 0;
    end else begin
      for (int unsigned lane = 0; lane < DeliverW; lane++) begin
        if (!uop.valid[lane]) break;
        if (fault_open) begin
          fail($sformatf(
               "cycle %0d: %s after the fault micro-op at %0h (ftq %0d, taken at cycle %0d), before a redirect",
               u_backend.cycle, uop_str(uop.uop[lane]), fault_pc, fault_ftq, fault_cycle));
          fault_open = 0;
          break;
        end
        if (uop_ready && uop.uop[lane].fault != FaultNone &&
            (uop.uop[lane].fault != FaultIllegal || check_fault_quiet)) begin
          fault_open = 1;
          fault_pc = uop.uop[lane].pc;
          fault_ftq = uop.uop[lane].ftq_idx;
          fault_cycle = u_backend.cycle;
          faults_checked++;
        end
      end
    end
  end

  // BLOCK INDICES
  // With +check_blocks, no micro-op that rename takes may belong to a complete block that
  // the FTQ still holds: one that a micro-op of a younger block or a redirect naming it
  // has completed. Held blocks are followed in the order of their first micro-op taken
  // and are freed by the reports on commit_i. A redirect that names a held block drops
  // the younger ones, and the next block is allocated behind it, so the named index stays
  // closed until a micro-op of another index is taken, even when the named block is
  // reported first. A redirect that names no held block changes nothing. The trap-entry
  // routine carries the trapping block's index, so nothing is followed from an exception
  // redirect to the next redirect.
  bit                 check_blocks = 0;
  bit                 expect_boot_flush = 0;
  logic [FtqIdxW-1:0] held_blocks[$];  // oldest first
  bit                 named_closed = 0;
  logic [FtqIdxW-1:0] named_idx;
  longint unsigned    named_cycle;
  bit                 trap_entry = 0;
  longint unsigned    named_redirects = 0;  // redirects that named a held block
  longint unsigned    named_checked = 0;  // micro-ops taken with the named index closed
  longint unsigned    block_errors = 0;

  // First queue write after reset, and whether it fell in the flush cycle of a pre-decode
  // redirect, which is the cycle after the redirect acts
  bit                 boot_written = 0;
  bit                 boot_seq = 0;
  bit                 boot_flush = 0;
  longint unsigned    boot_cycle;
  bit                 pd_before = 0;  // a pre-decode redirect acted in the cycle before
  bit                 boot_pd_seen = 0;
  longint unsigned    boot_pd_cycle;  // first pre-decode redirect after reset

  // The back-end model counts the edge before or after this module reads it, so the
  // count is taken at the falling edge
  longint unsigned    block_cycle = 0;
  always @(negedge clk) block_cycle = u_backend.cycle + 1;

  initial begin
    check_blocks = $test$plusargs("check_blocks");
    expect_boot_flush = $test$plusargs("expect_boot_flush");
  end

  function automatic int held_position(logic [FtqIdxW-1:0] idx);
    foreach (held_blocks[i]) if (held_blocks[i] == idx) return i;
    return -1;
  endfunction

  // The first error ends the run, because the back end's view of the blocks is wrong
  // from then on
  function automatic void block_error(string why);
    block_errors++;
    fail($sformatf("cycle %0d: block index: %s", block_cycle, why));
  endfunction

  function automatic void block_take(cfe_uop_t u);
    int position = held_position(u.ftq_idx);
    if (named_closed && u.ftq_idx == named_idx) begin
      named_checked++;
      block_error($sformatf(
                  "%s taken after the redirect of cycle %0d that named block %0d, under that block's index",
                  uop_str(u), named_cycle, named_idx));
    end else if (position >= 0 && position != held_blocks.size() - 1) begin
      block_error($sformatf("%s taken in block %0d after a micro-op of younger block %0d",
                            uop_str(u), u.ftq_idx, held_blocks[$]));
    end else if (named_closed) begin
      named_checked++;
      named_closed = 0;
    end
    if (position < 0) held_blocks.push_back(u.ftq_idx);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      held_blocks.delete();
      named_closed = 0;
      trap_entry = 0;
      boot_written = 0;
      boot_pd_seen = 0;
      pd_before = 0;
    end else begin
      if (expect_boot_flush && !boot_pd_seen && events.pred.pd_redirect) begin
        boot_pd_seen = 1;
        boot_pd_cycle = block_cycle;
      end
      if (expect_boot_flush && !boot_written &&
          (events.uq.from_uc != 0 || events.uq.from_decode != 0 || events.uq.from_seq != 0)) begin
        boot_written = 1;
        boot_seq = events.uq.from_seq != 0;
        boot_flush = pd_before;
        boot_cycle = block_cycle;
        $display(
            "[tb] first queue write after reset at cycle %0d: sequencer %0d, in a pre-decode flush %0d (first pre-decode redirect at cycle %0d)",
            boot_cycle, boot_seq, boot_flush, boot_pd_seen ? boot_pd_cycle : 0);
      end
      pd_before = events.pred.pd_redirect;

      // Lanes in a redirect's own cycle are not taken. A report in the redirect's own
      // cycle comes after the redirect.
      if (check_blocks) begin
        int position;
        if (redirect.valid) begin
          position = held_position(redirect.ftq_idx);
          trap_entry = redirect.kind == RedirException;
          if (trap_entry) named_closed = 0;
          if (position >= 0) begin
            held_blocks = held_blocks[0:position];
            if (!trap_entry) begin
              named_closed = 1;
              named_idx = redirect.ftq_idx;
              named_cycle = block_cycle;
              named_redirects++;
            end
          end
        end else if (uop_ready && !trap_entry) begin
          for (int unsigned lane = 0; lane < DeliverW; lane++) begin
            if (!uop.valid[lane]) break;
            block_take(uop.uop[lane]);
          end
        end
        if (commit.valid) begin
          position = held_position(commit.ftq_idx);
          if (position >= 0) held_blocks = held_blocks[position+1:$];
        end
      end
    end
  end

  function automatic void report_blocks();
    if (expect_boot_flush) begin
      if (!boot_written || !boot_seq || !boot_flush)
        fail(
            "the first queue write after reset is not a sequencer write in a pre-decode flush cycle");
    end
    if (!check_blocks) return;
    $display(
        "[tb] block indices: %0d redirects named a held block, %0d micro-ops checked after them, %0d errors",
        named_redirects, named_checked, block_errors);
    if (block_errors == 0 && (named_redirects == 0 || named_checked == 0))
      fail("block index: no micro-op taken after a redirect that named a held block");
  endfunction

  // Missed jumps are counted in every test and fail only with +max_missed_jumps
  function automatic void report_stream_order();
    int unsigned bound;
    $display(
        "[tb] stream order: %0d instruction starts checked, %0d after a predicted-taken transfer, %0d out of order",
        order_starts, order_after_taken, order_errors);
    $display(
        "[tb] missed jumps: %0d of %0d correct-path direct jumps and returns delivered without pred_taken",
        u_backend.n_missed_jumps, u_backend.n_jumps_checked);
    if (order_errors != 0) fail($sformatf("stream order: %s", order_first_error));
    else if (order_starts == 0 && u_backend.n_uops != 0)
      fail("stream order: no instruction start checked");
    if ($value$plusargs("max_missed_jumps=%d", bound) && u_backend.n_missed_jumps > bound)
      fail($sformatf(
           "%0d correct-path direct jumps and returns went to the back end without pred_taken, expected at most %0d",
           u_backend.n_missed_jumps,
           bound
           ));
  endfunction

  // RETURN STACK CHECKS
  function automatic void check_return_targets();
    if (!u_backend.exact_returns) return;
    $display(
        "[tb] %0d returns checked against the plain stack: %0d predicted to another target, %0d not predicted",
        u_backend.n_ret_checked, u_backend.n_ret_exact_wrong, u_backend.n_ret_exact_missed);
    if (u_backend.n_ret_checked == u_backend.n_ret_exact_missed)
      fail("no predicted return checked against the plain stack");
    else if (u_backend.n_ret_exact_wrong != 0)
      fail($sformatf(
           "%0d of %0d returns predicted to another target than the plain stack",
           u_backend.n_ret_exact_wrong,
           u_backend.n_ret_checked
           ));
  endfunction

  // REDIRECT BESIDE A RETURN IN P0 TO P2
  // The program returns at a window start behind three windows of straight code. A
  // resume at the end of the window n before the return is sent again d cycles later.
  // The first resume acts in cycle T, P0 runs its target in T+1, and the pipeline takes
  // one block a cycle, so the second meets the return in P(d-1-n). The timing holds only
  // when the pipeline does not stall, so a sample counts for its stage only with no
  // override and no FTQ-full cycle between the two, and with commits held long enough
  // that no training write can take a table port.
  localparam int unsigned StageWarmup = 2000;
  localparam int unsigned StageRounds = 8;
  localparam int unsigned StageQuiet = 16;  // cycles without a commit before the first resume
  localparam int unsigned StageTimeout = 3000;

  longint unsigned stage_edge = 0;
  longint unsigned stage_redirect_edges[$];
  longint unsigned stage_override_edges[$];
  longint unsigned stage_full_edges[$];
  longint unsigned stage_commit_edge = 0;

  // Edges at which the fetch unit samples a redirect or a commit, and at which events_o
  // shows an override or a full FTQ of the cycle before
  always @(posedge clk) begin
    if (rst_n) begin
      stage_edge++;
      if (redirect.valid) stage_redirect_edges.push_back(stage_edge);
      if (events.pred.overrides) stage_override_edges.push_back(stage_edge);
      if (events.pred.ftq_full) stage_full_edges.push_back(stage_edge);
      if (commit.valid) stage_commit_edge = stage_edge;
    end
  end

  function automatic bit stage_seen(ref longint unsigned edges[$], input longint unsigned from,
                                    input longint unsigned to);
    foreach (edges[i]) if (edges[i] >= from && edges[i] <= to) return 1;
    return 0;
  endfunction

  task automatic test_ras_stage();
    int ret_line = -1;
    logic [VaW-1:0] ret_pc;
    int unsigned ret_lines[$];
    int unsigned next_ret = 0;
    int unsigned hits[3] = '{0, 0, 0};
    int unsigned samples = 0;
    int unsigned clean = 0;
    int unsigned marks = 0;
    int unsigned mark_tries = 0;
    int unsigned busy = 0;  // samples with a commit too close to the first resume
    int unsigned stalled = 0;
    int unsigned quiet_min = 1 << 30;

    // Return at a window start right behind a 32-bit instruction
    for (int unsigned i = 1; i < u_backend.model.trace.size(); i++) begin
      trace_entry_t t = u_backend.model.trace[i];
      bit is_ret = u_backend.model.is_ctrl(i) && u_backend.model.br_kind(i) == BrRet;
      bit behind_wide = u_backend.model.trace[i-1].pc == t.pc - 64'd4;
      if (t.pc[4:0] == 5'd0 && is_ret && behind_wide) begin
        ret_line = int'(i);
        break;
      end
    end
    if (ret_line < 0) begin
      fail("program has no return at a window start behind a 32-bit instruction");
      return;
    end
    ret_pc = u_backend.model.trace[ret_line].pc[VaW-1:0];
    for (int unsigned i = 0; i < u_backend.model.trace.size(); i++)
      if (u_backend.model.trace[i].pc[VaW-1:0] == ret_pc) ret_lines.push_back(i);

    configure_fast();
    limit_insts();
    start_backend();
    wait_cycles(StageWarmup);

    for (int unsigned round = 0; round < StageRounds; round++) begin
      for (int unsigned n = 0; n < 3; n++) begin
        for (int unsigned d = 1; d <= n + 5; d++) begin
          longint unsigned armed;
          longint unsigned first;
          longint unsigned second;
          longint unsigned waited = 0;
          longint unsigned last_commit;
          longint unsigned settled;
          int stage = int'(d) - 1 - int'(n);
          bit quiet;
          bit steady;
          if (u_backend.done || u_backend.failed || test_failed) break;

          // Arm once the back end has taken the return, a whole pass before the next site
          while (next_ret < ret_lines.size() && ret_lines[next_ret] < u_backend.ptr) next_ret++;
          if (next_ret >= ret_lines.size()) break;
          while (!u_backend.done && !u_backend.failed && u_backend.ptr <= ret_lines[next_ret])
          @(posedge clk);
          if (u_backend.done || u_backend.failed) break;
          next_ret++;
          u_backend.commit_hold = 1;
          u_backend.force_pc = ret_pc - VaW'(4 + 32 * n);
          u_backend.force_at_pc = 1;
          u_backend.repeat_after = d;
          u_backend.force_next = 2;
          armed = u_backend.repeat_second;

          while (u_backend.repeat_second == armed && !u_backend.failed && !test_failed &&
                 waited < StageTimeout) begin
            @(posedge clk);
            waited++;
          end
          if (u_backend.failed || test_failed) break;
          if (waited >= StageTimeout) begin
            fail($sformatf("no resume at %0h within %0d cycles", u_backend.force_pc, StageTimeout));
            break;
          end
          wait_cycles(8);
          last_commit = stage_commit_edge;
          u_backend.force_at_pc = 0;
          u_backend.commit_hold = 0;

          // The held blocks must be reported before the next hold, or the FTQ fills
          waited = 0;
          while (stage_commit_edge == last_commit && !u_backend.failed && waited < StageTimeout)
          begin
            @(posedge clk);
            waited++;
          end

          // The pair as the fetch unit sampled it
          second = stage_redirect_edges[$];
          first  = 0;
          foreach (stage_redirect_edges[i])
          if (stage_redirect_edges[i] < second) first = stage_redirect_edges[i];
          samples++;
          if (second - first != d) begin
            fail($sformatf("resumes %0d cycles apart, %0d intended", second - first, d));
            break;
          end
          // Only a stall before the return has passed P2 moves it
          quiet = first >= last_commit + StageQuiet;
          if (first - last_commit < quiet_min) quiet_min = int'(first - last_commit);
          settled = (second < first + 3 + n) ? second : first + 3 + n;
          steady = !stage_seen(stage_override_edges, first + 2, settled) &&
              !stage_seen(stage_full_edges, first + 2, settled);
          if (!quiet) busy++;
          else if (!steady) stalled++;
          if (quiet && steady) begin
            clean++;
            if (stage >= 0 && stage <= 2) hits[stage]++;
          end

          // With the return first after the resume, P0 reads the stack before its repair,
          // so the return overrides in P2 and events_o shows it one cycle later
          if (n == 0 && d >= 4 && quiet && steady) begin
            mark_tries++;
            if (stage_seen(stage_override_edges, first + 4, first + 4)) marks++;
          end
          stage_override_edges.delete();
          stage_full_edges.delete();
          stage_redirect_edges.delete();
        end
      end
    end
    u_backend.force_at_pc = 0;
    u_backend.commit_hold = 0;
    $display(
        "[tb] stage sweep %s: %0d resume pairs, %0d left out for a recent commit, %0d for a stall, return met in P0 %0d, P1 %0d, P2 %0d times",
        label, samples, busy, stalled, hits[0], hits[1], hits[2]);
    $display(
        "[tb] stage sweep %s: return override at T+3 in %0d of %0d single-resume samples, at least %0d cycles without a commit",
        label, marks, mark_tries, quiet_min);
    if (!test_failed && (hits[0] == 0 || hits[1] == 0 || hits[2] == 0))
      fail($sformatf(
           "return not met in every stage (P0 %0d, P1 %0d, P2 %0d)", hits[0], hits[1], hits[2]));
    run_to_end();
  endtask

  // LONG PATCHED ROUTINES
  // The whole-register move routine (one word, nr + 1 copies) is patched to jump to the
  // patch RAM, where +long_words single words follow before the end. With +long_copies
  // every added word has nr + 1 copies as well. Rename then stalls in bursts, and the
  // monitor counts fetch-side events that arrive while rename holds part of a routine
  // that the sequencer is still writing. Such a routine was shown before its end.
  localparam logic [11:0] LongEntry = 12'h140;

  longint unsigned long_open_cycles = 0;
  longint unsigned long_open_pd = 0;
  longint unsigned long_open_override = 0;
  longint unsigned long_open_redirect = 0;
  longint unsigned long_routines = 0;
  longint unsigned long_shown = 0;
  int unsigned long_uops_max = 0;
  int unsigned long_uops_seen = 0;
  bit long_early = 0;
  bit long_events = 0;  // +long_events prints every event, not the first eight

  initial long_events = $test$plusargs("long_events");

  always @(posedge clk) begin
    if (!rst_n || !u_backend.routine_open()) begin
      long_early = 0;
    end else begin
      if (!long_early && events.uq.from_seq != 0) long_shown++;
      if (events.uq.from_seq != 0) long_early = 1;
    end
    if (long_early) begin
      long_open_cycles++;
      if (events.pred.pd_redirect) long_open_pd++;
      if (events.pred.overrides) long_open_override++;
      if (redirect.valid) long_open_redirect++;
      if ((events.pred.pd_redirect || events.pred.overrides) &&
          (long_open_pd + long_open_override <= 8 || long_events))
        $display("[tb] cycle %0d: %s in the cycle before (stream %0d), with rename holding part of the routine at %0h",
                 u_backend.cycle, events.pred.pd_redirect ? "pre-decode redirect" : "P2 override",
                 events.uq.stream_mode, u_backend.cur_first.pc);
    end
    if (rst_n && uop_ready && !redirect.valid)
      for (int unsigned lane = 0; lane < DeliverW; lane++)
      if (uop.valid[lane] && uop.uop[lane].from_patch) begin
        long_uops_seen = uop.uop[lane].first ? 1 : long_uops_seen + 1;
        if (uop.uop[lane].last) begin
          long_routines++;
          if (long_uops_seen > long_uops_max) long_uops_max = long_uops_seen;
        end
      end
  end

  task automatic stage_long_routine(int unsigned added, bit copies);
    logic [8:0] p = {7'd0, LongEntry[1:0]};
    logic [63:0] w0 = u_backend.model.rom[LongEntry[10:0]];
    logic [63:0] words[$];
    logic [63:0] w;
    patch_clear_tables();
    words.push_back(word_with_seq(w0, 2'd1, 12'h800 + 12'(p) + 12'd1));
    for (int unsigned k = 1; k <= added; k++) begin
      w = filler_word(k == added ? w0[19:18] : 2'd0, 12'h0);
      if (copies) w[17:16] = 2'd2;
      words.push_back(w);
    end
    patch_ram(int'(p), words);
    patch_write(RegCamBase, {1'b1, 19'b0, LongEntry});
    patch_write(RegCamBase + 12'd4, {7'b0, p, 16'h0000});
  endtask

  task automatic test_long_routine();
    int unsigned added = 60;
    int unsigned polls;
    int unsigned bound;
    int unsigned watchdog = u_backend.watchdog_cycles;
    int unsigned stage_at = 20;
    bit commit_held;
    bit copies = $test$plusargs("long_copies");
    void'($value$plusargs("long_words=%d", added));
    if (added == 0 || added > TbCfg.patch_words - 1) begin
      fail($sformatf("+long_words=%0d does not fit the patch RAM", added));
      return;
    end
    if (u_backend.model.rom[LongEntry[10:0]][19:18] != 2'd2) begin
      fail("the routine at 0x140 is not a single word that ends");
      return;
    end
    configure_random();
    limit_insts();
    start_backend();

    // Rename holds the program while the patch is staged, from the start of main on.
    // It runs again for the commit, because a routine that the queue cannot take in
    // full keeps the commit pending. +long_stage_at stages from that many instructions
    // and commits with rename still held.
    commit_held = $value$plusargs("long_stage_at=%d", stage_at);
    while (u_backend.n_insts < stage_at && !u_backend.failed && u_backend.cycle < max_cycles)
      @(posedge clk);
    u_backend.stall_pct = 100;
    u_backend.watchdog_cycles = 40000;
    stage_long_routine(added, copies);
    if (commit_held) patch_commit_and_wait(polls);
    u_backend.watchdog_cycles = watchdog;
    u_backend.stall_pct = 30;
    apply_stress_args();
    if (!commit_held) patch_commit_and_wait(polls);

    while (!u_backend.done && !u_backend.failed && !test_failed && u_backend.cycle < max_cycles)
    begin
      u_backend.stall_pct = 100;
      wait_cycles(20 + $urandom % 181);
      u_backend.stall_pct = 30;
      apply_stress_args();
      wait_cycles(50 + $urandom % 251);
    end
    run_to_end();
    $display(
        "[tb] long routines: %0d patched routines, the longest %0d micro-ops, %0d shown before their end, %0d cycles with one taken in part and still written, meeting %0d pre-decode redirects, %0d P2 overrides and %0d back-end redirects",
        long_routines, long_uops_max, long_shown, long_open_cycles, long_open_pd,
        long_open_override, long_open_redirect);
    if (!test_failed && long_routines == 0) fail("no patched routine was delivered");
    if ($value$plusargs("min_long_open=%d", bound) && long_open_cycles < bound)
      fail($sformatf("%0d cycles with a routine shown before its end, expected at least %0d",
                     long_open_cycles, bound));
    if ($value$plusargs("min_long_pd=%d", bound) && long_open_pd < bound)
      fail($sformatf("%0d pre-decode redirects met a routine taken in part, expected at least %0d",
                     long_open_pd, bound));
  endtask

  // ROUTINES WITH NO END WORD
  // The move routine's word keeps its copies and jumps to patch word 1, and a loop of
  // numbered words follows whose last word jumps back to word 1, so the routine never
  // ends. The back-end model takes part of each such routine and then abandons it with
  // a resume or an interrupt at the next instruction. Every round stages another loop
  // and writes COMMIT before the show, while the routine is shown or after its last
  // taken micro-op (+endless_commit=before, show, end or mix). With
  // +endless_commit=interrupt the write follows the back end's choice of an
  // interrupt after an ordinary instruction instead, 0 to 3 cycles before its redirect.
  localparam int unsigned EndlessWaitCycles = 20000;

  bit endless_checks = 0;
  bit endless_pending = 0;  // COMMIT written, no swap reported yet
  bit endless_swap_due = 0;
  bit endless_by_redirect = 0;  // the last swap came in a back-end redirect's cycle
  bit endless_redirect_prev = 0;
  bit endless_open_prev = 0;
  longint unsigned endless_cycle = 0;
  longint unsigned endless_written_at = 0;
  longint unsigned endless_swap_at = 0;
  longint unsigned endless_open_cycles = 0;
  longint unsigned endless_open_pd = 0;
  longint unsigned endless_open_override = 0;
  longint unsigned endless_pending_flush = 0;  // of those, with the commit pending
  longint unsigned endless_stall_cycles = 0;  // rename not ready with a routine open

  always @(posedge clk) begin
    if (!rst_n || !endless_checks) begin
      endless_swap_due = 0;
      endless_redirect_prev = 0;
      endless_open_prev = 0;
    end else begin
      endless_cycle++;

      // A redirect met the pending commit in the cycle before
      if (endless_swap_due && !events.seq.commit)
        fail($sformatf(
             "cycle %0d: back-end redirect with the commit pending, no swap in its own cycle",
             u_backend.cycle));
      endless_swap_due = 0;

      if (events.seq.commit) begin
        endless_by_redirect = endless_redirect_prev;
        endless_swap_at = endless_cycle;
        if (!endless_redirect_prev && endless_open_prev)
          fail($sformatf(
               "cycle %0d: swap at a boundary while rename held part of a routine with no end word",
               u_backend.cycle));
        endless_pending = 0;
      end
      if (redirect.valid && endless_pending && endless_cycle >= endless_written_at + 2)
        endless_swap_due = 1;

      if (endless_open_prev) begin
        endless_open_cycles++;
        if (!uop_ready) endless_stall_cycles++;
        if (events.pred.pd_redirect) endless_open_pd++;
        if (events.pred.overrides) endless_open_override++;
        if ((events.pred.pd_redirect || events.pred.overrides) && endless_pending)
          endless_pending_flush++;
      end
      endless_redirect_prev = redirect.valid;
      endless_open_prev = u_backend.endless_open;
    end
  end

  task automatic stage_endless_routine(int unsigned loop_words, logic [11:0] base);
    logic [8:0] p = {7'd0, LongEntry[1:0]};
    logic [63:0] w0 = u_backend.model.rom[LongEntry[10:0]];
    logic [63:0] words[$];
    logic [63:0] w;
    patch_clear_tables();
    words.push_back(word_with_seq(w0, 2'd1, 12'h800 + 12'(p) + 12'd1));
    for (int unsigned k = 1; k < loop_words; k++) begin
      w = filler_word(2'd0, (base + 12'(k)) & 12'h7ff);
      w[13:12] = 2'd1;
      words.push_back(w);
    end

    // The jump back writes t2, so that it differs from the numbered words
    w = filler_word(2'd1, 12'h800 + 12'(p) + 12'd1);
    w[51:43] = {2'd1, 1'b0, 6'd34};
    words.push_back(w);
    patch_ram(int'(p), words);
    patch_write(RegCamBase, {1'b1, 19'b0, LongEntry});
    patch_write(RegCamBase + 12'd4, {7'b0, p, 16'h0000});
  endtask

  // A routine of the sequencer is being written, and rename holds none of it
  function automatic bit endless_hidden();
    if (events.uq.from_seq == 0 || u_backend.endless_open || u_backend.pend.valid ||
        u_backend.routine_open())
      return 0;
    for (int unsigned lane = 0; lane < DeliverW; lane++)
    if (uop.valid[lane] && (uop.uop[lane].from_patch || uop.uop[lane].from_rom)) return 0;
    return 1;
  endfunction

  // COMMIT write at the moment of the variant
  task automatic endless_commit_at(int unsigned variant);
    longint unsigned ends = u_backend.n_endless;
    longint unsigned traps = u_backend.n_traps;
    longint unsigned endless_traps = u_backend.n_endless_traps;
    longint unsigned deadline = u_backend.cycle + EndlessWaitCycles;
    bit met = 0;
    while (!met && !u_backend.done && !u_backend.failed && !test_failed &&
           u_backend.cycle < deadline) begin
      @(posedge clk);
      case (variant)
        0: met = endless_hidden();
        1: met = u_backend.endless_open && !u_backend.pend.valid && u_backend.endless_taken != 0;
        2: met = u_backend.n_endless != ends;
        default: begin
          met = u_backend.n_traps != traps && u_backend.n_endless_traps == endless_traps;
          traps = u_backend.n_traps;
          endless_traps = u_backend.n_endless_traps;
        end
      endcase
    end
    if (!met) return;
    patch_write(RegCommit, 32'h1);
    endless_written_at = endless_cycle;
    endless_pending = 1;
  endtask

  task automatic test_endless_routine();
    int unsigned rounds = 24;
    int unsigned take_max = 240;
    int unsigned trap_pct = 25;
    int unsigned bound;
    int unsigned polls;
    string when = "mix";
    string variant_name[4] = '{
        "before the show", "during the show", "after the last group", "after an interrupt"
    };
    int unsigned commits[4] = '{0, 0, 0, 0};
    int unsigned by_redirect[4] = '{0, 0, 0, 0};
    int unsigned held[4] = '{0, 0, 0, 0};  // routine open at the back end when the write ended
    longint unsigned wait_max[4] = '{0, 0, 0, 0};
    longint unsigned wait_sum[4] = '{0, 0, 0, 0};
    void'($value$plusargs("endless_rounds=%d", rounds));
    void'($value$plusargs("endless_take_max=%d", take_max));
    void'($value$plusargs("endless_trap=%d", trap_pct));
    void'($value$plusargs("endless_commit=%s", when));
    if (when != "before" && when != "show" && when != "end" && when != "mix" &&
        when != "interrupt") begin
      fail($sformatf("+endless_commit=%s is not before, show, end, mix or interrupt", when));
      return;
    end
    if (u_backend.model.rom[LongEntry[10:0]][19:18] != 2'd2) begin
      fail("the routine at 0x140 is not a single word that ends");
      return;
    end
    configure_random();
    limit_insts();
    u_backend.endless_take_min = 1;
    u_backend.endless_take_max = take_max;
    u_backend.endless_trap_pct = trap_pct;
    start_backend();
    endless_checks = 1;

    // First image with rename held, as in the long routine test
    while (u_backend.n_insts < 20 && !u_backend.failed && u_backend.cycle < max_cycles)
      @(posedge clk);
    u_backend.stall_pct = 100;
    u_backend.watchdog_cycles = 40000;
    stage_endless_routine(2 + $urandom % 89, 12'h000);
    u_backend.watchdog_cycles = 4000;
    u_backend.stall_pct = 30;
    apply_stress_args();
    patch_commit_and_wait(polls);

    for (int unsigned r = 1; r <= rounds; r++) begin
      int unsigned variant;
      bit open_at_write;
      logic [7:0] gen_before = u_backend.model.gen;
      logic [31:0] status;
      longint unsigned written;
      if (u_backend.done || u_backend.failed || test_failed) break;
      case (when)
        "before": variant = 0;
        "show": variant = 1;
        "end": variant = 2;
        "interrupt": variant = 3;
        default: variant = r % 3;
      endcase
      stage_endless_routine(2 + $urandom % 89, 12'(64 * r));
      endless_commit_at(variant);
      if (u_backend.done || u_backend.failed || test_failed) break;
      if (!endless_pending) begin
        fail($sformatf("no moment %s within %0d cycles", variant_name[variant],
                       EndlessWaitCycles));
        break;
      end
      written = u_backend.cycle;
      open_at_write = u_backend.endless_open && !u_backend.pend.valid;
      commits[variant]++;
      if (open_at_write) held[variant]++;

      // While rename still holds the routine the commit must stay pending
      patch_read(RegStatus, status);
      if (open_at_write && u_backend.endless_open && !u_backend.pend.valid && !status[0])
        fail($sformatf("STATUS.PENDING clear while rename holds part of a routine with no end word (generation %0d)",
                       status[15:8]));

      polls = 0;
      while (status[0] && polls < 4000 && !u_backend.failed && !u_backend.done) begin
        patch_read(RegStatus, status);
        polls++;
      end
      if (u_backend.failed || u_backend.done) break;
      if (status[0]) begin
        fail($sformatf("commit %s still pending after %0d polls", variant_name[variant], polls));
        break;
      end
      wait_cycles(2);
      if (u_backend.model.gen != gen_before + 8'd1)
        fail($sformatf("no swap event for the commit %s", variant_name[variant]));
      if (open_at_write && !endless_by_redirect)
        fail($sformatf("commit written while rename held a routine with no end word swapped without a redirect (round %0d)",
                       r));
      if (endless_by_redirect) begin
        by_redirect[variant]++;
        check_first_gen("swapping");
      end
      begin
        longint unsigned waited = u_backend.last_swap_cycle - written;
        wait_sum[variant] += waited;
        if (waited > wait_max[variant]) wait_max[variant] = waited;
      end
      wait_cycles(20 + $urandom % 200);
    end
    run_to_end();
    endless_checks = 0;

    for (int unsigned v = 0; v < 4; v++)
    if (commits[v] != 0)
      $display("[tb] commit %s: %0d commits, %0d with the routine open at rename, %0d swapped in a redirect's cycle, pending for at most %0d cycles (mean %0d)",
               variant_name[v], commits[v], held[v], by_redirect[v], wait_max[v],
               wait_sum[v] / commits[v]);
    $display(
        "[tb] routines with no end word: %0d abandoned (%0d by an interrupt), at most %0d micro-ops taken, %0d cycles open with %0d stall cycles, meeting %0d pre-decode redirects and %0d P2 overrides (%0d with the commit pending)",
        u_backend.n_endless, u_backend.n_endless_traps, u_backend.endless_taken_max,
        endless_open_cycles, endless_stall_cycles, endless_open_pd, endless_open_override,
        endless_pending_flush);
    if (test_failed || u_backend.failed) return;
    if (u_backend.n_endless == 0) fail("no routine with no end word was delivered");
    else if (u_backend.endless_taken_max <= 60 && take_max > 60)
      fail("no routine with no end word was taken past 60 micro-ops");
    if ($value$plusargs("min_endless_commits=%d", bound))
      for (int unsigned v = 0; v < 4; v++)
      if ((when == "mix" ? v < 3 : v == variant_index(when)) && commits[v] < bound)
        fail($sformatf("%0d commits %s, expected at least %0d", commits[v], variant_name[v],
                       bound));
    if ($value$plusargs("min_endless_held=%d", bound) && held[1] < bound)
      fail($sformatf("%0d commits met a routine open at rename, expected at least %0d", held[1],
                     bound));
    if ($value$plusargs("min_endless_flush=%d", bound) &&
        endless_open_pd + endless_open_override < bound)
      fail($sformatf("%0d fetch-side flushes met a routine with no end word, expected at least %0d",
                     endless_open_pd + endless_open_override, bound));
    if ($value$plusargs("min_endless_stalls=%d", bound) && endless_stall_cycles < bound)
      fail($sformatf("%0d stall cycles with a routine with no end word open, expected at least %0d",
                     endless_stall_cycles, bound));
  endtask

  function automatic int unsigned variant_index(string when);
    case (when)
      "before": return 0;
      "show": return 1;
      "end": return 2;
      default: return 3;
    endcase
  endfunction

  // PORT SHAPE CHECKS
  // With +probe_ready, uop_ready_i is flipped for 2 time units in the second half of
  // every cycle and then restored. No output may follow it before the next edge, and
  // the flops never see the flipped value.
  bit probe_ready = 0;
  longint unsigned probe_checks = 0;
  longint unsigned probe_errors = 0;
  longint unsigned crack_splits = 0;  // two-micro-op instructions split across groups

  initial probe_ready = $test$plusargs("probe_ready");

  function automatic bit same_group(cfe_uop_group_t a, cfe_uop_group_t b);
    if (a.valid != b.valid) return 0;
    for (int unsigned lane = 0; lane < DeliverW; lane++)
    if (a.valid[lane] && a.uop[lane] != b.uop[lane]) return 0;
    return 1;
  endfunction

  always @(negedge clk) begin
    if (probe_ready && rst_n) begin
      automatic cfe_uop_group_t uop_before = uop;
      automatic cfe_axi_req_t axi_before = axi_req;
      automatic cfe_ptw_req_t ptw_before = ptw_req;
      automatic cfe_apb_resp_t apb_before = apb_resp;
      automatic cfe_events_t events_before = events;
      #1 ready_flip = 1'b1;
      #1;
      probe_checks++;
      if (!same_group(uop, uop_before) || axi_req != axi_before || ptw_req != ptw_before ||
          apb_resp != apb_before || events != events_before) begin
        probe_errors++;
        if (probe_errors <= 3)
          $display("[tb] an output follows uop_ready_i within cycle %0d (uop %0d, axi %0d, ptw %0d, apb %0d, events %0d)",
                   u_backend.cycle, !same_group(uop, uop_before), axi_req != axi_before,
                   ptw_req != ptw_before, apb_resp != apb_before, events != events_before);
      end
      ready_flip = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && uop_ready && !redirect.valid && uop.valid[0]) begin
      int unsigned last_lane = 0;
      for (int unsigned lane = 0; lane < DeliverW; lane++) if (uop.valid[lane]) last_lane = lane;
      if (!uop.uop[last_lane].last && !uop.uop[last_lane].from_rom &&
          !uop.uop[last_lane].from_patch)
        crack_splits++;
    end
  end

  function automatic void report_port_shape();
    int unsigned bound;
    $display("[tb] port shape: %0d cracked instructions split across groups, %0d ready probes, %0d outputs that followed",
             crack_splits, probe_checks, probe_errors);
    if (probe_ready && probe_errors != 0)
      fail($sformatf("%0d cycles in which an output followed uop_ready_i", probe_errors));
    if (probe_ready && probe_checks == 0) fail("no ready probe ran");
    if ($value$plusargs("min_crack_splits=%d", bound) && crack_splits < bound)
      fail($sformatf("%0d cracked instructions split across groups, expected at least %0d",
                     crack_splits, bound));
  endfunction

  // HISTORY REPAIR AT A LOOP HEAD
  // Resumes after the first instruction of the hottest loop, which is not a branch, so
  // the repaired history must equal the history of the loop head and the pattern
  // branches behind it must stay predicted as without the resumes.
  task automatic test_repair_resume();
    int count[logic [VaW-1:0]];
    logic [VaW-1:0] head = '0;
    int best_n = 0;
    int unsigned resumes = 0;
    int unsigned bound = 500;
    void'($value$plusargs("min_resumes=%d", bound));
    for (int unsigned i = 0; i < u_backend.model.trace.size(); i++) begin
      logic [VaW-1:0] pc = u_backend.model.trace[i].pc[VaW-1:0];
      logic [VaW-1:0] next = u_backend.model.trace[i].next[VaW-1:0];
      if (u_backend.model.trace[i].len == 0 || !u_backend.model.is_ctrl(i)) continue;
      if (u_backend.model.br_kind(i) != BrCond || next >= pc) continue;
      if (!count.exists(next)) count[next] = 0;
      count[next]++;
    end
    foreach (count[pc])
    if (count[pc] > best_n) begin
      head   = pc;
      best_n = count[pc];
    end
    configure_fast();
    limit_insts();
    start_backend();
    if (best_n == 0) begin
      fail("program has no loop");
      return;
    end
    $display("[tb] resumes after the loop head at %0h", head);
    while (!u_backend.done && !u_backend.failed && !test_failed && u_backend.cycle < max_cycles)
    begin
      wait_cycles(20 + $urandom % 40);
      u_backend.force_pc = head;
      u_backend.force_at_pc = 1;
      u_backend.force_next = 2;
      while (u_backend.force_next != 0 && !u_backend.done && !u_backend.failed &&
             u_backend.cycle < max_cycles)
      @(posedge clk);
      if (u_backend.force_next == 0) resumes++;
    end
    u_backend.force_at_pc = 0;
    u_backend.force_next  = 0;
    run_to_end();
    $display("[tb] %0d resumes after the loop head", resumes);
    if (resumes < bound)
      fail($sformatf("%0d resumes after the loop head, expected at least %0d", resumes, bound));
  endtask

  // REPEATED REPORT AFTER INDEX REUSE
  // A resume names the instruction ahead of a slow line, its block is reported in the
  // same cycle and again while delivery waits for the line. By then the predictor has
  // allocated a full queue behind the resume, and the repeat names a freed block.
  bit again_full_seen = 0;
  always @(posedge clk)
    if (rst_n && u_backend.again_left != 0 && events.pred.ftq_full) again_full_seen = 1;

  task automatic test_report_again();
    int unsigned slow = 600;
    int unsigned again = 120;
    int unsigned run_start = 0;
    int unsigned run_length = 0;
    int unsigned at = 0;
    logic [VaW-1:0] line;
    void'($value$plusargs("slow_lat=%d", slow));
    void'($value$plusargs("report_again=%d", again));
    for (int unsigned i = 0, start = 0; i < u_backend.model.trace.size(); i++) begin
      if (u_backend.model.is_ctrl(i)) start = i + 1;
      else if (i + 1 - start > run_length) begin
        run_start  = start;
        run_length = i + 1 - start;
      end
    end
    for (int unsigned i = run_start + run_length / 2; i < run_start + run_length; i++)
    if (u_backend.model.trace[i].pc[5:0] == 0) begin
      at = i;
      break;
    end
    configure_fast();
    start_backend();
    if (at == 0) begin
      fail("program has no line start in straight code");
      return;
    end
    line = u_backend.model.trace[at].pc[VaW-1:0];
    u_l2.add_slow_line(64'(line), slow);
    u_backend.watchdog_cycles = 4000 + slow;
    u_backend.force_pc = u_backend.model.trace[at-1].pc[VaW-1:0];
    u_backend.force_at_pc = 1;
    u_backend.force_next = 2;
    u_backend.report_again_after = again;
    $display(
        "[tb] resume after %0h to the line at %0h (%0d cycles), block reported again %0d cycles later",
        u_backend.force_pc, line, slow, again);
    run_to_end();
    u_backend.force_at_pc = 0;
    $display("[tb] %0d repeated reports, %0d not sent because a micro-op was taken first",
             u_backend.n_reports_again, u_backend.n_again_skipped);
    $display(
        "[tb] block %0d reported at cycle %0d and again at cycle %0d, FTQ full in between: %0d",
        u_backend.again_idx, u_backend.last_redirect_cycle, u_backend.again_cycle, again_full_seen);
    if (u_backend.n_reports_again == 0)
      fail("no block was reported again with nothing taken since its redirect");
  endtask

  // FTQ CAPACITY
  // With no commit, fetch must deliver exactly as many blocks as the FTQ holds and then
  // stop. With +capacity_redirect a mispredict or resume then names the youngest
  // delivered instruction and commits resume, so fetch goes on at its successor.
  localparam int unsigned CapacityQuiet = 2000;

  task automatic test_ftq_capacity();
    string kind = "none";
    string short_of = "";
    bit seen[logic [FtqIdxW-1:0]];
    longint unsigned blocks = 0;
    int unsigned full_cycles = 0;
    void'($value$plusargs("capacity_redirect=%s", kind));
    configure_fast();
    u_backend.commit_hold = 1;
    u_backend.watchdog_cycles = 32'hffff_ffff;
    start_backend();

    while (!u_backend.failed && !test_failed && u_backend.cycle < max_cycles &&
           u_backend.cycle - u_backend.last_progress < CapacityQuiet) begin
      @(posedge clk);
      if (events.pred.ftq_full) full_cycles++;
      if (u_backend.n_blocks != blocks) begin
        blocks = u_backend.n_blocks;
        if (seen.exists(u_backend.cur_blk))
          fail($sformatf("block index %0d delivered twice with no commit", u_backend.cur_blk));
        seen[u_backend.cur_blk] = 1;
      end
    end
    $display(
        "[tb] commits held: %0d blocks delivered (%0d indices), the last micro-op at cycle %0d, events_o.pred.ftq_full in %0d cycles and %0d at the end",
        u_backend.n_blocks, seen.num(), u_backend.last_progress, full_cycles,
        events.pred.ftq_full);
    // The redirect and the rest of the trace still run after a short count
    if (u_backend.n_blocks != TbCfg.ftq_entries || seen.num() != TbCfg.ftq_entries)
      short_of = $sformatf("%0d blocks (%0d indices) delivered with no commit, the FTQ holds %0d",
                           u_backend.n_blocks, seen.num(), TbCfg.ftq_entries);
    if (short_of != "") $display("[tb] %s", short_of);
    if (u_backend.failed || test_failed || kind == "none") begin
      u_backend.commit_hold = 0;
      u_backend.watchdog_cycles = 4000;
      u_backend.last_progress = u_backend.cycle;
      run_to_end();
      if (short_of != "") fail(short_of);
      return;
    end

    if (kind == "mispredict") u_backend.redirect_after_last(RedirMispredict, "capacity mispredict");
    else if (kind == "resume") u_backend.redirect_after_last(RedirResume, "capacity resume");
    else begin
      fail($sformatf("unknown +capacity_redirect=%s", kind));
      return;
    end
    $display("[tb] %s at cycle %0d on block %0d slot %0d, restart at %0h", kind, u_backend.cycle,
             u_backend.pend.redir.ftq_idx, u_backend.pend.redir.slot, u_backend.pend.redir.target);
    wait_cycles(100);
    u_backend.commit_hold = 0;
    u_backend.watchdog_cycles = 4000;
    u_backend.last_progress = u_backend.cycle;
    run_to_end();
    if (short_of != "") fail(short_of);
  endtask

  // REPAIR ON RESUMES AT BRANCHES
  // After a warm-up and a phase with no redirect, two phases of equal length place a
  // redirect on a correctly predicted conditional branch every 20 to 60 cycles, with its
  // own outcome and target. The first phase sends mispredicts. The second sends resumes,
  // or mispredicts again with +second_kind=mispredict. A resume repairs as a mispredict
  // does and both keep the path, so the second phase may miss no more often than the
  // first, within three standard deviations of a Poisson count at the first one's rate.
  task automatic repair_phase(int unsigned code, int unsigned cycles,
                              output longint unsigned redirects,
                              output longint unsigned mispredicts,
                              output longint unsigned insts);
    longint unsigned stop = u_backend.cycle + cycles;
    longint unsigned m0 = u_backend.n_mispredicts;
    longint unsigned i0 = u_backend.n_insts;
    redirects = 0;
    while (!u_backend.done && !u_backend.failed && !test_failed && u_backend.cycle < stop) begin
      wait_cycles(20 + $urandom % 40);
      if (code == 0) continue;
      u_backend.force_next = code;
      while (u_backend.force_next != 0 && !u_backend.done && !u_backend.failed &&
             u_backend.cycle < max_cycles)
      @(posedge clk);
      if (u_backend.force_next == 0) redirects++;
    end
    u_backend.force_next = 0;
    mispredicts = u_backend.n_mispredicts - m0;
    insts = u_backend.n_insts - i0;
  endtask

  task automatic test_repair_kinds();
    string second = "resume";
    int unsigned warmup = 20000;
    int unsigned phase = 4000;
    int unsigned code;
    longint unsigned quiet_redirects;
    longint unsigned quiet_mispredicts;
    longint unsigned quiet_insts;
    longint unsigned redirects[2];
    longint unsigned mispredicts[2];
    longint unsigned insts[2];
    real rate[2];
    real expect_count;
    real bound;
    void'($value$plusargs("second_kind=%s", second));
    void'($value$plusargs("repair_warmup=%d", warmup));
    void'($value$plusargs("repair_phase=%d", phase));
    code = (second == "mispredict") ? 4 : 6;
    configure_fast();
    start_backend();
    while (u_backend.n_insts < warmup && !u_backend.done && !u_backend.failed &&
           u_backend.cycle < max_cycles)
    @(posedge clk);
    repair_phase(0, phase, quiet_redirects, quiet_mispredicts, quiet_insts);
    repair_phase(4, phase, redirects[0], mispredicts[0], insts[0]);
    repair_phase(code, phase, redirects[1], mispredicts[1], insts[1]);
    for (int k = 0; k < 2; k++)
      rate[k] = (insts[k] == 0) ? 0.0 : 1000.0 * real'(mispredicts[k]) / real'(insts[k]);
    $display("[tb] phase with no redirect: %0d mispredicts in %0d instructions (%0.2f per 1000)",
             quiet_mispredicts, quiet_insts,
             (quiet_insts == 0) ? 0.0 : 1000.0 * real'(quiet_mispredicts) / real'(quiet_insts));
    $display(
        "[tb] mispredict phase: %0d redirects, %0d mispredicts in %0d instructions (%0.2f per 1000)",
        redirects[0], mispredicts[0], insts[0], rate[0]);
    $display("[tb] %s phase: %0d redirects, %0d mispredicts in %0d instructions (%0.2f per 1000)",
             second, redirects[1], mispredicts[1], insts[1], rate[1]);
    run_to_end();
    if (redirects[0] < 50 || redirects[1] < 50 || insts[0] == 0 || insts[1] == 0) begin
      fail($sformatf("phases of %0d and %0d redirects, expected at least 50 each", redirects[0],
                     redirects[1]));
      return;
    end
    expect_count = rate[0] * real'(insts[1]) / 1000.0;
    bound = expect_count + 3.0 * $sqrt((expect_count > 1.0) ? expect_count : 1.0);
    $display(
        "[tb] %s phase: at most %0.1f mispredicts (%0.2f per 1000) at the mispredict phase's rate",
        second, bound, 1000.0 * bound / real'(insts[1]));
    if (real'(mispredicts[1]) > bound)
      fail($sformatf(
           "%0d mispredicts (%0.2f per 1000 instructions) under %s redirects on branches, at most %0.1f (%0.2f per 1000 under mispredicts)",
           mispredicts[1], rate[1], second, bound, rate[0]));
  endtask

  // LAST PATCH TABLE ENTRIES
  // The hot routine is patched in place through CAM entry 31 alone, then the hot plain
  // instruction is diverted through encoding entry 7 alone. Each phase must deliver
  // patched micro-ops, which only that entry can cause.
  task automatic test_last_entries();
    localparam int unsigned CamLast = 31;
    localparam int unsigned EncLast = EncMatchN - 1;
    int entry = hot_routine();
    logic [31:0] inst = hot_instruction();
    logic [8:0] slot;
    logic [63:0] words[$];
    longint unsigned patched;
    int unsigned polls;
    configure_random();
    start_backend();
    limit_insts();
    if (entry < 0 || inst == 0) begin
      fail("program has no microcoded or no plain 32-bit instruction to patch");
      return;
    end
    $display("[tb] routine 0x%03h through CAM entry %0d, %08h through encoding entry %0d", entry,
             CamLast, inst, EncLast);
    wait_cycles(2000);

    // CAM entry 31
    slot = {7'd16, 2'(entry)};
    patch_clear_tables();
    words.push_back(u_backend.model.rom[entry[10:0]]);
    patch_ram(int'(slot), words);
    patch_write(RegCamBase + 12'(8 * CamLast), {1'b1, 19'b0, 12'(entry)});
    patch_write(RegCamBase + 12'(8 * CamLast + 4), {7'b0, slot, 16'h0000});
    patched = u_backend.n_patched_uops;
    patch_commit_and_wait(polls);
    wait_cycles(3000);
    if (!test_failed && !u_backend.failed && u_backend.n_patched_uops == patched)
      fail($sformatf("no patched micro-op through CAM entry %0d", CamLast));

    // Encoding entry 7
    words.delete();
    words.push_back(filler_word(2'd2, 12'h0));
    patch_clear_tables();
    patch_ram(64, words);
    patch_write(RegEncBase + 12'(16 * EncLast), inst);
    patch_write(RegEncBase + 12'(16 * EncLast + 4), 32'hffff_ffff);
    patch_write(RegEncBase + 12'(16 * EncLast + 8), {1'b1, 19'b0, 12'h840});
    patched = u_backend.n_patched_uops;
    patch_commit_and_wait(polls);
    run_to_end();
    if (!test_failed && u_backend.n_patched_uops == patched)
      fail($sformatf("%08h never ran from the patch RAM through encoding entry %0d", inst, EncLast
           ));
  endtask

  // MAIN
  initial begin
    int loaded;
    rst_n = 1'b0;
    test_failed = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("prog=%s", prog_path)) prog_path = "";
    if (!$value$plusargs("trace=%s", trace_path)) begin
      trace_path = prog_path;
      if (trace_path.len() > 4 && trace_path.substr(
              trace_path.len() - 4, trace_path.len() - 1
          ) == ".hex")
        trace_path = {trace_path.substr(0, trace_path.len() - 5), ".trace"};
    end
    if (!$value$plusargs("rom=%s", rom_path)) rom_path = "build/ucode/rom.hex";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    void'($urandom(seed));

    loaded = mem_load_hex(prog_path);
    if (u_backend.model.load_trace(trace_path) <= 0)
      fail($sformatf("cannot read trace %s", trace_path));
    u_backend.model.load_rom(rom_path);
    if (!u_backend.model.rom_loaded) fail($sformatf("cannot read microcode image %s", rom_path));
    if (!test_failed && u_backend.model.trace[0].pc[VaW-1:0] != BootAddr)
      fail("trace does not start at the boot address");
    label = test_name;
    for (int i = prog_path.len() - 1; i >= 0; i--) begin
      if (prog_path[i] == "/") begin
        label = {test_name, " ", prog_path.substr(i + 1, prog_path.len() - 5)};
        break;
      end
    end
    $display("[tb] test %s, program %s (%0d bytes, %0d trace lines), seed %0d", test_name,
             prog_path, loaded, u_backend.model.trace.size(), seed);

    if (!test_failed) begin
      wait_cycles(5);
      @(negedge clk);
      rst_n = 1'b1;
      case (test_name)
        "smoke": begin
          configure_fast();
          limit_insts();
          start_backend();
          run_to_end();
        end
        "random": begin
          configure_random();
          limit_insts();
          start_backend();
          run_to_end();
        end
        "redirects": begin
          configure_random();
          u_backend.inject_interrupt_pm = 4;
          u_backend.inject_fencei_pm = 2;
          u_backend.inject_sfence_pm = 2;
          u_backend.inject_resume_pm = 6;
          limit_insts();
          start_backend();
          run_to_end();
        end
        "reset": test_reset_mid();
        "reset_l2": test_reset_l2();
        "patch_mid": test_patch_mid(0);
        "patch_jump": test_patch_mid(1);
        "enc_match": test_enc_match();
        "rate": begin
          configure_fast();
          start_backend();
          measure_rate();
          if (u_backend.failed) fail(u_backend.fail_reason);
        end
        "latency": begin
          configure_fast();
          u_backend.inject_resume_pm = 20;
          start_backend();
          if ($test$plusargs("patched")) begin
            int entry;
            int unsigned polls;
            entry = hot_routine();
            if (entry < 0) fail("program has no microcoded instruction to patch");
            else begin
              wait_cycles(500);
              stage_inplace_patch(12'(entry));
              patch_commit_and_wait(polls);
            end
          end
          run_to_end();
          report_latency();
        end
        "patch_cost": test_patch_cost();
        "patch_latency": test_patch_latency();
        "latency_targets": test_latency_targets();
        "smc_slow": test_smc_slow();
        "routine_rate": test_routine_rate();
        "patch_sweep": test_patch_sweep();
        "patch_drop": test_patch_drop();
        "sfence": test_sfence();
        "commit_redirect": test_commit_redirect();
        "apb_errors": test_apb_errors();
        "patch_mask": test_patch_mask();
        "reset_patch": test_reset_patch();
        "ftq_hold": test_ftq_hold();
        "drop_sweep": test_drop_sweep();
        "stall_bursts": test_stall_bursts();
        "queue_fill": test_queue_fill();
        "ras_stage": test_ras_stage();
        "long_routine": test_long_routine();
        "endless_routine": test_endless_routine();
        "last_entries": test_last_entries();
        "repair_resume": test_repair_resume();
        "report_again": test_report_again();
        "ftq_capacity": test_ftq_capacity();
        "repair_kinds": test_repair_kinds();
        "decode_dump": decode_dump();
        default: fail($sformatf("unknown test %s", test_name));
      endcase
    end

    // Prediction checks of the directed tests
    begin
      int unsigned bound;
      automatic int unsigned stack_wrong = u_backend.model.ret_stack_wrong(u_backend.ptr);
      if ($value$plusargs("min_overrides=%d", bound) && ev_overrides < bound)
        fail($sformatf("%0d P2 overrides, expected at least %0d", ev_overrides, bound));
      if ($value$plusargs("max_ret_mispredicts=%d", bound) && u_backend.n_ret_mispredicts > bound)
        fail($sformatf(
             "%0d returns predicted to a wrong target, expected at most %0d",
             u_backend.n_ret_mispredicts,
             bound
             ));
      if ($value$plusargs(
              "max_ret_excess=%d", bound
          ) && u_backend.n_ret_mispredicts > stack_wrong + bound)
        fail($sformatf(
             "%0d returns predicted to a wrong target, a 32-entry stack on the correct path gets %0d wrong",
             u_backend.n_ret_mispredicts,
             stack_wrong
             ));
      check_return_targets();
      if ($value$plusargs("max_mispredicts=%d", bound) &&
          u_backend.n_mispredicts - mispredicts_before > bound)
        fail($sformatf("%0d mispredicts after %0d instructions, expected at most %0d",
                       u_backend.n_mispredicts - mispredicts_before, mispredict_from, bound));
      if ($value$plusargs("max_ind_mispredicts=%d", bound) && u_backend.n_ind_mispredicts > bound)
        fail($sformatf(
             "%0d indirect jumps predicted to a wrong target, expected at most %0d",
             u_backend.n_ind_mispredicts,
             bound
             ));
      if ($value$plusargs("min_pd_redirects=%d", bound) && ev_pd_redirects < bound)
        fail($sformatf("%0d pre-decode redirects, expected at least %0d", ev_pd_redirects, bound));
      if ($value$plusargs("min_cut_returns=%d", bound) && ev_cut_returns < bound)
        fail($sformatf("%0d missed returns cut from a block, expected at least %0d", ev_cut_returns,
                       bound));
      if ($test$plusargs("expect_bus_error") && u_l2.error_count == 0)
        fail("no read got an error response");
      if (u_backend.satp_detour) begin
        $display("[tb] %0d satp writes serialized with csr_i in M mode and bare, %0d walk requests checked",
                 u_backend.n_satp_detours, walk_state_checked);
        if (u_backend.n_satp_detours == 0) fail("no satp write in S or U mode was delivered");
      end
      if ($value$plusargs("max_walks=%d", bound) && walks_accepted > bound)
        fail($sformatf("%0d walk requests, expected at most %0d", walks_accepted, bound));
      if (u_backend.wrong_path_pct != 0) begin
        $display("[tb] %0d resumes on wrong-path branches ahead of the pending redirect",
                 u_backend.n_wrong_path_redirects);
        if (u_backend.n_wrong_path_redirects == 0)
          fail("no wrong-path branch got a redirect ahead of the pending one");
      end
      $display(
          "[tb] %0d P2 overrides, %0d pre-decode redirects, %0d returns to a wrong target (%0d for a 32-entry stack), %0d returns not predicted, %0d indirect mispredicts, %0d error beats",
          ev_overrides, ev_pd_redirects, u_backend.n_ret_mispredicts, stack_wrong,
          u_backend.n_ret_unpredicted, u_backend.n_ind_mispredicts, u_l2.error_count);
      $display("[tb] %0d missed returns cut from a block and fetched again", ev_cut_returns);
      if (u_backend.force_mispredict_hi != 0) begin
        $display("[tb] %0d mispredicts forced on branches predicted right in %0h to %0h",
                 u_backend.n_forced_mispredicts, u_backend.force_mispredict_lo,
                 u_backend.force_mispredict_hi);
        if (u_backend.n_forced_mispredicts == 0)
          fail("no branch in the forced mispredict range was predicted right");
      end
    end

    $display(
        "[tb] queue: at most %0d micro-ops written and not taken, %0d cycles with %0d or more (%0d with a sequencer write)",
        queue_peak, queue_full_cycles, QueueNearFull, queue_full_seq_cycles);
    if (check_ports)
      $display("[tb] port checks: %0d AR requests, %0d walk requests, %0d reset cycles",
               ar_checked, walks_checked, reset_cycles_checked);
    if (event_errors != 0)
      fail($sformatf("%0d cycles with events_o.uops_out unlike the micro-ops taken before",
                     event_errors));
    report_port_shape();
    report_stream_order();
    report_blocks();
    begin
      int unsigned bound;
      $display("[tb] fault micro-ops: %0d taken, each checked for lanes after it", faults_checked);
      if ($value$plusargs("min_faults=%d", bound) && faults_checked < bound)
        fail($sformatf("%0d fault micro-ops taken, expected at least %0d", faults_checked, bound));
    end
    begin
      string why;
      why = u_feature.check();
      if (why != "") fail(why);
      why = u_first_block.check();
      if (why != "") fail(why);
    end

    // The back-end model's reason names the first wrong micro-op, so it wins
    if (u_backend.failed) begin
      test_failed = 1;
      test_reason = u_backend.fail_reason;
    end
    $display(
        "[tb] %0d cycles, %0d micro-ops, %0d instructions (%0d fused pairs, %0d microcoded), %0d dropped, %0d mispredicts, %0d redirects, %0d traps",
        u_backend.cycle, u_backend.n_uops, u_backend.n_insts, u_backend.n_fused, u_backend.n_ucode,
        u_backend.n_dropped, u_backend.n_mispredicts, u_backend.n_redirects, u_backend.n_traps);
    if (test_failed) begin
      $display("FAIL %s: %s", test_name, test_reason);
      $fatal(1, "test failed");
    end
    $display("PASS %s", test_name);
    $finish(0);
  end

endmodule
