// Pre-decode and alignment of fetch windows into instruction groups.
module cfe_predecode
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  cfe_flush_t                        flush_i,
    input  logic                              win_valid_i,
    input  cfe_fetch_window_t                 win_i,
    output logic                              win_ready_o,
    input  logic                              streamed_i,
    input  cfe_enc_match_t    [EncMatchN-1:0] enc_match_i,
    output logic                              inst_valid_o,
    output cfe_inst_group_t                   inst_group_o,
    input  logic                              inst_ready_i,
    output cfe_pd_redirect_t                  pd_redirect_o,
    output logic                              pd_keep_o,
    output logic                              pd_straddler_o,
    output cfe_slot_wb_t                      slot_wb_o
);

  localparam int unsigned HalfW = 16;
  localparam int unsigned CountW = 3;
  localparam int unsigned EndW = 5;  // instruction end in halfwords, 0 to 17
  localparam logic [SlotW-1:0] LastSlot = SlotW'(WinSlots - 1);
  localparam logic [EndW-1:0] WinEnd = EndW'(WinSlots);

  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;

  typedef logic [VaW-1:5] win_addr_t;
  typedef logic [WinSlots-1:0] slot_mask_t;

  function automatic logic is_link(logic [4:0] r);
    return (r == 5'd1) || (r == 5'd5);
  endfunction

  function automatic logic [VaW-1:0] jal_offset(logic [31:12] inst);
    return VaW'(signed'({inst[31], inst[19:12], inst[20], inst[30:21], 1'b0}));
  endfunction

  function automatic logic [VaW-1:0] cj_offset(logic [12:2] inst);
    return VaW'(signed'({
      inst[12], inst[8], inst[10:9], inst[6], inst[7], inst[2], inst[11], inst[5:3], 1'b0
    }));
  endfunction

  // 32-bit form of a compressed transfer, as decode expands it
  function automatic logic [31:0] rvc_cti_form(logic [15:0] h);
    logic [ 4:0] form;
    logic [ 4:0] rs1_c;
    logic [20:1] j_imm;
    logic [12:1] b_imm;
    form  = {h[15:13], h[1:0]};
    rs1_c = {2'b01, h[9:7]};
    j_imm = {{9{h[12]}}, h[12], h[8], h[10:9], h[6], h[7], h[2], h[11], h[5:3]};
    b_imm = {{4{h[12]}}, h[12], h[6:5], h[2], h[11:10], h[4:3]};
    case (form)
      5'b101_01: return {j_imm[20], j_imm[10:1], j_imm[11], j_imm[19:12], 5'd0, OpJal};
      5'b110_01:
      return {b_imm[12], b_imm[10:5], 5'd0, rs1_c, 3'b000, b_imm[4:1], b_imm[11], OpBranch};
      5'b111_01:
      return {b_imm[12], b_imm[10:5], 5'd0, rs1_c, 3'b001, b_imm[4:1], b_imm[11], OpBranch};
      default: return {12'b0, h[11:7], 3'b000, 4'b0, h[12], OpJalr};
    endcase
  endfunction

  function automatic logic enc_hit(cfe_enc_match_t [EncMatchN-1:0] entries, logic [31:0] inst);
    logic found;
    found = 1'b0;
    for (int k = 0; k < EncMatchN; k++) begin
      if (entries[k].valid && (((inst ^ entries[k].value) & entries[k].mask) == '0)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // WINDOW STAGE STATE
  logic s1_valid_q;
  logic s1_fresh_q;
  logic [AxiDataW-1:0] s1_data_q;
  win_addr_t s1_base_q;
  logic [FtqIdxW-1:0] s1_ftq_q;
  logic [SlotW-1:0] s1_end_q;
  logic s1_taken_q;
  logic s1_taken_rvc_q;
  cfe_br_e s1_taken_kind_q;
  logic [VaW-1:0] s1_target_q;
  cfe_fault_e s1_fault_q;
  cfe_line_id_t s1_line_q;
  logic s1_installed_q;
  logic [EpochW-1:0] s1_epoch_q;
  logic s1_check_q;  // window is a block whose end is checked
  slot_mask_t s1_starts_q;
  slot_mask_t s1_len32_q;
  slot_mask_t s1_first_q;
  slot_mask_t s1_last_q;
  slot_mask_t s1_cond_q;
  slot_mask_t s1_cti_q;
  slot_mask_t s1_jump_q;  // direct jump or return
  slot_mask_t s1_ret_q;  // return form, not the predicted-taken end
  slot_mask_t s1_tret_q;  // predicted-taken return end of the other length
  slot_mask_t s1_sent_q;
  logic s1_strad_q;  // a 32-bit instruction at the last slot waits for its upper half
  logic s1_lead_valid_q;  // the block's first instruction starts in this window
  logic [SlotW-1:0] s1_lead_q;  // its slot, also when it lies after end_slot

  // Straddler completed by this window
  logic sg_valid_q;
  cfe_inst_t sg_inst_q;
  logic sg_redir_q;
  logic sg_block_q;  // its redirect does not hand the straddler over
  cfe_pd_redirect_t sg_redirect_q;

  // Lower half of a straddler
  logic ph_valid_q;
  logic [HalfW-1:0] ph_half_q;
  win_addr_t ph_base_q;
  logic [FtqIdxW-1:0] ph_ftq_q;
  logic ph_taken_q;
  logic [VaW-1:0] ph_target_q;
  logic ph_first_q;
  cfe_line_id_t ph_line_q;
  logic ph_installed_q;
  logic [EpochW-1:0] ph_epoch_q;

  // Carried end of the last block that was not taken
  logic carry_valid_q;
  win_addr_t carry_base_q;
  logic [EndW-1:0] carry_end_q;
  logic [FtqIdxW-1:0] carry_idx_q;  // FTQ entry of the carrying block

  logic drop_q;
  cfe_pd_redirect_t redirect_q;
  logic redirect_keep_q;  // the FTQ goes on behind the head that went to decode
  logic redirect_straddler_q;  // only the straddler of the block before went to decode
  cfe_slot_wb_t slot_wb_q;

  logic unused_flush_src;
  assign unused_flush_src = ^flush_i.src;

  // WINDOW DECODE
  logic       [HalfW-1:0] hw        [WinSlots+1];
  win_addr_t              in_base;
  logic       [SlotW-1:0] in_slot;
  logic                   in_fault;
  logic                   strad_seq;
  logic                   strad_bad;
  logic       [ EndW-1:0] start_min;
  logic       [ EndW-1:0] start;
  slot_mask_t             in_len32;
  slot_mask_t             reach;
  slot_mask_t             in_starts;
  slot_mask_t             in_first;
  slot_mask_t             in_last;
  slot_mask_t             in_cond;
  slot_mask_t             in_cti;
  slot_mask_t             in_jump;
  slot_mask_t             in_match;
  slot_mask_t             in_ret;
  slot_mask_t             in_tret;
  logic                   in_strad;
  logic       [ EndW-1:0] in_end;
  logic       [     31:0] sg_bits;
  logic                   sg_match;
  logic                   load;

  always_comb begin
    for (int k = 0; k < WinSlots; k++) begin
      hw[k] = win_i.data[k*HalfW+:HalfW];
    end
    hw[WinSlots] = '0;
  end

  assign in_base   = win_i.blk.pc[VaW-1:5];
  assign in_slot   = win_i.blk.pc[4:1];
  assign in_fault  = (win_i.fault != FaultNone);
  assign strad_seq = ph_valid_q && (win_i.extra || (in_base == ph_base_q + 1'b1));
  assign strad_bad = ph_valid_q && !strad_seq;

  // Start at the later of the block start and the carried end
  // The carry holds only for the next FTQ entry and only while no younger block
  // has gone past. A block streamed from the micro-op cache never passes here, so
  // it drops the carry, and the micro-op cache moves the start of the first block
  // it sends after it.
  logic carry_here;

  assign carry_here = carry_valid_q && ((win_i.blk.ftq_idx == carry_idx_q + 1'b1) ||
                      (carry_idx_q == FtqIdxW'(Cfg.ftq_entries - 1) && win_i.blk.ftq_idx == '0));

  always_comb begin
    start_min = '0;
    if (carry_here && (in_base == carry_base_q)) begin
      start_min = carry_end_q;
    end else if (carry_here && (in_base == carry_base_q + 1'b1) && (carry_end_q > WinEnd)) begin
      start_min = carry_end_q - WinEnd;
    end
    start = ({1'b0, in_slot} > start_min) ? {1'b0, in_slot} : start_min;
  end

  // Boundary chain
  always_comb begin
    for (int k = 0; k < WinSlots; k++) begin
      in_len32[k] = (hw[k][1:0] == 2'b11);
    end
    for (int k = 0; k < WinSlots; k++) begin
      reach[k] = (start == EndW'(k));
      if (k >= 1) reach[k] = reach[k] || (reach[k-1] && !in_len32[k-1]);
      if (k >= 2) reach[k] = reach[k] || (reach[k-2] && in_len32[k-2]);
    end
  end

  always_comb begin
    in_starts = '0;
    for (int k = 0; k < WinSlots; k++) begin
      in_starts[k] = reach[k] && (SlotW'(k) <= win_i.blk.end_slot);
    end
    if (win_i.extra || strad_bad) begin
      in_starts = '0;
    end else if (in_fault) begin
      in_starts = in_starts & (~in_starts + 1'b1);
    end
    in_first = in_starts & (~in_starts + 1'b1);
    in_last  = '0;
    in_end   = '0;
    for (int k = 0; k < WinSlots; k++) begin
      if (in_starts[k]) begin
        in_last = slot_mask_t'(1) << k;
        in_end  = EndW'(k) + ((in_len32[k] && !in_fault) ? EndW'(2) : EndW'(1));
      end
    end
    in_strad = in_starts[WinSlots-1] && in_len32[WinSlots-1] && !in_fault;
  end

  // Control transfers by slot
  always_comb begin
    for (int k = 0; k < WinSlots; k++) begin
      logic [15:0] h;
      logic [4:0] rs1_32;
      logic jal;
      logic jalr;
      logic cj;
      logic cbr;
      logic cjr;
      logic cjalr;
      h = hw[k];
      rs1_32 = {hw[k+1][3:0], h[15]};
      in_ret[k] = (in_len32[k] ? (h[6:0] != OpJal) : (h[15:13] != 3'b101))
          && !(win_i.blk.taken && (win_i.blk.end_slot == SlotW'(k)));
      in_tret[k] = win_i.blk.taken && (win_i.blk.end_slot == SlotW'(k))
          && (win_i.blk.taken_kind == BrRet) && (in_len32[k] == win_i.blk.taken_rvc)
          && !(in_len32[k] && (k == WinSlots - 1));
      jal = (h[6:0] == OpJal);
      jalr = (h[6:0] == OpJalr);
      cj = (h[1:0] == 2'b01) && (h[15:13] == 3'b101);
      cbr = (h[1:0] == 2'b01) && (h[15:14] == 2'b11);
      cjr = (h[1:0] == 2'b10) && (h[15:12] == 4'b1000) && (h[6:2] == 5'd0) && (h[11:7] != 5'd0);
      cjalr = (h[1:0] == 2'b10) && (h[15:12] == 4'b1001) && (h[6:2] == 5'd0) && (h[11:7] != 5'd0);
      if (in_len32[k]) begin
        in_cond[k] = (h[6:0] == OpBranch);
        in_cti[k]  = in_cond[k] || jal || jalr;
        in_jump[k] = jal || (jalr && is_link(rs1_32) && !is_link(h[11:7]));
      end else begin
        in_cond[k] = cbr;
        in_cti[k]  = cbr || cj || cjr || cjalr;
        in_jump[k] = cj || (cjr && is_link(h[11:7]));
      end
      // A matched instruction becomes a routine, which carries no prediction, so
      // it is no control transfer here. Only the transfers need their 32-bit form.
      in_match[k] = enc_hit(enc_match_i, in_len32[k] ? {hw[k+1], h} : rvc_cti_form(h));
      if (in_match[k] && !(in_len32[k] && (k == WinSlots - 1))) begin
        in_cond[k] = 1'b0;
        in_cti[k]  = 1'b0;
        in_jump[k] = 1'b0;
      end
    end
    // The straddler's jump check waits for its upper half
    if (in_len32[WinSlots-1]) begin
      in_jump[WinSlots-1] = 1'b0;
    end
  end

  // Straddler completion
  assign sg_bits  = {hw[0], ph_half_q};
  assign sg_match = enc_hit(enc_match_i, sg_bits);

  // EMISSION
  slot_mask_t                    remaining;
  slot_mask_t                    pick;
  logic             [CountW-1:0] rank               [WinSlots];
  logic                          redirect_now;
  logic                          offer;
  logic                          emit;
  logic                          last_emit;
  logic                          s1_done;
  cfe_pd_redirect_t              win_redirect;
  logic                          win_redirect_valid;
  cfe_inst_group_t               group;

  assign remaining = s1_starts_q & ~s1_sent_q & ~(s1_strad_q ? slot_mask_t'(1) << (WinSlots - 1) : '0);

  always_comb begin
    logic [CountW:0] count;
    count = '0;
    for (int k = 0; k < WinSlots; k++) begin
      rank[k] = (count > (CountW + 1)'(DecodeW)) ? CountW'(DecodeW) : count[CountW-1:0];
      count   = count + (CountW + 1)'(remaining[k]);
    end
  end

  // A missed return that starts a block predicted not taken is handed on with the
  // block's target, which the predictor fills with the return stack top for such a
  // block. A window that completes a straddler of the block before keeps the cut,
  // because the straddler is then the whole head.
  logic ret_in_head;

  assign ret_in_head = s1_check_q && !s1_taken_q && !sg_valid_q
      && ((s1_first_q & s1_jump_q & s1_ret_q) != '0);

  // Redirect check of the block end
  always_comb begin
    slot_mask_t jumps;
    logic [SlotW-1:0] sel;
    logic [31:0] bits;
    logic [VaW-1:0] pc;
    logic wrong_end;
    logic no_branch;
    logic len_mismatch;
    logic fall_by_len;
    logic len_fall;
    logic len_taken;
    logic lead_cut;
    win_redirect = '0;
    win_redirect_valid = 1'b0;
    jumps = s1_starts_q & s1_jump_q & ~((s1_taken_q ? slot_mask_t'(1) : '0) << s1_end_q);
    wrong_end = (s1_taken_q || (s1_end_q != LastSlot)) && !s1_starts_q[s1_end_q];
    no_branch = s1_taken_q && s1_starts_q[s1_end_q] && !s1_cti_q[s1_end_q];
    len_mismatch = s1_taken_q && (s1_end_q == LastSlot) && s1_strad_q && s1_taken_rvc_q;
    fall_by_len = !s1_taken_q && !((s1_end_q == LastSlot) && (s1_taken_kind_q == BrNone));
    len_fall = fall_by_len && s1_starts_q[s1_end_q] && (s1_len32_q[s1_end_q] == s1_taken_rvc_q);
    len_taken = s1_taken_q && s1_starts_q[s1_end_q] && s1_cti_q[s1_end_q] && !len_mismatch
        && (s1_len32_q[s1_end_q] == s1_taken_rvc_q);
    sel = s1_end_q;
    lead_cut = 1'b0;
    win_redirect.kind = PdNoBranch;
    for (int k = WinSlots - 1; k >= 0; k--) begin
      if (jumps[k]) sel = SlotW'(k);
    end
    if (|jumps) begin
      win_redirect.kind = ret_in_head ? PdFirstReturn : PdMissedJump;
    end else if (wrong_end) begin
      win_redirect.kind = PdWrongEnd;
      if ((s1_end_q != '0) && s1_starts_q[s1_end_q-1'b1] && s1_len32_q[s1_end_q-1'b1]) begin
        sel = s1_end_q - 1'b1;
      end else if ((s1_starts_q == '0) && s1_lead_valid_q) begin
        // A block that starts after its end is cut after its first instruction, so
        // that the block fetched again holds one and is not redirected again.
        sel = s1_lead_q;
        lead_cut = 1'b1;
      end
    end else if (len_mismatch || len_fall || len_taken) begin
      win_redirect.kind = PdWrongEnd;
    end
    win_redirect_valid = s1_check_q && ((|jumps) || wrong_end || no_branch || len_mismatch ||
                                        len_fall || len_taken);

    bits = {s1_data_q[(32'(sel)+1)*HalfW%AxiDataW+:HalfW], s1_data_q[32'(sel)*HalfW+:HalfW]};
    if (sel == LastSlot) bits[31:16] = '0;
    pc = {s1_base_q, sel, 1'b0};
    win_redirect.ftq_idx = s1_ftq_q;
    win_redirect.slot = sel;
    win_redirect.rvc = !s1_len32_q[sel] || (!s1_starts_q[sel] && !lead_cut);
    if (|jumps) begin
      win_redirect.taken = 1'b1;
      if (!s1_len32_q[sel]) begin
        win_redirect.br_kind = (bits[15:13] == 3'b101) ? BrJump : BrRet;
        win_redirect.target  = (bits[15:13] == 3'b101) ? pc + cj_offset(bits[12:2]) : '0;
      end else if (bits[6:0] == OpJal) begin
        win_redirect.br_kind = is_link(bits[11:7]) ? BrCall : BrJump;
        win_redirect.target  = pc + jal_offset(bits[31:12]);
      end else begin
        win_redirect.br_kind = BrRet;
        win_redirect.target  = '0;
      end
      if (ret_in_head) begin
        win_redirect.target = s1_target_q;
      end
    end else if (len_taken) begin
      // A taken end of the wrong length keeps its prediction, so that the return
      // stack repair pushes the right return address and the BTB learns the length.
      win_redirect.taken   = 1'b1;
      win_redirect.br_kind = s1_taken_kind_q;
      win_redirect.target  = s1_target_q;
    end else begin
      // A not-taken end of the wrong length keeps its branch kind, so that the
      // rewritten entry trains the BTB with the right length.
      win_redirect.taken   = 1'b0;
      win_redirect.br_kind = (len_fall && !wrong_end) ? s1_taken_kind_q : BrNone;
      win_redirect.target  = pc + (win_redirect.rvc ? VaW'(2) : VaW'(4));
    end
  end

  // HEAD OF THE REDIRECT
  // The head is the block up to the redirect slot, the instruction there with its new
  // prediction, or up to the instruction before a return, whose target is not known
  // here unless the return starts a block predicted not taken. It goes to decode in
  // groups like any window, and the redirect is raised once decode has taken all of
  // it, so that the flush after it spares decode.
  logic       win_ret;
  logic       slot_in_head;
  slot_mask_t before_slot;
  slot_mask_t head_mask;
  slot_mask_t head_left;
  slot_mask_t keep_mask;
  logic       first_ret;
  logic       sg_pending;
  logic       pending;
  logic       raise;
  logic       keep;
  logic       keep_straddler;

  assign win_ret = win_redirect.taken && (win_redirect.br_kind == BrRet) && !ret_in_head;
  assign slot_in_head = s1_starts_q[win_redirect.slot] && !win_ret
      && !((win_redirect.slot == LastSlot) && s1_len32_q[LastSlot]);
  assign before_slot = ~(slot_mask_t'('1) << win_redirect.slot);
  assign head_mask = before_slot | (slot_in_head ? slot_mask_t'(1) << win_redirect.slot : '0);
  assign head_left = remaining & head_mask;
  assign keep_mask = ~((slot_mask_t'('1) << win_redirect.slot) << 1);

  // A return at the redirect slot as the window's first instruction leaves nothing to
  // offer: a missed one in a block predicted taken, or a predicted one of the other
  // length. It comes from flops loaded with the window, so inst_valid_o does not wait
  // for the end checks.
  assign first_ret = s1_check_q
      && ((s1_first_q & ((s1_jump_q & s1_ret_q) | (s1_cti_q & s1_tret_q))) != '0)
      && !ret_in_head;

  // A window that completes a straddler offers it first. The straddler is the whole
  // head of its own redirect and of the window's, because a group holds one block.
  assign sg_pending = sg_valid_q && (sg_redir_q || win_redirect_valid);
  assign pending = s1_valid_q && !drop_q && (sg_pending || win_redirect_valid);

  // The group goes to decode 1 straight from the align stage. Decode takes it into
  // its skid register when it cannot start on it, so the ready comes from a register.
  assign offer = s1_valid_q && !drop_q
      && (sg_valid_q ? !sg_block_q : ((remaining != '0) && !first_ret));
  assign emit = offer && inst_ready_i;
  always_comb begin
    for (int k = 0; k < WinSlots; k++) begin
      pick[k] = remaining[k] && (rank[k] < CountW'(DecodeW));
    end
  end

  always_comb begin
    if (sg_pending) begin
      raise = sg_block_q || emit;
    end else begin
      raise = (head_left == '0) || (emit && ((head_left & ~pick) == '0));
    end
  end
  assign redirect_now = pending && raise;

  // The FTQ goes on behind the head when the instruction at the slot is part of it,
  // or, for a return cut from the head, when the block has an instruction before the
  // return. A straddling return keeps the instructions its block handed over before it.
  always_comb begin
    keep_straddler = 1'b0;
    if (sg_valid_q && sg_redir_q) begin
      keep = !sg_block_q || ((sg_redirect_q.br_kind == BrRet) && !sg_inst_q.block_first);
    end else if (sg_valid_q) begin
      keep = 1'b1;
      keep_straddler = 1'b1;
    end else if (win_ret) begin
      keep = (s1_starts_q & before_slot) != '0;
    end else begin
      keep = slot_in_head;
    end
  end

  // Slot write-back of the window's branches within mask
  function automatic cfe_slot_wb_t slot_wb_of(slot_mask_t mask);
    cfe_slot_wb_t wb;
    wb.valid = 1'b1;
    wb.ftq_idx = s1_ftq_q;
    wb.cond_mask = s1_starts_q & s1_cond_q & mask;
    wb.cond_rvc = s1_starts_q & s1_cond_q & ~s1_len32_q & mask;
    wb.other_mask = s1_starts_q & s1_cti_q & ~s1_cond_q & mask;
    return wb;
  endfunction

  assign last_emit = sg_valid_q ? (remaining == '0) : ((remaining & ~pick) == '0);
  assign s1_done = s1_valid_q && (drop_q || redirect_now
                                  || (!pending && last_emit && (inst_ready_i || !offer)));

  // Group of the straddler or of up to six instructions of the window
  always_comb begin
    group = '0;
    if (sg_valid_q) begin
      group.valid[0] = 1'b1;
      group.inst[0]  = sg_inst_q;
      // A straddler handed over with its completing window's redirect is not cached.
      // Its block would otherwise stream from the micro-op cache together with the
      // cached start of the redirected block, whose missed jumps it does not check.
      if (win_redirect_valid && !sg_redir_q) begin
        group.inst[0].installed = 1'b0;
      end
      // A straddler that goes out with its own redirect ends its block with the
      // redirect's prediction
      if (sg_redir_q) begin
        group.inst[0].pred_taken  = sg_redirect_q.taken;
        group.inst[0].pred_target = sg_redirect_q.taken ? sg_redirect_q.target : '0;
      end
    end else begin
      for (int lane = 0; lane < DecodeW; lane++) begin
        for (int k = 0; k < WinSlots; k++) begin
          if (remaining[k] && (rank[k] == CountW'(lane))) begin
            group.valid[lane] = 1'b1;
            group.inst[lane].inst = s1_len32_q[k]
                ? {s1_data_q[((k+1)%WinSlots)*HalfW+:HalfW], s1_data_q[k*HalfW+:HalfW]}
                : {16'b0, s1_data_q[k*HalfW+:HalfW]};
            group.inst[lane].pc = {s1_base_q, SlotW'(k), 1'b0};
            group.inst[lane].rvc = !s1_len32_q[k] && (s1_fault_q == FaultNone);
            group.inst[lane].ftq_idx = s1_ftq_q;
            group.inst[lane].slot = SlotW'(k);
            group.inst[lane].fault = s1_fault_q;
            group.inst[lane].pred_taken = s1_taken_q && (SlotW'(k) == s1_end_q);
            group.inst[lane].pred_target = (s1_taken_q && (SlotW'(k) == s1_end_q)) ? s1_target_q : '0;
            group.inst[lane].block_first = s1_first_q[k];
            group.inst[lane].block_last = s1_last_q[k];
            group.inst[lane].line_valid = 2'b01;
            group.inst[lane].line[0] = s1_line_q;
            group.inst[lane].installed = s1_installed_q;
            group.inst[lane].epoch = s1_epoch_q;
          end
        end
      end
      if (s1_fault_q != FaultNone) begin
        for (int lane = 0; lane < DecodeW; lane++) begin
          group.inst[lane].inst = '0;
        end
      end
      // Head of a redirecting window
      if (win_redirect_valid) begin
        for (int lane = 0; lane < DecodeW; lane++) begin
          if ((group.inst[lane].slot > win_redirect.slot)
              || (win_ret && (group.inst[lane].slot == win_redirect.slot))) begin
            group.valid[lane] = 1'b0;
          end
          if (group.inst[lane].slot == win_redirect.slot) begin
            group.inst[lane].pred_taken  = win_redirect.taken;
            group.inst[lane].pred_target = win_redirect.taken ? win_redirect.target : '0;
            group.inst[lane].block_last  = 1'b1;
          end
        end
      end
    end
  end

  assign load = win_valid_i && win_ready_o && !drop_q && !flush_i.valid;
  assign win_ready_o = drop_q || !s1_valid_q || s1_done;

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_fresh_q <= 1'b0;
      s1_sent_q <= '0;
      sg_valid_q <= 1'b0;
      ph_valid_q <= 1'b0;
      carry_valid_q <= 1'b0;
      drop_q <= 1'b0;
      redirect_q <= '0;
      redirect_keep_q <= 1'b0;
      redirect_straddler_q <= 1'b0;
      slot_wb_q <= '0;
    end else if (flush_i.valid) begin
      s1_valid_q <= 1'b0;
      s1_fresh_q <= 1'b0;
      s1_sent_q <= '0;
      sg_valid_q <= 1'b0;
      ph_valid_q <= 1'b0;
      carry_valid_q <= 1'b0;
      drop_q <= 1'b0;
      redirect_q <= '0;
      redirect_keep_q <= 1'b0;
      redirect_straddler_q <= 1'b0;
      slot_wb_q <= '0;
    end else begin
      redirect_q <= '0;
      redirect_keep_q <= 1'b0;
      redirect_straddler_q <= 1'b0;
      slot_wb_q <= '0;

      // Redirect and drop until the flush
      if (redirect_now) begin
        redirect_q <= sg_valid_q && sg_redir_q ? sg_redirect_q : win_redirect;
        redirect_q.valid <= 1'b1;
        redirect_keep_q <= keep;
        redirect_straddler_q <= keep_straddler;
        drop_q <= 1'b1;
        ph_valid_q <= 1'b0;
        carry_valid_q <= 1'b0;
        // A kept head is not fetched again, so its slots are written back now. A head
        // delivered ahead of a full flush is not fetched again either, so the slots
        // before the redirect go back in the first align cycle.
        if (!sg_valid_q && keep) begin
          slot_wb_q <= slot_wb_of(keep_mask);
        end else if (!sg_valid_q && s1_fresh_q) begin
          slot_wb_q <= slot_wb_of(before_slot);
        end
      end else if (s1_valid_q && s1_fresh_q && s1_check_q && !drop_q && !sg_pending) begin
        slot_wb_q <= slot_wb_of(win_redirect_valid ? before_slot : '1);
      end

      // Window stage progress
      if (s1_valid_q) begin
        s1_fresh_q <= 1'b0;
      end
      // Nothing after a fault is delivered, so stop until the flush
      if (emit && (group.inst[0].fault != FaultNone)) begin
        drop_q <= 1'b1;
      end
      if (emit) begin
        if (sg_valid_q) begin
          sg_valid_q <= 1'b0;
        end else begin
          s1_sent_q <= s1_sent_q | pick;
        end
      end
      if (s1_done) begin
        s1_valid_q <= 1'b0;
      end

      if (streamed_i) begin
        carry_valid_q <= 1'b0;
      end
      if (load) begin
        s1_valid_q <= 1'b1;
        s1_fresh_q <= 1'b1;
        s1_sent_q  <= '0;
        sg_valid_q <= strad_seq;
        ph_valid_q <= in_strad;
        // An extra window of a block that is not taken leaves its block's carry
        // alone, so that the next entry still starts past a straddler.
        if (!win_i.extra) begin
          carry_valid_q <= !in_fault && !win_i.blk.taken && (|in_starts);
        end
      end
      if (drop_q) begin
        s1_valid_q <= 1'b0;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (load) begin
      s1_data_q <= win_i.data;
      s1_base_q <= in_base;
      s1_ftq_q <= win_i.blk.ftq_idx;
      s1_end_q <= win_i.blk.end_slot;
      s1_taken_q <= win_i.blk.taken && !win_i.extra;
      s1_taken_rvc_q <= win_i.blk.taken_rvc;
      s1_taken_kind_q <= win_i.blk.taken_kind;
      s1_target_q <= win_i.blk.target;
      s1_fault_q <= win_i.fault;
      s1_line_q <= win_i.line;
      s1_installed_q <= win_i.installed;
      s1_epoch_q <= win_i.epoch;
      s1_check_q <= !win_i.extra && !in_fault && !strad_bad;
      s1_starts_q <= in_starts;
      s1_len32_q <= in_len32;
      s1_first_q <= in_first;
      s1_last_q <= in_last & ~(in_strad ? slot_mask_t'(1) << (WinSlots - 1) : '0);
      s1_cond_q <= in_cond;
      s1_cti_q <= in_cti;
      s1_jump_q <= in_jump;
      s1_ret_q <= in_ret;
      s1_tret_q <= in_tret;
      s1_strad_q <= in_strad;
      s1_lead_valid_q <= !start[EndW-1];
      s1_lead_q <= start[SlotW-1:0];

      // Straddler assembled from the held half
      sg_inst_q <= '0;
      sg_inst_q.inst <= sg_bits;
      sg_inst_q.pc <= {ph_base_q, LastSlot, 1'b0};
      sg_inst_q.rvc <= 1'b0;
      sg_inst_q.ftq_idx <= ph_ftq_q;
      sg_inst_q.slot <= LastSlot;
      sg_inst_q.fault <= win_i.fault;
      sg_inst_q.fault_upper <= in_fault;
      sg_inst_q.pred_taken <= ph_taken_q;
      sg_inst_q.pred_target <= ph_taken_q ? ph_target_q : '0;
      sg_inst_q.block_first <= ph_first_q;
      sg_inst_q.block_last <= 1'b1;
      sg_inst_q.line_valid <= 2'b11;
      sg_inst_q.line[0] <= ph_line_q;
      sg_inst_q.line[1] <= win_i.line;
      sg_inst_q.installed <= ph_installed_q && win_i.installed;
      sg_inst_q.epoch <= ph_epoch_q;

      sg_redir_q <= strad_bad;
      sg_block_q <= strad_bad;
      sg_redirect_q <= '0;
      sg_redirect_q.ftq_idx <= ph_ftq_q;
      sg_redirect_q.slot <= LastSlot;
      sg_redirect_q.rvc <= 1'b0;
      if (strad_bad) begin
        sg_redirect_q.kind <= PdWrongEnd;
        sg_redirect_q.br_kind <= BrNone;
        sg_redirect_q.taken <= 1'b0;
        sg_redirect_q.target <= {ph_base_q, LastSlot, 1'b0} + VaW'(4);
      end else if (ph_taken_q && !in_fault && sg_match) begin
        // A matched straddler predicted taken ends its block there, not taken
        sg_redir_q <= 1'b1;
        sg_redirect_q.kind <= PdNoBranch;
        sg_redirect_q.br_kind <= BrNone;
        sg_redirect_q.taken <= 1'b0;
        sg_redirect_q.target <= {ph_base_q, LastSlot, 1'b0} + VaW'(4);
      end else if (!ph_taken_q && !in_fault && !sg_match && (sg_bits[6:0] == OpJal)) begin
        sg_redir_q <= 1'b1;
        sg_redirect_q.kind <= PdMissedJump;
        sg_redirect_q.br_kind <= is_link(sg_bits[11:7]) ? BrCall : BrJump;
        sg_redirect_q.taken <= 1'b1;
        sg_redirect_q.target <= {ph_base_q, LastSlot, 1'b0} + jal_offset(sg_bits[31:12]);
      end else if (!ph_taken_q && !in_fault && !sg_match && (sg_bits[6:0] == OpJalr) && is_link(
              sg_bits[19:15]
          ) && !is_link(
              sg_bits[11:7]
          )) begin
        // A straddling return that starts its block goes on with the block's target
        sg_redir_q <= 1'b1;
        sg_block_q <= !ph_first_q;
        sg_redirect_q.kind <= ph_first_q ? PdFirstReturn : PdMissedJump;
        sg_redirect_q.br_kind <= BrRet;
        sg_redirect_q.taken <= 1'b1;
        sg_redirect_q.target <= ph_first_q ? ph_target_q : '0;
      end

      // Lower half of this window's straddler
      ph_half_q <= hw[WinSlots-1];
      ph_base_q <= in_base;
      ph_ftq_q <= win_i.blk.ftq_idx;
      ph_taken_q <= win_i.blk.taken && (win_i.blk.end_slot == LastSlot);
      ph_target_q <= win_i.blk.target;
      ph_first_q <= in_first[WinSlots-1];
      ph_line_q <= win_i.line;
      ph_installed_q <= win_i.installed;
      ph_epoch_q <= win_i.epoch;

      if (|in_starts) begin
        carry_base_q <= in_base;
        carry_end_q  <= in_end;
        carry_idx_q  <= win_i.blk.ftq_idx;
      end
    end
  end

  assign inst_valid_o   = offer;
  assign inst_group_o   = group;
  assign pd_redirect_o  = redirect_q;
  assign pd_keep_o      = redirect_keep_q;
  assign pd_straddler_o = redirect_straddler_q;
  assign slot_wb_o      = slot_wb_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar lane = 1; lane < DecodeW; lane++) begin : gen_group_checks
    a_valid_prefix :
    assert property (inst_valid_o && inst_group_o.valid[lane] |-> inst_group_o.valid[lane-1]);
    a_one_block :
    assert property (inst_valid_o && inst_group_o.valid[lane]
                     |-> inst_group_o.inst[lane].ftq_idx == inst_group_o.inst[0].ftq_idx);
    a_program_order :
    assert property (inst_valid_o && inst_group_o.valid[lane]
                     |-> inst_group_o.inst[lane].slot > inst_group_o.inst[lane-1].slot);
  end

  a_hold_group :
  assert property (inst_valid_o && !inst_ready_i && !flush_i.valid |=> inst_valid_o && $stable(
      inst_group_o
  ));
  a_lane_zero :
  assert property (inst_valid_o |-> inst_group_o.valid[0]);
  a_redirect_pulse :
  assert property (pd_redirect_o.valid |=> !pd_redirect_o.valid);
  a_quiet_while_dropping :
  assert property (drop_q |-> !emit);
  a_straddler_kept :
  assert property (pd_straddler_o |-> pd_keep_o && pd_redirect_o.valid);
  // The straddler's block is the FTQ entry right before the redirected one
  a_straddler_entry :
  assert property (redirect_now && keep_straddler |->
      (s1_ftq_q == sg_inst_q.ftq_idx + 1'b1) ||
      (sg_inst_q.ftq_idx == FtqIdxW'(Cfg.ftq_entries - 1) && s1_ftq_q == '0));
  // A group offered while a redirect waits is part of its head
  a_offer_in_head :
  assert property (inst_valid_o && !sg_valid_q && win_redirect_valid |-> head_left != '0);
  // A window that offers nothing raises its redirect at once
  a_blocked_raises :
  assert property (pending && !offer |-> redirect_now);
  a_sent_subset :
  assert property (s1_valid_q |-> (s1_sent_q & ~s1_starts_q) == '0);
  // A return handed on with the block's target is the whole head, and the FTQ keeps it
  a_first_return_kept :
  assert property (pd_redirect_o.valid && (pd_redirect_o.kind == PdFirstReturn) |-> pd_keep_o
                   && !pd_straddler_o && (pd_redirect_o.br_kind == BrRet) && pd_redirect_o.taken);
`endif

endmodule
