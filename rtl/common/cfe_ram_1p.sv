// One-port RAM wrapper with a registered read and no reset of its contents.
module cfe_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [Width-1:0]         wdata_i,
    output logic [Width-1:0]         rdata_o
);

  // STORAGE
  // Arrays over 4,096 bits are replaced by the platform's macros in synthesis,
  // so this model is the simulation view only.
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (Depth >= 2);
`endif

endmodule
