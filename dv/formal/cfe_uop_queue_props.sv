// Micro-op queue ordering check, shared by the proof and the top-level testbench.
module cfe_uop_queue_props
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input logic           clk_i,
    input logic           rst_ni,
    input cfe_redirect_t  redirect_i,
    input cfe_flush_t     flush_i,
    input logic           uc_valid_i,
    input cfe_uop_group_t uc_group_i,
    input logic           uc_ready_o,
    input logic           dec_valid_i,
    input cfe_uop_group_t dec_group_i,
    input logic           dec_ready_o,
    input logic           seq_valid_i,
    input cfe_seq_group_t seq_group_i,
    input logic           seq_ready_o,
    input cfe_uop_group_t uop_o,
    input logic           uop_ready_i,
    input logic           seq_idle_i,
    input logic           commit_pending_i,
    input logic           commit_boundary_o,
    input logic           claim_i,        // the FTQ holds a claim on the routine
    input logic           released_q,     // open routine already shown to rename
    input logic           do_write,       // the selected source writes this cycle
    input logic           sel_seq,        // the sequencer is the selected source
    input logic           sel_dec         // the decoders are the selected source
);

  localparam int unsigned SeqW = 8;
  localparam int unsigned LaneW = $clog2(DeliverW + 1);

  typedef logic [SeqW-1:0] seq_t;

  // WRITTEN MICRO-OPS
  // Micro-ops are numbered in write order from the last redirect, modulo 256, which is
  // far more than the queue holds. A rollback takes the count back to the first
  // hidden micro-op. Which lanes a write takes follows from the lanes of the offered
  // group already written and the free entries of this model, not from the queue.
  // A group ends at its first serializing or fault micro-op.
  localparam int unsigned Entries = Cfg.uop_queue_entries;

  function automatic logic stops(cfe_uop_t uop);
    return uop.serialize || (uop.fault != FaultNone);
  endfunction

  logic                             take_uc;
  logic                             take_dec;
  logic                             take_seq;
  logic                             seq_has_last;
  logic                             src_stopped;
  logic                             fetch_flush;
  logic                             rollback;
  logic                    [DeliverW-1:0] wr_lanes;
  cfe_uop_t                [DeliverW-1:0] wr_uop;
  logic                    [   LaneW-1:0] wr_count;
  logic                    [DeliverW-1:0] src_lanes;
  logic                    [   LaneW-1:0] src_count;
  logic                    [   LaneW-1:0] part_q;  // lanes of the offered group written
  logic                    [    SeqW-1:0] free_entries;
  logic                    [    SeqW-1:0] lane_end;  // first lane past the room
  logic                                   any_take;
  seq_t                                   wr_seq_q;
  seq_t                                   rd_seq_q;

  assign take_uc = uc_valid_i && uc_ready_o;
  assign take_dec = dec_valid_i && dec_ready_o;
  assign take_seq = seq_valid_i && seq_ready_o;
  assign fetch_flush = flush_i.valid && (flush_i.src != FlushBackend);

  // A pre-decode or override flush under a claim keeps the routine as written
  logic claim_keep;

  assign claim_keep = claim_i && flush_i.valid
      && (flush_i.src == FlushPredecode || flush_i.src == FlushOverride);

  assign any_take = take_uc || take_dec || take_seq;
  assign free_entries = seq_t'(Entries) - seq_t'(wr_seq_q - rd_seq_q);
  assign lane_end = seq_t'(part_q) + free_entries;

  always_comb begin
    src_lanes    = '0;
    wr_uop       = uc_group_i.uop;
    seq_has_last = 1'b0;
    if (sel_seq) begin
      for (int unsigned k = 0; k < SeqLanes; k++) begin
        src_lanes[k] = seq_group_i.valid[k];
        wr_uop[k]    = seq_group_i.uop[k];
      end
    end else if (sel_dec) begin
      wr_uop = dec_group_i.uop;
      for (int unsigned k = 0; k < DeliverW; k++) begin
        src_lanes[k] = dec_group_i.valid[k] && (dec_group_i.uop[k].unit != UnitUcode);
      end
    end else begin
      for (int unsigned k = 0; k < DeliverW; k++) begin
        src_lanes[k] = uc_group_i.valid[k] && (uc_group_i.uop[k].unit != UnitUcode);
      end
    end
    src_stopped = 1'b0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      if (src_stopped) begin
        src_lanes[k] = 1'b0;
      end else if (src_lanes[k] && stops(wr_uop[k])) begin
        src_stopped = 1'b1;
      end
      if (sel_seq && src_lanes[k] && wr_uop[k].last) begin
        seq_has_last = 1'b1;
      end
    end
    for (int unsigned k = 0; k < DeliverW; k++) begin
      wr_lanes[k] = do_write && src_lanes[k] && (LaneW'(k) >= part_q) && (seq_t'(k) < lane_end);
    end
    wr_count  = '0;
    src_count = '0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      wr_count  = wr_count + LaneW'(wr_lanes[k]);
      src_count = src_count + LaneW'(src_lanes[k]);
    end
  end

  // Lanes already written of the group on offer. The sources drop their groups on
  // every flush that reaches the queue, except the sequencer while its routine is
  // shown or claimed.
  logic routine_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '0;
    end else if (redirect_i.valid || (flush_i.valid && !(routine_open_q && released_q) && !claim_keep)
        || any_take) begin
      part_q <= '0;
    end else if (do_write) begin
      part_q <= part_q + wr_count;
    end
  end

  // ROUTINE TRACKING
  // Micro-ops are visible up to the end of the last whole instruction written, so
  // a routine stays hidden until its last micro-op, and so does the first half of
  // a cracked pair that a write split. A routine shown early is visible as written,
  // and only a back-end redirect ends it before its last micro-op.
  seq_t inst_end_q;  // number after the last micro-op with last
  seq_t visible_end;
  logic wr_has_last;
  seq_t wr_last_end;

  always_comb begin
    wr_has_last = 1'b0;
    wr_last_end = inst_end_q;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      if (wr_lanes[k] && wr_uop[k].last) begin
        wr_has_last = 1'b1;
        wr_last_end = wr_seq_q + seq_t'(k + 1) - seq_t'(part_q);
      end
    end
  end

  assign visible_end = (routine_open_q && released_q) ? wr_seq_q : inst_end_q;
  assign rollback = fetch_flush && !claim_keep && (visible_end != wr_seq_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routine_open_q <= 1'b0;
      wr_seq_q       <= '0;
      rd_seq_q       <= '0;
      inst_end_q     <= '0;
    end else if (redirect_i.valid) begin
      routine_open_q <= 1'b0;
      wr_seq_q       <= '0;
      rd_seq_q       <= '0;
      inst_end_q     <= '0;
    end else begin
      if (rollback) begin
        wr_seq_q <= visible_end;
      end else begin
        wr_seq_q <= wr_seq_q + seq_t'(wr_count);
      end
      if (rollback) begin
        inst_end_q <= visible_end;
      end else if (wr_has_last) begin
        inst_end_q <= wr_last_end;
      end else if (routine_open_q && released_q) begin
        inst_end_q <= wr_seq_q + seq_t'(wr_count);
      end
      if (fetch_flush && !released_q && !claim_keep) begin
        routine_open_q <= 1'b0;
      end else if (do_write && sel_seq) begin
        routine_open_q <= !(take_seq && seq_has_last);
      end
      if (uop_ready_i) begin
        rd_seq_q <= rd_seq_q + seq_t'($countones(uop_o.valid));
      end
    end
  end

  // STOP
  // Nothing is delivered past the first serializing or fault micro-op written since
  // the last redirect.
  logic stop_valid_q;
  seq_t stop_end_q;  // number after that micro-op
  logic wr_stop;
  seq_t wr_stop_end;

  always_comb begin
    wr_stop     = 1'b0;
    wr_stop_end = stop_end_q;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      if (wr_lanes[k] && stops(wr_uop[k])) begin
        wr_stop     = 1'b1;
        wr_stop_end = wr_seq_q + seq_t'(k + 1) - seq_t'(part_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_valid_q <= 1'b0;
      stop_end_q   <= '0;
    end else if (redirect_i.valid) begin
      stop_valid_q <= 1'b0;
    end else if (wr_stop && !stop_valid_q) begin
      stop_valid_q <= 1'b1;
      stop_end_q   <= wr_stop_end;
    end
  end

  // WATCHED MICRO-OP
  // One micro-op number is watched per run of the queue. The proof script turns the
  // undriven number into a constant of any value. Simulation takes a new number after
  // every reset and redirect from a local LFSR, because $urandom would shift the
  // testbench's own random sequence and with it every measured cycle count.
  logic     watch_valid_q;
  cfe_uop_t watch_uop_q;
  seq_t     watch_seq_q;

`ifndef FORMAL
  logic [7:0] pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= 8'h5a;
    end else begin
      pick_q <= {pick_q[6:0], pick_q[7] ^ pick_q[5] ^ pick_q[4] ^ pick_q[3]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || redirect_i.valid) begin
      watch_seq_q <= seq_t'(pick_q[4:0]);
    end
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
      watch_uop_q   <= '0;
    end else if (redirect_i.valid) begin
      watch_valid_q <= 1'b0;
    end else if (rollback && (seq_t'(watch_seq_q - visible_end) < seq_t'(wr_seq_q - visible_end))) begin
      watch_valid_q <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < DeliverW; k++) begin
        if (wr_lanes[k] && (wr_seq_q + seq_t'(k) - seq_t'(part_q) == watch_seq_q)) begin
          watch_valid_q <= 1'b1;
          watch_uop_q   <= wr_uop[k];
        end
      end
    end
  end

  // The proof compares one tag bit, which is enough with a free watched number because
  // the solver can give the watched micro-op the only set bit. The stored micro-op then
  // falls out of the model except for that bit.
  function automatic logic same_uop(cfe_uop_t seen, cfe_uop_t written);
`ifdef FORMAL
    return seen.imm[0] == written.imm[0];
`else
    return seen == written;
`endif
  endfunction

  // DELIVERED MICRO-OPS
  logic [DeliverW-1:0] lane_hidden;  // delivered before it was written or while hidden
  logic [DeliverW-1:0] lane_wrong;  // watched number delivered with other contents
  logic [DeliverW-1:0] lane_past_stop;  // delivered behind a serializing or fault micro-op
  logic                early_take;  // a group taken before the rest of it fits
  logic                short_write;  // a part write that leaves room or runs past it

  always_comb begin
    lane_hidden    = '0;
    lane_wrong     = '0;
    lane_past_stop = '0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      if (uop_o.valid[k] && uop_ready_i) begin
        lane_hidden[k] = seq_t'(k) >= seq_t'(visible_end - rd_seq_q);
        lane_past_stop[k] = stop_valid_q && (seq_t'(k) >= seq_t'(stop_end_q - rd_seq_q));
        lane_wrong[k] = watch_valid_q && (rd_seq_q + seq_t'(k) == watch_seq_q)
            && !same_uop(uop_o.uop[k], watch_uop_q);
      end
    end
    early_take = any_take && !(take_uc && sel_seq) && !(take_dec && sel_seq)
        && (seq_t'(src_count - part_q) > free_entries);
    short_write = do_write && !any_take && ((seq_t'(src_count - part_q) <= free_entries)
        || (free_entries == '0));
  end

  // A micro-op that was visible and not taken in the last cycle must be on the output
  logic [LaneW-1:0] taken_count;
  logic             waiting_q;

  assign taken_count = uop_ready_i ? LaneW'($countones(uop_o.valid)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= !redirect_i.valid && (seq_t'(visible_end - rd_seq_q) > seq_t'(taken_count));
    end
  end

  // ASSERTIONS
  a_uq_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_wrong == '0);

  a_uq_only_visible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_hidden == '0);

  a_uq_nothing_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_past_stop == '0);

  a_uq_take_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !early_take);

  a_uq_part_fills :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !short_write);

  a_uq_boundary_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !commit_boundary_o || (seq_idle_i && commit_pending_i && !redirect_i.valid));

  a_uq_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !waiting_q || redirect_i.valid || (rd_seq_q == visible_end) || uop_o.valid[0]);

endmodule

`ifndef CFE_GATE
bind cfe_uop_queue cfe_uop_queue_props #(
    .Cfg(Cfg)
) u_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .redirect_i (redirect_i),
    .flush_i    (flush_i),
    .uc_valid_i (uc_valid_i),
    .uc_group_i (uc_group_i),
    .uc_ready_o (uc_ready_o),
    .dec_valid_i(dec_valid_i),
    .dec_group_i(dec_group_i),
    .dec_ready_o(dec_ready_o),
    .seq_valid_i(seq_valid_i),
    .seq_group_i(seq_group_i),
    .seq_ready_o(seq_ready_o),
    .uop_o      (uop_o),
    .uop_ready_i(uop_ready_i),
    .seq_idle_i (seq_idle_i),
    .commit_pending_i(commit_pending_i),
    .commit_boundary_o(commit_boundary_o),
    .claim_i    (claim_i),
    .released_q (released_q),
    .do_write   (do_write),
    .sel_seq    (sel_seq),
    .sel_dec    (sel_dec)
);
`endif
