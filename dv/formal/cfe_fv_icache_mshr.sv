// Proof harness for the instruction cache miss registers with a bounded AXI read slave.
module cfe_fv_icache_mshr
  import cfe_pkg::*;
#(
    parameter int unsigned LineOffW = 6,
    parameter int unsigned TagLsb   = 10,
    parameter int unsigned SetBits  = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  fence_i,
    input logic                  alloc_valid_i,
    input logic [PaW-1:LineOffW] alloc_line_i,
    input logic [   SetBits-1:0] alloc_set_i,
    input logic                  alloc_half_i,
    input logic                  alloc_prefetch_i,
    input logic                  alloc_priv_i,
    input logic [PaW-1:LineOffW] query_line_i,
    input logic                  promote_valid_i,
    input logic                  ar_ready_i,
    input logic                  r_valid_i,
    input logic [    AxiIdW-1:0] r_id_i,
    input logic [           1:0] r_resp_i,
    input logic [           7:0] r_data_i
);

  localparam cfe_cfg_t Cfg = CfeSmallCfg;
  localparam int unsigned MshrW = 1;
  localparam int unsigned ArStallMax = 1;  // ARREADY low at most this many cycles in a row
  localparam int unsigned BeatLatMax = 2;  // cycles to a burst's next beat
  localparam int unsigned MissBound = 11;

  logic                            free_valid;
  logic          [     MshrW-1:0]  free_idx;
  logic                            query_hit;
  logic          [     MshrW-1:0]  query_idx;
  logic                            fill_valid;
  logic          [     MshrW-1:0]  fill_idx;
  logic          [ PaW-1:TagLsb]   fill_tag;
  logic          [ SetBits-1:0]    fill_set;
  logic                            fill_alloc;
  logic                            fill_error;
  logic          [1:0][AxiDataW-1:0] fill_data;
  cfe_axi_req_t                    axi_req;
  cfe_axi_resp_t                   axi_resp;

  cfe_icache_mshr #(
      .Cfg     (Cfg),
      .LineOffW(LineOffW),
      .TagLsb  (TagLsb),
      .SetBits (SetBits),
      .MshrW   (MshrW)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fence_i         (fence_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_line_i    (alloc_line_i),
      .alloc_set_i     (alloc_set_i),
      .alloc_half_i    (alloc_half_i),
      .alloc_prefetch_i(alloc_prefetch_i),
      .alloc_priv_i    (alloc_priv_i),
      .free_valid_o    (free_valid),
      .free_idx_o      (free_idx),
      .query_line_i    (query_line_i),
      .query_hit_o     (query_hit),
      .query_idx_o     (query_idx),
      .promote_valid_i (promote_valid_i),
      .promote_idx_i   (query_idx),
      .fill_valid_o    (fill_valid),
      .fill_idx_o      (fill_idx),
      .fill_tag_o      (fill_tag),
      .fill_set_o      (fill_set),
      .fill_alloc_o    (fill_alloc),
      .fill_error_o    (fill_error),
      .fill_data_o     (fill_data),
      .axi_req_o       (axi_req),
      .axi_resp_i      (axi_resp)
  );

  // READ SLAVE
  // Beats carry an eight-bit value so the data check stays small. The slave outlives
  // a reset of the block. It answers every burst accepted before the reset, and
  // accepts no AR until those bursts are done.
  localparam int unsigned Ids = 2 ** AxiIdW;

  logic [Ids-1:0]      in_flight_q = '0;
  logic [Ids-1:0]      second_q = '0;
  logic [Ids-1:0]      old_q = '0;  // accepted before the last reset
  logic [Ids-1:0][2:0] age_q = '0;
  logic [1:0]          ar_stall_q = '0;

  always_comb begin
    axi_resp          = '0;
    axi_resp.ar_ready = ar_ready_i;
    axi_resp.r_valid  = r_valid_i;
    axi_resp.r.id     = r_id_i;
    axi_resp.r.resp   = r_resp_i;
    axi_resp.r.data   = AxiDataW'(r_data_i);
    axi_resp.r.last   = second_q[r_id_i];
  end

  always_ff @(posedge clk_i) begin
    ar_stall_q <= (axi_req.ar_valid && !ar_ready_i && (old_q == '0)) ? ar_stall_q + 1'b1 : '0;
    for (int unsigned i = 0; i < Ids; i++) begin
      if (in_flight_q[i] && axi_req.r_ready) begin
        age_q[i] <= age_q[i] + 1'b1;
      end
    end
    if (!rst_ni) begin
      old_q <= in_flight_q;
    end
    if (r_valid_i) begin
      age_q[r_id_i]    <= '0;
      second_q[r_id_i] <= !second_q[r_id_i];
      if (second_q[r_id_i]) begin
        in_flight_q[r_id_i] <= 1'b0;
        old_q[r_id_i]       <= 1'b0;
      end
    end
    if (axi_req.ar_valid && ar_ready_i) begin
      in_flight_q[axi_req.ar.id] <= 1'b1;
      second_q[axi_req.ar.id]    <= 1'b0;
      age_q[axi_req.ar.id]       <= '0;
    end
  end

  // ENVIRONMENT
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (!alloc_valid_i || free_valid);
    assume (!promote_valid_i || query_hit);
    assume (!r_valid_i || (in_flight_q[r_id_i] && axi_req.r_ready));
    assume (!ar_ready_i || (old_q == '0));
    assume (ar_ready_i || (ar_stall_q < 2'(ArStallMax)) || (old_q != '0));
    for (int unsigned i = 0; i < Ids; i++) begin
      assume (!in_flight_q[i] || !axi_req.r_ready || (age_q[i] < 3'(BeatLatMax - 1)) ||
              (r_valid_i && (r_id_i == i)));
    end
  end

  // Instance of the shared checks with the bound of this slave
  cfe_icache_mshr_props #(
      .Cfg      (Cfg),
      .LineOffW (LineOffW),
      .TagLsb   (TagLsb),
      .SetBits  (SetBits),
      .MshrW    (MshrW),
      .MissBound(MissBound)
  ) u_bound (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_line_i (alloc_line_i),
      .alloc_set_i  (alloc_set_i),
      .alloc_half_i (alloc_half_i),
      .free_idx_o   (free_idx),
      .fill_valid_o (fill_valid),
      .fill_idx_o   (fill_idx),
      .fill_tag_o   (fill_tag),
      .fill_set_o   (fill_set),
      .fill_error_o (fill_error),
      .fill_data_o  (fill_data),
      .axi_req_o    (axi_req),
      .axi_resp_i   (axi_resp)
  );

  c_miss_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_valid && !fill_error);

  c_miss_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_valid && fill_error);

  c_stale_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_i && old_q[r_id_i] && axi_req.ar_valid && (axi_req.ar.id == r_id_i));

endmodule
