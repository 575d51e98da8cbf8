// AXI4 read-only L2 model over the shared testbench memory.
module cfe_axi_l2_bfm
  import cfe_pkg::*;
  import cfe_tb_mem_pkg::*;
#(
    parameter type req_t  = cfe_axi_req_t,
    parameter type resp_t = cfe_axi_resp_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  req_t  req_i,
    output resp_t resp_o
);

  localparam int unsigned BusBytes = AxiDataW / 8;
  localparam int unsigned BusSize = $clog2(BusBytes);
  localparam logic [1:0] AxiBurstFixed = 2'b00;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam int unsigned MaxErrorRanges = 16;

  // SETTINGS
  int unsigned lat_min = 4;  // cycles from AR handshake to the first beat
  int unsigned lat_max = 20;
  int unsigned r_stall_pct = 10;  // chance of no beat in a cycle with one ready
  int unsigned ar_stall_pct = 10;  // chance of ARREADY low
  bit          reorder = 1'b1;  // bursts of different IDs return out of order
  bit          interleave = 1'b1;  // beats of different IDs interleave
  bit          sample_at_ar = 1'b1;  // data is read at the AR handshake, not at the beat
  bit          unique_ids = 1'b1;  // a second burst on an ID with one outstanding is an error
  bit          rready_high = 1'b1;  // RREADY low after the first cycle out of reset is an error
  bit          stale_after_reset = 1'b0;  // show a beat of a dropped burst after reset
  bit          outlive_reset = 1'b0;  // bursts run on through a reset of the fetch unit
  int          error_beat = -1;  // beat of an error burst that carries the error, -1 for all

  // COUNTERS
  int unsigned ar_count = 0;
  int unsigned beat_count = 0;
  int unsigned error_count = 0;
  int unsigned protocol_errors = 0;
  int unsigned stale_beats = 0;  // beats of bursts from before a reset

  // BURST STATE
  class burst_c;
    logic [AxiIdW-1:0] id;
    logic [63:0] addr;
    logic [2:0] size;
    logic [1:0] burst;
    int unsigned beats;
    int unsigned sent;
    logic [1:0] resp;
    longint unsigned ready_cycle;
    bit before_reset;  // accepted before the last reset of the fetch unit
    logic [AxiDataW-1:0] data[$];

    function automatic logic [63:0] beat_addr(input int unsigned beat);
      logic [63:0] bytes = 64'(1) << size;
      logic [63:0] aligned = addr & ~(bytes - 1);
      logic [63:0] total = bytes * 64'(beats);
      logic [63:0] wrap_base;
      if (burst == AxiBurstWrap) begin
        wrap_base = addr & ~(total - 1);
        return wrap_base + ((aligned - wrap_base + bytes * 64'(beat)) & (total - 1));
      end
      return aligned + bytes * 64'(beat);
    endfunction
  endclass

  burst_c bursts[$];

  // Burst whose beat is on the R channel
  burst_c active;
  longint unsigned cycle = 0;

  // First AR seen since the last reset, which lets the owed bursts go
  bit ar_seen = 1'b0;

  // First clock edge out of reset, where RREADY may still be low
  bit first_edge = 1'b1;

  // Beat of a burst that the reset dropped
  bit stale_armed = 1'b0;
  bit stale_shown = 1'b0;
  cfe_axi_r_t stale_beat;

  // ERROR RANGES
  logic [63:0] error_base[MaxErrorRanges];
  logic [63:0] error_limit[MaxErrorRanges];
  logic [1:0] error_resp[MaxErrorRanges];
  int unsigned error_ranges = 0;

  // SLOW LINES
  localparam int unsigned LineBytes = 64;
  int unsigned slow_lat = 0;
  bit slow_line[logic [63:0]];

  // CONTROL TASKS
  task automatic set_latency(input int unsigned min_cycles, input int unsigned max_cycles);
    lat_min = min_cycles;
    lat_max = (max_cycles < min_cycles) ? min_cycles : max_cycles;
  endtask

  task automatic set_r_stall(input int unsigned pct);
    r_stall_pct = pct;
  endtask

  task automatic set_ar_stall(input int unsigned pct);
    ar_stall_pct = pct;
  endtask

  task automatic set_order(input bit allow_reorder, input bit allow_interleave);
    reorder = allow_reorder;
    interleave = allow_interleave;
  endtask

  task automatic set_sample_at_ar(input bit at_ar);
    sample_at_ar = at_ar;
  endtask

  task automatic set_unique_ids(input bit check);
    unique_ids = check;
  endtask

  task automatic set_rready_check(input bit check);
    rready_high = check;
  endtask

  task automatic set_stale_after_reset(input bit on);
    stale_after_reset = on;
  endtask

  task automatic set_outlive_reset(input bit on);
    outlive_reset = on;
  endtask

  task automatic set_error_beat(input int beat);
    error_beat = beat;
  endtask

  // Bursts that touch [base, limit] answer with resp (SLVERR or DECERR) on every beat
  task automatic add_error_range(input logic [63:0] base, input logic [63:0] limit,
                                 input logic [1:0] resp);
    if (error_ranges == MaxErrorRanges) begin
      $fatal(1, "cfe_axi_l2_bfm: more than %0d error ranges", MaxErrorRanges);
    end
    error_base[error_ranges]  = base;
    error_limit[error_ranges] = limit;
    error_resp[error_ranges]  = resp;
    error_ranges++;
  endtask

  // Bursts that touch a slow line wait this long for their first beat
  task automatic add_slow_line(input logic [63:0] addr, input int unsigned cycles);
    slow_line[addr&~64'(LineBytes-1)] = 1'b1;
    slow_lat = cycles;
  endtask

  function automatic bit touches_slow_line(input burst_c b);
    for (int unsigned beat = 0; beat < b.beats; beat++) begin
      if (slow_line.exists(b.beat_addr(beat) & ~64'(LineBytes - 1))) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic clear_error_ranges();
    error_ranges = 0;
  endtask

  // Committed store of the program, size 1 to 8 bytes
  task automatic apply_store(input logic [63:0] addr, input logic [63:0] data,
                             input int unsigned size);
    mem_write(addr, data, size);
  endtask

  function automatic int unsigned outstanding();
    return bursts.size();
  endfunction

  // Address of the oldest burst on an ID with the given beats sent, or all ones
  function automatic logic [63:0] burst_at(input logic [AxiIdW-1:0] id, input int unsigned sent);
    foreach (bursts[i]) begin
      if (bursts[i].id == id) return (bursts[i].sent == sent) ? bursts[i].addr : '1;
    end
    return '1;
  endfunction

  function automatic int unsigned owed_from_reset();
    int unsigned owed = 0;
    foreach (bursts[i]) owed += bursts[i].before_reset;
    return owed;
  endfunction

  initial begin
    int unsigned value;
    logic [63:0] error_from;
    logic [63:0] error_to;
    if ($value$plusargs("l2_error_base=%h", error_from)) begin
      if (!$value$plusargs("l2_error_limit=%h", error_to)) error_to = error_from + 64'hfff;
      add_error_range(error_from, error_to,
                      $test$plusargs("l2_error_decerr") ? AxiRespDecErr : AxiRespSlvErr);
    end
    if ($value$plusargs("l2_error_beat=%d", value)) error_beat = int'(value);
    if ($value$plusargs("l2_lat_min=%d", value)) lat_min = value;
    if ($value$plusargs("l2_lat_max=%d", value)) lat_max = value;
    if ($value$plusargs("l2_r_stall=%d", value)) r_stall_pct = value;
    if ($value$plusargs("l2_ar_stall=%d", value)) ar_stall_pct = value;
    if ($test$plusargs("l2_no_rready_check")) rready_high = 1'b0;
    if ($test$plusargs("l2_in_order")) begin
      reorder = 1'b0;
      interleave = 1'b0;
    end
    if (lat_max < lat_min) lat_max = lat_min;
  end

  // REQUEST CHECKS
  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic bit request_ok(input logic [63:0] addr, input logic [7:0] len,
                                    input logic [2:0] size, input logic [1:0] burst);
    logic [63:0] bytes = 64'(1) << size;
    logic [63:0] last_byte = (addr & ~(bytes - 1)) + bytes * (64'(len) + 1) - 1;
    if (int'(size) > BusSize) return 1'b0;
    if (burst == AxiBurstFixed || burst == 2'b11) return 1'b0;
    if (burst == AxiBurstWrap) begin
      if (!(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)) return 1'b0;
      if ((addr & (bytes - 1)) != 0) return 1'b0;
    end else if (addr[63:12] != last_byte[63:12]) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [1:0] range_resp(input burst_c b);
    logic [63:0] first = b.beat_addr(0);
    logic [63:0] last = first;
    for (int unsigned beat = 1; beat < b.beats; beat++) begin
      logic [63:0] here = b.beat_addr(beat);
      if (here < first) first = here;
      if (here > last) last = here;
    end
    last = last + (64'(1) << b.size) - 1;
    for (int unsigned i = 0; i < error_ranges; i++) begin
      if (first <= error_limit[i] && last >= error_base[i]) return error_resp[i];
    end
    return AxiRespOkay;
  endfunction

  // BEAT SELECTION
  // Only the oldest burst of an ID may send, so each ID returns in order.
  function automatic int pick_burst();
    int candidates[$];
    for (int i = 0; i < bursts.size(); i++) begin
      bit older_same_id = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (bursts[j].id == bursts[i].id) older_same_id = 1'b1;
      end
      if (older_same_id || bursts[i].ready_cycle > cycle) continue;
      if (bursts[i].before_reset && !ar_seen) continue;
      if (!reorder && i != 0) continue;
      if (!interleave && active != null && bursts[i] != active) continue;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  // Handshake of the beat on the R channel
  function automatic void take_beat();
    beat_count++;
    if (resp_o.r.resp != AxiRespOkay) error_count++;
    if (active.before_reset) stale_beats++;
    active.sent++;
    if (active.sent == active.beats) begin
      for (int i = 0; i < bursts.size(); i++) begin
        if (bursts[i] == active) begin
          bursts.delete(i);
          break;
        end
      end
      active = null;
    end
  endfunction

  // CHANNELS
  // Burst state is updated with blocking assignments because it is only read here
  always @(posedge clk_i or negedge rst_ni) begin
    burst_c b;
    int     index;
    if (!rst_ni && outlive_reset) begin
      // Every burst is kept and owed, and the cycles are run by the block below
      foreach (bursts[i]) bursts[i].before_reset = 1'b1;
      ar_seen = 1'b0;
      first_edge = 1'b1;
    end else if (!rst_ni) begin
      // The next beat of the oldest unfinished burst is kept with its data inverted, so
      // that a design which takes it delivers wrong instructions
      if (stale_after_reset && !stale_armed && bursts.size() != 0) begin
        b = bursts[0];
        stale_beat.id = b.id;
        stale_beat.resp = AxiRespOkay;
        stale_beat.last = (b.sent + 1 == b.beats);
        stale_beat.data = ~(sample_at_ar ? b.data[b.sent] : mem_read256(b.beat_addr(b.sent)));
        stale_armed = 1'b1;
      end
      bursts.delete();
      active = null;
      cycle  = 0;
      first_edge = 1'b1;
      resp_o <= '0;
    end else begin
      cycle++;

      // RREADY rises at the first clock edge out of reset
      if (rready_high && !req_i.r_ready && !first_edge) begin
        protocol_errors++;
        $error("cfe_axi_l2_bfm: RREADY low out of reset");
      end
      first_edge = 1'b0;

      if (req_i.ar_valid) ar_seen = 1'b1;

      if (req_i.ar_valid && resp_o.ar_ready) begin
        b = new();
        b.id = req_i.ar.id;
        b.addr = 64'(req_i.ar.addr);
        b.size = req_i.ar.size;
        b.burst = req_i.ar.burst;
        b.beats = int'(req_i.ar.len) + 1;
        b.sent = 0;
        b.ready_cycle = cycle + longint'($urandom_range(lat_max, lat_min));
        if (!request_ok(b.addr, req_i.ar.len, b.size, b.burst)) begin
          protocol_errors++;
          $error("cfe_axi_l2_bfm: illegal AR addr %h len %0d size %0d burst %0d", b.addr,
                 req_i.ar.len, b.size, b.burst);
          b.burst = AxiBurstIncr;
        end
        if (unique_ids) begin
          foreach (bursts[i]) begin
            if (bursts[i].id == b.id) begin
              protocol_errors++;
              $error("cfe_axi_l2_bfm: AR on ID %0d with a burst outstanding", b.id);
            end
          end
        end
        if (touches_slow_line(b)) b.ready_cycle = cycle + longint'(slow_lat);
        b.resp = range_resp(b);
        if (sample_at_ar) begin
          for (int unsigned beat = 0; beat < b.beats; beat++) begin
            b.data.push_back(mem_read256(b.beat_addr(beat)));
          end
        end
        bursts.push_back(b);
        ar_count++;
      end

      if (stale_shown) begin
        if (req_i.r_ready) begin
          stale_shown = 1'b0;
          stale_beats++;
        end
      end else if (resp_o.r_valid && req_i.r_ready) begin
        take_beat();
      end

      // An L2 that outlives the reset settles every older burst before the next AR
      resp_o.ar_ready <= !chance(ar_stall_pct) && !(outlive_reset && owed_from_reset() != 0);

      if (!(resp_o.r_valid && !req_i.r_ready)) begin
        index = chance(r_stall_pct) ? -1 : pick_burst();
        if (index < 0) begin
          resp_o.r_valid <= 1'b0;
          resp_o.r <= '0;
        end else begin
          b = bursts[index];
          active = b;
          resp_o.r_valid <= 1'b1;
          resp_o.r.id <= b.id;
          resp_o.r.resp <= (error_beat < 0 || int'(b.sent) == error_beat) ? b.resp : AxiRespOkay;
          resp_o.r.last <= (b.sent + 1 == b.beats);
          resp_o.r.data <= sample_at_ar ? b.data[b.sent] : mem_read256(b.beat_addr(b.sent));
        end
      end
    end
  end

  // Cycles in a reset of the fetch unit that the L2 outlives. The channels stay idle,
  // and a beat already shown waits for its handshake.
  always @(posedge clk_i) begin
    if (!rst_ni && outlive_reset) begin
      cycle++;
      if (req_i.r_ready) begin
        protocol_errors++;
        $error("cfe_axi_l2_bfm: RREADY high while the fetch unit is in reset");
      end
      if (resp_o.r_valid && req_i.r_ready) take_beat();
      resp_o.ar_ready <= 1'b0;
      if (!(resp_o.r_valid && !req_i.r_ready)) begin
        resp_o.r_valid <= 1'b0;
        resp_o.r <= '0;
      end
    end
  end

  // First cycle after reset: the stale beat and ARREADY
  always @(posedge rst_ni) begin
    if (!outlive_reset) resp_o.ar_ready <= 1'b1;
    if (stale_armed) begin
      resp_o.r_valid <= 1'b1;
      resp_o.r <= stale_beat;
      stale_armed = 1'b0;
      stale_shown = 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid && !resp_o.ar_ready |=> req_i.ar_valid && $stable(
      req_i.ar
  ))
  else begin
    protocol_errors++;
    $error("cfe_axi_l2_bfm: AR changed or dropped while ARREADY was low");
  end

  ar_valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i.ar_valid))
  else $error("cfe_axi_l2_bfm: ARVALID unknown");

  r_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_o.r_valid && !req_i.r_ready |=> resp_o.r_valid && $stable(
      resp_o.r
  ));
`endif

endmodule
