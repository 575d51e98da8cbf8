// Patch swap point check, shared by the proof and the top-level testbench.
module cfe_patch_props
  import cfe_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input cfe_redirect_t            redirect_i,
    input logic                     commit_boundary_i,
    input logic                     commit_pending_o,
    input logic                     patch_swap_o,
    input logic          [GenW-1:0] gen_o
);

  logic            boundary_q;
  logic            swap_q;
  logic [GenW-1:0] gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q <= 1'b0;
      swap_q     <= 1'b0;
      gen_q      <= '0;
    end else begin
      boundary_q <= commit_boundary_i;
      swap_q     <= patch_swap_o;
      gen_q      <= gen_o;
    end
  end

  // ASSERTIONS
  a_patch_swap_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !patch_swap_o || boundary_q || redirect_i.valid);

  a_patch_swap_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !patch_swap_o || commit_pending_o);

  a_patch_gen_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gen_o == gen_q) == !swap_q);

endmodule

bind cfe_patch cfe_patch_props u_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .redirect_i       (redirect_i),
    .commit_boundary_i(commit_boundary_i),
    .commit_pending_o (commit_pending_o),
    .patch_swap_o     (patch_swap_o),
    .gen_o            (gen_o)
);
