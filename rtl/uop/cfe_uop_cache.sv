// Micro-op cache with its fetch front end, lookup and streaming pipeline.
module cfe_uop_cache
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfe_csr_t                      csr_i,
    // verilator lint_off UNUSEDSIGNAL
    input  cfe_redirect_t                 redirect_i,
    input  cfe_flush_t                    flush_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          patch_swap_i,
    input  logic                          fetch_valid_i,
    input  cfe_fetch_block_t              fetch_blk_i,
    output logic                          fetch_ready_o,
    output logic                          ic_req_valid_o,
    output cfe_fetch_block_t              ic_req_blk_o,
    output logic                          ic_req_extra_o,
    input  logic                          ic_req_ready_i,
    input  cfe_binv_t                     binv_i,
    input  logic                          fill_valid_i,
    input  cfe_uc_fill_t                  fill_i,
    output logic             [EpochW-1:0] epoch_o,
    output logic                          uc_valid_o,
    output cfe_uop_group_t                uc_group_o,
    input  logic                          uc_ready_i,
    output logic                          start_valid_o,
    output cfe_seq_start_t                start_o,
    input  logic                          start_ready_i,
    output cfe_pd_redirect_t              uc_redirect_o,
    input  cfe_deliver_t                  deliver_i,
    input  logic                          dec_idle_i,
    input  logic                          stream_i,
    output logic                          fe_build_o,
    output logic                          uc_idle_o,
    output cfe_uc_events_t                events_o
);

  // SIZES
  localparam int unsigned Sets = Cfg.uc_sets;
  localparam int unsigned Ways = Cfg.uc_ways;
  localparam int unsigned LineSlots = Cfg.uc_slots;
  localparam int unsigned GroupWays = Cfg.uc_group_ways;
  localparam int unsigned Slots = GroupWays * LineSlots;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned IdxW = $clog2(Slots);
  localparam int unsigned CntW = $clog2(Slots + 1);
  localparam int unsigned LineCntW = $clog2(LineSlots + 1);
  localparam int unsigned PosW = $clog2(GroupWays + 1);
  localparam int unsigned TagVaW = VaW - 5 - SetW;
  localparam int unsigned IcIdxW = $clog2(Cfg.ic_sets);
  localparam int unsigned OverlapW = (IcIdxW < SetW - 1) ? IcIdxW : SetW - 1;
  localparam int unsigned UopW = $bits(cfe_uop_t);
  localparam int unsigned DrainWait = 24;  // cycles a hit waits in build mode for the build path
  localparam int unsigned WaitW = $clog2(DrainWait + 1);
  localparam logic [5:0] WinEnd = 6'd32;
  localparam logic [SlotW-1:0] LastSlot = SlotW'(WinSlots - 1);
  localparam cfe_op_t OpFuseAuipc = 8'h32;  // decode table, auipc + addi
  localparam int unsigned LeadW = 2;  // halfwords from a fused pair's head to its slot

  // TAG FORMAT
  typedef struct packed {
    logic [TagVaW-1:0] va;
    logic [AsidW-1:0] asid;
    logic translated;
    cfe_priv_e priv;
    logic [PosW-1:0] pos;  // place of the line in its group
    logic [PosW-1:0] len;  // lines in the group
    logic [LineCntW-1:0] count;  // filled slots
    logic [LineSlots-1:0][SlotW-1:0] off;  // start halfword of each slot's instruction
    logic [LineSlots-1:0][LeadW-1:0] lead;  // first instruction of a fused pair, halfwords back
    logic [SlotW-1:0] grp_start;  // start halfword of the group's first instruction
    logic [5:0] grp_end;  // end byte of the group's last instruction
  } tag_t;

  localparam int unsigned TagW = $bits(tag_t);

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SetW-1:0] set_of(logic [VaW-1:0] pc);
    return pc[5+:SetW];
  endfunction

  function automatic logic [TagVaW-1:0] va_of(logic [VaW-1:0] pc);
    return pc[VaW-1:5+SetW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // FLUSH AND FLASH
  // A back-invalidation also steps the epoch. A window read from the old line may
  // still be in pre-decode or decode, where no buffered fill can see the
  // invalidation, and the epoch check then drops its fill.
  logic kill;
  logic flash;
  logic [EpochW-1:0] epoch_q;

  assign kill = flush_i.valid || redirect_i.valid;
  assign flash = patch_swap_i || (redirect_i.valid
      && ((redirect_i.kind == RedirFenceI) || (redirect_i.kind == RedirSfenceVma)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (flash || binv_i.valid) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  assign epoch_o = epoch_q;

  // FILL BUFFER
  logic                     fill_req_valid;
  logic         [  VaW-1:5] fill_req_window;
  logic         [AsidW-1:0] fill_req_asid;
  logic                     fill_req_translated;
  cfe_priv_e                fill_req_priv;
  cfe_uop_t     [Slots-1:0] fill_req_uop;
  logic         [ CntW-1:0] fill_req_count;
  logic         [      1:0] fill_req_line_valid;
  cfe_line_id_t [      1:0] fill_req_line;
  logic         [      5:0] fill_req_end_byte;
  logic                     fill_done;

  cfe_uc_fill_buffer #(
      .Slots(Slots)
  ) u_fill_buffer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .csr_i           (csr_i),
      .flush_i         (kill),
      .flash_i         (flash),
      .epoch_i         (epoch_q),
      .binv_i          (binv_i),
      .dec_idle_i      (dec_idle_i),
      .fill_valid_i    (fill_valid_i),
      .fill_i          (fill_i),
      .req_valid_o     (fill_req_valid),
      .req_window_o    (fill_req_window),
      .req_asid_o      (fill_req_asid),
      .req_translated_o(fill_req_translated),
      .req_priv_o      (fill_req_priv),
      .req_uop_o       (fill_req_uop),
      .req_count_o     (fill_req_count),
      .req_line_valid_o(fill_req_line_valid),
      .req_line_o      (fill_req_line),
      .req_end_byte_o  (fill_req_end_byte),
      .req_done_i      (fill_done)
  );

  // VALID BITS, SOURCE LINES AND REPLACEMENT STATE
  logic         [Sets-1:0][     Ways-1:0]      valid_q;
  logic         [Sets-1:0][     Ways-1:0][1:0] src_valid_q;
  cfe_line_id_t [Sets-1:0][     Ways-1:0][1:0] src_line_q;
  logic         [Sets-1:0][     Ways-1:0]      nru_q;  // recently used, one bit per way

  // TAG AND DATA ARRAYS
  logic         [Ways-1:0]                     tag_en;
  logic         [Ways-1:0]                     tag_we;
  logic         [SetW-1:0]                     tag_addr;
  tag_t         [Ways-1:0]                     tag_wdata;
  tag_t         [Ways-1:0]                     tag_rdata;
  logic         [Ways-1:0]                     data_en;
  logic         [Ways-1:0]                     data_we;
  logic         [Ways-1:0][     SetW-1:0]      data_addr;
  cfe_uop_t     [Ways-1:0][LineSlots-1:0]      data_wdata;
  cfe_uop_t     [Ways-1:0][LineSlots-1:0]      data_rdata;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    cfe_ram_1p #(
        .Depth(Sets),
        .Width(TagW)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .en_i   (tag_en[w]),
        .we_i   (tag_we[w]),
        .addr_i (tag_addr),
        .wdata_i(tag_wdata[w]),
        .rdata_o(tag_rdata[w])
    );

    cfe_ram_1p #(
        .Depth(Sets),
        .Width(LineSlots * UopW)
    ) u_data_ram (
        .clk_i  (clk_i),
        .en_i   (data_en[w]),
        .we_i   (data_we[w]),
        .addr_i (data_addr[w]),
        .wdata_i(data_wdata[w]),
        .rdata_o(data_rdata[w])
    );
  end

  // FUSED PAIRS
  // A fused micro-op carries the slot of its second instruction, but a block that
  // starts at the pair's first instruction has to hit it. The pair starts where
  // the micro-op before it ends, or 4 bytes back when the head is an auipc. A fill
  // that begins with any other pair has an unknown start and is not written.
  logic [Slots-1:0][LeadW-1:0] fill_lead;
  logic                        fill_head_unknown;

  always_comb begin
    fill_head_unknown = 1'b0;
    for (int unsigned i = 0; i < Slots; i++) begin
      fill_lead[i] = '0;
      if (fill_req_uop[i].fused) begin
        if (i == 0) begin
          if ((fill_req_uop[0].unit == UnitBranch) || (fill_req_uop[0].op == OpFuseAuipc)) begin
            fill_lead[0] = LeadW'(2);
          end else begin
            fill_head_unknown = 1'b1;
          end
        end else begin
          fill_lead[i] = LeadW'(fill_req_uop[i].slot - fill_req_uop[i-1].slot
              - (fill_req_uop[i-1].rvc ? SlotW'(1) : SlotW'(2)));
        end
      end
    end
  end

  // FILL WRITE PIPELINE
  // W0 reads the tags of the fill's set, W1 picks the ways and writes. Both take the
  // tag port, so a lookup in those cycles reads its tags again afterwards.
  logic            w1_q;
  logic            w0;
  logic            w1_write;
  logic            fill_covered;
  logic            port_busy;
  logic [SetW-1:0] fill_set;

  assign fill_set = fill_req_window[5+:SetW];
  assign w0 = fill_req_valid && !w1_q;
  assign w1_write = w1_q && fill_req_valid && !fill_covered && !fill_head_unknown;
  assign port_busy = w0 || w1_q;
  assign fill_done = w1_q && fill_req_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_q <= 1'b0;
    end else begin
      w1_q <= w0 && !flash;
    end
  end

  // Victims: the window's groups that overlap the fill and free ways first, then
  // ways not recently used, then any way. A victim's whole group is invalidated with it.
  logic [     PosW-1:0]           fill_lines;
  logic [    SlotW-1:0]           fill_start;
  logic [     Ways-1:0]           fill_same;
  logic [     Ways-1:0]           fill_overlap;
  logic [     Ways-1:0]           fill_free;
  logic [     Ways-1:0]           fill_old;
  logic [GroupWays-1:0][Ways-1:0] fill_pick;
  logic [     Ways-1:0]           fill_chosen;
  logic [     Ways-1:0]           fill_evict;

  function automatic logic [Ways-1:0] first_of(logic [Ways-1:0] mask);
    logic [Ways-1:0] one;
    one = '0;
    for (int i = Ways - 1; i >= 0; i--) begin
      if (mask[i]) begin
        one = '0;
        one[i] = 1'b1;
      end
    end
    return one;
  endfunction

  always_comb begin
    logic [Ways-1:0] taken;
    fill_lines = PosW'((fill_req_count + CntW'(LineSlots - 1)) / CntW'(LineSlots));
    fill_start = fill_req_uop[0].slot - SlotW'(fill_lead[0]);
    for (int unsigned w = 0; w < Ways; w++) begin
      fill_same[w] = valid_q[fill_set][w] && (tag_rdata[w].va == fill_req_window[VaW-1:5+SetW]);
      fill_overlap[w] = fill_same[w] && ({1'b0, tag_rdata[w].grp_start, 1'b0} < fill_req_end_byte)
          && ({1'b0, fill_start, 1'b0} < tag_rdata[w].grp_end);
      fill_free[w] = !valid_q[fill_set][w] || fill_overlap[w];
      fill_old[w] = !nru_q[fill_set][w];
    end
    taken = '0;
    for (int unsigned p = 0; p < GroupWays; p++) begin
      fill_pick[p] = '0;
      if (PosW'(p) < fill_lines) begin
        if ((fill_free & ~taken) != '0) begin
          fill_pick[p] = first_of(fill_free & ~taken);
        end else if ((fill_old & ~taken) != '0) begin
          fill_pick[p] = first_of(fill_old & ~taken);
        end else begin
          fill_pick[p] = first_of(~taken);
        end
      end
      taken = taken | fill_pick[p];
    end
    fill_chosen  = taken;

    // A fill whose range a group of the window already holds, in the same context,
    // is dropped, so entries at different offsets of one group do not evict it.
    fill_covered = 1'b0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (fill_same[w] && (tag_rdata[w].grp_start <= fill_start)
          && (tag_rdata[w].grp_end >= fill_req_end_byte) && (tag_rdata[w].asid == fill_req_asid)
          && (tag_rdata[w].translated == fill_req_translated)
          && (tag_rdata[w].priv == fill_req_priv)) begin
        fill_covered = 1'b1;
      end
    end

    // Groups of one window are told apart by their start halfword
    fill_evict = fill_overlap | fill_chosen;
    for (int unsigned w = 0; w < Ways; w++) begin
      for (int unsigned v = 0; v < Ways; v++) begin
        if (fill_chosen[v] && valid_q[fill_set][v] && valid_q[fill_set][w]
            && (tag_rdata[w].va == tag_rdata[v].va)
            && (tag_rdata[w].grp_start == tag_rdata[v].grp_start)) begin
          fill_evict[w] = 1'b1;
        end
      end
    end
  end

  // LOOKUP STAGE S1
  logic s1_valid_q;
  cfe_fetch_block_t s1_blk_q;
  logic s1_tags_ok_q;
  logic s1_ic_only_q;  // decided for the instruction cache
  logic route_build_q;  // blocks go to the instruction cache
  logic halt_q;  // stream check raised a redirect, wait for the flush
  logic carry_q;  // last streamed instruction ended 2 bytes into the next window
  logic prev_taken_q;
  logic [VaW-1:5] prev_window_q;
  logic ic_out_q;  // build path still owes the last block sent to it
  logic [FtqIdxW-1:0] ic_last_idx_q;
  logic [SlotW-1:0] ic_last_end_q;
  logic ic_last_seq_q;  // that block runs on into the next window
  logic [WaitW-1:0] wait_q;
  logic dec_idle_q;
  logic build_done;  // the delivery point reaches the end of the last built block

  logic [SetW-1:0] s1_set;
  logic [SlotW-1:0] s1_start;
  logic s1_translated;
  logic [Ways-1:0] s1_match;
  logic [GroupWays-1:0][Ways-1:0] s1_pos_way;
  logic [Slots-1:0] s1_slot_valid;
  logic [Slots-1:0][SlotW-1:0] s1_off;
  logic [Slots-1:0][SlotW-1:0] s1_head;  // start of the slot's first instruction
  logic [Slots-1:0] s1_mid_end;  // block ends inside a fused pair
  logic [Slots-1:0] s1_sel;
  logic [5:0] s1_grp_end;
  logic s1_hit_start;
  logic s1_covers;
  logic s1_start_at_end;
  logic [SlotW-1:0] s1_cover_off;
  logic [5:0] s1_cover_end;
  logic [IdxW-1:0] s1_first;
  logic [CntW-1:0] s1_count;

  assign s1_set = set_of(s1_blk_q.pc);
  assign s1_translated = (csr_i.satp_mode != SatpBare) && (csr_i.priv != PrivM);

  // A sequential block after a straddler starts 2 bytes into its window.
  assign s1_start = (carry_q && !prev_taken_q && (s1_blk_q.pc[4:1] == '0)
                     && (s1_blk_q.pc[VaW-1:5] == prev_window_q + 1'b1))
      ? SlotW'(1) : s1_blk_q.pc[4:1];

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      s1_match[w] = valid_q[s1_set][w] && (tag_rdata[w].va == va_of(s1_blk_q.pc)) &&
          (tag_rdata[w].translated == s1_translated) && (tag_rdata[w].priv == csr_i.priv) &&
          (!s1_translated || (tag_rdata[w].asid == csr_i.asid)) &&
          (tag_rdata[w].grp_start <= s1_start) && ({1'b0, s1_start, 1'b0} < tag_rdata[w].grp_end);
    end
    s1_grp_end = '0;
    for (int unsigned p = 0; p < GroupWays; p++) begin
      logic [LineCntW-1:0] count;
      logic [LineSlots-1:0][SlotW-1:0] off;
      logic [LineSlots-1:0][LeadW-1:0] lead;
      count = '0;
      off   = '0;
      lead  = '0;
      for (int unsigned w = 0; w < Ways; w++) begin
        s1_pos_way[p][w] = s1_match[w] && (tag_rdata[w].pos == PosW'(p));
        if (s1_pos_way[p][w]) begin
          count = count | tag_rdata[w].count;
          off   = off | tag_rdata[w].off;
          lead  = lead | tag_rdata[w].lead;
        end
        if (s1_match[w]) begin
          s1_grp_end = s1_grp_end | tag_rdata[w].grp_end;
        end
      end
      for (int unsigned j = 0; j < LineSlots; j++) begin
        s1_slot_valid[p*LineSlots+j] = (LineCntW'(j) < count);
        s1_off[p*LineSlots+j]        = off[j];
        s1_head[p*LineSlots+j]       = off[j] - SlotW'(lead[j]);
      end
    end
  end

  always_comb begin
    logic found_next;
    s1_hit_start    = 1'b0;
    s1_start_at_end = 1'b0;
    s1_cover_off    = '0;
    s1_first        = '0;
    s1_count        = '0;
    found_next      = 1'b0;
    s1_cover_end    = s1_grp_end;
    for (int i = Slots - 1; i >= 0; i--) begin
      s1_sel[i] = s1_slot_valid[i] && (s1_head[i] >= s1_start) && (s1_off[i] <= s1_blk_q.end_slot);
      s1_mid_end[i] = s1_slot_valid[i] && (s1_head[i] >= s1_start)
          && (s1_head[i] <= s1_blk_q.end_slot) && (s1_off[i] > s1_blk_q.end_slot);
      if (s1_slot_valid[i] && (s1_head[i] == s1_start)) begin
        s1_hit_start = 1'b1;
      end
      if (s1_slot_valid[i] && (s1_off[i] == s1_blk_q.end_slot)) begin
        s1_start_at_end = 1'b1;
      end
      if (s1_sel[i]) begin
        s1_first = IdxW'(i);
        s1_count = s1_count + 1'b1;
      end
      if (s1_slot_valid[i] && (s1_head[i] > s1_blk_q.end_slot)) begin
        s1_cover_end = {1'b0, s1_head[i], 1'b0};
        found_next   = 1'b1;
      end
    end
    for (int unsigned i = 0; i < Slots; i++) begin
      if (s1_sel[i]) begin
        s1_cover_off = s1_off[i];
      end
    end
    s1_covers = (s1_grp_end >= ({1'b0, s1_blk_q.end_slot, 1'b0} + 6'd2)) || found_next;
  end

  // S1 DECISION
  typedef enum logic [1:0] {
    ActStall  = 2'd0,
    ActStream = 2'd1,  // whole block from the micro-op cache
    ActSplit  = 2'd2,  // head from the micro-op cache, rest to the instruction cache
    ActIcache = 2'd3
  } s1_act_e;

  s1_act_e          s1_act;
  logic             uc_redirect_now;  // the data stage raises a stream redirect
  logic             s2_free;
  logic             stream_idle;
  logic             uc_starts_pending;  // a streamed placeholder still waits for the sequencer
  cfe_fetch_block_t s1_stream_blk;
  logic             lookup_ok;
  logic             full_hit;
  logic             part_hit;
  logic             drained;  // the build path has delivered everything sent to it
  logic             may_wait;
  logic             s1_to_s2;
  logic             s1_to_ic;
  logic             s1_leave;

  assign lookup_ok = s1_valid_q && s1_tags_ok_q && !s1_ic_only_q;
  assign full_hit = lookup_ok && s1_hit_start && s1_covers && (s1_mid_end == '0);
  assign part_hit = lookup_ok && s1_hit_start && !s1_covers && (s1_mid_end == '0);
  assign drained = !ic_out_q && dec_idle_i;
  assign build_done = ic_out_q && deliver_i.valid && (deliver_i.ftq_idx == ic_last_idx_q)
      && (deliver_i.end_byte >= ({1'b0, ic_last_end_q, 1'b0} + 6'd2));

  // A build-mode hit waits for the build path to drain, but not when the build path
  // may hold the first half of a straddler into this block, because that half is
  // only finished by fetching this block through the instruction cache.
  assign may_wait = (wait_q < WaitW'(DrainWait)) && !(ic_last_seq_q && dec_idle_i && dec_idle_q);

  always_comb begin
    s1_act = ActStall;
    if (s1_valid_q && !halt_q) begin
      if (s1_ic_only_q) begin
        s1_act = ActIcache;
      end else if (!route_build_q) begin
        if (!s1_tags_ok_q) begin
          s1_act = ActStall;
        end else if (full_hit) begin
          s1_act = ActStream;
        end else if (part_hit) begin
          s1_act = ActSplit;
        end else begin
          s1_act = ActIcache;
        end
      end else if (!s1_tags_ok_q) begin
        // Read the tags again when the port is free or a hit is already waiting
        s1_act = (port_busy && (wait_q == '0)) ? ActIcache : ActStall;
      end else if (full_hit && drained && !stream_i) begin
        s1_act = ActStream;
      end else if (full_hit && may_wait) begin
        s1_act = ActStall;
      end else begin
        s1_act = ActIcache;
      end
    end
  end

  assign s1_stream_blk = '{
          ftq_idx: s1_blk_q.ftq_idx,
          pc: {s1_blk_q.pc[VaW-1:5], s1_start, 1'b0},
          end_slot: s1_blk_q.end_slot,
          taken: s1_blk_q.taken,
          taken_rvc: s1_blk_q.taken_rvc,
          taken_kind: s1_blk_q.taken_kind,
          target: s1_blk_q.target
      };
  assign s1_to_s2 = !kill && !uc_redirect_now && !w1_q && s2_free
      && ((s1_act == ActStream) || (s1_act == ActSplit));
  // A block goes to the instruction cache only once every older streamed
  // placeholder has started the sequencer, because decode starts it for younger
  // instructions through another port and the sequencer serves starts in arrival order.
  assign s1_to_ic = !kill && !uc_redirect_now && !uc_starts_pending && (s1_act == ActIcache)
      && ic_req_ready_i;
  assign s1_leave = s1_to_ic || (s1_to_s2 && (s1_act == ActStream));

  // INSTRUCTION CACHE REQUEST
  always_comb begin
    ic_req_blk_o = s1_blk_q;
    if (!s1_ic_only_q && !route_build_q) begin
      ic_req_blk_o.pc = {s1_blk_q.pc[VaW-1:5], s1_start, 1'b0};
    end
  end

  assign ic_req_valid_o = !kill && !uc_redirect_now && !uc_starts_pending && (s1_act == ActIcache);
  assign ic_req_extra_o = s1_blk_q.taken && !s1_blk_q.taken_rvc && (s1_blk_q.end_slot == LastSlot);

  // TAG PORT
  logic f0_accept;
  logic f0_read;
  logic s1_reread;

  assign fetch_ready_o = !kill && !halt_q && (!s1_valid_q || s1_leave);
  assign f0_accept = fetch_valid_i && fetch_ready_o;
  assign s1_reread = s1_valid_q && !s1_tags_ok_q && !s1_ic_only_q && !port_busy && !halt_q;
  assign f0_read = f0_accept && !w0 && !w1_q;

  always_comb begin
    tag_addr  = set_of(fetch_blk_i.pc);
    tag_en    = '0;
    tag_we    = '0;
    tag_wdata = '0;
    if (w1_q) begin
      tag_addr = fill_set;
      tag_en   = w1_write ? fill_chosen : '0;
      tag_we   = w1_write ? fill_chosen : '0;
    end else if (w0) begin
      tag_addr = fill_set;
      tag_en   = '1;
    end else if (s1_reread) begin
      tag_addr = s1_set;
      tag_en   = '1;
    end else if (f0_read) begin
      tag_en = '1;
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      for (int unsigned p = 0; p < GroupWays; p++) begin
        if (fill_pick[p][w]) begin
          tag_wdata[w].va = fill_req_window[VaW-1:5+SetW];
          tag_wdata[w].asid = fill_req_asid;
          tag_wdata[w].translated = fill_req_translated;
          tag_wdata[w].priv = fill_req_priv;
          tag_wdata[w].pos = PosW'(p);
          tag_wdata[w].len = fill_lines;
          tag_wdata[w].grp_start = fill_start;
          tag_wdata[w].grp_end = fill_req_end_byte;
          tag_wdata[w].count      = ((fill_req_count - CntW'(p * LineSlots)) >= CntW'(LineSlots))
              ? LineCntW'(LineSlots) : LineCntW'(fill_req_count - CntW'(p * LineSlots));
          for (int unsigned j = 0; j < LineSlots; j++) begin
            tag_wdata[w].off[j]  = fill_req_uop[p*LineSlots+j].slot;
            tag_wdata[w].lead[j] = fill_lead[p*LineSlots+j];
          end
        end
      end
    end
  end

  // DATA PORT
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      data_en[w]    = w1_write ? fill_chosen[w] : (s1_to_s2 && s1_match[w]);
      data_we[w]    = w1_write && fill_chosen[w];
      data_addr[w]  = w1_write ? fill_set : s1_set;
      data_wdata[w] = '0;
      for (int unsigned p = 0; p < GroupWays; p++) begin
        if (fill_pick[p][w]) begin
          for (int unsigned j = 0; j < LineSlots; j++) begin
            data_wdata[w][j] = fill_req_uop[p*LineSlots+j];
          end
        end
      end
    end
  end

  // S1 STATE
  logic s1_tags_ok_d;
  logic route_build_d;

  always_comb begin
    route_build_d = route_build_q;
    if (s1_to_ic) begin
      route_build_d = 1'b1;
    end
    if (s1_to_s2 && (s1_act == ActSplit)) begin
      route_build_d = 1'b1;
    end
    if (s1_to_s2 && route_build_q) begin
      route_build_d = 1'b0;
    end
    if (s1_leave || !s1_valid_q) begin
      s1_tags_ok_d = f0_read;
    end else begin
      s1_tags_ok_d = (s1_tags_ok_q && !w0 && !(w1_write && (fill_set == s1_set))) || s1_reread;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_blk_q      <= '0;
      s1_tags_ok_q  <= 1'b0;
      s1_ic_only_q  <= 1'b0;
      route_build_q <= 1'b0;
      halt_q        <= 1'b0;
      carry_q       <= 1'b0;
      prev_taken_q  <= 1'b0;
      prev_window_q <= '0;
      ic_out_q      <= 1'b0;
      ic_last_idx_q <= '0;
      ic_last_end_q <= '0;
      ic_last_seq_q <= 1'b0;
      wait_q        <= '0;
      dec_idle_q    <= 1'b1;
    end else if (kill) begin
      s1_valid_q    <= 1'b0;
      s1_tags_ok_q  <= 1'b0;
      s1_ic_only_q  <= 1'b0;
      route_build_q <= 1'b0;
      halt_q        <= 1'b0;
      carry_q       <= 1'b0;
      prev_taken_q  <= 1'b0;
      ic_out_q      <= 1'b0;
      ic_last_seq_q <= 1'b0;
      wait_q        <= '0;
    end else begin
      route_build_q <= route_build_d;
      s1_tags_ok_q  <= s1_tags_ok_d;
      dec_idle_q    <= dec_idle_i;

      if (s1_leave || !s1_valid_q) begin
        s1_valid_q   <= f0_accept;
        s1_ic_only_q <= 1'b0;
        if (f0_accept) begin
          s1_blk_q <= fetch_blk_i;
        end
      end else if (s1_to_s2 && (s1_act == ActSplit)) begin
        s1_ic_only_q <= 1'b1;
        s1_blk_q.pc  <= {s1_blk_q.pc[VaW-1:5], s1_grp_end[4:1], 1'b0};
      end else if (s1_act == ActIcache) begin
        s1_ic_only_q <= 1'b1;
        s1_blk_q     <= ic_req_blk_o;
      end

      if (uc_redirect_now) begin
        halt_q     <= 1'b1;
        s1_valid_q <= 1'b0;
      end

      // Carried end of the last instruction, from the tags when streamed and from
      // the delivery point when built
      if (s1_to_s2 && (s1_act == ActStream)) begin
        carry_q       <= (s1_cover_end > WinEnd);
        prev_taken_q  <= s1_blk_q.taken;
        prev_window_q <= s1_blk_q.pc[VaW-1:5];
      end else if (s1_to_ic) begin
        carry_q       <= 1'b0;
        prev_taken_q  <= s1_blk_q.taken;
        prev_window_q <= s1_blk_q.pc[VaW-1:5];
      end else if (build_done) begin
        carry_q <= (deliver_i.end_byte > WinEnd);
      end

      // Build-path drain
      if (s1_to_ic) begin
        ic_out_q      <= 1'b1;
        ic_last_idx_q <= s1_blk_q.ftq_idx;
        ic_last_end_q <= s1_blk_q.end_slot;
        ic_last_seq_q <= !s1_blk_q.taken && (s1_blk_q.end_slot == LastSlot);
      end else if (build_done) begin
        ic_out_q <= 1'b0;
      end

      if (s1_to_ic || s1_to_s2) begin
        wait_q <= '0;
      end else if (route_build_q && (full_hit || (wait_q != '0)) && (s1_act == ActStall)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // DATA STAGE S2

  cfe_uc_stream #(
      .Ways     (Ways),
      .LineSlots(LineSlots),
      .GroupWays(GroupWays)
  ) u_stream (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .kill_i          (kill),
      .load_i          (s1_to_s2),
      .blk_i           (s1_stream_blk),
      .pos_way_i       (s1_pos_way),
      .off_i           (s1_off),
      .sel_i           (s1_sel),
      .first_i         (s1_first),
      .count_i         (s1_count),
      .check_i         (s1_blk_q.taken && s1_covers),
      .wrong_end_i     (!s1_start_at_end),
      .cover_off_i     (s1_cover_off),
      .cover_end_i     (s1_cover_end),
      .data_rdata_i    (data_rdata),
      .free_o          (s2_free),
      .start_valid_o   (start_valid_o),
      .start_o         (start_o),
      .start_ready_i   (start_ready_i),
      .redirect_o      (uc_redirect_o),
      .redirect_now_o  (uc_redirect_now),
      .starts_pending_o(uc_starts_pending),
      .uc_valid_o      (uc_valid_o),
      .uc_group_o      (uc_group_o),
      .uc_ready_i      (uc_ready_i),
      .idle_o          (stream_idle)
  );

  // VALID BIT UPDATE
  // Back-invalidation compares only the sets whose windows can come from the
  // instruction cache set: the two halves of the line and the window before it,
  // whose straddler may end in the line.
  logic [Sets-1:0] binv_cand;
  logic            binv_any;

  always_comb begin
    for (int unsigned s = 0; s < Sets; s++) begin
      logic [OverlapW-1:0] own;
      logic [OverlapW-1:0] next;
      own = OverlapW'(s >> 1);
      next = OverlapW'((s + 1) >> 1);
      binv_cand[s] = binv_i.valid
          && ((own[OverlapW-1:0] == binv_i.line.set[OverlapW-1:0])
              || (next[OverlapW-1:0] == binv_i.line.set[OverlapW-1:0]));
    end
  end

  logic [Sets-1:0][Ways-1:0] valid_d;
  logic [Sets-1:0][Ways-1:0] nru_d;

  always_comb begin
    valid_d  = valid_q;
    nru_d    = nru_q;
    binv_any = 1'b0;
    for (int unsigned s = 0; s < Sets; s++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          if (binv_cand[s] && valid_q[s][w] && src_valid_q[s][w][j]
              && (src_line_q[s][w][j] == binv_i.line)) begin
            valid_d[s][w] = 1'b0;
            binv_any      = 1'b1;
          end
        end
      end
    end
    if (w1_write) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (fill_evict[w]) begin
          valid_d[fill_set][w] = 1'b0;
        end
        if (fill_chosen[w]) begin
          valid_d[fill_set][w] = 1'b1;
        end
      end
      nru_d[fill_set] = ((nru_q[fill_set] | fill_chosen) == '1) ? fill_chosen
          : (nru_q[fill_set] | fill_chosen);
    end
    if (s1_to_s2 && !(w1_write && (fill_set == s1_set))) begin
      nru_d[s1_set] = ((nru_q[s1_set] | s1_match) == '1) ? s1_match : (nru_q[s1_set] | s1_match);
    end
    if (flash) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      src_valid_q <= '0;
      nru_q       <= '0;
    end else begin
      valid_q <= valid_d;
      nru_q   <= nru_d;
      if (w1_write) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          if (fill_chosen[w]) begin
            src_valid_q[fill_set][w] <= fill_req_line_valid;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w1_write) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (fill_chosen[w]) begin
          src_line_q[fill_set][w] <= fill_req_line;
        end
      end
    end
  end

  // MODE AND EVENTS
  // Registered so that a switch back to stream shows for at least one cycle, even
  // when the next block misses at once.
  assign fe_build_o = route_build_q;
  assign uc_idle_o  = stream_idle;

  always_comb begin
    events_o.hit        = s1_to_s2;
    events_o.miss       = s1_to_ic && !route_build_q;
    events_o.fill       = w1_write;
    events_o.back_inval = binv_any;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  logic [PosW:0] s1_match_count;
  logic          s1_one_group;
  always_comb begin
    s1_match_count = '0;
    s1_one_group   = 1'b1;
    for (int unsigned w = 0; w < Ways; w++) begin
      s1_match_count = s1_match_count + (PosW + 1)'(s1_match[w]);
      if (s1_match[w] && (tag_rdata[w].len == '0)) begin
        s1_one_group = 1'b0;
      end
    end
    for (int unsigned p = 0; p < GroupWays; p++) begin
      if (!$onehot0(s1_pos_way[p])) begin
        s1_one_group = 1'b0;
      end
    end
  end

  // A lookup selects exactly one group: each place holds at most one way, and the
  // matching ways are as many as the group's length.
  a_one_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_ok && (s1_match != '0) |-> s1_one_group);

  // Groups of one window never overlap, whatever their context
  logic s1_disjoint;
  always_comb begin
    s1_disjoint = 1'b1;
    for (int unsigned w = 0; w < Ways; w++) begin
      for (int unsigned v = 0; v < Ways; v++) begin
        if (valid_q[s1_set][w] && valid_q[s1_set][v] && (tag_rdata[w].va == tag_rdata[v].va)
            && (tag_rdata[w].grp_start != tag_rdata[v].grp_start)
            && ({1'b0, tag_rdata[w].grp_start, 1'b0} < tag_rdata[v].grp_end)
            && ({1'b0, tag_rdata[v].grp_start, 1'b0} < tag_rdata[w].grp_end)) begin
          s1_disjoint = 1'b0;
        end
      end
    end
  end

  a_groups_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_ok |-> s1_disjoint);

  a_fill_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w1_write |-> ((valid_d[fill_set] & ~fill_chosen & fill_overlap) == '0));

  a_ic_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill || halt_q)
      ic_req_valid_o && !ic_req_ready_i |=> ic_req_valid_o && $stable(
      ic_req_blk_o
  ));

  a_start_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill)
      start_valid_o && !start_ready_i |=> start_valid_o && $stable(
      start_o
  ));

  a_no_port_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(w1_write && s1_to_s2));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
