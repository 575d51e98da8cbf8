// Patch commit checks at the fetch unit top: the swap point and one generation per instruction.
module cfe_tb_patch_check
  import cfe_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input cfe_redirect_t  redirect_i,
    input cfe_uop_group_t uop_o,
    input logic           uop_ready_i,
    input logic           commit_boundary,
    input logic           patch_swap,
    input logic           seq_idle
);

  // SWAP POINT
  // The queue raises the boundary once the sequencer is idle and no routine is open,
  // and the swap follows in the next cycle. A back-end redirect drains everything too.
  logic boundary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q <= 1'b0;
    end else begin
      boundary_q <= commit_boundary;
    end
  end

  // GENERATION PER INSTRUCTION
  logic            open_q;  // an instruction's first micro-op delivered, its last not yet
  logic [GenW-1:0] gen_q;
  logic            open_d;
  logic [GenW-1:0] gen_d;
  logic            mixed;

  always_comb begin
    open_d = open_q;
    gen_d  = gen_q;
    mixed  = 1'b0;
    for (int unsigned k = 0; k < DeliverW; k++) begin
      if (uop_o.valid[k] && uop_ready_i) begin
        if (open_d && !uop_o.uop[k].first && (uop_o.uop[k].gen != gen_d)) begin
          mixed = 1'b1;
        end
        gen_d  = uop_o.uop[k].gen;
        open_d = !uop_o.uop[k].last;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      gen_q  <= '0;
    end else if (redirect_i.valid) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_d;
      gen_q  <= gen_d;
    end
  end

  // ASSERTIONS
  a_swap_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !patch_swap || boundary_q || redirect_i.valid);

  a_boundary_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_boundary || seq_idle);

  a_one_generation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mixed);

endmodule

`ifndef CFE_GATE
bind cfe_ifu_top cfe_tb_patch_check u_patch_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .redirect_i     (redirect_i),
    .uop_o          (uop_o),
    .uop_ready_i    (uop_ready_i),
    .commit_boundary(commit_boundary),
    .patch_swap     (patch_swap),
    .seq_idle       (seq_idle)
);
`endif
