// Microcode sequencer: three-stage fetch, patch substitution and expansion of routines.
module cfe_useq
  import cfe_pkg::*;
  import cfe_ucode_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  cfe_redirect_t                             redirect_i,
    input  cfe_flush_t                                flush_i,
    input  logic                                      dec_start_valid_i,
    input  cfe_seq_start_t                            dec_start_i,
    output logic                                      dec_start_ready_o,
    input  logic                                      uc_start_valid_i,
    input  cfe_seq_start_t                            uc_start_i,
    output logic                                      uc_start_ready_o,
    output logic                                      seq_valid_o,
    output cfe_seq_group_t                            seq_group_o,
    input  logic                                      seq_ready_i,
    input  logic                                      keep_i,
    output logic                                      idle_o,
    input  logic            [   GenW-1:0]             gen_i,
    input  logic                                      commit_pending_i,
    input  logic                                      patch_swap_i,
    output cfe_seq_events_t                           events_o,
    output logic            [UcBanks-1:0][UaddrW-1:0] cam_addr_o,
    input  cfe_cam_result_t [UcBanks-1:0]             cam_result_i,
    output logic                                      pram_run_o,
    input  logic            [UcBanks-1:0][UwordW-1:0] pram_rdata_i
);

  localparam int unsigned LaneNumW = 3;  // words in a group, 1 to 4
  localparam int unsigned TotalW = 6;  // micro-ops of a group, up to 32
  localparam int unsigned CopyIdxW = 3;
  localparam int unsigned TrapShift = 4;  // trap routines are 16 words apart
  localparam int unsigned TrapIndexW = 6;  // target privilege, interrupt, code
  localparam int unsigned CtxWords = 4;
  localparam int unsigned TagW = 2;  // a tag per routine holding a stage, and one free
  localparam int unsigned TagN = 2 ** TagW;
  localparam logic [LaneNumW-1:0] FullGroup = LaneNumW'(UcBanks);

  // REGISTER AND FIELD HELPERS
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] inst_field(input logic [31:0] inst, input cfe_ufield_e field);
    unique case (field)
      FieldRd:  return inst[11:7];
      FieldRs1: return inst[19:15];
      FieldRs2: return inst[24:20];
      default:  return inst[31:27];
    endcase
  endfunction

  function automatic cfe_reg_t sel_reg(input cfe_usel_t sel, input logic [31:0] inst,
                                       input logic [OffsetW-1:0] offset);
    cfe_reg_t    reg_out;
    logic [4:0]  field;
    reg_out = '0;
    if (sel.cls != RegNone) begin
      reg_out.cls = sel.cls;
      if (sel.field) begin
        field = inst_field(inst, cfe_ufield_e'(sel.code[1:0]));
        reg_out.idx = {1'b0, sel.code[2] ? field + offset : field};
      end else begin
        reg_out.idx = sel.code;
      end
    end
    return reg_out;
  endfunction

  function automatic cfe_reg_t field_reg(input cfe_usel_field_t sel, input logic [31:0] inst,
                                         input logic [OffsetW-1:0] offset);
    cfe_reg_t reg_out;
    logic [4:0] field;
    reg_out = '0;
    if (sel.cls != RegNone) begin
      field = inst_field(inst, sel.field);
      reg_out.cls = sel.cls;
      reg_out.idx = {1'b0, sel.offset ? field + offset : field};
    end
    return reg_out;
  endfunction

  function automatic logic [CopyW-1:0] word_copies(input cfe_uword_t word, input logic [31:0] inst);
    unique case (word.count)
      CountNf: return CopyW'(inst[31:29]) + CopyW'(1);
      CountNr: return CopyW'(inst[17:15]) + CopyW'(1);
      default: return CopyW'(1);
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // START BUFFER
  cfe_seq_start_t start_buf_q;
  logic           start_buf_valid_q;
  logic           take_uc;
  logic           take_dec;
  logic           take_any;
  cfe_seq_start_t port_start;
  cfe_seq_start_t next_start;

  assign uc_start_ready_o  = !start_buf_valid_q;
  assign dec_start_ready_o = !start_buf_valid_q && !uc_start_valid_i;
  assign take_uc           = uc_start_valid_i && uc_start_ready_o;
  assign take_dec          = dec_start_valid_i && dec_start_ready_o;
  assign take_any          = take_uc || take_dec;
  assign port_start        = take_uc ? uc_start_i : dec_start_i;
  assign next_start        = start_buf_valid_q ? start_buf_q : port_start;

  // TRAP START
  cfe_seq_start_t                  trap_start_q;
  logic                            trap_pend_q;
  cfe_seq_start_t                  trap_start;
  logic           [          31:0] trap_cause_q;  // cause word, context word 1
  logic           [     XlenW-1:0] trap_value_q;
  logic           [TrapIndexW-1:0] trap_index;

  assign trap_index = {redirect_i.trap_priv == PrivS, redirect_i.trap_intr, redirect_i.trap};

  always_comb begin
    trap_start         = '0;
    trap_start.entry   = UcTrapBase + (UaddrW'(trap_index) << TrapShift);
    trap_start.pc      = redirect_i.target;
    trap_start.rvc     = redirect_i.rvc;
    trap_start.ftq_idx = redirect_i.ftq_idx;
    trap_start.slot    = redirect_i.slot;
  end

  // ROUTINE STATE
  typedef logic [TagW-1:0] tag_t;

  logic run_q;
  cfe_seq_start_t ctx_q;
  logic ctx_trap_q;
  tag_t ctx_tag_q;
  logic [UaddrW-1:0] fetch_pc_q;
  logic fetch_first_q;
  logic detour_q;  // next group is a detour of detour_len_q + 1 words
  logic [DetourLenW-1:0] detour_len_q;
  logic [UaddrW-1:0] detour_ret_q;

  // Q1 AND Q2 REGISTERS
  logic q1_valid_q;
  logic q1_tail_q;  // last group issued for the running routine
  logic [UaddrW-1:0] q1_base_q;
  logic [LaneNumW-1:0] q1_num_q;
  logic [UcBanks-1:0] q1_patch_q;  // by lane
  logic [UcBanks-1:0] q1_live_q;  // by bank, patch word on pram_rdata_i
  logic [UcBanks-1:0][UwordW-1:0] q1_rom_q;  // by bank, ROM or held patch word
  logic q1_first_q;
  logic q1_trap_q;
  tag_t q1_tag_q;
  cfe_seq_start_t q1_ctx_q;

  cfe_uword_t [UcBanks-1:0] q2_word_q;
  logic [UcBanks-1:0] q2_patch_q;
  logic [UcBanks-1:0][CopyW-1:0] q2_copies_q;
  logic [TotalW-1:0] q2_total_q;
  logic [TotalW-1:0] q2_ptr_q;
  logic q2_valid_q;
  logic q2_first_q;
  logic q2_end_q;
  logic q2_serial_q;
  logic q2_trap_q;
  tag_t q2_tag_q;
  cfe_seq_start_t q2_ctx_q;

  // Q1 CHECK
  // The group is cut after its first word that does not fall through. Its
  // successor is compared with the address Q0 is fetching, and on a mismatch Q0
  // refetches from the successor, which is the one dead cycle of a patch jump.
  // A group whose end Q0 already saw is not checked, since Q0 has moved on.
  cfe_uword_t [UcBanks-1:0] q1_word;
  logic [UcBanks-1:0][UaddrW-1:0] q1_succ;
  logic [UcBanks-1:0] q1_keep;
  logic [UaddrW-1:0] q1_group_succ;
  logic q1_ends;
  logic q1_serial;
  logic check_stop;
  logic check_redirect;

  always_comb begin
    logic found;
    found         = 1'b0;
    q1_keep       = '0;
    q1_group_succ = '0;
    q1_ends       = 1'b0;
    q1_serial     = 1'b0;
    for (int unsigned lane = 0; lane < UcBanks; lane++) begin
      logic [UcBankW-1:0] bank;
      bank = q1_base_q[UcBankW-1:0] + UcBankW'(lane);
      q1_word[lane] = q1_live_q[bank] ? cfe_uword_t'(pram_rdata_i[bank])
                                       : cfe_uword_t'(q1_rom_q[bank]);
      q1_succ[lane] = (q1_word[lane].seq == SeqJump) ? q1_word[lane].value
                                                      : q1_base_q + UaddrW'(lane + 1);
      if (!found && (LaneNumW'(lane) < q1_num_q)) begin
        q1_keep[lane] = 1'b1;
        if (q1_word[lane].seq != SeqNext || LaneNumW'(lane + 1) == q1_num_q) begin
          found         = 1'b1;
          q1_group_succ = q1_succ[lane];
          q1_ends       = q1_word[lane].seq inside {SeqEnd, SeqEndSerial};
          q1_serial     = q1_word[lane].seq == SeqEndSerial;
        end
      end
    end
  end

  assign check_stop     = q1_valid_q && q1_tail_q && q1_ends;
  assign check_redirect = q1_valid_q && q1_tail_q && !q1_ends && (q1_group_succ != fetch_pc_q);

  // Q2 EXPANSION STATE
  localparam int unsigned CarryW = 2;  // up to 3 parked micro-ops
  localparam int unsigned LaneMax = 2 * SeqLanes - 1;  // carry and beat together

  cfe_uop_t [SeqLanes-2:0] carry_q;
  cfe_uop_t [SeqLanes-1:0] beat_uop;
  logic     [  CarryW-1:0] carry_count_q;
  logic                    carry_trap_q;
  tag_t                    carry_tag_q;
  logic     [LaneNumW-1:0] q2_beat;  // group micro-ops offered this cycle
  logic     [LaneNumW-1:0] lane_count;  // carry plus beat, up to 7
  logic                    q2_end_view;  // this beat holds the routine's last micro-op
  logic                    q2_join;  // the beat may share the group with the carry
  logic                    q2_park;
  logic                    q2_full_next;  // a group of four words waits in Q1
  logic                    q2_used;  // the beat leaves Q2 this cycle
  logic                    q2_group_done;
  logic     [LaneNumW-1:0] carry_next;
  logic                    carry_end_q;  // the carry holds a routine's last micro-op
  cfe_uop_t [ LaneMax-1:0] cat_uop;
  logic                    q2_last_beat;
  logic                    q2_fire;
  logic                    q2_accept;
  logic                    q1_advance;
  logic                    q1_free;

  // An empty Q2 is not refilled while a carry waits on the port, because the new
  // beat would change the group on offer, either its spare lanes or its length.
  // The group on offer is the oldest routine's, so it can leave in a flush that
  // keeps that routine.
  assign q2_last_beat = (q2_ptr_q + TotalW'(SeqLanes)) >= q2_total_q;
  assign q2_fire = seq_valid_o && seq_ready_i && (!flush_i.valid || keep_i) && !redirect_i.valid;
  assign q2_accept = q2_group_done || (!q2_valid_q && (seq_ready_i || !seq_valid_o));
  assign q1_advance = q1_valid_q && q2_accept;
  assign q1_free = !q1_valid_q || q1_advance;

  // ROUTINE BEGIN
  logic fetch_free;
  logic begin_trap;
  logic begin_start;
  logic q0_issue;
  logic q0_end_issue;
  logic q0_end;  // group ends on a ROM word, so the next routine can begin

  assign fetch_free = !run_q || check_stop || q0_end_issue;
  assign begin_trap = trap_pend_q && !commit_pending_i && fetch_free;
  assign begin_start = (start_buf_valid_q || take_any) && !trap_pend_q && !commit_pending_i &&
                       fetch_free && !flush_i.valid;
  assign q0_issue = run_q && q1_free && !check_stop && !check_redirect;
  assign q0_end_issue = q0_issue && q0_end;

  // Q0 ADDRESSES AND CAM
  logic [   UcBanks-1:0][ UaddrW-1:0] bank_addr;
  logic [   UcBanks-1:0]              bank_patch;
  logic [   UcBanks-1:0][RomRowW-1:0] rom_row;
  logic [   UcBanks-1:0][ UwordW-1:0] rom_word;
  logic [   UcBanks-1:0]              lane_patch;
  logic [  LaneNumW-1:0]              q0_limit;
  logic [  LaneNumW-1:0]              q0_num;
  logic [    UaddrW-1:0]              q0_next_pc;
  logic                               q0_detour;
  logic [DetourLenW-1:0]              q0_detour_len;
  logic [    UaddrW-1:0]              q0_detour_ret;
  logic                               q0_hit;

  always_comb begin
    for (int unsigned bank = 0; bank < UcBanks; bank++) begin
      logic [UcBankW-1:0] lane;
      lane = UcBankW'(bank) - fetch_pc_q[UcBankW-1:0];
      bank_addr[bank] = fetch_pc_q + UaddrW'(lane);
      rom_row[bank] = bank_addr[bank][UaddrW-2:UcBankW];
    end
  end

  // The CAM answers combinationally, so its result is used in a block of its own
  always_comb begin
    for (int unsigned bank = 0; bank < UcBanks; bank++) begin
      bank_patch[bank] = cam_result_i[bank].hit || bank_addr[bank][UaddrW-1];
    end
  end

  assign cam_addr_o = bank_addr;

  cfe_ucode_rom u_rom (
      .row_i (rom_row),
      .word_o(rom_word)
  );

  cfe_uword_t     [UcBanks-1:0]             rom_entry;
  cfe_useq_kind_e [UcBanks-1:0]             rom_seq;
  logic           [UcBanks-1:0][UaddrW-1:0] rom_value;

  always_comb begin
    for (int unsigned bank = 0; bank < UcBanks; bank++) begin
      rom_entry[bank] = cfe_uword_t'(rom_word[bank]);
      rom_seq[bank]   = rom_entry[bank].seq;
      rom_value[bank] = rom_entry[bank].value;
    end
  end

  // Sequencing of ROM words is read in Q0, so that an end or a jump costs no
  // cycle. A patch word is read a cycle later and checked in Q1, and an end
  // behind it is left to that check.
  always_comb begin
    logic found;
    logic patch_before;
    found         = 1'b0;
    patch_before  = 1'b0;
    q0_end        = 1'b0;
    q0_limit      = detour_q ? LaneNumW'(detour_len_q) + LaneNumW'(1) : FullGroup;
    q0_num        = q0_limit;
    q0_detour     = 1'b0;
    q0_detour_len = '0;
    q0_detour_ret = '0;
    q0_next_pc    = detour_q ? detour_ret_q : fetch_pc_q + UaddrW'(UcBanks);
    q0_hit        = 1'b0;
    lane_patch    = '0;
    for (int unsigned lane = 0; lane < UcBanks; lane++) begin
      logic [UcBankW-1:0] bank;
      bank = fetch_pc_q[UcBankW-1:0] + UcBankW'(lane);
      lane_patch[lane] = bank_patch[bank];
      if (!found && LaneNumW'(lane) < q0_limit) begin
        q0_hit = q0_hit || cam_result_i[bank].hit;
        if (cam_result_i[bank].hit && cam_result_i[bank].detour) begin
          found = 1'b1;
          q0_num = LaneNumW'(lane + 1);
          q0_detour = 1'b1;
          q0_detour_len = cam_result_i[bank].length;
          q0_detour_ret = cam_result_i[bank].ret;
          q0_next_pc = {
            1'b1, (UaddrW - 1 - PatchIdxW)'(0), cam_result_i[bank].index + PatchIdxW'(1)
          };
        end else if (!bank_patch[bank] && rom_seq[bank] != SeqNext) begin
          found = 1'b1;
          q0_num = LaneNumW'(lane + 1);
          q0_end = !patch_before && rom_seq[bank] inside {SeqEnd, SeqEndSerial};
          q0_next_pc = (rom_seq[bank] == SeqJump) ? rom_value[bank] : q0_next_pc;
        end
        patch_before = patch_before || bank_patch[bank];
      end
    end
  end

  // PATCH RAM READ
  // The patch unit reads every bank whose Q0 address hits or lies in the patch
  // RAM in every cycle of a routine, whether Q0 issues or not. The enable then
  // comes from a flop and not from the Q1 check and seq_ready_i, which arrived
  // too late for the macro enables. Q1 takes the patch words from the RAM in
  // its first cycle and keeps them in q1_rom_q for the cycles after, because a
  // later read may already have replaced them.
  assign pram_run_o = run_q;

  // Q1 TO Q2 COPIES
  logic [UcBanks-1:0][CopyW-1:0] q1_copies;
  logic [ TotalW-1:0]            q1_total;

  always_comb begin
    q1_total = '0;
    for (int unsigned lane = 0; lane < UcBanks; lane++) begin
      q1_copies[lane] = q1_keep[lane] ? word_copies(q1_word[lane], q1_ctx_q.inst) : '0;
      q1_total        = q1_total + TotalW'(q1_copies[lane]);
    end
  end

  // ROUTINE TAGS
  // A begin takes a tag that no stage with work holds, so a routine keeps a tag of
  // its own for as long as it waits, however many routines begin and are dropped
  // behind it. At most three routines hold stages when one begins, so a tag is
  // always free.
  logic [TagN-1:0] tag_held;
  tag_t            free_tag;

  always_comb begin
    tag_held = '0;
    if (run_q) begin
      tag_held[ctx_tag_q] = 1'b1;
    end
    if (q1_valid_q) begin
      tag_held[q1_tag_q] = 1'b1;
    end
    if (q2_valid_q) begin
      tag_held[q2_tag_q] = 1'b1;
    end
    if (carry_count_q != '0) begin
      tag_held[carry_tag_q] = 1'b1;
    end
    free_tag = '0;
    for (int tag = TagN - 1; tag >= 0; tag--) begin
      if (!tag_held[tag]) begin
        free_tag = tag_t'(tag);
      end
    end
  end

  // FLUSH SPARES
  // A flush spares trap-entry work, and with keep_i the routine that the queue has
  // shown early or that the FTQ has claimed. That routine is the oldest one here,
  // so a stage is kept when its tag equals the tag of the oldest stage that holds
  // work. A routine still in Q0 alone has the context's tag as the oldest.
  tag_t oldest_tag;
  logic ctx_spare;
  logic q1_spare;
  logic q2_spare;
  logic carry_spare;

  always_comb begin
    oldest_tag = ctx_tag_q;
    if (carry_count_q != '0) begin
      oldest_tag = carry_tag_q;
    end else if (q2_valid_q) begin
      oldest_tag = q2_tag_q;
    end else if (q1_valid_q) begin
      oldest_tag = q1_tag_q;
    end
  end

  assign ctx_spare   = ctx_trap_q || (keep_i && (ctx_tag_q == oldest_tag));
  assign q1_spare    = q1_trap_q || (keep_i && (q1_tag_q == oldest_tag));
  assign q2_spare    = q2_trap_q || (keep_i && (q2_tag_q == oldest_tag));
  assign carry_spare = carry_trap_q || (keep_i && (carry_tag_q == oldest_tag));

  // CONTROL FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_buf_valid_q <= '0;
      trap_pend_q       <= 1'b0;
      run_q             <= 1'b0;
      ctx_trap_q        <= 1'b0;
      ctx_tag_q         <= '0;
      fetch_pc_q        <= '0;
      fetch_first_q     <= 1'b0;
      detour_q          <= 1'b0;
      detour_len_q      <= '0;
      detour_ret_q      <= '0;
      q1_valid_q        <= 1'b0;
      q1_tail_q         <= 1'b0;
      q1_trap_q         <= 1'b0;
      q1_tag_q          <= '0;
      q1_first_q        <= 1'b0;
      q1_base_q         <= '0;
      q1_num_q          <= '0;
      q1_patch_q        <= '0;
      q1_live_q         <= '0;
      q2_valid_q        <= 1'b0;
      q2_trap_q         <= 1'b0;
      q2_tag_q          <= '0;
      q2_first_q        <= 1'b0;
      q2_end_q          <= 1'b0;
      q2_serial_q       <= 1'b0;
      q2_ptr_q          <= '0;
      q2_total_q        <= '0;
      carry_count_q     <= '0;
      carry_trap_q      <= 1'b0;
      carry_tag_q       <= '0;
      carry_end_q       <= 1'b0;
    end else if (redirect_i.valid) begin
      q1_live_q         <= '0;
      start_buf_valid_q <= 1'b0;
      trap_pend_q       <= redirect_i.kind == RedirException;
      run_q             <= 1'b0;
      q1_valid_q        <= 1'b0;
      q2_valid_q        <= 1'b0;
      carry_count_q     <= '0;
      carry_end_q       <= 1'b0;
    end else begin
      // start buffer
      if (flush_i.valid || begin_start || take_any) begin
        start_buf_valid_q <= !flush_i.valid && !begin_start;
      end
      if (begin_trap) begin
        trap_pend_q <= 1'b0;
      end

      // fetch state
      // A flush spares a trap-entry routine, because the flush that follows an
      // exception redirect would otherwise drop the trap.
      if (begin_trap || begin_start) begin
        run_q         <= 1'b1;
        ctx_trap_q    <= begin_trap;
        ctx_tag_q     <= free_tag;
        fetch_pc_q    <= begin_trap ? trap_start_q.entry : next_start.entry;
        fetch_first_q <= 1'b1;
        detour_q      <= 1'b0;
      end else if ((flush_i.valid && !ctx_spare) || check_stop) begin
        run_q <= 1'b0;
      end else if (check_redirect) begin
        fetch_pc_q <= q1_group_succ;
        detour_q   <= 1'b0;
      end else if (q0_issue) begin
        run_q         <= !q0_end;
        fetch_pc_q    <= q0_next_pc;
        fetch_first_q <= 1'b0;
        detour_q      <= q0_detour;
        detour_len_q  <= q0_detour_len;
        detour_ret_q  <= q0_detour_ret;
      end

      // Q1
      q1_live_q <= q0_issue ? bank_patch : '0;
      if (q0_issue && !(flush_i.valid && !ctx_spare)) begin
        q1_valid_q <= 1'b1;
        q1_tail_q  <= !q0_end;
        q1_trap_q  <= ctx_trap_q;
        q1_tag_q   <= ctx_tag_q;
        q1_first_q <= fetch_first_q;
        q1_base_q  <= fetch_pc_q;
        q1_num_q   <= q0_num;
        q1_patch_q <= lane_patch;
      end else if (flush_i.valid && !q1_spare) begin
        q1_valid_q <= 1'b0;
      end else begin
        if (q1_advance) begin
          q1_valid_q <= 1'b0;
        end
        if (check_stop) begin
          q1_tail_q <= 1'b0;
        end
      end

      // Q2
      // Only spared work survives a flush. The flags of the group that Q2 will
      // hold decide, because an empty stage keeps its last group's flags.
      if (flush_i.valid && !(q1_advance ? q1_spare : (q2_valid_q && q2_spare))) begin
        q2_valid_q <= 1'b0;
      end else if (q1_advance) begin
        q2_valid_q  <= 1'b1;
        q2_trap_q   <= q1_trap_q;
        q2_tag_q    <= q1_tag_q;
        q2_first_q  <= q1_first_q;
        q2_end_q    <= q1_ends;
        q2_serial_q <= q1_serial;
        q2_ptr_q    <= '0;
        q2_total_q  <= q1_total;
      end else if (q2_group_done) begin
        q2_valid_q <= 1'b0;
      end else if (q2_used) begin
        q2_ptr_q <= q2_ptr_q + TotalW'(SeqLanes);
      end

      // Q2 carry
      if (flush_i.valid && !(q2_join ? q2_spare : carry_spare)) begin
        carry_count_q <= '0;
        carry_end_q   <= 1'b0;
      end else if (q2_park) begin
        carry_count_q <= CarryW'(lane_count);
        carry_trap_q  <= q2_trap_q;
        carry_tag_q   <= q2_tag_q;
      end else if (q2_fire) begin
        carry_count_q <= CarryW'(carry_next);
        carry_end_q   <= q2_join && q2_end_view && carry_next != '0;
        if (q2_join) begin
          carry_trap_q <= q2_trap_q;
          carry_tag_q  <= q2_tag_q;
        end
      end
    end
  end

  // DATAPATH FLOPS
  always_ff @(posedge clk_i) begin
    if (take_any && !begin_start) begin
      start_buf_q <= port_start;
    end
    if (redirect_i.valid) begin
      trap_start_q <= trap_start;
      trap_cause_q <= {redirect_i.trap_intr, 27'b0, redirect_i.trap};
      trap_value_q <= redirect_i.trap_value;
    end
    if (begin_trap || begin_start) begin
      ctx_q <= begin_trap ? trap_start_q : next_start;
    end
    if (q0_issue) begin
      q1_rom_q <= rom_word;
      q1_ctx_q <= ctx_q;
    end else begin
      for (int unsigned bank = 0; bank < UcBanks; bank++) begin
        if (q1_live_q[bank]) begin
          q1_rom_q[bank] <= pram_rdata_i[bank];
        end
      end
    end
    if (q2_park) begin
      carry_q <= cat_uop[SeqLanes-2:0];
    end else if (q2_fire) begin
      carry_q <= cat_uop[LaneMax-1:SeqLanes];
    end
    if (q1_advance) begin
      q2_word_q   <= q1_word;
      q2_patch_q  <= q1_patch_q;
      q2_copies_q <= q1_copies;
      q2_ctx_q    <= q1_ctx_q;
    end
  end

  // CONTEXT WORDS
  // The trap words are read from the one trap register, because any redirect that
  // could replace it also empties every stage.
  logic [CtxWords-1:0][31:0] context_word;

  always_comb begin
    context_word          = '0;
    context_word[CtxInst] = q2_ctx_q.inst;
    if (q2_trap_q) begin
      context_word[CtxCause]  = trap_cause_q;
      context_word[CtxTvalLo] = trap_value_q[31:0];
      context_word[CtxTvalHi] = trap_value_q[63:32];
    end
  end

  // Q2 PACKING
  // Lanes are taken from the carry, then from the beat. Every beat is used up in
  // its cycle, and what does not fit four lanes waits in the carry. A part-filled
  // group goes out only at the routine's end, or when a full group waits in Q1
  // behind it, because holding it then would only delay the routine's end. A
  // carry that ends a routine goes out alone, so two routines never share a group.
  assign q2_join = q2_valid_q && !carry_end_q;
  assign q2_beat = !q2_join ? '0 : q2_last_beat ? LaneNumW'(q2_total_q - q2_ptr_q) : FullGroup;
  assign lane_count = LaneNumW'(carry_count_q) + q2_beat;
  assign q2_end_view = (q2_join && q2_end_q && q2_last_beat) || carry_end_q;
  assign q2_full_next = q1_valid_q && q1_num_q == FullGroup;
  assign seq_valid_o = lane_count >= FullGroup ||
                       ((q2_end_view || q2_full_next) && lane_count != '0);
  assign q2_park = q2_join && !seq_valid_o;
  assign q2_used = q2_park || (q2_fire && q2_join);
  assign q2_group_done = q2_used && q2_last_beat;
  assign carry_next = (lane_count > FullGroup) ? lane_count - FullGroup : '0;

  // Q2 FILL
  always_comb begin
    for (int unsigned out = 0; out < SeqLanes; out++) begin
      logic       [  TotalW-1:0] index;
      logic       [  TotalW-1:0] start;
      logic       [ UcBankW-1:0] lane;
      logic       [CopyIdxW-1:0] copy;
      logic       [ OffsetW-1:0] offset;
      /* verilator lint_off UNUSEDSIGNAL */
      cfe_uword_t                word;
      /* verilator lint_on UNUSEDSIGNAL */
      cfe_uop_t                  uop;
      index = q2_ptr_q + TotalW'(out);
      lane  = '0;
      start = '0;
      for (int unsigned w = 1; w < UcBanks; w++) begin
        logic [TotalW-1:0] bound;
        bound = '0;
        for (int unsigned prev = 0; prev < w; prev++) begin
          bound = bound + TotalW'(q2_copies_q[prev]);
        end
        if (index >= bound && q2_copies_q[w] != '0) begin
          lane  = UcBankW'(w);
          start = bound;
        end
      end
      copy = CopyIdxW'(index - start);
      word = q2_word_q[lane];
      offset = (word.step[0] ? OffsetW'(copy) : '0) + (word.step[1] ? OffsetW'(copy) << 1 : '0);

      uop = '0;
      uop.unit = word.unit;
      uop.op = word.op;
      uop.rd = sel_reg(word.rd, q2_ctx_q.inst, offset);
      uop.rs1 = sel_reg(word.rs1, q2_ctx_q.inst, offset);
      uop.rs2 = sel_reg(word.rs2, q2_ctx_q.inst, offset);
      uop.rs3 = field_reg(word.rs3, q2_ctx_q.inst, offset);
      uop.use_imm = word.imm != ImmNone;
      unique case (word.imm)
        ImmWord:    uop.imm = {{(32 - UaddrW) {word.value[UaddrW-1]}}, word.value};
        ImmContext: uop.imm = context_word[word.value[1:0]];
        ImmOffset:  uop.imm = 32'(offset);
        default:    uop.imm = '0;
      endcase
      uop.aux = {
        q2_ctx_q.inst[28:26],
        offset,
        1'b0,
        q2_ctx_q.inst[31:29],
        q2_ctx_q.inst[25],
        q2_ctx_q.inst[14:12]
      };
      uop.pc = q2_ctx_q.pc;
      uop.rvc = q2_ctx_q.rvc;
      uop.ftq_idx = q2_ctx_q.ftq_idx;
      uop.slot = q2_ctx_q.slot;
      uop.first = q2_first_q && index == '0;
      uop.last = q2_end_q && index == q2_total_q - TotalW'(1);
      uop.from_rom = !q2_patch_q[lane];
      uop.from_patch = q2_patch_q[lane];
      uop.serialize = q2_serial_q && uop.last;
      uop.gen = gen_i;
      beat_uop[out] = uop;
    end
  end

  // Carry first, then the beat
  always_comb begin
    for (int unsigned out = 0; out < LaneMax; out++) begin
      logic [CarryW-1:0] from_beat;
      from_beat = CarryW'(out) - carry_count_q;
      if (out < SeqLanes - 1 && LaneNumW'(out) < LaneNumW'(carry_count_q)) begin
        cat_uop[out] = carry_q[CarryW'(out)];
      end else begin
        cat_uop[out] = beat_uop[from_beat];
      end
    end
  end

  always_comb begin
    seq_group_o = '0;
    for (int unsigned out = 0; out < SeqLanes; out++) begin
      seq_group_o.valid[out] = seq_valid_o && LaneNumW'(out) < lane_count;
      seq_group_o.uop[out] = cat_uop[out];
      seq_group_o.uop[out].gen = gen_i;
    end
  end

  assign idle_o = !run_q && !q1_valid_q && !q2_valid_q && carry_count_q == '0;

  // EVENTS
  assign events_o.patch_hit = q0_issue && q0_hit;
  assign events_o.commit    = patch_swap_i;

  // Only the valid bits and kinds of the redirect and flush are used here
  logic unused_inputs;
  assign unused_inputs = ^{redirect_i, flush_i, q2_ctx_q.entry, Cfg};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_valid_o |-> seq_group_o.valid[0] && ((seq_group_o.valid & (seq_group_o.valid + 1'b1)) == '0));

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_valid_o && !seq_ready_i && (!flush_i.valid || keep_i) && !redirect_i.valid
    |=> seq_valid_o && $stable(
      seq_group_o
  ));

  a_no_begin_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_pending_i |-> !begin_trap && !begin_start);

  a_patch_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    q0_issue |-> (cam_result_i[0].hit -> cam_result_i[0].index[UcBankW-1:0] == 2'd0) &&
                 (cam_result_i[1].hit -> cam_result_i[1].index[UcBankW-1:0] == 2'd1) &&
                 (cam_result_i[2].hit -> cam_result_i[2].index[UcBankW-1:0] == 2'd2) &&
                 (cam_result_i[3].hit -> cam_result_i[3].index[UcBankW-1:0] == 2'd3));

  a_start_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_buf_valid_q |-> !take_any);

  a_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_valid_o |-> (&seq_group_o.valid) || q2_end_view || q2_full_next);

  a_carry_no_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    q2_park |-> !q2_end_view && lane_count < FullGroup);

  a_carry_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    carry_end_q |-> seq_valid_o && lane_count == LaneNumW'(carry_count_q));

  // The routine shown early still has its last group here, and it stays the
  // oldest routine for as long as keep_i is high
  a_keep_has_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep_i |-> !idle_o);

  logic keep_q;
  tag_t kept_tag_q;

  always_ff @(posedge clk_i) begin
    keep_q <= rst_ni && keep_i && !redirect_i.valid;
    if (!keep_q) begin
      kept_tag_q <= oldest_tag;
    end
  end

  a_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    begin_trap || begin_start |-> !(&tag_held));

  // Routine order from the stages alone, without tags. A stage holds a younger
  // routine than the oldest when an older stage with work holds that routine's end.
  logic q2_younger;
  logic q1_younger;
  logic ctx_younger;

  assign q2_younger  = carry_count_q != '0 && carry_end_q;
  assign q1_younger  = q2_younger || (q2_valid_q && q2_end_q);
  assign ctx_younger = q1_younger || (q1_valid_q && !q1_tail_q);

  // A kept routine survives the flush, also one that has not left Q0
  a_keep_spares :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i.valid && keep_i && !redirect_i.valid && !(q2_fire && q2_end_view) |=> !idle_o);

  a_keep_spares_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i.valid && keep_i && !redirect_i.valid |->
      (!run_q || ctx_younger || ctx_spare) && (!q1_valid_q || q1_younger || q1_spare) &&
      (!q2_valid_q || q2_younger || q2_spare) && (carry_count_q == '0 || carry_spare));

  a_keep_drops_younger :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i.valid && keep_i && !redirect_i.valid |->
      !(run_q && ctx_younger && ctx_spare) && !(q1_valid_q && q1_younger && q1_spare) &&
      !(q2_valid_q && q2_younger && q2_spare));

  a_keep_one_routine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    keep_i && keep_q |-> oldest_tag == kept_tag_q);

  a_group_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q2_valid_q |-> q2_total_q != '0);
`endif

endmodule
