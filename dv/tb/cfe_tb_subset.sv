// Micro-op cache subset check against the instruction cache, bound into the fetch unit top.
module cfe_tb_subset
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              ic_fill_write,
    input logic         [IcSetW-1:0]                         ic_fill_set,
    input logic         [IcWayW-1:0]                         ic_fill_way,
    input logic         [   PaW-1:0]                         ic_fill_tag,
    input logic         [Cfg.ic_sets-1:0][Cfg.ic_ways-1:0]   ic_line_valid,
    input logic                                              uc_write,
    input logic         [$clog2(Cfg.uc_sets)-1:0]            uc_write_set,
    input logic         [Cfg.uc_ways-1:0]                    uc_write_ways,
    input logic         [1:0]                                uc_write_src_valid,
    input cfe_line_id_t [1:0]                                uc_write_src,
    input logic         [Cfg.uc_sets-1:0][Cfg.uc_ways-1:0]      uc_valid,
    input logic         [Cfg.uc_sets-1:0][Cfg.uc_ways-1:0][1:0] uc_src_valid,
    input cfe_line_id_t [Cfg.uc_sets-1:0][Cfg.uc_ways-1:0][1:0] uc_src
);

  localparam int unsigned IcSets = Cfg.ic_sets;
  localparam int unsigned IcWays = Cfg.ic_ways;
  localparam int unsigned UcSets = Cfg.uc_sets;
  localparam int unsigned UcWays = Cfg.uc_ways;

  // TAG SHADOWS
  // The instruction cache tag of each line, and the tag each micro-op cache line saw
  // for its source lines when it was written.
  logic [PaW-1:0] ic_tag_q[IcSets][IcWays];
  logic [PaW-1:0] uc_tag_q[UcSets][UcWays][2];

  always_ff @(posedge clk_i) begin
    if (ic_fill_write) begin
      ic_tag_q[ic_fill_set][ic_fill_way] <= ic_fill_tag;
    end
    if (uc_write) begin
      for (int unsigned w = 0; w < UcWays; w++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          if (uc_write_ways[w] && uc_write_src_valid[j]) begin
            uc_tag_q[uc_write_set][w][j] <= ic_tag_q[uc_write_src[j].set][uc_write_src[j].way];
          end
        end
      end
    end
  end

  // SUBSET RULE
  logic                       outside;
  logic [$clog2(UcSets)-1:0]  outside_set;
  logic [$clog2(UcWays)-1:0]  outside_way;

  always_comb begin
    outside     = 1'b0;
    outside_set = '0;
    outside_way = '0;
    for (int unsigned s = 0; s < UcSets; s++) begin
      for (int unsigned w = 0; w < UcWays; w++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          if (uc_valid[s][w] && uc_src_valid[s][w][j]
              && (!ic_line_valid[uc_src[s][w][j].set][uc_src[s][w][j].way]
                  || (ic_tag_q[uc_src[s][w][j].set][uc_src[s][w][j].way] != uc_tag_q[s][w][j]))) begin
            outside     = 1'b1;
            outside_set = ($clog2(UcSets))'(s);
            outside_way = ($clog2(UcWays))'(w);
          end
        end
      end
    end
  end

  // ASSERTIONS
  a_uc_subset_of_ic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !outside)
  else $error("micro-op cache set %0d way %0d names a line the instruction cache no longer holds",
              outside_set, outside_way);

endmodule

`ifndef CFE_GATE
bind cfe_ifu_top cfe_tb_subset #(
    .Cfg(Cfg)
) u_subset (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ic_fill_write     (u_icache.fill_write),
    .ic_fill_set       (IcSetW'(u_icache.fill_set)),
    .ic_fill_way       (IcWayW'(u_icache.victim)),
    .ic_fill_tag       (PaW'(u_icache.fill_tag)),
    .ic_line_valid     (u_icache.line_valid_q),
    .uc_write          (u_uop_cache.u_store.w1_write),
    .uc_write_set      (u_uop_cache.u_store.fill_set),
    .uc_write_ways     (u_uop_cache.u_store.fill_chosen),
    .uc_write_src_valid(u_uop_cache.u_store.fill_src_valid),
    .uc_write_src      (u_uop_cache.u_store.fill_src_line),
    .uc_valid          (u_uop_cache.u_store.valid_q),
    .uc_src_valid      (u_uop_cache.u_store.src_valid_q),
    .uc_src            (u_uop_cache.u_store.src_line)
);
`endif
