// PSLVERR cover points of the patch port, bound into the APB register block.
module cfe_tb_cover_apb
  import cfe_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input cfe_apb_req_t  apb_req_i,
    input cfe_apb_resp_t apb_resp_o,
    input logic          pending_o
);

  localparam logic [ApbAddrW-1:0] OffId = 12'h000;
  localparam logic [ApbAddrW-1:0] OffStatus = 12'h004;
  localparam logic [ApbAddrW-1:0] OffCommit = 12'h008;

  // ERROR CAUSES
  logic apb_error;
  logic err_nonsecure;
  logic err_partial;
  logic err_read_only;
  logic err_second_commit;
  logic err_staging;
  logic err_unmapped;

  assign apb_error = apb_req_i.psel && apb_req_i.penable && apb_resp_o.pready && apb_resp_o.pslverr;

  // Each error goes to the first cause that applies, in this order
  always_comb begin
    err_nonsecure     = 1'b0;
    err_partial       = 1'b0;
    err_read_only     = 1'b0;
    err_second_commit = 1'b0;
    err_staging       = 1'b0;
    err_unmapped      = 1'b0;
    if (apb_error) begin
      if (apb_req_i.pprot[1]) begin
        err_nonsecure = 1'b1;
      end else if (apb_req_i.pwrite && (apb_req_i.pstrb != 4'hf)) begin
        err_partial = 1'b1;
      end else if (apb_req_i.pwrite && ((apb_req_i.paddr == OffId) || (apb_req_i.paddr == OffStatus))) begin
        err_read_only = 1'b1;
      end else if (apb_req_i.pwrite && pending_o && (apb_req_i.paddr == OffCommit)) begin
        err_second_commit = 1'b1;
      end else if (apb_req_i.pwrite && pending_o) begin
        err_staging = 1'b1;
      end else begin
        err_unmapped = 1'b1;
      end
    end
  end

  // COVER POINTS
  c_pslverr_nonsecure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_nonsecure);
  c_pslverr_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_partial);
  c_pslverr_read_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_read_only);
  c_pslverr_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_unmapped);
  c_pslverr_staging :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_staging);
  c_pslverr_second_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_second_commit);

endmodule

`ifndef CFE_GATE
bind cfe_patch_apb cfe_tb_cover_apb u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .apb_req_i (apb_req_i),
    .apb_resp_o(apb_resp_o),
    .pending_o (pending_o)
);
`endif
