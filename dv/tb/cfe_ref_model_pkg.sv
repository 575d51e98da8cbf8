// Transaction-level reference model: trace, microcode images and expected micro-ops.
package cfe_ref_model_pkg;
  import cfe_pkg::*;
  import cfe_ref_decode_pkg::*;
  import cfe_tb_mem_pkg::*;

  localparam int unsigned RomWords = 2048;
  localparam int unsigned PatchWords = 512;
  localparam int unsigned CamEntries = 32;
  localparam logic [7:0] NoTrap = 8'hff;
  localparam int unsigned MaxRoutineWords = 4096;
  localparam int unsigned MaxSkipBytes = 64;  // straight-line code a matched transfer skips

  // TRACE
  typedef struct {
    logic [63:0] pc;
    logic [31:0] insn;
    int unsigned len;  // 0 for a faulted fetch
    cfe_priv_e priv;
    logic [7:0] cause;
    logic [63:0] tval;
    logic [63:0] next;
    logic [63:0] satp;
    logic [63:0] st_addr;
    int unsigned st_size;
    logic [63:0] st_data;
  } trace_entry_t;

  typedef struct {
    logic [63:0] addr;
    logic [63:0] data;
    int unsigned size;
  } store_t;

  // PATCH IMAGE
  typedef struct {
    logic [63:0] ram[PatchWords];
    bit ram_written[PatchWords];
    logic [31:0] cam_addr[CamEntries];  // CAM_ADDR register
    logic [31:0] cam_map[CamEntries];  // CAM_MAP register
    cfe_enc_match_t enc[EncMatchN];
  } patch_image_t;

  class cfe_ref_model;
    trace_entry_t trace[$];
    bit full_trace;  // stores, satp and sfence.vma operands are recorded
    logic [63:0] rom[RomWords];
    bit rom_loaded;

    patch_image_t staging;
    patch_image_t active;
    patch_image_t by_gen[256];
    logic [7:0] gen;
    int unsigned ram_index;  // RAM_ADDR of the staging image
    logic [31:0] ram_lo;

    function new();
      rom_loaded = 0;
      reset_images();
    endfunction

    // IMAGES
    function void clear_image(ref patch_image_t img);
      for (int i = 0; i < PatchWords; i++) begin
        img.ram[i] = 'x;
        img.ram_written[i] = 0;
      end
      for (int i = 0; i < CamEntries; i++) begin
        img.cam_addr[i] = '0;
        img.cam_map[i]  = '0;
      end
      for (int i = 0; i < EncMatchN; i++) img.enc[i] = '0;
    endfunction

    // RAM contents survive a reset, the tables and the generation do not
    function void reset_images();
      patch_image_t keep_a = active;
      patch_image_t keep_s = staging;
      clear_image(staging);
      clear_image(active);
      for (int i = 0; i < PatchWords; i++) begin
        staging.ram[i] = keep_s.ram[i];
        staging.ram_written[i] = keep_s.ram_written[i];
        active.ram[i] = keep_a.ram[i];
        active.ram_written[i] = keep_a.ram_written[i];
      end
      gen = '0;
      ram_index = 0;
      ram_lo = '0;
      by_gen[0] = active;
    endfunction

    function void load_rom(string path);
      for (int i = 0; i < RomWords; i++) rom[i] = 'x;
      $readmemh(path, rom);
      rom_loaded = 1;
      for (int i = 0; i < RomWords; i++) begin
        if ($isunknown(rom[i])) begin
          rom_loaded = 0;
          break;
        end
      end
    endfunction

    // Mirror of an accepted APB write into the staging image
    function void apb_write(logic [11:0] addr, logic [31:0] data);
      int e;
      if (addr == 12'h010) ram_index = int'(data[8:0]);
      else if (addr == 12'h014) ram_lo = data;
      else if (addr == 12'h018) begin
        staging.ram[ram_index] = {data, ram_lo};
        staging.ram_written[ram_index] = 1;
        ram_index = (ram_index + 1) % PatchWords;
      end else if (addr >= 12'h100 && addr < 12'h200) begin
        e = int'(addr - 12'h100) / 8;
        if (addr[2]) staging.cam_map[e] = data;
        else staging.cam_addr[e] = data;
      end else if (addr >= 12'h200 && addr < 12'h280) begin
        e = int'(addr - 12'h200) / 16;
        case (addr[3:2])
          2'd0: staging.enc[e].value = data;
          2'd1: staging.enc[e].mask = data;
          2'd2: begin
            staging.enc[e].valid = data[31];
            staging.enc[e].entry = data[11:0];
          end
          default: ;
        endcase
      end
    endfunction

    function void swap();
      patch_image_t t = active;
      active  = staging;
      staging = t;
      gen++;
      by_gen[gen] = active;
    endfunction

    // MICROCODE FETCH
    function logic [63:0] fetch_word(logic [11:0] a, ref patch_image_t img, output bit patched);
      for (int e = 0; e < CamEntries; e++) begin
        logic [11:0] mask = img.cam_map[e][11:0];
        logic [11:0] caddr = img.cam_addr[e][11:0];
        logic [ 8:0] target = {img.cam_map[e][24:18], caddr[1:0]};
        if (img.cam_addr[e][31] && ((a & ~mask) == (caddr & ~mask))) begin
          logic [11:0] p = ({3'b0, target} & ~mask) | (a & mask);
          patched = 1;
          return img.ram[p[8:0]];
        end
      end
      if (a[11]) begin
        patched = 1;
        return img.ram[a[8:0]];
      end
      patched = 0;
      return rom[a[10:0]];
    endfunction

    function cfe_reg_t sel9(logic [8:0] s, logic [31:0] inst, int unsigned offset);
      cfe_reg_t r;
      logic [4:0] field;
      r.cls = cfe_rclass_e'(s[8:7]);
      r.idx = '0;
      if (s[8:7] == 2'd0) return r;
      if (!s[6]) begin
        r.idx = s[5:0];
        return r;
      end
      case (s[1:0])
        2'd0: field = inst[11:7];
        2'd1: field = inst[19:15];
        2'd2: field = inst[24:20];
        default: field = inst[31:27];
      endcase
      if (s[2]) field = field + 5'(offset);
      r.idx = {1'b0, field};
      return r;
    endfunction

    function cfe_reg_t sel5(logic [4:0] s, logic [31:0] inst, int unsigned offset);
      return sel9({s[4:3], 1'b1, 3'b000, s[2], s[1:0]}, inst, offset);
    endfunction

    // Expands one routine under image g. Returns 0 when the routine does not end
    // within MaxRoutineWords words or reads a word that was never written.
    // trap_words holds context words 3 to 1 of a trap-entry routine.
    function bit expand_routine(logic [11:0] entry, logic [31:0] inst, logic [7:0] g,
                                ref cfe_uop_t q[$], output string why,
                                input logic [95:0] trap_words = '0);
      logic [11:0] a = entry;
      bit first = 1;
      for (int w = 0; w < MaxRoutineWords; w++) begin
        bit patched;
        logic [63:0] word = fetch_word(a, by_gen[g], patched);
        int unsigned n;
        int unsigned step = int'(word[15:14]);
        logic [1:0] seq = word[19:18];
        if ($isunknown(word)) begin
          why = $sformatf("microcode word at 0x%03h of generation %0d is undefined", a, g);
          return 0;
        end
        case (word[17:16])
          2'd1: n = int'(inst[31:29]) + 1;
          2'd2: n = int'(inst[17:15]) + 1;
          default: n = 1;
        endcase
        for (int unsigned k = 0; k < n; k++) begin
          cfe_uop_t u = '0;
          int unsigned off = (k * step) % 32;
          u.unit = cfe_unit_e'(word[63:60]);
          u.op   = word[59:52];
          u.rd   = sel9(word[51:43], inst, off);
          u.rs1  = sel9(word[42:34], inst, off);
          u.rs2  = sel9(word[33:25], inst, off);
          u.rs3  = sel5(word[24:20], inst, off);
          case (word[13:12])
            2'd1: begin
              u.use_imm = 1;
              u.imm = {{20{word[11]}}, word[11:0]};
            end
            2'd2: begin
              u.use_imm = 1;
              u.imm = (word[1:0] == 2'd0) ? inst : trap_words[32*(int'(word[1:0])-1)+:32];
            end
            2'd3: begin
              u.use_imm = 1;
              u.imm = off;
            end
            default: ;
          endcase
          u.aux = {inst[28:26], 5'(off), 1'b0, inst[31:29], inst[25], inst[14:12]};
          u.first = first && (k == 0);
          u.from_patch = patched;
          u.from_rom = !patched;
          u.gen = g;
          if ((seq == 2'd2 || seq == 2'd3) && k == n - 1) begin
            u.last = 1;
            u.serialize = (seq == 2'd3);
          end
          q.push_back(u);
        end
        first = 0;
        if (seq == 2'd2 || seq == 2'd3) return 1;
        a = (seq == 2'd1) ? word[11:0] : a + 12'd1;
      end
      why = $sformatf("routine at 0x%03h does not end within %0d words", entry, MaxRoutineWords);
      return 0;
    endfunction

    // TRACE
    function int load_trace(string path);
      int fd = $fopen(path, "r");
      string line;
      if (fd == 0) return -1;
      trace.delete();
      full_trace = 0;
      while ($fgets(
          line, fd
      )) begin
        trace_entry_t t;
        logic [63:0] f[11];
        int got;
        if (line.substr(0, 5) == "# full") full_trace = 1;
        if (line.len() < 2 || line[0] == "#") continue;
        got = $sscanf(
            line,
            "%h %h %h %h %h %h %h %h %h %h %h",
            f[0],
            f[1],
            f[2],
            f[3],
            f[4],
            f[5],
            f[6],
            f[7],
            f[8],
            f[9],
            f[10]
        );
        if (got != 11) begin
          $display("trace: bad line '%s'", line);
          $fclose(fd);
          return -1;
        end
        t.pc = f[0];
        t.insn = f[1][31:0];
        t.len = int'(f[2]);
        t.priv = cfe_priv_e'(f[3][1:0]);
        t.cause = f[4][7:0];
        t.tval = f[5];
        t.next = f[6];
        t.satp = f[7];
        t.st_addr = f[8];
        t.st_size = int'(f[9]);
        t.st_data = f[10];
        trace.push_back(t);
      end
      $fclose(fd);
      return trace.size();
    endfunction

    function bit is_rvc(int unsigned idx);
      return trace[idx].len == 2;
    endfunction

    // Decode of trace entry idx under generation g
    function dec_result_t decode_at(int unsigned idx, logic [7:0] g);
      return decode(trace[idx].insn, is_rvc(idx), by_gen[g].enc);
    endfunction

    function void set_common(ref cfe_uop_t u, input int unsigned idx);
      u.pc   = trace[idx].pc[VaW-1:0];
      u.rvc  = is_rvc(idx);
      u.slot = trace[idx].pc[4:1];
    endfunction

    // A pair may fuse when both decode through the table, the rules hold, and the
    // second starts in the same 32-byte window right after the first.
    function bit can_fuse(int unsigned idx, logic [7:0] g, output cfe_uop_t f);
      dec_result_t a;
      dec_result_t b;
      f = '0;
      if (idx + 1 >= trace.size()) return 0;
      if (trace[idx].len == 0 || trace[idx+1].len == 0) return 0;
      if (trace[idx].cause != NoTrap) return 0;
      if (trace[idx].next != trace[idx+1].pc) return 0;
      if (trace[idx+1].pc != trace[idx].pc + trace[idx].len) return 0;
      if (trace[idx].pc[47:5] != trace[idx+1].pc[47:5]) return 0;
      a = decode_at(idx, g);
      b = decode_at(idx + 1, g);
      if (a.kind != KindUops || b.kind != KindUops) return 0;
      if (!fuse_pair(a.inst32, b.inst32, f)) return 0;
      f.fused = 1;
      f.first = 1;
      f.last  = 1;
      set_common(f, idx + 1);
      return 1;
    endfunction

    // Expected micro-ops of trace entry idx translated under generation g, not fused
    function bit expand_inst(int unsigned idx, logic [7:0] g, ref cfe_uop_t q[$],
                             output string why);
      dec_result_t  r;
      trace_entry_t t = trace[idx];
      why = "";
      if (t.len == 0) begin
        cfe_uop_t u = '0;
        u.unit = UnitNone;
        u.fault = (t.cause == 8'(TrapInstPage)) ? FaultInstPage : FaultInstAccess;
        u.fault_upper = (t.tval == t.pc + 2);
        u.first = 1;
        u.last = 1;
        set_common(u, idx);
        q.push_back(u);
        return 1;
      end
      r = decode_at(idx, g);
      case (r.kind)
        KindIllegal: begin
          cfe_uop_t u = '0;
          u.unit  = UnitNone;
          u.fault = FaultIllegal;
          u.imm   = is_rvc(idx) ? {16'h0, t.insn[15:0]} : t.insn;
          u.first = 1;
          u.last  = 1;
          set_common(u, idx);
          q.push_back(u);
        end
        KindUcode: begin
          cfe_uop_t rq[$];
          if ((r.entry == UcMret || r.entry == UcSret) && !routine_patched(r.entry, 5, g))
            xret_uops(r.entry == UcMret, r.inst32, g, rq);
          else if (!expand_routine(r.entry, r.inst32, g, rq, why)) return 0;
          foreach (rq[k]) begin
            cfe_uop_t u = rq[k];
            set_common(u, idx);
            q.push_back(u);
          end
        end
        default: begin
          for (int unsigned k = 0; k < r.count; k++) begin
            cfe_uop_t u = r.uop[k];
            u.first = (k == 0);
            u.last  = (k == r.count - 1);
            set_common(u, idx);
            q.push_back(u);
          end
        end
      endcase
      return 1;
    endfunction

    // ROUTINES WITH NO END WORD
    // A routine whose words lead back to an address already read never ends, because
    // the next word depends on the address and the image alone.
    function bit routine_endless(logic [11:0] entry, logic [7:0] g);
      bit seen[int unsigned];
      logic [11:0] a = entry;
      forever begin
        bit patched;
        logic [63:0] word = fetch_word(a, by_gen[g], patched);
        if ($isunknown(word) || word[19:18] >= 2'd2) return 0;
        if (seen.exists(int'(a))) return 1;
        seen[int'(a)] = 1;
        a = (word[19:18] == 2'd1) ? word[11:0] : a + 12'd1;
      end
    endfunction

    function bit inst_endless(int unsigned idx, logic [7:0] g);
      dec_result_t r;
      if (trace[idx].len == 0) return 0;
      r = decode_at(idx, g);
      return r.kind == KindUcode && routine_endless(r.entry, g);
    endfunction

    // The first count micro-ops of such a routine, none with last
    function bit expand_endless(int unsigned idx, logic [7:0] g, int unsigned count,
                                ref cfe_uop_t q[$], output string why);
      dec_result_t r = decode_at(idx, g);
      logic [11:0] a = r.entry;
      int unsigned made = 0;
      why = "";
      for (int unsigned w = 0; made < count; w++) begin
        bit patched;
        logic [63:0] word = fetch_word(a, by_gen[g], patched);
        int unsigned n;
        if ($isunknown(word) || word[19:18] >= 2'd2) begin
          why = $sformatf("routine at 0x%03h of generation %0d is not endless", r.entry, g);
          return 0;
        end
        case (word[17:16])
          2'd1: n = int'(r.inst32[31:29]) + 1;
          2'd2: n = int'(r.inst32[17:15]) + 1;
          default: n = 1;
        endcase
        for (int unsigned k = 0; k < n && made < count; k++) begin
          cfe_uop_t u = '0;
          int unsigned off = (k * int'(word[15:14])) % 32;
          u.unit = cfe_unit_e'(word[63:60]);
          u.op   = word[59:52];
          u.rd   = sel9(word[51:43], r.inst32, off);
          u.rs1  = sel9(word[42:34], r.inst32, off);
          u.rs2  = sel9(word[33:25], r.inst32, off);
          u.rs3  = sel5(word[24:20], r.inst32, off);
          case (word[13:12])
            2'd1: begin
              u.use_imm = 1;
              u.imm = {{20{word[11]}}, word[11:0]};
            end
            2'd2: begin
              u.use_imm = 1;
              u.imm = (word[1:0] == 2'd0) ? r.inst32 : '0;
            end
            2'd3: begin
              u.use_imm = 1;
              u.imm = off;
            end
            default: ;
          endcase
          u.aux = {r.inst32[28:26], 5'(off), 1'b0, r.inst32[31:29], r.inst32[25], r.inst32[14:12]};
          u.first = (w == 0) && (k == 0);
          u.from_patch = patched;
          u.from_rom = !patched;
          u.gen = g;
          set_common(u, idx);
          q.push_back(u);
          made++;
        end
        a = (word[19:18] == 2'd1) ? word[11:0] : a + 12'd1;
      end
      return 1;
    endfunction

    // TRAP ENTRY AND RETURN
    // Unpatched, these routines are expected from the micro-op lists of the microcode
    // note, not from the ROM image.
    function bit routine_patched(logic [11:0] entry, int unsigned words, logic [7:0] g);
      for (int unsigned w = 0; w < words; w++) begin
        bit patched;
        void'(fetch_word(entry + 12'(w), by_gen[g], patched));
        if (patched) return 1;
      end
      return 0;
    endfunction

    function cfe_uop_t routine_uop(cfe_unit_e unit, logic [7:0] op, int rd, int rs1, int rs2,
                                   bit use_imm, logic [31:0] imm, logic [7:0] g);
      cfe_uop_t u = '0;
      u.unit = unit;
      u.op   = op;
      if (rd >= 0) u.rd = '{cls: RegInt, idx: 6'(32 + rd)};
      if (rs1 >= 0) u.rs1 = '{cls: RegInt, idx: 6'(32 + rs1)};
      if (rs2 >= 0) u.rs2 = '{cls: RegInt, idx: 6'(32 + rs2)};
      u.use_imm = use_imm;
      u.imm = imm;
      u.from_rom = 1;
      u.gen = g;
      return u;
    endfunction

    // Routine indices count t0 to t4 from 0, and -1 is no register
    function void trap_entry_uops(cfe_redirect_t r, logic [7:0] g, ref cfe_uop_t q[$]);
      bit to_s = (r.trap_priv == PrivS);
      logic [31:0] csr_base = to_s ? 32'h100 : 32'h300;
      logic [31:0] priv = to_s ? 32'd1 : 32'd3;
      q.push_back(routine_uop(UnitAlu, 8'hc2, 0, -1, -1, 0, 0, g));
      q.push_back(routine_uop(UnitCsr, 8'hc1, -1, 0, -1, 1, csr_base + 32'h41, g));
      q.push_back(routine_uop(UnitAlu, 8'hc6, 1, -1, -1, 1, {r.trap_intr, 27'b0, r.trap}, g));
      q.push_back(routine_uop(UnitCsr, 8'hc1, -1, 1, -1, 1, csr_base + 32'h42, g));
      q.push_back(routine_uop(UnitAlu, 8'hc1, 2, -1, -1, 1, r.trap_value[31:0], g));
      q.push_back(routine_uop(UnitAlu, 8'hc7, 2, 2, -1, 1, r.trap_value[63:32], g));
      q.push_back(routine_uop(UnitCsr, 8'hc1, -1, 2, -1, 1, csr_base + 32'h43, g));
      q.push_back(routine_uop(UnitCsr, 8'hc0, 3, -1, -1, 1, csr_base, g));
      q.push_back(routine_uop(UnitAlu, 8'hc3, 3, 3, -1, 1, priv, g));
      q.push_back(routine_uop(UnitCsr, 8'hc1, -1, 3, -1, 1, csr_base, g));
      q.push_back(routine_uop(UnitCsr, 8'hc0, 4, -1, -1, 1, csr_base + 32'h05, g));
      q.push_back(routine_uop(UnitAlu, 8'hc8, 4, 4, 1, 0, 0, g));
      q.push_back(routine_uop(UnitSystem, 8'hc1, -1, 4, -1, 1, priv, g));
      q[0].first = 1;
      q[$].last = 1;
      q[$].serialize = 1;
    endfunction

    // mret and sret both work on mstatus
    function void xret_uops(bit machine, logic [31:0] inst, logic [7:0] g, ref cfe_uop_t q[$]);
      logic [31:0] epc = machine ? 32'h341 : 32'h141;
      logic [15:0] aux = {inst[28:26], 5'd0, 1'b0, inst[31:29], inst[25], inst[14:12]};
      int unsigned first = q.size();
      q.push_back(routine_uop(UnitCsr, 8'hc0, 0, -1, -1, 1, epc, g));
      q.push_back(routine_uop(UnitCsr, 8'hc0, 1, -1, -1, 1, 32'h300, g));
      q.push_back(routine_uop(UnitAlu, machine ? 8'hc4 : 8'hc5, 2, 1, -1, 0, 0, g));
      q.push_back(routine_uop(UnitCsr, 8'hc1, -1, 2, -1, 1, 32'h300, g));
      q.push_back(routine_uop(UnitSystem, 8'hc0, -1, 0, 1, 1, machine ? 32'd3 : 32'd1, g));
      for (int unsigned k = first; k < q.size(); k++) q[k].aux = aux;
      q[first].first = 1;
      q[$].last = 1;
      q[$].serialize = 1;
    endfunction

    // Trap-entry routine for an exception redirect
    // The routine carries the redirect's target as pc, and its slot and rvc
    function bit expand_trap(cfe_redirect_t r, logic [7:0] g, ref cfe_uop_t q[$],
                             output string why);
      cfe_uop_t rq[$];
      logic [5:0] index = {r.trap_priv == PrivS, r.trap_intr, r.trap};
      logic [11:0] entry = UcTrapBase + 12'(16 * int'(index));
      logic [95:0] words = {r.trap_value, r.trap_intr, 27'b0, r.trap};
      why = "";
      if (!routine_patched(entry, 16, g)) trap_entry_uops(r, g, rq);
      else if (!expand_routine(entry, 32'h0, g, rq, why, words)) return 0;
      foreach (rq[k]) begin
        cfe_uop_t u = rq[k];
        u.pc   = r.target;
        u.rvc  = r.rvc;
        u.slot = r.slot;
        q.push_back(u);
      end
      return 1;
    endfunction

    // CONTROL TRANSFERS
    // Decode without encoding match, for the instruction class only
    function dec_result_t decode_plain(int unsigned idx);
      cfe_enc_match_t none[EncMatchN];
      foreach (none[e]) none[e] = '0;
      return decode(trace[idx].insn, is_rvc(idx), none);
    endfunction

    function bit is_ctrl(int unsigned idx);
      dec_result_t r;
      if (trace[idx].len == 0) return 0;
      r = decode_plain(idx);
      if (!r.has_form32) return 0;
      return br_kind_of(r.inst32) != BrNone;
    endfunction

    function cfe_br_e br_kind(int unsigned idx);
      dec_result_t r = decode_plain(idx);
      return br_kind_of(r.inst32);
    endfunction

    // Target of a conditional branch, to tell taken from not taken when both meet
    function logic [63:0] branch_target(int unsigned idx);
      dec_result_t r = decode_plain(idx);
      return trace[idx].pc + {{32{r.inst32[31]}}, imm_b(r.inst32)};
    endfunction

    function logic [63:0] fallthrough(int unsigned idx);
      return trace[idx].pc + trace[idx].len;
    endfunction

    // ENCODING MATCH ON A CONTROL TRANSFER
    // A transfer that an entry of image g matches is replaced by its routine, so it
    // is no transfer and the program goes on at its fall-through.
    function bit enc_matched(int unsigned idx, logic [7:0] g);
      dec_result_t r;
      if (trace[idx].len == 0) return 0;
      r = decode_plain(idx);
      if (!r.has_form32) return 0;
      foreach (by_gen[g].enc[e])
      if (by_gen[g].enc[e].valid &&
          ((r.inst32 & by_gen[g].enc[e].mask) == (by_gen[g].enc[e].value & by_gen[g].enc[e].mask)))
        return 1;
      return 0;
    endfunction

    function bit transfer_at(int unsigned idx, logic [7:0] g);
      return is_ctrl(idx) && !enc_matched(idx, g);
    endfunction

    // The trace skips the code between a matched transfer and its target. That code is
    // read from memory into the trace, and must be plain straight-line instructions
    // that change no later path (no transfer, store or routine).
    function bit follow_fallthrough(int unsigned idx, output string why);
      logic [63:0] pc = fallthrough(idx);
      logic [63:0] stop = trace[idx].next;
      int unsigned at = idx + 1;
      cfe_enc_match_t none[EncMatchN];
      foreach (none[e]) none[e] = '0;
      why = "";
      if (stop == pc) return 1;
      if (stop < pc || stop - pc > MaxSkipBytes) begin
        why = $sformatf("matched transfer at %0h skips from %0h to %0h, not a short forward skip",
                        trace[idx].pc, pc, stop);
        return 0;
      end
      while (pc < stop) begin
        trace_entry_t t = trace[idx];
        dec_result_t r;
        logic [31:0] word = mem_read(pc, 4);
        t.pc = pc;
        t.len = (word[1:0] == 2'b11) ? 4 : 2;
        t.insn = (t.len == 2) ? {16'h0, word[15:0]} : word;
        t.cause = NoTrap;
        t.tval = '0;
        t.next = pc + t.len;
        t.st_addr = '0;
        t.st_size = 0;
        t.st_data = '0;
        r = decode(t.insn, t.len == 2, none);
        if (r.kind != KindUops || br_kind_of(r.inst32) != BrNone ||
            r.inst32[6:0] inside {7'b0100011, 7'b0100111, 7'b0101111}) begin
          why = $sformatf("code at %0h skipped by the matched transfer at %0h is not plain", pc,
                          trace[idx].pc);
          return 0;
        end
        trace.insert(at, t);
        at++;
        pc = t.next;
      end
      trace[idx].next = fallthrough(idx);
      return 1;
    endfunction

    // Plain circular stack of depth entries over the first count trace lines. A call
    // pushes its fall-through address and a return pops. target gets the entry that
    // each return pops, by trace line, where that entry was written. Gives the number
    // of returns.
    function int unsigned ret_stack_walk(int unsigned count, int unsigned depth,
                                         ref logic [63:0] target[int unsigned]);
      logic [63:0] entry[$];
      bit written[$];
      int unsigned top = 0;
      int unsigned returns = 0;
      target.delete();
      for (int unsigned k = 0; k < depth; k++) begin
        entry.push_back('0);
        written.push_back(0);
      end
      if (count > trace.size()) count = trace.size();
      for (int unsigned i = 0; i < count; i++) begin
        if (trace[i].cause != NoTrap || !is_ctrl(i)) continue;
        case (br_kind(
            i
        ))
          BrRet: begin
            returns++;
            if (written[top]) target[i] = entry[top];
            top = (top + depth - 1) % depth;
          end
          BrCall: begin
            top = (top + 1) % depth;
            entry[top] = fallthrough(i);
            written[top] = 1;
          end
          default: ;
        endcase
      end
      return returns;
    endfunction

    // Returns among the first count trace lines that the plain stack predicts to a
    // wrong target. An entry never written counts as a wrong target.
    function int unsigned ret_stack_wrong(int unsigned count, int unsigned depth = 32);
      logic [63:0] target[int unsigned];
      int unsigned wrong = ret_stack_walk(count, depth, target);
      foreach (target[i]) begin
        if (target[i] == trace[i].next) wrong--;
      end
      return wrong;
    endfunction

    // Target that the same plain stack gives each return of the trace, by trace line.
    // Returns that pop an entry never written are left out.
    function void ret_stack_targets(ref logic [63:0] target[int unsigned],
                                    input int unsigned depth = 32);
      void'(ret_stack_walk(trace.size(), depth, target));
    endfunction

    function bit is_fence_i(int unsigned idx);
      dec_result_t r;
      if (trace[idx].len == 0) return 0;
      r = decode_plain(idx);
      return r.has_form32 && r.inst32[6:0] == 7'b0001111 && r.inst32[14:12] == 3'b001;
    endfunction

    function bit is_sfence(int unsigned idx);
      dec_result_t r;
      if (trace[idx].len == 0) return 0;
      r = decode_plain(idx);
      return r.has_form32 && r.inst32[6:0] == 7'b1110011 && r.inst32[31:25] == 7'b0001001 &&
          r.inst32[14:7] == 8'h00;
    endfunction

    // Fence fields of the sfence.vma at idx. A plain trace lacks the operands, so its
    // fences cover every address and ASID.
    function cfe_redirect_t sfence_fields(int unsigned idx, cfe_redirect_t r);
      dec_result_t d = decode_plain(idx);
      r.sfence_all_va = !full_trace || d.inst32[19:15] == 5'd0;
      r.sfence_all_asid = !full_trace || d.inst32[24:20] == 5'd0;
      r.sfence_va = r.sfence_all_va ? '0 : trace[idx].st_addr[VaW-1:0];
      r.sfence_asid = r.sfence_all_asid ? '0 : trace[idx].st_data[AsidW-1:0];
      return r;
    endfunction

    // COMPARISON
    // Compares what the decode table and the microcode note define. The prediction
    // fields and the FTQ index belong to the design and are checked elsewhere.
    function bit compare(cfe_uop_t seen, cfe_uop_t exp, bit check_pc, output string why);
      string d = "";
      if (seen.unit != exp.unit) d = {d, $sformatf(" unit %0d/%0d", seen.unit, exp.unit)};
      if (seen.op != exp.op) d = {d, $sformatf(" op %02h/%02h", seen.op, exp.op)};
      if (seen.rd != exp.rd) d = {d, $sformatf(" rd %03h/%03h", seen.rd, exp.rd)};
      if (seen.rs1 != exp.rs1) d = {d, $sformatf(" rs1 %03h/%03h", seen.rs1, exp.rs1)};
      if (seen.rs2 != exp.rs2) d = {d, $sformatf(" rs2 %03h/%03h", seen.rs2, exp.rs2)};
      if (seen.rs3 != exp.rs3) d = {d, $sformatf(" rs3 %03h/%03h", seen.rs3, exp.rs3)};
      if (seen.use_imm != exp.use_imm)
        d = {d, $sformatf(" use_imm %0d/%0d", seen.use_imm, exp.use_imm)};
      if (seen.imm != exp.imm) d = {d, $sformatf(" imm %08h/%08h", seen.imm, exp.imm)};
      if (seen.aux != exp.aux) d = {d, $sformatf(" aux %04h/%04h", seen.aux, exp.aux)};
      if (check_pc && seen.pc != exp.pc) d = {d, $sformatf(" pc %0h/%0h", seen.pc, exp.pc)};
      if (check_pc && seen.slot != exp.slot)
        d = {d, $sformatf(" slot %0d/%0d", seen.slot, exp.slot)};
      if (exp.fault == FaultNone && seen.rvc != exp.rvc)
        d = {d, $sformatf(" rvc %0d/%0d", seen.rvc, exp.rvc)};
      if (seen.first != exp.first) d = {d, $sformatf(" first %0d/%0d", seen.first, exp.first)};
      if (seen.last != exp.last) d = {d, $sformatf(" last %0d/%0d", seen.last, exp.last)};
      if (seen.fused != exp.fused) d = {d, $sformatf(" fused %0d/%0d", seen.fused, exp.fused)};
      if (seen.from_rom != exp.from_rom)
        d = {d, $sformatf(" from_rom %0d/%0d", seen.from_rom, exp.from_rom)};
      if (seen.from_patch != exp.from_patch)
        d = {d, $sformatf(" from_patch %0d/%0d", seen.from_patch, exp.from_patch)};
      if (seen.serialize != exp.serialize)
        d = {d, $sformatf(" serialize %0d/%0d", seen.serialize, exp.serialize)};
      if (seen.fault != exp.fault) d = {d, $sformatf(" fault %0d/%0d", seen.fault, exp.fault)};
      if (seen.fault_upper != exp.fault_upper)
        d = {d, $sformatf(" fault_upper %0d/%0d", seen.fault_upper, exp.fault_upper)};
      why = d;
      return d == "";
    endfunction

  endclass

  function automatic string uop_str(cfe_uop_t u);
    return $sformatf(
        "pc=%0h unit=%0d op=%02h rd=%03h rs1=%03h rs2=%03h rs3=%03h imm=%0d:%08h aux=%04h f/l=%0d%0d fu=%0d rom/patch/ser=%0d%0d%0d fault=%0d ftq=%0d slot=%0d gen=%0d pt=%0d:%0h",
        u.pc,
        u.unit,
        u.op,
        u.rd,
        u.rs1,
        u.rs2,
        u.rs3,
        u.use_imm,
        u.imm,
        u.aux,
        u.first,
        u.last,
        u.fused,
        u.from_rom,
        u.from_patch,
        u.serialize,
        u.fault,
        u.ftq_idx,
        u.slot,
        u.gen,
        u.pred_taken,
        u.pred_target
    );
  endfunction

endpackage
