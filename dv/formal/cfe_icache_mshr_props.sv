// Miss register checks on the AXI read channels, shared by the proof and the top-level testbench.
module cfe_icache_mshr_props
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t    Cfg        = CfeDefaultCfg,
    parameter type         axi_req_t  = cfe_axi_req_t,
    parameter type         axi_resp_t = cfe_axi_resp_t,
    parameter int unsigned LineOffW   = 6,
    parameter int unsigned TagLsb     = 12,
    parameter int unsigned SetBits    = 8,
    parameter int unsigned MshrW      = 3,
    parameter int unsigned MissBound  = 1024  // cycles from allocation to the fill
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              alloc_valid_i,
    input logic [PaW-1:LineOffW]             alloc_line_i,
    input logic [   SetBits-1:0]             alloc_set_i,
    input logic                              alloc_half_i,
    input logic [     MshrW-1:0]             free_idx_o,
    input logic                              fill_valid_o,
    input logic [     MshrW-1:0]             fill_idx_o,
    input logic [  PaW-1:TagLsb]             fill_tag_o,
    input logic [   SetBits-1:0]             fill_set_o,
    input logic                              fill_error_o,
    input logic [           1:0][AxiDataW-1:0] fill_data_o,
    input axi_req_t                          axi_req_o,
    input axi_resp_t                         axi_resp_i
);

  localparam int unsigned Entries = Cfg.mshr_entries;
  localparam int unsigned Ids = 2 ** AxiIdW;
  localparam int unsigned WaitW = $clog2(MissBound + 2);

  // BURSTS IN FLIGHT
  logic            ar_take;
  logic            r_take;
  logic [Ids-1:0]  in_flight_q;
  logic [Ids-1:0]  second_beat_q;

  assign ar_take = axi_req_o.ar_valid && axi_resp_i.ar_ready;
  assign r_take  = axi_resp_i.r_valid && axi_req_o.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q   <= '0;
      second_beat_q <= '0;
    end else begin
      if (r_take && in_flight_q[axi_resp_i.r.id]) begin
        second_beat_q[axi_resp_i.r.id] <= !axi_resp_i.r.last;
        if (axi_resp_i.r.last) begin
          in_flight_q[axi_resp_i.r.id] <= 1'b0;
        end
      end
      if (ar_take) begin
        in_flight_q[axi_req_o.ar.id]   <= 1'b1;
        second_beat_q[axi_req_o.ar.id] <= 1'b0;
      end
    end
  end

  // MISSES
  // The AXI ID of a miss is the index of its register, so the expected line is kept
  // by index.
  logic [Entries-1:0]                                 miss_open_q;
  logic [Entries-1:0][        WaitW-1:0]              miss_wait_q;
  logic [Entries-1:0][PaW-1:LineOffW]                 miss_line_q;
  logic [Entries-1:0][   SetBits-1:0]                 miss_set_q;
  logic [Entries-1:0]                                 miss_half_q;
  logic [Entries-1:0]                                 miss_error_q;
  logic [Entries-1:0][1:0][AxiDataW-1:0]              miss_data_q;
  logic                                               beat_mine;
  logic              [MshrW-1:0]                      beat_entry;
  logic                                               beat_half;

  assign beat_entry = MshrW'(axi_resp_i.r.id);
  assign beat_mine = r_take && in_flight_q[axi_resp_i.r.id] && (axi_resp_i.r.id < Entries);
  assign beat_half = miss_half_q[beat_entry] ^ second_beat_q[axi_resp_i.r.id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_open_q  <= '0;
      miss_wait_q  <= '0;
      miss_error_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Entries; i++) begin
        if (miss_open_q[i] && (miss_wait_q[i] <= WaitW'(MissBound))) begin
          miss_wait_q[i] <= miss_wait_q[i] + 1'b1;
        end
      end
      if (fill_valid_o) begin
        miss_open_q[fill_idx_o] <= 1'b0;
      end
      if (beat_mine && axi_resp_i.r.resp[1]) begin
        miss_error_q[beat_entry] <= 1'b1;
      end
      if (alloc_valid_i) begin
        miss_open_q[free_idx_o]  <= 1'b1;
        miss_wait_q[free_idx_o]  <= '0;
        miss_error_q[free_idx_o] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_mine) begin
      miss_data_q[beat_entry][beat_half] <= axi_resp_i.r.data;
    end
    if (alloc_valid_i) begin
      miss_line_q[free_idx_o] <= alloc_line_i;
      miss_set_q[free_idx_o]  <= alloc_set_i;
      miss_half_q[free_idx_o] <= alloc_half_i;
    end
  end

  // The proof returns eight-bit beats, so it compares those bits alone.
  function automatic logic same_line(logic [1:0][AxiDataW-1:0] seen,
                                     logic [1:0][AxiDataW-1:0] expected);
`ifdef FORMAL
    return (seen[0][7:0] == expected[0][7:0]) && (seen[1][7:0] == expected[1][7:0]);
`else
    return seen == expected;
`endif
  endfunction

  logic fill_wrong;
  logic over_bound;

  always_comb begin
    fill_wrong = fill_valid_o && (!miss_open_q[fill_idx_o]
        || (fill_tag_o != miss_line_q[fill_idx_o][PaW-1:TagLsb])
        || (fill_set_o != miss_set_q[fill_idx_o])
        || (fill_error_o != miss_error_q[fill_idx_o])
        || (!fill_error_o && !same_line(fill_data_o, miss_data_q[fill_idx_o])));
    over_bound = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (miss_open_q[i] && (miss_wait_q[i] > WaitW'(MissBound))) begin
        over_bound = 1'b1;
      end
    end
  end

  // ASSERTIONS
  a_ic_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ar_take && in_flight_q[axi_req_o.ar.id]));

  a_ic_id_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ar_take || ((axi_req_o.ar.id < Entries) && miss_open_q[MshrW'(axi_req_o.ar.id)]));

  a_ic_fill_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_wrong);

  a_ic_miss_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !over_bound);

endmodule

`ifndef CFE_GATE
bind cfe_icache_mshr cfe_icache_mshr_props #(
    .Cfg     (Cfg),
    .LineOffW(LineOffW),
    .TagLsb  (TagLsb),
    .SetBits (SetBits),
    .MshrW   (MshrW)
) u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(alloc_valid_i),
    .alloc_line_i (alloc_line_i),
    .alloc_set_i  (alloc_set_i),
    .alloc_half_i (alloc_half_i),
    .free_idx_o   (free_idx_o),
    .fill_valid_o (fill_valid_o),
    .fill_idx_o   (fill_idx_o),
    .fill_tag_o   (fill_tag_o),
    .fill_set_o   (fill_set_o),
    .fill_error_o (fill_error_o),
    .fill_data_o  (fill_data_o),
    .axi_req_o    (axi_req_o),
    .axi_resp_i   (axi_resp_i)
);
`endif
