// Fetch-side flushes beside routines, first blocks after a back-end redirect, and stale generations.
module cfe_tb_first_block
  import cfe_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input cfe_redirect_t  redirect_i,
    input cfe_uop_group_t uop_i,
    input logic           uop_ready_i,
    input cfe_events_t    events_i,
    input logic           uc_redirect_i,  // micro-op cache redirect, which events_i does not count
    input logic           p0_stall_i,  // stall_i of the FTQ
    input int unsigned    live_blocks_i  // blocks delivered after the last reported one
);

  localparam int unsigned NearCycles = 6;

  bit              strict_stale;
  initial strict_stale = $test$plusargs("strict_stale");

  // FLUSHES BESIDE SEQUENCER WRITES
  // A fetch-side redirect counts when the sequencer wrote the queue within SeqCycles
  // before it, so that a routine may still be open. Events describe the cycle before
  // the sample.
  localparam int unsigned SeqCycles = 8;

  longint unsigned cycle = 0;
  longint unsigned last_seq_write = 0;
  bit              seq_seen = 0;
  longint unsigned pd_seq = 0;
  longint unsigned uc_seq = 0;
  longint unsigned override_seq = 0;
  longint unsigned uc_redirects = 0;
  longint unsigned pd_after_swap = 0;  // since the last swap
  longint unsigned uc_after_swap = 0;

  // FIRST BLOCK AFTER A BACK-END REDIRECT
  // Distances count from the redirect's cycle (+0)
  longint unsigned last_redirect = 0;
  bit              redirect_seen = 0;
  bit              swap_early = 0;  // a swap in +1 to +4 since the last redirect
  longint unsigned swap_near[NearCycles+1];
  longint unsigned first_overrides = 0;  // overrides acting in +3 to +5
  longint unsigned swap_overrides = 0;  // overrides in +3 to +8 behind a swap in +1 to +4
  longint unsigned first_fills = 0;  // fills in +1 to +8

  initial foreach (swap_near[d]) swap_near[d] = 0;
  initial foreach (stall_near[d]) stall_near[d] = 0;

  // PREDICTOR RESTARTS UNDER LOAD
  // The FTQ counts as nearly full at a back-end redirect that leaves NearFullBlocks
  // delivered blocks not yet reported
  localparam int unsigned MeetCycles = 2;
  localparam int unsigned NearFullBlocks = 40;
  int unsigned     live_at_redirect = 0;
  longint unsigned last_full = 0;
  bit              full_seen = 0;
  bit              stall_open = 0;  // the last back-end redirect met a P0 stall
  bit              pd_open = 0;  // no pre-decode redirect in +2 or later since the last back-end redirect
  longint unsigned last_pd = 0;
  bit              pd_seen = 0;
  longint unsigned last_swap = 0;
  bit              swap_seen = 0;
  bit              ready_q = 1;
  longint unsigned stall_redirects = 0;
  longint unsigned stall_near[5];  // P0 stall cycles by distance
  longint unsigned full_overrides = 0;
  longint unsigned stall_overrides = 0;
  longint unsigned first_pd = 0;
  longint unsigned busy_pd = 0;
  longint unsigned met_pd = 0;

  // STALE GENERATION
  // The queue holds at most the micro-ops written since the last back-end redirect and
  // not yet taken. Rolled-back routines stay in the count, which only loosens it. At a
  // swap, the micro-ops of the older generation still to come are those held then and
  // those written in the next cycle. After a back-end redirect, only those written in
  // its own cycle and the one after.
  longint          held = 0;
  longint          stale_budget = 0;
  int unsigned     stale_adds = 0;
  longint          stale_seen = 0;
  longint          stale_peak = 0;  // most older-generation micro-ops after one swap
  logic [GenW-1:0] active_gen = '0;
  longint unsigned swaps = 0;
  longint unsigned stale_total = 0;  // older-generation micro-ops taken after swaps
  string           stale_error = "";

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_seen = 0;
      redirect_seen = 0;
      swap_early = 0;
      held = 0;
      stale_budget = 0;
      stale_adds = 0;
      stale_seen = 0;
      active_gen = '0;
    end else begin
      longint written;
      cycle++;
      written = longint'(events_i.uq.from_uc) + longint'(events_i.uq.from_decode) +
          longint'(events_i.uq.from_seq);

      // Sequencer writes and the flushes beside them
      if (events_i.uq.from_seq != 0) begin
        last_seq_write = cycle - 1;
        seq_seen = 1;
      end
      if (seq_seen && events_i.pred.pd_redirect && cycle - 1 - last_seq_write <= SeqCycles)
        pd_seq++;
      if (seq_seen && events_i.pred.overrides && cycle - 1 - last_seq_write <= SeqCycles)
        override_seq++;
      if (seq_seen && uc_redirect_i && cycle - last_seq_write <= SeqCycles) uc_seq++;
      if (uc_redirect_i) begin
        uc_redirects++;
        uc_after_swap++;
      end
      if (events_i.pred.pd_redirect) pd_after_swap++;

      // Restarts under load, from events and the live P0 stall
      if (events_i.pred.ftq_full) begin
        last_full = cycle - 1;
        full_seen = 1;
      end
      if (redirect_seen && p0_stall_i && cycle - last_redirect >= 1 &&
          cycle - last_redirect <= 4) begin
        stall_near[3'(cycle - last_redirect)]++;
        if (!stall_open) stall_redirects++;
        stall_open = 1;
      end
      if (redirect_seen && events_i.pred.overrides && cycle - 1 - last_redirect >= 3 &&
          cycle - 1 - last_redirect <= 8) begin
        if ((full_seen && last_full + 4 >= last_redirect) || live_at_redirect >= NearFullBlocks)
          full_overrides++;
        if (stall_open) stall_overrides++;
      end
      if (events_i.pred.pd_redirect) begin
        if (redirect_seen && pd_open && cycle - 1 - last_redirect >= 2) begin
          first_pd++;
          pd_open = 0;
        end
        if (!ready_q) busy_pd++;
        if ((redirect_seen && cycle - 1 - last_redirect <= MeetCycles) ||
            (swap_seen && cycle - 1 - last_swap <= MeetCycles))
          met_pd++;
        last_pd = cycle - 1;
        pd_seen = 1;
      end
      if (events_i.seq.commit) begin
        if (pd_seen && cycle - 1 - last_pd <= MeetCycles && last_pd != cycle - 1) met_pd++;
        last_swap = cycle - 1;
        swap_seen = 1;
      end
      if (redirect_i.valid && pd_seen && cycle - last_pd <= MeetCycles) met_pd++;
      ready_q = uop_ready_i;

      // Swaps, overrides and fills after the last back-end redirect
      if (redirect_seen) begin
        longint unsigned distance;
        distance = cycle - 1 - last_redirect;
        if (events_i.seq.commit && distance <= longint'(NearCycles)) begin
          swap_near[3'(distance)]++;
          if (distance >= 1 && distance <= 4) swap_early = 1;
        end
        if (events_i.pred.overrides && distance >= 3 && distance <= 5) first_overrides++;
        if (events_i.pred.overrides && swap_early && distance >= 3 && distance <= 8)
          swap_overrides++;
        // A fill waits while the lookup holds the tag port for the first block, so
        // the fills that meet it write by +8
        if (events_i.uc.fill && distance >= 1 && distance <= 8) first_fills++;
      end

      // Queue contents and the older generation
      held += written;
      if (stale_adds != 0) begin
        stale_budget += written;
        stale_adds--;
      end
      if (events_i.seq.commit) begin
        pd_after_swap = 0;
        uc_after_swap = 0;
        active_gen++;
        swaps++;
        stale_budget = held;
        stale_adds = 1;
        stale_seen = 0;
      end
      if (redirect_i.valid) begin
        last_redirect = cycle;
        redirect_seen = 1;
        stall_open = 0;
        pd_open = 1;
        live_at_redirect = live_blocks_i;
        swap_early = 0;
        held = 0;
        stale_budget = 0;
        stale_adds = 2;
        stale_seen = 0;
      end else if (uop_ready_i) begin
        for (int unsigned k = 0; k < DeliverW; k++) begin
          if (uop_i.valid[k]) begin
            held--;
            if (uop_i.uop[k].gen != active_gen) begin
              stale_seen++;
              stale_total++;
            end
          end
        end
      end
      if (swaps != 0 && stale_peak < stale_seen - stale_budget)
        stale_peak = stale_seen - stale_budget;
      if (strict_stale && stale_adds == 0 && stale_seen > stale_budget && stale_error == "")
        stale_error = $sformatf(
            "%0d micro-ops of an older generation than %0d taken by cycle %0d, at most %0d were written before the swap or the last redirect",
            stale_seen,
            active_gen,
            cycle,
            stale_budget
        );
    end
  end

  // FINAL CHECK
  // Returns the first bound that the run broke, or an empty string
  function automatic string check();
    int unsigned bound;
    longint unsigned early_swaps = 0;
    string why = "";
    for (int unsigned d = 1; d <= 4; d++) early_swaps += swap_near[d];
    $display(
        "[tb] beside sequencer writes: %0d pre-decode redirects, %0d micro-op cache redirects, %0d P2 overrides (%0d micro-op cache redirects in all)",
        pd_seq, uc_seq, override_seq, uc_redirects);
    if (swaps != 0)
      $display("[tb] since the last swap: %0d pre-decode and %0d micro-op cache redirects",
               pd_after_swap, uc_after_swap);
    $display(
        "[tb] after a back-end redirect: swaps in +0..+6 %0d %0d %0d %0d %0d %0d %0d, %0d overrides in +3..+5, %0d overrides behind a swap in +1..+4, %0d fills in +1..+8",
        swap_near[0], swap_near[1], swap_near[2], swap_near[3], swap_near[4], swap_near[5],
        swap_near[6], first_overrides, swap_overrides, first_fills);
    $display(
        "[tb] restarts: %0d back-end redirects with a P0 stall in +1..+4 (stall cycles in +1..+4 %0d %0d %0d %0d), %0d overrides in +3..+8 with the FTQ full or nearly, %0d behind such a stall",
        stall_redirects, stall_near[1], stall_near[2], stall_near[3], stall_near[4],
        full_overrides, stall_overrides);
    $display(
        "[tb] pre-decode redirects: %0d first after a back-end redirect, %0d with rename not ready, %0d within %0d cycles of a back-end redirect or swap",
        first_pd, busy_pd, met_pd, MeetCycles);
    $display(
        "[tb] %0d swaps, %0d older-generation micro-ops taken after them, past the queue contents: at most %0d%s",
        swaps, stale_total, stale_peak, strict_stale ? " (checked)" : "");
    if (stale_error != "") why = stale_error;
    else if ($value$plusargs("min_seq_flushes=%d", bound) && pd_seq + uc_seq + override_seq < bound)
      why = $sformatf(
          "%0d fetch-side redirects beside a sequencer write, expected at least %0d",
          pd_seq + uc_seq + override_seq,
          bound
      );
    else if ($value$plusargs("min_early_swaps=%d", bound) && early_swaps < bound)
      why = $sformatf(
          "%0d swaps in +1..+4 after a back-end redirect, expected at least %0d", early_swaps, bound
      );
    else if ($value$plusargs("min_swap_overrides=%d", bound) && swap_overrides < bound)
      why = $sformatf(
          "%0d overrides behind an early swap, expected at least %0d", swap_overrides, bound
      );
    else if ($value$plusargs("min_first_fills=%d", bound) && first_fills < bound)
      why = $sformatf(
          "%0d fills in +1..+8 after a back-end redirect, expected at least %0d", first_fills, bound
      );
    else if ($value$plusargs("min_first_pd=%d", bound) && first_pd < bound)
      why = $sformatf(
          "%0d first pre-decode redirects after a back-end redirect, expected at least %0d",
          first_pd,
          bound
      );
    else if ($value$plusargs("min_busy_pd=%d", bound) && busy_pd < bound)
      why = $sformatf(
          "%0d pre-decode redirects with rename not ready, expected at least %0d", busy_pd, bound
      );
    else if ($value$plusargs("min_met_pd=%d", bound) && met_pd < bound)
      why = $sformatf(
          "%0d pre-decode redirects beside a back-end redirect or swap, expected at least %0d",
          met_pd,
          bound
      );
    else if ($value$plusargs("min_full_overrides=%d", bound) && full_overrides < bound)
      why = $sformatf(
          "%0d overrides after a back-end redirect with the FTQ nearly full, expected at least %0d",
          full_overrides,
          bound
      );
    return why;
  endfunction

endmodule
