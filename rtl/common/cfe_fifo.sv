// Synchronous FIFO with valid/ready on both sides and flops for storage.
module cfe_fifo #(
    parameter type         data_t = logic [31:0],
    parameter int unsigned Depth  = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic in_valid_i,
    output logic in_ready_o,
    input data_t in_data_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output data_t out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  // STORAGE AND POINTERS
  data_t                       mem_q    [Depth];
  logic  [           PtrW-1:0] rd_ptr_q;
  logic  [           PtrW-1:0] wr_ptr_q;
  logic  [$clog2(Depth+1)-1:0] count_q;
  logic                        push;
  logic                        pop;

  assign in_ready_o  = (count_q != Depth[$clog2(Depth+1)-1:0]);
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] ptr_next(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      count_q <= count_q + (push ? 1'b1 : 1'b0) - (pop ? 1'b1 : 1'b0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Depth[$clog2(Depth+1)-1:0]);
  a_hold_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
