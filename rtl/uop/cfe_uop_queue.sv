// Micro-op queue to rename, with source ordering, delivery mode and power enables.
module cfe_uop_queue
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  cfe_redirect_t                           redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cfe_flush_t                              flush_i,
    input  logic              [Cfg.ftq_entries-1:0] p2_done_i,
    input  logic                                    fe_build_i,
    input  logic                                    uc_idle_i,
    output logic                                    stream_o,
    input  logic                                    uc_valid_i,
    input  cfe_uop_group_t                          uc_group_i,
    output logic                                    uc_ready_o,
    input  logic                                    dec_valid_i,
    input  cfe_uop_group_t                          dec_group_i,
    output logic                                    dec_ready_o,
    input  logic                                    seq_valid_i,
    input  cfe_seq_group_t                          seq_group_i,
    output logic                                    seq_ready_o,
    input  logic                                    seq_idle_i,
    input  logic                                    dec_idle_i,
    input  logic                                    commit_pending_i,
    output logic                                    commit_boundary_o,
    output cfe_uop_group_t                          uop_o,
    input  logic                                    uop_ready_i,
    output cfe_deliver_t                            deliver_o,
    output logic                                    dec_clk_en_o,
    output logic                                    ic_data_en_o,
    output logic              [                3:0] uops_out_o,
    output logic              [                3:0] insts_out_o,
    output cfe_queue_events_t                       events_o
);

  // SIZES
  localparam int unsigned Entries = Cfg.uop_queue_entries;
  localparam int unsigned Banks = DeliverW;
  localparam int unsigned Rows = Entries / Banks;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned PtrW = IdxW + 1;  // wrap bit on top
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned LaneW = $clog2(DeliverW + 1);
  localparam int unsigned FtqN = Cfg.ftq_entries;

  typedef logic [PtrW-1:0] ptr_t;

  // DELIVERY MODE
  typedef enum logic {
    ModeStream = 1'b0,
    ModeBuild  = 1'b1
  } mode_e;

  mode_e mode_q;

  // POINTERS AND STATE
  ptr_t wr_ptr_q;  // next entry to write
  ptr_t rd_ptr_q;  // oldest entry
  ptr_t vis_ptr_q;  // entries below this one are visible to rename
  ptr_t used;
  ptr_t free_entries;
  ptr_t visible;

  logic seq_mode_q;  // taking sequencer groups for a placeholder or trap entry
  logic trap_mode_q;  // the routine comes from an exception redirect, no FTQ block
  logic routine_open_q;  // first micro-op of the routine written, last not yet
  logic released_q;  // open routine made visible early because the queue filled
  logic stop_q;  // serializing or fault micro-op written
  logic boundary_hold_q;  // commit boundary raised, waiting for the swap
  logic hold_q;  // output group shown and not taken
  logic [LaneW-1:0] hold_count_q;

  assign used = wr_ptr_q - rd_ptr_q;
  assign free_entries = ptr_t'(Entries) - used;
  assign visible = vis_ptr_q - rd_ptr_q;
  assign stream_o = (mode_q == ModeStream);

  // SOURCE GROUPS
  function automatic logic p2_ok(logic [FtqIdxW-1:0] idx, logic [FtqN-1:0] done);
    logic ok;
    ok = 1'b0;
    for (int unsigned e = 0; e < FtqN; e++) begin
      if (idx == FtqIdxW'(e)) begin
        ok = done[e];
      end
    end
    return ok;
  endfunction

  logic [DeliverW-1:0] uc_write_mask;
  logic [DeliverW-1:0] dec_write_mask;
  logic [DeliverW-1:0] seq_write_mask;
  logic                uc_has_ph;
  logic                dec_has_ph;
  logic                uc_p2;
  logic                dec_p2;
  logic                seq_p2;
  logic [   LaneW-1:0] uc_count;
  logic [   LaneW-1:0] dec_count;
  logic [   LaneW-1:0] seq_count;
  logic                seq_has_last;

  always_comb begin
    uc_has_ph    = 1'b0;
    dec_has_ph   = 1'b0;
    uc_p2        = 1'b1;
    dec_p2       = 1'b1;
    seq_p2       = 1'b1;
    uc_count     = '0;
    dec_count    = '0;
    seq_count    = '0;
    seq_has_last = 1'b0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      uc_write_mask[k]  = uc_group_i.valid[k] && (uc_group_i.uop[k].unit != UnitUcode);
      dec_write_mask[k] = dec_group_i.valid[k] && (dec_group_i.uop[k].unit != UnitUcode);
      if (uc_group_i.valid[k] && (uc_group_i.uop[k].unit == UnitUcode)) begin
        uc_has_ph = 1'b1;
      end
      if (dec_group_i.valid[k] && (dec_group_i.uop[k].unit == UnitUcode)) begin
        dec_has_ph = 1'b1;
      end
      if (uc_group_i.valid[k] && !p2_ok(uc_group_i.uop[k].ftq_idx, p2_done_i)) begin
        uc_p2 = 1'b0;
      end
      if (dec_group_i.valid[k] && !p2_ok(dec_group_i.uop[k].ftq_idx, p2_done_i)) begin
        dec_p2 = 1'b0;
      end
      uc_count  = uc_count + LaneW'(uc_write_mask[k]);
      dec_count = dec_count + LaneW'(dec_write_mask[k]);
    end
    for (int unsigned k = 0; k < DeliverW; k++) begin
      seq_write_mask[k] = (k < SeqLanes) ? seq_group_i.valid[k] : 1'b0;
    end
    for (int unsigned k = 0; k < SeqLanes; k++) begin
      if (seq_group_i.valid[k]) begin
        if (!p2_ok(seq_group_i.uop[k].ftq_idx, p2_done_i)) begin
          seq_p2 = 1'b0;
        end
        if (seq_group_i.uop[k].last) begin
          seq_has_last = 1'b1;
        end
      end
      seq_count = seq_count + LaneW'(seq_group_i.valid[k]);
    end
  end

  // WRITE SELECT
  logic can_write;
  logic boundary_now;
  logic take_uc;
  logic take_dec;
  logic take_seq;
  logic do_write;
  logic [DeliverW-1:0] wr_mask;
  cfe_uop_t [DeliverW-1:0] wr_uop;
  logic [LaneW-1:0] wr_count;

  assign boundary_now = commit_pending_i && seq_idle_i && !routine_open_q && !boundary_hold_q
      && !redirect_i.valid;

  assign can_write = !flush_i.valid && !redirect_i.valid && !stop_q && !boundary_hold_q
      && !boundary_now;

  assign take_seq = can_write && seq_mode_q && seq_valid_i && (trap_mode_q || seq_p2)
      && (free_entries >= ptr_t'(seq_count));
  assign take_uc = can_write && !seq_mode_q && (mode_q == ModeStream) && uc_valid_i && uc_p2
      && (free_entries >= ptr_t'(uc_count));
  assign take_dec = can_write && !seq_mode_q && (mode_q == ModeBuild) && dec_valid_i && dec_p2
      && (free_entries >= ptr_t'(dec_count));

  assign uc_ready_o = take_uc;
  assign dec_ready_o = take_dec;
  assign seq_ready_o = take_seq;
  assign commit_boundary_o = boundary_now;

  always_comb begin
    wr_mask  = '0;
    wr_uop   = uc_group_i.uop;
    wr_count = '0;
    if (take_seq) begin
      wr_mask  = seq_write_mask;
      wr_count = seq_count;
      for (int unsigned k = 0; k < DeliverW; k++) begin
        wr_uop[k] = (k < SeqLanes) ? seq_group_i.uop[k] : seq_group_i.uop[0];
      end
    end else if (take_dec) begin
      wr_mask  = dec_write_mask;
      wr_count = dec_count;
      wr_uop   = dec_group_i.uop;
    end else if (take_uc) begin
      wr_mask  = uc_write_mask;
      wr_count = uc_count;
    end
  end

  assign do_write = take_seq || take_dec || take_uc;

  // STOP CONDITIONS
  logic wr_stops;
  always_comb begin
    wr_stops = 1'b0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      if (wr_mask[k] && (wr_uop[k].serialize || (wr_uop[k].fault != FaultNone))) begin
        wr_stops = 1'b1;
      end
    end
  end

  // DELIVERY POINT
  always_comb begin
    deliver_o = '0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      if (wr_mask[k] && wr_uop[k].last && !(take_seq && trap_mode_q)) begin
        deliver_o.valid    = 1'b1;
        deliver_o.ftq_idx  = wr_uop[k].ftq_idx;
        deliver_o.end_byte = {1'b0, wr_uop[k].slot, 1'b0} + (wr_uop[k].rvc ? 6'd2 : 6'd4);
      end
    end
  end

  // ENTRY STORAGE
  // Eight banks by index, so the eight lanes of a write or a read always meet
  // eight different banks.
  cfe_uop_t                          mem_q      [Banks][Rows];
  logic     [   Banks-1:0]           bank_we;
  logic     [   Banks-1:0][RowW-1:0] bank_row;
  cfe_uop_t [   Banks-1:0]           bank_wdata;
  cfe_uop_t [DeliverW-1:0]           rd_uop;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic [BankW-1:0] lane;
      logic [ IdxW-1:0] entry;
      lane          = BankW'(b) - wr_ptr_q[BankW-1:0];
      entry         = wr_ptr_q[IdxW-1:0] + IdxW'(lane);
      bank_we[b]    = do_write && wr_mask[lane];
      bank_row[b]   = row_of(entry);
      bank_wdata[b] = wr_uop[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Banks; b++) begin
      if (bank_we[b]) begin
        mem_q[b][bank_row[b]] <= bank_wdata[b];
      end
    end
  end

  function automatic logic [RowW-1:0] row_of(logic [IdxW-1:0] entry);
    return (Rows > 1) ? RowW'(entry >> BankW) : '0;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < DeliverW; k++) begin
      logic [IdxW-1:0] entry;
      entry     = rd_ptr_q[IdxW-1:0] + IdxW'(k);
      rd_uop[k] = mem_q[entry[BankW-1:0]][row_of(entry)];
    end
  end

  // OUTPUT GROUP
  logic [LaneW-1:0] show_count;
  logic [LaneW-1:0] take_count;
  logic             out_take;

  assign show_count = hold_q ? hold_count_q
      : ((visible >= ptr_t'(DeliverW)) ? LaneW'(DeliverW) : LaneW'(visible));

  // Lanes past the valid prefix are driven to zero so a held group is stable as a whole.
  always_comb begin
    for (int unsigned k = 0; k < DeliverW; k++) begin
      uop_o.valid[k] = (LaneW'(k) < show_count) && !redirect_i.valid;
      uop_o.uop[k]   = uop_o.valid[k] ? rd_uop[k] : '0;
    end
  end

  assign out_take   = uop_ready_i && (uop_o.valid != '0);
  assign take_count = out_take ? show_count : '0;

  always_comb begin
    uops_out_o  = 4'(take_count);
    insts_out_o = '0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      if (out_take && uop_o.valid[k] && uop_o.uop[k].last) begin
        insts_out_o = insts_out_o + 4'd1;
      end
    end
  end

  // POINTER UPDATE
  ptr_t wr_ptr_d;
  ptr_t vis_ptr_d;
  logic rollback;
  logic open_next;
  logic release_now;
  logic released_d;

  // A fetch-side flush drops a routine that is partly written and still hidden, so
  // the refetched instruction starts its routine again without duplicates.
  assign rollback = flush_i.valid && (flush_i.src != FlushBackend) && routine_open_q && !released_q;
  assign open_next = (routine_open_q || take_seq) && !(take_seq && seq_has_last);

  // A routine too long to hide in the queue is shown early to avoid a deadlock.
  // Such a routine is no longer rolled back by a fetch-side flush.
  assign release_now = open_next && ((wr_ptr_d - vis_ptr_q) > ptr_t'(Entries - SeqLanes));
  assign released_d = open_next && (released_q || release_now);

  always_comb begin
    wr_ptr_d  = wr_ptr_q + (do_write ? ptr_t'(wr_count) : '0);
    vis_ptr_d = vis_ptr_q;
    if (rollback) begin
      wr_ptr_d = vis_ptr_q;
    end else if (!open_next || released_d) begin
      vis_ptr_d = wr_ptr_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      vis_ptr_q    <= '0;
      hold_q       <= 1'b0;
      hold_count_q <= '0;
    end else if (redirect_i.valid) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      vis_ptr_q    <= '0;
      hold_q       <= 1'b0;
      hold_count_q <= '0;
    end else begin
      wr_ptr_q     <= wr_ptr_d;
      vis_ptr_q    <= vis_ptr_d;
      rd_ptr_q     <= rd_ptr_q + ptr_t'(take_count);
      hold_q       <= (uop_o.valid != '0) && !uop_ready_i;
      hold_count_q <= show_count;
    end
  end

  // ROUTINE AND STOP STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_mode_q      <= 1'b0;
      trap_mode_q     <= 1'b0;
      routine_open_q  <= 1'b0;
      released_q      <= 1'b0;
      stop_q          <= 1'b0;
      boundary_hold_q <= 1'b0;
    end else if (redirect_i.valid) begin
      seq_mode_q      <= (redirect_i.kind == RedirException);
      trap_mode_q     <= (redirect_i.kind == RedirException);
      routine_open_q  <= 1'b0;
      released_q      <= 1'b0;
      stop_q          <= 1'b0;
      boundary_hold_q <= 1'b0;
    end else if (flush_i.valid && (flush_i.src != FlushBackend)) begin
      seq_mode_q     <= 1'b0;
      trap_mode_q    <= 1'b0;
      routine_open_q <= 1'b0;
      released_q     <= 1'b0;
      if (flush_i.src == FlushPatch) begin
        boundary_hold_q <= 1'b0;
      end else if (boundary_now) begin
        boundary_hold_q <= 1'b1;
      end
    end else begin
      if (boundary_now) begin
        boundary_hold_q <= 1'b1;
      end
      if (wr_stops && do_write) begin
        stop_q <= 1'b1;
      end
      if ((take_uc && uc_has_ph) || (take_dec && dec_has_ph)) begin
        seq_mode_q <= 1'b1;
      end
      if (take_seq && seq_has_last) begin
        seq_mode_q  <= 1'b0;
        trap_mode_q <= 1'b0;
      end
      routine_open_q <= open_next;
      released_q     <= released_d;
    end
  end

  // MODE AND POWER ENABLES
  // The queue moves to build only once the micro-op cache path has drained, because
  // its micro-ops are older than anything decode produces for the missing block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModeStream;
    end else if (mode_q == ModeStream) begin
      if (fe_build_i && uc_idle_i && !uc_valid_i) begin
        mode_q <= ModeBuild;
      end
    end else if (!fe_build_i) begin
      mode_q <= ModeStream;
    end
  end

  logic streaming;
  assign streaming = (mode_q == ModeStream) && !fe_build_i;

  assign ic_data_en_o = !streaming;
  assign dec_clk_en_o = !(streaming && dec_idle_i) || flush_i.valid || redirect_i.valid;

  // EVENTS
  always_comb begin
    events_o.from_uc     = take_uc ? 4'(wr_count) : '0;
    events_o.from_decode = take_dec ? 4'(wr_count) : '0;
    events_o.from_seq    = take_seq ? 4'(wr_count) : '0;
    events_o.stream_mode = streaming;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((Entries % Banks) == 0 && (Entries & (Entries - 1)) == 0)
    else $error("queue depth must be a power of two and a multiple of %0d", Banks);
  end

  logic [DeliverW:0] out_valid_ext;
  assign out_valid_ext = {1'b0, uop_o.valid};

  a_valid_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((out_valid_ext + 1'b1) & out_valid_ext) == '0);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (uop_o.valid != '0) && !uop_ready_i && !redirect_i.valid ##1 !redirect_i.valid
      |-> $stable(
      uop_o
  ));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= ptr_t'(Entries));

  a_visible_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) visible <= used);

  a_p2_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (take_uc || take_dec || (take_seq && !trap_mode_q)) |-> (take_seq ? seq_p2
      : (take_uc ? uc_p2 : dec_p2)));

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({take_uc, take_dec, take_seq}));

  a_no_write_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flush_i.valid || redirect_i.valid) |-> !do_write);

  a_boundary_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_boundary_o |=> !commit_boundary_o);
`endif

endmodule
