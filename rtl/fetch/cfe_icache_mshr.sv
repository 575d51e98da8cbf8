// Miss status registers of the instruction cache with their line buffers and the AXI4 read master.
module cfe_icache_mshr
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t    Cfg        = CfeDefaultCfg,
    parameter type         axi_req_t  = cfe_axi_req_t,
    parameter type         axi_resp_t = cfe_axi_resp_t,
    parameter int unsigned LineOffW   = 6,
    parameter int unsigned TagLsb     = 12,
    parameter int unsigned SetBits    = 8,
    parameter int unsigned MshrW      = 3
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     fence_i,
    // allocation
    input  logic                                     alloc_valid_i,
    input  logic      [PaW-1:LineOffW]               alloc_line_i,
    input  logic      [   SetBits-1:0]               alloc_set_i,
    input  logic                                     alloc_half_i,
    input  logic                                     alloc_prefetch_i,
    input  logic                                     alloc_priv_i,
    output logic                                     free_valid_o,
    output logic      [     MshrW-1:0]               free_idx_o,
    // lookup of allocating entries
    input  logic      [PaW-1:LineOffW]               query_line_i,
    output logic                                     query_hit_o,
    output logic      [     MshrW-1:0]               query_idx_o,
    input  logic                                     promote_valid_i,
    input  logic      [     MshrW-1:0]               promote_idx_i,
    // completed line
    output logic                                     fill_valid_o,
    output logic      [     MshrW-1:0]               fill_idx_o,
    output logic      [  PaW-1:TagLsb]               fill_tag_o,
    output logic      [   SetBits-1:0]               fill_set_o,
    output logic                                     fill_alloc_o,
    output logic                                     fill_error_o,
    output logic      [           1:0][AxiDataW-1:0] fill_data_o,
    // AXI4 read channels
    output axi_req_t                                 axi_req_o,
    input  axi_resp_t                                axi_resp_i
);

  localparam int unsigned Entries = Cfg.mshr_entries;
  localparam int unsigned HalfOffW = 5;
  localparam logic [7:0] BurstLen = 8'd1;  // two beats
  localparam logic [2:0] BeatSize = 3'd5;  // 32 bytes
  localparam logic [3:0] CacheNormal = 4'b0010;  // normal, non-bufferable, modifiable
  localparam int unsigned ProtPriv = 0;
  localparam int unsigned ProtInstr = 2;

  // ENTRY STATE
  logic [Entries-1:0]                               valid_q;
  logic [Entries-1:0]                               sent_q;  // AR loaded into the AR register
  logic [Entries-1:0]                               beat_q;  // first beat received
  logic [Entries-1:0]                               done_q;  // both beats received
  logic [Entries-1:0]                               alloc_q;
  logic [Entries-1:0]                               demand_q;
  logic [Entries-1:0]                               error_q;
  logic [Entries-1:0]                               half_q;
  logic [Entries-1:0]                               priv_q;
  logic [Entries-1:0][PaW-1:LineOffW]               line_q;
  logic [Entries-1:0][   SetBits-1:0]               set_q;
  logic [Entries-1:0][           1:0][AxiDataW-1:0] buf_q;

  // FREE ENTRY
  always_comb begin
    free_valid_o = 1'b0;
    free_idx_o   = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_valid_o = 1'b1;
        free_idx_o   = MshrW'(i);
      end
    end
  end

  // QUERY
  logic [Entries-1:0] query_match;

  always_comb begin
    query_hit_o = 1'b0;
    query_idx_o = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      query_match[i] = valid_q[i] && alloc_q[i] && (line_q[i] == query_line_i);
      if (query_match[i]) begin
        query_hit_o = 1'b1;
        query_idx_o = MshrW'(i);
      end
    end
  end

  // FILL SELECT
  always_comb begin
    fill_valid_o = 1'b0;
    fill_idx_o   = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (valid_q[i] && done_q[i]) begin
        fill_valid_o = 1'b1;
        fill_idx_o   = MshrW'(i);
      end
    end
  end

  assign fill_tag_o   = line_q[fill_idx_o][PaW-1:TagLsb];
  assign fill_set_o   = set_q[fill_idx_o];
  assign fill_alloc_o = alloc_q[fill_idx_o] && !error_q[fill_idx_o];
  assign fill_error_o = error_q[fill_idx_o];
  assign fill_data_o  = buf_q[fill_idx_o];

  // READ ADDRESS CHANNEL
  // The address is held in its own register so it stays stable while ARREADY is low.
  logic               ar_valid_q;
  logic [  MshrW-1:0] ar_id_q;
  logic [    PaW-1:0] ar_addr_q;
  logic               ar_priv_q;
  logic               ar_load;
  logic               send_valid;
  logic [  MshrW-1:0] send_idx;

  // Demand misses go out ahead of prefetches
  logic [Entries-1:0] send_ready;
  logic [Entries-1:0] send_demand;

  assign send_ready  = valid_q & ~sent_q;
  assign send_demand = send_ready & demand_q;

  always_comb begin
    send_valid = |send_ready;
    send_idx   = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (send_ready[i]) begin
        send_idx = MshrW'(i);
      end
    end
    for (int i = Entries - 1; i >= 0; i--) begin
      if (send_demand[i]) begin
        send_idx = MshrW'(i);
      end
    end
  end

  assign ar_load = send_valid && (!ar_valid_q || axi_resp_i.ar_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (axi_resp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_id_q   <= send_idx;
      ar_addr_q <= {line_q[send_idx], half_q[send_idx], HalfOffW'(0)};
      ar_priv_q <= priv_q[send_idx];
    end
  end

  // RREADY rises at the first clock edge after reset and stays high, because every
  // entry owns a line buffer.
  logic r_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
    end
  end

  always_comb begin
    axi_req_o                    = '0;
    axi_req_o.ar_valid           = ar_valid_q;
    axi_req_o.ar.id              = AxiIdW'(ar_id_q);
    axi_req_o.ar.addr            = ar_addr_q;
    axi_req_o.ar.len             = BurstLen;
    axi_req_o.ar.size            = BeatSize;
    axi_req_o.ar.burst           = AxiBurstWrap;
    axi_req_o.ar.cache           = CacheNormal;
    axi_req_o.ar.prot            = '0;
    axi_req_o.ar.prot[ProtInstr] = 1'b1;
    axi_req_o.ar.prot[ProtPriv]  = ar_priv_q;
    axi_req_o.r_ready            = r_ready_q;
  end

  // READ DATA CHANNEL
  logic             beat_wait;  // the AR of the beat's entry waits for ARREADY
  logic             beat_take;
  logic [MshrW-1:0] beat_idx;
  logic             beat_half;
  logic             beat_error;

  // A beat is taken only for an entry whose AR the L2 has accepted, so not while the
  // AR still waits in its register. A beat left over from before a reset may carry
  // the ID of such an entry, and the L2 drains those bursts before it accepts the
  // first AR after the reset.
  assign beat_wait = ar_valid_q && (ar_id_q == beat_idx);
  assign beat_take = axi_resp_i.r_valid && r_ready_q && valid_q[beat_idx] &&
      sent_q[beat_idx] && !beat_wait && !done_q[beat_idx];
  assign beat_idx = MshrW'(axi_resp_i.r.id);
  assign beat_half = half_q[beat_idx] ^ beat_q[beat_idx];
  assign beat_error = axi_resp_i.r.resp[1];

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      buf_q[beat_idx][beat_half] <= axi_resp_i.r.data;
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      sent_q   <= '0;
      beat_q   <= '0;
      done_q   <= '0;
      alloc_q  <= '0;
      demand_q <= '0;
      error_q  <= '0;
    end else begin
      if (fill_valid_o) begin
        valid_q[fill_idx_o] <= 1'b0;
      end

      if (ar_load) begin
        sent_q[send_idx] <= 1'b1;
      end

      if (beat_take) begin
        beat_q[beat_idx] <= 1'b1;
        if (beat_q[beat_idx]) begin
          done_q[beat_idx] <= 1'b1;
        end
        if (beat_error) begin
          error_q[beat_idx] <= 1'b1;
        end
      end

      if (promote_valid_i) begin
        demand_q[promote_idx_i] <= 1'b1;
      end

      if (fence_i) begin
        alloc_q <= '0;
      end

      if (alloc_valid_i) begin
        valid_q[free_idx_o]  <= 1'b1;
        sent_q[free_idx_o]   <= 1'b0;
        beat_q[free_idx_o]   <= 1'b0;
        done_q[free_idx_o]   <= 1'b0;
        alloc_q[free_idx_o]  <= !fence_i;
        demand_q[free_idx_o] <= !alloc_prefetch_i;
        error_q[free_idx_o]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      line_q[free_idx_o] <= alloc_line_i;
      set_q[free_idx_o]  <= alloc_set_i;
      half_q[free_idx_o] <= alloc_half_i;
      priv_q[free_idx_o] <= alloc_priv_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_resp_i.ar_ready |=>
      axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  a_rready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q != '0) |-> axi_req_o.r_ready);
  a_last_on_second_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take |-> axi_resp_i.r.last == beat_q[beat_idx]);
  a_alloc_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> free_valid_o);
  a_promote_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      promote_valid_i |-> valid_q[promote_idx_i]);

  for (genvar i = 0; i < Entries; i++) begin : g_one_line_check
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      a_one_allocating_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[i] && valid_q[j] && alloc_q[i] && alloc_q[j] && (line_q[i] == line_q[j])));
    end
  end
`endif

endmodule
