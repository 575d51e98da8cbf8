// Port and event counts behind the floors and ceilings of the feature tests.
module cfe_tb_feature
  import cfe_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input cfe_redirect_t   redirect_i,
    input cfe_axi_req_t    axi_req_i,
    input cfe_axi_resp_t   axi_resp_i,
    input cfe_events_t     events_i,
    input longint unsigned insts_i      // instructions retired by the back-end model
);

  longint unsigned late_from = 0;  // +feature_from, in retired instructions

  // COUNTS
  int              in_flight = 0;  // AR accepted and last R beat not yet seen
  int              in_flight_peak = 0;
  longint unsigned reads = 0;
  longint unsigned reads_late = 0;
  longint unsigned prefetches = 0;
  int unsigned     decode_peak = 0;
  longint unsigned decode_full = 0;  // cycles with a whole decode group of 6
  longint unsigned redirect_fills = 0;
  longint unsigned redirects = 0;

  initial void'($value$plusargs("feature_from=%d", late_from));

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight = 0;
    end else begin
      if (axi_req_i.ar_valid && axi_resp_i.ar_ready) begin
        in_flight++;
        reads++;
        if (insts_i >= late_from) reads_late++;
      end
      // A stale last beat after a reset has no read to close
      if (axi_resp_i.r_valid && axi_req_i.r_ready && axi_resp_i.r.last && in_flight > 0)
        in_flight--;
      if (in_flight > in_flight_peak) in_flight_peak = in_flight;

      if (events_i.ic.prefetch) prefetches++;
      if (32'(events_i.uq.from_decode) > decode_peak) decode_peak = 32'(events_i.uq.from_decode);
      if (32'(events_i.uq.from_decode) >= DecodeW) decode_full++;

      if (redirect_i.valid) begin
        redirects++;
        if (events_i.uc.fill) redirect_fills++;
      end
    end
  end

  // FINAL CHECK
  // Returns the first bound that the run broke, or an empty string
  function automatic string check();
    int unsigned bound;
    string why = "";
    $display(
        "[tb] feature counts: %0d reads (%0d after %0d instructions), at most %0d in flight, %0d prefetches, decode peak %0d, %0d full decode cycles, %0d of %0d redirects in a fill cycle",
        reads, reads_late, late_from, in_flight_peak, prefetches, decode_peak, decode_full,
        redirect_fills, redirects);
    if ($value$plusargs("max_reads_after=%d", bound) && reads_late > bound)
      why = $sformatf(
          "%0d L2 reads after %0d instructions, expected at most %0d", reads_late, late_from, bound
      );
    else if ($value$plusargs("min_reads_in_flight=%d", bound) && in_flight_peak < bound)
      why = $sformatf("at most %0d L2 reads in flight, expected %0d", in_flight_peak, bound);
    else if ($value$plusargs("min_prefetches=%d", bound) && prefetches < bound)
      why = $sformatf("%0d prefetches, expected at least %0d", prefetches, bound);
    else if ($value$plusargs("min_decode_peak=%d", bound) && decode_peak < bound)
      why = $sformatf(
          "at most %0d micro-ops from decode in a cycle, expected %0d", decode_peak, bound
      );
    else if ($value$plusargs("min_decode_full=%d", bound) && decode_full < bound)
      why = $sformatf(
          "%0d cycles with %0d micro-ops from decode, expected at least %0d",
          decode_full,
          DecodeW,
          bound
      );
    else if ($value$plusargs("min_redirect_fills=%d", bound) && redirect_fills < bound)
      why = $sformatf(
          "%0d redirects in a micro-op cache fill cycle, expected at least %0d",
          redirect_fills,
          bound
      );
    return why;
  endfunction

endmodule
