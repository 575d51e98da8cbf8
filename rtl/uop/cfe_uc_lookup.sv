// Lookup stage of the micro-op cache: tag compare, routing decision and the data stage.
module cfe_uc_lookup
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg,
    parameter type tag_t = logic
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  cfe_csr_t                                                     csr_i,
    input  logic                                                         kill_i,
    input  logic                                                         kill_all_i,
    input  logic                                                         keep_i,
    input  logic                                                         keep_done_i,
    input  logic                                                         redirect_valid_i,
    input  logic             [            FtqIdxW-1:0]                   keep_idx_i,
    input  logic             [              SlotW-1:0]                   keep_slot_i,
    input  logic                                                         fetch_valid_i,
    input  cfe_fetch_block_t                                             fetch_blk_i,
    output logic                                                         fetch_ready_o,
    input  logic                                                         first_valid_i,
    input  cfe_fetch_block_t                                             first_blk_i,
    input  logic             [                VaW-1:0]                   first_pc_i,
    input  logic                                                         refetch_i,
    input  logic                                                         first_p2_i,
    output logic                                                         ic_req_valid_o,
    output cfe_fetch_block_t                                             ic_req_blk_o,
    output logic                                                         ic_req_extra_o,
    output logic                                                         ic_req_refetch_o,
    input  logic                                                         ic_req_ready_i,
    output logic                                                         ic_send_o,
    output logic             [            FtqIdxW-1:0]                   ic_send_idx_o,
    output logic             [              SlotW-1:0]                   ic_send_end_o,
    output logic                                                         drained_o,
    output logic                                                         route_build_o,
    output logic                                                         hit_o,
    output logic                                                         tag_read_o,
    output logic                                                         fill_hold_o,
    output logic             [$clog2(Cfg.uc_sets)-1:0]                   tag_read_set_o,
    input  tag_t             [        Cfg.uc_ways-1:0]                   tag_rdata_i,
    output logic             [$clog2(Cfg.uc_sets)-1:0]                   lookup_set_o,
    input  logic             [        Cfg.uc_ways-1:0]                   set_valid_i,
    output logic                                                         data_read_o,
    output logic             [        Cfg.uc_ways-1:0]                   data_read_ways_o,
    input  cfe_uop_store_t   [        Cfg.uc_ways-1:0][Cfg.uc_slots-1:0] data_rdata_i,
    input  logic                                                         port_busy_i,
    input  logic                                                         data_busy_i,
    input  logic                                                         tags_lost_i,
    input  logic                                                         tag_shared_i,
    output logic                                                         uc_valid_o,
    output cfe_uop_group_t                                               uc_group_o,
    input  logic                                                         uc_ready_i,
    output logic                                                         start_valid_o,
    output cfe_seq_start_t                                               start_o,
    input  logic                                                         start_ready_i,
    output cfe_pd_redirect_t                                             uc_redirect_o,
    input  cfe_deliver_t                                                 deliver_i,
    input  logic                                                         dec_idle_i,
    input  logic                                                         stream_i,
    output logic                                                         idle_o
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
  localparam int unsigned DrainWait = 24;  // cycles in a row without a delivery
  localparam int unsigned WaitW = $clog2(DrainWait + 1);
  localparam logic [5:0] WinEnd = 6'd32;
  localparam logic [SlotW-1:0] LastSlot = SlotW'(WinSlots - 1);
  localparam int unsigned LeadW = 2;  // halfwords from a fused pair's head to its slot

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SetW-1:0] set_of(logic [VaW-1:0] pc);
    return pc[5+:SetW];
  endfunction

  function automatic logic [TagVaW-1:0] va_of(logic [VaW-1:0] pc);
    return pc[VaW-1:5+SetW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Delivery of FTQ entry idx has reached slot
  function automatic logic slot_passed(logic [FtqIdxW-1:0] got_idx, logic [5:0] got_end,
                                       logic [FtqIdxW-1:0] idx, logic [SlotW-1:0] slot);
    return (got_idx == idx) && (got_end >= ({1'b0, slot, 1'b0} + 6'd2));
  endfunction

  // LOOKUP STAGE S1
  logic s1_valid_q;
  logic s1_wait_q;  // S1 holds the first block's start and waits for the block
  logic s1_here;  // S1 has a block to act on
  logic s1_take;  // the waited-for block arrives
  logic s1_lead_q;  // S1 holds the first block after a redirect or refetch
  logic s1_lead;
  cfe_fetch_block_t s1_blk_q;
  cfe_fetch_block_t s1_blk;
  logic s1_tags_ok_q;
  logic s1_tags_ok;
  logic s1_ic_only_q;  // decided for the instruction cache
  logic s1_ic_only;
  logic route_build_q;  // blocks go to the instruction cache
  logic kept_q;  // the next block is the first after a flush that keeps
  logic s1_build;
  logic halt_q;  // stream check raised a redirect, wait for the flush
  logic s1_halt;
  logic refetch_now;  // the refetched first block arrives in the flush cycle
  logic refetch_tags_q;  // tags of the first block read in its P2 cycle
  logic [SetW-1:0] first_set_q;
  logic [4:0] took_start_q;  // start in its window of the block S1 took last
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
  logic s1_translated_q;
  cfe_priv_e s1_priv_q;
  logic [AsidW-1:0] s1_asid_q;
  logic [Ways-1:0] s1_match;
  logic [GroupWays-1:0][Ways-1:0] s1_pos_way;
  logic [Slots-1:0] s1_slot_valid;
  logic [Slots-1:0][SlotW-1:0] s1_off;
  logic [Slots-1:0][SlotW-1:0] s1_head;  // start of the slot's first instruction
  logic [Slots-1:0] s1_sel;
  logic [5:0] s1_grp_end;
  logic s1_hit_start;
  logic s1_covers;
  logic s1_start_at_end;
  logic [SlotW-1:0] s1_cover_off;
  logic [5:0] s1_cover_end;
  logic [IdxW-1:0] s1_first;
  logic [CntW-1:0] s1_count;

  // The first block after a flush is compared in the cycle it arrives, against tags
  // read from its start in the flush cycle, which stay on the RAM outputs while S1
  // waits. Only its address is in S1 then, and the rest comes from P1 through the
  // FTQ, which sends it from P1 because S1 is always ready for it.
  //
  // The refetched block is the first block again, and S1 takes nothing else until
  // that block's P2 ends, so its window is still the one in s1_blk_q and only its
  // start has to be kept apart from the start a split writes. Its address is not
  // taken from first_blk_i because the instruction cache needs the window bits of
  // ic_req_blk_o well before first_blk_i arrives.
  always_comb begin
    s1_blk = s1_blk_q;
    if (refetch_i || s1_wait_q) begin
      s1_blk    = first_blk_i;
      s1_blk.pc = s1_blk_q.pc;
    end
    if (refetch_i) begin
      s1_blk.pc[4:0] = took_start_q;
    end
  end

  // The refetched first block is taken in the override flush cycle and compared
  // against the tags read in its P2 cycle. Everything S1 held is dropped by the
  // flush, so its state counts as after a kill.
  assign refetch_now = refetch_i && !redirect_valid_i;
  assign s1_here = s1_valid_q || s1_wait_q || refetch_i;
  assign s1_lead = s1_lead_q || s1_wait_q || refetch_i;
  assign s1_tags_ok = refetch_i ? refetch_tags_q : s1_tags_ok_q;
  assign s1_ic_only = s1_ic_only_q && !refetch_i;
  assign s1_build = route_build_q && !refetch_i;
  assign s1_halt = halt_q && !refetch_i;
  assign s1_set = set_of(s1_blk.pc);

  // A sequential block after a straddler starts 2 bytes into its window.
  assign s1_start = (carry_q && !prev_taken_q && !refetch_i && (s1_blk.pc[4:1] == '0)
                     && (s1_blk.pc[VaW-1:5] == prev_window_q + 1'b1))
      ? SlotW'(1) : s1_blk.pc[4:1];

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      s1_match[w] = set_valid_i[w] && (tag_rdata_i[w].va == va_of(s1_blk.pc)) &&
          (tag_rdata_i[w].translated == s1_translated_q) && (tag_rdata_i[w].priv == s1_priv_q) &&
          (!s1_translated_q || (tag_rdata_i[w].asid == s1_asid_q)) &&
          (tag_rdata_i[w].grp_start <= s1_start) &&
          ({1'b0, s1_start, 1'b0} < tag_rdata_i[w].grp_end);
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
        s1_pos_way[p][w] = s1_match[w] && (tag_rdata_i[w].pos == PosW'(p));
        if (s1_pos_way[p][w]) begin
          count = count | tag_rdata_i[w].count;
          off   = off | tag_rdata_i[w].off;
          lead  = lead | tag_rdata_i[w].lead;
        end
        if (s1_match[w]) begin
          s1_grp_end = s1_grp_end | tag_rdata_i[w].grp_end;
        end
      end
      for (int unsigned j = 0; j < LineSlots; j++) begin
        s1_slot_valid[p*LineSlots+j] = (LineCntW'(j) < count);
        s1_off[p*LineSlots+j]        = off[j];
        s1_head[p*LineSlots+j]       = off[j] - SlotW'(lead[j]);
      end
    end
  end

  // Slot predicates are formed per way beside the tag compare, which then only
  // selects among them, to keep the decision ahead of the data enables short.
  logic [Ways-1:0] way_hit_start;
  logic [Ways-1:0] way_at_end;
  logic [Ways-1:0] way_mid_end;  // block ends inside a fused pair
  logic [Ways-1:0] way_covers;
  logic [Ways-1:0][LineSlots-1:0] way_sel;
  logic s1_mid_any;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      logic found_next;
      way_hit_start[w] = 1'b0;
      way_at_end[w]    = 1'b0;
      way_mid_end[w]   = 1'b0;
      found_next       = 1'b0;
      for (int unsigned j = 0; j < LineSlots; j++) begin
        logic valid;
        logic [SlotW-1:0] off;
        logic [SlotW-1:0] head;
        valid = LineCntW'(j) < tag_rdata_i[w].count;
        off = tag_rdata_i[w].off[j];
        head = off - SlotW'(tag_rdata_i[w].lead[j]);
        way_sel[w][j] = valid && (head >= s1_start) && (off <= s1_blk.end_slot);
        if (valid && (head >= s1_start) && (head <= s1_blk.end_slot)
            && (off > s1_blk.end_slot)) begin
          way_mid_end[w] = 1'b1;
        end
        if (valid && (head == s1_start)) begin
          way_hit_start[w] = 1'b1;
        end
        if (valid && (off == s1_blk.end_slot)) begin
          way_at_end[w] = 1'b1;
        end
        if (valid && (head > s1_blk.end_slot)) begin
          found_next = 1'b1;
        end
      end
      way_covers[w] = (tag_rdata_i[w].grp_end >= ({1'b0, s1_blk.end_slot, 1'b0} + 6'd2))
          || found_next;
    end
  end

  // A block end whose instruction does not end where taken_rvc says
  logic s1_len_wrong;

  assign s1_len_wrong = (s1_blk.taken || !((s1_blk.end_slot == LastSlot) &&
                                           (s1_blk.taken_kind == BrNone))) &&
      (s1_cover_end != ({1'b0, s1_blk.end_slot, 1'b0} + (s1_blk.taken_rvc ? 6'd2 : 6'd4)));

  assign s1_hit_start = (s1_match & way_hit_start) != '0;
  assign s1_start_at_end = (s1_match & way_at_end) != '0;
  assign s1_mid_any = (s1_match & way_mid_end) != '0;
  assign s1_covers = (s1_match & way_covers) != '0;

  // Slots of the hit group for the data stage
  always_comb begin
    s1_cover_off = '0;
    s1_first     = '0;
    s1_count     = '0;
    s1_cover_end = s1_grp_end;
    for (int unsigned p = 0; p < GroupWays; p++) begin
      for (int unsigned j = 0; j < LineSlots; j++) begin
        s1_sel[p*LineSlots+j] = 1'b0;
        for (int unsigned w = 0; w < Ways; w++) begin
          if (s1_pos_way[p][w] && way_sel[w][j]) begin
            s1_sel[p*LineSlots+j] = 1'b1;
          end
        end
      end
    end
    for (int i = Slots - 1; i >= 0; i--) begin
      if (s1_sel[i]) begin
        s1_first = IdxW'(i);
        s1_count = s1_count + 1'b1;
      end
      if (s1_slot_valid[i] && (s1_head[i] > s1_blk.end_slot)) begin
        s1_cover_end = {1'b0, s1_head[i], 1'b0};
      end
    end
    for (int unsigned i = 0; i < Slots; i++) begin
      if (s1_sel[i]) begin
        s1_cover_off = s1_off[i];
      end
    end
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
  logic             s1_go;  // S1 may hand its block on in this cycle
  logic             s1_to_s2;
  logic             s1_to_ic;
  logic             s1_leave;

  assign lookup_ok = s1_here && s1_tags_ok && !s1_ic_only;
  assign full_hit = lookup_ok && s1_hit_start && s1_covers && !s1_mid_any;
  assign part_hit = lookup_ok && s1_hit_start && !s1_covers && !s1_mid_any;
  assign drained = !ic_out_q && dec_idle_i;
  assign build_done = ic_out_q && deliver_i.valid && slot_passed(
      deliver_i.ftq_idx, deliver_i.end_byte, ic_last_idx_q, ic_last_end_q
  );

  // A build-mode hit waits for the build path to drain, but not when the build path
  // may hold the first half of a straddler into this block, because that half is
  // only finished by fetching this block through the instruction cache.
  assign may_wait = (wait_q < WaitW'(DrainWait)) && !(ic_last_seq_q && dec_idle_i && dec_idle_q);

  always_comb begin
    s1_act = ActStall;
    if (s1_here && !s1_halt) begin
      if (s1_ic_only) begin
        s1_act = ActIcache;
      end else if (!s1_build) begin
        if (!s1_tags_ok) begin
          s1_act = ActStall;
        end else if (full_hit) begin
          s1_act = ActStream;
        end else if (part_hit) begin
          s1_act = ActSplit;
        end else begin
          s1_act = ActIcache;
        end
      end else if (!s1_tags_ok) begin
        // Read the tags again when the port is free or a hit is already waiting
        s1_act = (port_busy_i && (wait_q == '0)) ? ActIcache : ActStall;
      end else if (full_hit && drained && !stream_i) begin
        s1_act = ActStream;
      end else if (part_hit && kept_q && drained && !stream_i) begin
        // The block after a flush that keeps is looked up as after any flush once
        // the kept head has left the build path.
        s1_act = ActSplit;
      end else if ((full_hit || (part_hit && kept_q)) && may_wait) begin
        s1_act = ActStall;
      end else begin
        s1_act = ActIcache;
      end
    end
  end

  assign s1_stream_blk = '{
          ftq_idx: s1_blk.ftq_idx,
          pc: {s1_blk.pc[VaW-1:5], s1_start, 1'b0},
          end_slot: s1_blk.end_slot,
          taken: s1_blk.taken,
          taken_rvc: s1_blk.taken_rvc,
          taken_kind: s1_blk.taken_kind,
          target: s1_blk.target
      };
  // The refetched block is loaded into the data stage in the flush cycle that
  // empties it, and it goes to the instruction cache with the flag that lets the
  // cache take it in its own flush cycle.
  assign s1_go = refetch_i ? !redirect_valid_i
                           : (!kill_i && !uc_redirect_now && (!s1_wait_q || fetch_valid_i));
  assign s1_to_s2 = s1_go && !data_busy_i && (s2_free || refetch_i)
      && ((s1_act == ActStream) || (s1_act == ActSplit));
  // A block goes to the instruction cache only once every older streamed
  // placeholder has started the sequencer, because decode starts it for younger
  // instructions through another port and the sequencer serves starts in arrival order.
  assign s1_to_ic = ic_req_valid_o && ic_req_ready_i;
  assign s1_leave = s1_to_ic || (s1_to_s2 && (s1_act == ActStream));

  // INSTRUCTION CACHE REQUEST
  always_comb begin
    ic_req_blk_o = s1_blk;
    if (!s1_ic_only && !s1_build) begin
      ic_req_blk_o.pc = {s1_blk.pc[VaW-1:5], s1_start, 1'b0};
    end
  end

  assign ic_req_valid_o = s1_go && (!uc_starts_pending || refetch_i) && (s1_act == ActIcache);
  assign ic_req_refetch_o = refetch_i;

  // The next window is asked for with a block taken at a 32-bit instruction at the
  // last halfword, and with a first block that runs to the window end. The first
  // block's successor waits for its own P2, so its window would come late.
  assign ic_req_extra_o = (s1_blk.end_slot == LastSlot)
      && (s1_blk.taken ? !s1_blk.taken_rvc : s1_lead);

  // TAG PORT
  logic f0_accept;
  logic f0_read;
  logic s1_reread;
  logic first_read;
  logic refetch_read;  // first block's tags again in its P2 cycle

  assign fetch_ready_o = !kill_i && !halt_q && (!s1_valid_q || s1_leave);
  assign f0_accept = fetch_valid_i && fetch_ready_o;
  assign s1_take = s1_wait_q && f0_accept;
  assign s1_reread = s1_here && !s1_tags_ok && !s1_ic_only && !port_busy_i && !s1_halt;
  assign f0_read = f0_accept && (!port_busy_i || tag_shared_i) && !s1_wait_q && !first_p2_i;
  assign first_read = first_valid_i && !port_busy_i;

  // The first block's tags are read again in every cycle until its P2 finishes, for
  // a refetch in the flush cycle after that P2. A block fetched then reads its own
  // tags later. S1 can then hold only the first block, so a read again of its own
  // tags serves the refetch as well.
  assign refetch_read = first_p2_i && !port_busy_i && !first_read && !s1_reread;

  assign tag_read_o = s1_reread || f0_read || first_read || refetch_read;

  // A fill starts its two port cycles only when it leaves the reads of the first
  // block free, from the flush through its arrival to the end of its P2.
  assign fill_hold_o = first_valid_i || s1_wait_q || first_p2_i;

  always_comb begin
    tag_read_set_o = set_of(fetch_blk_i.pc);
    if (first_read) begin
      tag_read_set_o = set_of(first_pc_i);
    end else if (s1_reread) begin
      tag_read_set_o = s1_set;
    end else if (refetch_read) begin
      tag_read_set_o = first_set_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetch_tags_q <= 1'b0;
    end else begin
      refetch_tags_q <= first_p2_i && !port_busy_i && !first_read;
    end
  end

  // S1 STATE
  logic s1_tags_ok_d;
  logic route_build_d;

  always_comb begin
    route_build_d = s1_build;
    if (s1_to_ic) begin
      route_build_d = 1'b1;
    end
    if (s1_to_s2 && (s1_act == ActSplit)) begin
      route_build_d = 1'b1;
    end
    // A split in build mode still gives the queue a cycle of stream mode, in which
    // it turns to the cache path, before its rest goes to the instruction cache.
    if (s1_to_s2 && s1_build) begin
      route_build_d = 1'b0;
    end
    if (s1_wait_q && !s1_take) begin
      s1_tags_ok_d = (s1_tags_ok_q && !tags_lost_i) || s1_reread;
    end else if (s1_leave || !s1_here) begin
      s1_tags_ok_d = f0_read;
    end else begin
      s1_tags_ok_d = (s1_tags_ok && !tags_lost_i) || s1_reread;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q      <= 1'b0;
      s1_wait_q       <= 1'b0;
      s1_lead_q       <= 1'b0;
      first_set_q     <= '0;
      took_start_q    <= '0;
      s1_blk_q        <= '0;
      s1_translated_q <= 1'b0;
      s1_priv_q       <= PrivM;
      s1_asid_q       <= '0;
      s1_tags_ok_q    <= 1'b0;
      s1_ic_only_q    <= 1'b0;
      route_build_q   <= 1'b0;
      kept_q          <= 1'b0;
      halt_q          <= 1'b0;
      carry_q         <= 1'b0;
      prev_taken_q    <= 1'b0;
      prev_window_q   <= '0;
      ic_out_q        <= 1'b0;
      ic_last_idx_q   <= '0;
      ic_last_end_q   <= '0;
      ic_last_seq_q   <= 1'b0;
      wait_q          <= '0;
      dec_idle_q      <= 1'b1;
    end else if (kill_i && !refetch_now) begin
      s1_valid_q    <= 1'b0;
      s1_wait_q     <= first_valid_i && !redirect_valid_i;
      s1_lead_q     <= 1'b0;
      s1_tags_ok_q  <= first_read;
      s1_ic_only_q  <= 1'b0;
      carry_q       <= 1'b0;
      prev_taken_q  <= 1'b0;
      ic_last_seq_q <= 1'b0;
      wait_q        <= '0;
      kept_q        <= keep_i;
      // The build path still owes the redirected block up to its new end
      if (keep_i) begin
        ic_out_q      <= !keep_done_i;
        ic_last_idx_q <= keep_idx_i;
        ic_last_end_q <= keep_slot_i;
      end else begin
        route_build_q <= 1'b0;
        halt_q        <= 1'b0;
        ic_out_q      <= 1'b0;
      end
      if (first_valid_i) begin
        s1_blk_q.pc     <= first_pc_i;
        first_set_q     <= set_of(first_pc_i);
        s1_translated_q <= (csr_i.satp_mode != SatpBare) && (csr_i.priv != PrivM);
        s1_priv_q       <= csr_i.priv;
        s1_asid_q       <= csr_i.asid;
      end
    end else begin
      route_build_q <= route_build_d;
      s1_tags_ok_q  <= s1_tags_ok_d;
      if (s1_to_ic || s1_to_s2 || refetch_i) begin
        kept_q <= 1'b0;
      end
      dec_idle_q <= dec_idle_i;

      if (s1_wait_q || refetch_i) begin
        if (s1_take || refetch_i) begin
          s1_wait_q    <= 1'b0;
          s1_valid_q   <= !s1_leave;
          s1_lead_q    <= 1'b1;
          s1_blk_q     <= s1_blk;
          took_start_q <= s1_blk.pc[4:0];
          s1_ic_only_q <= 1'b0;
          halt_q       <= 1'b0;
          if (s1_to_s2 && (s1_act == ActSplit)) begin
            s1_ic_only_q <= 1'b1;
            s1_blk_q.pc  <= {s1_blk.pc[VaW-1:5], s1_grp_end[4:1], 1'b0};
          end else if (s1_act == ActIcache) begin
            s1_ic_only_q <= 1'b1;
            s1_blk_q     <= ic_req_blk_o;
          end
        end
      end else if (s1_leave || !s1_valid_q) begin
        s1_valid_q <= f0_accept;
        s1_lead_q <= 1'b0;
        s1_ic_only_q <= 1'b0;
        // The context is taken with the block, so the tag compare starts from
        // flops and not from the CSR inputs.
        if (f0_accept) begin
          s1_blk_q        <= fetch_blk_i;
          took_start_q    <= fetch_blk_i.pc[4:0];
          s1_translated_q <= (csr_i.satp_mode != SatpBare) && (csr_i.priv != PrivM);
          s1_priv_q       <= csr_i.priv;
          s1_asid_q       <= csr_i.asid;
        end
      end else if (s1_to_s2 && (s1_act == ActSplit)) begin
        s1_ic_only_q <= 1'b1;
        s1_blk_q.pc  <= {s1_blk.pc[VaW-1:5], s1_grp_end[4:1], 1'b0};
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
        prev_taken_q  <= s1_blk.taken;
        prev_window_q <= s1_blk.pc[VaW-1:5];
      end else if (s1_to_ic) begin
        carry_q       <= 1'b0;
        prev_taken_q  <= s1_blk.taken;
        prev_window_q <= s1_blk.pc[VaW-1:5];
      end else if (refetch_i) begin
        carry_q      <= 1'b0;
        prev_taken_q <= 1'b0;
      end else if (build_done) begin
        carry_q <= (deliver_i.end_byte > WinEnd);
      end

      // Build-path drain
      if (s1_to_ic) begin
        ic_out_q      <= 1'b1;
        ic_last_idx_q <= s1_blk.ftq_idx;
        ic_last_end_q <= s1_blk.end_slot;
        ic_last_seq_q <= !s1_blk.taken && (s1_blk.end_slot == LastSlot);
      end else if (refetch_i) begin
        ic_out_q      <= 1'b0;
        ic_last_seq_q <= 1'b0;
      end else if (build_done) begin
        ic_out_q <= 1'b0;
      end

      if (s1_to_ic || s1_to_s2 || refetch_i) begin
        wait_q <= '0;
      end else if (route_build_q && (full_hit || (part_hit && kept_q) || (wait_q != '0))
                   && (s1_act == ActStall)) begin
        // A delivery starts the count again, so a hit waits as long as the build path
        // moves. A loop of microcoded instructions can hold several iterations there,
        // and a hit that gave up would leave the loop in build mode.
        if (deliver_i.valid && (wait_q != '0)) begin
          wait_q <= WaitW'(1);
        end else begin
          wait_q <= wait_q + 1'b1;
        end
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
      .kill_i          (kill_all_i),
      .load_i          (s1_to_s2),
      .blk_i           (s1_stream_blk),
      .pos_way_i       (s1_pos_way),
      .off_i           (s1_off),
      .sel_i           (s1_sel),
      .first_i         (s1_first),
      .count_i         (s1_count),
      .check_i         ((s1_blk.taken || s1_len_wrong) && s1_covers),
      .wrong_end_i     (!s1_start_at_end),
      .len_wrong_i     (s1_len_wrong),
      .cover_off_i     (s1_cover_off),
      .cover_end_i     (s1_cover_end),
      .data_rdata_i    (data_rdata_i),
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

  // STORE AND CONTROL OUTPUTS
  assign lookup_set_o     = s1_set;
  assign data_read_o      = s1_to_s2;
  assign data_read_ways_o = s1_match;
  assign ic_send_o        = s1_to_ic;
  assign ic_send_idx_o    = s1_blk.ftq_idx;
  assign ic_send_end_o    = s1_blk.end_slot;
  assign drained_o        = drained;
  assign route_build_o    = route_build_q;
  assign hit_o            = s1_to_s2;
  assign idle_o           = stream_idle;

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
      if (s1_match[w] && (tag_rdata_i[w].len == '0)) begin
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
        if (set_valid_i[w] && set_valid_i[v] && (tag_rdata_i[w].va == tag_rdata_i[v].va)
            && (tag_rdata_i[w].grp_start != tag_rdata_i[v].grp_start)
            && ({1'b0, tag_rdata_i[w].grp_start, 1'b0} < tag_rdata_i[v].grp_end)
            && ({1'b0, tag_rdata_i[v].grp_start, 1'b0} < tag_rdata_i[w].grp_end)) begin
          s1_disjoint = 1'b0;
        end
      end
    end
  end

  a_groups_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_ok |-> s1_disjoint);

  a_first_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_take |-> fetch_blk_i == s1_blk);

  // The first block is never refused, so the FTQ always sends it from P1, and only
  // a read again of its own tags uses the port while S1 waits for it
  a_first_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_wait_q && !kill_i |-> fetch_ready_o && !s1_valid_q);
  a_first_wait_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_wait_q |-> !f0_read && !refetch_read && fill_hold_o);

  // A fast refetch always finds the tags of the P2 cycle, because fills keep off the
  // port from the flush to the end of that P2
  a_refetch_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refetch_now |-> refetch_tags_q);

  a_refetch_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refetch_now && refetch_tags_q |-> s1_set == first_set_q);

  a_refetch_pc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refetch_i |-> first_blk_i.pc == {s1_blk_q.pc[VaW-1:5], took_start_q});

  a_ic_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i || halt_q)
      ic_req_valid_o && !ic_req_ready_i |=> ic_req_valid_o && $stable(
      ic_req_blk_o
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
