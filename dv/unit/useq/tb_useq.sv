// Unit testbench of the microcode sequencer with the patch unit, driven through APB.
module tb_useq;
  import cfe_pkg::*;
  import cfe_ucode_pkg::*;

  localparam cfe_cfg_t Cfg = CfeDefaultCfg;
  localparam int unsigned RomWords = 2048;
  localparam int unsigned PatchWords = 512;
  localparam int unsigned CamN = 32;
  localparam int unsigned TimeoutCycles = 4000;
  localparam logic [2:0] ProtSecure = 3'b000;
  localparam logic [2:0] ProtNonSecure = 3'b010;
  localparam logic [3:0] StrbAll = 4'b1111;

  // REGISTER OFFSETS (patch register note)
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegCommit = 12'h008;
  localparam logic [11:0] RegRamAddr = 12'h010;
  localparam logic [11:0] RegRamLo = 12'h014;
  localparam logic [11:0] RegRamHi = 12'h018;
  localparam logic [31:0] IdValue = 32'hCFE1_0001;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   cycle = 0;

  always #5 clk_i = !clk_i;
  always @(posedge clk_i) cycle <= cycle + 1;

  // DUT SIGNALS
  cfe_redirect_t                               redirect;
  cfe_flush_t                                  flush;
  logic                                        dec_valid;
  cfe_seq_start_t                              dec_start;
  logic                                        dec_ready;
  logic                                        uc_valid;
  cfe_seq_start_t                              uc_start;
  logic                                        uc_ready;
  logic                                        seq_valid;
  cfe_seq_group_t                              seq_group;
  logic                                        seq_ready;
  logic                                        seq_keep;
  logic                                        idle;
  logic            [     GenW-1:0]             gen;
  logic                                        commit_pending;
  logic                                        commit_boundary;
  logic                                        patch_swap;
  cfe_seq_events_t                             events;
  cfe_enc_match_t  [EncMatchN-1:0]             enc_match;
  cfe_apb_req_t                                apb_req;
  cfe_apb_resp_t                               apb_resp;
  logic            [  UcBanks-1:0][UaddrW-1:0] cam_addr;
  cfe_cam_result_t [  UcBanks-1:0]             cam_result;
  logic                                        pram_run;
  logic            [  UcBanks-1:0][UwordW-1:0] pram_rdata;

  cfe_useq #(
      .Cfg(Cfg)
  ) u_useq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .redirect_i       (redirect),
      .flush_i          (flush),
      .dec_start_valid_i(dec_valid),
      .dec_start_i      (dec_start),
      .dec_start_ready_o(dec_ready),
      .uc_start_valid_i (uc_valid),
      .uc_start_i       (uc_start),
      .uc_start_ready_o (uc_ready),
      .seq_valid_o      (seq_valid),
      .seq_group_o      (seq_group),
      .seq_ready_i      (seq_ready),
      .keep_i           (seq_keep),
      .idle_o           (idle),
      .gen_i            (gen),
      .commit_pending_i (commit_pending),
      .patch_swap_i     (patch_swap),
      .events_o         (events),
      .cam_addr_o       (cam_addr),
      .cam_result_i     (cam_result),
      .pram_run_o       (pram_run),
      .pram_rdata_i     (pram_rdata)
  );

  cfe_patch #(
      .Cfg(Cfg)
  ) u_patch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .redirect_i       (redirect),
      .apb_req_i        (apb_req),
      .apb_resp_o       (apb_resp),
      .enc_match_o      (enc_match),
      .gen_o            (gen),
      .commit_pending_o (commit_pending),
      .commit_boundary_i(commit_boundary),
      .patch_swap_o     (patch_swap),
      .cam_addr_i       (cam_addr),
      .cam_result_o     (cam_result),
      .pram_run_i       (pram_run),
      .pram_rdata_o     (pram_rdata)
  );

  // CHECK COUNTERS
  int errors = 0;
  int checks = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // ROM IMAGE
  logic [63:0] rom[RomWords];

  // Without +rom_hex the image is assembled afresh from the microcode source
  // into BUILD/ucode/rom.hex, so a stale image is never used.
  initial begin
    string path;
    int    fd;
    if (!$value$plusargs("rom_hex=%s", path)) begin
      path = "../../ucode/rom.hex";
      if ($system(
              {"python3 \"$(git rev-parse --show-toplevel)/ucode/ucasm.py\" --no-sv --hex ", path}
          ) != 0) begin
        $display("FAIL: the microcode assembler did not run");
        $fatal(1);
      end
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open ROM image %s (run ucode/ucasm.py first)", path);
      $fatal(1);
    end
    $fclose(fd);
    $readmemh(path, rom);
  end

  // PATCH IMAGE MODEL
  // Two image slots. The active slot serves expansion, the other takes APB
  // writes, and a swap exchanges them.
  typedef struct packed {
    logic        valid;
    logic        detour;
    logic [1:0]  length;
    logic [11:0] ret;
    logic [11:0] addr;
    logic [8:0]  target;
    logic [11:0] mask;
  } cam_model_t;

  logic       [63:0] m_ram           [2][PatchWords];
  bit                m_ram_known     [2][PatchWords];
  cam_model_t        m_cam           [2][      CamN];
  logic       [31:0] m_enc_value     [2][ EncMatchN];
  logic       [31:0] m_enc_mask      [2][ EncMatchN];
  logic       [31:0] m_enc_entry     [2][ EncMatchN];
  int                m_act = 0;
  int                m_gen = 0;
  bit                m_pending = 0;
  logic       [ 8:0] m_ram_addr = '0;
  logic       [31:0] m_ram_lo = '0;

  task automatic model_reset();
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < CamN; i++) m_cam[s][i] = '0;
      for (int i = 0; i < EncMatchN; i++) begin
        m_enc_value[s][i] = '0;
        m_enc_mask[s][i]  = '0;
        m_enc_entry[s][i] = '0;
      end
      for (int i = 0; i < PatchWords; i++) m_ram_known[s][i] = 0;
    end
    m_act      = 0;
    m_gen      = 0;
    m_pending  = 0;
    m_ram_addr = '0;
    m_ram_lo   = '0;
  endtask

  // Word lookup through the active CAM, as the microcode note defines it
  function automatic logic [63:0] fetch_word(input logic [11:0] a, output bit patch);
    int s;
    s = m_act;
    for (int i = 0; i < CamN; i++) begin
      if (m_cam[s][i].valid && ((a ^ m_cam[s][i].addr) & ~m_cam[s][i].mask) == 0) begin
        logic [8:0] p;
        p = (m_cam[s][i].target & ~m_cam[s][i].mask[8:0]) | (a[8:0] & m_cam[s][i].mask[8:0]);
        p[1:0] = a[1:0];
        patch = 1;
        if (!m_ram_known[s][p]) $display("WARN: expansion reads unwritten patch word %0d", p);
        return m_ram[s][p];
      end
    end
    if (a[11]) begin
      patch = 1;
      return m_ram[s][a[8:0]];
    end
    patch = 0;
    return rom[a[10:0]];
  endfunction

  function automatic cfe_reg_t decode_sel9(input logic [8:0] sel, input logic [31:0] inst,
                                           input int offset);
    cfe_reg_t r;
    int       field;
    r = '0;
    if (sel[8:7] == 2'd0) return r;
    r.cls = cfe_rclass_e'(sel[8:7]);
    if (sel[6]) begin
      case (sel[1:0])
        2'd0: field = inst[11:7];
        2'd1: field = inst[19:15];
        2'd2: field = inst[24:20];
        default: field = inst[31:27];
      endcase
      if (sel[2]) field = (field + offset) % 32;
      r.idx = 6'(field);
    end else begin
      r.idx = sel[5:0];
    end
    return r;
  endfunction

  function automatic cfe_reg_t decode_sel5(input logic [4:0] sel, input logic [31:0] inst,
                                           input int offset);
    return decode_sel9({sel[4:3], 1'b1, 3'b000, sel[2:0]}, inst, offset);
  endfunction

  // Expected micro-ops of one routine. trap_words holds context words 3 to 1.
  task automatic expand(input cfe_seq_start_t s, input logic [95:0] trap_words, ref cfe_uop_t q[$]);
    logic [11:0] a;
    bit          first;
    int          guard;
    a     = s.entry;
    first = 1;
    guard = 0;
    forever begin
      logic [63:0] w;
      bit          patch;
      int          n;
      int          step;
      logic [ 1:0] seq;
      w    = fetch_word(a, patch);
      seq  = w[19:18];
      step = int'(w[15:14]);
      case (w[17:16])
        2'd1: n = int'(s.inst[31:29]) + 1;
        2'd2: n = int'(s.inst[17:15]) + 1;
        default: n = 1;
      endcase
      for (int k = 0; k < n; k++) begin
        cfe_uop_t u;
        int       offset;
        offset = k * step;
        u      = '0;
        u.unit = cfe_unit_e'(w[63:60]);
        u.op   = w[59:52];
        u.rd   = decode_sel9(w[51:43], s.inst, offset);
        u.rs1  = decode_sel9(w[42:34], s.inst, offset);
        u.rs2  = decode_sel9(w[33:25], s.inst, offset);
        u.rs3  = decode_sel5(w[24:20], s.inst, offset);
        case (w[13:12])
          2'd1: begin
            u.use_imm = 1;
            u.imm     = {{20{w[11]}}, w[11:0]};
          end
          2'd2: begin
            u.use_imm = 1;
            u.imm     = (w[1:0] == 2'd0) ? s.inst : trap_words[32*(int'(w[1:0])-1)+:32];
          end
          2'd3: begin
            u.use_imm = 1;
            u.imm     = 32'(offset);
          end
          default: ;
        endcase
        u.aux        = {s.inst[28:26], 5'(offset), 1'b0, s.inst[31:29], s.inst[25], s.inst[14:12]};
        u.pc         = s.pc;
        u.rvc        = s.rvc;
        u.ftq_idx    = s.ftq_idx;
        u.slot       = s.slot;
        u.first      = first && k == 0;
        u.last       = seq >= 2 && k == n - 1;
        u.serialize  = seq == 3 && u.last;
        u.from_rom   = !patch;
        u.from_patch = patch;
        u.gen        = GenW'(m_gen);
        q.push_back(u);
      end
      first = 0;
      if (seq >= 2) break;
      a = (seq == 1) ? w[11:0] : a + 12'd1;
      guard++;
      if (guard > 4096) begin
        fail("expansion does not end");
        break;
      end
    end
  endtask

  // Entry of the trap routine for a target privilege, interrupt flag and code
  function automatic logic [11:0] trap_entry(input bit to_s, input bit intr,
                                             input logic [3:0] code);
    return UcTrapBase + 12'(16 * int'({to_s, intr, code}));
  endfunction

  // EXPECTED STARTS AND THE QUEUE MODEL
  typedef struct {
    cfe_seq_start_t start;
    bit             trap;
    logic [95:0]    trap_words;
  } start_rec_t;

  start_rec_t           starts_q                                                         [$];
  cfe_uop_t             exp_q                                                            [$];
  bit                   in_routine = 0;
  bit                   cur_trap = 0;
  int                   routine_first_cycle = 0;
  int                   last_routine_cycles = 0;
  int                   last_routine_end = 0;
  int                   routine_uops = 0;
  logic          [11:0] rec_entry;
  bit                   rate_check = 0;  // every routine in ceil(n/4) cycles, none apart
  int                   rate_prev_end = 0;
  int                   routines_done = 0;
  int                   uops_seen = 0;
  int                   patch_uops_seen = 0;
  int                   patch_hit_events = 0;
  int                   commit_events = 0;
  int                   swaps_seen = 0;

  // Driver requests, consumed at the next falling edge
  int                   ready_pct = 100;
  bit                   req_flush = 0;
  bit                   req_redirect = 0;
  cfe_redirect_t        req_redirect_value;
  bit                   boundary_req = 0;
  bit                   boundary_sent = 0;
  bit                   boundary_prev = 0;
  bit                   ftq_flush_req = 0;
  bit                   hold_ready = 0;  // keep ready low (test control)

  // APB access seen at the clock edge
  bit                   apb_done = 0;
  logic                 apb_err_seen;
  logic          [31:0] apb_rdata_seen;

  function automatic bit apb_mapped(input logic [11:0] a);
    if (a[1:0] != 0) return 0;
    if (a inside {RegId, RegStatus, RegCommit, RegRamAddr, RegRamLo, RegRamHi}) return 1;
    if (a >= 12'h100 && a < 12'h200) return 1;
    if (a >= 12'h200 && a < 12'h280 && a[3:2] != 2'd3) return 1;
    return 0;
  endfunction

  // Expected APB outcome and its effect on the model, from the register note
  task automatic apb_model(input cfe_apb_req_t r, output bit err, output logic [31:0] rdata);
    int st;
    st    = 1 - m_act;
    err   = 0;
    rdata = '0;
    if (r.pprot[1]) err = 1;
    else if (r.pwrite && r.pstrb != StrbAll) err = 1;
    else if (!apb_mapped(r.paddr)) err = 1;
    else if (r.pwrite && (r.paddr == RegId || r.paddr == RegStatus)) err = 1;
    else if (r.pwrite && m_pending && r.paddr != RegCommit) err = 1;
    else if (r.pwrite && m_pending && r.paddr == RegCommit && r.pwdata[0]) err = 1;
    if (err) return;
    if (!r.pwrite) begin
      if (r.paddr == RegId) rdata = IdValue;
      else if (r.paddr == RegStatus) rdata = {16'h0, 8'(m_gen), 7'h0, m_pending};
      else if (r.paddr == RegRamAddr) rdata = 32'(m_ram_addr);
      else if (r.paddr == RegRamLo)
        rdata = m_ram_known[st][m_ram_addr] ? m_ram[st][m_ram_addr][31:0] : 'x;
      else if (r.paddr == RegRamHi)
        rdata = m_ram_known[st][m_ram_addr] ? m_ram[st][m_ram_addr][63:32] : 'x;
      else if (r.paddr[11:8] == 4'h1) begin
        cam_model_t e;
        e = m_cam[st][r.paddr[7:3]];
        if (!r.paddr[2]) rdata = {e.valid, e.detour, e.length, e.ret, 4'h0, e.addr};
        else rdata = {7'h0, e.target[8:2], e.addr[1:0], 4'h0, e.mask};
      end else if (r.paddr[11:8] == 4'h2) begin
        case (r.paddr[3:2])
          2'd0: rdata = m_enc_value[st][r.paddr[6:4]];
          2'd1: rdata = m_enc_mask[st][r.paddr[6:4]];
          default:
          rdata = {m_enc_entry[st][r.paddr[6:4]][31], 19'h0, m_enc_entry[st][r.paddr[6:4]][11:0]};
        endcase
      end
      return;
    end
    if (r.paddr == RegCommit && r.pwdata[0]) m_pending = 1;
    if (r.paddr == RegRamAddr) m_ram_addr = r.pwdata[8:0];
    if (r.paddr == RegRamLo) m_ram_lo = r.pwdata;
    if (r.paddr == RegRamHi) begin
      m_ram[st][m_ram_addr]       = {r.pwdata, m_ram_lo};
      m_ram_known[st][m_ram_addr] = 1;
      m_ram_addr                  = m_ram_addr + 9'd1;
    end
    if (r.paddr[11:8] == 4'h1) begin
      if (!r.paddr[2]) begin
        m_cam[st][r.paddr[7:3]].valid  = r.pwdata[31];
        m_cam[st][r.paddr[7:3]].detour = r.pwdata[30];
        m_cam[st][r.paddr[7:3]].length = r.pwdata[29:28];
        m_cam[st][r.paddr[7:3]].ret    = r.pwdata[27:16];
        m_cam[st][r.paddr[7:3]].addr   = r.pwdata[11:0];
      end else begin
        m_cam[st][r.paddr[7:3]].target = {r.pwdata[24:18], 2'b00};
        m_cam[st][r.paddr[7:3]].mask   = r.pwdata[11:0];
      end
    end
    if (r.paddr[11:8] == 4'h2) begin
      case (r.paddr[3:2])
        2'd0: m_enc_value[st][r.paddr[6:4]] = r.pwdata;
        2'd1: m_enc_mask[st][r.paddr[6:4]] = r.pwdata;
        default: m_enc_entry[st][r.paddr[6:4]] = r.pwdata;
      endcase
    end
  endtask

  // BACK-END MODEL OF TRAP ENTRY AND RETURN
  // Runs the delivered micro-ops on a few CSRs, so that the routines are also
  // checked against the privileged architecture and not only against the ROM image.
  localparam logic [11:0] CsrSstatus = 12'h100;
  localparam logic [11:0] CsrStvec = 12'h105;
  localparam logic [11:0] CsrSepc = 12'h141;
  localparam logic [11:0] CsrScause = 12'h142;
  localparam logic [11:0] CsrStval = 12'h143;
  localparam logic [11:0] CsrMstatus = 12'h300;
  localparam logic [11:0] CsrMtvec = 12'h305;
  localparam logic [11:0] CsrMepc = 12'h341;
  localparam logic [11:0] CsrMcause = 12'h342;
  localparam logic [11:0] CsrMtval = 12'h343;
  localparam logic [63:0] SstatusMask = 64'h0000_0000_0000_0122;  // SIE, SPIE, SPP
  localparam logic [63:0] StatusFields = 64'h0000_0000_0002_19AA;  // the xIE, xPIE, xPP and MPRV bits

  bit               exec_on = 0;
  logic      [63:0] x_reg       [64];
  logic      [63:0] x_csr       [logic [11:0]];
  cfe_priv_e        x_priv;
  logic      [63:0] x_pc;
  int               x_jumps = 0;

  function automatic logic [63:0] csr_read(input logic [11:0] a);
    if (a == CsrSstatus) return csr_read(CsrMstatus) & SstatusMask;
    return x_csr.exists(a) ? x_csr[a] : 64'h0;
  endfunction

  function automatic void csr_write(input logic [11:0] a, input logic [63:0] v);
    if (a == CsrSstatus)
      x_csr[CsrMstatus] = (csr_read(CsrMstatus) & ~SstatusMask) | (v & SstatusMask);
    else x_csr[a] = v;
  endfunction

  function automatic logic [63:0] reg_read(input cfe_reg_t r);
    return (r.cls == RegInt) ? x_reg[r.idx] : 64'h0;
  endfunction

  task automatic execute(input cfe_uop_t u);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] result;
    bit          write;
    a      = reg_read(u.rs1);
    b      = reg_read(u.rs2);
    result = a;
    write  = 1;
    case ({
      u.unit, u.op
    })
      {UnitAlu, 8'hC1} : result = {{32{u.imm[31]}}, u.imm};
      {UnitAlu, 8'hC2} : result = 64'(u.pc);
      {
        UnitAlu, 8'hC3
      } : begin
        if (u.imm[1:0] == 2'd3) begin
          result[7]     = a[3];
          result[3]     = 1'b0;
          result[12:11] = x_priv;
        end else begin
          result[5] = a[1];
          result[1] = 1'b0;
          result[8] = x_priv[0];
        end
      end
      {
        UnitAlu, 8'hC4
      } : begin
        result[3]     = a[7];
        result[7]     = 1'b1;
        result[12:11] = PrivU;
        if (a[12:11] != PrivM) result[17] = 1'b0;
      end
      {
        UnitAlu, 8'hC5
      } : begin
        result[1]  = a[5];
        result[5]  = 1'b1;
        result[8]  = 1'b0;
        result[17] = 1'b0;
      end
      {UnitAlu, 8'hC6} : result = {u.imm[31], 32'b0, u.imm[30:0]};
      {UnitAlu, 8'hC7} : result = {u.imm, a[31:0]};
      {
        UnitAlu, 8'hC8
      } :
      result = {a[63:2], 2'b00} + ((a[1:0] == 2'd1 && b[63]) ? {b[61:0], 2'b00} : 64'h0);
      {UnitCsr, 8'hC0} : result = csr_read(u.imm[11:0]);
      {
        UnitCsr, 8'hC1
      } : begin
        csr_write(u.imm[11:0], a);
        write = 0;
      end
      {
        UnitSystem, 8'hC1
      } : begin
        x_pc   = a;
        x_priv = cfe_priv_e'(u.imm[1:0]);
        x_jumps++;
        write = 0;
      end
      {
        UnitSystem, 8'hC0
      } : begin
        x_pc   = a;
        x_priv = (u.imm[1:0] == 2'd3) ? cfe_priv_e'(b[12:11]) : cfe_priv_e'({1'b0, b[8]});
        x_jumps++;
        write = 0;
      end
      default: begin
        fail($sformatf("back-end model has no operation unit %0d op %02h", u.unit, u.op));
        write = 0;
      end
    endcase
    if (write && u.rd.cls == RegInt) x_reg[u.rd.idx] = result;
  endtask

  // Micro-op check against the expansion
  task automatic check_uop(input cfe_uop_t u);
    cfe_uop_t e;
    uops_seen++;
    if (u.from_patch) patch_uops_seen++;
    if (!in_routine) begin
      start_rec_t rec;
      if (!u.first) begin
        fail($sformatf("micro-op without an open routine: unit %0d op %0h", u.unit, u.op));
        return;
      end
      if (starts_q.size() == 0) begin
        fail("routine with no start");
        return;
      end
      rec = starts_q.pop_front();
      exp_q.delete();
      expand(rec.start, rec.trap_words, exp_q);
      in_routine          = 1;
      cur_trap            = rec.trap;
      routine_first_cycle = cycle;
      routine_uops        = 0;
      rec_entry           = rec.start.entry;
    end
    checks++;
    routine_uops++;
    if (exp_q.size() == 0) begin
      fail("more micro-ops than the expansion");
      return;
    end
    e = exp_q.pop_front();
    if (u !== e) begin
      fail($sformatf("micro-op mismatch\n  seen     %p\n  expected %p", u, e));
    end
    if (exec_on) execute(u);
    if (u.last) begin
      if (exp_q.size() != 0)
        fail($sformatf("routine ended with %0d micro-ops missing", exp_q.size()));
      in_routine          = 0;
      last_routine_cycles = cycle - routine_first_cycle + 1;
      last_routine_end    = cycle;
      if (rate_check) begin
        checks++;
        if (last_routine_cycles != (routine_uops + 3) / 4)
          fail($sformatf(
               "routine 0x%03h: %0d micro-ops in %0d cycles",
               rec_entry,
               routine_uops,
               last_routine_cycles
               ));
        if (rate_prev_end != 0 && routine_first_cycle != rate_prev_end + 1)
          fail($sformatf(
               "routine 0x%03h began %0d cycles after the previous one ended",
               rec_entry,
               routine_first_cycle - rate_prev_end
               ));
        rate_prev_end = cycle;
      end
      routines_done++;
    end
  endtask

  task automatic drop_on_flush(input bit all);
    start_rec_t keep[$];
    if (in_routine && (all || !(cur_trap || seq_keep))) begin
      in_routine = 0;
      exp_q.delete();
    end
    foreach (starts_q[i]) if (!all && starts_q[i].trap) keep.push_back(starts_q[i]);
    starts_q = keep;
  endtask

  // MONITOR
  always @(posedge clk_i) begin
    if (rst_ni) begin
      bit exp_swap;
      exp_swap = m_pending && (boundary_prev || redirect.valid);
      boundary_prev = commit_boundary;
      if (patch_swap !== exp_swap)
        fail($sformatf("patch_swap %0b, expected %0b", patch_swap, exp_swap));

      // APB
      if (apb_req.psel && apb_req.penable && apb_resp.pready) begin
        bit          err;
        logic [31:0] rdata;
        apb_model(apb_req, err, rdata);
        checks++;
        if (apb_resp.pslverr !== err)
          fail($sformatf(
               "APB %s %03h: pslverr %0b, expected %0b",
               apb_req.pwrite ? "write" : "read",
               apb_req.paddr,
               apb_resp.pslverr,
               err
               ));
        if (!apb_req.pwrite && !err && !$isunknown(rdata) && apb_resp.prdata !== rdata)
          fail($sformatf("APB read %03h: %08h, expected %08h", apb_req.paddr, apb_resp.prdata, rdata
               ));
        if ((apb_req.pwrite || err) && apb_resp.prdata !== '0) fail("prdata not 0");
        apb_err_seen   = apb_resp.pslverr;
        apb_rdata_seen = apb_resp.prdata;
        apb_done       = 1;
      end

      for (int i = 0; i < EncMatchN; i++) begin
        if (enc_match[i].valid !== m_enc_entry[m_act][i][31] ||
            enc_match[i].entry !== m_enc_entry[m_act][i][11:0] ||
            enc_match[i].value !== m_enc_value[m_act][i] || enc_match[i].mask !== m_enc_mask[m_act][i])
          fail($sformatf(
               "encoding match %0d differs from the active image: %p vs %h %h %h",
               i,
               enc_match[i],
               m_enc_value[m_act][i],
               m_enc_mask[m_act][i],
               m_enc_entry[m_act][i]
               ));
      end

      if (exp_swap) begin
        m_act     = 1 - m_act;
        m_gen     = (m_gen + 1) % 256;
        m_pending = 0;
        swaps_seen++;
        boundary_sent = 0;
        if (!redirect.valid) ftq_flush_req = 1;
      end

      // micro-ops taken by the queue, also in a flush that keeps the routine
      if (seq_valid && seq_ready && (!flush.valid || seq_keep) && !redirect.valid) begin
        for (int l = 0; l < SeqLanes; l++) begin
          if (seq_group.valid[l]) check_uop(seq_group.uop[l]);
        end
      end

      if (events.patch_hit) patch_hit_events++;
      if (events.commit) commit_events++;

      // starts, in handshake order, before a flush or redirect of the same cycle drops them
      if (uc_valid && uc_ready) begin
        start_rec_t rec;
        rec.start      = uc_start;
        rec.trap       = 0;
        rec.trap_words = '0;
        starts_q.push_back(rec);
      end
      if (dec_valid && dec_ready) begin
        start_rec_t rec;
        rec.start      = dec_start;
        rec.trap       = 0;
        rec.trap_words = '0;
        starts_q.push_back(rec);
      end

      if (redirect.valid) begin
        drop_on_flush(1);
        if (redirect.kind == RedirException) begin
          start_rec_t rec;
          rec.start = '0;
          rec.start.entry =
              trap_entry(redirect.trap_priv == PrivS, redirect.trap_intr, redirect.trap);
          rec.trap_words = {redirect.trap_value, redirect.trap_intr, 27'b0, redirect.trap};
          rec.start.pc = redirect.target;
          rec.start.rvc = redirect.rvc;
          rec.start.ftq_idx = redirect.ftq_idx;
          rec.start.slot = redirect.slot;
          rec.trap = 1;
          starts_q.push_back(rec);
        end
      end else if (flush.valid) begin
        drop_on_flush(0);
      end

      // boundary, as the queue raises it
      if (m_pending && idle && !in_routine && !boundary_sent && !redirect.valid) begin
        boundary_req = 1;
      end
    end
  end

  // The queue shows a routine once more than ShowLimit of its micro-ops are
  // written, and keeps keep_i high from the next cycle until its last is written.
  localparam int unsigned ShowLimit = Cfg.uop_queue_entries - SeqLanes;

  bit keep_next = 0;
  int keep_cycles = 0;

  always @(posedge clk_i) begin
    #1;
    keep_next = rst_ni && in_routine && (routine_uops > ShowLimit);
  end

  // DRIVER
  always @(negedge clk_i) begin
    seq_keep <= keep_next;
    if (seq_keep) keep_cycles++;
    seq_ready       <= !hold_ready && ($urandom_range(99) < ready_pct);
    commit_boundary <= 1'b0;
    flush           <= '0;
    redirect        <= '0;
    if (boundary_req) begin
      commit_boundary <= 1'b1;
      boundary_req  = 0;
      boundary_sent = 1;
    end
    if (req_redirect) begin
      redirect <= req_redirect_value;
      req_redirect = 0;
    end else if (ftq_flush_req || req_flush) begin
      flush.valid <= 1'b1;
      flush.src   <= ftq_flush_req ? FlushPatch : FlushPredecode;
      ftq_flush_req = 0;
      req_flush = 0;
    end
  end

  // APB TASKS
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [2:0] prot, output bit err,
                            output logic [31:0] rdata);
    @(negedge clk_i);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = data;
    apb_req.pstrb   = write ? strb : 4'b0000;
    apb_req.pprot   = prot;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    apb_done        = 0;
    while (!apb_done) @(negedge clk_i);
    err             = apb_err_seen;
    rdata           = apb_rdata_seen;
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    bit          err;
    logic [31:0] rdata;
    apb_access(1, addr, data, StrbAll, ProtSecure, err, rdata);
    if (err) fail($sformatf("unexpected pslverr on write %03h", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_access(0, addr, '0, '0, ProtSecure, err, data);
    if (err) fail($sformatf("unexpected pslverr on read %03h", addr));
  endtask

  task automatic expect_err(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [2:0] prot, input string what);
    bit          err;
    logic [31:0] rdata;
    apb_access(write, addr, data, strb, prot, err, rdata);
    checks++;
    if (!err) fail($sformatf("no pslverr for %s", what));
  endtask

  // PATCH HELPERS
  task automatic stage_word(input int index, input logic [63:0] word);
    apb_write(RegRamAddr, 32'(index));
    apb_write(RegRamLo, word[31:0]);
    apb_write(RegRamHi, word[63:32]);
  endtask

  task automatic stage_cam(input int i, input logic [11:0] addr, input logic [8:0] target,
                           input logic [11:0] mask, input bit detour, input int length,
                           input logic [11:0] ret);
    apb_write(12'h100 + 12'(8 * i), {1'b1, detour, 2'(length - 1), ret, 4'h0, addr});
    apb_write(12'h104 + 12'(8 * i), {7'h0, target, 4'h0, mask});
  endtask

  task automatic clear_staging();
    for (int i = 0; i < CamN; i++) apb_write(12'h100 + 12'(8 * i), '0);
    for (int i = 0; i < EncMatchN; i++) apb_write(12'h208 + 12'(16 * i), '0);
  endtask

  task automatic commit_and_wait();
    logic [31:0] status;
    int          guard;
    apb_write(RegCommit, 32'h1);
    guard = 0;
    do begin
      apb_read(RegStatus, status);
      guard++;
    end while (status[0] && guard < 200);
    if (status[0]) fail("commit never completed");
  endtask

  // Word builder for patch words, in the microcode note's format
  function automatic logic [63:0] uword(input int unit, input int op, input logic [8:0] rd,
                                        input logic [8:0] rs1, input int seq, input int imm_sel,
                                        input logic [11:0] value);
    logic [63:0] w;
    w = '0;
    w[63:60] = 4'(unit);
    w[59:52] = 8'(op);
    w[51:43] = rd;
    w[42:34] = rs1;
    w[19:18] = 2'(seq);
    w[13:12] = 2'(imm_sel);
    w[11:0] = value;
    return w;
  endfunction

  localparam logic [8:0] SelTemp3 = {2'd1, 1'b0, 6'd35};
  localparam logic [8:0] SelTemp4 = {2'd1, 1'b0, 6'd36};

  // START TASKS
  // The monitor records the start at its handshake
  task automatic send_start(input bit use_uc, input cfe_seq_start_t s);
    @(negedge clk_i);
    if (use_uc) begin
      uc_valid = 1'b1;
      uc_start = s;
    end else begin
      dec_valid = 1'b1;
      dec_start = s;
    end
    forever begin
      @(posedge clk_i);
      if (use_uc ? uc_ready : dec_ready) break;
    end
    @(negedge clk_i);
    if (use_uc) uc_valid = 1'b0;
    else dec_valid = 1'b0;
  endtask

  // A start offered for at most limit cycles, for one that a flush drops anyway
  task automatic offer_start(input bit use_uc, input cfe_seq_start_t s, input int limit);
    @(negedge clk_i);
    if (use_uc) begin
      uc_valid = 1'b1;
      uc_start = s;
    end else begin
      dec_valid = 1'b1;
      dec_start = s;
    end
    for (int i = 0; i < limit; i++) begin
      @(posedge clk_i);
      if (use_uc ? uc_ready : dec_ready) break;
    end
    @(negedge clk_i);
    if (use_uc) uc_valid = 1'b0;
    else dec_valid = 1'b0;
  endtask

  function automatic cfe_seq_start_t make_start(input logic [11:0] entry, input logic [31:0] inst);
    cfe_seq_start_t s;
    s.entry   = entry;
    s.inst    = inst;
    s.pc      = {$urandom(), $urandom()} & {{(VaW - 1) {1'b1}}, 1'b0};
    s.rvc     = 1'($urandom());
    s.ftq_idx = 6'($urandom());
    s.slot    = 4'($urandom());
    return s;
  endfunction

  task automatic wait_done(input int count, input string what);
    int guard;
    guard = 0;
    while ((routines_done < count || !idle || starts_q.size() != 0) && guard < TimeoutCycles) begin
      @(posedge clk_i);
      guard++;
    end
    if (guard >= TimeoutCycles)
      fail($sformatf("timeout waiting for %s (%0d of %0d routines)", what, routines_done, count));
    @(negedge clk_i);
  endtask

  // Requests are set just after a rising edge, so the driver acts on them at the next falling edge
  task automatic after_edge();
    @(posedge clk_i);
    #1;
  endtask

  task automatic request_flush();
    after_edge();
    req_flush = 1;
  endtask

  task automatic send_redirect_value(input cfe_redirect_t r);
    after_edge();
    req_redirect_value = r;
    req_redirect       = 1;
    after_edge();
  endtask

  function automatic cfe_redirect_t trap_redirect(input cfe_priv_e priv, input bit intr,
                                                  input logic [3:0] code, input logic [63:0] value);
    cfe_redirect_t r;
    r            = '0;
    r.valid      = 1'b1;
    r.kind       = RedirException;
    r.trap       = cfe_trap_e'(code);
    r.trap_intr  = intr;
    r.trap_priv  = priv;
    r.trap_value = value;
    r.target     = {$urandom(), $urandom()} & {{(VaW - 1) {1'b1}}, 1'b0};
    r.ftq_idx    = 6'($urandom());
    r.slot       = 4'($urandom());
    r.rvc        = 1'($urandom());
    return r;
  endfunction

  // Random target privilege, interrupt flag and trap value
  task automatic send_redirect(input cfe_redir_kind_e kind, input cfe_trap_e trap);
    cfe_redirect_t r;
    r            = '0;
    r.valid      = 1'b1;
    r.kind       = kind;
    r.trap       = trap;
    r.trap_intr  = 1'($urandom());
    r.trap_priv  = ($urandom_range(1) == 0) ? PrivS : PrivM;
    r.trap_value = {$urandom(), $urandom()};
    r.target     = {$urandom(), $urandom()} & {{(VaW - 2) {1'b1}}, 2'b00};
    r.ftq_idx    = 6'($urandom());
    r.slot       = 4'($urandom());
    r.rvc        = 1'($urandom());
    send_redirect_value(r);
  endtask

  // Cycles of one routine from its start to its last micro-op, rename always ready
  task automatic measure(input logic [11:0] entry, output int cycles);
    int done;
    int started;
    ready_pct = 100;
    done = routines_done;
    send_start(0, make_start(entry, $urandom()));
    started = cycle;
    wait_done(done + 1, "measured routine");
    cycles = last_routine_end - started;
  endtask

  // Jump patch from w1 of routine 0x420 to q and back to w2, with the CAM entry's
  // detour fields as given
  task automatic measure_jump_patch(input bit detour, input int length, input logic [11:0] ret,
                                    output int cycles);
    clear_staging();
    stage_word(9'h005, rom[12'h421] & ~64'h0000_0000_000C_0FFF | 64'h0000_0000_0004_0806);
    stage_word(9'h006, uword(0, 8'hC1, SelTemp3, 9'h0, 1, 0, 12'h422));
    stage_cam(0, 12'h421, 9'h005, 12'h000, detour, length, ret);
    commit_and_wait();
    measure(12'h420, cycles);
  endtask

  // One start per cycle on the micro-op cache port
  task automatic stream_starts(input logic [11:0] entries[$]);
    foreach (entries[i]) begin
      @(negedge clk_i);
      uc_valid = 1'b1;
      uc_start = make_start(entries[i], $urandom());
      forever begin
        @(posedge clk_i);
        if (uc_ready) break;
      end
    end
    @(negedge clk_i);
    uc_valid = 1'b0;
  endtask

  localparam logic [UaddrW-1:0] Entries[15] = '{
      UcVlseg,
      UcVlsseg,
      UcVlxseg,
      UcVsseg,
      UcVssseg,
      UcVsxseg,
      UcVlr,
      UcVsr,
      UcVmvr,
      UcMret,
      UcSret,
      UcFence,
      UcFenceI,
      UcSfenceVma,
      UcCsrSerial
  };

  // Reset release with an APB read whose setup phase is in the release cycle
  task automatic release_with_access();
    rst_ni          = 1'b1;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b0;
    apb_req.paddr   = RegId;
    apb_req.pprot   = ProtSecure;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    apb_done        = 0;
    @(posedge clk_i);
    #1;
    checks++;
    if (!apb_done) fail("first access after reset took a wait state");
    else if (apb_rdata_seen !== IdValue) fail("first access after reset read a wrong ID");
    @(negedge clk_i);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  // STRESS PROCESSES
  bit stress_done = 0;
  int port_finished = 0;

  task automatic port_driver(input bit use_uc, input int count);
    for (int i = 0; i < count; i++) begin
      repeat ($urandom_range(6)) @(negedge clk_i);
      send_start(use_uc, make_start(
                 ($urandom_range(
                     3
                 ) == 0) ? UcTrapBase + 12'(16 * $urandom_range(
                     15
                 )) : Entries[$urandom_range(
                     14
                 )],
                 $urandom()
                 ));
    end
    port_finished++;
  endtask

  task automatic event_driver();
    while (port_finished < 2) begin
      int pick;
      repeat ($urandom_range(60, 8)) @(negedge clk_i);
      ready_pct = $urandom_range(100, 20);
      pick = $urandom_range(9);
      if (pick < 3) begin
        request_flush();
      end else if (pick < 5) begin
        send_redirect(RedirMispredict, TrapIllegal);
      end else if (pick < 7) begin
        send_redirect(RedirException, cfe_trap_e'($urandom_range(15)));
      end else begin
        logic [11:0] a;
        int          p;
        while (commit_pending) @(negedge clk_i);
        a = 12'h040 + 12'($urandom_range(16 * 15 - 1));
        p = $urandom_range(3);
        stage_word(9'h180 + 9'(4 * p) + 9'(a[1:0]),
                   (rom[a] & ~(64'hFF << 52) & ~(64'h3 << 14)) | (64'(8'($urandom())) << 52) |
                       (64'(2'($urandom())) << 14));
        stage_cam(8 + p, a, 9'h180 + 9'(4 * p) + 9'(a[1:0]), 12'h000, 0, 1, 12'h000);
        apb_write(RegCommit, 32'h1);
      end
    end
  endtask

  task automatic wait_idle(input string what);
    int guard;
    int quiet;
    guard = 0;
    quiet = 0;
    while (quiet < 8 && guard < TimeoutCycles) begin
      @(posedge clk_i);
      guard++;
      if (idle && !commit_pending && starts_q.size() == 0 && !in_routine) quiet++;
      else quiet = 0;
    end
    if (guard >= TimeoutCycles) fail($sformatf("timeout waiting for %s", what));
    @(negedge clk_i);
  endtask

  // TRAP ENTRY AND RETURN CASES
  // The expected state follows the privileged architecture: xepc, xcause, xtval,
  // xPIE, xIE and xPP, and the handler address, vectored for interrupts only.
  task automatic trap_case(input string what, input cfe_priv_e from, input cfe_priv_e to,
                           input bit intr, input logic [3:0] code, input logic [1:0] mode);
    cfe_redirect_t        r;
    logic          [63:0] status;
    logic          [63:0] expect_status;
    logic          [63:0] tvec;
    logic          [63:0] expect_pc;
    bit                   to_s;
    int                   done;
    to_s   = to == PrivS;
    r      = trap_redirect(to, intr, code, intr ? 64'h0 : {$urandom(), $urandom()});
    status = {$urandom(), $urandom()} & StatusFields;
    tvec   = ({$urandom(), $urandom()} & ~64'h3) | 64'(mode);
    x_csr.delete();
    x_csr[CsrMstatus] = status;
    x_csr[to_s?CsrStvec : CsrMtvec] = tvec;
    x_priv = from;
    x_jumps = 0;
    exec_on = 1;
    ready_pct = 70;
    done = routines_done;
    send_redirect_value(r);
    wait_done(done + 1, what);
    exec_on = 0;

    expect_status = status;
    if (to_s) begin
      expect_status[5] = status[1];
      expect_status[1] = 1'b0;
      expect_status[8] = from[0];
    end else begin
      expect_status[7]     = status[3];
      expect_status[3]     = 1'b0;
      expect_status[12:11] = from;
    end
    expect_pc = {tvec[63:2], 2'b00} + ((intr && mode == 2'd1) ? 64'(code) << 2 : 64'h0);
    checks++;
    if (x_jumps != 1 || x_priv != to || x_pc !== expect_pc)
      fail($sformatf(
           "%s: handler %h in privilege %0d after %0d jumps, expected %h in %0d",
           what,
           x_pc,
           x_priv,
           x_jumps,
           expect_pc,
           to
           ));
    if (csr_read(to_s ? CsrSepc : CsrMepc) !== 64'(r.target))
      fail($sformatf("%s: xepc %h, expected %h", what, csr_read(to_s ? CsrSepc : CsrMepc), r.target
           ));
    if (csr_read(to_s ? CsrScause : CsrMcause) !== {intr, 59'h0, code})
      fail($sformatf("%s: xcause %h", what, csr_read(to_s ? CsrScause : CsrMcause)));
    if (csr_read(to_s ? CsrStval : CsrMtval) !== r.trap_value)
      fail($sformatf(
           "%s: xtval %h, expected %h", what, csr_read(to_s ? CsrStval : CsrMtval), r.trap_value));
    if (csr_read(CsrMstatus) !== expect_status)
      fail($sformatf("%s: mstatus %h, expected %h", what, csr_read(CsrMstatus), expect_status));
    if (x_csr.exists(
            to_s ? CsrMepc : CsrSepc
        ) || x_csr.exists(
            to_s ? CsrMcause : CsrScause
        ) || x_csr.exists(
            to_s ? CsrMtval : CsrStval
        ))
      fail($sformatf("%s: the other privilege's trap CSRs were written", what));
  endtask

  task automatic return_case(input string what, input bit is_mret, input cfe_priv_e back);
    logic [63:0] status;
    logic [63:0] expect_status;
    logic [63:0] epc;
    int          done;
    status = {$urandom(), $urandom()} & StatusFields;
    if (is_mret) status[12:11] = back;
    else status[8] = back[0];
    epc = {$urandom(), $urandom()} & ~64'h1;
    x_csr.delete();
    x_csr[CsrMstatus] = status;
    x_csr[is_mret?CsrMepc : CsrSepc] = epc;
    x_priv = is_mret ? PrivM : PrivS;
    x_jumps = 0;
    exec_on = 1;
    ready_pct = 70;
    done = routines_done;
    send_start($urandom_range(1), make_start(
               is_mret ? UcMret : UcSret, is_mret ? 32'h3020_0073 : 32'h1020_0073));
    wait_done(done + 1, what);
    exec_on = 0;

    expect_status = status;
    if (is_mret) begin
      expect_status[3]     = status[7];
      expect_status[7]     = 1'b1;
      expect_status[12:11] = PrivU;
      if (back != PrivM) expect_status[17] = 1'b0;
    end else begin
      expect_status[1]  = status[5];
      expect_status[5]  = 1'b1;
      expect_status[8]  = 1'b0;
      expect_status[17] = 1'b0;
    end
    checks++;
    if (x_jumps != 1 || x_priv != back || x_pc !== epc)
      fail($sformatf(
           "%s: return to %h in privilege %0d, expected %h in %0d", what, x_pc, x_priv, epc, back));
    if (csr_read(CsrMstatus) !== expect_status)
      fail($sformatf("%s: mstatus %h, expected %h", what, csr_read(CsrMstatus), expect_status));
  endtask

  // TESTS
  int base_cycles;
  int inplace_cycles;
  int block_cycles;
  int detour_cycles;
  int detour_span;  // first to last micro-op of the 14 micro-ops
  int nodetour_cycles;
  int count_cycles;
  int wrong_hint_cycles;

  initial begin
    logic [31:0] rdata;
    bit          err;
    int          done;
    int          patch_before;

    apb_req   = '0;
    dec_valid = 1'b0;
    uc_valid  = 1'b0;
    dec_start = '0;
    uc_start  = '0;
    model_reset();
    repeat (4) @(negedge clk_i);

    release_with_access();

    apb_read(RegStatus, rdata);
    if (rdata !== 32'h0) fail("STATUS not 0 after reset");

    // ROM ROUTINES WITH BACKPRESSURE
    for (int pass = 0; pass < 3; pass++) begin
      ready_pct = (pass == 0) ? 100 : (pass == 1) ? 50 : 20;
      for (int e = 0; e < 15; e++) begin
        done = routines_done;
        send_start(pass[0] ^ e[0], make_start(Entries[e], $urandom()));
        wait_done(done + 1, "ROM routine");
      end
      for (int c = 0; c < 64; c++) begin
        done = routines_done;
        send_start(c[0], make_start(UcTrapBase + 12'(16 * c), $urandom()));
        wait_done(done + 1, "trap routine");
      end
    end
    $display("ROM routines: %0d routines, %0d micro-ops checked", routines_done, uops_seen);

    // RATE
    // One start per cycle with rename ready: each routine leaves in ceil(n/4)
    // consecutive cycles, right after the one before it.
    begin
      logic [11:0] burst[$];
      for (int i = 0; i < 200; i++) begin
        burst.push_back(($urandom_range(3) == 0) ? UcTrapBase + 12'(16 * $urandom_range(63
                        )) : Entries[$urandom_range(14)]);
      end
      ready_pct     = 100;
      done          = routines_done;
      rate_check    = 1;
      rate_prev_end = 0;
      stream_starts(burst);
      wait_done(done + 200, "routines at full rate");
      rate_check = 0;
      $display("rate: %0d routines, each in ceil(n/4) cycles with none between", 200);
    end

    // back-to-back starts from both ports
    ready_pct = 70;
    done = routines_done;
    for (int i = 0; i < 20; i++)
    send_start(i[0], make_start(Entries[$urandom_range(14)], $urandom()));
    wait_done(done + 20, "back-to-back routines");

    // trap entry from exception redirects
    ready_pct = 60;
    for (int c = 0; c < 16; c += 3) begin
      done = routines_done;
      send_redirect(RedirException, cfe_trap_e'(c));
      wait_done(done + 1, "exception trap routine");
    end

    // abandon by flush and by redirect in mid-routine
    ready_pct = 30;
    send_start(0, make_start(UcVlseg, 32'he000_0000));
    repeat (6) @(negedge clk_i);
    request_flush();
    repeat (3) @(negedge clk_i);
    send_start(1, make_start(UcVlr, 32'he000_0000));
    repeat (5) @(negedge clk_i);
    send_redirect(RedirMispredict, TrapIllegal);
    repeat (3) @(negedge clk_i);
    checks++;
    if (!idle || seq_valid) fail("routine not abandoned by redirect");
    done = routines_done;
    send_start(0, make_start(UcSret, $urandom()));
    wait_done(done + 1, "routine after abandon");

    // a flush does not drop the trap routine of an exception
    done = routines_done;
    send_redirect(RedirException, TrapEcallU);
    req_flush = 1;  // the flush the FTQ raises after the redirect
    wait_done(done + 1, "trap routine across a flush");

    // flushes while the trap routine is in every stage
    for (int delay = 1; delay < 8; delay++) begin
      ready_pct = 30;
      done = routines_done;
      send_redirect(RedirException, TrapBreakpoint);
      repeat (delay) @(negedge clk_i);
      request_flush();
      wait_done(done + 1, "trap routine across a late flush");
    end

    // TRAP ENTRY AND RETURN
    trap_case("ecall from U, not delegated", PrivU, PrivM, 0, TrapEcallU, 2'd0);
    trap_case("page fault from U, delegated", PrivU, PrivS, 0, TrapLoadPage, 2'd0);
    trap_case("illegal instruction from S, delegated", PrivS, PrivS, 0, TrapIllegal, 2'd1);
    trap_case("breakpoint in M, vectored mtvec", PrivM, PrivM, 0, TrapBreakpoint, 2'd1);
    trap_case("page fault from S, not delegated", PrivS, PrivM, 0, TrapInstPage, 2'd0);
    trap_case("timer interrupt to M, direct", PrivS, PrivM, 1, 4'd7, 2'd0);
    trap_case("external interrupt to M, vectored", PrivU, PrivM, 1, 4'd11, 2'd1);
    trap_case("timer interrupt to S, vectored", PrivU, PrivS, 1, 4'd5, 2'd1);
    trap_case("external interrupt to S, direct", PrivS, PrivS, 1, 4'd9, 2'd0);
    trap_case("software interrupt in M, vectored", PrivM, PrivM, 1, 4'd3, 2'd1);
    for (int i = 0; i < 24; i++) begin
      cfe_priv_e from;
      cfe_priv_e to;
      from = ($urandom_range(2) == 0) ? PrivU : ($urandom_range(1) == 0) ? PrivS : PrivM;
      to   = (from != PrivM && $urandom_range(1) == 0) ? PrivS : PrivM;
      trap_case("random trap", from, to, 1'($urandom()), 4'($urandom()), 2'($urandom_range(1)));
    end
    return_case("mret to U", 1, PrivU);
    return_case("mret to S", 1, PrivS);
    return_case("mret to M", 1, PrivM);
    return_case("sret to U", 0, PrivU);
    return_case("sret to S", 0, PrivS);

    // PSLVERR CASES, EACH WITH NO EFFECT
    ready_pct = 100;
    apb_write(RegRamAddr, 32'd17);
    expect_err(1, RegRamAddr, 32'd99, StrbAll, ProtNonSecure, "non-secure write");
    expect_err(0, RegId, '0, '0, ProtNonSecure, "non-secure read");
    expect_err(1, RegRamAddr, 32'd99, 4'b0111, ProtSecure, "partial strobe");
    expect_err(1, RegRamAddr, 32'd99, 4'b0000, ProtSecure, "empty strobe");
    expect_err(1, 12'h00C, 32'd99, StrbAll, ProtSecure, "unmapped write 0x00C");
    expect_err(0, 12'h01C, '0, '0, ProtSecure, "unmapped read 0x01C");
    expect_err(0, 12'h20C, '0, '0, ProtSecure, "unmapped read 0x20C");
    expect_err(1, 12'h280, 32'd1, StrbAll, ProtSecure, "unmapped write 0x280");
    expect_err(0, 12'h011, '0, '0, ProtSecure, "unaligned read");
    expect_err(1, RegId, 32'd1, StrbAll, ProtSecure, "write to ID");
    expect_err(1, RegStatus, 32'd1, StrbAll, ProtSecure, "write to STATUS");
    expect_err(1, 12'h100, 32'h8000_0041, StrbAll, ProtNonSecure, "non-secure CAM write");
    apb_read(RegRamAddr, rdata);
    if (rdata !== 32'd17) fail("RAM_ADDR changed by a failed access");
    apb_read(12'h100, rdata);
    if (rdata !== 32'd0) fail("CAM changed by a failed access");

    // staging read-back
    stage_word(40, 64'h0123_4567_89ab_cdef);
    apb_write(RegRamAddr, 32'd40);
    apb_read(RegRamLo, rdata);
    apb_read(RegRamHi, rdata);

    // staging writes and a second commit while a commit is pending
    hold_ready = 1;
    send_start(0, make_start(UcMret, $urandom()));
    repeat (6) @(negedge clk_i);
    apb_write(RegCommit, 32'h1);
    apb_read(RegStatus, rdata);
    if (!rdata[0]) fail("commit not pending while a routine is stalled");
    expect_err(1, RegRamAddr, 32'd5, StrbAll, ProtSecure, "RAM_ADDR write while pending");
    expect_err(1, RegRamLo, 32'd5, StrbAll, ProtSecure, "RAM_DATA_LO write while pending");
    expect_err(1, RegRamHi, 32'd5, StrbAll, ProtSecure, "RAM_DATA_HI write while pending");
    expect_err(1, 12'h108, 32'h8000_0001, StrbAll, ProtSecure, "CAM write while pending");
    expect_err(1, 12'h210, 32'h1, StrbAll, ProtSecure, "encoding match write while pending");
    expect_err(1, RegCommit, 32'h1, StrbAll, ProtSecure, "second commit");
    apb_write(RegCommit, 32'h0);
    apb_read(12'h108, rdata);
    if (rdata !== 32'd0) fail("CAM written while pending");
    hold_ready = 0;
    wait_done(routines_done, "stalled routine");
    repeat (5) @(negedge clk_i);
    apb_read(RegStatus, rdata);
    if (rdata[0] || rdata[15:8] !== 8'd1) fail($sformatf("STATUS %08h after commit", rdata));

    // PATCH COST MEASUREMENTS
    // Trap routine of an illegal instruction taken in M: 13 aligned words at 0x420 to 0x42C.
    clear_staging();
    commit_and_wait();
    measure(12'h420, base_cycles);

    // in-place single word: w3 replaced by another micro-op, and an
    // encoding-match entry to check the active copy
    clear_staging();
    apb_write(12'h230, 32'h0000_707F);
    apb_write(12'h234, 32'h0000_7000);
    apb_write(12'h238, 32'h8000_0820);
    stage_word(9'h007, uword(0, 8'hC1, SelTemp3, 9'h0, 0, 1, 12'h0AB));
    stage_cam(0, 12'h423, 9'h007, 12'h000, 0, 1, 12'h000);
    commit_and_wait();
    measure(12'h420, inplace_cycles);

    // in-place block: w4 to w7 (mask 3) mapped to patch words 0x10 to 0x13
    clear_staging();
    for (int i = 0; i < 3; i++)
    stage_word(9'h010 + i, uword(0, 8'hC1, SelTemp4, 9'h0, 0, 1, 12'(i)));
    stage_word(9'h013, uword(13, 8'hC1, 9'h0, 9'h0, 0, 1, 12'h305));
    stage_word(9'h015, uword(0, 8'hC0, SelTemp4, SelTemp3, 0, 0, 12'h000));
    stage_cam(0, 12'h425, 9'h015, 12'h000, 0, 1, 12'h000);  // wins over entry 1
    stage_cam(1, 12'h424, 9'h010, 12'h003, 0, 1, 12'h000);
    commit_and_wait();
    measure(12'h420, block_cycles);

    // jump patch with a detour: w1 jumps to q, q jumps back to w2
    measure_jump_patch(1, 1, 12'h422, detour_cycles);
    detour_span = last_routine_cycles;

    // a detour hint that disagrees with the words changes only the timing
    measure_jump_patch(1, 2, 12'h426, wrong_hint_cycles);

    // the same patch without the detour hint (the staging image now holds the
    // previous image, so it is written again in full)
    measure_jump_patch(0, 1, 12'h000, nodetour_cycles);

    // count loop: vl8re8 gives 1 + 8 micro-ops
    done = routines_done;
    ready_pct = 100;
    send_start(0, make_start(UcVlr, 32'he000_0000));
    wait_done(done + 1, "count loop");
    count_cycles = last_routine_cycles;

    $display(
        "patch cost: unpatched %0d, in-place word %0d, in-place block %0d, jump with detour %0d, jump without detour %0d cycles",
        base_cycles, inplace_cycles, block_cycles, detour_cycles, nodetour_cycles);
    $display("count loop: 9 micro-ops in %0d cycles, wrong detour hint %0d cycles", count_cycles,
             wrong_hint_cycles);
    checks++;
    if (inplace_cycles != base_cycles) fail("in-place word patch costs cycles");
    if (block_cycles != base_cycles) fail("in-place block patch costs cycles");
    if (detour_cycles > base_cycles + 2) fail("jump patch costs more than 2 cycles");
    if (detour_span != 4) fail($sformatf("jump patch leaves in %0d cycles, not 4", detour_span));
    if (count_cycles > 3) fail("count loop slower than 4 micro-ops per cycle");

    // register offset steps 0 to 3 on a count word
    for (int step = 0; step < 4; step++) begin
      clear_staging();
      stage_word(9'h001, (rom[12'h041] & ~(64'h3 << 14)) | (64'(step) << 14));
      stage_cam(0, 12'h041, 9'h001, 12'h000, 0, 1, 12'h000);
      commit_and_wait();
      ready_pct = 60;
      done = routines_done;
      send_start(0, make_start(UcVlseg, 32'he000_0000 | $urandom_range(32'h1fff_ffff)));
      wait_done(done + 1, "count word with a step");
    end

    // COMMIT IN MID-ROUTINE
    // The new image patches w1 of UcVlseg. A routine running when COMMIT is
    // written must finish on the old image, a start while pending must wait.
    clear_staging();
    stage_word(9'h041, uword(0, 8'hC1, SelTemp4, 9'h0, 2, 1, 12'h077));
    stage_cam(0, 12'h041, 9'h041, 12'h000, 0, 1, 12'h000);
    ready_pct = 25;
    done = routines_done;
    send_start(0, make_start(UcVlseg, 32'he000_0000));
    while (!in_routine) @(negedge clk_i);
    hold_ready = 1;
    apb_write(RegCommit, 32'h1);
    checks++;
    if (!in_routine || !commit_pending) fail("commit was not written in mid-routine");
    hold_ready = 0;
    wait_done(done + 1, "routine across a commit");
    repeat (4) @(negedge clk_i);
    done = routines_done;
    send_start(0, make_start(UcVlseg, 32'he000_0000));
    wait_done(done + 1, "routine on the new image");

    // exception redirect while pending: the swap happens in the redirect cycle
    // and the trap routine runs on the new image
    clear_staging();
    stage_word(9'h04A, uword(0, 8'hC1, SelTemp3, 9'h0, 0, 1, 12'h0EE));
    stage_cam(0, 12'h422, 9'h04A, 12'h000, 0, 1, 12'h000);
    ready_pct  = 100;
    hold_ready = 1;
    send_start(0, make_start(UcVlsseg, 32'he000_0000));
    repeat (5) @(negedge clk_i);
    apb_write(RegCommit, 32'h1);
    done = routines_done;
    patch_before = patch_uops_seen;
    send_redirect_value(trap_redirect(PrivM, 0, TrapIllegal, 64'h0));
    hold_ready = 0;
    wait_done(done + 1, "trap routine after a swap in the redirect cycle");
    checks++;
    if (patch_uops_seen != patch_before + 1)
      fail("trap routine after the redirect swap did not use the new image");

    // start given while pending: held, then dropped by the patch flush
    clear_staging();
    hold_ready = 1;
    send_start(0, make_start(UcSret, $urandom()));
    repeat (4) @(negedge clk_i);
    apb_write(RegCommit, 32'h1);
    send_start(1, make_start(UcMret, $urandom()));
    repeat (3) @(negedge clk_i);
    hold_ready = 0;
    done = routines_done;
    wait_done(done + 1, "held start dropped by the patch flush");

    // RANDOM MIX
    for (int iter = 0; iter < 60; iter++) begin
      ready_pct = $urandom_range(100, 10);
      if (iter % 10 == 9) begin
        clear_staging();
        for (int p = 0; p < 4; p++) begin
          logic [11:0] a;
          a = 12'h040 + 12'($urandom_range(16 * 15 - 1));
          stage_word(9'h100 + 9'(4 * p) + 9'(a[1:0]),
                     (rom[a] & ~(64'hFF << 52) & ~(64'h3 << 14)) | (64'(8'($urandom())) << 52) |
                         (64'(2'($urandom())) << 14));
          stage_cam(p, a, 9'h100 + 9'(4 * p) + 9'(a[1:0]), 12'h000, 0, 1, 12'h000);
        end
        commit_and_wait();
      end
      done = routines_done;
      if ($urandom_range(4) == 0) begin
        send_redirect(RedirException, cfe_trap_e'($urandom_range(15)));
      end else begin
        send_start(iter[0], make_start(
                   ($urandom_range(
                       3
                   ) == 0) ? UcTrapBase + 12'(16 * $urandom_range(
                       15
                   )) : Entries[$urandom_range(
                       14
                   )],
                   $urandom()
                   ));
      end
      wait_done(done + 1, "random routine");
    end

    // LONG ROUTINE SHOWN EARLY
    // A patched vmv routine of LongWords micro-ops, with a younger routine started
    // behind it. A flush while keep_i is high must spare every stage of the long
    // routine and drop the younger one, wherever the flush finds it.
    begin
      localparam int LongWords = 100;
      localparam logic [8:0] LongJump = 9'h100 | 9'(UcVmvr[1:0]);
      localparam logic [8:0] LongBase = 9'h040;
      int guard;
      clear_staging();
      stage_word(LongJump, uword(0, 8'hC1, SelTemp3, 9'h0, 1, 0, 12'h800 | 12'(LongBase)));
      for (int i = 0; i < LongWords; i++)
      stage_word(LongBase + 9'(i), uword(
                 0, 8'hC1, SelTemp4, 9'h0, (i == LongWords - 1) ? 2 : 0, 1, 12'(i)));
      stage_cam(0, UcVmvr, LongJump, 12'h000, 0, 1, 12'h000);
      commit_and_wait();
      keep_cycles = 0;
      for (int pass = 0; pass < 2; pass++) begin
        for (int delay = 0; delay < 14; delay++) begin
          ready_pct = (pass == 0) ? 100 : 50;
          done = routines_done;
          send_start(0, make_start(UcVmvr, 32'h9e00_3057));
          send_start(1, make_start(Entries[delay%15], $urandom()));
          guard = 0;
          while (!seq_keep && guard < TimeoutCycles) begin
            @(negedge clk_i);
            guard++;
          end
          if (!seq_keep) fail("long routine never kept");
          repeat (delay) @(negedge clk_i);
          request_flush();
          wait_done(done + 1, "long routine across a flush");
        end
      end
      // Starts behind the kept routine while rename holds its last groups, each
      // dropped by a flush. Only the start given after the last flush may follow
      // the kept routine, however many starts came and went before it.
      for (int pass = 0; pass < 12; pass++) begin
        int hold_at;
        hold_at = LongWords - 4 - 4 * (pass % 3);
        ready_pct = 100;
        done = routines_done;
        send_start(0, make_start(UcVmvr, 32'h9e00_3057));
        while (!in_routine || routine_uops < hold_at) @(negedge clk_i);
        hold_ready = 1;
        for (int round = 0; round < 6; round++) begin
          offer_start(1, make_start(Entries[(round+pass)%15], $urandom()), 4);
          offer_start(0, make_start(Entries[(round+pass+7)%15], $urandom()), 4);
          repeat (pass / 3) @(negedge clk_i);
          checks++;
          if (!seq_keep) fail("kept routine not kept while rename holds it");
          request_flush();
          repeat (2) @(negedge clk_i);
        end
        send_start(1, make_start(UcFence, $urandom()));
        hold_ready = 0;
        wait_done(done + 2, "start after flushes behind a kept routine");
      end

      // back-end redirect while the long routine is kept
      ready_pct = 60;
      done = routines_done;
      send_start(0, make_start(UcVmvr, 32'h9e00_3057));
      while (!seq_keep) @(negedge clk_i);
      send_redirect(RedirException, TrapIllegal);
      wait_done(done + 1, "trap routine after a kept routine");
      checks++;
      if (keep_cycles == 0) fail("keep_i never high");
      clear_staging();
      commit_and_wait();
      $display("long routine: %0d cycles with keep_i high", keep_cycles);
    end

    // STRESS
    // Overlapping starts on both ports, with flushes, redirects and commits at
    // random times.
    stress_done = 0;
    fork
      port_driver(1, 120);
      port_driver(0, 120);
      event_driver();
    join
    wait_idle("stress drain");
    $display("after stress: %0d routines, %0d swaps", routines_done, swaps_seen);

    // RESET IN MID-ROUTINE
    ready_pct = 30;
    send_start(0, make_start(UcVlseg, 32'he000_0000));
    repeat (5) @(negedge clk_i);
    rst_ni = 1'b0;
    model_reset();
    starts_q.delete();
    exp_q.delete();
    in_routine = 0;
    boundary_sent = 0;
    boundary_req = 0;
    ftq_flush_req = 0;
    repeat (3) @(negedge clk_i);
    checks++;
    if (apb_resp.pready) fail("pready high in reset");
    release_with_access();
    checks++;
    if (!idle || seq_valid || commit_pending || gen !== '0) fail("state after reset");
    done = routines_done;
    send_start(1, make_start(UcFenceI, $urandom()));
    wait_done(done + 1, "routine after reset");

    // SUMMARY
    checks++;
    if (patch_uops_seen == 0) fail("no micro-op came from the patch RAM");
    if (commit_events != swaps_seen)
      fail($sformatf("%0d commit events for %0d swaps", commit_events, swaps_seen));
    if (patch_hit_events == 0) fail("no patch hit event");
    $display("%0d routines, %0d micro-ops, %0d from patch RAM, %0d swaps, %0d checks",
             routines_done, uops_seen, patch_uops_seen, swaps_seen, checks);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_useq: %0d checks in %0d cycles", checks, cycle);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL: global timeout");
    $fatal(1);
  end

endmodule
