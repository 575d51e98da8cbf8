// Proof harness for the micro-op queue at the small configuration.
module cfe_fv_uop_queue
  import cfe_pkg::*;
  import cfe_fv_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input cfe_redirect_t                             redirect_i,
    input cfe_flush_t                                flush_i,
    input logic           [CfeSmallCfg.ftq_entries-1:0] p2_done_i,
    input logic                                      fe_build_i,
    input logic                                      uc_idle_i,
    input logic                                      uc_valid_i,
    input logic           [DeliverW-1:0]             uc_lanes_i,
    input uop_bits_t      [DeliverW-1:0]             uc_bits_i,
    input logic                                      dec_valid_i,
    input logic           [DeliverW-1:0]             dec_lanes_i,
    input uop_bits_t      [DeliverW-1:0]             dec_bits_i,
    input logic                                      seq_valid_i,
    input logic           [SeqLanes-1:0]             seq_lanes_i,
    input uop_bits_t      [SeqLanes-1:0]             seq_bits_i,
    input logic                                      seq_idle_i,
    input logic                                      dec_idle_i,
    input logic                                      commit_pending_i,
    input logic                                      claim_take_i,
    input logic                                      uop_ready_i
);

  cfe_uop_group_t uc_group_i;
  cfe_uop_group_t dec_group_i;
  cfe_seq_group_t seq_group_i;
  logic           stream;
  logic           uc_ready;
  logic           dec_ready;
  logic           seq_ready;
  logic           seq_keep;
  logic           commit_boundary;
  cfe_uop_group_t uop;
  cfe_deliver_t   deliver;
  cfe_deliver_t   claim_offer;
  logic           claim_q;
  logic           dec_clk_en;
  logic           ic_data_en;
  logic [3:0]     uops_out;
  logic [3:0]     insts_out;
  cfe_queue_events_t events;

  cfe_uop_queue #(
      .Cfg(CfeSmallCfg)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .redirect_i      (redirect_i),
      .flush_i         (flush_i),
      .p2_done_i       (p2_done_i),
      .fe_build_i      (fe_build_i),
      .uc_idle_i       (uc_idle_i),
      .stream_o        (stream),
      .uc_valid_i      (uc_valid_i),
      .uc_group_i      (uc_group_i),
      .uc_ready_o      (uc_ready),
      .dec_valid_i     (dec_valid_i),
      .dec_group_i     (dec_group_i),
      .dec_ready_o     (dec_ready),
      .seq_valid_i     (seq_valid_i),
      .seq_group_i     (seq_group_i),
      .seq_ready_o     (seq_ready),
      .seq_keep_o      (seq_keep),
      .claim_offer_o   (claim_offer),
      .claim_i         (claim_q),
      .seq_idle_i      (seq_idle_i),
      .dec_idle_i      (dec_idle_i),
      .commit_pending_i(commit_pending_i),
      .commit_boundary_o(commit_boundary),
      .uop_o           (uop),
      .uop_ready_i     (uop_ready_i),
      .deliver_o       (deliver),
      .dec_clk_en_o    (dec_clk_en),
      .ic_data_en_o    (ic_data_en),
      .uops_out_o      (uops_out),
      .insts_out_o     (insts_out),
      .events_o        (events)
  );

  // MICRO-OP CONTENTS
  // Only the fields that steer the queue and a four-bit tag are left free, which keeps
  // the data path small enough for the solver.
  always_comb begin
    uc_group_i.valid  = uc_lanes_i;
    dec_group_i.valid = dec_lanes_i;
    seq_group_i.valid = seq_lanes_i;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      uc_group_i.uop[k]  = uop_of(uc_bits_i[k]);
      dec_group_i.uop[k] = uop_of(dec_bits_i[k]);
    end
    for (int unsigned k = 0; k < SeqLanes; k++) begin
      seq_group_i.uop[k] = uop_of(seq_bits_i[k]);
    end
  end

  // ENVIRONMENT
  // Groups are valid prefixes, and a placeholder only ever ends its group.
  function automatic logic is_prefix(logic [DeliverW-1:0] valid);
    return ((({1'b0, valid} + 1'b1) & {1'b0, valid}) == '0);
  endfunction

  function automatic logic placeholder_last(cfe_uop_group_t group);
    logic ok;
    ok = 1'b1;
    for (int unsigned k = 0; k + 1 < DeliverW; k++) begin
      if (group.valid[k + 1] && (group.uop[k].unit == UnitUcode)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (is_prefix(uc_group_i.valid));
    assume (is_prefix(dec_group_i.valid));
    assume (is_prefix(DeliverW'(seq_group_i.valid)));
    assume (placeholder_last(uc_group_i));
    assume (placeholder_last(dec_group_i));
  end

  // CLAIM
  // The FTQ takes an offer outside flushes and drops the claim on the next
  // delivery or a back-end redirect. A patch restart drops it before its flush,
  // and the sequencer holds the claimed routine until its last group leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= 1'b0;
    end else if (redirect_i.valid || deliver.valid) begin
      claim_q <= 1'b0;
    end else if (claim_take_i && claim_offer.valid && !flush_i.valid) begin
      claim_q <= 1'b1;
    end
  end

  always_comb begin
    if (claim_q) begin
      assume (!(flush_i.valid && (flush_i.src inside {FlushBackend, FlushPatch})));
      assume (!seq_idle_i);
    end
  end

  // A valid holds with its group until it is taken or flushed. The sequencer
  // keeps its group across a fetch-side flush while the queue shows its routine.
  logic                          uc_hold_q;
  logic                          dec_hold_q;
  logic                          seq_hold_q;
  logic      [DeliverW-1:0]      uc_lanes_q;
  uop_bits_t [DeliverW-1:0]      uc_bits_q;
  logic      [DeliverW-1:0]      dec_lanes_q;
  uop_bits_t [DeliverW-1:0]      dec_bits_q;
  logic      [SeqLanes-1:0]      seq_lanes_q;
  uop_bits_t [SeqLanes-1:0]      seq_bits_q;
  logic                          drop;
  logic                          seq_drop;

  assign drop = flush_i.valid || redirect_i.valid;
  assign seq_drop = (flush_i.valid && !seq_keep) || redirect_i.valid;

  always_ff @(posedge clk_i) begin
    uc_hold_q   <= rst_ni && uc_valid_i && !uc_ready && !drop;
    dec_hold_q  <= rst_ni && dec_valid_i && !dec_ready && !drop;
    seq_hold_q  <= rst_ni && seq_valid_i && !seq_ready && !seq_drop;
    uc_lanes_q  <= uc_lanes_i;
    uc_bits_q   <= uc_bits_i;
    dec_lanes_q <= dec_lanes_i;
    dec_bits_q  <= dec_bits_i;
    seq_lanes_q <= seq_lanes_i;
    seq_bits_q  <= seq_bits_i;
  end

  always_comb begin
    if (rst_ni && !drop) begin
      if (uc_hold_q) begin
        assume (uc_valid_i && (uc_lanes_i == uc_lanes_q) && (uc_bits_i == uc_bits_q));
      end
      if (dec_hold_q) begin
        assume (dec_valid_i && (dec_lanes_i == dec_lanes_q) && (dec_bits_i == dec_bits_q));
      end
    end
    if (rst_ni && !seq_drop) begin
      if (seq_hold_q) begin
        assume (seq_valid_i && (seq_lanes_i == seq_lanes_q) && (seq_bits_i == seq_bits_q));
      end
    end
  end

  // REACHABILITY
  c_rollback :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.rollback && uop_ready_i);

  c_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.release_now);

  c_fresh_show :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.show_now && u_dut.fresh_q && !u_dut.written_over);

  c_fresh_kept_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.released_q && !u_dut.written_over && flush_i.valid && (flush_i.src != FlushBackend));

  c_kept_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.released_q && flush_i.valid && (flush_i.src != FlushBackend));

  c_part :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.do_write && !uc_ready && !dec_ready && !seq_ready);

  c_claim_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.claim_keep && seq_ready && (u_dut.state_q.wr_ptr != u_dut.state_q.vis_ptr));

  c_claim_ends_in_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.claim_keep && deliver.valid);

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.used == 5'(CfeSmallCfg.uop_queue_entries));

endmodule
