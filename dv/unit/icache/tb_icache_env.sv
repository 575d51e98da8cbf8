// Test environment of one instruction cache configuration: requester, AXI4 memory and page walker.
module tb_icache_env
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg  = CfeDefaultCfg,
    parameter string    Name = "default"
) (
    output bit          done_o,
    output int unsigned errors_o,
    output int unsigned windows_o
);
  localparam int unsigned RandomCycles = 200000;
  localparam int unsigned ResetCycle = 100000;
  localparam int unsigned HangLimit = 1500;
  localparam int unsigned StreamWindows = 32;
  localparam int unsigned Ids = Cfg.mshr_entries;
  localparam int unsigned WayN = Cfg.ic_ways;
  localparam int unsigned SetN = Cfg.ic_sets;
  // Only a small cache replaces the line of a waiting window often enough to
  // require that case in every run.
  localparam bit SmallCache = (Cfg.ic_sets * Cfg.ic_ways) <= 64;

  // Leaf permission bits
  localparam int unsigned PermV = 0;
  localparam int unsigned PermR = 1;
  localparam int unsigned PermX = 3;
  localparam int unsigned PermU = 4;
  localparam int unsigned PermG = 5;
  localparam int unsigned PermA = 6;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  // DUT PORTS
  cfe_csr_t                       csr;
  cfe_redirect_t                  redirect;
  cfe_flush_t                     flush;
  logic                           req_valid;
  cfe_fetch_block_t               req_blk;
  logic                           req_extra;
  logic                           req_refetch;
  logic                           req_ready;
  logic                           data_en;
  logic              [EpochW-1:0] epoch;
  logic                           win_valid;
  cfe_fetch_window_t              win;
  logic                           win_ready;
  cfe_binv_t                      binv;
  cfe_axi_req_t                   axi_req;
  cfe_axi_resp_t                  axi_resp;
  cfe_ptw_req_t                   ptw_req;
  cfe_ptw_resp_t                  ptw_resp;
  cfe_ic_events_t                 events;

  cfe_icache #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .csr_i        (csr),
      .redirect_i   (redirect),
      .flush_i      (flush),
      .req_valid_i  (req_valid),
      .req_blk_i    (req_blk),
      .req_extra_i  (req_extra),
      .req_refetch_i(req_refetch),
      .req_ready_o  (req_ready),
      .data_en_i    (data_en),
      .epoch_i      (epoch),
      .win_valid_o  (win_valid),
      .win_o        (win),
      .win_ready_i  (win_ready),
      .binv_o       (binv),
      .axi_req_o    (axi_req),
      .axi_resp_i   (axi_resp),
      .ptw_req_o    (ptw_req),
      .ptw_resp_i   (ptw_resp),
      .events_o     (events)
  );

  // HASH
  function automatic longint unsigned mix(longint unsigned value);
    longint unsigned x;
    x = value + 64'h9e3779b97f4a7c15;
    x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
    x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
    return x ^ (x >> 31);
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // MEMORY MODEL
  // Every fence.i bumps the memory version, so all code changes at once and any
  // stale byte delivered after the fence is caught.
  int unsigned mem_ver;

  function automatic logic [AxiDataW-1:0] mem_half(longint unsigned pa_half, int unsigned ver);
    logic [AxiDataW-1:0] data;
    for (int k = 0; k < 8; k++) begin
      data[32*k+:32] = 32'(mix((pa_half << 3) + longint'(k) + (longint'(ver) << 44)));
    end
    return data;
  endfunction

  function automatic bit err_line(longint unsigned pa_line);
    return (mix(pa_line ^ 64'h5a5a_0000_1234) % 23) == 0;
  endfunction

  // TRANSLATION MODEL
  int unsigned map_ver;
  int unsigned asid_ver[int unsigned];
  int unsigned base_ver[longint unsigned];
  int unsigned page_ver[longint unsigned];

  typedef struct {
    cfe_page_e       size;
    longint unsigned base;
    bit              is_global;
    longint unsigned ppn;
    logic [7:0]      perm;
    bit              page_fault;
    bit              access_fault;
  } xlate_t;

  function automatic cfe_page_e page_size(longint unsigned vpn);
    if (((vpn >> 18) & 'h1ff) == 3) return Page1G;
    if (((vpn >> 18) & 'h1ff) == 2) return Page2M;
    return Page4K;
  endfunction

  function automatic xlate_t xlate(longint unsigned vpn, int unsigned asid);
    xlate_t x;
    longint unsigned h;
    int unsigned ver;
    longint unsigned key_asid;
    x.size = page_size(vpn);
    x.base = (x.size == Page1G) ? (vpn & ~64'h3ffff) : (x.size == Page2M) ? (vpn & ~64'h1ff) : vpn;
    x.is_global = (mix(x.base ^ 64'h77) & 3) == 0;
    key_asid = x.is_global ? 0 : longint'(asid) + 1;
    ver = map_ver + (base_ver.exists(x.base) ? base_ver[x.base] : 0);
    if (!x.is_global) begin
      ver += asid_ver.exists(asid) ? asid_ver[asid] : 0;
      ver += page_ver.exists((x.base << 16) | asid) ? page_ver[(x.base<<16)|asid] : 0;
    end
    h = mix((x.base * 131) ^ (key_asid << 50) ^ (longint'(ver) << 36));
    case (x.size)
      Page1G:  x.ppn = ((h % 2) + 1) << 18;
      Page2M:  x.ppn = ((h % 4) + 8) << 9;
      default: x.ppn = 'h100 + (h % 64);
    endcase
    x.perm = '0;
    x.perm[PermV] = 1'b1;
    x.perm[PermR] = 1'b1;
    x.perm[PermX] = ((h >> 16) & 'h1f) != 0;
    x.perm[PermA] = ((h >> 21) & 'h1f) != 0;
    x.perm[PermU] = ((vpn >> 16) & 1) == 1;  // user code sits at VA bit 28 set
    x.perm[PermG] = x.is_global;
    x.page_fault = ((h >> 36) & 'h1f) == 0;
    x.access_fault = ((h >> 41) & 'h1f) == 0;
    return x;
  endfunction

  // Expected outcome of a window fetch
  function automatic void expect_window(input logic [VaW-1:0] va, input cfe_csr_t c,
                                        output cfe_fault_e fault, output longint unsigned pa);
    xlate_t x;
    longint unsigned vpn;
    longint unsigned ppn;
    fault = FaultNone;
    pa = longint'(va);
    if (c.priv == PrivM || c.satp_mode == SatpBare) return;
    vpn = longint'(va) >> 12;
    x   = xlate(vpn, int'(c.asid));
    if (x.access_fault) begin
      fault = FaultInstAccess;
      return;
    end
    if (x.page_fault || !x.perm[PermX] || !x.perm[PermA] ||
        ((c.priv == PrivU) != x.perm[PermU])) begin
      fault = FaultInstPage;
      return;
    end
    ppn = x.ppn;
    if (x.size == Page2M) ppn = ppn | (vpn & 'h1ff);
    if (x.size == Page1G) ppn = ppn | (vpn & 'h3ffff);
    pa = (ppn << 12) | (longint'(va) & 'hfff);
  endfunction

  // CHECK BOOKKEEPING
  int unsigned errors;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    windows_o = 0;
  end
  longint unsigned cycle;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", Name, cycle, msg);
  endtask

  // EXPECTED WINDOWS
  typedef struct {
    cfe_fetch_block_t blk;
    bit               extra;
  } exp_t;
  exp_t expq[$];

  // INSTALLED-LINE MODEL
  // A (set, way) holds one physical line from its back-invalidation until the next
  // one, and nothing after fence.i. The line is learned from the first window.
  typedef enum int {
    LineEmpty,
    LineFresh,
    LineKnown
  } line_state_e;
  line_state_e     line_state[SetN][WayN];
  longint unsigned line_pa   [SetN][WayN];

  // COUNTERS
  int unsigned n_windows, n_installed, n_access_faults, n_page_faults, n_binv, n_fence;
  int unsigned n_sfence, n_flush, n_walks, n_err_bursts, n_bursts, n_prefetch, n_waymiss;
  int unsigned n_fence_outstanding, n_extra, n_uninstalled_ok, n_resets, n_demand;
  int unsigned n_extra_page, n_promote_err, n_old_bursts, n_old_beats_ar;
  int unsigned n_refetch, n_refetch_extra, n_refetch_fill, n_refetch_held;
  int unsigned n_extra_fall, n_extra_fall_fault;

  // AXI MEMORY MODEL
  typedef struct {
    bit                  active;
    longint unsigned     addr;
    int                  beat;
    logic [AxiDataW-1:0] data[2];
    logic [1:0]          resp[2];
    longint unsigned     due;
    bit                  old;  // accepted before the last reset
  } burst_t;
  burst_t                    bursts    [Ids];
  cfe_axi_ar_t               ar_last;
  bit                        ar_wait;
  bit                        after_reset;  // first cycle out of reset

  // WALKER MODEL
  bit                        walk_busy;
  longint unsigned           walk_due;
  cfe_ptw_resp_t             walk_resp;

  // REQUESTER
  logic            [VaW-1:0] stream_pc;
  bit                        directed;
  int unsigned               hang;

  function automatic logic [VaW-1:0] pool_va();
    logic [VaW-1:0] bases[4];
    bases[0] = 48'h0000_1000_0000;  // 4 KiB user pages
    bases[1] = 48'h0000_2010_0000;  // 4 KiB supervisor pages
    bases[2] = 48'h0000_8020_0000;  // 2 MiB page
    bases[3] = 48'h0000_c010_0000;  // 1 GiB page
    return bases[$urandom%4] + VaW'($urandom % 'h1_0000);
  endfunction

  function automatic cfe_fetch_block_t make_block(logic [VaW-1:0] pc);
    cfe_fetch_block_t b;
    b = '0;
    b.ftq_idx = FtqIdxW'($urandom);
    b.pc = {pc[VaW-1:1], 1'b0};
    b.end_slot = SlotW'(urange(int'(b.pc[4:1]), WinSlots - 1));
    b.taken = ($urandom % 4) == 0;
    b.taken_rvc = $urandom;
    b.taken_kind = b.taken ? BrJump : BrNone;
    b.target = b.taken ? pool_va() : '0;
    return b;
  endfunction

  // The L2 outlives a reset. It answers the bursts it accepted before the reset and
  // accepts no AR until they are done.
  task automatic reset_models();
    expq.delete();
    for (int i = 0; i < Ids; i++) begin
      if (bursts[i].active && !bursts[i].old) begin
        // its beats meet the first misses after the reset
        bursts[i].old = 1;
        bursts[i].due = cycle + longint'(urange(4, 30));
        n_old_bursts++;
      end
    end
    walk_busy = 0;
    ar_wait   = 0;
    for (int s = 0; s < SetN; s++) for (int w = 0; w < WayN; w++) line_state[s][w] = LineEmpty;
  endtask

  task automatic check_window();
    exp_t                      e;
    logic            [VaW-1:0] va;
    cfe_fault_e                fault;
    longint unsigned           pa;
    int                        set;
    int                        way;
    if (expq.size() == 0) begin
      fail("window without a request");
      return;
    end
    e = expq.pop_front();
    n_windows++;
    if (win.blk != e.blk || win.extra != e.extra) begin
      fail($sformatf(
           "window order: got pc %h extra %0d, expected pc %h extra %0d",
           win.blk.pc,
           win.extra,
           e.blk.pc,
           e.extra
           ));
      return;
    end
    if (e.extra) n_extra++;
    va = e.extra ? {e.blk.pc[VaW-1:5] + 1'b1, 5'b0} : e.blk.pc;
    if (e.extra && va[11:0] == '0 && csr.priv != PrivM && csr.satp_mode != SatpBare) n_extra_page++;
    expect_window(va, csr, fault, pa);
    if (e.extra && !e.blk.taken) begin
      n_extra_fall++;
      if (fault != FaultNone || err_line(pa >> 6)) n_extra_fall_fault++;
    end
    if (win.epoch != epoch) fail("window epoch");
    if (fault != FaultNone) begin
      if (fault == FaultInstAccess) n_access_faults++;
      else n_page_faults++;
      if (win.fault != fault || win.installed) begin
        fail($sformatf(
             "translation fault for va %h: got %0d installed %0d, expected %0d",
             va,
             win.fault,
             win.installed,
             fault
             ));
      end
      return;
    end
    if (err_line(pa >> 6)) begin
      n_access_faults++;
      if (win.fault != FaultInstAccess || win.installed) begin
        fail($sformatf(
             "bus error for pa %h: got fault %0d installed %0d", pa, win.fault, win.installed));
      end
      return;
    end
    if (win.fault != FaultNone) begin
      fail($sformatf("unexpected fault %0d for va %h pa %h", win.fault, va, pa));
      return;
    end
    if (win.data != mem_half(pa >> 5, mem_ver)) begin
      fail($sformatf("data mismatch va %h pa %h", va, pa));
      return;
    end
    if (!win.installed) begin
      n_uninstalled_ok++;
      return;
    end
    n_installed++;
    set = int'(win.line.set);
    way = int'(win.line.way);
    if (set != int'(va[6+:$clog2(SetN)]) || way >= WayN) begin
      fail($sformatf("line (%0d,%0d) does not hold va %h", set, way, va));
      return;
    end
    if (binv.valid && binv.line == win.line)
      fail("installed window in its line's back-invalidation cycle");
    case (line_state[set][way])
      LineEmpty:
      fail($sformatf(
           "installed window from line (%0d,%0d) never filled since fence or reset", set, way));
      LineFresh: begin
        line_state[set][way] = LineKnown;
        line_pa[set][way] = pa >> 6;
      end
      default: begin
        if (line_pa[set][way] != (pa >> 6)) begin
          fail($sformatf(
               "line (%0d,%0d) changed from %h to %h without back-invalidation",
               set,
               way,
               line_pa[set][way] << 6,
               pa
               ));
        end
      end
    endcase
  endtask

  // AXI CHECKS AND ACCEPTANCE
  task automatic axi_cycle();
    int id;
    int half;
    longint unsigned line;
    bit err_any;
    if (!axi_req.r_ready && !after_reset) fail("RREADY low");
    if (ar_wait && (!axi_req.ar_valid || axi_req.ar != ar_last)) fail("AR changed while waiting");
    ar_wait = axi_req.ar_valid && !axi_resp.ar_ready;
    ar_last = axi_req.ar;
    if (axi_req.ar_valid && axi_resp.ar_ready) begin
      id = int'(axi_req.ar.id);
      if (id >= Ids || bursts[id].active) fail($sformatf("AR id %0d already in flight", id));
      if (axi_req.ar.len != 8'd1 || axi_req.ar.size != 3'd5 || axi_req.ar.burst != AxiBurstWrap
          || axi_req.ar.addr[4:0] != 0)
        fail("AR burst shape");
      if (axi_req.ar.cache != 4'b0010 || axi_req.ar.prot[2:1] != 2'b10) fail("AR attributes");
      line = longint'(axi_req.ar.addr) >> 6;
      half = int'(axi_req.ar.addr[5]);
      bursts[id].active = 1;
      bursts[id].old = 0;
      bursts[id].addr = longint'(axi_req.ar.addr);
      bursts[id].beat = 0;
      bursts[id].data[0] = mem_half((line << 1) | longint'(half), mem_ver);
      bursts[id].data[1] = mem_half((line << 1) | longint'(1 - half), mem_ver);
      bursts[id].resp[0] = AxiRespOkay;
      bursts[id].resp[1] = AxiRespOkay;
      if (err_line(line)) begin
        err_any = 0;
        while (!err_any) begin
          for (int b = 0; b < 2; b++) begin
            if ($urandom % 2) begin
              bursts[id].resp[b] = ($urandom % 2) ? AxiRespSlvErr : AxiRespDecErr;
              err_any = 1;
            end
          end
        end
        n_err_bursts++;
      end
      n_bursts++;
      bursts[id].due = cycle + longint'(($urandom % 20 == 0) ? urange(60, 200) : urange(2, 25));
    end
  endtask

  task automatic axi_drive();
    int cand[$];
    int id;
    bit old_left;
    bit ar_accept;
    old_left = 0;
    for (int i = 0; i < Ids; i++) begin
      if (bursts[i].active && bursts[i].due <= cycle) cand.push_back(i);
      if (bursts[i].active && bursts[i].old) old_left = 1;
    end
    ar_accept = ($urandom % 4) != 0;
    axi_resp.ar_ready <= ar_accept && !old_left;
    // a beat that was not taken is held
    if (axi_resp.r_valid && !axi_req.r_ready) return;
    axi_resp.r_valid <= 1'b0;
    if (cand.size() != 0 && ($urandom % 5) != 0) begin
      id = cand[$urandom%cand.size()];
      if (bursts[id].old && axi_req.ar_valid && (int'(axi_req.ar.id) == id)) n_old_beats_ar++;
      axi_resp.r_valid <= 1'b1;
      axi_resp.r.id <= AxiIdW'(id);
      axi_resp.r.data <= bursts[id].data[bursts[id].beat];
      axi_resp.r.resp <= bursts[id].resp[bursts[id].beat];
      axi_resp.r.last <= bursts[id].beat == 1;
      bursts[id].beat++;
      if (bursts[id].beat == 2) bursts[id].active = 0;
      else bursts[id].due = cycle + longint'(urange(0, 4));
    end
  endtask

  // WALKER
  task automatic walker_cycle();
    xlate_t x;
    if (ptw_req.req_valid && ptw_resp.req_ready) begin
      if (walk_busy) fail("second walk while one is in flight");
      if (ptw_req.mode != SatpSv39) fail("walk in bare mode");
      x = xlate(longint'(ptw_req.vpn), int'(ptw_req.asid));
      walk_resp = '0;
      walk_resp.ppn = PpnW'(x.ppn);
      walk_resp.size = x.size;
      walk_resp.perm = x.perm;
      walk_resp.page_fault = x.page_fault;
      walk_resp.access_fault = x.access_fault;
      walk_busy = 1;
      walk_due = cycle + longint'(urange(1, 15));
      n_walks++;
    end
  endtask

  task automatic walker_drive();
    ptw_resp.req_ready  <= ($urandom % 3) != 0;
    ptw_resp.resp_valid <= 1'b0;
    if (walk_busy && walk_due <= cycle) begin
      ptw_resp.resp_valid <= 1'b1;
      ptw_resp.ppn <= walk_resp.ppn;
      ptw_resp.size <= walk_resp.size;
      ptw_resp.perm <= walk_resp.perm;
      ptw_resp.page_fault <= walk_resp.page_fault;
      ptw_resp.access_fault <= walk_resp.access_fault;
      walk_busy = 0;
    end
  endtask

  // KILL STIMULUS
  task automatic drive_kill();
    cfe_redirect_t r;
    int            pick;
    cfe_csr_t      c;
    r = '0;
    pick = $urandom % 10;
    if (pick < 3) begin
      flush.valid <= 1'b1;
      flush.src   <= cfe_flush_src_e'($urandom % 4);
      flush_driven = 1;
      n_flush++;
    end else begin
      r.valid  = 1'b1;
      r.target = pool_va();
      if (pick < 5) begin
        r.kind = RedirFenceI;
      end else if (pick < 8) begin
        r.kind = RedirSfenceVma;
        r.sfence_va = pool_va();
        r.sfence_asid = AsidW'(urange(1, 2));
        r.sfence_all_va = ($urandom % 3) == 0;
        r.sfence_all_asid = ($urandom % 3) == 0;
      end else begin
        r.kind = RedirMispredict;
      end
      redirect <= r;
    end
    epoch <= epoch + 1'b1;
    if (($urandom % 3) == 0) begin
      c = csr;
      pick = $urandom % 10;
      c.priv = (pick < 3) ? PrivM : (pick < 8) ? PrivS : PrivU;
      c.satp_mode = (($urandom % 4) == 0) ? SatpBare : SatpSv39;
      c.asid = AsidW'(urange(1, 2));
      csr <= c;
    end
  endtask

  // Model updates for the redirect of the cycle that just ended
  task automatic apply_redirect();
    longint unsigned vpn;
    xlate_t x;
    if (!redirect.valid) return;
    if (redirect.kind == RedirFenceI) begin
      n_fence++;
      for (int i = 0; i < Ids; i++) if (bursts[i].active) n_fence_outstanding++;
      mem_ver++;
      for (int s = 0; s < SetN; s++) for (int w = 0; w < WayN; w++) line_state[s][w] = LineEmpty;
    end
    if (redirect.kind == RedirSfenceVma) begin
      n_sfence++;
      vpn = longint'(redirect.sfence_va) >> 12;
      x   = xlate(vpn, int'(redirect.sfence_asid));
      if (redirect.sfence_all_va && redirect.sfence_all_asid) begin
        map_ver++;
      end else if (redirect.sfence_all_va) begin
        asid_ver[int'(redirect.sfence_asid)] = (asid_ver.exists(int'(redirect.sfence_asid)) ?
                                                asid_ver[int'(redirect.sfence_asid)] : 0) + 1;
      end else if (redirect.sfence_all_asid) begin
        base_ver[x.base] = (base_ver.exists(x.base) ? base_ver[x.base] : 0) + 1;
      end else if (!x.is_global) begin
        page_ver[(x.base<<16)|longint'(redirect.sfence_asid)] =
            (page_ver.exists((x.base << 16) | longint'(redirect.sfence_asid)) ?
             page_ver[(x.base<<16)|longint'(redirect.sfence_asid)] : 0) + 1;
      end
    end
  endtask

  // MAIN LOOP
  // Everything is sampled at the clock edge for the cycle that just ended, then the
  // inputs for the next cycle are driven with nonblocking assignments.
  logic            [VaW-1:0] directed_va        [$];
  longint unsigned           stream_start;
  longint unsigned           stream_end;
  bit                        measuring;
  int unsigned               mispredicts_before;
  bit                        fence_request;
  cfe_csr_t                  directed_csr;
  cfe_redirect_t             fence_redirect;
  int unsigned               measure_windows;
  bit                        kill_now;
  bit                        replay_set;
  logic            [VaW-1:0] replay_pc;
  int unsigned               req_rate;
  bit                        flush_driven;  // a flush is driven for the next cycle
  bit                        refetch_request;  // directed flush with a refetched request
  logic            [VaW-1:0] refetch_va;
  bit                        hold_out;  // directed: windows are not taken
  bit                        directed_fall;  // directed extra windows of blocks not taken
  longint unsigned           refetch_cycle;
  longint unsigned           refetch_out[2];
  int unsigned               refetch_seen;

  // Bit 0 of a directed address asks for the extra window, because block
  // addresses are halfword aligned.
  task automatic next_request();
    logic [VaW-1:0] pc;
    cfe_fetch_block_t blk;
    if (directed) begin
      if (directed_va.size() == 0) begin
        req_valid <= 1'b0;
        return;
      end
      pc  = directed_va.pop_front();
      blk = make_block(pc);
      // A block that falls through at the window end asks for the extra window
      if (pc[0] && directed_fall) begin
        blk.end_slot = SlotW'(WinSlots - 1);
        blk.taken = 1'b0;
        blk.taken_kind = BrNone;
        blk.target = '0;
      end
      req_valid <= 1'b1;
      req_blk   <= blk;
      req_extra <= pc[0];
      return;
    end
    if (($urandom % 100) >= req_rate) begin
      req_valid <= 1'b0;
      return;
    end
    if (replay_set) begin
      pc = replay_pc;
      replay_set = 0;
    end else if (($urandom % 5) == 0) begin
      pc = pool_va();
    end else begin
      pc = {stream_pc[VaW-1:5], 5'b0} + 32 + VaW'(($urandom % 8 == 0) ? 2 : 0);
    end
    stream_pc = pc;
    req_valid <= 1'b1;
    req_blk   <= make_block(pc);
    req_extra <= ($urandom % 8) == 0;
  endtask

  task automatic edge_work();
    bit req_taken;
    bit refetch_taken;
    kill_now = flush.valid || redirect.valid;
    req_taken = req_valid && req_ready;
    refetch_taken = req_taken && req_refetch && flush.valid;

    // checks for the cycle that just ended
    if (!kill_now && win_valid && win_ready) begin
      if (refetch_seen < 2) begin
        refetch_out[refetch_seen] = cycle;
        refetch_seen++;
      end
      check_window();
    end
    if (win_valid && win_ready) hang = 0;
    if (binv.valid) begin
      n_binv++;
      if (int'(binv.line.way) >= WayN) fail("binv way");
      else line_state[binv.line.set][binv.line.way] = LineFresh;
    end
    axi_cycle();
    after_reset = 0;
    walker_cycle();
    if (events.prefetch) n_prefetch++;
    // a demand joins a prefetch whose line will fail
    if (dut.mshr_promote && !dut.u_mshr.demand_q[dut.mshr_query_idx] && err_line(
            longint'(dut.mshr_query_line)
        ))
      n_promote_err++;
    if (events.way_mispredict) n_waymiss++;
    if (events.demand_miss) n_demand++;
    if (kill_now) begin
      // Like the FTQ after a flush, fetch usually restarts at the oldest block lost
      if (($urandom % 4) != 0) begin
        if (expq.size() != 0) replay_pc = expq[0].blk.pc;
        else if (req_valid) replay_pc = req_blk.pc;
        else replay_pc = stream_pc;
        replay_set = 1;
      end
      expq.delete();
      apply_redirect();
      // The refetched request is the first one after the flush
      if (refetch_taken) begin
        n_refetch++;
        if (req_extra) n_refetch_extra++;
        if (dut.fill_now) n_refetch_fill++;
        if (win_valid && !win_ready) n_refetch_held++;
        expq.push_back('{blk: req_blk, extra: 1'b0});
        if (req_extra) expq.push_back('{blk: req_blk, extra: 1'b1});
        refetch_cycle = cycle;
        refetch_seen  = 0;
      end
    end else if (req_taken) begin
      expq.push_back('{blk: req_blk, extra: 1'b0});
      if (req_extra) expq.push_back('{blk: req_blk, extra: 1'b1});
    end
    if (measuring && win_valid && win_ready) begin
      measure_windows++;
      stream_end = cycle;
    end
    if (expq.size() != 0) begin
      hang++;
      if (hang > HangLimit) begin
        fail("no window for too long");
        hang = 0;
      end
    end

    // inputs for the next cycle
    flush <= '0;
    redirect <= '0;
    flush_driven = 0;
    axi_drive();
    walker_drive();
    if (!directed && ($urandom % 150) == 0) drive_kill();
    if (fence_request) begin
      fence_redirect = '0;
      fence_redirect.valid = 1'b1;
      fence_redirect.kind = RedirFenceI;
      redirect <= fence_redirect;
      csr <= directed_csr;
      fence_request = 0;
    end
    win_ready <= directed ? !hold_out : (($urandom % 10) < 7);
    data_en   <= directed ? 1'b1 : (($urandom % 10) < 7);
    if (req_valid && !req_ready && !kill_now) begin
      // hold the request until it is taken
    end else begin
      next_request();
    end
    // The request offered with half the flushes is the refetched first block
    req_refetch <= flush_driven && ($urandom % 2 == 0);
    if (refetch_request) begin
      flush.valid <= 1'b1;
      flush.src   <= FlushOverride;
      req_valid   <= 1'b1;
      req_blk     <= make_block(refetch_va);
      req_extra   <= refetch_va[0];
      req_refetch <= 1'b1;
      hold_out = 0;
      win_ready <= 1'b1;
      refetch_request = 0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      edge_work();
    end else begin
      if (req_ready || axi_req.ar_valid || axi_req.r_ready || win_valid || ptw_req.req_valid ||
          binv.valid) begin
        fail("a port is active in reset");
      end
      reset_models();
      after_reset = 1;
      if (cycle == 0) begin
        csr   <= '{priv: PrivM, satp_mode: SatpBare, asid: 16'd1};
        epoch <= '0;
      end
      flush <= '0;
      redirect <= '0;
      // a beat left over from before the reset arrives in the first cycle after it
      axi_resp <= '0;
      axi_resp.r_valid <= 1'b1;
      axi_resp.r.id <= AxiIdW'($urandom % Ids);
      axi_resp.r.data <= {8{$urandom}};
      axi_resp.r.last <= 1'b1;
      ptw_resp <= '0;
      data_en <= 1'b1;
      win_ready <= 1'b1;
      // a request already waits in the first cycle out of reset
      req_valid <= !directed;
      req_blk <= make_block(pool_va());
      req_extra <= 1'b0;
      req_refetch <= 1'b0;
    end
  end

  // TEST SEQUENCE
  task automatic wait_idle();
    int n;
    n = 0;
    while ((expq.size() != 0 || req_valid || directed_va.size() != 0) && n < 5000) begin
      @(posedge clk);
      n++;
    end
    repeat (5) @(posedge clk);
  endtask

  logic            [VaW-1:0] straddle_va        [2];
  bit                        straddle_found;
  longint unsigned           straddle_cycles    [2];
  int unsigned               straddle_misses    [2];
  logic            [VaW-1:0] alias_va           [2];
  bit                        alias_found;
  int unsigned               uninstalled_before;

  // Two user pages of one ASID with the same frame, whose VA[13:12] differ and
  // whose lines are not bus errors.
  task automatic find_alias();
    xlate_t x[16];
    longint unsigned vpn[16];
    alias_found = 0;
    for (int i = 0; i < 16; i++) begin
      vpn[i] = (longint'(48'h0000_1000_0000) >> 12) + longint'(i);
      x[i]   = xlate(vpn[i], 1);
    end
    for (int i = 0; i < 16 && !alias_found; i++) begin
      for (int j = i + 1; j < 16 && !alias_found; j++) begin
        if (x[i].ppn == x[j].ppn && (vpn[i] & 3) != (vpn[j] & 3) && x[i].perm[PermX] &&
            x[i].perm[PermA] && x[j].perm[PermX] && x[j].perm[PermA] && !x[i].page_fault &&
            !x[j].page_fault && !x[i].access_fault && !x[j].access_fault &&
            !err_line(
                (x[i].ppn << 6) | 16
            ) && !err_line(
                (x[i].ppn << 6) | 32
            )) begin
          alias_va[0] = VaW'(vpn[i] << 12);
          alias_va[1] = VaW'(vpn[j] << 12);
          alias_found = 1;
        end
      end
    end
  endtask

  // User pages of ASID 1 whose last line is good, followed by a good page, a
  // faulting page, and a page whose first line is a bus error
  logic [VaW-1:0] fall_va    [3];
  logic [    2:0] fall_found;

  task automatic find_fall_pages();
    xlate_t x;
    xlate_t y;
    longint unsigned vpn;
    int kind;
    fall_found = '0;
    for (int i = 0; i < 256 && fall_found != 3'b111; i++) begin
      vpn = (longint'(48'h0000_1000_0000) >> 12) + longint'(i);
      x   = xlate(vpn, 1);
      y   = xlate(vpn + 1, 1);
      if (!x.perm[PermX] || !x.perm[PermA] || !x.perm[PermU] || x.page_fault || x.access_fault ||
          x.size != Page4K || err_line((x.ppn << 6) | 63))
        continue;
      if (y.page_fault || y.access_fault || !y.perm[PermX] || !y.perm[PermA] || !y.perm[PermU])
        kind = 1;
      else if (y.size == Page4K && err_line(y.ppn << 6)) kind = 2;
      else if (y.size == Page4K) kind = 0;
      else continue;
      if (!fall_found[kind]) begin
        fall_va[kind] = VaW'(vpn << 12);
        fall_found[kind] = 1'b1;
      end
    end
  endtask

  // Two lines of one set whose next lines (in the next set) are no error lines
  task automatic find_straddle();
    longint unsigned first;
    straddle_found = 0;
    for (int k = 0; k < SetN - 1 && !straddle_found; k++) begin
      first = (longint'(48'h0000_3200_0000) >> 6) + longint'(k);
      if (!err_line(
              first
          ) && !err_line(
              first + 1
          ) && !err_line(
              first + SetN
          ) && !err_line(
              first + SetN + 1
          )) begin
        straddle_va[0] = VaW'(first << 6) + 62;
        straddle_va[1] = VaW'((first + SetN) << 6) + 62;
        straddle_found = 1;
      end
    end
  endtask

  task automatic run_directed(bit measure);
    @(posedge clk);
    measure_windows = 0;
    measuring = measure;
    stream_start = cycle;
    wait_idle();
    measuring = 0;
  endtask

  task automatic do_reset(int unsigned len);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (len) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    req_rate = 85;

    // Directed: stream 32 windows twice in bare mode; the second pass must hit
    // at one window per cycle. The lines and the one prefetch past them take one
    // way per set even in the small cache.
    directed = 1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < StreamWindows; i++)
      directed_va.push_back(48'h0000_3000_0000 + VaW'(32 * i));
      run_directed(pass == 1);
    end
    $display("%s: stream of %0d hitting windows took %0d cycles", Name, StreamWindows,
             stream_end - stream_start);
    if (stream_end - stream_start > StreamWindows + 4)
      fail("hits slower than one window per cycle");

    // Directed: every way of one set, then the same lines again so that each
    // lookup mispredicts its way, except one when the last line filled comes
    // first. Each replay costs exactly one cycle.
    directed_csr  = csr;
    fence_request = 1;
    repeat (3) @(posedge clk);
    for (int round = 0; round < 2; round++) begin
      for (int w = 0; w < WayN; w++)
      directed_va.push_back(48'h0000_3100_0000 + VaW'(w * SetN * 64));
      mispredicts_before = n_waymiss;
      run_directed(round == 1);
    end
    $display("%s: %0d way mispredicts took %0d cycles", Name, n_waymiss - mispredicts_before,
             stream_end - stream_start);
    if (n_waymiss - mispredicts_before < WayN - 1) fail("way mispredicts not seen");
    if (stream_end - stream_start > 2 * WayN + 4) fail("way mispredict replay too slow");

    // Directed: a block at the last halfword of a line with its extra window in
    // the next set, like a straddling redirect target. The second line of each
    // set turns the predictor of both sets away from the block's lines, so both
    // windows mispredict, and the next pass predicts both. The two mispredicts
    // together must cost one cycle.
    find_straddle();
    if (straddle_found) begin
      directed_csr  = csr;
      fence_request = 1;
      repeat (3) @(posedge clk);
      directed_va.push_back(straddle_va[0] | 1);
      run_directed(1'b0);
      directed_va.push_back(straddle_va[1] | 1);
      run_directed(1'b0);
      for (int pass = 0; pass < 2; pass++) begin
        mispredicts_before = n_waymiss;
        directed_va.push_back(straddle_va[0] | 1);
        run_directed(1'b1);
        straddle_cycles[pass] = stream_end - stream_start;
        straddle_misses[pass] = n_waymiss - mispredicts_before;
      end
      $display("%s: straddling block with %0d way mispredicts took %0d cycles, with %0d took %0d",
               Name, straddle_misses[0], straddle_cycles[0], straddle_misses[1],
               straddle_cycles[1]);
      if (straddle_misses[0] != 2 || straddle_misses[1] != 0)
        fail("straddling block did not mispredict both windows and then neither");
      else if (straddle_cycles[0] > straddle_cycles[1] + 1)
        fail("two way mispredicts of a straddling block cost more than one cycle");
    end else begin
      fail("no straddling line pair without bus errors");
    end

    // Directed: windows held at the output, requests queued and a miss in flight
    // when a flush comes with a refetched block and its extra window. Both
    // windows hit, so the block leaves two cycles after the flush and its extra
    // window one cycle later, one more each when a fill takes the arrays in the
    // flush cycle. Nothing from before the flush may follow.
    directed_csr  = csr;
    fence_request = 1;
    repeat (3) @(posedge clk);
    for (int i = 0; i < 6; i++) directed_va.push_back(48'h0000_3300_0000 + VaW'(32 * i));
    run_directed(1'b0);
    for (int round = 0; round < 2; round++) begin
      int unsigned fills_before;
      hold_out = 1;
      for (int i = 0; i < 4; i++) directed_va.push_back(48'h0000_3300_0000 + VaW'(32 * i));
      directed_va.push_back(48'h0000_3400_0000 + VaW'(256 * round));
      repeat (8 + 6 * round) @(posedge clk);
      fills_before = n_refetch_fill;
      refetch_va = 48'h0000_3300_0080 + 48'h6 + 48'h1;
      refetch_request = 1;
      directed_va.delete();
      wait_idle();
      $display("%s: refetched block out %0d cycles after the flush, its extra window %0d%0s", Name,
               refetch_out[0] - refetch_cycle, refetch_out[1] - refetch_cycle,
               (n_refetch_fill != fills_before) ? " (fill in the flush cycle)" : "");
      if (refetch_seen != 2 || refetch_out[0] - refetch_cycle !=
          ((n_refetch_fill != fills_before) ? 3 : 2) ||
          refetch_out[1] != refetch_out[0] + 1)
        fail("refetched block not out two cycles after the flush with its extra window next");
    end

    // Directed: blocks that are not taken and end at the last halfword of a user
    // page ask for the extra window in the next page. The next page of one is
    // good, of another it faults, of a third its line is a bus error, so the
    // main window comes clean and the extra window carries its own fault.
    if (!SmallCache) begin
      find_fall_pages();
      if (fall_found == 3'b111) begin
        int unsigned faults_before;
        directed_csr  = '{priv: PrivU, satp_mode: SatpSv39, asid: 16'd1};
        fence_request = 1;
        directed_fall = 1;
        repeat (3) @(posedge clk);
        faults_before = n_extra_fall_fault;
        for (int k = 0; k < 3; k++) directed_va.push_back(fall_va[k] + 48'hffe + 48'h1);
        run_directed(1'b0);
        directed_fall = 0;
        if (n_extra_fall_fault != faults_before + 2) fail("faulting extra windows not seen");
      end else begin
        fail("no page pairs for the extra windows of blocks not taken");
      end
    end

    // Directed: two virtual pages that map to one physical page and index
    // different sets. Both translations are loaded first, then one line is
    // fetched through both addresses back to back, so the second waits on the
    // first one's MSHR and must come back with installed low.
    if (!SmallCache) begin
      find_alias();
      if (alias_found) begin
        directed_csr  = '{priv: PrivU, satp_mode: SatpSv39, asid: 16'd1};
        fence_request = 1;
        repeat (3) @(posedge clk);
        directed_va.push_back(alias_va[0] + 48'h800);
        directed_va.push_back(alias_va[1] + 48'hc00);
        run_directed(1'b0);
        repeat (40) @(posedge clk);
        uninstalled_before = n_uninstalled_ok;
        directed_va.push_back(alias_va[0] + 48'h400);
        directed_va.push_back(alias_va[1] + 48'h400);
        run_directed(1'b0);
        if (n_uninstalled_ok != uninstalled_before + 1) fail("alias waiter not seen");
      end else begin
        fail("no alias pair in the page table");
      end
    end

    // Random traffic with a reset in the middle, while a burst on ID 0 is in flight
    directed  = 0;
    stream_pc = pool_va();
    while (cycle < RandomCycles) begin
      @(posedge clk);
      if (cycle >= ResetCycle && n_resets == 0 && bursts[0].active) begin
        n_resets++;
        do_reset(urange(1, 4));
      end
    end
    req_rate = 0;
    wait_idle();
    if (expq.size() != 0) fail("windows still missing at the end");

    $display(
        "%s: windows %0d installed %0d uninstalled %0d extra %0d (%0d across a page) access faults %0d page faults %0d",
        Name, n_windows, n_installed, n_uninstalled_ok, n_extra, n_extra_page, n_access_faults,
        n_page_faults);
    $display(
        "%s: bursts %0d error bursts %0d binv %0d demand %0d prefetch %0d way mispredicts %0d walks %0d",
        Name, n_bursts, n_err_bursts, n_binv, n_demand, n_prefetch, n_waymiss, n_walks);
    $display("%s: fence.i %0d (with bursts in flight %0d) sfence.vma %0d flush %0d resets %0d",
             Name, n_fence, n_fence_outstanding, n_sfence, n_flush, n_resets);
    $display("%s: bursts across the reset %0d, their beats while an AR waits on the ID %0d", Name,
             n_old_bursts, n_old_beats_ar);
    $display("%s: demands joining a failing prefetch %0d", Name, n_promote_err);
    $display("%s: extra windows of blocks not taken %0d, with a fault %0d", Name, n_extra_fall,
             n_extra_fall_fault);
    $display("%s: refetched blocks %0d (with extra %0d, behind a fill %0d, held window %0d)", Name,
             n_refetch, n_refetch_extra, n_refetch_fill, n_refetch_held);

    if (n_binv > n_bursts - n_err_bursts) fail("more back-invalidations than good lines");

    // a check that did not run is a failure
    if (n_installed == 0 || n_access_faults == 0 || n_page_faults == 0 || n_binv == 0 ||
        n_prefetch == 0 || n_waymiss == 0 || n_fence_outstanding == 0 || n_sfence == 0 ||
        n_extra == 0 || n_extra_page == 0 || n_walks == 0 || n_err_bursts == 0 || n_resets == 0 ||
        n_promote_err == 0 || (SmallCache && n_uninstalled_ok == 0) || n_refetch == 0 ||
        n_refetch_extra == 0 || n_refetch_fill == 0 || n_refetch_held == 0 || n_extra_fall == 0 ||
        n_extra_fall_fault == 0)
      fail("a stimulus class was never exercised");

    errors_o = errors;
    windows_o = n_windows;
    done_o = 1'b1;
  end

endmodule
