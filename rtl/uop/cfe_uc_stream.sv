// Data stage of the micro-op cache: slots of the hit group, microcode starts and the end check.
module cfe_uc_stream
  import cfe_pkg::*;
#(
    parameter int unsigned Ways      = 8,
    parameter int unsigned LineSlots = 8,
    parameter int unsigned GroupWays = 3
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                kill_i,
    input  logic                                                                load_i,
    input  cfe_fetch_block_t                                                    blk_i,
    input  logic             [                    GroupWays-1:0][     Ways-1:0] pos_way_i,
    input  logic             [          GroupWays*LineSlots-1:0][    SlotW-1:0] off_i,
    input  logic             [          GroupWays*LineSlots-1:0]                sel_i,
    input  logic             [  $clog2(GroupWays*LineSlots)-1:0]                first_i,
    input  logic             [$clog2(GroupWays*LineSlots+1)-1:0]                count_i,
    input  logic                                                                check_i,
    input  logic                                                                wrong_end_i,
    input  logic                                                                len_wrong_i,
    input  logic             [                        SlotW-1:0]                cover_off_i,
    input  logic             [                              5:0]                cover_end_i,
    input  cfe_uop_store_t   [                         Ways-1:0][LineSlots-1:0] data_rdata_i,
    output logic                                                                free_o,
    output logic                                                                start_valid_o,
    output cfe_seq_start_t                                                      start_o,
    input  logic                                                                start_ready_i,
    output cfe_pd_redirect_t                                                    redirect_o,
    output logic                                                                redirect_now_o,
    output logic                                                                starts_pending_o,
    output logic                                                                uc_valid_o,
    output cfe_uop_group_t                                                      uc_group_o,
    input  logic                                                                uc_ready_i,
    output logic                                                                idle_o
);

  localparam int unsigned Slots = GroupWays * LineSlots;
  localparam int unsigned IdxW = $clog2(Slots);
  localparam int unsigned CntW = $clog2(Slots + 1);
  localparam int unsigned LineIdxW = $clog2(LineSlots);

  function automatic logic is_link(cfe_reg_t r);
    return (r.cls == RegInt) && ((r.idx == 6'd1) || (r.idx == 6'd5));
  endfunction

  logic                                            s2_valid_q;
  logic                                            s2_release;

  // STAGE REGISTERS
  // verilator lint_off UNUSEDSIGNAL
  cfe_fetch_block_t                                s2_blk_q;
  // verilator lint_on UNUSEDSIGNAL
  logic             [    GroupWays-1:0][ Ways-1:0] s2_pos_way_q;
  logic             [        Slots-1:0][SlotW-1:0] s2_off_q;
  logic             [        Slots-1:0]            s2_sel_q;
  logic             [         IdxW-1:0]            s2_first_q;
  logic             [         CntW-1:0]            s2_count_q;
  logic                                            s2_check_q;  // block end to be checked
  logic                                            s2_wrong_end_q;
  logic                                            s2_len_wrong_q;
  logic             [        SlotW-1:0]            s2_cover_off_q;
  logic             [              5:0]            s2_cover_end_q;
  logic             [        Slots-1:0]            s2_started_q;
  logic                                            s2_checked_q;

  // PACKET LANES
  // The compaction buffer has already handed on every line before the one that
  // holds its next slot, so the places are moved down by whole lines here, where
  // only the one-hot way vectors move. Lane m then holds slot m + LineSlots x shift.
  // The ways of one place are one-hot, so a lane is ORed from the masked ways.
  // verilator lint_off UNUSEDSIGNAL
  logic             [         CntW-1:0]            pk_base;  // next packet slot
  // verilator lint_on UNUSEDSIGNAL
  logic             [CntW-LineIdxW-1:0]            line_shift;
  logic             [    GroupWays-1:0][ Ways-1:0] lane_way;
  cfe_uop_store_t   [        Slots-1:0]            s2_lane;

  assign line_shift = pk_base[CntW-1:LineIdxW];

  always_comb begin
    for (int unsigned q = 0; q < GroupWays; q++) begin
      lane_way[q] = '0;
      for (int unsigned p = q; p < GroupWays; p++) begin
        if ((CntW - LineIdxW)'(p - q) == line_shift) begin
          lane_way[q] = s2_pos_way_q[p];
        end
      end
    end
    for (int unsigned q = 0; q < GroupWays; q++) begin
      for (int unsigned j = 0; j < LineSlots; j++) begin
        cfe_uop_store_t uop;
        uop = '0;
        for (int unsigned w = 0; w < Ways; w++) begin
          uop = uop | (data_rdata_i[w][j] & {$bits(cfe_uop_store_t) {lane_way[q][w]}});
        end
        // Fields that the cache keeps as zero, the compaction output adds the block fields
        uop.ftq_idx            = '0;
        uop.pred_taken         = 1'b0;
        uop.fault              = FaultNone;
        uop.from_rom           = 1'b0;
        uop.from_patch         = 1'b0;
        s2_lane[q*LineSlots+j] = uop;
      end
    end
  end

  // SLOT UNITS
  // The unit of every slot in its own place, for the placeholders and the end check
  cfe_unit_e [Slots-1:0] s2_unit;
  cfe_op_t   [Slots-1:0] s2_op;
  cfe_reg_t  [Slots-1:0] s2_rs1;
  cfe_reg_t  [Slots-1:0] s2_rd;
  logic      [Slots-1:0] s2_last;
  logic      [Slots-1:0] s2_ph;
  logic                  s2_branch_at_end;

  always_comb begin
    for (int unsigned p = 0; p < GroupWays; p++) begin
      for (int unsigned j = 0; j < LineSlots; j++) begin
        logic     [3:0] unit;
        cfe_op_t        op;
        cfe_reg_t       rs1;
        cfe_reg_t       rd;
        logic           last;
        unit = '0;
        op   = '0;
        rs1  = '0;
        rd   = '0;
        last = 1'b0;
        for (int unsigned w = 0; w < Ways; w++) begin
          unit = unit | (data_rdata_i[w][j].unit & {4{s2_pos_way_q[p][w]}});
          op   = op | (data_rdata_i[w][j].op & {$bits(cfe_op_t) {s2_pos_way_q[p][w]}});
          rs1  = rs1 | (data_rdata_i[w][j].rs1 & {$bits(cfe_reg_t) {s2_pos_way_q[p][w]}});
          rd   = rd | (data_rdata_i[w][j].rd & {$bits(cfe_reg_t) {s2_pos_way_q[p][w]}});
          last = last | (data_rdata_i[w][j].last & s2_pos_way_q[p][w]);
        end
        s2_unit[p*LineSlots+j] = cfe_unit_e'(unit);
        s2_op[p*LineSlots+j]   = op;
        s2_rs1[p*LineSlots+j]  = rs1;
        s2_rd[p*LineSlots+j]   = rd;
        s2_last[p*LineSlots+j] = last;
      end
    end
  end

  // MISSED JUMPS
  // A direct jump, call or return that is not the predicted-taken end. The first one
  // cuts the packet after a jump or call and its link, and before a return, whose
  // target is not known here. No younger slot is handed on.
  // A return in the first place of a not-taken block is handed on like a jump. The
  // block's target then holds the return stack top at the block start. The place is
  // decoded from flops, so the cut select gains one gate and no RAM-output term.
  logic [Slots-1:0] s2_jump;
  logic [Slots-1:0] s2_ret;
  logic [Slots-1:0] s2_call;
  logic [Slots-1:0] s2_lead;  // first place of a not-taken block
  logic [Slots-1:0] s2_ret_cut;  // return cut before its slot
  logic [Slots-1:0] s2_jump_first;
  logic             s2_jump_any;
  logic             s2_lead_ret;  // the first missed jump is a return handed on
  logic [ CntW-1:0] s2_cut;  // places up to the cut
  logic [Slots-1:0] s2_kept;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      logic next_link;
      logic taken_end;
      next_link = (i + 1 < Slots) ? is_link(s2_rd[(i+1)%Slots]) : 1'b0;
      taken_end = s2_blk_q.taken && (s2_off_q[i] == s2_blk_q.end_slot);
      s2_lead[i] = !s2_blk_q.taken && (s2_first_q == IdxW'(i));
      s2_ret[i] = (s2_op[i] == BrJalr) && is_link(s2_rs1[i]) && (s2_last[i] || !next_link);
      s2_ret_cut[i] = s2_ret[i] && !s2_lead[i];
      s2_call[i] = (s2_op[i] == BrJal) && !s2_last[i] && next_link;
      s2_jump[i] = s2_sel_q[i] && (s2_unit[i] == UnitBranch) && !taken_end
          && ((s2_op[i] == BrJal) || s2_ret[i]);
    end
    s2_lead_ret   = (s2_jump & s2_ret & s2_lead) != '0;
    s2_jump_first = '0;
    s2_cut        = CntW'(Slots);
    for (int i = Slots - 1; i >= 0; i--) begin
      if (s2_jump[i]) begin
        s2_jump_first    = '0;
        s2_jump_first[i] = 1'b1;
        if (s2_ret_cut[i]) begin
          s2_cut = CntW'(i);
        end else begin
          s2_cut = CntW'(i) + (s2_last[i] ? CntW'(1) : CntW'(2));
        end
      end
    end
    s2_jump_any = s2_jump != '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      s2_kept[i] = CntW'(i) < s2_cut;
    end
  end

  always_comb begin
    s2_branch_at_end = 1'b0;
    for (int unsigned i = 0; i < Slots; i++) begin
      s2_ph[i] = s2_sel_q[i] && s2_kept[i] && (s2_unit[i] == UnitUcode) && !s2_started_q[i];
      if (s2_sel_q[i] && (s2_off_q[i] == s2_blk_q.end_slot) && (s2_unit[i] == UnitBranch)) begin
        s2_branch_at_end = 1'b1;
      end
    end
  end

  // MICROCODE STARTS
  // A placeholder that waits for its start has not been handed on, so it is never
  // below the lanes.
  logic           [Slots-1:0] s2_ph_first;
  logic           [Slots-1:0] ph_lane;
  cfe_uop_store_t             ph_uop;

  always_comb begin
    s2_ph_first = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (s2_ph[i]) begin
        s2_ph_first    = '0;
        s2_ph_first[i] = 1'b1;
      end
    end
    ph_lane = s2_ph_first >> (LineSlots * line_shift);
    ph_uop  = '0;
    for (int unsigned m = 0; m < Slots; m++) begin
      ph_uop = ph_uop | (s2_lane[m] & {$bits(cfe_uop_store_t) {ph_lane[m]}});
    end
    start_o         = '0;
    start_o.entry   = ph_uop.aux[UaddrW-1:0];
    start_o.inst    = ph_uop.imm;
    start_o.pc      = {s2_blk_q.pc[VaW-1:5], ph_uop.slot, 1'b0};
    start_o.rvc     = ph_uop.rvc;
    start_o.ftq_idx = s2_blk_q.ftq_idx;
    start_o.slot    = ph_uop.slot;
  end

  // The compaction buffer may take the slots up to the first placeholder whose
  // start has not been taken. The sequencer holds one start at a time, so a
  // placeholder must reach the queue before the next one can start.
  logic [CntW-1:0] s2_avail;
  logic [CntW-1:0] s2_count;

  assign s2_count = s2_jump_any ? (s2_cut - CntW'(s2_first_q)) : s2_count_q;

  always_comb begin
    s2_avail = s2_count;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (s2_ph[i]) begin
        s2_avail = CntW'(i) - CntW'(s2_first_q);
      end
    end
  end
  assign start_valid_o = s2_valid_q && !kill_i && (s2_ph != '0);

  // STREAM CHECK OF THE BLOCK END
  cfe_pd_redirect_t uc_redirect_d;  // found in S2's first cycle
  cfe_pd_redirect_t uc_redirect_q;
  cfe_pd_redirect_t uc_pend_q;  // found, waits for the block to leave S2
  cfe_pd_redirect_t uc_raise;

  // A taken end of the wrong length keeps its prediction. A taken end with no
  // branch there stays a PdNoBranch.
  logic s2_len_fix;

  assign s2_len_fix = s2_len_wrong_q && !s2_wrong_end_q && (!s2_blk_q.taken || s2_branch_at_end);

  // The missed jump's own fields, from its lane. S2 forms the redirect in its first
  // cycle, when nothing of the packet has been handed on, so the jump is in the lanes.
  logic           [Slots-1:0] jump_lane;
  cfe_uop_store_t             jump_uop;
  logic           [  VaW-1:0] jump_pc;

  always_comb begin
    jump_lane = s2_jump_first >> (LineSlots * line_shift);
    jump_uop  = '0;
    for (int unsigned m = 0; m < Slots; m++) begin
      jump_uop = jump_uop | (s2_lane[m] & {$bits(cfe_uop_store_t) {jump_lane[m]}});
    end
    jump_pc = {s2_blk_q.pc[VaW-1:5], jump_uop.slot, 1'b0};
  end

  always_comb begin
    uc_redirect_d = '0;
    if (s2_valid_q && !s2_checked_q && !kill_i && s2_jump_any) begin
      uc_redirect_d.valid   = 1'b1;
      uc_redirect_d.kind    = PdMissedJump;
      uc_redirect_d.ftq_idx = s2_blk_q.ftq_idx;
      uc_redirect_d.slot    = jump_uop.slot;
      uc_redirect_d.rvc     = jump_uop.rvc;
      uc_redirect_d.taken   = 1'b1;
      if (s2_lead_ret) begin
        uc_redirect_d.kind    = PdFirstReturn;
        uc_redirect_d.br_kind = BrRet;
        uc_redirect_d.target  = s2_blk_q.target;
      end else if ((s2_jump_first & s2_ret) != '0) begin
        uc_redirect_d.br_kind = BrRet;
        uc_redirect_d.target  = '0;
      end else begin
        uc_redirect_d.br_kind = ((s2_jump_first & s2_call) != '0) ? BrCall : BrJump;
        uc_redirect_d.target  = jump_pc + {{(VaW - 32) {jump_uop.imm[31]}}, jump_uop.imm};
      end
    end else if (s2_valid_q && s2_check_q && !s2_checked_q && !kill_i
        && (s2_wrong_end_q || s2_len_wrong_q || !s2_branch_at_end)) begin
      uc_redirect_d.valid   = 1'b1;
      uc_redirect_d.kind    = (s2_wrong_end_q || s2_len_fix) ? PdWrongEnd : PdNoBranch;
      uc_redirect_d.ftq_idx = s2_blk_q.ftq_idx;
      uc_redirect_d.slot    = s2_cover_off_q;
      uc_redirect_d.rvc     = (s2_cover_end_q - {1'b0, s2_cover_off_q, 1'b0}) == 6'd2;
      uc_redirect_d.br_kind = s2_len_fix ? s2_blk_q.taken_kind : BrNone;
      uc_redirect_d.taken   = s2_len_fix && s2_blk_q.taken;
      uc_redirect_d.target  = {s2_blk_q.pc[VaW-1:5], 5'd0} + VaW'(s2_cover_end_q);
      if (uc_redirect_d.taken) begin
        uc_redirect_d.target = s2_blk_q.target;
      end
    end
  end

  // The redirect goes out when the compaction buffer takes the last part of the block,
  // so that part is offered in the cycle the FTQ first sees the redirect. The flush
  // then comes two cycles later, and with the queue taking a group per cycle the block
  // has been written by then, so none of it is fetched again. The jump is never
  // offered before the FTQ has seen its redirect.
  always_comb begin
    uc_raise       = s2_checked_q ? uc_pend_q : uc_redirect_d;
    uc_raise.valid = uc_raise.valid && s2_release && !kill_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uc_redirect_q <= '0;
      uc_pend_q     <= '0;
    end else begin
      uc_redirect_q <= uc_raise;
      if (kill_i || s2_release) begin
        uc_pend_q <= '0;
      end else if (s2_valid_q && !s2_checked_q) begin
        uc_pend_q <= uc_redirect_d;
      end
    end
  end

  assign redirect_o     = uc_redirect_q;
  assign redirect_now_o = uc_redirect_d.valid;

  // COMPACTION
  logic             pk_valid;
  logic             pk_ready;
  logic             compact_idle;
  cfe_fetch_block_t pk_blk;

  // A block cut at a missed jump, call or handed-on return ends taken there, so the
  // jump leaves with its new prediction. Its target is only needed while the jump is
  // in the lanes.
  always_comb begin
    pk_blk = s2_blk_q;
    if (s2_jump_any && ((s2_jump_first & s2_ret_cut) == '0)) begin
      pk_blk.taken     = 1'b1;
      pk_blk.taken_rvc = jump_uop.rvc;
      if (s2_lead_ret) begin
        pk_blk.taken_kind = BrRet;
        pk_blk.target     = s2_blk_q.target;
      end else begin
        pk_blk.taken_kind = ((s2_jump_first & s2_call) != '0) ? BrCall : BrJump;
        pk_blk.target     = jump_pc + {{(VaW - 32) {jump_uop.imm[31]}}, jump_uop.imm};
      end
      for (int unsigned i = 0; i < Slots; i++) begin
        if (s2_jump_first[i]) begin
          pk_blk.end_slot = s2_off_q[i];
        end
      end
    end
  end

  // The packet is offered even in a kill cycle. kill_i clears the compaction buffer
  // and S2 itself, so leaving it out here keeps it off the path to free_o.
  assign pk_valid   = s2_valid_q;
  assign s2_release = pk_valid && pk_ready;

  cfe_uc_compact #(
      .Slots    (Slots),
      .LineSlots(LineSlots)
  ) u_compact (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .pk_valid_i (pk_valid),
      .pk_uop_i   (s2_lane),
      .pk_blk_i   (pk_blk),
      .pk_first_i (s2_first_q),
      .pk_count_i (s2_count),
      .pk_avail_i (s2_avail),
      .pk_ready_o (pk_ready),
      .pk_base_o  (pk_base),
      .out_valid_o(uc_valid_o),
      .out_group_o(uc_group_o),
      .out_ready_i(uc_ready_i),
      .idle_o     (compact_idle)
  );

  // A load in a kill cycle is the refetched first block, which comes with the flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q     <= 1'b0;
      s2_blk_q       <= '0;
      s2_pos_way_q   <= '0;
      s2_off_q       <= '0;
      s2_sel_q       <= '0;
      s2_first_q     <= '0;
      s2_count_q     <= '0;
      s2_check_q     <= 1'b0;
      s2_wrong_end_q <= 1'b0;
      s2_len_wrong_q <= 1'b0;
      s2_cover_off_q <= '0;
      s2_cover_end_q <= '0;
      s2_started_q   <= '0;
      s2_checked_q   <= 1'b0;
    end else if (kill_i && !load_i) begin
      s2_valid_q <= 1'b0;
    end else begin
      if (load_i) begin
        s2_valid_q     <= 1'b1;
        s2_blk_q       <= blk_i;
        s2_pos_way_q   <= pos_way_i;
        s2_off_q       <= off_i;
        s2_sel_q       <= sel_i;
        s2_first_q     <= first_i;
        s2_count_q     <= count_i;
        s2_check_q     <= check_i;
        s2_wrong_end_q <= wrong_end_i;
        s2_len_wrong_q <= len_wrong_i;
        s2_cover_off_q <= cover_off_i;
        s2_cover_end_q <= cover_end_i;
        s2_started_q   <= '0;
        s2_checked_q   <= 1'b0;
      end else if (s2_release) begin
        s2_valid_q <= 1'b0;
      end else begin
        if (start_valid_o && start_ready_i) begin
          s2_started_q <= s2_started_q | s2_ph_first;
        end
        if (s2_valid_q) begin
          s2_checked_q <= 1'b1;
        end
      end
    end
  end

  assign free_o = !s2_valid_q || s2_release;
  assign starts_pending_o = s2_valid_q && (s2_ph != '0);
  assign idle_o = !s2_valid_q && compact_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_start_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      start_valid_o && !start_ready_i |=> start_valid_o && $stable(
      start_o
  ));
  a_ph_in_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q |-> (s2_ph_first & ~({Slots{1'b1}} << (LineSlots * line_shift))) == '0);
  a_jump_in_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && !s2_checked_q |-> (jump_lane << (LineSlots * line_shift)) == s2_jump_first);
  a_cut_in_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_jump_any |-> s2_cut >= CntW'(s2_first_q)
      && s2_cut <= CntW'(s2_first_q) + s2_count_q);
  // A redirect found in S2 goes out with the release of its block, or not at all
  a_pend_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      uc_pend_q.valid && !s2_release |=> uc_pend_q.valid);
  a_pend_in_s2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uc_pend_q.valid |-> s2_valid_q);
  a_load_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i && !kill_i |-> free_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
