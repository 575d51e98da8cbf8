// Compaction buffer that joins streamed windows into groups of whole instructions.
module cfe_uc_compact
  import cfe_pkg::*;
#(
    parameter int unsigned Slots     = 24,  // micro-ops in one streamed packet
    parameter int unsigned LineSlots = 8    // packet slots in one line, a power of two
) (
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,
    input logic pk_valid_i,
    input cfe_uop_store_t [Slots-1:0] pk_uop_i,
    // verilator lint_off UNUSEDSIGNAL
    input cfe_fetch_block_t pk_blk_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [$clog2(Slots)-1:0] pk_first_i,
    input logic [$clog2(Slots+1)-1:0] pk_count_i,
    input logic [$clog2(Slots+1)-1:0] pk_avail_i,  // leading packet slots that may leave now
    output logic pk_ready_o,
    output logic [$clog2(Slots+1)-1:0] pk_base_o,  // next packet slot, pk_uop_i starts at its line
    output logic out_valid_o,
    output cfe_uop_group_t out_group_o,
    input logic out_ready_i,
    output logic idle_o
);

  localparam int unsigned CntW = $clog2(Slots + 1);
  localparam int unsigned ShiftW = $clog2(LineSlots);
  localparam int unsigned CarryN = DeliverW - 1;
  localparam int unsigned ViewN = DeliverW + CarryN;  // packet slots a cycle can reach
  localparam int unsigned LaneW = $clog2(DeliverW + 1);
  localparam int unsigned LaneIdxW = $clog2(DeliverW);

  // STATE
  // The carry only takes the rest of one packet, so one block serves it.
  cfe_uop_store_t   [CarryN-1:0] carry_q;
  // verilator lint_off UNUSEDSIGNAL
  cfe_fetch_block_t              carry_blk_q;
  // verilator lint_on UNUSEDSIGNAL
  logic             [ LaneW-1:0] carry_count_q;
  logic             [  CntW-1:0] pk_done_q;  // packet micro-ops already handed on
  logic                          out_valid_q;
  cfe_uop_group_t                out_q;

  // PACKET VIEW
  // The packet arrives moved down by whole lines, so it is shifted here by the
  // offset of the next slot within its line, which comes from flops. Every lane
  // and carry entry then picks from the first ViewN slots of the result.
  logic             [  CntW-1:0] pk_base;
  cfe_uop_store_t   [ ViewN-1:0] pk_view;

  assign pk_base   = CntW'(pk_first_i) + pk_done_q;
  assign pk_base_o = pk_base;

  cfe_uc_shift #(
      .InN   (Slots),
      .OutN  (ViewN),
      .ShiftW(ShiftW)
  ) u_view (
      .uop_i  (pk_uop_i),
      .shift_i(pk_base[ShiftW-1:0]),
      .uop_o  (pk_view)
  );

  // CANDIDATE LANES
  logic                          advance;
  logic           [    CntW-1:0] pk_left;
  logic           [    CntW-1:0] pk_ready_left;
  cfe_uop_store_t [DeliverW-1:0] cand_uop;
  logic           [DeliverW-1:0] cand_valid;
  logic           [DeliverW-1:0] cand_carry;  // lane comes from the carry

  assign advance = !out_valid_q || out_ready_i;
  assign pk_left = pk_valid_i ? (pk_count_i - pk_done_q) : '0;
  assign pk_ready_left = pk_valid_i ? (pk_avail_i - pk_done_q) : '0;

  always_comb begin
    cfe_uop_store_t [DeliverW-1:0] behind;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      behind[k] = pk_view[k];
    end
    for (int unsigned b = 0; b < LaneIdxW; b++) begin
      if (carry_count_q[b]) begin
        for (int k = DeliverW - 1; k >= 0; k--) begin
          behind[k] = (k >= (1 << b)) ? behind[k-(1<<b)] : '0;
        end
      end
    end
    for (int unsigned k = 0; k < DeliverW; k++) begin
      cand_carry[k] = LaneW'(k) < carry_count_q;
      if (cand_carry[k]) begin
        cand_uop[k]   = carry_q[(k<CarryN)?k : 0];
        cand_valid[k] = 1'b1;
      end else begin
        cand_uop[k]   = behind[k];
        cand_valid[k] = (CntW'(k) - CntW'(carry_count_q)) < pk_ready_left;
      end
    end
  end

  // INSTRUCTION CUT
  // The group ends after the last whole instruction among the candidates, or right
  // after a microcode placeholder, which must be the last lane of its group.
  logic [LaneW-1:0] take;
  always_comb begin
    logic stop;
    take = '0;
    stop = 1'b0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      if (!stop && cand_valid[k]) begin
        if (cand_uop[k].last) begin
          take = LaneW'(k + 1);
        end
        if (cand_uop[k].unit == UnitUcode) begin
          stop = 1'b1;
        end
      end else begin
        stop = 1'b1;
      end
    end
  end

  // NEXT STATE
  logic [LaneW-1:0] from_carry;
  logic [ CntW-1:0] from_pk;
  logic [ CntW-1:0] pk_rest;
  logic             pk_release;
  logic             rest_to_carry;

  assign from_carry = (take < carry_count_q) ? take : carry_count_q;
  assign from_pk = advance ? CntW'(take - from_carry) : '0;
  assign pk_rest = pk_left - from_pk;

  // Whatever is left of a packet moves into the carry once the carry is empty and
  // the rest fits, so the packet register can take the next window.
  assign rest_to_carry = advance && pk_valid_i && (pk_avail_i == pk_count_i) && (take >= carry_count_q)
      && (pk_rest <= CntW'(CarryN)) && (pk_rest != '0);
  assign pk_release = pk_valid_i && ((advance && (pk_rest == '0) && (take >= carry_count_q))
      || rest_to_carry);
  assign pk_ready_o = pk_release;

  // Packet slots behind the ones taken now, for the carry
  cfe_uop_store_t [CarryN-1:0] pk_rest_uop;

  always_comb begin
    cfe_uop_store_t [ViewN-1:0] rest;
    rest = pk_view;
    for (int unsigned b = 0; b < LaneW; b++) begin
      if (from_pk[b]) begin
        for (int unsigned m = 0; m < ViewN; m++) begin
          rest[m] = (m + (1 << b) < ViewN) ? rest[m+(1<<b)] : '0;
        end
      end
    end
    for (int unsigned j = 0; j < CarryN; j++) begin
      pk_rest_uop[j] = rest[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_count_q <= '0;
      pk_done_q     <= '0;
      out_valid_q   <= 1'b0;
    end else if (kill_i) begin
      carry_count_q <= '0;
      pk_done_q     <= '0;
      out_valid_q   <= 1'b0;
    end else if (advance) begin
      out_valid_q <= (take != '0);
      if (pk_release) begin
        pk_done_q <= '0;
      end else begin
        pk_done_q <= pk_done_q + from_pk;
      end
      if (rest_to_carry) begin
        carry_count_q <= LaneW'(pk_rest);
      end else begin
        carry_count_q <= carry_count_q - from_carry;
      end
    end
  end

  // OUTPUT LANES
  // Each lane gets back the FTQ index, pc and prediction of its own block.
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned k = 0; k < DeliverW; k++) begin
        // verilator lint_off UNUSEDSIGNAL
        cfe_fetch_block_t blk;
        // verilator lint_on UNUSEDSIGNAL
        cfe_uop_store_t   uop;
        blk            = cand_carry[k] ? carry_blk_q : pk_blk_i;
        uop            = cand_uop[k];
        uop.ftq_idx    = blk.ftq_idx;
        uop.pred_taken = blk.taken && (uop.slot == blk.end_slot) && (uop.unit == UnitBranch);
        out_q.valid[k] <= (LaneW'(k) < take);
        out_q.uop[k] <= cfe_uop_unpack(
            uop, {blk.pc[VaW-1:5], 5'd0}, uop.pred_taken ? blk.target : '0
        );
      end
      for (int unsigned j = 0; j < CarryN; j++) begin
        if (rest_to_carry) begin
          carry_q[j] <= pk_rest_uop[j];
        end else begin
          carry_q[j] <= ((LaneW + 1)'(j) + (LaneW + 1)'(from_carry) < (LaneW + 1)'(CarryN))
              ? carry_q[LaneW'(j)+from_carry] : carry_q[j];
        end
      end
      if (rest_to_carry) begin
        carry_blk_q <= pk_blk_i;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_group_o.uop = out_q.uop;
  assign out_group_o.valid = out_valid_q ? out_q.valid : '0;
  assign idle_o = !out_valid_q && (carry_count_q == '0) && !pk_valid_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      out_valid_o && !out_ready_i |=> $stable(
      out_group_o
  ));
  a_carry_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) carry_count_q <= LaneW'(CarryN));
  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      advance && ((carry_count_q != '0) || (pk_ready_left != '0)) |-> (take != '0));
  a_view_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pk_valid_i |-> (CntW + 1)'(pk_first_i) + (CntW + 1)'(pk_count_i) <= (CntW + 1)'(Slots));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
